module msw_formal_sbuf_chk
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16,
    parameter int CLIENTS = NUM_CORES + 1,
    parameter int CLIENT_W = $clog2(CLIENTS),
    parameter int OUTSTANDING = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [CLIENTS-1:0] wr_req_valid,
    input logic [CLIENTS-1:0] wr_req_ready,
    input sbuf_addr_t [CLIENTS-1:0] wr_req_addr,
    input sbuf_lanes_t [CLIENTS-1:0] wr_req_lanes,
    input logic [CLIENTS-1:0] wr_req_spill,
    input logic [CLIENTS-1:0] wr_ack,
    input logic [SBUF_BANKS-1:0] done_valid,
    input logic [SBUF_BANKS-1:0][CLIENT_W-1:0] done_client,
    input logic [SBUF_BANKS-1:0] done_spill,
    input sbuf_addr_t [SBUF_BANKS-1:0] done_addr,
    input logic [SBUF_BANKS-1:0][3:0] done_cells,
    input logic [SBUF_BANKS-1:0] maint_write,
    input logic [SBUF_BANKS-1:0] ram_en,
    input sbuf_lanes_t [SBUF_BANKS-1:0] ram_we,
    input logic [SBUF_BANKS-1:0][SBUF_ADDR_W-$clog2(SBUF_BANKS)-1:0] ram_addr,
    input logic slot_clear_valid,
    input slot_t slot_clear,
    input spill_count_t spill_commit[NUM_CORES]
);

  localparam int BANK_W = $clog2(SBUF_BANKS);
  localparam int SLOT_SHIFT = SBUF_ADDR_W - $clog2(NUM_CORES);

  logic rst_q;

  always_ff @(posedge clk) rst_q <= rst_n;

  // macro writes, fill and scrub writes apart
  for (genvar b = 0; b < SBUF_BANKS; b++) begin : gen_bank
    done_is_ram_write :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n |->
        (ram_en[b] && (ram_we[b] != '0) && !maint_write[b])
        == (done_valid[b] && (done_cells[b] != '0)))
    else $error("%m: bank %0d macro write and done disagree", b);

    maint_write_not_done :
    assert property (@(posedge clk) disable iff (!rst_n) maint_write[b] |-> !done_valid[b])
    else $error("%m: bank %0d fill or scrub write reported as done", b);

    done_cells_match :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && done_valid[b] |->
        32'(done_cells[b]) == $countones(
        ram_we[b]
    ))
    else $error("%m: bank %0d counts %0d cells for lanes %b", b, done_cells[b], ram_we[b]);
  end

  // writes of every client, a shadow queue from acceptance to the macro write
  for (genvar c = 0; c < CLIENTS; c++) begin : gen_client
    typedef struct packed {
      sbuf_addr_t  addr;
      sbuf_lanes_t lanes;
      logic        spill;
    } write_t;

    write_t                       shadow      [OUTSTANDING];
    int unsigned                  write_index;
    int unsigned                  read_index;
    int unsigned                  in_flight;
    int unsigned                  unperformed;
    logic                         accept;
    logic        [SBUF_BANKS-1:0] done_here;
    logic                         performed;
    int unsigned                  done_bank;
    write_t                       oldest;

    assign accept = wr_req_valid[c] && wr_req_ready[c];
    assign oldest = shadow[read_index];

    always_comb begin
      done_bank = 0;
      for (int b = 0; b < SBUF_BANKS; b++) begin
        done_here[b] = done_valid[b] && (32'(done_client[b]) == c);
        if (done_here[b]) done_bank = b;
      end
    end

    assign performed = |done_here;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_index <= 0;
        read_index  <= 0;
        in_flight   <= 0;
        unperformed <= 0;
      end else begin
        if (accept) begin
          shadow[write_index] <= '{wr_req_addr[c], wr_req_lanes[c], wr_req_spill[c]};
          write_index <= (write_index == OUTSTANDING - 1) ? 0 : write_index + 1;
        end
        if (performed) read_index <= (read_index == OUTSTANDING - 1) ? 0 : read_index + 1;
        in_flight   <= in_flight + 32'(accept) - 32'(wr_ack[c]);
        unperformed <= unperformed + 32'(accept) - 32'(performed);
      end
    end

    ack_owed :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && wr_ack[c] |-> in_flight != 0)
    else $error("%m: client %0d ack without a write", c);

    one_done_per_client :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(done_here))
    else $error("%m: client %0d has two writes done in one cycle", c);

    performed_before_ack :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> unperformed <= in_flight)
    else $error("%m: client %0d acked a write not yet performed", c);

    write_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && performed && (unperformed != 0)
        |-> (32'(oldest.addr[BANK_W-1:0]) == done_bank) && (done_addr[done_bank] == oldest.addr)
        && (done_spill[done_bank] == oldest.spill) && ram_en[done_bank]
        && (ram_we[done_bank] == oldest.lanes)
        && (ram_addr[done_bank] == oldest.addr[SBUF_ADDR_W-1:BANK_W]))
    else
      $error("%m: client %0d wrote %0h, oldest write is %0h", c, done_addr[done_bank], oldest.addr);
  end

  // spill lanes written to the macros, per slot
  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_commit
    int unsigned  written;
    spill_count_t expected_commit;

    always_comb begin
      written = 0;
      for (int b = 0; b < SBUF_BANKS; b++) begin
        if (done_valid[b] && done_spill[b] && (32'(done_addr[b][SBUF_ADDR_W-1:SLOT_SHIFT]) == slot))
          written += $countones(ram_we[b]);
      end
    end

    always_ff @(posedge clk) begin
      if (slot_clear_valid && (slot_clear == slot_t'(slot))) expected_commit <= '0;
      else expected_commit <= spill_commit[slot] + SPILL_COUNT_W'(written);
    end

    commit_counts_written_lanes :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && rst_q |->
        spill_commit[slot] == expected_commit)
    else $error("%m: slot %0d commit %0d, expected %0d", slot, spill_commit[slot], expected_commit);
  end

endmodule

bind msw_sbuf msw_formal_sbuf_chk #(
    .NUM_CORES(NUM_CORES)
) u_formal_sbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_req_valid(wr_req_valid),
    .wr_req_ready(wr_req_ready),
    .wr_req_addr(wr_req_addr),
    .wr_req_lanes(wr_req_lanes),
    .wr_req_spill(wr_req_spill),
    .wr_ack(wr_ack),
    .done_valid(done_valid),
    .done_client(done_client),
    .done_spill(done_spill),
    .done_addr(done_addr),
    .done_cells(done_cells),
    .maint_write(maint_write),
    .ram_en({
      gen_bank[7].u_bank.u_ram.en,
      gen_bank[6].u_bank.u_ram.en,
      gen_bank[5].u_bank.u_ram.en,
      gen_bank[4].u_bank.u_ram.en,
      gen_bank[3].u_bank.u_ram.en,
      gen_bank[2].u_bank.u_ram.en,
      gen_bank[1].u_bank.u_ram.en,
      gen_bank[0].u_bank.u_ram.en
    }),
    .ram_we({
      gen_bank[7].u_bank.u_ram.we,
      gen_bank[6].u_bank.u_ram.we,
      gen_bank[5].u_bank.u_ram.we,
      gen_bank[4].u_bank.u_ram.we,
      gen_bank[3].u_bank.u_ram.we,
      gen_bank[2].u_bank.u_ram.we,
      gen_bank[1].u_bank.u_ram.we,
      gen_bank[0].u_bank.u_ram.we
    }),
    .ram_addr({
      gen_bank[7].u_bank.u_ram.addr,
      gen_bank[6].u_bank.u_ram.addr,
      gen_bank[5].u_bank.u_ram.addr,
      gen_bank[4].u_bank.u_ram.addr,
      gen_bank[3].u_bank.u_ram.addr,
      gen_bank[2].u_bank.u_ram.addr,
      gen_bank[1].u_bank.u_ram.addr,
      gen_bank[0].u_bank.u_ram.addr
    }),
    .slot_clear_valid(slot_clear_valid),
    .slot_clear(slot_clear),
    .spill_commit(spill_commit)
);
