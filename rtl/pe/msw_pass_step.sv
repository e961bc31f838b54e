module msw_pass_step
  import msw_pkg::*;
  import msw_wave_pkg::*;
#(
    parameter int PES = 64
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,
    input  logic                                  planning,
    input  logic                                  running,
    input  period_t                               period,
    input  band_width_t                           band_width,
    input  pass_t                                 passes,
    input  logic                                  score_only,
           msw_pass_plan_if.user                  plan,
    input  logic                                  adaptive,
    input  logic                                  zdrop_on,
    input  logic                                  dropped,
    input  pass_t                                 run_passes,
    input  pass_t                                 allowed,
    input  logic signed          [      STEP_W:0] step_limit,
    output pass_t                                 issue_pass,
    input  logic                                  issue_known,
    input  logic signed          [BAND_SHIFT_W:0] issue_shift,
    input  score_t                                source_edge_h,
    input  score_t                                source_edge_f,
    input  pass_t                                 source_edge_pass,
    input  pass_t                                 passes_loaded,
    input  logic                 [ $clog2(PES):0] rows_loaded,
    input  logic                 [ $clog2(PES):0] edges_loaded,
    input  logic                 [           4:0] element_level,
    input  logic                                  element_arriving,
    input  logic                 [           3:0] sink_space,
    input  logic                                  ptr_space,
    output logic                                  advance_next,
    output logic                                  advance,
    output logic                                  pop,
    output col_t                                  pop_col,
    output token_t                                head_token,
    output score_t                                head_edge_h,
    output score_t                                head_edge_f,
    output logic signed          [      STEP_W:0] executing_step,
    output logic                                  last_step_done,
    output logic                                  ptr_valid,
    output step_t                                 ptr_step,
    output logic                                  ptr_last
);

  localparam int PES_LOG2 = $clog2(PES);
  localparam int STEP_SW = STEP_W + 1;
  localparam logic [PES_LOG2:0] PES_COUNT = (PES_LOG2 + 1)'(PES);

  // step counters for the step issued next (x) and the phases of x+2 and x+1.
  // element e of the row above enters the head at the end of step pT+e-2 together with the
  // target base of element e+1, and element_j is the column of that base.
  logic signed [  STEP_W:0] step;
  logic signed [PERIOD_W:0] phase2;
  logic signed [PERIOD_W:0] phase1;
  pass_t                    pass2;
  pass_t                    pass1;
  col_t                     element_j;
  col_t                     element_pass_j;
  logic signed [PERIOD_W:0] period_last;
  logic signed [PERIOD_W:0] width_phase;
  assign period_last = $signed({1'b0, period}) - 1;
  assign width_phase = $signed({1'b0, band_width});

  // the last step of the allowed passes waits for the relay that says whether more follow,
  // except in the job's last pass
  logic last_known;
  logic step_allowed;
  assign last_known   = dropped || (allowed >= passes);
  assign step_allowed = !zdrop_on || (step < step_limit) || (last_known && (step == step_limit));

  // offset of the next pass, the stall before a pass whose offset is missing
  logic                         offset_ready;
  logic                         next_offset_known;
  logic signed [BAND_SHIFT_W:0] next_shift;
  assign issue_pass = pass2 + 1'b1;
  assign offset_ready = !((adaptive || zdrop_on) && (phase2 == period_last) &&
      (pass2 + 1'b1 < run_passes) && !next_offset_known);

  always_ff @(posedge clk) begin
    next_offset_known <= issue_known;
    next_shift        <= issue_shift;
  end

  logic   rows_ready;
  logic   pop_next;
  token_t token_next;
  logic   turn_ready;
  logic   element_ready;
  logic   sink_ready;
  logic   edge_ready;

  assign pop_next = (phase2 >= 0) && (phase2 < width_phase) && (pass2 < run_passes);
  always_comb begin
    token_next = '0;
    if (phase2 >= 0 && pass2 < run_passes) begin
      token_next.in_band = phase2 < width_phase;
      token_next.first   = phase2 == 0;
      token_next.last    = phase2 == width_phase - 1;
      token_next.turn    = (phase2 == 0) && (pass2 != '0);
      token_next.job_end = (phase2 == width_phase - 1) && (pass2 == passes - 1'b1);
    end
  end

  // no PE turns to a pass that is not loaded, PE 0 never runs dry, the row out never overflows
  assign turn_ready = !((phase1 == 0) && (pass1 != '0) && (pass1 < run_passes)) ||
      (passes_loaded > pass1);
  assign element_ready = !pop_next ||
      (6'(element_level) + 6'(element_arriving) > 6'(advance && pop));
  assign sink_ready = sink_space >= 4'd3;
  assign advance_next = !clear && running && (step <= plan.step_end) && turn_ready &&
      element_ready && sink_ready && rows_ready && ptr_space && offset_ready && edge_ready &&
      step_allowed;

  // after a left shift PE 0's last step of a pass reads one cell past the band, from the spill row
  assign edge_ready = !(adaptive && plan.first_core && (phase1 == width_phase - 1) && (pass1 != '0) &&
      (pass1 < run_passes) && (source_edge_pass != pass1));

  // the first pass loads one row a cycle while the core already runs. PE k reads its row
  // LOAD_MARGIN steps ahead of its first cell, which lies at least k steps after the core's
  // first cell counted from its first row with cells, and its edge base LOAD_MARGIN steps
  // ahead of step 2k + W - 1, where the edge bases may be written later than the rows. The
  // steps are held one cycle ahead of both loads.
  logic rows_all;
  logic edges_all;
  assign rows_all  = (rows_loaded == PES_COUNT);
  assign edges_all = (edges_loaded == PES_COUNT);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rows_ready <= 1'b0;
    end else begin
      rows_ready <= (passes_loaded != '0) || (plan.load_gated && (rows_all ||
          (step + 1 < plan.load_gate_step + STEP_SW'($signed({1'b0, rows_loaded})))) &&
          (edges_all ||
           (step + 1 < plan.edge_gate_step + STEP_SW'($signed({1'b0, edges_loaded, 1'b0})))));
    end
  end

  function automatic logic signed [PERIOD_W:0] phase_step(input logic signed [PERIOD_W:0] phase,
                                                          input logic signed [PERIOD_W:0] last);
    return (phase == last) ? '0 : phase + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (planning) begin
      step           <= plan.step_begin;
      phase2         <= (PERIOD_W + 1)'(plan.step_begin + STEP_SW'(2));
      phase1         <= (PERIOD_W + 1)'(plan.step_begin + STEP_SW'(1));
      pass2          <= '0;
      pass1          <= '0;
      element_pass_j <= plan.core_row + plan.band_lo;
      element_j      <= plan.core_row + plan.band_lo + col_t'(plan.step_begin + STEP_SW'(2));
    end else if (advance_next) begin
      step   <= step + 1'b1;
      phase2 <= phase_step(phase2, period_last);
      phase1 <= phase_step(phase1, period_last);
      if (phase2 == period_last) begin
        element_pass_j <= element_pass_j + (col_t'(1) <<< plan.rows_log2) + col_t'(next_shift);
        element_j      <= element_pass_j + (col_t'(1) <<< plan.rows_log2) + col_t'(next_shift);
      end else begin
        element_j <= element_j + 1'b1;
      end
      if (phase2 == period_last) pass2 <= pass2 + 1'b1;
      if (phase1 == period_last) pass1 <= pass1 + 1'b1;
    end
  end

  // registered controls of the executing step
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      advance <= 1'b0;
      pop     <= 1'b0;
    end else begin
      advance <= advance_next;
      pop     <= advance_next && pop_next;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_next) begin
      pop_col    <= element_j;
      head_token <= token_next;
      if (plan.first_core && pass1 == '0) begin
        head_edge_h <= plan.edge_h;
        head_edge_f <= SCORE_NEG_INF;
      end else if (plan.first_core && adaptive && pass1 == source_edge_pass) begin
        head_edge_h <= source_edge_h;
        head_edge_f <= source_edge_f;
      end else begin
        head_edge_h <= SCORE_NEG_INF;
        head_edge_f <= SCORE_NEG_INF;
      end
      executing_step <= step;
    end
  end

  // pointer word controls and the job's last step
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ptr_valid <= 1'b0;
    end else begin
      ptr_valid <= advance && !score_only && (executing_step >= 0);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      ptr_step <= step_t'(executing_step);
      ptr_last <= (executing_step == plan.step_end) || (dropped && (executing_step == step_limit));
    end
  end

  assign last_step_done = advance && ((executing_step == plan.step_end) ||
      (dropped && (executing_step == step_limit)));

endmodule
