module m22_source
  import msw_pkg::*;
  import msw_wave_pkg::*;
  import msw_sched_pkg::*;
#(
    parameter int PES = 16
) (
    input logic                          clk,
    input desc_t                         desc,
    input core_id_t                      group_pos,
    input logic                          target_ready,
    input logic         [           9:0] target_words,
    input spill_count_t                  spill_commit,
    input logic                          rd_req_ready,
    input logic                          rd_rsp_valid,
    input sbuf_data_t                    rd_rsp_data,
    input sbuf_lanes_t                   rd_rsp_poison,
    input logic                          ring_valid,
    input row_flit_t                     ring_row,
    input logic                          band_known,
    input band_off_t                     band_lo,
    input logic signed  [BAND_SHIFT_W:0] band_shift
);

  // reset in the first cycle, then one descriptor into the scheduler's check. The cycle count
  // stops at its top, so every check below falls in one cycle a fixed time after reset.
  localparam logic [3:0] LOADED_CYCLE = 4'd10;

  logic [3:0] cycle = '0;
  logic       rst_n;
  always_ff @(posedge clk) if (cycle != 4'hf) cycle <= cycle + 1'b1;
  assign rst_n = (cycle != 4'd0);

  logic     checked_valid;
  job_rec_t checked;

  msw_sched_check #(
      .PES_PER_CORE(PES)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (cycle == 4'd1),
      .in_ready    (),
      .in_desc     (desc),
      .in_index    (16'd0),
      .wdog_scale  (3'd0),
      .wdog_latency(16'd0),
      .out_valid   (checked_valid),
      .out_ready   (1'b1),
      .out_rec     (checked),
      .busy        ()
  );

  // the scheduler dispatches only a job its check accepts, to a core of the job's group
  always_comb begin
    if (checked_valid) begin
`ifndef M22_UNCHECKED
      assume (!checked.invalid);
`endif
      assume (32'(group_pos) < (32'd1 << checked.ctx.group_log2));
    end
  end

  // the pass controller's start, setup, plan and load cycles
  job_ctx_t job;
  logic     setup;
  logic     planning;
  logic     enable;

  always_ff @(posedge clk) begin
    if (checked_valid) begin
      job           <= checked.ctx;
      job.group_pos <= group_pos;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup    <= 1'b0;
      planning <= 1'b0;
      enable   <= 1'b0;
    end else begin
      setup    <= checked_valid;
      planning <= setup;
      enable   <= enable || planning;
    end
  end

  msw_pass_plan_if plan ();

  msw_pass_plan #(
      .NUM_CORES(16),
      .PES      (PES)
  ) u_plan (
      .clk     (clk),
      .setup   (setup),
      .planning(planning),
      .job     (job),
      .plan    (plan)
  );

  // the drawn row source and its mutated copy, on the same inputs
  logic enable_seen;
  logic loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_seen <= 1'b0;
      loaded      <= 1'b0;
    end else begin
      enable_seen <= enable;
      loaded      <= enable && !enable_seen;
    end
  end

  msw_row_source u_drawn (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (checked_valid),
      .enable          (enable),
      .first_core      (plan.first_core),
      .mode            (job.mode),
      .gap_extend      (job.gap_extend),
      .target_len      (job.target_len),
      .region_base     (plan.region_base),
      .boundary_col    (plan.boundary_col),
      .boundary_count  (plan.boundary_count),
      .boundary_gap_h  (plan.boundary_h),
      .spill_total     (plan.spill_total),
      .band_width      (job.band_width),
      .ring_first_step (plan.ring_first_step),
      .adaptive        (1'b0),
      .rows_log2       (plan.rows_log2),
      .passes          (job.passes),
      .column_pass_h   (plan.column_pass_h),
      .column_pass_step(plan.column_pass_step),
      .band_pass       (),
      .fetch_pass      (),
      .fetch_known     (band_known),
      .fetch_lo        (band_lo),
      .fetch_shift     (band_shift),
      .band_known      (band_known),
      .band_lo         (band_lo),
      .band_shift      (band_shift),
      .edge_h          (),
      .edge_f          (),
      .edge_pass       (),
      .target_ready    (target_ready),
      .target_words    (target_words),
      .spill_commit    (spill_commit),
      .rd_req_valid    (),
      .rd_req_ready    (rd_req_ready),
      .rd_req_addr     (),
      .rd_rsp_valid    (rd_rsp_valid),
      .rd_rsp_data     (rd_rsp_data),
      .rd_rsp_poison   (rd_rsp_poison),
      .ring_valid      (ring_valid),
      .ring_ready      (),
      .ring_row        (ring_row),
      .advance         (1'b0),
      .pop             (1'b0),
      .pop_col         ('0),
      .level           (),
      .arriving        (),
      .head_h          (),
      .head_f          (),
      .head_col        (),
      .poisoned        ()
  );

  msw_row_source_m22 u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (checked_valid),
      .enable          (enable),
      .first_core      (plan.first_core),
      .mode            (job.mode),
      .gap_extend      (job.gap_extend),
      .target_len      (job.target_len),
      .region_base     (plan.region_base),
      .boundary_col    (plan.boundary_col),
      .boundary_count  (plan.boundary_count),
      .boundary_gap_h  (plan.boundary_h),
      .spill_total     (plan.spill_total),
      .band_width      (job.band_width),
      .ring_first_step (plan.ring_first_step),
      .adaptive        (1'b0),
      .rows_log2       (plan.rows_log2),
      .passes          (job.passes),
      .column_pass_h   (plan.column_pass_h),
      .column_pass_step(plan.column_pass_step),
      .band_pass       (),
      .fetch_pass      (),
      .fetch_known     (band_known),
      .fetch_lo        (band_lo),
      .fetch_shift     (band_shift),
      .band_known      (band_known),
      .band_lo         (band_lo),
      .band_shift      (band_shift),
      .edge_h          (),
      .edge_f          (),
      .edge_pass       (),
      .target_ready    (target_ready),
      .target_words    (target_words),
      .spill_commit    (spill_commit),
      .rd_req_valid    (),
      .rd_req_ready    (rd_req_ready),
      .rd_req_addr     (),
      .rd_rsp_valid    (rd_rsp_valid),
      .rd_rsp_data     (rd_rsp_data),
      .rd_rsp_poison   (rd_rsp_poison),
      .ring_valid      (ring_valid),
      .ring_ready      (),
      .ring_row        (ring_row),
      .advance         (1'b0),
      .pop             (1'b0),
      .pop_col         ('0),
      .level           (),
      .arriving        (),
      .head_h          (),
      .head_f          (),
      .head_col        (),
      .poisoned        ()
  );

  // the job reaches its first load cycle, and the first core leaves the idle state with the same
  // boundary reads in both copies
  always_comb begin
    if (cycle == LOADED_CYCLE) begin
      assert (loaded);
      if (plan.first_core) begin
        assert (u_drawn.target_word == u_mutant.target_word);
        assert (u_drawn.target_words_left == u_mutant.target_words_left);
      end
    end
  end

`ifdef M22_REACH
  // an accepted job whose boundary starts at column 0, where the two target_first_j differ
  always_comb begin
    if (cycle == LOADED_CYCLE) cover (plan.first_core && plan.boundary_col == '0);
  end
`endif

endmodule
