module tb_common_ram_case #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter int LANES = 1,
    parameter int MACRO_DEPTH = 0,
    parameter int MACRO_WIDTH = 0,
    parameter int OPERATIONS = 5000
) (
    input  logic clk,
    output int   errors,
    output logic done
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int LANE_W = WIDTH / LANES;
  localparam bit MACROS = MACRO_DEPTH > 0;
  localparam int LANE_COLS = MACROS ? (LANE_W + MACRO_WIDTH - 1) / MACRO_WIDTH : 1;
  localparam int ROWS = MACROS ? (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH : 1;

  logic              en;
  logic [ LANES-1:0] we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  // shadow copy and the lanes written so far
  logic [ WIDTH-1:0] shadow [int];
  logic [ LANES-1:0] written[int];

  msw_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .LANES(LANES)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) word[i] = $urandom_range(1);
    return word;
  endfunction

  task automatic write(input int address, input logic [LANES-1:0] lanes,
                       input logic [WIDTH-1:0] word);
    en <= 1;
    we <= lanes;
    addr <= ADDR_W'(address);
    wdata <= word;
    @(posedge clk);
    en <= 0;
    we <= '0;
    if (!shadow.exists(address)) begin
      shadow[address]  = '0;
      written[address] = '0;
    end

    // read-first, the write cycle returns the old word
    #1;
    check(address, rdata, shadow[address]);
    for (int lane = 0; lane < LANES; lane++) begin
      if (lanes[lane]) shadow[address][lane*LANE_W+:LANE_W] = word[lane*LANE_W+:LANE_W];
    end
    written[address] |= lanes;
  endtask

  task automatic read(input int address, output logic [WIDTH-1:0] word);
    en <= 1;
    we <= '0;
    addr <= ADDR_W'(address);
    wdata <= random_word();
    @(posedge clk);
    en <= 0;
    #1;
    word = rdata;
  endtask

  task automatic check(input int address, input logic [WIDTH-1:0] word,
                       input logic [WIDTH-1:0] expected);
    for (int lane = 0; lane < LANES; lane++) begin
      if (written.exists(
              address
          ) && written[address][lane] &&
              word[lane*LANE_W+:LANE_W] !== expected[lane*LANE_W+:LANE_W]) begin
        errors++;
        if (errors <= 10)
          $display(
              "%m: addr %0d lane %0d read %h expected %h",
              address,
              lane,
              word[lane*LANE_W+:LANE_W],
              expected[lane*LANE_W+:LANE_W]
          );
      end
    end
  endtask

  initial begin
    logic [WIDTH-1:0] word;
    int address;
    errors = 0;
    done = 0;

    // an enable from a synchronously reset flop is unknown at the first edge
    en = 1'bx;
    we = '0;
    @(posedge clk);
    en <= 0;
    @(posedge clk);

    // geometry chosen by the wrapper
    if (MACROS != u_ram.USE_MACRO) begin
      errors++;
      $display("%m: macros used %0d", u_ram.USE_MACRO);
    end
    if (MACROS && (u_ram.MACRO_DEPTH != MACRO_DEPTH || u_ram.MACRO_WIDTH != MACRO_WIDTH
                   || u_ram.ROWS != ROWS || u_ram.COLS != LANES * LANE_COLS)) begin
      errors++;
      $display("%m: shape %0dx%0d in %0d rows and %0d columns", u_ram.MACRO_DEPTH,
               u_ram.MACRO_WIDTH, u_ram.ROWS, u_ram.COLS);
    end

    // random mix, biased to a few hot addresses
    for (int n = 0; n < OPERATIONS; n++) begin
      address = ($urandom_range(3) == 0) ? $urandom_range(7) : $urandom_range(DEPTH - 1);
      if ($urandom_range(1)) write(address, LANES'($urandom()), random_word());
      else begin
        read(address, word);
        check(address, word, shadow.exists(address) ? shadow[address] : '0);
      end
    end

    // idle cycles keep the last read
    write(DEPTH - 1, '1, random_word());
    read(DEPTH - 1, word);
    repeat (3) @(posedge clk);
    #1;
    check(DEPTH - 1, rdata, shadow[DEPTH-1]);

    done = 1;
  end

  // flipped macro bit shows at its own lane position
  if (MACROS) begin : gen_flip
    localparam int LAST_ROW = (DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMN = (LANES - 1) * LANE_COLS;
    localparam int FLIP_BIT = 5;

    initial begin
      logic [WIDTH-1:0] word;
      logic [WIDTH-1:0] flipped;
      wait (done);
      done = 0;
      write(DEPTH - 1, '1, random_word());
      #1;
      u_ram.gen_macros.gen_row[LAST_ROW].gen_col[COLUMN].u_macro.flip_bit((DEPTH - 1) % MACRO_DEPTH,
                                                                          FLIP_BIT);
      flipped = shadow[DEPTH-1];
      flipped[(LANES-1)*LANE_W+FLIP_BIT] = ~flipped[(LANES-1)*LANE_W+FLIP_BIT];
      read(DEPTH - 1, word);
      check(DEPTH - 1, word, flipped);
      done = 1;
    end
  end

endmodule
