module msw_formal_rr_arb #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance
);

  localparam int COUNT_W = $clog2(N + 1);

  logic [N-1:0] grant;

  msw_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  grant_one_hot :
  assert property (@(posedge clk) !rst_n || ((grant & (grant - 1'b1)) == '0));

  grant_requested :
  assert property (@(posedge clk) !rst_n || ((grant & ~request) == '0));

  grant_when_requested :
  assert property (@(posedge clk) !rst_n || (request == '0) || (grant != '0));

  // advances that pass over a waiting requester
  for (genvar index = 0; index < N; index++) begin : gen_wait
    logic [COUNT_W-1:0] passed;

    always_ff @(posedge clk) begin
      if (!rst_n || !request[index] || grant[index]) passed <= '0;
      else if (advance && (grant != '0)) passed <= passed + 1'b1;
    end

    granted_within_bound :
    assert property (@(posedge clk) !rst_n || (32'(passed) < N));
  end

endmodule
