module msw_pass_load
  import msw_pkg::*;
  import msw_wave_pkg::*;
#(
    parameter int PES = 64
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          enable,
    input  mode_e                         mode,
    input  penalty_t                      gap_extend,
    input  matrix_t                       matrix,
    input  qlen_t                         query_len,
    input  tlen_t                         target_len,
    input  pass_t                         passes,
    input  band_width_t                   band_width,
    input  band_shift_t                   band_step,
    output pass_t                         load_pass,
    input  logic                          next_known,
    input  logic signed [ BAND_SHIFT_W:0] next_shift,
    input  sbuf_addr_t                    region_base,
    input  logic        [            4:0] group_rows_log2,
    input  row_t                          core_row,
    input  row_t                          last_row,
    input  col_t                          edge_col,
    input  score_t                        column_h,
    input  logic        [    SCORE_W+1:0] column_h_pass_step,
    input  logic                          target_ready,
    input  logic        [            9:0] target_words,
    input  logic        [           15:0] query_ready,
    output logic        [           15:0] query_taken,
    output logic                          rd_req_valid,
    input  logic                          rd_req_ready,
    output sbuf_addr_t                    rd_req_addr,
    input  logic                          rd_rsp_valid,
    input  sbuf_data_t                    rd_rsp_data,
    input  sbuf_lanes_t                   rd_rsp_poison,
    output logic                          load_valid,
    output logic                          load_active,
    output logic        [$clog2(PES)-1:0] load_index,
    output row_load_t                     load_data,
    input  logic                          load_ready,
    output pass_t                         passes_loaded,
    output logic        [  $clog2(PES):0] rows_loaded,
    output logic        [  $clog2(PES):0] edges_loaded,
    output logic                          poisoned
);

  localparam int INDEX_W = $clog2(PES);

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_FETCH,
    LOAD_WRITE,
    LOAD_DONE
  } load_state_e;

  load_state_e               state;
  logic                      started;
  pass_t                     pass;
  logic        [        1:0] requests;
  logic        [        1:0] responses;
  sbuf_data_t                query_word;
  sbuf_data_t                edge_words       [2];
  sbuf_lanes_t               query_poison;
  sbuf_lanes_t               edge_poison      [2];
  logic        [INDEX_W-1:0] row_index;

  // first row and first edge column of this pass
  row_t                      pass_row;
  col_t                      pass_edge;
  score_t                    pass_column_h;
  row_t                      row;
  col_t                      edge_j;
  score_t                    row_column_h;
  logic        [        8:0] edge_word_first;
  logic        [        8:0] edge_word_second;

  assign edge_word_first = (pass_edge < 0) ? '0 :
      (pass_edge[16:6] > 11'd511) ? 9'd511 : pass_edge[14:6];
  assign edge_word_second = (edge_word_first == 9'd511) ? 9'd511 : edge_word_first + 1'b1;

  logic query_available;
  assign query_available = $signed(query_ready - 16'(pass)) > 0;

  // the first pass can load its rows before the target window has landed, since a PE uses
  // its edge base only at the last step of its band; the rows are then written a second
  // time with their edge bases once the window is in
  logic edge_late;
  logic patching;
  logic edge_skip;
  logic edges_landed;
  assign edges_landed = target_ready || ({1'b0, edge_word_second} < target_words);

  // the first pass goes on without its edge bases when they have not landed by the time its
  // query word returns
  logic go_late;
  assign go_late   = (pass == '0) && !patching && (requests == 2'd1) && !edges_landed;
  assign edge_skip = edge_late && !patching;

  always_comb begin
    rd_req_valid = 1'b0;
    rd_req_addr  = region_base;
    if (state == LOAD_FETCH) begin
      case (requests)
        2'd0: begin
          rd_req_valid = query_available;
          rd_req_addr = region_base + SBUF_ADDR_W'(REGION_QUERY) +
              SBUF_ADDR_W'(pass[0] ? REGION_QUERY_SLICE_WORDS : 0) + SBUF_ADDR_W'(core_row[9:6]);
        end
        2'd1: begin
          rd_req_valid = edges_landed && !edge_skip;
          rd_req_addr  = region_base + SBUF_ADDR_W'(REGION_TARGET) + SBUF_ADDR_W'(edge_word_first);
        end
        2'd2: begin
          rd_req_valid = edges_landed;
          rd_req_addr  = region_base + SBUF_ADDR_W'(REGION_TARGET) + SBUF_ADDR_W'(edge_word_second);
        end
        default: ;
      endcase
    end
  end

  // values of the row being written
  base_t       query_base;
  logic  [5:0] query_nibble;
  logic  [5:0] edge_nibble;
  logic        edge_second;
  base_t       edge_base;
  assign query_nibble = core_row[5:0] + 6'(row_index);
  assign query_base = wave_nibble(query_word, query_nibble);
  assign edge_nibble = edge_j[5:0];
  assign edge_second = (edge_j[14:6] != edge_word_first);
  assign edge_base = wave_nibble(edge_second ? edge_words[1] : edge_words[0], edge_nibble);

  // poison of the lanes this row reads
  logic row_poisoned;
  logic query_lane_poisoned;
  logic edge_lane_poisoned;
  assign query_lane_poisoned = query_poison[query_nibble[5:3]];
  assign edge_lane_poisoned = edge_second ? edge_poison[1][edge_nibble[5:3]] :
      edge_poison[0][edge_nibble[5:3]];

  // columns past which a row's band start leaves the target, for this pass and for good
  localparam int EDGE_W = 19;
  typedef logic signed [EDGE_W-1:0] edge_wide_t;

  logic       adaptive;
  logic       local_mode;
  logic       narrow_step;
  edge_wide_t past_col;
  edge_wide_t gone_col;
  edge_wide_t above_col;
  edge_wide_t edge_wide;
  row_t       group_rows;
  edge_wide_t gone_margin;
  logic       row_in;
  logic       row_cells;
  logic       row_later;
  logic       next_past;
  assign adaptive    = band_step != '0;
  assign local_mode  = mode == MODE_LOCAL;
  assign group_rows  = row_t'(1) <<< group_rows_log2;
  assign narrow_step = row_t'({1'b0, band_step}) <= group_rows;
  assign edge_wide   = EDGE_W'(edge_j);
  assign gone_margin = narrow_step ? '0 : EDGE_W'(band_step) - EDGE_W'(group_rows);
  assign row_in      = row < $signed({1'b0, query_len});
  assign row_cells   = row_in && (edge_wide >= 0) && (edge_wide < past_col);
  assign row_later   = row + group_rows < $signed({1'b0, query_len});
  assign next_past   = edge_wide + EDGE_W'(group_rows) + EDGE_W'(next_shift) >= past_col;

  row_load_t row_values;
  always_comb begin
    for (int t = 0; t < NUM_SYMBOLS; t++) begin
      case (query_base)
        BASE_A:  row_values.profile[t] = matrix[BASE_A*NUM_SYMBOLS+t];
        BASE_C:  row_values.profile[t] = matrix[BASE_C*NUM_SYMBOLS+t];
        BASE_G:  row_values.profile[t] = matrix[BASE_G*NUM_SYMBOLS+t];
        BASE_T:  row_values.profile[t] = matrix[BASE_T*NUM_SYMBOLS+t];
        default: row_values.profile[t] = matrix[BASE_N*NUM_SYMBOLS+t];
      endcase
    end
    row_values.edge_col  = wave_column(edge_j, target_len, edge_base);
    row_values.row_valid = row_in;
    row_values.row_last  = row == $signed({1'b0, query_len}) - 1;
    row_values.row_final = (row <= last_row) && (row + (row_t'(1) <<< group_rows_log2) > last_row);
    row_values.column_h  = row_values.row_valid ? row_column_h : SCORE_NEG_INF;
    row_values.row_cells = 1'b0;
    row_values.row_end   = 1'b0;
    if (adaptive) begin
      row_values.row_final = row_cells && (!row_later || (next_known && narrow_step && next_past));
      row_values.row_cells = row_cells;
      row_values.row_end   = !row_cells && (!row_later ||
          ((edge_wide >= gone_col) && (narrow_step || local_mode)) ||
          (local_mode && (edge_wide >= past_col) && (edge_wide >= above_col)));
    end
  end

  // never-written lanes past Nq or Nt read as poisoned, so only lanes of used bases count
  assign row_poisoned = row_values.row_valid &&
      (query_lane_poisoned || (!edge_skip && row_values.edge_col.valid && edge_lane_poisoned));

  logic load_accept;
  assign load_accept = load_valid && (load_active || load_ready);
  assign load_pass   = pass;

  // the next pass's edge column waits for its offset, while this pass already counts as loaded
  logic pass_moves;
  assign pass_moves = state == LOAD_DONE && !edge_skip && (!load_valid || load_accept) &&
      ((pass + 1'b1 >= passes) || next_known);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state         <= LOAD_IDLE;
      started       <= 1'b0;
      pass          <= '0;
      requests      <= '0;
      responses     <= '0;
      row_index     <= '0;
      load_valid    <= 1'b0;
      load_active   <= 1'b0;
      passes_loaded <= '0;
      rows_loaded   <= '0;
      edges_loaded  <= '0;
      edge_late     <= 1'b0;
      patching      <= 1'b0;
      query_taken   <= '0;
      poisoned      <= 1'b0;
    end else begin
      if (load_accept) load_valid <= 1'b0;
      if (load_accept && load_active && !patching) rows_loaded <= rows_loaded + 1'b1;
      if (load_accept && load_active && !edge_skip) edges_loaded <= edges_loaded + 1'b1;
      case (state)
        LOAD_IDLE: begin
          // The enable is held until the last core has filled its spill row, which can take
          // longer than the whole load. A second start would load pass 0 again and then wait
          // for a shadow row that the first load still holds.
          if (enable && !started) begin
            state     <= LOAD_FETCH;
            started   <= 1'b1;
            pass      <= '0;
            requests  <= '0;
            responses <= '0;
            edge_late <= 1'b0;
          end
        end
        LOAD_FETCH: begin
          if (rd_req_valid && rd_req_ready) requests <= requests + 1'b1;
          if (rd_rsp_valid) begin
            responses <= responses + 1'b1;
            if (responses == 2'd0) query_taken <= 16'(pass) + 1'b1;
            if (responses == 2'd0 && go_late) edge_late <= 1'b1;
            if (responses == 2'd2 || (responses == 2'd0 && go_late)) begin
              state     <= LOAD_WRITE;
              row_index <= '0;
            end
          end
        end
        LOAD_WRITE: begin
          if (!load_valid || load_accept) begin
            load_valid  <= 1'b1;
            load_active <= (pass == '0);
            load_index  <= row_index;
            row_index   <= row_index + 1'b1;
            if (row_poisoned) poisoned <= 1'b1;
            if (row_index == INDEX_W'(PES - 1)) begin
              state <= LOAD_DONE;
            end
          end
        end
        LOAD_DONE: begin
          if (edge_skip) begin
            if (!load_valid || load_accept) begin
              state     <= LOAD_FETCH;
              patching  <= 1'b1;
              requests  <= 2'd1;
              responses <= 2'd1;
            end
          end else if (!load_valid || load_accept) begin
            passes_loaded <= pass + 1'b1;
            edge_late     <= 1'b0;
            patching      <= 1'b0;
            if (!pass_moves) begin
              state <= LOAD_DONE;
            end else if (pass + 1'b1 < passes) begin
              state     <= LOAD_FETCH;
              pass      <= pass + 1'b1;
              requests  <= '0;
              responses <= '0;
            end else begin
              state <= LOAD_IDLE;
            end
          end
        end
        default: state <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == LOAD_IDLE) begin
      pass_row      <= core_row;
      pass_edge     <= edge_col;
      pass_column_h <= column_h;
      past_col      <= EDGE_W'(target_len) + EDGE_W'(band_width) - 1;
      gone_col      <= EDGE_W'(target_len) + EDGE_W'(band_width) - 1 + gone_margin;
      above_col     <= {1'b0, {(EDGE_W - 1) {1'b1}}};
    end else if (pass_moves) begin
      pass_row      <= pass_row + (row_t'(1) <<< group_rows_log2);
      pass_edge     <= pass_edge + (col_t'(1) <<< group_rows_log2) + col_t'(next_shift);
      pass_column_h <= step_down(pass_column_h, column_h_pass_step);
      above_col     <= past_col + EDGE_W'(group_rows) + EDGE_W'(next_shift);
    end

    if (state == LOAD_FETCH && rd_rsp_valid) begin
      case (responses)
        2'd0: begin
          query_word   <= rd_rsp_data;
          query_poison <= rd_rsp_poison;
        end
        2'd1: begin
          edge_words[0]  <= rd_rsp_data;
          edge_poison[0] <= rd_rsp_poison;
        end
        default: begin
          edge_words[1]  <= rd_rsp_data;
          edge_poison[1] <= rd_rsp_poison;
        end
      endcase
      row          <= pass_row;
      edge_j       <= pass_edge;
      row_column_h <= pass_column_h;
    end

    if (state == LOAD_WRITE && (!load_valid || load_accept)) begin
      load_data    <= row_values;
      row          <= row + 1'b1;
      edge_j       <= edge_j + 1'b1;
      row_column_h <= (mode == MODE_LOCAL) ? '0 : step_down(row_column_h, {14'd0, gap_extend});
    end
  end

  // gap cost one row further down, held at the floor
  function automatic score_t step_down(input score_t value, input logic [SCORE_W+1:0] amount);
    logic signed [SCORE_W+2:0] wide;
    wide = $signed({{3{value[SCORE_W-1]}}, value}) - $signed({1'b0, amount});
    if (wide < $signed({{3{1'b1}}, SCORE_FLOOR})) return SCORE_FLOOR;
    return wide[SCORE_W-1:0];
  endfunction

endmodule
