module msw_ecc_dec
  import msw_pkg::*;
(
    input  logic [ECC_CODE_W-1:0] code,
    output logic [ECC_DATA_W-1:0] data,
    output logic                  corrected,
    output logic                  uncorrectable
);

  localparam int SYNDROME_W = ECC_CHECK_W - 1;
  localparam int LAST_POSITION = ECC_DATA_W + SYNDROME_W;

  function automatic logic [ECC_DATA_W-1:0][SYNDROME_W-1:0] data_positions();
    logic [ECC_DATA_W-1:0][SYNDROME_W-1:0] positions;
    int position;
    position = 3;
    for (int k = 0; k < ECC_DATA_W; k++) begin
      while ((position & (position - 1)) == 0) position++;
      positions[k] = SYNDROME_W'(position);
      position++;
    end
    return positions;
  endfunction

  localparam logic [ECC_DATA_W-1:0][SYNDROME_W-1:0] DATA_POSITION = data_positions();

  logic [ECC_DATA_W-1:0] stored_data;
  logic [SYNDROME_W-1:0] stored_hamming;
  logic [SYNDROME_W-1:0] syndrome;
  logic                  parity_error;
  logic [ECC_DATA_W-1:0] flip;

  assign stored_data = code[ECC_DATA_W-1:0];
  assign stored_hamming = code[ECC_DATA_W+:SYNDROME_W];
  assign parity_error = ^code;

  // syndrome
  always_comb begin
    for (int c = 0; c < SYNDROME_W; c++) begin
      syndrome[c] = stored_hamming[c];
      for (int k = 0; k < ECC_DATA_W; k++) begin
        if (DATA_POSITION[k][c]) syndrome[c] ^= stored_data[k];
      end
    end
  end

  // correction
  always_comb begin
    for (int k = 0; k < ECC_DATA_W; k++) begin
      flip[k] = parity_error && (syndrome == DATA_POSITION[k]);
    end
  end

  assign data = stored_data ^ flip;

  // a syndrome past the last position can only come from three or more flips
  assign corrected = parity_error && (32'(syndrome) <= LAST_POSITION);
  assign uncorrectable = (syndrome != '0) && (!parity_error || 32'(syndrome) > LAST_POSITION);

endmodule
