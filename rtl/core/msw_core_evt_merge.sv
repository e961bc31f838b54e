module msw_core_evt_merge (
    input logic clk,
    input logic rst_n,

    input logic                first_valid,
    input msw_pkg::core_evt_t  first_evt,
    input logic                second_valid,
    input msw_pkg::core_evt_t  second_evt,

    output logic               out_valid,
    output msw_pkg::core_evt_t out_evt
);
  import msw_pkg::*;

  localparam int EVT_W = $bits(core_evt_t);
  localparam int DEPTH = 4;

  logic             first_out_valid;
  logic             second_out_valid;
  logic [EVT_W-1:0] first_out_data;
  logic [EVT_W-1:0] second_out_data;
  logic             first_pop;
  logic             second_pop;
  // the sources hold no ready, so the bound checker asserts the queues never fill
  /* verilator lint_off UNUSEDSIGNAL */
  logic             first_in_ready;
  logic             second_in_ready;
  logic [2:0]       first_level;
  logic [2:0]       second_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // events are rare, a short queue per source absorbs a collision
  msw_fifo #(
      .WIDTH(EVT_W),
      .DEPTH(DEPTH)
  ) u_first (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(first_valid),
      .in_ready(first_in_ready),
      .in_data(first_evt),
      .out_valid(first_out_valid),
      .out_ready(first_pop),
      .out_data(first_out_data),
      .level(first_level)
  );

  msw_fifo #(
      .WIDTH(EVT_W),
      .DEPTH(DEPTH)
  ) u_second (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(second_valid),
      .in_ready(second_in_ready),
      .in_data(second_evt),
      .out_valid(second_out_valid),
      .out_ready(second_pop),
      .out_data(second_out_data),
      .level(second_level)
  );

  assign first_pop = first_out_valid;
  assign second_pop = second_out_valid && !first_out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_evt <= '0;
    end else begin
      out_valid <= first_pop || second_pop;
      out_evt <= first_pop ? core_evt_t'(first_out_data) : core_evt_t'(second_out_data);
    end
  end

endmodule
