module tb_ref_code_selftest;
  import msw_ref_pkg::*;
  import msw_ref_code_pkg::*;

  int errors = 0;
  int checks = 0;
  int walks = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endtask

  function automatic int wrap_margin(input int group_log2);
    return 8 * (1 << group_log2) + 40;
  endfunction

  function automatic code_geom_t random_geometry(input int pes);
    int group_log2;
    int group_pos;
    int width;
    int rows;
    int period;
    int query_len;
    int target_len;
    int band_lo;
    group_log2 = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 2) : 0;
    group_pos = $urandom_range(0, (1 << group_log2) - 1);
    width = $urandom_range(1, 300);
    rows = pes << group_log2;
    period = (width > 2 * rows + wrap_margin(group_log2)) ? width :
        2 * rows + wrap_margin(group_log2);
    query_len = $urandom_range(1, 5 * rows);
    target_len = $urandom_range(1, query_len + 200);
    band_lo = $urandom_range(0, width + 100) - width - 50;
    return code_geometry(pes, period, width, band_lo, query_len, target_len, group_log2, group_pos);
  endfunction

  // the active cells hold consecutive core rows from PE f on, at most one PE starts a row, and
  // the last query row is one of the active cells
  task automatic check_active(input code_geom_t geom);
    code_active_t previous;
    longint last;
    last = code_last_step(geom) + 4;
    previous = code_active(geom, -1);
    for (longint step = 0; step <= last; step++) begin
      code_active_t active;
      code_mask_t   expected;
      active   = code_active(geom, step);
      expected = '0;
      for (int t = 0; t < active.count; t++) expected[(active.first_pe+t)%geom.pes] = 1'b1;
      checks++;
      if (expected != active.mask)
        fail($sformatf(
             "step %0d: active PEs not consecutive rows from PE %0d", step, active.first_pe));
      if (active.count > 0 && previous.count > 0 &&
          (active.first_row < previous.first_row || active.first_row > previous.first_row + 1))
        fail($sformatf(
             "step %0d: first row %0d after %0d", step, active.first_row, previous.first_row));
      if ($countones(
              active.start
          ) > 1 || $countones(
              active.last_row
          ) > 1 || (active.last_row & ~active.mask) != '0)
        fail($sformatf(
             "step %0d: start %h or last row %h malformed", step, active.start, active.last_row));
      previous = active;
    end
  endtask

  // stored rows of a stream, from the rows and active sets of each step and the two after it
  function automatic void stored_rows(input code_geom_t geom, input int mode,
                                      input longint first_step, input code_row_t rows[$],
                                      output code_row_t stored[$]);
    stored.delete();
    foreach (rows[n]) begin
      code_row_t window[3];
      code_active_t actives[3];
      for (int k = 0; k < 3; k++) begin
        window[k] = (n + k < rows.size()) ? rows[n+k] : '0;
        actives[k] = (n + k < rows.size()) ? code_active(geom, first_step + n + k) :
            code_no_active();
      end
      stored.push_back(code_stored_row(geom.pes, mode, window, actives));
    end
  endfunction

  // pack a stream of rows, decode every segment whole and in part, and compare
  task automatic round_trip(input string name, input code_geom_t geom, input int mode,
                            input longint first_step, input code_row_t rows[$]);
    code_pack_t pack;
    code_row_t stored[$];
    int blocks;
    int end_lane;

    code_pack_start(pack, first_step, geom.pes, mode);
    foreach (rows[n]) code_pack_step(pack, geom, rows[n]);
    code_pack_end(pack);
    end_lane = code_end_lane(pack);
    blocks   = pack.index.size();
    stored_rows(geom, mode, first_step, rows, stored);

    for (int block = 0; block < blocks; block++) begin
      for (int seg = 0; seg < 3; seg++) begin
        int first;
        int records;
        int steps;
        int lane;
        int next_lane;
        code_row_t decoded[$];
        first = block * CODE_BLOCK_STEPS + CODE_SEG_FIRST[seg];
        if (first >= rows.size()) break;
        records = (seg == 2) ? 10 : 11;
        steps   = records;
        if (first + steps > rows.size()) steps = rows.size() - first;
        lane = pack.index[block].seg0_lane + ((seg == 1) ? pack.index[block].seg1_offset :
            (seg == 2) ? pack.index[block].seg2_offset : 0);
        if (seg < 2 && first + steps < rows.size())
          next_lane = pack.index[block].seg0_lane + ((seg == 0) ? pack.index[block].seg1_offset :
              pack.index[block].seg2_offset);
        else if (block + 1 < blocks) next_lane = pack.index[block+1].seg0_lane;
        else next_lane = end_lane;

        // the walker decodes a segment only up to the row it needs
        if ($urandom_range(0, 2) == 0) steps = $urandom_range(1, steps);
        checks++;
        if (!code_decode_segment(
                geom, pack.stream, lane, next_lane, first_step + first, records, steps, decoded
            ))
          fail($sformatf("%s: block %0d segment %0d malformed", name, block, seg));
        for (int n = 0; n < steps; n++) begin
          checks++;
          if (decoded[n] != stored[first+n])
            fail($sformatf(
                 "%s: step %0d decoded %h, expected %h",
                 name,
                 first_step + first + n,
                 decoded[n],
                 stored[first+n]
                 ));
        end
      end
    end
  endtask

  // rows drawn around the palettes, with some noise
  function automatic code_row_t random_row(input int pes, input int noise_permille);
    code_row_t row;
    int split;
    split = $urandom_range(0, pes);
    row   = '0;
    for (int pe = 0; pe < pes; pe++) begin
      int draw;
      int palette;
      palette = (pe < split) ? 0 : 1;
      draw = $urandom_range(0, 999);
      if (draw < noise_permille) row[4*pe+:4] = 4'($urandom_range(0, 15));
      else if (draw < 250) row[4*pe+:4] = 4'(CODE_SECONDARY[palette]);
      else row[4*pe+:4] = 4'(CODE_PRIMARY[palette]);
    end
    return row;
  endfunction

  task automatic random_streams(input int pes);
    for (int trial = 0; trial < 6; trial++) begin
      code_geom_t geom;
      code_row_t rows[$];
      longint first_step;
      longint last;
      int noise;
      geom = random_geometry(pes);
      check_active(geom);
      first_step = code_first_step(geom);
      last = code_last_step(geom);
      noise = (trial == 5) ? 1000 : $urandom_range(0, 300);
      rows.delete();
      for (longint step = first_step; step <= last; step++) rows.push_back(random_row(pes, noise));
      round_trip($sformatf("random %0d PEs trial %0d", pes, trial), geom, trial % 3, first_step,
                 rows);
    end
  endtask

  // a walk over the stored pointers matches the walk over the lane array's from an end cell
  task automatic walk_both(input string name, input ref_job_t job, input ref_dp_t dp,
                           input ref_dp_t kept, input int row, input int col);
    ref_result_t full;
    ref_result_t part;
    full.empty = 0;
    full.score = 1;
    full.end_row = row;
    full.end_col = col;
    full.query_end = row + 1;
    full.target_end = col + 1;
    part = full;
    ref_walk(job, dp, full);
    ref_walk(job, kept, part);
    walks++;
    checks++;
    if (full.cigar != part.cigar || full.query_start != part.query_start ||
        full.target_start != part.target_start)
      fail($sformatf(
           "%s: walk from (%0d,%0d) gives %s over the stored pointers, %s over the lane array's",
           name,
           row,
           col,
           ref_cigar_string(
               part.cigar
           ),
           ref_cigar_string(
               full.cigar
           )
           ));
  endtask

  // With a band shift the band drifts after the pairs, and each pass has its own offset.
  task automatic dp_streams(input int pes, input int band_shift);
    for (int mode = 0; mode < 3; mode++) begin
      ref_job_t job;
      ref_dp_t dp;
      ref_dp_t kept;
      ref_result_t best;
      code_geom_t geom;
      code_row_t rows[$];
      code_row_t stored[$];
      byte unsigned query[$];
      byte unsigned target[$];
      longint first_step;
      longint last;
      int width;
      int period;
      string name;

      job.mode = mode;
      job.gap_open = 4;
      job.gap_extend = 2;
      for (int q = 0; q < 5; q++)
      for (int t = 0; t < 5; t++) job.matrix[q*5+t] = (q == 4 || t == 4) ? -1 : (q == t) ? 2 : -4;
      if (band_shift > 0) ref_drifting_pair(300, (mode == 1) ? 300 : 340, 30, -150, query, target);
      else ref_random_pair(300, (mode == 1) ? 300 : 340, 50, 10, query, target);
      job.query = query;
      job.target = target;
      width = (mode == 0) ? 64 : 128;
      job.band_width = width;
      job.band_lo = (mode == 1) ? int'(target.size()) - int'(query.size()) - width / 2 : -(width / 2);
      ref_set_band(job, band_shift, 0, pes);
      ref_fill(job, dp);

      period = 2 * pes + wrap_margin(0) + ref_step(job);
      if (width > period) period = width;
      geom = code_geometry(pes, period, width, job.band_lo, query.size(), target.size(), 0, 0);
      if (band_shift > 0) begin
        code_set_offsets(geom, dp.pass_lo);
        checks++;
        if (dp.pass_lo.max() == dp.pass_lo.min())
          fail($sformatf("mode %0d %0d PEs: the band never moved", mode, pes));
      end
      check_active(geom);
      first_step = code_first_step(geom);
      last = code_last_step(geom);
      rows.delete();
      for (longint step = first_step; step <= last; step++)
      rows.push_back(code_dp_row(geom, step, dp.ptr, width));
      name = $sformatf("dp mode %0d %0d PEs shift %0d", mode, pes, band_shift);
      round_trip(name, geom, mode, first_step, rows);

      // the stored pointers back in the matrix
      stored_rows(geom, mode, first_step, rows, stored);
      kept = dp;
      foreach (stored[n]) begin
        for (int pe = 0; pe < pes; pe++) begin
          int i;
          int m;
          int core_row;
          if (code_cell(geom, first_step + n, pe, i, m, core_row))
            kept.ptr[i*width+m] = byte'(code_nibble(stored[n], pe));
        end
      end

      // walks from the job's end cell and from other cells that could have been its end
      ref_best(job, dp, best);
      if (!best.empty) walk_both(name, job, dp, kept, best.end_row, best.end_col);
      for (int trial = 0; trial < 150; trial++) begin
        int i;
        int j;
        i = (mode == 0) ? $urandom_range(0, query.size() - 1) : query.size() - 1;
        j = i + dp.lo[i] + $urandom_range(0, width - 1);
        if (mode == 1) j = target.size() - 1;
        if (!ref_computed_at(job, dp.lo[i], i, j)) continue;
        if (mode == 0 && (dp.ptr[i*width+j-i-dp.lo[i]] & 3) == REF_SRC_ZERO) continue;
        walk_both(name, job, dp, kept, i, j);
      end
    end
  endtask

  initial begin
    for (int pes = 16; pes <= 64; pes *= 2) begin
      random_streams(pes);
      dp_streams(pes, 0);
      dp_streams(pes, 16);
    end
    if (errors == 0) begin
      $display("TEST ref_code_selftest PASS (%0d checks, %0d walks)", checks, walks);
    end else begin
      $display("TEST ref_code_selftest FAIL %0d of %0d checks", errors, checks);
      $fatal(1, "ref_code_selftest failed");
    end
    $finish;
  end

endmodule
