module msw_host_sum #(
    parameter  int COUNT  = 16,
    parameter  int WIDTH  = 7,
    localparam int LEVELS = (COUNT > 1) ? $clog2(COUNT) : 1,
    localparam int SUM_W  = WIDTH + LEVELS
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [COUNT-1:0][WIDTH-1:0] value,
    output logic [SUM_W-1:0]            sum
);

  localparam int LEAVES = 1 << LEVELS;

  logic [SUM_W-1:0] node[LEVELS+1][LEAVES];

  // input register
  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : gen_leaf
    if (leaf < COUNT) begin : gen_used
      always_ff @(posedge clk) begin
        if (!rst_n) node[0][leaf] <= '0;
        else node[0][leaf] <= SUM_W'(value[leaf]);
      end
    end else begin : gen_pad
      assign node[0][leaf] = '0;
    end
  end

  // one register per level of the tree
  for (genvar level = 0; level < LEVELS; level++) begin : gen_level
    for (genvar pair = 0; pair < (LEAVES >> (level + 1)); pair++) begin : gen_pair
      always_ff @(posedge clk) begin
        if (!rst_n) node[level+1][pair] <= '0;
        else node[level+1][pair] <= node[level][2*pair] + node[level][2*pair+1];
      end
    end
  end

  assign sum = node[LEVELS][0];

endmodule
