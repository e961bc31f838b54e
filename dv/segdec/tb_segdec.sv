module tb_segdec
  import msw_pkg::*;
  import msw_trace_pkg::*;
  import msw_ref_code_pkg::*;
#(
    parameter int PES = 16,
    parameter int STORE_LANES = 16
);

  localparam int WORD_W = STORE_LANES * LANE_W;
  localparam int ROW_W = PES * PTR_W;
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
  logic     [                3:0] seg_records;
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

  band_off_t [OFFSET_RING-1:0] ring;

  msw_tb_seg_dec #(
      .PES        (PES),
      .STORE_LANES(STORE_LANES)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .ctx                (ctx),
      .ring               (ring),
      .seg_valid          (seg_valid),
      .seg_ready          (seg_ready),
      .seg_first_lane     (seg_first_lane),
      .seg_end_lane       (seg_end_lane),
      .seg_first_step     (seg_first_step),
      .seg_steps          (seg_steps),
      .seg_records        (seg_records),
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

  // The walker's ring of pass offsets. The walker keeps the passes around its walk there, and the
  // bench keeps the sixteen passes around the one that the decoder looks up, so any segment of the
  // job finds its offsets.
  always_comb begin
    int center;
    center = int'(u_dut.u_active.lookup_pass);
    if (center > pass_lo.size() - 1) center = pass_lo.size() - 1;
    for (int entry = 0; entry < OFFSET_RING; entry++) begin
      int pass;
      pass = center - OFFSET_RING / 2 + (entry - center + OFFSET_RING / 2) % OFFSET_RING;
      if (pass < center - OFFSET_RING / 2) pass += OFFSET_RING;
      ring[entry] = (pass >= 0 && pass < pass_lo.size()) ? band_off_t'(pass_lo[pass]) : 'x;
    end
  end

  initial clk = 1'b0;
  always #1 clk = !clk;

  // test knobs
  string test_name;
  string report_name;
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
  int    partial_percent;
  int    neighbour_errors;
  int    unasked_errors;
  int    poisoned_segments;
  bit    dense;
  bit    span4;
  int    four_word_records;
  int    first_accept;
  int    last_done;

  // store image, lane errors and the segments laid into it
  logic [WORD_W-1:0] store_data[STORE_DEPTH];
  logic [STORE_LANES-1:0] store_error[STORE_DEPTH];
  bit stream[$];

  typedef struct {
    int first_lane;
    int end_lane;
    int steps;
    int records;
    int coded_steps;
    int first_bit;
    longint first_step;
    bit poisoned;
    bit wrong;
    int parse_end;
  } segment_t;

  segment_t segments[MAX_SEGMENTS];
  logic [ROW_W-1:0] source_rows[MAX_SEGMENTS][11];
  int errors;
  int rows_checked;
  int segments_done;
  int cycles;
  longint job_steps;
  code_geom_t geom;
  // an adaptive job moves its band by up to D columns at every pass from pass 2 on
  bit adaptive = 1'b0;
  int pass_lo[$];
  code_row_t expected_rows[MAX_SEGMENTS][$];
  bit reference_ok[MAX_SEGMENTS];
  int busy_cycles;

  always @(posedge clk) cycles <= cycles + 1;

  // job geometry of the bench, within the specification's limits
  task automatic random_job();
    int group_rows, margin;
    ctx = '0;
    ctx.group_log2 = 3'($urandom_range(2));
    ctx.group_pos = core_id_t'($urandom_range((1 << ctx.group_log2) - 1));
    group_rows = PES << ctx.group_log2;
    margin = wrap_margin(ctx.group_log2);
    ctx.band_width =
        band_width_t'(dense ? $urandom_range(2 * PES + 8, 400) : $urandom_range(8, 300));
    ctx.period = period_t'((ctx.band_width > 2 * group_rows + margin) ? ctx.band_width :
                           2 * group_rows + margin);
    ctx.query_len = qlen_t
        '(dense ? $urandom_range(group_rows, 3 * group_rows) : $urandom_range(1, 3 * group_rows));
    ctx.passes = pass_t'((ctx.query_len + group_rows - 1) / group_rows);
    ctx.band_lo = band_lo_t'($urandom_range(0, ctx.band_width + 40)) - band_lo_t'(ctx.band_width);
    ctx.target_len = tlen_t'($urandom_range(1, ctx.query_len + 2 * ctx.band_width));
    if (dense) begin
      ctx.band_lo = '0;
      ctx.target_len = tlen_t'(ctx.query_len + ctx.band_width);
    end
    job_steps = longint'(ctx.passes) * ctx.period + 2 * PES;
    geom = code_geometry(
        PES,
        ctx.period,
        ctx.band_width,
        ctx.band_lo,
        ctx.query_len,
        ctx.target_len,
        ctx.group_log2,
        ctx.group_pos
    );
    pass_lo.delete();
    if (adaptive) begin
      // One core with a band at least as wide as the period, so the PEs of a step after the wrap
      // belong to two passes. The previous pass's cells of such a step lie at the band's right
      // end, so the target ends where the moving band's right end crosses it.
      int step;
      int direction;
      ctx.group_log2 = '0;
      ctx.group_pos = '0;
      group_rows = PES;
      margin = wrap_margin(0);
      step = $urandom_range(PES / 2, MAX_BAND_SHIFT);
      ctx.band_step = band_shift_t'(step);
      ctx.band_width = band_width_t'($urandom_range(2 * PES + margin + step, 400));
      if (step > ctx.band_width / 2) ctx.band_step = band_shift_t'(ctx.band_width / 2);
      step = int'(ctx.band_step);
      ctx.period = period_t'(ctx.band_width);
      ctx.query_len = qlen_t'($urandom_range(3 * group_rows, 6 * group_rows));
      ctx.passes = pass_t'((ctx.query_len + group_rows - 1) / group_rows);
      ctx.band_lo = band_lo_t'(-int'(ctx.band_width) / 2);
      direction = (step > group_rows) ? -1 : 1;
      ctx.target_len = tlen_t'(ctx.query_len + ctx.band_width / ((direction < 0) ? 4 : 2));
      job_steps = longint'(ctx.passes) * ctx.period + 2 * PES;
      geom = code_geometry(
          PES,
          ctx.period,
          ctx.band_width,
          ctx.band_lo,
          ctx.query_len,
          ctx.target_len,
          ctx.group_log2,
          ctx.group_pos
      );
      for (int pass = 0; pass < ctx.passes; pass++) begin
        pass_lo.push_back((pass < 2) ? int'(ctx.band_lo) : pass_lo[pass-1] + (($urandom_range(0, 3
                          ) == 0) ? -direction : direction) * step);
      end
      code_set_offsets(geom, pass_lo);
    end
  endtask

  function automatic int pick_pointer(input int palette, input int hit, input int second);
    if ($urandom_range(99) < hit) return PRIMARY[palette];
    if ($urandom_range(99) < second) return SECONDARY[palette];
    return $urandom_range(15);
  endfunction

  // dense segments start where most PEs are active, and where all are for two steps
  // when a raw record must follow a coded one
  function automatic longint pick_first_step();
    longint first;
    for (int attempt = 0; attempt < 200; attempt++) begin
      first = longint'($urandom_range(0, int'(job_steps)));
      if (!dense) return first;
      if (span4 && code_active(
              geom, first
          ).count == PES && code_active(
              geom, first + 1
          ).count == PES)
        return first;
      if (!span4 && code_active(geom, first).count >= PES / 2) return first;
    end
    return first;
  endfunction

  // a full record of all PEs whose length puts the next record at the last bit of a word
  function automatic void fill_span_record(input int position, inout int cells[]);
    int target, misses, literals;
    target   = (WORD_W - 1 - (position + 2 + FLAG_BITS + PES + SPLIT_BITS + 4) % WORD_W + WORD_W) %
        WORD_W;
    literals = (target > PES) ? (target - PES + 3) / 4 : 0;
    misses = target - 4 * literals;
    foreach (cells[t]) cells[t] = (t < literals) ? 15 : (t < misses) ? SECONDARY[0] : PRIMARY[0];
  endfunction

  // segments back to back from a random lane, each padded to a lane
  task automatic build_store();
    int lane;
    lane = $urandom_range(3 * STORE_LANES);
    for (int b = 0; b < lane * LANE_W; b++) stream.push_back(1'($urandom));
    for (int seg = 0; seg < segment_count; seg++) begin
      int steps, low, high, split, hit, second;
      int kinds[11];
      int counts[11];
      group_flags_t own_flags[11];
      bit bodies[11][$];
      code_state_t state;
      longint first;
      code_active_t previous;
      logic [PES-1:0][3:0] previous_row;
      bit flagged;
      steps = ($urandom_range(99) < short_percent) ? $urandom_range(1, 11) : 11;
      first = pick_first_step();
      segments[seg].first_lane = stream.size() / LANE_W;
      segments[seg].first_bit = stream.size();
      segments[seg].first_step = first;
      segments[seg].steps = steps;
      segments[seg].records = steps;
      segments[seg].coded_steps = steps;
      segments[seg].wrong = 1'b0;
      segments[seg].poisoned = 1'b0;
      state.valid = 1'b0;
      previous_row = '0;
      flagged = 1'b0;
      low = $urandom_range(3);
      high = $urandom_range(3);
      split = 0;
      hit = $urandom_range(100);
      second = $urandom_range(100);
      for (int s = 0; s < steps; s++) begin
        code_active_t set;
        int cells[];
        int pe_of[];
        int kind;
        bit row_step;
        logic [PES-1:0][3:0] row;
        set = code_active(geom, first + s);
        row_step = s > 0 && previous.count != 0 && set.count != 0 &&
            set.first_row == previous.first_row + 1;
        previous = set;
        if ($urandom_range(99) < 30) split = $urandom_range(set.count);
        if ($urandom_range(99) < 10) low = $urandom_range(3);
        if ($urandom_range(99) < 10) high = $urandom_range(3);
        if (split > set.count) split = set.count;
        kind = ($urandom_range(99) < raw_percent) ?
            3 : ($urandom_range(99) < 60) ? $urandom_range(1) : 2;
        cells = new[set.count];
        pe_of = new[set.count];
        row = '0;
        foreach (cells[t]) begin
          int palette;
          palette = (t < split) ? low : high;
          pe_of[t] = (set.first_pe + t) % PES;
          cells[t] = ($urandom_range(99) < uniform_percent) ? PRIMARY[palette] :
              pick_pointer(palette, hit, second);
          row[pe_of[t]] = 4'(cells[t]);
        end
        if (span4 && s == 0 && set.count == PES) begin
          kind  = 2;
          split = 0;
          low   = 0;
          high  = 0;
          fill_span_record(stream.size(), cells);
          foreach (cells[t]) row[pe_of[t]] = 4'(cells[t]);
        end
        if (span4 && s == 1) kind = 3;
        if (raw_percent == 100) kind = 3;
        source_rows[seg][s] = row;
        // the reference encoder codes every record the bench does not force
        if (span4 && s < 2 || kind == 3) begin
          encode_record(cells, pe_of, previous_row, kind, split, low, high, row_step, flagged,
                        state, kinds[s], bodies[s], own_flags[s]);
        end else begin
          int cell_queue[$];
          int pe_queue[$];
          code_mask_t flags;
          cell_queue = cells;
          pe_queue   = pe_of;
          code_encode(PES, cell_queue, pe_queue, code_row_t'(previous_row), row_step, flagged,
                      state, kinds[s], bodies[s], flags);
          own_flags[s] = flags[FLAG_BITS-1:0];
        end
        if (kinds[s] == 3) own_flags[s] = '0;
        counts[s] = set.count;
        flagged = set.count != 0;
        previous_row = row;
        if (state.valid) begin
          split = state.split;
          low   = state.low;
          high  = state.high;
        end
      end
      // each record but the last carries the group flags of the one after it
      for (int s = 0; s < steps; s++) begin
        if (counts[s] == 0) continue;
        push_value(stream, kinds[s], 2);
        if (s + 1 < steps)
          for (int u = 0; u < FLAG_BITS; u++)
          stream.push_back((counts[s+1] != 0) ? own_flags[s+1][u] : 1'b0);
        for (int b = 0; b < bodies[s].size(); b++) stream.push_back(bodies[s][b]);
      end
      while (stream.size() % LANE_W != 0) stream.push_back(1'b0);
      segments[seg].end_lane = stream.size() / LANE_W;
      // a segment asked for more or fewer records than its lanes hold
      if ($urandom_range(99) < wrong_percent) begin
        segments[seg].wrong = 1'b1;
        if (steps > 1 && $urandom_range(1)) segments[seg].steps = steps - 1;
        else if (steps < 11) segments[seg].steps = steps + 1;
        else segments[seg].steps = steps - 1;
      end
      // the walker asks for the records up to its cell only
      if ($urandom_range(99) < partial_percent) segments[seg].steps = $urandom_range(1, steps);
    end
    for (int b = 0; b < 4 * WORD_W; b++) stream.push_back(1'($urandom));
    while (stream.size() % WORD_W != 0) stream.push_back(1'b0);
    // where the asked records end, by the reference decoder; a count above the records
    // held shows only where the last record ends past the segment
    for (int seg = 0; seg < segment_count; seg++) begin
      logic [PES-1:0][3:0] row;
      logic [PES-1:0][3:0] previous_row;
      group_flags_t flags;
      bit flagged;
      code_state_t state;
      code_active_t previous;
      int position;
      state.valid = 1'b0;
      previous_row = '0;
      flags = '0;
      flagged = 1'b0;
      position = segments[seg].first_bit;
      for (int s = 0; s < segments[seg].steps; s++) begin
        code_active_t set;
        bit row_step;
        bit flags_field;
        set = code_active(geom, segments[seg].first_step + s);
        row_step = s > 0 && previous.count != 0 && set.count != 0 &&
            set.first_row == previous.first_row + 1;
        previous = set;
        flags_field = s + 1 < segments[seg].records;
        if (set.count == PES && read_value(
                stream, position, 2
            ) == 3 &&
                (position % WORD_W) + 2 + (flags_field ? FLAG_BITS : 0) + 4 * PES > 3 * WORD_W)
          four_word_records++;
        position += decode_record(
            stream, position, set, row_step, flags_field, state, flagged, flags, previous_row, row
        );
      end
      segments[seg].parse_end = position;
      reference_ok[seg] = code_decode_segment(
          geom,
          stream,
          segments[seg].first_lane,
          segments[seg].end_lane,
          segments[seg].first_step,
          segments[seg].records,
          segments[seg].steps,
          expected_rows[seg]
      );
      // a wrong count can also end in a short record that the reference decoder refuses
      if (reference_ok[seg] ? segments[seg].poisoned : !segments[seg].wrong) begin
        $error("segment %0d: the reference decoder finds it %s", seg,
               reference_ok[seg] ? "sound" : "malformed");
        errors++;
      end
      segments[seg].poisoned = position > segments[seg].end_lane * LANE_W;
    end
    for (int word = 0; word < STORE_DEPTH; word++) begin
      store_data[word]  = '0;
      store_error[word] = '0;
      if ((word + 1) * WORD_W <= stream.size()) begin
        for (int b = 0; b < WORD_W; b++) store_data[word][b] = stream[word*WORD_W+b];
      end
    end
  endtask

  // uncorrectable lanes, inside a segment or in a neighbour's lane of a word it shares
  task automatic place_errors();
    for (int seg = 0; seg < segment_count; seg++) begin
      int first, last, lane;
      first = segments[seg].first_lane;
      last  = segments[seg].end_lane - 1;
      if ($urandom_range(99) < error_inside && last >= first) begin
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
    // only lanes that the asked records cover count
    for (int seg = 0; seg < segment_count; seg++) begin
      int covered_end;
      covered_end = (segments[seg].parse_end + LANE_W - 1) / LANE_W;
      for (int lane = segments[seg].first_lane; lane < covered_end; lane++) begin
        if (store_error[lane/STORE_LANES][lane%STORE_LANES]) segments[seg].poisoned = 1'b1;
      end
    end
    // sound segments that share a word with an uncorrectable lane outside their own lanes,
    // or hold one past their asked records
    for (int seg = 0; seg < segment_count; seg++) begin
      int first_word, last_word;
      if (segments[seg].poisoned || segments[seg].end_lane <= segments[seg].first_lane) continue;
      first_word = segments[seg].first_lane / STORE_LANES;
      last_word  = (segments[seg].end_lane - 1) / STORE_LANES;
      for (int lane = first_word * STORE_LANES; lane < (last_word + 1) * STORE_LANES; lane++) begin
        if (store_error[lane/STORE_LANES][lane%STORE_LANES]) begin
          if (lane < segments[seg].first_lane || lane >= segments[seg].end_lane) neighbour_errors++;
          else unasked_errors++;
        end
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
          if (!segments[seg].poisoned && next_row < segments[seg].coded_steps) begin
            logic [PES-1:0][3:0] expected;
            expected = ROW_W'(expected_rows[seg][next_row]);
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
        if (seg_poisoned) poisoned_segments++;
        if (seg_poisoned != segments[seg].poisoned) begin
          $error("segment %0d poisoned %0d, expected %0d", seg, seg_poisoned,
                 segments[seg].poisoned);
          errors++;
        end
        next_row = 0;
        segments_done++;
        last_done = cycles;
      end
    end
  end

  task automatic send_segment(input int seg);
    seg_valid <= 1'b1;
    seg_first_lane <= LANE_ADDR_MAX_W'(segments[seg].first_lane);
    seg_end_lane <= (LANE_ADDR_MAX_W + 1)'(segments[seg].end_lane);
    seg_first_step <= step_t'(segments[seg].first_step);
    seg_steps <= 4'(segments[seg].steps);
    seg_records <= 4'(segments[seg].records);
    do @(posedge clk); while (!seg_ready);
    active_seg.push_back(seg);
    if (seg == 0) first_accept = cycles;
  endtask

  // The segment port is dropped only where no segment follows in the same time step,
  // because in a process that waits on events, a Verilator model keeps the first of two
  // nonblocking writes to one variable in a time step (Verilator issue 8346), and the
  // drop would hide the next segment.
  task automatic idle_segment();
    seg_valid <= 1'b0;
    seg_first_lane <= 'x;
    seg_end_lane <= 'x;
    seg_steps <= 'x;
    seg_records <= 'x;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    if (!$value$plusargs("name=%s", report_name)) report_name = {"segdec_", test_name};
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
    partial_percent = 0;
    case (test_name)
      "raw": begin
        raw_percent = 100;
        dense = 1'b1;
      end
      "uniform": uniform_percent = 100;
      "short": short_percent = 100;
      "errors": begin
        dense = 1'b1;
        error_inside = 25;
        error_outside = 50;
      end
      "clear": clear_percent = 20;
      "wrong": wrong_percent = 30;
      "partial": begin
        dense = 1'b1;
        partial_percent = 60;
        error_inside = 60;
      end
      "span4": begin
        dense = 1'b1;
        span4 = 1'b1;
        short_percent = 0;
      end
      "rate": begin
        dense = 1'b1;
        ready_percent = 100;
        latency_max = 2;
        short_percent = 0;
      end
      "band": adaptive = 1'b1;
      default: ;
    endcase

    random_job();
    clear = 1'b0;
    seg_valid = 1'b0;
    rst_n = 1'b0;
    build_store();
    place_errors();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int seg = 0; seg < segment_count; seg++) begin
      int gap;
      gap = (test_name != "rate") ? $urandom_range(2) : 0;
      if (gap != 0) begin
        idle_segment();
        repeat (gap) @(posedge clk);
      end
      send_segment(seg);
      // a clear in mid-segment, at once followed by the next segment
      if ($urandom_range(99) < clear_percent) begin
        idle_segment();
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
    idle_segment();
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
    $display("job: band %0d, period %0d, query %0d, target %0d, lo %0d, group %0d of %0d",
             ctx.band_width, ctx.period, ctx.query_len, ctx.target_len, ctx.band_lo, ctx.group_pos,
             1 << ctx.group_log2);
    if (adaptive) $display("pass offsets %p", pass_lo);
    $display("rows a cycle from the first segment to the last done: %0.2f",
             real'(rows_checked) / real'(last_done - first_accept + 1));
    if (error_inside != 0 || error_outside != 0) begin
      $display(
          "poisoned segments %0d, sound ones beside an error in a shared word %0d, with one past their asked records %0d",
          poisoned_segments, neighbour_errors, unasked_errors);
      if (poisoned_segments == 0 || (error_outside != 0 && neighbour_errors == 0) ||
          (partial_percent != 0 && unasked_errors == 0)) begin
        $error("a poison case was not exercised");
        errors++;
      end
    end
    if (span4) begin
      $display("raw records across four words: %0d", four_word_records);
      if (four_word_records == 0) begin
        $error("no raw record across four words");
        errors++;
      end
    end
    if (errors == 0) $display("TEST %s PASS", report_name);
    else $display("TEST %s FAIL: %0d errors", report_name, errors);
    $finish;
  end

endmodule
