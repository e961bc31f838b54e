module msw_tb_enc
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,
    input  logic                                    in_valid,
    input  logic [                   PES*PTR_W-1:0] in_word,
    input  logic [                         PES-1:0] in_mask,
    input  logic                                    in_last,
    output logic                                    out_valid,
    output logic [      (HEADER_NIBBLES+PES)*4-1:0] out_record,
    output logic [$clog2(HEADER_NIBBLES+PES+1)-1:0] out_nibbles,
    output logic                                    out_last
);

  localparam int GROUP = 8;
  localparam int GROUPS = PES / GROUP;
  localparam int COST_W = $clog2(5 * PES + 1);
  localparam int LOCAL_W = $clog2(5 * GROUP + 1);
  localparam int SPLIT_W = $clog2(PES + 1);
  localparam int COUNT_W = $clog2(PES + 1);
  localparam int RECORD_NIBBLES = HEADER_NIBBLES + PES;
  localparam int RECORD_W = RECORD_NIBBLES * 4;
  localparam int NIBBLES_W = $clog2(RECORD_NIBBLES + 1);
  localparam int STAGES = 8;

  typedef logic [PES-1:0][PTR_W-1:0] word_t;

  // pipeline valid, last and data
  logic  [STAGES-1:0] valid_q;
  logic  [STAGES-2:0] last_q;
  word_t              word_q  [STAGES];
  logic  [   PES-1:0] mask_q  [STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    last_q    <= {last_q[STAGES-3:0], in_last};
    word_q[0] <= in_word;
    mask_q[0] <= in_mask;
    for (int stage = 1; stage < STAGES; stage++) begin
      word_q[stage] <= word_q[stage-1];
      mask_q[stage] <= mask_q[stage-1];
    end
  end

  // stage 1: cell costs and prefix sums inside groups of eight
  logic [PALETTES-1:0][PES-1:0][LOCAL_W-1:0] local_sum;
  logic [PALETTES-1:0][GROUPS-1:0][LOCAL_W-1:0] group_sum;

  always_ff @(posedge clk) begin
    for (int pal = 0; pal < PALETTES; pal++) begin
      for (int group = 0; group < GROUPS; group++) begin
        logic [LOCAL_W-1:0] running;
        running = '0;
        for (int lane = 0; lane < GROUP; lane++) begin
          int pe;
          pe = group * GROUP + lane;
          local_sum[pal][pe] <= running;
          if (in_mask[pe] && in_word[pe*PTR_W+:PTR_W] != PALETTE_PRIMARY[pal]) begin
            running += (in_word[pe*PTR_W+:PTR_W] == PALETTE_SECONDARY[pal]) ? LOCAL_W'(1) : LOCAL_W'(5);
          end
        end
        group_sum[pal][group] <= running;
      end
    end
  end

  // stage 2: cost of the PEs below each split
  logic [PALETTES-1:0][PES:0][COST_W-1:0] below;
  logic [PALETTES-1:0][COST_W-1:0] total;

  always_ff @(posedge clk) begin
    for (int pal = 0; pal < PALETTES; pal++) begin
      logic [COST_W-1:0] offset;
      offset = '0;
      for (int group = 0; group < GROUPS; group++) begin
        for (int lane = 0; lane < GROUP; lane++) begin
          below[pal][group*GROUP+lane] <= offset + COST_W'(local_sum[pal][group*GROUP+lane]);
        end
        offset += COST_W'(group_sum[pal][group]);
      end
      below[pal][PES] <= offset;
      total[pal] <= offset;
    end
  end

  // stage 3: best palette on each side of every split
  logic [PES:0][COST_W:0] split_cost;
  logic [PES:0][PALETTE_W-1:0] split_low;
  logic [PES:0][PALETTE_W-1:0] split_high;

  always_ff @(posedge clk) begin
    for (int split = 0; split <= PES; split++) begin
      logic [COST_W-1:0] low_cost;
      logic [COST_W-1:0] high_cost;
      logic [PALETTE_W-1:0] low_pal;
      logic [PALETTE_W-1:0] high_pal;
      low_cost  = below[0][split];
      high_cost = total[0] - below[0][split];
      low_pal   = '0;
      high_pal  = '0;
      for (int pal = 1; pal < PALETTES; pal++) begin
        if (below[pal][split] < low_cost) begin
          low_cost = below[pal][split];
          low_pal  = PALETTE_W'(pal);
        end
        if (total[pal] - below[pal][split] < high_cost) begin
          high_cost = total[pal] - below[pal][split];
          high_pal  = PALETTE_W'(pal);
        end
      end
      split_cost[split] <= {1'b0, low_cost} + {1'b0, high_cost};
      split_low[split]  <= low_pal;
      split_high[split] <= high_pal;
    end
  end

  // stage 4: cheapest split as a tree of compares, ties to the lowest, in two halves
  localparam int SPLITS = PES + 1;
  localparam int FIRST_KEEP = (SPLITS + 7) / 8;

  typedef struct packed {
    logic [COST_W:0] cost;
    logic [SPLIT_W-1:0] split;
  } choice_t;

  function automatic choice_t cheaper(input choice_t low, input choice_t high);
    return (high.cost < low.cost) ? high : low;
  endfunction

  choice_t [FIRST_KEEP-1:0] partial;
  logic [PES:0][PALETTE_W-1:0] split_low_q;
  logic [PES:0][PALETTE_W-1:0] split_high_q;

  always_ff @(posedge clk) begin
    for (int keep = 0; keep < FIRST_KEEP; keep++) begin
      choice_t level[8];
      for (int n = 0; n < 8; n++) begin
        int split;
        split = keep * 8 + n;
        level[n] = (split < SPLITS) ?
        '{cost: split_cost[split], split: SPLIT_W'(split)}
        :
        '{cost: '1, split: '0};
      end
      for (int width = 4; width >= 1; width = width / 2) begin
        for (int n = 0; n < width; n++) level[n] = cheaper(level[2*n], level[2*n+1]);
      end
      partial[keep] <= level[0];
    end
    split_low_q  <= split_low;
    split_high_q <= split_high;
  end

  logic [  SPLIT_W-1:0] split_q;
  logic [PALETTE_W-1:0] low_pal_q;
  logic [PALETTE_W-1:0] high_pal_q;

  always_ff @(posedge clk) begin
    choice_t best;
    best = partial[0];
    for (int keep = 1; keep < FIRST_KEEP; keep++) best = cheaper(best, partial[keep]);
    split_q <= best.split;
    for (int split = 0; split <= PES; split++) begin
      if (best.split == SPLIT_W'(split)) begin
        low_pal_q  <= split_low_q[split];
        high_pal_q <= split_high_q[split];
      end
    end
  end

  // stage 5: classes, then their ranks from counts inside groups of eight
  localparam int GROUP_COUNT_W = $clog2(GROUP + 1);

  logic [PES-1:0] miss_early;
  logic [PES-1:0] literal_early;
  logic [PES-1:0][GROUP_COUNT_W-1:0] miss_local;
  logic [PES-1:0][GROUP_COUNT_W-1:0] literal_local;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] miss_group;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] literal_group;
  logic [SPLIT_W-1:0] split_e;
  logic [PALETTE_W-1:0] low_pal_e;
  logic [PALETTE_W-1:0] high_pal_e;

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      logic [GROUP_COUNT_W-1:0] misses;
      logic [GROUP_COUNT_W-1:0] literals_seen;
      misses = '0;
      literals_seen = '0;
      for (int lane = 0; lane < GROUP; lane++) begin
        int pe;
        logic [PALETTE_W-1:0] pal;
        logic [PTR_W-1:0] value;
        logic miss;
        logic literal;
        pe = group * GROUP + lane;
        pal = (SPLIT_W'(pe) < split_q) ? low_pal_q : high_pal_q;
        value = word_q[4][pe];
        miss = mask_q[4][pe] && value != PALETTE_PRIMARY[pal];
        literal = miss && value != PALETTE_SECONDARY[pal];
        miss_early[pe] <= miss;
        literal_early[pe] <= literal;
        miss_local[pe] <= misses;
        literal_local[pe] <= literals_seen;
        misses += GROUP_COUNT_W'(miss);
        literals_seen += GROUP_COUNT_W'(literal);
      end
      miss_group[group] <= misses;
      literal_group[group] <= literals_seen;
    end
    split_e <= split_q;
    low_pal_e <= low_pal_q;
    high_pal_e <= high_pal_q;
  end

  logic [PES-1:0] miss_q;
  logic [PES-1:0] literal_q;
  logic [PES-1:0][COUNT_W-1:0] miss_rank;
  logic [PES-1:0][COUNT_W-1:0] literal_rank;
  logic [COUNT_W-1:0] miss_count;
  logic [COUNT_W-1:0] literal_count;
  logic [SPLIT_W-1:0] split_r;
  logic [PALETTE_W-1:0] low_pal_r;
  logic [PALETTE_W-1:0] high_pal_r;

  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] miss_offset;
    logic [COUNT_W-1:0] literal_offset;
    miss_offset = '0;
    literal_offset = '0;
    for (int group = 0; group < GROUPS; group++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        miss_rank[group*GROUP+lane] <= miss_offset + COUNT_W'(miss_local[group*GROUP+lane]);
        literal_rank[group*GROUP+lane] <= literal_offset + COUNT_W'(literal_local[group*GROUP+lane]);
      end
      miss_offset += COUNT_W'(miss_group[group]);
      literal_offset += COUNT_W'(literal_group[group]);
    end
    miss_q <= miss_early;
    literal_q <= literal_early;
    miss_count <= miss_offset;
    literal_count <= literal_offset;
    split_r <= split_e;
    low_pal_r <= low_pal_e;
    high_pal_r <= high_pal_e;
  end

  // stage 6: record assembly
  logic [PES-1:0] second_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PES-1:0][PTR_W-1:0] literals;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NIBBLES_W-1:0] second_nibbles;
  logic [NIBBLES_W-1:0] coded_nibbles;
  logic [3*PES-1:0] tail;
  logic [RECORD_W-1:0] record;
  logic [NIBBLES_W-1:0] record_nibbles;

  always_comb begin
    second_mask = '0;
    literals = '0;
    for (int rank = 0; rank < PES; rank++) begin
      for (int pe = 0; pe < PES; pe++) begin
        if (miss_q[pe] && miss_rank[pe] == COUNT_W'(rank)) second_mask[rank] = literal_q[pe];
        if (literal_q[pe] && literal_rank[pe] == COUNT_W'(rank)) literals[rank] = word_q[6][pe];
      end
    end
  end

  assign second_nibbles = NIBBLES_W'((miss_count + COUNT_W'(3)) >> 2);
  assign coded_nibbles = NIBBLES_W'(HEADER_NIBBLES + PES / 4) + second_nibbles +
      NIBBLES_W'(literal_count);
  assign tail = (3 * PES)'(second_mask) | (3 * PES)'(literals << (4 * second_nibbles));

  always_comb begin
    record = '0;
    if (miss_count == '0) begin
      record[7:0] = 8'(split_r) | 8'h80;
      record[11:8] = {high_pal_r, low_pal_r};
      record_nibbles = NIBBLES_W'(HEADER_NIBBLES);
    end else if (coded_nibbles > NIBBLES_W'(RECORD_NIBBLES)) begin
      record[7:0] = SPLIT_RAW;
      for (int pe = 0; pe < PES; pe++) begin
        record[12+pe*4+:4] = mask_q[6][pe] ? word_q[6][pe] : '0;
      end
      record_nibbles = NIBBLES_W'(RECORD_NIBBLES);
    end else begin
      record[7:0] = 8'(split_r);
      record[11:8] = {high_pal_r, low_pal_r};
      record[12+:PES] = miss_q;
      record[12+PES+:3*PES] = tail;
      record_nibbles = coded_nibbles;
    end
  end

  always_ff @(posedge clk) begin
    out_record  <= record;
    out_nibbles <= record_nibbles;
    out_last    <= last_q[6];
  end

  assign out_valid = valid_q[7];

endmodule
