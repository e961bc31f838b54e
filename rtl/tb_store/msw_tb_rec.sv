module msw_tb_rec
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter  int PES      = 64,
    localparam int COUNT_W  = $clog2(PES + 1),
    localparam int RECORD_W = KIND_W + PTR_W * PES,
    localparam int LENGTH_W = $clog2(RECORD_W + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              in_valid,
    input  record_kind_e                      in_kind,
    input  logic                              in_empty,
    input  logic         [     PES*PTR_W-1:0] in_cells,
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

  typedef logic [PES-1:0][PTR_W-1:0] cells_t;

  typedef struct packed {
    logic                      valid;
    logic                      last;
    record_kind_e              kind;
    logic                      empty;
    cells_t                    cells;
    logic [PES-1:0]            live;
    logic [COUNT_W-1:0]        count;
    logic [SPLIT_W-1:0]        split;
    logic [PALETTE_PAIR_W-1:0] palettes;
    logic [PES-1:0]            miss;
    logic [PES-1:0]            literal;
  } record_t;

  // stage i: misses and literals, counts inside groups of eight
  record_t                                 i_q;
  logic    [   PES-1:0][GROUP_COUNT_W-1:0] i_miss_local;
  logic    [   PES-1:0][GROUP_COUNT_W-1:0] i_literal_local;
  logic    [GROUPS-1:0][GROUP_COUNT_W-1:0] i_miss_group;
  logic    [GROUPS-1:0][GROUP_COUNT_W-1:0] i_literal_group;

  always_ff @(posedge clk) begin
    cells_t cells;
    cells = cells_t'(in_cells);
    i_q.valid <= in_valid && rst_n && !clear;
    i_q.last <= in_last;
    i_q.kind <= in_kind;
    i_q.empty <= in_empty;
    i_q.cells <= cells;
    i_q.live <= in_live;
    i_q.count <= in_count;
    i_q.split <= SPLIT_W'(in_split);
    i_q.palettes <= in_palettes;
    for (int group = 0; group < GROUPS; group++) begin
      logic [GROUP_COUNT_W-1:0] misses;
      logic [GROUP_COUNT_W-1:0] literals;
      misses   = '0;
      literals = '0;
      for (int lane = 0; lane < GROUP; lane++) begin
        int t;
        logic [PALETTE_W-1:0] pal;
        logic miss;
        logic literal;
        t = group * GROUP + lane;
        pal = in_low_side[t] ? in_palettes[PALETTE_W-1:0] : in_palettes[PALETTE_PAIR_W-1:PALETTE_W];
        miss = in_live[t] && cells[t] != PALETTE_PRIMARY[pal];
        literal = miss && cells[t] != PALETTE_SECONDARY[pal];
        i_q.miss[t] <= miss;
        i_q.literal[t] <= literal;
        i_miss_local[t] <= misses;
        i_literal_local[t] <= literals;
        misses += GROUP_COUNT_W'(miss);
        literals += GROUP_COUNT_W'(literal);
      end
      i_miss_group[group] <= misses;
      i_literal_group[group] <= literals;
    end
  end

  // stage j: distances that the compress networks move each kept cell
  record_t                         j_q;
  logic    [    PES-1:0][PE_W-1:0] j_miss_gap;
  logic    [    PES-1:0][PE_W-1:0] j_literal_gap;
  logic    [    PES-1:0]           j_miss_literal;
  logic    [COUNT_W-1:0]           j_misses;
  logic    [COUNT_W-1:0]           j_literals;

  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] miss_offset;
    logic [COUNT_W-1:0] literal_offset;
    j_q <= i_q;
    if (!rst_n || clear) j_q.valid <= 1'b0;
    miss_offset = '0;
    literal_offset = '0;
    for (int group = 0; group < GROUPS; group++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        int t;
        t = group * GROUP + lane;
        j_miss_gap[t] <= PE_W'(t) - PE_W'(miss_offset + COUNT_W'(i_miss_local[t]));
        j_literal_gap[t] <= PE_W'(t) - PE_W'(literal_offset + COUNT_W'(i_literal_local[t]));
      end
      miss_offset += COUNT_W'(i_miss_group[group]);
      literal_offset += COUNT_W'(i_literal_group[group]);
    end
    j_misses <= miss_offset;
    j_literals <= literal_offset;
    j_miss_literal <= i_q.literal;
  end

  // stage k: compress the literal bits of the misses and the literal cells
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
  record_t                k_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [     PES-1:0] k_literal_mask;
  cells_t                 k_literal_cells;
  logic    [LENGTH_W-1:0] k_literal_mask_at;
  logic    [LENGTH_W-1:0] k_literal_cells_at;
  logic    [LENGTH_W-1:0] k_trailer_at;

  always_ff @(posedge clk) begin
    cells_t                spread;
    cells_t                packed_bits;
    logic   [LENGTH_W-1:0] mask_at;
    logic   [LENGTH_W-1:0] cells_at;
    k_q <= j_q;
    if (!rst_n || clear) k_q.valid <= 1'b0;
    for (int t = 0; t < PES; t++) spread[t] = PTR_W'(j_miss_literal[t]);
    packed_bits = compress(spread, j_q.miss, j_miss_gap);
    for (int slot = 0; slot < PES; slot++) k_literal_mask[slot] <= packed_bits[slot][0];
    k_literal_cells <= compress(j_q.cells, j_q.literal, j_literal_gap);
    mask_at  = LENGTH_W'(KIND_W) + LENGTH_W'(j_q.count);
    cells_at = mask_at + LENGTH_W'(j_misses);
    k_literal_mask_at <= mask_at;
    k_literal_cells_at <= cells_at;
    k_trailer_at <= cells_at + LENGTH_W'(PTR_W * j_literals);
  end

  // stage l: the record, its bits past the length zero
  always_ff @(posedge clk) begin
    logic   [RECORD_W-1:0] record;
    logic   [LENGTH_W-1:0] length;
    cells_t                live_cells;
    for (int t = 0; t < PES; t++) live_cells[t] = k_q.live[t] ? k_q.cells[t] : '0;
    record = RECORD_W'(k_q.kind);
    if (k_q.kind == KIND_RAW) begin
      record |= RECORD_W'(live_cells) << KIND_W;
      length = LENGTH_W'(KIND_W) + LENGTH_W'(PTR_W * k_q.count);
    end else begin
      record |= RECORD_W'(k_q.miss) << KIND_W;
      record |= RECORD_W'(k_literal_mask) << k_literal_mask_at;
      record |= RECORD_W'(k_literal_cells) << k_literal_cells_at;
      length = k_trailer_at;
      if (k_q.kind == KIND_FULL) begin
        record |= RECORD_W'({k_q.palettes, k_q.split}) << k_trailer_at;
        length = k_trailer_at + LENGTH_W'(TRAILER_W);
      end
    end
    if (k_q.empty) begin
      record = '0;
      length = '0;
    end

    out_valid  <= k_q.valid && rst_n && !clear;
    out_record <= record;
    out_length <= length;
    out_last   <= k_q.last;
  end

endmodule
