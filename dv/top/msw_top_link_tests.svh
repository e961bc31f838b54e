// Ring link faults. A wire is held at one idle flit that it carried, with its CRC good or
// one bit off, so the pair makes no progress and goes down. Bursts corrupt consecutive flits
// of a wire, each forced flit one bit off the flit the core drives.

localparam int RAS_KIND_LINK_FAIL = 3;
localparam int RAS_SOURCE_RING = 3;

bit link_hold[2*NUM_CORES];
bit link_hold_bad[2*NUM_CORES];
bit link_held[2*NUM_CORES];
int link_burst_permille = 0;
int link_bursts = 0;
int link_credit_bursts_first = 0;
int link_credit_bursts_later = 0;
int link_release_errors = 0;

// wire index 2*c+d is ring_cw[c] for d = 0 and ring_ccw[c] for d = 1; pair k is carried by
// ring_cw[k] and ring_ccw[k+1]
function automatic int link_wire(input int pair, input int d);
  return (d == 0) ? 2 * pair : 2 * ((pair + 1) % NUM_CORES) + 1;
endfunction

`ifndef MSW_GATE_LEVEL
for (genvar c = 0; c < NUM_CORES; c++) begin : gen_link_fault
  for (genvar d = 0; d < 2; d++) begin : gen_dir
    flit_t stale;
    flit_t previous;
    flit_t forced_value;
    bit forced = 0;
    bit flipped = 0;
    int left = 0;
    bit with_credit = 0;
    bit credit;
    longint last_burst = 0;
    longint last_credit = -100;

    always @(negedge clk) begin
      flit_t now;
      flit_t mask;
      bit corrupt;
      if (forced) begin
        if (d == 0) release u_top.ring_cw[c];
        else release u_top.ring_ccw[c];
        forced = 0;
        #0;
      end
      now = (d == 0) ? u_top.ring_cw[c] : u_top.ring_ccw[c];

      // a flipped flit has a bad CRC, so the driven flit never equals it
      if (flipped && now === forced_value) link_release_errors++;
      flipped = 0;
      corrupt = 0;
      mask = '0;

      if (!rst_n || !link_hold[2*c+d]) link_held[2*c+d] = 0;
      else if (!link_held[2*c+d] && !now.body.data && !now.body.rst) begin
        stale = now;
        link_held[2*c+d] = 1;
      end

      // a burst starts on a credit return, or on a wire that returned credits a few flits ago so
      // that the next return may fall inside it
      credit = now.body.credit0 != previous.body.credit0 || now.body.credit1 != previous.body.credit1;
      if (rst_n && !link_held[2*c+d] && link_burst_permille > 0) begin
        if (left > 0) begin
          left--;
          corrupt = 1;
          if (!with_credit && credit) begin
            with_credit = 1;
            link_credit_bursts_later++;
          end
        end else if (cycle - last_burst > 40 &&
                     ((credit && $urandom_range(0, 999) < link_burst_permille) ||
                      (cycle - last_credit < 8 && $urandom_range(0, 999) < link_burst_permille))) begin
          last_burst = cycle;
          link_bursts++;
          left = $urandom_range(1, 4);
          corrupt = 1;
          with_credit = credit;
          if (credit) link_credit_bursts_first++;
        end
      end
      if (credit) last_credit = cycle;
      previous = now;

      if (link_held[2*c+d]) begin
        forced_value = stale;
        if (link_hold_bad[2*c+d]) forced_value.crc[0] = !stale.crc[0];
      end
      else if (corrupt) begin
        mask[$urandom_range(0, FLIT_W - 1)] = 1'b1;
        forced_value = now ^ mask;
        flipped = 1;
      end
      if (link_held[2*c+d] || corrupt) begin
        if (d == 0) force u_top.ring_cw[c] = forced_value;
        else force u_top.ring_ccw[c] = forced_value;
        forced = 1;
      end
    end
  end
end
`endif

// the first row flit of a run on the clockwise wire of a pair
task automatic wait_row_flit(input int pair, input longint timeout, output bit seen);
  longint start;
  refuse_on_netlist();
  start = cycle;
  seen  = 0;
  while (!seen && cycle - start < timeout) begin
    @(posedge clk);
