// the commit of a dropped job waits for a query read past its last pass

// watchdog limit of a job at the reset values of WDOG_SCALE and WDOG_LATENCY
function automatic longint wait_watchdog(input tb_job_t t);
  return ((plan_passes(t) * plan_period(t) + t.job.query.size() + t.job.target.size()) << 2) +
      (8 + plan_passes(t)) * 512;
endfunction

// A dropped job has the read of its slices from p_Z + 2 on held until well after its last pass
// has ended, with the next job of its slot queued behind it. With slverr set the held reads
// answer SLVERR, which must not fail the dropped job.
task automatic wait_case(input int mode, input int group_log2, input bit slverr);
  tb_job_t t;
  tb_job_t next;
  longint unsigned lo;
  longint unsigned hi;
  longint submitted;
  longint held_at;
  longint hold;
  int slice;
  longint errors;
  int rows;
  bit seen;

  // drop in pass 2 with a wide band, so the drop is known after slice 4 has been requested
  fault_job(mode, group_log2, 0, 6, 2, 384, 0, t);
  rows  = fault_rows(t);
  slice = fault_pass(t) + 2;
  fault_align_query(t, slice * rows);
  lo = t.query_addr + slice * rows / 2;
  hi = t.query_addr + (t.job.query.size() + 1) / 2 - 1;
  u_mem.add_hold(lo, hi, 0);
  if (slverr) u_mem.add_error(lo, hi, 0, AXI_RESP_SLVERR, -1);
  $display("slices %0d on held%s, %0d-core group", slice, slverr ? " with SLVERR" : "",
           1 << group_log2);

  random_job(next, (mode + 1) % 3, group_log2, 0, 3 * rows - 3, 3 * rows + 40, 96);
  submitted = cycle;
  errors = u_mem.read_error_count;
  queue_job(t);
  queue_job(next);
  ring_tail();

  // The hold lasts twice the run of the passes that run, and stays well inside the watchdog
  // limit, so that a correct commit waits for the release and is never a watchdog expiry.
  wait_read(lo, hi, 200000, seen);
  if (!seen) begin
    fail($sformatf("no read of slices %0d on was made before the drop was known", slice));
    u_mem.release_holds();
  end else begin
    held_at = cycle;
    hold = 2 * (slice * plan_period(t) + t.job.target.size()) + 4 * u_mem.latency_max + 1000;
    $display("slice read held at cycle %0d for %0d cycles, watchdog limit %0d", held_at, hold,
             wait_watchdog(t));
    if (held_at + hold - submitted > wait_watchdog(t) / 2)
      fail("the hold reaches past half the watchdog limit");
    repeat (hold) @(posedge clk);

    // the monitor has taken every completion written before the release
    repeat (400) @(posedge clk);
    if (!pending.exists(t.tag))
      fail($sformatf("%s committed with a read of its run held open since cycle %0d",
                     describe(t), held_at));
    if (!pending.exists(next.tag))
      fail($sformatf("%s completed before the job ahead of it in its slot", describe(next)));
    u_mem.release_holds();
  end

  wait_all(1000000);
  wait_idle(5000);
  u_mem.remove_errors(lo, hi, 0);
  if (slverr && u_mem.read_error_count == errors)
    fail("no held read was answered with SLVERR");
  $display("case done at cycle %0d, %0d cycles after submission", cycle, cycle - submitted);
endtask

task automatic test_zdrop_wait(input int group_log2);
  expect_clean_ras = 0;
  fault_start(5, 5);
  u_mem.latency_min = 40;
  u_mem.latency_max = 80;
  fault_cores(1 << group_log2);
  wait_case(group_log2 == 0 ? REF_MODE_GLOBAL : REF_MODE_SEMI, group_log2, 0);
  wait_case(group_log2 == 0 ? REF_MODE_LOCAL : REF_MODE_GLOBAL, group_log2, 1);
  fault_cores(NUM_CORES);
endtask

`MSW_TOP_TEST("zdrop_wait", test_zdrop_wait(0))
`MSW_TOP_TEST("zdrop_wait2", test_zdrop_wait(1))
