// Z-drop under memory latency, faults, retries, the adaptive band and a full traceback store

// +zdrop_off=1 runs every case with Z = 0, as a job without Z-drop runs
bit without_zdrop = 0;

// query reads that touch one address range
longint unsigned fault_watch_lo = 1;
longint unsigned fault_watch_hi = 0;
int fault_watch_reads = 0;

always @(posedge clk) begin
  if (m_axi_arvalid && m_axi_arready && m_axi_araddr <= fault_watch_hi &&
      m_axi_araddr + 32 * (m_axi_arlen + 1) - 1 >= fault_watch_lo)
    fault_watch_reads++;
end

task automatic fault_start(input int dq_size_log2, input int cq_size_log2);
  without_zdrop = plusarg_int("zdrop_off", 0) != 0;
  start(dq_size_log2, cq_size_log2);
endtask

function automatic int fault_rows(input tb_job_t t);
  return PES_PER_CORE << t.group_log2;
endfunction

// pass of the drop row, or -1
function automatic int fault_pass(input tb_job_t t);
  return t.expected.dropped ? t.expected.drop_row / fault_rows(t) : -1;
endfunction

// PERF_CELLS of one run of the job, the passes that run
function automatic longint fault_cells(input tb_job_t t);
  int unsigned runs;
  runs = 1 << STATUS_OK | 1 << STATUS_TB_OVERFLOW | 1 << STATUS_CIGAR_OVERFLOW |
      1 << STATUS_UNREACHED;
  if ((t.allowed & runs) == 0) return 0;
  return ref_zdrop_cells(t.job, t.expected);
endfunction

function automatic bit fault_same(input ref_result_t a, input ref_result_t b);
  if (a.score != b.score || a.query_start != b.query_start || a.query_end != b.query_end ||
      a.target_start != b.target_start || a.target_end != b.target_end || a.empty != b.empty ||
      a.end_row != b.end_row || a.end_col != b.end_col || a.dropped != b.dropped ||
      a.drop_row != b.drop_row || a.cigar.size() != b.cigar.size())
    return 0;
  foreach (a.cigar[k]) if (a.cigar[k] != b.cigar[k]) return 0;
  return 1;
endfunction

function automatic string fault_text(input tb_job_t t);
  return $sformatf(
      "%s Z %0d: expected %s, dropped %0d drop row %0d",
      describe(
          t
      ),
      t.job.zdrop,
      ref_result_string(
          t.expected
      ),
      t.expected.dropped,
      t.expected.drop_row
  );
endfunction

// With +zdrop_off the case keeps its sequences and runs with Z = 0.
task automatic fault_plan(inout tb_job_t t);
  if (without_zdrop) begin
    t.job.zdrop = 0;
    plan_job(t);
  end
  $display("zdrop case %s", fault_text(t));
endtask

task automatic fault_check_cells(input longint expected, input string what);
  longint unsigned cells;
  read_counter(REG_PERF_CELLS_LO, cells);
  $display("%s: PERF_CELLS %0d, the passes that run give %0d", what, cells, expected);
  if (cells != expected) fail($sformatf("%s: PERF_CELLS %0d, expected %0d", what, cells, expected));
endtask

