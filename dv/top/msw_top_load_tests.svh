// scoring of both tests
function automatic void load_scoring(inout tb_job_t t, input int gap_open);
  t.job.gap_open   = gap_open;
  t.job.gap_extend = 1;
  for (int q = 0; q < 5; q++) begin
    for (int s = 0; s < 5; s++) begin
      if (q == 4 || s == 4) t.job.matrix[q*5+s] = -1;
      else t.job.matrix[q*5+s] = (q == s) ? 2 : -4;
    end
  end
endfunction

// TB_OVERFLOW is taken out of the allowed outcomes when every step of every pass fits the store
// at 4 bits a pointer, because no pointer code can then run out of room.
function automatic void load_strict(inout tb_job_t t);
  longint steps;
  steps = plan_passes(t) * (plan_period(t) + 2 * PES_PER_CORE);
  if (steps * PES_PER_CORE * 4 <= longint'(TB_STORE_KIB) * 8192)
    t.allowed &= ~(32'(1) << STATUS_TB_OVERFLOW);
endfunction

function automatic string load_buffer_name(input longint unsigned addr, input tb_job_t jobs[$]);
  longint unsigned query_last;
  longint unsigned target_last;
  foreach (jobs[k]) begin
    query_last  = jobs[k].query_addr + (jobs[k].job.query.size() + 1) / 2 - 1;
    target_last = jobs[k].target_addr + (jobs[k].job.target.size() + 1) / 2 - 1;
    if (addr + 31 >= jobs[k].query_addr && addr <= query_last)
      return $sformatf("query of %08h", jobs[k].tag);
    if (addr + 31 >= jobs[k].target_addr && addr <= target_last)
      return $sformatf("target of %08h", jobs[k].tag);
    if (addr + 31 >= jobs[k].cigar_addr && addr <= jobs[k].cigar_addr + 4 * jobs[k].cigar_cap - 1)
      return $sformatf("CIGAR of %08h", jobs[k].tag);
  end
  if (addr >= DQ_BASE && addr < DQ_BASE + (64 << dq_log2)) return "descriptor ring";
  if (addr >= CQ_BASE && addr < CQ_BASE + (32 << cq_log2)) return "completion ring";
  return "unknown buffer";
endfunction

// transfers that the memory holds open now
function automatic string load_open_transfers(input tb_job_t jobs[$]);
  string text;
  text = "";
  foreach (u_mem.reads[k])
    text = {text, $sformatf("\n  read id %0d at 0x%0h (%s), %0d of %0d beats returned%s",
                            u_mem.reads[k].id, u_mem.reads[k].addr,
                            load_buffer_name(u_mem.reads[k].addr, jobs), u_mem.reads[k].beat,
                            u_mem.reads[k].beats, u_mem.reads[k].held ? ", held" : "")};
  foreach (u_mem.writes[k])
    text = {text, $sformatf("\n  write id %0d at 0x%0h (%s), %0d of %0d beats received",
                            u_mem.writes[k].id, u_mem.writes[k].addr,
                            load_buffer_name(u_mem.writes[k].addr, jobs), u_mem.writes[k].beat,
                            u_mem.writes[k].beats)};
  foreach (u_mem.responses[k])
    text = {text, $sformatf("\n  B response id %0d not yet taken", u_mem.responses[k].id)};
  if (text == "") text = " none";
  return text;
endfunction

task automatic load_state(output string text);
  logic [31:0] status;
  logic [31:0] head;
  logic [31:0] tail;
  reg_read(REG_STATUS, status);
  reg_read(REG_DQ_HEAD, head);
  reg_read(REG_CQ_TAIL, tail);
  text = $sformatf("STATUS %08h, DQ_HEAD %0d, CQ_TAIL %0d", status, head[15:0], tail[15:0]);
endtask

task automatic load_registers();
  reg_write(REG_WDOG_SCALE, 7);
  reg_write(REG_WDOG_LATENCY, 32'hFFFF);
endtask

// A case may be submitted while the shared buffer is still filled after reset. Its bound leaves
// room for the fill, which the specification allows to overlap the first fetches.
task automatic load_start(input bit one_core);
  stop_monitor();
  pending.delete();
  start(6, 6);
  if (one_core) fault_cores(1);
endtask

// reads and completion writes at the memory port

typedef struct {
  longint unsigned addr;
  int beats;
  int id;
  longint issued;
  longint returned;
} load_read_t;

typedef struct {
  int unsigned tag;
  longint written;
} load_cpl_write_t;

bit load_watch = 0;
load_read_t load_reads[$];
load_cpl_write_t load_cpl_writes[$];
longint unsigned load_aw_addr[$];
int load_aw_beats[$];
logic [255:0] load_w_data[$];
int load_w_beat = 0;

// the writes are paired only while a round watches, so other tests carry no queue of their beats
always @(posedge clk) begin
  bit found;
  if (!rst_n || !load_watch) begin
    load_aw_addr.delete();
    load_aw_beats.delete();
    load_w_data.delete();
    load_w_beat = 0;
  end else begin
    if (m_axi_arvalid && m_axi_arready)
      load_reads.push_back('{m_axi_araddr, int'(m_axi_arlen) + 1, int'(m_axi_arid), cycle, -1});

    // the beats of one ID return in order
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
      found = 0;
      for (int k = 0; k < load_reads.size() && !found; k++) begin
        if (load_reads[k].id == int'(m_axi_rid) && load_reads[k].returned < 0) begin
          load_reads[k].returned = cycle;
          found = 1;
        end
      end
    end

    // W beats follow the order of their AW, which may come later
    if (m_axi_awvalid && m_axi_awready) begin
      load_aw_addr.push_back(m_axi_awaddr);
      load_aw_beats.push_back(int'(m_axi_awlen) + 1);
    end
    if (m_axi_wvalid && m_axi_wready) load_w_data.push_back(m_axi_wdata);
    while (load_aw_addr.size() > 0 && load_w_data.size() > 0) begin
      if (load_aw_addr[0] >= CQ_BASE && load_aw_addr[0] < CQ_BASE + (32 << cq_log2))
        load_cpl_writes.push_back('{load_w_data[0][31:0], cycle});
      void'(load_w_data.pop_front());
      load_w_beat++;
      if (load_w_beat == load_aw_beats[0]) begin
        void'(load_aw_addr.pop_front());
        void'(load_aw_beats.pop_front());
        load_w_beat = 0;
      end
    end
  end
end

// a two- or three-pass job whose band starts far left of its window

task automatic load_case(input int mode, input int query_len, input int band_lo, inout int run,
                         inout int left_out);
  localparam int TARGET_LEN = 100;
  localparam int WIDTH = 1024;
  tb_job_t t;
  tb_job_t jobs[$];
  byte unsigned query[$];
  byte unsigned target[$];
  longint budget;
  longint submitted;
  string state;

  random_bases(query_len, query);
  random_bases(TARGET_LEN, target);
  t = new_job(mode, 0, 0, query, target, band_lo, WIDTH);
  load_scoring(t, 11);
  if (ref_job_invalid(t.job, 0)) begin
    $display("left out, invalid: %s", describe(t));
    left_out++;
    return;
  end
  place_job(t, 100);
  load_strict(t);
  run++;

  // a pass of this band lasts about W cycles, and the bound allows twice the whole job
  budget = 2 * (plan_passes(t) * WIDTH + query_len + TARGET_LEN) + 2000;
  $display("case %s, %0d passes, bound %0d cycles: %s", describe(t), plan_passes(t), budget,
           ref_result_string(t.expected));
  submitted = cycle;
  submit(t);
  while (pending.exists(t.tag) && cycle - submitted < budget) @(posedge clk);

  if (pending.exists(t.tag)) begin
    jobs.push_back(t);
    load_state(state);
    fail($sformatf("%s: no completion %0d cycles after submission, %s, open transfers:%s",
                   describe(t), budget, state, load_open_transfers(jobs)));
    load_start(0);
    load_registers();
  end else begin
    $display("completed %0d cycles after submission", last_completion_cycle - submitted);
  end
endtask

task automatic test_load_once();
  int two_pass;
  int three_pass;
  int modes[3];
  int offsets[3];
  int run;
  int left_out;

  modes = '{REF_MODE_LOCAL, REF_MODE_GLOBAL, REF_MODE_SEMI};
  offsets = '{-700, -300, -1000};
  two_pass = PES_PER_CORE + 4;
  three_pass = (PES_PER_CORE <= 16) ? 40 : 2 * PES_PER_CORE + 12;
  run = 0;
  left_out = 0;

  load_start(0);
  load_registers();

  // three passes at the two outer offsets only, to keep the run short at the default build
  load_case(REF_MODE_LOCAL, two_pass, -700, run, left_out);
  foreach (offsets[o]) begin
    foreach (modes[m]) begin
      if (!(o == 0 && m == 0)) load_case(modes[m], two_pass, offsets[o], run, left_out);
      if (offsets[o] != -300) load_case(modes[m], three_pass, offsets[o], run, left_out);
    end
  end
  $display("%0d cases run, %0d left out as invalid", run, left_out);
endtask

// late target beats of a committed job and the next job of its slot

// A job whose query is its own target from base `first` on, at band step 8.
task automatic load_own_target(output tb_job_t t, input int mode, input bit score_only,
                               input int query_len, input int first);
  byte unsigned query[$];
  byte unsigned target[$];
  random_bases(32768, target);
  for (int k = 0; k < query_len; k++) query.push_back(target[first+k]);
  t = new_job(mode, 0, score_only, query, target, first - 8, 16);
  load_scoring(t, 4);
  place_job(t, 100);
  load_strict(t);
endtask

function automatic bit load_in_window(input load_read_t r, input tb_job_t t);
  return r.addr + 32 * r.beats - 1 >= t.target_addr &&
      r.addr <= t.target_addr + (t.job.target.size() + 1) / 2 - 1;
endfunction

function automatic bit load_in_run(input load_read_t r, input tb_job_t t);
  longint unsigned last;
  last = r.addr + 32 * r.beats - 1;
  if (load_in_window(r, t)) return 1;
  return last >= t.query_addr && r.addr <= t.query_addr + (t.job.query.size() + 1) / 2 - 1;
endfunction

task automatic load_round(input string name, input int first_mode, input bit first_score_only,
                          input int second_len);
  tb_job_t first;
  tb_job_t second;
  tb_job_t jobs[$];
  longint written;
  longint last_return;
  int total;
  int open;
  int late;
  string open_list;
  string state;
  int done;
  longint start_cycle;
  logic [31:0] status;

  load_own_target(first, first_mode, first_score_only, 100, 5);
  load_own_target(second, REF_MODE_LOCAL, 0, second_len, 32765 - second_len);
  jobs.push_back(first);
  jobs.push_back(second);
  $display("round %s: X %s: %s", name, describe(first), ref_result_string(first.expected));
  $display("round %s: Y %s: %s", name, describe(second), ref_result_string(second.expected));

  load_reads.delete();
  load_cpl_writes.delete();
  load_watch = 1;
  done = completed;
  queue_job(first);
  queue_job(second);
  ring_tail();
  wait_all(400000);
  repeat (100) @(posedge clk);
  load_watch = 0;

  written = -1;
  foreach (load_cpl_writes[k])
    if (load_cpl_writes[k].tag == first.tag && written < 0) written = load_cpl_writes[k].written;
  if (written < 0) begin
    load_state(state);
    fail($sformatf("round %s: no completion write of X seen, %s, open transfers:%s", name, state,
                   load_open_transfers(jobs)));
    load_start(1);
    return;
  end

  // reads of X's query and window, open at its completion write or issued after it
  total = 0;
  open = 0;
  late = 0;
  last_return = -1;
  open_list = "";
  foreach (load_reads[k]) begin
    if (!load_in_run(load_reads[k], first)) continue;
    total++;
    if (load_reads[k].returned > last_return) last_return = load_reads[k].returned;
    if (load_reads[k].issued < written &&
        (load_reads[k].returned < 0 || load_reads[k].returned >= written)) begin
      open++;
      open_list = {open_list, $sformatf(" 0x%0h (%0d beats, issued %0d, returned %0d)",
                                        load_reads[k].addr, load_reads[k].beats,
                                        load_reads[k].issued, load_reads[k].returned)};
    end
    if (load_reads[k].issued >= written && load_in_window(load_reads[k], first)) late++;
  end
  $display("%s", $sformatf({"round %s: X's completion written at cycle %0d, %0d reads of its ",
                            "run, last returned at %0d, %0d open at the write, %0d of its ",
                            "window issued after it"}, name, written, total, last_return, open,
                           late));
  if (open != 0)
    fail($sformatf("round %s: X's completion written with %0d reads of its run open:%s", name,
                   open, open_list));
  if (late != 0)
    fail($sformatf("round %s: %0d reads of X's window issued after its completion write", name,
                   late));
  if (completed - done < 2) begin
    load_start(1);
    return;
  end

  // both completions are published, so the subsystem must become idle
  start_cycle = cycle;
  do begin
    repeat (20) @(posedge clk);
    reg_read(REG_STATUS, status);
  end while (!status[0] && cycle - start_cycle < 20000);
  if (!status[0]) begin
    load_state(state);
    fail($sformatf({"round %s: STATUS.idle stays 0 for 20000 cycles after both completions, ",
                    "%s, open transfers:%s"}, name, state, load_open_transfers(jobs)));
    load_start(1);
  end
endtask

task automatic test_late_beats();
  load_start(1);
  u_mem.latency_min = 50;
  u_mem.latency_max = 100;
  u_mem.ready_permille = 0;
  u_mem.valid_gap_permille = 750;

  load_round("semi-global", REF_MODE_SEMI, 0, 100);
  load_round("score-only", REF_MODE_SEMI, 1, 100);
  load_round("local", REF_MODE_LOCAL, 0, 100);
  load_round("two-pass Y", REF_MODE_SEMI, 0, 2 * PES_PER_CORE - 8);
endtask

`MSW_TOP_TEST("load_once", test_load_once())
`MSW_TOP_TEST("late_beats", test_late_beats())
