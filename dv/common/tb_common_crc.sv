module tb_common_crc;
  import msw_pkg::*;

  localparam int ASCII_W = 72;
  localparam int WIDE_W = 2048;

  logic [    ASCII_W-1:0] ascii_data;
  logic [      CRC_W-1:0] ascii_crc;
  logic [            7:0] byte_data;
  logic [      CRC_W-1:0] byte_crc;
  logic [     WIDE_W-1:0] wide_data;
  logic [      CRC_W-1:0] wide_crc;
  logic [FLIT_BODY_W-1:0] body_data;
  logic [      CRC_W-1:0] body_crc;
  int                     errors;

  msw_crc16 #(
      .DATA_W(ASCII_W)
  ) u_crc_ascii (
      .data(ascii_data),
      .crc (ascii_crc)
  );

  msw_crc16 #(
      .DATA_W(8)
  ) u_crc_byte (
      .data(byte_data),
      .crc (byte_crc)
  );

  msw_crc16 #(
      .DATA_W(WIDE_W)
  ) u_crc_wide (
      .data(wide_data),
      .crc (wide_crc)
  );

  msw_crc16 #(
      .DATA_W(FLIT_BODY_W)
  ) u_crc_body (
      .data(body_data),
      .crc (body_crc)
  );

  // bytewise form of the same polynomial, independent of the bit loop
  function automatic logic [15:0] crc_bytes(input byte unsigned bytes[$]);
    logic [15:0] crc;
    logic [15:0] x;
    crc = 16'hFFFF;
    foreach (bytes[i]) begin
      x   = {8'h00, crc[15:8] ^ bytes[i]};
      x   = x ^ (x >> 4);
      crc = (crc << 8) ^ (x << 12) ^ (x << 5) ^ x;
    end
    return crc;
  endfunction

  function automatic logic [15:0] crc_bits(input logic [FLIT_BODY_W-1:0] bits);
    logic [16:0] register;
    register = 17'h0FFFF;
    for (int i = FLIT_BODY_W - 1; i >= 0; i--) begin
      register = {register[15:0], 1'b0};
      if (register[16] ^ bits[i]) register[15:0] = register[15:0] ^ 16'h1021;
    end
    return register[15:0];
  endfunction

  task automatic expect_crc(input string what, input logic [15:0] seen,
                            input logic [15:0] expected);
    if (seen !== expected) begin
      errors++;
      $display("%s: crc %h expected %h", what, seen, expected);
    end
  endtask

  initial begin
    byte unsigned bytes[$];
    errors = 0;

    // published check values
    ascii_data = "123456789";
    byte_data = "A";
    wide_data = '0;
    for (int i = 0; i < 256; i++) wide_data[i*8+:8] = "A";
    #1;
    expect_crc("123456789", ascii_crc, 16'h29B1);
    expect_crc("A", byte_crc, 16'hB915);
    expect_crc("256 x A", wide_crc, 16'hEA0B);

    // random wide words against the bytewise form
    for (int n = 0; n < 200; n++) begin
      bytes.delete();
      for (int i = 0; i < WIDE_W / 32; i++) wide_data[i*32+:32] = $urandom();
      for (int i = WIDE_W / 8 - 1; i >= 0; i--) bytes.push_back(wide_data[i*8+:8]);
      #1;
      expect_crc("random wide", wide_crc, crc_bytes(bytes));
    end

    // random flit bodies against the bit-serial form
    for (int n = 0; n < 500; n++) begin
      for (int i = 0; i < FLIT_BODY_W; i++) body_data[i] = $urandom_range(1);
      #1;
      expect_crc("random flit body", body_crc, crc_bits(body_data));
    end

    if (errors == 0) $display("TEST common_crc PASS");
    else begin
      $display("TEST common_crc FAIL %0d mismatches", errors);
      $error("common_crc failed");
    end
    $finish;
  end

endmodule
