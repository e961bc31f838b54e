module msw_pe_chk
  import msw_pkg::*;
  import msw_wave_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   advance,
    input mode_e  mode,
    input token_t token_next,
    input token_t token_current,
    input logic   shadow_full,
    input logic   load_shadow,
    input logic   cell_computed,
    input logic   computed,
    input ptr_t   ptr,
    input score_t h_out,
    input score_t edge_h,
    input score_t edge_f,
    input logic   init,
    input logic   started,
    input logic   finished,
    input logic   waiting,
    input logic   load_end,
    input logic   zdrop,
    input logic   row_best_valid
);

  // cell outputs are checked in the cycle after their step, while the job settings still hold
  logic stepped;
  always_ff @(posedge clk) stepped <= rst_n && advance;

  turn_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) (advance && token_next.turn) |-> shadow_full)
  else $error("%m: turn to a pass that was never loaded");

  load_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) load_shadow |-> !shadow_full)
  else $error("%m: shadow written while still holding the next pass");

  computed_in_band :
  assert property (@(posedge clk) disable iff (!rst_n) cell_computed |-> token_current.in_band)
  else $error("%m: computed cell outside the band");

  masked_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) (stepped && !computed) |-> (ptr == '0))
  else $error("%m: pointer on a masked cell");

  zero_only_local :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stepped && computed && mode != MODE_LOCAL) |-> (ptr.src != SRC_ZERO))
  else $error("%m: zero source outside local mode");

  local_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stepped && computed && mode == MODE_LOCAL) |-> !h_out[SCORE_W-1])
  else $error("%m: negative score in local mode");

  // H of a cell is never below its F
  logic edge_h_above;
  logic edge_ordered;
  assign edge_h_above = $signed(edge_h) >= $signed(edge_f);
  assign edge_ordered = (edge_f == SCORE_NEG_INF) || ((edge_h != SCORE_NEG_INF) && edge_h_above);

  edge_f_below_h :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> edge_ordered)
  else $error("%m: edge F above edge H");

  // activity count
  count_after_first_cell :
  assert property (@(posedge clk) disable iff (!rst_n) (finished || waiting) |-> started)
  else $error("%m: activity ended or waiting before the first cell");

  count_ends_once :
  assert property (@(posedge clk) disable iff (!rst_n) (finished && !init) |=> finished)
  else $error("%m: PE counted again after its last cell");

  // row bests: only with Z above 0, two cycles after the step of a row's last band step
  row_best_at_row_end :
  assert property (@(posedge clk) disable iff (!rst_n) row_best_valid |-> (zdrop && $past(
      advance && token_current.last, 2
  )))
  else $error("%m: row best handed away from a row's last band step");

  late_end :
  cover property (@(posedge clk) rst_n && waiting && !finished && load_shadow && load_end);

endmodule
