module msw_host_counter #(
    parameter int STEP_W = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              freeze,
    input  logic [STEP_W-1:0] step,
    output logic [      31:0] value_lo,
    output logic [      31:0] value_hi
);

  logic [31:0] low;
  logic [31:0] high;
  logic        carry;
  logic [32:0] low_sum;

  // the carry out of the low half is registered and added to the high half one
  // cycle later, so the two halves are only consistent as low and high + carry.
  assign low_sum = {1'b0, low} + 33'(step);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      low   <= '0;
      high  <= '0;
      carry <= 1'b0;
    end else begin
      high <= high + 32'(carry);
      if (freeze) begin
        carry <= 1'b0;
      end else begin
        low   <= low_sum[31:0];
        carry <= low_sum[32];
      end
    end
  end

  assign value_lo = low;
  assign value_hi = high + 32'(carry);

endmodule
