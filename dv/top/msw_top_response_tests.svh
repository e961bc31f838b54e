// answers seen at the memory port
longint seen_exokay_beats = 0;
longint seen_exokay_responses = 0;
longint seen_okay_responses = 0;
longint seen_slverr_responses = 0;
longint unsigned seen_aw_addr[$];
int seen_aw_beats[$];

always @(posedge clk) begin
  if (rst_n) begin
    if (m_axi_rvalid && m_axi_rready && m_axi_rresp == AXI_RESP_EXOKAY) seen_exokay_beats++;
    if (m_axi_bvalid && m_axi_bready) begin
      case (m_axi_bresp)
        AXI_RESP_OKAY: seen_okay_responses++;
        AXI_RESP_EXOKAY: seen_exokay_responses++;
        AXI_RESP_SLVERR: seen_slverr_responses++;
        default: ;
      endcase
    end
    if (m_axi_awvalid && m_axi_awready) begin
      seen_aw_addr.push_back(m_axi_awaddr);
      seen_aw_beats.push_back(int'(m_axi_awlen) + 1);
    end
  end
end

function automatic int beats_spanned(input longint unsigned addr, input int bytes);
  return int'(((addr + bytes - 1) >> 5) - (addr >> 5) + 1);
endfunction

task automatic poll_register(input logic [11:0] addr, input logic [31:0] mask,
                             input logic [31:0] expected, input longint timeout, output bit seen,
                             output logic [31:0] value);
  longint start;
  start = cycle;
  forever begin
    reg_read(addr, value);
    seen = (value & mask) == (expected & mask);
    if (seen || cycle - start >= timeout) break;
    repeat (20) @(posedge clk);
  end
endtask

// EXOKAY on one kind of transfer of a traceback job

task automatic exokay_job(output tb_job_t t);
  byte unsigned query[$];
  byte unsigned target[$];
  ref_random_pair(60, 80, 50, 10, query, target);
  t = new_job(0, 0, 0, query, target, -16, 48);
  place_job(t, -1);
  if (t.allowed != (1 << STATUS_OK) || t.expected.empty || t.expected.cigar.size() == 0)
    fail($sformatf("%s: the model gives no traceback result (%s)", describe(t),
                   ref_result_string(t.expected)));
endtask

task automatic test_exokay(input int kind);
  tb_job_t t;
  tb_cpl_t c;
  logic [31:0] value;
  bit published;
  longint least;
  string what;

  apply_reset(8);
  setup_rings(4, 4);
  exokay_job(t);
  case (kind)
    0: begin
      what  = "descriptor read";
      least = 2;
      u_mem.add_exokay(DQ_BASE, DQ_BASE + (64 << dq_log2) - 1, 0, -1);
    end
    1: begin
      what  = "sequence reads";
      least = beats_spanned(t.query_addr, (t.job.query.size() + 1) / 2) +
          beats_spanned(t.target_addr, (t.job.target.size() + 1) / 2);
      u_mem.add_exokay(HEAP_BASE, heap_next + 4095, 0, -1);
    end
    2: begin
      what  = "CIGAR writes";
      least = 1;
      u_mem.add_exokay(t.cigar_addr, t.cigar_addr + 4 * t.cigar_cap - 1, 1, -1);
    end
    default: begin
      what  = "completion write";
      least = 1;
      u_mem.add_exokay(CQ_BASE, CQ_BASE + (32 << cq_log2) - 1, 1, -1);
    end
  endcase
  queue_job(t);
  ring_tail();

  poll_register(REG_CQ_TAIL, 32'hFFFF, 1, 30000, published, value);
  if (!published) fail($sformatf("EXOKAY on the %s: CQ_TAIL reads %0d after 30000 cycles, expected 1",
                                 what, value[15:0]));
  if (published) begin
    c = read_completion(0);
    check_completion(c, 0);
  end

  if (kind < 2) begin
    if (seen_exokay_beats < least)
      fail($sformatf("%0d read beats answered EXOKAY, expected at least %0d", seen_exokay_beats,
                     least));
  end else if (seen_exokay_responses < least) begin
    fail($sformatf("%0d B responses answered EXOKAY, expected at least %0d", seen_exokay_responses,
                   least));
  end
  $display("EXOKAY on the %s: %0d read beats and %0d B responses", what, seen_exokay_beats,
           seen_exokay_responses);

  reg_expect(REG_DQ_ERROR, 32'hFFFF_FFFF, 0, "DQ_ERROR");
  reg_expect(REG_CQ_ERROR, 32'hFFFF_FFFF, 0, "CQ_ERROR");
  reg_expect(REG_STATUS, 32'hC, 0, "STATUS error bits");
  reg_expect(REG_DQ_HEAD, 32'hFFFF, 1, "DQ_HEAD");
  reg_expect(REG_CQ_TAIL, 32'hFFFF, 1, "CQ_TAIL");
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_DQ_ERROR] || value[IRQ_CQ_ERROR] || value[IRQ_RAS])
    fail($sformatf("IRQ_STATUS reads %02h, an error bit is set", value));
  if (published && !value[IRQ_COMPLETION]) fail("no completion interrupt");

  if (published) begin
    cq_head = 1;
    reg_write(REG_CQ_HEAD, cq_head);
    wait_idle(2000);
  end
  foreach (pending[tag]) fail($sformatf("no completion for %s", describe(pending[tag])));
  pending.delete();
endtask

// completion writes past a failed entry

task automatic invalid_job(output tb_job_t t);
  byte unsigned query[$];
  byte unsigned target[$];
  random_bases(20, query);
  random_bases(30, target);
  t = new_job(3, 0, 0, query, target, -4, 16);
  place_job(t, 8);
endtask

function automatic int entry_writes(input int position);
  int count;
  count = 0;
  foreach (seen_aw_addr[k]) if (seen_aw_addr[k] == CQ_BASE + 32 * position) count++;
  return count;
endfunction

function automatic logic [255:0] entry_bits(input int position);
  logic [255:0] bits;
  for (int k = 0; k < 8; k++) bits[32*k+:32] = u_mem.peek32(CQ_BASE + 32 * position + 4 * k);
  return bits;
endfunction

task automatic check_entry_writes(input string when, input int expected[]);
  foreach (expected[position])
    if (entry_writes(position) != expected[position])
      fail($sformatf("%s: entry %0d written %0d times, expected %0d", when, position,
                     entry_writes(position), expected[position]));
endtask

// every write is one completion entry inside the ring
task automatic check_ring_writes();
  foreach (seen_aw_addr[k]) begin
    if (seen_aw_addr[k] < CQ_BASE || seen_aw_addr[k] >= CQ_BASE + (32 << cq_log2) ||
        seen_aw_addr[k] % 32 != 0 || seen_aw_beats[k] != 1)
      fail($sformatf("write of %0d beats at 0x%0h is not one entry of the completion ring",
                     seen_aw_beats[k], seen_aw_addr[k]));
  end
endtask

task automatic test_cpl_continue(input int failures);
  tb_job_t t;
  logic [31:0] value;
  logic [255:0] kept[int];
  int expected[];
  bit seen;
  int first_late;
  int total;
  longint start;

  expect_clean_ras = 0;
  apply_reset(8);
  setup_rings(4, 2);
  for (int position = 0; position < failures; position++)
    u_mem.add_error(CQ_BASE + 32 * position, CQ_BASE + 32 * position + 31, 1, AXI_RESP_SLVERR, 1);

  // failing entries first
  for (int n = 0; n < failures; n++) begin
    invalid_job(t);
    queue_job(t);
  end
  ring_tail();
  start = cycle;
  while (seen_slverr_responses < failures && cycle - start < 3000) @(posedge clk);
  if (seen_slverr_responses < failures)
    fail($sformatf("%0d of %0d completion writes answered SLVERR after 3000 cycles",
                   seen_slverr_responses, failures));
  poll_register(REG_CQ_ERROR, 32'hFFFF_FFFF, 32'h5, 1000, seen, value);
  if (!seen) fail($sformatf("CQ_ERROR reads %08h after the failed write of entry 0, expected 00000005",
                            value));

  // two more entries behind them fit the ring
  first_late = failures;
  for (int n = 0; n < 2; n++) begin
    invalid_job(t);
    queue_job(t);
  end
  ring_tail();
  start = cycle;
  while (seen_okay_responses < 2 && cycle - start < 1500) @(posedge clk);
  if (seen_okay_responses < 2) begin
    reg_read(REG_DQ_HEAD, value);
    $display("DQ_HEAD reads %0d", value[15:0]);
    reg_read(REG_STATUS, value);
    fail($sformatf("entries %0d and %0d: %0d OKAY B responses within 1500 cycles of submission, expected 2 (STATUS %08h)",
                   first_late, first_late + 1, seen_okay_responses, value));
  end
  repeat (100) @(posedge clk);

  expected = new[4];
  for (int position = 0; position < 4; position++)
    expected[position] = position < failures + 2 ? 1 : 0;
  check_entry_writes("before the clear", expected);
  reg_expect(REG_CQ_TAIL, 32'hFFFF, 0, "CQ_TAIL before the clear");
  reg_expect(REG_CQ_ERROR, 32'hFFFF_FFFF, 32'h5, "CQ_ERROR before the clear");
  reg_expect(REG_STATUS, 32'hF, 32'h8, "STATUS before the clear");
  reg_expect(REG_DQ_HEAD, 32'hFFFF, failures + 2, "DQ_HEAD before the clear");
  reg_read(REG_IRQ_STATUS, value);
  if (!value[IRQ_CQ_ERROR]) fail("no cq_error interrupt before the clear");
  if (value[IRQ_COMPLETION]) fail("completion interrupt with no entry published");
  reg_write(REG_IRQ_STATUS, value);

  // entries written behind the failed ones hold their results already
  for (int position = first_late; position < first_late + 2; position++) begin
    if (entry_writes(position) == 0) continue;
    check_completion(read_completion(position), position);
    kept[position] = entry_bits(position);
  end

  reg_write(REG_CQ_ERROR, 1);
  total = failures + 2;
  poll_register(REG_CQ_TAIL, 32'hFFFF, total, 3000, seen, value);
  if (!seen) fail($sformatf("CQ_TAIL reads %0d after the clear, expected %0d", value[15:0], total));
  for (int position = 0; position < total; position++) begin
    if (kept.exists(position)) begin
      if (entry_bits(position) != kept[position])
        fail($sformatf("entry %0d changed after the clear", position));
    end else begin
      check_completion(read_completion(position), position);
    end
  end
  for (int position = 0; position < 4; position++)
    expected[position] = position < failures ? 2 : position < total ? 1 : 0;
  check_entry_writes("after the clear", expected);
  // only bit 0 is checked, because the clear need not drop the recorded response and index
  reg_expect(REG_CQ_ERROR, 32'h1, 0, "CQ_ERROR after the clear");
  reg_expect(REG_STATUS, 32'h8, 0, "STATUS.cq_error after the clear");
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_CQ_ERROR]) fail("cq_error interrupt after the clear");
  if (!value[IRQ_COMPLETION]) fail("no completion interrupt after the clear");
  reg_write(REG_IRQ_STATUS, value);
  if (seen_slverr_responses != failures || seen_okay_responses != total)
    fail($sformatf("%0d SLVERR and %0d OKAY B responses, expected %0d and %0d",
                   seen_slverr_responses, seen_okay_responses, failures, total));

  // a full ring holds the next entry until the host returns one
  if (total == 4) begin
    invalid_job(t);
    queue_job(t);
    ring_tail();
    repeat (1500) @(posedge clk);
    reg_expect(REG_DQ_HEAD, 32'hFFFF, 5, "DQ_HEAD with the ring full");
    reg_expect(REG_CQ_TAIL, 32'hFFFF, 4, "CQ_TAIL with the ring full");
    reg_expect(REG_STATUS, 32'hF, 32'h0, "STATUS with the ring full");
    if (seen_aw_addr.size() != 6)
      fail($sformatf("%0d completion writes with the ring full, expected 6", seen_aw_addr.size()));
    cq_head = 1;
    reg_write(REG_CQ_HEAD, cq_head);
    poll_register(REG_CQ_TAIL, 32'hFFFF, 5, 1500, seen, value);
    if (!seen) fail($sformatf("CQ_TAIL reads %0d after CQ_HEAD moved to 1, expected 5", value[15:0]));
    else check_completion(read_completion(4), 4);
    expected[0] = 3;
    check_entry_writes("after CQ_HEAD moved", expected);
    total = 5;
  end

  check_ring_writes();
  reg_expect(REG_CQ_ERROR, 32'h1, 0, "CQ_ERROR at the end");
  cq_head = total;
  reg_write(REG_CQ_HEAD, cq_head);
  wait_idle(2000);
  reg_expect(REG_STATUS, 32'hF, 32'h1, "STATUS at the end");
  foreach (pending[tag]) fail($sformatf("no completion for %s", describe(pending[tag])));
  pending.delete();
endtask

`MSW_TOP_TEST("exokay_desc", test_exokay(0))
`MSW_TOP_TEST("exokay_seq", test_exokay(1))
`MSW_TOP_TEST("exokay_cigar", test_exokay(2))
`MSW_TOP_TEST("exokay_cpl", test_exokay(3))
`MSW_TOP_TEST("cpl_continue", test_cpl_continue(1))
`MSW_TOP_TEST("cpl_continue2", test_cpl_continue(2))
