module msw_axil_host #(
    parameter bit READY_HELD = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        awvalid,
    input  logic        awready,
    output logic [11:0] awaddr,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [11:0] araddr,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp
);

  // chance per cycle, in permille, of an idle cycle before each channel
  int unsigned stall_permille = 0;
  int unsigned timeout_cycles = 20000;
  int errors = 0;

  semaphore write_lock = new(1);
  semaphore read_lock = new(1);

  initial begin
    awvalid = 0;
    awaddr  = 0;
    wvalid  = 0;
    wdata   = 0;
    wstrb   = 0;
    bready  = READY_HELD;
    arvalid = 0;
    araddr  = 0;
    rready  = READY_HELD;
  end

  task automatic random_stall();
    while (stall_permille != 0 && $urandom_range(0, 999) < stall_permille) @(posedge clk);
  endtask

  function automatic logic channel_ready(input string channel);
    case (channel)
      "AW": return awready;
      "W": return wready;
      "B": return bvalid;
      "AR": return arready;
      default: return rvalid;
    endcase
  endfunction

  task automatic wait_handshake(input string channel, input logic [11:0] addr);
    int cycles;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles == timeout_cycles) begin
        errors++;
        $error("%m: %s handshake at 0x%03h timed out", channel, addr);
      end
    end while (!channel_ready(
        channel
    ));
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input int aw_delay = 0,
                       input int w_delay = 0);
    write_lock.get();
    fork
      begin
        random_stall();
        repeat (aw_delay) @(posedge clk);
        awaddr  <= addr;
        awvalid <= 1;
        wait_handshake("AW", addr);
        awvalid <= 0;
      end
      begin
        random_stall();
        repeat (w_delay) @(posedge clk);
        wdata  <= data;
        wstrb  <= strb;
        wvalid <= 1;
        wait_handshake("W", addr);
        wvalid <= 0;
      end
    join
    random_stall();
    bready <= 1;
    wait_handshake("B", addr);
    bready <= READY_HELD;
    if (bresp != 2'b00) begin
      errors++;
      $error("%m: write to 0x%03h answered %0d", addr, bresp);
    end
    write_lock.put();
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    read_lock.get();
    random_stall();
    araddr  <= addr;
    arvalid <= 1;
    wait_handshake("AR", addr);
    arvalid <= 0;
    random_stall();
    rready <= 1;
    wait_handshake("R", addr);
    rready <= READY_HELD;
    data = rdata;
    if (rresp != 2'b00) begin
      errors++;
      $error("%m: read of 0x%03h answered %0d", addr, rresp);
    end
    read_lock.put();
  endtask

  // abandon whatever a reset cut off
  task automatic reset_channels();
    awvalid <= 0;
    wvalid  <= 0;
    bready  <= READY_HELD;
    arvalid <= 0;
    rready  <= READY_HELD;
    write_lock = new(1);
    read_lock  = new(1);
  endtask

endmodule
