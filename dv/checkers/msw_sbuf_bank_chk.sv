module msw_sbuf_bank_chk
  import msw_pkg::*;
#(
    parameter int CLIENTS = 17,
    parameter int CODE_W  = SBUF_LANES * ECC_CODE_W,
    parameter int ROW_W   = $clog2(SBUF_BANK_DEPTH)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        fill_active,
    input logic                        fill_issue,
    input logic        [  CLIENTS-1:0] rd_request,
    input logic        [  CLIENTS-1:0] wr_request,
    input logic                        access_valid,
    input logic                        access_maint,
    input logic        [2*CLIENTS-1:0] grant,
    input logic                        ram_en,
    input sbuf_lanes_t                 ram_we,
    input logic        [    ROW_W-1:0] ram_addr,
    input logic        [   CODE_W-1:0] ram_wdata,
    input logic                        maint_write,
    input logic                        done_valid
);

  // fill writes reach the macros the cycle after they are issued
  logic fill_s1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_s1 <= 1'b0;
    end else begin
      fill_s1 <= fill_issue;
    end
  end

  // code last written to every lane of every row
  logic [ECC_CODE_W-1:0] shadow     [int];
  logic                  scrub_ok;
  int                    scrub_lane;

  always_comb begin
    scrub_ok   = 1'b1;
    scrub_lane = 0;
    if (maint_write && !fill_s1) begin
      for (int lane = 0; lane < SBUF_LANES; lane++) begin
        if (ram_we[lane]) begin
          int key;
          key = int'(ram_addr) * SBUF_LANES + lane;
          if (!shadow.exists(key) || (shadow[key] != ram_wdata[lane*ECC_CODE_W+:ECC_CODE_W])) begin
            scrub_ok   = 1'b0;
            scrub_lane = lane;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ram_en) begin
      for (int lane = 0; lane < SBUF_LANES; lane++) begin
        if (ram_we[lane])
          shadow[int'(ram_addr)*SBUF_LANES+lane] = ram_wdata[lane*ECC_CODE_W+:ECC_CODE_W];
      end
    end
  end

  // a scrub writes back what the last write left there, so it never undoes a newer write
  scrub_restores_last_write :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_ok)
  else $error("%m: scrub of row %0d lane %0d differs from the last write", ram_addr, scrub_lane);

  // scrubs take only cycles that no client asks for, and the fill only cycles
  // without a grant
  scrub_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && access_maint && !fill_issue |-> (rd_request == '0) && (wr_request == '0))
  else $error("%m: scrub took a cycle a client asked for");

  fill_without_grant :
  assert property (@(posedge clk) disable iff (!rst_n) fill_issue |-> (grant == '0))
  else $error("%m: client granted in a fill cycle");

  fill_and_scrub_not_acked :
  assert property (@(posedge clk) disable iff (!rst_n) maint_write |-> !done_valid)
  else $error("%m: fill or scrub write acknowledged");

  // the fill writes every row once, and a client reaches only filled rows
  int fill_rows;
  bit filled[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_rows = 0;
      filled.delete();
    end else if (maint_write && fill_s1) begin
      filled[int'(ram_addr)] = 1'b1;
      fill_rows++;
    end
  end

  fill_writes_each_row_once :
  assert property (@(posedge clk) disable iff (!rst_n) maint_write && fill_s1 |-> !filled.exists(
      int'(ram_addr)
  ))
  else $error("%m: fill wrote row %0d twice", ram_addr);

  fill_covers_every_row :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      fill_active, 3
  ) && !$past(
      fill_active, 2
  ) |-> fill_rows == SBUF_BANK_DEPTH)
  else $error("%m: fill wrote %0d rows", fill_rows);

  client_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) ram_en && !maint_write |-> filled.exists(
      int'(ram_addr)
  ))
  else $error("%m: client access to row %0d before its fill", ram_addr);

endmodule

bind msw_sbuf_bank msw_sbuf_bank_chk #(
    .CLIENTS(CLIENTS)
) u_sbuf_bank_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fill_active (fill_active),
    .fill_issue  (fill_issue),
    .grant       (grant),
    .rd_request  (rd_request),
    .wr_request  (wr_request),
    .access_valid(access_valid),
    .access_maint(access_maint),
    .ram_en      (u_ram.en),
    .ram_we      (u_ram.we),
    .ram_addr    (u_ram.addr),
    .ram_wdata   (u_ram.wdata),
    .maint_write (maint_write),
    .done_valid  (done_valid)
);
