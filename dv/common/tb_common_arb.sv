module tb_common_arb;

  localparam int CYCLES = 20000;

  logic clk = 0;
  logic rst_n;
  int   errors = 0;

  always #5 clk = ~clk;

  for (genvar n = 1; n <= 9; n += 4) begin : gen_size
    logic [n-1:0] request;
    logic         advance;
    logic [n-1:0] grant;
    int           start;
    int           wait_cycles[n];
    int           worst_wait;

    msw_rr_arb #(
        .N(n)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(request),
        .advance(advance),
        .grant  (grant)
    );

    // the first requester at or after the start position wins
    function automatic logic [n-1:0] model_grant(input logic [n-1:0] req, input int from);
      for (int k = 0; k < n; k++) begin
        if (req[(from+k)%n]) return (n)'(1) << ((from + k) % n);
      end
      return '0;
    endfunction

    always @(posedge clk) begin
      if (!rst_n) begin
        start <= 0;
        request <= '0;
        advance <= 0;
        worst_wait <= 0;
        for (int k = 0; k < n; k++) wait_cycles[k] <= 0;
      end else begin
        if (grant !== model_grant(request, start)) begin
          errors++;
          $display("n %0d: request %b start %0d grant %b", n, request, start, grant);
        end
        if (advance && request != '0) begin
          for (int k = 0; k < n; k++) if (grant[k]) start <= (k + 1) % n;
        end

        // requesters keep asking until granted with advance
        for (int k = 0; k < n; k++) begin
          if (request[k] && !(grant[k] && advance)) begin
            wait_cycles[k] <= wait_cycles[k] + 1;
            if (wait_cycles[k] + 1 > worst_wait) worst_wait <= wait_cycles[k] + 1;
          end else begin
            wait_cycles[k] <= 0;
            request[k] <= ($urandom_range(3) != 0);
          end
        end
        advance <= ($urandom_range(3) != 0);
      end
    end
  end

  initial begin
    rst_n = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    repeat (CYCLES) @(posedge clk);

    // no requester starves
    if (gen_size[1].worst_wait > 200 || gen_size[5].worst_wait > 200 ||
        gen_size[9].worst_wait > 200) begin
      errors++;
      $display("starvation: worst waits %0d %0d %0d", gen_size[1].worst_wait,
               gen_size[5].worst_wait, gen_size[9].worst_wait);
    end
    if (errors == 0) $display("TEST common_arb PASS");
    else begin
      $display("TEST common_arb FAIL %0d mismatches", errors);
      $error("common_arb failed");
    end
    $finish;
  end

endmodule
