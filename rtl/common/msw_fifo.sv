module msw_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_RAM = (DEPTH * WIDTH > FLOP_MAX_BITS) && (DEPTH > 2);

  logic push;
  logic pop;

  // handshakes are held off while in reset
  assign in_ready = rst_n && (level != LEVEL_W'(DEPTH));

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level <= '0;
    end else begin
      if (push && !pop) level <= level + 1'b1;
      else if (pop && !push) level <= level - 1'b1;
    end
  end

  if (!USE_RAM) begin : gen_flops
    logic [WIDTH-1:0] mem       [DEPTH];
    logic [PTR_W-1:0] write_ptr;
    logic [PTR_W-1:0] read_ptr;

    assign out_valid = rst_n && (level != '0);

    // The read is guarded because synthesis cannot see that the pointer stays below
    // DEPTH, and past the last entry simulation would give x and the netlist any value.
    assign out_data  = (32'(read_ptr) < DEPTH) ? mem[read_ptr] : '0;

    always_ff @(posedge clk) begin
      if (push) mem[write_ptr] <= in_data;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
      end else begin
        if (push) write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
        if (pop) read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
    end

  end else begin : gen_ram
    // Two head registers in front of the RAM hide its read latency. A word pushed
    // while the RAM is empty goes straight to the head when there is room behind the
    // word being read, so out_valid rises the cycle after a push as with registers,
    // and the head holds two words whenever the RAM holds any.
    localparam int HEAD_W = 2;

    logic [  WIDTH-1:0] head_first;
    logic [  WIDTH-1:0] head_second;
    logic [ HEAD_W-1:0] head_count;
    logic [ HEAD_W-1:0] head_kept;
    logic [ HEAD_W-1:0] head_filled;
    logic               bypass;
    logic               ram_write;
    logic               ram_read;
    logic               read_pending;
    logic [  WIDTH-1:0] ram_rdata;
    logic [LEVEL_W-1:0] stored;
    logic [  PTR_W-1:0] write_ptr;
    logic [  PTR_W-1:0] read_ptr;

    assign out_valid = rst_n && (head_count != '0);
    assign out_data = head_first;

    // route of each word
    assign head_kept = head_count - HEAD_W'(pop);
    assign head_filled = head_kept + HEAD_W'(read_pending);
    assign bypass = push && (stored == '0) && (head_filled != HEAD_W'(2));
    assign ram_write = push && !bypass;
    assign ram_read = rst_n && (stored != '0) && (head_filled <= HEAD_W'(1));

    msw_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .we   (ram_write),
        .waddr(write_ptr),
        .wdata(in_data),
        .re   (ram_read),
        .raddr(read_ptr),
        .rdata(ram_rdata)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_count <= '0;
        read_pending <= 1'b0;
        stored <= '0;
        write_ptr <= '0;
        read_ptr <= '0;
      end else begin
        head_count   <= head_filled + HEAD_W'(bypass);
        read_pending <= ram_read;
        if (ram_write && !ram_read) stored <= stored + 1'b1;
        else if (ram_read && !ram_write) stored <= stored - 1'b1;
        if (ram_write) write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
        if (ram_read) read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
    end

    // the head shifts on a pop, then takes the word read and the word bypassed, in that order
    always_ff @(posedge clk) begin
      if (pop) head_first <= head_second;
      if (read_pending && head_kept == '0) head_first <= ram_rdata;
      if (read_pending && head_kept == HEAD_W'(1)) head_second <= ram_rdata;
      if (bypass && head_filled == '0) head_first <= in_data;
      if (bypass && head_filled == HEAD_W'(1)) head_second <= in_data;
    end
  end

endmodule
