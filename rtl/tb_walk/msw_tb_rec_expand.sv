module msw_tb_rec_expand
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int TAG_W = 5,
    localparam int RECORD_W = record_max_bits(PES),
    localparam int COUNT_W = $clog2(PES + 1),
    localparam int PE_W = $clog2(PES),
    localparam int ROW_W = PES * PTR_W,
    localparam int FLAGS_W = flags_width(PES)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic [   TAG_W-1:0] in_tag,
    input  logic                in_first,
    input  logic [RECORD_W-1:0] record,
    input  logic [ COUNT_W-1:0] count,
    input  logic [    PE_W-1:0] first_pe,
    input  logic                row_step,
    input  logic [ COUNT_W-1:0] miss_count,
    input  logic [ COUNT_W-1:0] literal_count,
    input  logic                flags_field,
    input  logic [ COUNT_W-1:0] miss_field,
    input  logic [ FLAGS_W-1:0] group_flags,
    output logic                out_valid,
    output logic [   TAG_W-1:0] out_tag,
    output logic [   ROW_W-1:0] row
);

  localparam int SPLIT_W = split_width(PES);
  localparam int FIELD_W = SPLIT_W + PALETTE_PAIR_W;
  localparam int AT_W = $clog2(RECORD_W + 1);

  typedef enum logic [2:0] {
    CELLS_EMPTY,
    CELLS_RAW,
    CELLS_SHORT_KEEP,
    CELLS_SHORT_UP,
    CELLS_FULL
  } cells_e;

  // how a cell's final value is found once the row before is in PE order
  typedef enum logic [1:0] {
    VALUE_FIXED,
    VALUE_PREDICTED,
    VALUE_SECOND
  } value_e;

  function automatic logic [PES-1:0] low_bits(input logic [COUNT_W-1:0] number);
    logic [PES-1:0] bits;
    for (int k = 0; k < PES; k++) bits[k] = k < 32'(number);
    return bits;
  endfunction

  // stage 1: fields cut from the record at the offsets the counts give, and the miss field
  // spread onto its groups. A raw record takes the literal path with every cell a literal.
  logic   [AT_W-1:0] body_at;
  logic   [AT_W-1:0] literal_mask_at;
  logic   [AT_W-1:0] literals_at;
  logic   [AT_W-1:0] field_at;
  cells_e            cells_kind;

  assign body_at = AT_W'(KIND_W) + (flags_field ? AT_W'(FLAGS_W) : '0);
  assign literal_mask_at = body_at + AT_W'(miss_field);
  assign literals_at = (cells_kind == CELLS_RAW) ? body_at : literal_mask_at + AT_W'(miss_count);
  assign field_at = literal_mask_at + AT_W'(miss_count) + (AT_W'(literal_count) << 2);

  always_comb begin
    case (record_kind_e'(record[KIND_W-1:0]))
      KIND_RAW:      cells_kind = CELLS_RAW;
      KIND_FULL:     cells_kind = CELLS_FULL;
      KIND_SHORT_UP: cells_kind = CELLS_SHORT_UP;
      default:       cells_kind = CELLS_SHORT_KEEP;
    endcase
    if (count == '0) cells_kind = CELLS_EMPTY;
  end

  logic [FLAGS_W-1:0][GROUP_CELLS-1:0] miss_spread;

  msw_tb_deposit #(
      .ELEMS (FLAGS_W),
      .ELEM_W(GROUP_CELLS)
  ) u_miss_field (
      .mask   (group_flags),
      .compact(PES'(record >> body_at)),
      .spread (miss_spread)
  );

  logic                 cut_valid;
  logic   [  TAG_W-1:0] cut_tag;
  logic                 cut_first;
  cells_e               cut_kind;
  logic   [COUNT_W-1:0] cut_count;
  logic   [   PE_W-1:0] cut_first_pe;
  logic                 cut_row_step;
  logic   [    PES-1:0] cut_miss;
  logic   [    PES-1:0] cut_literal_mask;
  logic   [  ROW_W-1:0] cut_literals;
  logic   [FIELD_W-1:0] cut_field;

  always_ff @(posedge clk) begin
    if (!rst_n) cut_valid <= 1'b0;
    else cut_valid <= in_valid;
    cut_tag      <= in_tag;
    cut_first    <= in_first;
    cut_kind     <= cells_kind;
    cut_count    <= count;
    cut_first_pe <= first_pe;
    cut_row_step <= row_step;
    if (cells_kind == CELLS_RAW) begin
      cut_miss         <= low_bits(count);
      cut_literal_mask <= low_bits(count);
    end else begin
      cut_miss         <= PES'(miss_spread) & low_bits(count);
      cut_literal_mask <= PES'(record >> literal_mask_at) & low_bits(miss_count);
    end
    cut_literals <= ROW_W'(record >> literals_at);
    cut_field    <= FIELD_W'(record >> field_at);
  end

  // stage 2: the literal mask spread onto the missing cells
  logic [PES-1:0] literal_spread;

  msw_tb_deposit #(
      .ELEMS (PES),
      .ELEM_W(1)
  ) u_literal_mask (
      .mask   (cut_miss),
      .compact(cut_literal_mask),
      .spread (literal_spread)
  );

  logic                 mask_valid;
  logic   [  TAG_W-1:0] mask_tag;
  logic                 mask_first;
  cells_e               mask_kind;
  logic   [COUNT_W-1:0] mask_count;
  logic   [   PE_W-1:0] mask_first_pe;
  logic                 mask_row_step;
  logic   [    PES-1:0] mask_miss;
  logic   [    PES-1:0] mask_literal;
  logic   [  ROW_W-1:0] mask_literals;
  logic   [FIELD_W-1:0] mask_field;

  always_ff @(posedge clk) begin
    if (!rst_n) mask_valid <= 1'b0;
    else mask_valid <= cut_valid;
    mask_tag      <= cut_tag;
    mask_first    <= cut_first;
    mask_kind     <= cut_kind;
    mask_count    <= cut_count;
    mask_first_pe <= cut_first_pe;
    mask_row_step <= cut_row_step;
    mask_miss     <= cut_miss;
    mask_literal  <= literal_spread;
    mask_literals <= cut_literals;
    mask_field    <= cut_field;
  end

  // stage 3: literals onto their cells, the split and palettes, the cells in cell order
  logic [PES-1:0][PTR_W-1:0] literals;

  msw_tb_deposit #(
      .ELEMS (PES),
      .ELEM_W(PTR_W)
  ) u_literals (
      .mask   (mask_literal),
      .compact(mask_literals),
      .spread (literals)
  );

  // a short record keeps the split as a core row and the palettes of the record before
  logic [  SPLIT_W-1:0] split;
  logic [PALETTE_W-1:0] low_palette;
  logic [PALETTE_W-1:0] high_palette;
  logic [  SPLIT_W-1:0] kept_split;
  logic [PALETTE_W-1:0] kept_low;
  logic [PALETTE_W-1:0] kept_high;

  always_comb begin
    split = kept_split + SPLIT_W'(mask_kind == CELLS_SHORT_UP) - SPLIT_W'(mask_row_step);
    low_palette = kept_low;
    high_palette = kept_high;
    if (mask_kind == CELLS_FULL) begin
      split = mask_field[SPLIT_W-1:0];
      low_palette = mask_field[SPLIT_W+:PALETTE_W];
      high_palette = mask_field[SPLIT_W+PALETTE_W+:PALETTE_W];
    end
  end

  always_ff @(posedge clk) begin
    if (mask_valid && mask_kind != CELLS_EMPTY && mask_kind != CELLS_RAW) begin
      kept_split <= split;
      kept_low   <= low_palette;
      kept_high  <= high_palette;
    end
  end

  logic [PES-1:0][PTR_W-1:0] cells;
  logic [PES-1:0][      1:0] cell_value;

  always_comb begin
    for (int t = 0; t < PES; t++) begin
      logic [PALETTE_W-1:0] palette;
      palette = (32'(t) < 32'(split)) ? low_palette : high_palette;
      cells[t] = '0;
      cell_value[t] = VALUE_FIXED;
      if (32'(t) >= 32'(mask_count) || mask_kind == CELLS_EMPTY) cells[t] = '0;
      else if (mask_literal[t]) cells[t] = literals[t];
      else if (palette == PALETTE_W'(CONTEXT_PALETTE))
        cell_value[t] = mask_miss[t] ? VALUE_SECOND : VALUE_PREDICTED;
      else if (!mask_miss[t]) cells[t] = PALETTE_PRIMARY[palette];
      else cells[t] = PALETTE_SECONDARY[palette];
    end
  end

  logic                  cell_valid;
  logic [TAG_W-1:0]      cell_tag;
  logic                  cell_first;
  logic [ PE_W-1:0]      cell_first_pe;
  logic [ROW_W-1:0]      cell_row;
  logic [  PES-1:0][1:0] cell_values;

  always_ff @(posedge clk) begin
    if (!rst_n) cell_valid <= 1'b0;
    else cell_valid <= mask_valid;
    cell_tag      <= mask_tag;
    cell_first    <= mask_first;
    cell_first_pe <= mask_first_pe;
    cell_row      <= cells;
    cell_values   <= cell_value;
  end

  // stage 4: cell t to PE (f + t) mod PES, then palette 2 from the row before, which is zero
  // at a segment's first record
  logic [PES-1:0][PTR_W-1:0] pe_cells;
  logic [PES-1:0][      1:0] pe_values;
  logic [PES-1:0][PTR_W-1:0] decoded;

  assign pe_cells  = ROW_W'({cell_row, cell_row} >> (ROW_W - PTR_W * 32'(cell_first_pe)));
  assign pe_values = (2 * PES)'({cell_values, cell_values} >> (2 * (PES - 32'(cell_first_pe))));

  always_comb begin
    for (int pe = 0; pe < PES; pe++) begin
      ptr_t left;
      ptr_t up;
      ptr_t primary;
      ptr_t secondary;
      left = cell_first ? '0 : ptr_t'(row[PTR_W*pe+:PTR_W]);
      up   = cell_first ? '0 : ptr_t'(row[PTR_W*((pe+PES-1)%PES)+:PTR_W]);
      predict(left, up, primary, secondary);
      case (value_e'(pe_values[pe]))
        VALUE_PREDICTED: decoded[pe] = primary;
        VALUE_SECOND:    decoded[pe] = secondary;
        default:         decoded[pe] = pe_cells[pe];
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= cell_valid;
    out_tag <= cell_tag;
    if (cell_valid) row <= decoded;
  end

endmodule
