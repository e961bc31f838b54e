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

  // ranks of the misses
  always_comb begin
    logic [COUNT_W-1:0] running;
    running = '0;
    for (int pe = 0; pe < PES; pe++) begin
      miss_rank[pe] = running;
      running += COUNT_W'(first_mask[pe]);
    end
    miss_count = running;
  end

  always_comb begin
    literal_count = '0;
    for (int rank = 0; rank < PES; rank++) begin
      if (COUNT_W'(rank) < miss_count) literal_count += COUNT_W'(second_mask[rank]);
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
      literal_offset = NIBBLES_W'(HEADER_NIBBLES);
      length = NIBBLES_W'(HEADER_NIBBLES + PES);
    end else if (header[7]) begin
      miss = '0;
      literal = '0;
      literal_offset = NIBBLES_W'(HEADER_NIBBLES);
      length = NIBBLES_W'(HEADER_NIBBLES);
    end else begin
      miss = first_mask;
      for (int pe = 0; pe < PES; pe++) begin
        literal[pe] = first_mask[pe] && second_mask[miss_rank[pe][$clog2(PES)-1:0]];
      end
      literal_offset = NIBBLES_W'(HEADER_NIBBLES + PES / 4) + NIBBLES_W'((miss_count + COUNT_W'(3)) >> 2);
      length = literal_offset + NIBBLES_W'(literal_count);
    end
  end

endmodule
