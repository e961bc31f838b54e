module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  logic [24:0] mem[64];

  // read-first, a write cycle returns the old word
  // plain always because flip_bit also writes the array
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end
  end

  // the checks start once the enable has been known, because an enable from a
  // synchronously reset flop is unknown until the first edge of reset
  bit enable_known;
  int edges;

  always @(posedge clk) begin
    edges <= edges + 1;
    if (!$isunknown(ce_in)) enable_known <= 1'b1;
    if ($isunknown(ce_in)) begin
      if (enable_known) $error("%m: unknown chip enable");
    end else if (ce_in && $isunknown({we_in, addr_in})) begin
      $error("%m: unknown address or write enable");
    end
  end

  final begin
    if (edges > 2 && !enable_known) $error("%m: chip enable never known");
  end

  task automatic flip_bit(input int addr, input int bit_index);
    if (addr < 0 || addr >= 64 || bit_index < 0 || bit_index >= 25)
      $error("%m: flip_bit(%0d, %0d) out of range", addr, bit_index);
    else mem[addr][bit_index] = ~mem[addr][bit_index];
  endtask

endmodule
