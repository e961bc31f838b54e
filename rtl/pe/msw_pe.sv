module msw_pe
  import msw_pkg::*;
  import msw_wave_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         advance,
    input  logic         init,
    input  token_t       init_next,
    input  token_t       init_current,
    input  band_width_t  init_step,
    input  mode_e        mode,
    input  logic         zdrop,
    input  penalty_sum_t gap_open_extend,
    input  penalty_t     gap_extend,
    input  score_t       up_h,
    input  score_t       up_f,
    input  wave_col_t    up_col,
    input  token_t       up_token,
    input  score_t       edge_h,
    input  score_t       edge_f,
    input  logic         load_shadow,
    input  logic         load_active,
    input  row_load_t    load_data,
    output logic         shadow_free,
    output score_t       h_out,
    output score_t       f_out,
    output wave_col_t    col_out,
    output token_t       token_out,
    output ptr_t         ptr,
    output logic         computed,
    output logic         step_computed,
    output pe_best_t     best,
    output row_best_t    row_best,
    input  logic         stop,
    input  logic         stop_pass,
    input  logic         stop_all,
    output logic         active
);

  logic local_mode;
  logic semi_mode;
  logic global_mode;
  assign local_mode  = (mode == MODE_LOCAL);
  assign semi_mode   = (mode == MODE_SEMI);
  assign global_mode = (mode == MODE_GLOBAL);

  // pass values, active and shadow
  row_load_t   row_active;
  row_load_t   row_shadow;
  logic        shadow_full;
  pass_t       pass_count;

  // schedule
  token_t      token_next;
  token_t      token_current;

  // cell state
  score_t      diag_sum;
  score_t      h_left;
  score_t      e_left;
  score_t      f_open_edge;
  score_t      f_extend_edge;
  wave_col_t   col_current;
  logic        cell_computed;
  band_width_t step_count;

  assign token_out     = token_current;
  assign step_computed = cell_computed;
  assign col_out       = col_current;
  assign shadow_free   = !shadow_full;

  // values of the coming step, shadow during a turnover
  profile_t  profile_next;
  wave_col_t edge_next;
  score_t    column_h_next;
  logic      row_valid_next;
  wave_col_t col_next;
  subst_t    subst_next;
  score_t    diag_next;
  logic      computed_next;

  assign profile_next   = token_next.turn ? row_shadow.profile : row_active.profile;
  assign edge_next      = token_next.turn ? row_shadow.edge_col : row_active.edge_col;
  assign column_h_next  = token_next.turn ? row_shadow.column_h : row_active.column_h;
  assign row_valid_next = token_next.turn ? row_shadow.row_valid : row_active.row_valid;
  assign col_next       = token_next.last ? edge_next : up_col;
  always_comb begin
    case (col_next.base)
      BASE_A:  subst_next = profile_next[BASE_A];
      BASE_C:  subst_next = profile_next[BASE_C];
      BASE_G:  subst_next = profile_next[BASE_G];
      BASE_T:  subst_next = profile_next[BASE_T];
      default: subst_next = profile_next[BASE_N];
    endcase
  end
  assign diag_next     = wave_add(up_h, subst_next);
  assign computed_next = token_next.in_band && row_valid_next && col_next.valid;

  // candidates
  score_t h_open;
  score_t e_extend;
  score_t f_open;
  score_t f_extend;
  assign h_open   = wave_sub(h_left, gap_open_extend);
  assign e_extend = wave_sub(e_left, {1'b0, gap_extend});
  assign f_open   = token_current.last ? f_open_edge : wave_sub(up_h, gap_open_extend);
  assign f_extend = token_current.last ? f_extend_edge : wave_sub(up_f, {1'b0, gap_extend});

  // comparisons, all in parallel
  logic d_ge_ho;
  logic d_ge_ee;
  logic d_ge_fo;
  logic d_ge_fe;
  logic ho_ge_ee;
  logic ho_ge_fo;
  logic ho_ge_fe;
  logic ee_ge_fo;
  logic ee_ge_fe;
  logic fo_ge_fe;
  assign d_ge_ho  = $signed(diag_sum) >= $signed(h_open);
  assign d_ge_ee  = $signed(diag_sum) >= $signed(e_extend);
  assign d_ge_fo  = $signed(diag_sum) >= $signed(f_open);
  assign d_ge_fe  = $signed(diag_sum) >= $signed(f_extend);
  assign ho_ge_ee = $signed(h_open) >= $signed(e_extend);
  assign ho_ge_fo = $signed(h_open) >= $signed(f_open);
  assign ho_ge_fe = $signed(h_open) >= $signed(f_extend);
  assign ee_ge_fo = $signed(e_extend) >= $signed(f_open);
  assign ee_ge_fe = $signed(e_extend) >= $signed(f_extend);
  assign fo_ge_fe = $signed(f_open) >= $signed(f_extend);

  logic d_pos;
  logic ho_pos;
  logic ee_pos;
  logic fo_pos;
  logic fe_pos;
  assign d_pos  = !diag_sum[SCORE_W-1] && (diag_sum != '0);
  assign ho_pos = !h_open[SCORE_W-1] && (h_open != '0);
  assign ee_pos = !e_extend[SCORE_W-1] && (e_extend != '0);
  assign fo_pos = !f_open[SCORE_W-1] && (f_open != '0);
  assign fe_pos = !f_extend[SCORE_W-1] && (f_extend != '0);

  // winner with the tie order diag, E, F and open before extend
  logic e_ge_f;
  logic diag_wins;
  logic e_wins;
  logic winner_pos;
  logic zero_wins;
  assign e_ge_f = ho_ge_ee ? (ho_ge_fo && ho_ge_fe) : (ee_ge_fo && ee_ge_fe);
  assign diag_wins = d_ge_ho && d_ge_ee && d_ge_fo && d_ge_fe;
  assign e_wins = !diag_wins && e_ge_f;
  assign winner_pos = diag_wins ? d_pos :
                      e_wins ? (ho_ge_ee ? ho_pos : ee_pos) : (fo_ge_fe ? fo_pos : fe_pos);
  assign zero_wins = local_mode && !winner_pos;

  logic sel_diag;
  logic sel_ho;
  logic sel_ee;
  logic sel_fo;
  logic sel_fe;
  logic sel_column;
  logic sel_neg_inf;
  logic boundary_cell;
  assign boundary_cell = token_current.in_band && row_active.row_valid && col_current.minus1;
  assign sel_diag      = cell_computed && !zero_wins && diag_wins;
  assign sel_ho        = cell_computed && !zero_wins && e_wins && ho_ge_ee;
  assign sel_ee        = cell_computed && !zero_wins && e_wins && !ho_ge_ee;
  assign sel_fo        = cell_computed && !zero_wins && !diag_wins && !e_ge_f && fo_ge_fe;
  assign sel_fe        = cell_computed && !zero_wins && !diag_wins && !e_ge_f && !fo_ge_fe;
  assign sel_column    = !cell_computed && boundary_cell;
  assign sel_neg_inf   = !cell_computed && !boundary_cell;

  score_t h_new;
  score_t e_new;
  score_t f_new;
  ptr_t   ptr_new;
  assign h_new = ({SCORE_W{sel_diag}} & diag_sum) | ({SCORE_W{sel_ho}} & h_open) |
                 ({SCORE_W{sel_ee}} & e_extend) | ({SCORE_W{sel_fo}} & f_open) |
                 ({SCORE_W{sel_fe}} & f_extend) | ({SCORE_W{sel_column}} & row_active.column_h) |
                 ({SCORE_W{sel_neg_inf}} & SCORE_NEG_INF);
  assign e_new = !cell_computed ? SCORE_NEG_INF : (ho_ge_ee ? h_open : e_extend);
  assign f_new = !cell_computed ? SCORE_NEG_INF : (fo_ge_fe ? f_open : f_extend);

  always_comb begin
    ptr_new = '0;
    if (cell_computed) begin
      ptr_new.e_ext = !ho_ge_ee;
      ptr_new.f_ext = !fo_ge_fe;
      if (zero_wins) ptr_new.src = SRC_ZERO;
      else if (diag_wins) ptr_new.src = SRC_DIAG;
      else if (e_wins) ptr_new.src = SRC_E;
      else ptr_new.src = SRC_F;
    end
  end

  // left values of the first band step
  score_t h_first;
  assign h_first = col_next.zero ? column_h_next : SCORE_NEG_INF;

  // schedule and control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_next    <= '0;
      token_current <= '0;
      cell_computed <= 1'b0;
      computed      <= 1'b0;
      ptr           <= '0;
      shadow_full   <= 1'b0;
      pass_count    <= '0;
    end else if (init) begin
      token_next    <= init_next;
      token_current <= init_current;
      cell_computed <= 1'b0;
      computed      <= 1'b0;
      ptr           <= '0;
      shadow_full   <= 1'b0;
      pass_count    <= '0;
    end else begin
      if (advance) begin
        token_next    <= up_token;
        token_current <= token_next;
        cell_computed <= computed_next;
        computed      <= cell_computed;
        ptr           <= ptr_new;
        if (token_next.turn) pass_count <= pass_count + 1'b1;
      end
      if (load_shadow) shadow_full <= 1'b1;
      else if (advance && token_next.turn) shadow_full <= 1'b0;
    end
  end

  // pass values
  always_ff @(posedge clk) begin
    if (load_shadow) row_shadow <= load_data;
    if (load_active) row_active <= load_data;
    else if (advance && token_next.turn) row_active <= row_shadow;
  end

  // datapath
  always_ff @(posedge clk) begin
    if (init) begin
      h_out         <= SCORE_NEG_INF;
      f_out         <= SCORE_NEG_INF;
      h_left        <= SCORE_NEG_INF;
      e_left        <= SCORE_NEG_INF;
      diag_sum      <= SCORE_NEG_INF;
      f_open_edge   <= SCORE_NEG_INF;
      f_extend_edge <= SCORE_NEG_INF;
      col_current   <= '0;
      step_count    <= init_step;
    end else if (advance) begin
      h_out         <= h_new;
      f_out         <= f_new;
      h_left        <= token_next.first ? h_first : h_new;
      e_left        <= token_next.first ? SCORE_NEG_INF : e_new;
      diag_sum      <= diag_next;
      f_open_edge   <= wave_sub(edge_h, gap_open_extend);
      f_extend_edge <= wave_sub(edge_f, {1'b0, gap_extend});
      col_current   <= col_next;
      step_count    <= token_next.first ? '0 : step_count + 1'b1;
    end
  end

  // best cell, compared one cycle after the cell. with Z above 0 the tracker restarts at the
  // first band step of every row and hands the row's best after its last band step.
  logic        candidate;
  logic        candidate_first;
  logic        candidate_last;
  logic        candidate_corner;
  logic        row_ended;
  pass_t       candidate_pass;
  band_width_t candidate_step;
  logic        candidate_new;
  logic        better;
  logic        take;
  assign candidate_new = cell_computed && (zdrop || local_mode ||
      (row_active.row_last && (semi_mode || (global_mode && col_current.last))));
  assign better = $signed(h_out) > $signed(best.score);
  assign take = candidate && (!best.valid || candidate_first || better);

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      candidate        <= 1'b0;
      candidate_first  <= 1'b0;
      candidate_last   <= 1'b0;
      candidate_corner <= 1'b0;
      row_ended        <= 1'b0;
      best.valid       <= 1'b0;
    end else begin
      candidate <= advance && candidate_new;
      candidate_first <= advance && zdrop && token_current.first;
      candidate_last <= advance && zdrop && token_current.last;
      candidate_corner <= advance && zdrop && global_mode && cell_computed &&
          row_active.row_last && col_current.last;
      row_ended <= candidate_last;
      if (take) best.valid <= 1'b1;
      else if (candidate_first) best.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      candidate_pass <= pass_count;
      candidate_step <= step_count;
    end
    if (take) begin
      best.score <= h_out;
      best.pass  <= candidate_pass;
      best.step  <= candidate_step;
    end
  end

  // H of cell (Nq-1, Nt-1) in global mode, latched without a comparison
  score_t corner_h;
  always_ff @(posedge clk) begin
    if (init) corner_h <= SCORE_NEG_INF;
    else if (candidate_corner) corner_h <= h_out;
  end

  // the row best sits in the tracker for the cycle after the row's last compare
  assign row_best.valid = row_ended;
  assign row_best.h     = best.valid ? best.score : SCORE_NEG_INF;
  assign row_best.step  = best.step;
  assign row_best.end_h = corner_h;

  // first to last cell of the job. an adaptive row's flags of the next pass arrive with the
  // shadow, which can be after the row's last cell, so the PE waits counted until they say
  // whether a later row has a cell.
  logic started;
  logic finished;
  logic waiting;
  logic row_done;
  logic row_closed;
  logic stop_row;
  logic next_loaded;
  logic next_cells;
  logic next_end;
  logic unused_active_flags;
  assign unused_active_flags = row_active.row_cells ^ row_active.row_end;
  assign row_done    = advance && cell_computed && (token_current.last || col_current.last);
  assign next_loaded = shadow_full || load_shadow;
  assign next_cells  = shadow_full ? row_shadow.row_cells : load_data.row_cells;
  assign next_end    = shadow_full ? row_shadow.row_end : load_data.row_end;

  // a dropped job's last pass ends the count at the row's last cell, or at once when the drop
  // is learned after it. the PE is then in that pass or the one before, so one bit tells them
  // apart.
  assign stop_row    = stop && (pass_count[0] == stop_pass);

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      started    <= 1'b0;
      finished   <= 1'b0;
      waiting    <= 1'b0;
      row_closed <= 1'b0;
    end else begin
      if (advance && token_next.turn) row_closed <= 1'b0;
      else if (row_done) row_closed <= 1'b1;
      if (advance && cell_computed) begin
        started <= 1'b1;
        waiting <= 1'b0;
      end
      if (row_done) begin
        if (row_active.row_final || stop_row || (next_loaded && next_end)) finished <= 1'b1;
        else if (!next_loaded || !next_cells) waiting <= 1'b1;
      end else if (waiting && load_shadow) begin
        if (load_data.row_end) finished <= 1'b1;
        else if (load_data.row_cells) waiting <= 1'b0;
      end
      if ((stop_row && row_closed) || (stop_all && started)) finished <= 1'b1;
    end
  end
  assign active = (cell_computed || started) && !finished;

endmodule
