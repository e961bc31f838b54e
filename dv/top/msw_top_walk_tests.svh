// The walker's moves a cycle on a walk over long gap runs, in the whole design: one local job of
// 768 query bases in a 240-column band whose match runs of 60 to 100 bases alternate with gap
// runs of 25 to 45, alone on the cores after the shared buffer's fill. A walk's rate is counted
// from its first move to its last, on the core that runs it.

localparam string GAP_WALK_QUERY = {
  "GTCGCTCGTGCGGAGTGTGGGGATGCATAGTAGACACAACATTTAGACAGCAAGCACGCATGTGCGTCCTGCAATACTAG",
  "TCCCCTCTGCACGCGGATTTCGGCCCTTCCAACGCGCCACATACCGCGGCACCGCTGCCAAGACGTACATACGGTTGACT",
  "GGGAACTGTAAAATGAGTTGGGCTGCAACGAGAGGGAAGAACGCACTATTGGTTACGCGGGCCCGCTGTTTTGCTAGATA",
  "CTTTCTTTTCTCGTCTTTTTAGCTACCGTGCCTCTAGTACGTGCGTCATATTCTCGCGAAATGGGTGCTAACTTTCTATG",
  "GCTATAGCTAAAGGGGCCAGCGGGTTAAATATTAGTGGGATCCGTGAGCTTGTGCTACTACCAGAGTTGCAGATCACGTC",
  "ACCAGTTGGGACCAATTAAGCGCGGCTAATCGAGTAAGAGCCGTGCGGTTCATTGATGGCCTGAGTGGCAGACTAACAAC",
  "GGCTAACTTGCCCCTTGTCCCTACAACCATTTGAAATAGGATGGTGAACTTCGCCTGAAGATGTTCGATCGCCATTCGGG",
  "AAACGTTGAACGGGTCAACCAGTCTCGATATATGCAAAATGGGTAGGGAACGAACGACAATATCAGGGGGGAAGTAGAGT",
  "ATTTGGTAAGCACCCTGCGATCATAGGCGGTCTGGATGGGAAGGCTCTGTAAGGACTTACAGACCGGTTTACTCCAACAT",
  "GGCGGGACCTTATGCGCTTTCCTTAGAACGAAGTAGAATCGGAAAAGG"};

localparam string GAP_WALK_TARGET = {
  "AGAAAGGAGCTACGTGTACAATCAGCATAGTAGACACAACATTTAGACAGCAAGCACGCATGTGCGTCCTGCAATACTAG",
  "TCCCAATTCTATGTCCTGAGAGTGGGACCCTCGCTCTGCACGCGGATTTCGGCCCTTCCAACGCGCCACATACCGCGGCA",
  "CCGCTGCCAAGACGTACATACGGTTGACTGAGAACGCACTATTGGTTACGCGGGCCCGCTGTTTTGCTAGATACTTTCTT",
  "TTCTCGTCTTCCGAGAAATTTAATGGTAGTCTGTGCGGGGTAGATTTAGCTACCGTGCCTCTAGTACGTGCGTCATATTC",
  "TCGCGAAATGGGTGCTAACTTTCTCGTGAGCTTGTGCTACTACCAGAGTTGCAGATCACGTCACCAGTTGGGACCAATTA",
  "AGCGCGGCTAATCGAGTAAGAGCCGTGCGGTTCATTGATGGCCCTCGACAGGTCTACCGCGACAATCAGGACGGCTGAGT",
  "GGCAGACTAACAACGGCTAACTTGCCCCTTGTCCCTACAACCATTTGAAATAGGATGGTGAACTTCGCCTGAAGATGTTC",
  "GATCGCCATTCGGGAATGGGTAGGGAACGAACGACAATATCAGGGGGGAAGTAGAGTATTTGGTAAGCACCCTGCGATCA",
  "TAGAGGACTTACAGACCGGTTTACTCCAACATGGCGGGACCTTATGCGCTTTCCTTAGAACGAAGTAGAATCGGAAAAGA",
  "AAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAGGACACTCGAATAGCACCATCATTTATGCTCG",
  "GAATATGGCCAATGCTCCACGTATTGCCTGTT"};

