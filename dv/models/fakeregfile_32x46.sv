module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 4:0] waddr_in,
    input  logic [ 4:0] raddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);

  logic [45:0] mem[32];

  // plain always because flip_bit also writes the array
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // the output holds while ren_in is low; a read of the row written in the same
  // cycle is undefined, so it returns unknown data to expose a user that relies on it
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && raddr_in == waddr_in) rdata_out <= 'x;
      else rdata_out <= mem[raddr_in];
    end
  end

  // the checks start once each enable has been known, because an enable from a
  // synchronously reset flop is unknown until the first edge of reset
  bit write_known;
  bit read_known;
  int edges;

  always @(posedge wclk) begin
    edges <= edges + 1;
    if (!$isunknown(wen_in)) write_known <= 1'b1;
    if ($isunknown(wen_in)) begin
      if (write_known) $error("%m: unknown write enable");
    end else if (wen_in && $isunknown({waddr_in, wmask_in})) begin
      $error("%m: unknown write address or mask");
    end
  end

  always @(posedge rclk) begin
    if (!$isunknown(ren_in)) read_known <= 1'b1;
    if ($isunknown(ren_in)) begin
      if (read_known) $error("%m: unknown read enable");
    end else if (ren_in && $isunknown(raddr_in)) begin
      $error("%m: unknown read address");
    end
  end

  final begin
    if (edges > 2 && !(write_known && read_known)) $error("%m: an enable was never known");
  end

  task automatic flip_bit(input int addr, input int bit_index);
    if (addr < 0 || addr >= 32 || bit_index < 0 || bit_index >= 46)
      $error("%m: flip_bit(%0d, %0d) out of range", addr, bit_index);
    else mem[addr][bit_index] = ~mem[addr][bit_index];
  endtask

endmodule
