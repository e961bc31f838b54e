module msw_tb_want
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int AHEAD = 4,
    parameter int LANDINGS = 3,
    localparam int PE_W = $clog2(PES)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          single_core,
    input  rel_step_t                     jump,
    input  rel_step_t   [   LANDINGS-1:0] land_shift,
    input  logic        [BLOCK_INDEX_W:0] blocks,
    input  logic                          walking,
    input  rel_step_t                     here_step,
    input  logic        [       PE_W-1:0] here_pe,
    input  walk_state_e                   here_state,
    input  seg_id_t                       here_id,
    output logic                          ahead_known,
    output logic        [      AHEAD-1:0] ahead_valid,
    output seg_id_t     [      AHEAD-1:0] ahead_id,
    output logic        [   LANDINGS-1:0] land_valid,
    output seg_id_t     [   LANDINGS-1:0] land_id
);

  localparam int DIST_W = $clog2(AHEAD + 2);
  localparam int DIST_MAX = AHEAD + 1;

  // a left run keeps this many segments of its pass ahead before the landings
  localparam int LEFT_RUN = 4;

  function automatic logic in_store(input rel_step_t step, input logic [BLOCK_INDEX_W:0] stored);
    return !step[REL_STEP_W-1] && (BLOCK_INDEX_W + 1)'(step >>> BLOCK_STEP_W) < stored;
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

  // An up run lands in the previous pass as many as PES steps above a diagonal run and reaches
  // PE 0 again after PES - 1 moves, so the F state follows the up run through the landings.
  logic      a_valid;
  logic      a_left;
  logic      a_up;
  seg_id_t   a_here;
  rel_step_t a_top;
  rel_step_t a_land;
  rel_step_t a_floor;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) a_valid <= 1'b0;
    else a_valid <= walking;
    a_left <= here_state == WALK_E;
    a_up   <= here_state == WALK_F;
    a_here <= here_id;
    a_top  <= here_step - rel_step_t'({here_pe, 1'b0});
    if (here_state == WALK_F) begin
      a_land  <= here_step - rel_step_t'(here_pe) - rel_step_t'(1) + jump;
      a_floor <= here_step - rel_step_t'(here_pe) + jump - rel_step_t'(2 * PES - 1);
    end else begin
      a_land  <= here_step - rel_step_t'({here_pe, 1'b0}) - rel_step_t'(2) + jump;
      a_floor <= here_step - rel_step_t'({here_pe, 1'b0}) + jump - rel_step_t'(2 * (PES - 1) + 2);
    end
  end

  // the landings of the next passes, each with the bottom step of its run
  rel_step_t pass_back;
  rel_step_t up_back;

  assign pass_back = jump - rel_step_t'(2 * PES);
  assign up_back   = jump - rel_step_t'(PES);

  logic                     b_valid;
  logic                     b_left;
  seg_id_t                  b_here;
  seg_id_t                  b_top;
  rel_step_t [LANDINGS-1:0] b_land;
  rel_step_t [LANDINGS-1:0] b_bottom;

  always_ff @(posedge clk) begin
    seg_id_t top;
    logic [SEG_ROW_W-1:0] unused_row;
    if (!rst_n || clear) b_valid <= 1'b0;
    else b_valid <= a_valid;
    seg_of(a_top, top, unused_row);
    b_left <= a_left;
    b_here <= a_here;
    b_top  <= top;
    for (int land = 0; land < LANDINGS; land++) begin
      b_land[land] <= a_land + rel_step_t'(land) * (a_up ? up_back : pass_back) + land_shift[land];
      b_bottom[land] <= a_floor + rel_step_t'(land) * (a_up ? up_back : pass_back) +
          land_shift[land];
    end
  end

  logic                   c_valid;
  seg_id_t                c_here;
  logic    [  DIST_W-1:0] c_first_run;
  seg_id_t [LANDINGS-1:0] c_land;
  seg_id_t [LANDINGS-1:0] c_bottom;
  logic    [LANDINGS-1:0] c_land_ok;

  always_ff @(posedge clk) begin
    logic [SEG_ROW_W-1:0] unused_row;
    seg_id_t landing;
    seg_id_t bottom_id;
    if (!rst_n || clear) c_valid <= 1'b0;
    else c_valid <= b_valid;
    c_here <= b_here;
    if (!single_core) c_first_run <= DIST_W'(DIST_MAX);
    else if (b_left && distance(b_here, b_top) < DIST_W'(LEFT_RUN))
      c_first_run <= DIST_W'(LEFT_RUN);
    else c_first_run <= distance(b_here, b_top);
    for (int land = 0; land < LANDINGS; land++) begin
      seg_of(b_land[land], landing, unused_row);
      seg_of(b_bottom[land], bottom_id, unused_row);
      c_land[land] <= landing;
      c_bottom[land] <= bottom_id;
      // a left run moves the landings down one step a move, so only the first is kept
      c_land_ok[land] <= single_core && in_store(b_land[land], blocks) && (land == 0 || !b_left);
    end
  end

  // where each landing's run starts in the list
  logic                               d_valid;
  seg_id_t                            d_here;
  logic    [  DIST_W-1:0]             d_first_run;
  seg_id_t [LANDINGS-1:0]             d_land;
  logic    [LANDINGS-1:0]             d_land_ok;
  logic    [LANDINGS-1:0][DIST_W-1:0] d_start;
  logic    [LANDINGS-1:0][DIST_W-1:0] d_run;

  always_ff @(posedge clk) begin
    logic [DIST_W:0] start;
    if (!rst_n || clear) d_valid <= 1'b0;
    else d_valid <= c_valid;
    d_here <= c_here;
    d_first_run <= c_first_run;
    d_land <= c_land;
    start = {1'b0, c_first_run};
    for (int land = 0; land < LANDINGS; land++) begin
      d_start[land] <= (start > (DIST_W + 1)'(DIST_MAX)) ? DIST_W'(DIST_MAX) : DIST_W'(start);
      d_run[land] <= distance(c_land[land], c_bottom[land]) + 1'b1;
      d_land_ok[land] <= c_land_ok[land] && (land == 0 || c_land_ok[land-1]);
      start = start + (DIST_W + 1)'(distance(c_land[land], c_bottom[land])) + 1'b1;
    end
  end

  assign land_valid = d_valid ? d_land_ok : '0;
  assign land_id = d_land;

  // segments in walk order: this pass, then each landing pass in turn
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ahead_known <= 1'b0;
      ahead_valid <= '0;
    end else begin
      ahead_known <= d_valid;
      for (int n = 1; n <= AHEAD; n++) begin
        seg_id_t back;
        logic below;
        ahead_valid[n-1] <= 1'b0;
        if (n <= int'(d_first_run)) begin
          seg_back(d_here, n, back, below);
          ahead_valid[n-1] <= d_valid && !below;
          ahead_id[n-1] <= back;
        end
        for (int land = 0; land < LANDINGS; land++) begin
          for (int run = 0; run < AHEAD; run++) begin
            if (n == int'(d_start[land]) + 1 + run && run < int'(d_run[land])) begin
              seg_back(d_land[land], run, back, below);
              ahead_valid[n-1] <= d_valid && d_land_ok[land] && !below;
              ahead_id[n-1] <= back;
            end
          end
        end
      end
    end
  end

endmodule
