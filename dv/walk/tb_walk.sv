module tb_walk #(
    parameter int PES = 16,
    parameter int TB_STORE_KIB = 128
);
  import msw_pkg::*;
  import msw_trace_pkg::*;
  import msw_ref_pkg::*;

  localparam int CORES = 4;
  localparam int NUM_CORES = 4;
  localparam int STORE_LANES = TB_STORE_KIB / 8;
  localparam int WORD_W = STORE_LANES * LANE_W;
  localparam int SLOT_WORDS = SBUF_WORDS >> $clog2(NUM_CORES);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // per core job controls
  logic                            start;
  logic                            abort;
  job_ctx_t                        ctx              [CORES];
  logic        [        CORES-1:0] walk_start_valid;
  walk_start_t                     walk_start;
  logic        [        CORES-1:0] tb_overflow;
  qlen_t                           lost_row         [CORES];
  logic        [  BLOCK_INDEX_W:0] blocks_written   [CORES];
  logic        [        CORES-1:0] evt_valid;
  logic        [        CORES-1:0] walker_busy;
  core_evt_t                       evt              [CORES];
  logic        [CIGAR_COUNT_W-1:0] cigar_staged     [CORES];
  logic        [CIGAR_COUNT_W-1:0] cigar_drained;
  ras_evt_t                        ras              [CORES];

  msw_ptr_if #(.PES(PES)) ptr[CORES] ();
  msw_flit_stream_if ccw_tx[CORES] ();
  msw_flit_stream_if ccw_rx[CORES] ();
  msw_sbuf_wr_if sbuf_wr[CORES] ();
  msw_band_if band[CORES] ();
  msw_band_rd_if walk_table[CORES] ();

  for (genvar c = 0; c < CORES; c++) begin : gen_core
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

    msw_tb_store #(
        .PES         (PES),
        .TB_STORE_KIB(TB_STORE_KIB)
    ) u_store (
        .clk                (clk),
        .rst_n              (rst_n),
        .ptr                (ptr[c]),
        .band               (band[c]),
        .start              (start),
        .abort              (abort),
        .ctx                (ctx[c]),
        .core_id            (core_id_t'(c)),
        .ptr_space          (),
        .tb_overflow        (tb_overflow[c]),
        .lost_row           (lost_row[c]),
        .index_req_valid    (index_req_valid),
        .index_req_ready    (index_req_ready),
        .index_req_addr     (index_req_addr),
        .index_rsp_valid    (index_rsp_valid),
        .index_rsp_data     (index_rsp_data),
        .index_rsp_error    (index_rsp_error),
        .word_req_valid     (word_req_valid),
        .word_req_ready     (word_req_ready),
        .word_req_addr      (word_req_addr),
        .word_rsp_valid     (word_rsp_valid),
        .word_rsp_data      (word_rsp_data),
        .word_rsp_lane_error(word_rsp_lane_error),
        .info_done          (info_done),
        .info_first_step    (info_first_step),
        .info_blocks        (info_blocks),
        .info_end_lane      (info_end_lane),
        .ras                (ras[c])
    );

    assign blocks_written[c] = info_blocks;

    msw_tb_walk #(
        .NUM_CORES   (NUM_CORES),
        .PES         (PES),
        .TB_STORE_KIB(TB_STORE_KIB)
    ) u_walk (
        .clk                (clk),
        .rst_n              (rst_n),
        .start              (start),
        .abort              (abort),
        .ctx                (ctx[c]),
        .walk_table         (walk_table[c]),
        .core_id            (core_id_t'(c)),
        .walk_start_valid   (walk_start_valid[c]),
        .walk_start         (walk_start),
        .ccw_tx             (ccw_tx[c]),
        .ccw_rx             (ccw_rx[c]),
        .sbuf_wr            (sbuf_wr[c]),
        .cigar_staged       (cigar_staged[c]),
        .cigar_drained      (cigar_drained),
        .busy               (walker_busy[c]),
        .evt_valid          (evt_valid[c]),
        .evt                (evt[c]),
        .index_req_valid    (index_req_valid),
        .index_req_ready    (index_req_ready),
        .index_req_addr     (index_req_addr),
        .index_rsp_valid    (index_rsp_valid),
        .index_rsp_data     (index_rsp_data),
        .index_rsp_error    (index_rsp_error),
        .word_req_valid     (word_req_valid),
        .word_req_ready     (word_req_ready),
        .word_req_addr      (word_req_addr),
        .word_rsp_valid     (word_rsp_valid),
        .word_rsp_data      (word_rsp_data),
        .word_rsp_lane_error(word_rsp_lane_error),
        .info_done          (info_done),
        .info_first_step    (info_first_step),
        .info_blocks        (info_blocks),
        .info_end_lane      (info_end_lane)
    );
  end

  `include "walk_models.svh"
  `include "walk_tests.svh"

endmodule
