module msw_tb_want
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter  int PES   = 64,
    parameter  int AHEAD = 4,
    localparam int PE_W  = $clog2(PES)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        single_core,
    input  rel_step_t                   jump,
    input  logic      [BLOCK_INDEX_W:0] blocks,
    input  logic                        walking,
    input  rel_step_t                   here_step,
    input  logic      [       PE_W-1:0] here_pe,
    input  seg_id_t                     here_id,
    output logic                        ahead_known,
    output logic      [      AHEAD-1:0] ahead_valid,
    output seg_id_t   [      AHEAD-1:0] ahead_id
);

  localparam int DIST_W = $clog2(AHEAD + 2);
  localparam int DIST_MAX = AHEAD + 1;

  function automatic logic in_store(input rel_step_t step, input logic [BLOCK_INDEX_W:0] stored);
    return !step[REL_W-1] && (BLOCK_INDEX_W + 1)'(step >>> BLOCK_STEP_W) < stored;
  endfunction

  // segments from a down to b, saturated past the list
  function automatic logic [DIST_W-1:0] distance(input seg_id_t a, input seg_id_t b);
    logic [BLOCK_INDEX_W-1:0] blocks_apart;
    int count;
    blocks_apart = a.block - b.block;
    if (blocks_apart > BLOCK_INDEX_W'(DIST_MAX / SEGMENTS + 1)) return DIST_W'(DIST_MAX);
    count = SEGMENTS * int'(blocks_apart) + int'(a.part) - int'(b.part);
    if (count < 0) return '0;
    if (count > DIST_MAX) return DIST_W'(DIST_MAX);
    return DIST_W'(count);
  endfunction

  // diagonal run to PE 0 and the landing in the previous pass
  logic      a_valid;
  seg_id_t   a_here;
  rel_step_t a_top;
  rel_step_t a_land;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) a_valid <= 1'b0;
    else a_valid <= walking;
    a_here <= here_id;
    a_top  <= here_step - rel_step_t'({here_pe, 1'b0});
    a_land <= here_step - rel_step_t'({here_pe, 1'b0}) - rel_step_t'(2) + jump;
  end

  // the same two pass boundaries one pass earlier
  logic      b_valid;
  seg_id_t   b_here;
  seg_id_t   b_top;
  seg_id_t   b_land;
  logic      b_land_ok;
  rel_step_t b_next_top;
  rel_step_t b_next_land;

  always_ff @(posedge clk) begin
    seg_id_t top;
    seg_id_t land;
    logic [SEG_ROW_W-1:0] unused_row;
    if (!rst_n || clear) b_valid <= 1'b0;
    else b_valid <= a_valid;
    seg_of(a_top, top, unused_row);
    seg_of(a_land, land, unused_row);
    b_here      <= a_here;
    b_top       <= top;
    b_land      <= land;
    b_land_ok   <= single_core && in_store(a_land, blocks);
    b_next_top  <= a_land - rel_step_t'(2 * (PES - 1));
    b_next_land <= a_land - rel_step_t'(2 * PES) + jump;
  end

  logic                 c_valid;
  seg_id_t              c_here;
  seg_id_t              c_land;
  logic                 c_land_ok;
  seg_id_t              c_next_top;
  seg_id_t              c_next_land;
  logic                 c_next_land_ok;
  logic    [DIST_W-1:0] c_first_run;

  always_ff @(posedge clk) begin
    seg_id_t next_top;
    seg_id_t next_land;
    logic [SEG_ROW_W-1:0] unused_row;
    if (!rst_n || clear) c_valid <= 1'b0;
    else c_valid <= b_valid;
    seg_of(b_next_top, next_top, unused_row);
    seg_of(b_next_land, next_land, unused_row);
    c_here <= b_here;
    c_land <= b_land;
    c_land_ok <= b_land_ok;
    c_next_top <= next_top;
    c_next_land <= next_land;
    c_next_land_ok <= b_land_ok && in_store(b_next_land, blocks);
    c_first_run <= single_core ? distance(b_here, b_top) : DIST_W'(DIST_MAX);
  end

  // segments in walk order: this pass, then the landing pass, then the one before
  logic [DIST_W-1:0] land_run;

  assign land_run = distance(c_land, c_next_top) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ahead_known <= 1'b0;
      ahead_valid <= '0;
    end else begin
      ahead_known <= c_valid;
      for (int n = 1; n <= AHEAD; n++) begin
        seg_id_t back;
        logic below;
        ahead_valid[n-1] <= 1'b0;
        if (n <= int'(c_first_run)) begin
          seg_back(c_here, n, back, below);
          ahead_valid[n-1] <= c_valid && !below;
          ahead_id[n-1] <= back;
        end
        for (int land = 0; land < AHEAD; land++) begin
          if (n == int'(c_first_run) + 1 + land && land < int'(land_run)) begin
            seg_back(c_land, land, back, below);
            ahead_valid[n-1] <= c_valid && c_land_ok && !below;
            ahead_id[n-1] <= back;
          end
          for (int next = 0; next < AHEAD; next++) begin
            if (n == int'(c_first_run) + 1 + land && land == int'(land_run) + next) begin
              seg_back(c_next_land, next, back, below);
              ahead_valid[n-1] <= c_valid && c_next_land_ok && !below;
              ahead_id[n-1] <= back;
            end
          end
        end
      end
    end
  end

endmodule
