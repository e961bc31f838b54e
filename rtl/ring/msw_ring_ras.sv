module msw_ring_ras
  import msw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input core_id_t         core_id,
    input logic       [1:0] crc_error,
    input logic       [1:0] receiver_up,
    input logic       [1:0] drop,
    input flit_type_e       drop_type  [2],
    input core_id_t         drop_dest  [2],

    input  logic     [1:0] fail_valid,
    input  slot_t          fail_slot [2],
    input  epoch_t         fail_epoch[2],
    input  core_id_t       fail_pair [2],
    output logic     [1:0] fail_take,

    output ras_evt_t   ras,
    output link_fail_t link_fail
);

  // events wait here until the single event port is free; a repeat of a waiting
  // event folds into it
  logic       [1:0] crc_bad;
  logic       [1:0] crc_run;
  logic       [1:0] crc_raise;
  logic       [1:0] crc_pending;
  logic       [1:0] drop_pending;
  flit_type_e       held_type    [2];
  core_id_t         held_dest    [2];
  logic       [1:0] crc_waiting;
  logic       [1:0] drop_waiting;
  logic       [1:0] crc_take;
  logic       [1:0] drop_take;
  flit_type_e       shown_type;
  core_id_t         shown_dest;
  logic             fail_turn;
  logic             fail_side;

  // a wire that stays corrupted would fill the RAS log, so only the first bad flit of a
  // run raises an event, and none while the receiver's end is down; the check is a cycle
  // late to keep the CRC tree off the event priority
  assign crc_raise = crc_bad & ~crc_run & receiver_up;
  assign crc_waiting = crc_pending | crc_raise;
  assign drop_waiting = drop_pending | drop;

  // link failure reports come first, the two ends in turn
  assign fail_side = fail_valid[1] && (fail_turn || !fail_valid[0]);

  always_comb begin
    fail_take = '0;
    crc_take  = '0;
    drop_take = '0;
    if (fail_valid != '0) fail_take[fail_side] = 1'b1;
    else if (drop_waiting[0]) drop_take[0] = 1'b1;
    else if (drop_waiting[1]) drop_take[1] = 1'b1;
    else if (crc_waiting[0]) crc_take[0] = 1'b1;
    else if (crc_waiting[1]) crc_take[1] = 1'b1;
  end

  // a waiting drop keeps the header of the first flit
  for (genvar d = 0; d < 2; d++) begin : gen_drop
    always_ff @(posedge clk) begin
      if (drop[d] && !drop_pending[d]) begin
        held_type[d] <= drop_type[d];
        held_dest[d] <= drop_dest[d];
      end
    end
  end

  always_comb begin
    if (drop_take[1]) begin
      shown_type = drop_pending[1] ? held_type[1] : drop_type[1];
      shown_dest = drop_pending[1] ? held_dest[1] : drop_dest[1];
    end else begin
      shown_type = drop_pending[0] ? held_type[0] : drop_type[0];
      shown_dest = drop_pending[0] ? held_dest[0] : drop_dest[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_bad <= '0;
      crc_run <= '0;
      crc_pending <= '0;
      drop_pending <= '0;
      fail_turn <= 1'b0;
      ras <= '0;
      link_fail <= '0;
    end else begin
      crc_bad      <= crc_error;
      crc_run      <= crc_bad;
      crc_pending  <= crc_waiting & ~crc_take;
      drop_pending <= drop_waiting & ~drop_take;
      if (fail_valid != '0) fail_turn <= !fail_side;

      ras.valid  <= |{crc_take, fail_take, drop_take};
      ras.source <= RAS_SRC_RING;
      ras.core   <= core_id;
      if (|fail_take) begin
        ras.kind <= RAS_LINK_FAIL;
        ras.info <= {
          fail_pair[fail_side], 2'd0, fail_epoch[fail_side], fail_slot[fail_side], 3'd0, fail_side
        };
      end else if (|drop_take) begin
        ras.kind <= RAS_FLIT_DROP;
        ras.info <= {5'd0, shown_type, shown_dest, 3'd0, drop_take[1]};
      end else begin
        ras.kind <= RAS_LINK_CRC;
        ras.info <= {15'd0, crc_take[1]};
      end

      link_fail.valid <= (fail_valid != '0);
      link_fail.slot  <= fail_slot[fail_side];
      link_fail.epoch <= fail_epoch[fail_side];
    end
  end

endmodule
