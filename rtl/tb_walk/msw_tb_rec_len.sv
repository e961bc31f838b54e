module msw_tb_rec_len
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    localparam int WINDOW_NIBBLES = HEADER_NIBBLES + PES / 2,
    localparam int NIBBLES_W = $clog2(HEADER_NIBBLES + PES + 1)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [WINDOW_NIBBLES*4-1:0] window,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [       NIBBLES_W-1:0] length
);

  localparam int COUNT_W = $clog2(PES + 1);

  logic [        7:0] header;
  logic [    PES-1:0] first_mask;
  logic [    PES-1:0] second_mask;
  logic [COUNT_W-1:0] miss_count;
  logic [COUNT_W-1:0] literal_count;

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

  // the literal count for every length of the literal mask is formed beside the miss count,
  // which then only selects one, to keep the parse loop short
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

  assign length = (header == SPLIT_RAW) ? NIBBLES_W'(HEADER_NIBBLES + PES) :
      header[7] ? NIBBLES_W'(HEADER_NIBBLES) :
      NIBBLES_W'(HEADER_NIBBLES + PES / 4) + NIBBLES_W'((miss_count + COUNT_W'(3)) >> 2) +
      NIBBLES_W'(literal_count);

endmodule
