module msw_sbuf_chk #(
    parameter int CLIENTS = 17,
    parameter int QUEUE_DEPTH = 2,
    parameter int RETURN_DEPTH = 4,
    parameter int ENTRY_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [CLIENTS-1:0] rd_req_valid,
    input logic [CLIENTS-1:0] rd_req_ready,
    input logic [CLIENTS-1:0] rd_rsp_valid,
    input logic [CLIENTS-1:0] rd_rsp_ready,
    input logic [CLIENTS-1:0] wr_req_valid,
    input logic [CLIENTS-1:0] wr_req_ready,
    input logic [CLIENTS-1:0] wr_ack,
    input logic [CLIENTS-1:0] rsp_push,
    input logic [CLIENTS-1:0] rsp_space,

    input logic [CLIENTS-1:0][ $clog2(QUEUE_DEPTH+1)-1:0] rd_level,
    input logic [CLIENTS-1:0][ $clog2(QUEUE_DEPTH+1)-1:0] wr_level,
    input logic [CLIENTS-1:0][$clog2(RETURN_DEPTH+1)-1:0] rsp_level,
    input logic [CLIENTS-1:0][               ENTRY_W-1:0] wr_data_in,
    input logic [CLIENTS-1:0][               ENTRY_W-1:0] wr_data_out
);



  for (genvar c = 0; c < CLIENTS; c++) begin : gen_client
    int reads_open;
    int writes_open;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reads_open  <= 0;
        writes_open <= 0;
      end else begin
        reads_open <= reads_open + int'(rd_req_valid[c] && rd_req_ready[c])
                                 - int'(rd_rsp_valid[c] && rd_rsp_ready[c]);
        writes_open <= writes_open + int'(wr_req_valid[c] && wr_req_ready[c]) - int'(wr_ack[c]);
      end
    end

    closed_in_reset :
    assert property (@(posedge clk) (!rst_n ##1 !rst_n)
        |-> !rd_req_ready[c] && !wr_req_ready[c] && !rd_rsp_valid[c] && !wr_ack[c])
    else $error("%m: client %0d port open in reset", c);

    return_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_push[c] |-> rsp_space[c])
    else $error("%m: client %0d return queue overrun", c);

    return_after_request :
    assert property (@(posedge clk) disable iff (!rst_n) !rd_rsp_valid[c] || reads_open > 0)
    else $error("%m: client %0d return without a read", c);

    // the DMA waits for return space, a core takes every return at once
    if (c == CLIENTS - 1) begin : gen_reserved
      reads_within_return_space :
      assert property (@(posedge clk) disable iff (!rst_n) reads_open <= RETURN_DEPTH)
      else $error("%m: client %0d has %0d reads open", c, reads_open);
    end else begin : gen_unreserved
      return_taken_when_offered :
      assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid[c] |-> rd_rsp_ready[c])
      else $error("%m: core %0d left a return waiting", c);
    end

    // queued requests and returns are covered by the open counts
    queues_within_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        (int'(rd_level[c]) + int'(rsp_level[c]) <= reads_open)
        && (int'(wr_level[c]) <= writes_open))
    else $error("%m: client %0d queue holds more than its open requests", c);

    // the data entries hold the writes of the queue, in its order
    data_entries_follow_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
        (int'(wr_data_in[c]) - int'(wr_data_out[c]) + QUEUE_DEPTH) % QUEUE_DEPTH
        == int'(wr_level[c]) % QUEUE_DEPTH)
    else $error("%m: client %0d data entries out of step with its write queue", c);

    ack_after_write :
    assert property (@(posedge clk) disable iff (!rst_n) wr_ack[c] |-> writes_open > 0)
    else $error("%m: client %0d ack without a write", c);
  end

endmodule

bind msw_sbuf msw_sbuf_chk #(
    .CLIENTS(NUM_CORES + 1),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .RETURN_DEPTH(RETURN_DEPTH)
) u_sbuf_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_rsp_valid(rd_rsp_valid),
    .rd_rsp_ready(rd_rsp_ready),
    .wr_req_valid(wr_req_valid),
    .wr_req_ready(wr_req_ready),
    .wr_ack      (wr_ack),
    .rsp_push    (rsp_push),
    .rsp_space   (rsp_space),
    .rd_level    (rd_level),
    .wr_level    (wr_level),
    .rsp_level   (rsp_level),
    .wr_data_in  (wr_data_in),
    .wr_data_out (wr_data_out)
);