longint walk_first_move[NUM_CORES];
longint walk_last_move[NUM_CORES];
longint walk_moves[NUM_CORES];
longint walk_stall_missing[NUM_CORES];
longint walk_stall_unwritten[NUM_CORES];
longint walk_stall_stage[NUM_CORES];

`ifndef MSW_GATE_LEVEL
// The walker's move is read through a clocking block, which samples it before the edge that
// updates it, the same in both simulators.
for (genvar core = 0; core < NUM_CORES; core++) begin : gen_walk_rate
  clocking walk_cb @(posedge clk);
    input phase = u_top.gen_core[core].u_core.u_tb_walk.u_path.phase;
    input moved = u_top.gen_core[core].u_core.u_tb_walk.u_path.op_valid;
    input stage_ready = u_top.gen_core[core].u_core.u_tb_walk.u_path.op_ready;
    input blocked = u_top.gen_core[core].u_core.u_tb_walk.u_path.blocked;
    input unwritten = u_top.gen_core[core].u_core.u_tb_walk.u_fetch.u_table.want_resident[0];
  endclocking

  // stalls are counted while the walk runs, and those after its last move taken off at the end
  always @(walk_cb) begin
    if (walk_cb.moved === 1'b1) begin
      if (walk_moves[core] == 0) walk_first_move[core] = cycle;
      walk_last_move[core] = cycle;
      walk_moves[core]++;
    end else if (walk_cb.phase == 3'd2 && walk_moves[core] != 0) begin
      if (!walk_cb.stage_ready) walk_stall_stage[core]++;
      else if (walk_cb.blocked) begin
        if (walk_cb.unwritten) walk_stall_unwritten[core]++;
        else walk_stall_missing[core]++;
      end
    end
  end
end
`endif

task automatic test_walk_rate_gap();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  int walked;
  longint span;
  real rate;
`ifdef MSW_GATE_LEVEL
  fail("the walk rate is counted at the walker's signals, which a netlist does not keep");
`else
  start(4, 4);
  // the job is submitted once the shared buffer's banks have zeroed their rows after reset
  while (u_top.u_sbuf.fill_active != '0) @(posedge clk);
  repeat (16) @(posedge clk);

  bases_of(GAP_WALK_QUERY, q);
  bases_of(GAP_WALK_TARGET, s);
  t = new_job(REF_MODE_LOCAL, 0, 0, q, s, -120, 240);
  t.job.gap_open = 1;
  t.job.gap_extend = 1;
  for (int a = 0; a < 5; a++) begin
    for (int b = 0; b < 5; b++) t.job.matrix[a*5+b] = (a == 4 || b == 4) ? -1 : (a == b) ? 2 : -4;
  end
  place_job(t, 2000);
  for (int core = 0; core < NUM_CORES; core++) begin
    walk_moves[core] = 0;
    walk_stall_missing[core] = 0;
    walk_stall_unwritten[core] = 0;
    walk_stall_stage[core] = 0;
  end
  submit(t);
  wait_all(200000);

  walked = -1;
  for (int core = 0; core < NUM_CORES; core++) begin
    if (walk_moves[core] != 0) begin
      if (walked >= 0) fail($sformatf("cores %0d and %0d both walked a one-core job", walked, core));
      walked = core;
    end
  end
  if (walked < 0) begin
    fail("no walker moved");
    return;
  end
  span = walk_last_move[walked] - walk_first_move[walked] + 1;
  rate = real'(walk_moves[walked]) / real'(span);
  $display("gap walk of %0d moves in %0d cycles on core %0d at %.3f moves a cycle", walk_moves[walked],
           span, walked, rate);
  $display("stalled cycles: %0d missing segment, %0d row not yet written, %0d staging",
           walk_stall_missing[walked], walk_stall_unwritten[walked], walk_stall_stage[walked]);
  if (walk_moves[walked] != 860) fail($sformatf("%0d moves, the path has 860", walk_moves[walked]));
  if (rate < 1.0) fail($sformatf("%.3f moves a cycle on a gap walk", rate));
`endif
endtask

`MSW_TOP_TEST("walk_rate_gap", test_walk_rate_gap())
