module msw_pass_plan
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16,
    parameter int PES = 64
) (
    input logic                 clk,
    input logic                 setup,
    input logic                 planning,
    input job_ctx_t             job,
          msw_pass_plan_if.plan plan
);

  localparam int PES_LOG2 = $clog2(PES);
  localparam int SLOT_WORDS_LOG2 = $clog2(SBUF_WORDS) - $clog2(NUM_CORES);
  localparam int STEP_SW = STEP_W + 1;
  localparam int LOAD_MARGIN = 8;

  logic unused_job;
  assign unused_job = ^{job.score_only, job.gap_open_extend, job.matrix, job.first_core, job.epoch,
      job.band_step, job.clip_lo, job.clip_hi, job.zdrop};

  // job geometry
  logic [4:0] rows_log2;
  row_t       core_row;
  row_t       band_lo;
  row_t       width;
  row_t       query_rows;
  row_t       target_cols;
  assign plan.first_core = (job.group_pos == '0);
  assign plan.last_core = (job.group_pos == core_id_t'((1 << job.group_log2) - 1));
  assign rows_log2 = 5'(PES_LOG2) + 5'(job.group_log2);
  assign core_row = row_t'(job.group_pos) <<< PES_LOG2;
  assign band_lo = row_t'(job.band_lo);
  assign width = row_t'({1'b0, job.band_width});
  assign query_rows = row_t'({1'b0, job.query_len});
  assign target_cols = row_t'({1'b0, job.target_len});
  assign plan.region_base = sbuf_addr_t'(job.slot) << SLOT_WORDS_LOG2;
  assign plan.rows_log2 = rows_log2;
  assign plan.core_row = core_row;
  assign plan.band_lo = band_lo;
  assign plan.edge_col = core_row + band_lo + width - 1;

  // first step of this core with a computed cell, capped at the band width
  row_t last_row;
  row_t top_row;
  row_t lead_row;
  row_t lead_offset;
  row_t first_band_step;
  logic has_rows;
  assign top_row = (-band_lo - width + 1 > 0) ? -band_lo - width + 1 : '0;
  assign last_row = (query_rows - 1 < target_cols - 1 - band_lo) ? query_rows - 1 :
                                                                  target_cols - 1 - band_lo;
  assign lead_row = (core_row > top_row) ? core_row : top_row;
  assign lead_offset = (-lead_row - band_lo > 0) ? -lead_row - band_lo : '0;
  assign has_rows = (lead_row <= last_row) && (lead_row <= core_row + row_t'(PES - 1));
  assign first_band_step = has_rows ? ((lead_row - core_row) <<< 1) + lead_offset : width;
  assign plan.last_row = last_row;

  logic signed [STEP_W:0] step_begin;
  logic signed [STEP_W:0] pass_span;
  row_t                   element_first;
  logic signed [    25:0] gap_column;
  logic signed [    25:0] gap_row;
  logic signed [    25:0] gap_edge;
  col_t                   edge_j;
  col_t                   boundary_col;

  function automatic score_t clamp_gap(input logic signed [25:0] value);
    if (value < -26'sd524287) return SCORE_FLOOR;
    if (value > 26'sd524287) return SCORE_CEIL;
    return value[SCORE_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (setup) begin
      step_begin <= STEP_SW'((first_band_step < width) ? first_band_step : width) - STEP_SW'(5);
      plan.load_gate_step <= STEP_SW'(first_band_step) - STEP_SW'(lead_row - core_row) -
          STEP_SW'(LOAD_MARGIN);
      plan.edge_gate_step <= STEP_SW'(width) - STEP_SW'(1 + LOAD_MARGIN);
      plan.load_gated <= has_rows;
      pass_span <= STEP_SW'(job.passes - 1'b1) * STEP_SW'(job.period);
      plan.spill_total <= 22'(job.passes - 1'b1) * 22'(job.band_width);
      gap_column <= -(26'(job.gap_open) + 26'(core_row + 1) * 26'(job.gap_extend));
      edge_j <= band_lo + width - 1;
    end
    if (planning) begin
      plan.step_end <= pass_span + STEP_SW'(2 * (PES - 1)) + STEP_SW'(width) - 1;
      element_first <= (step_begin + STEP_SW'(2) > 0) ? row_t'(step_begin + STEP_SW'(2)) : '0;
      gap_edge <= -(26'(job.gap_open) + 26'(edge_j + 1) * 26'(job.gap_extend));
    end
  end
  assign plan.step_begin = step_begin;
  assign plan.ring_first_step = band_width_t'(element_first);

  // column -1 of the row above a pass, which the first core generates after a left shift
  logic signed [25:0] gap_pass_column;
  always_ff @(posedge clk) begin
    if (setup) begin
      gap_pass_column <= -(26'(job.gap_open) + (26'(job.gap_extend) << rows_log2));
    end
  end
  assign plan.column_pass_h = (job.mode == MODE_LOCAL) ? '0 : clamp_gap(gap_pass_column);
  assign plan.column_pass_step = (job.mode == MODE_LOCAL) ? '0 :
      (SCORE_W + 2)'(job.gap_extend) << rows_log2;

  // boundary row above the first pass
  assign boundary_col = band_lo - 1 + element_first;
  assign gap_row = -(26'(job.gap_open) +
      (26'((boundary_col > 0) ? boundary_col : col_t'(0)) + 26'd1) * 26'(job.gap_extend));
  assign plan.boundary_col = boundary_col;
  assign plan.boundary_count = band_width_t'(width - element_first);
  assign plan.boundary_h = clamp_gap(gap_row);
  assign plan.column_h = (job.mode == MODE_LOCAL) ? '0 : clamp_gap(gap_column);
  always_comb begin
    if (edge_j == -1) plan.edge_h = '0;
    else if (edge_j < 0 || edge_j >= target_cols) plan.edge_h = SCORE_NEG_INF;
    else if (job.mode == MODE_GLOBAL) plan.edge_h = clamp_gap(gap_edge);
    else plan.edge_h = '0;
  end

endmodule
