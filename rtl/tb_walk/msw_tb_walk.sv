module msw_tb_walk
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int NUM_CORES = 16,
    parameter int PES = 64,
    parameter int TB_STORE_KIB = 128,
    localparam int STORE_LANES = TB_STORE_KIB / 8,
    localparam int WORD_W = STORE_LANES * LANE_W
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         start,
    /* verilator lint_off SYMRSVDWORD */
    input  logic                                         abort,
    /* verilator lint_on SYMRSVDWORD */
    input  job_ctx_t                                     ctx,
           msw_band_rd_if.client                         walk_table,
    input  core_id_t                                     core_id,
    input  logic                                         walk_start_valid,
    input  walk_start_t                                  walk_start,
           msw_flit_stream_if.source                     ccw_tx,
           msw_flit_stream_if.sink                       ccw_rx,
           msw_sbuf_wr_if.client                         sbuf_wr,
    output logic                     [CIGAR_COUNT_W-1:0] cigar_staged,
    input  logic                     [CIGAR_COUNT_W-1:0] cigar_drained,
    output logic                                         busy,
    output logic                                         evt_valid,
    output core_evt_t                                    evt,
    output logic                                         index_req_valid,
    input  logic                                         index_req_ready,
    output logic                     [BLOCK_INDEX_W-1:0] index_req_addr,
    input  logic                                         index_rsp_valid,
    input  index_entry_t                                 index_rsp_data,
    input  logic                                         index_rsp_error,
    output logic                                         word_req_valid,
    input  logic                                         word_req_ready,
    output logic                     [ STORE_ADDR_W-1:0] word_req_addr,
    input  logic                                         word_rsp_valid,
    input  logic                     [       WORD_W-1:0] word_rsp_data,
    input  logic                     [  STORE_LANES-1:0] word_rsp_lane_error,
    input  logic                                         info_done,
    input  step_t                                        info_first_step,
    input  logic                     [  BLOCK_INDEX_W:0] info_blocks,
    input  logic                     [LANE_ADDR_MAX_W:0] info_end_lane
);

  localparam int PE_W = $clog2(PES);
  localparam int SLOT_WORDS = SBUF_WORDS >> $clog2(NUM_CORES);
  localparam int CELLS = 4;
  localparam int LANDINGS = 3;

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_WAIT,
    WALK_SEND_START,
    WALK_BEGIN,
    WALK_PLACE,
    WALK_STEP,
    WALK_RUN,
    WALK_GAPS,
    WALK_CLOSE,
    WALK_CLIP,
    WALK_SETTLE,
    WALK_SEND_HANDOFF,
    WALK_STOP
  } walk_phase_e;

  walk_phase_e                   phase;
  /* verilator lint_off UNUSEDSIGNAL */
  job_ctx_t                      job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          job_valid;

  // job geometry
  logic        [            2:0] group_log2;
  logic                          single_core;
  rel_step_t                     jump;
  sbuf_addr_t                    ring_base;
  logic        [SBUF_ADDR_W-1:0] ring_words;

  assign group_log2 = job.group_log2;
  assign single_core = (group_log2 == '0);
  assign jump = rel_step_t'(2 * PES) - rel_step_t'(job.period);
  assign ring_base = sbuf_addr_t'(32'(job.slot) * SLOT_WORDS + REGION_CIGAR);
  assign ring_words = SBUF_ADDR_W'((32'(SLOT_WORDS) << group_log2) - REGION_CIGAR);

  always_ff @(posedge clk) begin
    if (start) job <= ctx;
  end

  // walk context, from the walk start or a handoff
  score_t                          score;
  logic                            dropped;
  qlen_t                           query_end;
  tlen_t                           target_end;
  row_t                            row;
  col_t                            col;
  walk_state_e                     walk_state;
  logic                            from_handoff;
  run_op_e                         carried_op;
  logic        [    RUN_LEN_W-1:0] carried_len;
  logic        [CIGAR_COUNT_W-1:0] carried_count;
  core_id_t                        dest;

  function automatic core_id_t owner(input row_t r, input logic [2:0] log2_cores,
                                     input core_id_t first);
    logic [CORE_ID_W-1:0] position;
    position = CORE_ID_W'(r >>> PE_W) & ((CORE_ID_W'(1) << log2_cores) - 1'b1);
    return first + position;
  endfunction

  // flit receipt, other slots and epochs are dropped
  walk_start_payload_t rx_start;
  handoff_payload_t    rx_handoff;
  logic                rx_take;
  logic                rx_match;

  assign rx_start = walk_start_payload_t'(ccw_rx.payload[$bits(walk_start_payload_t)-1:0]);
  assign rx_handoff = handoff_payload_t'(ccw_rx.payload[$bits(handoff_payload_t)-1:0]);
  assign ccw_rx.ready = rst_n && (phase == WALK_IDLE || phase == WALK_WAIT);
  assign rx_take = ccw_rx.valid && ccw_rx.ready;
  assign rx_match = job_valid && phase == WALK_WAIT && ccw_rx.hdr.slot == job.slot &&
      ccw_rx.hdr.epoch == job.epoch &&
      (ccw_rx.hdr.ftype == FLIT_WALK_START || ccw_rx.hdr.ftype == FLIT_HANDOFF);

  // pass offsets and shifts around the walk
  logic                        arrive;
  qlen_t                       arriving_row;
  col_t                        first_lo;
  rel_step_t                   walk_jump;
  rel_step_t [   LANDINGS-1:0] land_shift;
  logic                        path_wrapped;
  logic                        arrive_match;
  band_off_t [OFFSET_RING-1:0] ring;

  assign arrive = phase == WALK_WAIT && job_valid && (walk_start_valid || rx_take);
  assign arrive_match = (walk_start_valid && walk_start.slot == job.slot &&
      walk_start.epoch == job.epoch) || (rx_take && rx_match);

  always_comb begin
    if (walk_start_valid && walk_start.slot == job.slot && walk_start.epoch == job.epoch)
      arriving_row = walk_start.end_row;
    else if (ccw_rx.hdr.ftype == FLIT_WALK_START) arriving_row = rx_start.end_row;
    else arriving_row = rx_handoff.row;
  end

  msw_tb_offsets #(
      .PES     (PES),
      .LANDINGS(LANDINGS)
  ) u_offsets (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .ctx         (job),
      .walk_table  (walk_table),
      .arrive      (arrive),
      .arrive_match(arrive_match),
      .arrive_row  (arriving_row),
      .enter       (phase == WALK_BEGIN),
      .row         (row),
      .wrapped     (path_wrapped),
      .jump        (jump),
      .first_lo    (first_lo),
      .walk_jump   (walk_jump),
      .land_shift  (land_shift),
      .ring        (ring)
  );

  // store fetch and path
  logic                                         fetch_clear;
  logic                                         walking;
  rel_step_t                                    here_step;
  logic        [      PE_W-1:0]                 here_pe;
  walk_state_e                                  here_state;
  logic        [     CELLS-1:0]                 cell_valid;
  seg_id_t     [     CELLS-1:0]                 cell_id;
  logic        [     CELLS-1:0][ SEG_ROW_W-1:0] cell_row;
  logic        [     CELLS-1:0]                 cell_ready;
  logic        [     CELLS-1:0]                 cell_poisoned;
  logic        [     CELLS-1:0][ROW_SLOT_W-1:0] cell_slot;
  logic                                         demand_valid;
  seg_id_t                                      demand_id;
  logic        [  DECODERS-1:0]                 read_enable;
  logic        [ROW_ADDR_W-1:0]                 read_addr;
  logic        [ROW_SLOT_W-1:0]                 read_slot;
  logic        [  DECODERS-1:0][ PES*PTR_W-1:0] read_data;
  logic                                         primed;
  logic                                         used_busy;
  logic                                         used_poisoned;
  logic                                         path_start;
  step_t                                        path_step;
  logic                                         path_op_valid;
  run_op_e                                      path_op;
  logic                                         path_finish;
  logic                                         path_leave;
  row_t                                         path_row;
  col_t                                         path_col;
  walk_state_e                                  path_state;
  logic                                         path_poisoned;

  assign fetch_clear = start || abort || phase == WALK_STOP || phase == WALK_IDLE;

  msw_tb_fetch #(
      .PES        (PES),
      .STORE_LANES(STORE_LANES),
      .LANDINGS   (LANDINGS)
  ) u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (fetch_clear),
      .ctx                (job),
      .single_core        (single_core),
      .jump               (jump),
      .land_shift         (land_shift),
      .ring               (ring),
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
      .first_step         (info_first_step),
      .blocks             (info_blocks),
      .end_lane           (info_end_lane),
      .walking            (walking),
      .here_step          (here_step),
      .here_pe            (here_pe),
      .here_state         (here_state),
      .cell_valid         (cell_valid),
      .cell_id            (cell_id),
      .cell_row           (cell_row),
      .cell_ready         (cell_ready),
      .cell_poisoned      (cell_poisoned),
      .cell_slot          (cell_slot),
      .demand_valid       (demand_valid),
      .demand_id          (demand_id),
      .read_enable        (read_enable),
      .read_addr          (read_addr),
      .read_slot          (read_slot),
      .read_data          (read_data),
      .use_clear          (path_start),
      .primed             (primed),
      .used_busy          (used_busy),
      .used_poisoned      (used_poisoned)
  );

  logic stage_ready;

  msw_tb_path #(
      .PES(PES)
  ) u_path (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (fetch_clear),
      .single_core    (single_core),
      .jump           (walk_jump),
      .first_step     (info_first_step),
      .blocks         (info_blocks),
      .start          (path_start),
      .start_row      (row),
      .start_col      (col),
      .start_step     (path_step),
      .start_pe       (row[PE_W-1:0]),
      .start_state    (walk_state),
      .start_diag     (dropped && !from_handoff && row > 0 && col > 0),
      .walking        (walking),
      .here_step      (here_step),
      .here_pe        (here_pe),
      .here_state     (here_state),
      .cell_valid     (cell_valid),
      .cell_id        (cell_id),
      .cell_row       (cell_row),
      .cell_ready     (cell_ready),
      .cell_poisoned  (cell_poisoned),
      .cell_slot      (cell_slot),
      .demand_valid   (demand_valid),
      .demand_id      (demand_id),
      .read_enable    (read_enable),
      .read_addr      (read_addr),
      .read_slot      (read_slot),
      .read_data      (read_data),
      .primed         (primed),
      .used_busy      (used_busy),
      .used_poisoned  (used_poisoned),
      .wrapped        (path_wrapped),
      .op_valid       (path_op_valid),
      .op             (path_op),
      .op_ready       (stage_ready && phase == WALK_RUN),
      .proceed        (phase == WALK_RUN),
      .finish         (path_finish),
      .finish_leave   (path_leave),
      .finish_row     (path_row),
      .finish_col     (path_col),
      .finish_state   (path_state),
      .finish_poisoned(path_poisoned)
  );

  // step of the first cell, p*T + 2k + m, with the offset of the cell's own pass
  col_t band_step;

  assign band_step = col - row - first_lo;

  logic [STEP_W-1:0] pass_offset;
  logic [STEP_W-1:0] lane_offset;

  always_ff @(posedge clk) begin
    pass_offset <= STEP_W'(PASS_W'(row >>> (PE_W + 32'(group_log2)))) * STEP_W'(job.period);
    lane_offset <= STEP_W'({row[PE_W-1:0], 1'b0}) + STEP_W'(band_step);
  end

  // run merger and staging writes
  logic                            stage_load;
  logic                            stage_op_valid;
  run_op_e                         stage_op;
  logic        [    RUN_LEN_W-1:0] stage_op_len;
  logic                            stage_word_valid;
  cigar_word_t                     stage_word;
  logic                            stage_close;
  logic                            stage_idle;
  logic                            stage_settled;
  run_op_e                         stage_run_op;
  logic        [    RUN_LEN_W-1:0] stage_run_len;
  logic        [CIGAR_COUNT_W-1:0] stage_count;

  msw_tb_stage u_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (start || phase == WALK_IDLE),
      .ring_base (ring_base),
      .ring_words(ring_words),
      .load      (stage_load),
      .load_count(from_handoff ? carried_count : '0),
      .load_op   (from_handoff ? carried_op : RUN_NONE),
      .load_len  (from_handoff ? carried_len : '0),
      .op_valid  (stage_op_valid),
      .op        (stage_op),
      .op_len    (stage_op_len),
      .word_valid(stage_word_valid),
      .word      (stage_word),
      .close     (stage_close),
      .stop      (phase == WALK_STOP),
      .ready     (stage_ready),
      .idle      (stage_idle),
      .settled   (stage_settled),
      .run_op    (stage_run_op),
      .run_len   (stage_run_len),
      .count     (stage_count),
      .staged    (cigar_staged),
      .drained   (cigar_drained),
      .sbuf_wr   (sbuf_wr)
  );

  // ends of the path
  logic             local_mode;
  logic             clipped;
  logic  [QLEN_W:0] end_clip;
  qlen_t            query_start;
  tlen_t            target_start;
  logic             gap_insert;
  logic             gap_delete;
  logic             poisoned;
  logic             path_leave_q;
  logic             abort_held;

  assign local_mode = (job.mode == MODE_LOCAL);
  assign clipped = local_mode || dropped;
  assign end_clip = (QLEN_W + 1)'(job.query_len) - (QLEN_W + 1)'(query_end);

  always_comb begin
    stage_load = 1'b0;
    stage_op_valid = path_op_valid;
    stage_op = path_op;
    stage_op_len = RUN_LEN_W'(1);
    stage_word_valid = 1'b0;
    stage_word = '0;
    stage_close = 1'b0;
    case (phase)
      WALK_BEGIN: stage_load = 1'b1;
      WALK_PLACE: begin
        if (!from_handoff && clipped && end_clip != '0) begin
          stage_word_valid = stage_ready;
          stage_word = '{len: 28'(end_clip), op: CIGAR_S};
        end
      end
      WALK_GAPS: begin
        if (gap_insert) begin
          stage_op_valid = stage_ready;
          stage_op = RUN_I;
          stage_op_len = RUN_LEN_W'(row + 1'b1);
        end else if (gap_delete) begin
          stage_op_valid = stage_ready;
          stage_op = RUN_D;
          stage_op_len = RUN_LEN_W'(col + 1'b1);
        end
      end
      WALK_CLOSE: stage_close = stage_ready;
      WALK_CLIP: begin
        if (local_mode && query_start != '0) begin
          stage_word_valid = stage_ready;
          stage_word = '{len: 28'(query_start), op: CIGAR_S};
        end
      end
      default: ;
    endcase
  end

  // control
  logic path_issued;
  logic path_go;

  // the last block's index entry and the store's end lane are final only once the stream is
  // written, which can come after the walk start
  assign path_go = (phase == WALK_PLACE || phase == WALK_STEP) && !path_issued && info_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= WALK_IDLE;
      job_valid <= 1'b0;
      abort_held <= 1'b0;
      evt_valid <= 1'b0;
      path_start <= 1'b0;
      path_issued <= 1'b0;
    end else begin
      evt_valid  <= 1'b0;
      path_start <= 1'b0;
      if (start) begin
        phase <= WALK_WAIT;
        job_valid <= 1'b1;
        poisoned <= 1'b0;
      end else if (abort || abort_held) begin
        // a flit on the wire is finished first, its old epoch makes the receiver drop it
        job_valid <= 1'b0;
        if ((phase == WALK_SEND_START || phase == WALK_SEND_HANDOFF) && !ccw_tx.ready) begin
          abort_held <= 1'b1;
        end else begin
          abort_held <= 1'b0;
          phase <= WALK_STOP;
        end
      end else begin
        case (phase)
          WALK_WAIT: begin
            if (walk_start_valid && walk_start.slot == job.slot && walk_start.epoch == job.epoch) begin
              score <= walk_start.score;
              dropped <= walk_start.dropped;
              query_end <= walk_start.end_row + 1'b1;
              target_end <= walk_start.end_col + 1'b1;
              row <= row_t'({1'b0, walk_start.end_row});
              col <= col_t'({1'b0, walk_start.end_col});
              walk_state <= WALK_H;
              from_handoff <= 1'b0;
              dest <= owner(row_t'({1'b0, walk_start.end_row}), job.group_log2, job.first_core);
              if (job.mode == MODE_LOCAL && walk_start.score == '0) begin
                evt_valid <= 1'b1;
                evt <= '{
                    kind: CORE_EVT_WALK_DONE,
                    slot: job.slot,
                    epoch: job.epoch,
                    default: '0
                };
              end else if (owner(
                      row_t'({1'b0, walk_start.end_row}), job.group_log2, job.first_core
                  ) == core_id) begin
                phase <= WALK_BEGIN;
              end else begin
                phase <= WALK_SEND_START;
              end
            end else if (rx_take && rx_match) begin
              if (ccw_rx.hdr.ftype == FLIT_WALK_START) begin
                score <= rx_start.score;
                dropped <= rx_start.dropped;
                query_end <= rx_start.end_row + 1'b1;
                target_end <= rx_start.end_col + 1'b1;
                row <= row_t'({1'b0, rx_start.end_row});
                col <= col_t'({1'b0, rx_start.end_col});
                walk_state <= WALK_H;
                from_handoff <= 1'b0;
              end else begin
                score <= rx_handoff.score;
                dropped <= 1'b0;
                query_end <= rx_handoff.query_end;
                target_end <= rx_handoff.target_end;
                row <= row_t'({1'b0, rx_handoff.row});
                col <= col_t'({1'b0, rx_handoff.col});
                walk_state <= rx_handoff.state;
                from_handoff <= 1'b1;
                carried_op <= rx_handoff.run_op;
                carried_len <= rx_handoff.run_len;
                carried_count <= rx_handoff.staged;
              end
              phase <= WALK_BEGIN;
            end
          end
          WALK_SEND_START: if (ccw_tx.ready) phase <= WALK_WAIT;
          WALK_BEGIN: begin
            phase <= WALK_PLACE;
            path_issued <= 1'b0;
          end
          WALK_PLACE: if (stage_ready) phase <= WALK_STEP;
          WALK_STEP: if (path_go || path_issued) phase <= WALK_RUN;
          WALK_RUN: begin
            if (path_finish && path_poisoned) begin
              poisoned <= 1'b1;
              phase <= WALK_SETTLE;
            end else if (path_finish) begin
              row <= path_row;
              col <= path_col;
              walk_state <= path_state;
              if (path_leave) begin
                dest  <= owner(path_row, job.group_log2, job.first_core);
                phase <= WALK_SETTLE;
              end else begin
                phase <= WALK_GAPS;
                query_start <= qlen_t'(path_row + 1'b1);
                target_start <= tlen_t'(path_col + 1'b1);
                gap_insert <= (path_row >= 0) && (path_col < 0) && !local_mode;
                gap_delete <= (path_col >= 0) && (path_row < 0) && (job.mode == MODE_GLOBAL);
                if ((path_row >= 0) && (path_col < 0) && !local_mode) query_start <= '0;
                if ((path_col >= 0) && (path_row < 0) && (job.mode == MODE_GLOBAL))
                  target_start <= '0;
              end
            end
          end
          WALK_GAPS: begin
            if (stage_ready) begin
              gap_insert <= 1'b0;
              gap_delete <= 1'b0;
              phase <= WALK_CLOSE;
            end
          end
          WALK_CLOSE: if (stage_ready) phase <= WALK_CLIP;
          WALK_CLIP: if (stage_ready) phase <= WALK_SETTLE;
          WALK_SETTLE: begin
            if (stage_idle) begin
              if (poisoned) begin
                evt_valid <= 1'b1;
                evt <= '{
                    kind: CORE_EVT_ERROR,
                    slot: job.slot,
                    epoch: job.epoch,
                    poisoned: 1'b1,
                    default: '0
                };
                phase <= WALK_WAIT;
              end else if (path_leave_q) begin
                phase <= WALK_SEND_HANDOFF;
              end else begin
                evt_valid <= 1'b1;
                evt <= '{
                    kind: CORE_EVT_WALK_DONE,
                    slot: job.slot,
                    epoch: job.epoch,
                    score: score,
                    query_end: query_end,
                    target_end: target_end,
                    query_start: query_start,
                    target_start: target_start,
                    cigar_words: 28'(stage_count),
                    default: '0
                };
                phase <= WALK_WAIT;
              end
            end
          end
          WALK_SEND_HANDOFF: if (ccw_tx.ready) phase <= WALK_WAIT;
          WALK_STOP: if (stage_settled) phase <= WALK_IDLE;
          default: phase <= WALK_IDLE;
        endcase

        // the path loads its first segments while the end clip is staged, and moves and
        // finishes only once the walker is in WALK_RUN
        if (path_go) begin
          path_step   <= pass_offset + lane_offset;
          path_start  <= 1'b1;
          path_issued <= 1'b1;
        end
      end
    end
  end

  // a leave is remembered until the handoff is sent
  always_ff @(posedge clk) begin
    if (!rst_n || start || phase == WALK_WAIT) path_leave_q <= 1'b0;
    else if (phase == WALK_RUN && path_finish && path_leave) path_leave_q <= 1'b1;
  end

  // a core is not handed a new job while a flit or staging write of the old one is pending
  assign busy = abort_held || phase == WALK_STOP || phase == WALK_SEND_START ||
      phase == WALK_SEND_HANDOFF;

  // outgoing flits
  walk_start_payload_t tx_start;
  handoff_payload_t    tx_handoff;

  assign tx_start = '{
          dropped: dropped,
          score: score,
          end_row: qlen_t'(row),
          end_col: tlen_t'(col)
      };
  assign tx_handoff = '{
          score: score,
          query_end: query_end,
          target_end: target_end,
          row: qlen_t'(row),
          col: tlen_t'(col),
          state: walk_state,
          run_op: stage_run_op,
          run_len: stage_run_len,
          staged: cigar_staged
      };

  assign ccw_tx.valid = rst_n && (phase == WALK_SEND_START || phase == WALK_SEND_HANDOFF);
  assign ccw_tx.hdr = '{
          ftype: (phase == WALK_SEND_START) ? FLIT_WALK_START : FLIT_HANDOFF,
          vc: 1'b0,
          dest: dest,
          slot: job.slot,
          epoch: job.epoch
      };
  assign ccw_tx.payload = (phase == WALK_SEND_START) ? FLIT_PAYLOAD_W'(tx_start) : FLIT_PAYLOAD_W'(tx_handoff);

endmodule
