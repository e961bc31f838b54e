module msw_tb_active
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter  int PES     = 64,
    localparam int PE_W    = $clog2(PES),
    localparam int COUNT_W = $clog2(PES + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t                      ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          step_valid,
    input  logic                          step_load,
    input  step_t                         step_value,
    output logic                          lookup,
    output logic      [ACTIVE_PASS_W-1:0] lookup_pass,
    input  band_off_t                     lookup_lo,
    input  band_off_t                     lookup_prev,
    output logic                          out_valid,
    output step_t                         out_step,
    output logic      [          PES-1:0] out_mask,
    output logic      [          PES-1:0] out_start,
    output logic      [          PES-1:0] out_last_row,
    output logic      [      COUNT_W-1:0] out_count,
    output logic      [         PE_W-1:0] out_first_pe,
    output logic      [ACTIVE_PASS_W-1:0] out_first_pass,
    output logic                          out_row_step
);

  localparam int QUOT_W = ACTIVE_PASS_W;
  localparam int DIV_STAGES = ACTIVE_DIV_STAGES;
  localparam int DIV_BITS = (QUOT_W + DIV_STAGES - 1) / DIV_STAGES;
  localparam int WINDOW_W = PERIOD_W + 1;
  localparam int DIGIT_W = PERIOD_W + 2;
  localparam int VALUE_W = 26;
  localparam int BOUND_W = PE_W + 2;
  localparam int ROW_W = QUOT_W + PE_W;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [BOUND_W-1:0] bound_t;

  // job constants, two register stages behind ctx
  value_t                pass_rows;
  value_t                period_v;
  value_t                first_col;
  logic                  adaptive;
  value_t                width_v;
  value_t                query_last;
  value_t                target_v;
  logic     [QUOT_W-1:0] passes_v;
  logic     [       2:0] group_log2;
  core_id_t              group_pos;

  always_ff @(posedge clk) begin
    pass_rows  <= value_t'(PES) <<< ctx.group_log2;
    period_v   <= value_t'({1'b0, ctx.period});
    first_col  <= value_t'(ctx.band_lo);
    adaptive   <= ctx.band_step != '0;
    width_v    <= value_t'({1'b0, ctx.band_width});
    query_last <= value_t'({1'b0, ctx.query_len}) - 1;
    target_v   <= value_t'({1'b0, ctx.target_len});
    passes_v   <= QUOT_W'(ctx.passes);
    group_log2 <= ctx.group_log2;
    group_pos  <= ctx.group_pos;
  end

  logic   [PERIOD_W-1:0] period;
  logic   [ DIGIT_W-1:0] three_period;
  logic   [PERIOD_W-1:0] period_last;
  value_t                k_col_old;
  value_t                k_target;
  value_t                k_target_old;
  value_t                k_row;
  value_t                k_row_old;
  value_t                k_band;
  value_t                k_band_old;
  value_t                wrap_col;
  value_t                wrap_band;
  value_t                wrap_row;

  always_ff @(posedge clk) begin
    period       <= PERIOD_W'(period_v);
    three_period <= DIGIT_W'(period_v + (period_v <<< 1));
    period_last  <= PERIOD_W'(period_v - 1);
    k_col_old    <= period_v - pass_rows;
    k_target     <= 1 - target_v;
    k_target_old <= period_v - pass_rows + 1 - target_v;
    k_row        <= query_last;
    k_row_old    <= query_last + pass_rows;
    k_band       <= 2 - width_v;
    k_band_old   <= period_v + 2 - width_v;
    wrap_col     <= pass_rows - period_v + 1;
    wrap_band    <= 1 - period_v;
    wrap_row     <= -pass_rows;
  end

  // steps in, the running step follows every advance
  logic  in_valid;
  logic  in_load;
  step_t in_step;

  always_ff @(posedge clk) begin
    if (!rst_n) in_valid <= 1'b0;
    else in_valid <= step_valid;
    if (step_valid) begin
      in_load <= step_load;
      in_step <= step_load ? step_value : in_step + 1'b1;
    end
  end

  // Pass of PE 0 by restoring division, DIV_BITS quotient bits a stage. Bits go two at a time
  // from compares against one, two and three periods side by side, and an odd bit last, so a
  // stage of three bits has two compare levels in place of three.
  typedef struct packed {
    logic              valid;
    logic              load;
    logic              beyond;
    step_t             step;
    logic [QUOT_W-1:0] quotient;
    step_t             remainder;
  } div_t;

  div_t div_q[DIV_STAGES+1];

  always_comb begin
    div_q[0].valid     = in_valid;
    div_q[0].load      = in_load;
    div_q[0].beyond    = in_step[STEP_W-1:QUOT_W] >= (STEP_W - QUOT_W)'(period);
    div_q[0].step      = in_step;
    div_q[0].quotient  = '0;
    div_q[0].remainder = in_step;
  end

  for (genvar stage = 0; stage < DIV_STAGES; stage++) begin : gen_div
    localparam int HIGH = QUOT_W - 1 - stage * DIV_BITS;
    localparam int LOW = (HIGH >= DIV_BITS) ? HIGH - DIV_BITS + 1 : 0;
    localparam int BITS = (HIGH >= LOW) ? HIGH - LOW + 1 : 0;
    localparam int PAIRS = BITS / 2;

    div_t next;

    always_comb begin
      next = div_q[stage];

      // two bits, the largest of three periods that fits
      for (int bit_n = HIGH - 1; bit_n > HIGH - 1 - 2 * PAIRS; bit_n -= 2) begin
        logic [DIGIT_W-1:0] window;
        window = next.remainder[bit_n+:DIGIT_W];
        if (window >= three_period) begin
          next.remainder[bit_n+:DIGIT_W] = window - three_period;
          next.quotient[bit_n+:2] = 2'd3;
        end else if (window >= {1'b0, period, 1'b0}) begin
          next.remainder[bit_n+:DIGIT_W] = window - {1'b0, period, 1'b0};
          next.quotient[bit_n+:2] = 2'd2;
        end else if (window >= {2'b0, period}) begin
          next.remainder[bit_n+:DIGIT_W] = window - {2'b0, period};
          next.quotient[bit_n+:2] = 2'd1;
        end
      end

      // odd bit
      if (BITS % 2 == 1) begin
        logic [WINDOW_W-1:0] window;
        window = next.remainder[LOW+:WINDOW_W];
        if (window >= {1'b0, period}) begin
          next.remainder[LOW+:WINDOW_W] = window - {1'b0, period};
          next.quotient[LOW] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) div_q[stage+1].valid <= 1'b0;
      else div_q[stage+1].valid <= next.valid;
      div_q[stage+1].load      <= next.load;
      div_q[stage+1].beyond    <= next.beyond;
      div_q[stage+1].step      <= next.step;
      div_q[stage+1].quotient  <= next.quotient;
      div_q[stage+1].remainder <= next.remainder;
    end
  end

  div_t div_out;
  assign div_out = div_q[DIV_STAGES];

  // step state, loaded or moved on by one step
  logic                  state_valid;
  logic                  state_load;
  step_t                 state_step;
  logic                  beyond;
  logic   [  QUOT_W-1:0] pass_now;
  logic   [PERIOD_W-1:0] offset;
  value_t                col_new;
  value_t                col_old;
  value_t                target_new;
  value_t                target_old;
  value_t                row_new;
  value_t                row_old;
  value_t                band_new;
  value_t                band_old;

  logic                  fresh;

  value_t                load_row;
  value_t                load_col;
  logic                  wrap;

  assign load_row = value_t'({group_pos, PE_W'(0)}) |
      (value_t'(div_out.quotient) <<< (32'(group_log2) + PE_W));
  assign load_col = load_row + value_t'(div_out.remainder[PERIOD_W-1:0]);
  assign wrap = (offset == period_last);

  // Columns are kept without the band offset, which the bound stage adds for each pass. The
  // offsets of a loaded pass, or of the pass a wrap enters, are looked up here and arrive with
  // the step in the bound stage.
  assign lookup = div_out.valid && (div_out.load || wrap);
  assign lookup_pass = div_out.load ? div_out.quotient : pass_now + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) state_valid <= 1'b0;
    else state_valid <= div_out.valid;

    if (div_out.valid) begin
      state_load <= div_out.load;
      state_step <= div_out.step;
      fresh      <= div_out.load || wrap;
      if (div_out.load) begin
        beyond     <= div_out.beyond;
        pass_now   <= div_out.quotient;
        offset     <= div_out.remainder[PERIOD_W-1:0];
        col_new    <= load_col;
        col_old    <= load_col + k_col_old;
        target_new <= load_col + k_target;
        target_old <= load_col + k_target_old;
        row_new    <= k_row - load_row;
        row_old    <= k_row_old - load_row;
        band_new   <= value_t'(div_out.remainder[PERIOD_W-1:0]) + k_band;
        band_old   <= value_t'(div_out.remainder[PERIOD_W-1:0]) + k_band_old;
      end else if (wrap) begin
        beyond     <= beyond || (pass_now == '1);
        pass_now   <= pass_now + 1'b1;
        offset     <= '0;
        col_new    <= col_new + wrap_col;
        col_old    <= col_old + wrap_col;
        target_new <= target_new + wrap_col;
        target_old <= target_old + wrap_col;
        row_new    <= row_new + wrap_row;
        row_old    <= row_old + wrap_row;
        band_new   <= band_new + wrap_band;
        band_old   <= band_old + wrap_band;
      end else begin
        offset     <= offset + 1'b1;
        col_new    <= col_new + 1;
        col_old    <= col_old + 1;
        target_new <= target_new + 1;
        target_old <= target_old + 1;
        band_new   <= band_new + 1;
        band_old   <= band_old + 1;
      end
    end
  end

  // PE ranges of the current and the previous pass
  function automatic bound_t clamp(input value_t value);
    if (value < -1) return bound_t'(-1);
    if (value > value_t'(PES)) return bound_t'(PES);
    return bound_t'(value);
  endfunction

  function automatic bound_t larger(input bound_t a, input bound_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic bound_t smaller(input bound_t a, input bound_t b);
    return (a < b) ? a : b;
  endfunction

  logic                bound_valid;
  logic                bound_load;
  step_t               bound_step;
  bound_t              new_low;
  bound_t              new_high;
  bound_t              old_low;
  bound_t              old_high;
  logic                new_pass;
  logic                old_pass;
  logic   [QUOT_W-1:0] bound_pass;
  bound_t              new_last;
  bound_t              old_last;
  logic   [  PE_W-1:0] start_pe;
  logic                start_any;

  // offsets of the current and the previous pass
  value_t              lo_new;
  value_t              lo_old;
  value_t              lo_new_now;
  value_t              lo_old_now;

  always_comb begin
    if (!adaptive) begin
      lo_new_now = first_col;
      lo_old_now = first_col;
    end else if (fresh) begin
      lo_new_now = value_t'(lookup_lo);
      lo_old_now = value_t'(lookup_prev);
    end else begin
      lo_new_now = lo_new;
      lo_old_now = lo_old;
    end
  end

  always_ff @(posedge clk) begin
    if (state_valid) begin
      lo_new <= lo_new_now;
      lo_old <= lo_old_now;
    end
  end

  always_ff @(posedge clk) begin
    bound_t started;
    started = (offset[PERIOD_W-1:1] >= (PERIOD_W - 1)'(PES)) ? bound_t'(PES) :
        bound_t'(offset[PERIOD_W-1:1]) + 1'b1;

    if (!rst_n) bound_valid <= 1'b0;
    else bound_valid <= state_valid;

    bound_load <= state_load;
    bound_step <= state_step;
    bound_pass <= pass_now;
    new_pass <= !beyond && (pass_now < passes_v);
    old_pass <= !beyond && (pass_now != '0) && (pass_now <= passes_v);
    new_low <= larger(bound_t'(0), larger(clamp(band_new >>> 1), clamp(target_new + lo_new_now)));
    new_high <= smaller(started - 1'b1, smaller(clamp(row_new), clamp(col_new + lo_new_now)));
    old_low <= larger(started, larger(clamp(band_old >>> 1), clamp(target_old + lo_old_now)));
    old_high <= smaller(bound_t'(PES - 1), smaller(clamp(row_old), clamp(col_old + lo_old_now)));
    new_last <= clamp(row_new);
    old_last <= clamp(row_old);
    start_pe <= PE_W'(offset[PERIOD_W-1:1]);
    start_any <= !offset[0] && offset[PERIOD_W-1:1] < (PERIOD_W - 1)'(PES);
  end

  // active mask, count and first cell
  logic             new_any;
  logic             old_any;
  logic [ROW_W-1:0] first_row;
  logic [ROW_W-1:0] next_row;
  logic             last_any;

  assign new_any = new_pass && (new_high >= new_low);
  assign old_any = old_pass && (old_high >= old_low);
  assign first_row = old_any ? {bound_pass - 1'b1, old_low[PE_W-1:0]} :
      {bound_pass, new_low[PE_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= bound_valid;

    if (bound_valid) begin
      out_step <= bound_step;
      for (int pe = 0; pe < PES; pe++) begin
        logic in_new;
        logic in_old;
        in_new = new_any && bound_t'(pe) >= new_low && bound_t'(pe) <= new_high;
        in_old = old_any && bound_t'(pe) >= old_low && bound_t'(pe) <= old_high;
        out_mask[pe] <= in_new || in_old;
        out_last_row[pe] <= (in_new && bound_t'(pe) == new_last) ||
            (in_old && bound_t'(pe) == old_last);
        out_start[pe] <= start_any && start_pe == PE_W'(pe);
      end
      out_count <= (new_any ? COUNT_W'(new_high - new_low + 1'b1) : '0) +
          (old_any ? COUNT_W'(old_high - old_low + 1'b1) : '0);
      out_first_pe <= old_any ? old_low[PE_W-1:0] : new_any ? new_low[PE_W-1:0] : '0;
      out_first_pass <= first_row[ROW_W-1:PE_W];
      out_row_step <= !bound_load && last_any && (new_any || old_any) && (first_row == next_row);
      last_any <= new_any || old_any;
      next_row <= first_row + 1'b1;
    end
  end

endmodule
