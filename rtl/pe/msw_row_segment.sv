module msw_row_segment
  import msw_pkg::*;
  import msw_wave_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       clear,
    input  logic                                       adaptive,
    input  tlen_t                                      target_len,
    input  band_width_t                                band_width,
    input  logic                      [           4:0] rows_log2,
    input  pass_t                                      passes,
    input  score_t                                     column_pass_h,
    input  logic                      [   SCORE_W+1:0] column_pass_step,
    input  logic                                       target_ready,
    input  logic                      [           9:0] target_words,
    output pass_t                                      band_pass,
    output pass_t                                      fetch_pass,
    input  logic                                       fetch_known,
    input  band_off_t                                  fetch_lo,
    input  logic signed               [BAND_SHIFT_W:0] fetch_shift,
    input  logic                                       band_known,
    input  band_off_t                                  band_lo,
    input  logic signed               [BAND_SHIFT_W:0] band_shift,
    output score_t                                     edge_h,
    output score_t                                     edge_f,
    output pass_t                                      edge_pass,
           msw_row_segment_if.planner                  seg
);

  typedef enum logic [2:0] {
    SEG_SETUP,
    SEG_PLAN,
    SEG_LEFT,
    SEG_SKIP,
    SEG_CELLS,
    SEG_EDGE,
    SEG_RIGHT,
    SEG_DONE
  } segment_e;

  typedef enum logic [2:0] {
    FETCH_SETUP,
    FETCH_PLAN,
    FETCH_LEFT,
    FETCH_SPILL,
    FETCH_RIGHT,
    FETCH_DONE
  } fetch_e;

  segment_e                     segment;
  fetch_e                       fetch;
  logic signed [BAND_SHIFT_W:0] pass_shift;
  col_t                         pass_col;
  band_width_t                  left_count;
  band_width_t                  right_count;
  logic        [          21:0] row_length;
  band_width_t                  segment_left;
  col_t                         generate_col;
  col_t                         generate_last;
  col_t                         right_first;
  col_t                         right_last;
  logic        [           8:0] fetch_word;
  logic        [           8:0] fetch_word_last;
  logic        [           8:0] right_word_first;
  logic        [           8:0] right_word_last;
  logic                         right_has_words;
  logic                         fetch_target;
  logic                         fetch_landed;
  score_t                       boundary_band_h;
  wave_cell_t                   band_cell;
  logic                         band_push;
  logic                         band_response_pop;
  logic                         cell_taken;
  logic                         generate_needs_word;
  logic                         generating;
  logic                         unused_band_lo_bit;
  logic                         fetch_any;
  pass_t                        fetch_pass_count;
  logic signed [BAND_SHIFT_W:0] plan_shift;
  col_t                         plan_col;
  col_t                         plan_left_first;
  col_t                         plan_left_last;
  col_t                         plan_last_base;
  col_t                         plan_right_first;
  col_t                         plan_right_last;
  logic        [          21:0] plan_length;
  logic                         skip_fire;
  logic        [           3:0] skip_take;
  logic        [           3:0] skip_room;
  logic                         skip_word_end;
  logic        [           5:0] last_base_nibble;
  logic                         last_base_any;
  logic                         last_base_wait;
  sbuf_data_t                   last_base_word;
  pass_t                        band_pass_count;
  col_t                         left_last_valid;

  // spill side of the row source
  logic                         idle;
  logic                         spilling;
  logic                         request_fire;
  logic        [          21:0] spill_request_high;
  logic        [          21:0] spill_request_row_end;
  logic        [          21:0] spill_consume;
  logic        [          21:0] spill_consume_row_end;
  logic        [           2:0] spill_lane;
  spill_cell_t                  spill_cell;
  logic                         spill_last_in_word;
  logic                         response_valid;
  sbuf_data_t                   response_data;
  logic                         push_ready;
  assign idle = seg.idle;
  assign spilling = seg.spilling;
  assign request_fire = seg.request_fire;
  assign spill_request_high = seg.spill_request_high;
  assign spill_request_row_end = seg.spill_request_row_end;
  assign spill_consume = seg.spill_consume;
  assign spill_consume_row_end = seg.spill_consume_row_end;
  assign spill_lane = seg.spill_lane;
  assign spill_cell = seg.spill_cell;
  assign spill_last_in_word = seg.spill_last_in_word;
  assign response_valid = seg.response_valid;
  assign response_data = seg.response_data;
  assign push_ready = seg.push_ready;

  // reads and elements for the row source
  assign seg.fetch_plan = (fetch == FETCH_PLAN);
  assign seg.fetch_spill = (fetch == FETCH_SPILL);
  assign seg.fetch_target = fetch_target;
  assign seg.fetch_landed = fetch_landed;
  assign seg.fetch_word = fetch_word;
  assign seg.plan_length = plan_length;
  assign seg.segment_plan = (segment == SEG_PLAN);
  assign seg.row_length = row_length;
  assign seg.band_cell = band_cell;
  assign seg.band_push = band_push;
  assign seg.band_response_pop = band_response_pop;
  assign seg.cell_taken = cell_taken;
  assign seg.skip_fire = skip_fire;
  assign seg.skip_take = skip_take;
  assign seg.generating = generating;
  assign seg.generate_needs_word = generate_needs_word;
  assign seg.generate_lane = generate_col[5:3];

  // adaptive passes: the row above at its own offset. Element e of pass q is band step e + shift
  // of the spill row, so a right shift skips the row's first cells and a left shift reads one
  // cell past the band into PE 0's edge. Elements outside the row above's band are generated,
  // with their target bases read from the window.
  assign band_pass = pass_t'(band_pass_count);
  assign unused_band_lo_bit = band_lo[BAND_OFF_W-1] ^ fetch_lo[BAND_OFF_W-1];

  // valid columns of a generated run and the target words that hold them
  function automatic col_t first_valid(input col_t first);
    return (first < 0) ? '0 : first;
  endfunction

  function automatic col_t last_valid(input col_t last, input tlen_t length);
    return (last >= $signed({1'b0, length})) ? $signed({1'b0, length}) - 1 : last;
  endfunction

  function automatic score_t column_step(input score_t value, input logic [SCORE_W+1:0] amount);
    logic signed [SCORE_W+2:0] wide;
    wide = $signed({{3{value[SCORE_W-1]}}, value}) - $signed({1'b0, amount});
    if (wide < $signed({{3{1'b1}}, SCORE_FLOOR})) return SCORE_FLOOR;
    return wide[SCORE_W-1:0];
  endfunction

  assign fetch_target = (fetch == FETCH_LEFT || fetch == FETCH_RIGHT) && fetch_any;
  assign fetch_pass = fetch_pass_count;

  // the reads of a pass run ahead of its elements, from a plan of their own
  assign plan_length = (plan_shift < 0) ? 22'(band_width) - 22'(-plan_shift) + 1'b1 :
      22'(band_width);
  assign plan_left_first = first_valid(plan_col);
  assign plan_left_last = last_valid(plan_col - col_t'(plan_shift) - 1, target_len);
  assign plan_last_base = plan_col + col_t'(band_width) - 1 - col_t'(plan_shift);
  assign plan_right_first = first_valid(plan_col + col_t'(band_width) - col_t'(plan_shift));
  assign plan_right_last = last_valid(plan_col + col_t'(band_width) - 1, target_len);
  assign row_length = (pass_shift < 0) ? 22'(band_width) - 22'(-pass_shift) + 1'b1 :
      22'(band_width);

  // the spill row's last cell holds no base for the column after it, so after a right shift the
  // element it feeds takes that base from the window, read ahead of the row
  col_t last_base_plan;
  logic last_base_valid;
  assign last_base_plan = pass_col + col_t'(band_width) - 1 - col_t'(pass_shift);
  assign last_base_valid = (pass_shift > 0) && (last_base_plan >= 0) && (last_base_plan < $signed(
      {1'b0, target_len}
  ));
  assign left_last_valid = last_valid(pass_col - col_t'(pass_shift) - 1, target_len);
  assign fetch_landed = target_ready || ({1'b0, fetch_word} < target_words);
  assign generating = (segment == SEG_LEFT) || (segment == SEG_RIGHT);
  assign generate_needs_word = (generate_col >= 0) && (generate_col <= generate_last);

  always_comb begin
    band_cell         = '0;
    band_push         = 1'b0;
    band_response_pop = 1'b0;
    cell_taken        = 1'b0;
    band_cell.f       = SCORE_NEG_INF;
    band_cell.h       = SCORE_NEG_INF;
    band_cell.base    = BASE_N;
    if (generating && segment_left != '0) begin
      if (generate_col == 0) band_cell.h = boundary_band_h;
      if (generate_needs_word) band_cell.base = wave_nibble(response_data, generate_col[5:0]);
      band_push = !generate_needs_word || response_valid;
      band_response_pop = band_push && push_ready && generate_needs_word &&
          ((generate_col[5:0] == 6'd63) || (generate_col == generate_last));
    end else if (segment == SEG_LEFT && last_base_wait) begin
      band_response_pop = response_valid;
    end else if (segment == SEG_CELLS && segment_left != '0) begin
      band_cell.h = spill_cell.h;
      band_cell.base = spill_cell.base;
      if (pass_shift > 0 && segment_left == band_width_t'(1)) begin
        band_cell.base = last_base_any ? wave_nibble(last_base_word, last_base_nibble) : BASE_N;
      end
      if ((spill_cell.diff != SPILL_DIFF_NO_F) && (spill_cell.h != SCORE_NEG_INF))
        band_cell.f = spill_cell.h - score_t'(spill_cell.diff);
      band_push = response_valid;
      cell_taken = band_push && push_ready;
      band_response_pop = cell_taken && spill_last_in_word;
    end else if (segment == SEG_SKIP && segment_left != '0) begin
      band_response_pop = response_valid && skip_word_end;
    end else if (segment == SEG_EDGE) begin
      cell_taken = response_valid;
      band_response_pop = cell_taken && spill_last_in_word;
    end
  end

  // skipped cells go a word at a time, so a right shift does not drain the element queue
  assign skip_room = 4'd8 - {1'b0, spill_lane};
  assign skip_take = (segment_left < band_width_t'(skip_room)) ? 4'(segment_left) : skip_room;
  assign skip_word_end = ({1'b0, spill_lane} + skip_take == 4'd8) ||
      (spill_consume + 22'(skip_take) - 1'b1 == spill_consume_row_end);
  assign skip_fire = (segment == SEG_SKIP) && (segment_left != '0) && response_valid;

  // cell past the row above's band, with its pass number
  logic   edge_stage;
  score_t edge_stage_h;
  score_t edge_stage_f;
  score_t spill_f;
  assign spill_f = ((spill_cell.diff == SPILL_DIFF_NO_F) || (spill_cell.h == SCORE_NEG_INF)) ?
      SCORE_NEG_INF : spill_cell.h - score_t'(spill_cell.diff);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) edge_stage <= 1'b0;
    else edge_stage <= adaptive && spilling && segment == SEG_EDGE && cell_taken;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      segment          <= SEG_SETUP;
      fetch            <= FETCH_SETUP;
      fetch_pass_count <= pass_t'(1);
      band_pass_count  <= pass_t'(1);
      edge_pass        <= '0;
    end else if (adaptive && spilling) begin
      case (segment)
        SEG_SETUP: begin
          if (band_pass_count >= passes) segment <= SEG_DONE;
          else if (band_known) segment <= SEG_PLAN;
        end
        SEG_PLAN: begin
          segment <= SEG_LEFT;
        end
        SEG_LEFT: begin
          if (segment_left == '0 && (!last_base_wait || response_valid)) segment <= SEG_SKIP;
        end
        SEG_SKIP: begin
          if (segment_left == '0) segment <= SEG_CELLS;
        end
        SEG_CELLS: begin
          if (segment_left == '0) begin
            if (left_count != '0) begin
              segment <= SEG_EDGE;
            end else begin
              segment   <= SEG_RIGHT;
              edge_pass <= band_pass_count;
            end
          end
        end
        SEG_EDGE: begin
          if (cell_taken) segment <= SEG_RIGHT;
        end
        SEG_RIGHT: begin
          if (segment_left == '0) begin
            segment         <= SEG_SETUP;
            band_pass_count <= band_pass_count + 1'b1;
          end
        end
        default: ;
      endcase

      if (edge_stage) edge_pass <= band_pass_count;

      // requests in the order the elements take them
      case (fetch)
        FETCH_SETUP: begin
          if (fetch_pass_count >= passes) fetch <= FETCH_DONE;
          else if (fetch_known) fetch <= FETCH_PLAN;
        end
        FETCH_PLAN: fetch <= FETCH_LEFT;
        FETCH_LEFT: begin
          if (!fetch_any) fetch <= FETCH_SPILL;
          else if (request_fire && fetch_word == fetch_word_last) fetch <= FETCH_SPILL;
        end
        FETCH_SPILL: begin
          if (request_fire && spill_request_high == spill_request_row_end) fetch <= FETCH_RIGHT;
        end
        FETCH_RIGHT: begin
          if (!fetch_any || (request_fire && fetch_word == fetch_word_last)) begin
            fetch            <= FETCH_SETUP;
            fetch_pass_count <= fetch_pass_count + 1'b1;
          end
        end
        default:    ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fetch == FETCH_SETUP) begin
      plan_shift <= fetch_shift;
      plan_col   <= (col_t'(fetch_pass_count) <<< rows_log2) + col_t'(fetch_lo);
    end
    if (fetch == FETCH_PLAN) begin
      fetch_word <= (plan_shift > 0) ? plan_last_base[14:6] : plan_left_first[14:6];
      fetch_word_last <= (plan_shift > 0) ? plan_last_base[14:6] : plan_left_last[14:6];
      fetch_any <= (plan_shift < 0) ? (plan_left_first <= plan_left_last) :
          ((plan_shift > 0) && (plan_last_base >= 0) &&
           (plan_last_base < $signed(
          {1'b0, target_len}
      )));
      right_word_first <= plan_right_first[14:6];
      right_word_last <= plan_right_last[14:6];
      right_has_words <= (plan_shift > 0) && (plan_right_first <= plan_right_last);
    end
    if (request_fire && (fetch == FETCH_LEFT || fetch == FETCH_RIGHT)) begin
      fetch_word <= fetch_word + 1'b1;
    end
    if (fetch == FETCH_SPILL && request_fire && spill_request_high == spill_request_row_end) begin
      fetch_word      <= right_word_first;
      fetch_word_last <= right_word_last;
      fetch_any       <= right_has_words;
    end

    if (segment == SEG_SETUP) begin
      pass_shift <= band_shift;
      pass_col   <= (col_t'(band_pass_count) <<< rows_log2) + col_t'(band_lo);
    end

    // counts and target words of the pass
    if (segment == SEG_PLAN) begin
      left_count <= (pass_shift < 0) ? -band_width_t'(pass_shift) : '0;
      right_count <= (pass_shift > 0) ? band_width_t'(pass_shift) : '0;
      generate_col <= pass_col;
      generate_last <= left_last_valid;
      right_first <= pass_col + col_t'(band_width) - col_t'(pass_shift);
      right_last <= pass_col + col_t'(band_width) - 1;
      segment_left <= (pass_shift < 0) ? -band_width_t'(pass_shift) : '0;
      last_base_nibble <= last_base_plan[5:0];
      last_base_any <= last_base_valid;
    end else begin
      if (band_push && push_ready && generating) begin
        segment_left <= segment_left - 1'b1;
        generate_col <= generate_col + 1'b1;
      end
      if (cell_taken && segment != SEG_EDGE) segment_left <= segment_left - 1'b1;
      if (skip_fire) segment_left <= segment_left - band_width_t'(skip_take);
      if (segment == SEG_LEFT && segment_left == '0 && (!last_base_wait || response_valid))
        segment_left <= right_count;
      if (segment == SEG_SKIP && segment_left == '0) begin
        segment_left <= band_width - left_count - right_count;
      end
      if ((segment == SEG_CELLS && segment_left == '0 && left_count == '0) ||
          (segment == SEG_EDGE && cell_taken)) begin
        segment_left  <= right_count;
        generate_col  <= right_first;
        generate_last <= last_valid(right_last, target_len);
      end
    end

    if (segment == SEG_PLAN) last_base_wait <= last_base_valid;
    else if (segment == SEG_LEFT && last_base_wait && response_valid) last_base_wait <= 1'b0;
    if (segment == SEG_LEFT && last_base_wait && response_valid) last_base_word <= response_data;

    if (segment == SEG_CELLS && segment_left == '0 && left_count == '0) begin
      edge_h <= SCORE_NEG_INF;
      edge_f <= SCORE_NEG_INF;
    end
    if (segment == SEG_EDGE && cell_taken) begin
      edge_stage_h <= spill_cell.h;
      edge_stage_f <= spill_f;
    end
    if (edge_stage) begin
      edge_h <= edge_stage_h;
      edge_f <= edge_stage_f;
    end

    if (idle) boundary_band_h <= column_pass_h;
    else if (segment == SEG_RIGHT && segment_left == '0)
      boundary_band_h <= column_step(boundary_band_h, column_pass_step);
  end

endmodule
