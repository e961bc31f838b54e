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
    output logic [       NIBBLES_W-1:0] literal_offset,
    output logic [             PES-1:0] miss,
    output logic [             PES-1:0] literal,
    output logic [         SPLIT_W-1:0] split,
    output logic [       PALETTE_W-1:0] low_palette,
    output logic [       PALETTE_W-1:0] high_palette
);

  localparam int COUNT_W = $clog2(PES + 1);
  localparam int GROUP = 8;
  localparam int GROUPS = (PES + GROUP - 1) / GROUP;

  logic [        7:0]              header;
  logic [    PES-1:0]              first_mask;
  logic [    PES-1:0]              second_mask;
  logic [COUNT_W-1:0]              miss_count;
  logic [    PES-1:0][COUNT_W-1:0] miss_rank;

  assign header = window[7:0];
  assign first_mask = window[12+:PES];
  assign second_mask = window[12+PES+:PES];

  // ranks of the misses from counts inside groups of eight
  always_comb begin
    logic [COUNT_W-1:0] offset;
    offset = '0;
    for (int group = 0; group < GROUPS; group++) begin
      logic [COUNT_W-1:0] local_count;
      local_count = '0;
      for (int lane = 0; lane < GROUP; lane++) begin
        if (group * GROUP + lane < PES) begin
          miss_rank[group*GROUP+lane] = offset + local_count;
          local_count += COUNT_W'(first_mask[group*GROUP+lane]);
        end
      end
      offset += local_count;
    end
    miss_count = offset;
  end

  // record kinds, the literal mask spread back onto the PEs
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

  assign literal_offset = (header == SPLIT_RAW || header[7]) ? NIBBLES_W'(HEADER_NIBBLES) :
      NIBBLES_W'(HEADER_NIBBLES + PES / 4) + NIBBLES_W'((miss_count + COUNT_W'(3)) >> 2);

endmodule
