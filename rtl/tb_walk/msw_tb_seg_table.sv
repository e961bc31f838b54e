module msw_tb_seg_table
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int LOOKS = 4,
    parameter int WANTS = 9,
    parameter int QUEUE = 3
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          clear,
    input  seg_id_t [     LOOKS-1:0]                      look_id,
    input  logic    [     LOOKS-1:0][      SEG_ROW_W-1:0] look_row,
    output logic    [     LOOKS-1:0]                      look_ready,
    output logic    [     LOOKS-1:0]                      look_poisoned,
    output logic    [     LOOKS-1:0][     ROW_SLOT_W-1:0] look_slot,
    input  logic    [     WANTS-1:0]                      want_valid,
    input  seg_id_t [     WANTS-1:0]                      want_id,
    output logic    [     WANTS-1:0]                      want_resident,
    output logic    [     WANTS-1:0]                      want_complete,
    input  logic                                          here_valid,
    input  seg_id_t                                       here_id,
    output logic    [  DECODERS-1:0]                      free_valid,
    output logic    [  DECODERS-1:0][     RAM_SLOT_W-1:0] free_slot,
    output logic    [  DECODERS-1:0][     RAM_SLOT_W-1:0] oldest_slot,
    output logic    [  DECODERS-1:0][$clog2(QUEUE+1)-1:0] queue_level,
    input  logic                                          alloc,
    input  logic    [ROW_SLOT_W-1:0]                      alloc_slot,
    input  seg_id_t                                       alloc_id,
    input  logic                                          alloc_failed,
    input  logic    [  DECODERS-1:0]                      row_valid,
    input  logic    [  DECODERS-1:0][      SEG_ROW_W-1:0] row_index,
    input  logic    [  DECODERS-1:0]                      seg_done,
    input  logic    [  DECODERS-1:0]                      seg_poisoned,
    output logic    [  DECODERS-1:0][     RAM_SLOT_W-1:0] write_slot,
    input  logic                                          use_clear,
    input  logic                                          read,
    input  logic    [ROW_SLOT_W-1:0]                      read_slot,
    output logic                                          used_busy,
    output logic                                          used_poisoned
);

  localparam int QUEUE_W = $clog2(QUEUE + 1);

  // slots
  logic    [ROW_SLOTS-1:0]                                valid;
  seg_id_t [ROW_SLOTS-1:0]                                id;
  logic    [ROW_SLOTS-1:0][ SEG_ROWS-1:0]                 written;
  logic    [ROW_SLOTS-1:0]                                writing;
  logic    [ROW_SLOTS-1:0]                                poisoned;
  logic    [ROW_SLOTS-1:0]                                used;

  // fill order inside each RAM, older[s][t] when slot s was filled before slot t
  logic    [ROW_SLOTS-1:0][RAM_SLOTS-1:0]                 older;

  // segments each decoder still has to write, in issue order
  logic    [ DECODERS-1:0][    QUEUE-1:0][RAM_SLOT_W-1:0] queue;
  logic    [ DECODERS-1:0][  QUEUE_W-1:0]                 queue_count;

  // lookups of the walker's cells
  always_comb begin
    for (int q = 0; q < LOOKS; q++) begin
      look_ready[q] = 1'b0;
      look_poisoned[q] = 1'b0;
      look_slot[q] = '0;
      for (int s = 0; s < ROW_SLOTS; s++) begin
        if (valid[s] && id[s] == look_id[q]) begin
          look_ready[q] = look_row[q] < SEG_ROW_W'(SEG_ROWS) && written[s][look_row[q]] && !poisoned[s];
          look_poisoned[q] = poisoned[s];
          look_slot[q] = ROW_SLOT_W'(s);
        end
      end
    end
  end

  // wanted segments, and whether they are resident or on their way
  logic [ROW_SLOTS-1:0] wanted;
  logic [ROW_SLOTS-1:0] pinned;

  always_comb begin
    wanted = '0;
    for (int w = 0; w < WANTS; w++) begin
      want_resident[w] = 1'b0;
      want_complete[w] = 1'b0;
      for (int s = 0; s < ROW_SLOTS; s++) begin
        if (valid[s] && id[s] == want_id[w]) begin
          want_resident[w] = 1'b1;
          want_complete[w] = !writing[s];
          if (want_valid[w]) wanted[s] = 1'b1;
        end
      end
    end
    for (int s = 0; s < ROW_SLOTS; s++) begin
      pinned[s] = valid[s] && (writing[s] || (here_valid && id[s] == here_id));
    end
  end

  // victims: a free or unwanted slot, else for a demand the oldest slot not pinned
  always_comb begin
    for (int d = 0; d < DECODERS; d++) begin
      free_valid[d]  = 1'b0;
      free_slot[d]   = '0;
      oldest_slot[d] = '0;
      for (int n = RAM_SLOTS - 1; n >= 0; n--) begin
        int   s;
        logic first;
        s = d * RAM_SLOTS + n;
        if (!valid[s] || (!pinned[s] && !wanted[s])) begin
          free_valid[d] = 1'b1;
          free_slot[d]  = RAM_SLOT_W'(n);
        end
        first = !pinned[s];
        for (int m = 0; m < RAM_SLOTS; m++) begin
          if (m != n && !pinned[d*RAM_SLOTS+m] && !older[s][m]) first = 1'b0;
        end
        if (first) oldest_slot[d] = RAM_SLOT_W'(n);
      end
      queue_level[d] = queue_count[d];
      write_slot[d]  = queue[d][0];
    end
  end

  // slot updates
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
      writing <= '0;
      queue_count <= '0;
    end else begin
      for (int d = 0; d < DECODERS; d++) begin
        if (row_valid[d]) written[d*RAM_SLOTS+32'(queue[d][0])][row_index[d]] <= 1'b1;
        if (seg_done[d]) begin
          writing[d*RAM_SLOTS+32'(queue[d][0])] <= 1'b0;
          if (seg_poisoned[d]) poisoned[d*RAM_SLOTS+32'(queue[d][0])] <= 1'b1;
          for (int n = 0; n < QUEUE - 1; n++) queue[d][n] <= queue[d][n+1];
        end
        queue_count[d] <= queue_count[d] - QUEUE_W'(seg_done[d]) +
            QUEUE_W'(alloc && !alloc_failed && alloc_slot[ROW_SLOT_W-1:RAM_SLOT_W] == (ROW_SLOT_W - RAM_SLOT_W)'(d));
        if (alloc && !alloc_failed && alloc_slot[ROW_SLOT_W-1:RAM_SLOT_W] == (ROW_SLOT_W - RAM_SLOT_W)'(d)) begin
          queue[d][queue_count[d]-QUEUE_W'(seg_done[d])] <= alloc_slot[RAM_SLOT_W-1:0];
        end
      end
      if (alloc) begin
        valid[alloc_slot] <= 1'b1;
        id[alloc_slot] <= alloc_id;
        written[alloc_slot] <= '0;
        writing[alloc_slot] <= !alloc_failed;
        poisoned[alloc_slot] <= alloc_failed;
        for (int m = 0; m < RAM_SLOTS; m++) begin
          older[alloc_slot][m] <= 1'b0;
          older[{
            alloc_slot[ROW_SLOT_W-1:RAM_SLOT_W], RAM_SLOT_W'(m)
          }][alloc_slot[RAM_SLOT_W-1:0]] <= (RAM_SLOT_W'(m) != alloc_slot[RAM_SLOT_W-1:0]);
        end
      end
    end
  end

  // segments a walk read from, whose poison ends it once their decode is complete; the poison is
  // kept for the walk, because the walk can leave a segment and its slot be given away before the
  // segment's decode reports it
  logic walk_poisoned;
  logic [(1<<ROW_SLOT_W)-1:0] poisoned_wide;

  assign poisoned_wide = (1 << ROW_SLOT_W)'(poisoned);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || use_clear) begin
      used <= '0;
      walk_poisoned <= 1'b0;
    end else begin
      if (read) used[read_slot] <= 1'b1;
      if (alloc) used[alloc_slot] <= 1'b0;
      if (read && poisoned_wide[read_slot]) walk_poisoned <= 1'b1;
      for (int d = 0; d < DECODERS; d++) begin
        if (seg_done[d] && seg_poisoned[d] &&
            (used[d*RAM_SLOTS+32'(queue[d][0])] ||
             (read && read_slot == ROW_SLOT_W'(d * RAM_SLOTS + 32'(queue[d][0])))))
          walk_poisoned <= 1'b1;
      end
    end
  end

  assign used_busy = |(used & writing & valid);
  assign used_poisoned = walk_poisoned || |(used & poisoned & valid);

endmodule
