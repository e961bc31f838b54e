module msw_tb_offsets
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int LANDINGS = 3
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   start,
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t                               ctx,
    /* verilator lint_on UNUSEDSIGNAL */
           msw_band_rd_if.client                   walk_table,
    input  logic                                   arrive,
    input  logic                                   arrive_match,
    input  qlen_t                                  arrive_row,
    input  logic                                   enter,
    input  row_t                                   row,
    input  logic                                   wrapped,
    input  rel_step_t                              jump,
    output col_t                                   first_lo,
    output rel_step_t                              walk_jump,
    output rel_step_t            [   LANDINGS-1:0] land_shift,
    output band_off_t            [OFFSET_RING-1:0] ring
);

  localparam int PE_W = $clog2(PES);
  // passes held above and below the walk's own pass for the decoders
  localparam int ABOVE = 3;
  localparam int BELOW = 5;

  // Offsets of the passes around the walk. A walk start or handoff reads the offset of its row's
  // pass and the shifts of that pass and the two below it, and each pass jump of a one-core walk
  // reads one more shift, so the jump after it finds its shift in a register.
  logic                          adaptive;
  logic                          band_read;
  logic signed [ACTIVE_PASS_W:0] band_read_pass;
  band_off_t                     band_lo;
  band_off_t                     band_prev;
  logic signed [ACTIVE_PASS_W:0] walk_pass;
  col_t                          lo_here;
  band_off_t                     lo_above;
  rel_step_t   [   LANDINGS-1:0] pass_shift;
  logic                          fill_second;
  logic                          refill;

  assign adaptive = ctx.band_step != '0;

  always_comb begin
    band_read = 1'b0;
    band_read_pass = walk_pass - 3;
    if (arrive) begin
      band_read = 1'b1;
      band_read_pass = (ACTIVE_PASS_W + 1)'(arrive_row >> (PE_W + 32'(ctx.group_log2)));
    end else if (enter) begin
      band_read = 1'b1;
      band_read_pass = (ACTIVE_PASS_W + 1)'(row >>> (PE_W + 32'(ctx.group_log2))) - 2;
    end else if (wrapped) begin
      band_read = 1'b1;
    end
    band_read = band_read && adaptive;
    if (band_read_pass < 0) band_read_pass = '0;
  end

  // reads of the pass controller's table, where a pass at or past the last one reads the last
  // pass, whose offset then stands for both
  logic                          fill_read;
  logic signed [ACTIVE_PASS_W:0] fill_pass;
  logic                          past_last;
  logic                          past_last_q;

  assign past_last = ACTIVE_PASS_W'(band_read_pass) >= ACTIVE_PASS_W'(ctx.passes);
  assign walk_table.read = band_read || fill_read;

  always_comb begin
    if (!band_read) walk_table.pass = pass_t'(fill_pass);
    else if (past_last) walk_table.pass = ctx.passes - 1'b1;
    else walk_table.pass = pass_t'(band_read_pass);
  end

  always_ff @(posedge clk) begin
    if (band_read) past_last_q <= past_last;
  end

  assign band_lo   = walk_table.lo;
  assign band_prev = past_last_q ? walk_table.lo : walk_table.prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_second <= 1'b0;
      refill <= 1'b0;
    end else begin
      fill_second <= adaptive && enter;
      refill <= adaptive && wrapped;
    end
  end

  // a path wraps to the previous pass inside the walker only in a one-core group, so the
  // walk's own pass count is the row over one core's rows
  always_ff @(posedge clk) begin
    if (start) begin
      pass_shift <= '0;
    end else if (adaptive && enter) begin
      lo_here <= col_t'(band_lo);
      lo_above <= band_prev;
      walk_pass <= (ACTIVE_PASS_W + 1)'(row >>> PE_W);
      pass_shift[0] <= rel_step_t'(band_lo - band_prev);
    end else if (fill_second) begin
      pass_shift[1] <= rel_step_t'(lo_above - band_lo);
      pass_shift[2] <= rel_step_t'(band_lo - band_prev);
    end else if (wrapped) begin
      walk_pass <= walk_pass - 1'b1;
      pass_shift[0] <= pass_shift[1];
      pass_shift[1] <= pass_shift[2];
    end else if (refill) begin
      pass_shift[2] <= rel_step_t'(band_lo - band_prev);
    end
  end

  always_ff @(posedge clk) begin
    walk_jump <= jump + (wrapped ? pass_shift[1] : pass_shift[0]);
    land_shift[0] <= pass_shift[0];
    land_shift[1] <= pass_shift[0] + pass_shift[1];
    land_shift[2] <= pass_shift[0] + pass_shift[1] + pass_shift[2];
  end

  // offset of the walk's own pass, the descriptor's in a static job
  assign first_lo = !adaptive ? col_t'(ctx.band_lo) : enter ? col_t'(band_lo) : lo_here;

  // The decoders' passes are read into a ring by pass number while the walker's own reads leave
  // the table free. An arrival of the walked job reads from three passes above its pass down to
  // five below it, and every pass jump one more below, so an entry is rewritten only with the
  // offset it holds or once its pass lies far above the walk.
  logic signed [  ACTIVE_PASS_W:0] fill_floor;
  logic signed [  ACTIVE_PASS_W:0] fill_top;
  logic signed [  ACTIVE_PASS_W:0] arrive_pass;
  logic signed [  ACTIVE_PASS_W:0] last_pass;
  logic                            fill_write;
  logic        [OFFSET_RING_W-1:0] fill_slot;

  assign arrive_pass = (ACTIVE_PASS_W + 1)'(arrive_row >> (PE_W + 32'(ctx.group_log2)));
  assign last_pass = (ACTIVE_PASS_W + 1)'(ctx.passes) - 1;
  assign fill_top = arrive_pass + (ACTIVE_PASS_W + 1)'(ABOVE);
  assign fill_read = adaptive && !band_read && fill_pass >= 0 && fill_pass >= fill_floor;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      fill_pass  <= '1;
      fill_write <= 1'b0;
    end else begin
      fill_write <= fill_read;
      if (adaptive && arrive && arrive_match) begin
        fill_pass  <= (fill_top > last_pass) ? last_pass : fill_top;
        fill_floor <= arrive_pass - (ACTIVE_PASS_W + 1)'(BELOW);
      end else begin
        if (fill_read) fill_pass <= fill_pass - 1'b1;
        if (wrapped) fill_floor <= fill_floor - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_read) fill_slot <= OFFSET_RING_W'(fill_pass);
    if (fill_write) ring[fill_slot] <= walk_table.lo;
  end

endmodule
