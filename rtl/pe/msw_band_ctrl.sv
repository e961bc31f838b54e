module msw_band_ctrl
  import msw_pkg::*;
#(
    parameter int PES = 64,
    parameter int READERS = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  start,
    input  logic                                  clear,
    input  mode_e                                 mode,
    input  band_lo_t                              band_lo_start,
    input  band_width_t                           width,
    input  pass_t                                 passes,
    input  band_shift_t                           band_step,
    input  band_off_t                             clip_lo,
    input  band_off_t                             clip_hi,
    input  logic                                  last_core,
    output logic                                  adaptive,
    input  logic                                  cell_valid,
    input  pass_t                                 cell_pass,
    input  band_width_t                           cell_step,
    input  logic                                  cell_computed,
    input  score_t                                cell_h,
    output logic                                  evt_pending,
    output band_off_t                             evt_lo,
    input  logic                                  evt_taken,
    input  logic                                  band_valid,
    input  band_off_t                             band_lo,
    input  pass_t                                 read_pass    [READERS],
    output logic                                  read_known   [READERS],
    output band_off_t                             read_lo      [READERS],
    output logic signed          [BAND_SHIFT_W:0] read_shift   [READERS],
    input  logic                                  table_read,
    input  pass_t                                 table_pass,
    output band_off_t                             table_lo,
           msw_band_if.source                     band,
           msw_band_rd_if.server                  walk_table
);

  localparam int SHIFT_W = BAND_SHIFT_W + 1;
  localparam int RING = 4;
  localparam int TABLE_DEPTH = (16384 + PES - 1) / PES;
  localparam int TABLE_ADDR_W = $clog2(TABLE_DEPTH);

  typedef logic signed [SHIFT_W-1:0] shift_t;

  // the job's fields are read from the controller's copy, from the cycle after start
  logic      setup;
  logic      decider;
  band_off_t step_size;
  assign step_size = band_off_t'(band_step);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) setup <= 1'b0;
    else setup <= start;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      adaptive <= 1'b0;
      decider  <= 1'b0;
    end else if (setup) begin
      adaptive <= band_step != '0;
      decider  <= (band_step != '0) && last_core;
    end
  end

  // offsets of the passes in flight, four deep by pass number
  band_off_t lo_ring     [RING];
  shift_t    shift_ring  [RING];
  pass_t     known;
  pass_t     announced;
  band_off_t previous_lo;

  assign previous_lo = lo_ring[2'(known-1'b1)];

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      known <= '0;
    end else if (setup) begin
      known <= (band_step == '0) ? passes : pass_t'(2);
    end else if (adaptive && band_valid) begin
      known <= known + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      for (int entry = 0; entry < RING; entry++) begin
        lo_ring[entry]    <= band_off_t'(band_lo_start);
        shift_ring[entry] <= '0;
      end
    end else if (adaptive && band_valid) begin
      lo_ring[2'(known)]    <= band_lo;
      shift_ring[2'(known)] <= shift_t'(band_lo - previous_lo);
    end
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : gen_reader
    assign read_known[reader] = known > read_pass[reader];
    assign read_lo[reader]    = lo_ring[2'(read_pass[reader])];
    assign read_shift[reader] = shift_ring[2'(read_pass[reader])];
  end

  // announcements, one a cycle in pass order
  logic announce;
  assign announce = (announced < known) && (announced < passes);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      announced  <= '0;
      band.valid <= 1'b0;
    end else begin
      band.valid <= announce;
      if (announce) announced <= announced + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (announce) begin
      band.pass <= announced;
      band.lo   <= lo_ring[2'(announced)];
    end
  end

  // Offset of every pass and of the pass before it, for the result's column and the walk. The
  // walk reads only after the job's passes are all announced and its result is reduced, so
  // none of the three accesses meets another.
  logic                         table_en;
  logic      [TABLE_ADDR_W-1:0] table_addr;
  band_off_t                    table_prev;
  band_off_t                    last_lo;
  logic      [2*BAND_OFF_W-1:0] table_data;

  assign table_en   = band.valid || table_read || walk_table.read;
  assign table_prev = (band.pass == '0) ? band.lo : last_lo;

  always_comb begin
    if (band.valid) table_addr = TABLE_ADDR_W'(band.pass);
    else if (table_read) table_addr = TABLE_ADDR_W'(table_pass);
    else table_addr = TABLE_ADDR_W'(walk_table.pass);
  end

  always_ff @(posedge clk) begin
    if (band.valid) last_lo <= band.lo;
  end

  // a job has at most TABLE_DEPTH passes
  logic unused_pass_bits;
  assign unused_pass_bits = ^{band.pass, table_pass, walk_table.pass};

  msw_ram_sp #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(2 * BAND_OFF_W)
  ) u_table (
      .clk  (clk),
      .en   (table_en),
      .we   (band.valid),
      .addr (table_addr),
      .wdata({band.lo, table_prev}),
      .rdata(table_data)
  );

  assign table_lo        = table_data[BAND_OFF_W+:BAND_OFF_W];
  assign walk_table.lo   = table_data[BAND_OFF_W+:BAND_OFF_W];
  assign walk_table.prev = table_data[BAND_OFF_W-1:0];

  // best cell of the row leaving the last PE, ties to the first column
  score_t      best_h;
  band_width_t best_step;
  logic        best_found;
  logic        candidate;
  logic        better;
  logic        row_start;
  logic        row_end;
  logic        row_decides;

  assign candidate = cell_computed && (cell_h != SCORE_NEG_INF);
  assign row_start = cell_step == '0;
  assign better = candidate && (row_start || !best_found || ($signed(cell_h) > $signed(best_h)));
  assign row_end = cell_step == width - 1'b1;
  assign row_decides = decider && cell_valid && row_end && (cell_pass + pass_t'(2) < passes);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      best_found <= 1'b0;
    end else if (decider && cell_valid) begin
      if (better) best_found <= 1'b1;
      else if (row_start) best_found <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (decider && cell_valid && better) begin
      best_h    <= cell_h;
      best_step <= cell_step;
    end
  end

  // decision pipeline: target, cap, move, reach clip
  logic      row_done;
  logic      capped_stage;
  logic      moved_stage;
  logic      decided;
  logic      row_hold;
  band_off_t chain_lo;
  band_off_t chain_lo_next;
  band_off_t chain_base;
  band_off_t raw_move;
  band_off_t move;
  band_off_t unclipped;
  band_off_t reach_lo;
  band_off_t reach_hi;
  band_off_t decision;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      row_done     <= 1'b0;
      capped_stage <= 1'b0;
      moved_stage  <= 1'b0;
      decided      <= 1'b0;
    end else begin
      row_done     <= row_decides;
      capped_stage <= row_done;
      moved_stage  <= capped_stage;
      decided      <= moved_stage;
    end
  end

  // the row end cell itself may be the best, so the row's values settle one cycle later
  always_ff @(posedge clk) begin
    if (setup) begin
      chain_lo      <= band_off_t'(band_lo_start);
      chain_lo_next <= band_off_t'(band_lo_start);
      reach_lo      <= clip_lo;
      reach_hi      <= clip_hi;
    end else if (decided) begin
      chain_lo      <= chain_lo_next;
      chain_lo_next <= decision;
      reach_lo      <= reach_lo + step_size;
      reach_hi      <= reach_hi - step_size;
    end
  end

  always_ff @(posedge clk) begin
    chain_base <= chain_lo - chain_lo_next - band_off_t'(width[BAND_W_W-1:1]);
  end

  always_ff @(posedge clk) begin
    if (row_done) begin
      row_hold <= !best_found || ((mode == MODE_LOCAL) && (best_h == '0));
      raw_move <= chain_base + band_off_t'(best_step);
    end
    if (capped_stage) begin
      if (row_hold) move <= '0;
      else if (raw_move > step_size) move <= step_size;
      else if (raw_move < -step_size) move <= -step_size;
      else move <= raw_move;
    end
    if (moved_stage) unclipped <= chain_lo_next + move;
  end

  always_comb begin
    decision = unclipped;
    if (mode != MODE_LOCAL) begin
      if (unclipped < reach_lo) decision = reach_lo;
      else if (unclipped > reach_hi) decision = reach_hi;
    end
  end

  // one decision waits for the event port, and the next comes at least a period later
  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      evt_pending <= 1'b0;
    end else if (decided) begin
      evt_pending <= 1'b1;
    end else if (evt_taken) begin
      evt_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (decided) evt_lo <= decision;
  end

endmodule
