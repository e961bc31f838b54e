module msw_sbuf_bank
  import msw_pkg::*;
#(
    parameter int CLIENTS   = 17,
    parameter int CLIENT_W  = $clog2(CLIENTS),
    parameter int SLOT_BITS = 4
) (
    input logic clk,
    input logic rst_n,

    // fill after reset, rows written so far in fill order
    output logic                               fill_active,
    output logic [$clog2(SBUF_BANK_DEPTH)-1:0] fill_count,

    // client queue heads that target this bank
    input  logic        [CLIENTS-1:0] rd_request,
    input  sbuf_addr_t  [CLIENTS-1:0] rd_addr,
    output logic        [CLIENTS-1:0] rd_grant,
    input  logic        [CLIENTS-1:0] wr_request,
    input  sbuf_addr_t  [CLIENTS-1:0] wr_addr,
    input  sbuf_data_t  [CLIENTS-1:0] wr_held_data,
    input  sbuf_lanes_t [CLIENTS-1:0] wr_lanes,
    input  logic        [CLIENTS-1:0] wr_spill,
    output logic        [CLIENTS-1:0] wr_grant,

    // write performed this cycle
    output logic                      done_valid,
    output logic       [CLIENT_W-1:0] done_client,
    output logic                      done_spill,
    output sbuf_addr_t                done_addr,
    output logic       [         3:0] done_cells,

    // fill or scrub write performed this cycle
    output logic maint_write,

    // read return
    output logic                       rsp_valid,
    output logic        [CLIENT_W-1:0] rsp_client,
    output sbuf_data_t                 rsp_data,
    output sbuf_lanes_t                rsp_poison,

    // ecc events
    output logic       evt_valid,
    output logic       evt_uncorrectable,
    output sbuf_addr_t evt_addr
);

  localparam int REQUESTERS = 2 * CLIENTS;
  localparam int CODE_W = SBUF_LANES * ECC_CODE_W;
  localparam int ROW_W = $clog2(SBUF_BANK_DEPTH);
  localparam int BANK_W = SBUF_ADDR_W - ROW_W;
  localparam int FILL_TURN_W = 3;

  logic [ REQUESTERS-1:0] request;
  logic [ REQUESTERS-1:0] grant;
  logic [FILL_TURN_W-1:0] fill_turn;
  logic                   fill_issue;
  logic [      ROW_W-1:0] fill_row;

  // the fill takes every slot in turn. Inside a slot it writes the query rows
  // and the first four CIGAR rows, then the first target rows and the spill
  // rows alternately, then the rest of the target window and of the CIGAR
  // area, so every region is ready from its start soon after reset.
  localparam int SLOT_ROW_W = ROW_W - SLOT_BITS;
  localparam int SPILL_ROW = REGION_SPILL / SBUF_BANKS;
  localparam int QUERY_ROW = REGION_QUERY / SBUF_BANKS;
  localparam int CIGAR_ROW = REGION_CIGAR / SBUF_BANKS;
  localparam int HEAD_END = CIGAR_ROW + 4;
  localparam int HEAD_ROWS = HEAD_END - QUERY_ROW;
  localparam int SPILL_ROWS = QUERY_ROW - SPILL_ROW;
  localparam int PAIRED_END = HEAD_ROWS + 2 * SPILL_ROWS;
  localparam int TARGET_END = HEAD_ROWS + SPILL_ROWS + SPILL_ROW;

  logic [SLOT_ROW_W-1:0] fill_rank;
  logic [SLOT_ROW_W-1:0] paired;
  logic [SLOT_ROW_W-1:0] fill_offset;

  assign fill_rank = fill_count[ROW_W-1:SLOT_BITS];
  assign paired = fill_rank - SLOT_ROW_W'(HEAD_ROWS);

  always_comb begin
    if (32'(fill_rank) < HEAD_ROWS) fill_offset = fill_rank + SLOT_ROW_W'(QUERY_ROW);
    else if (32'(fill_rank) < PAIRED_END)
      fill_offset = (paired >> 1) + (paired[0] ? SLOT_ROW_W'(SPILL_ROW) : '0);
    else if (32'(fill_rank) < TARGET_END)
      fill_offset = fill_rank - SLOT_ROW_W'(PAIRED_END - SPILL_ROWS);
    else fill_offset = fill_rank;
  end

  assign fill_row = {fill_count[SLOT_BITS-1:0], fill_offset};

  // the fill writes a row in every cycle that no client wants, and in one
  // cycle of eight in any case, so a client waiting for a row is not starved
  assign request = {rd_request, wr_request};
  assign fill_issue = fill_active && ((fill_turn == '0) || (request == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_active <= 1'b1;
      fill_count  <= '0;
      fill_turn   <= '0;
    end else if (fill_active) begin
      fill_turn <= fill_turn + 1'b1;
      if (fill_issue) begin
        fill_count <= fill_count + 1'b1;
        if (fill_count == '1) fill_active <= 1'b0;
      end
    end
  end

  // round robin over writes and reads
  msw_rr_arb #(
      .N(REQUESTERS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(fill_issue ? '0 : request),
      .advance(1'b1),
      .grant  (grant)
  );

  assign wr_grant = grant[CLIENTS-1:0];
  assign rd_grant = grant[REQUESTERS-1:CLIENTS];

  // grant mux, fill after reset and scrub
  logic                       access_valid;
  logic                       access_write;
  logic                       access_maint;
  logic        [CLIENT_W-1:0] access_client;
  sbuf_addr_t                 access_addr;
  sbuf_lanes_t                access_lanes;
  logic                       access_spill;
  logic                       scrub_issue;
  sbuf_addr_t                 scrub_addr;
  sbuf_data_t                 scrub_data;
  sbuf_lanes_t                scrub_live;

  always_comb begin
    access_valid  = |grant;
    access_write  = |wr_grant;
    access_maint  = 1'b0;
    access_client = '0;
    access_addr   = '0;
    access_lanes  = '0;
    access_spill  = 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (wr_grant[c]) begin
        access_client |= CLIENT_W'(c);
        access_addr |= wr_addr[c];
        access_lanes |= wr_lanes[c];
        access_spill |= wr_spill[c];
      end
      if (rd_grant[c]) begin
        access_client |= CLIENT_W'(c);
        access_addr |= rd_addr[c];
      end
    end

    // the fill and the scrub take only cycles without a grant, so they are ored in
    if (fill_issue || scrub_issue) begin
      access_valid = 1'b1;
      access_write = 1'b1;
      access_maint = 1'b1;
    end
    if (fill_issue) begin
      access_addr |= {fill_row, BANK_W'(0)};
      access_lanes |= '1;
    end
    if (scrub_issue) begin
      access_addr |= scrub_addr;
      access_lanes |= scrub_live;
    end
  end

  // stage 1: granted access, encoded and sent to the macros. The data of a
  // client write is taken here from the client's queue, which keeps the entry
  // of a granted write unchanged for this one cycle.
  logic                       s1_valid;
  logic                       s1_write;
  logic        [CLIENT_W-1:0] s1_client;
  sbuf_addr_t                 s1_addr;
  sbuf_data_t                 s1_data;
  sbuf_lanes_t                s1_lanes;
  logic                       s1_spill;
  logic                       s1_maint;
  logic        [ CLIENTS-1:0] s1_wr_grant;
  logic                       s1_scrub;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid    <= 1'b0;
      s1_wr_grant <= '0;
      s1_scrub    <= 1'b0;
    end else begin
      s1_valid    <= access_valid;
      s1_wr_grant <= wr_grant;
      s1_scrub    <= scrub_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (access_valid) begin
      s1_write  <= access_write;
      s1_client <= access_client;
      s1_addr   <= access_addr;
      s1_lanes  <= access_lanes;
      s1_spill  <= access_spill;
      s1_maint  <= access_maint;
    end
  end

  // write data, zeros for the fill
  always_comb begin
    s1_data = s1_scrub ? scrub_data : '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (s1_wr_grant[c]) s1_data |= wr_held_data[c];
    end
  end

  logic [CODE_W-1:0] s1_code;

  for (genvar lane = 0; lane < SBUF_LANES; lane++) begin : gen_enc
    msw_ecc_enc u_enc (
        .data(s1_data[lane*ECC_DATA_W+:ECC_DATA_W]),
        .code(s1_code[lane*ECC_CODE_W+:ECC_CODE_W])
    );
  end

  logic [CODE_W-1:0] ram_rdata;

  msw_ram_sp #(
      .DEPTH(SBUF_BANK_DEPTH),
      .WIDTH(CODE_W),
      .LANES(SBUF_LANES)
  ) u_ram (
      .clk  (clk),
      .en   (s1_valid && rst_n),
      .we   (s1_write ? s1_lanes : '0),
      .addr (s1_addr[SBUF_ADDR_W-1-:ROW_W]),
      .wdata(s1_code),
      .rdata(ram_rdata)
  );

  assign done_valid  = s1_valid && s1_write && !s1_maint;
  assign maint_write = s1_valid && s1_write && s1_maint;
  assign done_client = s1_client;
  assign done_spill  = s1_spill;
  assign done_addr   = s1_addr;

  always_comb begin
    done_cells = '0;
    for (int lane = 0; lane < SBUF_LANES; lane++) done_cells += 4'(s1_lanes[lane]);
  end

  // stage 2: read data out of the macros
  logic                      s2_valid;
  logic       [CLIENT_W-1:0] s2_client;
  sbuf_addr_t                s2_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !s1_write;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid && !s1_write) begin
      s2_client <= s1_client;
      s2_addr   <= s1_addr;
    end
  end

  // decode
  sbuf_data_t  s2_data;
  sbuf_lanes_t s2_corrected;
  sbuf_lanes_t s2_uncorrectable;

  for (genvar lane = 0; lane < SBUF_LANES; lane++) begin : gen_dec
    msw_ecc_dec u_dec (
        .code         (ram_rdata[lane*ECC_CODE_W+:ECC_CODE_W]),
        .data         (s2_data[lane*ECC_DATA_W+:ECC_DATA_W]),
        .corrected    (s2_corrected[lane]),
        .uncorrectable(s2_uncorrectable[lane])
    );
  end

  // scrub: the corrected lanes of a read are written back in a cycle with no
  // client request here. A write that reaches the macros after the read owns
  // the lanes it writes, so those lanes are taken out of the scrub, up to the
  // one in stage 1 when the scrub is issued. No scrub is loaded in the cycle
  // one is issued, because stage 1 still reads the issued scrub's data.
  logic        scrub_valid;
  sbuf_lanes_t scrub_lanes;
  sbuf_lanes_t s1_hit;
  sbuf_lanes_t s2_fixable;
  logic        scrub_load;

  assign s2_fixable = (s2_valid ? s2_corrected & ~s2_uncorrectable : '0) &
      ((s1_valid && s1_write && (s1_addr == s2_addr)) ? ~s1_lanes : '1);

  assign s1_hit = (s1_valid && s1_write && (s1_addr == scrub_addr)) ? s1_lanes : '0;
  assign scrub_live = scrub_lanes & ~s1_hit;
  assign scrub_issue = scrub_valid && !fill_active && (request == '0) && (scrub_live != '0);
  assign scrub_load = (s2_fixable != '0) && (!scrub_valid || (scrub_live == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_valid <= 1'b0;
    end else if (scrub_load) begin
      scrub_valid <= 1'b1;
    end else if (scrub_issue || (scrub_live == '0)) begin
      scrub_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_load) begin
      scrub_addr  <= s2_addr;
      scrub_data  <= s2_data;
      scrub_lanes <= s2_fixable;
    end else if (scrub_valid) begin
      scrub_lanes <= scrub_lanes & ~s1_hit;
    end
  end

  // return straight from the decoders, the clients register it
  assign rsp_valid  = s2_valid;
  assign rsp_client = s2_client;
  assign rsp_data   = s2_data;
  assign rsp_poison = s2_uncorrectable;

  // stage 3: ecc event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
    end else begin
      evt_valid <= s2_valid && ((|s2_corrected) || (|s2_uncorrectable));
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      evt_uncorrectable <= |s2_uncorrectable;
      evt_addr <= s2_addr;
    end
  end

endmodule
