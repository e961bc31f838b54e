module msw_ecc_enc
  import msw_pkg::*;
(
    input  logic [ECC_DATA_W-1:0] data,
    output logic [ECC_CODE_W-1:0] code
);

  localparam int SYNDROME_W = ECC_CHECK_W - 1;

  // data bit k sits at the k-th Hamming position that is not a power of two
  function automatic logic [SYNDROME_W-1:0][ECC_DATA_W-1:0] check_masks();
    logic [SYNDROME_W-1:0][ECC_DATA_W-1:0] masks;
    int position;
    masks = '0;
    position = 3;
    for (int k = 0; k < ECC_DATA_W; k++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int c = 0; c < SYNDROME_W; c++) masks[c][k] = position[c];
      position++;
    end
    return masks;
  endfunction

  localparam logic [SYNDROME_W-1:0][ECC_DATA_W-1:0] CHECK_MASK = check_masks();

  logic [SYNDROME_W-1:0] hamming;

  always_comb begin
    for (int c = 0; c < SYNDROME_W; c++) hamming[c] = ^(data & CHECK_MASK[c]);
  end

  // overall parity last, so the word has even parity
  assign code = {^{hamming, data}, hamming, data};

endmodule
