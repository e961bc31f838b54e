package msw_ref_code_pkg;

  localparam int CODE_MAX_PES = 64;
  localparam int CODE_BLOCK_STEPS = 32;
  localparam int CODE_LANE_BITS = 32;
  localparam int CODE_PALETTES = 4;
  localparam int CODE_KIND_SHORT_KEEP = 0;
  localparam int CODE_KIND_SHORT_UP = 1;
  localparam int CODE_KIND_FULL = 2;
  localparam int CODE_KIND_RAW = 3;
  localparam int CODE_PRIMARY[CODE_PALETTES] = '{6, 11, 0, 1};
  localparam int CODE_SECONDARY[CODE_PALETTES] = '{5, 9, 1, 5};
  localparam int CODE_SEG_FIRST[3] = '{0, 11, 22};

  typedef bit [CODE_MAX_PES-1:0] code_mask_t;
  typedef bit [4*CODE_MAX_PES-1:0] code_row_t;

  // job geometry as the core sees it
  typedef struct {
    int pes;
    int period;
    int width;
    int band_lo;
    int query_len;
    int target_len;
    int passes;
    int group_log2;
    int group_pos;
  } code_geom_t;

  // active set of one step
  typedef struct {
    code_mask_t mask;
    int count;
    int first_pe;
    int first_row;
  } code_active_t;

  // palettes and split carried from record to record
  typedef struct {
    bit valid;
    int split;
    int low;
    int high;
  } code_state_t;

  typedef struct {
    bit valid;
    int seg0_lane;
    int seg1_offset;
    int seg2_offset;
  } code_index_t;

  // packed stream of one job
  typedef struct {
    bit stream[$];
    code_index_t index[$];
    longint first_step;
    int steps;
    code_state_t state;
    int short_records;
    int full_records;
    int raw_records;
  } code_pack_t;

  function automatic int code_split_width(input int pes);
    return $clog2(pes + 1);
  endfunction

  function automatic code_geom_t code_geometry(
      input int pes, input int period, input int width, input int band_lo, input int query_len,
      input int target_len, input int group_log2, input int group_pos);
    code_geom_t geom;
    int rows;
    geom.pes = pes;
    geom.period = period;
    geom.width = width;
    geom.band_lo = band_lo;
    geom.query_len = query_len;
    geom.target_len = target_len;
    geom.group_log2 = group_log2;
    geom.group_pos = group_pos;
    rows = pes << group_log2;
    geom.passes = (query_len + rows - 1) / rows;
    return geom;
  endfunction

  // cell of PE k at step s, straight from the definition
  function automatic bit code_cell(input code_geom_t geom, input longint step, input int pe,
                                   output int row, output int band_step, output int core_row);
    longint x;
    longint pass;
    longint col;
    x = step - 2 * pe;
    if (x < 0) return 0;
    pass = x / geom.period;
    band_step = int'(x - pass * geom.period);
    if (band_step >= geom.width || pass >= geom.passes) return 0;
    row = int'(pass * (geom.pes << geom.group_log2) + geom.group_pos * geom.pes + pe);
    if (row >= geom.query_len) return 0;
    col = longint'(row) + geom.band_lo + band_step;
    if (col < 0 || col >= geom.target_len) return 0;
    core_row = int'(pass * geom.pes + pe);
    return 1;
  endfunction

  function automatic code_active_t code_active(input code_geom_t geom, input longint step);
    code_active_t active;
    int row;
    int band_step;
    int core_row;
    active.mask = '0;
    active.count = 0;
    active.first_pe = 0;
    active.first_row = -1;
    for (int pe = 0; pe < geom.pes; pe++) begin
      if (!code_cell(geom, step, pe, row, band_step, core_row)) continue;
      active.mask[pe] = 1'b1;
      active.count++;
      if (active.first_row < 0 || core_row < active.first_row) begin
        active.first_row = core_row;
        active.first_pe  = pe;
      end
    end
    return active;
  endfunction

  // the first cell's core row moved up by one since the previous step
  function automatic bit code_row_step(input code_active_t active, input code_active_t previous);
    return active.count > 0 && previous.count > 0 && active.first_row == previous.first_row + 1;
  endfunction

  // record coding

  function automatic int code_cost(input int pointer, input int palette);
    if (pointer == CODE_PRIMARY[palette]) return 0;
    if (pointer == CODE_SECONDARY[palette]) return 1;
    return 5;
  endfunction

  function automatic void code_push(ref bit bits[$], input longint value, input int width);
    for (int n = 0; n < width; n++) bits.push_back(value[n]);
  endfunction

  // cells in row order from a pointer row in PE order
  function automatic void code_cells(input code_geom_t geom, input code_active_t active,
                                     input code_row_t row, output int cells[$]);
    cells.delete();
    for (int t = 0; t < active.count; t++) begin
      int pe;
      pe = (active.first_pe + t) % geom.pes;
      cells.push_back(int'(row[4*pe+:4]));
    end
  endfunction

  // coded body for a split and palettes
  function automatic void code_body(input int cells[$], input int split, input int low,
                                    input int high, ref bit bits[$]);
    bit misses  [$];
    int literals[$];
    for (int t = 0; t < cells.size(); t++) begin
      int palette;
      palette = (t < split) ? low : high;
      bits.push_back(cells[t] != CODE_PRIMARY[palette]);
      if (cells[t] != CODE_PRIMARY[palette]) begin
        misses.push_back(cells[t] != CODE_SECONDARY[palette]);
        if (cells[t] != CODE_SECONDARY[palette]) literals.push_back(cells[t]);
      end
    end
    foreach (misses[u]) bits.push_back(misses[u]);
    foreach (literals[v]) code_push(bits, literals[v], 4);
  endfunction

  // one record, its bits appended to the stream
  function automatic void code_encode(input int pes, input int cells[$], input bit row_step,
                                      inout code_state_t state, ref bit bits[$], output int kind);
    int n;
    int below[CODE_PALETTES][$];
    int full_cost;
    int full_split;
    int full_low;
    int full_high;
    int full_len;
    int short_cost;
    int short_split;
    int short_kind;
    int short_len;
    int raw_len;

    n = cells.size();
    kind = -1;
    if (n == 0) begin
      state.valid = 0;
      return;
    end

    for (int palette = 0; palette < CODE_PALETTES; palette++) begin
      int sum;
      sum = 0;
      below[palette].push_back(0);
      for (int t = 0; t < n; t++) begin
        sum += code_cost(cells[t], palette);
        below[palette].push_back(sum);
      end
    end

    // full record: cheapest palette on each side of every split
    full_cost = -1;
    for (int split = 0; split <= n; split++) begin
      int low;
      int high;
      int cost;
      low  = 0;
      high = 0;
      for (int palette = 1; palette < CODE_PALETTES; palette++) begin
        if (below[palette][split] < below[low][split]) low = palette;
        if (below[palette][n] - below[palette][split] < below[high][n] - below[high][split])
          high = palette;
      end
      cost = below[low][split] + below[high][n] - below[high][split];
      if (full_cost < 0 || cost < full_cost) begin
        full_cost  = cost;
        full_split = split;
        full_low   = low;
        full_high  = high;
      end
    end
    full_len  = 2 + n + full_cost + code_split_width(pes) + 4;

    // short record: previous palettes, split row kept or one up
    short_len = -1;
    if (state.valid) begin
      for (int up = 0; up < 2; up++) begin
        int split;
        int cost;
        split = state.split + up - int'(row_step);
        if (split < 0 || split > n) continue;
        cost = below[state.low][split] + below[state.high][n] - below[state.high][split];
        if (short_len < 0 || cost < short_cost) begin
          short_cost  = cost;
          short_split = split;
          short_kind  = up;
          short_len   = 2 + n + cost;
        end
      end
    end

    raw_len = 2 + 4 * n;
    if (short_len >= 0 && short_len <= full_len) begin
      if (raw_len < short_len) kind = CODE_KIND_RAW;
      else kind = short_kind;
    end else begin
      if (raw_len < full_len) kind = CODE_KIND_RAW;
      else kind = CODE_KIND_FULL;
    end

    code_push(bits, kind, 2);
    case (kind)
      CODE_KIND_RAW: begin
        foreach (cells[t]) code_push(bits, cells[t], 4);
        state.valid = 0;
      end
      CODE_KIND_FULL: begin
        code_body(cells, full_split, full_low, full_high, bits);
        code_push(bits, full_split, code_split_width(pes));
        code_push(bits, full_low, 2);
        code_push(bits, full_high, 2);
        state.valid = 1;
        state.split = full_split;
        state.low   = full_low;
        state.high  = full_high;
      end
      default: begin
        code_body(cells, short_split, state.low, state.high, bits);
        state.split = short_split;
      end
    endcase
  endfunction

  // blocks and segments

  function automatic void code_pack_start(output code_pack_t pack, input longint first_step);
    pack.stream.delete();
    pack.index.delete();
    pack.first_step = first_step;
    pack.steps = 0;
    pack.state.valid = 0;
    pack.short_records = 0;
    pack.full_records = 0;
    pack.raw_records = 0;
  endfunction

  function automatic void code_pad_lane(ref bit bits[$]);
    while (bits.size() % CODE_LANE_BITS != 0) bits.push_back(1'b0);
  endfunction

  // record of the next step, cells in row order
  function automatic void code_pack_step(ref code_pack_t pack, input int pes, input int cells[$],
                                         input bit row_step);
    int slot;
    int block;
    int lane;
    int kind;
    slot  = pack.steps % CODE_BLOCK_STEPS;
    block = pack.steps / CODE_BLOCK_STEPS;
    if (slot == CODE_SEG_FIRST[0] || slot == CODE_SEG_FIRST[1] || slot == CODE_SEG_FIRST[2]) begin
      code_pad_lane(pack.stream);
      pack.state.valid = 0;
      lane = pack.stream.size() / CODE_LANE_BITS;
      if (slot == 0) begin
        code_index_t entry;
        entry.valid = 0;
        entry.seg0_lane = lane;
        entry.seg1_offset = 0;
        entry.seg2_offset = 0;
        pack.index.push_back(entry);
      end else if (slot == CODE_SEG_FIRST[1]) begin
        pack.index[block].seg1_offset = lane - pack.index[block].seg0_lane;
      end else begin
        pack.index[block].seg2_offset = lane - pack.index[block].seg0_lane;
      end
    end
    code_encode(pes, cells, row_step, pack.state, pack.stream, kind);
    case (kind)
      CODE_KIND_RAW: pack.raw_records++;
      CODE_KIND_FULL: pack.full_records++;
      CODE_KIND_SHORT_KEEP, CODE_KIND_SHORT_UP: pack.short_records++;
      default: ;
    endcase
    pack.steps++;
    if (slot == CODE_BLOCK_STEPS - 1) pack.index[block].valid = 1;
  endfunction

  function automatic void code_pack_end(ref code_pack_t pack);
    if (pack.index.size() > 0) pack.index[pack.index.size()-1].valid = 1;
    code_pad_lane(pack.stream);
  endfunction

  function automatic int code_end_lane(input code_pack_t pack);
    return (pack.stream.size() + CODE_LANE_BITS - 1) / CODE_LANE_BITS;
  endfunction

  function automatic int unsigned code_lane(input code_pack_t pack, input int lane);
    int unsigned value;
    value = 0;
    for (int n = 0; n < CODE_LANE_BITS; n++) begin
      int position;
      position = lane * CODE_LANE_BITS + n;
      if (position < pack.stream.size()) value[n] = pack.stream[position];
    end
    return value;
  endfunction

  function automatic int unsigned code_index_word(input code_index_t entry);
    bit [31:0] word;
    word = '0;
    word[14:0] = 15'(entry.seg0_lane);
    word[22:15] = 8'(entry.seg1_offset);
    word[30:23] = 8'(entry.seg2_offset);
    return word;
  endfunction

  // decoding

  function automatic longint code_take(const ref bit bits[$], inout int position, input int width);
    longint value;
    value = 0;
    for (int n = 0; n < width; n++) begin
      if (position < bits.size()) value[n] = bits[position];
      position++;
    end
    return value;
  endfunction

  // one segment from its first lane, rows in PE order; returns 0 on a malformed record
  function automatic bit code_decode_segment(
      input code_geom_t geom, const ref bit bits[$], input int first_lane, input int end_lane,
      input longint first_step, input int steps, output code_row_t rows[$]);
    code_state_t state;
    code_active_t previous;
    int position;
    bit ok;

    rows.delete();
    ok = 1;
    state.valid = 0;
    position = first_lane * CODE_LANE_BITS;
    previous = code_active(geom, first_step - 1);

    for (int record = 0; record < steps; record++) begin
      code_active_t active;
      code_row_t row;
      int kind;
      int n;
      int cells[$];
      bit row_step;

      active = code_active(geom, first_step + record);
      row_step = (record > 0) && code_row_step(active, previous);
      previous = active;
      n = active.count;
      row = '0;
      cells.delete();

      if (n == 0) begin
        state.valid = 0;
        rows.push_back(row);
        continue;
      end

      kind = int'(code_take(bits, position, 2));
      if (kind == CODE_KIND_RAW) begin
        for (int t = 0; t < n; t++) cells.push_back(int'(code_take(bits, position, 4)));
        state.valid = 0;
      end else begin
        bit misses[$];
        bit literal_bits[$];
        int values[$];
        int split;
        int low;
        int high;
        int literal_count;
        for (int t = 0; t < n; t++) misses.push_back(code_take(bits, position, 1));
        literal_count = 0;
        foreach (misses[t]) begin
          if (misses[t]) begin
            literal_bits.push_back(code_take(bits, position, 1));
            if (literal_bits[literal_bits.size()-1]) literal_count++;
          end
        end
        for (int v = 0; v < literal_count; v++)
        values.push_back(int'(code_take(bits, position, 4)));
        if (kind == CODE_KIND_FULL) begin
          split = int'(code_take(bits, position, code_split_width(geom.pes)));
          low   = int'(code_take(bits, position, 2));
          high  = int'(code_take(bits, position, 2));
          if (split > n) ok = 0;
          state.valid = 1;
        end else begin
          if (!state.valid) ok = 0;
          split = state.split + kind - int'(row_step);
          low   = state.low;
          high  = state.high;
          if (split < 0 || split > n) ok = 0;
        end
        state.split = split;
        state.low   = low;
        state.high  = high;

        // cell t by prefix counts of the masks
        for (int t = 0; t < n; t++) begin
          int palette;
          int u;
          int v;
          palette = (t < split) ? low : high;
          u = 0;
          for (int r = 0; r < t; r++) u += misses[r];
          if (!misses[t]) begin
            cells.push_back(CODE_PRIMARY[palette]);
          end else if (!literal_bits[u]) begin
            cells.push_back(CODE_SECONDARY[palette]);
          end else begin
            v = 0;
            for (int r = 0; r < u; r++) v += literal_bits[r];
            cells.push_back(values[v]);
          end
        end
      end

      for (int t = 0; t < n; t++) begin
        int pe;
        pe = (active.first_pe + t) % geom.pes;
        row[4*pe+:4] = 4'(cells[t]);
      end
      rows.push_back(row);
    end

    if (position > end_lane * CODE_LANE_BITS) ok = 0;
    return ok;
  endfunction

  // pointer row of a step from the model's DP matrix, inactive PEs zero
  function automatic code_row_t code_dp_row(input code_geom_t geom, input longint step,
                                            const ref byte unsigned ptr[], input int width);
    code_row_t row;
    int i;
    int m;
    int core_row;
    row = '0;
    for (int pe = 0; pe < geom.pes; pe++) begin
      if (code_cell(geom, step, pe, i, m, core_row)) row[4*pe+:4] = 4'(ptr[i*width+m]);
    end
    return row;
  endfunction

  // last step with a cell of this core, from the schedule's end
  function automatic longint code_last_step(input code_geom_t geom);
    return longint'(geom.passes - 1) * geom.period + 2 * (geom.pes - 1) + geom.width - 1;
  endfunction

  function automatic longint code_first_step(input code_geom_t geom);
    longint last;
    last = code_last_step(geom);
    for (longint step = 0; step <= last; step++) begin
      code_active_t active;
      active = code_active(geom, step);
      if (active.count > 0) return step;
    end
    return last + 1;
  endfunction

endpackage
