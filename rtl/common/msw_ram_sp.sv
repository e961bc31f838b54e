module msw_ram_sp #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 39,
    parameter int LANES = 1
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic [        LANES-1:0] we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int LANE_W = WIDTH / LANES;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;

  // macro geometry
  localparam int MACRO_DEPTH = 2048;
  localparam int MACRO_WIDTH = 39;
  localparam int MACRO_ADDR_W = 11;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int LANE_COLS = (LANE_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int COLS = LANES * LANE_COLS;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (WIDTH % LANES != 0) begin : gen_bad_lanes
    $error("msw_ram_sp: WIDTH %0d is not a multiple of LANES %0d", WIDTH, LANES);
  end

  if (!USE_MACRO) begin : gen_flops
    logic [LANES-1:0][LANE_W-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (we[lane]) mem[addr][lane] <= wdata[lane*LANE_W+:LANE_W];
        end
        rdata <= mem[addr];
      end
    end

  end else begin : gen_macros
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_q;
    logic [(1<<ROW_W)-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [LANES-1:0][LANE_COLS*MACRO_WIDTH-1:0] wdata_padded;

    // address split
    if (ADDR_W > MACRO_ADDR_W) begin : gen_row_addr
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : gen_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row = '0;
    end

    always_ff @(posedge clk) begin
      if (en) row_q <= row;
    end

    always_comb begin
      wdata_padded = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        wdata_padded[lane][LANE_W-1:0] = wdata[lane*LANE_W+:LANE_W];
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        localparam int LANE = c / LANE_COLS;
        localparam int LANE_COL = c % LANE_COLS;
        logic select;

        assign select = en && (row == ROW_W'(r));

        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we[LANE]),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[LANE][LANE_COL*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // spare entries keep the row select inside the array
    for (genvar r = ROWS; r < (1 << ROW_W); r++) begin : gen_spare_row
      assign row_rdata[r] = '0;
    end

    // drop the padding of each lane
    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        rdata[lane*LANE_W+:LANE_W] = row_rdata[row_q][lane*LANE_COLS*MACRO_WIDTH+:LANE_W];
      end
    end
  end

endmodule