// only the first cores of the ring take jobs, so that each job waits for the slot of the one
// before it
task automatic fault_cores(input int count);
  logic [15:0] mask;
  logic [31:0] value;
  longint start_cycle;
  mask = 16'hFFFF << count;
  if (NUM_CORES < 16) mask &= (16'h1 << NUM_CORES) - 1;
  reg_write(REG_RAS_ISOLATE, mask);
  isolated_cores = mask;
  start_cycle = cycle;
  do begin
    repeat (20) @(posedge clk);
    reg_read(REG_RAS_ISOLATED, value);
  end while (value[15:0] != mask && cycle - start_cycle < 20000);
  if (value[15:0] != mask) fail($sformatf("RAS_ISOLATED reads %04h, expected %04h", value, mask));
endtask

// A pair that follows one diagonal, or drifts off it, for `aligned` query bases and has
// unrelated bases after them, where the row bests fall behind B. A global job's end cell is in
// its band.
function automatic void fault_pair(input int mode, input int query_len, input int aligned,
                                   input int drift, input int flank, output byte unsigned q[$],
                                   output byte unsigned s[$]);
  int target_len;
  if (drift == 0) ref_random_pair(aligned, aligned, 50, 10, q, s);
  else
    ref_drifting_pair(aligned, aligned + aligned * (drift < 0 ? -drift : drift) / 1000 + 64, 30,
                      drift, q, s);
  target_len = query_len + aligned * drift / 1000;
  if (mode != REF_MODE_GLOBAL) target_len += flank;
  while (q.size() < query_len) q.push_back(byte'($urandom_range(0, 3)));
  while (s.size() > target_len) void'(s.pop_back());
  while (s.size() < target_len) s.push_back(byte'($urandom_range(0, 3)));
endfunction

// A job of `passes` passes at most that drops in pass drop_pass, or one aligned to its end that
// does not drop when drop_pass is -1. An adaptive job's pair drifts so that its band moves, and
// its band starts on the pair's first diagonal, as far as the reach interval allows.
task automatic fault_job(input int mode, input int group_log2, input bit score_only,
                         input int passes, input int drop_pass, input int band_width,
                         input int band_shift, output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  int rows;
  int query_len;
  int aligned;
  int drift;
  int band_lo;
  bit found;
  rows = PES_PER_CORE << group_log2;
  query_len = passes * rows - rows / 4;
  drift = 0;
  if (band_shift > 0)
    drift = ($urandom_range(
        0, 1
    ) ? 1 : -1) * ref_min(
        250, 500 * ref_min(band_shift, band_width / 2) / rows
    );
  found = 0;
  for (int attempt = 0; attempt < 100 && !found; attempt++) begin
    if (drop_pass < 0) aligned = query_len;
    else aligned = ref_max(4, drop_pass * rows + $urandom_range(0, rows) - rows / 2 - 4);
    fault_pair(mode, query_len, aligned, drift, band_width / 2 + 16, q, s);
    t = new_job(mode, group_log2, score_only, q, s, -band_width / 2, band_width);
    ref_set_band(t.job, band_shift, group_log2, PES_PER_CORE);
    band_lo = -band_width / 2;
    if (mode == REF_MODE_GLOBAL && band_shift == 0)
      band_lo = int'(s.size()) - query_len - band_width / 2;
    t.job.band_lo = band_lo;
    if (band_shift > 0) t.job.band_lo = band_lo_within_reach(t.job, band_lo);
    t.job.zdrop = (drop_pass < 0) ? $urandom_range(40, 120) :
        $urandom_range(4 + rows / 16, 10 + rows * 30 / 64);
    if (ref_job_invalid(t.job, group_log2)) continue;
    place_job(t, -1);
    if (drop_pass < 0) found = !t.expected.dropped && !ref_unreached(t.job, t.expected);
    else found = t.expected.dropped && fault_pass(t) == drop_pass;
  end
  if (!found)
    fail($sformatf(
         "no case found for mode %0d on %0d rows with a drop in pass %0d", mode, rows, drop_pass));
  fault_plan(t);
endtask

// dropping jobs against a slow memory, each with the next job of its slot queued behind it

task automatic test_zdrop_latency();
  tb_job_t t;
  longint cells;
  int rows;
  fault_start(6, 6);
  u_mem.latency_min = 200;
  u_mem.latency_max = 320;
  u_mem.ready_permille = 150;
  u_mem.valid_gap_permille = 150;
  u_mem.interleave = 1;
  for (int group_log2 = 0; group_log2 < 2; group_log2++) begin
    rows = PES_PER_CORE << group_log2;
    fault_cores(1 << group_log2);
    reg_write(REG_PERF_CTRL, 2);
    cells = 0;
    for (int mode = 0; mode < 3; mode++) begin
      fault_job(mode, group_log2, mode == group_log2, 6, 1 + mode % 2, 128, 0, t);
      queue_job(t);
      cells += fault_cells(t);
      random_job(t, (mode + 1) % 3, group_log2, 0, 3 * rows - 3, 3 * rows + 40, 96);
      queue_job(t);
      cells += fault_cells(t);
    end
    ring_tail();
    wait_all(2000000);
    wait_idle(5000);
    fault_check_cells(cells, $sformatf("%0d-core jobs", 1 << group_log2));
  end
  fault_cores(NUM_CORES);
endtask

// A SLVERR, a DECERR or a double-bit error in the query slices after the last pass of a
// dropped job. Each job is followed by a clean one in its slot. The band is wide, so that the
// drop becomes known well after the slices of the next two passes have been read.

// shared-buffer word of base 0 of query slice k of a group whose first core is 0
function automatic int fault_slice_word(input int slice);
  return 768 + 16 * (slice % 2);
endfunction

// The query is placed again so that the given base starts a 32-byte beat, and no beat holds
// bases of the passes on either side of it.
task automatic fault_align_query(inout tb_job_t t, input int first_base);
  longint unsigned addr;
  addr = allocate((t.job.query.size() + 1) / 2 + 64, 32, 0);
  addr += (32 - (first_base / 2) % 32) % 32;
  t.query_addr = addr;
  store_sequence(t.query_addr, t.job.query, 1);
endtask

task automatic test_zdrop_slice_err();
  tb_job_t t;
  process waiter;
  longint unsigned lo;
  longint unsigned hi;
  int kind;
  int slice;
  int word;
  int writes;
  int flipped;
  int reads_seen;
  int errors_logged;
  int rows;
  logic [31:0] value;
  bit seen;
  expect_clean_ras = 0;
  fault_start(5, 5);
  flipped = 0;
  reads_seen = 0;

  // the buffer's own fill after reset writes every word
  repeat (SBUF_BANK_DEPTH + 64) @(posedge clk);
  u_mem.latency_min = 200;
  u_mem.latency_max = 260;
  u_mem.ready_permille = 100;
  u_mem.valid_gap_permille = 100;
  for (int group_log2 = 0; group_log2 < 2; group_log2++) begin
    fault_cores(1 << group_log2);
    for (int mode = 0; mode < 3; mode++) begin
      kind = (mode + group_log2) % 3;
      fault_job(mode, group_log2, 0, 6, 2, 384, 0, t);
      slice = 4;
      fault_align_query(t, slice * fault_rows(t));
      lo = t.query_addr + slice * fault_rows(t) / 2;
      hi = t.query_addr + (t.job.query.size() + 1) / 2 - 1;
      fault_watch_lo = lo;
      fault_watch_hi = hi;
      fault_watch_reads = 0;
      ras_entries.delete();
      collect_ras_log();
      ras_entries.delete();
      case (kind)
        0: u_mem.add_error(lo, hi, 0, AXI_RESP_SLVERR, -1);
        1: u_mem.add_error(lo, hi, 0, AXI_RESP_DECERR, -1);
        default: ;
      endcase

      // without Z-drop the slice runs, so the error fails it
      if (without_zdrop && kind == 0) begin
        t.allowed = 1 << STATUS_DMA_SLVERR;
        t.retried = 1;
      end else if (without_zdrop && kind == 1) begin
        t.allowed = 1 << STATUS_DMA_DECERR;
      end else if (without_zdrop) begin
        t.retried = 1;
      end
      $display("slice %0d on: %s", slice,
               (kind == 0) ? "SLVERR" : (kind == 1) ? "DECERR" : "double-bit error");
      submit(t);

      // slice k is written over the word of slice k-2 once that slice has been taken
      waiter = null;
      if (kind == 2) begin
        word   = fault_slice_word(slice);
        writes = slice / 2 + 1;
        fork
          begin
            waiter = process::self();
            seen   = 1;
            for (int n = 0; n < writes && seen; n++) wait_sbuf_write(word, 0, 200000, seen);
            if (seen) begin
              flip_sbuf(word, 0, 3);
              flip_sbuf(word, 0, 17);
              flipped++;
              $display("slice %0d written at cycle %0d and flipped", slice, cycle);
            end
          end
        join_none
        #0;
      end
      wait_all(1000000);
      if (waiter != null && waiter.status() != process::FINISHED) begin
        waiter.kill();
        $display("slice %0d was not written before the job completed", slice);
      end
      wait_idle(5000);
      u_mem.remove_errors(lo, hi, 0);

      // the RAS manager logs the failed reads, and no core read the flipped word
      collect_ras_log();
      errors_logged = ras_kind_count(4) + ras_kind_count(5);
      $display("%0d reads of the slices after the last pass, %0d DMA errors logged",
               fault_watch_reads, errors_logged);
      if (kind < 2 && fault_watch_reads > 0) reads_seen++;
      if (kind < 2 && fault_watch_reads > 0 && errors_logged == 0)
        fail("a failed read of a slice after the last pass was not logged");
      if (kind < 2 && fault_watch_reads == 0 && errors_logged != 0)
        fail($sformatf("%0d DMA errors logged without a read of the failing range", errors_logged));
      reg_read(REG_RAS_UNCORR, value);
      if (!without_zdrop && value != 0)
        fail($sformatf("RAS_UNCORR reads %0d after a flip in a slice that no pass reads", value));
      reg_write(REG_RAS_UNCORR, 0);
      fault_watch_lo = 1;
      fault_watch_hi = 0;

      // the next job of the slot
      rows = fault_rows(t);
      random_job(t, mode, group_log2, 0, 3 * rows - 3, 3 * rows + 40, 96);
      submit(t);
      wait_all(1000000);
      wait_idle(5000);
    end
  end
  fault_cores(NUM_CORES);
  $display("%0d error ranges read, %0d slices flipped", reads_seen, flipped);
  if (reads_seen == 0) fail("no read of a failing slice after the last pass was made");
  if (flipped == 0) fail("no slice after the last pass was written, so none was flipped");
endtask

// Z-drop with the adaptive band at S = 16 and 64, jobs that drop and jobs that do not

task automatic test_zdrop_band();
  tb_job_t t;
  longint cells;
  int offsets[$];
  fault_start(6, 6);
  reg_write(REG_PERF_CTRL, 2);
  cells = 0;
  for (int shift = 16; shift <= 64; shift *= 4) begin
    for (int mode = 0; mode < 3; mode++) begin
      for (int drops = 0; drops < 2; drops++) begin
        fault_job(mode, (mode + drops) % 2, mode == 2 && drops == 1, 6, drops ? 2 : -1, 128, shift,
                  t);
        ref_pass_offsets(t.job, offsets);
        $display("offsets %s", offsets_text(offsets));
        cells += fault_cells(t);
        submit(t);
      end
    end
  end
  wait_all(2000000);
  wait_idle(5000);
  fault_check_cells(cells, "adaptive jobs");
endtask

// retries and an abort while summaries are in flight, and score-only jobs that drop

// the first summary flit of a run on the clockwise wire of a pair, or a row flit without Z-drop
task automatic wait_summary_flit(input int pair, input longint timeout, output bit seen);
  longint start_cycle;
  refuse_on_netlist();
  start_cycle = cycle;
  seen = 0;
  while (!seen && cycle - start_cycle < timeout) begin
    @(posedge clk);
`ifndef MSW_GATE_LEVEL
    seen = u_top.ring_cw[pair].body.data &&
        u_top.ring_cw[pair].body.hdr.ftype == (without_zdrop ? FLIT_ROW : FLIT_SUMMARY);
`endif
  end
endtask

task automatic test_zdrop_retry();
  tb_job_t t;
  tb_job_t again;
  bit seen;
  longint at;
  longint cells;
  int pairs[$];
  int slots[$];
  expect_clean_ras = 0;
  fault_start(5, 5);

  // the link of a two-core group fails in pass 1, after a summary crossed it
  fault_job(REF_MODE_LOCAL, 1, 0, 6, 3, 128, 0, t);
  submit(t);
  pending[t.tag].retried = 1;
  wait_summary_flit(0, 200000, seen);
  if (!seen) fail("no summary flit crossed pair 0");
  hold_link(0, 0);
  wait_link_down(0, 1, 2000, at);
  repeat (400) @(posedge clk);
  release_link(0, 0);
  wait_link_down(0, 0, 2000, at);
  wait_all(1000000);
  wait_idle(5000);
  pairs = '{0};
  slots = '{0};
  check_link_log(pairs, slots);

  // The read of one query slice is held, so the cores wait at the load of its pass until the
  // watchdog stops the run: the slice of the drop pass, with the summaries of the passes before
  // it sent, and the slice of the last pass that runs, once the drop has been relayed.
  for (int held = 3; held <= 4; held++) begin
    fault_job((held == 3) ? REF_MODE_SEMI : REF_MODE_LOCAL, held - 3, 0, 6, 3, 128, 0, t);
    u_mem.add_hold(t.query_addr + held * fault_rows(t) / 2, t.query_addr + (held + 1) * fault_rows(t
                   ) / 2 - 1, 0);
    submit(t);
    pending[t.tag].retried = 1;
    ras_entries.delete();
    for (int k = 0; k < 400 && ras_kind_count(RAS_KIND_WATCHDOG) == 0; k++) begin
      repeat (1000) @(posedge clk);
      collect_ras_log();
    end
    if (ras_kind_count(RAS_KIND_WATCHDOG) == 0)
      fail($sformatf("the run held at slice %0d never expired", held));
    u_mem.release_holds();
    wait_all(1000000);
    wait_idle(5000);
    collect_ras_log();
    ras_entries.delete();
  end

  // a host abort in pass 2 of a global job, and the same job again on the same cores
  fault_job(REF_MODE_GLOBAL, 0, 0, 6, 3, 128, 0, t);
  again = t;
  submit(t);
  pending[t.tag].allowed = 1 << STATUS_ABORTED;
  wait_read(t.target_addr, t.target_addr + 31, 50000, seen);
  if (!seen) fail("the aborted job never started");
  repeat (2 * plan_period(t) + PES_PER_CORE) @(posedge clk);
  reg_write(REG_ABORT, t.tag);
  wait_all(200000);
  again.tag = 32'h5A00_0000 + serial++;
  submit(again);
  wait_all(400000);
  wait_idle(5000);

  // score-only jobs that drop, in every mode on one and two cores
  reg_write(REG_PERF_CTRL, 2);
  cells = 0;
  for (int mode = 0; mode < 3; mode++) begin
    for (int group_log2 = 0; group_log2 < 2; group_log2++) begin
      fault_job(mode, group_log2, 1, 5, 1 + (mode + group_log2) % 2, 96, 0, t);
      cells += fault_cells(t);
      submit(t);
    end
  end
  wait_all(1000000);
  wait_idle(5000);
  fault_check_cells(cells, "score-only jobs");
endtask

// targets with a Z that never drops

// the smallest Z in a doubling series from 64 at which the model does not drop the job
task automatic fault_never(inout tb_job_t t);
  t.job.zdrop = 64;
  forever begin
    plan_job(t);
    if (!t.expected.dropped || t.job.zdrop >= 32768) break;
    t.job.zdrop *= 2;
  end
  if (t.expected.dropped) fail($sformatf("%s: every Z drops the job", describe(t)));
  fault_plan(t);
endtask

task automatic test_perf_score16_zdrop();
  tb_job_t t;
  ref_result_t plain;
  longint unsigned cycles;
  longint unsigned cells;
  longint unsigned active;
  longint expected;
  int offsets[$];
  real active_ratio;
  fault_start(4, 4);
  u_mem.set_fixed_latency(200);
  score16_job(plusarg_int("query_len", 8192), 0, t);
  plain = t.expected;
  fault_never(t);

  // the completion is that of Z = 0
  if (!fault_same(plain, t.expected))
    fail($sformatf(
         "the model gives %s with Z %0d and %s with Z = 0",
         ref_result_string(
             t.expected
         ),
         t.job.zdrop,
         ref_result_string(
             plain
         )
         ));
  run_score16(t, cycles, cells, active);
  if (cells != ref_computed_cells(t.job))
    fail($sformatf("PERF_CELLS %0d, expected %0d", cells, ref_computed_cells(t.job)));
  expected = schedule_active(t, offsets);
  $display("PERF_ACTIVE %0d, schedule %0d", active, expected);
  check_active(describe(t), active, expected);
  active_ratio = 100.0 * cells / active;
  $display(
      "16-core score-only job, %0d-base query, 2,048-column band, Z %0d: active-PE ratio %.2f%%, whole-job ratio %.2f%% (%0d cells, %0d active, %0d cycles)",
      t.job.query.size(), t.job.zdrop, active_ratio, 100.0 * cells / (cycles * 1024.0), cells,
      active, cycles);
  if (active_ratio < 90.0)
    fail($sformatf("active-PE ratio %.2f%% misses the 90%% target", active_ratio));
endtask

task automatic test_perf_onecore16_zdrop();
  tb_job_t t;
  tb_job_t plain;
  byte unsigned q[$];
  byte unsigned s[$];
  int offsets[$];
  longint cells;
  longint span;
  longint expected;
  longint unsigned active;
  real utilization;
  fault_start(5, 5);
  u_mem.set_fixed_latency(200);
  quiet_monitor = 1;
  cells = 0;
  expected = 0;
  for (int n = 0; n < 16; n++) begin
    ref_random_pair(300, 1024, 50, 10, q, s);
    t = new_job(0, 0, 0, q, s, -150, 1024);
    place_job(t, 64);
    plain = t;
    fault_never(t);
    if (!fault_same(t.expected, plain.expected) || t.allowed != plain.allowed)
      fail($sformatf(
           "%s: the model gives %s with Z %0d and %s with Z = 0",
           describe(
               t
           ),
           ref_result_string(
               t.expected
           ),
           t.job.zdrop,
           ref_result_string(
               plain.expected
           )
           ));
    cells += ref_computed_cells(t.job);
    expected += schedule_active(t, offsets);
    queue_job(t);
  end
  u_mem.first_read_cycle  = -1;
  u_mem.first_write_cycle = -1;
  ring_tail();
  wait_all(2000000);
  span = u_mem.last_b_cycle - u_mem.first_read_cycle;
  utilization = 100.0 * cells / (span * 1024.0);
  $display(
      "16 one-core jobs, 300-base queries, 1,024-column windows, 200-cycle latency, Z above 0: lane utilization %.2f%% (%0d cells in %0d cycles)",
      utilization, cells, span);
  if (utilization < 65.0)
    fail($sformatf("lane utilization %.2f%% misses the 65%% target", utilization));

  // stalls on the slow memory count in PERF_ACTIVE, so the schedule is its floor
  read_counter(REG_PERF_ACTIVE_LO, active);
  $display("PERF_ACTIVE %0d, schedule %0d, %0d PE cycles of stalls", active, expected,
           longint'(active) - expected);
  if (active < expected)
    fail($sformatf("PERF_ACTIVE %0d, below the schedule's %0d", active, expected));
  fault_check_cells(cells, "16 one-core jobs");
endtask

// Dropped jobs whose traceback store fills before B's block, in it, or only after row i_B. The
// stores' fill comes from the reference model of the traceback code.
`ifdef MSW_TB_CODE_MODEL

// one core's store over the steps of the passes that run, blocks counted from its origin
typedef struct {
  longint origin;
  longint last;
  longint end_lane;
  int lost_block;
  int lost_row;
  int block_lane[$];
} fault_fill_t;

function automatic code_geom_t fault_geometry(input tb_job_t t, const ref ref_dp_t dp,
                                              input int core);
  code_geom_t geom;
  geom = code_geometry(
      PES_PER_CORE,
      int'(plan_period(
          t
      )),
      t.job.band_width,
      t.job.band_lo,
      t.job.query.size(),
      t.job.target.size(),
      t.group_log2,
      core
  );
  if (ref_step(t.job) > 0) code_set_offsets(geom, dp.pass_lo);
  return geom;
endfunction

// One step into the code model's pack. With Z above 0 in global and semi-global mode the
// store also keeps the source of every cell of PE 0 and of every cell that starts its row or
// whose PE had no cell in the step before (Stored pointers, in Traceback code). The model
// keeps the sources of cells on the last row, so those cells are marked as such.
function automatic void fault_pack_step(ref code_pack_t pack, input code_geom_t geom,
                                        input code_row_t row, input bit every_best,
                                        inout code_mask_t previous_mask);
  code_active_t active;
  active = code_active(geom, pack.first_step + pack.steps + pack.ahead.size());
  for (int pe = 0; pe < geom.pes && every_best; pe++) begin
    if (active.mask[pe] && (pe == 0 || active.start[pe] || !previous_mask[pe]))
      active.last_row[pe] = 1'b1;
  end
  previous_mask = active.mask;
  pack.ahead_rows.push_back(row);
  pack.ahead.push_back(active);
  if (pack.ahead.size() == 3) code_pack_code(pack);
endfunction

// The first block that finds the store or its index full, as in band_store_lanes, and the
// smallest row with a computed cell from that block on. Blocks count from the store's first
// step, `lead` steps before the core's first step with a cell and not before step 0.
function automatic fault_fill_t fault_core_fill(input tb_job_t t, const ref ref_dp_t dp,
                                                input int core, input longint lead);
  code_geom_t geom;
  code_pack_t pack;
  fault_fill_t fill;
  code_mask_t previous_mask;
  longint first;
  longint last;
  longint block_lanes;
  int passes;
  int row;
  int band_step;
  int core_row;
  geom = fault_geometry(t, dp, core);
  passes = t.expected.dropped ? ref_zdrop_passes(t.job, t.expected) : geom.passes;
  first = code_first_step(geom);
  last = longint'(passes - 1) * geom.period + 2 * (PES_PER_CORE - 1) + geom.width - 1;
  fill.origin = (first > lead) ? first - lead : 0;
  fill.last = last;
  fill.block_lane.delete();
  fill.end_lane   = 0;
  fill.lost_block = -1;
  fill.lost_row   = -1;
  if (first > last) return fill;
  code_pack_start(pack, fill.origin, PES_PER_CORE, t.job.mode);
  previous_mask = '0;
  for (longint step = fill.origin; step <= last; step++)
  fault_pack_step(pack, geom, code_dp_row(geom, step, dp.ptr, t.job.band_width),
                  t.job.zdrop > 0 && t.job.mode != REF_MODE_LOCAL, previous_mask);
  code_pack_end(pack);
  fill.end_lane = code_end_lane(pack);
  foreach (pack.index[block]) fill.block_lane.push_back(pack.index[block].seg0_lane);
  block_lanes = (CODE_BLOCK_STEPS * (2 + PES_PER_CORE / 4 + 4 * PES_PER_CORE) + 31) / 32 + 3;
  foreach (pack.index[block]) begin
    if (block >= 2048 || pack.index[block].seg0_lane + block_lanes > longint'(TB_STORE_KIB) * 256)
    begin
      fill.lost_block = block;
      break;
    end
  end
  if (fill.lost_block < 0) return fill;
  for (longint step = fill.origin + CODE_BLOCK_STEPS * fill.lost_block; step <= last; step++) begin
    for (int pe = 0; pe < PES_PER_CORE; pe++) begin
      if (code_cell(
              geom, step, pe, row, band_step, core_row
          ) && (fill.lost_row < 0 || row < fill.lost_row))
        fill.lost_row = row;
    end
  end
  return fill;
endfunction

// step of B on its own core
function automatic longint fault_b_step(input tb_job_t t, output int core);
  int rows;
  int row;
  rows = fault_rows(t);
  row  = t.expected.end_row;
  core = (row % rows) / PES_PER_CORE;
  return longint'(row / rows) * plan_period(
      t
  ) + 2 * (row % PES_PER_CORE) + t.expected.end_col - row - t.job.band_lo;
endfunction

// Where the stores lose their first block, against B. Kinds, in the order in which fewer
// blocks fit: 0 B's core lost a block before B's, 1 it lost B's block first, 3 the group lost
// blocks after B's step only, one of them with a row at or before i_B, 2 the group lost blocks
// with rows after i_B only, -1 no block was lost in the passes that run. The status follows
// from the smallest lost row over the group's cores.
task automatic fault_store_plan(inout tb_job_t t, const ref ref_dp_t dp, input longint lead,
                                output int kind, output fault_fill_t fill_of_b);
  fault_fill_t fill;
  int lost_row;
  int core;
  longint b_step;
  longint b_block;
  lost_row = -1;
  b_step   = fault_b_step(t, core);
  for (int c = 0; c < (1 << t.group_log2); c++) begin
    fill = fault_core_fill(t, dp, c, lead);
    if (c == core) fill_of_b = fill;
    if (fill.lost_row >= 0 && (lost_row < 0 || fill.lost_row < lost_row)) lost_row = fill.lost_row;
  end
  b_block = (b_step - fill_of_b.origin) / CODE_BLOCK_STEPS;
  if (fill_of_b.lost_block >= 0 && fill_of_b.lost_block < b_block) kind = 0;
  else if (fill_of_b.lost_block == b_block) kind = 1;
  else if (lost_row >= 0 && lost_row <= t.expected.end_row) kind = 3;
  else if (lost_row >= 0) kind = 2;
  else kind = -1;
  t.allowed = 1 <<
      (ref_zdrop_tb_overflow(t.job, t.expected, lost_row) ? STATUS_TB_OVERFLOW : STATUS_OK);
  $display(
      "store plan: B (%0d,%0d) at step %0d of core %0d, block %0d; lost block %0d from origin %0d, lost row %0d over the group; kind %0d, %s",
      t.expected.end_row, t.expected.end_col, b_step, core, b_block, fill_of_b.lost_block,
      fill_of_b.origin, lost_row, kind, t.allowed[STATUS_TB_OVERFLOW] ? "TB_OVERFLOW" : "OK");
endtask

function automatic int fault_store_order(input int kind);
  case (kind)
    0: return 0;
    1: return 1;
    3: return 2;
    2: return 3;
    default: return 4;
  endcase
endfunction

// the model's steps of ref_align, with the matrix kept for the store's fill
function automatic void fault_store_expect(inout tb_job_t t, const ref ref_dp_t dp);
  ref_zdrop_t z;
  ref_best(t.job, dp, t.expected);
  if (t.job.zdrop > 0) begin
    ref_zdrop_rows(t.job, dp, z);
    ref_zdrop_end(t.job, z, t.expected);
  end
  ref_walk(t.job, dp, t.expected);
  ref_zdrop_clip(t.job, t.expected);
endfunction

// Bases of one store case, drawn once so that moving B or adding substitutions changes
// nothing else: the target, the related query's substitutions, the rows that may take an
// extra substitution in their order, and the unrelated bases.
byte unsigned fault_target[$];
bit fault_substituted[$];
int fault_extra_rows[$];
byte unsigned fault_unrelated[$];

task automatic fault_store_draw(input int length);
  random_bases(length, fault_target);
  random_bases(length, fault_unrelated);
  fault_substituted.delete();
  repeat (length) fault_substituted.push_back($urandom_range(0, 99) < 3);
  fault_extra_rows.delete();
endtask

// a base that matches the target on none of diagonals -1, 0 and 1
function automatic byte unsigned fault_store_mismatch(const ref byte unsigned s[$], input int i);
  byte unsigned base;
  for (int k = 0; k < 4; k++) begin
    base = byte'((fault_unrelated[i] + k) % 4);
    if (base != s[i] && base != s[i-1] && (i + 1 >= s.size() || base != s[i+1])) return base;
  end
  return byte'((s[i] + 1) % 4);
endfunction

// The query follows diagonal 0 up to row `row`, whose last four bases match so that B lies
// there, and has unrelated bases after it, of which the first four are mismatches. The first
// `extra` rows of fault_extra_rows take one more substitution each. Diagonal 0 lies at band
// step band_step.
task automatic fault_store_job(input int mode, input int group_log2, input int row, input int extra,
                               input int band_step, input int band_width, input int zdrop,
                               output tb_job_t t, output ref_dp_t dp);
  byte unsigned q[$];
  byte unsigned s[$];
  int rows;
  int query_len;
  int target_len;
  bit substituted[int];
  rows = PES_PER_CORE << group_log2;
  query_len = ((row + 200) / rows + 3) * rows;
  target_len = query_len + ((mode == REF_MODE_GLOBAL) ? (band_width - 1 - band_step) / 2 :
                            band_width);
  if (fault_target.size() < target_len) fail("the store case's bases are too short");
  s = fault_target[0:target_len-1];
  for (int k = 0; k < extra && k < fault_extra_rows.size(); k++)
    substituted[fault_extra_rows[k]] = 1;
  q.delete();
  for (int i = 0; i < query_len; i++) begin
    if (i <= row - 4 && (fault_substituted[i] || substituted.exists(i)))
      q.push_back(byte'((s[i] + 1 + fault_unrelated[i] % 3) % 4));
    else if (i <= row) q.push_back(s[i]);
    else if (i <= row + 4) q.push_back(fault_store_mismatch(s, i));
    else q.push_back(fault_unrelated[i]);
  end
  t = new_job(mode, group_log2, 0, q, s, -band_step, band_width);
  t.job.zdrop = zdrop;
  t.job.pass_rows = rows;
  t.query_addr = allocate((q.size() + 1) / 2, 1, 4095);
  t.target_addr = allocate((s.size() + 1) / 2, 1, 4095);
  store_sequence(t.query_addr, q, 1);
  store_sequence(t.target_addr, s, 1);
  t.cigar_cap  = q.size() + s.size() + 4;
  t.cigar_addr = allocate(4 * t.cigar_cap + 4, 4, 255);
  u_mem.allow_writes(t.cigar_addr, t.cigar_addr + 4 * t.cigar_cap - 1);
  t.retried = 0;
  t.check_result = 1;
  ref_fill(t.job, dp);
  fault_store_expect(t, dp);
endtask

// row whose diagonal-0 cell on the group's last core lies at the last step of the band step's
// schedule at or before `step`
function automatic int fault_store_row(input int group_log2, input longint step,
                                       input int band_step, input int period);
  int pass;
  int pe;
  pass = int'((step - band_step) / period);
  pe   = ref_min(PES_PER_CORE - 1, int'((step - band_step - longint'(pass) * period) / 2));
  return pass * (PES_PER_CORE << group_log2) + ((1 << group_log2) - 1) * PES_PER_CORE + pe;
endfunction

// B is placed on the group's last core against the step at which the store overflows. Kinds
// 1 and 3 then take an extra substitution on every fourth row of the passes well before B's,
// which adds lanes to every block from B's pass on alike, as many as bring the overflow to
// the block wanted: B's, or two after it.
task automatic fault_store_case(input int mode, input int group_log2, input int want,
                                input longint lead, inout longint overflow, output tb_job_t t,
                                output ref_dp_t dp, output fault_fill_t fill);
  fault_fill_t plain;
  longint aim;
  longint estimate;
  longint b_step;
  longint capacity;
  longint block_lanes;
  int period;
  int rows;
  int band_step;
  int zdrop;
  int row;
  int kind;
  int core;
  int extra;
  int goal;
  int added;
  int needed;
  int tries;
  bit placed;
  rows = PES_PER_CORE << group_log2;
  period = (ref_max(192, 2 * rows + 8 * (1 << group_log2) + 40) + 31) / 32 * 32;
  band_step = $urandom_range(6, 12);
  zdrop = $urandom_range(12, 24);
  capacity = longint'(TB_STORE_KIB) * 256;
  block_lanes = (CODE_BLOCK_STEPS * (2 + PES_PER_CORE / 4 + 4 * PES_PER_CORE) + 31) / 32 + 3;
  fault_store_draw(int'((overflow * 3 / period + 12) * rows + period));
  kind  = -2;
  extra = 0;
  tries = 0;
  for (int attempt = 0; attempt < 6 && kind != want; attempt++) begin
    case (want)
      0: aim = overflow + 2 * period;
      1, 3: aim = overflow - 3 * CODE_BLOCK_STEPS;
      default: aim = overflow - period - period / 2;
    endcase
    row   = fault_store_row(group_log2, aim, band_step, period);
    extra = 0;
    fault_store_job(mode, group_log2, row, extra, band_step, period, zdrop, t, dp);
    placed = t.expected.dropped && t.expected.end_row <= row + 8 && t.expected.end_row >= row - 8;
    if (!t.expected.dropped || (!placed && (want == 1 || want == 3))) begin
      $display("store case attempt %0d: %s has B away from row %0d", attempt, fault_text(t), row);
      zdrop = zdrop / 2 + 6;
      overflow -= period / 4;
      continue;
    end
    fault_store_plan(t, dp, lead, kind, fill);
    estimate = fill.origin + (fill.last - fill.origin) * capacity / ref_max(1, int'(fill.end_lane));
    if (kind == want) break;

    // B moves against the overflow
    if (fill.lost_block < 0) begin
      overflow = ref_max(int'(estimate), int'(overflow + period / 2));
      continue;
    end
    if (fault_store_order(kind) < fault_store_order(want) || want == 0 || want == 2) begin
      overflow = fill.origin + CODE_BLOCK_STEPS * fill.lost_block;
      if (want == 2) overflow -= period / 2;
      continue;
    end

    // lanes to add so that the block wanted finds the store full and the one before it not
    plain  = fill;
    b_step = fault_b_step(t, core);
    goal   = int'((b_step - plain.origin) / CODE_BLOCK_STEPS) + ((want == 3) ? 2 : 0);
    if (goal >= plain.block_lane.size()) begin
      overflow += period / 2;
      continue;
    end
    needed = int'(capacity - block_lanes - plain.block_lane[goal]) +
        (plain.block_lane[goal] - plain.block_lane[goal-1]) / 2;
    fault_extra_rows.delete();
    for (int i = 0; i < ref_max(0, row / rows - 2) * rows; i += 4) fault_extra_rows.push_back(i);
    fault_extra_rows.shuffle();
    extra = ref_min(fault_extra_rows.size(), 40);
    for (int step = 0; step < 5 && kind != want; step++) begin
      fault_store_job(mode, group_log2, row, extra, band_step, period, zdrop, t, dp);
      tries++;
      placed = t.expected.dropped && t.expected.end_row <= row + 8 && t.expected.end_row >= row - 8;
      if (!placed) break;
      fault_store_plan(t, dp, lead, kind, fill);
      if (kind == want || goal >= fill.block_lane.size()) break;
      added = fill.block_lane[goal] - plain.block_lane[goal];
      $display("%0d extra substitutions add %0d lanes of %0d needed", extra, added, needed);
      if (added <= 0) break;
      extra = ref_min(fault_extra_rows.size(), ref_max(1, int'(longint'(extra) * needed / added)));
    end
    band_step = (band_step - 5) % 7 + 6;
  end
  if (kind != want) begin
    fail($sformatf("no store case of kind %0d found for mode %0d on %0d rows", want, mode, rows));
    fault_store_plan(t, dp, lead, kind, fill);
  end
  $display("store case kind %0d with %0d extra substitutions: %s", kind, extra, fault_text(t));
endtask

// The store's first step is read once its first block is indexed, and the status is planned
// again from it before the job ends.
task automatic test_zdrop_store();
  tb_job_t t;
  ref_dp_t dp;
  fault_fill_t fill;
  longint lead;
  longint first;
  longint planned;
  longint overflow;
  int lane;
  int kind;
  int core;
  int kinds[$];
  fault_start(5, 5);
  lead  = 0;
  kinds = '{0, 1, 2, 3};
  for (int group_log2 = 0; group_log2 < 2; group_log2++) begin
    // a first guess at the overflow: the store's raw records, twice over
    overflow = longint'(TB_STORE_KIB) * 256 * 32 / (2 + PES_PER_CORE / 4 + 4 * PES_PER_CORE) * 2;
    foreach (kinds[k]) begin
      fault_store_case((k + group_log2) % 3, group_log2, kinds[k], lead, overflow, t, dp, fill);
      if (without_zdrop) begin
        t.job.zdrop = 0;
        fault_store_expect(t, dp);
        fault_store_plan(t, dp, lead, kind, fill);
      end
      $display("zdrop case %s", fault_text(t));
      void'(fault_b_step(t, core));
      first   = code_first_step(fault_geometry(t, dp, core));
      planned = (first > lead) ? first - lead : 0;
      watch_store(core);
      submit(t);
      lane = -1;
      wait_index_entry(0, 200000, lane);
      if (lane < 0) fail("index entry 0 was never written");
      else if (watch_origin != planned) begin
        $display("the store's first step is %0d, planned %0d", watch_origin, planned);
        lead = first - watch_origin;
        fault_store_plan(t, dp, lead, kind, fill);
        if (kind != kinds[k] && !without_zdrop)
          fail($sformatf("kind %0d planned for the store's first step, %0d wanted", kind, kinds[k]
               ));
        pending[t.tag].allowed = t.allowed;
      end
      wait_all(1000000);
      wait_idle(5000);

      // the block index of B's core against the model's lanes, up to the first lost block
      foreach (fill.block_lane[b]) begin
        if (fill.lost_block >= 0 && b >= fill.lost_block) break;
        if (!watch_index.exists(b)) begin
          fail($sformatf("index entry %0d of core %0d was never written", b, core));
          break;
        end
        if (watch_index[b][14:0] != fill.block_lane[b]) begin
          fail($sformatf(
               "block %0d of core %0d starts at lane %0d, the code model gives %0d",
               b,
               core,
               watch_index[b][14:0],
               fill.block_lane[b]
               ));
          break;
        end
      end
    end
  end
endtask

`endif

`MSW_TOP_TEST("zdrop_latency", test_zdrop_latency())
`MSW_TOP_TEST("zdrop_slice_err", test_zdrop_slice_err())
`MSW_TOP_TEST("zdrop_band", test_zdrop_band())
`MSW_TOP_TEST("zdrop_retry", test_zdrop_retry())
`MSW_TOP_TEST("perf_score16_zdrop", test_perf_score16_zdrop())
`MSW_TOP_TEST("perf_onecore16_zdrop", test_perf_onecore16_zdrop())
`ifdef MSW_TB_CODE_MODEL
`MSW_TOP_TEST("zdrop_store", test_zdrop_store())
`endif
