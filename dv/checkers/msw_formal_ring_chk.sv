module msw_formal_ring_chk
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 4
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic      [NUM_CORES-1:0]                          isolated,
    input logic      [NUM_CORES-1:0][1:0]                     push_valid,
    input flit_hdr_t [NUM_CORES-1:0][1:0]                     push_hdr,
    input logic      [NUM_CORES-1:0][1:0][FLIT_PAYLOAD_W-1:0] push_payload,
    input logic      [NUM_CORES-1:0][1:0]                     deliver_take,
    input logic      [NUM_CORES-1:0][1:0][FLIT_PAYLOAD_W-1:0] deliver_payload,
    input logic      [NUM_CORES-1:0][1:0]                     drop,
    input core_id_t  [NUM_CORES-1:0][1:0]                     drop_dest,
    input logic      [NUM_CORES-1:0][1:0][FLIT_PAYLOAD_W-1:0] drop_payload
);

  // the testbench makes every payload unique, so a payload names its flit
  bit   crossed        [logic [FLIT_PAYLOAD_W-1:0]];
  bit   gone           [logic [FLIT_PAYLOAD_W-1:0]];
  logic vc_ok;
  logic delivered_once;
  logic dropped_once;
  logic drop_needed;

  function automatic bit is_dateline(int core, int dir);
    return (dir == 0) ? (core == NUM_CORES - 1) : (core == 0);
  endfunction

  always_comb begin
    vc_ok = 1'b1;
    delivered_once = 1'b1;
    dropped_once = 1'b1;
    drop_needed = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int d = 0; d < 2; d++) begin
        if (push_valid[c][d]) begin
          if (push_hdr[c][d].vc != (crossed.exists(push_payload[c][d]) || is_dateline(c, d)))
            vc_ok = 1'b0;
        end
        if (deliver_take[c][d] && gone.exists(deliver_payload[c][d])) delivered_once = 1'b0;
        if (drop[c][d] && gone.exists(drop_payload[c][d])) dropped_once = 1'b0;
        if (drop[c][d] && (32'(drop_dest[c][d]) < NUM_CORES) && !isolated[drop_dest[c][d]])
          drop_needed = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      crossed.delete();
      gone.delete();
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int d = 0; d < 2; d++) begin
          if (push_valid[c][d] && is_dateline(c, d)) crossed[push_payload[c][d]] = 1'b1;
          if (deliver_take[c][d]) gone[deliver_payload[c][d]] = 1'b1;
          if (drop[c][d]) gone[drop_payload[c][d]] = 1'b1;
        end
      end
    end
  end

  flit_vc_after_dateline :
  assert property (@(posedge clk) disable iff (!rst_n) vc_ok)
  else $error("%m: flit on the wrong vc for its side of the dateline");

  flit_delivered_once :
  assert property (@(posedge clk) disable iff (!rst_n) delivered_once)
  else $error("%m: flit delivered after it was delivered or dropped");

  flit_dropped_once :
  assert property (@(posedge clk) disable iff (!rst_n) dropped_once)
  else $error("%m: flit dropped after it was delivered or dropped");

  flit_never_dropped_while_healthy :
  assert property (@(posedge clk) disable iff (!rst_n) drop_needed)
  else $error("%m: flit for a healthy core dropped");

endmodule