`ifndef MSW_GATE_LEVEL
    seen = u_top.ring_cw[pair].body.data && u_top.ring_cw[pair].body.hdr.ftype == FLIT_ROW;
`endif
  end
endtask

task automatic hold_link(input int pair, input int d, input bit bad_crc = 0);
  refuse_on_netlist();
  link_hold_bad[link_wire(pair, d)] = bad_crc;
  link_hold[link_wire(pair, d)] = 1;
  while (!link_held[link_wire(pair, d)]) @(posedge clk);
endtask

task automatic release_link(input int pair, input int d);
  link_hold[link_wire(pair, d)] = 0;
  @(posedge clk);
endtask

task automatic read_link_masks(output logic [15:0] down, output logic [15:0] dead);
  logic [31:0] value;
  reg_read(REG_RAS_LINK_DOWN, value);
  down = value[15:0];
  reg_read(REG_RAS_LINK_DEAD, value);
  dead = value[15:0];
  if (value[31:16] != 0 || (NUM_CORES < 16 && (value[15:0] >> NUM_CORES) != 0))
    fail($sformatf("RAS_LINK_DEAD reads %08h", value));
endtask

// polls RAS_LINK_DOWN until the pair's bit is as asked; returns the cycle it was seen
task automatic wait_link_down(input int pair, input bit down, input longint timeout,
                              output longint seen_at);
  logic [15:0] down_mask;
  logic [15:0] dead_mask;
  longint start;
  start = cycle;
  seen_at = -1;
  do begin
    read_link_masks(down_mask, dead_mask);
    if (down_mask[pair] == down) seen_at = cycle;
    else repeat (20) @(posedge clk);
  end while (seen_at < 0 && cycle - start < timeout);
  if (seen_at < 0)
    fail($sformatf("pair %0d never read %s in RAS_LINK_DOWN", pair, down ? "down" : "up"));
endtask

// one LINK_FAIL entry of each listed pair and slot, and no other entry
task automatic check_link_log(input int pairs[$], input int slots[$]);
  int found;
  collect_ras_log();
  foreach (ras_entries[k]) begin
    if (ras_entries[k].kind != RAS_KIND_LINK_FAIL)
      fail($sformatf("RAS log holds an entry of kind %0d source %0d core %0d info %04h",
                     ras_entries[k].kind, ras_entries[k].source, ras_entries[k].core,
                     ras_entries[k].info));
  end
  foreach (pairs[p]) begin
    found = 0;
    foreach (ras_entries[k]) begin
      if (ras_entries[k].kind == RAS_KIND_LINK_FAIL && ras_entries[k].info[15:12] == pairs[p]) begin
        found++;
        if (ras_entries[k].source != RAS_SOURCE_RING ||
            (ras_entries[k].core != pairs[p] && ras_entries[k].core != (pairs[p] + 1) % NUM_CORES))
          fail($sformatf("LINK_FAIL of pair %0d from source %0d core %0d", pairs[p],
                         ras_entries[k].source, ras_entries[k].core));
        if (ras_entries[k].info[7:4] != slots[p] || ras_entries[k].info[3:1] != 0 ||
            ras_entries[k].info[11:10] != 0)
          fail($sformatf("LINK_FAIL of pair %0d has info %04h, expected slot %0d", pairs[p],
                         ras_entries[k].info, slots[p]));
      end
    end
    if (found != 1) fail($sformatf("RAS log holds %0d LINK_FAIL entries of pair %0d", found, pairs[p]));
  end
  if (ras_kind_count(RAS_KIND_LINK_FAIL) != pairs.size())
    fail($sformatf("RAS log holds %0d LINK_FAIL entries, expected %0d",
                   ras_kind_count(RAS_KIND_LINK_FAIL), pairs.size()));
  ras_entries.delete();
endtask

