module msw_tb_band_table
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64
) (
    input  logic                                clk,
    input  logic                                rst_n,
           msw_band_if.sink                     band,
    input  pass_t                               passes,
    input  logic                                read,
    input  logic            [ACTIVE_PASS_W-1:0] read_pass,
    output band_off_t                           lo,
    output band_off_t                           prev
);

  localparam int DEPTH = (MAX_QUERY_LEN + PES - 1) / PES;
  localparam int ADDR_W = $clog2(DEPTH);

  // each entry holds the offset of its pass and of the pass before it
  logic                   write;
  logic      [ADDR_W-1:0] write_addr;
  band_off_t              write_lo;
  band_off_t              write_prev;
  band_off_t              last_lo;

  always_ff @(posedge clk) begin
    if (!rst_n) write <= 1'b0;
    else write <= band.valid;
    if (band.valid) begin
      write_addr <= ADDR_W'(band.pass);
      write_lo   <= band.lo;
      write_prev <= (band.pass == '0) ? band.lo : last_lo;
      last_lo    <= band.lo;
    end
  end

  // A pass at or past the last one reads the last pass, whose offset then stands for both.
  // Only the previous pass of such a step holds cells.
  logic              past_last;
  logic              past_last_q;
  logic [ADDR_W-1:0] read_addr;

  assign past_last = read_pass >= ACTIVE_PASS_W'(passes);
  assign read_addr = past_last ? ADDR_W'(passes - 1'b1) : ADDR_W'(read_pass);

  always_ff @(posedge clk) begin
    if (read) past_last_q <= past_last;
  end

  // The walk reads only after its job has announced every pass, so a write never meets a read.
  logic [2*BAND_OFF_W-1:0] rdata;

  msw_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(2 * BAND_OFF_W)
  ) u_ram (
      .clk  (clk),
      .en   (write || read),
      .we   (write),
      .addr (write ? write_addr : read_addr),
      .wdata({write_lo, write_prev}),
      .rdata(rdata)
  );

  assign lo   = rdata[BAND_OFF_W+:BAND_OFF_W];
  assign prev = past_last_q ? lo : rdata[BAND_OFF_W-1:0];

endmodule
