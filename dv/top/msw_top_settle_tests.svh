// host abort of a dropped job while its commit waits for a held query read

// a held read of the memory that touches [lo, hi]
function automatic bit settle_held(input longint unsigned lo, input longint unsigned hi);
  foreach (u_mem.reads[k])
    if (u_mem.reads[k].held && u_mem.reads[k].addr <= hi &&
        u_mem.reads[k].addr + 32 * u_mem.reads[k].beats - 1 >= lo)
      return 1;
  return 0;
endfunction

function automatic int settle_cpl_count(input int unsigned tag);
  int count;
  count = 0;
  foreach (load_cpl_writes[k]) if (load_cpl_writes[k].tag == tag) count++;
  return count;
endfunction

function automatic longint settle_cpl_cycle(input int unsigned tag);
  foreach (load_cpl_writes[k]) if (load_cpl_writes[k].tag == tag) return load_cpl_writes[k].written;
  return -1;
endfunction

// first read of the job's query or window, or -1
function automatic longint settle_first_read(input tb_job_t t);
  foreach (load_reads[k]) if (load_in_run(load_reads[k], t)) return load_reads[k].issued;
  return -1;
endfunction

// every word of the model's CIGAR is in the buffer, and no write or B response is open
function automatic bit settle_cigar_answered(input tb_job_t t);
  longint unsigned first;
  int count;
  if (u_mem.writes.size() != 0 || u_mem.write_beats.size() != 0 || u_mem.responses.size() != 0)
    return 0;
  count = t.expected.cigar.size();
  first = t.cigar_addr + 4 * (t.cigar_cap - count);
  for (int k = 0; k < count; k++) begin
    for (int b = 0; b < 4; b++) if (!u_mem.written.exists(first + 4 * k + b)) return 0;
    if (u_mem.peek32(first + 4 * k) != t.expected.cigar[k]) return 0;
  end
  return 1;
endfunction

