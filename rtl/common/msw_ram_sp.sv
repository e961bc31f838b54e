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
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS;

  // single-port macro shapes, area in 0.001 um2
  localparam int RAM7_2048X39 = 0;
  localparam int RAM7_256X256 = 1;
  localparam int RAM7_64X256 = 2;
  localparam int RAM7_256X32 = 3;
  localparam int RAM7_128X64 = 4;
  localparam int RAM7_256X34 = 5;
  localparam int RAM7_64X21 = 6;
  localparam int RAM7_64X25 = 7;
  localparam int RAM7_64X28 = 8;
  localparam int RAM_256X128 = 9;
  localparam int RAM_256X64 = 10;
  localparam int RAM_32X46 = 11;
  localparam int RAM_512X8 = 12;
  localparam int RAM_64X20 = 13;
  localparam int RAM_64X22 = 14;
  localparam int SHAPES = 15;

  function automatic int shape_depth(input int shape);
    case (shape)
      RAM7_256X256: return 256;
      RAM7_64X256: return 64;
      RAM7_256X32: return 256;
      RAM7_128X64: return 128;
      RAM7_256X34: return 256;
      RAM7_64X21: return 64;
      RAM7_64X25: return 64;
      RAM7_64X28: return 64;
      RAM_256X128: return 256;
      RAM_256X64: return 256;
      RAM_32X46: return 32;
      RAM_512X8: return 512;
      RAM_64X20: return 64;
      RAM_64X22: return 64;
      default: return 2048;
    endcase
  endfunction

  function automatic int shape_width(input int shape);
    case (shape)
      RAM7_256X256: return 256;
      RAM7_64X256: return 256;
      RAM7_256X32: return 32;
      RAM7_128X64: return 64;
      RAM7_256X34: return 34;
      RAM7_64X21: return 21;
      RAM7_64X25: return 25;
      RAM7_64X28: return 28;
      RAM_256X128: return 128;
      RAM_256X64: return 64;
      RAM_32X46: return 46;
      RAM_512X8: return 8;
      RAM_64X20: return 20;
      RAM_64X22: return 22;
      default: return 39;
    endcase
  endfunction

  function automatic int shape_area(input int shape);
    case (shape)
      RAM7_256X256: return 2751883;
      RAM7_64X256: return 1517411;
      RAM7_256X32: return 343985;
      RAM7_128X64: return 343985;
      RAM7_256X34: return 365484;
      RAM7_64X21: return 56435;
      RAM7_64X25: return 67185;
      RAM7_64X28: return 75247;
      RAM_256X128: return 1375941;
      RAM_256X64: return 687971;
      RAM_32X46: return 61810;
      RAM_512X8: return 171993;
      RAM_64X20: return 53748;
      RAM_64X22: return 59122;
      default: return 3353857;
    endcase
  endfunction

  // a lane takes whole macro columns, because the macros have no write mask
  function automatic int shape_macros(input int shape);
    return ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape)) * LANES *
        ((LANE_W + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  // fewest macros, then least area
  function automatic int best_shape();
    int best;
    longint macros;
    longint best_macros;
    longint cost;
    longint best_cost;
    best = 0;
    for (int shape = 1; shape < SHAPES; shape++) begin
      macros = longint'(shape_macros(shape));
      best_macros = longint'(shape_macros(best));
      cost = macros * shape_area(shape);
      best_cost = best_macros * shape_area(best);
      if (macros < best_macros || (macros == best_macros && cost < best_cost)) best = shape;
    end
    return best;
  endfunction

  // flops form a single row of one column per lane
  localparam int SHAPE = best_shape();
  localparam int MACRO_DEPTH = USE_MACRO ? shape_depth(SHAPE) : DEPTH;
  localparam int MACRO_WIDTH = USE_MACRO ? shape_width(SHAPE) : LANE_W;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int LANE_COLS = (LANE_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int COLS = LANES * LANE_COLS;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (WIDTH % LANES != 0) begin : gen_bad_lanes
    $error("msw_ram_sp: WIDTH %0d is not a multiple of LANES %0d", WIDTH, LANES);
  end

  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] row_q;
  logic [ROW_W-1:0] read_row;
  logic [ROWS-1:0] select;
  logic [COLS-1:0] col_we;
  logic [COLS-1:0][MACRO_WIDTH-1:0] col_wdata;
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

  // a single row reads without the select, which would start unknown and sit on the read path
  assign read_row = (ROWS > 1) ? row_q : '0;

  for (genvar r = 0; r < ROWS; r++) begin : gen_select
    assign select[r] = en && (row == ROW_W'(r));
  end

  // lanes onto columns
  always_comb begin
    wdata_padded = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      wdata_padded[lane][LANE_W-1:0] = wdata[lane*LANE_W+:LANE_W];
    end
    for (int c = 0; c < COLS; c++) begin
      col_we[c] = we[c/LANE_COLS];
      col_wdata[c] = wdata_padded[c/LANE_COLS][(c%LANE_COLS)*MACRO_WIDTH+:MACRO_WIDTH];
    end
  end

  if (!USE_MACRO) begin : gen_flops
    for (genvar c = 0; c < COLS; c++) begin : gen_col
      logic [MACRO_WIDTH-1:0] mem[DEPTH];
      logic [MACRO_WIDTH-1:0] col_rdata;

      always_ff @(posedge clk) begin
        if (select[0]) begin
          if (col_we[c]) mem[macro_addr] <= col_wdata[c];
          col_rdata <= mem[macro_addr];
        end
      end

      assign row_rdata[0][c*MACRO_WIDTH+:MACRO_WIDTH] = col_rdata;
    end

  end else if (SHAPE == RAM7_2048X39) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM7_256X256) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM7_64X256) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM7_256X32) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM7_128X64) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM7_256X34) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM7_64X21) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM7_64X25) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM7_64X28) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM_256X128) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM_256X64) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM_32X46) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram_32x46 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM_512X8) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram_512x8 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM_64X20) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram_64x20 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else if (SHAPE == RAM_64X22) begin : gen_macros
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLS; c++) begin : gen_col
        fakeram_64x22 u_macro (
            .clk    (clk),
            .ce_in  (select[r]),
            .we_in  (col_we[c]),
            .addr_in(macro_addr),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  // spare entries keep the row select inside the array
  for (genvar r = ROWS; r < (1 << ROW_W); r++) begin : gen_spare_row
    assign row_rdata[r] = '0;
  end

  // drop the padding of each lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rdata[lane*LANE_W+:LANE_W] = row_rdata[read_row][lane*LANE_COLS*MACRO_WIDTH+:LANE_W];
    end
  end

endmodule
