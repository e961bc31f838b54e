module tb_tb_active #(
    parameter int PES = 64
);
  import msw_pkg::*;
  import msw_trace_pkg::*;
  import msw_ref_code_pkg::*;

  localparam int PE_W = $clog2(PES);
  localparam int COUNT_W = $clog2(PES + 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  job_ctx_t               ctx;
  logic                   step_valid;
  logic                   step_load;
  step_t                  step_value;
  logic                   out_valid;
  step_t                  out_step;
  logic     [    PES-1:0] out_mask;
  logic     [    PES-1:0] out_start;
  logic     [    PES-1:0] out_last_row;
  logic     [COUNT_W-1:0] out_count;
  logic     [   PE_W-1:0] out_first_pe;
  logic                   out_row_step;

  msw_tb_active #(
      .PES(PES)
  ) u_active (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx         (ctx),
      .step_valid  (step_valid),
      .step_load   (step_load),
      .step_value  (step_value),
      .out_valid   (out_valid),
      .out_step    (out_step),
      .out_mask    (out_mask),
      .out_start   (out_start),
      .out_last_row(out_last_row),
      .out_count   (out_count),
      .out_first_pe(out_first_pe),
      .out_row_step(out_row_step)
  );

  code_geom_t geom;
  int errors = 0;
  int checks = 0;
  int sent = 0;
  int seen = 0;
  longint expected_step[$];
  bit expected_load[$];
  longint sent_time[$];

  // every output against the model, ACTIVE_LATENCY cycles after its step
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      longint step;
      bit load;
      code_active_t active;
      code_active_t previous;
      bit row_step;
      int latency;
      step = expected_step.pop_front();
      load = expected_load.pop_front();
      latency = int'(($time - sent_time.pop_front()) / 10);
      active = code_active(geom, step);
      previous = code_active(geom, step - 1);
      row_step = !load && code_row_step(active, previous);
      checks++;
      if (latency != ACTIVE_LATENCY || out_step != step_t'(step) ||
          out_mask != active.mask[PES-1:0] || out_start != active.start[PES-1:0] ||
          out_last_row != active.last_row[PES-1:0] || out_count != COUNT_W'(active.count) ||
          out_first_pe != PE_W'(active.first_pe) || out_row_step != row_step) begin
        errors++;
        if (errors < 10)
          $error(
              "step %0d (load %0b, latency %0d): mask %h start %h last row %h count %0d first %0d row step %0b, expected %h %h %h %0d %0d %0b",
              step,
              load,
              latency,
              out_mask,
              out_start,
              out_last_row,
              out_count,
              out_first_pe,
              out_row_step,
              active.mask[PES-1:0],
              active.start[PES-1:0],
              active.last_row[PES-1:0],
              active.count,
              active.first_pe,
              row_step
          );
      end
    end
  end

  function automatic int wrap_margin_of(input int group_log2);
    return 8 * (1 << group_log2) + 40;
  endfunction

  task automatic run_job(input int trial);
    int group_log2;
    int width;
    int rows;
    int period;
    longint step;
    longint last;
    group_log2 = (trial % 3 == 0) ? $urandom_range(1, 4) : 0;
    width = (trial % 4 == 0) ? $urandom_range(1, 2048) : $urandom_range(1, 300);
    rows = PES << group_log2;
    period = (width > 2 * rows + wrap_margin_of(group_log2)) ? width :
        2 * rows + wrap_margin_of(group_log2);
    geom = code_geometry(
        PES,
        period,
        width,
        $urandom_range(
            0, width + 100
        ) - width - 50,
        $urandom_range(
            1, 4 * rows
        ),
        0,
        group_log2,
        $urandom_range(
            0, (1 << group_log2) - 1)
    );
    geom.target_len = $urandom_range(1, geom.query_len + 300);
    ctx = '0;
    ctx.period = period_t'(geom.period);
    ctx.band_width = band_width_t'(geom.width);
    ctx.band_lo = band_lo_t'(geom.band_lo);
    ctx.query_len = qlen_t'(geom.query_len);
    ctx.target_len = tlen_t'(geom.target_len);
    ctx.group_log2 = 3'(geom.group_log2);
    ctx.group_pos = core_id_t'(geom.group_pos);
    ctx.passes = pass_t'(geom.passes);
    repeat (ACTIVE_SETUP + 1) @(posedge clk);

    // runs of steps from random loads, with gaps
    last = code_last_step(geom) + 8;
    step = 0;
    for (int run = 0; run < 12; run++) begin
      int length;
      step   = (run == 0) ? 0 : $urandom_range(0, int'(last));
      length = (run == 0) ? int'(last) + 1 : $urandom_range(1, 400);
      for (int n = 0; n < length; n++) begin
        bit load;
        load = (n == 0) || ($urandom_range(0, 99) == 0);
        step_valid <= 1'b1;
        step_load  <= load;
        step_value <= load ? step_t'(step) : step_t'($urandom);
        expected_step.push_back(step);
        expected_load.push_back(load);
        @(posedge clk);
        sent_time.push_back($time);
        step++;
        if ($urandom_range(0, 7) == 0) begin
          step_valid <= 1'b0;
          repeat ($urandom_range(1, 3)) @(posedge clk);
        end
      end
    end
    step_valid <= 1'b0;
    repeat (ACTIVE_LATENCY + 2) @(posedge clk);
  endtask

  initial begin
    int jobs;
    string name;
    jobs = 40;
    name = "tb_active";
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("name=%s", name));
    step_valid = 1'b0;
    step_load = 1'b0;
    step_value = '0;
    ctx = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int trial = 0; trial < jobs; trial++) run_job(trial);
    if (errors == 0 && checks > 0) $display("TEST %s PASS (%0d steps)", name, checks);
    else $display("TEST %s FAIL %0d of %0d steps", name, errors, checks);
    $finish;
  end

endmodule