// A dropped job has its query reads from slice p_Z + 2 on held, with the next job of its slot
// queued behind it. It is aborted once its cells are counted and, with a traceback, its CIGAR
// is written and answered. With past_stop the reads stay held past the stop's wait for open
// transfers, otherwise they are released inside it.
task automatic settle_case(input int mode, input int group_log2, input bit score_only,
                           input bit past_stop);
  tb_job_t t;
  tb_job_t next;
  longint unsigned lo;
  longint unsigned hi;
  longint unsigned counted;
  longint cells;
  longint limit;
  longint stop_wait;
  longint submitted;
  longint abort_start;
  longint abort_end;
  longint released;
  longint written;
  longint first_read;
  int slice;
  int rows;
  bit seen;
  bit done;
  logic [31:0] value;
  logic [15:0] isolated;
  string name;

  name = $sformatf("%0d-core %s%s, read held %s the stop's wait", 1 << group_log2,
                   score_only ? "score-only " : "", mode == REF_MODE_LOCAL ? "local" :
                   mode == REF_MODE_GLOBAL ? "global" : "semi-global",
                   past_stop ? "past" : "inside");
  fault_cores(1 << group_log2);
  isolated = isolated_cores;
  reg_read(REG_WDOG_LATENCY, value);
  stop_wait = 2 * longint'(value[15:0]) + 64;

  // drop in pass 2 with a wide band, so slice 4 is requested before the drop is known
  fault_job(mode, group_log2, score_only, 6, 2, 384, 0, t);
  rows  = fault_rows(t);
  slice = fault_pass(t) + 2;
  fault_align_query(t, slice * rows);
  lo = t.query_addr + slice * rows / 2;
  hi = t.query_addr + (t.job.query.size() + 1) / 2 - 1;
  load_strict(t);
  cells = fault_cells(t);
  limit = wait_watchdog(t);
  if (!score_only && (t.expected.cigar.size() == 0 || t.allowed[STATUS_TB_OVERFLOW]))
    fail($sformatf("%s: no whole CIGAR to time the abort on (%s)", name, fault_text(t)));
  t.allowed = 1 << STATUS_ABORTED;
  t.retried = 0;
  random_job(next, (mode + 1) % 3, group_log2, 0, 2 * rows - 3, 2 * rows + 40, 96);
  $display("case %s: slices %0d on held, %0d cells, watchdog limit %0d", name, slice, cells, limit);

  // clean counters and log
  reg_write(REG_PERF_CTRL, 2);
  collect_ras_log();
  ras_entries.delete();
  reg_write(REG_IRQ_STATUS, 1 << IRQ_RAS);
  irq_seen[IRQ_RAS] = 0;

  u_mem.add_hold(lo, hi, 0);
  load_reads.delete();
  load_cpl_writes.delete();
  load_watch = 1;
  submitted = cycle;
  queue_job(t);
  queue_job(next);
  ring_tail();

  wait_read(lo, hi, 200000, seen);
  if (!seen) begin
    fail($sformatf("%s: no read of slices %0d on was made before the drop was known", name,
                   slice));
    u_mem.release_holds();
    wait_all(1000000);
    load_watch = 0;
    return;
  end

  // the result is final
  done = 0;
  counted = 0;
  while (!done && cycle - submitted < limit / 2) begin
    repeat (20) @(posedge clk);
    if (score_only || settle_cigar_answered(t)) begin
      read_counter(REG_PERF_CELLS_LO, counted);
      done = counted >= cells;
    end
  end
  if (!done)
    fail($sformatf("%s: %0d of %0d cells counted%s by half the watchdog limit", name, counted,
                   cells, score_only ? "" : " or the CIGAR not answered"));
  else if (counted != cells)
    fail($sformatf("%s: PERF_CELLS %0d, expected %0d", name, counted, cells));

  // A score-only job shows no end of its last pass on the bus, so its abort waits a further
  // two periods for the pass result to reach the DMA.
  if (score_only) repeat (2 * plan_period(t) + 4 * u_mem.latency_max) @(posedge clk);
  else repeat (64) @(posedge clk);

  // abort inside the window
  if (!settle_held(lo, hi))
    fail($sformatf("%s: the held read is no longer open before the abort", name));
  if (settle_cpl_count(t.tag) != 0)
    fail($sformatf("%s: completion written at cycle %0d with a read of its run held", name,
                   settle_cpl_cycle(t.tag)));
  abort_start = cycle;
  reg_write(REG_ABORT, t.tag);
  abort_end = cycle;
  if (abort_end - submitted >= limit / 2)
    fail($sformatf("%s: abort at %0d cycles after submission, past half the watchdog limit", name,
                   abort_end - submitted));
  if (!settle_held(lo, hi) || settle_cpl_count(t.tag) != 0)
    fail($sformatf("%s: the abort at cycle %0d did not land while the commit waited", name,
                   abort_end));
  $display("aborted at cycle %0d, %0d cycles after submission, read held", abort_end,
           abort_end - submitted);

  if (past_stop) begin
    // completion after the stop's wait, with the read still held
    while (settle_cpl_count(t.tag) == 0 && cycle - abort_start < stop_wait + 2000)
      @(posedge clk);
    written = settle_cpl_cycle(t.tag);
    if (written < 0)
      fail($sformatf("%s: no completion %0d cycles after the abort with the read held", name,
                     stop_wait + 2000));
    else if (written < abort_start + stop_wait)
      fail($sformatf("%s: completion written %0d cycles after the abort, inside the stop's wait",
                     name, written - abort_start));
    else $display("completion written %0d cycles after the abort", written - abort_start);

    // the group's cores stay taken while the read is open
    repeat (400) @(posedge clk);
    if (!settle_held(lo, hi)) fail($sformatf("%s: the held read closed before its release", name));
    reg_read(REG_STATUS, value);
    if (value[0]) fail($sformatf("%s: STATUS.idle set with the next job queued", name));
    collect_ras_log();
  end else begin
    repeat (stop_wait / 4) @(posedge clk);
    if (settle_cpl_count(t.tag) != 0)
      fail($sformatf("%s: completion written %0d cycles after the abort, with a read held",
                     name, settle_cpl_cycle(t.tag) - abort_start));
  end

  released = cycle;
  u_mem.release_holds();
  wait_all(1000000);
  wait_idle(5000);
  load_watch = 0;

  // one completion each, and the next job only after the release
  if (settle_cpl_count(t.tag) != 1)
    fail($sformatf("%s: %0d completion writes of the aborted job", name, settle_cpl_count(t.tag)));
  if (settle_cpl_count(next.tag) != 1)
    fail($sformatf("%s: %0d completion writes of the next job", name, settle_cpl_count(next.tag)));
  first_read = settle_first_read(next);
  if (first_read >= 0 && first_read < released)
    fail($sformatf("%s: the next job read its sequences at cycle %0d, before the release at %0d",
                   name, first_read, released));

  // RAS state
  collect_ras_log();
  if (past_stop) begin
    if (ras_entries.size() != 1 || ras_kind_source_count(RAS_KIND_WATCHDOG, RAS_SRC_DMA) != 1)
      fail($sformatf("%s: %0d RAS entries, %0d of them WATCHDOG from the DMA, expected one", name,
                     ras_entries.size(), ras_kind_source_count(RAS_KIND_WATCHDOG, RAS_SRC_DMA)));
    if (!irq_seen[IRQ_RAS]) fail($sformatf("%s: no RAS interrupt for the open stop", name));
  end else begin
    if (ras_entries.size() != 0)
      fail($sformatf("%s: %0d RAS entries, expected none", name, ras_entries.size()));
    if (irq_seen[IRQ_RAS]) fail($sformatf("%s: RAS interrupt without an event", name));
  end
  foreach (ras_entries[k])
    $display("RAS entry: kind %0d source %0d core %0d info %04h", ras_entries[k].kind,
             ras_entries[k].source, ras_entries[k].core, ras_entries[k].info);
  reg_expect(REG_RAS_CORR, 32'hFFFF_FFFF, 0, "RAS_CORR");
  reg_expect(REG_RAS_UNCORR, 32'hFFFF_FFFF, 0, "RAS_UNCORR");
  reg_expect(REG_RAS_ISOLATED, 32'hFFFF, isolated, "RAS_ISOLATED");
  $display("case done at cycle %0d, %0d cycles after submission", cycle, cycle - submitted);
endtask

task automatic test_abort_settle();
  expect_clean_ras = 0;
  start(5, 5);
  u_mem.latency_min = 40;
  u_mem.latency_max = 80;
  settle_case(REF_MODE_GLOBAL, 0, 0, 0);
  settle_case(REF_MODE_LOCAL, 0, 1, 1);
  settle_case(REF_MODE_SEMI, 1, 0, 1);
  settle_case(REF_MODE_GLOBAL, 1, 1, 0);
  fault_cores(NUM_CORES);
endtask

`MSW_TOP_TEST("abort_settle", test_abort_settle())
