interface msw_pass_plan_if;
  import msw_pkg::*;

  logic                      first_core;
  logic                      last_core;
  logic        [        4:0] rows_log2;
  row_t                      core_row;
  row_t                      band_lo;
  row_t                      last_row;
  col_t                      edge_col;
  sbuf_addr_t                region_base;
  logic signed [   STEP_W:0] step_begin;
  logic signed [   STEP_W:0] step_end;
  logic signed [   STEP_W:0] load_gate_step;
  logic signed [   STEP_W:0] edge_gate_step;
  logic                      load_gated;
  band_width_t               ring_first_step;
  logic        [       21:0] spill_total;
  col_t                      boundary_col;
  band_width_t               boundary_count;
  score_t                    boundary_h;
  score_t                    column_h;
  score_t                    column_pass_h;
  logic        [SCORE_W+1:0] column_pass_step;
  score_t                    edge_h;

  modport plan(
      output first_core,
      output last_core,
      output rows_log2,
      output core_row,
      output band_lo,
      output last_row,
      output edge_col,
      output region_base,
      output step_begin,
      output step_end,
      output load_gate_step,
      output edge_gate_step,
      output load_gated,
      output ring_first_step,
      output spill_total,
      output boundary_col,
      output boundary_count,
      output boundary_h,
      output column_h,
      output column_pass_h,
      output column_pass_step,
      output edge_h
  );

  modport user(
      input first_core,
      input last_core,
      input rows_log2,
      input core_row,
      input band_lo,
      input last_row,
      input edge_col,
      input region_base,
      input step_begin,
      input step_end,
      input load_gate_step,
      input edge_gate_step,
      input load_gated,
      input ring_first_step,
      input spill_total,
      input boundary_col,
      input boundary_count,
      input boundary_h,
      input column_h,
      input column_pass_h,
      input column_pass_step,
      input edge_h
  );
endinterface
