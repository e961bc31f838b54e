module msw_tb_rec
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter  int PES      = 64,
    localparam int COUNT_W  = $clog2(PES + 1),
    localparam int RECORD_W = record_max_bits(PES),
    localparam int LENGTH_W = $clog2(RECORD_W + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              in_valid,
    input  record_kind_e                      in_kind,
    input  logic                              in_empty,
    input  logic                              in_segment_start,
    input  logic                              in_segment_last,
    input  logic         [     PES*PTR_W-1:0] in_cells,
    input  logic         [           PES-1:0] in_predicted,
    input  logic         [           PES-1:0] in_second,
    input  logic         [           PES-1:0] in_live,
    input  logic         [       COUNT_W-1:0] in_count,
    input  logic         [           PES-1:0] in_low_side,
    input  logic         [       COUNT_W-1:0] in_split,
    input  logic         [PALETTE_PAIR_W-1:0] in_palettes,
    input  logic                              in_last,
    output logic                              out_valid,
    output logic         [      RECORD_W-1:0] out_record,
    output logic         [      LENGTH_W-1:0] out_length,
    output logic                              out_last
);

  localparam int PE_W = $clog2(PES);
  localparam int GROUP = 8;
  localparam int GROUPS = PES / GROUP;
  localparam int GROUP_COUNT_W = $clog2(GROUP + 1);
  localparam int SPLIT_W = split_width(PES);
  localparam int TRAILER_W = SPLIT_W + PALETTE_PAIR_W;
  localparam int FLAGS_W = flags_width(PES);
  localparam int BODY_W = PTR_W * PES;
  localparam int BODY_LENGTH_W = $clog2(BODY_W + 1);

  typedef logic [PES-1:0][PTR_W-1:0] cells_t;

  typedef struct packed {
    logic                      valid;
    logic                      last;
    record_kind_e              kind;
    logic                      empty;
    logic                      segment_last;
    cells_t                    cells;
    logic [PES-1:0]            live;
    logic [COUNT_W-1:0]        count;
    logic [SPLIT_W-1:0]        split;
    logic [PALETTE_PAIR_W-1:0] palettes;
    logic [PES-1:0]            miss;
    logic [PES-1:0]            literal;
    logic [PES-1:0]            kept;
    logic [FLAGS_W-1:0]        flags;
  } record_t;

  // a record after a non-empty one of its segment keeps miss bits only in the groups that the
  // record before flags
  logic after_record;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) after_record <= 1'b0;
    else if (in_valid) after_record <= !in_empty;
  end

  // stage i: misses and literals, counts inside groups of eight
  record_t                                 i_q;
  logic    [   PES-1:0][GROUP_COUNT_W-1:0] i_miss_local;
  logic    [   PES-1:0][GROUP_COUNT_W-1:0] i_literal_local;
  logic    [   PES-1:0][GROUP_COUNT_W-1:0] i_kept_local;
  logic    [GROUPS-1:0][GROUP_COUNT_W-1:0] i_miss_group;
  logic    [GROUPS-1:0][GROUP_COUNT_W-1:0] i_literal_group;
  logic    [GROUPS-1:0][GROUP_COUNT_W-1:0] i_kept_group;

  always_ff @(posedge clk) begin
    cells_t cells;
    logic [PES-1:0] miss;
    logic [PES-1:0] literal;
    logic [PES-1:0] kept;
    logic [FLAGS_W-1:0] flags;
    logic flagged;
    cells = cells_t'(in_cells);
    for (int t = 0; t < PES; t++) begin
      logic [PALETTE_W-1:0] pal;
      pal = in_low_side[t] ? in_palettes[PALETTE_W-1:0] : in_palettes[PALETTE_PAIR_W-1:PALETTE_W];
      if (pal == PALETTE_W'(CONTEXT_PALETTE)) begin
        miss[t] = in_live[t] && !in_predicted[t];
        literal[t] = miss[t] && !in_second[t];
      end else begin
        miss[t] = in_live[t] && cells[t] != PALETTE_PRIMARY[pal];
        literal[t] = miss[t] && cells[t] != PALETTE_SECONDARY[pal];
      end
    end
    for (int u = 0; u < FLAGS_W; u++) flags[u] = |miss[u*GROUP_CELLS+:GROUP_CELLS];
    flagged = after_record && !in_segment_start;
    for (int t = 0; t < PES; t++) kept[t] = in_live[t] && (!flagged || flags[t/GROUP_CELLS]);
    if (in_kind == KIND_RAW || in_empty) flags = '0;

    i_q.valid <= in_valid && rst_n && !clear;
    i_q.last <= in_last;
    i_q.kind <= in_kind;
    i_q.empty <= in_empty;
    i_q.segment_last <= in_segment_last;
    i_q.cells <= cells;
    i_q.live <= in_live;
    i_q.count <= in_count;
    i_q.split <= SPLIT_W'(in_split);
    i_q.palettes <= in_palettes;
    i_q.miss <= miss;
    i_q.literal <= literal;
    i_q.kept <= kept;
    i_q.flags <= flags;
    for (int group = 0; group < GROUPS; group++) begin
      logic [GROUP_COUNT_W-1:0] misses;
      logic [GROUP_COUNT_W-1:0] literals;
      logic [GROUP_COUNT_W-1:0] kepts;
      misses   = '0;
      literals = '0;
      kepts    = '0;
      for (int lane = 0; lane < GROUP; lane++) begin
        int t;
        t = group * GROUP + lane;
        i_miss_local[t] <= misses;
        i_literal_local[t] <= literals;
        i_kept_local[t] <= kepts;
        misses += GROUP_COUNT_W'(miss[t]);
        literals += GROUP_COUNT_W'(literal[t]);
        kepts += GROUP_COUNT_W'(kept[t]);
      end
      i_miss_group[group] <= misses;
      i_literal_group[group] <= literals;
      i_kept_group[group] <= kepts;
    end
  end

  // stage j: distances that the compress networks move each kept cell
  record_t                         j_q;
  logic    [    PES-1:0][PE_W-1:0] j_miss_gap;
  logic    [    PES-1:0][PE_W-1:0] j_literal_gap;
  logic    [    PES-1:0][PE_W-1:0] j_kept_gap;
  logic    [COUNT_W-1:0]           j_misses;
  logic    [COUNT_W-1:0]           j_literals;
  logic    [COUNT_W-1:0]           j_kepts;

  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] miss_offset;
    logic [COUNT_W-1:0] literal_offset;
    logic [COUNT_W-1:0] kept_offset;
    j_q <= i_q;
    if (!rst_n || clear) j_q.valid <= 1'b0;
    miss_offset = '0;
    literal_offset = '0;
    kept_offset = '0;
    for (int group = 0; group < GROUPS; group++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        int t;
        t = group * GROUP + lane;
        j_miss_gap[t] <= PE_W'(t) - PE_W'(miss_offset + COUNT_W'(i_miss_local[t]));
        j_literal_gap[t] <= PE_W'(t) - PE_W'(literal_offset + COUNT_W'(i_literal_local[t]));
        j_kept_gap[t] <= PE_W'(t) - PE_W'(kept_offset + COUNT_W'(i_kept_local[t]));
      end
      miss_offset += COUNT_W'(i_miss_group[group]);
      literal_offset += COUNT_W'(i_literal_group[group]);
      kept_offset += COUNT_W'(i_kept_group[group]);
    end
    j_misses <= miss_offset;
    j_literals <= literal_offset;
    j_kepts <= kept_offset;
  end

  // stage k: compress the kept miss bits, the literal bits of the misses and the literal cells
  function automatic cells_t compress(input cells_t data, input logic [PES-1:0] keep,
                                      input logic [PES-1:0][PE_W-1:0] gap);
    cells_t                     value;
    logic   [PES-1:0]           held;
    logic   [PES-1:0][PE_W-1:0] distance;
    value = data;
    held = keep;
    distance = gap;
    for (int level = 0; level < PE_W; level++) begin
      cells_t                     next_value;
      logic   [PES-1:0]           next_held;
      logic   [PES-1:0][PE_W-1:0] next_distance;
      for (int slot = 0; slot < PES; slot++) begin
        logic from_above;
        logic stays;
        from_above = (slot + (1 << level) < PES) && held[(slot+(1<<level))%PES] &&
            distance[(slot+(1<<level))%PES][level];
        stays = held[slot] && !distance[slot][level];
        next_held[slot] = from_above || stays;
        next_value[slot] = from_above ? value[(slot+(1<<level))%PES] : stays ? value[slot] : '0;
        next_distance[slot] = from_above ? distance[(slot+(1<<level))%PES] : distance[slot];
      end
      value = next_value;
      held = next_held;
      distance = next_distance;
    end
    return value;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  record_t                     k_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [          PES-1:0] k_miss_field;
  logic    [          PES-1:0] k_literal_mask;
  cells_t                      k_literal_cells;
  logic    [BODY_LENGTH_W-1:0] k_literal_mask_at;
  logic    [BODY_LENGTH_W-1:0] k_literal_cells_at;
  logic    [BODY_LENGTH_W-1:0] k_trailer_at;

  always_ff @(posedge clk) begin
    cells_t                     spread;
    cells_t                     packed_bits;
    logic   [BODY_LENGTH_W-1:0] mask_at;
    logic   [BODY_LENGTH_W-1:0] cells_at;
    k_q <= j_q;
    if (!rst_n || clear) k_q.valid <= 1'b0;
    for (int t = 0; t < PES; t++) spread[t] = PTR_W'(j_q.miss[t]);
    packed_bits = compress(spread, j_q.kept, j_kept_gap);
    for (int slot = 0; slot < PES; slot++) k_miss_field[slot] <= packed_bits[slot][0];
    for (int t = 0; t < PES; t++) spread[t] = PTR_W'(j_q.literal[t]);
    packed_bits = compress(spread, j_q.miss, j_miss_gap);
    for (int slot = 0; slot < PES; slot++) k_literal_mask[slot] <= packed_bits[slot][0];
    k_literal_cells <= compress(j_q.cells, j_q.literal, j_literal_gap);
    mask_at  = BODY_LENGTH_W'(j_kepts);
    cells_at = mask_at + BODY_LENGTH_W'(j_misses);
    k_literal_mask_at <= mask_at;
    k_literal_cells_at <= cells_at;
    k_trailer_at <= cells_at + BODY_LENGTH_W'(PTR_W * j_literals);
  end

  // stage l: the record body after the kind and the group flags, its bits past the length zero
  typedef struct packed {
    logic                     valid;
    logic                     last;
    record_kind_e             kind;
    logic                     empty;
    logic                     segment_last;
    logic [FLAGS_W-1:0]       flags;
    logic [BODY_W-1:0]        body;
    logic [BODY_LENGTH_W-1:0] length;
  } body_t;

  body_t l_q;

  always_ff @(posedge clk) begin
    logic   [       BODY_W-1:0] body;
    logic   [BODY_LENGTH_W-1:0] length;
    cells_t                     live_cells;
    for (int t = 0; t < PES; t++) live_cells[t] = k_q.live[t] ? k_q.cells[t] : '0;
    if (k_q.kind == KIND_RAW) begin
      body   = BODY_W'(live_cells);
      length = BODY_LENGTH_W'(PTR_W * k_q.count);
    end else begin
      body = BODY_W'(k_miss_field);
      body |= BODY_W'(k_literal_mask) << k_literal_mask_at;
      body |= BODY_W'(k_literal_cells) << k_literal_cells_at;
      length = k_trailer_at;
      if (k_q.kind == KIND_FULL) begin
        body |= BODY_W'({k_q.palettes, k_q.split}) << k_trailer_at;
        length = k_trailer_at + BODY_LENGTH_W'(TRAILER_W);
      end
    end
    if (k_q.empty) begin
      body   = '0;
      length = '0;
    end

    l_q.valid <= k_q.valid && rst_n && !clear;
    l_q.last <= k_q.last;
    l_q.kind <= k_q.kind;
    l_q.empty <= k_q.empty;
    l_q.segment_last <= k_q.segment_last;
    l_q.flags <= k_q.flags;
    l_q.body <= body;
    l_q.length <= length;
  end

  // stage m: a record waits for the group flags of the record after it, and the last one of a
  // stream leaves in the cycle after it with the flags clear
  typedef struct packed {
    logic                     valid;
    logic                     last;
    record_kind_e             kind;
    logic                     empty;
    logic                     segment_last;
    logic [BODY_W-1:0]        body;
    logic [BODY_LENGTH_W-1:0] length;
  } held_t;

  held_t held;
  logic  flush;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held.valid <= 1'b0;
      flush <= 1'b0;
    end else begin
      if (l_q.valid) begin
        held <= '{
            valid: 1'b1,
            last: l_q.last,
            kind: l_q.kind,
            empty: l_q.empty,
            segment_last: l_q.segment_last,
            body: l_q.body,
            length: l_q.length
        };
      end else if (flush) held.valid <= 1'b0;
      flush <= l_q.valid && l_q.last;
    end
  end

  always_ff @(posedge clk) begin
    logic [FLAGS_W-1:0] flags;
    flags = (l_q.valid && !flush) ? l_q.flags : '0;
    if (!rst_n || clear) out_valid <= 1'b0;
    else out_valid <= held.valid && (l_q.valid || flush);
    out_last <= held.last;
    if (held.empty) begin
      out_record <= '0;
      out_length <= '0;
    end else if (held.segment_last) begin
      out_record <= RECORD_W'(held.kind) | (RECORD_W'(held.body) << KIND_W);
      out_length <= LENGTH_W'(KIND_W) + LENGTH_W'(held.length);
    end else begin
      out_record <= RECORD_W'(held.kind) | (RECORD_W'(flags) << KIND_W) |
          (RECORD_W'(held.body) << (KIND_W + FLAGS_W));
      out_length <= LENGTH_W'(KIND_W + FLAGS_W) + LENGTH_W'(held.length);
    end
  end

endmodule
