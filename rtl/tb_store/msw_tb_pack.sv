module msw_tb_pack
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter  int PES         = 64,
    parameter  int STORE_LANES = 16,
    localparam int RECORD_W    = record_max_bits(PES),
    localparam int LENGTH_W    = $clog2(RECORD_W + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,
    input  logic                                  rec_valid,
    output logic                                  rec_ready,
    input  logic         [          RECORD_W-1:0] rec_data,
    input  logic         [          LENGTH_W-1:0] rec_length,
    input  logic                                  rec_last,
    output logic                                  store_write,
    output logic         [      STORE_ADDR_W-1:0] store_addr,
    output logic         [STORE_LANES*LANE_W-1:0] store_data,
    output logic                                  index_write,
    output logic         [     BLOCK_INDEX_W-1:0] index_addr,
    output index_entry_t                          index_data,
    output logic                                  overflow,
    output logic                                  lose,
    output logic                                  done,
    output logic         [       BLOCK_INDEX_W:0] blocks,
    output logic         [     LANE_ADDR_MAX_W:0] end_lane
);

  localparam int WORD_W = STORE_LANES * LANE_W;
  localparam int ACC_W = 2 * WORD_W + 2 * RECORD_W + LANE_W;
  localparam int FILL_W = $clog2(ACC_W + 1);
  localparam int LANE_BITS_W = $clog2(LANE_W);
  localparam int LANE_SHIFT = $clog2(STORE_LANES);
  localparam int LANE_ADDR_W = STORE_ADDR_W + LANE_SHIFT;
  localparam int TOTAL_LANES = STORE_DEPTH * STORE_LANES;
  localparam int BLOCK_MAX_LANES = (BLOCK_STEPS * RECORD_W + LANE_W - 1) / LANE_W + SEGMENTS;

  logic [       ACC_W-1:0] acc;
  logic [      FILL_W-1:0] fill;
  logic [STORE_ADDR_W-1:0] word_addr;
  logic [BLOCK_STEP_W-1:0] slot;
  logic [ BLOCK_INDEX_W:0] block;
  logic [ LANE_ADDR_W-1:0] seg0_lane;
  logic [SEG_OFFSET_W-1:0] seg1_offset;
  logic                    stopped;
  logic                    flushing;

  logic [      FILL_W-1:0] lanes_filled;

  assign lanes_filled = (fill + FILL_W'(LANE_W - 1)) >> LANE_BITS_W;

  // complete words leave first
  logic                  word_full;
  logic [     ACC_W-1:0] acc_shifted;
  logic [    FILL_W-1:0] fill_shifted;
  logic [STORE_ADDR_W:0] word_addr_next;

  assign word_full = fill >= FILL_W'(WORD_W);
  assign acc_shifted = word_full ? (acc >> WORD_W) : acc;
  assign fill_shifted = word_full ? fill - FILL_W'(WORD_W) : fill;
  assign word_addr_next = {1'b0, word_addr} + (STORE_ADDR_W + 1)'(word_full);

  // record placement, segments start on a lane
  logic                 segment_start;
  logic [   FILL_W-1:0] base;
  logic [LANE_ADDR_W:0] base_lane;
  logic                 fits;
  logic                 full;
  logic                 accept;

  assign segment_start = (slot == '0) || (slot == BLOCK_STEP_W'(SEG1_FIRST)) ||
      (slot == BLOCK_STEP_W'(SEG2_FIRST));
  assign base = segment_start ? ((fill_shifted + FILL_W'(LANE_W - 1)) & ~FILL_W'(LANE_W - 1)) :
      fill_shifted;
  assign base_lane = (LANE_ADDR_W + 1)'(word_addr_next << LANE_SHIFT) +
      (LANE_ADDR_W + 1)'(base >> LANE_BITS_W);

  // a record waits while the accumulator drains, a full store or index ends the stream
  always_comb begin
    fits = (32'(base) + 32'(rec_length) <= ACC_W);
    full = 1'b0;
    if (slot == '0) begin
      if (block == (BLOCK_INDEX_W + 1)'(TB_INDEX_DEPTH)) full = 1'b1;
      if (32'(base_lane) + BLOCK_MAX_LANES > TOTAL_LANES) full = 1'b1;
    end
  end

  assign rec_ready = stopped || full || fits;
  assign accept = rec_valid && !stopped && !full && fits;
  assign lose = rec_valid && !stopped && full;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      acc <= '0;
      fill <= '0;
      word_addr <= '0;
      slot <= '0;
      block <= '0;
      seg0_lane <= '0;
      seg1_offset <= '0;
      stopped <= 1'b0;
      flushing <= 1'b0;
      overflow <= 1'b0;
      done <= 1'b0;
      end_lane <= '0;
    end else begin
      acc <= acc_shifted;
      fill <= fill_shifted;
      word_addr <= word_addr_next[STORE_ADDR_W-1:0];

      if (accept) begin
        acc  <= acc_shifted | (ACC_W'(rec_data) << base);
        fill <= base + FILL_W'(rec_length);
        slot <= slot + 1'b1;
        if (slot == '0) seg0_lane <= base_lane[LANE_ADDR_W-1:0];
        if (slot == BLOCK_STEP_W'(SEG1_FIRST)) seg1_offset <= SEG_OFFSET_W'(base_lane - seg0_lane);
        if (slot == BLOCK_STEP_W'(BLOCK_STEPS - 1) || rec_last) block <= block + 1'b1;
        if (rec_last) begin
          stopped  <= 1'b1;
          flushing <= 1'b1;
        end
      end else if (lose) begin
        stopped  <= 1'b1;
        flushing <= 1'b1;
        overflow <= 1'b1;
      end

      // the last partial word is written once, after the full ones
      if (flushing && !word_full && !done) begin
        done <= 1'b1;
        end_lane <= (LANE_ADDR_MAX_W + 1)'({word_addr, LANE_SHIFT'(0)}) +
            (LANE_ADDR_MAX_W + 1)'(lanes_filled);
      end
    end
  end

  assign blocks = block;

  // store writes
  always_comb begin
    store_write = 1'b0;
    store_addr  = word_addr;
    store_data  = acc[WORD_W-1:0];
    if (word_full) store_write = 1'b1;
    else if (flushing && !done && fill != '0) store_write = 1'b1;
  end

  // index entry once the block is complete or the stream ends
  logic [SEG_OFFSET_W-1:0] seg2_now;
  logic [SEG_OFFSET_W-1:0] seg1_now;
  logic [ LANE_ADDR_W-1:0] seg0_now;
  logic [SEG_OFFSET_W-1:0] seg2_offset;

  always_ff @(posedge clk) begin
    if (accept && slot == BLOCK_STEP_W'(SEG2_FIRST))
      seg2_offset <= SEG_OFFSET_W'(base_lane - seg0_lane);
    if (accept && slot == '0) seg2_offset <= '0;
  end

  assign seg0_now = (slot == '0) ? base_lane[LANE_ADDR_W-1:0] : seg0_lane;
  assign seg1_now = (slot == BLOCK_STEP_W'(SEG1_FIRST)) ? SEG_OFFSET_W'(base_lane - seg0_lane) :
      (slot < BLOCK_STEP_W'(SEG1_FIRST)) ? '0 : seg1_offset;
  assign seg2_now = (slot == BLOCK_STEP_W'(SEG2_FIRST)) ? SEG_OFFSET_W'(base_lane - seg0_lane) :
      (slot < BLOCK_STEP_W'(SEG2_FIRST)) ? '0 : seg2_offset;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      index_write <= 1'b0;
    end else begin
      index_write <= accept && (slot == BLOCK_STEP_W'(BLOCK_STEPS - 1) || rec_last);
    end
    index_addr <= block[BLOCK_INDEX_W-1:0];
    index_data <= '{
        seg2_offset: seg2_now,
        seg1_offset: seg1_now,
        seg0_lane: LANE_ADDR_MAX_W'(seg0_now)
    };
  end

endmodule
