module tb_dma;
  import msw_pkg::*;

  localparam int NUM_CORES = 16;
  localparam int PES_PER_CORE = 16;
  localparam int SLOT_WORDS = SBUF_WORDS / NUM_CORES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  msw_axi_if axi ();
  msw_desc_if desc ();
  msw_dma_job_if job ();
  msw_fill_if fill[NUM_CORES] ();
  msw_sbuf_rd_if dma_rd ();
  msw_sbuf_wr_if dma_wr ();
  msw_sbuf_rd_if core_rd[NUM_CORES] ();
  msw_sbuf_wr_if core_wr[NUM_CORES] ();

  host_cfg_t cfg;
  dma_sts_t sts;
  ras_evt_t dma_ras;
  ras_evt_t sbuf_ras;
  logic slot_clear_valid = 1'b0;
  slot_t slot_clear = '0;
  spill_count_t spill_commit[NUM_CORES];

  msw_dma #(
      .NUM_CORES   (NUM_CORES),
      .PES_PER_CORE(PES_PER_CORE)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .axi    (axi),
      .cfg    (cfg),
      .sts    (sts),
      .desc   (desc),
      .job    (job),
      .fill   (fill),
      .sbuf_rd(dma_rd),
      .sbuf_wr(dma_wr),
      .ras    (dma_ras)
  );

  msw_sbuf #(
      .NUM_CORES(NUM_CORES)
  ) u_sbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_rd         (core_rd),
      .core_wr         (core_wr),
      .dma_rd          (dma_rd),
      .dma_wr          (dma_wr),
      .slot_clear_valid(slot_clear_valid),
      .slot_clear      (slot_clear),
      .spill_commit    (spill_commit),
      .ras             (sbuf_ras)
  );

  int errors = 0;
  int cycle = 0;
  string test_name;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string reason);
    errors++;
    $error("%s", reason);
  endtask

  // host memory with latency, back-pressure, interleaved returns and error responses
  msw_axi_mem #(
      .MAX_WRITE_BEATS(2),
      .ZERO_FILL      (1)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(axi.arvalid),
      .arready(axi.arready),
      .arid   (axi.arid),
      .araddr (axi.araddr),
      .arlen  (axi.arlen),
      .arsize (axi.arsize),
      .arburst(axi.arburst),
      .rvalid (axi.rvalid),
      .rready (axi.rready),
      .rid    (axi.rid),
      .rdata  (axi.rdata),
      .rresp  (axi.rresp),
      .rlast  (axi.rlast),
      .awvalid(axi.awvalid),
      .awready(axi.awready),
      .awid   (axi.awid),
      .awaddr (axi.awaddr),
      .awlen  (axi.awlen),
      .awsize (axi.awsize),
      .awburst(axi.awburst),
      .wvalid (axi.wvalid),
      .wready (axi.wready),
      .wdata  (axi.wdata),
      .wstrb  (axi.wstrb),
      .wlast  (axi.wlast),
      .bvalid (axi.bvalid),
      .bready (axi.bready),
      .bid    (axi.bid),
      .bresp  (axi.bresp)
  );

  initial begin
    u_mem.latency_min = 0;
    u_mem.latency_max = 40;
    u_mem.ready_permille = 300;
    u_mem.valid_gap_permille = 250;
  end

  // core side of the buffer and the fill interfaces
  logic        [NUM_CORES-1:0]       rd_valid = '0;
  sbuf_addr_t  [NUM_CORES-1:0]       rd_addr = '0;
  logic        [NUM_CORES-1:0]       wr_valid = '0;
  sbuf_addr_t  [NUM_CORES-1:0]       wr_addr = '0;
  sbuf_data_t  [NUM_CORES-1:0]       wr_data = '0;
  sbuf_lanes_t [NUM_CORES-1:0]       wr_lanes = '0;
  logic        [NUM_CORES-1:0][15:0] query_taken = '0;
  logic        [NUM_CORES-1:0][15:0] cigar_staged = '0;
  logic        [NUM_CORES-1:0]       rd_ready;
  logic        [NUM_CORES-1:0]       rsp_valid;
  sbuf_data_t  [NUM_CORES-1:0]       rsp_data;
  logic        [NUM_CORES-1:0]       wr_ready;
  logic        [NUM_CORES-1:0]       wr_ack;
  logic        [NUM_CORES-1:0]       target_ready;
  logic        [NUM_CORES-1:0][ 9:0] target_words;
  logic        [NUM_CORES-1:0][15:0] query_ready;
  logic        [NUM_CORES-1:0][15:0] cigar_drained;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    assign core_rd[c].req_valid = rd_valid[c];
    assign core_rd[c].req_addr = rd_addr[c];
    assign core_rd[c].rsp_ready = 1'b1;
    assign rd_ready[c] = core_rd[c].req_ready;
    assign rsp_valid[c] = core_rd[c].rsp_valid;
    assign rsp_data[c] = core_rd[c].rsp_data;
    assign core_wr[c].req_valid = wr_valid[c];
    assign core_wr[c].req_addr = wr_addr[c];
    assign core_wr[c].req_data = wr_data[c];
    assign core_wr[c].req_lanes = wr_lanes[c];
    assign core_wr[c].req_spill = 1'b0;
    assign wr_ready[c] = core_wr[c].req_ready;
    assign wr_ack[c] = core_wr[c].ack;
    assign fill[c].query_taken = query_taken[c];
    assign fill[c].cigar_staged = cigar_staged[c];
    assign target_ready[c] = fill[c].target_ready;
    assign target_words[c] = fill[c].target_words;
    assign query_ready[c] = fill[c].query_ready;
    assign cigar_drained[c] = fill[c].cigar_drained;
  end

  task automatic buffer_read(int c, sbuf_addr_t address, output sbuf_data_t data);
    @(negedge clk);
    rd_valid[c] = 1'b1;
    rd_addr[c]  = address;
    forever begin
      bit taken;
      taken = rd_ready[c];
      @(posedge clk);
      if (taken) break;
      @(negedge clk);
    end
    @(negedge clk);
    rd_valid[c] = 1'b0;
    while (!rsp_valid[c]) @(negedge clk);
    data = rsp_data[c];
  endtask

  task automatic buffer_write(int c, sbuf_addr_t address, sbuf_data_t data, sbuf_lanes_t lanes);
    @(negedge clk);
    wr_valid[c] = 1'b1;
    wr_addr[c]  = address;
    wr_data[c]  = data;
    wr_lanes[c] = lanes;
    forever begin
      bit taken;
      taken = wr_ready[c];
      @(posedge clk);
      if (taken) break;
      @(negedge clk);
    end
    @(negedge clk);
    wr_valid[c] = 1'b0;
    while (!wr_ack[c]) @(posedge clk);
  endtask

  // scheduler side
  semaphore dispatch_lock = new(1);
  semaphore flush_lock = new(1);
  initial begin
    job.fetch_valid = 1'b0;
    job.fetch_zdrop = 1'b0;
    job.run_valid = 1'b0;
    job.flush_valid = 1'b0;
    job.stop_valid = 1'b0;
    job.settle_slots = '0;
    job.cpl_valid = 1'b0;
    desc.ready = 1'b0;
    cfg = '0;
  end

  task automatic dispatch(int slot, int epoch, int group_log2, longint query_addr, int query_len,
                          longint target_addr, int target_len, longint cigar_addr, int cigar_cap,
                          bit score_only, bit zdrop = 1'b0);
    dispatch_lock.get();
    @(negedge clk);
    job.fetch_valid = 1'b1;
    job.fetch_slot = slot_t'(slot);
    job.fetch_epoch = epoch_t'(epoch);
    job.fetch_group_log2 = 3'(group_log2);
    job.fetch_query_addr = query_addr;
    job.fetch_query_len = qlen_t'(query_len);
    job.fetch_target_addr = target_addr;
    job.fetch_target_len = tlen_t'(target_len);
    job.fetch_cigar_addr = cigar_addr;
    job.fetch_cigar_cap = 16'(cigar_cap);
    job.fetch_score_only = score_only;
    job.fetch_zdrop = zdrop;
    @(posedge clk);
    while (!job.fetch_ready) @(posedge clk);
    @(negedge clk);
    job.fetch_valid = 1'b0;
    for (int c = slot; c < slot + (1 << group_log2); c++) begin
      query_taken[c]  = '0;
      cigar_staged[c] = '0;
    end
    dispatch_lock.put();
  endtask

  int fail_count = 0;
  slot_t last_fail_slot;
  logic [1:0] last_fail_resp;
  int ras_count = 0;
  ras_kind_e last_ras_kind;
  int ras_slot_count[NUM_CORES];

  always @(posedge clk) begin
    if (rst_n && job.fail_valid) begin
      fail_count++;
      last_fail_slot = job.fail_slot;
      last_fail_resp = job.fail_resp;
    end
    if (rst_n && dma_ras.valid) begin
      ras_count++;
      last_ras_kind = dma_ras.kind;
      if (dma_ras.kind != RAS_WATCHDOG) ras_slot_count[dma_ras.info[SLOT_W-1:0]]++;
      if (dma_ras.source != RAS_SRC_DMA) fail("event source");
    end
    if (rst_n && sbuf_ras.valid && sbuf_ras.kind != RAS_UNCORRECTED) fail("buffer event");
  end

  task automatic wait_cycles_for(string what, int limit, ref bit flag);
    int waited;
    waited = 0;
    while (!flag) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail({"timeout waiting for ", what});
        break;
      end
    end
  endtask

  // random packed sequence of 4-bit codes at a byte address
  task automatic place_sequence(longint address, int length, ref byte unsigned bases[$]);
    bases.delete();
    for (int j = 0; j < length; j++) bases.push_back(byte'($urandom_range(15)));
    for (int j = 0; j < (length + 1) / 2; j++) begin
      u_mem.poke(address + j, {
                 (2 * j + 1 < length) ? bases[2*j+1][3:0] : 4'($urandom), bases[2*j][3:0]});
    end
  endtask

  task automatic check_region(int core, sbuf_addr_t first_word, byte unsigned bases[$],
                              int first_base, int count, string what);
    sbuf_data_t word;
    for (int w = 0; w < (count + 63) / 64; w++) begin
      buffer_read(core, first_word + sbuf_addr_t'(w), word);
      for (int j = 0; j < 64 && 64 * w + j < count; j++) begin
        if (word[4*j+:4] != bases[first_base+64*w+j][3:0]) begin
          fail($sformatf(
               "%s base %0d: %h, expected %h",
               what,
               64 * w + j,
               word[4*j+:4],
               bases[first_base+64*w+j]
               ));
          return;
        end
      end
    end
  endtask

  // target window and query slices of one job
  task automatic run_fetch(int slot, int group_log2, longint query_addr, int query_len,
                           longint target_addr, int target_len);
    byte unsigned query[$];
    byte unsigned target[$];
    int slice_bases;
    int slices;
    sbuf_addr_t region;
    bit ready;
    place_sequence(query_addr, query_len, query);
    place_sequence(target_addr, target_len, target);
    slice_bases = PES_PER_CORE << group_log2;
    slices = (query_len + slice_bases - 1) / slice_bases;
    region = sbuf_addr_t'(slot * SLOT_WORDS);
    dispatch(slot, 1, group_log2, query_addr, query_len, target_addr, target_len, 64'h0, 0, 1'b1);

    // words landed count up in order, and the words counted are in the buffer. A fork here
    // would make Verilator keep the task's arguments in one copy for all the concurrent
    // fetches of test_fetch_crowded (Verilator issue 7978).
    ready = 1'b0;
    begin
      int waited;
      int landed;
      bit checked;
      waited  = 0;
      landed  = 0;
      checked = 0;
      while (!target_ready[slot] && waited < 20000) begin
        @(negedge clk);
        waited++;
        if (int'(target_words[slot]) < landed) fail("landed target words went down");
        landed = int'(target_words[slot]);
        if (!checked && landed > 0 && !target_ready[slot]) begin
          checked = 1;
          check_region(slot, region + REGION_TARGET, target, 0,
                       (64 * landed < target_len) ? 64 * landed : target_len, "landed target");
        end
      end
      ready = target_ready[slot];
    end
    if (!ready) begin
      fail($sformatf("slot %0d: target never ready", slot));
      return;
    end
    if (int'(target_words[slot]) != (target_len + 63) / 64) begin
      fail($sformatf("slot %0d: %0d target words landed", slot, target_words[slot]));
    end
    for (int c = slot; c < slot + (1 << group_log2); c++) begin
      if (!target_ready[c]) fail("target ready missing on a group core");
    end
    check_region(slot, region + REGION_TARGET, target, 0, target_len, "target");

    for (int k = 0; k < slices; k++) begin
      int waited;
      int count;
      waited = 0;
      while (int'(query_ready[slot]) < k + 1 && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
      if (int'(query_ready[slot]) < k + 1) begin
        fail($sformatf("slot %0d: slice %0d never ready", slot, k));
        return;
      end
      if (int'(query_ready[slot]) > k + 2) fail("slice written ahead of the cores");
      repeat ($urandom_range(30)) @(negedge clk);
      count = (query_len - k * slice_bases < slice_bases) ? query_len - k * slice_bases
                                                           : slice_bases;
      check_region(slot + (1 << group_log2) - 1,
                   region + sbuf_addr_t'(REGION_QUERY + REGION_QUERY_SLICE_WORDS * (k % 2)), query,
                   k * slice_bases, count, $sformatf("slice %0d", k));
      for (int c = slot; c < slot + (1 << group_log2); c++) query_taken[c] = 16'(k + 1);
    end
  endtask

  task automatic test_fetch();
    fork
      run_fetch(0, 0, 64'h1_0000_0013, 300, 64'h2_0000_0FE7, 1024);
      run_fetch(4, 2, 64'h3_0000_0020, 1000, 64'h4_0000_0ABD, 5000);
      run_fetch(9, 0, 64'h5_0000_0001, 17, 64'h6_0000_0005, 1);
      run_fetch(12, 1, 64'h7_0000_07FF, 129, 64'h8_0000_1FE1, 32768);
    join
  endtask

  // sixteen one-core fetches at once, each window and query straddling a 4 KiB page, so that
  // the sixteen reads are all out and a split fetch waits for its next burst
  task automatic test_fetch_crowded();
    u_mem.latency_max = 120;
    for (int slot = 0; slot < 16; slot++) begin
      automatic int s = slot;
      fork
        run_fetch(s, 0, 64'h1_0000_0FE0 + 64'h10000 * s + 64'(s), 300,
                  64'h2_0000_0F00 + 64'h10000 * s + 64'(3 * s), 1500 + 37 * s);
      join_none
    end
    wait fork;
    u_mem.latency_max = 40;
  endtask

  // cores write their spill rows every cycle to hold off the sequence writes
  bit core_traffic = 1'b0;

  always @(negedge clk) begin
    if (core_traffic) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (!wr_valid[c] || wr_ready[c]) begin
          wr_valid[c] <= 1'b1;
          wr_addr[c]  <= sbuf_addr_t'(c * SLOT_WORDS + REGION_SPILL + $urandom_range(255));
          wr_data[c]  <= {8{$urandom}};
          wr_lanes[c] <= '1;
        end
      end
    end
  end

  task automatic test_fetch_busy();
    core_traffic = 1'b1;
    fork
      run_fetch(0, 0, 64'h1_0000_0013, 300, 64'h2_0000_0FE7, 32768);
      run_fetch(8, 3, 64'h5_0000_0001, 2000, 64'h6_0000_0005, 9001);
    join
    core_traffic = 1'b0;
    @(negedge clk);
    wr_valid = '0;
  endtask

  // read error on a target burst, then the stop
  task automatic test_fetch_error();
    byte unsigned bases[$];
    place_sequence(64'h2_0000_1000, 4000, bases);
    u_mem.add_error(64'h2_0000_1400, 64'h2_0000_141F, 0, AXI_RESP_DECERR, -1);
    // the fixed wait below counts from a filled buffer
    wait (u_sbuf.fill_active == '0);
    dispatch(3, 2, 0, 64'h1_0000_0000, 64, 64'h2_0000_1000, 4000, 64'h0, 0, 1'b1);
    repeat (2000) @(negedge clk);
    if (fail_count != 1 || last_fail_slot != 3 || last_fail_resp != AXI_RESP_DECERR) begin
      fail($sformatf(
           "fail report: count %0d slot %0d resp %0d", fail_count, last_fail_slot, last_fail_resp));
    end
    if (ras_count != 1 || last_ras_kind != RAS_DMA_DECERR) fail("decode error event");
    if (target_ready[3]) fail("target ready after an error");
    stop_slot(3);
  endtask

  bit stop_left_open;
  int stop_cycles;

  task automatic stop_slot(int slot);
    int waited;
    @(negedge clk);
    job.stop_valid = 1'b1;
    job.stop_slot = slot_t'(slot);
    waited = 0;
    forever begin
      bit done;
      done = job.stop_done;
      stop_left_open = job.stop_open;
      stop_cycles = waited;
      @(posedge clk);
      if (done) break;
      waited++;
      if (waited > 5000) begin
        fail("stop never done");
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    job.stop_valid = 1'b0;
  endtask

  // descriptor ring
  task automatic test_desc();
    logic [511:0] entries[$];
    longint base;
    int size_log2;
    int total;
    base = 64'h9_0000_0F00;
    size_log2 = 3;
    total = 13;
    cfg.dq_base = base;
    cfg.dq_size_log2 = 5'(size_log2);
    cfg.enable = 1'b1;

    for (int n = 0; n < total; n++) begin
      logic [511:0] entry;
      for (int k = 0; k < 16; k++) entry[k*32+:32] = $urandom;
      entries.push_back(entry);
    end

    // the host writes entries as the ring frees, and entry 10 fails once
    fork
      begin
        int written;
        written = 0;
        while (written < total) begin
          if (written - int'(sts.dq_head) < (1 << size_log2)) begin
            longint address;
            address = base + 64 * (written % (1 << size_log2));
            for (int b = 0; b < 64; b++) u_mem.poke(address + b, entries[written][b*8+:8]);
            if (written == 10) u_mem.add_error(address + 32, address + 63, 0, AXI_RESP_SLVERR, -1);
            written++;
            @(negedge clk);
            cfg.dq_tail = 16'(written);
          end
          repeat ($urandom_range(20)) @(negedge clk);
        end
      end
      begin
        int received;
        int waited;
        received = 0;
        waited   = 0;
        while (received < total && waited < 40000) begin
          @(posedge clk);
          waited++;
          if (desc.valid && desc.ready) begin
            if (desc.desc != entries[received]) fail($sformatf("descriptor %0d differs", received));
            if (desc.index != 16'(received % (1 << size_log2))) fail("descriptor index");
            received++;
          end
          @(negedge clk);
          desc.ready = ($urandom_range(2) != 0);
          if (sts.dq_error) begin
            if (received != 10 || sts.dq_error_index != 16'(10 % (1 << size_log2))
                || sts.dq_error_resp != AXI_RESP_SLVERR) begin
              fail($sformatf("dq error at %0d index %0d", received, sts.dq_error_index));
            end
            u_mem.remove_errors(base + 64 * (10 % (1 << size_log2)) + 32,
                                base + 64 * (10 % (1 << size_log2)) + 63, 0);
            repeat (10) @(negedge clk);
            cfg.dq_error_clear = 1'b1;
            @(negedge clk);
            cfg.dq_error_clear = 1'b0;
          end
        end
        desc.ready = 1'b0;
        if (received != total) fail($sformatf("received %0d descriptors", received));
      end
    join
    if (ras_count != 1 || last_ras_kind != RAS_DMA_SLVERR) fail("descriptor error event");
  endtask

  // a full ring written before the queue is set up, then base, size, tail and enable in one
  // cycle, with the ring starting one entry below a page end
  task automatic test_desc_preloaded(logic [1:0] resp = AXI_RESP_OKAY);
    logic [511:0] entries[$];
    longint base;
    int size_log2;
    int total;
    int received;
    int waited;
    base = 64'h3_0000_1FC0;
    size_log2 = 5;
    total = 1 << size_log2;

    for (int n = 0; n < total; n++) begin
      logic [511:0] entry;
      for (int k = 0; k < 16; k++) entry[k*32+:32] = $urandom;
      entries.push_back(entry);
      for (int b = 0; b < 64; b++) u_mem.poke(base + 64 * n + b, entry[b*8+:8]);
    end
    if (resp != AXI_RESP_OKAY) u_mem.add_error(base, base + 64 * total - 1, 0, resp, -1);

    @(negedge clk);
    cfg.dq_base = base;
    cfg.dq_size_log2 = 5'(size_log2);
    cfg.dq_tail = 16'(total);
    cfg.enable = 1'b1;

    received = 0;
    waited = 0;
    while (received < total && waited < 20000) begin
      @(posedge clk);
      waited++;
      if (desc.valid && desc.ready) begin
        if (desc.desc != entries[received]) fail($sformatf("descriptor %0d differs", received));
        if (desc.index != 16'(received)) fail("descriptor index");
        received++;
      end
      @(negedge clk);
      desc.ready = ($urandom_range(2) != 0);
    end
    desc.ready = 1'b0;
    if (received != total) fail($sformatf("received %0d descriptors", received));
    if (sts.dq_error || ras_count != 0) fail("descriptor error reported");
    if (sts.dq_head != 16'(total)) fail($sformatf("head %0d", sts.dq_head));
  endtask

  // staged CIGAR drained into the host buffer
  task automatic run_cigar(int slot, int group_log2, longint cigar_addr, int cap, int words,
                           int epoch, logic [1:0] expect_resp = AXI_RESP_OKAY, bit poison = 1'b0,
                           bit check_words = 1'b1);
    int unsigned cigar[$];
    int ring_words;
    sbuf_addr_t region;
    int waited;
    bit answered;
    longint expected_first;
    region = sbuf_addr_t'(slot * SLOT_WORDS);
    ring_words = (SLOT_WORDS << group_log2) - REGION_CIGAR;
    for (int w = 0; w < words; w++) cigar.push_back($urandom);
    dispatch(slot, epoch, group_log2, 64'h0, 1, 64'h0, 1, cigar_addr, cap, 1'b0);

    // the walker stages words only into ring space already drained
    for (int w = 0; w < words; w += 8) begin
      sbuf_data_t  data;
      sbuf_lanes_t lanes;
      waited = 0;
      while (w / 8 - int'(cigar_drained[slot]) / 8 >= ring_words) begin
        @(negedge clk);
        waited++;
        if (waited > 20000) begin
          fail("ring never drained");
          return;
        end
      end
      lanes = '0;
      for (int lane = 0; lane < 8; lane++) begin
        data[lane*32+:32] = (w + lane < words) ? cigar[w+lane] : 32'hDEAD_BEEF;
        lanes[lane] = (w + lane < words);
      end
      buffer_write(slot, region + sbuf_addr_t'(REGION_CIGAR + (w / 8) % ring_words), data, lanes);
      if (poison && w == 0) begin
        flip_sbuf(int'(region) + REGION_CIGAR, 0, 2);
        flip_sbuf(int'(region) + REGION_CIGAR, 0, 3);
      end
      cigar_staged[slot+$urandom_range((1<<group_log2)-1)] = 16'((w + 8 < words) ? w + 8 : words);
    end

    flush_lock.get();
    @(negedge clk);
    job.flush_valid = 1'b1;
    job.flush_slot  = slot_t'(slot);
    job.flush_epoch = epoch_t'(epoch);
    job.flush_words = 16'(words);
    @(negedge clk);
    job.flush_valid = 1'b0;
    flush_lock.put();

    answered = 1'b0;
    waited   = 0;
    while (!answered && waited < 20000) begin
      @(posedge clk);
      if (job.flushed_valid && job.flushed_slot == slot_t'(slot)) begin
        answered = 1'b1;
        expected_first = (words == 0) ? cigar_addr + 4 * cap
                       : (words > cap) ? cigar_addr : cigar_addr + 4 * (cap - words);
        if (job.flushed_first != expected_first) begin
          fail($sformatf("flushed first %h, expected %h", job.flushed_first, expected_first));
        end
        if (job.flushed_resp != expect_resp) begin
          fail($sformatf("flushed response %0d, expected %0d", job.flushed_resp, expect_resp));
        end
      end
      waited++;
    end
    if (!answered) begin
      fail("flush never answered");
      return;
    end
    if (cigar_drained[slot] != 16'(words)) fail("drained count");

    for (int w = 0; w < words && w < cap && expect_resp == AXI_RESP_OKAY && check_words; w++) begin
      longint address;
      int unsigned value;
      address = cigar_addr + 4 * (cap - 1 - w);
      for (int b = 0; b < 4; b++) value[b*8+:8] = u_mem.peek(address + b);
      if (value != cigar[w]) begin
        fail($sformatf("cigar word %0d: %h, expected %h", w, value, cigar[w]));
        break;
      end
    end
    foreach (u_mem.written[address]) begin
      if (address >= cigar_addr - 256 && address < cigar_addr + 4 * cap + 256) begin
        if (address < cigar_addr || address >= cigar_addr + 4 * cap) begin
          fail($sformatf("write outside the buffer at %h", address));
          break;
        end
      end
    end
  endtask

  task automatic test_cigar();
    fork
      run_cigar(1, 0, 64'hA_0000_0FF4, 3000, 2500, 1);
      run_cigar(6, 1, 64'hB_0000_0104, 100, 300, 2);
      run_cigar(14, 0, 64'hC_0000_0010, 64, 0, 3);
      run_cigar(15, 0, 64'hD_0000_1FFC, 21, 21, 0);
    join
  endtask

  // a failed CIGAR write and a poisoned staging word
  task automatic test_cigar_error();
    u_mem.add_error(64'hA_0000_2100, 64'hA_0000_211F, 1, AXI_RESP_SLVERR, -1);
    fork
      run_cigar(2, 0, 64'hA_0000_1FF8, 200, 150, 1, AXI_RESP_SLVERR);
      run_cigar(5, 0, 64'hB_0000_0100, 40, 40, 2, FAIL_POISONED, 1'b1);
    join
    if (fail_count != 2) fail($sformatf("%0d job failures reported", fail_count));
    // the failing beat is written twice, once for each staging word that reaches it
    if (ras_count != 2 || last_ras_kind != RAS_DMA_SLVERR) begin
      fail($sformatf("write error events %0d kind %0d", ras_count, last_ras_kind));
    end
  endtask

  // a stop in the middle of a long target fetch, then the slot is used again
  task automatic test_stop();
    byte unsigned bases[$];
    place_sequence(64'h4_0000_0000, 32768, bases);
    dispatch(8, 0, 0, 64'h3_0000_0000, 100, 64'h4_0000_0000, 32768, 64'h0, 0, 1'b1);
    repeat (150) @(negedge clk);
    stop_slot(8);
    if (target_ready[8]) fail("target ready after the stop");
    run_fetch(8, 0, 64'h5_0000_0011, 200, 64'h6_0000_0003, 3000);
  endtask

  // a read that is never answered: the stop gives up after twice the latency register, the slot
  // stays open until the read returns, and the slot then fetches again
  task automatic test_stop_open();
    byte unsigned bases[$];
    int waited;
    cfg.wdog_latency = 16'd100;
    place_sequence(64'h7_0000_0000, 3000, bases);
    u_mem.add_hold(64'h7_0000_0000, 64'h7_0000_01FF, 0);
    dispatch(9, 1, 0, 64'h3_0000_0000, 100, 64'h7_0000_0000, 3000, 64'h0, 0, 1'b1);
    repeat (300) @(negedge clk);
    stop_slot(9);
    if (!stop_left_open) fail("stop did not report the read left open");
    if (stop_cycles < 2 * 100 + 64) fail($sformatf("stop gave up after %0d cycles", stop_cycles));
    repeat (50) @(negedge clk);
    if (ras_count != 1 || last_ras_kind != RAS_WATCHDOG) fail("no event for the open read");
    if (!job.open_slots[9]) fail("slot not reported open after the stop");
    u_mem.release_holds();
    waited = 0;
    while (job.open_slots[9] && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (job.open_slots[9]) fail("slot still open after the read returned");
    if (target_ready[9]) fail("target ready after the stop");
    run_fetch(9, 0, 64'h5_0000_0011, 200, 64'h6_0000_0003, 3000);
  endtask

  // Z-drop: passes known to run, as the scheduler sends them from each relayed summary
  semaphore run_lock = new(1);
  int fail_slot_count[NUM_CORES];
  longint read_addrs[$];

  always @(posedge clk) begin
    if (rst_n && job.fail_valid) fail_slot_count[job.fail_slot]++;
    if (rst_n && axi.arvalid && axi.arready) read_addrs.push_back(longint'(axi.araddr));
  end

  task automatic send_run(int slot, int epoch, int pass, bit last);
    run_lock.get();
    @(negedge clk);
    job.run_valid = 1'b1;
    job.run_slot  = slot_t'(slot);
    job.run_epoch = epoch_t'(epoch);
    job.run_pass  = pass_t'(pass);
    job.run_last  = last;
    @(negedge clk);
    job.run_valid = 1'b0;
    run_lock.put();
  endtask

  // the cores of a group take slice k once it is ready, after checking it in the buffer
  task automatic take_slice(int slot, int group_log2, int k, byte unsigned query[$], int query_len);
    int slice_bases;
    int count;
    int waited;
    slice_bases = PES_PER_CORE << group_log2;
    waited = 0;
    while (int'(query_ready[slot]) < k + 1 && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (int'(query_ready[slot]) < k + 1) begin
      fail($sformatf("slot %0d: slice %0d never ready", slot, k));
      return;
    end
    count = (query_len - k * slice_bases < slice_bases) ? query_len - k * slice_bases : slice_bases;
    check_region(
        slot, sbuf_addr_t'(slot * SLOT_WORDS + REGION_QUERY + REGION_QUERY_SLICE_WORDS * (k % 2)),
        query, k * slice_bases, count, $sformatf("slot %0d slice %0d", slot, k));
    for (int c = slot; c < slot + (1 << group_log2); c++) query_taken[c] = 16'(k + 1);
  endtask

  task automatic wait_target(int slot);
    int waited;
    waited = 0;
    while (!target_ready[slot] && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (!target_ready[slot]) fail($sformatf("slot %0d: target never ready", slot));
  endtask

  task automatic wait_closed(int slot);
    int waited;
    waited = 0;
    while (job.open_slots[slot] && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (job.open_slots[slot]) fail($sformatf("slot %0d still open", slot));
  endtask

  task automatic wait_ras(int slot, int count);
    int waited;
    waited = 0;
    while (ras_slot_count[slot] < count && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (ras_slot_count[slot] < count) fail($sformatf("slot %0d: no error event", slot));
  endtask

  // A job of 16 cores drops in pass 2, so pass 3 is its last. The read of slice 4 is held open
  // when the last pass becomes known and its data must not land, slice 5 is never requested, and
  // the slot then serves a new job of the same epoch.
  task automatic test_zdrop_last();
    byte unsigned query[$];
    byte unsigned target[$];
    longint query_addr;
    int query_len;
    int slice_bytes;
    int waited;
    bit seen;
    query_addr  = 64'h3_0000_0000;
    query_len   = 12 * 256;
    slice_bytes = 128;
    place_sequence(query_addr, query_len, query);
    place_sequence(64'h4_0000_0040, 500, target);
    u_mem.add_hold(query_addr + 4 * slice_bytes, query_addr + 5 * slice_bytes - 1, 0);
    dispatch(0, 1, 4, query_addr, query_len, 64'h4_0000_0040, 500, 64'h0, 0, 1'b1, 1'b1);
    wait_target(0);

    take_slice(0, 4, 0, query, query_len);
    send_run(0, 1, 2, 1'b0);
    take_slice(0, 4, 1, query, query_len);
    send_run(0, 1, 3, 1'b0);
    take_slice(0, 4, 2, query, query_len);

    // slice 4 goes out once slice 2 is taken, and its read stays open
    seen   = 0;
    waited = 0;
    while (!seen && waited < 20000) begin
      @(negedge clk);
      waited++;
      foreach (read_addrs[k]) if (read_addrs[k] == query_addr + 4 * slice_bytes) seen = 1;
    end
    if (!seen) fail("slice 4 never requested");
    repeat (20) @(negedge clk);
    send_run(0, 1, 3, 1'b1);
    repeat (5) @(negedge clk);
    u_mem.release_holds();
    take_slice(0, 4, 3, query, query_len);
    wait_closed(0);
    repeat (50) @(negedge clk);

    if (int'(query_ready[0]) != 4) fail($sformatf("%0d slices counted ready", query_ready[0]));
    check_region(0, sbuf_addr_t'(REGION_QUERY), query, 2 * 256, 256, "slice 2 under slice 4");
    foreach (read_addrs[k]) begin
      if (read_addrs[k] >= query_addr + 5 * slice_bytes && read_addrs[k] < query_addr + query_len / 2)
        fail($sformatf("read of a slice past the last pass at %h", read_addrs[k]));
    end
    if (u_dut.u_fetch.ids_kept != '0 || u_dut.read_ids_busy != '0) fail("read id left in use");
    if (fail_count != 0 || ras_count != 0) fail("failure reported");
    run_fetch(0, 4, 64'h5_0000_0011, 700, 64'h6_0000_0003, 900);
  endtask

  // An error on slice 3 of a job with Z above 0 is held until pass 3 is known to run and then
  // fails the run, an error on slice 4 of a job that ends after pass 3 is dropped, and an error
  // on slice 3 of a job with Z = 0 fails at once. Every one is logged.
  task automatic run_zdrop_error(int slot, longint query_addr, int error_slice, logic [1:0] resp,
                                 bit zdrop, bit drops);
    byte unsigned query[$];
    byte unsigned target[$];
    longint target_addr;
    int query_len;
    target_addr = query_addr + 64'h1_0000;
    query_len   = 8 * 64;
    place_sequence(query_addr, query_len, query);
    place_sequence(target_addr, 100, target);
    u_mem.add_error(query_addr + 32 * error_slice, query_addr + 32 * error_slice + 31, 0, resp, -1);
    dispatch(slot, 2, 2, query_addr, query_len, target_addr, 100, 64'h0, 0, 1'b1, zdrop);
    wait_target(slot);

    take_slice(slot, 2, 0, query, query_len);
    if (zdrop) send_run(slot, 2, 2, 1'b0);
    take_slice(slot, 2, 1, query, query_len);
    take_slice(slot, 2, 2, query, query_len);
    if (drops) begin
      take_slice(slot, 2, 3, query, query_len);
      wait_ras(slot, 1);
      repeat (100) @(negedge clk);
      if (fail_slot_count[slot] != 0) fail($sformatf("slot %0d: error not held", slot));
      send_run(slot, 2, 3, 1'b1);
      wait_closed(slot);
      repeat (100) @(negedge clk);
      if (fail_slot_count[slot] != 0) fail($sformatf("slot %0d: dropped error failed", slot));
      if (u_dut.u_fetch.error_held[slot]) fail($sformatf("slot %0d: error still held", slot));
    end else begin
      wait_ras(slot, 1);
      repeat (100) @(negedge clk);
      if (zdrop) begin
        if (fail_slot_count[slot] != 0) fail($sformatf("slot %0d: error not held", slot));
        send_run(slot, 2, 3, 1'b0);
        repeat (20) @(negedge clk);
      end
      if (fail_slot_count[slot] != 1) begin
        fail($sformatf("slot %0d: %0d failures", slot, fail_slot_count[slot]));
      end
      if (int'(query_ready[slot]) != 3) fail($sformatf("slot %0d: failed slice ready", slot));
      stop_slot(slot);
    end
    if (ras_slot_count[slot] != 1)
      fail($sformatf("slot %0d: %0d events", slot, ras_slot_count[slot]));
  endtask

  task automatic test_zdrop_error();
    fork
      run_zdrop_error(0, 64'h3_0000_0000, 3, AXI_RESP_SLVERR, 1'b1, 1'b0);
      run_zdrop_error(4, 64'h5_0000_0000, 4, AXI_RESP_DECERR, 1'b1, 1'b1);
      run_zdrop_error(8, 64'h7_0000_0000, 3, AXI_RESP_SLVERR, 1'b0, 1'b0);
    join
    if (fail_count != 2) fail($sformatf("%0d failures", fail_count));
  endtask

  // flips through the buffer's macro models
  `define MSW_TB_SBUF_MACRO(bank, lane) \
    u_sbuf.gen_bank[bank].u_bank.u_ram.gen_macros.gen_row[0].gen_col[lane].u_macro
  `include "msw_sbuf_flip.svh"

  // completion ring with one failed write
  task automatic test_cpl();
    longint base;
    int size_log2;
    int total;
    int published;
    cpl_t entries[$];
    base = 64'hE_0000_0FC0;
    size_log2 = 3;
    total = 14;
    cfg.cq_base = base;
    cfg.cq_size_log2 = 5'(size_log2);
    cfg.cq_head = '0;
    u_mem.add_error(base + 32 * 5, base + 32 * 5 + 31, 1, AXI_RESP_SLVERR, -1);

    for (int n = 0; n < total; n++) begin
      cpl_t entry;
      for (int k = 0; k < 8; k++) entry[k*32+:32] = $urandom;
      entry.phase = 1'b0;
      entries.push_back(entry);
    end

    fork
      for (int n = 0; n < total; n++) begin
        @(negedge clk);
        job.cpl_valid = 1'b1;
        job.cpl = entries[n];
        do @(posedge clk); while (!job.cpl_ready);
        @(negedge clk);
        job.cpl_valid = 1'b0;
      end
      begin
        int consumed;
        int waited;
        consumed = 0;
        waited   = 0;
        while (consumed < total && waited < 40000) begin
          @(negedge clk);
          waited++;
          if (sts.cq_error) begin
            if (int'(sts.cq_tail) != 5 || sts.cq_error_index != 5
                || sts.cq_error_resp != AXI_RESP_SLVERR) begin
              fail($sformatf("cq error tail %0d index %0d", sts.cq_tail, sts.cq_error_index));
            end
            u_mem.remove_errors(base + 32 * 5, base + 32 * 5 + 31, 1);
            repeat (20) @(negedge clk);
            if (sts.cq_tail != 5) fail("tail moved past the failed entry");
            cfg.cq_error_clear = 1'b1;
            @(negedge clk);
            cfg.cq_error_clear = 1'b0;
          end
          while (consumed < int'(sts.cq_tail)) begin
            cpl_t   seen;
            cpl_t   expected;
            longint address;
            address = base + 32 * (consumed % (1 << size_log2));
            for (int b = 0; b < 32; b++) seen[b*8+:8] = u_mem.peek(address + b);
            expected = entries[consumed];
            expected.phase = ((consumed >> size_log2) % 2 == 0);
            if (seen != expected) fail($sformatf("completion %0d differs", consumed));
            consumed++;
            cfg.cq_head = 16'(consumed);
          end
        end
        if (consumed != total) fail($sformatf("published %0d completions", consumed));
      end
    join
    if (u_mem.beat_writes[base+32*5] != 3) begin
      fail($sformatf("failed entry written %0d times", u_mem.beat_writes[base+32*5]));
    end
    if (u_mem.beat_writes[base+32*4] != 2) fail("a good entry was written again");
  endtask


  // EXOKAY on sequence beats, CIGAR writes and completion writes is taken as OKAY
  task automatic test_fetch_exokay();
    u_mem.add_error(64'h1_0000_0000, 64'h1_0000_0FFF, 0, AXI_RESP_EXOKAY, -1);
    u_mem.add_error(64'h2_0000_0000, 64'h2_0000_1FFF, 0, AXI_RESP_EXOKAY, -1);
    run_fetch(3, 0, 64'h1_0000_0013, 300, 64'h2_0000_0FE7, 2000);
    if (fail_count != 0 || ras_count != 0) fail("EXOKAY beat reported as an error");
  endtask

  // the memory model keeps only OKAY write data, so the words are not compared
  task automatic test_cigar_exokay();
    u_mem.add_error(64'hA_0000_0000, 64'hA_0000_1FFF, 1, AXI_RESP_EXOKAY, -1);
    run_cigar(2, 0, 64'hA_0000_0FF8, 300, 200, 1, AXI_RESP_OKAY, 1'b0, 1'b0);
    if (fail_count != 0 || ras_count != 0) fail("EXOKAY write response reported as an error");
  endtask

  // completion ring at a fixed base
  localparam longint CPL_BASE = 64'hE_0000_0000;

  function automatic cpl_t cpl_entry(int n);
    cpl_t entry;
    for (int k = 0; k < 8; k++) entry[k*32+:32] = 32'(n * 8 + k) * 32'h9E37_79B9;
    entry.phase = 1'b0;
    return entry;
  endfunction

  task automatic send_cpl(int n);
    int waited;
    @(negedge clk);
    job.cpl_valid = 1'b1;
    job.cpl = cpl_entry(n);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!job.cpl_ready && waited < 2000);
    @(negedge clk);
    job.cpl_valid = 1'b0;
    if (waited >= 2000) fail($sformatf("completion %0d never taken", n));
  endtask

  task automatic set_cpl_ring(int size_log2);
    cfg.cq_base = CPL_BASE;
    cfg.cq_size_log2 = 5'(size_log2);
    cfg.cq_head = '0;
  endtask

  task automatic wait_cq_tail(int tail);
    int waited;
    waited = 0;
    while (int'(sts.cq_tail) < tail && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (int'(sts.cq_tail) != tail) fail($sformatf("cq tail %0d, expected %0d", sts.cq_tail, tail));
  endtask

  task automatic wait_cq_error(int index);
    int waited;
    waited = 0;
    while (!sts.cq_error && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (!sts.cq_error || int'(sts.cq_error_index) != index || sts.cq_error_resp != AXI_RESP_SLVERR)
      fail($sformatf("cq error %0d index %0d, expected index %0d", sts.cq_error,
                     sts.cq_error_index, index));
  endtask

  task automatic clear_cq_error();
    @(negedge clk);
    cfg.cq_error_clear = 1'b1;
    @(negedge clk);
    cfg.cq_error_clear = 1'b0;
  endtask

  function automatic int cpl_writes(int n);
    longint address;
    address = CPL_BASE + 32 * n;
    return u_mem.beat_writes.exists(address) ? u_mem.beat_writes[address] : 0;
  endfunction

  task automatic check_cpl(int n);
    cpl_t seen;
    cpl_t expected;
    for (int b = 0; b < 32; b++) seen[b*8+:8] = u_mem.peek(CPL_BASE + 32 * n + b);
    expected = cpl_entry(n);
    expected.phase = 1'b1;
    if (seen != expected) fail($sformatf("completion %0d differs", n));
  endtask

  task automatic test_cpl_exokay();
    set_cpl_ring(3);
    u_mem.add_error(CPL_BASE, CPL_BASE + 32 * 8 - 1, 1, AXI_RESP_EXOKAY, -1);
    for (int n = 0; n < 6; n++) send_cpl(n);
    wait_cq_tail(6);
    for (int n = 0; n < 6; n++) begin
      if (cpl_writes(n) != 1) fail($sformatf("completion %0d written %0d times", n, cpl_writes(n)));
    end
    if (sts.cq_error || ras_count != 0) fail("EXOKAY completion response reported as an error");
  endtask

  // The first entries of a ring of four fail once. The entries after them are written at once,
  // the tail waits for the clear, and the clear rewrites only the failed ones.
  task automatic test_cpl_past_failed(int failed);
    set_cpl_ring(2);
    for (int n = 0; n < failed; n++) begin
      u_mem.add_error(CPL_BASE + 32 * n, CPL_BASE + 32 * n + 31, 1, AXI_RESP_SLVERR, 1);
    end
    for (int n = 0; n < failed; n++) send_cpl(n);
    wait_cq_error(0);
    for (int n = failed; n < 3; n++) send_cpl(n);
    repeat (300) @(negedge clk);
    for (int n = 0; n < 3; n++) begin
      if (cpl_writes(n) != 1) fail($sformatf("completion %0d written %0d times", n, cpl_writes(n)));
    end
    if (sts.cq_tail != 0) fail($sformatf("cq tail %0d before the clear", sts.cq_tail));
    wait_cq_error(0);

    clear_cq_error();
    wait_cq_tail(3);
    for (int n = 0; n < 3; n++) begin
      if (cpl_writes(n) != ((n < failed) ? 2 : 1)) begin
        fail($sformatf("completion %0d written %0d times", n, cpl_writes(n)));
      end
      check_cpl(n);
    end
    if (sts.cq_error) fail("cq error after the rewrite");
    if (ras_count != failed) fail($sformatf("%0d write error events", ras_count));
  endtask

  // the second entry's failing response arrives in the cycle of the clear of the first one's
  task automatic test_cpl_clear_race();
    bit raced;
    int waited;
    set_cpl_ring(2);
    u_mem.add_error(CPL_BASE, CPL_BASE + 31, 1, AXI_RESP_SLVERR, 1);
    u_mem.add_error(CPL_BASE + 32, CPL_BASE + 63, 1, AXI_RESP_SLVERR, 1);
    u_mem.add_hold(CPL_BASE + 32, CPL_BASE + 63, 1);
    send_cpl(0);
    send_cpl(1);
    wait_cq_error(0);
    repeat (20) @(negedge clk);
    u_mem.release_holds();

    raced = 1'b0;
    waited = 0;
    while (!raced && waited < 2000) begin
      @(negedge clk);
      waited++;
      if (axi.bvalid && axi.bresp == AXI_RESP_SLVERR) begin
        cfg.cq_error_clear = 1'b1;
        raced = sts.cq_error;
        @(negedge clk);
        cfg.cq_error_clear = 1'b0;
      end
    end
    if (!raced) fail("clear did not meet the failing response");

    wait_cq_error(1);
    if (sts.cq_tail != 1) fail($sformatf("cq tail %0d, expected 1", sts.cq_tail));
    clear_cq_error();
    wait_cq_tail(2);
    for (int n = 0; n < 2; n++) begin
      if (cpl_writes(n) != 2) fail($sformatf("completion %0d written %0d times", n, cpl_writes(n)));
      check_cpl(n);
    end
  endtask

  // settle of a slot: no burst goes out after it, late beats are dropped, and the slot reads
  // open until its last beat is in
  bit [NUM_CORES-1:0] settle_issued;
  bit [NUM_CORES-1:0] settle_before;

  // a burst may still be issued in the cycle in which the settle rises, and none after it
  always @(posedge clk) begin
    if (rst_n && u_dut.u_fetch.issue && settle_before[int'(u_dut.u_fetch.issue_index)/2]) begin
      settle_issued[int'(u_dut.u_fetch.issue_index)/2] = 1'b1;
    end
    settle_before <= job.settle_slots;
  end

  task automatic settle_slot(int slot, bit on);
    @(negedge clk);
    job.settle_slots[slot] = on;
  endtask

  function automatic int reads_between(longint lo, longint hi);
    int count;
    count = 0;
    foreach (read_addrs[k]) if (read_addrs[k] >= lo && read_addrs[k] <= hi) count++;
    return count;
  endfunction

  task automatic check_target_empty(int slot, int bases);
    byte unsigned zeros[$];
    repeat (bases) zeros.push_back(8'd0);
    if (target_words[slot] != '0 || target_ready[slot]) fail("target counted after the settle");
    check_region(slot, sbuf_addr_t'(slot * SLOT_WORDS + REGION_TARGET), zeros, 0, bases,
                 "target after the settle");
  endtask

  // the slot's window waits for its first burst behind another slot's burst that the address
  // channel does not take
  task automatic test_settle_unrequested();
    byte unsigned bases[$];
    place_sequence(64'h2_0000_0000, 16384, bases);
    place_sequence(64'h5_0000_0000, 3000, bases);
    u_mem.ready_permille = 1000;
    dispatch(2, 1, 0, 64'h0, 0, 64'h2_0000_0000, 16384, 64'h0, 0, 1'b1);
    repeat (30) @(negedge clk);
    dispatch(5, 1, 0, 64'h0, 0, 64'h5_0000_0000, 3000, 64'h0, 0, 1'b1);
    repeat (5) @(negedge clk);
    for (int k = 0; k < 30; k++) begin
      @(negedge clk);
      if (!job.open_slots[5]) begin
        fail("slot with a burst to request reads closed");
        break;
      end
    end

    settle_slot(5, 1'b1);
    repeat (3) @(negedge clk);
    if (job.open_slots[5]) fail("settled slot with no burst open reads open");
    u_mem.ready_permille = 300;
    wait_target(2);
    repeat (200) @(negedge clk);
    if (reads_between(64'h5_0000_0000, 64'h5_0000_0FFF) != 0) fail("window read after the settle");
    if (settle_issued[5]) fail("burst issued after the settle");
    check_target_empty(5, 3000);
    settle_slot(5, 1'b0);
    run_fetch(5, 0, 64'h6_0000_0011, 200, 64'h5_0000_0003, 3000);
  endtask

  // the first two bursts of a 16 KiB window are held open over the settle
  task automatic test_settle_open();
    byte unsigned bases[$];
    int waited;
    place_sequence(64'h6_0000_0000, 32768, bases);
    u_mem.add_hold(64'h6_0000_0000, 64'h6_0000_1FFF, 0);
    dispatch(6, 1, 0, 64'h0, 0, 64'h6_0000_0000, 32768, 64'h0, 0, 1'b1);
    waited = 0;
    while (reads_between(64'h6_0000_0000, 64'h6_0000_1FFF) < 2 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (reads_between(64'h6_0000_0000, 64'h6_0000_1FFF) != 2) fail("first bursts not requested");

    settle_slot(6, 1'b1);
    repeat (100) @(negedge clk);
    u_mem.release_holds();
    waited = 0;
    while (u_mem.reads.size() != 0 && waited < 5000) begin
      if (!job.open_slots[6]) begin
        fail("settled slot reads closed with a read open");
        break;
      end
      @(negedge clk);
      waited++;
    end
    wait_closed(6);
    repeat (50) @(negedge clk);
    if (reads_between(64'h6_0000_2000, 64'h6_0000_3FFF) != 0) fail("window read after the settle");
    if (settle_issued[6]) fail("burst issued after the settle");
    if (fail_count != 0 || ras_count != 0) fail("failure reported");
    check_target_empty(6, 16384);
    settle_slot(6, 1'b0);
    run_fetch(6, 0, 64'h7_0000_0011, 200, 64'h6_0000_0003, 3000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "fetch";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    case (test_name)
      "fetch": test_fetch();
      "fetch_error": test_fetch_error();
      "fetch_busy": test_fetch_busy();
      "desc": test_desc();
      "desc_preloaded": test_desc_preloaded();
      "cigar": test_cigar();
      "cpl": test_cpl();
      "cigar_error": test_cigar_error();
      "stop": test_stop();
      "stop_open": test_stop_open();
      "fetch_crowded": test_fetch_crowded();
      "zdrop_last": test_zdrop_last();
      "zdrop_error": test_zdrop_error();
      "desc_exokay": test_desc_preloaded(AXI_RESP_EXOKAY);
      "fetch_exokay": test_fetch_exokay();
      "cigar_exokay": test_cigar_exokay();
      "cpl_exokay": test_cpl_exokay();
      "cpl_past_one": test_cpl_past_failed(1);
      "cpl_past_two": test_cpl_past_failed(2);
      "cpl_clear_race": test_cpl_clear_race();
      "settle_unrequested": test_settle_unrequested();
      "settle_open": test_settle_open();
      default: fail({"unknown test ", test_name});
    endcase

    repeat (50) @(negedge clk);
    errors += u_mem.protocol_errors;
    if (errors == 0) $display("TEST dma_%s PASS", test_name);
    else $display("TEST dma_%s FAIL %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("TEST dma_%s FAIL timeout", test_name);
    $fatal(1, "timeout");
  end

endmodule
