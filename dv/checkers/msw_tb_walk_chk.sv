module msw_tb_walk_chk
  import msw_pkg::*;
#(
    parameter int BUFFERS = 4,
    parameter int BLOCK_W = 11
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          ccw_valid,
    input logic                                          ccw_ready,
    input flit_hdr_t                                     ccw_hdr,
    input logic        [FLIT_PAYLOAD_W-1:0]              ccw_payload,
    input logic                                          wr_valid,
    input logic                                          wr_ready,
    input sbuf_addr_t                                    wr_addr,
    input sbuf_data_t                                    wr_data,
    input sbuf_lanes_t                                   wr_lanes,
    input logic                                          evt_valid,
    input core_evt_t                                     evt,
    input logic        [              15:0]              staged,
    input logic        [              15:0]              written,
    input logic        [       BUFFERS-1:0]              buffer_used,
    input logic        [       BUFFERS-1:0][BLOCK_W-1:0] buffer_block,
    input logic                                          op_valid,
    input logic                                          walking
);

  msw_handshake_chk #(
      .WIDTH($bits(flit_hdr_t) + FLIT_PAYLOAD_W)
  ) u_ccw_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ccw_valid),
      .ready  (ccw_ready),
      .payload({ccw_hdr, ccw_payload})
  );

  msw_handshake_chk #(
      .WIDTH(SBUF_ADDR_W + SBUF_WORD_W + SBUF_LANES)
  ) u_stage_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wr_valid),
      .ready  (wr_ready),
      .payload({wr_addr, wr_data, wr_lanes})
  );

  handoff_on_ccw :
  assert property (@(posedge clk) disable iff (!rst_n)
      ccw_valid |-> ccw_hdr.ftype == FLIT_WALK_START || ccw_hdr.ftype == FLIT_HANDOFF)
  else $error("%m: walker sent flit type %0d", ccw_hdr.ftype);

  one_lane_a_word :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> $onehot(wr_lanes))
  else $error("%m: staging write of lanes %b", wr_lanes);

  acks_follow_writes :
  assert property (@(posedge clk) disable iff (!rst_n) 16'(written - staged) <= 16'd64)
  else $error("%m: %0d words acknowledged of %0d written", staged, written);

  walk_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> evt.kind == CORE_EVT_WALK_DONE || (evt.kind == CORE_EVT_ERROR && evt.poisoned))
  else $error("%m: walker event kind %0d", evt.kind);

  moves_while_walking :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> walking)
  else $error("%m: move outside a walk");

  for (genvar a = 0; a < BUFFERS; a++) begin : gen_buffer
    for (genvar b = a + 1; b < BUFFERS; b++) begin : gen_other
      block_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          (buffer_used[a] && buffer_used[b]) |-> buffer_block[a] != buffer_block[b])
      else $error("%m: block %0d held twice", buffer_block[a]);
    end
  end

endmodule

bind msw_tb_walk msw_tb_walk_chk #(
    .BUFFERS(4),
    .BLOCK_W(msw_trace_pkg::BLOCK_INDEX_W)
) u_tb_walk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ccw_valid(ccw_tx.valid),
    .ccw_ready(ccw_tx.ready),
    .ccw_hdr(ccw_tx.hdr),
    .ccw_payload(ccw_tx.payload),
    .wr_valid(sbuf_wr.req_valid),
    .wr_ready(sbuf_wr.req_ready),
    .wr_addr(sbuf_wr.req_addr),
    .wr_data(sbuf_wr.req_data),
    .wr_lanes(sbuf_wr.req_lanes),
    .evt_valid(evt_valid),
    .evt(evt),
    .staged(u_stage.staged),
    .written(u_stage.written),
    .buffer_used({
      u_fetch.buf_state[3] != 0,
      u_fetch.buf_state[2] != 0,
      u_fetch.buf_state[1] != 0,
      u_fetch.buf_state[0] != 0
    }),
    .buffer_block(u_fetch.buf_block),
    .op_valid(u_path.op_valid),
    .walking(u_path.phase == 2'd2)
);
