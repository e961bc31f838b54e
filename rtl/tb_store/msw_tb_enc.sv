module msw_tb_enc
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter  int PES     = 64,
    localparam int PE_W    = $clog2(PES),
    localparam int COUNT_W = $clog2(PES + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  mode_e                             mode,
    input  logic                              every_end,
    input  logic                              in_valid,
    input  logic         [     PES*PTR_W-1:0] in_word,
    input  logic         [           PES-1:0] in_mask,
    input  logic         [           PES-1:0] in_start,
    input  logic         [           PES-1:0] in_last_row,
    input  logic         [       COUNT_W-1:0] in_count,
    input  logic         [          PE_W-1:0] in_first_pe,
    input  logic                              in_row_step,
    input  logic                              in_last,
    output logic                              out_valid,
    output record_kind_e                      out_kind,
    output logic                              out_empty,
    output logic                              out_segment_start,
    output logic                              out_segment_last,
    output logic         [     PES*PTR_W-1:0] out_cells,
    output logic         [           PES-1:0] out_predicted,
    output logic         [           PES-1:0] out_second,
    output logic         [           PES-1:0] out_live,
    output logic         [       COUNT_W-1:0] out_count,
    output logic         [           PES-1:0] out_low_side,
    output logic         [       COUNT_W-1:0] out_split,
    output logic         [PALETTE_PAIR_W-1:0] out_palettes,
    output logic                              out_last
);

  // bits a cell costs in a record's split choice: a secondary bit, or a literal
  localparam int COST_SECONDARY = 1;
  localparam int COST_LITERAL = 5;
  localparam int SPLITS = PES + 1;
  localparam int GROUP = 8;
  localparam int GROUPS = PES / GROUP;
  localparam int LOCAL_W = $clog2(COST_LITERAL * GROUP + 1);
  localparam int COST_W = $clog2(COST_LITERAL * PES + 1);
  localparam int TRAILER_W = split_width(PES) + PALETTE_PAIR_W;
  localparam int CHUNK = 8;
  localparam int CHUNKS = (SPLITS + CHUNK - 1) / CHUNK;
  localparam int CANDIDATES = 5;

  typedef logic [PES-1:0][PTR_W-1:0] cells_t;
  typedef logic [PALETTE_W-1:0] palette_t;

  typedef struct packed {
    logic               valid;
    logic               last;
    logic               segment_start;
    logic               segment_last;
    logic               row_step;
    logic [COUNT_W-1:0] count;
    logic [PES-1:0]     live;
    logic [PES-1:0]     predicted;
    logic [PES-1:0]     second;
    cells_t             cells;
  } step_t_;

  // a step as it arrives, held until the two steps after it are known
  typedef struct packed {
    logic               valid;
    logic               last;
    logic               row_step;
    logic [COUNT_W-1:0] count;
    logic [PE_W-1:0]    first_pe;
    logic [PES-1:0]     mask;
    logic [PES-1:0]     start;
    logic [PES-1:0]     last_row;
    cells_t             word;
  } ahead_t;

  ahead_t       arriving;
  ahead_t       ahead_one;
  ahead_t       ahead_two;
  logic   [1:0] flush_left;
  logic         advance;

  always_comb begin
    arriving = '0;
    if (in_valid) begin
      arriving.valid = 1'b1;
      arriving.last = in_last;
      arriving.row_step = in_row_step;
      arriving.count = in_count;
      arriving.first_pe = in_first_pe;
      arriving.mask = in_mask;
      arriving.start = in_start;
      arriving.last_row = in_last_row;
      arriving.word = cells_t'(in_word);
    end
  end

  // the last step is followed by two empty ones that push it out
  assign advance = in_valid || flush_left != '0;

  // the two steps after the one being coded
  typedef struct packed {
    logic           valid;
    logic [PES-1:0] mask;
    logic [PES-1:0] start;
    cells_t         word;
  } next_t;

  ahead_t x_q;
  next_t  x_next;
  next_t  x_after;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ahead_one.valid <= 1'b0;
      ahead_two.valid <= 1'b0;
      flush_left <= '0;
    end else begin
      if (advance) begin
        ahead_one <= ahead_two;
        ahead_two <= arriving;
      end
      if (in_valid && in_last) flush_left <= 2'd2;
      else if (flush_left != '0) flush_left <= flush_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      x_q <= ahead_one;
      x_next <= '{
          valid: ahead_two.valid,
          mask: ahead_two.mask,
          start: ahead_two.start,
          word: ahead_two.word
      };
      x_after <= '{
          valid: arriving.valid,
          mask: arriving.mask,
          start: arriving.start,
          word: arriving.word
      };
    end
    if (!rst_n || clear) x_q.valid <= 1'b0;
    else x_q.valid <= advance && ahead_one.valid;
  end

  // mask of the step before the one being coded, for the first cell of each row
  logic [PES-1:0] x_before;
  logic           x_held;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      x_before <= '0;
      x_held   <= 1'b0;
    end else if (advance) begin
      x_before <= x_held ? x_q.mask : '0;
      x_held   <= ahead_one.valid;
    end
  end

  // stage n: stored pointers, the bits that no walk can read replaced
  typedef struct packed {
    logic               valid;
    logic               last;
    logic               row_step;
    logic [COUNT_W-1:0] count;
    logic [PE_W-1:0]    first_pe;
    cells_t             word;
  } stored_t;

  stored_t n_q;

  always_ff @(posedge clk) begin
    cells_t word;
    for (int pe = 0; pe < PES; pe++) begin
      ptr_t  value;
      logic  right_e;
      hsrc_e right_src;
      logic  below_f;
      hsrc_e below_src;
      logic  right_in;
      logic  right2_in;
      logic  below_in;
      logic  below2_in;
      logic  diag_in;
      logic  right2_e;
      logic  below2_f;
      logic  diag_diagonal;
      logic  last_pe;
      logic  end_cell;
      logic  edge_cell;
      logic  e_closes;
      logic  f_closes;
      logic  keep_source;
      logic  keep_e;
      logic  keep_f;
      ptr_t  stored;

      // neighbours this core computes in the next two steps
      value = ptr_t'(x_q.word[pe]);
      last_pe = (pe == PES - 1);
      right_in = x_next.valid && x_next.mask[pe] && !x_next.start[pe];
      right2_in = x_after.valid && x_after.mask[pe] && !x_next.start[pe] && !x_after.start[pe];
      right_e = right_in && x_next.word[pe][2];
      right_src = right_in ? hsrc_e'(x_next.word[pe][1:0]) : SRC_ZERO;
      right2_e = right2_in && x_after.word[pe][2];
      below_in = 1'b0;
      below2_in = 1'b0;
      diag_in = 1'b0;
      below_f = 1'b0;
      below_src = SRC_ZERO;
      below2_f = 1'b0;
      diag_diagonal = 1'b0;
      if (pe + 1 < PES) begin
        below_in = x_next.valid && x_next.mask[(pe+1)%PES] && !x_q.start[pe];
        diag_in = x_after.valid && x_after.mask[(pe+1)%PES];
        below_f = below_in && x_next.word[(pe+1)%PES][3];
        below_src = below_in ? hsrc_e'(x_next.word[(pe+1)%PES][1:0]) : SRC_ZERO;
        diag_diagonal = diag_in && x_after.word[(pe+1)%PES][1:0] == SRC_DIAG;
      end
      if (pe + 2 < PES) begin
        below2_in = x_after.valid && x_after.mask[(pe+2)%PES] && !x_q.start[pe] &&
            !x_next.start[(pe+1)%PES];
        below2_f = below2_in && x_after.word[(pe+2)%PES][3];
      end

      // A walk can reach the cell in state H from its own start, from the diagonal, or as an
      // E run from the right or an F run from below closes on it. A dropped walk starts from
      // the running best B, which beats the cells left of it and above it, so the walker takes
      // B's source as diagonal unless B lies on row 0 or in column 0, where a boundary cell can
      // feed it. Row 0 lies in PE 0, and column 0 holds the first cell of its row.
      edge_cell = pe == 0 || x_q.start[pe] || !x_before[pe];
      end_cell = (mode == MODE_LOCAL) ? value.src != SRC_ZERO :
          x_q.last_row[pe] || (every_end && edge_cell);
      e_closes = right_in && !right_e && (right_src == SRC_E || right2_e);
      f_closes = below_in && !below_f && (below_src == SRC_F || below2_f || pe + 2 == PES);
      keep_source = end_cell || last_pe || diag_diagonal || e_closes || f_closes;
      keep_e = (keep_source && value.src == SRC_E) || right_e;
      keep_f = (keep_source && value.src == SRC_F) || below_f || last_pe;

      stored.e_ext = keep_e && value.e_ext;
      stored.f_ext = keep_f && value.f_ext;
      if (keep_source) stored.src = value.src;
      else stored.src = stored.f_ext ? SRC_F : stored.e_ext ? SRC_E : SRC_DIAG;
      word[pe] = x_q.mask[pe] ? stored : '0;
    end

    if (!rst_n || clear) n_q.valid <= 1'b0;
    else n_q.valid <= x_q.valid;
    n_q.last <= x_q.last;
    n_q.row_step <= x_q.row_step;
    n_q.count <= x_q.count;
    n_q.first_pe <= x_q.first_pe;
    n_q.word <= word;
  end

  // stage p: values of palette 2 from the stored row before in the segment
  logic   [BLOCK_STEP_W-1:0] slot;
  logic                      segment_start;
  logic                      segment_last;
  cells_t                    context_row;

  assign segment_start = (slot == '0) || (slot == BLOCK_STEP_W'(SEG1_FIRST)) ||
      (slot == BLOCK_STEP_W'(SEG2_FIRST));
  assign segment_last = (slot == BLOCK_STEP_W'(SEG1_FIRST - 1)) ||
      (slot == BLOCK_STEP_W'(SEG2_FIRST - 1)) || (slot == BLOCK_STEP_W'(BLOCK_STEPS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) slot <= '0;
    else if (n_q.valid) slot <= slot + 1'b1;
    if (n_q.valid) context_row <= n_q.word;
  end

  stored_t           p_q;
  logic              p_segment_start;
  logic              p_segment_last;
  logic    [PES-1:0] p_predicted;
  logic    [PES-1:0] p_second;

  always_ff @(posedge clk) begin
    for (int pe = 0; pe < PES; pe++) begin
      ptr_t left;
      ptr_t up;
      ptr_t primary;
      ptr_t secondary;
      left = segment_start ? '0 : ptr_t'(context_row[pe]);
      up   = segment_start ? '0 : ptr_t'(context_row[(pe+PES-1)%PES]);
      predict(left, up, primary, secondary);
      p_predicted[pe] <= ptr_t'(n_q.word[pe]) == primary;
      p_second[pe] <= ptr_t'(n_q.word[pe]) == secondary;
    end
    p_q <= n_q;
    if (!rst_n || clear) p_q.valid <= 1'b0;
    p_segment_start <= segment_start;
    p_segment_last  <= segment_last;
  end

  // stage a: cells in row order
  step_t_ a_q;

  always_ff @(posedge clk) begin
    a_q.valid <= p_q.valid && rst_n && !clear;
    a_q.cells <= cells_t'((p_q.word >> (PTR_W * p_q.first_pe)) |
                          (p_q.word << (PTR_W * (PES - int'(p_q.first_pe)))));
    a_q.predicted <= PES'((p_predicted >> p_q.first_pe) | (p_predicted << (PES - int'(p_q.first_pe))));
    a_q.second <= PES'((p_second >> p_q.first_pe) | (p_second << (PES - int'(p_q.first_pe))));
    for (int t = 0; t < PES; t++) a_q.live[t] <= COUNT_W'(t) < p_q.count;
    a_q.count <= p_q.count;
    a_q.row_step <= p_q.row_step;
    a_q.last <= p_q.last;
    a_q.segment_start <= p_segment_start;
    a_q.segment_last <= p_segment_last;
  end

  // cell classes under every palette, palette 2 from the flags of stage p
  function automatic logic is_secondary(input logic [PTR_W-1:0] value, input logic predicted,
                                        input logic second, input palette_t palette);
    if (palette == palette_t'(CONTEXT_PALETTE)) return !predicted && second;
    return value != PALETTE_PRIMARY[palette] && value == PALETTE_SECONDARY[palette];
  endfunction

  function automatic logic is_literal(input logic [PTR_W-1:0] value, input logic predicted,
                                      input logic second, input palette_t palette);
    if (palette == palette_t'(CONTEXT_PALETTE)) return !predicted && !second;
    return value != PALETTE_PRIMARY[palette] && value != PALETTE_SECONDARY[palette];
  endfunction

  // stage b: cell costs, sums inside groups of eight
  step_t_ b_q;
  logic [PALETTES-1:0][PES-1:0][LOCAL_W-1:0] b_local;
  logic [PALETTES-1:0][GROUPS-1:0][LOCAL_W-1:0] b_group;

  always_ff @(posedge clk) begin
    b_q <= a_q;
    if (!rst_n || clear) b_q.valid <= 1'b0;
    for (int pal = 0; pal < PALETTES; pal++) begin
      for (int group = 0; group < GROUPS; group++) begin
        logic [LOCAL_W-1:0] running;
        running = '0;
        for (int lane = 0; lane < GROUP; lane++) begin
          int t;
          t = group * GROUP + lane;
          b_local[pal][t] <= running;
          if (a_q.live[t] && is_secondary(
                  a_q.cells[t], a_q.predicted[t], a_q.second[t], palette_t'(pal)
              ))
            running += LOCAL_W'(COST_SECONDARY);
          if (a_q.live[t] && is_literal(
                  a_q.cells[t], a_q.predicted[t], a_q.second[t], palette_t'(pal)
              ))
            running += LOCAL_W'(COST_LITERAL);
        end
        b_group[pal][group] <= running;
      end
    end
  end

  // stage c: cost of the cells below every split
  step_t_ c_q;
  logic [PALETTES-1:0][SPLITS-1:0][COST_W-1:0] c_below;

  always_ff @(posedge clk) begin
    c_q <= b_q;
    if (!rst_n || clear) c_q.valid <= 1'b0;
    for (int pal = 0; pal < PALETTES; pal++) begin
      logic [COST_W-1:0] offset;
      offset = '0;
      for (int group = 0; group < GROUPS; group++) begin
        for (int lane = 0; lane < GROUP; lane++) begin
          c_below[pal][group*GROUP+lane] <= offset + COST_W'(b_local[pal][group*GROUP+lane]);
        end
        offset += COST_W'(b_group[pal][group]);
      end
      c_below[pal][PES] <= offset;
    end
  end

  // stage d: best palette on each side of every split
  typedef struct packed {
    logic [COST_W:0]    cost;
    logic [COUNT_W-1:0] split;
    palette_t           low;
    palette_t           high;
  } choice_t;

  step_t_ d_q;
  choice_t [SPLITS-1:0] d_choice;

  always_ff @(posedge clk) begin
    d_q <= c_q;
    if (!rst_n || clear) d_q.valid <= 1'b0;
    for (int split = 0; split < SPLITS; split++) begin
      logic [PALETTES-1:0][COST_W-1:0] above;
      palette_t low;
      palette_t high;
      for (int pal = 0; pal < PALETTES; pal++) above[pal] = c_below[pal][PES] - c_below[pal][split];
      low  = '0;
      high = '0;
      for (int pal = 1; pal < PALETTES; pal++) begin
        if (c_below[pal][split] < c_below[low][split]) low = palette_t'(pal);
        if (above[pal] < above[high]) high = palette_t'(pal);
      end
      d_choice[split] <= '{
          cost: {1'b0, c_below[low][split]} + {1'b0, above[high]},
          split: COUNT_W'(split),
          low: low,
          high: high
      };
    end
  end

  // stages e and f: cheapest split, ties to the lowest
  function automatic choice_t cheaper(input choice_t first, input choice_t second);
    return (second.cost < first.cost) ? second : first;
  endfunction

  step_t_ e_q;
  choice_t [CHUNKS-1:0] e_choice;

  always_ff @(posedge clk) begin
    e_q <= d_q;
    if (!rst_n || clear) e_q.valid <= 1'b0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      choice_t level[CHUNK];
      for (int n = 0; n < CHUNK; n++) begin
        level[n] = (chunk * CHUNK + n < SPLITS) ? d_choice[chunk*CHUNK+n] : '{
            cost: '1,
            default: '0
        };
      end
      for (int width = CHUNK / 2; width >= 1; width = width / 2) begin
        for (int n = 0; n < width; n++) level[n] = cheaper(level[2*n], level[2*n+1]);
      end
      e_choice[chunk] <= level[0];
    end
  end

  step_t_  f_q;
  choice_t f_full;

  always_ff @(posedge clk) begin
    choice_t level[16];
    f_q <= e_q;
    if (!rst_n || clear) f_q.valid <= 1'b0;
    for (int n = 0; n < 16; n++) level[n] = (n < CHUNKS) ? e_choice[n] : '{cost: '1, default: '0};
    for (int width = 8; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) level[n] = cheaper(level[2*n], level[2*n+1]);
    end
    f_full <= level[0];
  end

  // palette state of the last coded record, kept by stage h
  logic                   state_valid;
  logic     [COUNT_W-1:0] state_split;
  logic     [    PES-1:0] state_side;
  palette_t               state_low;
  palette_t               state_high;

  // stage h registers that stage g looks at
  step_t_                 h_q;
  choice_t                h_full;
  logic     [    PES-1:0] h_full_side;

  // stage g: short costs for every way the record in stage h can end
  // The record in stage h decides the palette state that a short record in stage g refers to, so
  // stage g costs the short record for each outcome of that decision and stage h only selects.
  function automatic logic [PES-1:0] side_moved(input logic [PES-1:0] side, input int offset);
    logic [PES-1:0] moved;
    moved = side;
    if (offset > 0) moved = (side << offset) | PES'((1 << offset) - 1);
    if (offset < 0) moved = side >> (-offset);
    return moved;
  endfunction

  function automatic logic [COST_W-1:0] side_cost(
      input cells_t cells, input logic [PES-1:0] live, input logic [PES-1:0] predicted,
      input logic [PES-1:0] second, input logic [PES-1:0] side, input palette_t low,
      input palette_t high);
    logic [PES-1:0] secondary;
    logic [PES-1:0] literal;
    for (int t = 0; t < PES; t++) begin
      palette_t pal;
      pal = side[t] ? low : high;
      secondary[t] = live[t] && is_secondary(cells[t], predicted[t], second[t], pal);
      literal[t] = live[t] && is_literal(cells[t], predicted[t], second[t], pal);
    end
    return COST_W'($countones(secondary)) + COST_W'(COST_LITERAL * $countones(literal));
  endfunction

  step_t_                                g_q;
  choice_t                               g_full;
  logic    [       PES-1:0]              g_full_side;

  // candidates of the record entering stage h
  logic                                  h_after_record;
  logic    [CANDIDATES-1:0][ COST_W-1:0] h_cost;
  logic    [CANDIDATES-1:0]              h_fits;
  logic    [CANDIDATES-1:0][COUNT_W-1:0] h_split;
  logic    [CANDIDATES-1:0][    PES-1:0] h_side;

  always_ff @(posedge clk) begin
    g_q <= f_q;
    if (!rst_n || clear) g_q.valid <= 1'b0;
    g_full <= f_full;
    for (int t = 0; t < PES; t++) g_full_side[t] <= COUNT_W'(t) < f_full.split;
  end

  always_ff @(posedge clk) begin
    logic signed [COUNT_W+2:0] previous_step;
    previous_step = (h_q.valid && h_q.row_step) ? 1 : 0;
    h_after_record <= h_q.valid;

    // kept palettes: splits 0, 1 and 2 above the state's split row
    for (int up = 0; up < 3; up++) begin
      logic signed [COUNT_W+2:0] split;
      int offset;
      offset = up - int'(previous_step) - int'(g_q.row_step);
      split  = $signed({3'b0, state_split}) + (COUNT_W + 3)'(offset);
      h_side[up] <= side_moved(state_side, offset);
      h_cost[up] <= side_cost(
          g_q.cells,
          g_q.live,
          g_q.predicted,
          g_q.second,
          side_moved(
              state_side, offset
          ),
          state_low,
          state_high
      );
      h_fits[up] <= split >= 0 && split <= $signed({3'b0, g_q.count});
      h_split[up] <= COUNT_W'(split);
    end

    // palettes of the full record in stage h: splits 0 and 1 above its split row
    for (int up = 0; up < 2; up++) begin
      logic signed [COUNT_W+2:0] split;
      int offset;
      offset = up - int'(g_q.row_step);
      split  = $signed({3'b0, h_full.split}) + (COUNT_W + 3)'(offset);
      h_side[3+up] <= side_moved(h_full_side, offset);
      h_cost[3+up] <= side_cost(
          g_q.cells,
          g_q.live,
          g_q.predicted,
          g_q.second,
          side_moved(
              h_full_side, offset
          ),
          h_full.low,
          h_full.high
      );
      h_fits[3+up] <= split >= 0 && split <= $signed({3'b0, g_q.count});
      h_split[3+up] <= COUNT_W'(split);
    end
  end

  // stage h: record kind, the loop from record to record
  typedef enum logic [1:0] {
    PREVIOUS_NONE,
    PREVIOUS_SHORT_KEEP,
    PREVIOUS_SHORT_UP,
    PREVIOUS_FULL
  } previous_e;

  previous_e previous;

  always_ff @(posedge clk) begin
    h_q <= g_q;
    if (!rst_n || clear) h_q.valid <= 1'b0;
    h_full <= g_full;
    h_full_side <= g_full_side;
  end

  int                             pick_first;
  logic                           short_allowed;
  logic [        1:0][COST_W-1:0] short_cost;
  logic [        1:0]             short_fits;
  logic                           short_up;
  logic                           take_short;
  logic [   COST_W:0]             full_cost;
  logic [   COST_W:0]             chosen_cost;
  logic                           take_raw;
  logic                           empty;
  logic [COUNT_W-1:0]             short_split;
  logic [    PES-1:0]             short_side;

  always_comb begin
    short_allowed = 1'b1;
    pick_first = 0;
    if (!h_after_record) begin
      short_allowed = state_valid;
    end else begin
      case (previous)
        PREVIOUS_FULL: pick_first = 3;
        PREVIOUS_SHORT_UP: pick_first = 1;
        PREVIOUS_SHORT_KEEP: pick_first = 0;
        default: short_allowed = 1'b0;
      endcase
    end
    if (h_q.segment_start) short_allowed = 1'b0;
    short_cost[0] = h_cost[pick_first];
    short_cost[1] = h_cost[pick_first+1];
    short_fits[0] = short_allowed && h_fits[pick_first];
    short_fits[1] = short_allowed && h_fits[pick_first+1];

    short_up = !short_fits[0] || (short_fits[1] && short_cost[1] < short_cost[0]);
    full_cost = h_full.cost + (COST_W + 1)'(TRAILER_W);
    take_short = (short_fits[0] || short_fits[1]) && ({1'b0, short_cost[short_up]} <= full_cost);
    chosen_cost = take_short ? {1'b0, short_cost[short_up]} : full_cost;
    take_raw = (COST_W + 1)'(3 * h_q.count) < chosen_cost;
    empty = (h_q.count == '0);

    short_split = h_split[0];
    short_side = h_side[0];
    for (int n = 1; n < CANDIDATES; n++) begin
      if (n == pick_first + int'(short_up)) begin
        short_split = h_split[n];
        short_side  = h_side[n];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_valid <= 1'b0;
      previous <= PREVIOUS_NONE;
    end else if (h_q.valid) begin
      if (empty || take_raw) begin
        state_valid <= 1'b0;
        previous <= PREVIOUS_NONE;
      end else if (take_short) begin
        previous <= short_up ? PREVIOUS_SHORT_UP : PREVIOUS_SHORT_KEEP;
      end else begin
        state_valid <= 1'b1;
        previous <= PREVIOUS_FULL;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (h_q.valid && !empty && !take_raw) begin
      if (take_short) begin
        state_split <= short_split;
        state_side  <= short_side;
      end else begin
        state_split <= h_full.split;
        state_side  <= h_full_side;
        state_low   <= h_full.low;
        state_high  <= h_full.high;
      end
    end
  end

  // record fields to the assembly
  always_ff @(posedge clk) begin
    if (!rst_n || clear) out_valid <= 1'b0;
    else out_valid <= h_q.valid;
    out_kind <= take_raw ? KIND_RAW : take_short ? (short_up ? KIND_SHORT_UP : KIND_SHORT_KEEP) :
        KIND_FULL;
    out_empty <= empty;
    out_segment_start <= h_q.segment_start;
    out_segment_last <= h_q.segment_last;
    out_cells <= h_q.cells;
    out_predicted <= h_q.predicted;
    out_second <= h_q.second;
    out_live <= h_q.live;
    out_count <= h_q.count;
    out_last <= h_q.last;
    if (take_short) begin
      out_low_side <= short_side;
      out_split <= short_split;
      out_palettes <= {state_high, state_low};
    end else begin
      out_low_side <= h_full_side;
      out_split <= h_full.split;
      out_palettes <= {h_full.high, h_full.low};
    end
  end

endmodule
