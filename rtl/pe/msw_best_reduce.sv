module msw_best_reduce
  import msw_pkg::*;
  import msw_wave_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         clear,
    input  logic         start,
    input  logic         first_position,
    input  logic         last_position,
    input  mode_e        mode,
    input  logic         score_only,
    input  slot_t        slot,
    input  epoch_t       epoch,
    input  logic         found,
    input  score_t       score,
    input  qlen_t        row,
    input  tlen_t        col,
    input  logic         tb_overflow,
    input  qlen_t        lost_row,
    input  logic         poisoned,
    input  logic         zdrop,
    input  logic         end_found,
    input  score_t       end_score,
    input  qlen_t        end_row,
    input  tlen_t        end_col,
    input  logic         dropped,
    input  qlen_t        drop_row,
    input  logic         reduce_valid,
    input  reduce_flit_t reduce_in,
    output logic         reduce_taken,
    output logic         tx_valid,
    input  logic         tx_ready,
    output reduce_flit_t tx_payload,
    output logic         evt_valid,
    output core_evt_t    evt,
    output logic         walk_start_valid,
    output walk_start_t  walk_start,
    output logic         done
);

  typedef enum logic [2:0] {
    REDUCE_IDLE,
    REDUCE_WAIT,
    REDUCE_MERGE,
    REDUCE_SEND,
    REDUCE_RESULT,
    REDUCE_DONE
  } reduce_state_e;

  reduce_state_e state;
  reduce_flit_t  own;
  reduce_flit_t  merged;

  // the earlier cores hold the smaller rows of a pass, not of the job
  function automatic logic earlier_wins(
      input logic a_found, input score_t a_score, input qlen_t a_row, input tlen_t a_col,
      input logic b_found, input score_t b_score, input qlen_t b_row, input tlen_t b_col);
    if (!b_found) return a_found;
    if (!a_found) return 1'b0;
    if (a_score != b_score) return $signed(a_score) > $signed(b_score);
    if (a_row != b_row) return a_row < b_row;
    return a_col < b_col;
  endfunction

  always_comb begin
    own             = '0;
    own.found       = found;
    own.score       = score;
    own.row         = row;
    own.col         = col;
    own.tb_overflow = tb_overflow;
    own.poisoned    = poisoned;
    own.lost_row    = lost_row;
  end

  // with Z above 0 the end cell comes from the last summary, and a dropped job needs only the
  // rows up to its best cell
  logic   final_found;
  score_t final_score;
  qlen_t  final_row;
  tlen_t  final_col;
  logic   final_overflow;
  logic   final_dropped;
  always_comb begin
    final_found    = merged.found;
    final_score    = merged.score;
    final_row      = merged.row;
    final_col      = merged.col;
    final_overflow = merged.tb_overflow;
    final_dropped  = 1'b0;
    if (zdrop) begin
      final_found   = end_found;
      final_score   = end_score;
      final_row     = end_row;
      final_col     = end_col;
      final_dropped = dropped;
      if (dropped) final_overflow = merged.lost_row <= end_row;
    end
  end

  qlen_t lost_lower;
  assign lost_lower = (reduce_in.lost_row < merged.lost_row) ? reduce_in.lost_row : merged.lost_row;

  logic empty;
  logic unreached;
  assign empty = !final_found || ((mode == MODE_LOCAL) && (final_score == '0));
  assign unreached = final_found && (mode != MODE_LOCAL) && (final_score == SCORE_NEG_INF);
  assign reduce_taken = (state == REDUCE_WAIT) && reduce_valid;
  assign tx_payload = merged;
  assign done = (state == REDUCE_DONE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state            <= REDUCE_IDLE;
      tx_valid         <= 1'b0;
      evt_valid        <= 1'b0;
      walk_start_valid <= 1'b0;
    end else if (clear) begin
      if (tx_ready) tx_valid <= 1'b0;
      state            <= REDUCE_IDLE;
      evt_valid        <= 1'b0;
      walk_start_valid <= 1'b0;
    end else begin
      evt_valid        <= 1'b0;
      walk_start_valid <= 1'b0;
      case (state)
        REDUCE_IDLE: begin
          if (start) begin
            merged <= own;
            state  <= first_position ? (last_position ? REDUCE_RESULT : REDUCE_SEND) : REDUCE_WAIT;
            if (first_position && !last_position) tx_valid <= 1'b1;
          end
        end
        REDUCE_WAIT: begin
          if (reduce_valid) begin
            if (earlier_wins(
                    reduce_in.found,
                    reduce_in.score,
                    reduce_in.row,
                    reduce_in.col,
                    merged.found,
                    merged.score,
                    merged.row,
                    merged.col
                )) begin
              merged <= reduce_in;
            end
            merged.tb_overflow <= reduce_in.tb_overflow || merged.tb_overflow;
            merged.poisoned    <= reduce_in.poisoned || merged.poisoned;
            merged.lost_row    <= lost_lower;
            state <= REDUCE_MERGE;
          end
        end
        REDUCE_MERGE: begin
          state <= last_position ? REDUCE_RESULT : REDUCE_SEND;
          if (!last_position) tx_valid <= 1'b1;
        end
        REDUCE_SEND: begin
          if (tx_ready) begin
            tx_valid <= 1'b0;
            state    <= REDUCE_DONE;
          end
        end
        REDUCE_RESULT: begin
          evt_valid <= 1'b1;
          walk_start_valid <= !score_only && !final_overflow && !empty && !unreached;
          state <= REDUCE_DONE;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == REDUCE_RESULT) begin
      evt                <= '0;
      evt.kind           <= CORE_EVT_RESULT;
      evt.slot           <= slot;
      evt.epoch          <= epoch;
      evt.score          <= empty ? '0 : final_score;
      evt.query_end      <= empty ? '0 : final_row + 1'b1;
      evt.target_end     <= empty ? '0 : final_col + 1'b1;
      evt.tb_overflow    <= final_overflow;
      evt.poisoned       <= merged.poisoned;
      evt.dropped        <= final_dropped;
      evt.drop_row       <= final_dropped ? drop_row : '0;
      walk_start.slot    <= slot;
      walk_start.epoch   <= epoch;
      walk_start.score   <= final_score;
      walk_start.end_row <= final_row;
      walk_start.end_col <= final_col;
      walk_start.dropped <= final_dropped;
    end
  end

endmodule
