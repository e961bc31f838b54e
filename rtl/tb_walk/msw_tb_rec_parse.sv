module msw_tb_rec_parse
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int ORIGIN_W = 10,
    parameter int MASK_W = 10,
    localparam int RECORD_W = record_max_bits(PES),
    localparam int COUNT_W = $clog2(PES + 1),
    localparam int LEN_W = $clog2(RECORD_W + 1)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [RECORD_W-1:0] record,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     PES-1:0] miss_bits,
    input  logic [     PES-1:0] literal_bits,
    input  logic [ COUNT_W-1:0] count,
    input  logic [ COUNT_W-1:0] miss_field,
    input  logic [     PES-1:0] miss_field_mask,
    input  logic                flags_field,
    input  logic [ORIGIN_W-1:0] origin,
    input  logic [  MASK_W-1:0] cells_origin,
    input  logic [  MASK_W-1:0] mask_origin,
    output logic [ORIGIN_W-1:0] origin_next,
    output logic [  MASK_W-1:0] cells_next,
    output logic [  MASK_W-1:0] mask_next,
    output logic [ COUNT_W-1:0] miss_count,
    output logic [ COUNT_W-1:0] literal_count,
    output logic [   LEN_W-1:0] length
);

  localparam int SPLIT_W = split_width(PES);
  localparam int SIZE_W = $clog2(5 * PES + 1);
  localparam int FLAGS_W = flags_width(PES);

  // misses in the miss field, by a balanced tree
  function automatic logic [COUNT_W-1:0] count_ones(input logic [PES-1:0] bits);
    logic [COUNT_W-1:0] sums[PES];
    for (int n = 0; n < PES; n++) sums[n] = COUNT_W'(bits[n]);
    for (int width = PES / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) sums[n] = sums[2*n] + sums[2*n+1];
    end
    return sums[0];
  endfunction

  assign miss_count = count_ones(miss_bits & miss_field_mask);

  // the literal mask's count for every length it can have, so that the miss count only
  // selects, by log-depth prefix counts with each one's literal bits added
  localparam int LEVELS = $clog2(PES);

  logic [LEVELS:0][PES-1:0][COUNT_W-1:0] sums;
  logic [PES:0][COUNT_W-1:0] prefix;
  logic [PES:0][SIZE_W-1:0] coded_size;

  for (genvar k = 0; k < PES; k++) begin : gen_bit
    assign sums[0][k] = COUNT_W'(literal_bits[k]);
  end

  for (genvar level = 0; level < LEVELS; level++) begin : gen_sum
    for (genvar k = 0; k < PES; k++) begin : gen_pos
      if (k >= (1 << level)) begin : gen_add
        assign sums[level+1][k] = sums[level][k] + sums[level][k-(1<<level)];
      end else begin : gen_keep
        assign sums[level+1][k] = sums[level][k];
      end
    end
  end

  assign prefix[0] = '0;
  for (genvar u = 1; u <= PES; u++) begin : gen_prefix
    assign prefix[u] = sums[LEVELS][u-1];
  end

  for (genvar u = 0; u <= PES; u++) begin : gen_size
    assign coded_size[u] = SIZE_W'(u) + {prefix[u], 2'b00};
  end

  logic [SIZE_W-1:0] selected_size;

  always_comb begin
    selected_size = '0;
    literal_count = '0;
    for (int u = 0; u <= PES; u++) begin
      if (miss_count == COUNT_W'(u)) begin
        selected_size = coded_size[u];
        literal_count = prefix[u];
      end
    end
  end

  // lengths that do not wait for the masks
  logic         [LEN_W-1:0] head_length;
  logic         [LEN_W-1:0] raw_length;
  logic         [LEN_W-1:0] short_base;
  logic         [LEN_W-1:0] full_base;
  record_kind_e             kind;

  assign kind = record_kind_e'(record[KIND_W-1:0]);
  assign head_length = LEN_W'(KIND_W) + (flags_field ? LEN_W'(FLAGS_W) : '0);
  assign raw_length = head_length + (LEN_W'(count) << 2);
  assign short_base = head_length + LEN_W'(miss_field);
  assign full_base = short_base + LEN_W'(SPLIT_W + PALETTE_PAIR_W);

  always_comb begin
    if (count == '0) length = '0;
    else if (kind == KIND_RAW) length = raw_length;
    else if (kind == KIND_FULL) length = full_base + LEN_W'(selected_size);
    else length = short_base + LEN_W'(selected_size);
  end

  // next record's origin: the kind picks among sums formed before the masks are counted,
  // and the masks' size is the one add after the counts
  function automatic logic [MASK_W-1:0] next_position(
      input logic [MASK_W-1:0] position, input logic no_cells, input record_kind_e record_kind,
      input logic [LEN_W-1:0] raw, input logic [LEN_W-1:0] short_length,
      input logic [LEN_W-1:0] full_length, input logic [SIZE_W-1:0] size);
    logic [MASK_W-1:0] after_raw;
    logic [MASK_W-1:0] after_short;
    logic [MASK_W-1:0] after_full;
    after_raw   = position + MASK_W'(raw);
    after_short = position + MASK_W'(short_length);
    after_full  = position + MASK_W'(full_length);
    if (no_cells) return position;
    if (record_kind == KIND_RAW) return after_raw;
    return ((record_kind == KIND_FULL) ? after_full : after_short) + MASK_W'(size);
  endfunction

  always_comb begin
    origin_next = ORIGIN_W'(next_position(MASK_W'(origin), count == '0, kind, raw_length,
                                          short_base, full_base, selected_size));
  end

  // The next miss field and literal mask offsets close the decoder's parse loop, so each
  // miss count has its offset formed before the counts arrive: the base after the record's
  // head, plus the count, is ready early, the literal prefix count is its one late add, and
  // the miss count then only selects.
  logic [1:0][MASK_W-1:0] field_origin;
  logic [1:0][MASK_W-1:0] field_next;

  assign field_origin[0] = cells_origin;
  assign field_origin[1] = mask_origin;

  for (genvar f = 0; f < 2; f++) begin : gen_field
    logic [      MASK_W-1:0] after_raw;
    logic [      MASK_W-1:0] after_head;
    logic [PES:0][MASK_W-1:0] counted;
    logic [PES:0][MASK_W-1:0] sized;

    assign after_raw = field_origin[f] + MASK_W'(raw_length);
    assign after_head = (kind == KIND_FULL) ? field_origin[f] + MASK_W'(full_base) :
        field_origin[f] + MASK_W'(short_base);

    for (genvar u = 0; u <= PES; u++) begin : gen_count
      assign counted[u] = after_head + MASK_W'(u);
      assign sized[u] = counted[u] + (MASK_W'(prefix[u]) << 2);
    end

    // The miss count picks by a tree of two-way choices, its lowest bit first: the count's
    // low bits come out of its adder tree first and its top bit last.
    localparam int PICK_LEVELS = COUNT_W;
    logic [PICK_LEVELS:0][(1<<PICK_LEVELS)-1:0][MASK_W-1:0] pick;

    for (genvar u = 0; u < (1 << PICK_LEVELS); u++) begin : gen_pick_leaf
      assign pick[0][u] = sized[(u <= PES) ? u : PES];
    end

    for (genvar level = 0; level < PICK_LEVELS; level++) begin : gen_pick
      for (genvar u = 0; u < (1 << (PICK_LEVELS - level - 1)); u++) begin : gen_pair
        assign pick[level+1][u] = miss_count[level] ? pick[level][2*u+1] : pick[level][2*u];
      end
      for (genvar u = (1 << (PICK_LEVELS - level - 1)); u < (1 << PICK_LEVELS); u++) begin : gen_unused
        assign pick[level+1][u] = '0;
      end
    end

    always_comb begin
      if (count == '0) field_next[f] = field_origin[f];
      else if (kind == KIND_RAW) field_next[f] = after_raw;
      else field_next[f] = pick[PICK_LEVELS][0];
    end
  end

  assign cells_next = field_next[0];
  assign mask_next = field_next[1];

endmodule
