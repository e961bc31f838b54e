module tb_tbcode;
  import msw_pkg::*;
  import msw_trace_pkg::*;
  import msw_ref_pkg::*;

  localparam int PES = 64;
  localparam int TB_STORE_KIB = 128;
  localparam int STORE_LANES = TB_STORE_KIB / 8;
  localparam int WORD_W = STORE_LANES * LANE_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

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
  logic                             index_rsp_valid;
  index_entry_t                     index_rsp_data;
  logic                             index_rsp_error;
  logic                             index_req_ready;
  logic                             word_req_ready;
  logic                             word_rsp_valid;
  logic         [       WORD_W-1:0] word_rsp_data;
  logic         [  STORE_LANES-1:0] word_rsp_lane_error;

  msw_ptr_if #(.PES(PES)) ptr ();

  msw_tb_store #(
      .PES         (PES),
      .TB_STORE_KIB(TB_STORE_KIB)
  ) u_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .ptr                (ptr),
      .start              (start),
      .abort              (abort),
      .ctx                (ctx),
      .core_id            ('0),
      .tb_overflow        (tb_overflow),
      .index_req_valid    (1'b0),
      .index_req_ready    (index_req_ready),
      .index_req_addr     ('0),
      .index_rsp_valid    (index_rsp_valid),
      .index_rsp_data     (index_rsp_data),
      .index_rsp_error    (index_rsp_error),
      .word_req_valid     (1'b0),
      .word_req_ready     (word_req_ready),
      .word_req_addr      ('0),
      .word_rsp_valid     (word_rsp_valid),
      .word_rsp_data      (word_rsp_data),
      .word_rsp_lane_error(word_rsp_lane_error),
      .info_done          (info_done),
      .info_first_step    (info_first_step),
      .info_blocks        (info_blocks),
      .info_end_lane      (info_end_lane),
      .ras                (ras)
  );

  // pairs with 5% substitutions and 1% indels
  int query_len = 1000;
  int flank = 100;
  int width = 256;
  int pairs = 2;
  int failures = 0;
  string mode_name[3] = '{"local", "global", "semi-global"};

  ref_job_t blank_job;

  task automatic measure(input int mode, output longint bits, output longint cells);
    ref_job_t job;
    ref_dp_t dp;
    byte unsigned query[$];
    byte unsigned target[$];
    int period;
    int final_step;
    int first;

    job = blank_job;
    job.mode = mode;
    job.gap_open = 4;
    job.gap_extend = 2;
    for (int q = 0; q < 5; q++) begin
      for (int t = 0; t < 5; t++) job.matrix[q*5+t] = (q == 4 || t == 4) ? -1 : (q == t) ? 2 : -4;
    end
    ref_random_pair(query_len, query_len + ((mode == REF_MODE_GLOBAL) ? 0 : flank), 50, 10, query,
                    target);
    job.query = query;
    job.target = target;
    job.band_width = width;
    job.band_lo = (mode == REF_MODE_GLOBAL) ? target.size() - query.size() - width / 2 : -(width / 2);
    ref_fill(job, dp);

    period = (width > 2 * PES + wrap_margin(0)) ? width : 2 * PES + wrap_margin(0);
    final_step = ((query.size() + PES - 1) / PES - 1) * period + 2 * (PES - 1) + width - 1;
    cells = 0;
    for (int n = 0; n < dp.computed.size(); n++) cells += dp.computed[n];

    ctx = '0;
    ctx.mode = mode_e'(mode);
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;

    first = -1;
    for (int s = 0; s <= final_step; s++) begin
      logic [PES*PTR_W-1:0] word;
      logic [PES-1:0] mask;
      word = '0;
      mask = '0;
      for (int k = 0; k < PES; k++) begin
        int x;
        int p;
        int m;
        int i;
        x = s - 2 * k;
        if (x < 0) continue;
        p = x / period;
        m = x - p * period;
        i = p * PES + k;
        if (m >= width || i >= query.size() || !dp.computed[i*width+m]) continue;
        mask[k] = 1'b1;
        word[k*PTR_W+:PTR_W] = PTR_W'(dp.ptr[i*width+m]);
      end
      if (first < 0 && mask == '0) continue;
      if (first < 0) first = s;
      ptr.valid <= 1'b1;
      ptr.step  <= step_t'(s);
      ptr.word  <= word;
      ptr.mask  <= mask;
      ptr.last  <= (s == final_step);
      @(posedge clk);
    end
    ptr.valid <= 1'b0;
    wait (info_done || tb_overflow);
    if (tb_overflow) begin
      failures++;
      $error("%s: store overflow", mode_name[mode]);
    end
    bits = longint'(info_end_lane) * LANE_W;
    @(posedge clk);
  endtask

  initial begin
    longint bits;
    longint cells;
    longint total_bits;
    longint total_cells;
    start = 1'b0;
    abort = 1'b0;
    ctx = '0;
    ptr.valid = 1'b0;
    ptr.last = 1'b0;
    ptr.step = '0;
    ptr.word = '0;
    ptr.mask = '0;
    void'($value$plusargs("query=%d", query_len));
    void'($value$plusargs("flank=%d", flank));
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("pairs=%d", pairs));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int mode = 0; mode < 3; mode++) begin
      total_bits  = 0;
      total_cells = 0;
      for (int n = 0; n < pairs; n++) begin
        measure(mode, bits, cells);
        total_bits += bits;
        total_cells += cells;
      end
      $display("tbcode %s: %0d bits for %0d cells, %.1f%% of raw pointer bits", mode_name[mode],
               total_bits, total_cells, 100.0 * total_bits / (4.0 * total_cells));
      if (2 * total_bits > 4 * total_cells) begin
        failures++;
        $error("%s mode store above half the raw pointer bits", mode_name[mode]);
      end
    end

    if (failures == 0) $display("TEST tbcode PASS");
    else $display("TEST tbcode FAIL %0d of 3 modes above 50%%", failures);
    $finish;
  end

endmodule
