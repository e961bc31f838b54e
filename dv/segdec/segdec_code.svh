// a second coder of the bench, after the specification's step record tables, for records
// that the reference encoder would not choose

localparam int SPLIT_BITS = $clog2(PES + 1);
localparam int PRIMARY[4] = '{6, 11, 0, 1};
localparam int SECONDARY[4] = '{5, 9, 1, 5};


function automatic void push_value(inout bit stream[$], input int value, input int width);
  for (int b = 0; b < width; b++) stream.push_back(value[b]);
endfunction

function automatic int read_value(const ref bit stream[$], input int at, input int width);
  int value;
  value = 0;
  for (int b = 0; b < width; b++) value |= int'(stream[at+b]) << b;
  return value;
endfunction

// cells in cell order; kind 3 raw, 2 full, 0 or 1 short (taken when the split fits)
function automatic void encode_record(input int cells[], input int kind, input int split,
                                      input int low, input int high, input bit row_step,
                                      inout code_state_t state, inout bit stream[$]);
  int n, misses, literals;
  bit miss_mask[$], literal_mask[$];
  int literal_values[$];
  n = cells.size();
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
  // a coded record is never longer than the raw one
  if (kind != 3) begin
    int coded;
    coded = 2 + n;
    foreach (cells[t]) begin
      int palette;
      palette = (t < split) ? low : high;
      if (cells[t] != PRIMARY[palette]) coded += (cells[t] != SECONDARY[palette]) ? 5 : 1;
    end
    if (kind == 2) coded += SPLIT_BITS + 4;
    if (coded > 2 + 4 * n) kind = 3;
  end
  if (kind == 3) begin
    push_value(stream, 3, 2);
    foreach (cells[t]) push_value(stream, cells[t], 4);
    state.valid = 1'b0;
    return;
  end
  foreach (cells[t]) begin
    int palette;
    palette = (t < split) ? low : high;
    miss_mask.push_back(cells[t] != PRIMARY[palette]);
    if (cells[t] != PRIMARY[palette]) begin
      literal_mask.push_back(cells[t] != SECONDARY[palette]);
      if (cells[t] != SECONDARY[palette]) literal_values.push_back(cells[t]);
    end
  end
  push_value(stream, kind, 2);
  foreach (miss_mask[t]) stream.push_back(miss_mask[t]);
  foreach (literal_mask[u]) stream.push_back(literal_mask[u]);
  foreach (literal_values[v]) push_value(stream, literal_values[v], 4);
  if (kind == 2) begin
    push_value(stream, split, SPLIT_BITS);
    push_value(stream, low, 2);
    push_value(stream, high, 2);
  end
  state.valid = 1'b1;
  state.split = split;
  state.low   = low;
  state.high  = high;
endfunction

// independent decoder of one record by a serial walk over its cells, the row in PE order
function automatic int decode_record(const ref bit stream[$], input int start,
                                     input code_active_t set, input bit row_step,
                                     inout code_state_t state, output logic [PES-1:0][3:0] row);
  int n, kind, at, misses, literals, mask_at, literal_at, split, low, high, miss_rank, literal_rank;
  int cells[];
  n   = set.count;
  row = '0;
  if (n == 0) begin
    state.valid = 1'b0;
    return 0;
  end
  cells = new[n];
  kind  = read_value(stream, start, 2);
  if (kind == 3) begin
    for (int t = 0; t < n; t++) cells[t] = read_value(stream, start + 2 + 4 * t, 4);
    for (int t = 0; t < n; t++) row[(set.first_pe+t)%PES] = 4'(cells[t]);
    state.valid = 1'b0;
    return 2 + 4 * n;
  end
  misses = 0;
  for (int t = 0; t < n; t++) misses += int'(stream[start+2+t]);
  mask_at  = start + 2 + n;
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
    int palette;
    palette = (t < split) ? low : high;
    if (!stream[start+2+t]) begin
      cells[t] = PRIMARY[palette];
    end else begin
      if (stream[mask_at+miss_rank]) begin
        cells[t] = read_value(stream, literal_at + 4 * literal_rank, 4);
        literal_rank++;
      end else begin
        cells[t] = SECONDARY[palette];
      end
      miss_rank++;
    end
  end
  for (int t = 0; t < n; t++) row[(set.first_pe+t)%PES] = 4'(cells[t]);
  state.valid = 1'b1;
  state.split = split;
  state.low   = low;
  state.high  = high;
  return at - start;
endfunction
