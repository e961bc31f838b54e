module msw_formal_rr_arb_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance,
    input logic [N-1:0] grant
);

  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(grant))
  else $error("%m: grant %b not one-hot", grant);

  grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> (grant & ~request) == '0)
  else $error("%m: grant %b outside request %b", grant, request);

  grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (request != '0) |-> grant != '0)
  else $error("%m: request %b left without grant", request);

  // advances that pass over a waiting requester
  for (genvar index = 0; index < N; index++) begin : gen_wait
    int unsigned passed;

    always_ff @(posedge clk) begin
      if (!rst_n || !request[index] || grant[index]) passed <= 0;
      else if (advance && (grant != '0)) passed <= passed + 1;
    end

    granted_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && request[index] |-> passed < N)
    else $error("%m: requester %0d passed over %0d times", index, passed);
  end

endmodule

bind msw_rr_arb msw_formal_rr_arb_chk #(
    .N(N)
) u_formal_rr_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .grant  (grant)
);
