module msw_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS;

  // register-file macro shapes, area in 0.001 um2
  localparam int SHAPES = 3;
  localparam int REGFILE_64X64 = 0;
  localparam int REGFILE_128X64 = 1;
  localparam int REGFILE_32X46 = 2;

  function automatic int shape_depth(input int shape);
    case (shape)
      REGFILE_128X64: return 128;
      REGFILE_32X46: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic int shape_width(input int shape);
    case (shape)
      REGFILE_32X46: return 46;
      default: return 64;
    endcase
  endfunction

  function automatic int shape_area(input int shape);
    case (shape)
      REGFILE_128X64: return 275188;
      REGFILE_32X46: return 82413;
      default: return 229324;
    endcase
  endfunction

  function automatic int shape_macros(input int shape);
    return ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape)) *
        ((WIDTH + shape_width(shape) - 1) / shape_width(shape));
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

  localparam int SHAPE = best_shape();
  localparam int MACRO_DEPTH = shape_depth(SHAPE);
  localparam int MACRO_WIDTH = shape_width(SHAPE);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (!USE_MACRO) begin : gen_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (re) rdata <= mem[raddr];
    end

  end else begin : gen_macros
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;
    logic [COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [(1<<ROW_W)-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;

    // address split
    if (ADDR_W > MACRO_ADDR_W) begin : gen_row_addr
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign write_row = waddr[ADDR_W-1:MACRO_ADDR_W];
      assign read_row = raddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : gen_one_row
      assign macro_waddr = MACRO_ADDR_W'(waddr);
      assign macro_raddr = MACRO_ADDR_W'(raddr);
      assign write_row = '0;
      assign read_row = '0;
    end

    always_ff @(posedge clk) begin
      if (re) read_row_q <= read_row;
    end

    assign wdata_padded = (COLS * MACRO_WIDTH)'(wdata);

    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      logic write_select;
      logic read_select;

      assign write_select = we && (write_row == ROW_W'(r));
      assign read_select  = re && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : gen_col
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        if (SHAPE == REGFILE_64X64) begin : gen_macro
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (write_select),
              .ren_in   (read_select),
              .waddr_in (macro_waddr),
              .raddr_in (macro_raddr),
              .wdata_in (macro_wdata),
              .wmask_in ('1),
              .rdata_out(macro_rdata)
          );
        end else if (SHAPE == REGFILE_128X64) begin : gen_macro
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (write_select),
              .ren_in   (read_select),
              .waddr_in (macro_waddr),
              .raddr_in (macro_raddr),
              .wdata_in (macro_wdata),
              .wmask_in ('1),
              .rdata_out(macro_rdata)
          );
        end else begin : gen_macro
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (write_select),
              .ren_in   (read_select),
              .waddr_in (macro_waddr),
              .raddr_in (macro_raddr),
              .wdata_in (macro_wdata),
              .wmask_in ('1),
              .rdata_out(macro_rdata)
          );
        end
      end
    end

    // spare entries keep the row select inside the array
    for (genvar r = ROWS; r < (1 << ROW_W); r++) begin : gen_spare_row
      assign row_rdata[r] = '0;
    end

    // a single row reads without the select, which would start unknown and sit on the read path
    assign rdata = row_rdata[(ROWS>1)?read_row_q : '0][WIDTH-1:0];
  end

endmodule
