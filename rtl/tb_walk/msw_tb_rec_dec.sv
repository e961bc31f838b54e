module msw_tb_rec_dec
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    localparam int WINDOW_NIBBLES = HEADER_NIBBLES + PES / 2,
    localparam int NIBBLES_W = $clog2(HEADER_NIBBLES + PES + 1),
    localparam int SPLIT_W = $clog2(PES + 1)
) (
    input  logic [WINDOW_NIBBLES*4-1:0] window,
    output logic [       NIBBLES_W-1:0] length,
    output logic [       NIBBLES_W-1:0] literal_offset,
    output logic [             PES-1:0] miss,
    output logic [             PES-1:0] literal,
    output logic [         SPLIT_W-1:0] split,
    output logic [       PALETTE_W-1:0] low_palette,
    output logic [       PALETTE_W-1:0] high_palette
);

  localparam int COUNT_W = $clog2(PES + 1);

  logic [        7:0]              header;
  logic [    PES-1:0]              first_mask;
  logic [    PES-1:0]              second_mask;
  logic [COUNT_W-1:0]              miss_count;
  logic [COUNT_W-1:0]              literal_count;
  logic [    PES-1:0][COUNT_W-1:0] miss_rank;

  assign header = window[7:0];
  assign first_mask = window[12+:PES];
  assign second_mask = window[12+PES+:PES];

  // ones of a mask as a balanced tree of adders
  function automatic logic [COUNT_W-1:0] count_ones(input logic [PES-1:0] bits);
    logic [COUNT_W-1:0] sums[PES];
    for (int n = 0; n < PES; n++) sums[n] = COUNT_W'(bits[n]);
    for (int width = PES / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) sums[n] = sums[2*n] + sums[2*n+1];
    end
    return sums[0];
  endfunction

  // ranks of the misses, for spreading the literal mask
  always_comb begin
    logic [COUNT_W-1:0] running;
    running = '0;
    for (int pe = 0; pe < PES; pe++) begin
      miss_rank[pe] = running;
      running += COUNT_W'(first_mask[pe]);
    end
  end

  // the literal count for every length of the literal mask is formed beside the miss count,
  // which then only selects one, to keep the record length short for the parse loop
  logic [PES/4:0][COUNT_W-1:0] literal_upto;

  assign miss_count = count_ones(first_mask);

  always_comb begin
    for (int nibbles = 0; nibbles <= PES / 4; nibbles++) begin
      logic [PES-1:0] kept;
      kept = '0;
      for (int bit_index = 0; bit_index < PES; bit_index++) begin
        if (bit_index < 4 * nibbles) kept[bit_index] = second_mask[bit_index];
      end
      literal_upto[nibbles] = count_ones(kept);
    end
  end

  always_comb begin
    literal_count = '0;
    for (int nibbles = 0; nibbles <= PES / 4; nibbles++) begin
      if ((miss_count + COUNT_W'(3)) >> 2 == COUNT_W'(nibbles))
        literal_count = literal_upto[nibbles];
    end
  end

  // record kinds
  always_comb begin
    split = SPLIT_W'(header[6:0]);
    low_palette = window[9:8];
    high_palette = window[11:10];
    if (header == SPLIT_RAW) begin
      miss = '1;
      literal = '1;
    end else if (header[7]) begin
      miss = '0;
      literal = '0;
    end else begin
      miss = first_mask;
      for (int pe = 0; pe < PES; pe++) begin
        literal[pe] = first_mask[pe] && second_mask[miss_rank[pe][$clog2(PES)-1:0]];
      end
    end
  end

  // record length and where its literals start
  logic [NIBBLES_W-1:0] coded_offset;

  assign coded_offset = NIBBLES_W'(HEADER_NIBBLES + PES / 4) + NIBBLES_W'((miss_count + COUNT_W'(3)) >> 2);
  assign literal_offset = (header == SPLIT_RAW || header[7]) ? NIBBLES_W'(HEADER_NIBBLES) : coded_offset;
  assign length = (header == SPLIT_RAW) ? NIBBLES_W'(HEADER_NIBBLES + PES) :
      header[7] ? NIBBLES_W'(HEADER_NIBBLES) : coded_offset + NIBBLES_W'(literal_count);

endmodule
