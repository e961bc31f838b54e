module msw_pass_read
  import msw_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
           msw_sbuf_rd_if.server source,
           msw_sbuf_rd_if.server load,
           msw_sbuf_rd_if.client sbuf_rd,
    output logic                 tag_valid,
    output logic                 read_hold
);

  logic             tag_in_ready;
  logic             tag_head;
  logic       [3:0] tag_level;
  sbuf_addr_t       read_hold_addr;
  logic             read_pending;
  logic             read_waiting;
  logic             read_waiting_load;
  logic             pick_load;

  // a request left waiting keeps its requester, so the address never changes under it
  assign pick_load = read_waiting ? read_waiting_load : !source.req_valid;
  assign read_pending = tag_in_ready && !read_hold &&
      (pick_load ? load.req_valid : source.req_valid);
  assign sbuf_rd.req_valid = read_hold || read_pending;
  assign sbuf_rd.req_addr = read_hold ? read_hold_addr : (pick_load ? load.req_addr : source.req_addr);
  assign source.req_ready = tag_in_ready && sbuf_rd.req_ready && !read_hold && !pick_load;
  assign load.req_ready = tag_in_ready && sbuf_rd.req_ready && !read_hold && pick_load;
  assign sbuf_rd.rsp_ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_waiting <= 1'b0;
    end else begin
      read_waiting      <= read_pending && !sbuf_rd.req_ready;
      read_waiting_load <= pick_load;
    end
  end

  // a read offered when the job stops is kept until taken, its data then dropped
  always_ff @(posedge clk) begin
    if (!rst_n) read_hold <= 1'b0;
    else if (read_hold && sbuf_rd.req_ready) read_hold <= 1'b0;
    else if (clear && read_pending && !sbuf_rd.req_ready) read_hold <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (clear && read_pending && !read_hold) read_hold_addr <= sbuf_rd.req_addr;
  end

  // requester tags
  msw_fifo #(
      .WIDTH(1),
      .DEPTH(8)
  ) u_read_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sbuf_rd.req_valid && sbuf_rd.req_ready),
      .in_ready (tag_in_ready),
      .in_data  (read_hold || pick_load),
      .out_valid(tag_valid),
      .out_ready(sbuf_rd.rsp_valid),
      .out_data (tag_head),
      .level    (tag_level)
  );

  // every read open or held at an abort is stale, and responses come back in order, so the
  // next stale_reads responses are dropped whatever jobs start in the meantime
  logic [3:0] stale_reads;
  logic [3:0] reads_after;
  logic       hold_after;

  assign reads_after = tag_level + 4'(sbuf_rd.req_valid && sbuf_rd.req_ready) -
      4'(sbuf_rd.rsp_valid && tag_valid);
  assign hold_after = (read_hold && !sbuf_rd.req_ready) || (clear && read_pending && !sbuf_rd.req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) stale_reads <= '0;
    else if (clear) stale_reads <= reads_after + 4'(hold_after);
    else if (sbuf_rd.rsp_valid && tag_valid && stale_reads != '0) stale_reads <= stale_reads - 1'b1;
  end

  // responses to their requesters
  assign source.rsp_valid  = sbuf_rd.rsp_valid && tag_valid && (stale_reads == '0) && !tag_head;
  assign load.rsp_valid    = sbuf_rd.rsp_valid && tag_valid && (stale_reads == '0) && tag_head;
  assign source.rsp_data   = sbuf_rd.rsp_data;
  assign source.rsp_poison = sbuf_rd.rsp_poison;
  assign load.rsp_data     = sbuf_rd.rsp_data;
  assign load.rsp_poison   = sbuf_rd.rsp_poison;

endmodule
