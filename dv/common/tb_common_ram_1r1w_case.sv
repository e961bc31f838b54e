module tb_common_ram_1r1w_case #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter int MACRO_DEPTH = 0,
    parameter int MACRO_WIDTH = 0,
    parameter int OPERATIONS = 4000
) (
    input  logic clk,
    output int   errors,
    output logic done
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam bit MACROS = MACRO_DEPTH > 0;
  localparam int ROWS = MACROS ? (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH : 1;
  localparam int COLS = MACROS ? (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH : 1;

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] shadow    [int];
  logic              main_done;

  msw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) word[i] = $urandom_range(1);
    return word;
  endfunction

  function automatic int random_address();
    return ($urandom_range(3) == 0) ? $urandom_range(7) % DEPTH : $urandom_range(DEPTH - 1);
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("%m: %s", what);
  endtask

  // one cycle: an optional write and an optional read of another address
  task automatic cycle(input bit write, input int write_address, input logic [WIDTH-1:0] word,
                       input bit read, input int read_address, inout logic [WIDTH-1:0] expected,
                       inout bit known);
    we <= write;
    waddr <= ADDR_W'(write_address);
    wdata <= word;
    re <= read;
    raddr <= ADDR_W'(read_address);
    if (read) begin
      known = shadow.exists(read_address);
      if (known) expected = shadow[read_address];
    end
    if (write) shadow[write_address] = word;
    @(posedge clk);
    we <= 0;
    re <= 0;
    #1;
    if (known && rdata !== expected)
      fail($sformatf("read %0d returned %h, expected %h", read_address, rdata, expected));
  endtask

  initial begin
    logic [WIDTH-1:0] expected;
    bit known;
    int write_address;
    int read_address;
    errors = 0;
    main_done = 0;
    known = 0;

    // enables from synchronously reset flops are unknown at the first edge
    we = 1'bx;
    re = 1'bx;
    @(posedge clk);
    we <= 0;
    re <= 0;
    @(posedge clk);

    // geometry chosen by the wrapper
    if (MACROS != u_ram.USE_MACRO) fail($sformatf("macros used %0d", u_ram.USE_MACRO));
    if (MACROS && (u_ram.MACRO_DEPTH != MACRO_DEPTH || u_ram.MACRO_WIDTH != MACRO_WIDTH
                   || u_ram.ROWS != ROWS || u_ram.COLS != COLS))
      fail($sformatf(
           "shape %0dx%0d in %0d rows and %0d columns",
           u_ram.MACRO_DEPTH,
           u_ram.MACRO_WIDTH,
           u_ram.ROWS,
           u_ram.COLS
           ));

    // fill, then random reads and writes, never of the same address in one cycle
    for (int address = 0; address < DEPTH; address++)
    cycle(1, address, random_word(), 0, 0, expected, known);
    for (int n = 0; n < OPERATIONS; n++) begin
      write_address = random_address();
      do read_address = random_address(); while (read_address == write_address && DEPTH > 1);
      cycle($urandom_range(1), write_address, random_word(), $urandom_range(1), read_address,
            expected, known);
    end

    // a read right after the write of the same address sees the new word
    write_address = DEPTH - 1;
    cycle(1, write_address, random_word(), 0, 0, expected, known);
    cycle(0, 0, '0, 1, write_address, expected, known);

    // read data holds while re is low, across writes to the address read
    for (int n = 0; n < 4; n++) cycle(1, write_address, random_word(), 0, 0, expected, known);

    main_done = 1;
  end

  // a flipped macro bit shows at its own position
  if (MACROS) begin : gen_flip
    initial begin
      logic [WIDTH-1:0] expected;
      logic [WIDTH-1:0] flipped;
      bit known;
      wait (main_done);
      cycle(1, DEPTH - 1, random_word(), 0, 0, expected, known);
      u_ram.gen_macros.gen_row[ROWS-1].gen_col[COLS-1].gen_macro.u_macro.flip_bit(
          (DEPTH - 1) % MACRO_DEPTH, (WIDTH - 1) % MACRO_WIDTH);
      flipped = shadow[DEPTH-1];
      flipped[WIDTH-1] = ~flipped[WIDTH-1];
      shadow[DEPTH-1] = flipped;
      cycle(0, 0, '0, 1, DEPTH - 1, expected, known);
      done = 1;
    end
  end else begin : gen_no_flip
    always_comb done = main_done;
  end

endmodule
