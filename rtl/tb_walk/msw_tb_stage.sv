module msw_tb_stage
  import msw_pkg::*;
  import msw_trace_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,
    input  sbuf_addr_t                               ring_base,
    input  logic                 [  SBUF_ADDR_W-1:0] ring_words,
    input  logic                                     load,
    input  logic                 [CIGAR_COUNT_W-1:0] load_count,
    input  run_op_e                                  load_op,
    input  logic                 [    RUN_LEN_W-1:0] load_len,
    input  logic                                     op_valid,
    input  run_op_e                                  op,
    input  logic                 [    RUN_LEN_W-1:0] op_len,
    input  logic                                     word_valid,
    input  cigar_word_t                              word,
    input  logic                                     close,
    input  logic                                     stop,
    output logic                                     ready,
    output logic                                     idle,
    output logic                                     settled,
    output run_op_e                                  run_op,
    output logic                 [    RUN_LEN_W-1:0] run_len,
    output logic                 [CIGAR_COUNT_W-1:0] count,
    output logic                 [CIGAR_COUNT_W-1:0] staged,
    input  logic                 [CIGAR_COUNT_W-1:0] drained,
           msw_sbuf_wr_if.client                     sbuf_wr
);

  localparam int FIFO_DEPTH = 4;
  localparam int LEVEL_W = $clog2(FIFO_DEPTH + 1);

  // ring position of the next word, reduced after a load
  logic        [  SBUF_ADDR_W-1:0] ring_pos;
  logic                            reducing;
  logic        [CIGAR_COUNT_W-1:0] written;

  // open run and word queue
  logic                            push;
  cigar_word_t                     push_word;
  logic                            fifo_in_ready;
  logic                            fifo_out_valid;
  logic                            fifo_out_ready;
  cigar_word_t                     fifo_out_word;
  logic        [      LEVEL_W-1:0] fifo_level;

  always_comb begin
    push = 1'b0;
    push_word = '{len: 28'(run_len), op: run_to_cigar(run_op)};
    if (word_valid) begin
      push = 1'b1;
      push_word = word;
    end else if (close) begin
      push = (run_op != RUN_NONE);
    end else if (op_valid && op != run_op) begin
      push = (run_op != RUN_NONE);
    end
  end

  assign ready = fifo_in_ready && !reducing;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      run_op  <= RUN_NONE;
      run_len <= '0;
    end else if (load) begin
      run_op  <= load_op;
      run_len <= load_len;
    end else if (close) begin
      run_op  <= RUN_NONE;
      run_len <= '0;
    end else if (op_valid) begin
      if (op == run_op) begin
        run_len <= run_len + op_len;
      end else begin
        run_op  <= op;
        run_len <= op_len;
      end
    end
  end

  msw_fifo #(
      .WIDTH($bits(cigar_word_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (push_word),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_word),
      .level    (fifo_level)
  );

  // staging writes, one lane each, while the ring has room
  logic [CIGAR_COUNT_W-1:0] in_ring;
  logic [CIGAR_COUNT_W+2:0] ring_capacity;
  logic                     room;

  assign in_ring = written - drained;
  assign ring_capacity = (CIGAR_COUNT_W + 3)'(ring_words) << 3;
  assign room = (CIGAR_COUNT_W + 3)'(in_ring) < ring_capacity;

  // a request once shown is held until taken, a stop only keeps new ones back
  logic held;

  assign sbuf_wr.req_valid = fifo_out_valid && (held || (room && !reducing && !stop));
  assign sbuf_wr.req_addr = ring_base + ring_pos;
  assign sbuf_wr.req_data = {SBUF_LANES{fifo_out_word}};
  assign sbuf_wr.req_lanes = sbuf_lanes_t'(1) << written[2:0];
  assign sbuf_wr.req_spill = 1'b0;
  assign fifo_out_ready = sbuf_wr.req_valid && sbuf_wr.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      written  <= '0;
      staged   <= '0;
      ring_pos <= '0;
      reducing <= 1'b0;
    end else if (load) begin
      written  <= load_count;
      staged   <= load_count;
      ring_pos <= SBUF_ADDR_W'(load_count >> 3);
      reducing <= 1'b1;
    end else begin
      if (reducing) begin
        if (ring_pos >= ring_words) ring_pos <= ring_pos - ring_words;
        else reducing <= 1'b0;
      end
      if (fifo_out_ready) begin
        written <= written + 1'b1;
        if (written[2:0] == 3'd7)
          ring_pos <= (ring_pos + 1'b1 == ring_words) ? '0 : ring_pos + 1'b1;
      end
      if (sbuf_wr.ack) staged <= staged + 1'b1;
    end
  end

  assign count = written + CIGAR_COUNT_W'(fifo_level) + CIGAR_COUNT_W'(run_op != RUN_NONE);
  always_ff @(posedge clk) begin
    if (!rst_n || clear) held <= 1'b0;
    else held <= sbuf_wr.req_valid && !sbuf_wr.req_ready;
  end

  assign settled = (staged == written) && !held;
  assign idle = !fifo_out_valid && settled && !reducing;

endmodule
