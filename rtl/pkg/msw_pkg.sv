package msw_pkg;

  // build limits
  localparam int MAX_CORES = 16;
  localparam int MAX_QUERY_LEN = 16384;
  localparam int MAX_TARGET_LEN = 32768;
  localparam int MAX_BAND_WIDTH = 2048;
  localparam int MAX_GROUP_LOG2 = 4;
  localparam int MAX_BAND_SHIFT = 64;

  // identification
  localparam logic [31:0] MSW_ID = 32'h4D53_5741;
  localparam logic [31:0] MSW_VERSION = 32'h0001_0000;

  // scores
  localparam int SCORE_W = 20;
  typedef logic signed [SCORE_W-1:0] score_t;
  localparam score_t SCORE_NEG_INF = 20'sh80000;
  localparam score_t SCORE_FLOOR = 20'sh80001;
  localparam score_t SCORE_CEIL = 20'sh7FFFF;

  // bases and scoring parameters
  localparam int BASE_W = 3;
  localparam int NIBBLE_W = 4;
  typedef logic [BASE_W-1:0] base_t;
  localparam base_t BASE_A = 3'd0;
  localparam base_t BASE_C = 3'd1;
  localparam base_t BASE_G = 3'd2;
  localparam base_t BASE_T = 3'd3;
  localparam base_t BASE_N = 3'd4;
  localparam int NUM_SYMBOLS = 5;

  localparam int SUBST_W = 6;
  typedef logic signed [SUBST_W-1:0] subst_t;
  typedef subst_t [NUM_SYMBOLS-1:0] profile_t;
  typedef subst_t [NUM_SYMBOLS*NUM_SYMBOLS-1:0] matrix_t;

  localparam int PENALTY_W = 8;
  typedef logic [PENALTY_W-1:0] penalty_t;
  typedef logic [PENALTY_W:0] penalty_sum_t;

  typedef enum logic [1:0] {
    MODE_LOCAL   = 2'd0,
    MODE_GLOBAL  = 2'd1,
    MODE_SEMI    = 2'd2,
    MODE_INVALID = 2'd3
  } mode_e;

  // coordinates and lengths
  localparam int QLEN_W = 16;
  localparam int TLEN_W = 16;
  localparam int BAND_W_W = 12;
  localparam int STEP_W = 24;
  localparam int PASS_W = 11;
  localparam int PERIOD_W = 12;
  typedef logic [QLEN_W-1:0] qlen_t;
  typedef logic [TLEN_W-1:0] tlen_t;
  typedef logic signed [15:0] band_lo_t;
  typedef logic [BAND_W_W-1:0] band_width_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [PASS_W-1:0] pass_t;
  typedef logic [PERIOD_W-1:0] period_t;
  typedef logic signed [16:0] row_t;
  typedef logic signed [16:0] col_t;

  // adaptive band: shift per pass and pass offsets
  localparam int BAND_SHIFT_W = 7;
  localparam int BAND_OFF_W = 18;
  typedef logic [BAND_SHIFT_W-1:0] band_shift_t;
  typedef logic signed [BAND_OFF_W-1:0] band_off_t;

  // z-drop threshold, 0 turns it off
  localparam int ZDROP_W = 16;
  typedef logic [ZDROP_W-1:0] zdrop_t;

  // traceback pointer
  typedef enum logic [1:0] {
    SRC_ZERO = 2'd0,
    SRC_DIAG = 2'd1,
    SRC_E    = 2'd2,
    SRC_F    = 2'd3
  } hsrc_e;

  typedef struct packed {
    logic  f_ext;
    logic  e_ext;
    hsrc_e src;
  } ptr_t;

  localparam int PTR_W = 4;
  localparam int TB_BLOCK_STEPS = 32;
  localparam int TB_INDEX_DEPTH = 2048;
  localparam int TB_MAX_STEPS = TB_BLOCK_STEPS * TB_INDEX_DEPTH;

  // CIGAR
  typedef enum logic [3:0] {
    CIGAR_M = 4'd0,
    CIGAR_I = 4'd1,
    CIGAR_D = 4'd2,
    CIGAR_S = 4'd4
  } cigar_op_e;

  typedef struct packed {
    logic [27:0] len;
    cigar_op_e   op;
  } cigar_word_t;

  // cores, slots and epochs
  localparam int CORE_ID_W = 4;
  localparam int SLOT_W = 4;
  localparam int EPOCH_W = 2;
  typedef logic [CORE_ID_W-1:0] core_id_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [MAX_CORES-1:0] core_mask_t;

  // wavefront schedule: R by group size, indexed by group_log2
  localparam int HOP_LATENCY_MAX = 9;
  localparam int SPILL_LATENCY_MAX = 32;
  function automatic int wrap_margin(input int group_log2);
    return 8 * (1 << group_log2) + 40;
  endfunction

  // descriptor, 64 bytes, byte 0 in bits 7:0
  localparam int DESC_BYTES = 64;
  localparam int DESC_W = DESC_BYTES * 8;

  typedef struct packed {
    logic [9:0]  reserved_matrix;
    matrix_t     matrix;
    logic [15:0] cigar_cap;
    penalty_t    gap_extend;
    penalty_t    gap_open;
    logic [15:0] band_width;
    band_lo_t    band_lo;
    tlen_t       target_len;
    qlen_t       query_len;
    logic [63:0] cigar_addr;
    logic [63:0] target_addr;
    logic [63:0] query_addr;
    zdrop_t      zdrop;
    logic        reserved_ctrl15;
    band_shift_t band_shift;
    logic        reserved_ctrl7;
    logic [2:0]  group_log2;
    logic        reserved_ctrl3;
    logic        score_only;
    mode_e       mode;
    logic [31:0] tag;
  } desc_t;

  // completion entry, 32 bytes
  localparam int CPL_BYTES = 32;
  localparam int CPL_W = CPL_BYTES * 8;

  typedef enum logic [7:0] {
    STATUS_OK             = 8'd0,
    STATUS_TB_OVERFLOW    = 8'd1,
    STATUS_CIGAR_OVERFLOW = 8'd2,
    STATUS_INVALID        = 8'd3,
    STATUS_NO_CORES       = 8'd4,
    STATUS_ABORTED        = 8'd5,
    STATUS_WATCHDOG       = 8'd6,
    STATUS_MEM_ERROR      = 8'd7,
    STATUS_DMA_SLVERR     = 8'd8,
    STATUS_DMA_DECERR     = 8'd9,
    STATUS_LINK_ERROR     = 8'd10,
    STATUS_UNREACHED      = 8'd11
  } status_e;

  typedef struct packed {
    logic [63:0] cigar_first;
    qlen_t       drop_row;
    logic [15:0] desc_index;
    logic [15:0] target_end;
    logic [15:0] target_start;
    logic [15:0] query_end;
    logic [15:0] query_start;
    logic [31:0] score;
    logic [15:0] cigar_words;
    logic        phase;
    logic [3:0]  reserved_flags;
    logic        dropped;
    logic        retried;
    logic        score_only;
    status_e     status;
    logic [31:0] tag;
  } cpl_t;

  // job context sent to every core of a group
  typedef struct packed {
    mode_e        mode;
    logic         score_only;
    penalty_t     gap_open;
    penalty_t     gap_extend;
    penalty_sum_t gap_open_extend;
    matrix_t      matrix;
    band_lo_t     band_lo;
    band_width_t  band_width;
    qlen_t        query_len;
    tlen_t        target_len;
    logic [2:0]   group_log2;
    core_id_t     first_core;
    core_id_t     group_pos;
    slot_t        slot;
    epoch_t       epoch;
    period_t      period;
    pass_t        passes;
    band_shift_t  band_step;
    band_off_t    clip_lo;
    band_off_t    clip_hi;
    zdrop_t       zdrop;
  } job_ctx_t;

  // Row best of a job with Z above 0, handed by its PE at the row's last band step. A row
  // without a computed cell hands NEG_INF, and end_h is H of cell (Nq-1, Nt-1) on the last row
  // of a global job.
  typedef struct packed {
    logic        valid;
    score_t      h;
    band_width_t step;
    score_t      end_h;
  } row_best_t;

  // z-drop state after a core's rows of a pass
  typedef struct packed {
    pass_t  pass;
    logic   end_found;
    score_t end_h;
    tlen_t  end_col;
    logic   dropped;
    qlen_t  drop_row;
    logic   best_found;
    score_t best_h;
    qlen_t  best_row;
    tlen_t  best_col;
  } zdrop_sum_t;

  localparam int ZDROP_SUM_W = $bits(zdrop_sum_t);

  // smallest row with a lost traceback block, none
  localparam qlen_t LOST_ROW_NONE = '1;

  // core events to the scheduler
  typedef enum logic [1:0] {
    CORE_EVT_RESULT = 2'd0,
    CORE_EVT_WALK_DONE = 2'd1,
    CORE_EVT_ERROR = 2'd2,
    CORE_EVT_BAND = 2'd3
  } core_evt_kind_e;

  typedef struct packed {
    core_evt_kind_e kind;
    slot_t          slot;
    epoch_t         epoch;
    score_t         score;
    qlen_t          query_end;
    tlen_t          target_end;
    qlen_t          query_start;
    tlen_t          target_start;
    logic [27:0]    cigar_words;
    logic           tb_overflow;
    logic           poisoned;
    logic           link_error;
    band_off_t      band_lo;
    zdrop_sum_t     summary;
    logic           dropped;
    qlen_t          drop_row;
  } core_evt_t;

  // shared buffer
  localparam int SBUF_BANKS = 8;
  localparam int SBUF_BANK_DEPTH = 2048;
  localparam int SBUF_WORD_W = 256;
  localparam int SBUF_LANES = 8;
  localparam int SBUF_ADDR_W = 14;
  localparam int SBUF_WORDS = SBUF_BANKS * SBUF_BANK_DEPTH;
  typedef logic [SBUF_ADDR_W-1:0] sbuf_addr_t;
  typedef logic [SBUF_WORD_W-1:0] sbuf_data_t;
  typedef logic [SBUF_LANES-1:0] sbuf_lanes_t;

  localparam int REGION_TARGET = 0;
  localparam int REGION_SPILL = 512;
  localparam int REGION_QUERY = 768;
  localparam int REGION_QUERY_SLICE_WORDS = 16;
  localparam int REGION_CIGAR = 800;
  localparam int SPILL_CELLS = 2048;
  localparam int SPILL_COUNT_W = 16;
  typedef logic [SPILL_COUNT_W-1:0] spill_count_t;

  localparam int SPILL_DIFF_W = 9;
  localparam logic [SPILL_DIFF_W-1:0] SPILL_DIFF_NO_F = 9'd511;

  typedef struct packed {
    logic [SPILL_DIFF_W-1:0] diff;
    base_t                   base;
    score_t                  h;
  } spill_cell_t;

  // ring flit on the wire
  localparam int FLIT_PAYLOAD_W = 128;
  localparam int LINK_SEQ_W = 5;
  localparam int LINK_CREDIT_W = 5;
  localparam int REPLAY_DEPTH = 16;
  localparam int REPLAY_TIMEOUT = 16;
  localparam int REPLAY_FAIL_LIMIT = 8;
  localparam int LINK_DEAD_CYCLES = 16384;
  localparam int CRC_W = 16;
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;

  typedef enum logic [2:0] {
    FLIT_ROW        = 3'd0,
    FLIT_REDUCE     = 3'd1,
    FLIT_WALK_START = 3'd2,
    FLIT_HANDOFF    = 3'd3,
    FLIT_SUMMARY    = 3'd4
  } flit_type_e;

  typedef struct packed {
    flit_type_e ftype;
    logic       vc;
    core_id_t   dest;
    slot_t      slot;
    epoch_t     epoch;
  } flit_hdr_t;

  typedef struct packed {
    logic                     data;
    logic                     gen;
    logic                     rst;
    logic                     seen;
    flit_hdr_t                hdr;
    logic [LINK_SEQ_W-1:0]    seq;
    logic [LINK_SEQ_W-1:0]    ack;
    logic                     nak;
    logic [LINK_CREDIT_W-1:0] credit0;
    logic [LINK_CREDIT_W-1:0] credit1;
    logic [FLIT_PAYLOAD_W-1:0] payload;
  } flit_body_t;

  typedef struct packed {
    flit_body_t       body;
    logic [CRC_W-1:0] crc;
  } flit_t;

  localparam int FLIT_BODY_W = $bits(flit_body_t);
  localparam int FLIT_W = $bits(flit_t);

  // one wavefront cell carried on the ring
  typedef struct packed {
    base_t  base;
    score_t f;
    score_t h;
  } row_cell_t;

  typedef struct packed {
    logic [FLIT_PAYLOAD_W-ZDROP_SUM_W-1:0] reserved;
    zdrop_sum_t                            summary;
  } summary_flit_t;

  // RAS events
  typedef enum logic [3:0] {
    RAS_CORRECTED   = 4'd0,
    RAS_UNCORRECTED = 4'd1,
    RAS_LINK_CRC    = 4'd2,
    RAS_LINK_FAIL   = 4'd3,
    RAS_DMA_SLVERR  = 4'd4,
    RAS_DMA_DECERR  = 4'd5,
    RAS_WATCHDOG    = 4'd6,
    RAS_FLIT_DROP   = 4'd7
  } ras_kind_e;

  typedef enum logic [3:0] {
    RAS_SRC_SBUF     = 4'd0,
    RAS_SRC_TB_STORE = 4'd1,
    RAS_SRC_TB_INDEX = 4'd2,
    RAS_SRC_RING     = 4'd3,
    RAS_SRC_DMA      = 4'd4,
    RAS_SRC_SCHED    = 4'd5
  } ras_source_e;

  // data flit of a run discarded by a failed link pair
  typedef struct packed {
    logic   valid;
    slot_t  slot;
    epoch_t epoch;
  } link_fail_t;

  // link pair k joins core k and core k + 1, and pair NUM_CORES - 1 crosses the dateline
  localparam int LINK_DIR_CW = 0;
  localparam int LINK_DIR_CCW = 1;

  typedef struct packed {
    logic        valid;
    ras_kind_e   kind;
    ras_source_e source;
    core_id_t    core;
    logic [15:0] info;
  } ras_evt_t;

  // AXI
  localparam int AXI_ADDR_W = 64;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_ID_W = 4;
  localparam int AXI_READS_OUTSTANDING = 16;
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;

  // Failure code of a poisoned CIGAR staging word between the DMA and the scheduler. It reuses
  // EXOKAY's encoding, which cannot reach them because the DMA maps EXOKAY to OKAY at its ports.
  localparam logic [1:0] FAIL_POISONED = 2'b01;

  // SECDED (39,32)
  localparam int ECC_DATA_W = 32;
  localparam int ECC_CHECK_W = 7;
  localparam int ECC_CODE_W = 39;

  // saturating score helpers
  function automatic score_t score_sat(input logic signed [SCORE_W+1:0] value);
    if (value > $signed({{2{1'b0}}, SCORE_CEIL})) return SCORE_CEIL;
    if (value < $signed({{2{SCORE_FLOOR[SCORE_W-1]}}, SCORE_FLOOR})) return SCORE_FLOOR;
    return value[SCORE_W-1:0];
  endfunction

  function automatic score_t score_sub(input score_t a, input penalty_sum_t p);
    if (a == SCORE_NEG_INF) return SCORE_NEG_INF;
    return score_sat($signed({{2{a[SCORE_W-1]}}, a}) - $signed({13'd0, p}));
  endfunction

  function automatic score_t score_add(input score_t a, input subst_t s);
    if (a == SCORE_NEG_INF) return SCORE_NEG_INF;
    return score_sat($signed({{2{a[SCORE_W-1]}}, a}) + $signed({{16{s[SUBST_W-1]}}, s}));
  endfunction

  function automatic base_t nibble_to_base(input logic [NIBBLE_W-1:0] nibble);
    return (nibble > 4'd4) ? BASE_N : nibble[BASE_W-1:0];
  endfunction

  // host configuration from the register block
  typedef struct packed {
    logic        enable;
    logic        drain;
    logic        abort_tag_valid;
    logic [31:0] abort_tag;
    logic        abort_all;
    logic [63:0] dq_base;
    logic [4:0]  dq_size_log2;
    logic [15:0] dq_tail;
    logic        dq_error_clear;
    logic [63:0] cq_base;
    logic [4:0]  cq_size_log2;
    logic [15:0] cq_head;
    logic        cq_error_clear;
    logic [2:0]  wdog_scale;
    logic [15:0] wdog_latency;
    logic        ras_corr_clear;
    logic        ras_uncorr_clear;
    logic [15:0] ras_corr_thresh;
    core_mask_t  ras_isolate;
    logic        ras_log_pop;
    core_mask_t  link_clear;
  } host_cfg_t;

  typedef struct packed {
    logic        idle;
    logic        draining;
    logic        drain_done;
    logic        job_running;
    logic        job_completed;
    core_mask_t  isolated;
  } sched_sts_t;

  typedef struct packed {
    logic [15:0] dq_head;
    logic        dq_error;
    logic [1:0]  dq_error_resp;
    logic [15:0] dq_error_index;
    logic [15:0] cq_tail;
    logic        cq_error;
    logic [1:0]  cq_error_resp;
    logic [15:0] cq_error_index;
    logic        cpl_published;
    logic        busy;
  } dma_sts_t;

  typedef struct packed {
    logic [31:0] corr_count;
    logic [31:0] uncorr_count;
    logic [4:0]  log_count;
    logic        log_overflow;
    logic [63:0] log_head;
    logic        event_pulse;
    core_mask_t  isolate_request;
    core_mask_t  link_down;
    core_mask_t  link_dead;
  } ras_sts_t;

  // per-core performance pulses
  localparam int PERF_PE_COUNT_W = 7;

  // walk start handed from the pass controller to the walker of the same core
  typedef struct packed {
    slot_t  slot;
    epoch_t epoch;
    score_t score;
    qlen_t  end_row;
    tlen_t  end_col;
    logic   dropped;
  } walk_start_t;

endpackage
