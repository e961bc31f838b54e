// a second coder of the bench, after the specification's step record tables, for records
// that the reference encoder would not choose

localparam int SPLIT_BITS = $clog2(PES + 1);
localparam int FLAG_BITS = PES / 4;
localparam int PRIMARY[4] = '{6, 11, 0, 1};
localparam int SECONDARY[4] = '{5, 9, 0, 5};

typedef logic [FLAG_BITS-1:0] group_flags_t;

function automatic void push_value(inout bit stream[$], input int value, input int width);
  for (int b = 0; b < width; b++) stream.push_back(value[b]);
endfunction

function automatic int read_value(const ref bit stream[$], input int at, input int width);
  int value;
  value = 0;
  for (int b = 0; b < width; b++) value |= int'(stream[at+b]) << b;
  return value;
endfunction

// primary and secondary of a palette, palette 2 from the row before
function automatic void palette_values(input int palette, input logic [PES-1:0][3:0] previous,
                                       input int pe, output int primary, output int secondary);
  if (palette == 2) code_predict(int'(previous[pe]), int'(previous[(pe+PES-1)%PES]), primary,
                                 secondary);
  else begin
    primary   = PRIMARY[palette];
    secondary = SECONDARY[palette];
  end
endfunction

// Body of one record and the group flags that the record before carries for it; cells in cell
// order, kind 3 raw, 2 full, 0 or 1 short (taken when the split fits).
function automatic void encode_record(
    input int cells[], input int pe_of[], input logic [PES-1:0][3:0] previous, input int kind,
    input int split, input int low, input int high, input bit row_step, input bit flagged,
    inout code_state_t state, output int kind_out, output bit body[$], output group_flags_t flags);
  int n;
  bit miss_mask[$], literal_mask[$];
  int literal_values[$];
  n = cells.size();
  body.delete();
  flags = '0;
  kind_out = -1;
  if (n == 0) begin
    state.valid = 1'b0;
    return;
  end
  if (kind <= 1) begin
    int short_split;
    short_split = state.split + kind - int'(row_step);
    if (!state.valid || short_split < 0 || short_split > n) begin
      kind = 2;
    end else begin
      split = short_split;
      low   = state.low;
      high  = state.high;
    end
  end
  // a coded record is never longer than the raw one with every miss bit present
  if (kind != 3) begin
    int coded;
    coded = 2 + n;
    foreach (cells[t]) begin
      int primary, secondary;
      palette_values((t < split) ? low : high, previous, pe_of[t], primary, secondary);
      if (cells[t] != primary) coded += (cells[t] != secondary) ? 5 : 1;
    end
    if (kind == 2) coded += SPLIT_BITS + 4;
    if (coded > 2 + 4 * n) kind = 3;
  end
  kind_out = kind;
  if (kind == 3) begin
    foreach (cells[t]) push_value(body, cells[t], 4);
    state.valid = 1'b0;
    return;
  end
  foreach (cells[t]) begin
    int primary, secondary;
    palette_values((t < split) ? low : high, previous, pe_of[t], primary, secondary);
    miss_mask.push_back(cells[t] != primary);
    if (cells[t] != primary) begin
      flags[t/4] = 1'b1;
      literal_mask.push_back(cells[t] != secondary);
      if (cells[t] != secondary) literal_values.push_back(cells[t]);
    end
  end
  foreach (miss_mask[t]) if (!flagged || flags[t/4]) body.push_back(miss_mask[t]);
  foreach (literal_mask[u]) body.push_back(literal_mask[u]);
  foreach (literal_values[v]) push_value(body, literal_values[v], 4);
  if (kind == 2) begin
    push_value(body, split, SPLIT_BITS);
    push_value(body, low, 2);
    push_value(body, high, 2);
  end
  state.valid = 1'b1;
  state.split = split;
  state.low   = low;
  state.high  = high;
endfunction

// Independent decoder of one record by a serial walk over its cells, the row in PE order. The
// record carries the next record's group flags unless it ends its segment, and its own miss
// field covers the groups that the record before flagged.
function automatic int decode_record(
    const ref bit stream[$], input int start, input code_active_t set, input bit row_step,
    input bit flags_field, inout code_state_t state, inout bit flagged, inout group_flags_t flags,
    inout logic [PES-1:0][3:0] previous, output logic [PES-1:0][3:0] row);
  int n, kind, at, mask_at, literal_at, split, low, high, miss_rank, literal_rank, misses,
      literals;
  int cells[];
  bit miss[];
  group_flags_t next_flags;
  n   = set.count;
  row = '0;
  if (n == 0) begin
    state.valid = 1'b0;
    flagged = 1'b0;
    previous = '0;
    return 0;
  end
  cells = new[n];
  miss = new[n];
  kind = read_value(stream, start, 2);
  at = start + 2;
  next_flags = '0;
  if (flags_field) begin
    for (int u = 0; u < FLAG_BITS; u++) next_flags[u] = stream[at+u];
    at += FLAG_BITS;
  end
  if (kind == 3) begin
    for (int t = 0; t < n; t++) cells[t] = read_value(stream, at + 4 * t, 4);
    at += 4 * n;
    state.valid = 1'b0;
  end else begin
    misses = 0;
    for (int t = 0; t < n; t++) begin
      miss[t] = 1'b0;
      if (!flagged || flags[t/4]) begin
        miss[t] = stream[at];
        at++;
      end
      misses += int'(miss[t]);
    end
    mask_at  = at;
    literals = 0;
    for (int u = 0; u < misses; u++) literals += int'(stream[mask_at+u]);
    literal_at = mask_at + misses;
    at = literal_at + 4 * literals;
    if (kind == 2) begin
      split = read_value(stream, at, SPLIT_BITS);
      low   = read_value(stream, at + SPLIT_BITS, 2);
      high  = read_value(stream, at + SPLIT_BITS + 2, 2);
      at += SPLIT_BITS + 4;
    end else begin
      split = state.split + kind - int'(row_step);
      low   = state.low;
      high  = state.high;
    end
    miss_rank = 0;
    literal_rank = 0;
    for (int t = 0; t < n; t++) begin
      int primary, secondary;
      palette_values((t < split) ? low : high, previous, (set.first_pe + t) % PES, primary,
                     secondary);
      if (!miss[t]) begin
        cells[t] = primary;
      end else begin
        if (stream[mask_at+miss_rank]) begin
          cells[t] = read_value(stream, literal_at + 4 * literal_rank, 4);
          literal_rank++;
        end else begin
          cells[t] = secondary;
        end
        miss_rank++;
      end
    end
    state.valid = 1'b1;
    state.split = split;
    state.low   = low;
    state.high  = high;
  end
  for (int t = 0; t < n; t++) row[(set.first_pe+t)%PES] = 4'(cells[t]);
  previous = row;
  flagged = 1'b1;
  flags = next_flags;
  return at - start;
endfunction
