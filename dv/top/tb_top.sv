// the reference model of the traceback code, for the one test that needs the store's layout
`ifdef MSW_TB_CODE_MODEL
`include "msw_ref_code_pkg.sv"
`endif

module tb_top;
  import msw_pkg::*;
  import msw_ref_pkg::*;
  import msw_reg_map_pkg::*;
`ifdef MSW_TB_CODE_MODEL
  import msw_ref_code_pkg::*;
`endif

  parameter int NUM_CORES = 16;
  parameter int PES_PER_CORE = 64;
  parameter int TB_STORE_KIB = 128;

  localparam int IRQ_COMPLETION = 0;
  localparam int IRQ_DQ_ERROR = 1;
  localparam int IRQ_CQ_ERROR = 2;
  localparam int IRQ_RAS = 3;
  localparam int IRQ_DRAIN_DONE = 4;

  // host memory map
  localparam longint unsigned DQ_BASE = 64'h0000_0010_0000_0000;
  localparam longint unsigned CQ_BASE = 64'h0000_0010_0100_0000;
  localparam longint unsigned HEAP_BASE = 64'h0000_0020_0000_0000;

  localparam int RAS_KIND_CORRECTED = 0;
  localparam int RAS_KIND_UNCORRECTED = 1;
  localparam int RAS_KIND_LINK_CRC = 2;
  localparam int RAS_KIND_WATCHDOG = 6;

  typedef struct {
    ref_job_t job;
    int unsigned tag;
    int mode_field;
    bit score_only;
    int group_log2;
    longint unsigned query_addr;
    longint unsigned target_addr;
    longint unsigned cigar_addr;
    int cigar_cap;
    ref_result_t expected;
    int unsigned allowed;
    int retried;
    bit check_result;
    int desc_index;
    longint submit_cycle;
  } tb_job_t;

  typedef struct {
    int unsigned tag;
    int status;
    bit score_only;
    bit retried;
    bit phase;
    int cigar_words;
    int score;
    int query_start;
    int query_end;
    int target_start;
    int target_end;
    int desc_index;
    bit dropped;
    int reserved_flags;
    int drop_row;
    longint unsigned cigar_first;
  } tb_cpl_t;

  // clock and reset
  logic   clk = 0;
  logic   rst_n = 0;
  longint cycle = 0;

  always #1 clk = ~clk;
  int reset_cycles = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
  end

  // ports
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_arid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [3:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [255:0] m_axi_wdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic irq;

  // a synthesized netlist has its sizes built in
`ifdef MSW_GATE_LEVEL
  msw_top u_top (
`else
  msw_top #(
      .NUM_CORES(NUM_CORES),
      .PES_PER_CORE(PES_PER_CORE),
      .TB_STORE_KIB(TB_STORE_KIB)
  ) u_top (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .irq(irq)
  );

  msw_axil_host u_host (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr(s_axil_awaddr),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .bresp(s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr(s_axil_araddr),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp)
  );

  msw_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp)
  );

  // ports refuse transfers in reset
  property quiet_in_reset;
    @(posedge clk) !rst_n && reset_cycles > 0 |-> !(s_axil_awready || s_axil_wready || s_axil_arready ||
                                s_axil_bvalid || s_axil_rvalid || m_axi_arvalid ||
                                m_axi_awvalid || m_axi_wvalid || m_axi_rready ||
                                m_axi_bready || irq);
  endproperty
  assert property (quiet_in_reset)
  else fail("a port is active in reset");

  property known_after_reset;
    @(posedge clk) rst_n && cycle > 0 |-> !$isunknown(
        {
          s_axil_awready,
          s_axil_wready,
          s_axil_arready,
          s_axil_bvalid,
          s_axil_rvalid,
          m_axi_arvalid,
          m_axi_awvalid,
          m_axi_wvalid,
          m_axi_rready,
          m_axi_bready,
          irq
        }
    );
  endproperty
  assert property (known_after_reset)
  else fail("a control output is unknown");

  property ar_held;
    @(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
        m_axi_arvalid && $stable(
        {m_axi_arid, m_axi_araddr, m_axi_arlen}
    );
  endproperty
  assert property (ar_held)
  else fail("AR changed before it was accepted");

  property aw_held;
    @(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
        m_axi_awvalid && $stable(
        {m_axi_awid, m_axi_awaddr, m_axi_awlen}
    );
  endproperty
  assert property (aw_held)
  else fail("AW changed before it was accepted");

  property w_held;
    @(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
        {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
    );
  endproperty
  assert property (w_held)
  else fail("W changed before it was accepted");

  // scoreboard state
  tb_job_t pending[int unsigned];
  int errors = 0;
  int completed = 0;
  int status_count[16];
  int serial = 0;
  string test_name;
  string report_name;

  int dq_log2 = 6;
  int cq_log2 = 6;
  int dq_tail = 0;
  int cq_head = 0;
  bit monitor_on = 0;
  int unsigned irq_seen = 0;
  int unsigned irq_enable = 5'h1F;
  logic [15:0] isolated_cores = 0;
  longint unsigned heap_next = HEAP_BASE;
  longint first_submit_cycle = -1;
  longint last_completion_cycle = -1;
  bit quiet_monitor = 0;

  // completions kept by tag, for tests that compare two runs of one pair
  bit keep_completions = 0;
  tb_cpl_t kept_cpl[int unsigned];
  string kept_cigar[int unsigned];

  // fault tests clear this, because a healthy run must leave the RAS state untouched
  bit expect_clean_ras = 1;
  longint reset_release_cycle = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // register access

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    u_host.write(addr, data);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    u_host.read(addr, data);
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] expected, input string name);
    logic [31:0] value;
    reg_read(addr, value);
    if ((value & mask) !== (expected & mask))
      fail($sformatf("%s reads 0x%08h, expected 0x%08h (mask 0x%08h)", name, value, expected, mask
           ));
  endtask

  task automatic read_counter(input logic [11:0] addr_lo, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(addr_lo, low);
    reg_read(addr_lo + 12'h4, high);
    value = {high, low};
  endtask

  // reset and ring set-up

  task automatic apply_reset(input int cycles);
    rst_n <= 0;
    u_host.reset_channels();
    repeat (cycles) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    reset_release_cycle = cycle;
  endtask

  task automatic setup_rings(input int dq_size_log2, input int cq_size_log2);
    dq_log2 = dq_size_log2;
    cq_log2 = cq_size_log2;
    dq_tail = 0;
    cq_head = 0;
    reg_write(REG_DQ_BASE_LO, DQ_BASE[31:0]);
    reg_write(REG_DQ_BASE_HI, DQ_BASE[63:32]);
    reg_write(REG_DQ_SIZE_LOG2, dq_log2);
    reg_write(REG_CQ_BASE_LO, CQ_BASE[31:0]);
    reg_write(REG_CQ_BASE_HI, CQ_BASE[63:32]);
    reg_write(REG_CQ_SIZE_LOG2, cq_log2);
    reg_write(REG_IRQ_ENABLE, irq_enable);
    u_mem.allow_writes(CQ_BASE, CQ_BASE + (32 << cq_log2) - 1);
    reg_write(REG_CTRL, 32'h1);
  endtask

  // host buffers

  function automatic longint unsigned allocate(input int bytes, input int align,
                                               input int max_skew);
    longint unsigned addr;
    addr = heap_next + $urandom_range(0, max_skew);
    addr = (addr + align - 1) / align * align;
    heap_next = addr + bytes + 64;
    return addr;
  endfunction

  // bases 4 are sometimes stored as another N code
  function automatic void store_sequence(input longint unsigned addr, input byte unsigned bases[$],
                                         input bit vary_n);
    byte unsigned code;
    foreach (bases[k]) begin
      code = bases[k];
      if (code == 4 && vary_n) code = $urandom_range(4, 15);
      u_mem.poke_nibble(addr, k, code);
    end
  endfunction

  // job planning

  function automatic int longest_healthy_run();
    int best;
    int run;
    best = 0;
    run  = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      run = isolated_cores[c] ? 0 : run + 1;
      if (run > best) best = run;
    end
    return best;
  endfunction

  // TB_OVERFLOW is accepted only once the steps per core pass half of what the
  // store holds uncompressed, because the code's capacity is not known here.
  function automatic bit overflow_possible(input tb_job_t t);
    longint rows_per_pass;
    longint period;
    longint passes;
    longint steps;
    longint raw_steps;

    // a raw record wider than a store word can build a backlog that overflows on a short job
    if (PES_PER_CORE >= TB_STORE_KIB) return 1;
    rows_per_pass = (1 << t.group_log2) * PES_PER_CORE;
    period = 2 * rows_per_pass + 8 * (1 << t.group_log2) + 40 + ref_step(t.job);
    if (t.job.band_width > period) period = t.job.band_width;
    passes = (t.job.query.size() + rows_per_pass - 1) / rows_per_pass;
    steps = passes * period + t.job.band_width + 2 * PES_PER_CORE;
    raw_steps = longint'(TB_STORE_KIB) * 1024 * 8 / (PES_PER_CORE * 4);
    return steps * 2 > raw_steps;
  endfunction

  function automatic void plan_job(inout tb_job_t t);
    bit invalid;
    t.job.mode = t.mode_field;
    t.job.pass_rows = PES_PER_CORE << t.group_log2;
    invalid = ref_job_invalid(t.job, t.group_log2) || (!t.score_only && t.cigar_addr[1:0] != 2'b00);
    t.expected.cigar.delete();
    t.retried = 0;
    t.check_result = 1;
    if (invalid) begin
      t.allowed = 1 << STATUS_INVALID;
      return;
    end
    if ((1 << t.group_log2) > NUM_CORES || (1 << t.group_log2) > longest_healthy_run()) begin
      t.allowed = 1 << STATUS_NO_CORES;
      return;
    end
    if (t.score_only) begin
      ref_score(t.job, t.expected);
      t.allowed = 1 << (ref_unreached(t.job, t.expected) ? STATUS_UNREACHED : STATUS_OK);
      return;
    end
    ref_align(t.job, t.expected);
    if (ref_unreached(t.job, t.expected)) begin
      t.allowed = 1 << STATUS_UNREACHED;
      return;
    end
    if (t.expected.cigar.size() > t.cigar_cap) t.allowed = 1 << STATUS_CIGAR_OVERFLOW;
    else t.allowed = 1 << STATUS_OK;
    if (!t.expected.empty && overflow_possible(t)) t.allowed |= 1 << STATUS_TB_OVERFLOW;
  endfunction

  function automatic tb_job_t new_job(input int mode, input int group_log2, input bit score_only,
                                      input byte unsigned query[$], input byte unsigned target[$],
                                      input int band_lo, input int band_width);
    tb_job_t t;
    t.mode_field = mode;
    t.group_log2 = group_log2;
    t.score_only = score_only;
    t.job.mode = mode;
    t.job.gap_open = 5;
    t.job.gap_extend = 2;
    for (int q = 0; q < 5; q++) begin
      for (int s = 0; s < 5; s++) begin
        if (q == 4 || s == 4) t.job.matrix[q*5+s] = -1;
        else t.job.matrix[q*5+s] = (q == s) ? 3 : -4;
      end
    end
    t.job.band_lo = band_lo;
    t.job.band_width = band_width;
    t.job.query = query;
    t.job.target = target;
    t.cigar_cap = 0;
    t.tag = 32'h5A00_0000 + serial;
    serial++;
    return t;
  endfunction

  // place sequences and buffers, then compute the expectation
  task automatic place_job(inout tb_job_t t, input int cigar_cap);
    t.query_addr  = allocate((t.job.query.size() + 1) / 2, 1, 4095);
    t.target_addr = allocate((t.job.target.size() + 1) / 2, 1, 4095);
    store_sequence(t.query_addr, t.job.query, 1);
    store_sequence(t.target_addr, t.job.target, 1);
    if (cigar_cap < 0) cigar_cap = t.job.query.size() + t.job.target.size() + 4;
    t.cigar_cap  = cigar_cap;
    t.cigar_addr = allocate(4 * cigar_cap + 4, 4, 255);
    u_mem.allow_writes(t.cigar_addr, t.cigar_addr + 4 * cigar_cap - 1);
    plan_job(t);
  endtask

  function automatic void random_band(input int rows, input int cols, input int mode,
                                      input int max_width, output int band_lo,
                                      output int band_width);
    band_width = $urandom_range(1, max_width);
    case (mode)
      1: begin
        band_lo = cols - rows - $urandom_range(0, band_width - 1);
      end
      default: begin
        band_lo = -$urandom_range(0, band_width / 2) - $urandom_range(0, 8);
      end
    endcase
  endfunction

  // a random job of the given shape with substitutions and indels
  task automatic random_job(output tb_job_t t, input int mode, input int group_log2,
                            input bit score_only, input int rows, input int cols,
                            input int max_width);
    byte unsigned query[$];
    byte unsigned target[$];
    int band_lo;
    int band_width;
    int attempts;
    attempts = 0;
    do begin
      ref_random_pair(rows, cols, 50, 10, query, target);
      random_band(rows, cols, mode, max_width, band_lo, band_width);
      t = new_job(mode, group_log2, score_only, query, target, band_lo, band_width);
      attempts++;
    end while (ref_job_invalid(
        t.job, group_log2
    ) && attempts < 50);
    if ($urandom_range(0, 3) == 0) begin
      t.job.gap_open   = $urandom_range(0, 20);
      t.job.gap_extend = $urandom_range(0, 6);
      for (int k = 0; k < 25; k++) t.job.matrix[k] = $urandom_range(0, 63) - 32;
    end
    place_job(t, -1);
  endtask

  // descriptor and completion layout

  task automatic write_descriptor(input tb_job_t t, input int index);
    longint unsigned slot;
    logic [159:0] matrix;
    logic [31:0] control;
    slot = DQ_BASE + 64 * (index % (1 << dq_log2));
    for (int k = 0; k < 25; k++) matrix[6*k+:6] = t.job.matrix[k];
    matrix[159:150] = $urandom;
    u_mem.poke32(slot + 32'h00, t.tag);
    control = $urandom;
    control[1:0] = 2'(t.mode_field);
    control[2] = t.score_only;
    control[6:4] = 3'(t.group_log2);
    control[14:8] = 7'(t.job.band_shift);
    control[31:16] = 16'(t.job.zdrop);
    u_mem.poke32(slot + 32'h04, control);
    u_mem.poke32(slot + 32'h08, t.query_addr[31:0]);
    u_mem.poke32(slot + 32'h0C, t.query_addr[63:32]);
    u_mem.poke32(slot + 32'h10, t.target_addr[31:0]);
    u_mem.poke32(slot + 32'h14, t.target_addr[63:32]);
    u_mem.poke32(slot + 32'h18, t.cigar_addr[31:0]);
    u_mem.poke32(slot + 32'h1C, t.cigar_addr[63:32]);
    u_mem.poke32(slot + 32'h20, {16'(t.job.target.size()), 16'(t.job.query.size())});
    u_mem.poke32(slot + 32'h24, {16'(t.job.band_width), 16'(t.job.band_lo)});
    u_mem.poke32(slot + 32'h28, {16'(t.cigar_cap), 8'(t.job.gap_extend), 8'(t.job.gap_open)});
    for (int k = 0; k < 5; k++) u_mem.poke32(slot + 32'h2C + 4 * k, matrix[32*k+:32]);
  endtask

  function automatic tb_cpl_t read_completion(input int index);
    longint unsigned slot;
    int unsigned word[8];
    tb_cpl_t c;
    slot = CQ_BASE + 32 * (index % (1 << cq_log2));
    for (int k = 0; k < 8; k++) word[k] = u_mem.peek32(slot + 4 * k);
    c.tag = word[0];
    c.status = word[1][7:0];
    c.score_only = word[1][8];
    c.retried = word[1][9];
    c.dropped = word[1][10];
    c.reserved_flags = word[1][14:11];
    c.phase = word[1][15];
    c.cigar_words = word[1][31:16];
    c.score = word[2];
    c.query_start = word[3][15:0];
    c.query_end = word[3][31:16];
    c.target_start = word[4][15:0];
    c.target_end = word[4][31:16];
    c.desc_index = word[5][15:0];
    c.drop_row = word[5][31:16];
    c.cigar_first = {word[7], word[6]};
    return c;
  endfunction

  // submission

  task automatic queue_job(inout tb_job_t t);
    t.desc_index   = dq_tail % (1 << dq_log2);
    t.submit_cycle = cycle;
    if (first_submit_cycle < 0) first_submit_cycle = cycle;
    write_descriptor(t, dq_tail);
    pending[t.tag] = t;
    dq_tail++;
  endtask

  task automatic ring_tail();
    reg_write(REG_DQ_TAIL, dq_tail & 16'hFFFF);
  endtask

  task automatic submit(inout tb_job_t t);
    wait_ring_space();
    queue_job(t);
    ring_tail();
  endtask

  task automatic wait_ring_space();
    logic [31:0] head;
    forever begin
      reg_read(REG_DQ_HEAD, head);
      if (((dq_tail - int'(head[15:0])) & 16'hFFFF) < (1 << dq_log2)) break;
      repeat (50) @(posedge clk);
    end
  endtask

  // completion checks

  function automatic string status_name(input int status);
    case (status)
      0: return "OK";
      1: return "TB_OVERFLOW";
      2: return "CIGAR_OVERFLOW";
      3: return "INVALID";
      4: return "NO_CORES";
      5: return "ABORTED";
      6: return "WATCHDOG";
      7: return "MEM_ERROR";
      8: return "DMA_SLVERR";
      9: return "DMA_DECERR";
      10: return "LINK_ERROR";
      11: return "UNREACHED";
      default: return $sformatf("status %0d", status);
    endcase
  endfunction

  function automatic string describe(input tb_job_t t);
    return $sformatf(
        "tag %08h mode %0d g %0d%s Nq %0d Nt %0d lo %0d W %0d S %0d o %0d e %0d",
        t.tag,
        t.mode_field,
        t.group_log2,
        t.score_only ? " score-only" : "",
        t.job.query.size(),
        t.job.target.size(),
        t.job.band_lo,
        t.job.band_width,
        t.job.band_shift,
        t.job.gap_open,
        t.job.gap_extend
    );
  endfunction

  task automatic check_field(input tb_job_t t, input string field, input longint seen,
                             input longint expected);
    if (seen != expected)
      fail($sformatf("%s: %s %0d, expected %0d", describe(t), field, seen, expected));
  endtask

  task automatic check_cigar(input tb_job_t t, input tb_cpl_t c);
    int count;
    int unsigned word;
    ref_result_t seen;
    string why;
    count = t.expected.cigar.size();
    check_field(t, "cigar_words", c.cigar_words, (count > 65535) ? 65535 : count);
    check_field(t, "cigar_first", c.cigar_first, t.cigar_addr + 4 * (t.cigar_cap - count));
    seen = t.expected;
    seen.cigar.delete();
    for (int k = 0; k < count; k++) begin
      word = u_mem.peek32(c.cigar_first + 4 * k);
      seen.cigar.push_back(word);
      if (word != t.expected.cigar[k]) begin
        fail($sformatf(
             "%s: CIGAR word %0d is %08h, expected %08h (%s)",
             describe(
                 t
             ),
             k,
             word,
             t.expected.cigar[k],
             ref_cigar_string(
                 t.expected.cigar
             )
             ));
        break;
      end
    end
    seen.score = c.score;
    seen.query_start = c.query_start;
    seen.query_end = c.query_end;
    seen.target_start = c.target_start;
    seen.target_end = c.target_end;
    if (!ref_rescore(t.job, seen, why))
      fail($sformatf(
           "%s: written CIGAR %s does not rescore: %s",
           describe(
               t
           ),
           ref_cigar_string(
               seen.cigar
           ),
           why
           ));
  endtask

  task automatic check_overflow_buffer(input tb_job_t t, input tb_cpl_t c);
    int count;
    int unsigned word;
    count = t.expected.cigar.size();
    check_field(t, "cigar_words", c.cigar_words, (count > 65535) ? 65535 : count);
    check_field(t, "cigar_first", c.cigar_first, t.cigar_addr);
    for (int k = 0; k < t.cigar_cap; k++) begin
      word = u_mem.peek32(t.cigar_addr + 4 * k);
      if (word != t.expected.cigar[count-t.cigar_cap+k]) begin
        fail($sformatf(
             "%s: overflowed buffer word %0d is %08h, expected %08h",
             describe(
                 t
             ),
             k,
             word,
             t.expected.cigar[count-t.cigar_cap+k]
             ));
        break;
      end
    end
  endtask

  // the CIGAR words as the buffer holds them, whatever the model expects
  function automatic void keep_completion(input tb_job_t t, input tb_cpl_t c);
    int unsigned words[$];
    int count;
    kept_cpl[c.tag] = c;
    count = (c.cigar_words > t.cigar_cap) ? t.cigar_cap : c.cigar_words;
    if (c.cigar_first != 0)
      for (int k = 0; k < count; k++) words.push_back(u_mem.peek32(c.cigar_first + 4 * k));
    kept_cigar[c.tag] = ref_cigar_string(words);
  endfunction

  task automatic check_completion(input tb_cpl_t c, input int index);
    tb_job_t t;
    bit good;
    if (!pending.exists(c.tag)) begin
      fail($sformatf(
           "completion %0d has unknown or repeated tag %08h (status %s)",
           index,
           c.tag,
           status_name(
               c.status
           )
           ));
      return;
    end
    t = pending[c.tag];
    pending.delete(c.tag);
    if (keep_completions) keep_completion(t, c);
    completed++;
    last_completion_cycle = cycle;
    if (c.status < 16) status_count[c.status]++;
    if (!quiet_monitor) begin
      $display("%0t: completion %0d tag %08h %s%s score %0d q %0d..%0d t %0d..%0d n %0d", $time,
               index, c.tag, status_name(c.status), c.retried ? " retried" : "", c.score,
               c.query_start, c.query_end, c.target_start, c.target_end, c.cigar_words);
    end

    check_field(t, "phase", c.phase, ((index >> cq_log2) & 1) == 0);
    check_field(t, "desc_index", c.desc_index, t.desc_index);
    check_field(t, "reserved flags", c.reserved_flags, 0);
    good = c.status == STATUS_OK || c.status == STATUS_TB_OVERFLOW ||
        c.status == STATUS_CIGAR_OVERFLOW;
    check_field(t, "dropped", c.dropped, good && t.check_result && t.expected.dropped);
    check_field(t, "drop_row", c.drop_row,
                (good && t.check_result && t.expected.dropped) ? t.expected.drop_row : 0);
    check_field(t, "score_only", c.score_only, t.score_only);
    if (t.retried >= 0) check_field(t, "retried", c.retried, t.retried);
    if (c.status > 15 || !t.allowed[c.status]) begin
      fail($sformatf(
           "%s: status %s, allowed mask %04h (%s)",
           describe(
               t
           ),
           status_name(
               c.status
           ),
           t.allowed,
           ref_result_string(
               t.expected
           )
           ));
      return;
    end
    if (!t.check_result) return;

    // a result without a path has every field 0, but for the NEG_INF score of UNREACHED
    if (!good) begin
      check_field(t, "score", c.score, (c.status == STATUS_UNREACHED) ? REF_NEG_INF : 0);
      check_field(t, "query_start", c.query_start, 0);
      check_field(t, "query_end", c.query_end, 0);
      check_field(t, "target_start", c.target_start, 0);
      check_field(t, "target_end", c.target_end, 0);
      check_field(t, "cigar_words", c.cigar_words, 0);
      check_field(t, "cigar_first", c.cigar_first, 0);
      return;
    end

    check_field(t, "score", c.score, t.expected.score);
    check_field(t, "query_end", c.query_end, t.expected.query_end);
    check_field(t, "target_end", c.target_end, t.expected.target_end);
    if (t.expected.empty) begin
      check_field(t, "query_start", c.query_start, 0);
      check_field(t, "target_start", c.target_start, 0);
      check_field(t, "cigar_words", c.cigar_words, 0);
      if (!(t.score_only && c.cigar_first == 0))
        check_field(t, "cigar_first", c.cigar_first, t.cigar_addr + 4 * t.cigar_cap);
      return;
    end
    if (t.score_only || c.status == STATUS_TB_OVERFLOW) begin
      check_field(t, "query_start", c.query_start, 0);
      check_field(t, "target_start", c.target_start, 0);
      check_field(t, "cigar_words", c.cigar_words, 0);
      check_field(t, "cigar_first", c.cigar_first, 0);
      return;
    end
    check_field(t, "query_start", c.query_start, t.expected.query_start);
    check_field(t, "target_start", c.target_start, t.expected.target_start);
    if (c.status == STATUS_CIGAR_OVERFLOW) check_overflow_buffer(t, c);
    else check_cigar(t, c);
  endtask

  // completion monitor

  task automatic consume_completions();
    logic [31:0] tail;
    tb_cpl_t c;
    reg_read(REG_CQ_TAIL, tail);
    if (((int'(tail[15:0]) - cq_head) & 16'hFFFF) > (1 << cq_log2))
      fail($sformatf("CQ_TAIL %0d runs more than a ring ahead of CQ_HEAD %0d", tail[15:0], cq_head
           ));
    if (tail[15:0] == cq_head[15:0]) return;
    while (cq_head[15:0] != tail[15:0]) begin
      c = read_completion(cq_head);
      check_completion(c, cq_head);
      cq_head++;
    end
    reg_write(REG_CQ_HEAD, cq_head & 16'hFFFF);
  endtask

  task automatic service_interrupts();
    logic [31:0] status;
    reg_read(REG_IRQ_STATUS, status);
    irq_seen |= status;
    if (status != 0) reg_write(REG_IRQ_STATUS, status);
    consume_completions();
  endtask

  task automatic monitor_loop();
    forever begin
      fork
        wait (irq === 1'b1);
        repeat (200) @(posedge clk);
      join_any
      disable fork;
      if (monitor_on && rst_n) service_interrupts();
      else @(posedge clk);
    end
  endtask

  task automatic wait_all(input longint timeout);
    longint start;
    start = cycle;
    while (pending.size() > 0 && cycle - start < timeout) @(posedge clk);
    if (pending.size() > 0) begin
      foreach (pending[tag])
      fail($sformatf("no completion for %s after %0d cycles", describe(pending[tag]), timeout));
      pending.delete();
    end
  endtask

  task automatic wait_idle(input longint timeout);
    logic [31:0] status;
    longint start;
    start = cycle;
    do begin
      repeat (20) @(posedge clk);
      reg_read(REG_STATUS, status);
    end while (!status[0] && cycle - start < timeout);
    if (!status[0]) fail("STATUS.idle stays 0");
  endtask

  task automatic dump_ras_log();
    logic [31:0] count;
    logic [31:0] word0;
    logic [31:0] word1;
    reg_read(REG_RAS_LOG_COUNT, count);
    for (int k = 0; k < count[4:0]; k++) begin
      reg_read(REG_RAS_LOG_W0, word0);
      reg_read(REG_RAS_LOG_W1, word1);
      $display("RAS log: kind %0d source %0d core %0d info %04h cycle %0d", word0[3:0], word0[7:4],
               word0[11:8], word0[31:16], word1);
      reg_write(REG_RAS_LOG_POP, 1);
    end
  endtask

  typedef struct {
    int kind;
    int source;
    int core;
    int info;
    longint stamp;
  } tb_ras_entry_t;

  tb_ras_entry_t ras_entries[$];

  // pops the whole log into ras_entries
  task automatic collect_ras_log();
    logic [31:0] count;
    logic [31:0] word0;
    logic [31:0] word1;
    tb_ras_entry_t entry;
    reg_read(REG_RAS_LOG_COUNT, count);
    for (int k = 0; k < count[4:0]; k++) begin
      reg_read(REG_RAS_LOG_W0, word0);
      reg_read(REG_RAS_LOG_W1, word1);
      entry.kind = word0[3:0];
      entry.source = word0[7:4];
      entry.core = word0[11:8];
      entry.info = word0[31:16];
      entry.stamp = word1;
      ras_entries.push_back(entry);
      reg_write(REG_RAS_LOG_POP, 1);
    end
  endtask

  function automatic int ras_kind_count(input int kind);
    int count;
    count = 0;
    foreach (ras_entries[k]) if (ras_entries[k].kind == kind) count++;
    return count;
  endfunction

  function automatic int ras_kind_source_count(input int kind, input int source);
    int count;
    count = 0;
    foreach (ras_entries[k]) if (ras_entries[k].kind == kind && ras_entries[k].source == source) count++;
    return count;
  endfunction

  task automatic check_ras_clean();
    logic [31:0] value;
    service_interrupts();
    reg_read(REG_RAS_CORR, value);
    if (value != 0) fail($sformatf("RAS_CORR reads %0d after a run with no fault", value));
    reg_read(REG_RAS_UNCORR, value);
    if (value != 0) fail($sformatf("RAS_UNCORR reads %0d after a run with no fault", value));
    reg_read(REG_RAS_LOG_COUNT, value);
    if (value != 0) begin
      fail($sformatf("RAS_LOG_COUNT reads %08h after a run with no fault", value));
      dump_ras_log();
    end
    if (irq_seen[IRQ_RAS]) fail("RAS interrupt raised in a run with no fault");
  endtask

  // first read address handshake that touches [lo, hi]
  task automatic wait_read(input longint unsigned lo, input longint unsigned hi,
                           input longint timeout, output bit seen);
    longint start;
    start = cycle;
    seen  = 0;
    while (!seen && cycle - start < timeout) begin
      @(posedge clk);
      if (m_axi_arvalid && m_axi_arready && m_axi_araddr <= hi &&
          m_axi_araddr + 32 * (m_axi_arlen + 1) - 1 >= lo)
        seen = 1;
    end
  endtask

  // ring-link corruption, one flipped bit per forced flit, held from one falling edge to the next
  int crc_period = 0;
  longint crc_injected = 0;
  bit crc_on = 0;
  bit handoff_watch = 0;
  longint handoff_wire[$];

`ifndef MSW_GATE_LEVEL
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_link
    flit_t cw_bad;
    flit_t ccw_bad;

    always @(negedge clk) begin
      if (crc_on && rst_n && $urandom_range(0, crc_period - 1) == 0) begin
        cw_bad = u_top.ring_cw[c];
        cw_bad[$urandom_range(0, FLIT_W-1)] ^= 1'b1;
        force u_top.ring_cw[c] = cw_bad;
        crc_injected++;
        @(negedge clk);
        release u_top.ring_cw[c];
      end
    end

    // walker handoffs on the wire
    always @(posedge clk) begin
      if (handoff_watch && rst_n && u_top.ring_ccw[c].body.data &&
          u_top.ring_ccw[c].body.hdr.ftype == FLIT_HANDOFF)
        handoff_wire.push_back(cycle);
    end

    always @(negedge clk) begin
      if (crc_on && rst_n && $urandom_range(0, crc_period - 1) == 0) begin
        ccw_bad = u_top.ring_ccw[c];
        ccw_bad[$urandom_range(0, FLIT_W-1)] ^= 1'b1;
        force u_top.ring_ccw[c] = ccw_bad;
        crc_injected++;
        @(negedge clk);
        release u_top.ring_ccw[c];
      end
    end
  end

`endif

  // shared-buffer bit flips through the macro models
  `include "msw_top_flip.svh"

  // traceback store writes, block index entries and space
  `include "msw_top_store_watch.svh"

  // tests
  `include "msw_top_tests.svh"
  `include "msw_top_link_tests.svh"
  `include "msw_top_zdrop_fault_tests.svh"
  `include "msw_top_zdrop_wait_tests.svh"
  `include "msw_top_band_tests.svh"
  `include "msw_top_zdrop_tests.svh"
  `include "msw_top_response_tests.svh"
  `include "msw_top_load_tests.svh"
  `include "msw_top_walk_tests.svh"
  `include "msw_top_settle_tests.svh"

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("name=%s", report_name)) report_name = test_name;
    for (int k = 0; k < 16; k++) status_count[k] = 0;
    u_mem.check_writes = 1;
    fork
      monitor_loop();
    join_none
    run_test(test_name);
    if (expect_clean_ras && rst_n) check_ras_clean();
    if (u_host.errors != 0) errors += u_host.errors;
    if (u_mem.protocol_errors != 0) errors += u_mem.protocol_errors;
    if (errors != 0 && rst_n) dump_ras_log();
    if (errors == 0) begin
      $display("TEST top_%s PASS (%0d completions)", report_name, completed);
    end else begin
      $display("TEST top_%s FAIL %0d errors", report_name, errors);
      $fatal(1, "top_%s failed", report_name);
    end
    $finish;
  end

endmodule
