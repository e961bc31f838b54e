module msw_pass_zdrop
  import msw_pkg::*;
#(
    parameter int PES = 64
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          clear,
    input  zdrop_t                        start_zdrop,
    input  pass_t                         start_passes,
    input  logic                          setup,
    input  mode_e                         mode,
    input  penalty_t                      gap_extend,
    input  zdrop_t                        zdrop,
    input  qlen_t                         query_len,
    input  tlen_t                         target_len,
    input  band_width_t                   band_width,
    input  pass_t                         passes,
    input  period_t                       period,
    input  logic        [            2:0] group_log2,
    input  core_id_t                      group_pos,
    input  logic                          first_core,
    input  logic                          band_valid,
    input  zdrop_sum_t                    band_sum,
    input  logic                          flit_sum_valid,
    input  zdrop_sum_t                    flit_sum,
    input  row_best_t                     row_best,
    input  logic        [$clog2(PES)-1:0] row_pe,
    input  logic                          row_step_valid,
    input  logic signed [       STEP_W:0] row_step,
    output pass_t                         offset_pass,
    input  band_off_t                     offset_lo,
    output logic                          sum_valid,
    input  logic                          sum_ready,
    output zdrop_sum_t                    sum,
    output logic                          zdrop_on,
    output logic                          offset_valid,
    output logic                          dropped,
    output pass_t                         run_passes,
    output pass_t                         allowed,
    output logic signed [       STEP_W:0] step_limit,
    output logic        [           21:0] spill_limit,
    output logic                          busy
);

  localparam int STEP_SW = STEP_W + 1;

  always_ff @(posedge clk) begin
    if (!rst_n) zdrop_on <= 1'b0;
    else if (start) zdrop_on <= start_zdrop != '0;
  end

  // relays of the last core's summaries: pass p+2 may start once the summary of pass p is in,
  // and a summary that has dropped makes pass p+1 the last
  logic relay;
  logic relay_dropped;
  assign relay = zdrop_on && band_valid;
  assign relay_dropped = relay && band_sum.dropped;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      dropped    <= 1'b0;
      allowed    <= pass_t'(2);
      run_passes <= '0;
    end else if (start) begin
      dropped    <= 1'b0;
      allowed    <= pass_t'(2);
      run_passes <= start_passes;
    end else if (relay_dropped && !dropped) begin
      dropped    <= 1'b1;
      run_passes <= allowed;
    end else if (relay && !dropped && allowed < passes) begin
      allowed <= allowed + 1'b1;
    end
  end

  // last step and spill cells of the passes allowed so far
  always_ff @(posedge clk) begin
    if (setup) begin
      step_limit <= STEP_SW'(period) + STEP_SW'(2 * (PES - 1)) + STEP_SW'(band_width) - STEP_SW'(1);
      spill_limit <= 22'(band_width);
    end else if (relay && !band_sum.dropped && !dropped) begin
      step_limit  <= step_limit + STEP_SW'(period);
      spill_limit <= spill_limit + 22'(band_width);
    end
  end

  // only a relay of pass p up to P-3 carries the offset of pass p+2
  assign offset_valid = band_valid && (!zdrop_on || (!band_sum.dropped && !dropped &&
      allowed < passes));

  // summaries in: the first core's from the relay, the others' from the previous core
  logic       sum_in_valid;
  zdrop_sum_t sum_in;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) sum_in_valid <= 1'b0;
    else sum_in_valid <= zdrop_on && (first_core ? band_valid : flit_sum_valid);
  end

  always_ff @(posedge clk) begin
    sum_in <= first_core ? band_sum : flit_sum;
  end

  // the drop unit runs only for a job with Z above 0, and is emptied at every other start
  msw_zdrop_unit #(
      .PES(PES)
  ) u_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start && start_zdrop != '0),
      .clear        (clear || (start && start_zdrop == '0)),
      .mode         (mode),
      .gap_extend   (gap_extend),
      .zdrop        (zdrop),
      .query_len    (query_len),
      .target_len   (target_len),
      .band_width   (band_width),
      .passes       (passes),
      .period       (period),
      .group_log2   (group_log2),
      .group_pos    (group_pos),
      .row_best     (row_best),
      .row_pe       (row_pe),
      .step_valid   (row_step_valid),
      .step         (row_step),
      .offset_pass  (offset_pass),
      .offset_lo    (offset_lo),
      .sum_in_valid (sum_in_valid),
      .sum_in       (sum_in),
      .sum_out_valid(sum_valid),
      .sum_out_ready(sum_ready),
      .sum_out      (sum),
      .busy         (busy)
  );

endmodule