// the one LINK_CRC entry of a clockwise wire held at a bad flit, from the stop that receives
// it, taken out of the entries; the log must not have overflowed
task automatic take_held_crc_entry(input int pair);
  logic [31:0] value;
  int found;
  reg_read(REG_RAS_LOG_COUNT, value);
  if (value[8]) fail("the RAS log overflowed while a wire was held at a bad flit");
  collect_ras_log();
  found = 0;
  for (int k = ras_entries.size() - 1; k >= 0; k--) begin
    if (ras_entries[k].kind == RAS_KIND_LINK_CRC) begin
      found++;
      if (ras_entries[k].source != RAS_SOURCE_RING || ras_entries[k].core != (pair + 1) % NUM_CORES ||
          ras_entries[k].info != 0)
        fail($sformatf("LINK_CRC of pair %0d from source %0d core %0d info %04h", pair,
                       ras_entries[k].source, ras_entries[k].core, ras_entries[k].info));
      ras_entries.delete(k);
    end
  end
  if (found != 1) fail($sformatf("RAS log holds %0d LINK_CRC entries of pair %0d", found, pair));
endtask

task automatic check_no_memory_events();
  logic [31:0] value;
  reg_read(REG_RAS_CORR, value);
  if (value != 0) fail($sformatf("RAS_CORR reads %0d", value));
  reg_read(REG_RAS_UNCORR, value);
  if (value != 0) fail($sformatf("RAS_UNCORR reads %0d", value));
endtask

// a traceback job of several passes on a group starting at core 0
task automatic pass_job(output tb_job_t t, input int mode, input int group_log2,
                        input bit score_only, input int passes);
  int rows;
  rows = passes * (PES_PER_CORE << group_log2) - PES_PER_CORE / 2;
  random_job(t, mode, group_log2, score_only, rows, rows + 100, 128);
endtask

// A pair inside a run is held past the replay failure limit and then released. The run
// fails with LINK_ERROR and logs one LINK_FAIL, and its retry completes bit-exact. A wire held
// at a bad flit adds one LINK_CRC entry.
task automatic link_transient(input int group_log2, input int pair, input bit bad_crc = 0);
  tb_job_t t;
  bit seen;
  longint down_at;
  longint up_at;
  logic [15:0] down_mask;
  logic [15:0] dead_mask;
  int pairs[$];
  int slots[$];

  pass_job(t, 0, group_log2, 0, 3);
  submit(t);
  pending[t.tag].retried = 1;
  wait_row_flit(pair, 100000, seen);
  if (!seen) fail($sformatf("no row flit crossed pair %0d", pair));
  hold_link(pair, 0, bad_crc);
  wait_link_down(pair, 1, 2000, down_at);
  repeat (400) @(posedge clk);
  release_link(pair, 0);
  wait_link_down(pair, 0, 2000, up_at);
  read_link_masks(down_mask, dead_mask);
  if (dead_mask != 0) fail($sformatf("RAS_LINK_DEAD reads %04h after a short fault", dead_mask));
  wait_all(1000000);
  wait_idle(5000);
  if (bad_crc) take_held_crc_entry(pair);
  pairs.push_back(pair);
  slots.push_back(0);
  check_link_log(pairs, slots);
  $display("pair %0d held inside a group of %0d: down seen at %0d, up at %0d", pair,
           1 << group_log2, down_at, up_at);
endtask

// A run fails on one pair and its retry, which avoids that pair, fails on the next one,
// so the job completes LINK_ERROR with retried.
task automatic link_twice();
  tb_job_t t;
  bit seen;
  longint at;
  int pairs[$];
  int slots[$];

  pass_job(t, 1, 1, 0, 3);
  submit(t);
  pending[t.tag].allowed = 1 << STATUS_LINK_ERROR;
  pending[t.tag].retried = 1;
  wait_row_flit(0, 100000, seen);
  hold_link(0, 0);
  wait_link_down(0, 1, 2000, at);

  // the retry's first run that avoids pair 0 starts at core 1
  wait_row_flit(1, 100000, seen);
  if (!seen) fail("the retry sent no row flit over pair 1");
  hold_link(1, 0);
  wait_all(1000000);
  release_link(0, 0);
  release_link(1, 0);
  wait_link_down(0, 0, 2000, at);
  wait_link_down(1, 0, 2000, at);
  wait_idle(5000);
  pairs = '{0, 1};
  slots = '{0, 1};
  check_link_log(pairs, slots);
endtask

