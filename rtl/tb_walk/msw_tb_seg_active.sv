module msw_tb_seg_active
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int DEPTH = 16,
    localparam int COUNT_W = $clog2(PES + 1),
    localparam int PE_W = $clog2(PES)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  job_ctx_t               ctx,
    input  logic                   start,
    input  step_t                  first_step,
    input  logic     [        3:0] steps,
    output logic                   busy,
    input  logic                   pop,
    output logic                   head_valid,
    output logic     [COUNT_W-1:0] head_count,
    output logic     [   PE_W-1:0] head_first_pe,
    output logic                   head_row_step,
    output logic                   second_valid,
    output logic     [COUNT_W-1:0] second_count
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [PE_W-1:0]    first_pe;
    logic               row_step;
  } active_t;

  // steps of the accepted segments, issued in order as the queue has room
  logic                      issue_load;
  logic [               3:0] issue_left;
  logic                      issue;
  logic [       LEVEL_W-1:0] level;
  logic [       LEVEL_W-1:0] in_flight;
  logic [ACTIVE_LATENCY-1:0] pending;
  logic                      arrive;

  assign busy  = issue_left != '0;
  assign issue = busy && (level + in_flight) < LEVEL_W'(DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_left <= '0;
      issue_load <= 1'b0;
    end else if (start) begin
      issue_left <= steps;
      issue_load <= 1'b1;
    end else if (issue) begin
      issue_left <= issue_left - 1'b1;
      issue_load <= 1'b0;
    end
  end

  step_t step_value;

  always_ff @(posedge clk) begin
    if (start) step_value <= first_step;
  end

  logic                out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  step_t               out_step;
  logic  [    PES-1:0] out_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [COUNT_W-1:0] out_count;
  logic  [   PE_W-1:0] out_first_pe;
  logic                out_row_step;

  msw_tb_active #(
      .PES(PES)
  ) u_active (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx         (ctx),
      .step_valid  (issue),
      .step_load   (issue_load),
      .step_value  (step_value),
      .out_valid   (out_valid),
      .out_step    (out_step),
      .out_mask    (out_mask),
      .out_count   (out_count),
      .out_first_pe(out_first_pe),
      .out_row_step(out_row_step)
  );

  // results of steps issued before a clear are dropped by their own flag
  always_ff @(posedge clk) begin
    if (!rst_n || clear) pending <= '0;
    else pending <= {pending[ACTIVE_LATENCY-2:0], issue};
  end

  assign arrive = out_valid && pending[ACTIVE_LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) in_flight <= '0;
    else in_flight <= in_flight + LEVEL_W'(issue) - LEVEL_W'(arrive);
  end

  // queue that shows its first two entries
  active_t [DEPTH-1:0] queue;
  active_t             incoming;

  assign incoming = '{count: out_count, first_pe: out_first_pe, row_step: out_row_step};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      level <= '0;
    end else begin
      level <= level - LEVEL_W'(pop) + LEVEL_W'(arrive);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (pop) begin
        if (entry + 1 < DEPTH) queue[entry] <= queue[entry+1];
        if (arrive && level == LEVEL_W'(entry + 1)) queue[entry] <= incoming;
      end else if (arrive && level == LEVEL_W'(entry)) begin
        queue[entry] <= incoming;
      end
    end
  end

  assign head_valid    = level != '0;
  assign head_count    = queue[0].count;
  assign head_first_pe = queue[0].first_pe;
  assign head_row_step = queue[0].row_step;
  assign second_valid  = level > LEVEL_W'(1);
  assign second_count  = queue[1].count;

endmodule
