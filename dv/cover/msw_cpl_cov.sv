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

// Drops by mode and by where the drop row lies. The completion carries neither the mode nor the
// group, so both are kept by tag from the descriptor that the fetcher hands on.
module msw_drop_cov
  import msw_pkg::*;
#(
    parameter int PES_PER_CORE = 64
) (
    input logic  clk,
    input logic  rst_n,
    input logic  desc_valid,
    input logic  desc_ready,
    input desc_t desc,
    input logic  cpl_valid,
    input logic  cpl_ready,
    input cpl_t  cpl
);

  mode_e mode_of[logic [31:0]];
  logic [2:0] group_of[logic [31:0]];
  int rows_per_pass;

  logic drop_local;
  logic drop_global;
  logic drop_semi;
  logic drop_core_start;
  logic drop_pass_start;

  always @(posedge clk) begin
    drop_local <= 1'b0;
    drop_global <= 1'b0;
    drop_semi <= 1'b0;
    drop_core_start <= 1'b0;
    drop_pass_start <= 1'b0;
    if (rst_n && desc_valid && desc_ready) begin
      mode_of[desc.tag]  = desc.mode;
      group_of[desc.tag] = desc.group_log2;
    end
    if (rst_n && cpl_valid && cpl_ready && cpl.dropped && mode_of.exists(cpl.tag)) begin
      rows_per_pass = PES_PER_CORE << group_of[cpl.tag];
      drop_local <= mode_of[cpl.tag] == MODE_LOCAL;
      drop_global <= mode_of[cpl.tag] == MODE_GLOBAL;
      drop_semi <= mode_of[cpl.tag] == MODE_SEMI;
      drop_core_start <= cpl.drop_row % PES_PER_CORE == 0 && cpl.drop_row % rows_per_pass != 0;
      drop_pass_start <= cpl.drop_row != 0 && cpl.drop_row % rows_per_pass == 0;
    end
  end

  cov_cpl_drop_local: cover property (@(posedge clk) drop_local);
  cov_cpl_drop_global: cover property (@(posedge clk) drop_global);
  cov_cpl_drop_semi: cover property (@(posedge clk) drop_semi);

  // the first row of a core that does not start a pass, and the first row of a later pass
  cov_cpl_drop_core_start: cover property (@(posedge clk) drop_core_start);
  cov_cpl_drop_pass_start: cover property (@(posedge clk) drop_pass_start);

endmodule

bind msw_dma msw_drop_cov #(
    .PES_PER_CORE(PES_PER_CORE)
) u_drop_cov (
    .clk(clk),
    .rst_n(rst_n),
    .desc_valid(desc.valid),
    .desc_ready(desc.ready),
    .desc(desc.desc),
    .cpl_valid(job.cpl_valid),
    .cpl_ready(job.cpl_ready),
    .cpl(job.cpl)
);