task automatic test_link_fail();
  tb_job_t t;
  expect_clean_ras = 0;
  start(5, 5);
  link_transient(1, 0);
  link_transient((NUM_CORES >= 4) ? 2 : 1, 1 % NUM_CORES);
  link_twice();

  // later jobs
  submit_random(plusarg_int("jobs", 6), (NUM_CORES >= 4) ? 2 : 1, 300, 400, 200, 300);
  wait_all(1000000);
  wait_idle(5000);
  collect_ras_log();
  if (ras_entries.size() != 0) fail($sformatf("%0d RAS entries after the faults", ras_entries.size()));
  check_no_memory_events();
endtask

// The transient faults with each wire held at a flit whose CRC is bad, which the receiving
// stop sees on every cycle of the hold
task automatic test_link_fail_crc();
  expect_clean_ras = 0;
  start(5, 5);
  link_transient(1, 0, 1);
  link_transient((NUM_CORES >= 4) ? 2 : 1, 1 % NUM_CORES, 1);
  submit_random(plusarg_int("jobs", 4), (NUM_CORES >= 4) ? 2 : 1, 300, 400, 200, 300);
  wait_all(1000000);
  wait_idle(5000);
  collect_ras_log();
  if (ras_entries.size() != 0) fail($sformatf("%0d RAS entries after the faults", ras_entries.size()));
  check_no_memory_events();
endtask

// A wire held broken for good: the whole-ring run that meets it fails, its retry waits for the
// pair until it is dead and then completes LINK_ERROR. Later jobs avoid the pair, a whole-ring
// job completes NO_CORES until the host clears the pair after the wire is released.
task automatic whole_ring_job(output tb_job_t t);
  pass_job(t, 0, $clog2(NUM_CORES), 1, 3);
endtask

