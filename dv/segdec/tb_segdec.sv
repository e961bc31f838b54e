module tb_segdec
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 16,
    parameter int STORE_LANES = 16
);

  localparam int WORD_W = STORE_LANES * LANE_W;
  localparam int ROW_W = PES * PTR_W;
  localparam int WORD_NIBBLES = STORE_LANES * LANE_NIBBLES;
  localparam int MAX_SEGMENTS = 400;

  `include "segdec_code.svh"

  logic                           clk;
  logic                           rst_n;
  logic                           clear;
  job_ctx_t                       ctx;
  logic                           seg_valid;
  logic                           seg_ready;
  logic     [LANE_ADDR_MAX_W-1:0] seg_first_lane;
  logic     [  LANE_ADDR_MAX_W:0] seg_end_lane;
  step_t                          seg_first_step;
  logic     [                3:0] seg_steps;
  logic                           word_req_valid;
  logic                           word_req_ready;
  logic     [   STORE_ADDR_W-1:0] word_req_addr;
  logic                           word_rsp_valid;
  logic     [         WORD_W-1:0] word_rsp_data;
  logic     [    STORE_LANES-1:0] word_rsp_lane_error;
  logic                           row_valid;
  logic     [                3:0] row_index;
  logic     [          ROW_W-1:0] row_data;
  logic                           seg_done;
  logic                           seg_poisoned;

  msw_tb_seg_dec #(
      .PES        (PES),
      .STORE_LANES(STORE_LANES)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .ctx                (ctx),
      .seg_valid          (seg_valid),
      .seg_ready          (seg_ready),
      .seg_first_lane     (seg_first_lane),
      .seg_end_lane       (seg_end_lane),
      .seg_first_step     (seg_first_step),
      .seg_steps          (seg_steps),
      .word_req_valid     (word_req_valid),
      .word_req_ready     (word_req_ready),
      .word_req_addr      (word_req_addr),
      .word_rsp_valid     (word_rsp_valid),
      .word_rsp_data      (word_rsp_data),
      .word_rsp_lane_error(word_rsp_lane_error),
      .row_valid          (row_valid),
      .row_index          (row_index),
      .row_data           (row_data),
      .seg_done           (seg_done),
      .seg_poisoned       (seg_poisoned)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // test knobs
  string test_name;
  int    segment_count;
  int    raw_percent;
  int    uniform_percent;
  int    short_percent;
  int    ready_percent;
  int    latency_max;
  int    error_inside;
  int    error_outside;
  int    clear_percent;
  int    wrong_percent;

  // store image, lane errors and the segments laid into it
  logic [WORD_W-1:0] store_data[STORE_DEPTH];
  logic [STORE_LANES-1:0] store_error[STORE_DEPTH];
  logic [3:0] stream[$];

  typedef struct {
    int first_lane;
    int end_lane;
    int steps;
    int coded_steps;
    int first_nibble;
    bit poisoned;
    bit wrong;
  } segment_t;

  segment_t segments[MAX_SEGMENTS];
  logic [ROW_W-1:0] source_rows[MAX_SEGMENTS][11];
  int errors;
  int rows_checked;
  int segments_done;
  int cycles;
  int busy_cycles;

  always @(posedge clk) cycles <= cycles + 1;

  function automatic logic [PES-1:0][3:0] random_row();
    logic [PES-1:0][3:0] row;
    int split, low, high, hit, second;
    split = $urandom_range(PES);
    low = $urandom_range(3);
    high = $urandom_range(3);
    hit = $urandom_range(100);
    second = $urandom_range(100);
    for (int pe = 0; pe < PES; pe++) begin
      int palette;
      palette = (pe < split) ? low : high;
      if ($urandom_range(99) < hit) row[pe] = 4'(PALETTE_PRIMARY_BENCH[palette]);
      else if ($urandom_range(99) < second) row[pe] = 4'(PALETTE_SECONDARY_BENCH[palette]);
      else row[pe] = 4'($urandom);
    end
    return row;
  endfunction

  // segments back to back from a random lane, each padded to a lane
  task automatic build_store();
    int lane;
    lane = $urandom_range(3 * STORE_LANES);
    for (int n = 0; n < lane * LANE_NIBBLES; n++) stream.push_back(4'($urandom));
    for (int seg = 0; seg < segment_count; seg++) begin
      int steps, kind, split, low, high;
      steps = ($urandom_range(99) < short_percent) ? $urandom_range(1, 11) : 11;
      segments[seg].first_lane = stream.size() / LANE_NIBBLES;
      segments[seg].first_nibble = stream.size();
      segments[seg].steps = steps;
      segments[seg].coded_steps = steps;
      segments[seg].wrong = 1'b0;
      segments[seg].poisoned = 1'b0;
      for (int s = 0; s < steps; s++) begin
        logic [PES-1:0][3:0] row;
        row   = random_row();
        kind  = ($urandom_range(99) < raw_percent) ? 1 : 0;
        split = $urandom_range(PES);
        low   = $urandom_range(3);
        high  = $urandom_range(3);
        if ($urandom_range(99) < uniform_percent) begin
          for (int pe = 0; pe < PES; pe++)
          row[pe] = 4'(PALETTE_PRIMARY_BENCH[(pe<split)?low : high]);
        end
        source_rows[seg][s] = row;
        encode_record(row, kind, split, low, high, stream);
      end
      while (stream.size() % LANE_NIBBLES != 0) stream.push_back(4'h0);
      segments[seg].end_lane = stream.size() / LANE_NIBBLES;
      // a segment that claims more or fewer records than its lanes hold
      if ($urandom_range(99) < wrong_percent) begin
        segments[seg].wrong = 1'b1;
        if (steps > 1 && $urandom_range(1)) segments[seg].steps = steps - 1;
        else if (steps < 11) segments[seg].steps = steps + 1;
        else segments[seg].steps = steps - 1;
      end
    end
    for (int n = 0; n < 4 * WORD_NIBBLES; n++) stream.push_back(4'($urandom));
    // a wrong count shows only where the last record ends outside the segment's last lane
    for (int seg = 0; seg < segment_count; seg++) begin
      if (segments[seg].wrong) begin
        logic [PES-1:0][3:0] row;
        int position;
        position = segments[seg].first_nibble;
        for (int s = 0; s < segments[seg].steps; s++)
        position += decode_record(stream, position, row);
        segments[seg].poisoned = position > segments[seg].end_lane * LANE_NIBBLES ||
            position <= (segments[seg].end_lane - 1) * LANE_NIBBLES;
      end
    end
    while (stream.size() % WORD_NIBBLES != 0) stream.push_back(4'h0);
    for (int word = 0; word < STORE_DEPTH; word++) begin
      store_data[word]  = '0;
      store_error[word] = '0;
      if ((word + 1) * WORD_NIBBLES <= stream.size()) begin
        for (int n = 0; n < WORD_NIBBLES; n++)
        store_data[word][4*n+:4] = stream[word*WORD_NIBBLES+n];
      end
    end
  endtask

  // uncorrectable lanes, inside a segment or in a neighbour's lane of a word it shares
  task automatic place_errors();
    for (int seg = 0; seg < segment_count; seg++) begin
      int first, last, lane;
      first = segments[seg].first_lane;
      last  = segments[seg].end_lane - 1;
      if ($urandom_range(99) < error_inside) begin
        lane = $urandom_range(first, last);
        store_error[lane/STORE_LANES][lane%STORE_LANES] = 1'b1;
      end
      if ($urandom_range(99) < error_outside) begin
        if ($urandom_range(1) && first % STORE_LANES != 0) lane = first - 1;
        else if ((last + 1) % STORE_LANES != 0) lane = last + 1;
        else lane = -1;
        if (lane >= 0) store_error[lane/STORE_LANES][lane%STORE_LANES] = 1'b1;
      end
    end
    for (int seg = 0; seg < segment_count; seg++) begin
      for (int lane = segments[seg].first_lane; lane < segments[seg].end_lane; lane++) begin
        if (store_error[lane/STORE_LANES][lane%STORE_LANES]) segments[seg].poisoned = 1'b1;
      end
    end
  endtask

  // store port: in order, random latency from two cycles, never stalled
  typedef struct {
    int addr;
    int due;
  } pending_t;

  pending_t pending[$];
  int last_due;

  always @(posedge clk) begin
    word_req_ready <= $urandom_range(99) < ready_percent;
  end

  always @(posedge clk) begin
    if (clear) begin
      pending.delete();
    end else if (word_req_valid && word_req_ready) begin
      pending_t entry;
      entry.addr = word_req_addr;
      entry.due  = cycles + $urandom_range(2, latency_max);
      if (entry.due <= last_due) entry.due = last_due + 1;
      last_due = entry.due;
      pending.push_back(entry);
    end
  end

  always @(posedge clk) begin
    word_rsp_valid <= 1'b0;
    word_rsp_data <= 'x;
    word_rsp_lane_error <= 'x;
    if (!clear && pending.size() != 0 && pending[0].due <= cycles + 1) begin
      word_rsp_valid <= 1'b1;
      word_rsp_data <= store_data[pending[0].addr];
      word_rsp_lane_error <= store_error[pending[0].addr];
      void'(pending.pop_front());
    end
  end

  // expected rows, from the reference decoder and from the rows that were coded
  int active_seg[$];
  int next_row;

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (row_valid) begin
        if (active_seg.size() == 0) begin
          $error("row without a segment");
          errors++;
        end else begin
          int seg;
          seg = active_seg[0];
          if (row_index != 4'(next_row)) begin
            $error("segment %0d row index %0d, expected %0d", seg, row_index, next_row);
            errors++;
          end
          if (!segments[seg].wrong && !segments[seg].poisoned && next_row < segments[seg].steps) begin
            logic [PES-1:0][3:0] expected;
            int position;
            position = segments[seg].first_nibble;
            for (int s = 0; s <= next_row; s++)
            position += decode_record(stream, position, expected);
            if (row_data !== expected || expected !== source_rows[seg][next_row]) begin
              $error("segment %0d row %0d: %h, expected %h (coded %h)", seg, next_row, row_data,
                     expected, source_rows[seg][next_row]);
              errors++;
            end
            rows_checked++;
          end
          next_row++;
        end
      end
      if (seg_done) begin
        int seg;
        seg = active_seg.pop_front();
        if (next_row != segments[seg].steps) begin
          $error("segment %0d done after %0d rows of %0d", seg, next_row, segments[seg].steps);
          errors++;
        end
        if (seg_poisoned != segments[seg].poisoned) begin
          $error("segment %0d poisoned %0d, expected %0d", seg, seg_poisoned,
                 segments[seg].poisoned);
          errors++;
        end
        next_row = 0;
        segments_done++;
      end
    end
  end

  task automatic send_segment(input int seg);
    seg_valid <= 1'b1;
    seg_first_lane <= LANE_ADDR_MAX_W'(segments[seg].first_lane);
    seg_end_lane <= (LANE_ADDR_MAX_W + 1)'(segments[seg].end_lane);
    seg_first_step <= step_t'(seg * 11);
    seg_steps <= 4'(segments[seg].steps);
    do @(posedge clk); while (!seg_ready);
    active_seg.push_back(seg);
    seg_valid <= 1'b0;
    seg_first_lane <= 'x;
    seg_end_lane <= 'x;
    seg_steps <= 'x;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    if (!$value$plusargs("segments=%d", segment_count)) segment_count = 60;
    raw_percent = 10;
    uniform_percent = 20;
    short_percent = 20;
    ready_percent = 70;
    latency_max = 5;
    error_inside = 0;
    error_outside = 0;
    clear_percent = 0;
    wrong_percent = 0;
    case (test_name)
      "raw": raw_percent = 100;
      "uniform": uniform_percent = 100;
      "short": short_percent = 100;
      "errors": begin
        error_inside  = 25;
        error_outside = 50;
      end
      "clear": clear_percent = 20;
      "wrong": wrong_percent = 30;
      "rate": begin
        ready_percent = 100;
        latency_max   = 2;
        short_percent = 0;
      end
      default: ;
    endcase

    ctx = '0;
    clear = 1'b0;
    seg_valid = 1'b0;
    rst_n = 1'b0;
    build_store();
    place_errors();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int seg = 0; seg < segment_count; seg++) begin
      if (test_name != "rate") repeat ($urandom_range(2)) @(posedge clk);
      send_segment(seg);
      // a clear in mid-segment, at once followed by the next segment
      if ($urandom_range(99) < clear_percent) begin
        repeat ($urandom_range(1, 12)) @(posedge clk);
        if (active_seg.size() != 0) begin
          clear <= 1'b1;
          @(posedge clk);
          clear <= 1'b0;
          active_seg.delete();
          next_row = 0;
        end
      end
    end
    fork
      wait (active_seg.size() == 0);
      repeat (2000) @(posedge clk);
    join_any
    disable fork;
    if (active_seg.size() != 0) begin
      $error("%0d segments not done", active_seg.size());
      errors++;
    end
    $display("segdec %s PES=%0d word=%0d: %0d segments, %0d rows checked, %0d cycles", test_name,
             PES, WORD_W, segments_done, rows_checked, cycles);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
