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
  logic [ACTIVE_PASS_W-1:0] out_first_pass;
  logic                   out_row_step;
  logic                   lookup;
  logic [ACTIVE_PASS_W-1:0] lookup_pass;
  band_off_t              lookup_lo;
  band_off_t              lookup_prev;

  // offsets of the job's passes, read a cycle after the lookup like the walker's table
  int pass_lo[$];

  // Index the queue by a plain int. Verilator 5.052 stops with an internal error on a cast in
  // the index of a queue read.
  function automatic int lo_of(input longint pass);
    int last;
    int index;
    last = pass_lo.size() - 1;
    if (last < 0) return 0;
    index = last;
    if (pass < 0) index = 0;
    else if (pass < last) index = int'(pass);
    return pass_lo[index];
  endfunction

  always @(posedge clk) begin
    if (lookup) begin
      lookup_lo   <= band_off_t'(lo_of(lookup_pass));
      lookup_prev <= band_off_t'(lo_of(longint'(lookup_pass) - 1));
    end
  end

  msw_tb_active #(
      .PES(PES)
  ) u_active (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx         (ctx),
      .step_valid  (step_valid),
      .step_load   (step_load),
      .step_value  (step_value),
      .lookup      (lookup),
      .lookup_pass (lookup_pass),
      .lookup_lo   (lookup_lo),
      .lookup_prev (lookup_prev),
      .out_valid   (out_valid),
      .out_step    (out_step),
      .out_mask    (out_mask),
      .out_start   (out_start),
      .out_last_row(out_last_row),
      .out_count   (out_count),
      .out_first_pe(out_first_pe),
      .out_first_pass(out_first_pass),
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

  // Active set with the offset of each PE's own pass, computed here from the definition: PE k at
  // step s holds band step m = s - 2k - p*T of pass p, column i + lo_p + m.
  bit adaptive;

  int two_offsets = 0;

  // with one_offset set, every PE takes the offset of PE 0's pass, which a design that ignores
  // the wrap would do
  function automatic code_active_t band_active(input longint step, input bit one_offset = 0);
    code_active_t active;
    active = code_no_active();
    for (int pe = 0; pe < geom.pes; pe++) begin
      longint x;
      longint pass;
      longint band_step;
      longint row;
      longint col;
      x = step - 2 * pe;
      if (x >= 0 && x % geom.period == 0) active.start[pe] = 1'b1;
      if (x < 0) continue;
      pass = x / geom.period;
      band_step = x - pass * geom.period;
      if (band_step >= geom.width || pass >= geom.passes) continue;
      row = pass * (geom.pes << geom.group_log2) + geom.group_pos * geom.pes + pe;
      if (row >= geom.query_len) continue;
      col = row + lo_of(one_offset ? step / geom.period : pass) + band_step;
      if (col < 0 || col >= geom.target_len) continue;
      active.mask[pe] = 1'b1;
      if (row == geom.query_len - 1) active.last_row[pe] = 1'b1;
      active.count++;
      if (active.first_row < 0 || pass * geom.pes + pe < active.first_row) begin
        active.first_row = int'(pass * geom.pes + pe);
        active.first_pe  = pe;
      end
    end
    return active;
  endfunction

  function automatic code_active_t expected_active(input longint step);
    return adaptive ? band_active(step) : code_active(geom, step);
  endfunction

  function automatic bit needs_two_offsets(input longint step);
    return adaptive && band_active(step).mask != band_active(step, 1).mask;
  endfunction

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
      active = expected_active(step);
      previous = expected_active(step - 1);
      row_step = !load && code_row_step(active, previous);
      checks++;
      two_offsets += needs_two_offsets(step);
      if (latency != ACTIVE_LATENCY || out_step != step_t'(step) ||
          out_mask != active.mask[PES-1:0] || out_start != active.start[PES-1:0] ||
          out_last_row != active.last_row[PES-1:0] || out_count != COUNT_W'(active.count) ||
          out_first_pe != PE_W'(active.first_pe) || out_row_step != row_step ||
          (active.count != 0 && out_first_pass != ACTIVE_PASS_W'(active.first_row / PES))) begin
        errors++;
        if (errors < 10)
          $error(
              "step %0d (load %0b, latency %0d): mask %h start %h last row %h count %0d first %0d pass %0d row step %0b, expected %h %h %h %0d %0d %0d %0b",
              step,
              load,
              latency,
              out_mask,
              out_start,
              out_last_row,
              out_count,
              out_first_pe,
              out_first_pass,
              out_row_step,
              active.mask[PES-1:0],
              active.start[PES-1:0],
              active.last_row[PES-1:0],
              active.count,
              active.first_pe,
              active.first_row / PES,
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
    // adaptive jobs keep the band near both ends of the target, where a pass offset moves the mask
    if (trial % 2 == 1) geom.target_len = $urandom_range(1, width + 40);
    ctx = '0;
    ctx.period = period_t'(geom.period);
    ctx.band_width = band_width_t'(geom.width);
    ctx.band_lo = band_lo_t'(geom.band_lo);
    ctx.query_len = qlen_t'(geom.query_len);
    ctx.target_len = tlen_t'(geom.target_len);
    ctx.group_log2 = 3'(geom.group_log2);
    ctx.group_pos = core_id_t'(geom.group_pos);
    ctx.passes = pass_t'(geom.passes);

    // Every other job moves its band by up to D columns a pass. Some steps then hold the PEs of
    // two passes with different offsets.
    adaptive = trial % 2 == 1;
    pass_lo.delete();
    if (adaptive) begin
      int step_max;
      int shift;
      shift = $urandom_range(1, MAX_BAND_SHIFT);
      step_max = (shift < width / 2) ? shift : width / 2;
      if (step_max == 0) adaptive = 0;
      ctx.band_step = band_shift_t'(step_max);
      pass_lo.push_back(geom.band_lo);
      pass_lo.push_back(geom.band_lo);
      for (int pass = 2; pass < geom.passes; pass++) begin
        int move;
        case ((trial % 4 == 3) ? 1 : $urandom_range(0, 3))
          0: move = step_max;
          1: move = -step_max;
          2: move = 0;
          default: move = $urandom_range(0, 2 * step_max) - step_max;
        endcase
        pass_lo.push_back(pass_lo[pass-1] + move);
      end
    end
    if (!adaptive) begin
      pass_lo.delete();
      for (int pass = 0; pass < geom.passes; pass++) pass_lo.push_back(geom.band_lo);
    end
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
    $display("active sets that need two pass offsets: %0d", two_offsets);
    if (errors == 0 && checks > 0 && two_offsets > 0)
      $display("TEST %s PASS (%0d steps)", name, checks);
    else $display("TEST %s FAIL %0d of %0d steps", name, errors, checks);
    $finish;
  end

endmodule
