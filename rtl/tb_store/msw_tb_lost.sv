module msw_tb_lost
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter  int PES       = 64,
    localparam int PE_W      = $clog2(PES),
    // The packer lags the active set by the encoder, the assembly and at most a full record
    // queue, well under eight blocks, so eight blocks of history cover the block it loses.
    localparam int HISTORY   = 8,
    localparam int HISTORY_W = $clog2(HISTORY)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic     [              2:0] group_log2,
    input  core_id_t                     group_pos,
    input  logic                         step_valid,
    input  logic                         step_any,
    input  logic     [ACTIVE_PASS_W-1:0] step_pass,
    input  logic     [         PE_W-1:0] step_pe,
    input  logic                         lose,
    input  logic     [    HISTORY_W-1:0] lose_block,
    output qlen_t                        lost_row
);

  // slot of the next step, and the block that the next first step opens
  logic [BLOCK_STEP_W-1:0] slot;
  logic [   HISTORY_W-1:0] block;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slot  <= '0;
      block <= '0;
    end else if (step_valid) begin
      slot <= slot + 1'b1;
      if (slot == '0) block <= block + 1'b1;
    end
  end

  // query row of the step's first cell, the smallest of the step
  logic                  row_valid;
  logic                  row_any;
  logic                  row_first;
  logic  [HISTORY_W-1:0] row_block;
  qlen_t                 row;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) row_valid <= 1'b0;
    else row_valid <= step_valid;
    row_any <= step_any;
    row_first <= slot == '0;
    row_block <= block;
    row <= qlen_t'(((32'(step_pass) << PE_W) << group_log2) | (32'(group_pos) << PE_W) |
                   32'(step_pe));
  end

  logic row_counts;
  assign row_counts = row_valid && row_any;

  // smallest row from each recent block's first step on
  qlen_t [HISTORY-1:0] since;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < HISTORY; entry++) begin
      if (!rst_n || clear) begin
        since[entry] <= LOST_ROW_NONE;
      end else if (row_valid && row_first && row_block == HISTORY_W'(entry)) begin
        since[entry] <= row_any ? row : LOST_ROW_NONE;
      end else if (row_counts && row < since[entry]) begin
        since[entry] <= row;
      end
    end
  end

  // every block from the lost one on is lost
  qlen_t lose_from;
  logic  lost;

  assign lose_from = (row_counts && row < since[lose_block]) ? row : since[lose_block];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      lost <= 1'b0;
      lost_row <= LOST_ROW_NONE;
    end else if (lose) begin
      lost <= 1'b1;
      lost_row <= lose_from;
    end else if (lost && row_counts && row < lost_row) begin
      lost_row <= row;
    end
  end

endmodule
