module msw_sbuf_bank_chk
  import msw_pkg::*;
#(
    parameter int CLIENTS = 17,
    parameter int CODE_W  = SBUF_LANES * ECC_CODE_W,
    parameter int ROW_W   = $clog2(SBUF_BANK_DEPTH)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      init_valid,
    input logic        [CLIENTS-1:0] rd_request,
    input logic        [CLIENTS-1:0] wr_request,
    input logic                      access_valid,
    input logic                      access_maint,
    input logic                      ram_en,
    input sbuf_lanes_t               ram_we,
    input logic        [  ROW_W-1:0] ram_addr,
    input logic        [ CODE_W-1:0] ram_wdata,
    input logic                      maint_write,
    input logic                      done_valid
);

  // fill writes reach the macros two cycles after the fill request
  logic       fill_s1;
  logic       fill_s2;
  logic [1:0] out_of_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_s1 <= 1'b0;
      fill_s2 <= 1'b0;
      out_of_reset <= '0;
    end else begin
      fill_s1 <= init_valid;
      fill_s2 <= fill_s1;
      out_of_reset <= {out_of_reset[0], 1'b1};
    end
  end

  // code last written to every lane of every row
  logic [ECC_CODE_W-1:0] shadow     [int];
  logic                  scrub_ok;
  int                    scrub_lane;

  always_comb begin
    scrub_ok   = 1'b1;
    scrub_lane = 0;
    if (maint_write && !fill_s2) begin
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

  // scrubs take only cycles that no client asks for
  scrub_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && access_maint && !init_valid |-> (rd_request == '0) && (wr_request == '0))
  else $error("%m: scrub took a cycle a client asked for");

  fill_and_scrub_not_acked :
  assert property (@(posedge clk) disable iff (!rst_n) maint_write |-> !done_valid)
  else $error("%m: fill or scrub write acknowledged");

  // every row is written once by the fill before the fill ends
  int fill_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) fill_rows <= 0;
    else if (maint_write && fill_s2) fill_rows <= fill_rows + 1;
  end

  fill_covers_every_row :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset[1] && $fell(
      fill_s2
  ) |-> fill_rows == SBUF_BANK_DEPTH)
  else $error("%m: fill wrote %0d rows", fill_rows);

endmodule

bind msw_sbuf_bank msw_sbuf_bank_chk #(
    .CLIENTS(CLIENTS)
) u_sbuf_bank_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_valid  (init_valid),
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
