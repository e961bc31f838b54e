module msw_tb_rec_expand
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int TAG_W = 5,
    localparam int RECORD_NIBBLES = HEADER_NIBBLES + PES,
    localparam int ROW_W = PES * PTR_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic [           TAG_W-1:0] in_tag,
    input  logic [RECORD_NIBBLES*4-1:0] record,
    output logic                        out_valid,
    output logic [           TAG_W-1:0] out_tag,
    output logic [           ROW_W-1:0] row
);

  localparam int COUNT_W = $clog2(PES + 1);
  localparam int SPLIT_W = $clog2(PES + 1);
  localparam int LIT_OFFSET_W = $clog2(RECORD_NIBBLES + 1);

  function automatic logic [COUNT_W-1:0] count_ones(input logic [PES-1:0] bits);
    logic [COUNT_W-1:0] sums[PES];
    for (int n = 0; n < PES; n++) sums[n] = COUNT_W'(bits[n]);
    for (int width = PES / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) sums[n] = sums[2*n] + sums[2*n+1];
    end
    return sums[0];
  endfunction

  // fields
  logic [             7:0] header;
  logic [         PES-1:0] miss_mask;
  logic [         PES-1:0] literal_packed;
  logic [         PES-1:0] literal_spread;
  logic [LIT_OFFSET_W-1:0] literal_offset;
  logic [       ROW_W-1:0] literal_nibbles;

  assign header = record[7:0];
  assign miss_mask = record[12+:PES];
  assign literal_packed = record[12+PES+:PES];
  assign literal_offset = LIT_OFFSET_W'(HEADER_NIBBLES + PES / 4) + LIT_OFFSET_W'((count_ones(
      miss_mask
  ) + COUNT_W'(3)) >> 2);
  assign literal_nibbles = ROW_W'(record >> {literal_offset, 2'b00});

  msw_tb_deposit #(
      .ELEMS (PES),
      .ELEM_W(1)
  ) u_literal_mask (
      .mask   (miss_mask),
      .compact(literal_packed),
      .spread (literal_spread)
  );

  // stage 1: masks spread onto the PEs
  logic                 mid_valid;
  logic [    TAG_W-1:0] mid_tag;
  logic                 mid_raw;
  logic                 mid_uniform;
  logic [  SPLIT_W-1:0] mid_split;
  logic [PALETTE_W-1:0] mid_low;
  logic [PALETTE_W-1:0] mid_high;
  logic [      PES-1:0] mid_miss;
  logic [      PES-1:0] mid_literal;
  logic [    ROW_W-1:0] mid_nibbles;
  logic [    ROW_W-1:0] mid_raw_row;

  always_ff @(posedge clk) begin
    if (!rst_n) mid_valid <= 1'b0;
    else mid_valid <= in_valid;
    mid_tag     <= in_tag;
    mid_raw     <= header == SPLIT_RAW;
    mid_uniform <= header[7];
    mid_split   <= SPLIT_W'(header[6:0]);
    mid_low     <= record[9:8];
    mid_high    <= record[11:10];
    mid_miss    <= miss_mask;
    mid_literal <= literal_spread;
    mid_nibbles <= literal_nibbles;
    mid_raw_row <= record[12+:ROW_W];
  end

  // stage 2: literals deposited onto their PEs, then the row
  logic [PES-1:0][PTR_W-1:0] literals;
  logic [PES-1:0][PTR_W-1:0] decoded;

  msw_tb_deposit #(
      .ELEMS (PES),
      .ELEM_W(PTR_W)
  ) u_literals (
      .mask   (mid_literal),
      .compact(mid_nibbles),
      .spread (literals)
  );

  always_comb begin
    for (int pe = 0; pe < PES; pe++) begin
      logic [PALETTE_W-1:0] palette;
      palette = (32'(pe) < 32'(mid_split)) ? mid_low : mid_high;
      if (mid_raw) decoded[pe] = mid_raw_row[pe*PTR_W+:PTR_W];
      else if (mid_uniform || !mid_miss[pe]) decoded[pe] = PALETTE_PRIMARY[palette];
      else if (!mid_literal[pe]) decoded[pe] = PALETTE_SECONDARY[palette];
      else decoded[pe] = literals[pe];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= mid_valid;
    out_tag <= mid_tag;
    row     <= decoded;
  end

endmodule
