// bench model of the active-set module, by the rule of the specification
module msw_tb_active
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter  int PES     = 64,
    localparam int PE_W    = $clog2(PES),
    localparam int COUNT_W = $clog2(PES + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  job_ctx_t               ctx,
    input  logic                   step_valid,
    input  logic                   step_load,
    input  step_t                  step_value,
    output logic                   out_valid,
    output step_t                  out_step,
    output logic     [    PES-1:0] out_mask,
    output logic     [COUNT_W-1:0] out_count,
    output logic     [   PE_W-1:0] out_first_pe,
    output logic                   out_row_step
);

  `include "segdec_active.svh"

  typedef struct packed {
    logic               valid;
    step_t              step;
    logic [PES-1:0]     mask;
    logic [COUNT_W-1:0] count;
    logic [PE_W-1:0]    first_pe;
    logic               row_step;
  } result_t;

  result_t pipe[ACTIVE_LATENCY];
  step_t current;
  active_set_t previous;
  bit previous_valid;

  always @(posedge clk) begin
    result_t result;
    result = '0;
    if (rst_n && step_valid) begin
      active_set_t set;
      step_t step;
      step = step_load ? step_value : current + 1'b1;
      set = active_of(ctx, longint'(step));
      result.valid = 1'b1;
      result.step = step;
      result.mask = set.mask;
      result.count = COUNT_W'(set.count);
      result.first_pe = PE_W'(set.first_pe);
      result.row_step = !step_load && previous_valid && previous.count != 0 && set.count != 0 &&
          set.first_row == previous.first_row + 1;
      current <= step;
      previous <= set;
      previous_valid <= 1'b1;
    end
    if (!rst_n) previous_valid <= 1'b0;
    for (int n = ACTIVE_LATENCY - 1; n > 0; n--) pipe[n] <= rst_n ? pipe[n-1] : '0;
    pipe[0] <= result;
  end

  assign out_valid = rst_n && pipe[ACTIVE_LATENCY-1].valid;
  assign out_step = pipe[ACTIVE_LATENCY-1].step;
  assign out_mask = pipe[ACTIVE_LATENCY-1].mask;
  assign out_count = pipe[ACTIVE_LATENCY-1].count;
  assign out_first_pe = pipe[ACTIVE_LATENCY-1].first_pe;
  assign out_row_step = pipe[ACTIVE_LATENCY-1].row_step;

endmodule
