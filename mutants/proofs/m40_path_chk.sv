module m40_path_chk
  import msw_trace_pkg::*;
#(
    parameter  int PES   = 16,
    localparam int CELLS = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic      [            2:0]            phase,
    input logic                                   start,
    input rel_step_t                              jump,
    input logic      [BLOCK_INDEX_W:0]            blocks,
    input rel_step_t                              start_step,
    input logic      [      CELLS-1:0]            place_valid,
    input rel_step_t [      CELLS-1:0]            place_step,
    input rel_step_t [      CELLS-1:0][CELLS-1:0] ahead_step
);

  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] LOAD = 3'd1;
  localparam logic [2:0] RUN = 3'd2;

  function automatic logic stored(input rel_step_t step, input logic [BLOCK_INDEX_W:0] count);
    return !step[REL_STEP_W-1] && (BLOCK_INDEX_W + 1)'(step >>> BLOCK_STEP_W) < count;
  endfunction

  // the drawn and the mutated test of a cell agree on this step
  function automatic logic agree(input rel_step_t step, input logic [BLOCK_INDEX_W:0] count);
    return (!step[REL_STEP_W-1] && (BLOCK_INDEX_W + 1)'(step >>> BLOCK_STEP_W) < count) ==
        (!step[REL_STEP_W-1] || (BLOCK_INDEX_W + 1)'(step >>> BLOCK_STEP_W) < count);
  endfunction

  // a walk starts at a cell the store holds
  always_comb begin
    if (rst_n && phase == IDLE && start) assume (stored(start_step, blocks));
  end

  always_comb begin
    if (rst_n && (phase == LOAD || phase == RUN)) begin
      assert (stored(place_step[0], blocks));
    end
    if (rst_n && phase == RUN) begin
      for (int c = 1; c < CELLS; c++) begin
        assert (place_step[c] < place_step[0]);
        assert (place_step[c] >= place_step[0] - rel_step_t'(2) + jump);
        assert (!place_valid[c] || stored(place_step[c], blocks));
      end
    end
    if (rst_n && phase == LOAD) begin
      for (int move = 1; move < CELLS; move++) assert (agree(ahead_step[0][move], blocks));
    end
    if (rst_n && phase == RUN) begin
      for (int from = 0; from < CELLS; from ++) begin
        for (int move = 1; move < CELLS; move++) assert (agree(ahead_step[from][move], blocks));
      end
    end
    if (rst_n && phase == IDLE && start) assert (agree(start_step, blocks));
  end

endmodule

bind msw_tb_path m40_path_chk #(
    .PES(PES)
) u_m40_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .start(start),
    .jump(jump),
    .blocks(blocks),
    .start_step(start_cell.step),
    .place_valid({place[3].valid, place[2].valid, place[1].valid, place[0].valid}),
    .place_step({place[3].step, place[2].step, place[1].step, place[0].step}),
    .ahead_step({
      ahead[3][3].step,
      ahead[3][2].step,
      ahead[3][1].step,
      ahead[3][0].step,
      ahead[2][3].step,
      ahead[2][2].step,
      ahead[2][1].step,
      ahead[2][0].step,
      ahead[1][3].step,
      ahead[1][2].step,
      ahead[1][1].step,
      ahead[1][0].step,
      ahead[0][3].step,
      ahead[0][2].step,
      ahead[0][1].step,
      ahead[0][0].step
    })
);
