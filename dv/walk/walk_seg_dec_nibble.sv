// bench stand-in for the segment decoder, behavioral, for the nibble code that the store writes until
// its bit code encoder lands
module msw_tb_seg_dec
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int STORE_LANES = 16,
    localparam int WORD_W = STORE_LANES * LANE_W,
    localparam int ROW_W = PES * PTR_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  job_ctx_t                       ctx,
    input  logic                           seg_valid,
    output logic                           seg_ready,
    input  logic     [LANE_ADDR_MAX_W-1:0] seg_first_lane,
    input  logic     [  LANE_ADDR_MAX_W:0] seg_end_lane,
    input  step_t                          seg_first_step,
    input  logic     [                3:0] seg_steps,
    output logic                           word_req_valid,
    input  logic                           word_req_ready,
    output logic     [   STORE_ADDR_W-1:0] word_req_addr,
    input  logic                           word_rsp_valid,
    input  logic     [         WORD_W-1:0] word_rsp_data,
    input  logic     [    STORE_LANES-1:0] word_rsp_lane_error,
    output logic                           row_valid,
    output logic     [                3:0] row_index,
    output logic     [          ROW_W-1:0] row_data,
    output logic                           seg_done,
    output logic                           seg_poisoned
);

  localparam int WORD_NIBBLES = WORD_W / 4;
  localparam int LANE_SHIFT = $clog2(STORE_LANES);

  logic [WORD_W-1:0] words          [$];
  bit                busy = 0;
  int                first_word;
  int                last_word;
  int                next_word;
  int                outstanding;
  int                position;
  int                end_nibble;
  int                rows_done;
  int                steps;
  bit                poisoned;
  int                seg_end_lane_q;

  assign seg_ready = rst_n && !busy && outstanding == 0;
  assign word_req_valid = busy && next_word <= last_word;
  assign word_req_addr = STORE_ADDR_W'(next_word);

  function automatic int nibble(input int index);
    if (index / WORD_NIBBLES >= words.size()) return 0;
    return int'(words[index/WORD_NIBBLES][(index%WORD_NIBBLES)*4+:4]);
  endfunction

  // one record: its pointers and its length in nibbles
  function automatic int parse(input int at, output logic [ROW_W-1:0] row);
    int header;
    int palettes;
    int split;
    int misses;
    int literals;
    int rank;
    int literal_rank;
    logic [PES-1:0] miss;
    logic [PES-1:0] literal;
    header = nibble(at) + 16 * nibble(at + 1);
    palettes = nibble(at + 2);
    row = '0;
    if (header == 8'hFF) begin
      for (int k = 0; k < PES; k++) row[k*4+:4] = 4'(nibble(at + 3 + k));
      return 3 + PES;
    end
    split = header & 8'h7F;
    for (int k = 0; k < PES; k++) begin
      int palette;
      palette = (k < split) ? palettes & 3 : palettes >> 2;
      row[k*4+:4] = PALETTE_PRIMARY[palette];
    end
    if (header >= 8'h80) return 3;
    misses = 0;
    for (int k = 0; k < PES; k++) begin
      miss[k] = nibble(at + 3 + k / 4) >> (k % 4) & 1;
      misses += int'(miss[k]);
    end
    literals = 0;
    rank = 0;
    for (int k = 0; k < PES; k++) begin
      literal[k] = 1'b0;
      if (miss[k]) begin
        literal[k] = nibble(at + 3 + PES / 4 + rank / 4) >> (rank % 4) & 1;
        literals += int'(literal[k]);
        rank++;
      end
    end
    literal_rank = 0;
    for (int k = 0; k < PES; k++) begin
      int palette;
      palette = (k < split) ? palettes & 3 : palettes >> 2;
      if (miss[k] && !literal[k]) row[k*4+:4] = PALETTE_SECONDARY[palette];
      if (literal[k]) begin
        row[k*4+:4] = 4'(nibble(at + 3 + PES / 4 + (misses + 3) / 4 + literal_rank));
        literal_rank++;
      end
    end
    return 3 + PES / 4 + (misses + 3) / 4 + literals;
  endfunction

  always @(posedge clk) begin
    row_valid <= 1'b0;
    seg_done  <= 1'b0;
    if (!rst_n || clear) begin
      busy <= 0;
      outstanding = 0;
      words.delete();
    end else begin
      if (word_rsp_valid && outstanding > 0) begin
        int base;
        words.push_back(word_rsp_data);
        outstanding--;
        base = (first_word + words.size() - 1) * STORE_LANES;
        for (int lane = 0; lane < STORE_LANES; lane++) begin
          if (word_rsp_lane_error[lane] && base + lane >= int'(seg_first_lane) &&
              base + lane < seg_end_lane_q)
            poisoned = 1;
        end
      end
      if (word_req_valid && word_req_ready) begin
        next_word <= next_word + 1;
        outstanding++;
      end
      if (busy && rows_done < steps && (words.size() == last_word - first_word + 1 ||
          words.size() * WORD_NIBBLES >= position + 3 + 2 * PES)) begin
        logic [ROW_W-1:0] row;
        position += parse(position, row);
        if (position > end_nibble) poisoned = 1;
        row_valid <= 1'b1;
        row_index <= 4'(rows_done);
        row_data  <= row;
        rows_done++;
        if (rows_done == steps) begin
          seg_done <= 1'b1;
          seg_poisoned <= poisoned;
          busy <= 0;
        end
      end
      if (seg_valid && seg_ready) begin
        busy <= 1;
        first_word = int'(seg_first_lane) >> LANE_SHIFT;
        last_word  = (int'(seg_end_lane) - 1) >> LANE_SHIFT;
        if (last_word < first_word) last_word = first_word;
        next_word <= first_word;
        position = (int'(seg_first_lane) - first_word * STORE_LANES) * 8;
        end_nibble = (int'(seg_end_lane) - first_word * STORE_LANES) * 8;
        seg_end_lane_q = int'(seg_end_lane);
        rows_done = 0;
        steps = int'(seg_steps);
        poisoned = 0;
        words.delete();
      end
    end
  end

endmodule
