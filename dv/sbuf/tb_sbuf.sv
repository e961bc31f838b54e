module tb_sbuf;
  import msw_pkg::*;

  localparam int NUM_CORES = 4;
  localparam int CLIENTS = NUM_CORES + 1;
  localparam int SLOT_WORDS = SBUF_WORDS / NUM_CORES;
  localparam int SPILL_CLIENT = 1;
  localparam int SPILL_SLOT = 2;
  localparam int FILL_CYCLES = 2047;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  msw_sbuf_rd_if core_rd[NUM_CORES] ();
  msw_sbuf_wr_if core_wr[NUM_CORES] ();
  msw_sbuf_rd_if dma_rd ();
  msw_sbuf_wr_if dma_wr ();

  logic slot_clear_valid = 1'b0;
  slot_t slot_clear = '0;
  spill_count_t spill_commit[NUM_CORES];
  ras_evt_t ras;

  msw_sbuf #(
      .NUM_CORES(NUM_CORES)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_rd         (core_rd),
      .core_wr         (core_wr),
      .dma_rd          (dma_rd),
      .dma_wr          (dma_wr),
      .slot_clear_valid(slot_clear_valid),
      .slot_clear      (slot_clear),
      .spill_commit    (spill_commit),
      .ras             (ras)
  );

  // client signals, driven by the tasks below
  logic        [CLIENTS-1:0] rd_valid = '0;
  sbuf_addr_t  [CLIENTS-1:0] rd_addr = '0;
  logic        [CLIENTS-1:0] rd_ready;
  logic        [CLIENTS-1:0] rsp_valid;
  logic        [CLIENTS-1:0] rsp_ready = '0;
  sbuf_data_t  [CLIENTS-1:0] rsp_data;
  sbuf_lanes_t [CLIENTS-1:0] rsp_poison;
  logic        [CLIENTS-1:0] wr_valid = '0;
  sbuf_addr_t  [CLIENTS-1:0] wr_addr = '0;
  sbuf_data_t  [CLIENTS-1:0] wr_data = '0;
  sbuf_lanes_t [CLIENTS-1:0] wr_lanes = '0;
  logic        [CLIENTS-1:0] wr_spill = '0;
  logic        [CLIENTS-1:0] wr_ready;
  logic        [CLIENTS-1:0] wr_ack;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core_port
    assign core_rd[c].req_valid = rd_valid[c];
    assign core_rd[c].req_addr = rd_addr[c];
    assign rd_ready[c] = core_rd[c].req_ready;
    assign rsp_valid[c] = core_rd[c].rsp_valid;
    assign rsp_data[c] = core_rd[c].rsp_data;
    assign rsp_poison[c] = core_rd[c].rsp_poison;
    assign core_rd[c].rsp_ready = rsp_ready[c];
    assign core_wr[c].req_valid = wr_valid[c];
    assign core_wr[c].req_addr = wr_addr[c];
    assign core_wr[c].req_data = wr_data[c];
    assign core_wr[c].req_lanes = wr_lanes[c];
    assign core_wr[c].req_spill = wr_spill[c];
    assign wr_ready[c] = core_wr[c].req_ready;
    assign wr_ack[c] = core_wr[c].ack;
  end

  assign dma_rd.req_valid = rd_valid[NUM_CORES];
  assign dma_rd.req_addr = rd_addr[NUM_CORES];
  assign rd_ready[NUM_CORES] = dma_rd.req_ready;
  assign rsp_valid[NUM_CORES] = dma_rd.rsp_valid;
  assign rsp_data[NUM_CORES] = dma_rd.rsp_data;
  assign rsp_poison[NUM_CORES] = dma_rd.rsp_poison;
  assign dma_rd.rsp_ready = rsp_ready[NUM_CORES];
  assign dma_wr.req_valid = wr_valid[NUM_CORES];
  assign dma_wr.req_addr = wr_addr[NUM_CORES];
  assign dma_wr.req_data = wr_data[NUM_CORES];
  assign dma_wr.req_lanes = wr_lanes[NUM_CORES];
  assign dma_wr.req_spill = wr_spill[NUM_CORES];
  assign wr_ready[NUM_CORES] = dma_wr.req_ready;
  assign wr_ack[NUM_CORES] = dma_wr.ack;

  // scoreboard
  sbuf_data_t model[int];
  sbuf_data_t exp_data[CLIENTS][$];
  sbuf_lanes_t exp_poison[CLIENTS][$];
  int exp_issue[CLIENTS][$];
  sbuf_addr_t wr_queue_addr[CLIENTS][$];
  sbuf_data_t wr_queue_data[CLIENTS][$];
  sbuf_lanes_t wr_queue_lanes[CLIENTS][$];
  int wr_queue_issue[CLIENTS][$];
  int pending_writes[int];
  int pending_reads[int];
  int exp_addr[CLIENTS][$];
  bit written[int];
  int errors = 0;
  int cycle = 0;
  int reads_done = 0;
  int writes_done = 0;
  int read_latency_min = 1000;
  int ack_latency_min = 1000;
  int rsp_ready_permille = 1000;
  string test_name;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic sbuf_data_t merge(sbuf_data_t old, sbuf_data_t data, sbuf_lanes_t lanes);
    for (int lane = 0; lane < SBUF_LANES; lane++) begin
      if (lanes[lane]) old[lane*32+:32] = data[lane*32+:32];
    end
    return old;
  endfunction

  function automatic sbuf_data_t random_word();
    sbuf_data_t word;
    for (int k = 0; k < 8; k++) word[k*32+:32] = $urandom;
    return word;
  endfunction

  task automatic fail(string reason);
    errors++;
    $error("%s", reason);
  endtask

  // write acks and read returns
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (wr_ack[c]) begin
          if (wr_queue_addr[c].size() == 0) begin
            fail($sformatf("client %0d: ack with no write outstanding", c));
          end else begin
            int address;
            address = int'(wr_queue_addr[c].pop_front());
            if (!model.exists(address)) model[address] = '0;
            model[address] =
                merge(model[address], wr_queue_data[c].pop_front(), wr_queue_lanes[c].pop_front());
            pending_writes[address]--;
            if (cycle - wr_queue_issue[c][0] < ack_latency_min) begin
              ack_latency_min = cycle - wr_queue_issue[c][0];
            end
            void'(wr_queue_issue[c].pop_front());
            writes_done++;
          end
        end
        if (rsp_valid[c] && rsp_ready[c]) begin
          if (exp_data[c].size() == 0) begin
            fail($sformatf("client %0d: return with no read outstanding", c));
          end else begin
            sbuf_data_t  expected;
            sbuf_lanes_t poison;
            expected = exp_data[c].pop_front();
            poison   = exp_poison[c].pop_front();
            if (rsp_poison[c] != poison) begin
              fail($sformatf("client %0d: poison %h, expected %h", c, rsp_poison[c], poison));
            end
            for (int lane = 0; lane < SBUF_LANES; lane++) begin
              if (!poison[lane] && rsp_data[c][lane*32+:32] !== expected[lane*32+:32]) begin
                fail($sformatf(
                     "client %0d lane %0d: read %h, expected %h",
                     c,
                     lane,
                     rsp_data[c][lane*32+:32],
                     expected[lane*32+:32]
                     ));
              end
            end
            if (cycle - exp_issue[c][0] < read_latency_min) begin
              read_latency_min = cycle - exp_issue[c][0];
            end
            void'(exp_issue[c].pop_front());
            pending_reads[exp_addr[c].pop_front()]--;
            reads_done++;
          end
        end
      end
    end
  end

  // cores take every return when it is offered, only the DMA holds returns back
  always @(negedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) rsp_ready[c] <= 1'b1;
    rsp_ready[NUM_CORES] <= ($urandom_range(999) < rsp_ready_permille);
  end

  // bus functional tasks, ready sampled ahead of the edge
  task automatic wait_handshake(int c, bit write);
    bit taken;
    forever begin
      taken = write ? wr_ready[c] : rd_ready[c];
      @(posedge clk);
      if (taken) break;
      @(negedge clk);
    end
  endtask

  task automatic write_word(int c, sbuf_addr_t address, sbuf_data_t data, sbuf_lanes_t lanes,
                            bit spill, bit after_reads = 1'b1);
    // the read and write ports are not ordered against each other
    while (after_reads && pending_reads.exists(
        int'(address)
    ) && pending_reads[int'(address)] != 0) begin
      @(posedge clk);
    end
    @(negedge clk);
    wr_valid[c] = 1'b1;
    wr_addr[c]  = address;
    wr_data[c]  = data;
    wr_lanes[c] = lanes;
    wr_spill[c] = spill;
    wait_handshake(c, 1'b1);
    wr_queue_addr[c].push_back(address);
    wr_queue_data[c].push_back(data);
    wr_queue_lanes[c].push_back(lanes);
    wr_queue_issue[c].push_back(cycle);
    if (!pending_writes.exists(int'(address))) pending_writes[int'(address)] = 0;
    pending_writes[int'(address)]++;
    @(negedge clk);
    wr_valid[c] = 1'b0;
  endtask

  task automatic read_word(int c, sbuf_addr_t address, sbuf_lanes_t poison = '0);
    // reading a word with a write in flight would race its own ack
    while (pending_writes.exists(
        int'(address)
    ) && pending_writes[int'(address)] != 0) begin
      @(posedge clk);
    end
    @(negedge clk);
    rd_valid[c] = 1'b1;
    rd_addr[c]  = address;
    wait_handshake(c, 1'b0);
    exp_data[c].push_back(model.exists(int'(address)) ? model[int'(address)] : '0);
    exp_poison[c].push_back(poison);
    exp_issue[c].push_back(cycle);
    exp_addr[c].push_back(int'(address));
    if (!pending_reads.exists(int'(address))) pending_reads[int'(address)] = 0;
    pending_reads[int'(address)]++;
    @(negedge clk);
    rd_valid[c] = 1'b0;
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    forever begin
      bit busy;
      busy = 1'b0;
      for (int c = 0; c < CLIENTS; c++) begin
        busy |= (exp_data[c].size() != 0) || (wr_queue_addr[c].size() != 0);
      end
      if (!busy) break;
      @(posedge clk);
      guard++;
      if (guard > 10000) begin
        fail("traffic did not drain");
        break;
      end
    end
  endtask

  // each client owns the words whose row modulo CLIENTS is its index
  function automatic sbuf_addr_t owned_address(int c, int range_rows);
    int row;
    row = $urandom_range(range_rows - 1) * CLIENTS + c;
    return sbuf_addr_t'(row * SBUF_BANKS + $urandom_range(SBUF_BANKS - 1));
  endfunction

  task automatic client_random(int c, int operations, int range_rows, int hot_bank);
    for (int n = 0; n < operations; n++) begin
      sbuf_addr_t address;
      address = owned_address(c, range_rows);
      if (hot_bank >= 0) address[2:0] = hot_bank[2:0];
      if ($urandom_range(1) || !written.exists(int'(address))) begin
        sbuf_lanes_t lanes;
        lanes = sbuf_lanes_t'($urandom);
        if ($urandom_range(3) == 0 || !written.exists(int'(address))) lanes = '1;
        written[int'(address)] = 1'b1;
        write_word(c, address, random_word(), lanes, 1'b0);
      end else begin
        read_word(c, address);
      end
      repeat ($urandom_range(2)) @(negedge clk);
    end
  endtask

  task automatic test_random(int range_rows, int hot_bank);
    for (int c = 0; c < CLIENTS; c++) begin
      automatic int client = c;
      fork
        client_random(client, 400, range_rows, hot_bank);
      join_none
    end
    wait fork;
    wait_idle();
    if (reads_done == 0 || writes_done == 0) fail("no traffic");
  endtask

  // latency with no other traffic
  task automatic test_latency();
    rsp_ready_permille = 1000;
    write_word(0, 14'd40, random_word(), '1, 1'b0);
    wait_idle();
    read_word(0, 14'd40);
    wait_idle();
    $display("sbuf read latency %0d cycles, write ack latency %0d cycles", read_latency_min,
             ack_latency_min);
  endtask

  // spill commit with one bank held busy by the other clients
  bit spill_written[int];
  int spill_order[$];
  int spill_prefix = 0;
  int spill_base;
  bit spill_check = 1'b0;
  int spill_max_commit = 0;

  for (genvar b = 0; b < SBUF_BANKS; b++) begin : gen_spill_mon
    always @(posedge clk) begin
      if (u_dut.gen_bank[b].u_bank.u_ram.en && !u_dut.gen_bank[b].u_bank.maint_write) begin
        for (int lane = 0; lane < SBUF_LANES; lane++) begin
          if (u_dut.gen_bank[b].u_bank.u_ram.we[lane]) begin
            int word;
            word = int'({u_dut.gen_bank[b].u_bank.u_ram.addr, 3'(b)});
            spill_written[(word-spill_base)*SBUF_LANES+lane] = 1'b1;
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    if (spill_check) begin
      while (spill_prefix < spill_order.size() && spill_written.exists(
          spill_order[spill_prefix]
      )) begin
        spill_prefix++;
      end
      if (int'(spill_commit[SPILL_SLOT]) > spill_prefix) begin
        fail($sformatf(
             "spill count %0d covers unwritten cell %0d", spill_commit[SPILL_SLOT], spill_prefix));
      end
      if (int'(spill_commit[SPILL_SLOT]) > spill_max_commit) begin
        spill_max_commit = int'(spill_commit[SPILL_SLOT]);
      end
    end
  end

  task automatic hog_bank(int c, int bank, int operations);
    sbuf_addr_t last;
    for (int n = 0; n < operations; n++) begin
      sbuf_addr_t address;
      address = owned_address(c, 32);
      address[2:0] = bank[2:0];
      if (n % 2 == 0) begin
        write_word(c, address, random_word(), '1, 1'b0);
        last = address;
      end else begin
        read_word(c, last);
      end
    end
  endtask

  task automatic test_spill();
    int cells;
    spill_base = SPILL_SLOT * SLOT_WORDS + REGION_SPILL;
    @(negedge clk);
    slot_clear_valid = 1'b1;
    slot_clear = SPILL_SLOT;
    @(negedge clk);
    slot_clear_valid = 1'b0;
    if (spill_commit[SPILL_SLOT] != 0) fail("slot clear");
    spill_written.delete();
    spill_order.delete();
    spill_prefix = 0;
    spill_check  = 1'b1;

    // the spill row runs over banks 2 and 3 while bank 3 is flooded
    fork
      for (int c = 0; c < CLIENTS; c++) begin
        automatic int client = c;
        if (client != SPILL_CLIENT) begin
          fork
            hog_bank(client, 3, 300);
          join_none
        end
      end
      begin
        cells = 0;
        for (int n = 0; n < 64; n++) begin
          sbuf_addr_t address;
          sbuf_lanes_t lanes;
          int word;
          word = 2 + 8 * (n / 2) + (n % 2);
          address = sbuf_addr_t'(spill_base + word);
          lanes = (n % 4 == 3) ? 8'h0F : '1;
          for (int lane = 0; lane < SBUF_LANES; lane++) begin
            if (lanes[lane]) spill_order.push_back(word * SBUF_LANES + lane);
          end
          write_word(SPILL_CLIENT, address, random_word(), lanes, 1'b1);
        end
      end
    join
    wait fork;
    wait_idle();
    repeat (4) @(negedge clk);
    spill_check = 1'b0;
    cells = 64 * 8 - 16 * 4;
    if (int'(spill_commit[SPILL_SLOT]) != cells) begin
      fail($sformatf("spill count %0d, expected %0d", spill_commit[SPILL_SLOT], cells));
    end
    for (int s = 0; s < NUM_CORES; s++) begin
      if (s != SPILL_SLOT && spill_commit[s] != 0) fail($sformatf("slot %0d counted", s));
    end
  endtask

  // ecc flips through the macro model
  `define MSW_TB_SBUF_MACRO(bank, lane) \
    u_dut.gen_bank[bank].u_bank.u_ram.gen_macros.gen_row[0].gen_col[lane].u_macro
  `include "msw_sbuf_flip.svh"

  int corrected_events = 0;
  int uncorrected_events = 0;
  sbuf_addr_t last_event_addr;

  always @(posedge clk) begin
    if (rst_n && ras.valid) begin
      if (ras.source != RAS_SRC_SBUF) fail("event source");
      if (ras.kind == RAS_CORRECTED) corrected_events++;
      else if (ras.kind == RAS_UNCORRECTED) uncorrected_events++;
      else fail("event kind");
      last_event_addr = sbuf_addr_t'(ras.info);
    end
  end

  task automatic test_ecc();
    sbuf_addr_t address;
    address = 14'h1235;
    write_word(2, address, random_word(), '1, 1'b0);
    wait_idle();

    flip_sbuf(address, 5, 17);
    read_word(2, address);
    wait_idle();
    repeat (4) @(negedge clk);
    if (corrected_events != 1 || uncorrected_events != 0) fail("single flip not counted");
    if (last_event_addr != address) fail("event address");

    // a check bit flips too
    flip_sbuf(address, 0, 36);
    read_word(2, address);
    wait_idle();
    repeat (4) @(negedge clk);
    if (corrected_events != 2) fail("check bit flip not counted");

    // the corrected lanes were written back, so a read finds no error
    read_word(2, address);
    wait_idle();
    repeat (4) @(negedge clk);
    if (corrected_events != 2 || uncorrected_events != 0) fail("corrected lanes not scrubbed");

    // two flips in one lane are reported, and the lane is left as it is
    flip_sbuf(address, 5, 3);
    flip_sbuf(address, 5, 30);
    read_word(2, address, 8'b0010_0000);
    wait_idle();
    repeat (4) @(negedge clk);
    if (uncorrected_events != 1) fail("double flip not reported");
    read_word(2, address, 8'b0010_0000);
    wait_idle();
    repeat (4) @(negedge clk);
    if (uncorrected_events != 2) fail("uncorrectable lane was rewritten");

    // rewriting the lane clears it
    write_word(2, address, random_word(), 8'b0010_0001, 1'b0);
    wait_idle();
    read_word(2, address);
    wait_idle();
    repeat (4) @(negedge clk);
    if (uncorrected_events != 2 || corrected_events != 2) fail("events after rewrite");
  endtask

  // lanes with a flip that no write has cleared yet, from the macro ports
  bit flipped[int];
  int macro_writes = 0;

  for (genvar b = 0; b < SBUF_BANKS; b++) begin : gen_write_mon
    always @(posedge clk) begin
      if (rst_n && u_dut.gen_bank[b].u_bank.u_ram.en) begin
        for (int lane = 0; lane < SBUF_LANES; lane++) begin
          if (u_dut.gen_bank[b].u_bank.u_ram.we[lane]) begin
            flipped.delete(int'({u_dut.gen_bank[b].u_bank.u_ram.addr, 3'(b)}) * SBUF_LANES + lane);
            macro_writes++;
          end
        end
      end
    end
  end

  // random traffic with single flips in clean lanes, each corrected and written back
  task automatic flip_random(int range_rows, int flips);
    int done_flips;
    done_flips = 0;
    while (done_flips < flips) begin
      sbuf_addr_t address;
      int lane;
      repeat ($urandom_range(40, 5)) @(negedge clk);
      address = owned_address($urandom_range(CLIENTS - 1), range_rows);
      lane = $urandom_range(SBUF_LANES - 1);
      if (!flipped.exists(int'(address) * SBUF_LANES + lane)) begin
        flipped[int'(address)*SBUF_LANES+lane] = 1'b1;
        flip_sbuf(address, lane, $urandom_range(ECC_CODE_W - 1));
        done_flips++;
      end
    end
  endtask

  // back-to-back reads of one unwritten word, so the bank sees a request every cycle
  bit hog_on = 1'b0;

  task automatic hog_reads(int c, sbuf_addr_t address);
    @(negedge clk);
    rd_valid[c] = 1'b1;
    rd_addr[c]  = address;
    while (hog_on) begin
      bit taken;
      taken = rd_ready[c];
      @(posedge clk);
      if (taken) begin
        exp_data[c].push_back('0);
        exp_poison[c].push_back('0);
        exp_issue[c].push_back(cycle);
        exp_addr[c].push_back(int'(address));
        if (!pending_reads.exists(int'(address))) pending_reads[int'(address)] = 0;
        pending_reads[int'(address)]++;
      end
      @(negedge clk);
    end
    rd_valid[c] = 1'b0;
  endtask

  task automatic test_scrub();
    sbuf_addr_t address;
    int corrected_before;

    // a flip read twice is corrected once, and the word is clean afterwards
    address = 14'h0ABC;
    write_word(1, address, random_word(), '1, 1'b0);
    wait_idle();
    flip_sbuf(address, 3, 9);
    read_word(1, address);
    read_word(1, address);
    wait_idle();
    repeat (8) @(negedge clk);
    corrected_before = corrected_events;
    if (corrected_before < 1) fail("flip not corrected");
    read_word(0, address);
    wait_idle();
    repeat (8) @(negedge clk);
    if (corrected_events != corrected_before) fail("flip read again after the scrub");

    // the scrub meets a newer write of the same word from another client, which must survive
    for (int n = 0; n < 40; n++) begin
      sbuf_addr_t word;
      word = sbuf_addr_t'(16 * n + 5);
      write_word(2, word, random_word(), '1, 1'b0);
      wait_idle();
      flip_sbuf(word, n % SBUF_LANES, n % ECC_CODE_W);
      // the read is taken first and reaches the idle bank ahead of the write
      read_word(2, word);
      repeat (n % 6) @(negedge clk);
      write_word(3, word, random_word(), sbuf_lanes_t'(8'h1 << (n % SBUF_LANES)), 1'b0, 1'b0);
      wait_idle();
      repeat (8) @(negedge clk);
      read_word(2, word);
      wait_idle();
    end

    // the write is taken one cycle after the read and reaches the macros while the read decodes
    for (int n = 0; n < 16; n++) begin
      sbuf_addr_t word;
      word = sbuf_addr_t'(16 * (n + 50) + 3);
      write_word(2, word, random_word(), '1, 1'b0);
      wait_idle();
      flip_sbuf(word, n % SBUF_LANES, (5 * n) % ECC_CODE_W);
      fork
        read_word(2, word);
        begin
          @(negedge clk);
          write_word(3, word, random_word(), sbuf_lanes_t'(8'h1 << (n % SBUF_LANES)), 1'b0, 1'b0);
        end
      join
      wait_idle();
      repeat (8) @(negedge clk);
      read_word(2, word);
      wait_idle();
    end

    // a second corrected read decodes in the cycle the first one's scrub is issued
    for (int n = 0; n < 8; n++) begin
      sbuf_addr_t first;
      sbuf_addr_t second;
      first  = sbuf_addr_t'(8 * (200 + 2 * n) + 1);
      second = sbuf_addr_t'(8 * (201 + 2 * n) + 1);
      write_word(1, first, random_word(), '1, 1'b0);
      write_word(1, second, random_word(), '1, 1'b0);
      wait_idle();
      flip_sbuf(first, n, 2 * n);
      flip_sbuf(second, (n + 3) % SBUF_LANES, 2 * n + 1);
      fork
        read_word(1, first);
        begin
          @(negedge clk);
          read_word(2, second);
        end
      join
      wait_idle();
      repeat (8) @(negedge clk);
      read_word(1, first);
      read_word(2, second);
      wait_idle();
    end

    // a scrub of two lanes waits on a busy bank while a newer write of one passes
    for (int n = 0; n < 8; n++) begin
      sbuf_addr_t word;
      word = sbuf_addr_t'(8 * (100 + n) + 6);
      write_word(2, word, random_word(), '1, 1'b0);
      wait_idle();
      flip_sbuf(word, n, 3 * n);
      flip_sbuf(word, (n + 1) % SBUF_LANES, 3 * n + 1);
      hog_on = 1'b1;
      fork
        for (int c = 0; c < CLIENTS; c++) begin
          automatic int client = c;
          if (client == 0 || client == 1 || client == 4) begin
            fork
              hog_reads(client, sbuf_addr_t'(8 * (300 + 10 * client + n) + 6));
            join_none
          end
        end
        begin
          repeat (10) @(negedge clk);
          read_word(2, word);
          repeat (12) @(negedge clk);
          write_word(3, word, random_word(), sbuf_lanes_t'(8'h1 << n), 1'b0, 1'b0);
          repeat (40) @(negedge clk);
          hog_on = 1'b0;
        end
      join
      wait fork;
      wait_idle();
      repeat (8) @(negedge clk);
      read_word(2, word);
      wait_idle();
    end

    // busy random traffic with flips
    rsp_ready_permille = 700;
    fork
      test_random(16, -1);
      flip_random(16, 60);
    join
    wait_idle();
    repeat (8) @(negedge clk);
    if (uncorrected_events != 0) fail("single flips became uncorrectable");
    $display("sbuf scrub: %0d corrected events", corrected_events);
  endtask

  // every bank fills its rows after reset while the ports take requests
  int fill_cycles;

  task automatic check_open_and_time_fill(int expected);
    if (!(&rd_ready) || !(&wr_ready)) fail("ports closed in the first cycle after reset");
    fill_cycles = 0;
    while (u_dut.fill_active != '0) begin
      @(negedge clk);
      fill_cycles++;
      if (fill_cycles > 10000) begin
        fail("fill never ended");
        break;
      end
    end
    if (expected >= 0 && fill_cycles != expected)
      fail($sformatf("fill took %0d cycles, expected %0d", fill_cycles, expected));
  endtask

  task automatic test_fill();
    sbuf_addr_t address;

    // an idle buffer fills in 2,048 cycles, and then every word reads zero with
    // no event, although the macros started random
    check_open_and_time_fill(FILL_CYCLES);
    for (int n = 0; n < 200; n++) begin
      address = sbuf_addr_t'($urandom_range(SBUF_WORDS - 1));
      read_word(n % CLIENTS, address);
    end
    wait_idle();

    // reset in traffic abandons the requests and fills again
    fork
      begin
        fork
          test_random(64, -1);
        join_none
        repeat (300) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        disable fork;
      end
    join
    rd_valid = '0;
    wr_valid = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      exp_data[c].delete();
      exp_poison[c].delete();
      exp_issue[c].delete();
      exp_addr[c].delete();
      wr_queue_addr[c].delete();
      wr_queue_data[c].delete();
      wr_queue_lanes[c].delete();
      wr_queue_issue[c].delete();
    end
    pending_reads.delete();
    pending_writes.delete();
    model.delete();
    written.delete();
    rst_n = 1'b1;

    // the first cycle after reset takes requests for rows at both ends, which wait
    // for the fill, and the old contents are gone
    @(negedge clk);
    if (!(&rd_ready) || !(&wr_ready)) fail("ports closed in the first cycle after reset");
    fork
      begin
        address = 14'h3FF3;
        write_word(0, address, random_word(), '1, 1'b0);
        read_word(0, address);
      end
      for (int n = 0; n < 100; n++) read_word(1 + n % (CLIENTS - 1), sbuf_addr_t'(n * 161 + 7));
    join
    wait_idle();
    if (u_dut.fill_active != '0) fail("fill still running after a read of its last row");
    if (uncorrected_events != 0 || corrected_events != 0) fail("events from filled words");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "random": begin
        rsp_ready_permille = 700;
        test_random(64, -1);
        test_latency();
      end
      "conflict": begin
        rsp_ready_permille = 500;
        test_random(16, 5);
      end
      "spill": test_spill();
      "ecc": begin
        // scrubs wait for the end of the fill
        wait (u_dut.fill_active == '0);
        test_ecc();
      end
      "scrub": begin
        wait (u_dut.fill_active == '0);
        test_scrub();
      end
      "fill":  test_fill();
      default: fail({"unknown test ", test_name});
    endcase

    repeat (10) @(negedge clk);
    if (errors == 0) $display("TEST sbuf_%s PASS", test_name);
    else $display("TEST sbuf_%s FAIL %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST sbuf_%s FAIL timeout", test_name);
    $fatal(1, "timeout");
  end

endmodule
