process monitor_process;

task automatic start_monitor();
  fork
    begin
      monitor_process = process::self();
      monitor_loop();
    end
  join_none
  #0;
endtask

task automatic stop_monitor();
  if (monitor_process != null) monitor_process.kill();
  monitor_process = null;
endtask

task automatic start(input int dq_size_log2, input int cq_size_log2);
  apply_reset(8);
  setup_rings(dq_size_log2, cq_size_log2);
  monitor_on = 1;
  start_monitor();
endtask

function automatic int plusarg_int(input string name, input int default_value);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return default_value;
endfunction

function automatic void bases_of(input string text, output byte unsigned bases[$]);
  bases.delete();
  foreach (text[k]) begin
    case (text[k])
      "A": bases.push_back(0);
      "C": bases.push_back(1);
      "G": bases.push_back(2);
      "T": bases.push_back(3);
      default: bases.push_back(4);
    endcase
  end
endfunction

function automatic void random_bases(input int length, output byte unsigned bases[$]);
  bases.delete();
  repeat (length) bases.push_back(byte'($urandom_range(0, 3)));
endfunction

task automatic set_random_traffic(input int latency_max, input int permille);
  u_mem.latency_min = 1;
  u_mem.latency_max = latency_max;
  u_mem.ready_permille = permille;
  u_mem.valid_gap_permille = permille;
  u_mem.interleave = 1;
endtask

task automatic submit_random(input int count, input int max_group_log2, input int max_rows,
                             input int max_cols, input int max_width, input int score_only_permille);
  tb_job_t t;
  int rows;
  int cols;
  for (int n = 0; n < count; n++) begin
    rows = $urandom_range(1, max_rows);
    cols = $urandom_range(1, max_cols);
    random_job(t, $urandom_range(0, 2), $urandom_range(0, max_group_log2),
               $urandom_range(0, 999) < score_only_permille, rows, cols, max_width);
    submit(t);
  end
endtask

// registers after reset

task automatic test_regs();
  logic [31:0] value;

  // an access in the first cycle after reset, its valid shown at the edge that releases reset
  rst_n <= 0;
  repeat (6) @(posedge clk);
  rst_n <= 1;
  fork
    reg_read(REG_ID, value);
    reg_write(REG_IRQ_ENABLE, 32'h15);
  join
  if (value !== MSW_ID) fail($sformatf("ID in the first cycle after reset reads %08h", value));
  reg_expect(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h15, "IRQ_ENABLE after a first-cycle write");

  apply_reset(3);
  reg_expect(REG_ID, 32'hFFFF_FFFF, MSW_ID, "ID");
  reg_expect(REG_VERSION, 32'hFFFF_FFFF, MSW_VERSION, "VERSION");
  reg_expect(REG_BUILD, 32'hFFFF_FFFF, {8'd0, 8'(TB_STORE_KIB), 8'(PES_PER_CORE), 8'(NUM_CORES)},
             "BUILD");
  reg_expect(REG_CTRL, 32'hFFFF_FFFF, 0, "CTRL");
  reg_expect(REG_STATUS, 32'hFFFF_FFFF, 1, "STATUS");
  reg_expect(REG_DQ_HEAD, 32'hFFFF_FFFF, 0, "DQ_HEAD");
  reg_expect(REG_CQ_TAIL, 32'hFFFF_FFFF, 0, "CQ_TAIL");
  reg_expect(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 0, "IRQ_ENABLE after reset");
  reg_expect(REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, "IRQ_STATUS");
  reg_expect(REG_WDOG_SCALE, 32'hFFFF_FFFF, 2, "WDOG_SCALE");
  reg_expect(REG_WDOG_LATENCY, 32'hFFFF_FFFF, 512, "WDOG_LATENCY");
  reg_expect(REG_RAS_CORR_THRESH, 32'hFFFF_FFFF, 32'hFFFF, "RAS_CORR_THRESH");
  reg_expect(REG_RAS_LOG_COUNT, 32'hFFFF_FFFF, 0, "RAS_LOG_COUNT");
  reg_expect(REG_PERF_JOBS, 32'hFFFF_FFFF, 0, "PERF_JOBS");

  // read-write fields
  reg_write(REG_DQ_BASE_LO, 32'hFFFF_FFFF);
  reg_expect(REG_DQ_BASE_LO, 32'hFFFF_FFFF, 32'hFFFF_FFC0, "DQ_BASE_LO");
  reg_write(REG_CQ_BASE_LO, 32'hFFFF_FFFF);
  reg_expect(REG_CQ_BASE_LO, 32'hFFFF_FFFF, 32'hFFFF_FFE0, "CQ_BASE_LO");
  reg_write(REG_DQ_BASE_HI, 32'h1234_5678);
  reg_expect(REG_DQ_BASE_HI, 32'hFFFF_FFFF, 32'h1234_5678, "DQ_BASE_HI");
  reg_write(REG_DQ_SIZE_LOG2, 32'hFFFF_FFFF);
  reg_expect(REG_DQ_SIZE_LOG2, 32'hFFFF_FFFF, 32'h1F, "DQ_SIZE_LOG2");
  reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  reg_expect(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h1F, "IRQ_ENABLE");
  reg_write(REG_WDOG_SCALE, 32'hFFFF_FFFF);
  reg_expect(REG_WDOG_SCALE, 32'hFFFF_FFFF, 7, "WDOG_SCALE");
  reg_write(REG_WDOG_LATENCY, 32'hFFFF_FFFF);
  reg_expect(REG_WDOG_LATENCY, 32'hFFFF_FFFF, 32'hFFFF, "WDOG_LATENCY");

  // read-only, write-only and unmapped addresses
  reg_write(REG_ID, 0);
  reg_expect(REG_ID, 32'hFFFF_FFFF, MSW_ID, "ID after a write");
  reg_write(REG_DQ_HEAD, 32'h55);
  reg_expect(REG_DQ_HEAD, 32'hFFFF_FFFF, 0, "DQ_HEAD after a write");
  reg_expect(REG_ABORT, 32'hFFFF_FFFF, 0, "ABORT");
  reg_expect(REG_ABORT_ALL, 32'hFFFF_FFFF, 0, "ABORT_ALL");
  reg_expect(REG_RAS_LOG_POP, 32'hFFFF_FFFF, 0, "RAS_LOG_POP");
  reg_write(12'h100, 32'hFFFF_FFFF);
  reg_expect(12'h100, 32'hFFFF_FFFF, 0, "unmapped 0x100");
  reg_expect(12'hFFC, 32'hFFFF_FFFF, 0, "unmapped 0xFFC");
  reg_write(REG_PERF_CTRL, 32'h3);
  reg_expect(REG_PERF_CTRL, 32'h2, 0, "PERF_CTRL.clear");
  reg_write(REG_IRQ_STATUS, 32'h1F);
  reg_expect(REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, "IRQ_STATUS after a clear");
  if (irq !== 1'b0) fail("irq set with no event");
endtask

// one job, then several, on a two-core group

task automatic test_smoke();
  tb_job_t t;
  start(6, 6);
  random_job(t, 0, 1, 0, 100, 150, 64);
  submit(t);
  wait_all(100000);
  wait_idle(2000);
endtask

task automatic test_two_core();
  tb_job_t t;
  start(6, 6);
  for (int n = 0; n < plusarg_int("jobs", 8); n++) begin
    random_job(t, n % 3, 1, n % 4 == 3, $urandom_range(20, 300), $urandom_range(20, 400), 200);
    submit(t);
  end
  wait_all(400000);
  wait_idle(2000);
endtask

task automatic test_one_core();
  tb_job_t t;
  start(5, 5);
  for (int n = 0; n < plusarg_int("jobs", 12); n++) begin
    random_job(t, n % 3, 0, n % 5 == 4, $urandom_range(20, 200), $urandom_range(20, 300), 160);
    queue_job(t);
  end
  ring_tail();
  wait_all(400000);
  wait_idle(2000);
endtask

task automatic test_groups();
  tb_job_t t;
  start(6, 6);
  for (int g = 0; g <= 4; g++) begin
    for (int n = 0; n < 2; n++) begin
      random_job(t, (g + n) % 3, g, n == 1, $urandom_range(1, 2 * PES_PER_CORE << g),
                 $urandom_range(40, 300), 96);
      submit(t);
    end
  end
  wait_all(600000);
  wait_idle(2000);
endtask

task automatic test_modes();
  tb_job_t t;
  start(6, 6);
  for (int mode = 0; mode < 3; mode++) begin
    for (int g = 0; g < 2; g++) begin
      for (int score_only = 0; score_only < 2; score_only++) begin
        random_job(t, mode, g, score_only, 3 * PES_PER_CORE + 7, 250, 128);
        submit(t);
      end
    end
  end
  wait_all(600000);
  wait_idle(2000);
endtask

task automatic test_random();
  start(5, 4);
  set_random_traffic(80, 150);
  u_host.stall_permille = 300;
  submit_random(plusarg_int("jobs", 24), 2, 260, 400, 300, 200);
  wait_all(1000000);
  wait_idle(5000);
endtask

// directed corner cases

task automatic corner_job(input string query, input string target, input int mode,
                          input int group_log2, input int band_lo, input int band_width,
                          output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  bases_of(query, q);
  bases_of(target, s);
  t = new_job(mode, group_log2, 0, q, s, band_lo, band_width);
endtask

task automatic test_corner();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  string text;
  start(6, 6);

  // column -1 and row -1 starts
  corner_job("CA", "AG", 0, 0, -2, 4, t);
  place_job(t, -1);
  submit(t);
  corner_job("ACGT", "CGT", 1, 1, -1, 3, t);
  place_job(t, -1);
  submit(t);
  corner_job("CGT", "ACGT", 1, 0, 0, 2, t);
  place_job(t, -1);
  submit(t);
  corner_job("ACG", "TTACGTT", 2, 0, 0, 5, t);
  place_job(t, -1);
  submit(t);

  // all-N local query, with and without traceback
  text = "";
  repeat (2 * PES_PER_CORE + 3) text = {text, "N"};
  random_bases(300, s);
  bases_of(text, q);
  t = new_job(0, 1, 0, q, s, -20, 200);
  place_job(t, -1);
  submit(t);
  t = new_job(0, 0, 1, q, s, -20, 200);
  place_job(t, -1);
  submit(t);

  // a run of N in the target, which is stored with the codes 4 to 15, in columns that the
  // rows load as their band's new edge
  random_bases(3 * PES_PER_CORE, q);
  s = q;
  for (int k = PES_PER_CORE + 32; k < PES_PER_CORE + 56; k++) s[k] = 4;
  t = new_job(0, 0, 0, q, s, -20, 64);
  place_job(t, -1);
  submit(t);

  // optimum on the left and right band edges
  random_bases(400, s);
  q = s[37:37+3*PES_PER_CORE];
  t = new_job(0, 0, 0, q, s, 37, 64);
  place_job(t, -1);
  submit(t);
  t = new_job(2, 1, 0, q, s, 37 - 63, 64);
  place_job(t, -1);
  submit(t);

  // optimum in the last row of a pass, which is the spill row
  random_bases(500, s);
  q = s[10:10+PES_PER_CORE-1];
  repeat (PES_PER_CORE + 20) q.push_back(byte'($urandom_range(0, 3)));
  t = new_job(0, 0, 0, q, s, 0, 96);
  place_job(t, -1);
  submit(t);
  q = s[10:10+2*PES_PER_CORE-1];
  repeat (2 * PES_PER_CORE + 20) q.push_back(byte'($urandom_range(0, 3)));
  t = new_job(0, 1, 0, q, s, 0, 96);
  place_job(t, -1);
  submit(t);

  // global job at the saturation floor across pass wraps
  random_bases(2 * PES_PER_CORE + 40, q);
  random_bases(2300, s);
  t = new_job(1, 0, 0, q, s, 2300 - q.size() - 2047, 2048);
  t.job.gap_open = 255;
  t.job.gap_extend = 255;
  place_job(t, -1);
  submit(t);

  // CIGAR longer than its buffer
  random_bases(200, s);
  q.delete();
  for (int k = 0; k < 150; k++) if (k % 10 != 5) q.push_back(s[k]);
  t = new_job(1, 0, 0, q, s, -10, 80);
  place_job(t, 6);
  submit(t);

  // invalid descriptors
  random_bases(100, q);
  random_bases(120, s);
  t = new_job(3, 0, 0, q, s, 0, 64);
  place_job(t, -1);
  submit(t);
  t = new_job(0, 0, 0, q, s, 0, 0);
  place_job(t, -1);
  submit(t);
  t = new_job(0, 0, 0, q, s, 0, 2049);
  place_job(t, -1);
  submit(t);
  t = new_job(0, 5, 0, q, s, 0, 64);
  place_job(t, -1);
  submit(t);
  t = new_job(1, 0, 0, q, s, 0, 10);
  place_job(t, -1);
  submit(t);
  t = new_job(2, 0, 0, q, s, 200, 10);
  place_job(t, -1);
  submit(t);
  t = new_job(0, 0, 0, q, s, -300, 10);
  place_job(t, -1);
  submit(t);
  t = new_job(0, 0, 0, q, s, 0, 64);
  place_job(t, -1);
  t.cigar_addr += 2;
  plan_job(t);
  submit(t);
  q.delete();
  t = new_job(0, 0, 0, q, s, 0, 64);
  place_job(t, -1);
  submit(t);
  wait_all(600000);

  // no healthy run long enough
  reg_write(REG_RAS_ISOLATE, 32'h1 << (NUM_CORES / 2));
  isolated_cores = 16'h1 << (NUM_CORES / 2);
  repeat (50) @(posedge clk);
  reg_expect(REG_RAS_ISOLATED, 32'hFFFF, isolated_cores, "RAS_ISOLATED");
  random_job(t, 0, $clog2(NUM_CORES), 0, 60, 80, 40);
  submit(t);
  random_job(t, 0, $clog2(NUM_CORES) - 1, 0, 60, 80, 40);
  submit(t);
  wait_all(300000);
  reg_write(REG_RAS_ISOLATE, 0);
  isolated_cores = 0;
  repeat (50) @(posedge clk);
  reg_expect(REG_RAS_ISOLATED, 32'hFFFF, 0, "RAS_ISOLATED after restore");
  wait_idle(2000);
endtask

// spill wrap with the buffer busy and memory slow

task automatic test_spill_stall();
  tb_job_t t;
  start(6, 6);
  set_random_traffic(120, 200);
  for (int n = 0; n < 3; n++) begin
    random_job(t, n, 1, 0, 5 * 2 * PES_PER_CORE + 11, 700, 256);
    t.job.band_width = 256;
    plan_job(t);
    queue_job(t);
  end
  for (int n = 0; n < NUM_CORES - 6; n++) begin
    random_job(t, n % 3, 0, 1, 60, 4000, 64);
    queue_job(t);
  end
  ring_tail();
  wait_all(1000000);
  wait_idle(5000);
endtask

task automatic test_query_latency();
  tb_job_t t;
  start(5, 5);
  set_random_traffic(300, 300);
  for (int n = 0; n < 4; n++) begin
    random_job(t, n % 3, n % 2, n == 3, 12 * PES_PER_CORE + 5, 12 * PES_PER_CORE + 100, 96);
    queue_job(t);
  end
  ring_tail();
  wait_all(1500000);
  wait_idle(5000);
endtask

// error responses

task automatic test_err_desc();
  tb_job_t t;
  logic [31:0] value;
  expect_clean_ras = 0;
  for (int pass = 0; pass < 2; pass++) begin
    logic [1:0] resp;
    resp = pass == 0 ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    start(4, 4);
    u_mem.errors_by_range.delete();
    u_mem.add_error(DQ_BASE + 64 * 2, DQ_BASE + 64 * 2 + 63, 0, resp, 1);
    for (int n = 0; n < 4; n++) begin
      random_job(t, n % 3, 0, 0, 60, 90, 48);
      queue_job(t);
    end
    ring_tail();
    repeat (3000) @(posedge clk);
    if (!irq_seen[IRQ_DQ_ERROR]) fail("no dq_error interrupt");
    reg_read(REG_STATUS, value);
    if (!value[2]) fail("STATUS.dq_error not set");

    reg_read(REG_DQ_ERROR, value);
    if (value[2:0] != {resp, 1'b1} || value[31:16] != 2)
      fail($sformatf("DQ_ERROR reads %08h after a failed read of entry 2", value));
    reg_expect(REG_DQ_HEAD, 32'hFFFF, 2, "DQ_HEAD at the failed entry");
    if (pending.size() != 2)
      fail($sformatf("%0d jobs pending with DQ_ERROR at entry 2, expected 2", pending.size()));
    reg_write(REG_DQ_ERROR, 1);
    wait_all(200000);
    reg_expect(REG_DQ_ERROR, 32'h1, 0, "DQ_ERROR after the clear");
    wait_idle(2000);
    irq_seen = 0;
    stop_monitor();
  end
endtask

task automatic test_err_seq();
  tb_job_t t;
  expect_clean_ras = 0;
  start(5, 5);
  u_mem.latency_max = 40;

  // one failure, then a good retry
  random_job(t, 0, 0, 0, 80, 150, 64);
  u_mem.add_error(t.target_addr, t.target_addr, 0, AXI_RESP_SLVERR, 1);
  submit(t);
  pending[t.tag].retried = 1;

  // two failures
  random_job(t, 1, 1, 0, 80, 150, 64);
  u_mem.add_error(t.query_addr, t.query_addr, 0, AXI_RESP_SLVERR, -1);
  submit(t);
  pending[t.tag].allowed = 1 << STATUS_DMA_SLVERR;
  pending[t.tag].retried = 1;

  // no retry after DECERR
  random_job(t, 2, 0, 1, 80, 150, 64);
  u_mem.add_error(t.target_addr, t.target_addr, 0, AXI_RESP_DECERR, -1);
  submit(t);
  pending[t.tag].allowed = 1 << STATUS_DMA_DECERR;
  pending[t.tag].retried = 0;

  // a clean job alongside
  random_job(t, 0, 0, 0, 80, 150, 64);
  submit(t);
  wait_all(400000);
  wait_idle(3000);
endtask

task automatic test_err_cigar();
  tb_job_t t;
  expect_clean_ras = 0;
  start(5, 5);
  u_mem.latency_max = 40;
  random_job(t, 1, 0, 0, 90, 120, 64);
  u_mem.add_error(t.cigar_addr, t.cigar_addr + 4 * t.cigar_cap - 1, 1, AXI_RESP_SLVERR, 1);
  submit(t);
  pending[t.tag].retried = 1;
  random_job(t, 1, 1, 0, 90, 120, 64);
  u_mem.add_error(t.cigar_addr, t.cigar_addr + 4 * t.cigar_cap - 1, 1, AXI_RESP_SLVERR, -1);
  submit(t);
  pending[t.tag].allowed = 1 << STATUS_DMA_SLVERR;
  pending[t.tag].retried = 1;
  random_job(t, 1, 0, 0, 90, 120, 64);
  u_mem.add_error(t.cigar_addr, t.cigar_addr + 4 * t.cigar_cap - 1, 1, AXI_RESP_DECERR, -1);
  submit(t);
  pending[t.tag].allowed = 1 << STATUS_DMA_DECERR;
  pending[t.tag].retried = 0;
  wait_all(400000);
  wait_idle(3000);
endtask

task automatic test_err_cpl();
  tb_job_t t;
  logic [31:0] value;
  expect_clean_ras = 0;
  for (int pass = 0; pass < 2; pass++) begin
    logic [1:0] resp;
    resp = pass == 0 ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    start(4, 4);
    u_mem.errors_by_range.delete();
    u_mem.add_error(CQ_BASE + 32 * 1, CQ_BASE + 32 * 1 + 31, 1, resp, 1);
    for (int n = 0; n < 4; n++) begin
      random_job(t, n % 3, 0, n == 2, 40, 60, 32);
      queue_job(t);
    end
    ring_tail();
    repeat (4000) @(posedge clk);
    if (!irq_seen[IRQ_CQ_ERROR]) fail("no cq_error interrupt");
    reg_read(REG_STATUS, value);
    if (!value[3]) fail("STATUS.cq_error not set");
    reg_expect(REG_CQ_ERROR, 32'hFFFF_0007, {16'd1, 13'd0, resp, 1'b1}, "CQ_ERROR");
    reg_expect(REG_CQ_TAIL, 32'hFFFF, 1, "CQ_TAIL before the failed entry");
    if (pending.size() != 3) fail($sformatf("%0d jobs pending, expected 3", pending.size()));
    reg_write(REG_CQ_ERROR, 1);
    wait_all(100000);
    reg_expect(REG_CQ_TAIL, 32'hFFFF, 4, "CQ_TAIL after the rewrite");
    wait_idle(2000);
    irq_seen = 0;
    stop_monitor();
  end
endtask

// finished jobs wait behind a stopped completion writer for far longer than their
// watchdog limit, and must still complete once, good and without a retry

task automatic test_cpl_wait();
  tb_job_t t;
  logic [31:0] value;
  expect_clean_ras = 0;
  start(4, 4);
  reg_write(REG_WDOG_SCALE, 0);
  reg_write(REG_WDOG_LATENCY, 200);
  u_mem.errors_by_range.delete();
  u_mem.add_error(CQ_BASE + 32 * 1, CQ_BASE + 32 * 1 + 31, 1, AXI_RESP_SLVERR, 1);
  for (int n = 0; n < 4; n++) begin
    random_job(t, n % 3, 0, 0, 40, 60, 32);
    queue_job(t);
  end
  ring_tail();
  repeat (12000) @(posedge clk);
  reg_read(REG_STATUS, value);
  if (!value[3]) fail("STATUS.cq_error not set");
  reg_expect(REG_CQ_TAIL, 32'hFFFF, 1, "CQ_TAIL before the failed entry");
  if (pending.size() != 3) fail($sformatf("%0d jobs pending, expected 3", pending.size()));
  reg_write(REG_CQ_ERROR, 1);
  wait_all(100000);
  reg_expect(REG_CQ_TAIL, 32'hFFFF, 4, "CQ_TAIL after the rewrite");
  wait_idle(2000);
  stop_monitor();
endtask

// watchdog with a memory that does not answer

task automatic test_watchdog();
  tb_job_t t;
  expect_clean_ras = 0;
  start(5, 5);

  // the watchdog counts only once the shared buffer's fill after reset is done
  repeat (SBUF_BANK_DEPTH) @(posedge clk);
  reg_write(REG_WDOG_SCALE, 0);
  reg_write(REG_WDOG_LATENCY, 16);
  random_job(t, 0, 0, 0, 64, 100, 64);
  u_mem.add_hold(t.target_addr, t.target_addr + 50, 0);
  submit(t);
  pending[t.tag].allowed = 1 << STATUS_WATCHDOG;
  pending[t.tag].retried = 1;

  // a stopped group waits for its reads, so the held ones are let go late, one run at a time
  for (int k = 0; k < 10 && pending.size() > 0; k++) begin
    repeat (2000) @(posedge clk);
    u_mem.release_held();
  end
  u_mem.release_holds();
  wait_all(100000);
  wait_idle(3000);

  // the cores come back
  reg_write(REG_WDOG_SCALE, 2);
  reg_write(REG_WDOG_LATENCY, 512);
  random_job(t, 1, 0, 0, 64, 100, 64);
  submit(t);
  wait_all(100000);
  wait_idle(3000);
endtask

// watchdog expiry and abort after the commit, with the completion's B response held

task automatic test_commit_race();
  tb_job_t t;
  logic [31:0] jobs;
  start(5, 5);
  u_mem.latency_max = 8;
  reg_write(REG_WDOG_LATENCY, 16);
  u_mem.add_hold(CQ_BASE, CQ_BASE + (32 << cq_log2) - 1, 1);
  random_job(t, 0, 0, 0, 64, 100, 64);
  submit(t);
  do begin
    repeat (20) @(posedge clk);
    reg_read(REG_PERF_JOBS, jobs);
  end while (jobs == 0 && cycle < 20000);
  if (jobs == 0) fail("the job never committed");
  reg_write(REG_ABORT, t.tag);
  repeat (4000) @(posedge clk);
  reg_expect(REG_CQ_TAIL, 32'hFFFF, 0, "CQ_TAIL with the B response held");
  u_mem.release_holds();
  wait_all(20000);
  repeat (3000) @(posedge clk);
  consume_completions();
  wait_idle(3000);
endtask

// abort, drain and reset under traffic

task automatic test_abort();
  tb_job_t t;
  int unsigned victim;
  start(5, 5);
  random_job(t, 0, 0, 0, 40 * PES_PER_CORE, 40 * PES_PER_CORE + 200, 200);
  victim = t.tag;
  submit(t);
  pending[victim].allowed = 1 << STATUS_ABORTED;
  random_job(t, 1, 0, 0, 60, 90, 64);
  submit(t);
  repeat (1500) @(posedge clk);
  reg_write(REG_ABORT, 32'hDEAD_BEEF);
  reg_write(REG_ABORT, victim);
  wait_all(200000);

  for (int n = 0; n < 3; n++) begin
    random_job(t, n, n % 2, n == 2, 40 * PES_PER_CORE, 40 * PES_PER_CORE + 200, 200);
    submit(t);
    pending[t.tag].allowed = 1 << STATUS_ABORTED;
  end
  repeat (1500) @(posedge clk);
  reg_write(REG_ABORT_ALL, 1);
  wait_all(200000);
  wait_idle(3000);

  random_job(t, 2, 1, 0, 90, 120, 64);
  submit(t);
  wait_all(200000);
endtask

task automatic test_drain();
  tb_job_t t;
  logic [31:0] value;
  int held;
  start(6, 6);
  for (int n = 0; n < 3 * NUM_CORES / 2; n++) begin
    random_job(t, n % 3, 1, n % 2, 2 * PES_PER_CORE, 2 * PES_PER_CORE + 64, 64);
    queue_job(t);
  end
  ring_tail();
  repeat (400) @(posedge clk);
  reg_write(REG_CTRL, 32'h3);
  reg_read(REG_STATUS, value);
  if (!value[1]) fail("STATUS.draining not set");
  do begin
    repeat (50) @(posedge clk);
    reg_read(REG_STATUS, value);
  end while (value[1]);
  if (!irq_seen[IRQ_DRAIN_DONE]) begin
    repeat (300) @(posedge clk);
    if (!irq_seen[IRQ_DRAIN_DONE]) fail("no drain_done interrupt");
  end
  reg_read(REG_CQ_TAIL, value);
  held = value[15:0];
  repeat (2000) @(posedge clk);
  reg_expect(REG_CQ_TAIL, 32'hFFFF, held, "CQ_TAIL after the drain was done");
  if (pending.size() == 0) fail("drain held back no descriptor");
  reg_write(REG_CTRL, 32'h1);
  wait_all(600000);
  wait_idle(3000);
endtask

task automatic test_reset();
  tb_job_t t;
  logic [31:0] value;
  start(5, 5);
  set_random_traffic(40, 100);
  submit_random(10, 1, 200, 300, 128, 300);
  repeat (1200) @(posedge clk);

  monitor_on = 0;
  stop_monitor();
  apply_reset(4);
  pending.delete();
  reg_read(REG_ID, value);
  if (value !== MSW_ID) fail($sformatf("ID in the first cycle after reset reads %08h", value));
  reg_expect(REG_DQ_HEAD, 32'hFFFF, 0, "DQ_HEAD after reset");
  reg_expect(REG_CQ_TAIL, 32'hFFFF, 0, "CQ_TAIL after reset");
  setup_rings(5, 5);
  monitor_on = 1;
  start_monitor();
  submit_random(6, 1, 200, 300, 128, 300);
  wait_all(600000);
  wait_idle(3000);
endtask

// ring-link CRC errors

task automatic test_crc();
  logic [31:0] value;
  expect_clean_ras = 0;
  start(5, 5);
  crc_period = plusarg_int("crc_period", 300);
  crc_on = 1;
  submit_random(plusarg_int("jobs", 8), 3, 400, 500, 200, 300);
  wait_all(1000000);
  crc_on = 0;
  wait_idle(3000);
  $display("%0d flits corrupted", crc_injected);
  reg_read(REG_RAS_LOG_COUNT, value);
  if (crc_injected > 0 && value[4:0] == 0 && !value[8]) fail("no ring error in the RAS log");
endtask

// shared-buffer upsets

task automatic test_sram(input int bits_per_word);
  tb_job_t t;
  logic [31:0] value;
  int used[int];
  int word;
  int lane;
  int first_bit;
  int flips;
  int rows;
  int first_word;
  int last_word;
  int counted;
  bit seen;
  string counter;
  expect_clean_ras = 0;
  counter = (bits_per_word == 1) ? "RAS_CORR" : "RAS_UNCORR";
  counted = 0;
  start(5, 5);

  // the buffer's own fill after reset writes every word, so the jobs start after it
  repeat (SBUF_BANK_DEPTH + 64) @(posedge clk);
  for (int n = 0; n < 2; n++) begin
    random_job(t, n, 1, n == 1, 16 * PES_PER_CORE, 16 * PES_PER_CORE + 200, 128);
    if (bits_per_word > 1) begin
      t.retried = -1;
      t.allowed |= 1 << STATUS_MEM_ERROR;
    end
    submit(t);
    used.delete();

    // The flips go into target words that only the passes after the first read, once the last
    // word that the band reads has landed, so that every flip is read at any PE count.
    rows = PES_PER_CORE << t.group_log2;
    first_word = (rows + t.job.band_lo + t.job.band_width - 2) / 64 + 1;
    last_word = (t.job.query.size() + t.job.band_lo + t.job.band_width - 2) / 64;
    if (last_word > (t.job.target.size() - 1) / 64) last_word = (t.job.target.size() - 1) / 64;
    if (first_word > last_word) first_word = last_word;
    wait_sbuf_write(last_word, 0, 20000, seen);
    if (!seen) fail($sformatf("target word %0d was never written", last_word));

    // one double error a job, so that its retry can run clean
    flips = (bits_per_word == 1) ? 12 : 1;
    if (flips > last_word - first_word + 1) flips = last_word - first_word + 1;
    for (int k = 0; k < flips && pending.size() > 0; k++) begin
      do word = $urandom_range(first_word, last_word); while (used.exists(word));
      used[word] = 1;
      first_bit = $urandom_range(0, 38 - bits_per_word);
      lane = $urandom_range(0, SBUF_LANES - 1);
      for (int b = 0; b < bits_per_word; b++) flip_sbuf(word, lane, first_bit + b);
      repeat (150) @(posedge clk);
    end
    wait_all(600000);

    // every job reads at least one of its flips
    reg_read((bits_per_word == 1) ? REG_RAS_CORR : REG_RAS_UNCORR, value);
    $display("job %0d: flips in target words %0d to %0d, %s %0d", n, first_word, last_word, counter,
             value);
    if (value == counted) fail($sformatf("%s did not count the flips of job %0d", counter, n));
    counted = value;
  end
  wait_idle(3000);
endtask

// a double error in one core's traceback store during a 16-core walk

task automatic test_store_double();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  logic [31:0] value;
  int rows;
  bit seen;
  expect_clean_ras = 0;
  start(5, 5);
  rows = NUM_CORES * PES_PER_CORE + PES_PER_CORE / 2;
  ref_random_pair(rows, rows + 150, 40, 10, q, s);
  t = new_job(0, $clog2(NUM_CORES), 0, q, s, -40, 128);
  place_job(t, -1);
  submit(t);
  pending[t.tag].retried = -1;

  // pointers written before the flip keep it until the walk reads them; the coded pointers of
  // the damaged core's 64 rows fill about 26 store words, so the first 8 are flipped
  wait_store_write(NUM_CORES / 2, 0, 7, 100000, seen);
  if (!seen) fail("store word 7 of the damaged core was never written");
  for (int row = 0; row < 8; row++) begin
    flip_store(NUM_CORES / 2, 0, row, 3);
    flip_store(NUM_CORES / 2, 0, row, 17);
  end
  wait_all(400000);
  wait_idle(3000);
  reg_read(REG_RAS_UNCORR, value);
  $display("RAS_UNCORR %0d", value);
  if (value == 0) fail("the flipped store words were never read");
endtask

// a descriptor beat that fails names its own entry, and the entries before it run

task automatic test_err_desc_beat();
  tb_job_t t;
  logic [31:0] value;
  int failing[3];
  expect_clean_ras = 0;
  failing[0] = 5;
  failing[1] = 0;
  failing[2] = 7;
  for (int pass = 0; pass < 3; pass++) begin
    logic [1:0] resp;
    resp = pass == 1 ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    start(4, 4);
    u_mem.errors_by_range.delete();

    // only the second beat of the entry fails, inside one eight-entry burst
    u_mem.add_error(DQ_BASE + 64 * failing[pass] + 32, DQ_BASE + 64 * failing[pass] + 63, 0, resp,
                    1);
    for (int n = 0; n < 8; n++) begin
      random_job(t, n % 3, 0, n % 4 == 3, 50, 70, 40);
      queue_job(t);
    end
    ring_tail();
    for (int k = 0; k < 200 && pending.size() > 8 - failing[pass]; k++) repeat (100) @(posedge clk);
    repeat (2000) @(posedge clk);
    $display("entry %0d failed in a burst of %0d beats from entry %0d", failing[pass],
             u_mem.last_error_beats, (u_mem.last_error_addr - DQ_BASE) / 64);
    if (!irq_seen[IRQ_DQ_ERROR]) fail("no dq_error interrupt");
    reg_read(REG_DQ_ERROR, value);
    if (value[2:0] != {resp, 1'b1} || value[31:16] != failing[pass])
      fail($sformatf("DQ_ERROR reads %08h after a failed beat of entry %0d", value, failing[pass]));
    reg_expect(REG_DQ_HEAD, 32'hFFFF, failing[pass], "DQ_HEAD at the failed entry");
    if (pending.size() != 8 - failing[pass])
      fail($sformatf("%0d jobs pending with entry %0d failed, expected %0d", pending.size(),
                     failing[pass], 8 - failing[pass]));
    reg_write(REG_DQ_ERROR, 1);
    wait_all(200000);
    reg_expect(REG_DQ_ERROR, 32'h1, 0, "DQ_ERROR after the clear");
    wait_idle(2000);
    irq_seen = 0;
    stop_monitor();
  end
endtask

// poisoned CIGAR staging words on both runs

task automatic poison_staging(input int first_core, input int words);
  int base;
  base = first_core * (SBUF_WORDS / NUM_CORES) + REGION_CIGAR;
  for (int w = 0; w < words; w++) begin
    flip_sbuf(base + w / 8, w % 8, 4);
    flip_sbuf(base + w / 8, w % 8, 21);
  end
endtask

task automatic test_cigar_poison();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  logic [31:0] value;
  bit seen;
  expect_clean_ras = 0;
  start(5, 5);
  u_mem.latency_max = 20;
  reg_write(REG_WDOG_SCALE, 7);

  // many short indels give a CIGAR of well over a hundred words
  ref_random_pair(600, 640, 30, 120, q, s);
  t = new_job(1, 0, 0, q, s, -60, 160);
  place_job(t, -1);
  t.allowed = 1 << STATUS_MEM_ERROR;
  t.retried = 1;
  $display("CIGAR of %0d words", t.expected.cigar.size());
  if (t.expected.cigar.size() < 64) fail("the CIGAR is too short to outlast the DMA's buffering");

  // the writes stall, so the staged words wait in the buffer while they are damaged
  for (int run = 0; run < 2; run++) begin
    if (run == 0) begin
      u_mem.stall_writes = 1;
      submit(t);
    end else begin
      wait_read(t.target_addr, t.target_addr + t.job.target.size() / 2, 200000, seen);
      if (!seen) fail("the job was not dispatched again");
      u_mem.stall_writes = 1;
    end
    repeat (12000) @(posedge clk);
    poison_staging(0, t.expected.cigar.size());
    u_mem.stall_writes = 0;
  end
  wait_all(200000);
  wait_idle(3000);
  reg_read(REG_RAS_UNCORR, value);
  if (value == 0) fail("RAS_UNCORR did not count the poisoned staging words");
endtask

// a read held by the memory: the watchdog completes the job, and the cores wait for the read

// a short limit is taken at validation, and later jobs get the reset values again
task automatic held_job(inout tb_job_t t);
  bit seen;
  reg_write(REG_WDOG_SCALE, 0);
  reg_write(REG_WDOG_LATENCY, 16);
  u_mem.add_hold(t.target_addr, t.target_addr + t.job.target.size() / 2, 0);
  submit(t);
  pending[t.tag].allowed = 1 << STATUS_WATCHDOG;
  pending[t.tag].retried = 1;
  wait_read(t.target_addr, t.target_addr + 31, 20000, seen);
  reg_write(REG_WDOG_SCALE, 2);
  reg_write(REG_WDOG_LATENCY, 512);
endtask

// each of the two runs expires once, and each stop that leaves reads open adds an entry of the DMA
task automatic check_held_stops();
  int expiries;
  int open_stops;
  expiries = ras_kind_source_count(RAS_KIND_WATCHDOG, RAS_SRC_SCHED);
  open_stops = ras_kind_source_count(RAS_KIND_WATCHDOG, RAS_SRC_DMA);
  if (expiries != 2) fail($sformatf("%0d watchdog expiries in the RAS log, expected 2", expiries));
  if (open_stops != 2)
    fail($sformatf("%0d stops with open reads in the RAS log, expected 2", open_stops));
endtask

task automatic test_watchdog_hold();
  tb_job_t t;
  tb_job_t wide;
  tb_job_t single;
  int held_log2;
  expect_clean_ras = 0;
  start(5, 5);

  // A held job and its retry each keep their group, so two-core jobs would fence every core
  // of a four-core build. Builds of fewer than eight cores hold one-core jobs.
  held_log2 = (NUM_CORES >= 8) ? 1 : 0;

  // released much later
  random_job(t, 0, held_log2, 0, 100, 140, 64);
  held_job(t);
  wait_all(60000);

  // both runs' groups still wait for their reads, so a full-width job cannot start
  random_job(wide, 1, $clog2(NUM_CORES), 0, 60, 90, 48);
  submit(wide);
  repeat (8000) @(posedge clk);
  if (!pending.exists(wide.tag))
    fail("a full-width job ran while a stopped group still had reads outstanding");
  collect_ras_log();
  check_held_stops();
  u_mem.release_holds();
  wait_all(100000);
  wait_idle(3000);

  // never released
  random_job(t, 2, held_log2, 0, 100, 140, 64);
  held_job(t);
  wait_all(60000);
  random_job(single, 0, 0, 0, 60, 90, 48);
  submit(single);
  wait_all(60000);
  random_job(wide, 1, $clog2(NUM_CORES), 0, 60, 90, 48);
  submit(wide);
  repeat (8000) @(posedge clk);
  if (!pending.exists(wide.tag))
    fail("a full-width job ran on cores whose reads never returned");
  ras_entries.delete();
  collect_ras_log();
  check_held_stops();

  // the held reads have no owner after a reset
  pending.delete();
  monitor_on = 0;
  stop_monitor();
  apply_reset(4);
  u_mem.release_holds();
endtask

// one upset read by a long walk counts once

task automatic test_corr_once();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  logic [31:0] value;
  int corrected;
  int expected;
  bit seen;
  expect_clean_ras = 0;
  start(5, 5);

  // the buffer's own fill after reset also writes target word 2, so the flip waits for it to end
  repeat (SBUF_BANK_DEPTH + 64) @(posedge clk);

  // the walk ends at the first step, so it decodes the first words of the store
  for (int row = 0; row < 4; row++) begin
    ref_random_pair(4 * PES_PER_CORE + 5, 4 * PES_PER_CORE + 5, 40, 0, q, s);
    repeat (60) s.push_back(byte'($urandom_range(0, 3)));
    t = new_job(1, 0, 0, q, s, -40, 128);
    place_job(t, -1);
    submit(t);
    wait_read(t.target_addr, t.target_addr + 31, 20000, seen);
    expected = 1;
    if (row == 0) begin
      wait_sbuf_write(2, 3, 2000, seen);
      if (seen) flip_sbuf(2, 3, 5);
      else fail("target word 2 was never written");
      expected = 2;
    end
    // lane 5 of the word, or the lane it wraps to in a store of fewer lanes, damaged as soon as
    // it is written, so that the walk reads it after the flip at every PE count
    wait_store_write(0, 5 % (TB_STORE_KIB / 8), row, 20000, seen);
    if (seen) flip_store(0, 5 % (TB_STORE_KIB / 8), row, 9);
    else fail($sformatf("store word %0d was never written", row));
    wait_all(400000);
    reg_read(REG_RAS_CORR, value);
    ras_entries.delete();
    collect_ras_log();
    corrected = ras_kind_count(RAS_KIND_CORRECTED);
    foreach (ras_entries[k])
      if (ras_entries[k].kind == RAS_KIND_CORRECTED)
        $display("job %0d: corrected, source %0d core %0d info %04h", row, ras_entries[k].source,
                 ras_entries[k].core, ras_entries[k].info);
    if (value != expected)
      fail($sformatf("RAS_CORR reads %0d for %0d upset locations in one run", value, expected));
    if (corrected != expected)
      fail($sformatf("%0d corrected entries in the RAS log for %0d upset locations", corrected,
                     expected));
    reg_write(REG_RAS_CORR, 0);
  end
  wait_idle(3000);
  reg_read(REG_RAS_UNCORR, value);
  if (value != 0) fail($sformatf("RAS_UNCORR reads %0d after single-bit upsets", value));
endtask

// three aborts and restarts of one core in quick succession, while the other cores load the
// shared buffer

task automatic test_abort_restart();
  tb_job_t t[4];
  tb_job_t busy;
  bit seen;
  int gap;
  start(6, 6);
  for (int trial = 0; trial < plusarg_int("trials", 6); trial++) begin
    u_mem.set_fixed_latency(trial % 2 ? 3 : 40);
    u_mem.valid_gap_permille = 300;
    random_job(t[0], 0, 0, 0, 3 * PES_PER_CORE + 9, 3 * PES_PER_CORE + 80, 96);
    queue_job(t[0]);
    pending[t[0].tag].allowed = 1 << STATUS_ABORTED;
    for (int n = 1; n < NUM_CORES; n++) begin
      random_job(busy, n % 3, 0, 1, 16 * PES_PER_CORE, 16 * PES_PER_CORE + 100, 128);
      queue_job(busy);
    end
    for (int n = 1; n < 4; n++) begin
      random_job(t[n], n % 3, 0, 0, 3 * PES_PER_CORE + 9, 3 * PES_PER_CORE + 80, 96);
      queue_job(t[n]);
      if (n < 3) pending[t[n].tag].allowed = 1 << STATUS_ABORTED;
    end
    ring_tail();

    // the first job is aborted while it computes, each later one as its fetch starts. The
    // first job's passes are as long as a core has PEs, so the wait is scaled from 64 PEs.
    wait_read(t[0].target_addr, t[0].target_addr + 31, 50000, seen);
    repeat ($urandom_range(200, 900) * PES_PER_CORE / 64) @(posedge clk);
    gap = trial * 5;
    reg_write(REG_ABORT, t[0].tag);
    for (int n = 1; n < 3; n++) begin
      wait_read(t[n].target_addr, t[n].target_addr + 31, 50000, seen);
      if (!seen) fail($sformatf("job %0d of trial %0d never started", n, trial));
      repeat (gap) @(posedge clk);
      reg_write(REG_ABORT, t[n].tag);
    end
    wait_all(400000);
  end
  wait_idle(3000);
endtask

// traceback paths that cross a pass wrap inside an F gap, or next to an E gap

// row of the I run or of the D run that the CIGAR holds first, -1 when it has none
function automatic void first_gap(input int unsigned cigar[$], input int op, output int first_row,
                                  output int last_row);
  int row;
  int length;
  first_row = -1;
  last_row = -1;
  row = 0;
  foreach (cigar[k]) begin
    length = cigar[k] >> 4;
    if ((cigar[k] & 32'hF) == op) begin
      first_row = (op == REF_OP_I) ? row : row - 1;
      last_row = (op == REF_OP_I) ? row + length - 1 : row - 1;
      return;
    end
    if ((cigar[k] & 32'hF) == REF_OP_M || (cigar[k] & 32'hF) == REF_OP_I ||
        (cigar[k] & 32'hF) == REF_OP_S)
      row += length;
  end
endfunction

// kind 0 puts an insertion over rows boundary-3 to boundary+2, kind 1 a deletion in row
// boundary-1 and kind 2 one in row boundary, the first row of the pass
task automatic gap_job(input int group_log2, input int boundary, input int kind, input int mode,
                       output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  byte unsigned extra[$];
  int first_row;
  int last_row;
  bit placed;
  placed = 0;
  for (int attempt = 0; attempt < 40 && !placed; attempt++) begin
    random_bases(boundary + 60 + 6, s);
    case (kind)
      0: begin
        random_bases(6, extra);
        q = {s[0:boundary-4], extra, s[boundary-3:boundary+59]};
      end
      1: q = {s[0:boundary-1], s[boundary+5:boundary+64]};
      default: q = {s[0:boundary], s[boundary+6:boundary+65]};
    endcase
    s = s[0:boundary+59+(kind == 0 ? 0 : 5)+(kind == 2 ? 1 : 0)];
    t = new_job(mode, group_log2, 0, q, s, -20, 64);
    t.job.mode = mode;
    ref_align(t.job, t.expected);
    first_gap(t.expected.cigar, kind == 0 ? REF_OP_I : REF_OP_D, first_row, last_row);
    case (kind)
      0: placed = first_row <= boundary - 1 && last_row >= boundary;
      1: placed = first_row == boundary - 1;
      default: placed = first_row == boundary;
    endcase
  end
  if (!placed) fail($sformatf("no gap of kind %0d placed at row %0d", kind, boundary));
  place_job(t, -1);
endtask

task automatic test_gap_wrap();
  tb_job_t t;
  int rows;
  start(6, 6);
  for (int group_log2 = 0; group_log2 < 2; group_log2++) begin
    rows = PES_PER_CORE << group_log2;
    for (int pass = 1; pass < 3; pass++) begin
      for (int kind = 0; kind < 3; kind++) begin
        gap_job(group_log2, pass * rows, kind, 1 + (kind + pass) % 2, t);
        submit(t);
      end
    end
  end
  wait_all(600000);
  wait_idle(3000);
endtask

// a watchdog expiry while a walker handoff is on the counter-clockwise ring

// handoff wire cycles grouped into messages, as first and last cycle
function automatic void handoff_windows(input longint wire_cycles[$], output longint first[$],
                                        output longint last[$]);
  first.delete();
  last.delete();
  wire_cycles.sort();
  foreach (wire_cycles[k]) begin
    if (last.size() > 0 && wire_cycles[k] - last[$] <= 8) last[$] = wire_cycles[k];
    else begin
      first.push_back(wire_cycles[k]);
      last.push_back(wire_cycles[k]);
    end
  end
endfunction

// The first run waits for a held query read, which is released a given number of cycles after
// the first fetch. The walk and its handoffs follow the release at a fixed distance, so moving
// the release moves them cycle by cycle, while the expiry stays at its distance from dispatch.
task automatic delayed_run(input tb_job_t t, input longint release_delay,
                           output longint dispatch_cycle);
  bit seen;
  u_mem.add_hold(t.query_addr, t.query_addr + t.job.query.size() / 2, 0);
  handoff_wire.delete();
  handoff_watch = 1;
  submit(t);
  wait_read(t.target_addr, t.target_addr + 31, 100000, seen);
  dispatch_cycle = cycle;
  repeat (release_delay) @(posedge clk);
  u_mem.release_holds();
endtask

// watchdog limit of the job for a latency register value, and the value whose limit comes
// closest to a goal
function automatic longint handoff_limit(input tb_job_t t, input longint latency);
  return t.job.query.size() + t.job.target.size() + plan_period(t) * plan_passes(t) +
      latency * (8 + plan_passes(t));
endfunction

function automatic longint handoff_latency(input tb_job_t t, input longint goal);
  longint step;
  longint latency;
  step = 8 + plan_passes(t);
  latency = (goal - handoff_limit(t, 0) + step / 2) / step;
  return latency < 0 ? 0 : latency;
endfunction

task automatic handoff_trial(input tb_job_t job, input longint latency, input longint release_delay,
                             output longint dispatch_cycle, output longint expiry_cycle,
                             output longint first[$], output longint last[$]);
  tb_job_t t;
  bit seen;
  t = job;
  t.tag = 32'h5A00_0000 + serial++;
  reg_write(REG_WDOG_SCALE, 0);
  reg_write(REG_WDOG_LATENCY, latency);
  ras_entries.delete();
  delayed_run(t, release_delay, dispatch_cycle);

  // a run that commits before its limit is a miss, and its completion is still checked
  pending[t.tag].retried = -1;
  seen = 0;
  for (int k = 0; k < 400 && !seen && pending.exists(t.tag); k++)
    wait_read(t.target_addr, t.target_addr + 31, 1000, seen);
  if (seen) pending[t.tag].retried = 1;
  handoff_watch = 0;
  wait_all(400000);
  reg_write(REG_WDOG_SCALE, 2);
  reg_write(REG_WDOG_LATENCY, 512);
  collect_ras_log();
  expiry_cycle = -1;
  foreach (ras_entries[k])
    if (ras_entries[k].kind == RAS_KIND_WATCHDOG) expiry_cycle = ras_entries[k].stamp + reset_release_cycle;
  if (expiry_cycle < 0 && seen) fail("no watchdog entry in the RAS log");
  handoff_windows(handoff_wire, first, last);
  foreach (first[k]) begin
    first[k] -= dispatch_cycle;
    last[k]  -= dispatch_cycle;
  end
  if (expiry_cycle >= 0) expiry_cycle -= dispatch_cycle;
endtask

function automatic longint plan_passes(input tb_job_t t);
  longint rows;
  rows = PES_PER_CORE << t.group_log2;
  return (t.job.query.size() + rows - 1) / rows;
endfunction

function automatic longint plan_period(input tb_job_t t);
  longint period;
  period = 2 * (PES_PER_CORE << t.group_log2) + 8 * (1 << t.group_log2) + 40 + ref_step(t.job);
  return t.job.band_width > period ? t.job.band_width : period;
endfunction

task automatic test_wdog_handoff(input int group_log2);
  localparam longint RELEASE = 1500;
  localparam int TRIALS = 5;
  localparam int AIM_OFFSET[TRIALS] = '{0, -2, -1, -3, 0};
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  longint dispatch_cycle;
  longint expiry_cycle;
  longint first[$];
  longint last[$];
  longint calibration_first[$];
  longint calibration_last[$];
  longint shifted_first[$];
  longint shifted_last[$];
  longint latency;
  longint expiry_offset;
  longint aim;
  longint shift;
  int window;
  int hits;
  int rows;
  bit landed;
  expect_clean_ras = 0;
  start(5, 5);
  u_mem.set_fixed_latency(4);
  rows = PES_PER_CORE << group_log2;

  // a global walk through every core of the group over two passes and more
  ref_random_pair(2 * rows + rows / 2 + 7, 2 * rows + rows / 2 + 40, 50, 10, q, s);
  t = new_job(1, group_log2, 0, q, s, -20, 96);
  place_job(t, -1);

  // calibration run with the reset limit, after a first run that takes any start-up delay, and
  // one more with the release 7 cycles later, whose handoffs must follow by exactly 7 cycles
  for (int run = 0; run < 3; run++) begin
    t.tag = 32'h5A00_0000 + serial++;
    delayed_run(t, RELEASE + ((run == 2) ? 7 : 0), dispatch_cycle);
    wait_all(400000);
    handoff_watch = 0;
    foreach (handoff_wire[k]) handoff_wire[k] -= dispatch_cycle;
    if (run == 1) handoff_windows(handoff_wire, calibration_first, calibration_last);
    if (run == 2) handoff_windows(handoff_wire, shifted_first, shifted_last);
  end
  $display("%0d handoffs after the first fetch, the last from cycle %0d to %0d",
           calibration_first.size(), calibration_first[$], calibration_last[$]);
  if (calibration_first.size() < 2) fail("the walk made fewer than two handoffs");
  if (shifted_first.size() != calibration_first.size())
    fail("a later release changed the number of handoffs");
  else
    foreach (shifted_first[k])
      if (shifted_first[k] != calibration_first[k] + 7 ||
          shifted_last[k] != calibration_last[k] + 7)
        fail($sformatf("handoff %0d at %0d..%0d after a release 7 cycles later, expected %0d..%0d",
                       k, shifted_first[k], shifted_last[k], calibration_first[k] + 7,
                       calibration_last[k] + 7));

  // Trial 0 aims the limit at the last handoff and measures the expiry's distance from the
  // limit. Every later trial takes the limit closest to another handoff and moves the release so
  // that the handoff's first wire cycle comes 0 to 3 cycles before the expiry. A handoff aimed
  // one cycle after the expiry never reaches the wire.
  expiry_offset = 0;
  hits = 0;
  for (int trial = 0; trial < TRIALS; trial++) begin
    window = calibration_first.size() - 1 - trial % calibration_first.size();
    latency = handoff_latency(t, calibration_first[window] - expiry_offset);
    aim = handoff_limit(t, latency) + expiry_offset + AIM_OFFSET[trial];
    shift = (trial == 0) ? 0 : aim - calibration_first[window];
    handoff_trial(t, latency, RELEASE + shift, dispatch_cycle, expiry_cycle, first, last);
    if (expiry_cycle < 0) begin
      $display("trial %0d: limit %0d, the job committed first", trial, handoff_limit(t, latency));
      continue;
    end
    if (trial == 0) expiry_offset = expiry_cycle - handoff_limit(t, latency);
    else if (expiry_cycle != handoff_limit(t, latency) + expiry_offset)
      fail($sformatf("trial %0d: expiry %0d cycles after the first fetch, expected %0d", trial,
                     expiry_cycle, handoff_limit(t, latency) + expiry_offset));
    $display("trial %0d: limit %0d, release moved by %0d, handoff %0d aimed at %0d, expiry at %0d",
             trial, handoff_limit(t, latency), shift, window, calibration_first[window] + shift,
             expiry_cycle);
    landed = 0;
    foreach (first[k]) begin
      if (!landed && expiry_cycle >= first[k] - 4 && expiry_cycle <= last[k] + 4) begin
        landed = 1;
        $display("trial %0d: expiry %0d cycles after the first wire cycle of a handoff", trial,
                 expiry_cycle - first[k]);
      end
    end
    if (landed) hits++;
    else if (trial > 0) fail($sformatf("trial %0d: the aimed expiry missed the handoffs", trial));
  end
  $display("%0d of %0d expiries landed while a handoff was on the ring", hits, TRIALS);
  wait_idle(3000);
endtask

`ifdef MSW_TB_CODE_MODEL
// a double-bit error in a store lane of a block that the walk never needs, sharing its word
// with a lane the walk does need

function automatic longint cell_step(input tb_job_t t, input int row, input int col);
  longint pass;
  pass = row / PES_PER_CORE;
  return pass * plan_period(t) + 2 * (row % PES_PER_CORE) + col - row - t.job.band_lo;
endfunction

// Side 0 picks the walk's first block, whose segment 0 the walk reads from its first lane, and
// side 1 its last block, whose segment 2 the walk decodes to the end because its end cell is
// the block's last step. Blocks count from the first step the store takes, which may come
// before the first step with a cell. Returns the block, or -1 when the job does not fit.
function automatic int neighbour_block(input tb_job_t t, input int side, input longint origin);
  code_geom_t geom;
  longint low;
  longint high;
  geom = code_geometry(PES_PER_CORE, int'(plan_period(t)), t.job.band_width, t.job.band_lo,
                       t.job.query.size(), t.job.target.size(), 0, 0);

  // the walk looks up to four steps past its stop cell
  low = cell_step(t, t.expected.query_start, t.expected.target_start) - 4 - origin;
  high = cell_step(t, t.expected.end_row, t.expected.end_col) - origin;
  if (low < 0 || t.expected.query_start % PES_PER_CORE < 2) return -1;
  if (side == 0) begin
    if (low < CODE_BLOCK_STEPS || low % CODE_BLOCK_STEPS >= CODE_SEG_FIRST[1]) return -1;
    return int'(low / CODE_BLOCK_STEPS);
  end
  if (high % CODE_BLOCK_STEPS != CODE_BLOCK_STEPS - 1) return -1;
  if (code_last_step(geom) - origin < high + 2 * CODE_BLOCK_STEPS) return -1;
  return int'(high / CODE_BLOCK_STEPS);
endfunction

function automatic longint first_cell_step(input tb_job_t t);
  code_geom_t geom;
  geom = code_geometry(PES_PER_CORE, int'(plan_period(t)), t.job.band_width, t.job.band_lo,
                       t.job.query.size(), t.job.target.size(), 0, 0);
  return code_first_step(geom);
endfunction

// The lane layout is read from the block index as the store writes it, and the origin of
// block numbers from the store's info_first_step. A job is picked with the origin's distance
// from the first step with a cell seen in the job before.
task automatic test_store_neighbour();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  longint lead;
  int block;
  int lanes;
  int lane;
  int damaged;
  bit seen;
  expect_clean_ras = 0;
  lanes = TB_STORE_KIB / 8;
  lead = 0;
  start(5, 5);
  for (int side = 0; side < 2; side++) begin
    damaged = 0;
    for (int job = 0; job < 8 && damaged < 3; job++) begin
      block = -1;
      // the query aligns from about row 40 on and ends 50 rows before its end, and its length
      // varies so that the walk's end step does
      for (int attempt = 0; attempt < 400 && block < 0; attempt++) begin
        byte unsigned flank[$];
        ref_random_pair($urandom_range(150, 210), 300, 40, 10, q, s);
        random_bases(38 + $urandom_range(0, 6), flank);
        q = {flank, q};
        random_bases(50, flank);
        q = {q, flank};
        t = new_job(0, 0, 0, q, s, -50 - 80 + $urandom_range(0, 20), 160);
        t.expected.cigar.delete();
        ref_align(t.job, t.expected);
        if (!t.expected.empty) block = neighbour_block(t, side, first_cell_step(t) - lead);
      end
      if (block < 0) begin
        fail($sformatf("no job found whose walk ends on side %0d of a block", side));
        break;
      end
      reg_expect(REG_RAS_ISOLATED, 32'hFFFF, 0, "RAS_ISOLATED before the job");
      watch_store(0);
      place_job(t, -1);
      submit(t);

      // the neighbour's lane next to segment 0 of the walk's first block or of the block after
      // its last, damaged as soon as its word is written, long before the walk
      lane = -1;
      wait_index_entry(0, 20000, lane);
      if (lane < 0) fail("index entry 0 was never written");
      else begin
        lead = first_cell_step(t) - watch_origin;
        block = neighbour_block(t, side, watch_origin);
        if (block < 0)
          $display("side %0d: the store's first step %0d moves the walk off the block's edge",
                   side, watch_origin);
        else wait_index_entry(block + side, 20000, lane);
      end
      if (block < 0) lane = -1;
      else if (lane < 0) fail($sformatf("index entry %0d was never written", block + side));
      else if (lane % lanes == 0) begin
        $display("side %0d: block %0d starts a store word, so no lane is shared", side,
                 block + side);
        lane = -1;
      end else begin
        if (side == 0) lane--;
        wait_store_row(lane / lanes, 20000, seen);
        if (!seen) fail($sformatf("store word %0d was never written", lane / lanes));
        flip_store(0, lane % lanes, lane / lanes, 2);
        flip_store(0, lane % lanes, lane / lanes, 30);
        $display("side %0d: walk block %0d, lane %0d damaged, in store word %0d", side, block,
                 lane, lane / lanes);
        damaged++;
      end
      wait_all(200000);
      wait_idle(3000);
      check_neighbour_ras(lane >= 0);
    end
    if (damaged < 3) fail($sformatf("%0d jobs damaged on side %0d, expected 3", damaged, side));
  end
endtask

// the walk reads the damaged word in its one run and reports it once
task automatic check_neighbour_ras(input bit damaged);
  service_interrupts();
  reg_expect(REG_RAS_UNCORR, 32'hFFFF_FFFF, damaged, "RAS_UNCORR after the job");
  reg_expect(REG_RAS_CORR, 32'hFFFF_FFFF, 0, "RAS_CORR after the job");
  ras_entries.delete();
  collect_ras_log();
  if (ras_entries.size() != damaged ||
      ras_kind_source_count(RAS_KIND_UNCORRECTED, RAS_SRC_TB_STORE) != damaged ||
      (damaged && ras_entries[0].core != 0))
    fail($sformatf("%0d RAS log entries, expected %0d uncorrectable errors of core 0's store",
                   ras_entries.size(), damaged));

  // uncorrectable errors in two runs would isolate core 0
  reg_write(REG_RAS_UNCORR, 0);
  repeat (4) @(posedge clk);
endtask
`endif

// unrelated sequences, whose pointers code poorly, so that a store whose word is narrower than a
// raw record falls behind the lane array

task automatic test_store_behind();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  int band_lo;
  int band_width;
  int rows;
  longint low_before;
  longint low_after;
  int behind;
  int ok_before;
  if (2 + 4 * PES_PER_CORE + 31 <= TB_STORE_KIB / 8 * 32)
    fail("a store word of this build holds a raw record, so the store never falls behind");
  start(5, 5);
  behind = 0;
  for (int job = 0; job < plusarg_int("jobs", 6); job++) begin
    int group_log2;
    int mode;
    group_log2 = job % 2;
    mode = (job / 2) % 3;
    rows = $urandom_range(PES_PER_CORE << group_log2, 4 * (PES_PER_CORE << group_log2));
    random_bases(rows, q);
    random_bases(rows + $urandom_range(0, 100), s);
    random_band(q.size(), s.size(), mode, 300, band_lo, band_width);
    if (band_width < 130) band_width = $urandom_range(130, 300);
    t = new_job(mode, group_log2, 0, q, s, band_lo, band_width);
    t.job.gap_open = $urandom_range(0, 3);
    t.job.gap_extend = $urandom_range(0, 2);
    place_job(t, -1);
    low_before = 0;
    foreach (space_low_cycles[c]) low_before += space_low_cycles[c];
    ok_before = status_count[STATUS_OK];
    submit(t);
    wait_all(400000);
    low_after = 0;
    foreach (space_low_cycles[c]) low_after += space_low_cycles[c];
    $display("job %0d: %s, %0d cycles without store space", job, describe(t),
             low_after - low_before);
    if (low_after > low_before) behind++;
    if (status_count[STATUS_OK] != ok_before + 1)
      fail($sformatf("job %0d did not complete OK", job));
  end
  wait_idle(3000);
  $display("%0d jobs held the lane array back", behind);
  if (behind == 0) fail("no store held its lane array back");
endtask

// targets

task automatic read_perf(output longint unsigned cycles, output longint unsigned cells,
                         output longint unsigned active);
  read_counter(REG_PERF_CYCLES_LO, cycles);
  read_counter(REG_PERF_CELLS_LO, cells);
  read_counter(REG_PERF_ACTIVE_LO, active);
endtask

// PE spans of a job at one step a cycle, from the wavefront schedule at the model's offsets
function automatic longint schedule_active(input tb_job_t t, input int offsets[$]);
  return ref_active_steps(t.job, int'(plan_period(t)), offsets);
endfunction

task automatic check_active(input string what, input longint unsigned active,
                            input longint expected);
  if (active != expected)
    fail($sformatf("%s: PERF_ACTIVE %0d, the schedule gives %0d (%0d steps lost)", what, active,
                   expected, longint'(active) - expected));
endtask

task automatic test_step_count();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  longint unsigned cycles;
  longint unsigned cells;
  longint unsigned active;
  longint expected;
  int widths[2];
  int no_offsets[$];
  start(5, 5);
  u_mem.set_fixed_latency(2);
  widths[0] = 128;
  widths[1] = 256;
  for (int group_log2 = 0; group_log2 < 2; group_log2++) begin
    for (int mode = 0; mode < 3; mode++) begin
      ref_random_pair(5 * (PES_PER_CORE << group_log2) + 13, 5 * (PES_PER_CORE << group_log2) + 60,
                      50, 10, q, s);
      t = new_job(mode, group_log2, mode == 2, q, s, -40, widths[group_log2]);
      place_job(t, -1);
      reg_write(REG_PERF_CTRL, 2);
      submit(t);
      wait_all(400000);
      wait_idle(3000);
      read_perf(cycles, cells, active);
      expected = schedule_active(t, no_offsets);
      $display("%0d-core job, %0d-column band, T %0d: PERF_ACTIVE %0d, schedule %0d, PERF_CELLS %0d",
               1 << group_log2, t.job.band_width, plan_period(t), active, expected, cells);
      check_active(describe(t), active, expected);
      if (cells != ref_computed_cells(t.job))
        fail($sformatf("%s: PERF_CELLS %0d, expected %0d", describe(t), cells,
                       ref_computed_cells(t.job)));
    end
  end
endtask

task automatic score16_job(input int query_len, input int band_shift, output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  byte unsigned part[$];
  ref_random_pair(query_len, query_len + 1023, 50, 10, q, part);
  random_bases(1024, s);
  s = {s, part};
  t = new_job(0, 4, 1, q, s, 0, 2048);
  ref_set_band(t.job, band_shift, 4, PES_PER_CORE);
  t.query_addr = allocate((query_len + 1) / 2, 1, 63);
  t.target_addr = allocate((s.size() + 1) / 2, 1, 63);
  store_sequence(t.query_addr, q, 0);
  store_sequence(t.target_addr, s, 0);
  t.cigar_addr = 0;
  plan_job(t);
endtask

task automatic run_score16(input tb_job_t t, output longint unsigned cycles,
                           output longint unsigned cells, output longint unsigned active);
  tb_job_t copy;
  copy = t;
  copy.tag = 32'h5A00_0000 + serial++;
  reg_write(REG_PERF_CTRL, 2);
  submit(copy);
  wait_all(4000000);
  wait_idle(3000);
  read_perf(cycles, cells, active);
endtask

// model offsets of an adaptive job
task automatic show_offsets(input tb_job_t t, output int offsets[$]);
  offsets.delete();
  if (t.job.band_shift == 0) return;
  ref_pass_offsets(t.job, offsets);
  $display("%s: offsets %s", describe(t), offsets_text(offsets));
endtask

task automatic test_perf_score16(input int band_shift);
  tb_job_t t;
  longint unsigned cycles;
  longint unsigned cells;
  longint unsigned active;
  longint expected;
  int offsets[$];
  real active_ratio;
  real job_ratio;
  start(4, 4);
  u_mem.set_fixed_latency(200);
  score16_job(plusarg_int("query_len", 8192), band_shift, t);
  show_offsets(t, offsets);
  run_score16(t, cycles, cells, active);
  if (cells != ref_computed_cells(t.job))
    fail($sformatf("PERF_CELLS %0d, expected %0d", cells, ref_computed_cells(t.job)));
  expected = schedule_active(t, offsets);
  $display("PERF_ACTIVE %0d, schedule %0d", active, expected);
  check_active(describe(t), active, expected);
  active_ratio = 100.0 * cells / active;
  job_ratio = 100.0 * cells / (cycles * 1024.0);
  $display("16-core score-only job, %0d-base query, 2,048-column band, S %0d: active-PE ratio %.2f%%, whole-job ratio %.2f%% (%0d cells, %0d active, %0d cycles)",
           t.job.query.size(), band_shift, active_ratio, job_ratio, cells, active, cycles);
  if (active_ratio < 90.0) fail($sformatf("active-PE ratio %.2f%% misses the 90%% target", active_ratio));
endtask

task automatic test_perf_onecore16(input int band_shift);
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  int offsets[$];
  longint cells;
  longint span;
  longint expected;
  longint unsigned active;
  real utilization;
  start(5, 5);
  repeat (plusarg_int("settle", 0)) @(posedge clk);
  u_mem.set_fixed_latency(200);
  quiet_monitor = 1;
  cells = 0;
  expected = 0;
  for (int n = 0; n < 16; n++) begin
    ref_random_pair(300, 1024, 50, 10, q, s);
    t = new_job(0, 0, 0, q, s, -150, 1024);
    ref_set_band(t.job, band_shift, 0, PES_PER_CORE);
    place_job(t, 64);
    show_offsets(t, offsets);
    cells += ref_computed_cells(t.job);
    expected += schedule_active(t, offsets);
    queue_job(t);
  end
  u_mem.first_read_cycle = -1;
  u_mem.first_write_cycle = -1;
  ring_tail();
  wait_all(2000000);
  span = u_mem.last_b_cycle - u_mem.first_read_cycle;
  utilization = 100.0 * cells / (span * 1024.0);
  $display("16 one-core jobs, 300-base queries, 1,024-column windows, 200-cycle latency, S %0d: lane utilization %.2f%% (%0d cells in %0d cycles)",
           band_shift, utilization, cells, span);
  $display("first descriptor read at cycle %0d, first write %0d cycles later, last B response %0d cycles later",
           u_mem.first_read_cycle, u_mem.first_write_cycle - u_mem.first_read_cycle, span);
  if (utilization < 65.0) fail($sformatf("lane utilization %.2f%% misses the 65%% target", utilization));

  // The cores stall on the 200-cycle memory, and PERF_ACTIVE counts a stalled PE in every
  // cycle, so the schedule is only its floor here. It is read after the measured span.
  read_counter(REG_PERF_ACTIVE_LO, active);
  $display("PERF_ACTIVE %0d, schedule %0d, %0d PE cycles of stalls", active, expected,
           longint'(active) - expected);
  if (active < expected)
    fail($sformatf("PERF_ACTIVE %0d, below the schedule's %0d", active, expected));
endtask

task automatic test_crc_cost();
  tb_job_t t;
  longint unsigned clean_cycles;
  longint unsigned noisy_cycles;
  longint unsigned cells;
  longint unsigned active;
  real cost;
  expect_clean_ras = 0;
  start(4, 4);

  // a first job takes whatever start-up delay follows reset, so both measured runs start alike
  random_job(t, 0, 0, 1, 40, 60, 32);
  submit(t);
  wait_all(100000);
  u_mem.set_fixed_latency(200);
  score16_job(plusarg_int("query_len", 8192), 0, t);
  run_score16(t, clean_cycles, cells, active);
  crc_period = 10000;
  crc_on = 1;
  run_score16(t, noisy_cycles, cells, active);
  crc_on = 0;
  cost = 100.0 * (real'(noisy_cycles) - real'(clean_cycles)) / clean_cycles;
  $display("CRC errors at one per 10,000 flits on every link: %0d flits corrupted, %0d cycles against %0d, cost %.2f%%",
           crc_injected, noisy_cycles, clean_cycles, cost);
  if (cost > 3.0) fail($sformatf("CRC cost %.2f%% exceeds 3%%", cost));
endtask

// Each test runs as a process of its own. Verilator inlines every task that a process calls,
// and took about half an hour to build the bench while one process called every test.
// The name is compared after the wait, because Verilator emits a string literal in a wait
// condition into C++ unescaped.
string run_name = "";
bit run_go = 0;
int run_matched = 0;
bit run_done = 0;

`define MSW_TOP_TEST(NAME, CALL) \
  initial begin \
    wait (run_go); \
    if (run_name == NAME) begin \
      run_matched++; \
      CALL; \
      run_done = 1; \
    end \
  end

`MSW_TOP_TEST("regs", test_regs())
`MSW_TOP_TEST("smoke", test_smoke())
`MSW_TOP_TEST("two_core", test_two_core())
`MSW_TOP_TEST("one_core", test_one_core())
`MSW_TOP_TEST("groups", test_groups())
`MSW_TOP_TEST("modes", test_modes())
`MSW_TOP_TEST("random", test_random())
`MSW_TOP_TEST("corner", test_corner())
`MSW_TOP_TEST("spill_stall", test_spill_stall())
`MSW_TOP_TEST("query_latency", test_query_latency())
`MSW_TOP_TEST("err_desc", test_err_desc())
`MSW_TOP_TEST("err_seq", test_err_seq())
`MSW_TOP_TEST("err_cigar", test_err_cigar())
`MSW_TOP_TEST("err_cpl", test_err_cpl())
`MSW_TOP_TEST("cpl_wait", test_cpl_wait())
`MSW_TOP_TEST("watchdog", test_watchdog())
`MSW_TOP_TEST("commit_race", test_commit_race())
`MSW_TOP_TEST("abort", test_abort())
`MSW_TOP_TEST("drain", test_drain())
`MSW_TOP_TEST("reset", test_reset())
`MSW_TOP_TEST("crc", test_crc())
`MSW_TOP_TEST("sram_single", test_sram(1))
`MSW_TOP_TEST("sram_double", test_sram(2))
`MSW_TOP_TEST("store_double", test_store_double())
`MSW_TOP_TEST("err_desc_beat", test_err_desc_beat())
`MSW_TOP_TEST("cigar_poison", test_cigar_poison())
`MSW_TOP_TEST("watchdog_hold", test_watchdog_hold())
`MSW_TOP_TEST("corr_once", test_corr_once())
`MSW_TOP_TEST("abort_restart", test_abort_restart())
`MSW_TOP_TEST("gap_wrap", test_gap_wrap())
`MSW_TOP_TEST("wdog_handoff2", test_wdog_handoff(1))
`MSW_TOP_TEST("wdog_handoff16", test_wdog_handoff($clog2(NUM_CORES)))
`MSW_TOP_TEST("step_count", test_step_count())
`ifdef MSW_TB_CODE_MODEL
`MSW_TOP_TEST("store_neighbour", test_store_neighbour())
`endif
`MSW_TOP_TEST("store_behind", test_store_behind())
`MSW_TOP_TEST("perf_score16", test_perf_score16(0))
`MSW_TOP_TEST("perf_onecore16", test_perf_onecore16(0))
`MSW_TOP_TEST("perf_score16_band", test_perf_score16(32))
`MSW_TOP_TEST("perf_onecore16_band", test_perf_onecore16(32))
`MSW_TOP_TEST("crc_cost", test_crc_cost())

task automatic run_test(input string name);
  run_name = name;
  run_go = 1;
  #1;
  if (run_matched == 0) fail($sformatf("unknown test %s", name));
  else wait (run_done);
endtask
