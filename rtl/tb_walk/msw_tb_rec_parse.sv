module msw_tb_rec_parse
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    localparam int RECORD_NIBBLES = HEADER_NIBBLES + PES,
    localparam int LEN_W = $clog2(RECORD_NIBBLES + 1)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [RECORD_NIBBLES*4-1:0] record,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [           LEN_W-1:0] length
);

  localparam int COUNT_W = $clog2(PES + 1);

  logic [        7:0] header;
  logic [    PES-1:0] first_mask;
  logic [    PES-1:0] second_mask;
  logic [COUNT_W-1:0] miss_count;
  logic [COUNT_W-1:0] literal_count;

  assign header = record[7:0];
  assign first_mask = record[12+:PES];
  assign second_mask = record[12+PES+:PES];

  function automatic logic [COUNT_W-1:0] count_ones(input logic [PES-1:0] bits);
    logic [COUNT_W-1:0] sums[PES];
    for (int n = 0; n < PES; n++) sums[n] = COUNT_W'(bits[n]);
    for (int width = PES / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) sums[n] = sums[2*n] + sums[2*n+1];
    end
    return sums[0];
  endfunction

  // literal counts for every literal mask length, selected by the miss count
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

  assign length = (header == SPLIT_RAW) ? LEN_W'(HEADER_NIBBLES + PES) :
      header[7] ? LEN_W'(HEADER_NIBBLES) :
      LEN_W'(HEADER_NIBBLES + PES / 4) + LEN_W'((miss_count + COUNT_W'(3)) >> 2) +
      LEN_W'(literal_count);

endmodule
