package msw_trace_pkg;
  import msw_pkg::*;

  // block and segment geometry
  localparam int BLOCK_STEPS = TB_BLOCK_STEPS;
  localparam int BLOCK_STEP_W = $clog2(BLOCK_STEPS);
  localparam int SEGMENTS = 3;
  localparam int SEG1_FIRST = 11;
  localparam int SEG2_FIRST = 22;
  localparam int BLOCK_INDEX_W = $clog2(TB_INDEX_DEPTH);
  // the walker alone reads the row count and the decoded row widths, so the store leaves them unused
  /* verilator lint_off UNUSEDPARAM */
  localparam int SEG_ROWS = 11;
  /* verilator lint_on UNUSEDPARAM */
  localparam int SEG_ROW_W = 4;
  localparam int PART_W = 2;

  // walker steps relative to the core's first stored step, signed to hold pass jumps
  localparam int REL_STEP_W = BLOCK_INDEX_W + BLOCK_STEP_W + 2;
  typedef logic signed [REL_STEP_W-1:0] rel_step_t;

  // decoded rows: each decoder owns one RAM of four segment slots
  /* verilator lint_off UNUSEDPARAM */
  localparam int DECODERS = 3;
  localparam int DEC_W = 2;
  localparam int RAM_SLOTS = 4;
  localparam int RAM_SLOT_W = 2;
  localparam int ROW_SLOTS = DECODERS * RAM_SLOTS;
  localparam int ROW_SLOT_W = $clog2(ROW_SLOTS);
  localparam int ROW_RAM_DEPTH = RAM_SLOTS * 16;
  localparam int ROW_ADDR_W = $clog2(ROW_RAM_DEPTH);
  /* verilator lint_on UNUSEDPARAM */

  // store geometry
  localparam int LANE_W = 32;
  localparam int STORE_DEPTH = 2048;
  localparam int STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int LANE_ADDR_MAX_W = 15;
  localparam int SEG_OFFSET_W = 8;

  // palettes of a record
  localparam int PALETTES = 4;
  localparam int PALETTE_W = 2;

  // step record of the bit code
  localparam int KIND_W = 2;
  typedef enum logic [KIND_W-1:0] {
    KIND_SHORT_KEEP = 2'd0,
    KIND_SHORT_UP   = 2'd1,
    KIND_FULL       = 2'd2,
    KIND_RAW        = 2'd3
  } record_kind_e;
  localparam int PALETTE_PAIR_W = 2 * PALETTE_W;

  function automatic int split_width(input int pes);
    return $clog2(pes + 1);
  endfunction

  // group flags of the next record, one bit for every four cells
  localparam int GROUP_CELLS = 4;

  function automatic int flags_width(input int pes);
    return pes / GROUP_CELLS;
  endfunction

  function automatic int record_max_bits(input int pes);
    return KIND_W + flags_width(pes) + PTR_W * pes;
  endfunction

  // Active set of a step, and the width of the pass that it looks offsets up for. The latency
  // counts the step register, the division stages, the step state, the PE ranges and the outputs,
  // and every delay line around msw_tb_active follows it.
  localparam int ACTIVE_DIV_STAGES = 4;
  localparam int ACTIVE_LATENCY = ACTIVE_DIV_STAGES + 4;
  localparam int ACTIVE_PASS_W = PASS_W + 1;
  // passes in the walker's offset ring, which the store linted alone leaves unused
  localparam int OFFSET_RING = 16;
  /* verilator lint_off UNUSEDPARAM */
  localparam int OFFSET_RING_W = $clog2(OFFSET_RING);
  /* verilator lint_on UNUSEDPARAM */
  // cycles that msw_tb_active needs a new ctx before its first step, not read by the RTL itself
  /* verilator lint_off UNUSEDPARAM */
  localparam int ACTIVE_SETUP = 2;
  /* verilator lint_on UNUSEDPARAM */

  // palettes as primary and secondary pointer; palette 2 predicts from the row before, and its
  // entries here are not used
  localparam logic [PALETTES-1:0][PTR_W-1:0] PALETTE_PRIMARY = {4'd1, 4'd0, 4'd11, 4'd6};
  localparam logic [PALETTES-1:0][PTR_W-1:0] PALETTE_SECONDARY = {4'd5, 4'd0, 4'd9, 4'd5};
  localparam int CONTEXT_PALETTE = 2;

  // primary and secondary value of palette 2 from the same PE's pointer and that of PE k - 1 in
  // the row before
  function automatic void predict(input ptr_t left, input ptr_t up, output ptr_t primary,
                                  output ptr_t secondary);
    logic e_bit;
    logic f_bit;
    e_bit = left.e_ext || left.src == SRC_E;
    f_bit = up.f_ext || up.src == SRC_F;
    primary.f_ext = f_bit;
    primary.e_ext = e_bit;
    primary.src = f_bit ? SRC_F : e_bit ? SRC_E : SRC_DIAG;
    secondary = '0;
    if (f_bit || e_bit) begin
      if (left == ptr_t'(4'd1) || up == ptr_t'(4'd1) || (e_bit && f_bit)) begin
        secondary = ptr_t'(4'd1);
      end else begin
        secondary.f_ext = f_bit;
        secondary.e_ext = e_bit;
        secondary.src   = SRC_DIAG;
      end
    end else if (left.f_ext || left.src == SRC_F) begin
      secondary = ptr_t'(4'd11);
    end else if (up.e_ext || up.src == SRC_E) begin
      secondary = ptr_t'(4'd6);
    end
  endfunction

  // block index entry
  typedef struct packed {
    logic [SEG_OFFSET_W-1:0]    seg2_offset;
    logic [SEG_OFFSET_W-1:0]    seg1_offset;
    logic [LANE_ADDR_MAX_W-1:0] seg0_lane;
  } index_entry_t;

  // one segment of one block
  typedef struct packed {
    logic [BLOCK_INDEX_W-1:0] block;
    logic [PART_W-1:0]        part;
  } seg_id_t;

  // walker states
  typedef enum logic [1:0] {
    WALK_H = 2'd0,
    WALK_E = 2'd1,
    WALK_F = 2'd2
  } walk_state_e;

  // run operation carried between cores
  typedef enum logic [1:0] {
    RUN_NONE = 2'd0,
    RUN_M    = 2'd1,
    RUN_I    = 2'd2,
    RUN_D    = 2'd3
  } run_op_e;

  localparam int RUN_LEN_W = 16;
  localparam int CIGAR_COUNT_W = 16;

  // flit payloads, zero-extended to FLIT_PAYLOAD_W
  typedef struct packed {
    logic   dropped;
    score_t score;
    qlen_t  end_row;
    tlen_t  end_col;
  } walk_start_payload_t;

  typedef struct packed {
    score_t                   score;
    qlen_t                    query_end;
    tlen_t                    target_end;
    qlen_t                    row;
    tlen_t                    col;
    walk_state_e              state;
    run_op_e                  run_op;
    logic [RUN_LEN_W-1:0]     run_len;
    logic [CIGAR_COUNT_W-1:0] staged;
  } handoff_payload_t;

  function automatic int seg_first(input logic [PART_W-1:0] part);
    return (part == 2'd0) ? 0 : (part == 2'd1) ? SEG1_FIRST : SEG2_FIRST;
  endfunction

  function automatic logic [SEG_ROW_W-1:0] seg_length(input logic [PART_W-1:0] part);
    return (part == 2'd2) ? SEG_ROW_W'(BLOCK_STEPS - SEG2_FIRST) : SEG_ROW_W'(SEG1_FIRST);
  endfunction

  // segment and row of a relative step, whose sign and top bits are checked by the caller
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void seg_of(input rel_step_t step, output seg_id_t id,
                                 output logic [SEG_ROW_W-1:0] row);
    logic [BLOCK_STEP_W-1:0] offset;
    offset   = step[BLOCK_STEP_W-1:0];
    id.block = step[BLOCK_STEP_W+:BLOCK_INDEX_W];
    if (offset >= BLOCK_STEP_W'(SEG2_FIRST)) begin
      id.part = 2'd2;
      row = SEG_ROW_W'(offset - BLOCK_STEP_W'(SEG2_FIRST));
    end else if (offset >= BLOCK_STEP_W'(SEG1_FIRST)) begin
      id.part = 2'd1;
      row = SEG_ROW_W'(offset - BLOCK_STEP_W'(SEG1_FIRST));
    end else begin
      id.part = 2'd0;
      row = SEG_ROW_W'(offset);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the segment a given number of segments earlier, with a borrow when it falls before block 0
  function automatic void seg_back(input seg_id_t id, input int count, output seg_id_t back,
                                   output logic below);
    back  = id;
    below = 1'b0;
    for (int part = 0; part < SEGMENTS; part++) begin
      if (id.part == PART_W'(part)) begin
        int blocks_back;
        blocks_back = (count > part) ? (count - part + SEGMENTS - 1) / SEGMENTS : 0;
        back.part   = PART_W'(part - count + SEGMENTS * blocks_back);
        back.block  = id.block - BLOCK_INDEX_W'(blocks_back);
        below       = {1'b0, id.block} < (BLOCK_INDEX_W + 1)'(blocks_back);
      end
    end
  endfunction

  function automatic cigar_op_e run_to_cigar(input run_op_e op);
    case (op)
      RUN_I:   return CIGAR_I;
      RUN_D:   return CIGAR_D;
      default: return CIGAR_M;
    endcase
  endfunction

endpackage
