module tb_common_ecc;
  import msw_pkg::*;

  localparam int WORDS = 256;
  localparam int DOUBLE_WORDS = 16;

  logic [ECC_DATA_W-1:0] data;
  logic [ECC_CODE_W-1:0] code;
  logic [ECC_CODE_W-1:0] received;
  logic [ECC_DATA_W-1:0] decoded;
  logic                  corrected;
  logic                  uncorrectable;
  int                    errors;

  msw_ecc_enc u_enc (
      .data(data),
      .code(code)
  );

  msw_ecc_dec u_dec (
      .code         (received),
      .data         (decoded),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  task automatic check(input string what, input bit expect_corrected,
                       input bit expect_uncorrectable, input bit check_data);
    #1;
    if (corrected !== expect_corrected || uncorrectable !== expect_uncorrectable ||
        (check_data && decoded !== data)) begin
      errors++;
      if (errors <= 10)
        $display(
            "%s: data %h code %h received %h -> %h corrected %b uncorrectable %b",
            what,
            data,
            code,
            received,
            decoded,
            corrected,
            uncorrectable
        );
    end
  endtask

  initial begin
    errors = 0;

    // fixed corner words, then random ones
    for (int w = 0; w < WORDS; w++) begin
      case (w)
        0: data = '0;
        1: data = '1;
        2: data = 32'hAAAA_AAAA;
        3: data = 32'h5555_5555;
        default: data = $urandom();
      endcase
      #1;
      received = code;
      check("clean", 0, 0, 1);

      for (int b = 0; b < ECC_CODE_W; b++) begin
        received = code ^ (ECC_CODE_W'(1) << b);
        check("single", 1, 0, 1);
      end

      if (w < DOUBLE_WORDS) begin
        for (int b0 = 0; b0 < ECC_CODE_W; b0++) begin
          for (int b1 = b0 + 1; b1 < ECC_CODE_W; b1++) begin
            received = code ^ (ECC_CODE_W'(1) << b0) ^ (ECC_CODE_W'(1) << b1);
            check("double", 0, 1, 0);
          end
        end
      end else begin
        for (int n = 0; n < 16; n++) begin
          automatic int b0 = $urandom_range(ECC_CODE_W - 1);
          automatic int b1 = (b0 + 1 + $urandom_range(ECC_CODE_W - 2)) % ECC_CODE_W;
          received = code ^ (ECC_CODE_W'(1) << b0) ^ (ECC_CODE_W'(1) << b1);
          check("double", 0, 1, 0);
        end
      end
    end

    if (errors == 0) $display("TEST common_ecc PASS");
    else begin
      $display("TEST common_ecc FAIL %0d mismatches", errors);
      $error("common_ecc failed");
    end
    $finish;
  end

endmodule
