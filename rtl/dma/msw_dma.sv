module msw_dma
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16,
    parameter int PES_PER_CORE = 64
) (
    input logic clk,
    input logic rst_n,

    msw_axi_if.manager axi,

    // the drain, abort, watchdog and ras fields belong to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output dma_sts_t  sts,

    msw_desc_if.source    desc,
    msw_dma_job_if.dma    job,
    msw_fill_if.dma       fill   [NUM_CORES],
    msw_sbuf_rd_if.client sbuf_rd,
    msw_sbuf_wr_if.client sbuf_wr,

    output ras_evt_t ras
);

  localparam int SLOTS = NUM_CORES;
  localparam int SLOT_INDEX_W = $clog2(NUM_CORES);
  localparam int TAG_W = 2 + SLOT_INDEX_W + EPOCH_W;
  localparam int CPL_ENTRIES = 16;
  localparam int CPL_ENTRY_W = $clog2(CPL_ENTRIES);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_BEAT = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  // cores of each dispatched group
  logic  [NUM_CORES-1:0]       core_member;
  slot_t [NUM_CORES-1:0]       core_slot;
  logic  [NUM_CORES-1:0][15:0] query_taken;
  logic  [NUM_CORES-1:0][15:0] cigar_staged;
  logic  [NUM_CORES-1:0][15:0] cigar_drained;
  logic  [    SLOTS-1:0]       target_ready;
  logic  [    SLOTS-1:0][ 9:0] target_words;
  logic  [    SLOTS-1:0][15:0] query_ready;
  logic                        start;

  assign job.fetch_ready = rst_n;

  // the buffer refuses writes while it initializes after reset
  always_ff @(posedge clk) begin
    if (!rst_n) job.buffer_up <= 1'b0;
    else if (sbuf_wr.req_ready) job.buffer_up <= 1'b1;
  end

  assign start = job.fetch_valid && job.fetch_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_member <= '0;
    end else if (start) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (c >= int'(job.fetch_slot) && c < int'(job.fetch_slot) + (1 << job.fetch_group_log2)) begin
          core_member[c] <= 1'b1;
          core_slot[c]   <= job.fetch_slot;
        end else if (core_slot[c] == job.fetch_slot) begin
          core_member[c] <= 1'b0;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_fill
    assign query_taken[c] = fill[c].query_taken;
    assign cigar_staged[c] = fill[c].cigar_staged;
    assign fill[c].target_ready = core_member[c] && target_ready[SLOT_INDEX_W'(core_slot[c])];
    assign fill[c].target_words = core_member[c] ? target_words[SLOT_INDEX_W'(core_slot[c])] : '0;
    assign fill[c].query_ready = core_member[c] ? query_ready[SLOT_INDEX_W'(core_slot[c])] : '0;
    assign fill[c].cigar_drained = cigar_drained[c];
  end

  // job stop
  logic [SLOTS-1:0] halt;
  logic [SLOTS-1:0] settle;
  logic [SLOTS-1:0] fetch_halt;
  logic [SLOTS-1:0] fetch_busy;
  logic [SLOTS-1:0] cigar_busy;
  logic             stop_seen;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) halt[s] = job.stop_valid && (job.stop_slot == SLOT_W'(s));
  end

  // a slot waiting to commit stops its sequence fetch like a stop does, and its CIGAR writes,
  // all answered by then, go on
  /* verilator lint_off UNUSEDSIGNAL */
  core_mask_t settle_all;
  /* verilator lint_on UNUSEDSIGNAL */

  assign settle_all = job.settle_slots;
  assign settle = settle_all[SLOTS-1:0];
  assign fetch_halt = halt | settle;

  always_ff @(posedge clk) begin
    if (!rst_n) stop_seen <= 1'b0;
    else stop_seen <= job.stop_valid && !job.stop_done;
  end

  // the stop is answered once the halt has reached every engine and their transfers are in,
  // or after twice the latency register, so that a memory that never answers cannot hold the
  // job; the slot is then reported open until its last transfer returns
  logic [SLOTS-1:0] slot_open;
  logic [     17:0] stop_wait;
  logic [     17:0] stop_limit;
  logic             stop_waited;

  always_ff @(posedge clk) begin
    stop_limit <= {1'b0, cfg.wdog_latency, 1'b0} + 18'd64;
  end

  assign slot_open   = fetch_busy | cigar_busy;
  assign stop_waited = stop_wait >= stop_limit;

  always_ff @(posedge clk) begin
    if (!rst_n || !job.stop_valid || job.stop_done) stop_wait <= '0;
    else if (!stop_waited) stop_wait <= stop_wait + 1'b1;
  end

  assign job.stop_done = job.stop_valid && stop_seen
      && (!slot_open[SLOT_INDEX_W'(job.stop_slot)] || stop_waited);
  assign job.stop_open = slot_open[SLOT_INDEX_W'(job.stop_slot)];
  assign job.open_slots = core_mask_t'(slot_open);

  // engines
  logic                               desc_req_valid;
  logic                               desc_req_ready;
  logic   [                     63:0] desc_req_addr;
  logic   [                      7:0] desc_req_len;
  logic                               desc_beat_valid;
  logic                               desc_error_event;

  logic                               fetch_req_valid;
  logic                               fetch_req_ready;
  logic   [                     63:0] fetch_req_addr;
  logic   [                      7:0] fetch_req_len;
  logic   [         SLOT_INDEX_W-1:0] fetch_req_slot;
  logic                               fetch_req_query;
  epoch_t                             fetch_req_epoch;
  logic                               fetch_req_reuse;
  logic   [             AXI_ID_W-1:0] fetch_req_id;
  logic   [             AXI_ID_W-1:0] read_id;
  logic   [AXI_READS_OUTSTANDING-1:0] fetch_ids_kept;
  logic                               fetch_beat_valid;
  logic                               fetch_beat_ready;
  logic                               fetch_fail_valid;
  logic   [         SLOT_INDEX_W-1:0] fetch_fail_slot;
  epoch_t                             fetch_fail_epoch;
  logic   [                      1:0] fetch_fail_resp;

  logic                               cigar_write_valid;
  logic                               cigar_write_ready;
  logic   [                     63:0] cigar_write_addr;
  logic   [           AXI_DATA_W-1:0] cigar_write_data;
  logic   [         AXI_DATA_W/8-1:0] cigar_write_strb;
  logic                               cigar_write_pair;
  logic   [           AXI_DATA_W-1:0] cigar_write_next_data;
  logic   [         AXI_DATA_W/8-1:0] cigar_write_next_strb;
  logic   [         SLOT_INDEX_W-1:0] cigar_write_slot;
  epoch_t                             cigar_write_epoch;
  logic                               cigar_resp_valid;
  logic                               cigar_fail_valid;
  logic   [         SLOT_INDEX_W-1:0] cigar_fail_slot;
  epoch_t                             cigar_fail_epoch;
  logic   [                      1:0] cigar_fail_resp;

  logic                               cpl_write_valid;
  logic                               cpl_write_ready;
  logic   [                     63:0] cpl_write_addr;
  logic   [           AXI_DATA_W-1:0] cpl_write_data;
  logic   [          CPL_ENTRY_W-1:0] cpl_write_entry;
  logic                               cpl_resp_valid;
  logic                               cpl_busy;

  // read return stage
  logic   [                      1:0] read_resp;
  logic                               beat_valid;
  logic                               beat_pop;
  logic   [             AXI_ID_W-1:0] beat_id;
  logic   [           AXI_DATA_W-1:0] beat_data;
  logic   [                      1:0] beat_resp;
  logic                               beat_last;
  logic   [                TAG_W-1:0] beat_tag;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [                      1:0] beat_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // EXOKAY counts as OKAY, so no engine sees it
  assign read_resp = (axi.rresp == AXI_RESP_EXOKAY) ? AXI_RESP_OKAY : axi.rresp;

  msw_fifo #(
      .WIDTH(AXI_ID_W + AXI_DATA_W + 3),
      .DEPTH(2)
  ) u_r_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi.rvalid),
      .in_ready (axi.rready),
      .in_data  ({axi.rid, axi.rdata, read_resp, axi.rlast}),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data ({beat_id, beat_data, beat_resp, beat_last}),
      .level    (beat_level)
  );

  assign desc_beat_valid = beat_valid && !beat_tag[TAG_W-1];
  assign fetch_beat_valid = beat_valid && beat_tag[TAG_W-1];
  assign beat_pop = desc_beat_valid || (fetch_beat_valid && fetch_beat_ready);

  msw_dma_desc u_desc (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (cfg.enable),
      .dq_base       (cfg.dq_base),
      .dq_size_log2  (cfg.dq_size_log2),
      .dq_tail       (cfg.dq_tail),
      .dq_error_clear(cfg.dq_error_clear),
      .req_valid     (desc_req_valid),
      .req_ready     (desc_req_ready),
      .req_addr      (desc_req_addr),
      .req_len       (desc_req_len),
      .beat_valid    (desc_beat_valid),
      .beat_data     (beat_data),
      .beat_resp     (beat_resp),
      .beat_last     (beat_last),
      .desc          (desc),
      .dq_head       (sts.dq_head),
      .dq_error      (sts.dq_error),
      .dq_error_resp (sts.dq_error_resp),
      .dq_error_index(sts.dq_error_index),
      .error_event   (desc_error_event)
  );

  // a build of fewer than 16 cores reads only the low bits of the slot
  logic  [SLOT_INDEX_W-1:0] run_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                    run_slot_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign run_slot_full = job.run_slot;
  assign run_slot = run_slot_full[SLOT_INDEX_W-1:0];

  msw_dma_fetch #(
      .NUM_CORES   (NUM_CORES),
      .PES_PER_CORE(PES_PER_CORE)
  ) u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (start),
      .start_slot       (SLOT_INDEX_W'(job.fetch_slot)),
      .start_epoch      (job.fetch_epoch),
      .start_group_log2 (job.fetch_group_log2),
      .start_query_addr (job.fetch_query_addr),
      .start_query_len  (job.fetch_query_len),
      .start_target_addr(job.fetch_target_addr),
      .start_target_len (job.fetch_target_len),
      .start_zdrop      (job.fetch_zdrop),
      .run_valid        (job.run_valid),
      .run_slot         (run_slot),
      .run_epoch        (job.run_epoch),
      .run_pass         (job.run_pass),
      .run_last         (job.run_last),
      .halt             (fetch_halt),
      .core_member      (core_member),
      .core_slot        (core_slot),
      .query_taken      (query_taken),
      .req_valid        (fetch_req_valid),
      .req_ready        (fetch_req_ready),
      .req_addr         (fetch_req_addr),
      .req_len          (fetch_req_len),
      .req_slot         (fetch_req_slot),
      .req_query        (fetch_req_query),
      .req_epoch        (fetch_req_epoch),
      .req_reuse        (fetch_req_reuse),
      .ids_kept         (fetch_ids_kept),
      .req_id           (fetch_req_id),
      .req_taken_id     (read_id),
      .beat_valid       (fetch_beat_valid),
      .beat_ready       (fetch_beat_ready),
      .beat_data        (beat_data),
      .beat_resp        (beat_resp),
      .beat_last        (beat_last),
      .beat_id          (beat_id),
      .beat_slot        (beat_tag[EPOCH_W+:SLOT_INDEX_W]),
      .beat_query       (beat_tag[TAG_W-2]),
      .beat_epoch       (beat_tag[EPOCH_W-1:0]),
      .sbuf_wr          (sbuf_wr),
      .target_ready     (target_ready),
      .target_words     (target_words),
      .query_ready      (query_ready),
      .busy             (fetch_busy),
      .fail_valid       (fetch_fail_valid),
      .fail_slot        (fetch_fail_slot),
      .fail_epoch       (fetch_fail_epoch),
      .fail_resp        (fetch_fail_resp)
  );

  // write responses, with EXOKAY taken as OKAY
  logic   [             1:0] b_resp;
  logic                      b_cpl;
  logic   [SLOT_INDEX_W-1:0] b_slot;
  epoch_t                    b_epoch;
  logic   [ CPL_ENTRY_W-1:0] b_entry;

  msw_dma_cigar #(
      .NUM_CORES(NUM_CORES)
  ) u_cigar (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (start && !job.fetch_score_only),
      .start_slot      (SLOT_INDEX_W'(job.fetch_slot)),
      .start_epoch     (job.fetch_epoch),
      .start_group_log2(job.fetch_group_log2),
      .start_cigar_addr(job.fetch_cigar_addr),
      .start_cigar_cap (job.fetch_cigar_cap),
      .halt            (halt),
      .core_member     (core_member),
      .core_slot       (core_slot),
      .cigar_staged    (cigar_staged),
      .drained         (cigar_drained),
      .flush_valid     (job.flush_valid),
      .flush_ready     (job.flush_ready),
      .flush_slot      (SLOT_INDEX_W'(job.flush_slot)),
      .flush_epoch     (job.flush_epoch),
      .flush_words     (job.flush_words),
      .flushed_valid   (job.flushed_valid),
      .flushed_slot    (job.flushed_slot),
      .flushed_epoch   (job.flushed_epoch),
      .flushed_resp    (job.flushed_resp),
      .flushed_first   (job.flushed_first),
      .sbuf_rd         (sbuf_rd),
      .write_valid     (cigar_write_valid),
      .write_ready     (cigar_write_ready),
      .write_addr      (cigar_write_addr),
      .write_data      (cigar_write_data),
      .write_strb      (cigar_write_strb),
      .write_pair      (cigar_write_pair),
      .write_next_data (cigar_write_next_data),
      .write_next_strb (cigar_write_next_strb),
      .write_slot      (cigar_write_slot),
      .write_epoch     (cigar_write_epoch),
      .resp_valid      (cigar_resp_valid),
      .resp_slot       (b_slot),
      .resp_code       (b_resp),
      .busy            (cigar_busy),
      .fail_valid      (cigar_fail_valid),
      .fail_slot       (cigar_fail_slot),
      .fail_epoch      (cigar_fail_epoch),
      .fail_resp       (cigar_fail_resp)
  );

  msw_dma_cpl #(
      .ENTRIES(CPL_ENTRIES)
  ) u_cpl (
      .clk           (clk),
      .rst_n         (rst_n),
      .cq_base       (cfg.cq_base),
      .cq_size_log2  (cfg.cq_size_log2),
      .cq_head       (cfg.cq_head),
      .cq_error_clear(cfg.cq_error_clear),
      .cpl_valid     (job.cpl_valid),
      .cpl_ready     (job.cpl_ready),
      .cpl           (job.cpl),
      .write_valid   (cpl_write_valid),
      .write_ready   (cpl_write_ready),
      .write_addr    (cpl_write_addr),
      .write_data    (cpl_write_data),
      .write_entry   (cpl_write_entry),
      .resp_valid    (cpl_resp_valid),
      .resp_entry    (b_entry),
      .resp_code     (b_resp),
      .cq_tail       (sts.cq_tail),
      .cq_error      (sts.cq_error),
      .cq_error_resp (sts.cq_error_resp),
      .cq_error_index(sts.cq_error_index),
      .cpl_published (sts.cpl_published),
      .busy          (cpl_busy)
  );

  // read address channel
  logic                             read_id_ready;
  logic [AXI_READS_OUTSTANDING-1:0] read_ids_busy;
  logic                             ar_load;
  logic                             ar_pick_fetch;
  logic                             ar_fetch_first;

  assign ar_pick_fetch = fetch_req_valid && (ar_fetch_first || !desc_req_valid);
  assign ar_load = (desc_req_valid || fetch_req_valid) && read_id_ready
      && (!axi.arvalid || axi.arready);
  assign desc_req_ready = ar_load && !ar_pick_fetch;
  assign fetch_req_ready = ar_load && ar_pick_fetch;

  msw_dma_ids #(
      .PAYLOAD_W(TAG_W)
  ) u_read_ids (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_ready   (read_id_ready),
      .alloc_id      (read_id),
      .alloc_valid   (ar_load),
      .alloc_reuse   (ar_pick_fetch && fetch_req_reuse),
      .alloc_reuse_id(fetch_req_id),
      .reserve_valid (fetch_req_valid && fetch_req_reuse),
      .reserve_id    (fetch_req_id),
      .kept          (fetch_ids_kept),
      .alloc_payload ({ar_pick_fetch, fetch_req_query, fetch_req_slot, fetch_req_epoch}),
      .lookup_id     (beat_id),
      .lookup_payload(beat_tag),
      .release_valid (beat_pop && beat_last),
      .release_id    (beat_id),
      .busy          (read_ids_busy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.arvalid <= 1'b0;
      ar_fetch_first <= 1'b0;
    end else begin
      if (ar_load) begin
        axi.arvalid <= 1'b1;
        ar_fetch_first <= !ar_pick_fetch;
      end else if (axi.arready) begin
        axi.arvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      axi.arid   <= read_id;
      axi.araddr <= ar_pick_fetch ? fetch_req_addr : desc_req_addr;
      axi.arlen  <= ar_pick_fetch ? fetch_req_len : desc_req_len;
    end
  end

  assign axi.arsize  = SIZE_BEAT;
  assign axi.arburst = BURST_INCR;
  assign axi.arcache = CACHE_MODIFIABLE;
  assign axi.arprot  = '0;

  // write channels, one write of one or two beats at a time
  logic                    cigar_id_ready;
  logic [    AXI_ID_W-1:0] cigar_id;
  logic                    cpl_id_ready;
  logic [    AXI_ID_W-1:0] cpl_id;
  logic                    cigar_pickable;
  logic                    cpl_pickable;
  logic                    write_ids_busy;
  logic                    aw_load;
  logic                    aw_pick_cpl;
  logic                    aw_cpl_first;
  logic                    write_busy;
  logic                    aw_done;
  logic                    w_done;
  logic                    w_more;
  logic [  AXI_DATA_W-1:0] w_next_data;
  logic [AXI_DATA_W/8-1:0] w_next_strb;
  logic                    write_finish;

  assign cigar_pickable = cigar_write_valid && cigar_id_ready;
  assign cpl_pickable = cpl_write_valid && cpl_id_ready;
  assign aw_pick_cpl = cpl_pickable && (aw_cpl_first || !cigar_pickable);
  assign write_finish = write_busy && (aw_done || axi.awready) && (w_done || (axi.wready && !w_more));
  assign aw_load = (cigar_pickable || cpl_pickable) && (!write_busy || write_finish);
  assign cigar_write_ready = aw_load && !aw_pick_cpl;
  assign cpl_write_ready = aw_load && aw_pick_cpl;

  msw_dma_write_ids #(
      .SLOT_INDEX_W(SLOT_INDEX_W),
      .CPL_ENTRIES (CPL_ENTRIES)
  ) u_write_ids (
      .clk             (clk),
      .rst_n           (rst_n),
      .cigar_slot_valid(cigar_write_valid),
      .cigar_slot      (cigar_write_slot),
      .cigar_epoch     (cigar_write_epoch),
      .cigar_id_ready  (cigar_id_ready),
      .cigar_id        (cigar_id),
      .cpl_id_ready    (cpl_id_ready),
      .cpl_id          (cpl_id),
      .alloc_valid     (aw_load),
      .alloc_cpl       (aw_pick_cpl),
      .alloc_entry     (cpl_write_entry),
      .resp_valid      (axi.bvalid && axi.bready),
      .resp_id         (axi.bid),
      .resp_cpl        (b_cpl),
      .resp_slot       (b_slot),
      .resp_epoch      (b_epoch),
      .resp_entry      (b_entry),
      .busy            (write_ids_busy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_busy <= 1'b0;
      aw_done <= 1'b0;
      w_done <= 1'b0;
      w_more <= 1'b0;
      aw_cpl_first <= 1'b0;
    end else begin
      if (aw_load) begin
        write_busy <= 1'b1;
        aw_done <= 1'b0;
        w_done <= 1'b0;
        w_more <= !aw_pick_cpl && cigar_write_pair;
        aw_cpl_first <= !aw_pick_cpl;
      end else if (write_finish) begin
        write_busy <= 1'b0;
      end else begin
        if (axi.awvalid && axi.awready) aw_done <= 1'b1;
        if (axi.wvalid && axi.wready) begin
          if (w_more) w_more <= 1'b0;
          else w_done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      axi.awid    <= aw_pick_cpl ? cpl_id : cigar_id;
      axi.awaddr  <= aw_pick_cpl ? cpl_write_addr : cigar_write_addr;
      axi.awlen   <= 8'(!aw_pick_cpl && cigar_write_pair);
      axi.wdata   <= aw_pick_cpl ? cpl_write_data : cigar_write_data;
      axi.wstrb   <= aw_pick_cpl ? '1 : cigar_write_strb;
      w_next_data <= cigar_write_next_data;
      w_next_strb <= cigar_write_next_strb;
    end else if (axi.wvalid && axi.wready && w_more) begin
      axi.wdata <= w_next_data;
      axi.wstrb <= w_next_strb;
    end
  end

  assign axi.awvalid = write_busy && !aw_done;
  assign axi.wvalid = write_busy && !w_done;
  assign axi.wlast = !w_more;
  assign axi.awsize = SIZE_BEAT;
  assign axi.awburst = BURST_INCR;
  assign axi.awcache = CACHE_MODIFIABLE;
  assign axi.awprot = '0;
  assign axi.bready = rst_n;

  assign b_resp = (axi.bresp == AXI_RESP_EXOKAY) ? AXI_RESP_OKAY : axi.bresp;
  assign cigar_resp_valid = axi.bvalid && axi.bready && !b_cpl;
  assign cpl_resp_valid = axi.bvalid && axi.bready && b_cpl;

  // job failures, one per slot held until sent
  logic   [       SLOTS-1:0] fail_pending;
  logic   [             1:0] fail_code    [SLOTS];
  epoch_t                    fail_epoch   [SLOTS];
  logic   [SLOT_INDEX_W-1:0] fail_index;

  always_comb begin
    fail_index = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (fail_pending[s]) fail_index = SLOT_INDEX_W'(s);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_pending   <= '0;
      job.fail_valid <= 1'b0;
    end else begin
      job.fail_valid <= |fail_pending;
      if (|fail_pending) fail_pending[fail_index] <= 1'b0;
      if (cigar_fail_valid) begin
        fail_pending[cigar_fail_slot] <= 1'b1;
        fail_code[cigar_fail_slot] <= cigar_fail_resp;
        fail_epoch[cigar_fail_slot] <= cigar_fail_epoch;
      end
      if (fetch_fail_valid) begin
        fail_pending[fetch_fail_slot] <= 1'b1;
        fail_code[fetch_fail_slot] <= fetch_fail_resp;
        fail_epoch[fetch_fail_slot] <= fetch_fail_epoch;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (halt[s] || (start && job.fetch_slot == SLOT_W'(s))) fail_pending[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    job.fail_slot  <= SLOT_W'(fail_index);
    job.fail_epoch <= fail_epoch[fail_index];
    job.fail_resp  <= fail_code[fail_index];
  end

  // error events, one a cycle, the fourth a stop that left transfers open
  localparam int EVENT_SOURCES = 4;
  logic      [EVENT_SOURCES-1:0] event_pending;
  ras_kind_e                     event_kind       [EVENT_SOURCES];
  logic      [             15:0] event_info       [EVENT_SOURCES];
  logic      [EVENT_SOURCES-1:0] event_new;
  ras_kind_e                     event_new_kind   [EVENT_SOURCES];
  logic      [             15:0] event_new_info   [EVENT_SOURCES];
  logic      [EVENT_SOURCES-1:0] event_first;
  ras_kind_e                     event_first_kind;
  logic      [             15:0] event_first_info;

  function automatic ras_kind_e response_kind(input logic [1:0] resp);
    return (resp == AXI_RESP_DECERR) ? RAS_DMA_DECERR : RAS_DMA_SLVERR;
  endfunction

  assign event_new[0] = desc_error_event;
  assign event_new_kind[0] = response_kind(sts.dq_error_resp);
  assign event_new_info[0] = sts.dq_error_index;
  assign event_new[1] = beat_valid && beat_pop && (beat_resp != AXI_RESP_OKAY) && beat_tag[TAG_W-1];
  assign event_new_kind[1] = response_kind(beat_resp);
  assign event_new_info[1] = 16'(beat_tag[EPOCH_W+:SLOT_INDEX_W]);
  assign event_new[2] = axi.bvalid && axi.bready && (b_resp != AXI_RESP_OKAY);
  assign event_new_kind[2] = response_kind(b_resp);
  assign event_new_info[2] = b_cpl ? {2'b10, 14'(b_entry)} : 16'({2'b00, b_slot, b_epoch});

  assign event_new[3] = job.stop_done && job.stop_open;
  assign event_new_kind[3] = RAS_WATCHDOG;
  assign event_new_info[3] = 16'(job.stop_slot);

  always_comb begin
    event_first = '0;
    event_first_kind = event_kind[0];
    event_first_info = event_info[0];
    for (int k = EVENT_SOURCES - 1; k >= 0; k--) begin
      if (event_pending[k]) begin
        event_first = '0;
        event_first[k] = 1'b1;
        event_first_kind = event_kind[k];
        event_first_info = event_info[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_pending <= '0;
      ras <= '0;
    end else begin
      ras.valid <= |event_pending;
      ras.kind <= event_first_kind;
      ras.source <= RAS_SRC_DMA;
      ras.core <= CORE_ID_W'(event_first_info);
      ras.info <= event_first_info;
      event_pending <= (event_pending & ~event_first) | event_new;
      for (int k = 0; k < EVENT_SOURCES; k++) begin
        if (event_new[k]) begin
          event_kind[k] <= event_new_kind[k];
          event_info[k] <= event_new_info[k];
        end
      end
    end
  end

  assign sts.busy = (|read_ids_busy) || write_ids_busy || (|fetch_busy) || (|cigar_busy)
      || cpl_busy || desc_req_valid || axi.arvalid || write_busy;

endmodule
