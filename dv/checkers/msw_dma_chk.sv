module msw_dma_chk
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic                  rvalid,
    input logic                  rready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic                  rlast,
    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] bid,

    // read return queue
    input logic [                      1:0] beat_level,
    input logic [             AXI_ID_W-1:0] beat_id,
    input logic [AXI_READS_OUTSTANDING-1:0] read_ids_busy,

    // descriptor queue
    input logic       desc_push,
    input logic       desc_push_ready,
    input logic [4:0] desc_level,
    input logic [4:0] desc_expected,

    // sequence writes into the buffer
    input logic       fetch_word_push,
    input logic       fetch_word_ready,
    input logic       fetch_tag_ready,
    input logic       fetch_ack,
    input logic       fetch_ack_valid,
    input logic [4:0] fetch_ack_level,
    input logic [1:0] fetch_write_level,
    input logic [4:0] fetch_pending    [NUM_CORES],

    // slices of jobs with Z above 0
    input logic                 fetch_beat_cut,
    input logic                 fetch_flush_push,
    input logic                 fetch_issue,
    input logic [          4:0] fetch_issue_index,
    input logic [NUM_CORES-1:0] fetch_query_cut,
    input logic [NUM_CORES-1:0] fetch_error_held,
    input logic [NUM_CORES-1:0] fetch_run_final,
    input logic [NUM_CORES-1:0] fetch_slice_over,
    input logic [NUM_CORES-1:0] fetch_next_over,
    input logic [NUM_CORES-1:0] fetch_active,
    input logic [NUM_CORES-1:0] fetch_zdrop_job,
    input logic [NUM_CORES-1:0] fetch_settle,
    input logic [         15:0] fetch_next_slice [NUM_CORES],
    input logic [         16:0] fetch_run_known  [NUM_CORES],

    // staging ring reads
    input logic       cigar_req_valid,
    input logic       cigar_req_ready,
    input logic       cigar_rsp_valid,
    input logic       cigar_rsp_ready,
    input logic       cigar_tag_valid,
    input logic [3:0] cigar_tag_level
);

  localparam int IDS = 1 << AXI_ID_W;

  int read_open  [IDS];
  int write_open [IDS];
  int reads_open;

  // reads and writes may share an id, and the bursts of one id come back in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= 0;
      for (int id = 0; id < IDS; id++) begin
        read_open[id]  <= 0;
        write_open[id] <= 0;
      end
    end else begin
      reads_open <= reads_open + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      for (int id = 0; id < IDS; id++) begin
        read_open[id] <= read_open[id] + int'(arvalid && arready && arid == AXI_ID_W'(id))
            - int'(rvalid && rready && rlast && rid == AXI_ID_W'(id));
      end
      for (int id = 0; id < IDS; id++) begin
        write_open[id] <= write_open[id] + int'(awvalid && awready && awid == AXI_ID_W'(id))
            - int'(bvalid && bready && bid == AXI_ID_W'(id));
      end
    end
  end

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) (arvalid && !arready) |=> arvalid && $stable(
      {arid, araddr, arlen}
  ))
  else $error("%m: read address changed before it was taken");

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) (awvalid && !awready) |=> awvalid && $stable(
      {awid, awaddr}
  ))
  else $error("%m: write address changed before it was taken");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) (wvalid && !wready) |=> wvalid)
  else $error("%m: write data dropped before it was taken");

  quiet_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !arvalid && !awvalid && !wvalid
      && !rready && !bready)
  else $error("%m: channel active in reset");

  read_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> (13'(araddr[11:0]) + ((13'(arlen) + 13'd1) << 5)) <= 13'd4096)
  else $error("%m: read burst crosses a 4 KiB boundary");

  reads_limited :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arvalid && arready) |-> reads_open < AXI_READS_OUTSTANDING)
  else $error("%m: more than %0d reads outstanding", AXI_READS_OUTSTANDING);

  return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) (rvalid && rready) |-> read_open[rid] > 0)
  else $error("%m: read data on id %0d with no burst open", rid);

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) (bvalid && bready) |-> write_open[bid] > 0)
  else $error("%m: write response on id %0d with no write open", bid);

  r_queue_open :
  assert property (@(posedge clk) disable iff (!rst_n) (beat_level != '0) |-> read_ids_busy[beat_id])
  else $error("%m: queued read beat on id %0d with no burst open", beat_id);

  // descriptor bursts reserve their queue entries
  desc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!desc_push || desc_push_ready) && (32'(desc_level) + 32'(desc_expected) <= 16))
  else $error("%m: descriptor queue overrun");

  // every buffer write has its ack entry
  fetch_word_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_word_push |-> fetch_word_ready && fetch_tag_ready)
  else $error("%m: sequence word pushed into a full queue");

  int fetch_pending_sum;

  always_comb begin
    fetch_pending_sum = 0;
    for (int s = 0; s < NUM_CORES; s++) fetch_pending_sum += int'(fetch_pending[s]);
  end

  fetch_ack_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) (!fetch_ack || fetch_ack_valid)
      && (int'(fetch_ack_level) == fetch_pending_sum)
      && (fetch_write_level <= fetch_ack_level))
  else $error("%m: sequence write ack queue out of step");

  // a slice after the last pass is neither requested nor written
  cut_slice_unread :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_issue && fetch_issue_index[0]
      |-> !fetch_query_cut[fetch_issue_index[4:1]])
  else $error("%m: burst requested for a slice after the last pass");

  cut_slice_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_beat_cut |-> !fetch_word_push || fetch_flush_push)
  else $error("%m: beat of a slice after the last pass written");

  // the passes known are control state, set by reset before any job
  run_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fetch_zdrop_job, fetch_run_final, fetch_error_held}
  ))
  else $error("%m: passes known to run are unknown");

  // the slice count's comparisons are kept in flops
  for (genvar s = 0; s < NUM_CORES; s++) begin : gen_slot
    slice_compare_kept :
    assert property (@(posedge clk) disable iff (!rst_n) fetch_active[s]
        |-> (fetch_slice_over[s] == (17'(fetch_next_slice[s]) > fetch_run_known[s]))
        && (fetch_next_over[s] == (17'(fetch_next_slice[s]) >= fetch_run_known[s])))
    else $error("%m: slice count comparison of slot %0d out of step", s);
  end

  // a slot that waits to commit requests no burst from the cycle after its settle on
  logic [NUM_CORES-1:0] settle_before;

  always_ff @(posedge clk) begin
    if (!rst_n) settle_before <= '0;
    else settle_before <= fetch_settle;
  end

  settle_unissued :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_issue
      |-> !(settle_before[fetch_issue_index[4:1]] && fetch_settle[fetch_issue_index[4:1]]))
  else $error("%m: burst requested for a slot that waits to commit");

  cov_error_dropped :
  cover property (@(posedge clk) rst_n && |(fetch_error_held & fetch_run_final & fetch_slice_over));

  cov_error_released :
  cover property (@(posedge clk) rst_n && |(fetch_error_held & ~fetch_slice_over));

  // every staging read has its tag
  int cigar_reads_open;

  always_ff @(posedge clk) begin
    if (!rst_n) cigar_reads_open <= 0;
    else
      cigar_reads_open <= cigar_reads_open + int'(cigar_req_valid && cigar_req_ready)
                                                - int'(cigar_rsp_valid && cigar_rsp_ready);
  end

  cigar_tag_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) (!cigar_rsp_valid || cigar_tag_valid)
      && (int'(cigar_tag_level) == cigar_reads_open + int'(cigar_req_valid)))
  else $error("%m: staging read tag queue out of step");

endmodule

bind msw_dma msw_dma_chk #(
    .NUM_CORES(NUM_CORES)
) u_dma_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid   (axi.arid),
    .araddr (axi.araddr),
    .arlen  (axi.arlen),
    .rvalid (axi.rvalid),
    .rready (axi.rready),
    .rid    (axi.rid),
    .rlast  (axi.rlast),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid   (axi.awid),
    .awaddr (axi.awaddr),
    .wvalid (axi.wvalid),
    .wready (axi.wready),
    .bvalid (axi.bvalid),
    .bready (axi.bready),
    .bid    (axi.bid),

    .beat_level   (beat_level),
    .beat_id      (beat_id),
    .read_ids_busy(read_ids_busy),

    .desc_push      (u_desc.push),
    .desc_push_ready(u_desc.push_ready),
    .desc_level     (u_desc.level),
    .desc_expected  (u_desc.expected),

    .fetch_word_push  (u_fetch.word_push),
    .fetch_word_ready (u_fetch.word_ready),
    .fetch_tag_ready  (u_fetch.tag_ready),
    .fetch_ack        (sbuf_wr.ack),
    .fetch_ack_valid  (u_fetch.ack_valid),
    .fetch_ack_level  (u_fetch.ack_level),
    .fetch_write_level(u_fetch.write_level),
    .fetch_pending    (u_fetch.pending),

    .fetch_beat_cut   (u_fetch.beat_cut),
    .fetch_flush_push (u_fetch.flush_push),
    .fetch_issue      (u_fetch.issue),
    .fetch_issue_index(5'(u_fetch.issue_index)),
    .fetch_query_cut  (u_fetch.query_cut),
    .fetch_error_held (u_fetch.error_held),
    .fetch_run_final  (u_fetch.run_final),
    .fetch_slice_over (u_fetch.slice_over),
    .fetch_next_over  (u_fetch.next_over),
    .fetch_active     (u_fetch.active),
    .fetch_zdrop_job  (u_fetch.zdrop_job),
    .fetch_settle     (settle),
    .fetch_next_slice (u_fetch.next_slice),
    .fetch_run_known  (u_fetch.run_known),

    .cigar_req_valid(sbuf_rd.req_valid),
    .cigar_req_ready(sbuf_rd.req_ready),
    .cigar_rsp_valid(sbuf_rd.rsp_valid),
    .cigar_rsp_ready(sbuf_rd.rsp_ready),
    .cigar_tag_valid(u_cigar.tag_valid),
    .cigar_tag_level(u_cigar.tag_level)
);
