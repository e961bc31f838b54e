module msw_sbuf_bank
  import msw_pkg::*;
#(
    parameter int CLIENTS  = 17,
    parameter int CLIENT_W = $clog2(CLIENTS)
) (
    input logic clk,
    input logic rst_n,

    // fill after reset, one row a cycle
    input logic                               init_valid,
    input logic [$clog2(SBUF_BANK_DEPTH)-1:0] init_row,

    // client queue heads that target this bank
    input  logic        [CLIENTS-1:0] rd_request,
    input  sbuf_addr_t  [CLIENTS-1:0] rd_addr,
    output logic        [CLIENTS-1:0] rd_grant,
    input  logic        [CLIENTS-1:0] wr_request,
    input  sbuf_addr_t  [CLIENTS-1:0] wr_addr,
    input  sbuf_data_t  [CLIENTS-1:0] wr_data,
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

  logic [REQUESTERS-1:0] request;
  logic [REQUESTERS-1:0] grant;

  // round robin over writes and reads
  assign request = {rd_request, wr_request};

  msw_rr_arb #(
      .N(REQUESTERS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(1'b1),
      .grant  (grant)
  );

  assign wr_grant = grant[CLIENTS-1:0];
  assign rd_grant = grant[REQUESTERS-1:CLIENTS];

  // grant mux, then the fill after reset, then a scrub in a cycle no client wants
  logic                       access_valid;
  logic                       access_write;
  logic                       access_maint;
  logic        [CLIENT_W-1:0] access_client;
  sbuf_addr_t                 access_addr;
  sbuf_data_t                 access_data;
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
    access_data   = '0;
    access_lanes  = '0;
    access_spill  = 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (wr_grant[c]) begin
        access_client |= CLIENT_W'(c);
        access_addr |= wr_addr[c];
        access_data |= wr_data[c];
        access_lanes |= wr_lanes[c];
        access_spill |= wr_spill[c];
      end
      if (rd_grant[c]) begin
        access_client |= CLIENT_W'(c);
        access_addr |= rd_addr[c];
      end
    end
    if (init_valid) begin
      access_valid = 1'b1;
      access_write = 1'b1;
      access_maint = 1'b1;
      access_addr  = {init_row, BANK_W'(0)};
      access_lanes = '1;
    end else if (scrub_issue) begin
      access_valid = 1'b1;
      access_write = 1'b1;
      access_maint = 1'b1;
      access_addr  = scrub_addr;
      access_data  = scrub_data;
      access_lanes = scrub_live;
    end
  end

  // stage 1: granted access
  logic                       s1_valid;
  logic                       s1_write;
  logic        [CLIENT_W-1:0] s1_client;
  sbuf_addr_t                 s1_addr;
  sbuf_data_t                 s1_data;
  sbuf_lanes_t                s1_lanes;
  logic                       s1_spill;
  logic                       s1_maint;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= access_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (access_valid) begin
      s1_write  <= access_write;
      s1_client <= access_client;
      s1_addr   <= access_addr;
      s1_data   <= access_data;
      s1_lanes  <= access_lanes;
      s1_spill  <= access_spill;
      s1_maint  <= access_maint;
    end
  end

  // encode
  logic [CODE_W-1:0] s1_code;

  for (genvar lane = 0; lane < SBUF_LANES; lane++) begin : gen_enc
    msw_ecc_enc u_enc (
        .data(s1_data[lane*ECC_DATA_W+:ECC_DATA_W]),
        .code(s1_code[lane*ECC_CODE_W+:ECC_CODE_W])
    );
  end

  // stage 2: memory access
  logic                       s2_valid;
  logic                       s2_write;
  logic        [CLIENT_W-1:0] s2_client;
  sbuf_addr_t                 s2_addr;
  logic        [  CODE_W-1:0] s2_code;
  sbuf_lanes_t                s2_lanes;
  logic                       s2_spill;
  logic                       s2_maint;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_write  <= s1_write;
      s2_client <= s1_client;
      s2_addr   <= s1_addr;
      s2_code   <= s1_code;
      s2_lanes  <= s1_lanes;
      s2_spill  <= s1_spill;
      s2_maint  <= s1_maint;
    end
  end

  logic [CODE_W-1:0] ram_rdata;

  msw_ram_sp #(
      .DEPTH(SBUF_BANK_DEPTH),
      .WIDTH(CODE_W),
      .LANES(SBUF_LANES)
  ) u_ram (
      .clk  (clk),
      .en   (s2_valid && rst_n),
      .we   (s2_write ? s2_lanes : '0),
      .addr (s2_addr[SBUF_ADDR_W-1-:ROW_W]),
      .wdata(s2_code),
      .rdata(ram_rdata)
  );

  assign done_valid  = s2_valid && s2_write && !s2_maint;
  assign maint_write = s2_valid && s2_write && s2_maint;
  assign done_client = s2_client;
  assign done_spill  = s2_spill;
  assign done_addr   = s2_addr;

  always_comb begin
    done_cells = '0;
    for (int lane = 0; lane < SBUF_LANES; lane++) done_cells += 4'(s2_lanes[lane]);
  end

  // stage 3: read data out of the macros
  logic                      s3_valid;
  logic       [CLIENT_W-1:0] s3_client;
  sbuf_addr_t                s3_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid && !s2_write;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && !s2_write) begin
      s3_client <= s2_client;
      s3_addr   <= s2_addr;
    end
  end

  // decode
  sbuf_data_t  s3_data;
  sbuf_lanes_t s3_corrected;
  sbuf_lanes_t s3_uncorrectable;

  for (genvar lane = 0; lane < SBUF_LANES; lane++) begin : gen_dec
    msw_ecc_dec u_dec (
        .code         (ram_rdata[lane*ECC_CODE_W+:ECC_CODE_W]),
        .data         (s3_data[lane*ECC_DATA_W+:ECC_DATA_W]),
        .corrected    (s3_corrected[lane]),
        .uncorrectable(s3_uncorrectable[lane])
    );
  end

  // scrub: the corrected lanes of a read are written back in a cycle with no
  // client request here. A write that reaches the macros after the read owns
  // the lanes it writes, so those lanes are taken out of the scrub, up to the
  // one in stage 1 when the scrub is issued.
  logic        scrub_valid;
  sbuf_lanes_t scrub_lanes;
  sbuf_lanes_t s1_hit;
  sbuf_lanes_t s2_hit;
  sbuf_lanes_t s3_fixable;
  logic        scrub_load;

  assign s1_hit = (s1_valid && s1_write && (s1_addr == scrub_addr)) ? s1_lanes : '0;
  assign s2_hit = (s2_valid && s2_write && (s2_addr == scrub_addr)) ? s2_lanes : '0;
  assign scrub_live = scrub_lanes & ~s1_hit & ~s2_hit;
  assign scrub_issue = scrub_valid && !init_valid && (request == '0) && (scrub_live != '0);

  assign s3_fixable = s3_corrected & ~s3_uncorrectable &
      ((s2_valid && s2_write && (s2_addr == s3_addr)) ? ~s2_lanes : '1);
  assign scrub_load = s3_valid && (s3_fixable != '0) &&
      (!scrub_valid || scrub_issue || (scrub_live == '0));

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
      scrub_addr  <= s3_addr;
      scrub_data  <= s3_data;
      scrub_lanes <= s3_fixable;
    end else if (scrub_valid) begin
      scrub_lanes <= scrub_lanes & ~s2_hit;
    end
  end

  // stage 4: return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      evt_valid <= 1'b0;
    end else begin
      rsp_valid <= s3_valid;
      evt_valid <= s3_valid && ((|s3_corrected) || (|s3_uncorrectable));
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      rsp_client <= s3_client;
      rsp_data <= s3_data;
      rsp_poison <= s3_uncorrectable;
      evt_uncorrectable <= |s3_uncorrectable;
      evt_addr <= s3_addr;
    end
  end

endmodule
