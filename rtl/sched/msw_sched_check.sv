module msw_sched_check
  import msw_pkg::*;
  import msw_sched_pkg::*;
#(
    parameter int PES_PER_CORE = 64
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            in_valid,
    output logic            in_ready,
    input  desc_t           in_desc,
    input  logic     [15:0] in_index,
    input  logic     [ 2:0] wdog_scale,
    input  logic     [15:0] wdog_latency,
    output logic            out_valid,
    input  logic            out_ready,
    output job_rec_t        out_rec,
    output logic            busy
);

  localparam int PES_LOG2 = $clog2(PES_PER_CORE);
  localparam int SIGNED_W = 19;
  localparam int PRODUCT_PT_W = PASS_W + PERIOD_W;
  localparam int PRODUCT_PL_W = PASS_W + 1 + 16;
  localparam int SUM_BASE_W = PRODUCT_PT_W + 1;
  localparam int SHIFTED_W = SUM_BASE_W + 7;
  localparam int SPAN_W = BAND_SHIFT_W + PASS_W;
  localparam int REACH_W = SIGNED_W + 2;

  typedef logic signed [SIGNED_W-1:0] wide_t;
  typedef logic signed [REACH_W-1:0] reach_t;
  typedef logic [SPAN_W-1:0] span_t;

  // descriptor fields of the job record, carried to the last stage
  typedef struct packed {
    logic [31:0] tag;
    logic [15:0] desc_index;
    logic [63:0] query_addr;
    logic [63:0] target_addr;
    logic [63:0] cigar_addr;
    logic [15:0] cigar_cap;
    mode_e       mode;
    logic        score_only;
    penalty_t    gap_open;
    penalty_t    gap_extend;
    matrix_t     matrix;
    band_lo_t    band_lo;
    band_width_t band_width;
    qlen_t       query_len;
    tlen_t       target_len;
    logic [2:0]  group_log2;
    period_t     period;
    pass_t       passes;
    band_shift_t band_step;
    zdrop_t      zdrop;
  } fields_t;

  // the stages move together, so a stall at the head holds the whole pipeline.
  logic advance;

  assign advance  = !out_valid || out_ready;
  assign in_ready = rst_n && advance;

  // stage 1: capture
  logic         valid_1;
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t        desc_1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [15:0] index_1;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_1 <= 1'b0;
    else if (advance) valid_1 <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (advance && in_valid) begin
      desc_1  <= in_desc;
      index_1 <= in_index;
    end
  end

  // stage 2: rules, passes and period
  logic        [         2:0] group_log2_1;
  logic        [         4:0] size_log2_1;
  logic        [  QLEN_W-1:0] query_last_1;
  logic        [  QLEN_W-1:0] pass_last_1;
  logic        [        11:0] cores_n_1;
  logic        [        11:0] period_min_1;
  logic        [PERIOD_W-1:0] period_1;
  logic        [        15:0] half_width_1;
  band_shift_t                step_1;
  pass_t                      reach_passes_1;
  pass_t                      clip_passes_1;
  wide_t                      query_1;
  wide_t                      target_1;
  wide_t                      band_lo_1;
  wide_t                      width_1;
  wide_t                      reach_low_1;
  wide_t                      reach_high_1;
  wide_t                      local_last_1;
  logic                       bounded_1;
  logic                       local_bad_1;
  logic                       range_bad_1;

  assign group_log2_1 = (desc_1.group_log2 > 3'(MAX_GROUP_LOG2)) ? 3'(MAX_GROUP_LOG2) : desc_1.group_log2;
  assign size_log2_1 = 5'(group_log2_1) + 5'(PES_LOG2);
  assign query_last_1 = desc_1.query_len - 1'b1;
  assign cores_n_1 = 12'd1 << size_log2_1;
  assign pass_last_1 = query_last_1 >> size_log2_1;

  // step of the band, which also lengthens the pass
  assign half_width_1 = desc_1.band_width >> 1;
  assign step_1 = (16'(desc_1.band_shift) < half_width_1) ? desc_1.band_shift :
      BAND_SHIFT_W'(half_width_1);
  assign period_min_1 = (cores_n_1 << 1) + (12'd8 << group_log2_1) + 12'd40 + 12'(step_1);
  assign period_1 = (12'(desc_1.band_width) > period_min_1) ? 12'(desc_1.band_width) : period_min_1;

  // steps left after pass 1 and after pass 2, P-2 and P-3 held at 0
  assign reach_passes_1 = (pass_last_1 == '0) ? '0 : PASS_W'(pass_last_1 - 1'b1);
  assign clip_passes_1 = (pass_last_1 <= QLEN_W'(1)) ? '0 : PASS_W'(pass_last_1 - 2'd2);

  assign query_1 = wide_t'({1'b0, desc_1.query_len});
  assign target_1 = wide_t'({1'b0, desc_1.target_len});
  assign band_lo_1 = wide_t'(desc_1.band_lo);
  assign width_1 = wide_t'({1'b0, desc_1.band_width});

  // offsets whose band holds the end cell (global) or a cell of row Nq-1 (semi-global)
  assign bounded_1 = (desc_1.mode == MODE_GLOBAL) || (desc_1.mode == MODE_SEMI);
  assign reach_low_1 = (desc_1.mode == MODE_GLOBAL) ? target_1 - query_1 - width_1 + wide_t'(1) :
      wide_t'(2) - query_1 - width_1;
  assign reach_high_1 = target_1 - query_1;

  // local mode needs one computed cell in the static band
  assign local_last_1 = query_1 + band_lo_1 + width_1 - wide_t'(2);
  assign local_bad_1 = (desc_1.mode == MODE_LOCAL)
      && ((band_lo_1 >= target_1) || (local_last_1 < 0));

  assign range_bad_1 = (desc_1.mode == MODE_INVALID)
      || (desc_1.query_len == '0) || (desc_1.query_len > QLEN_W'(MAX_QUERY_LEN))
      || (desc_1.target_len == '0) || (desc_1.target_len > TLEN_W'(MAX_TARGET_LEN))
      || (desc_1.band_width == '0) || (desc_1.band_width > 16'(MAX_BAND_WIDTH))
      || (desc_1.group_log2 > 3'(MAX_GROUP_LOG2))
      || (desc_1.band_shift > BAND_SHIFT_W'(MAX_BAND_SHIFT))
      || (!desc_1.score_only && (desc_1.cigar_addr[1:0] != 2'b00));

  logic        valid_2;
  logic        invalid_2;
  fields_t     fields_2;
  band_shift_t step_2;
  pass_t       reach_passes_2;
  pass_t       clip_passes_2;
  wide_t       reach_low_2;
  wide_t       reach_high_2;
  wide_t       band_lo_2;
  logic        bounded_2;
  logic        clip_free_2;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_2 <= 1'b0;
    else if (advance) valid_2 <= valid_1;
  end

  always_ff @(posedge clk) begin
    if (advance && valid_1) begin
      step_2 <= step_1;
      reach_passes_2 <= reach_passes_1;
      clip_passes_2 <= clip_passes_1;
      reach_low_2 <= reach_low_1;
      reach_high_2 <= reach_high_1;
      band_lo_2 <= band_lo_1;
      bounded_2 <= bounded_1;
      clip_free_2 <= !bounded_1 || (pass_last_1 <= QLEN_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_1) begin
      invalid_2 <= range_bad_1 || local_bad_1;
      fields_2.tag <= desc_1.tag;
      fields_2.desc_index <= index_1;
      fields_2.query_addr <= desc_1.query_addr;
      fields_2.target_addr <= desc_1.target_addr;
      fields_2.cigar_addr <= desc_1.cigar_addr;
      fields_2.cigar_cap <= desc_1.cigar_cap;
      fields_2.mode <= desc_1.mode;
      fields_2.score_only <= desc_1.score_only;
      fields_2.gap_open <= desc_1.gap_open;
      fields_2.gap_extend <= desc_1.gap_extend;
      fields_2.matrix <= desc_1.matrix;
      fields_2.band_lo <= desc_1.band_lo;
      fields_2.band_width <= BAND_W_W'(desc_1.band_width);
      fields_2.query_len <= desc_1.query_len;
      fields_2.target_len <= desc_1.target_len;
      fields_2.group_log2 <= desc_1.group_log2;
      fields_2.period <= period_1;
      fields_2.passes <= PASS_W'(pass_last_1) + 1'b1;
      fields_2.band_step <= step_1;
      fields_2.zdrop <= desc_1.zdrop;
    end
  end

  // stage 3: products
  logic                       valid_3;
  logic                       invalid_3;
  fields_t                    fields_3;
  logic    [PRODUCT_PT_W-1:0] pass_time_3;
  logic    [PRODUCT_PL_W-1:0] round_trips_3;
  logic    [            16:0] lengths_3;
  logic    [             2:0] scale_3;
  span_t                      reach_span_3;
  span_t                      clip_span_3;
  wide_t                      reach_low_3;
  wide_t                      reach_high_3;
  wide_t                      band_lo_3;
  logic                       bounded_3;
  logic                       clip_free_3;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_3 <= 1'b0;
    else if (advance) valid_3 <= valid_2;
  end

  always_ff @(posedge clk) begin
    if (advance && valid_2) begin
      reach_span_3 <= SPAN_W'(step_2) * SPAN_W'(reach_passes_2);
      clip_span_3 <= SPAN_W'(step_2) * SPAN_W'(clip_passes_2);
      reach_low_3 <= reach_low_2;
      reach_high_3 <= reach_high_2;
      band_lo_3 <= band_lo_2;
      bounded_3 <= bounded_2;
      clip_free_3 <= clip_free_2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_2) begin
      invalid_3 <= invalid_2;
      fields_3 <= fields_2;
      pass_time_3 <= fields_2.passes * fields_2.period;
      round_trips_3 <= PRODUCT_PL_W'(PASS_W'(8) + fields_2.passes) * PRODUCT_PL_W'(wdog_latency);
      lengths_3 <= {1'b0, fields_2.query_len} + {1'b0, fields_2.target_len};
      scale_3 <= wdog_scale;
    end
  end

  // stage 4: scaled compute time
  logic                       valid_4;
  logic                       invalid_4;
  fields_t                    fields_4;
  logic    [   SHIFTED_W-1:0] compute_4;
  logic    [PRODUCT_PL_W-1:0] round_trips_4;
  reach_t                     reach_low_4;
  reach_t                     reach_high_4;
  reach_t                     clip_low_4;
  reach_t                     clip_high_4;
  reach_t                     band_lo_4;
  logic                       bounded_4;
  logic                       clip_free_4;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_4 <= 1'b0;
    else if (advance) valid_4 <= valid_3;
  end

  // reach interval of pass 1 for the check, and of pass 2 for the cores
  always_ff @(posedge clk) begin
    if (advance && valid_3) begin
      reach_low_4 <= reach_t'(reach_low_3) - reach_t'(reach_span_3);
      reach_high_4 <= reach_t'(reach_high_3) + reach_t'(reach_span_3);
      clip_low_4 <= reach_t'(reach_low_3) - reach_t'(clip_span_3);
      clip_high_4 <= reach_t'(reach_high_3) + reach_t'(clip_span_3);
      band_lo_4 <= reach_t'(band_lo_3);
      bounded_4 <= bounded_3;
      clip_free_4 <= clip_free_3;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_3) begin
      invalid_4 <= invalid_3;
      fields_4 <= fields_3;
      compute_4 <= SHIFTED_W'(SUM_BASE_W'(pass_time_3) + SUM_BASE_W'(lengths_3)) << scale_3;
      round_trips_4 <= round_trips_3;
    end
  end

  // stage 5: limit, saturated to 32 bits, the reach check and the derived record fields
  localparam int OFFSET_MIN = -(1 << (BAND_OFF_W - 1));
  localparam int OFFSET_MAX = (1 << (BAND_OFF_W - 1)) - 1;

  logic      [SHIFTED_W+1:0] limit_4;
  logic                      reach_bad_4;
  band_off_t                 clip_lo_4;
  band_off_t                 clip_hi_4;

  assign limit_4 = (SHIFTED_W + 2)'(compute_4) + (SHIFTED_W + 2)'(round_trips_4);

  assign reach_bad_4 = bounded_4 && ((band_lo_4 < reach_low_4) || (band_lo_4 > reach_high_4));

  always_comb begin
    clip_lo_4 = BAND_OFF_W'(clip_low_4);
    clip_hi_4 = BAND_OFF_W'(clip_high_4);
    if (clip_free_4 || (clip_low_4 < reach_t'(OFFSET_MIN))) clip_lo_4 = band_off_t'(OFFSET_MIN);
    if (clip_free_4 || (clip_high_4 > reach_t'(OFFSET_MAX))) clip_hi_4 = band_off_t'(OFFSET_MAX);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (advance) out_valid <= valid_4;
  end

  always_ff @(posedge clk) begin
    if (advance && valid_4) begin
      out_rec <= '0;
      out_rec.invalid <= invalid_4 || reach_bad_4;
      out_rec.info.tag <= fields_4.tag;
      out_rec.info.desc_index <= fields_4.desc_index;
      out_rec.info.query_addr <= fields_4.query_addr;
      out_rec.info.target_addr <= fields_4.target_addr;
      out_rec.info.cigar_addr <= fields_4.cigar_addr;
      out_rec.info.cigar_end <= fields_4.cigar_addr + {46'd0, fields_4.cigar_cap, 2'b00};
      out_rec.info.cigar_cap <= fields_4.cigar_cap;
      out_rec.info.limit <= (limit_4 > (SHIFTED_W + 2)'(32'hFFFF_FFFF)) ? 32'hFFFF_FFFF : 32'(limit_4);
      out_rec.ctx.mode <= fields_4.mode;
      out_rec.ctx.score_only <= fields_4.score_only;
      out_rec.ctx.gap_open <= fields_4.gap_open;
      out_rec.ctx.gap_extend <= fields_4.gap_extend;
      out_rec.ctx.gap_open_extend <= {1'b0, fields_4.gap_open} + {1'b0, fields_4.gap_extend};
      out_rec.ctx.matrix <= fields_4.matrix;
      out_rec.ctx.band_lo <= fields_4.band_lo;
      out_rec.ctx.band_width <= fields_4.band_width;
      out_rec.ctx.query_len <= fields_4.query_len;
      out_rec.ctx.target_len <= fields_4.target_len;
      out_rec.ctx.group_log2 <= fields_4.group_log2;
      out_rec.ctx.period <= fields_4.period;
      out_rec.ctx.passes <= fields_4.passes;
      out_rec.ctx.band_step <= fields_4.band_step;
      out_rec.ctx.clip_lo <= clip_lo_4;
      out_rec.ctx.clip_hi <= clip_hi_4;
      out_rec.ctx.zdrop <= fields_4.zdrop;
    end
  end

  assign busy = valid_1 || valid_2 || valid_3 || valid_4 || out_valid;

endmodule
