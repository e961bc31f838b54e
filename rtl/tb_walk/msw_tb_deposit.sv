module msw_tb_deposit #(
    parameter int ELEMS  = 64,
    parameter int ELEM_W = 1
) (
    input  logic [ELEMS-1:0]             mask,
    input  logic [ELEMS-1:0][ELEM_W-1:0] compact,
    output logic [ELEMS-1:0][ELEM_W-1:0] spread
);

  localparam int LEVELS = (ELEMS > 1) ? $clog2(ELEMS) : 1;
  localparam int GAP_W = LEVELS + 1;

  typedef struct packed {
    logic             used;
    logic [GAP_W-1:0] gap;
  } route_t;

  logic   [ELEMS-1:0][GAP_W-1:0]             gap;
  route_t [ LEVELS:0][ELEMS-1:0]             route;
  logic   [ LEVELS:0][ELEMS-1:0][ELEM_W-1:0] stage;

  // zeros below every position, by a log-depth prefix sum
  logic   [ LEVELS:0][ELEMS-1:0][ GAP_W-1:0] sums;

  for (genvar k = 0; k < ELEMS; k++) begin : gen_zero
    if (k == 0) begin : gen_first
      assign sums[0][k] = '0;
    end else begin : gen_next
      assign sums[0][k] = GAP_W'(!mask[k-1]);
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : gen_sum
    for (genvar k = 0; k < ELEMS; k++) begin : gen_pos
      if (k >= (1 << level)) begin : gen_add
        assign sums[level+1][k] = sums[level][k] + sums[level][k-(1<<level)];
      end else begin : gen_keep
        assign sums[level+1][k] = sums[level][k];
      end
    end
  end

  assign gap = sums[LEVELS];

  // the move of every set bit, taken through the compress network, gives the
  // routes of the expand network level by level
  always_comb begin
    for (int k = 0; k < ELEMS; k++) begin
      route[0][k].used = mask[k];
      route[0][k].gap  = mask[k] ? gap[k] : '0;
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int x = 0; x < ELEMS; x++) begin
        route[level+1][x] = '0;
        if (route[level][x].used && !route[level][x].gap[level])
          route[level+1][x] = route[level][x];
        if (x + (1 << level) < ELEMS) begin
          if (route[level][x+(1<<level)].used && route[level][x+(1<<level)].gap[level])
            route[level+1][x] = route[level][x+(1<<level)];
        end
      end
    end
  end

  // expand, the largest moves first
  always_comb begin
    stage[LEVELS] = compact;
    for (int level = LEVELS - 1; level >= 0; level--) begin
      for (int x = 0; x < ELEMS; x++) begin
        stage[level][x] = stage[level+1][x];
        if (x >= (1 << level) && route[level][x].gap[level])
          stage[level][x] = stage[level+1][x-(1<<level)];
      end
    end
    for (int k = 0; k < ELEMS; k++) spread[k] = mask[k] ? stage[0][k] : '0;
  end

endmodule
