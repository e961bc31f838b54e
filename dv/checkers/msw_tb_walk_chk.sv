module msw_tb_walk_chk
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter  int PES   = 64,
    localparam int AHEAD = (PES <= 16) ? 11 : 8
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                drop_place,
    input logic                                                drop_clip,
    input logic                                                ccw_valid,
    input logic                                                ccw_ready,
    input flit_hdr_t                                           ccw_hdr,
    input logic        [FLIT_PAYLOAD_W-1:0]                    ccw_payload,
    input logic                                                wr_valid,
    input logic                                                wr_ready,
    input sbuf_addr_t                                          wr_addr,
    input sbuf_data_t                                          wr_data,
    input sbuf_lanes_t                                         wr_lanes,
    input logic                                                evt_valid,
    input core_evt_t                                           evt,
    input logic        [              15:0]                    staged,
    input logic        [              15:0]                    written,
    input logic                                                op_valid,
    input logic                                                walking,
    input logic                                                clear,
    input logic                                                alloc,
    input logic        [    ROW_SLOT_W-1:0]                    alloc_slot,
    input logic                                                alloc_failed,
    input logic                                                alloc_pinned,
    input logic        [      DECODERS-1:0]                    row_write,
    input logic        [      DECODERS-1:0][   ROW_ADDR_W-1:0] row_write_addr,
    input logic        [      DECODERS-1:0]                    row_read,
    input logic        [    ROW_ADDR_W-1:0]                    row_read_addr,
    input logic                                                cell_outside,
    input logic        [ BLOCK_INDEX_W-1:0]                    alloc_block,
    input logic        [   BLOCK_INDEX_W:0]                    blocks,
    input logic        [     ROW_SLOTS-1:0]                    slot_valid,
    input logic        [     ROW_SLOTS-1:0]                    slot_writing,
    input logic        [      DECODERS-1:0][   RAM_SLOT_W-1:0] write_slot,
    input logic        [      DECODERS-1:0]                    seg_done,
    input logic        [      DECODERS-1:0]                    seg_poisoned,
    input logic                                                use_clear,
    input logic                                                row_read_any,
    input logic        [    ROW_SLOT_W-1:0]                    row_read_slot,
    input logic                                                finish,
    input logic                                                finish_poisoned,
    input logic                                                target_valid,
    input logic                                                target_demand,
    input logic                                                target_entries,
    input logic        [      DECODERS-1:0]                    decoder_taking,
    input logic        [      DECODERS-1:0]                    decoder_room,
    input logic        [      DECODERS-1:0]                    decoder_free_slot,
    input logic                                                index_read,
    input logic        [ BLOCK_INDEX_W-1:0]                    index_block,
    input logic        [               1:0]                    fetch_valid,
    input seg_id_t     [               1:0]                    fetch_id,
    input logic        [               2:0]                    landing_valid,
    input seg_id_t     [               2:0]                    landing_id,
    input logic                                                run_end_valid,
    input seg_id_t                                             run_end_id,
    input logic                                                single_core,
    input rel_step_t                                           jump,
    input rel_step_t   [               2:0]                    land_shift,
    input rel_step_t                                           here_step,
    input logic        [   $clog2(PES)-1:0]                    here_pe,
    input walk_state_e                                         here_state,
    input logic                                                ahead_known,
    input logic        [         AHEAD-1:0]                    ahead_valid,
    input seg_id_t     [         AHEAD-1:0]                    ahead_id,
    input logic                                                start,
    input logic                                                adaptive,
    input pass_t                                               passes,
    input logic                                                fill_read,
    input logic signed [   ACTIVE_PASS_W:0]                    fill_pass,
    input logic        [      DECODERS-1:0]                    lookup,
    input logic        [      DECODERS-1:0][ACTIVE_PASS_W-1:0] lookup_pass
);

  msw_handshake_chk #(
      .WIDTH($bits(flit_hdr_t) + FLIT_PAYLOAD_W)
  ) u_ccw_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ccw_valid),
      .ready  (ccw_ready),
      .payload({ccw_hdr, ccw_payload})
  );

  msw_handshake_chk #(
      .WIDTH(SBUF_ADDR_W + SBUF_WORD_W + SBUF_LANES)
  ) u_stage_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wr_valid),
      .ready  (wr_ready),
      .payload({wr_addr, wr_data, wr_lanes})
  );

  handoff_on_ccw :
  assert property (@(posedge clk) disable iff (!rst_n)
      ccw_valid |-> ccw_hdr.ftype == FLIT_WALK_START || ccw_hdr.ftype == FLIT_HANDOFF)
  else $error("%m: walker sent flit type %0d", ccw_hdr.ftype);

  one_lane_a_word :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> $onehot(wr_lanes))
  else $error("%m: staging write of lanes %b", wr_lanes);

  acks_follow_writes :
  assert property (@(posedge clk) disable iff (!rst_n) 16'(written - staged) <= 16'd64)
  else $error("%m: %0d words acknowledged of %0d written", staged, written);

  walk_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> evt.kind == CORE_EVT_WALK_DONE || (evt.kind == CORE_EVT_ERROR && evt.poisoned))
  else $error("%m: walker event kind %0d", evt.kind);

  moves_while_walking :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> walking)
  else $error("%m: move outside a walk");

  // rows written for the current job, per RAM, forgotten when their slot is given to a new segment
  logic [DECODERS-1:0][ROW_RAM_DEPTH-1:0] row_known;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row_known <= '0;
    end else begin
      for (int d = 0; d < DECODERS; d++) begin
        if (row_write[d]) row_known[d][row_write_addr[d]] <= 1'b1;
      end
      if (alloc) begin
        for (int r = 0; r < ROW_RAM_DEPTH / RAM_SLOTS; r++) begin
          row_known[alloc_slot[ROW_SLOT_W-1:RAM_SLOT_W]][{
            alloc_slot[RAM_SLOT_W-1:0], (ROW_ADDR_W-RAM_SLOT_W)'(r)
          }] <= 1'b0;
        end
      end
    end
  end

  for (genvar d = 0; d < DECODERS; d++) begin : gen_ram
    row_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_read[d] |-> row_known[d][row_read_addr])
    else
      $error(
          "%m: row %0d of RAM %0d read before its decoder wrote it in this job", row_read_addr, d
      );

    no_read_of_row_being_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_read[d] && row_write[d] |-> row_read_addr != row_write_addr[d])
    else $error("%m: row %0d of RAM %0d read while written", row_read_addr, d);
  end

  victim_not_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !alloc_pinned)
  else $error("%m: segment slot %0d given away while pinned", alloc_slot);

  // rows land only in the slot of their decoder's current segment
  for (genvar d = 0; d < DECODERS; d++) begin : gen_decoder
    rows_into_own_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_write[d] |-> slot_valid[d*RAM_SLOTS+write_slot[d]] && slot_writing[d*RAM_SLOTS+write_slot[d]])
    else
      $error(
          "%m: decoder %0d wrote a row into slot %0d, which it is not writing", d, write_slot[d]
      );
  end

  // a walk that read a segment whose decode ends poisoned must end poisoned
  logic [ROW_SLOTS-1:0] read_in_walk;
  logic                 walk_must_poison;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || use_clear) begin
      read_in_walk <= '0;
      walk_must_poison <= 1'b0;
    end else begin
      for (int d = 0; d < DECODERS; d++) begin
        if (seg_done[d] && seg_poisoned[d] && (read_in_walk[d*RAM_SLOTS+write_slot[d]] ||
            (row_read_any && row_read_slot == ROW_SLOT_W'(d * RAM_SLOTS + write_slot[d]))))
          walk_must_poison <= 1'b1;
      end
      if (row_read_any) read_in_walk[row_read_slot] <= 1'b1;
      if (alloc) read_in_walk[alloc_slot] <= 1'b0;
    end
  end

  poisoned_segment_poisons_walk :
  assert property (@(posedge clk) disable iff (!rst_n) finish && walk_must_poison |-> finish_poisoned)
  else $error("%m: walk read a segment whose decode ended poisoned, and finished good");

  segments_inside_store :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> {1'b0, alloc_block} < blocks)
  else $error("%m: segment of block %0d decoded, %0d blocks stored", alloc_block, blocks);

  cells_inside_store :
  assert property (@(posedge clk) disable iff (!rst_n) !cell_outside)
  else $error("%m: walk needs a cell outside the stored steps");

  // a wanted segment whose index entries are at hand waits only while no decoder can take it
  logic decoder_able;

  always_comb begin
    decoder_able = 1'b0;
    for (int d = 0; d < DECODERS; d++) begin
      if (!decoder_taking[d] && decoder_room[d] && (decoder_free_slot[d] || target_demand))
        decoder_able = 1'b1;
    end
  end

  segment_issued_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      target_valid && target_entries && decoder_able |-> alloc)
  else $error("%m: a decoder could take the first wanted segment, and none was given it");

  // entries read ahead: the blocks of the next two segments to fetch and of the pass landings, the
  // next block for those that end their block, and the block below the run
  logic index_block_wanted;

  always_comb begin
    index_block_wanted = run_end_valid && run_end_id.block != '0 &&
        index_block == run_end_id.block - 1'b1;
    for (int n = 0; n < 2; n++) begin
      if (fetch_valid[n] && (index_block == fetch_id[n].block ||
          (fetch_id[n].part == PART_W'(SEGMENTS - 1) && index_block == fetch_id[n].block + 1'b1)))
        index_block_wanted = 1'b1;
    end
    for (int n = 0; n < 3; n++) begin
      if (landing_valid[n] && (index_block == landing_id[n].block ||
          (landing_id[n].part == PART_W'(SEGMENTS - 1) && index_block == landing_id[n].block + 1'b1)))
        index_block_wanted = 1'b1;
    end
  end

  index_reads_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) index_read |-> index_block_wanted)
  else $error("%m: index entry of block %0d read, which no wanted segment needs", index_block);

  // segments looked up ahead of a one-core walk: down the diagonal to PE 0 (at least four in a
  // left run), then the runs of three pass landings (one in a left run), those of an up run in
  // the F state and of a diagonal run otherwise, counted as segments from step 0 of the store
  function automatic int segment_of(input int step);
    int block;
    int offset;
    block  = (step >= 0) ? step / BLOCK_STEPS : -((BLOCK_STEPS - 1 - step) / BLOCK_STEPS);
    offset = step - block * BLOCK_STEPS;
    return block * SEGMENTS + ((offset >= SEG2_FIRST) ? 2 : (offset >= SEG1_FIRST) ? 1 : 0);
  endfunction

  localparam int LOOKUP_LAG = 5;

  localparam int LEFT_RUN = 4;

  rel_step_t   [LOOKUP_LAG-1:0]                  lag_step;
  logic        [LOOKUP_LAG-1:0][$clog2(PES)-1:0] lag_pe;
  walk_state_e [LOOKUP_LAG-1:0]                  lag_state;
  // the landings take the pass shifts one cycle after the walker's step
  rel_step_t   [LOOKUP_LAG-1:0][            2:0] lag_shift;

  always_ff @(posedge clk) begin
    lag_step  <= {lag_step[LOOKUP_LAG-2:0], here_step};
    lag_pe    <= {lag_pe[LOOKUP_LAG-2:0], here_pe};
    lag_state <= {lag_state[LOOKUP_LAG-2:0], here_state};
    lag_shift <= {lag_shift[LOOKUP_LAG-2:0], land_shift};
  end

  logic [AHEAD-1:0] model_valid;
  int               model_segment        [AHEAD];
  logic             lookup_in_walk_order;

  always_comb begin
    int   here;
    int   pe;
    int   count;
    int   slot;
    int   landing;
    int   floor;
    int   back;
    logic up;
    logic landing_ok;
    model_valid = '0;
    model_segment = '{default: -1};
    here = int'(lag_step[LOOKUP_LAG-1]);
    pe = int'(lag_pe[LOOKUP_LAG-1]);
    slot = 0;
    count = segment_of(here) - segment_of(here - 2 * pe);
    if (lag_state[LOOKUP_LAG-1] == WALK_E && count < LEFT_RUN) count = LEFT_RUN;
    for (int n = 1; n <= count && slot < AHEAD; n++) begin
      model_valid[slot]   = segment_of(here) - n >= 0;
      model_segment[slot] = segment_of(here) - n;
      slot++;
    end
    up = lag_state[LOOKUP_LAG-1] == WALK_F;
    landing = up ? here - pe - 1 + int'(jump) : here - 2 * pe - 2 + int'(jump);
    floor = landing - 2 * (PES - 1);
    back = up ? int'(jump) - PES : int'(jump) - 2 * PES;
    landing_ok = 1'b1;
    for (int l = 0; l < 3; l++) begin
      int shifted;
      int shifted_floor;
      shifted = landing + int'(lag_shift[LOOKUP_LAG-2][l]);
      shifted_floor = floor + int'(lag_shift[LOOKUP_LAG-2][l]);
      landing_ok = landing_ok && shifted >= 0 && shifted / BLOCK_STEPS < int'(blocks) &&
          (l == 0 || lag_state[LOOKUP_LAG-1] != WALK_E);
      count = segment_of(shifted) - segment_of(shifted_floor) + 1;
      for (int n = 0; n < count && slot < AHEAD; n++) begin
        model_valid[slot]   = landing_ok && segment_of(shifted) - n >= 0;
        model_segment[slot] = segment_of(shifted) - n;
        slot++;
      end
      landing = landing + back;
      floor   = floor + back;
    end
    lookup_in_walk_order = 1'b1;
    for (int n = 0; n < AHEAD; n++) begin
      if (ahead_valid[n] != model_valid[n]) lookup_in_walk_order = 1'b0;
      if (model_valid[n] && int'(ahead_id[n].block) * SEGMENTS + int'(ahead_id[n].part) != model_segment[n])
        lookup_in_walk_order = 1'b0;
    end
  end

  segments_looked_up_in_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      single_core && ahead_known |-> lookup_in_walk_order)
  else
    $error(
        "%m: segments looked up ahead of step %0d at PE %0d are %b, expected %b",
        lag_step[LOOKUP_LAG-1],
        lag_pe[LOOKUP_LAG-1],
        ahead_valid,
        model_valid
    );

  // passes in the decoders' offset ring, as the fill writes them in the cycle after its read
  int   ring_pass       [OFFSET_RING];
  logic fill_write;
  int   fill_write_pass;
  logic lookup_held     [   DECODERS];
  int   lookup_lo_pass  [   DECODERS];
  int   lookup_prev_pass[   DECODERS];

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      fill_write <= 1'b0;
      for (int entry = 0; entry < OFFSET_RING; entry++) ring_pass[entry] <= -1;
    end else begin
      fill_write <= fill_read;
      fill_write_pass <= int'(fill_pass);
      if (fill_write) ring_pass[fill_write_pass%OFFSET_RING] <= fill_write_pass;
    end
  end

  always_comb begin
    for (int decoder = 0; decoder < DECODERS; decoder++) begin
      int wanted;
      wanted = int'(lookup_pass[decoder]);
      if (wanted >= int'(passes)) begin
        lookup_lo_pass[decoder]   = int'(passes) - 1;
        lookup_prev_pass[decoder] = int'(passes) - 1;
      end else begin
        lookup_lo_pass[decoder]   = wanted;
        lookup_prev_pass[decoder] = (wanted == 0) ? 0 : wanted - 1;
      end
      lookup_held[decoder] = ring_pass[lookup_lo_pass[decoder]%OFFSET_RING] == lookup_lo_pass[decoder] &&
          ring_pass[lookup_prev_pass[decoder]%OFFSET_RING] == lookup_prev_pass[decoder];
    end
  end

  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : gen_lookup
    lookup_finds_offsets :
    assert property (@(posedge clk) disable iff (!rst_n)
        adaptive && lookup[decoder] |-> lookup_held[decoder])
    else
      $error(
          "%m: decoder %0d looks up pass %0d before the ring holds passes %0d and %0d",
          decoder,
          lookup_pass[decoder],
          lookup_lo_pass[decoder],
          lookup_prev_pass[decoder]
      );
  end

  // B of a dropped job lies above the drop row, so its walk always ends in a trailing clip
  drop_clipped :
  assert property (@(posedge clk) disable iff (!rst_n) drop_place |-> drop_clip)
  else $error("%m: dropped walk without a trailing clip");

endmodule

bind msw_tb_walk msw_tb_walk_chk #(
    .PES(PES)
) u_tb_walk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .drop_place(phase == WALK_PLACE && !from_handoff && dropped),
    .drop_clip(end_clip != '0),
    .ccw_valid(ccw_tx.valid),
    .ccw_ready(ccw_tx.ready),
    .ccw_hdr(ccw_tx.hdr),
    .ccw_payload(ccw_tx.payload),
    .wr_valid(sbuf_wr.req_valid),
    .wr_ready(sbuf_wr.req_ready),
    .wr_addr(sbuf_wr.req_addr),
    .wr_data(sbuf_wr.req_data),
    .wr_lanes(sbuf_wr.req_lanes),
    .evt_valid(evt_valid),
    .evt(evt),
    .staged(u_stage.staged),
    .written(u_stage.written),
    .op_valid(u_path.op_valid),
    .walking(u_path.phase == 3'd2),
    .clear(fetch_clear),
    .alloc(u_fetch.alloc),
    .alloc_slot(u_fetch.alloc_slot),
    .alloc_failed(u_fetch.alloc_failed),
    .alloc_pinned(u_fetch.u_table.pinned[u_fetch.alloc_slot]),
    .row_write(u_fetch.row_valid),
    .row_write_addr({
      {u_fetch.write_slot[2], u_fetch.row_index[2]},
      {u_fetch.write_slot[1], u_fetch.row_index[1]},
      {u_fetch.write_slot[0], u_fetch.row_index[0]}
    }),
    .row_read(u_path.read_enable),
    .row_read_addr(u_path.read_addr),
    .cell_outside(u_path.stop_poisoned && !u_path.cell_poisoned[u_path.move]),
    .alloc_block(u_fetch.alloc_id.block),
    .blocks(info_blocks),
    .slot_valid(u_fetch.u_table.valid),
    .slot_writing(u_fetch.u_table.writing),
    .write_slot(u_fetch.write_slot),
    .seg_done(u_fetch.seg_done),
    .seg_poisoned(u_fetch.seg_poisoned),
    .use_clear(path_start),
    .row_read_any(|u_path.read_enable),
    .row_read_slot(u_path.read_slot),
    .finish(u_path.finish),
    .finish_poisoned(u_path.finish_poisoned),
    .target_valid(u_fetch.target_valid[0]),
    .target_demand(u_fetch.target_demand),
    .target_entries(u_fetch.entries_hit),
    .decoder_taking(u_fetch.seg_valid),
    .decoder_room({
      u_fetch.queue_level[2] < u_fetch.QUEUE,
      u_fetch.queue_level[1] < u_fetch.QUEUE,
      u_fetch.queue_level[0] < u_fetch.QUEUE
    }),
    .decoder_free_slot(u_fetch.free_valid),
    .index_read(u_fetch.read_load),
    .index_block(u_fetch.read_block),
    .fetch_valid(u_fetch.target_valid),
    .fetch_id(u_fetch.target_id),
    .landing_valid(u_fetch.land_valid),
    .landing_id(u_fetch.land_id),
    .run_end_valid(u_fetch.ahead_valid[u_fetch.AHEAD-1]),
    .run_end_id(u_fetch.ahead_id[u_fetch.AHEAD-1]),
    .single_core(single_core),
    .jump(jump),
    .land_shift(land_shift),
    .here_step(here_step),
    .here_pe(here_pe),
    .here_state(here_state),
    .ahead_known(u_fetch.ahead_known),
    .ahead_valid(u_fetch.ahead_valid),
    .ahead_id(u_fetch.ahead_id),
    .start(start),
    .adaptive(u_offsets.adaptive),
    .passes(job.passes),
    .fill_read(u_offsets.fill_read),
    .fill_pass(u_offsets.fill_pass),
    .lookup({
      u_fetch.gen_decoder[2].u_dec.u_active.lookup,
      u_fetch.gen_decoder[1].u_dec.u_active.lookup,
      u_fetch.gen_decoder[0].u_dec.u_active.lookup
    }),
    .lookup_pass({
      u_fetch.gen_decoder[2].u_dec.u_active.lookup_pass,
      u_fetch.gen_decoder[1].u_dec.u_active.lookup_pass,
      u_fetch.gen_decoder[0].u_dec.u_active.lookup_pass
    })
);
