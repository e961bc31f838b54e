module msw_core
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int NUM_CORES = 16,
    parameter int PES_PER_CORE = 64,
    parameter int TB_STORE_KIB = 128,
    parameter int CORE_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

          msw_job_if.core       job,
          msw_fill_if.core      fill,
          msw_sbuf_rd_if.client sbuf_rd,
          msw_sbuf_wr_if.client sbuf_wr,
    input spill_count_t         spill_commit,

    input flit_t cw_in,
    input flit_t ccw_in,
    output flit_t cw_out,
    output flit_t ccw_out,
    output logic [1:0] link_down,

    output ras_evt_t                       ras_store,
    output ras_evt_t                       ras_ring,
    output logic     [PERF_PE_COUNT_W-1:0] perf_cells,
    output logic     [PERF_PE_COUNT_W-1:0] perf_active
);

  localparam int STORE_LANES = TB_STORE_KIB / 8;
  localparam int WORD_W = STORE_LANES * LANE_W;
  localparam core_id_t CORE_ID = core_id_t'(CORE_INDEX);

  msw_flit_stream_if cw_tx ();
  msw_flit_stream_if cw_rx ();
  msw_flit_stream_if ccw_tx ();
  msw_flit_stream_if ccw_rx ();
  msw_flit_stream_if wave_tx ();
  msw_flit_stream_if wave_rx ();
  msw_flit_stream_if walk_tx ();
  msw_flit_stream_if walk_rx ();
  msw_ptr_if #(.PES(PES_PER_CORE)) ptr ();
  msw_sbuf_wr_if spill_wr ();
  msw_sbuf_wr_if stage_wr ();
  msw_band_if band ();
  msw_band_rd_if walk_table ();

  logic                             wave_busy;
  logic                             wave_evt_valid;
  core_evt_t                        wave_evt;
  logic                             walk_busy;
  logic                             walk_evt_valid;
  core_evt_t                        walk_evt;
  logic                             tb_overflow;
  qlen_t                            tb_lost_row;
  logic                             ptr_space;
  logic                             walk_start_valid;
  walk_start_t                      walk_start;
  logic                             writes_in_flight;
  link_fail_t                       link_fail;
  logic                             first_evt_valid;
  core_evt_t                        first_evt;

  logic                             index_req_valid;
  logic                             index_req_ready;
  logic         [BLOCK_INDEX_W-1:0] index_req_addr;
  logic                             index_rsp_valid;
  index_entry_t                     index_rsp_data;
  logic                             index_rsp_error;
  logic                             word_req_valid;
  logic                             word_req_ready;
  logic         [ STORE_ADDR_W-1:0] word_req_addr;
  logic                             word_rsp_valid;
  logic         [       WORD_W-1:0] word_rsp_data;
  logic         [  STORE_LANES-1:0] word_rsp_lane_error;
  logic                             info_done;
  step_t                            info_first_step;
  logic         [  BLOCK_INDEX_W:0] info_blocks;
  logic         [LANE_ADDR_MAX_W:0] info_end_lane;

  // wavefront
  msw_pass_ctrl #(
      .NUM_CORES(NUM_CORES),
      .PES(PES_PER_CORE)
  ) u_pass_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .start(job.start),
      .job_abort(job.abort),
      .ctx(job.ctx),
      .core_id(CORE_ID),
      .busy(wave_busy),
      .evt_valid(wave_evt_valid),
      .evt(wave_evt),
      .target_ready(fill.target_ready),
      .target_words(fill.target_words),
      .query_ready(fill.query_ready),
      .query_taken(fill.query_taken),
      .sbuf_rd(sbuf_rd),
      .sbuf_wr(spill_wr),
      .spill_commit(spill_commit),
      .cw_tx(wave_tx),
      .cw_rx(wave_rx),
      .ptr(ptr),
      .band_valid(job.band_valid),
      .band_lo_in(job.band_lo),
      .band_sum_in(job.band_sum),
      .band(band),
      .walk_table(walk_table),
      .tb_overflow(tb_overflow),
      .tb_lost_row(tb_lost_row),
      .ptr_space(ptr_space),
      .tb_done(info_done),
      .walk_start_valid(walk_start_valid),
      .walk_start(walk_start),
      .perf_cells(perf_cells),
      .perf_active(perf_active)
  );

  // traceback
  msw_tb_store #(
      .PES(PES_PER_CORE),
      .TB_STORE_KIB(TB_STORE_KIB)
  ) u_tb_store (
      .clk(clk),
      .rst_n(rst_n),
      .ptr(ptr),
      .band(band),
      .start(job.start),
      .abort(job.abort),
      .ctx(job.ctx),
      .core_id(CORE_ID),
      .tb_overflow(tb_overflow),
      .lost_row(tb_lost_row),
      .ptr_space(ptr_space),
      .index_req_valid(index_req_valid),
      .index_req_ready(index_req_ready),
      .index_req_addr(index_req_addr),
      .index_rsp_valid(index_rsp_valid),
      .index_rsp_data(index_rsp_data),
      .index_rsp_error(index_rsp_error),
      .word_req_valid(word_req_valid),
      .word_req_ready(word_req_ready),
      .word_req_addr(word_req_addr),
      .word_rsp_valid(word_rsp_valid),
      .word_rsp_data(word_rsp_data),
      .word_rsp_lane_error(word_rsp_lane_error),
      .info_done(info_done),
      .info_first_step(info_first_step),
      .info_blocks(info_blocks),
      .info_end_lane(info_end_lane),
      .ras(ras_store)
  );

  msw_tb_walk #(
      .NUM_CORES(NUM_CORES),
      .PES(PES_PER_CORE),
      .TB_STORE_KIB(TB_STORE_KIB)
  ) u_tb_walk (
      .clk(clk),
      .rst_n(rst_n),
      .walk_table(walk_table),
      .start(job.start),
      .abort(job.abort),
      .ctx(job.ctx),
      .core_id(CORE_ID),
      .walk_start_valid(walk_start_valid),
      .walk_start(walk_start),
      .ccw_tx(walk_tx),
      .ccw_rx(walk_rx),
      .sbuf_wr(stage_wr),
      .cigar_staged(fill.cigar_staged),
      .cigar_drained(fill.cigar_drained),
      .busy(walk_busy),
      .evt_valid(walk_evt_valid),
      .evt(walk_evt),
      .index_req_valid(index_req_valid),
      .index_req_ready(index_req_ready),
      .index_req_addr(index_req_addr),
      .index_rsp_valid(index_rsp_valid),
      .index_rsp_data(index_rsp_data),
      .index_rsp_error(index_rsp_error),
      .word_req_valid(word_req_valid),
      .word_req_ready(word_req_ready),
      .word_req_addr(word_req_addr),
      .word_rsp_valid(word_rsp_valid),
      .word_rsp_data(word_rsp_data),
      .word_rsp_lane_error(word_rsp_lane_error),
      .info_done(info_done),
      .info_first_step(info_first_step),
      .info_blocks(info_blocks),
      .info_end_lane(info_end_lane)
  );

  // ring
  msw_ring_stop #(
      .NUM_CORES(NUM_CORES)
  ) u_ring_stop (
      .clk(clk),
      .rst_n(rst_n),
      .core_id(CORE_ID),
      .isolated(job.isolated),
      .run_start(job.start),
      .run_slot(job.ctx.slot),
      .run_epoch(job.ctx.epoch),
      .cw_in(cw_in),
      .ccw_in(ccw_in),
      .cw_out(cw_out),
      .ccw_out(ccw_out),
      .cw_tx(cw_tx),
      .ccw_tx(ccw_tx),
      .cw_rx(cw_rx),
      .ccw_rx(ccw_rx),
      .link_down(link_down),
      .link_fail(link_fail),
      .ras(ras_ring)
  );

  msw_core_ring_route #(
      .NUM_CORES(NUM_CORES)
  ) u_ring_route (
      .clk(clk),
      .rst_n(rst_n),
      .start(job.start),
      .group_log2(job.ctx.group_log2),
      .core_id(CORE_ID),
      .wave_tx(wave_tx),
      .wave_rx(wave_rx),
      .walk_tx(walk_tx),
      .walk_rx(walk_rx),
      .cw_tx(cw_tx),
      .ccw_tx(ccw_tx),
      .cw_rx(cw_rx),
      .ccw_rx(ccw_rx)
  );

  // shared-buffer writes, spill ahead of staging
  msw_sbuf_wr_mux u_wr_mux (
      .clk(clk),
      .rst_n(rst_n),
      .first(spill_wr),
      .second(stage_wr),
      .merged(sbuf_wr),
      .in_flight(writes_in_flight)
  );

  // events to the scheduler, a link failure of the run beside the pass controller's
  msw_core_link_evt u_link_evt (
      .clk(clk),
      .rst_n(rst_n),
      .start(job.start),
      .abort(job.abort),
      .slot(job.ctx.slot),
      .epoch(job.ctx.epoch),
      .link_fail(link_fail),
      .wave_valid(wave_evt_valid),
      .wave_evt(wave_evt),
      .out_valid(first_evt_valid),
      .out_evt(first_evt)
  );

  msw_core_evt_merge u_evt_merge (
      .clk(clk),
      .rst_n(rst_n),
      .first_valid(first_evt_valid),
      .first_evt(first_evt),
      .second_valid(walk_evt_valid),
      .second_evt(walk_evt),
      .out_valid(job.evt_valid),
      .out_evt(job.evt)
  );

  // A core is free only once the walker's staging writes are in and its flits are sent as well.
  // busy leaves the core from a register, since the wavefront's busy depends on the flits that
  // it offers in the cycle, which a start clears, and no path may cross the core from job.start
  // to the scheduler. busy therefore falls a cycle later than the units go idle; the start
  // term keeps its rise in the cycle after a start.
  logic busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) busy_q <= 1'b0;
    else busy_q <= job.start || wave_busy || writes_in_flight || walk_busy;
  end

  assign job.busy = busy_q;

endmodule
