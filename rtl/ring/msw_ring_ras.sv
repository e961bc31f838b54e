module msw_ring_ras
  import msw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input core_id_t       core_id,
    input logic     [1:0] crc_error,
    input logic     [1:0] replay_fail,

    output ras_evt_t ras
);

  // events wait here until the single event port is free; a repeat of a waiting
  // event folds into it
  logic [1:0] crc_pending;
  logic [1:0] fail_pending;
  logic [1:0] crc_waiting;
  logic [1:0] fail_waiting;
  logic [1:0] crc_take;
  logic [1:0] fail_take;

  assign crc_waiting  = crc_pending | crc_error;
  assign fail_waiting = fail_pending | replay_fail;

  always_comb begin
    crc_take  = '0;
    fail_take = '0;
    if (fail_waiting[0]) fail_take[0] = 1'b1;
    else if (fail_waiting[1]) fail_take[1] = 1'b1;
    else if (crc_waiting[0]) crc_take[0] = 1'b1;
    else if (crc_waiting[1]) crc_take[1] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_pending <= '0;
      fail_pending <= '0;
      ras <= '0;
    end else begin
      crc_pending <= crc_waiting & ~crc_take;
      fail_pending <= fail_waiting & ~fail_take;

      ras.valid <= |{crc_take, fail_take};
      ras.kind <= (|fail_take) ? RAS_LINK_REPLAY : RAS_LINK_CRC;
      ras.source <= RAS_SRC_RING;
      ras.core <= core_id;
      ras.info <= {15'd0, fail_take[1] || crc_take[1]};
    end
  end

endmodule
