module msw_tb_seg_active
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int DEPTH = 16,
    localparam int COUNT_W = $clog2(PES + 1),
    localparam int PE_W = $clog2(PES)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  job_ctx_t                    ctx,
    input  band_off_t [OFFSET_RING-1:0] ring,
    input  logic                        start,
    input  step_t                       first_step,
    input  logic      [            3:0] steps,
    output logic                        busy,
    input  logic                        pop,
    output logic                        head_valid,
    output logic      [    COUNT_W-1:0] head_count,
    output logic      [       PE_W-1:0] head_first_pe,
    output logic                        head_row_step,
    output logic                        second_valid,
    output logic      [    COUNT_W-1:0] second_count
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [PE_W-1:0]    first_pe;
    logic               row_step;
  } active_t;

  // steps of the accepted segments, issued in order as the queue has room
  logic                       issue_load;
  logic  [               3:0] issue_left;
  logic                       issue;
  logic                       issue_now;
  logic                       issue_held;
  logic                       issue_step_load;
  step_t                      issue_step;
  logic                       room;
  logic  [       LEVEL_W-1:0] level;
  logic  [       LEVEL_W-1:0] in_flight;
  logic  [ACTIVE_LATENCY-1:0] pending;
  logic                       arrive;
  logic                       due;

  // a segment's steps wait behind those of the segment being issued
  logic                       queued_valid;
  step_t                      queued_step;
  logic  [               3:0] queued_steps;
  logic                       current_free;
  step_t                      step_value;

  assign busy = queued_valid;
  assign room = (level + in_flight) < LEVEL_W'(DEPTH);
  assign current_free = issue_left == '0 || (issue_held && issue_left == 4'd1);

  // the first step of a segment that finds the module idle goes in with the segment
  assign issue_now = start && issue_left == '0 && room;
  assign issue_held = issue_left != '0 && room;
  assign issue = issue_now || issue_held;
  assign issue_step_load = issue_now || issue_load;
  assign issue_step = issue_now ? first_step : step_value;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_left   <= '0;
      issue_load   <= 1'b0;
      queued_valid <= 1'b0;
    end else begin
      if (current_free && queued_valid) begin
        issue_left   <= queued_steps;
        issue_load   <= 1'b1;
        queued_valid <= 1'b0;
      end else if (issue_now) begin
        issue_left <= steps - 1'b1;
        issue_load <= 1'b0;
      end else if (current_free && start) begin
        issue_left <= steps;
        issue_load <= 1'b1;
      end else if (issue_held) begin
        issue_left <= issue_left - 1'b1;
        issue_load <= 1'b0;
      end
      if (start && !current_free) queued_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (current_free && queued_valid) step_value <= queued_step;
    else if (current_free && start) step_value <= first_step;
    if (start) begin
      queued_step  <= first_step;
      queued_steps <= steps;
    end
  end

  logic                          out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  step_t                         out_step;
  logic      [          PES-1:0] out_mask;
  logic      [          PES-1:0] out_start;
  logic      [          PES-1:0] out_last_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      COUNT_W-1:0] out_count;
  logic      [         PE_W-1:0] out_first_pe;
  logic                          out_row_step;

  // Offsets of the walked job's passes, looked up in the walker's ring by pass number. A pass at
  // or past the last one reads the last pass, whose offset then stands for both.
  logic                          lookup;
  logic      [ACTIVE_PASS_W-1:0] lookup_pass;
  band_off_t                     lookup_lo;
  band_off_t                     lookup_prev;
  logic                          lookup_past;
  logic      [OFFSET_RING_W-1:0] last_slot;
  logic      [OFFSET_RING_W-1:0] lo_slot;
  logic      [OFFSET_RING_W-1:0] prev_slot;

  assign last_slot = OFFSET_RING_W'(ctx.passes - 1'b1);
  assign lookup_past = lookup_pass >= ACTIVE_PASS_W'(ctx.passes);
  assign lo_slot = lookup_past ? last_slot : OFFSET_RING_W'(lookup_pass);
  assign prev_slot = lookup_past ? last_slot : (lookup_pass == '0) ? '0 :
      OFFSET_RING_W'(lookup_pass - 1'b1);

  always_ff @(posedge clk) begin
    if (lookup) begin
      lookup_lo   <= ring[lo_slot];
      lookup_prev <= ring[prev_slot];
    end
  end

  // the pass of the first cell serves the store's lost row only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ACTIVE_PASS_W-1:0] first_pass;
  /* verilator lint_on UNUSEDSIGNAL */

  msw_tb_active #(
      .PES(PES)
  ) u_active (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx           (ctx),
      .step_valid    (issue),
      .step_load     (issue_step_load),
      .step_value    (issue_step),
      .lookup        (lookup),
      .lookup_pass   (lookup_pass),
      .lookup_lo     (lookup_lo),
      .lookup_prev   (lookup_prev),
      .out_valid     (out_valid),
      .out_step      (out_step),
      .out_mask      (out_mask),
      .out_start     (out_start),
      .out_last_row  (out_last_row),
      .out_count     (out_count),
      .out_first_pe  (out_first_pe),
      .out_first_pass(first_pass),
      .out_row_step  (out_row_step)
  );

  // results of steps issued before a clear are dropped by their own flag
  always_ff @(posedge clk) begin
    if (!rst_n || clear) pending <= '0;
    else pending <= {pending[ACTIVE_LATENCY-2:0], issue};
  end

  assign due = pending[ACTIVE_LATENCY-1];
  assign arrive = out_valid && due;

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
