module msw_ram_1r1w_chk #(
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic              re,
    input logic [ADDR_W-1:0] raddr
);

  // the macros return undefined data for a read of the row being written
  no_read_of_written_row :
  assert property (@(posedge clk) !(we === 1'b1 && re === 1'b1 && waddr == raddr))
  else $error("%m: read of address %0d while it is written", raddr);

endmodule

bind msw_ram_1r1w msw_ram_1r1w_chk #(
    .ADDR_W($clog2(DEPTH))
) u_ram_1r1w_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);
