module msw_crc16
  import msw_pkg::*;
#(
    parameter int DATA_W = 128
) (
    input  logic [DATA_W-1:0] data,
    output logic [ CRC_W-1:0] crc
);

  always_comb begin
    crc = CRC_INIT;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      if (crc[CRC_W-1] ^ data[i]) crc = {crc[CRC_W-2:0], 1'b0} ^ CRC_POLY;
      else crc = {crc[CRC_W-2:0], 1'b0};
    end
  end

endmodule
