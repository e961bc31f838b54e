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

  source_e                                  source;

  logic                                     push_valid;
  logic                                     push_ready;
  wave_cell_t                               push_cell;

  // element queue in front of PE 0
  wave_cell_t                               element_head;
  logic                                     unused_element_valid;
  logic       [$clog2(ELEMENT_DEPTH+1)-1:0] element_level;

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
      end else if (source == SOURCE_SPILL && adaptive && seg.fetch_spill && spill_committed) begin
        rd_req_valid = 1'b1;
        rd_req_addr  = region_base + SBUF_ADDR_W'(REGION_SPILL) + SBUF_ADDR_W'(spill_request[10:3]);
      end else if (source == SOURCE_SPILL && adaptive && seg.fetch_target && seg.fetch_landed) begin
        rd_req_valid = 1'b1;
        rd_req_addr  = region_base + SBUF_ADDR_W'(REGION_TARGET) + SBUF_ADDR_W'(seg.fetch_word);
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
          push_cell    = seg.band_cell;
          push_valid   = seg.band_push;
          response_pop = seg.band_response_pop;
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
      if (source == SOURCE_SPILL && request_fire && (!adaptive || seg.fetch_spill))
        spill_request <= spill_request_high + 1'b1;
      if (source == SOURCE_SPILL && !adaptive && push_fire) spill_consume <= spill_consume + 1'b1;
      if (source == SOURCE_SPILL && adaptive && seg.cell_taken)
        spill_consume <= spill_consume + 1'b1;
      if (source == SOURCE_SPILL && adaptive && seg.skip_fire)
        spill_consume <= spill_consume + 22'(seg.skip_take);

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
      if (source == SOURCE_SPILL && adaptive && ((seg.cell_taken && response_poison[spill_lane]) ||
          (seg.generating && push_fire && seg.generate_needs_word &&
           response_poison[seg.generate_lane]))) begin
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
      if (seg.fetch_plan) spill_request_row_end <= spill_request + seg.plan_length - 1'b1;
      if (seg.segment_plan) begin
        spill_consume_row_end <= spill_consume + seg.row_length - 1'b1;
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


  // adaptive passes: reads and elements from the segment plan
  msw_row_segment_if seg ();
  assign seg.idle = (source == SOURCE_IDLE);
  assign seg.spilling = (source == SOURCE_SPILL);
  assign seg.request_fire = request_fire;
  assign seg.spill_request_high = spill_request_high;
  assign seg.spill_request_row_end = spill_request_row_end;
  assign seg.spill_consume = spill_consume;
  assign seg.spill_consume_row_end = spill_consume_row_end;
  assign seg.spill_lane = spill_lane;
  assign seg.spill_cell = spill_cell;
  assign seg.spill_last_in_word = spill_last_in_word;
  assign seg.response_valid = response_valid;
  assign seg.response_data = response_data;
  assign seg.push_ready = push_ready;

  msw_row_segment u_segment (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .adaptive        (adaptive),
      .target_len      (target_len),
      .band_width      (band_width),
      .rows_log2       (rows_log2),
      .passes          (passes),
      .column_pass_h   (column_pass_h),
      .column_pass_step(column_pass_step),
      .target_ready    (target_ready),
      .target_words    (target_words),
      .band_pass       (band_pass),
      .fetch_pass      (fetch_pass),
      .fetch_known     (fetch_known),
      .fetch_lo        (fetch_lo),
      .fetch_shift     (fetch_shift),
      .band_known      (band_known),
      .band_lo         (band_lo),
      .band_shift      (band_shift),
      .edge_h          (edge_h),
      .edge_f          (edge_f),
      .edge_pass       (edge_pass),
      .seg             (seg)
  );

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
