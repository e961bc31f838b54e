module msw_sbuf
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input logic clk,
    input logic rst_n,

    msw_sbuf_rd_if.server core_rd[NUM_CORES],
    msw_sbuf_wr_if.server core_wr[NUM_CORES],
    msw_sbuf_rd_if.server dma_rd,
    msw_sbuf_wr_if.server dma_wr,

    input logic  slot_clear_valid,
    input slot_t slot_clear,

    output spill_count_t spill_commit[NUM_CORES],
    output ras_evt_t     ras
);

  localparam int CLIENTS = NUM_CORES + 1;
  localparam int CLIENT_W = $clog2(CLIENTS);
  localparam int DMA_CLIENT = NUM_CORES;
  localparam int BANK_W = $clog2(SBUF_BANKS);
  localparam int SLOT_SHIFT = SBUF_ADDR_W - $clog2(NUM_CORES);
  localparam int QUEUE_DEPTH = 2;
  localparam int RETURN_DEPTH = 4;
  localparam int CREDIT_W = $clog2(RETURN_DEPTH + 1);
  localparam int WR_FIELDS_W = SBUF_ADDR_W + SBUF_LANES + 1;
  localparam int ENTRY_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int RSP_PAYLOAD_W = SBUF_WORD_W + SBUF_LANES;
  localparam int ROW_W = $clog2(SBUF_BANK_DEPTH);
  // client ports as flat arrays
  logic        [CLIENTS-1:0] rd_req_valid;
  logic        [CLIENTS-1:0] rd_req_ready;
  sbuf_addr_t  [CLIENTS-1:0] rd_req_addr;
  logic        [CLIENTS-1:0] rd_rsp_valid;
  // the cores' bits are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [CLIENTS-1:0] rd_rsp_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  sbuf_data_t  [CLIENTS-1:0] rd_rsp_data;
  sbuf_lanes_t [CLIENTS-1:0] rd_rsp_poison;
  logic        [CLIENTS-1:0] wr_req_valid;
  logic        [CLIENTS-1:0] wr_req_ready;
  sbuf_addr_t  [CLIENTS-1:0] wr_req_addr;
  sbuf_data_t  [CLIENTS-1:0] wr_req_data;
  sbuf_lanes_t [CLIENTS-1:0] wr_req_lanes;
  logic        [CLIENTS-1:0] wr_req_spill;
  logic        [CLIENTS-1:0] wr_ack;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core_port
    assign rd_req_valid[c] = core_rd[c].req_valid;
    assign rd_req_addr[c] = core_rd[c].req_addr;
    assign core_rd[c].req_ready = rd_req_ready[c];
    assign core_rd[c].rsp_valid = rd_rsp_valid[c];
    assign core_rd[c].rsp_data = rd_rsp_data[c];
    assign core_rd[c].rsp_poison = rd_rsp_poison[c];
    assign rd_rsp_ready[c] = core_rd[c].rsp_ready;

    assign wr_req_valid[c] = core_wr[c].req_valid;
    assign wr_req_addr[c] = core_wr[c].req_addr;
    assign wr_req_data[c] = core_wr[c].req_data;
    assign wr_req_lanes[c] = core_wr[c].req_lanes;
    assign wr_req_spill[c] = core_wr[c].req_spill;
    assign core_wr[c].req_ready = wr_req_ready[c];
    assign core_wr[c].ack = wr_ack[c];
  end

  assign rd_req_valid[DMA_CLIENT] = dma_rd.req_valid;
  assign rd_req_addr[DMA_CLIENT] = dma_rd.req_addr;
  assign dma_rd.req_ready = rd_req_ready[DMA_CLIENT];
  assign dma_rd.rsp_valid = rd_rsp_valid[DMA_CLIENT];
  assign dma_rd.rsp_data = rd_rsp_data[DMA_CLIENT];
  assign dma_rd.rsp_poison = rd_rsp_poison[DMA_CLIENT];
  assign rd_rsp_ready[DMA_CLIENT] = dma_rd.rsp_ready;

  assign wr_req_valid[DMA_CLIENT] = dma_wr.req_valid;
  assign wr_req_addr[DMA_CLIENT] = dma_wr.req_addr;
  assign wr_req_data[DMA_CLIENT] = dma_wr.req_data;
  assign wr_req_lanes[DMA_CLIENT] = dma_wr.req_lanes;
  assign wr_req_spill[DMA_CLIENT] = dma_wr.req_spill;
  assign dma_wr.req_ready = wr_req_ready[DMA_CLIENT];
  assign dma_wr.ack = wr_ack[DMA_CLIENT];

  // request queues
  logic        [CLIENTS-1:0]                            rd_head_valid;
  logic        [CLIENTS-1:0]                            rd_head_pop;
  sbuf_addr_t  [CLIENTS-1:0]                            rd_head_addr;
  logic        [CLIENTS-1:0]                            rd_queue_ready;
  logic        [CLIENTS-1:0]                            wr_queue_ready;
  logic        [CLIENTS-1:0]                            wr_head_valid;
  logic        [CLIENTS-1:0]                            wr_head_pop;
  sbuf_addr_t  [CLIENTS-1:0]                            wr_head_addr;
  sbuf_data_t  [CLIENTS-1:0]                            wr_held_data;
  sbuf_lanes_t [CLIENTS-1:0]                            wr_head_lanes;
  logic        [CLIENTS-1:0]                            wr_head_spill;
  logic        [CLIENTS-1:0]                            rsp_push;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [CLIENTS-1:0]                            rsp_space;
  logic        [CLIENTS-1:0][$clog2(QUEUE_DEPTH+1)-1:0] rd_level;
  logic        [CLIENTS-1:0][$clog2(QUEUE_DEPTH+1)-1:0] wr_level;
  logic        [CLIENTS-1:0][             CREDIT_W-1:0] rsp_level;
  logic        [CLIENTS-1:0][              ENTRY_W-1:0] wr_data_in;
  logic        [CLIENTS-1:0][              ENTRY_W-1:0] wr_data_out;
  /* verilator lint_on UNUSEDSIGNAL */
  sbuf_data_t  [CLIENTS-1:0]                            rsp_push_data;
  sbuf_lanes_t [CLIENTS-1:0]                            rsp_push_poison;

  for (genvar c = 0; c < CLIENTS; c++) begin : gen_client
    assign wr_req_ready[c] = wr_queue_ready[c];

    msw_fifo #(
        .WIDTH(SBUF_ADDR_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_rd_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rd_req_valid[c] && rd_req_ready[c]),
        .in_ready (rd_queue_ready[c]),
        .in_data  (rd_req_addr[c]),
        .out_valid(rd_head_valid[c]),
        .out_ready(rd_head_pop[c]),
        .out_data (rd_head_addr[c]),
        .level    (rd_level[c])
    );

    msw_fifo #(
        .WIDTH(WR_FIELDS_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_wr_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (wr_req_valid[c] && wr_req_ready[c]),
        .in_ready (wr_queue_ready[c]),
        .in_data  ({wr_req_addr[c], wr_req_lanes[c], wr_req_spill[c]}),
        .out_valid(wr_head_valid[c]),
        .out_ready(wr_head_pop[c]),
        .out_data ({wr_head_addr[c], wr_head_lanes[c], wr_head_spill[c]}),
        .level    (wr_level[c])
    );

    // Write data waits in entries beside the queue, taken in the same order. An
    // entry is reused only from the cycle after its write was granted, and in
    // that cycle the bank reads the data from it.
    sbuf_data_t               wr_entries [QUEUE_DEPTH];
    logic       [ENTRY_W-1:0] entry_in;
    logic       [ENTRY_W-1:0] entry_out;
    logic       [ENTRY_W-1:0] entry_held;

    // The free entry loads whenever the queue is ready, so the port's valid
    // drives only the pointers and not the enables of 256 flops.
    always_ff @(posedge clk) begin
      if (wr_req_ready[c]) wr_entries[entry_in] <= wr_req_data[c];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_in   <= '0;
        entry_out  <= '0;
        entry_held <= '0;
      end else begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          entry_in <= (entry_in == ENTRY_W'(QUEUE_DEPTH - 1)) ? '0 : entry_in + 1'b1;
        end
        if (wr_head_valid[c] && wr_head_pop[c]) begin
          entry_out  <= (entry_out == ENTRY_W'(QUEUE_DEPTH - 1)) ? '0 : entry_out + 1'b1;
          entry_held <= entry_out;
        end
      end
    end

    assign wr_held_data[c] = wr_entries[entry_held];
    assign wr_data_in[c]   = entry_in;
    assign wr_data_out[c]  = entry_out;

    if (c == DMA_CLIENT) begin : gen_return_queue
      logic [CREDIT_W-1:0] reserved;
      logic [RSP_PAYLOAD_W-1:0] rsp_out;

      // a read is taken only with its return entry reserved
      assign rd_req_ready[c] = rd_queue_ready[c] && (reserved != CREDIT_W'(RETURN_DEPTH));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          reserved <= '0;
        end else begin
          reserved <= reserved + CREDIT_W'(rd_req_valid[c] && rd_req_ready[c])
                               - CREDIT_W'(rd_rsp_valid[c] && rd_rsp_ready[c]);
        end
      end

      msw_fifo #(
          .WIDTH(RSP_PAYLOAD_W),
          .DEPTH(RETURN_DEPTH)
      ) u_rsp_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (rsp_push[c]),
          .in_ready (rsp_space[c]),
          .in_data  ({rsp_push_poison[c], rsp_push_data[c]}),
          .out_valid(rd_rsp_valid[c]),
          .out_ready(rd_rsp_ready[c]),
          .out_data (rsp_out),
          .level    (rsp_level[c])
      );

      assign rd_rsp_data[c]   = rsp_out[SBUF_WORD_W-1:0];
      assign rd_rsp_poison[c] = rsp_out[RSP_PAYLOAD_W-1:SBUF_WORD_W];

    end else begin : gen_return_register
      // A core takes every return in the cycle it is offered, so its reads need no
      // reservation and one register holds each return. The register loads every
      // cycle because the crossbar gives zeros to a client without a return.
      logic        rsp_valid;
      sbuf_data_t  rsp_data;
      sbuf_lanes_t rsp_poison;

      assign rd_req_ready[c] = rd_queue_ready[c];
      assign rsp_space[c] = 1'b1;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          rsp_valid <= 1'b0;
        end else begin
          rsp_valid <= rsp_push[c];
        end
      end

      always_ff @(posedge clk) begin
        rsp_data   <= rsp_push_data[c];
        rsp_poison <= rsp_push_poison[c];
      end

      assign rd_rsp_valid[c]  = rsp_valid;
      assign rd_rsp_data[c]   = rsp_data;
      assign rd_rsp_poison[c] = rsp_poison;
      assign rsp_level[c]     = CREDIT_W'(rsp_valid);
    end
  end

  // banks
  logic        [SBUF_BANKS-1:0][ CLIENTS-1:0] bank_rd_grant;
  logic        [SBUF_BANKS-1:0][ CLIENTS-1:0] bank_wr_grant;
  logic        [SBUF_BANKS-1:0]               done_valid;
  logic        [SBUF_BANKS-1:0][CLIENT_W-1:0] done_client;
  logic        [SBUF_BANKS-1:0]               done_spill;
  sbuf_addr_t  [SBUF_BANKS-1:0]               done_addr;
  logic        [SBUF_BANKS-1:0][         3:0] done_cells;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [SBUF_BANKS-1:0]               maint_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [SBUF_BANKS-1:0]               bank_rsp_valid;
  logic        [SBUF_BANKS-1:0][CLIENT_W-1:0] bank_rsp_client;
  sbuf_data_t  [SBUF_BANKS-1:0]               bank_rsp_data;
  sbuf_lanes_t [SBUF_BANKS-1:0]               bank_rsp_poison;
  logic        [SBUF_BANKS-1:0]               evt_valid;
  logic        [SBUF_BANKS-1:0]               evt_uncorrectable;
  sbuf_addr_t  [SBUF_BANKS-1:0]               evt_addr;

  // every bank writes zeros to all of its rows after reset, so no read finds a
  // check code that no write formed. A queue head waits until its row is filled.
  localparam int SLOT_BITS = $clog2(NUM_CORES);
  localparam int SLOT_ROW_W = ROW_W - SLOT_BITS;
  localparam int SPILL_ROW = REGION_SPILL / SBUF_BANKS;
  localparam int QUERY_ROW = REGION_QUERY / SBUF_BANKS;
  localparam int CIGAR_ROW = REGION_CIGAR / SBUF_BANKS;
  localparam int HEAD_END = CIGAR_ROW + 4;
  localparam int HEAD_ROWS = HEAD_END - QUERY_ROW;
  localparam int SPILL_ROWS = QUERY_ROW - SPILL_ROW;

  logic [SBUF_BANKS-1:0]            fill_active;
  logic [SBUF_BANKS-1:0][ROW_W-1:0] fill_count;
  logic [   CLIENTS-1:0]            rd_filled;
  logic [   CLIENTS-1:0]            wr_filled;

  // position of a row in the banks' fill order
  function automatic logic [ROW_W-1:0] fill_position(input logic [ROW_W-1:0] row);
    logic [SLOT_ROW_W-1:0] offset;
    logic [SLOT_ROW_W-1:0] rank;
    offset = row[SLOT_ROW_W-1:0];
    if ((32'(offset) >= QUERY_ROW) && (32'(offset) < HEAD_END)) begin
      rank = offset - SLOT_ROW_W'(QUERY_ROW);
    end else if (32'(offset) < SPILL_ROWS) begin
      rank = SLOT_ROW_W'(HEAD_ROWS) + (offset << 1);
    end else if ((32'(offset) >= SPILL_ROW) && (32'(offset) < QUERY_ROW)) begin
      rank = SLOT_ROW_W'(HEAD_ROWS + 1) + ((offset - SLOT_ROW_W'(SPILL_ROW)) << 1);
    end else if (32'(offset) < SPILL_ROW) begin
      rank = offset + SLOT_ROW_W'(HEAD_ROWS + SPILL_ROWS);
    end else begin
      rank = offset;
    end
    return (ROW_W'(rank) << SLOT_BITS) | ROW_W'(row >> SLOT_ROW_W);
  endfunction

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      rd_filled[c] = !fill_active[rd_head_addr[c][BANK_W-1:0]] ||
          (fill_position(rd_head_addr[c][SBUF_ADDR_W-1:BANK_W]) <
           fill_count[rd_head_addr[c][BANK_W-1:0]]);
      wr_filled[c] = !fill_active[wr_head_addr[c][BANK_W-1:0]] ||
          (fill_position(wr_head_addr[c][SBUF_ADDR_W-1:BANK_W]) <
           fill_count[wr_head_addr[c][BANK_W-1:0]]);
    end
  end

  for (genvar b = 0; b < SBUF_BANKS; b++) begin : gen_bank
    logic [CLIENTS-1:0] rd_request;
    logic [CLIENTS-1:0] wr_request;

    always_comb begin
      for (int c = 0; c < CLIENTS; c++) begin
        rd_request[c] = rd_head_valid[c] && rd_filled[c] &&
            (rd_head_addr[c][BANK_W-1:0] == BANK_W'(b));
        wr_request[c] = wr_head_valid[c] && wr_filled[c] &&
            (wr_head_addr[c][BANK_W-1:0] == BANK_W'(b));
      end
    end

    msw_sbuf_bank #(
        .CLIENTS  (CLIENTS),
        .SLOT_BITS(SLOT_BITS)
    ) u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .fill_active      (fill_active[b]),
        .fill_count       (fill_count[b]),
        .rd_request       (rd_request),
        .rd_addr          (rd_head_addr),
        .rd_grant         (bank_rd_grant[b]),
        .wr_request       (wr_request),
        .wr_addr          (wr_head_addr),
        .wr_held_data     (wr_held_data),
        .wr_lanes         (wr_head_lanes),
        .wr_spill         (wr_head_spill),
        .wr_grant         (bank_wr_grant[b]),
        .done_valid       (done_valid[b]),
        .done_client      (done_client[b]),
        .done_spill       (done_spill[b]),
        .done_addr        (done_addr[b]),
        .done_cells       (done_cells[b]),
        .maint_write      (maint_write[b]),
        .rsp_valid        (bank_rsp_valid[b]),
        .rsp_client       (bank_rsp_client[b]),
        .rsp_data         (bank_rsp_data[b]),
        .rsp_poison       (bank_rsp_poison[b]),
        .evt_valid        (evt_valid[b]),
        .evt_uncorrectable(evt_uncorrectable[b]),
        .evt_addr         (evt_addr[b])
    );
  end

  // queue pops and return crossbar
  always_comb begin
    rd_head_pop = '0;
    wr_head_pop = '0;
    for (int b = 0; b < SBUF_BANKS; b++) begin
      rd_head_pop |= bank_rd_grant[b];
      wr_head_pop |= bank_wr_grant[b];
    end
  end

  // a client has at most one read per cycle in the banks, so its returns never collide
  always_comb begin
    rsp_push = '0;
    rsp_push_data = '0;
    rsp_push_poison = '0;
    for (int b = 0; b < SBUF_BANKS; b++) begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (bank_rsp_valid[b] && (bank_rsp_client[b] == CLIENT_W'(c))) begin
          rsp_push[c] = 1'b1;
          rsp_push_data[c] |= bank_rsp_data[b];
          rsp_push_poison[c] |= bank_rsp_poison[b];
        end
      end
    end
  end

  // write acks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ack <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        logic hit;
        hit = 1'b0;
        for (int b = 0; b < SBUF_BANKS; b++) begin
          hit |= done_valid[b] && (done_client[b] == CLIENT_W'(c));
        end
        wr_ack[c] <= hit;
      end
    end
  end

  // spill commit counters
  for (genvar s = 0; s < NUM_CORES; s++) begin : gen_slot
    logic [6:0] cells;

    always_comb begin
      cells = '0;
      for (int b = 0; b < SBUF_BANKS; b++) begin
        if (done_valid[b] && done_spill[b] && (done_addr[b][SBUF_ADDR_W-1:SLOT_SHIFT] == s)) begin
          cells += 7'(done_cells[b]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        spill_commit[s] <= '0;
      end else if (slot_clear_valid && (slot_clear == SLOT_W'(s))) begin
        spill_commit[s] <= '0;
      end else begin
        spill_commit[s] <= spill_commit[s] + SPILL_COUNT_W'(cells);
      end
    end
  end

  // ecc events, one held per bank and sent one per cycle
  logic       [SBUF_BANKS-1:0] evt_pending;
  logic       [SBUF_BANKS-1:0] evt_pending_uncorrectable;
  sbuf_addr_t [SBUF_BANKS-1:0] evt_pending_addr;
  logic       [SBUF_BANKS-1:0] evt_grant;
  logic       [    BANK_W-1:0] evt_index;

  msw_rr_arb #(
      .N(SBUF_BANKS)
  ) u_evt_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(evt_pending),
      .advance(1'b1),
      .grant  (evt_grant)
  );

  always_comb begin
    evt_index = '0;
    for (int b = 0; b < SBUF_BANKS; b++) begin
      if (evt_grant[b]) evt_index |= BANK_W'(b);
    end
  end

  // a second event in a bank before the first is sent keeps the worse of the two
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_pending <= '0;
    end else begin
      for (int b = 0; b < SBUF_BANKS; b++) begin
        if (evt_valid[b]) begin
          evt_pending[b] <= 1'b1;
        end else if (evt_grant[b]) begin
          evt_pending[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < SBUF_BANKS; b++) begin
      if (evt_valid[b]) begin
        if (!evt_pending[b] || evt_grant[b]) begin
          evt_pending_uncorrectable[b] <= evt_uncorrectable[b];
          evt_pending_addr[b] <= evt_addr[b];
        end else if (evt_uncorrectable[b] && !evt_pending_uncorrectable[b]) begin
          evt_pending_uncorrectable[b] <= 1'b1;
          evt_pending_addr[b] <= evt_addr[b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ras <= '0;
    end else begin
      ras.valid  <= |evt_pending;
      ras.kind   <= evt_pending_uncorrectable[evt_index] ? RAS_UNCORRECTED : RAS_CORRECTED;
      ras.source <= RAS_SRC_SBUF;
      ras.core   <= CORE_ID_W'(evt_pending_addr[evt_index] >> SLOT_SHIFT);
      ras.info   <= 16'(evt_pending_addr[evt_index]);
    end
  end

endmodule
