module msw_tb_fetch
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int STORE_LANES = 16,
    parameter int LANDINGS = 3,
    localparam int WORD_W = STORE_LANES * LANE_W,
    localparam int ROW_W = PES * PTR_W,
    localparam int PE_W = $clog2(PES),
    localparam int CELLS = 4
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             clear,
    input  job_ctx_t                                         ctx,
    input  logic                                             single_core,
    input  rel_step_t                                        jump,
    input  rel_step_t    [     LANDINGS-1:0]                 land_shift,
    input  band_off_t    [  OFFSET_RING-1:0]                 ring,
    output logic                                             index_req_valid,
    input  logic                                             index_req_ready,
    output logic         [BLOCK_INDEX_W-1:0]                 index_req_addr,
    input  logic                                             index_rsp_valid,
    input  index_entry_t                                     index_rsp_data,
    input  logic                                             index_rsp_error,
    output logic                                             word_req_valid,
    input  logic                                             word_req_ready,
    output logic         [ STORE_ADDR_W-1:0]                 word_req_addr,
    input  logic                                             word_rsp_valid,
    input  logic         [       WORD_W-1:0]                 word_rsp_data,
    input  logic         [  STORE_LANES-1:0]                 word_rsp_lane_error,
    input  step_t                                            first_step,
    input  logic         [  BLOCK_INDEX_W:0]                 blocks,
    input  logic         [LANE_ADDR_MAX_W:0]                 end_lane,
    input  logic                                             walking,
    input  rel_step_t                                        here_step,
    input  logic         [         PE_W-1:0]                 here_pe,
    input  walk_state_e                                      here_state,
    input  logic         [        CELLS-1:0]                 cell_valid,
    input  seg_id_t      [        CELLS-1:0]                 cell_id,
    input  logic         [        CELLS-1:0][ SEG_ROW_W-1:0] cell_row,
    output logic         [        CELLS-1:0]                 cell_ready,
    output logic         [        CELLS-1:0]                 cell_poisoned,
    output logic         [        CELLS-1:0][ROW_SLOT_W-1:0] cell_slot,
    input  logic                                             demand_valid,
    input  seg_id_t                                          demand_id,
    input  logic         [     DECODERS-1:0]                 read_enable,
    input  logic         [   ROW_ADDR_W-1:0]                 read_addr,
    input  logic         [   ROW_SLOT_W-1:0]                 read_slot,
    output logic         [     DECODERS-1:0][     ROW_W-1:0] read_data,
    input  logic                                             use_clear,
    output logic                                             primed,
    output logic                                             used_busy,
    output logic                                             used_poisoned
);

  // a 16-PE pass lasts 16 moves, so the run ahead reaches three landings
  localparam int AHEAD = (PES <= 16) ? 11 : 8;
  localparam int WANTS = 1 + CELLS + AHEAD;
  localparam int DEMAND = 0;
  localparam int HERE = 0;
  localparam int PRIME = 2;
  localparam int QUEUE = 3;
  localparam int QUEUE_W = $clog2(QUEUE + 1);
  localparam int ENTRIES = 16;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int NEEDS = 4 + 2 * LANDINGS + 1;

  // wanted segments: the missing cell of a stalled move, the walker's cell, the run ahead, and the
  // cells a move can reach
  logic    [   AHEAD-1:0] ahead_valid;
  seg_id_t [   AHEAD-1:0] ahead_id;
  logic    [LANDINGS-1:0] land_valid;
  seg_id_t [LANDINGS-1:0] land_id;
  logic    [   WANTS-1:0] want_valid;
  seg_id_t [   WANTS-1:0] want_id;
  logic    [   WANTS-1:0] want_resident;
  logic    [   WANTS-1:0] want_complete;
  logic                   ahead_known;

  msw_tb_want #(
      .PES     (PES),
      .AHEAD   (AHEAD),
      .LANDINGS(LANDINGS)
  ) u_want (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .single_core(single_core),
      .jump       (jump),
      .land_shift (land_shift),
      .blocks     (blocks),
      .walking    (walking),
      .here_step  (here_step),
      .here_pe    (here_pe),
      .here_state (here_state),
      .here_id    (cell_id[HERE]),
      .ahead_known(ahead_known),
      .ahead_valid(ahead_valid),
      .ahead_id   (ahead_id),
      .land_valid (land_valid),
      .land_id    (land_id)
  );

  // the cells a move can reach come last, because the run ahead holds them except at a pass
  // jump, where the move is seldom the left one that stays in the pass
  localparam int WANT_HERE = 1;
  localparam int WANT_AHEAD = 2;

  assign want_valid = {cell_valid[CELLS-1:1], ahead_valid, cell_valid[HERE], demand_valid};
  assign want_id = {cell_id[CELLS-1:1], ahead_id, cell_id[HERE], demand_id};

  // a walk leaves its first cell once its segment and the next ones down the run are decoded
  always_comb begin
    primed = ahead_known && want_complete[WANT_HERE];
    for (int n = 0; n < PRIME; n++) begin
      if (ahead_valid[n] && !want_complete[WANT_AHEAD+n]) primed = 1'b0;
    end
  end

  // segment table
  logic                                     alloc;
  logic    [ROW_SLOT_W-1:0]                 alloc_slot;
  seg_id_t                                  alloc_id;
  logic                                     alloc_failed;
  logic    [  DECODERS-1:0]                 free_valid;
  logic    [  DECODERS-1:0][RAM_SLOT_W-1:0] free_slot;
  logic    [  DECODERS-1:0][RAM_SLOT_W-1:0] oldest_slot;
  logic    [  DECODERS-1:0][RAM_SLOT_W-1:0] write_slot;
  logic    [  DECODERS-1:0][   QUEUE_W-1:0] queue_level;
  logic    [  DECODERS-1:0]                 row_valid;
  logic    [  DECODERS-1:0][ SEG_ROW_W-1:0] row_index;
  logic    [  DECODERS-1:0][     ROW_W-1:0] row_data;
  logic    [  DECODERS-1:0]                 seg_done;
  logic    [  DECODERS-1:0]                 seg_poisoned;

  msw_tb_seg_table #(
      .LOOKS(CELLS),
      .WANTS(WANTS),
      .QUEUE(QUEUE)
  ) u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .look_id      (cell_id),
      .look_row     (cell_row),
      .look_ready   (cell_ready),
      .look_poisoned(cell_poisoned),
      .look_slot    (cell_slot),
      .want_valid   (want_valid),
      .want_id      (want_id),
      .want_resident(want_resident),
      .want_complete(want_complete),
      .here_valid   (cell_valid[HERE]),
      .here_id      (cell_id[HERE]),
      .free_valid   (free_valid),
      .free_slot    (free_slot),
      .oldest_slot  (oldest_slot),
      .queue_level  (queue_level),
      .alloc        (alloc),
      .alloc_slot   (alloc_slot),
      .alloc_id     (alloc_id),
      .alloc_failed (alloc_failed),
      .row_valid    (row_valid),
      .row_index    (row_index),
      .seg_done     (seg_done),
      .seg_poisoned (seg_poisoned),
      .write_slot   (write_slot),
      .use_clear    (use_clear),
      .read         (|read_enable),
      .read_slot    (read_slot),
      .used_busy    (used_busy),
      .used_poisoned(used_poisoned)
  );

  // the first two wanted segments that are not resident
  logic    [1:0] target_valid;
  seg_id_t [1:0] target_id;
  logic          target_demand;

  always_comb begin
    target_valid = '0;
    target_id = '0;
    target_demand = 1'b0;
    for (int w = WANTS - 1; w >= 0; w--) begin
      if (want_valid[w] && !want_resident[w]) begin
        target_valid = {target_valid[0], 1'b1};
        target_id = {target_id[0], want_id[w]};
        target_demand = (w == DEMAND);
      end
    end
  end

  // index entries of the targets: their block, and the next block for a last segment
  logic [NEEDS-1:0]                    need_valid;
  logic [NEEDS-1:0][BLOCK_INDEX_W-1:0] need_block;

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      need_valid[2*t] = target_valid[t];
      need_block[2*t] = target_id[t].block;
      need_valid[2*t+1] = target_valid[t] && target_id[t].part == 2'd2 &&
          {1'b0, target_id[t].block} + 1'b1 < blocks;
      need_block[2*t+1] = target_id[t].block + 1'b1;
    end
    // entries of the coming pass landings and of the block below the run are read early, so a
    // new block seldom waits for its entry
    for (int land = 0; land < LANDINGS; land++) begin
      need_valid[4+2*land] = land_valid[land];
      need_block[4+2*land] = land_id[land].block;
      need_valid[5+2*land] = land_valid[land] && land_id[land].part == 2'd2 &&
          {1'b0, land_id[land].block} + 1'b1 < blocks;
      need_block[5+2*land] = land_id[land].block + 1'b1;
    end
    need_valid[NEEDS-1] = ahead_valid[AHEAD-1] && ahead_id[AHEAD-1].block != '0;
    need_block[NEEDS-1] = ahead_id[AHEAD-1].block - 1'b1;
  end

  // index entry cache
  logic         [ENTRIES-1:0]                    entry_valid;
  logic         [ENTRIES-1:0]                    entry_pending;
  logic         [ENTRIES-1:0][BLOCK_INDEX_W-1:0] entry_block;
  index_entry_t [ENTRIES-1:0]                    entry_data;
  logic         [ENTRIES-1:0]                    entry_error;
  logic         [        1:0]                    need_hit;
  logic         [        1:0][      ENTRY_W-1:0] need_entry;
  logic         [  NEEDS-1:0]                    need_known;
  logic         [ENTRIES-1:0]                    entry_needed;

  always_comb begin
    entry_needed = '0;
    need_hit = '0;
    need_entry = '0;
    for (int n = 0; n < NEEDS; n++) begin
      need_known[n] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if ((entry_valid[e] || entry_pending[e]) && entry_block[e] == need_block[n]) begin
          need_known[n] = 1'b1;
          if (need_valid[n]) entry_needed[e] = 1'b1;
          // the issue reads the first target's two entries
          if (n < 2) begin
            need_hit[n]   = entry_valid[e];
            need_entry[n] = ENTRY_W'(e);
          end
        end
      end
    end
  end

  // index reads, one outstanding request register held until taken
  logic                     read_load;
  logic                     read_pick;
  logic [BLOCK_INDEX_W-1:0] read_block;
  logic [      ENTRY_W-1:0] read_entry;
  logic [      ENTRY_W-1:0] replace_next;
  logic                     read_entry_ok;

  always_comb begin
    read_pick  = 1'b0;
    read_block = '0;
    for (int n = NEEDS - 1; n >= 0; n--) begin
      if (need_valid[n] && !need_known[n]) begin
        read_pick  = 1'b1;
        read_block = need_block[n];
      end
    end
    // entries are replaced in turn, so one read early for a block far down the run stays
    read_entry_ok = 1'b0;
    read_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!entry_pending[e] && !entry_needed[e]) begin
        read_entry_ok = 1'b1;
        read_entry = ENTRY_W'(e);
      end
    end
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!entry_pending[e] && !entry_needed[e] && ENTRY_W'(e) >= replace_next)
        read_entry = ENTRY_W'(e);
    end
  end

  assign read_load = read_pick && read_entry_ok && (!index_req_valid || index_req_ready);

  logic [ENTRY_W-1:0]              index_req_entry;
  logic [        1:0]              index_tag_valid;
  logic [        1:0][ENTRY_W-1:0] index_tag_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      index_req_valid <= 1'b0;
      index_tag_valid <= '0;
    end else begin
      if (read_load) index_req_valid <= 1'b1;
      else if (index_req_ready) index_req_valid <= 1'b0;
      index_tag_valid <= {index_tag_valid[0], index_req_valid && index_req_ready};
    end
    if (read_load) begin
      index_req_addr  <= read_block;
      index_req_entry <= read_entry;
    end
    index_tag_entry <= {index_tag_entry[0], index_req_entry};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_valid   <= '0;
      entry_pending <= '0;
      replace_next  <= '0;
    end else begin
      if (read_load) begin
        replace_next              <= read_entry + 1'b1;
        entry_valid[read_entry]   <= 1'b0;
        entry_pending[read_entry] <= 1'b1;
        entry_block[read_entry]   <= read_block;
      end
      // responses to requests made before a clear are dropped with the tags
      if (index_rsp_valid && index_tag_valid[1]) begin
        entry_valid[index_tag_entry[1]]   <= 1'b1;
        entry_pending[index_tag_entry[1]] <= 1'b0;
        entry_data[index_tag_entry[1]]    <= index_rsp_data;
        entry_error[index_tag_entry[1]]   <= index_rsp_error;
      end
    end
  end

  // segment issue to a decoder with room and a slot it may take
  logic         [     DECODERS-1:0]                      seg_valid;
  logic         [     DECODERS-1:0]                      seg_ready;
  logic         [     DECODERS-1:0][LANE_ADDR_MAX_W-1:0] seg_first_lane;
  logic         [     DECODERS-1:0][  LANE_ADDR_MAX_W:0] seg_end_lane;
  step_t        [     DECODERS-1:0]                      seg_first_step;
  logic         [     DECODERS-1:0][                3:0] seg_steps;
  logic         [     DECODERS-1:0][                3:0] seg_records;
  logic                                                  issue;
  logic         [        DEC_W-1:0]                      issue_decoder;
  logic         [   RAM_SLOT_W-1:0]                      issue_slot;
  index_entry_t                                          entry;
  logic         [LANE_ADDR_MAX_W:0]                      issue_first;
  logic         [LANE_ADDR_MAX_W:0]                      issue_end;
  logic         [              7:0]                      next_offset;
  logic                                                  entries_hit;
  logic                                                  entries_error;

  always_comb begin
    entry = entry_data[need_entry[0]];
    entries_hit = need_hit[0] && (!need_valid[1] || need_hit[1]);
    entries_error = entry_error[need_entry[0]] || (need_valid[1] && entry_error[need_entry[1]]);
    issue_first = {1'b0, entry.seg0_lane};
    next_offset = entry.seg1_offset;
    if (target_id[0].part == 2'd1) begin
      issue_first = issue_first + (LANE_ADDR_MAX_W + 1)'(entry.seg1_offset);
      next_offset = entry.seg2_offset;
    end
    if (target_id[0].part == 2'd2)
      issue_first = issue_first + (LANE_ADDR_MAX_W + 1)'(entry.seg2_offset);
    // a short last block has zero offsets for its missing segments
    if (target_id[0].part == 2'd2) begin
      issue_end = need_valid[1] ? {1'b0, entry_data[need_entry[1]].seg0_lane} : end_lane;
    end else if (next_offset == '0) begin
      issue_end = end_lane;
    end else begin
      issue_end = {1'b0, entry.seg0_lane} + (LANE_ADDR_MAX_W + 1)'(next_offset);
    end

    issue = 1'b0;
    issue_decoder = '0;
    issue_slot = '0;
    // a decoder that takes the segment at once, the least loaded, and of those one with a free slot
    if (target_valid[0] && entries_hit) begin
      for (int rank = 2 * QUEUE - 1; rank >= 0; rank--) begin
        for (int d = DECODERS - 1; d >= 0; d--) begin
          if (!seg_valid[d] && {queue_level[d], !seg_ready[d]} == (QUEUE_W + 1)'(rank)) begin
            if (target_demand) begin
              issue = 1'b1;
              issue_decoder = DEC_W'(d);
              issue_slot = oldest_slot[d];
            end
          end
        end
        for (int d = DECODERS - 1; d >= 0; d--) begin
          if (!seg_valid[d] && {queue_level[d], !seg_ready[d]} == (QUEUE_W + 1)'(rank) &&
              free_valid[d]) begin
            issue = 1'b1;
            issue_decoder = DEC_W'(d);
            issue_slot = free_slot[d];
          end
        end
      end
    end
  end

  assign alloc = issue;
  assign alloc_slot = {issue_decoder, issue_slot};
  assign alloc_id = target_id[0];
  assign alloc_failed = entries_error;

  always_ff @(posedge clk) begin
    for (int d = 0; d < DECODERS; d++) begin
      if (!rst_n || clear) begin
        seg_valid[d] <= 1'b0;
      end else if (issue && !entries_error && issue_decoder == DEC_W'(d)) begin
        seg_valid[d] <= 1'b1;
      end else if (seg_ready[d]) begin
        seg_valid[d] <= 1'b0;
      end
      if (issue && issue_decoder == DEC_W'(d)) begin
        seg_first_lane[d] <= issue_first[LANE_ADDR_MAX_W-1:0];
        seg_end_lane[d] <= issue_end;
        seg_first_step[d] <= first_step + step_t'({target_id[0].block, BLOCK_STEP_W'(0)}) +
            step_t'(seg_first(
            target_id[0].part
        ));
        // rows above the walker's cell are never needed, and may lie past the store's end
        seg_steps[d] <= (cell_valid[HERE] && target_id[0] == cell_id[HERE]) ?
            cell_row[HERE] + 1'b1 : seg_length(
            target_id[0].part
        );
        seg_records[d] <= seg_length(target_id[0].part);
      end
    end
  end

  // store word port shared by the decoders, each response routed by the tag of its request
  logic [DECODERS-1:0]                   dec_req_valid;
  logic [DECODERS-1:0]                   dec_req_ready;
  logic [DECODERS-1:0][STORE_ADDR_W-1:0] dec_req_addr;
  logic [DECODERS-1:0]                   dec_rsp_valid;
  logic [DECODERS-1:0]                   grant;
  logic [         1:0]                   word_tag_valid;
  logic [         1:0][       DEC_W-1:0] word_tag_decoder;
  logic [   DEC_W-1:0]                   grant_decoder;

  msw_rr_arb #(
      .N(DECODERS)
  ) u_word_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(dec_req_valid),
      .advance(word_req_ready),
      .grant  (grant)
  );

  always_comb begin
    grant_decoder = '0;
    word_req_addr = '0;
    for (int d = 0; d < DECODERS; d++) begin
      if (grant[d]) begin
        grant_decoder = DEC_W'(d);
        word_req_addr = dec_req_addr[d];
      end
      dec_req_ready[d] = grant[d] && word_req_ready;
    end
  end

  assign word_req_valid = |dec_req_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) word_tag_valid <= '0;
    else word_tag_valid <= {word_tag_valid[0], word_req_valid && word_req_ready};
    word_tag_decoder <= {word_tag_decoder[0], grant_decoder};
  end

  always_comb begin
    for (int d = 0; d < DECODERS; d++) begin
      dec_rsp_valid[d] = word_rsp_valid && word_tag_valid[1] && word_tag_decoder[1] == DEC_W'(d);
    end
  end

  // decoders and their row RAMs
  for (genvar d = 0; d < DECODERS; d++) begin : gen_decoder
    msw_tb_seg_dec #(
        .PES        (PES),
        .STORE_LANES(STORE_LANES)
    ) u_dec (
        .clk                (clk),
        .rst_n              (rst_n),
        .clear              (clear),
        .ctx                (ctx),
        .ring               (ring),
        .seg_valid          (seg_valid[d]),
        .seg_ready          (seg_ready[d]),
        .seg_first_lane     (seg_first_lane[d]),
        .seg_end_lane       (seg_end_lane[d]),
        .seg_first_step     (seg_first_step[d]),
        .seg_steps          (seg_steps[d]),
        .seg_records        (seg_records[d]),
        .word_req_valid     (dec_req_valid[d]),
        .word_req_ready     (dec_req_ready[d]),
        .word_req_addr      (dec_req_addr[d]),
        .word_rsp_valid     (dec_rsp_valid[d]),
        .word_rsp_data      (word_rsp_data),
        .word_rsp_lane_error(word_rsp_lane_error),
        .row_valid          (row_valid[d]),
        .row_index          (row_index[d]),
        .row_data           (row_data[d]),
        .seg_done           (seg_done[d]),
        .seg_poisoned       (seg_poisoned[d])
    );

    msw_ram_1r1w #(
        .DEPTH(ROW_RAM_DEPTH),
        .WIDTH(ROW_W)
    ) u_rows (
        .clk  (clk),
        .we   (row_valid[d]),
        .waddr({write_slot[d], row_index[d]}),
        .wdata(row_data[d]),
        .re   (read_enable[d]),
        .raddr(read_addr),
        .rdata(read_data[d])
    );
  end

endmodule
