module msw_row_sink
  import msw_pkg::*;
  import msw_wave_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     enable,
    input  logic                     last_core,
    input  band_width_t              band_width,
    input  pass_t                    passes,
    input  sbuf_addr_t               region_base,
    input  logic signed [BAND_W_W:0] first_step,
    input  logic                     tail_valid,
    input  wave_cell_t               tail_cell,
    input  token_t                   tail_token,
    output logic                     row_cell_valid,
    output pass_t                    row_cell_pass,
    output band_width_t              row_cell_step,
    input  logic                     adaptive,
    output pass_t                    head_pass,
    input  pass_t                    range_pass,
    input  logic                     range_known,
    input  band_width_t              range_last,
    input  band_width_t              range_free,
    output logic        [       3:0] space,
    output logic                     filled,
    output logic                     idle,
    output pass_t                    rows_sent,
    output logic                     row_valid,
    input  logic                     row_ready,
    output row_flit_t                row_flit,
    output logic                     wr_req_valid,
    input  logic                     wr_req_ready,
    output sbuf_addr_t               wr_req_addr,
    output sbuf_data_t               wr_req_data,
    output sbuf_lanes_t              wr_req_lanes
);

  localparam int CELL_DEPTH = 8;

  typedef struct packed {
    pass_t       pass;
    band_width_t step;
    wave_cell_t  data;
  } tail_entry_t;

  // band step and pass of each cell leaving the last PE
  logic signed [BAND_W_W:0] tail_step;
  logic                     pass_started;
  pass_t                    tail_pass;
  tail_entry_t              tail_entry;
  logic                     tail_push;

  always_comb begin
    tail_entry.data = tail_cell;
    tail_entry.step = tail_token.first ? '0 : tail_step[BAND_W_W-1:0];
    tail_entry.pass = (tail_token.first && pass_started) ? tail_pass + 1'b1 : tail_pass;
  end
  assign tail_push = tail_valid && tail_token.in_band &&
      !(last_core && (tail_entry.pass == passes - 1'b1));
  assign row_cell_valid = tail_valid && tail_token.in_band;
  assign row_cell_pass = tail_entry.pass;
  assign row_cell_step = tail_entry.step;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || !enable) begin
      tail_step    <= first_step;
      tail_pass    <= '0;
      pass_started <= first_step > 0;
    end else if (tail_valid) begin
      tail_step <= $signed({1'b0, tail_entry.step}) + 1'b1;
      tail_pass <= tail_entry.pass;
      if (tail_token.first) pass_started <= 1'b1;
    end
  end

  // cell queue, passed by when empty so a cell leaves in the cycle it arrives
  logic                                   queue_valid;
  logic                                   queue_pop;
  tail_entry_t                            queue_head;
  logic        [$clog2(CELL_DEPTH+1)-1:0] cell_level;
  logic                                   cell_valid;
  logic                                   cell_pop;
  tail_entry_t                            cell_head;
  logic                                   bypass;
  logic                                   unused_cell_ready;
  logic                                   unused_tail_bits;

  assign bypass = !queue_valid && tail_push;
  assign unused_tail_bits = ^{tail_token.last, tail_token.turn, tail_token.job_end, tail_step[BAND_W_W]};
  assign cell_valid = queue_valid || tail_push;
  assign cell_head = queue_valid ? queue_head : tail_entry;
  assign queue_pop = queue_valid && cell_pop;

  msw_fifo #(
      .WIDTH($bits(tail_entry_t)),
      .DEPTH(CELL_DEPTH)
  ) u_cells (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (tail_push && !(bypass && cell_pop)),
      .in_ready (unused_cell_ready),
      .in_data  (tail_entry),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .level    (cell_level)
  );
  assign space = 4'(CELL_DEPTH) - 4'(cell_level);

  // the last core of an adaptive job writes only the steps that the next pass reads
  // steps below W - D are written whatever the shift, so only the row's tail waits for it
  logic row_end;
  logic ranged;
  logic range_match;
  logic range_ready;
  logic range_drop;
  assign head_pass = cell_head.pass;
  assign ranged = adaptive && last_core;
  assign range_match = range_known && (range_pass == cell_head.pass);
  assign range_ready = !ranged || range_match || (cell_head.step < range_free);
  assign range_drop = ranged && range_match && (cell_head.step > range_last);
  assign row_end = ranged ? (range_match && cell_head.step == range_last) :
      (cell_head.step == band_width - 1'b1);

  // clockwise rows, two cells a flit
  logic        pair_hold;
  tail_entry_t pair_first;
  logic        flit_free;
  logic        flit_held;
  row_flit_t   flit_store;
  logic        flit_store_end;
  logic        flit_new;
  row_flit_t   flit_next;

  // a new flit leaves at once when nothing is held, and is held only if the ring refuses it
  always_comb begin
    flit_next = '0;
    if (pair_hold) begin
      flit_next.first        = pair_first.data;
      flit_next.step         = pair_first.step;
      flit_next.pass         = pair_first.pass;
      flit_next.second       = cell_head.data;
      flit_next.second_valid = 1'b1;
    end else begin
      flit_next.first = cell_head.data;
      flit_next.step  = cell_head.step;
      flit_next.pass  = cell_head.pass;
    end
  end
  assign flit_new  = cell_pop && !clear && !last_core && (pair_hold || row_end);
  assign row_valid = flit_held || flit_new;
  assign row_flit  = flit_held ? flit_store : flit_next;
  assign flit_free = !flit_held || row_ready;

  // spill row, eight cells a word, flushed at each row end
  logic        [     21:0] spill_cell;
  logic        [     21:0] fill_left;
  sbuf_data_t              word_data;
  sbuf_lanes_t             word_lanes;
  logic                    write_free;
  spill_cell_t             spill_code;
  logic signed [SCORE_W:0] spill_diff;
  logic        [      2:0] fill_lane;
  logic        [      3:0] fill_count;
  sbuf_lanes_t             fill_lanes;

  assign write_free = !wr_req_valid || wr_req_ready;
  assign spill_diff = $signed(
      {cell_head.data.h[SCORE_W-1], cell_head.data.h}
  ) - $signed(
      {cell_head.data.f[SCORE_W-1], cell_head.data.f}
  );

  always_comb begin
    spill_code.h = cell_head.data.h;
    spill_code.base = cell_head.data.base;
    if ((cell_head.data.f == SCORE_NEG_INF) || (cell_head.data.h == SCORE_NEG_INF) ||
        (spill_diff > 510) || (spill_diff < 0)) begin
      spill_code.diff = SPILL_DIFF_NO_F;
    end else begin
      spill_code.diff = spill_diff[SPILL_DIFF_W-1:0];
    end
  end

  // masked cells ahead of the first produced step
  assign fill_lane = spill_cell[2:0];
  always_comb begin
    fill_count = 4'd8 - 4'(fill_lane);
    if (fill_left < 22'(fill_count)) fill_count = 4'(fill_left);
    fill_lanes = '0;
    for (int lane = 0; lane < SBUF_LANES; lane++) begin
      if ((4'(lane) >= {1'b0, fill_lane}) && (4'(lane) < {1'b0, fill_lane} + fill_count))
        fill_lanes[lane] = 1'b1;
    end
  end
  assign filled = (fill_left == 0);

  always_comb begin
    cell_pop = 1'b0;
    if (enable && cell_valid && filled) begin
      if (last_core) cell_pop = write_free && range_ready;
      else cell_pop = (pair_hold || row_end) ? flit_free : 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_hold    <= 1'b0;
      flit_held    <= 1'b0;
      wr_req_valid <= 1'b0;
      word_lanes   <= '0;
      spill_cell   <= '0;
      fill_left    <= '0;
    end else if (clear) begin
      // a request on the way out is still held until taken
      if (flit_held && row_ready) flit_held <= 1'b0;
      if (wr_req_valid && wr_req_ready) wr_req_valid <= 1'b0;
      pair_hold  <= 1'b0;
      word_lanes <= '0;
      spill_cell <= '0;
      fill_left  <= '0;
    end else begin
      if (flit_held && row_ready) flit_held <= 1'b0;
      if (wr_req_valid && wr_req_ready) wr_req_valid <= 1'b0;

      if (!enable) begin
        fill_left <= (last_core && first_step > 0) ? 22'(first_step) : '0;
      end else if (!filled && write_free) begin
        wr_req_valid <= 1'b1;
        fill_left    <= fill_left - 22'(fill_count);
        spill_cell   <= spill_cell + 22'(fill_count);
      end

      if (cell_pop && !last_core) pair_hold <= !pair_hold && !row_end;
      if (flit_new && (flit_held || !row_ready)) flit_held <= 1'b1;

      if (cell_pop && last_core && !range_drop) begin
        spill_cell <= spill_cell + 1'b1;
        if ((spill_cell[2:0] == 3'd7) || row_end) begin
          wr_req_valid <= 1'b1;
          word_lanes   <= '0;
        end else begin
          word_lanes[spill_cell[2:0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cell_pop && !last_core && !pair_hold && !row_end) pair_first <= cell_head;
    if (clear) begin
      flit_store_end <= 1'b0;
    end else if (flit_new && (flit_held || !row_ready)) begin
      flit_store     <= flit_next;
      flit_store_end <= row_end;
    end

    if (enable && !filled && write_free) begin
      for (int lane = 0; lane < SBUF_LANES; lane++) begin
        wr_req_data[lane*32+:32] <= {SPILL_DIFF_NO_F, BASE_N, SCORE_NEG_INF};
      end
      wr_req_lanes <= fill_lanes;
      wr_req_addr  <= region_base + SBUF_ADDR_W'(REGION_SPILL) + SBUF_ADDR_W'(spill_cell[10:3]);
    end

    if (cell_pop && last_core && !range_drop) begin
      word_data[spill_cell[2:0]*32+:32] <= spill_code;
      if ((spill_cell[2:0] == 3'd7) || row_end) begin
        wr_req_data <= word_data;
        wr_req_data[spill_cell[2:0]*32+:32] <= spill_code;
        wr_req_lanes <= word_lanes;
        wr_req_lanes[spill_cell[2:0]] <= 1'b1;
        wr_req_addr <= region_base + SBUF_ADDR_W'(REGION_SPILL) + SBUF_ADDR_W'(spill_cell[10:3]);
      end
    end
  end

  assign idle = !queue_valid && !pair_hold && !flit_held && !wr_req_valid && filled;

  // passes whose row flits have all been sent
  logic row_sent;
  assign row_sent = flit_held ? (row_ready && flit_store_end) : (flit_new && row_ready && row_end);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) rows_sent <= '0;
    else if (row_sent) rows_sent <= rows_sent + 1'b1;
  end

endmodule
