module msw_lane_array
  import msw_pkg::*;
  import msw_wave_pkg::*;
#(
    parameter int PES = 64
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               advance_next,
    input  logic                               init,
    input  logic signed  [           STEP_W:0] init_step,
    input  band_width_t                        band_width,
    input  mode_e                              mode,
    input  logic                               zdrop,
    input  logic signed  [           STEP_W:0] step,
    input  logic                               stop,
    input  logic                               stop_pass,
    input  logic                               stop_all,
    input  penalty_sum_t                       gap_open_extend,
    input  penalty_t                           gap_extend,
    input  token_t                             head_token,
    input  score_t                             head_h,
    input  score_t                             head_f,
    input  wave_col_t                          head_col,
    input  score_t                             head_edge_h,
    input  score_t                             head_edge_f,
    input  logic                               load_valid,
    input  logic                               load_active,
    input  logic         [    $clog2(PES)-1:0] load_index,
    input  row_load_t                          load_data,
    output logic                               load_ready,
    output logic                               tail_valid,
    output wave_cell_t                         tail_cell,
    output token_t                             tail_token,
    output logic         [      PES*PTR_W-1:0] ptr_word,
    output logic         [            PES-1:0] ptr_mask,
    output logic                               best_valid,
    output pe_best_t                           best,
    output logic         [    $clog2(PES)-1:0] best_index,
    output row_best_t                          row_best,
    output logic         [    $clog2(PES)-1:0] row_pe,
    output logic                               row_step_valid,
    output logic signed  [           STEP_W:0] row_step,
    output logic         [PERF_PE_COUNT_W-1:0] perf_cells,
    output logic         [PERF_PE_COUNT_W-1:0] perf_active
);

  localparam int INDEX_W = $clog2(PES);
  localparam int GROUP_PES = 8;
  localparam int GROUPS = (PES + GROUP_PES - 1) / GROUP_PES;
  localparam int LEVELS = $clog2(PES);

  // replicated advance flops, one per group of PEs
  (* keep *) logic [GROUPS-1:0] advance_group;
  always_ff @(posedge clk) begin
    if (!rst_n) advance_group <= '0;
    else advance_group <= {GROUPS{advance_next}};
  end

  // job settings copied per group of PEs, to cut the fan-out of the job registers
  (* keep *)mode_e        mode_group           [GROUPS];
  (* keep *)penalty_sum_t gap_open_extend_group[GROUPS];
  (* keep *)penalty_t     gap_extend_group     [GROUPS];
  (* keep *)logic         zdrop_group          [GROUPS];
  (* keep *)logic         stop_group           [GROUPS];
  (* keep *)logic         stop_pass_group      [GROUPS];
  (* keep *)logic         stop_all_group       [GROUPS];
  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      mode_group[group] <= mode;
      zdrop_group[group] <= zdrop;
      stop_pass_group[group] <= stop_pass;
      gap_open_extend_group[group] <= gap_open_extend;
      gap_extend_group[group] <= gap_extend;
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (!rst_n) begin
        stop_group[group]     <= 1'b0;
        stop_all_group[group] <= 1'b0;
      end else begin
        stop_group[group]     <= stop;
        stop_all_group[group] <= stop_all;
      end
    end
  end

  logic advance_tail;
  always_ff @(posedge clk) begin
    if (!rst_n) advance_tail <= 1'b0;
    else advance_tail <= advance_next;
  end

  score_t                 pe_h             [PES];
  score_t                 pe_f             [PES];
  wave_col_t              pe_col           [PES];
  token_t                 pe_token         [PES];
  logic                   pe_free          [PES];
  pe_best_t               pe_best          [PES];
  row_best_t   [ PES-1:0] pe_row_best;
  logic        [ PES-1:0] pe_active;
  logic        [ PES-1:0] pe_computed;
  logic        [ PES-1:0] pe_computed_step;

  logic signed [STEP_W:0] width_wide;
  assign width_wide = $signed({{(STEP_W - BAND_W_W + 1) {1'b0}}, band_width});

  for (genvar k = 0; k < PES; k++) begin : gen_pe
    // schedule at the first step after a skip
    logic signed [STEP_W:0] offset_current;
    logic signed [STEP_W:0] offset_next;
    token_t init_current;
    token_t init_next;
    assign offset_current = init_step - (STEP_W + 1)'(2 * k);
    assign offset_next    = offset_current + 1'b1;

    always_comb begin
      init_current         = '0;
      init_current.in_band = (offset_current >= 0) && (offset_current < width_wide);
      init_current.first   = (offset_current == 0);
      init_current.last    = (offset_current == width_wide - 1);
      init_next            = '0;
      init_next.in_band    = (offset_next >= 0) && (offset_next < width_wide);
      init_next.first      = (offset_next == 0);
      init_next.last       = (offset_next == width_wide - 1);
    end

    msw_pe u_pe (
        .clk            (clk),
        .rst_n          (rst_n),
        .advance        (advance_group[k/GROUP_PES]),
        .init           (init),
        .init_next      (init_next),
        .init_current   (init_current),
        .init_step      (offset_current[BAND_W_W-1:0]),
        .mode           (mode_group[k/GROUP_PES]),
        .zdrop          (zdrop_group[k/GROUP_PES]),
        .gap_open_extend(gap_open_extend_group[k/GROUP_PES]),
        .gap_extend     (gap_extend_group[k/GROUP_PES]),
        .up_h           ((k == 0) ? head_h : pe_h[(k+PES-1)%PES]),
        .up_f           ((k == 0) ? head_f : pe_f[(k+PES-1)%PES]),
        .up_col         ((k == 0) ? head_col : pe_col[(k+PES-1)%PES]),
        .up_token       ((k == 0) ? head_token : pe_token[(k+PES-1)%PES]),
        .edge_h         ((k == 0) ? head_edge_h : SCORE_NEG_INF),
        .edge_f         ((k == 0) ? head_edge_f : SCORE_NEG_INF),
        .load_shadow    (load_valid && !load_active && pe_free[k] && (load_index == INDEX_W'(k))),
        .load_active    (load_valid && load_active && (load_index == INDEX_W'(k))),
        .load_data      (load_data),
        .shadow_free    (pe_free[k]),
        .h_out          (pe_h[k]),
        .f_out          (pe_f[k]),
        .col_out        (pe_col[k]),
        .token_out      (pe_token[k]),
        .ptr            (ptr_word[k*PTR_W+:PTR_W]),
        .computed       (pe_computed[k]),
        .step_computed  (pe_computed_step[k]),
        .best           (pe_best[k]),
        .row_best       (pe_row_best[k]),
        .stop           (stop_group[k/GROUP_PES]),
        .stop_pass      (stop_pass_group[k/GROUP_PES]),
        .stop_all       (stop_all_group[k/GROUP_PES]),
        .active         (pe_active[k])
    );
  end

  assign ptr_mask   = pe_computed;
  assign load_ready = pe_free[load_index];

  // last PE output, aligned with its registered cell
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      tail_valid <= 1'b0;
      tail_token <= '0;
    end else begin
      tail_valid <= advance_tail;
      if (advance_tail) tail_token <= pe_token[PES-1];
    end
  end


  assign tail_cell.h    = pe_h[PES-1];
  assign tail_cell.f    = pe_f[PES-1];
  // the base sent with a cell is that of the next column, which PE 0 downstream wants a step early
  assign tail_cell.base = pe_col[PES-1].base;

  // row bests of a job with Z above 0, two cycles after their last step, with that step beside
  logic                   row_step_valid_1;
  logic                   row_step_valid_2;
  logic signed [STEP_W:0] row_step_1;
  logic signed [STEP_W:0] row_step_2;
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      row_step_valid_1 <= 1'b0;
      row_step_valid_2 <= 1'b0;
    end else begin
      row_step_valid_1 <= advance_tail;
      row_step_valid_2 <= row_step_valid_1;
    end
  end

  always_ff @(posedge clk) begin
    row_step_1 <= step;
    row_step_2 <= row_step_1;
  end

  msw_zdrop_sel #(
      .PES(PES)
  ) u_row_sel (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (init),
      .pe_best       (pe_row_best),
      .step_valid    (row_step_valid_2),
      .step          (row_step_2),
      .row_best      (row_best),
      .row_pe        (row_pe),
      .row_step_valid(row_step_valid),
      .row_step      (row_step)
  );

  // activity counts
  function automatic logic [PERF_PE_COUNT_W-1:0] count_ones(input logic [PES-1:0] bits);
    logic [PERF_PE_COUNT_W-1:0] total;
    total = '0;
    for (int k = 0; k < PES; k++) total += PERF_PE_COUNT_W'(bits[k]);
    return total;
  endfunction

  logic [PES-1:0] cells_q;
  logic [PES-1:0] active_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cells_q     <= '0;
      active_q    <= '0;
      perf_cells  <= '0;
      perf_active <= '0;
    end else begin
      cells_q     <= advance_tail ? pe_computed_step : '0;
      active_q    <= pe_active;
      perf_cells  <= count_ones(cells_q);
      perf_active <= count_ones(active_q);
    end
  end

  // best cell reduction, one register level per tree level
  pe_best_t               level_best [LEVELS+1][PES];
  logic     [INDEX_W-1:0] level_index[LEVELS+1][PES];

  for (genvar k = 0; k < PES; k++) begin : gen_leaf
    assign level_best[0][k]  = pe_best[k];
    assign level_index[0][k] = INDEX_W'(k);
  end

  // lower index wins a tie in the same pass, being the smaller row
  function automatic logic first_wins(input logic a_valid, input score_t a_score,
                                      input pass_t a_pass, input logic b_valid,
                                      input score_t b_score, input pass_t b_pass);
    if (!b_valid) return 1'b1;
    if (!a_valid) return 1'b0;
    if (a_score != b_score) return $signed(a_score) > $signed(b_score);
    return a_pass <= b_pass;
  endfunction

  for (genvar level = 0; level < LEVELS; level++) begin : gen_level
    for (genvar node = 0; node < (PES >> (level + 1)); node++) begin : gen_node
      always_ff @(posedge clk) begin
        if (first_wins(
                level_best[level][2*node].valid,
                level_best[level][2*node].score,
                level_best[level][2*node].pass,
                level_best[level][2*node+1].valid,
                level_best[level][2*node+1].score,
                level_best[level][2*node+1].pass
            )) begin
          level_best[level+1][node]  <= level_best[level][2*node];
          level_index[level+1][node] <= level_index[level][2*node];
        end else begin
          level_best[level+1][node]  <= level_best[level][2*node+1];
          level_index[level+1][node] <= level_index[level][2*node+1];
        end
      end
    end
  end

  assign best       = level_best[LEVELS][0];
  assign best_index = level_index[LEVELS][0];

  // the tree settles LEVELS cycles after the last update
  logic [LEVELS+2:0] settle;
  always_ff @(posedge clk) begin
    if (!rst_n || init || advance_tail) settle <= '0;
    else settle <= {settle[LEVELS+1:0], 1'b1};
  end
  assign best_valid = settle[LEVELS+2];

endmodule
