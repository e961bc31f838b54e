module tb_common_store_read;
  import msw_pkg::*;
  import msw_trace_pkg::*;

  localparam int PES = 16;
  localparam int TB_STORE_KIB = 128;
  localparam int STORE_LANES = TB_STORE_KIB / 8;
  localparam int WORD_W = STORE_LANES * LANE_W;
  localparam int WORDS = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #5 clk = !clk;

  logic                             start;
  logic                             abort;
  job_ctx_t                         ctx;
  logic                             tb_overflow;
  logic                             info_done;
  step_t                            info_first_step;
  logic         [  BLOCK_INDEX_W:0] info_blocks;
  logic         [LANE_ADDR_MAX_W:0] info_end_lane;
  ras_evt_t                         ras;
  logic                             index_req_valid;
  logic                             index_req_ready;
  logic         [BLOCK_INDEX_W-1:0] index_req_addr;
  logic                             index_rsp_valid;
  index_entry_t                     index_rsp_data;
  logic                             index_rsp_error;
  logic                             word_req_valid;
  logic                             word_req_ready;
  logic         [ STORE_ADDR_W-1:0] word_req_addr;
  logic                             word_rsp_valid;
  logic         [       WORD_W-1:0] word_rsp_data;
  logic         [  STORE_LANES-1:0] word_rsp_lane_error;

  msw_ptr_if #(.PES(PES)) ptr ();

  assign ptr.valid = 1'b0;
  assign ptr.step  = '0;
  assign ptr.word  = '0;
  assign ptr.mask  = '0;
  assign ptr.last  = 1'b0;

  msw_band_if band ();

  assign band.valid = 1'b0;
  assign band.pass  = '0;
  assign band.lo    = '0;

  msw_tb_store #(
      .PES         (PES),
      .TB_STORE_KIB(TB_STORE_KIB)
  ) u_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .ptr                (ptr),
      .band               (band),
      .start              (start),
      .abort              (abort),
      .ctx                (ctx),
      .core_id            ('0),
      .tb_overflow        (tb_overflow),
      .lost_row           (),
      .index_req_valid    (index_req_valid),
      .index_req_ready    (index_req_ready),
      .index_req_addr     (index_req_addr),
      .index_rsp_valid    (index_rsp_valid),
      .index_rsp_data     (index_rsp_data),
      .index_rsp_error    (index_rsp_error),
      .word_req_valid     (word_req_valid),
      .word_req_ready     (word_req_ready),
      .word_req_addr      (word_req_addr),
      .word_rsp_valid     (word_rsp_valid),
      .word_rsp_data      (word_rsp_data),
      .word_rsp_lane_error(word_rsp_lane_error),
      .info_done          (info_done),
      .info_first_step    (info_first_step),
      .info_blocks        (info_blocks),
      .info_end_lane      (info_end_lane),
      .ras                (ras)
  );

  // code words are planted straight into the macros
  `define STORE_MACRO(lane) u_store.u_store.gen_macros.gen_row[0].gen_col[lane].u_macro
  `define INDEX_MACRO u_store.u_index.gen_macros.gen_row[0].gen_col[0].u_macro

  logic [    WORD_W-1:0] planted      [WORDS];
  logic [ECC_DATA_W-1:0] planted_index[WORDS];
  event                  plant_now;

  for (genvar lane = 0; lane < STORE_LANES; lane++) begin : gen_plant
    logic [ECC_CODE_W-1:0] code[WORDS];

    for (genvar address = 0; address < WORDS; address++) begin : gen_word
      msw_ecc_enc u_enc (
          .data(planted[address][lane*LANE_W+:LANE_W]),
          .code(code[address])
      );
    end

    always @(plant_now) begin
      for (int address = 0; address < WORDS; address++)
      `STORE_MACRO(lane).mem[address] = code[address];
    end
  end

  for (genvar address = 0; address < WORDS; address++) begin : gen_plant_index
    logic [ECC_CODE_W-1:0] code;

    msw_ecc_enc u_enc (
        .data(planted_index[address]),
        .code(code)
    );

    always @(plant_now) `INDEX_MACRO.mem[address] = code;
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("%0t: %s", $time, what);
  endtask

  // reads in flight, checked two cycles after they are taken
  int                     word_sent      [$];
  int                     index_sent     [$];
  int                     word_issue_time[$];
  logic [STORE_LANES-1:0] bad_lanes      [int];
  bit                     index_bad      [int];

  always @(posedge clk) begin
    if (rst_n && word_req_valid && word_req_ready) begin
      word_sent.push_back(int'(word_req_addr));
      word_issue_time.push_back($time);
    end
    if (rst_n && index_req_valid && index_req_ready) index_sent.push_back(int'(index_req_addr));
  end

  always @(posedge clk) begin
    int address;
    int issued;
    logic [STORE_LANES-1:0] expected_bad;
    if (rst_n && word_rsp_valid) begin
      address = word_sent.pop_front();
      issued  = word_issue_time.pop_front();
      if ($time - issued != 20)
        fail($sformatf("word %0d answered after %0t", address, $time - issued));
      expected_bad = bad_lanes.exists(address) ? bad_lanes[address] : '0;
      if (word_rsp_lane_error !== expected_bad)
        fail($sformatf(
             "word %0d lane errors %h, expected %h", address, word_rsp_lane_error, expected_bad));
      for (int lane = 0; lane < STORE_LANES; lane++) begin
        if (!expected_bad[lane] && word_rsp_data[lane*LANE_W+:LANE_W] !== planted[address][lane*LANE_W+:LANE_W])
          fail($sformatf(
               "word %0d lane %0d read %h, planted %h",
               address,
               lane,
               word_rsp_data[lane*LANE_W+:LANE_W],
               planted[address][lane*LANE_W+:LANE_W]
               ));
      end
    end
    if (rst_n && index_rsp_valid) begin
      address = index_sent.pop_front();
      if (index_rsp_error !== (index_bad.exists(address) && index_bad[address]))
        fail($sformatf("index %0d error %b", address, index_rsp_error));
      if (!index_rsp_error && index_rsp_data !== index_entry_t'(planted_index[address][$bits(
              index_entry_t
          )-1:0]))
        fail($sformatf(
             "index %0d read %h, planted %h", address, index_rsp_data, planted_index[address]));
    end
  end

  // error reports by source, kind and address
  int reports[string];

  // names are strings, because a conditional of two literals pads the shorter one
  always @(posedge clk) begin
    string source;
    string kind;
    if (rst_n && ras.valid) begin
      source = "index";
      kind   = "uncorrectable";
      if (ras.source == RAS_SRC_TB_STORE) source = "store";
      if (ras.kind == RAS_CORRECTED) kind = "corrected";
      reports[$sformatf("%s %s %0d", source, kind, ras.info)]++;
    end
  end

  task automatic expect_reports(input string label, input string keys[$], input int counts[$]);
    int expected_total;
    int seen_total;
    expected_total = 0;
    seen_total = 0;

    // a report that waits behind another leaves three cycles after its read
    repeat (4) @(posedge clk);
    foreach (keys[k]) begin
      expected_total += counts[k];
      if (!reports.exists(keys[k]) || reports[keys[k]] != counts[k])
        fail($sformatf(
             "%s: %0d reports of %s, expected %0d",
             label,
             reports.exists(
                 keys[k]
             ) ? reports[keys[k]] : 0,
             keys[k],
             counts[k]
             ));
    end
    foreach (reports[key]) seen_total += reports[key];
    if (seen_total != expected_total) begin
      fail($sformatf("%s: %0d reports, expected %0d", label, seen_total, expected_total));
      foreach (reports[key]) $display("  %s: %0d", key, reports[key]);
    end
    reports.delete();
  endtask

  // a burst of reads; a request waits while the store is busy
  task automatic read_words(input int addresses[$]);
    foreach (addresses[n]) begin
      word_req_valid <= 1'b1;
      word_req_addr  <= STORE_ADDR_W'(addresses[n]);
      @(posedge clk);
      while (!word_req_ready) @(posedge clk);
    end
    word_req_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic read_index(input int addresses[$]);
    foreach (addresses[n]) begin
      index_req_valid <= 1'b1;
      index_req_addr  <= BLOCK_INDEX_W'(addresses[n]);
      @(posedge clk);
      while (!index_req_ready) @(posedge clk);
    end
    index_req_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic new_job();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    string none[$];
    int counts_none[$];
    int busy_cycles;
    logic [ECC_CODE_W-1:0] original;
    logic [ECC_CODE_W-1:0] bad_code;
    start = 1'b0;
    abort = 1'b0;
    ctx = '0;
    ctx.score_only = 1'b1;
    word_req_valid = 1'b0;
    word_req_addr = '0;
    index_req_valid = 1'b0;
    index_req_addr = '0;
    for (int address = 0; address < WORDS; address++) begin
      for (int lane = 0; lane < STORE_LANES; lane++)
      planted[address][lane*LANE_W+:LANE_W] = $urandom();
      planted_index[address] = {1'b0, 31'($urandom())};
    end
    #1;
    ->plant_now;
    #1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    new_job();

    // clean words read back as planted, with no reports
    read_words('{0, 1, 2, 15, 0});
    expect_reports("clean", none, counts_none);

    // one corrected lane, read back to back and again later, is reported and scrubbed once
    original = `STORE_MACRO(5).mem[3];
    `STORE_MACRO(5).flip_bit(3, 17);
    read_words('{3, 3, 3, 4, 3});
    read_words('{3});
    expect_reports("single upset", '{"store corrected 3"}, '{1});
    if (`STORE_MACRO(5).mem[3] !== original) fail("word 3 lane 5 was not scrubbed");

    // a scrub holds the read port for one cycle
    busy_cycles = 0;
    `STORE_MACRO(0).flip_bit(6, 2);
    fork
      read_words('{6, 7, 8});
      repeat (8) begin
        @(posedge clk);
        if (word_req_valid && !word_req_ready) busy_cycles++;
      end
    join
    if (busy_cycles != 1) fail($sformatf("scrub held the port %0d cycles", busy_cycles));
    expect_reports("scrub cycle", '{"store corrected 6"}, '{1});

    // a double upset is flagged on its own lane, reported once per job run and never written back
    `STORE_MACRO(2).flip_bit(9, 0);
    `STORE_MACRO(2).flip_bit(9, 30);
    bad_lanes[9] = 16'h0004;
    read_words('{9, 9, 10, 9});
    expect_reports("double upset", '{"store uncorrectable 9"}, '{1});
    new_job();
    read_words('{9});
    expect_reports("double upset, next job", '{"store uncorrectable 9"}, '{1});

    // corrected and uncorrectable lanes in one word: one report, only the corrected lane scrubbed
    original = `STORE_MACRO(0).mem[11];
    bad_code = `STORE_MACRO(7).mem[11];
    `STORE_MACRO(0).flip_bit(11, 4);
    `STORE_MACRO(7).flip_bit(11, 8);
    `STORE_MACRO(7).flip_bit(11, 9);
    bad_lanes[11] = 16'h0080;
    read_words('{11, 11});
    expect_reports("mixed word", '{"store uncorrectable 11"}, '{1});
    read_words('{11});
    expect_reports("mixed word, again", none, counts_none);
    if (`STORE_MACRO(0).mem[11] !== original) fail("word 11 lane 0 was not scrubbed");
    bad_code[8] = ~bad_code[8];
    bad_code[9] = ~bad_code[9];
    if (`STORE_MACRO(7).mem[11] !== bad_code) fail("word 11 lane 7 was written");

    // an upset that comes back after its scrub counts again
    `STORE_MACRO(5).flip_bit(3, 17);
    read_words('{3, 3});
    expect_reports("second upset", '{"store corrected 3"}, '{1});

    // block index: once per job run as well
    `INDEX_MACRO.flip_bit(5, 12);
    read_index('{5, 5, 5, 6, 5});
    expect_reports("index upset", '{"index corrected 5"}, '{1});
    `INDEX_MACRO.flip_bit(8, 1);
    `INDEX_MACRO.flip_bit(8, 2);
    index_bad[8] = 1'b1;
    read_index('{8, 8, 7, 8});
    expect_reports("index double upset", '{"index uncorrectable 8"}, '{1});

    // store and index reports in the same cycle both arrive
    `STORE_MACRO(3).flip_bit(12, 3);
    `INDEX_MACRO.flip_bit(12, 3);
    fork
      read_words('{12});
      read_index('{12});
    join
    expect_reports("store and index together", '{"store corrected 12", "index corrected 12"},
                   '{1, 1});

    if (word_sent.size() != 0 || index_sent.size() != 0) fail("reads left unanswered");
    if (errors == 0) $display("TEST common_store_read PASS");
    else begin
      $display("TEST common_store_read FAIL %0d errors", errors);
      $error("common_store_read failed");
    end
    $finish;
  end

endmodule
