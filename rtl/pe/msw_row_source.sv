module msw_row_source
  import msw_pkg::*;
  import msw_wave_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          enable,
    input  logic                          first_core,
    input  mode_e                         mode,
    input  penalty_t                      gap_extend,
    input  tlen_t                         target_len,
    input  sbuf_addr_t                    region_base,
    input  col_t                          boundary_col,
    input  band_width_t                   boundary_count,
    input  score_t                        boundary_gap_h,
    input  logic         [          21:0] spill_total,
    input  band_width_t                   band_width,
    input  band_width_t                   ring_first_step,
    input  logic                          adaptive,
    input  logic         [           4:0] rows_log2,
    input  pass_t                         passes,
    input  score_t                        column_pass_h,
    input  logic         [   SCORE_W+1:0] column_pass_step,
    output pass_t                         band_pass,
    output pass_t                         fetch_pass,
    input  logic                          fetch_known,
    input  band_off_t                     fetch_lo,
    input  logic signed  [BAND_SHIFT_W:0] fetch_shift,
    input  logic                          band_known,
    input  band_off_t                     band_lo,
    input  logic signed  [BAND_SHIFT_W:0] band_shift,
    output score_t                        edge_h,
    output score_t                        edge_f,
    output pass_t                         edge_pass,
    input  logic                          target_ready,
    input  logic         [           9:0] target_words,
    input  spill_count_t                  spill_commit,
    output logic                          rd_req_valid,
    input  logic                          rd_req_ready,
    output sbuf_addr_t                    rd_req_addr,
    input  logic                          rd_rsp_valid,
    input  sbuf_data_t                    rd_rsp_data,
    input  sbuf_lanes_t                   rd_rsp_poison,
    input  logic                          ring_valid,
    output logic                          ring_ready,
    input  row_flit_t                     ring_row,
    input  logic                          advance,
    input  logic                          pop,
    input  col_t                          pop_col,
    output logic         [           4:0] level,
    output logic                          arriving,
    output score_t                        head_h,
    output score_t                        head_f,
    output wave_col_t                     head_col,
    output logic                          poisoned
);

  localparam int ELEMENT_DEPTH = 16;
  localparam int RESPONSE_DEPTH = 4;

  typedef enum logic [1:0] {
    SOURCE_IDLE,
    SOURCE_BOUNDARY,
    SOURCE_SPILL,
    SOURCE_RING
  } source_e;

  source_e source;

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

  segment_e                                  segment;
  fetch_e                                    fetch;
  logic signed [             BAND_SHIFT_W:0] pass_shift;
  col_t                                      pass_col;
  band_width_t                               left_count;
  band_width_t                               right_count;
  logic        [                       21:0] row_length;
  band_width_t                               segment_left;
  col_t                                      generate_col;
  col_t                                      generate_last;
  col_t                                      right_first;
  col_t                                      right_last;
  logic        [                        8:0] fetch_word;
  logic        [                        8:0] fetch_word_last;
  logic        [                        8:0] right_word_first;
  logic        [                        8:0] right_word_last;
  logic                                      right_has_words;
  logic                                      fetch_target;
  logic                                      fetch_landed;
  score_t                                    boundary_band_h;
  wave_cell_t                                band_cell;
  logic                                      band_push;
  logic                                      band_response_pop;
  logic                                      cell_taken;
  logic                                      generate_needs_word;
  logic                                      generating;
  logic                                      unused_band_lo_bit;
  logic                                      fetch_any;
  pass_t                                     fetch_pass_count;
  logic signed [             BAND_SHIFT_W:0] plan_shift;
  col_t                                      plan_col;
  col_t                                      plan_left_first;
  col_t                                      plan_left_last;
  col_t                                      plan_last_base;
  col_t                                      plan_right_first;
  col_t                                      plan_right_last;
  logic        [                       21:0] plan_length;
  logic                                      skip_fire;
  logic        [                        3:0] skip_take;
  logic        [                        3:0] skip_room;
  logic                                      skip_word_end;
  logic        [                        5:0] last_base_nibble;
  logic                                      last_base_any;
  logic                                      last_base_wait;
  sbuf_data_t                                last_base_word;
  pass_t                                     band_pass_count;
  col_t                                      left_last_valid;

  logic                                      push_valid;
  logic                                      push_ready;
  wave_cell_t                                push_cell;

  // element queue in front of PE 0
  wave_cell_t                                element_head;
  logic                                      unused_element_valid;
  logic        [$clog2(ELEMENT_DEPTH+1)-1:0] element_level;

  msw_fifo #(
      .WIDTH($bits(wave_cell_t)),
      .DEPTH(ELEMENT_DEPTH)
  ) u_elements (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_cell),
      .out_valid(unused_element_valid),
      .out_ready(advance && pop),
      .out_data (element_head),
      .level    (element_level)
  );
  assign level = element_level;

  // read responses, space reserved at request
  logic                                       unused_response_ready;
  logic                                       response_valid;
  logic                                       response_pop;
  sbuf_data_t                                 response_data;
  sbuf_lanes_t                                response_poison;
  logic        [                         2:0] response_credit;
  logic        [$clog2(RESPONSE_DEPTH+1)-1:0] unused_response_level;

  msw_fifo #(
      .WIDTH(SBUF_WORD_W + SBUF_LANES),
      .DEPTH(RESPONSE_DEPTH)
  ) u_responses (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (rd_rsp_valid),
      .in_ready (unused_response_ready),
      .in_data  ({rd_rsp_poison, rd_rsp_data}),
      .out_valid(response_valid),
      .out_ready(response_pop),
      .out_data ({response_poison, response_data}),
      .level    (unused_response_level)
  );

  logic request_fire;
  assign request_fire = rd_req_valid && rd_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) response_credit <= 3'(RESPONSE_DEPTH);
    else response_credit <= response_credit - 3'(request_fire) + 3'(response_pop);
  end

  // boundary row: target words from the first valid column onward
  col_t              boundary_j;
  band_width_t       boundary_left;
  score_t            boundary_h;
  logic        [8:0] target_word;
  logic        [8:0] target_word_last;
  logic              target_words_left;
  col_t              target_first_j;
  col_t              target_last_j;

  // each element carries the target base of the element after it
  assign target_first_j = (boundary_col + 1 < 0) ? '0 : boundary_col + 1;
  assign target_last_j  = boundary_col + $signed({5'd0, boundary_count});

  // spill row: cells in write order, never asking past the end of a row
  logic [21:0] spill_request;
  logic [21:0] spill_request_row_end;
  logic [21:0] spill_consume;
  logic [21:0] spill_consume_row_end;
  logic [21:0] spill_request_high;
  logic        spill_committed;

  always_comb begin
    spill_request_high = spill_request | 22'd7;
    if (spill_request_high > spill_request_row_end) spill_request_high = spill_request_row_end;
  end
  assign spill_committed = $signed(spill_commit - spill_request_high[15:0] - 16'd1) >= 0;

  always_comb begin
    rd_req_valid = 1'b0;
    rd_req_addr  = region_base;
    if (enable && (response_credit != 0)) begin
      if (source == SOURCE_BOUNDARY && target_words_left &&
          (target_ready || {1'b0, target_word} < target_words)) begin
        rd_req_valid = 1'b1;
        rd_req_addr  = region_base + SBUF_ADDR_W'(REGION_TARGET) + SBUF_ADDR_W'(target_word);
      end else if (source == SOURCE_SPILL && !adaptive && (spill_request < spill_total) &&
                   spill_committed) begin
        rd_req_valid = 1'b1;
        rd_req_addr  = region_base + SBUF_ADDR_W'(REGION_SPILL) + SBUF_ADDR_W'(spill_request[10:3]);
      end else if (source == SOURCE_SPILL && adaptive && fetch == FETCH_SPILL && spill_committed) begin
        rd_req_valid = 1'b1;
        rd_req_addr  = region_base + SBUF_ADDR_W'(REGION_SPILL) + SBUF_ADDR_W'(spill_request[10:3]);
      end else if (source == SOURCE_SPILL && adaptive && fetch_target && fetch_landed) begin
        rd_req_valid = 1'b1;
        rd_req_addr  = region_base + SBUF_ADDR_W'(REGION_TARGET) + SBUF_ADDR_W'(fetch_word);
      end
    end
  end

  // element producers
  logic              boundary_in_window;
  logic              boundary_needs_word;
  logic        [5:0] boundary_nibble;
  logic        [2:0] spill_lane;
  spill_cell_t       spill_cell;
  logic              spill_last_in_word;
  col_t              base_j;
  assign base_j = boundary_j + 1;
  assign boundary_in_window = (boundary_j >= 0) && (boundary_j < $signed({1'b0, target_len}));
  assign boundary_nibble = base_j[5:0];
  assign boundary_needs_word = (base_j >= 0) && (base_j < $signed({1'b0, target_len}));
  assign spill_lane = spill_consume[2:0];
  assign spill_cell = response_data[spill_lane*32+:32];
  assign spill_last_in_word = (spill_lane == 3'd7) || (spill_consume == spill_consume_row_end);

  // ring rows, two cells a flit, the first one taken straight in when there is room
  logic        ring_hold;
  row_flit_t   ring_flit;
  logic        ring_second;
  row_flit_t   ring_current;
  logic        ring_current_second;
  logic        ring_current_valid;
  logic        ring_drop;
  logic        ring_moved;
  band_width_t ring_step;
  logic        push_fire;
  logic        unused_ring_bits;
  assign push_fire = push_valid && push_ready;
  assign ring_ready = rst_n && !clear && !ring_hold;
  assign ring_current = ring_hold ? ring_flit : ring_row;
  assign ring_current_second = ring_hold && ring_second;
  assign ring_current_valid = (source == SOURCE_RING) && (ring_hold || ring_valid);
  assign ring_step = ring_current.step + band_width_t'(ring_current_second);
  assign ring_drop = (ring_current.pass == '0) && (ring_step < ring_first_step);
  assign ring_moved = ring_current_valid && (push_fire || ring_drop);
  assign unused_ring_bits = ^{ring_current.reserved, ring_current.second_valid};

  always_comb begin
    push_valid   = 1'b0;
    push_cell    = '0;
    response_pop = 1'b0;
    case (source)
      SOURCE_BOUNDARY: begin
        push_cell.f = SCORE_NEG_INF;
        push_cell.base = boundary_needs_word ? wave_nibble(response_data, boundary_nibble) : BASE_N;
        if (boundary_j == -1) push_cell.h = '0;
        else if (!boundary_in_window) push_cell.h = SCORE_NEG_INF;
        else if (mode == MODE_GLOBAL) push_cell.h = boundary_h;
        else push_cell.h = '0;
        push_valid = (boundary_left != 0) && (!boundary_needs_word || response_valid);
        response_pop = push_valid && push_ready && boundary_needs_word &&
                        ((boundary_nibble == 6'd63) || (base_j == target_last_j) ||
             (base_j == $signed({1'b0, target_len}) - 1));
      end
      SOURCE_SPILL: begin
        if (adaptive) begin
          push_cell    = band_cell;
          push_valid   = band_push;
          response_pop = band_response_pop;
        end else begin
          push_cell.h = spill_cell.h;
          push_cell.base = spill_cell.base;
          if ((spill_cell.diff == SPILL_DIFF_NO_F) || (spill_cell.h == SCORE_NEG_INF)) begin
            push_cell.f = SCORE_NEG_INF;
          end else begin
            push_cell.f = spill_cell.h - score_t'(spill_cell.diff);
          end
          push_valid   = response_valid && (spill_consume < spill_total);
          response_pop = push_valid && push_ready && spill_last_in_word;
        end
      end
      SOURCE_RING: begin
        push_cell  = ring_current_second ? ring_current.second : ring_current.first;
        push_valid = ring_current_valid && !ring_drop;
      end
      default: ;
    endcase
  end


  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      source            <= SOURCE_IDLE;
      boundary_left     <= '0;
      target_words_left <= 1'b0;
      spill_request     <= '0;
      spill_consume     <= '0;
      ring_hold         <= 1'b0;
      ring_second       <= 1'b0;
      poisoned          <= 1'b0;
    end else begin
      if (source == SOURCE_IDLE && enable) begin
        source <= first_core ? SOURCE_BOUNDARY : SOURCE_RING;
        boundary_left <= boundary_count;
        target_words_left <= (target_last_j >= target_first_j) && (target_first_j < $signed(
            {1'b0, target_len}
        ));
      end

      // boundary words
      if (source == SOURCE_BOUNDARY && request_fire) begin
        if (target_word == target_word_last) target_words_left <= 1'b0;
      end
      if (source == SOURCE_BOUNDARY && push_fire) begin
        boundary_left <= boundary_left - 1'b1;
        if (boundary_left == 1) source <= SOURCE_SPILL;
      end
      if (source == SOURCE_BOUNDARY && boundary_count == 0) source <= SOURCE_SPILL;

      // spill cells
      if (source == SOURCE_SPILL && request_fire && (!adaptive || fetch == FETCH_SPILL))
        spill_request <= spill_request_high + 1'b1;
      if (source == SOURCE_SPILL && !adaptive && push_fire) spill_consume <= spill_consume + 1'b1;
      if (source == SOURCE_SPILL && adaptive && cell_taken) spill_consume <= spill_consume + 1'b1;
      if (source == SOURCE_SPILL && adaptive && skip_fire)
        spill_consume <= spill_consume + 22'(skip_take);

      // ring flits
      if (ring_valid && ring_ready) begin
        ring_hold   <= !ring_moved || ring_row.second_valid;
        ring_second <= ring_moved;
      end else if (ring_hold && ring_moved) begin
        if (!ring_second && ring_flit.second_valid) ring_second <= 1'b1;
        else ring_hold <= 1'b0;
      end

      // poison of every cell taken
      if (push_fire && ((source == SOURCE_BOUNDARY && boundary_needs_word &&
                         response_poison[boundary_nibble[5:3]]) ||
                        (source == SOURCE_SPILL && !adaptive && response_poison[spill_lane]))) begin
        poisoned <= 1'b1;
      end
      if (source == SOURCE_SPILL && adaptive && ((cell_taken && response_poison[spill_lane]) ||
          (generating && push_fire && generate_needs_word &&
           response_poison[generate_col[5:3]]))) begin
        poisoned <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ring_valid && ring_ready) ring_flit <= ring_row;

    if (source == SOURCE_IDLE) begin
      boundary_j <= boundary_col;
      boundary_h <= boundary_gap_h;
      target_word <= target_first_j[14:6];
      target_word_last <= (target_last_j < $signed(
          {1'b0, target_len}
      )) ? target_last_j[14:6] : 9'(target_len - 1'b1 >> 6);
    end else begin
      if (source == SOURCE_BOUNDARY && request_fire) target_word <= target_word + 1'b1;
      if (source == SOURCE_BOUNDARY && push_fire) begin
        boundary_j <= boundary_j + 1'b1;
        if (boundary_j >= 0) boundary_h <= wave_sub(boundary_h, {1'b0, gap_extend});
      end
    end

    if (source == SOURCE_IDLE) begin
      spill_request_row_end <= 22'(band_width) - 1'b1;
      spill_consume_row_end <= 22'(band_width) - 1'b1;
    end else if (adaptive) begin
      if (fetch == FETCH_PLAN) spill_request_row_end <= spill_request + plan_length - 1'b1;
      if (segment == SEG_PLAN) begin
        spill_consume_row_end <= spill_consume + row_length - 1'b1;
      end
    end else begin
      if (source == SOURCE_SPILL && request_fire && spill_request_high == spill_request_row_end) begin
        spill_request_row_end <= spill_request_row_end + 22'(band_width);
      end
      if (source == SOURCE_SPILL && push_fire && spill_consume == spill_consume_row_end) begin
        spill_consume_row_end <= spill_consume_row_end + 22'(band_width);
      end
    end
  end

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
    else edge_stage <= adaptive && source == SOURCE_SPILL && segment == SEG_EDGE && cell_taken;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      segment          <= SEG_SETUP;
      fetch            <= FETCH_SETUP;
      fetch_pass_count <= pass_t'(1);
      band_pass_count  <= pass_t'(1);
      edge_pass        <= '0;
    end else if (adaptive && source == SOURCE_SPILL) begin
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

    if (source == SOURCE_IDLE) boundary_band_h <= column_pass_h;
    else if (segment == SEG_RIGHT && segment_left == '0)
      boundary_band_h <= column_step(boundary_band_h, column_pass_step);
  end

  // head of the array, the outputs of a PE -1 in effect
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_h   <= SCORE_NEG_INF;
      head_f   <= SCORE_NEG_INF;
      head_col <= '0;
    end else if (advance) begin
      if (pop) begin
        head_h   <= element_head.h;
        head_f   <= element_head.f;
        head_col <= wave_column(pop_col, target_len, element_head.base);
      end else begin
        head_h   <= SCORE_NEG_INF;
        head_f   <= SCORE_NEG_INF;
        head_col <= '0;
      end
    end
  end
  assign arriving = push_fire;

endmodule
