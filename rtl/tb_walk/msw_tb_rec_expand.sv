module msw_tb_rec_expand
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int TAG_W = 5,
    localparam int RECORD_W = KIND_W + PTR_W * PES,
    localparam int COUNT_W = $clog2(PES + 1),
    localparam int PE_W = $clog2(PES),
    localparam int ROW_W = PES * PTR_W
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic [   TAG_W-1:0] in_tag,
    input  logic [RECORD_W-1:0] record,
    input  logic [ COUNT_W-1:0] count,
    input  logic [    PE_W-1:0] first_pe,
    input  logic                row_step,
    input  logic [ COUNT_W-1:0] miss_count,
    input  logic [ COUNT_W-1:0] literal_count,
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

  function automatic logic [PES-1:0] low_bits(input logic [COUNT_W-1:0] number);
    logic [PES-1:0] bits;
    for (int k = 0; k < PES; k++) bits[k] = k < 32'(number);
    return bits;
  endfunction

  // stage 1: fields cut from the record at the offsets the counts give. A raw record
  // takes the literal path with every cell a literal.
  logic   [AT_W-1:0] literal_mask_at;
  logic   [AT_W-1:0] literals_at;
  logic   [AT_W-1:0] field_at;
  cells_e            cells_kind;

  assign literal_mask_at = AT_W'(KIND_W) + AT_W'(count);
  assign literals_at = (cells_kind == CELLS_RAW) ? AT_W'(KIND_W) :
      literal_mask_at + AT_W'(miss_count);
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

  logic                 cut_valid;
  logic   [  TAG_W-1:0] cut_tag;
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
    cut_kind     <= cells_kind;
    cut_count    <= count;
    cut_first_pe <= first_pe;
    cut_row_step <= row_step;
    if (cells_kind == CELLS_RAW) begin
      cut_miss         <= low_bits(count);
      cut_literal_mask <= low_bits(count);
    end else begin
      cut_miss         <= record[KIND_W+:PES] & low_bits(count);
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

  always_comb begin
    for (int t = 0; t < PES; t++) begin
      logic [PALETTE_W-1:0] palette;
      palette = (32'(t) < 32'(split)) ? low_palette : high_palette;
      if (32'(t) >= 32'(mask_count) || mask_kind == CELLS_EMPTY) cells[t] = '0;
      else if (!mask_miss[t]) cells[t] = PALETTE_PRIMARY[palette];
      else if (!mask_literal[t]) cells[t] = PALETTE_SECONDARY[palette];
      else cells[t] = literals[t];
    end
  end

  logic             cell_valid;
  logic [TAG_W-1:0] cell_tag;
  logic [ PE_W-1:0] cell_first_pe;
  logic [ROW_W-1:0] cell_row;

  always_ff @(posedge clk) begin
    if (!rst_n) cell_valid <= 1'b0;
    else cell_valid <= mask_valid;
    cell_tag      <= mask_tag;
    cell_first_pe <= mask_first_pe;
    cell_row      <= cells;
  end

  // stage 4: cell t to PE (f + t) mod PES
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= cell_valid;
    out_tag <= cell_tag;
    row     <= ROW_W'({cell_row, cell_row} >> (ROW_W - PTR_W * 32'(cell_first_pe)));
  end

endmodule
