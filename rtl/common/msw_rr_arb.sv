module msw_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         advance,
    output logic [N-1:0] grant
);

  // requesters at or above the rotating start
  logic [N-1:0] priority_mask;
  logic [N-1:0] masked;

  assign masked = request & priority_mask;

  always_comb begin
    if (masked != '0) grant = masked & (~masked + 1'b1);
    else grant = request & (~request + 1'b1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) priority_mask <= '1;
    else if (advance && (grant != '0)) priority_mask <= ~(grant | (grant - 1'b1));
  end

endmodule
