module msw_formal_fifo #(
    parameter int WIDTH = 3,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             mark
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [LEVEL_W-1:0] level;

  msw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (level)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // words held
  logic [LEVEL_W-1:0] expected_level;

  always_ff @(posedge clk) begin
    if (!rst_n) expected_level <= '0;
    else expected_level <= expected_level + LEVEL_W'(push) - LEVEL_W'(pop);
  end

  // one word picked by the free input mark, with the count of words ahead of it
  logic               tracked;
  logic [LEVEL_W-1:0] ahead;
  logic [  WIDTH-1:0] tracked_data;
  logic               tracked_out;

  assign tracked_out = tracked && pop && (ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= 1'b0;
      ahead <= '0;
      tracked_data <= '0;
    end else if (tracked) begin
      if (tracked_out) tracked <= 1'b0;
      else if (pop) ahead <= ahead - 1'b1;
    end else if (push && mark) begin
      tracked <= 1'b1;
      ahead <= level - LEVEL_W'(pop);
      tracked_data <= in_data;
    end
  end

  closed_in_reset :
  assert property (@(posedge clk) rst_n || (!in_ready && !out_valid));

  level_bound :
  assert property (@(posedge clk) !rst_n || (32'(level) <= DEPTH));

  level_counts_words :
  assert property (@(posedge clk) !rst_n || (level == expected_level));

  ready_when_not_full :
  assert property (@(posedge clk) !rst_n || (in_ready == (32'(level) != DEPTH)));

  valid_when_not_empty :
  assert property (@(posedge clk) !rst_n || (out_valid == (level != '0)));

  tracked_word_held :
  assert property (@(posedge clk) !rst_n || !tracked || (ahead < level));

  tracked_word_in_order :
  assert property (@(posedge clk) !rst_n || !tracked_out || (out_data == tracked_data));

endmodule
