module msw_tb_active
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter  int PES     = 64,
    localparam int PE_W    = $clog2(PES),
    localparam int COUNT_W = $clog2(PES + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  job_ctx_t           ctx,
    input  logic               step_valid,
    input  logic               step_load,
    input  step_t              step_value,
    output logic               out_valid,
    output step_t              out_step,
    output logic [    PES-1:0] out_mask,
    output logic [COUNT_W-1:0] out_count,
    output logic [   PE_W-1:0] out_first_pe,
    output logic               out_row_step
);

endmodule
