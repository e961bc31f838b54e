module msw_tb_seg_dec
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int STORE_LANES = 16,
    localparam int WORD_W = STORE_LANES * LANE_W,
    localparam int ROW_W = PES * PTR_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  job_ctx_t                       ctx,
    input  logic                           seg_valid,
    output logic                           seg_ready,
    input  logic     [LANE_ADDR_MAX_W-1:0] seg_first_lane,
    input  logic     [  LANE_ADDR_MAX_W:0] seg_end_lane,
    input  step_t                          seg_first_step,
    input  logic     [                3:0] seg_steps,
    output logic                           word_req_valid,
    input  logic                           word_req_ready,
    output logic     [   STORE_ADDR_W-1:0] word_req_addr,
    input  logic                           word_rsp_valid,
    input  logic     [         WORD_W-1:0] word_rsp_data,
    input  logic     [    STORE_LANES-1:0] word_rsp_lane_error,
    output logic                           row_valid,
    output logic     [                3:0] row_index,
    output logic     [          ROW_W-1:0] row_data,
    output logic                           seg_done,
    output logic                           seg_poisoned
);

  localparam int WORD_NIBBLES = STORE_LANES * LANE_NIBBLES;
  localparam int NIB_W = $clog2(WORD_NIBBLES);
  localparam int LANE_SHIFT = $clog2(STORE_LANES);
  localparam int RECORD_NIBBLES = HEADER_NIBBLES + PES;
  localparam int RECORD_W = RECORD_NIBBLES * 4;
  localparam int LEN_W = $clog2(RECORD_NIBBLES + 1);
  // words a record can touch from any offset inside the first one
  localparam int REACH_WORDS = (WORD_NIBBLES - 1 + RECORD_NIBBLES + WORD_NIBBLES - 1) / WORD_NIBBLES;
  localparam int SLOTS = (REACH_WORDS + 2 > 4) ? REACH_WORDS + 2 : 4;
  localparam int SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int SLIDE_W = $clog2(REACH_WORDS + 1);
  localparam int SUM_W = $clog2(WORD_NIBBLES + RECORD_NIBBLES);
  localparam int REL_W = STORE_ADDR_W + 1;
  localparam int POS_W = LANE_ADDR_MAX_W + 4;
  localparam int TAG_W = 4 + 1;

  // segment state
  logic                                 busy;
  logic                                 parsing;
  logic                                 bad;
  logic [ STORE_ADDR_W-1:0]             req_addr;
  logic [        REL_W-1:0]             req_left;
  logic [        REL_W-1:0]             words;
  logic [        POS_W-1:0]             end_nibble;
  logic [   LANE_SHIFT-1:0]             first_low;
  logic [     LANE_SHIFT:0]             end_low;
  logic [        REL_W-1:0]             rsp_word;
  logic [ SLOT_COUNT_W-1:0]             inflight;
  logic [ SLOT_COUNT_W-1:0]             held;
  logic [        REL_W-1:0]             window_word;
  logic [        NIB_W-1:0]             offset;
  logic [              3:0]             count;
  logic [              3:0]             steps;
  logic [        SLOTS-1:0][WORD_W-1:0] slot;

  logic                                 seg_take;
  logic                                 req_take;
  logic                                 rsp_take;
  logic                                 advance;
  logic                                 busy_end;
  logic                                 tail_valid;
  logic                                 tail_bad;
  logic                                 last_seen;
  logic                                 check_bad;

  // segment geometry
  logic                                 empty;
  logic [ STORE_ADDR_W-1:0]             first_word;
  logic [ STORE_ADDR_W-1:0]             last_word;
  logic [LANE_ADDR_MAX_W:0]             end_from_first;
  logic [LANE_ADDR_MAX_W:0]             last_base;

  assign empty = seg_end_lane <= {1'b0, seg_first_lane};
  assign first_word = STORE_ADDR_W'(seg_first_lane >> LANE_SHIFT);
  assign last_word = STORE_ADDR_W'((seg_end_lane - 1'b1) >> LANE_SHIFT);
  assign end_from_first = seg_end_lane - ((LANE_ADDR_MAX_W + 1)'(first_word) << LANE_SHIFT);
  assign last_base = (LANE_ADDR_MAX_W + 1)'(last_word) << LANE_SHIFT;

  assign seg_ready = rst_n && !busy;
  assign seg_take = seg_valid && seg_ready;

  // word requests, only into room that no held or requested word takes
  assign word_req_valid = busy && parsing && req_left != '0 && (held + inflight) < SLOT_COUNT_W'(SLOTS);
  assign word_req_addr = req_addr;
  assign req_take = word_req_valid && word_req_ready;
  assign rsp_take = word_rsp_valid && inflight != '0;

  // lanes of the returned word inside the segment
  logic [STORE_LANES-1:0] own_lanes;

  always_comb begin
    for (int lane = 0; lane < STORE_LANES; lane++) begin
      own_lanes[lane] = 1'b1;
      if (rsp_word == '0 && lane < 32'(first_low)) own_lanes[lane] = 1'b0;
      if (rsp_word == words - 1'b1 && lane >= 32'(end_low)) own_lanes[lane] = 1'b0;
    end
  end

  // record window: words of the segment past its last one read as present zeros
  logic [       REACH_WORDS-1:0] present;
  logic [       REACH_WORDS-1:0] needed;
  logic                          window_ready;
  logic [REACH_WORDS*WORD_W-1:0] reach;
  logic [          RECORD_W-1:0] record;
  logic [             LEN_W-1:0] length;
  logic [             SUM_W-1:0] sum;
  logic [           SLIDE_W-1:0] slide;

  always_comb begin
    for (int x = 0; x < REACH_WORDS; x++) begin
      present[x] = (x < 32'(held)) || (32'(window_word) + x >= 32'(words));
      needed[x] = x * WORD_NIBBLES < 32'(offset) + RECORD_NIBBLES;
      reach[x*WORD_W+:WORD_W] = slot[x];
    end
  end

  assign window_ready = &(present | ~needed);
  assign advance = busy && parsing && window_ready;

  // the parse loop: offset, shifted record, length, next offset
  assign record = RECORD_W'(reach >> {offset, 2'b00});

  msw_tb_rec_parse #(
      .PES(PES)
  ) u_parse (
      .record(record),
      .length(length)
  );

  assign sum   = SUM_W'(offset) + SUM_W'(length);
  assign slide = SLIDE_W'(sum >> NIB_W);

  // window slides by whole words, the response lands above the held words
  logic [SLOTS-1:0][WORD_W-1:0] merged;

  always_comb begin
    merged = slot;
    for (int x = 0; x < SLOTS; x++) begin
      if (rsp_take && held == SLOT_COUNT_W'(x)) merged[x] = word_rsp_data;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_take) begin
      slot <= '0;
    end else if (advance) begin
      for (int x = 0; x < SLOTS; x++) begin
        slot[x] <= '0;
        for (int shift = 0; shift <= REACH_WORDS; shift++) begin
          if (slide == SLIDE_W'(shift) && x + shift < SLOTS) slot[x] <= merged[x+shift];
        end
      end
    end else begin
      slot <= merged;
    end
  end

  // segment control
  assign busy_end = busy && !parsing && inflight == '0 && !tail_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      busy <= 1'b0;
      parsing <= 1'b0;
      inflight <= '0;
      held <= '0;
      bad <= 1'b0;
    end else begin
      inflight <= inflight + SLOT_COUNT_W'(req_take) - SLOT_COUNT_W'(rsp_take);
      if (seg_take) begin
        busy <= 1'b1;
        parsing <= 1'b1;
        held <= '0;
        bad <= 1'b0;
      end else begin
        if (advance) begin
          if (32'(slide) >= 32'(held)) held <= SLOT_COUNT_W'(rsp_take);
          else held <= held - SLOT_COUNT_W'(slide) + SLOT_COUNT_W'(rsp_take);
          if (count == steps - 1'b1) parsing <= 1'b0;
        end else begin
          held <= held + SLOT_COUNT_W'(rsp_take);
        end
        if (rsp_take && |(word_rsp_lane_error & own_lanes)) bad <= 1'b1;
        if (check_bad) bad <= 1'b1;
        if (busy_end) busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seg_take) begin
      req_addr <= first_word;
      req_left <= empty ? '0 : REL_W'(last_word) - REL_W'(first_word) + 1'b1;
      words <= empty ? '0 : REL_W'(last_word) - REL_W'(first_word) + 1'b1;
      end_nibble <= empty ? '0 : POS_W'({end_from_first, 3'b000});
      first_low <= LANE_SHIFT'(seg_first_lane);
      end_low <= (LANE_SHIFT + 1)'(seg_end_lane - last_base);
      rsp_word <= '0;
      window_word <= '0;
      offset <= NIB_W'({seg_first_lane, 3'b000});
      count <= '0;
      steps <= seg_steps;
    end else begin
      if (req_take) begin
        req_addr <= req_addr + 1'b1;
        req_left <= req_left - 1'b1;
      end
      if (rsp_take) rsp_word <= rsp_word + 1'b1;
      if (advance) begin
        window_word <= window_word + REL_W'(slide);
        offset <= NIB_W'(sum);
        count <= count + 1'b1;
      end
    end
  end

  // parsed record, checked against the segment's lanes
  logic                parsed_valid;
  logic [RECORD_W-1:0] parsed_record;
  logic [   LEN_W-1:0] parsed_length;
  logic [   POS_W-1:0] parsed_start;
  logic [         3:0] parsed_index;
  logic                parsed_last;
  logic [   POS_W-1:0] parsed_end;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) parsed_valid <= 1'b0;
    else parsed_valid <= advance;
    parsed_record <= record;
    parsed_length <= length;
    parsed_start  <= (POS_W'(window_word) << NIB_W) | POS_W'(offset);
    parsed_index  <= count;
    parsed_last   <= count == steps - 1'b1;
  end

  // a record past the segment's end, or a last record that leaves whole lanes unused
  assign parsed_end = parsed_start + POS_W'(parsed_length);
  assign check_bad = parsed_valid && (parsed_end > end_nibble ||
      (parsed_last && parsed_end + POS_W'(LANE_NIBBLES) <= end_nibble));

  // expansion into rows
  logic             expand_valid;
  logic [TAG_W-1:0] expand_tag;
  logic             row_last;

  msw_tb_rec_expand #(
      .PES  (PES),
      .TAG_W(TAG_W)
  ) u_expand (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (parsed_valid),
      .in_tag   ({parsed_index, parsed_last}),
      .record   (parsed_record),
      .out_valid(expand_valid),
      .out_tag  (expand_tag),
      .row      (row_data)
  );

  assign row_valid = expand_valid;
  assign row_index = expand_tag[TAG_W-1:1];
  assign row_last = expand_valid && expand_tag[0];

  // a segment is done once its last row is out and its last word has returned
  assign seg_done = tail_valid && (row_last || last_seen);
  assign seg_poisoned = seg_done && tail_bad;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tail_valid <= 1'b0;
      last_seen  <= 1'b0;
    end else begin
      if (busy_end) begin
        tail_valid <= 1'b1;
        tail_bad   <= bad || check_bad;
      end
      if (seg_done) begin
        tail_valid <= 1'b0;
        last_seen  <= 1'b0;
      end else if (row_last) begin
        last_seen <= 1'b1;
      end
    end
  end

endmodule