task automatic test_link_dead();
  tb_job_t t;
  bit seen;
  longint down_at;
  longint dead_at;
  longint at;
  logic [15:0] down_mask;
  logic [15:0] dead_mask;
  int pairs[$];
  int slots[$];
  int group_log2;

  expect_clean_ras = 0;
  start(5, 5);
  whole_ring_job(t);
  submit(t);
  pending[t.tag].allowed = 1 << STATUS_LINK_ERROR;
  pending[t.tag].retried = -1;
  wait_row_flit(0, 100000, seen);
  if (!seen) fail("no row flit crossed pair 0");
  hold_link(0, 0);
  wait_link_down(0, 1, 2000, down_at);

  // the dead bound
  dead_at = -1;
  while (dead_at < 0 && cycle - down_at < LINK_DEAD_CYCLES + 2000) begin
    repeat (50) @(posedge clk);
    read_link_masks(down_mask, dead_mask);
    if (!down_mask[0]) fail("pair 0 came up with its wire held");
    if (dead_mask[0]) dead_at = cycle;
    if (dead_mask & ~16'h1) fail($sformatf("RAS_LINK_DEAD reads %04h", dead_mask));
  end
  if (dead_at < 0) fail("pair 0 never became dead");
  else if (dead_at - down_at < LINK_DEAD_CYCLES - 100 || dead_at - down_at > LINK_DEAD_CYCLES + 200)
    fail($sformatf("pair 0 dead %0d cycles after it read down", dead_at - down_at));
  wait_all(100000);
  pairs = '{0};
  slots = '{0};
  check_link_log(pairs, slots);

  // later jobs avoid the pair
  for (int n = 0; n < 6; n++) begin
    group_log2 = n % $clog2(NUM_CORES);
    random_job(t, n % 3, group_log2, n % 2, $urandom_range(50, 3 * (PES_PER_CORE << group_log2)),
               300, 160);
    submit(t);
  end
  whole_ring_job(t);
  t.allowed = 1 << STATUS_NO_CORES;
  submit(t);
  wait_all(1000000);

  // released, the pair comes up and stays dead until cleared
  release_link(0, 0);
  wait_link_down(0, 0, 2000, at);
  read_link_masks(down_mask, dead_mask);
  if (dead_mask != 16'h1) fail($sformatf("RAS_LINK_DEAD reads %04h after the release", dead_mask));
  whole_ring_job(t);
  t.allowed = 1 << STATUS_NO_CORES;
  submit(t);
  wait_all(100000);
  reg_write(REG_RAS_LINK_CLEAR, 32'h1);
  read_link_masks(down_mask, dead_mask);
  if (dead_mask != 0 || down_mask != 0)
    fail($sformatf("RAS_LINK_DOWN %04h and RAS_LINK_DEAD %04h after the clear", down_mask, dead_mask));
  whole_ring_job(t);
  submit(t);
  wait_all(1000000);
  wait_idle(5000);
  collect_ras_log();
  if (ras_entries.size() != 0) fail($sformatf("%0d RAS entries after the clear", ras_entries.size()));
  check_no_memory_events();
  $display("pair 0 dead %0d cycles after it read down", dead_at - down_at);
endtask

// A group of half the ring walks back over several passes while a pair on the other half,
// on the way a wrap handoff would take counter-clockwise across the dateline, is held in both
// directions. No flit leaves the group, so the pair never goes down.
task automatic test_link_outside();
  tb_job_t t;
  int pair;
  logic [15:0] down_mask;
  logic [15:0] dead_mask;
  longint start_cycle;
  expect_clean_ras = 0;
  start(5, 5);
  pair = NUM_CORES / 2 + NUM_CORES / 4 - 1;
  hold_link(pair, 0);
  hold_link(pair, 1);
  for (int n = 0; n < 2; n++) begin
    pass_job(t, 1, $clog2(NUM_CORES) - 1, 0, 3);
    submit(t);
    pending[t.tag].retried = 0;
    start_cycle = cycle;
    while (pending.size() > 0 && cycle - start_cycle < 1000000) begin
      repeat (200) @(posedge clk);
      read_link_masks(down_mask, dead_mask);
      if (down_mask != 0) begin
        fail($sformatf("RAS_LINK_DOWN reads %04h while pair %0d is held outside the group",
                       down_mask, pair));
        break;
      end
    end
    wait_all(1000000);
  end
  release_link(pair, 0);
  release_link(pair, 1);
  wait_idle(5000);
  collect_ras_log();
  if (ras_entries.size() != 0) fail($sformatf("%0d RAS entries", ras_entries.size()));
  check_no_memory_events();
endtask

// bursts of two to five corrupted flits on every wire, with a credit return first in some and
// later in others; the replay recovers every one and every result is bit-exact
task automatic test_link_crc_burst();
  logic [15:0] down_mask;
  logic [15:0] dead_mask;
  int fails;
  logic [31:0] value;
  expect_clean_ras = 0;
  start(5, 5);
  link_burst_permille = plusarg_int("burst_permille", 300);
  for (int batch = 0; batch < 6 && (link_credit_bursts_first < 20 || link_credit_bursts_later < 20);
       batch++) begin
    submit_random(plusarg_int("jobs", 6), (NUM_CORES >= 8) ? 3 : $clog2(NUM_CORES), 400, 500, 200,
                  300);
    wait_all(1000000);
  end
  link_burst_permille = 0;
  wait_idle(3000);
  $display("%0d bursts, a credit return first in %0d and later in %0d", link_bursts,
           link_credit_bursts_first, link_credit_bursts_later);
  if (link_credit_bursts_first < 20 || link_credit_bursts_later < 20)
    fail("too few bursts with a credit return in each place");
  if (link_release_errors != 0) fail("a released wire kept its forced flit");
  read_link_masks(down_mask, dead_mask);
  if (down_mask != 0 || dead_mask != 0)
    fail($sformatf("RAS_LINK_DOWN %04h and RAS_LINK_DEAD %04h", down_mask, dead_mask));

  // the log overflows with CRC events; none of them is a link failure
  fails = 0;
  do begin
    collect_ras_log();
    fails += ras_kind_count(RAS_KIND_LINK_FAIL);
    ras_entries.delete();
    reg_read(REG_RAS_LOG_COUNT, value);
  end while (value[4:0] != 0);
  if (fails != 0) fail($sformatf("%0d LINK_FAIL entries after CRC bursts", fails));
  check_no_memory_events();
endtask

// Flits of a failed run held in stop 1 while the retry of the same slot runs. Pair 1 fails
// inside a whole-ring run, whose retry must wait for it, and comes straight back up. Once the run is stopped, stop 0 injects
// flits of the failed run in place of its idle core, two for core 1, whose deliveries are held,
// and three for core 2 behind them. The retry starts on the same slot with the old flits still
// queued, and after the hold none of them may be written into stop 1's clockwise end.
bit stale_watch = 0;
bit stale_known = 0;
bit stale_stopped = 0;
slot_t stale_slot;
epoch_t stale_epoch;
int stale_entered = 0;
int stale_delivered = 0;
bit retry_started = 0;
slot_t retry_slot;
epoch_t retry_epoch;
flit_hdr_t stale_hdr;
logic [FLIT_PAYLOAD_W-1:0] stale_payload;

// the watch names core 2 modulo the build, so that a build of two cores, which the test
// refuses, still elaborates
`ifndef MSW_GATE_LEVEL
always @(posedge clk) begin
  if (stale_watch && rst_n) begin
    if (!stale_known && u_top.gen_core[1].u_core.link_fail.valid) begin
      stale_known = 1;
      stale_slot  = u_top.gen_core[1].u_core.link_fail.slot;
      stale_epoch = u_top.gen_core[1].u_core.link_fail.epoch;
    end
    // the retry can start a few cycles after the cores stop, so their idle cycle is kept
    if (stale_known && !u_top.job[0].busy && !u_top.job[1].busy && !u_top.job[2 % NUM_CORES].busy)
      stale_stopped = 1;
    if (stale_known && !retry_started && u_top.gen_core[1].u_core.u_ring_stop.run_start) begin
      retry_started = 1;
      retry_slot = u_top.gen_core[1].u_core.u_ring_stop.run_slot;
      retry_epoch = u_top.gen_core[1].u_core.u_ring_stop.run_epoch;
    end
    if (stale_known && u_top.gen_core[1].u_core.u_ring_stop.gen_dir[0].u_tx.written &&
        u_top.gen_core[1].u_core.u_ring_stop.gen_dir[0].u_router.push_hdr.slot == stale_slot &&
        u_top.gen_core[1].u_core.u_ring_stop.gen_dir[0].u_router.push_hdr.epoch == stale_epoch)
      stale_entered++;
    if (stale_known && u_top.gen_core[2 % NUM_CORES].u_core.cw_rx.valid && u_top.gen_core[2 % NUM_CORES].u_core.cw_rx.ready &&
        u_top.gen_core[2 % NUM_CORES].u_core.cw_rx.hdr.slot == stale_slot &&
        u_top.gen_core[2 % NUM_CORES].u_core.cw_rx.hdr.epoch == stale_epoch)
      stale_delivered++;
  end
end
`endif

task automatic inject_stale_flit(input int dest, input int serial, output bit sent);
  refuse_on_netlist();
  sent = 0;
`ifndef MSW_GATE_LEVEL
  stale_hdr = '{
      ftype: FLIT_ROW,
      vc: 1'b0,
      dest: core_id_t'(dest),
      slot: stale_slot,
      epoch: stale_epoch
  };
  stale_payload = FLIT_PAYLOAD_W'(serial);
  @(negedge clk);
  force u_top.gen_core[0].u_core.cw_tx.hdr = stale_hdr;
  force u_top.gen_core[0].u_core.cw_tx.payload = stale_payload;
  force u_top.gen_core[0].u_core.cw_tx.valid = 1'b1;
  for (int k = 0; k < 100 && !sent; k++) begin
    @(posedge clk);
    sent = u_top.gen_core[0].u_core.cw_tx.ready;
  end
  @(negedge clk);
  release u_top.gen_core[0].u_core.cw_tx.valid;
  release u_top.gen_core[0].u_core.cw_tx.hdr;
  release u_top.gen_core[0].u_core.cw_tx.payload;
`endif
endtask

// nothing in flight from stop 0 to stop 1 and nothing waiting at stop 1 for its core
`ifndef MSW_GATE_LEVEL
function automatic bit stop_one_drained();
  return u_top.gen_core[0].u_core.u_ring_stop.gen_dir[0].u_tx.outstanding == 0 &&
      u_top.gen_core[1].u_core.u_ring_stop.gen_dir[0].u_rx.fifo_level[0] == 0 &&
      u_top.gen_core[1].u_core.u_ring_stop.gen_dir[0].u_rx.fifo_level[1] == 0 &&
      !u_top.gen_core[1].u_core.cw_rx.valid;
endfunction
`endif

task automatic test_link_queued();
  tb_job_t t;
  bit seen;
  bit sent;
  int queued;
  longint start_cycle;
  int pairs[$];
  int slots[$];

  refuse_on_netlist();
  if (NUM_CORES < 4) fail("the case needs at least four cores");
  expect_clean_ras = 0;
  start(5, 5);
  pass_job(t, 0, $clog2(NUM_CORES), 0, 2);
  submit(t);
  pending[t.tag].retried = 1;
  wait_row_flit(1, 100000, seen);
  if (!seen) fail("no row flit crossed pair 1");
`ifndef MSW_GATE_LEVEL
  stale_watch = 1;
  hold_link(1, 0);
  start_cycle = cycle;
  while (!stale_known && cycle - start_cycle < 5000) @(posedge clk);
  if (!stale_known) fail("stop 1 reported no link failure");
  release_link(1, 0);
  start_cycle = cycle;
  while (u_top.pair_down[1] && cycle - start_cycle < 2000) @(posedge clk);
  if (u_top.pair_down[1]) fail("pair 1 did not come up");

  // The deliveries are held only once the failed run's cores have stopped and core 1 has taken
  // what the run left at stop 1. Row flits that core 0 sent while pair 1 was held or down can
  // still wait there, and with the deliveries held they take the room of the old flits, so stop 0
  // never gets the credit for the last of them.
  start_cycle = cycle;
  while (!(stale_stopped && stop_one_drained()) && cycle - start_cycle < 20000) @(posedge clk);
  if (!stale_stopped) fail("the failed run's cores did not stop");
  else if (!stop_one_drained()) fail("stop 1 kept flits of the failed run for core 1");
  @(negedge clk);
  force u_top.gen_core[1].u_core.cw_rx.ready = 1'b0;
  for (int n = 0; n < 5; n++) begin
    if (u_top.gen_core[0].u_core.cw_tx.valid) fail("core 0 sent before the old flits were in");
    inject_stale_flit((n < 2) ? 1 : 2, n, sent);
    if (!sent) fail("stop 0 took no old flit");
  end

  // the retry runs on the same slot while the old flits wait
  start_cycle = cycle;
  while (!retry_started && cycle - start_cycle < 20000) @(posedge clk);
  if (!retry_started) fail("the retry did not start at core 1");
  else if (retry_slot != stale_slot || retry_epoch == stale_epoch)
    fail($sformatf("core 1 started slot %0d epoch %0d after slot %0d epoch %0d failed", retry_slot,
                   retry_epoch, stale_slot, stale_epoch));
  repeat (300) @(posedge clk);
  queued = u_top.gen_core[1].u_core.u_ring_stop.gen_dir[0].u_rx.fifo_level[0];
  if (queued < 4) fail($sformatf("%0d flits wait in stop 1 while the retry runs", queued));
  @(negedge clk);
  release u_top.gen_core[1].u_core.cw_rx.ready;
`endif

  wait_all(1000000);
  wait_idle(5000);
  stale_watch = 0;
  pairs.push_back(1);
  slots.push_back(0);
  check_link_log(pairs, slots);
  if (stale_entered != 0)
    fail($sformatf("%0d flits of the failed run entered pair 1 after it came up", stale_entered));
  if (stale_delivered != 0)
    fail($sformatf("core 2 was handed %0d flits of the failed run", stale_delivered));
  check_no_memory_events();
  $display("slot %0d epoch %0d failed on pair 1, its retry ran as epoch %0d with %0d flits waiting in stop 1, %0d flits of the failed run entered the pair",
           stale_slot, stale_epoch, retry_epoch, queued, stale_entered);
endtask

`MSW_TOP_TEST("link_queued", test_link_queued())
`MSW_TOP_TEST("link_fail", test_link_fail())
`MSW_TOP_TEST("link_fail_crc", test_link_fail_crc())
`MSW_TOP_TEST("link_dead", test_link_dead())
`MSW_TOP_TEST("link_outside", test_link_outside())
`MSW_TOP_TEST("link_crc_burst", test_link_crc_burst())
