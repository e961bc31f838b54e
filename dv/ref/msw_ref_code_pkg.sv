package msw_ref_code_pkg;

  localparam int CODE_MAX_PES = 64;
  localparam int CODE_BLOCK_STEPS = 32;
  localparam int CODE_LANE_BITS = 32;
  localparam int CODE_PALETTES = 4;
  localparam int CODE_CONTEXT_PALETTE = 2;
  localparam int CODE_GROUP = 4;
  localparam int CODE_KIND_SHORT_KEEP = 0;
  localparam int CODE_KIND_SHORT_UP = 1;
  localparam int CODE_KIND_FULL = 2;
  localparam int CODE_KIND_RAW = 3;
  // palette 2 takes its values from the previous row, its entries here are not used
  localparam int CODE_PRIMARY[CODE_PALETTES] = '{6, 11, 0, 1};
  localparam int CODE_SECONDARY[CODE_PALETTES] = '{5, 9, 0, 5};
  localparam int CODE_SEG_FIRST[3] = '{0, 11, 22};
  localparam int CODE_MODE_LOCAL = 0;

  // pointer fields
  localparam int CODE_SRC_ZERO = 0;
  localparam int CODE_SRC_DIAG = 1;
  localparam int CODE_SRC_E = 2;
  localparam int CODE_SRC_F = 3;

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
    // offset of each pass of an adaptive job, empty for a static band
    int pass_lo[$];
  } code_geom_t;

  // active set of one step, with the PEs that start a row and the PE on the last query row
  typedef struct {
    code_mask_t mask;
    code_mask_t start;
    code_mask_t last_row;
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

  // a record whose group flags field waits for the next record
  typedef struct {
    bit valid;
    int kind;
    bit last_in_segment;
    bit body[$];
  } code_held_t;

  // packed stream of one job
  typedef struct {
    bit stream[$];
    code_index_t index[$];
    longint first_step;
    int pes;
    int mode;
    int steps;
    code_state_t state;
    bit flagged;
    code_row_t previous_row;
    code_held_t held;
    code_row_t ahead_rows[$];
    code_active_t ahead[$];
    code_active_t coded_previous;
    bit coded_any;
    int short_records;
    int full_records;
    int raw_records;
  } code_pack_t;

  function automatic int code_split_width(input int pes);
    return $clog2(pes + 1);
  endfunction

  function automatic int code_flags_width(input int pes);
    return pes / CODE_GROUP;
  endfunction

  function automatic int code_nibble(input code_row_t row, input int pe);
    return int'(row[4*pe+:4]);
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
    geom.pass_lo.delete();
    return geom;
  endfunction

  function automatic void code_set_offsets(inout code_geom_t geom, input int pass_lo[$]);
    if (pass_lo.size() < geom.passes)
      $fatal(1, "msw_ref_code_pkg: %0d pass offsets for %0d passes", pass_lo.size(), geom.passes);
    geom.pass_lo = pass_lo;
  endfunction

  // Cell of PE k at step s, straight from the definition. The offset is that of the PE's own
  // pass, because at the wrap the PEs of one step belong to two passes.
  function automatic bit code_cell(input code_geom_t geom, input longint step, input int pe,
                                   output int row, output int band_step, output int core_row);
    longint x;
    longint pass;
    longint col;
    int lo;
    x = step - 2 * pe;
    if (x < 0) return 0;
    pass = x / geom.period;
    band_step = int'(x - pass * geom.period);
    if (band_step >= geom.width || pass >= geom.passes) return 0;
    row = int'(pass * (geom.pes << geom.group_log2) + geom.group_pos * geom.pes + pe);
    if (row >= geom.query_len) return 0;
    lo  = (geom.pass_lo.size() > 0) ? geom.pass_lo[pass] : geom.band_lo;
    col = longint'(row) + lo + band_step;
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
    active.start = '0;
    active.last_row = '0;
    active.count = 0;
    active.first_pe = 0;
    active.first_row = -1;
    for (int pe = 0; pe < geom.pes; pe++) begin
      longint x;
      x = step - 2 * pe;
      if (x >= 0 && x % geom.period == 0) active.start[pe] = 1'b1;
      if (!code_cell(geom, step, pe, row, band_step, core_row)) continue;
      active.mask[pe] = 1'b1;
      if (row == geom.query_len - 1) active.last_row[pe] = 1'b1;
      active.count++;
      if (active.first_row < 0 || core_row < active.first_row) begin
        active.first_row = core_row;
        active.first_pe  = pe;
      end
    end
    return active;
  endfunction

  function automatic code_active_t code_no_active();
    code_active_t active;
    active.mask = '0;
    active.start = '0;
    active.last_row = '0;
    active.count = 0;
    active.first_pe = 0;
    active.first_row = -1;
    return active;
  endfunction

  // the first cell's core row moved up by one since the previous step
  function automatic bit code_row_step(input code_active_t active, input code_active_t previous);
    return active.count > 0 && previous.count > 0 && active.first_row == previous.first_row + 1;
  endfunction

  // stored pointers

  // Bits that no walk can read are replaced, so that the stored row keeps exactly what a walk
  // from any possible end cell needs. Rows and active sets of the step and the two after it.
  function automatic code_row_t code_stored_row(
      input int pes, input int mode, input code_row_t rows[3], input code_active_t actives[3]);
    code_row_t stored;
    stored = '0;
    for (int pe = 0; pe < pes; pe++) begin
      int value;
      int right;
      int right2;
      int below;
      int below2;
      int diag;
      bit right_in;
      bit right2_in;
      bit below_in;
      bit below2_in;
      bit diag_in;
      bit last_pe;
      bit end_cell;
      bit e_closes_right;
      bit f_closes_below;
      bit keep_source;
      bit keep_e;
      bit keep_f;
      int e_bit;
      int f_bit;
      int source;

      if (!actives[0].mask[pe]) continue;
      value = code_nibble(rows[0], pe);
      last_pe = (pe == pes - 1);

      // neighbours this core computes in the next two steps
      right_in = actives[1].mask[pe] && !actives[1].start[pe];
      right2_in = actives[2].mask[pe] && !actives[1].start[pe] && !actives[2].start[pe];
      below_in = !last_pe && actives[1].mask[pe+1] && !actives[0].start[pe];
      below2_in = pe + 2 < pes && actives[2].mask[pe+2] && !actives[0].start[pe] &&
          !actives[1].start[pe+1];
      diag_in = !last_pe && actives[2].mask[pe+1];
      right = right_in ? code_nibble(rows[1], pe) : 0;
      right2 = right2_in ? code_nibble(rows[2], pe) : 0;
      below = below_in ? code_nibble(rows[1], pe + 1) : 0;
      below2 = below2_in ? code_nibble(rows[2], pe + 2) : 0;
      diag = diag_in ? code_nibble(rows[2], pe + 1) : 0;

      // a walk can reach the cell in state H from its own start, from the diagonal, or as an
      // E run from the right or an F run from below closes on it
      if (mode == CODE_MODE_LOCAL) end_cell = value[1:0] != CODE_SRC_ZERO;
      else end_cell = actives[0].last_row[pe];
      e_closes_right = right_in && !right[2] && (right[1:0] == CODE_SRC_E || right2[2]);
      f_closes_below = below_in && !below[3] &&
          (below[1:0] == CODE_SRC_F || below2[3] || pe + 1 == pes - 1);
      keep_source = end_cell || last_pe || (diag_in && diag[1:0] == CODE_SRC_DIAG) ||
          e_closes_right || f_closes_below;
      keep_e = (keep_source && value[1:0] == CODE_SRC_E) || right[2];
      keep_f = (keep_source && value[1:0] == CODE_SRC_F) || below[3] || last_pe;

      e_bit = keep_e ? value[2] : 0;
      f_bit = keep_f ? value[3] : 0;
      if (keep_source) source = value[1:0];
      else source = f_bit ? CODE_SRC_F : e_bit ? CODE_SRC_E : CODE_SRC_DIAG;
      stored[4*pe+:4] = 4'((f_bit << 3) | (e_bit << 2) | source);
    end
    return stored;
  endfunction

  // record coding

  // primary and secondary value of palette 2, from the same PE's and PE k - 1's pointers of
  // the row before
  function automatic void code_predict(input int left, input int up, output int primary,
                                       output int secondary);
    bit e_bit;
    bit f_bit;
    int source;
    e_bit   = left[2] || left[1:0] == CODE_SRC_E;
    f_bit   = up[3] || up[1:0] == CODE_SRC_F;
    source  = f_bit ? CODE_SRC_F : e_bit ? CODE_SRC_E : CODE_SRC_DIAG;
    primary = (int'(f_bit) << 3) | (int'(e_bit) << 2) | source;
    if (source != CODE_SRC_DIAG) begin
      if (left == 1 || up == 1 || (e_bit && f_bit)) secondary = 1;
      else secondary = (int'(f_bit) << 3) | (int'(e_bit) << 2) | CODE_SRC_DIAG;
    end else begin
      if (left[3] || left[1:0] == CODE_SRC_F) secondary = 11;
      else if (up[2] || up[1:0] == CODE_SRC_E) secondary = 6;
      else secondary = 0;
    end
  endfunction

  function automatic void code_palette_values(input int palette, input code_row_t previous,
                                              input int pes, input int pe, output int primary,
                                              output int secondary);
    if (palette == CODE_CONTEXT_PALETTE)
      code_predict(code_nibble(previous, pe), code_nibble(previous, (pe + pes - 1) % pes), primary,
                   secondary);
    else begin
      primary   = CODE_PRIMARY[palette];
      secondary = CODE_SECONDARY[palette];
    end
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

  // cost 0 for the primary value, 1 for the secondary one and 5 for a literal
  function automatic int code_class(input int value, input int primary, input int secondary);
    if (value == primary) return 0;
    if (value == secondary) return 1;
    return 2;
  endfunction

  // coded body for a split and palettes, and the group flags of its misses
  function automatic void code_body(input int classes[$][CODE_PALETTES], input int cells[$],
                                    input int split, input int low, input int high,
                                    input bit flagged, ref bit bits[$], output code_mask_t flags);
    bit misses  [$];
    bit literal [$];
    int literals[$];
    flags = '0;
    for (int t = 0; t < cells.size(); t++) begin
      int palette;
      palette = (t < split) ? low : high;
      misses.push_back(classes[t][palette] != 0);
      if (classes[t][palette] != 0) begin
        flags[t/CODE_GROUP] = 1'b1;
        literal.push_back(classes[t][palette] == 2);
        if (classes[t][palette] == 2) literals.push_back(cells[t]);
      end
    end
    foreach (misses[t]) if (!flagged || flags[t/CODE_GROUP]) bits.push_back(misses[t]);
    foreach (literal[u]) bits.push_back(literal[u]);
    foreach (literals[v]) code_push(bits, literals[v], 4);
  endfunction

  // one record; kind, body and the group flags that the record before carries for it
  function automatic void code_encode(input int pes, input int cells[$], input int pe_of[$],
                                      input code_row_t previous, input bit row_step,
                                      input bit flagged, inout code_state_t state, output int kind,
                                      ref bit body[$], output code_mask_t flags);
    int n;
    int classes[$][CODE_PALETTES];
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
    flags = '0;
    body.delete();
    if (n == 0) begin
      state.valid = 0;
      return;
    end

    for (int t = 0; t < n; t++) begin
      int entry[CODE_PALETTES];
      for (int palette = 0; palette < CODE_PALETTES; palette++) begin
        int primary;
        int secondary;
        code_palette_values(palette, previous, pes, pe_of[t], primary, secondary);
        entry[palette] = code_class(cells[t], primary, secondary);
      end
      classes.push_back(entry);
    end

    for (int palette = 0; palette < CODE_PALETTES; palette++) begin
      int sum;
      sum = 0;
      below[palette].push_back(0);
      for (int t = 0; t < n; t++) begin
        sum += (classes[t][palette] == 0) ? 0 : (classes[t][palette] == 1) ? 1 : 5;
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

    // the choice compares lengths as if the miss mask covered every cell
    raw_len = 2 + 4 * n;
    if (short_len >= 0 && short_len <= full_len) begin
      if (raw_len < short_len) kind = CODE_KIND_RAW;
      else kind = short_kind;
    end else begin
      if (raw_len < full_len) kind = CODE_KIND_RAW;
      else kind = CODE_KIND_FULL;
    end

    case (kind)
      CODE_KIND_RAW: begin
        foreach (cells[t]) code_push(body, cells[t], 4);
        state.valid = 0;
      end
      CODE_KIND_FULL: begin
        code_body(classes, cells, full_split, full_low, full_high, flagged, body, flags);
        code_push(body, full_split, code_split_width(pes));
        code_push(body, full_low, 2);
        code_push(body, full_high, 2);
        state.valid = 1;
        state.split = full_split;
        state.low   = full_low;
        state.high  = full_high;
      end
      default: begin
        code_body(classes, cells, short_split, state.low, state.high, flagged, body, flags);
        state.split = short_split;
      end
    endcase
  endfunction

  // blocks and segments

  function automatic void code_pack_start(output code_pack_t pack, input longint first_step,
                                          input int pes, input int mode);
    pack.stream.delete();
    pack.index.delete();
    pack.first_step = first_step;
    pack.pes = pes;
    pack.mode = mode;
    pack.steps = 0;
    pack.state.valid = 0;
    pack.flagged = 0;
    pack.previous_row = '0;
    pack.held.valid = 0;
    pack.held.body.delete();
    pack.ahead_rows.delete();
    pack.ahead.delete();
    pack.coded_any = 0;
    pack.short_records = 0;
    pack.full_records = 0;
    pack.raw_records = 0;
  endfunction

  function automatic void code_pad_lane(ref bit bits[$]);
    while (bits.size() % CODE_LANE_BITS != 0) bits.push_back(1'b0);
  endfunction

  // the held record goes out with the group flags of the record after it
  function automatic void code_release(ref code_pack_t pack, input code_mask_t flags);
    if (!pack.held.valid) return;
    code_push(pack.stream, pack.held.kind, 2);
    if (!pack.held.last_in_segment)
      for (int u = 0; u < code_flags_width(pack.pes); u++) pack.stream.push_back(flags[u]);
    foreach (pack.held.body[b]) pack.stream.push_back(pack.held.body[b]);
    pack.held.valid = 0;
  endfunction

  function automatic bit code_segment_start(input int slot);
    return slot == CODE_SEG_FIRST[0] || slot == CODE_SEG_FIRST[1] || slot == CODE_SEG_FIRST[2];
  endfunction

  // record of the oldest step taken, once the two steps after it are known
  function automatic void code_pack_code(ref code_pack_t pack);
    code_row_t rows[3];
    code_active_t actives[3];
    code_row_t stored;
    code_active_t active;
    int cells[$];
    int pe_of[$];
    int slot;
    int block;
    int kind;
    bit body[$];
    code_mask_t flags;

    for (int n = 0; n < 3; n++) begin
      rows[n] = (n < pack.ahead.size()) ? pack.ahead_rows[n] : '0;
      actives[n] = (n < pack.ahead.size()) ? pack.ahead[n] : code_no_active();
    end
    active = actives[0];
    stored = code_stored_row(pack.pes, pack.mode, rows, actives);

    slot   = pack.steps % CODE_BLOCK_STEPS;
    block  = pack.steps / CODE_BLOCK_STEPS;
    if (code_segment_start(slot)) begin
      int lane;
      code_release(pack, '0);
      code_pad_lane(pack.stream);
      pack.state.valid = 0;
      pack.flagged = 0;
      pack.previous_row = '0;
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

    for (int t = 0; t < active.count; t++) begin
      pe_of.push_back((active.first_pe + t) % pack.pes);
      cells.push_back(code_nibble(stored, pe_of[t]));
    end
    code_encode(pack.pes, cells, pe_of, pack.previous_row, pack.coded_any && code_row_step(
                active, pack.coded_previous), pack.flagged, pack.state, kind, body, flags);

    case (kind)
      CODE_KIND_RAW: pack.raw_records++;
      CODE_KIND_FULL: pack.full_records++;
      CODE_KIND_SHORT_KEEP, CODE_KIND_SHORT_UP: pack.short_records++;
      default: ;
    endcase

    // raw and empty records leave the flags before them clear
    if (kind == CODE_KIND_RAW) flags = '0;
    code_release(pack, flags);
    if (kind >= 0) begin
      pack.held.valid = 1;
      pack.held.kind = kind;
      pack.held.last_in_segment = code_segment_start((slot + 1) % CODE_BLOCK_STEPS);
      pack.held.body = body;
    end
    pack.flagged = kind >= 0;
    pack.previous_row = stored;
    pack.coded_previous = active;
    pack.coded_any = 1;

    pack.steps++;
    if (slot == CODE_BLOCK_STEPS - 1) pack.index[block].valid = 1;
    void'(pack.ahead_rows.pop_front());
    void'(pack.ahead.pop_front());
  endfunction

  // pointer row of the next step in PE order; the step is coded once two more are taken
  function automatic void code_pack_step(ref code_pack_t pack, input code_geom_t geom,
                                         input code_row_t row);
    pack.ahead_rows.push_back(row);
    pack.ahead.push_back(code_active(geom, pack.first_step + pack.steps + pack.ahead.size()));
    if (pack.ahead.size() == 3) code_pack_code(pack);
  endfunction

  function automatic void code_pack_end(ref code_pack_t pack);
    while (pack.ahead.size() > 0) code_pack_code(pack);
    code_release(pack, '0);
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

  // One segment of seg_records records from its first lane, of which the first steps are
  // decoded into rows in PE order; returns 0 on a malformed record.
  function automatic bit code_decode_segment(
      input code_geom_t geom, const ref bit bits[$], input int first_lane, input int end_lane,
      input longint first_step, input int seg_records, input int steps, output code_row_t rows[$]);
    code_state_t state;
    code_active_t previous;
    code_row_t previous_row;
    code_mask_t flags;
    bit flagged;
    int position;
    bit ok;

    rows.delete();
    ok = 1;
    state.valid = 0;
    flagged = 0;
    flags = '0;
    previous_row = '0;
    position = first_lane * CODE_LANE_BITS;
    previous = code_active(geom, first_step - 1);

    for (int record = 0; record < steps; record++) begin
      code_active_t active;
      code_row_t row;
      int kind;
      int n;
      int cells[$];
      code_mask_t next_flags;
      bit row_step;

      active = code_active(geom, first_step + record);
      row_step = (record > 0) && code_row_step(active, previous);
      previous = active;
      n = active.count;
      row = '0;
      cells.delete();

      if (n == 0) begin
        state.valid = 0;
        flagged = 0;
        previous_row = '0;
        rows.push_back(row);
        continue;
      end

      kind = int'(code_take(bits, position, 2));
      next_flags = '0;
      if (record + 1 < seg_records)
        for (int u = 0; u < code_flags_width(geom.pes); u++)
        next_flags[u] = code_take(bits, position, 1);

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
        for (int t = 0; t < n; t++) begin
          if (!flagged || flags[t/CODE_GROUP]) misses.push_back(code_take(bits, position, 1));
          else misses.push_back(1'b0);
        end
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
          int primary;
          int secondary;
          int u;
          int v;
          palette = (t < split) ? low : high;
          code_palette_values(palette, previous_row, geom.pes, (active.first_pe + t) % geom.pes,
                              primary, secondary);
          u = 0;
          for (int r = 0; r < t; r++) u += misses[r];
          if (!misses[t]) begin
            cells.push_back(primary);
          end else if (!literal_bits[u]) begin
            cells.push_back(secondary);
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
      previous_row = row;
      flags = next_flags;
      flagged = 1;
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
