module msw_formal_sbuf
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 2
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic        [            NUM_CORES:0] rd_valid,
    input sbuf_addr_t  [            NUM_CORES:0] rd_addr,
    input logic        [            NUM_CORES:0] rsp_ready,
    input logic        [            NUM_CORES:0] wr_valid,
    input sbuf_addr_t  [            NUM_CORES:0] wr_addr,
    input sbuf_data_t  [            NUM_CORES:0] wr_data,
    input sbuf_lanes_t [            NUM_CORES:0] wr_lanes,
    input logic        [            NUM_CORES:0] wr_spill,
    input logic                                  slot_clear_valid,
    input slot_t                                 slot_clear,
    input logic                                  mark,
    input logic        [$clog2(NUM_CORES+1)-1:0] mark_client
);

  localparam int CLIENTS = NUM_CORES + 1;
  localparam int SLOT_SHIFT = SBUF_ADDR_W - $clog2(NUM_CORES);
  localparam int BANK_W = $clog2(SBUF_BANKS);
  localparam int ROW_W = SBUF_ADDR_W - BANK_W;
  localparam int COUNT_W = 4;

  msw_sbuf_rd_if core_rd[NUM_CORES] ();
  msw_sbuf_wr_if core_wr[NUM_CORES] ();
  msw_sbuf_rd_if dma_rd ();
  msw_sbuf_wr_if dma_wr ();

  spill_count_t               spill_commit[NUM_CORES];
  ras_evt_t                   ras;
  logic         [CLIENTS-1:0] wr_ready;
  logic         [CLIENTS-1:0] wr_ack;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core_port
    assign core_rd[c].req_valid = rd_valid[c];
    assign core_rd[c].req_addr = rd_addr[c];
    assign core_rd[c].rsp_ready = rsp_ready[c];
    assign core_wr[c].req_valid = wr_valid[c];
    assign core_wr[c].req_addr = wr_addr[c];
    assign core_wr[c].req_data = wr_data[c];
    assign core_wr[c].req_lanes = wr_lanes[c];
    assign core_wr[c].req_spill = wr_spill[c];
    assign wr_ready[c] = core_wr[c].req_ready;
    assign wr_ack[c] = core_wr[c].ack;
  end

  assign dma_rd.req_valid = rd_valid[NUM_CORES];
  assign dma_rd.req_addr = rd_addr[NUM_CORES];
  assign dma_rd.rsp_ready = rsp_ready[NUM_CORES];
  assign dma_wr.req_valid = wr_valid[NUM_CORES];
  assign dma_wr.req_addr = wr_addr[NUM_CORES];
  assign dma_wr.req_data = wr_data[NUM_CORES];
  assign dma_wr.req_lanes = wr_lanes[NUM_CORES];
  assign dma_wr.req_spill = wr_spill[NUM_CORES];
  assign wr_ready[NUM_CORES] = dma_wr.req_ready;
  assign wr_ack[NUM_CORES] = dma_wr.ack;

  msw_sbuf #(
      .NUM_CORES(NUM_CORES)
  ) u_sbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_rd         (core_rd),
      .core_wr         (core_wr),
      .dma_rd          (dma_rd),
      .dma_wr          (dma_wr),
      .slot_clear_valid(slot_clear_valid),
      .slot_clear      (slot_clear),
      .spill_commit    (spill_commit),
      .ras             (ras)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // the fill flag of every bank is cut free and ends once per reset, so every
  // row may be reached at any depth instead of after the real fill
  logic [SBUF_BANKS-1:0] fill_active;
  logic [SBUF_BANKS-1:0] fill_ended;

  for (genvar b = 0; b < SBUF_BANKS; b++) begin : gen_fill
    assign fill_active[b] = u_sbuf.gen_bank[b].u_bank.fill_active;

    always_ff @(posedge clk) begin
      if (!rst_n) fill_ended[b] <= 1'b0;
      else if (!fill_active[b]) fill_ended[b] <= 1'b1;
    end

    always_comb begin
      if (!rst_n) assume (fill_active[b]);
      if (fill_ended[b]) assume (!fill_active[b]);
    end
  end

  // requests are held to banks 0 and 1 and two rows of every slot to keep the
  // proof small, the other banks are copies and row bits only travel along
  for (genvar c = 0; c < CLIENTS; c++) begin : gen_rows
    always_comb begin
      assume (wr_addr[c][SLOT_SHIFT-1:BANK_W+1] == '0);
      assume (rd_addr[c][SLOT_SHIFT-1:BANK_W+1] == '0);
      assume (wr_addr[c][BANK_W-1:1] == '0);
      assume (rd_addr[c][BANK_W-1:1] == '0);
    end
  end

  // macro ports of every bank
  logic        [SBUF_BANKS-1:0]            ram_en;
  sbuf_lanes_t [SBUF_BANKS-1:0]            ram_we;
  logic        [SBUF_BANKS-1:0][ROW_W-1:0] ram_addr;
  logic                                    rst_q;

  for (genvar b = 0; b < SBUF_BANKS; b++) begin : gen_ram
    assign ram_en[b]   = u_sbuf.gen_bank[b].u_bank.u_ram.en;
    assign ram_we[b]   = u_sbuf.gen_bank[b].u_bank.u_ram.we;
    assign ram_addr[b] = u_sbuf.gen_bank[b].u_bank.u_ram.addr;

    // every write done is a macro write of its lanes, and only fill and scrub
    // writes reach the macros without being done
    done_is_ram_write :
    assert property (@(posedge clk) !rst_n || ((ram_en[b] && (ram_we[b] != '0)
        && !u_sbuf.maint_write[b]) == (u_sbuf.done_valid[b] && (u_sbuf.done_cells[b] != '0))));

    maint_write_not_done :
    assert property (@(posedge clk) !rst_n || !u_sbuf.maint_write[b] || !u_sbuf.done_valid[b]);

    done_cells_match :
    assert property (@(posedge clk) !rst_n || !u_sbuf.done_valid[b]
        || (32'(u_sbuf.done_cells[b]) == $countones(
        ram_we[b]
    )));
  end

  always_ff @(posedge clk) rst_q <= rst_n;

  // writes of every client in flight
  logic [CLIENTS-1:0]              accept;
  logic [CLIENTS-1:0][COUNT_W-1:0] in_flight;

  for (genvar c = 0; c < CLIENTS; c++) begin : gen_count
    assign accept[c] = wr_valid[c] && wr_ready[c];

    always_ff @(posedge clk) begin
      if (!rst_n) in_flight[c] <= '0;
      else in_flight[c] <= in_flight[c] + COUNT_W'(accept[c]) - COUNT_W'(wr_ack[c]);
    end

    ack_owed :
    assert property (@(posedge clk) !rst_n || !wr_ack[c] || (in_flight[c] != '0));
  end

  // writes of every client performed by the banks
  logic [CLIENTS-1:0]              performed;
  logic [CLIENTS-1:0][COUNT_W-1:0] unperformed;

  for (genvar c = 0; c < CLIENTS; c++) begin : gen_performed
    logic [SBUF_BANKS-1:0] done_here;

    for (genvar b = 0; b < SBUF_BANKS; b++) begin : gen_bank
      assign done_here[b] = u_sbuf.done_valid[b] && (32'(u_sbuf.done_client[b]) == c);
    end

    assign performed[c] = |done_here;

    always_ff @(posedge clk) begin
      if (!rst_n) unperformed[c] <= '0;
      else unperformed[c] <= unperformed[c] + COUNT_W'(accept[c]) - COUNT_W'(performed[c]);
    end

    // two writes of one client done in one cycle would share one ack
    one_done_per_client :
    assert property (@(posedge clk) !rst_n || ((done_here & (done_here - 1'b1)) == '0));

    performed_before_ack :
    assert property (@(posedge clk) !rst_n || (unperformed[c] <= in_flight[c]));
  end

  // spill lanes written to the macros this cycle, per slot, counted at the RAM ports
  logic [NUM_CORES-1:0][SPILL_COUNT_W-1:0] expected_commit;

  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_commit
    logic [6:0] written;

    always_comb begin
      written = '0;
      for (int b = 0; b < SBUF_BANKS; b++) begin
        if (u_sbuf.done_valid[b] && u_sbuf.done_spill[b]
            && (32'(u_sbuf.done_addr[b][SBUF_ADDR_W-1:SLOT_SHIFT]) == slot)) begin
          written += 7'($countones(ram_we[b]));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (slot_clear_valid && (slot_clear == slot_t'(slot))) expected_commit[slot] <= '0;
      else expected_commit[slot] <= spill_commit[slot] + SPILL_COUNT_W'(written);
    end

    commit_counts_written_lanes :
    assert property (@(posedge clk) !rst_n || !rst_q || (spill_commit[slot] == expected_commit[slot]));
  end

  // one write picked by the free inputs mark and mark_client
  logic                              tracked;
  logic        [$clog2(CLIENTS)-1:0] tracked_client;
  sbuf_addr_t                        tracked_addr;
  sbuf_lanes_t                       tracked_lanes;
  logic                              tracked_spill;
  logic                              tracked_done;
  logic        [        COUNT_W-1:0] perform_ahead;
  logic        [        COUNT_W-1:0] ack_ahead;
  logic                              tracked_perform;
  logic                              tracked_ack;
  logic        [         BANK_W-1:0] tracked_bank;

  assign tracked_perform = tracked && !tracked_done && performed[tracked_client]
      && (perform_ahead == '0);
  assign tracked_ack = tracked && wr_ack[tracked_client] && (ack_ahead == '0);
  assign tracked_bank = tracked_addr[BANK_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= 1'b0;
      tracked_done <= 1'b0;
    end else if (tracked) begin
      if (tracked_ack) tracked <= 1'b0;
      else if (wr_ack[tracked_client]) ack_ahead <= ack_ahead - 1'b1;
      if (tracked_perform) tracked_done <= 1'b1;
      else if (performed[tracked_client] && !tracked_done) perform_ahead <= perform_ahead - 1'b1;
    end else if (mark && (32'(mark_client) < CLIENTS) && accept[mark_client]) begin
      tracked <= 1'b1;
      tracked_done <= 1'b0;
      tracked_client <= mark_client;
      tracked_addr <= wr_addr[mark_client];
      tracked_lanes <= wr_lanes[mark_client];
      tracked_spill <= wr_spill[mark_client];
      perform_ahead <= unperformed[mark_client] - COUNT_W'(performed[mark_client]);
      ack_ahead <= in_flight[mark_client] - COUNT_W'(wr_ack[mark_client]);
    end
  end

  tracked_write_held :
  assert property (@(posedge clk) !rst_n || !tracked || ((ack_ahead < in_flight[tracked_client])
      && (tracked_done || (perform_ahead < unperformed[tracked_client]))));

  // the picked write is done at its own bank and address, with its lanes written
  for (genvar b = 0; b < SBUF_BANKS; b++) begin : gen_check_bank
    tracked_write_in_order :
    assert property (@(posedge clk) !rst_n || !tracked_perform
        || !u_sbuf.done_valid[b] || (32'(u_sbuf.done_client[b]) != 32'(tracked_client))
        || ((tracked_bank == BANK_W'(b)) && (u_sbuf.done_addr[b] == tracked_addr)
        && (u_sbuf.done_spill[b] == tracked_spill)
        && ram_en[b] && (ram_we[b] == tracked_lanes)
        && (ram_addr[b] == tracked_addr[SBUF_ADDR_W-1:BANK_W])));
  end

  tracked_ack_after_write :
  assert property (@(posedge clk) !rst_n || !tracked_ack || tracked_done);

endmodule
