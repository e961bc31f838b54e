module m40_path
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter  int PES   = 16,
    localparam int PE_W  = $clog2(PES),
    localparam int ROW_W = PES * PTR_W
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          clear,
    input logic                                          single_core,
    input rel_step_t                                     jump,
    input step_t                                         first_step,
    input logic        [BLOCK_INDEX_W:0]                 blocks,
    input logic                                          start,
    input row_t                                          start_row,
    input col_t                                          start_col,
    input step_t                                         start_step,
    input logic        [       PE_W-1:0]                 start_pe,
    input walk_state_e                                   start_state,
    input logic        [            3:0]                 cell_ready,
    input logic        [            3:0]                 cell_poisoned,
    input logic        [            3:0][ROW_SLOT_W-1:0] cell_slot,
    input logic        [   DECODERS-1:0][     ROW_W-1:0] read_data,
    input logic                                          primed,
    input logic                                          used_busy,
    input logic                                          used_poisoned,
    input logic                                          op_ready
);

  msw_tb_path #(
      .PES(PES)
  ) u_path (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .single_core    (single_core),
      .jump           (jump),
      .first_step     (first_step),
      .blocks         (blocks),
      .start          (start),
      .start_row      (start_row),
      .start_col      (start_col),
      .start_step     (start_step),
      .start_pe       (start_pe),
      .start_state    (start_state),
      .walking        (),
      .here_step      (),
      .here_pe        (),
      .here_state     (),
      .cell_valid     (),
      .cell_id        (),
      .cell_row       (),
      .cell_ready     (cell_ready),
      .cell_poisoned  (cell_poisoned),
      .cell_slot      (cell_slot),
      .demand_valid   (),
      .demand_id      (),
      .read_enable    (),
      .read_addr      (),
      .read_slot      (),
      .read_data      (read_data),
      .primed         (primed),
      .used_busy      (used_busy),
      .used_poisoned  (used_poisoned),
      .op_valid       (),
      .op             (),
      .op_ready       (op_ready),
      .proceed        (1'b1),
      .finish         (),
      .finish_leave   (),
      .finish_row     (),
      .finish_col     (),
      .finish_state   (),
      .finish_poisoned()
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // one job: the context and the store's final block count hold still
  logic                        held_single_core;
  rel_step_t                   held_jump;
  step_t                       held_first_step;
  logic      [BLOCK_INDEX_W:0] held_blocks;

  always_ff @(posedge clk) begin
    held_single_core <= single_core;
    held_jump <= jump;
    held_first_step <= first_step;
    held_blocks <= blocks;
  end

  always_comb begin
    if (started) begin
      assume (single_core == held_single_core);
      assume (jump == held_jump);
      assume (first_step == held_first_step);
      assume (blocks == held_blocks);
    end
    // the period exceeds twice the PEs and fits its field, and the index holds 2048 blocks
    assume (jump < 0);
    assume (jump >= rel_step_t'(2 * PES - (2 ** PERIOD_W - 1)));
    assume (blocks != '0);
    assume (blocks <= (BLOCK_INDEX_W + 1)'(TB_INDEX_DEPTH));
  end

endmodule
