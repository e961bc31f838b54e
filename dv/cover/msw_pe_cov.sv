module msw_pe_cov
  import msw_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   computed,
    input score_t h_out,
    input logic   row_best_out,
    input score_t row_best_h,
    input logic   stop_at_row,
    input logic   stop_after_row
);

  cov_saturation_floor :
  cover property (@(posedge clk) rst_n && computed && h_out == SCORE_FLOOR);

  // z-drop: a row handed without a computed cell, and the count of a dropped job's last pass
  // ended at the row's last cell or after it, when the drop was learned late
  cov_row_best_empty :
  cover property (@(posedge clk) rst_n && row_best_out && row_best_h == SCORE_NEG_INF);
  cov_stop_at_row_end :
  cover property (@(posedge clk) rst_n && stop_at_row);
  cov_stop_after_row_end :
  cover property (@(posedge clk) rst_n && stop_after_row);

endmodule

bind msw_pe msw_pe_cov u_pe_cov (
    .clk(clk),
    .rst_n(rst_n),
    .computed(computed),
    .h_out(h_out),
    .row_best_out(row_best.valid),
    .row_best_h(row_best.h),
    .stop_at_row(row_done && stop_row && !finished),
    .stop_after_row(stop_row && row_closed && !row_done && !finished)
);

module msw_load_cov
  import msw_pkg::*;
  import msw_wave_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear,
    input mode_e                    mode,
    input matrix_t                  matrix,
    input logic                     load_valid,
    input logic                     load_active,
    input logic                     load_ready,
    input row_load_t                load_data,
    input logic                     writing,
    input row_load_t                row_values,
    input logic                     edge_used,
    input logic      [NIBBLE_W-1:0] query_code,
    input logic      [NIBBLE_W-1:0] edge_code
);

  // a row loads the matrix row of its query base, so a base of N is known by
  // its profile once that row differs from the rows of A, C, G and T
  profile_t n_profile;
  logic     n_distinct;
  logic     loaded;
  logic     n_row;
  logic     all_n;

  always_comb begin
    for (int t = 0; t < NUM_SYMBOLS; t++) n_profile[t] = matrix[BASE_N*NUM_SYMBOLS+t];
    n_distinct = 1'b1;
    for (int b = 0; b < 4; b++) begin
      logic same;
      same = 1'b1;
      for (int t = 0; t < NUM_SYMBOLS; t++) same &= (matrix[b*NUM_SYMBOLS+t] == n_profile[t]);
      if (same) n_distinct = 1'b0;
    end
  end

  assign loaded = rst_n && load_valid && (load_active || load_ready) && load_data.row_valid;
  assign n_row  = n_distinct && load_data.profile == n_profile;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) all_n <= 1'b1;
    else if (loaded && !n_row) all_n <= 1'b0;
  end

  // every row of the query that this core loads is N, up to the query's last
  cov_all_n_local :
  cover property (@(posedge clk)
    loaded && load_data.row_last && all_n && n_row && mode == MODE_LOCAL);

  // bases stored as one of the codes 5 to 15, which read as N
  cov_query_code_high :
  cover property (@(posedge clk) rst_n && writing && row_values.row_valid && query_code > 4'd4);
  cov_target_code_high :
  cover property (@(posedge clk)
    rst_n && writing && edge_used && row_values.edge_col.valid && edge_code > 4'd4);

endmodule

bind msw_pass_load msw_load_cov u_load_cov (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .mode(mode),
    .matrix(matrix),
    .load_valid(load_valid),
    .load_active(load_active),
    .load_ready(load_ready),
    .load_data(load_data),
    .writing(state == LOAD_WRITE && (!load_valid || load_accept)),
    .row_values(row_values),
    .edge_used(!edge_skip),
    .query_code(query_word[query_nibble*msw_pkg::NIBBLE_W+:msw_pkg::NIBBLE_W]),
    .edge_code(edge_second ? edge_words[1][edge_nibble*msw_pkg::NIBBLE_W+:msw_pkg::NIBBLE_W] :
        edge_words[0][edge_nibble*msw_pkg::NIBBLE_W+:msw_pkg::NIBBLE_W])
);

module msw_row_cov
  import msw_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   spill_push,
    input score_t spill_h
);

  // a score held at the floor comes back from the spilled row of the pass before
  cov_floor_across_wrap :
  cover property (@(posedge clk) rst_n && spill_push && spill_h == SCORE_FLOOR);

endmodule

bind msw_row_source msw_row_cov u_row_cov (
    .clk(clk),
    .rst_n(rst_n),
    .spill_push(source == SOURCE_SPILL && push_fire),
    .spill_h(spill_cell.h)
);
