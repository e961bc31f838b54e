module msw_zdrop_sel_chk
  import msw_pkg::*;
#(
    parameter int PES = 64
) (
    input logic                clk,
    input logic                rst_n,
    input row_best_t [PES-1:0] pe_best
);

  logic [PES-1:0] ending;
  always_comb begin
    for (int pe = 0; pe < PES; pe++) ending[pe] = pe_best[pe].valid;
  end

  // the rows of a core end two steps apart, so the selection has no arbiter
  one_row_end :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ending))
  else $error("%m: rows of PEs %b end in one cycle", ending);

endmodule

bind msw_zdrop_sel msw_zdrop_sel_chk #(
    .PES(PES)
) u_zdrop_sel_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .pe_best(pe_best)
);
