module msw_cpl_cov
  import msw_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       cpl_valid,
    input logic       cpl_ready,
    input cpl_t       cpl,
    input logic       ring_wrapped
);

  logic taken;
  assign taken = rst_n && cpl_valid && cpl_ready;

  covergroup cg_completion @(posedge clk);
    status: coverpoint cpl.status iff (taken) {
      bins ok = {STATUS_OK};
      bins tb_overflow = {STATUS_TB_OVERFLOW};
      bins cigar_overflow = {STATUS_CIGAR_OVERFLOW};
      bins invalid = {STATUS_INVALID};
      bins no_cores = {STATUS_NO_CORES};
      bins aborted = {STATUS_ABORTED};
      bins watchdog = {STATUS_WATCHDOG};
      bins mem_error = {STATUS_MEM_ERROR};
      bins dma_slverr = {STATUS_DMA_SLVERR};
      bins dma_decerr = {STATUS_DMA_DECERR};
      bins link_error = {STATUS_LINK_ERROR};
      bins unreached = {STATUS_UNREACHED};
    }
    kind: coverpoint cpl.score_only iff (taken && cpl.status == STATUS_OK) {
      bins traceback = {1'b0};
      bins score_only = {1'b1};
    }
  endgroup

  cg_completion completion = new;

  // retried jobs, good and failed
  cov_retried_ok: cover property (@(posedge clk) taken && cpl.retried && cpl.status == STATUS_OK);
  cov_retried_failed: cover property (@(posedge clk) taken && cpl.retried && cpl.status != STATUS_OK);

  // the empty local result
  cov_empty_traceback: cover property (@(posedge clk)
    taken && cpl.status == STATUS_OK && !cpl.score_only && cpl.query_end == '0 && cpl.score == '0);
  cov_empty_score_only: cover property (@(posedge clk)
    taken && cpl.status == STATUS_OK && cpl.score_only && cpl.query_end == '0 && cpl.score == '0);

  // phase bit cleared after the completion ring wraps
  cov_phase_wrap: cover property (@(posedge clk) taken && ring_wrapped);

endmodule

bind msw_dma_cpl msw_cpl_cov u_cpl_cov (
    .clk(clk),
    .rst_n(rst_n),
    .cpl_valid(cpl_valid),
    .cpl_ready(cpl_ready),
    .cpl(cpl),
    .ring_wrapped(|(producer & ring_size))
);
