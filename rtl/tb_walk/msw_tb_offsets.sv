module msw_tb_offsets
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int LANDINGS = 3
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t                       ctx,
    /* verilator lint_on UNUSEDSIGNAL */
           msw_band_if.sink                band,
    input  logic                           arrive,
    input  qlen_t                          arrive_row,
    input  logic                           enter,
    input  row_t                           row,
    input  logic                           wrapped,
    input  rel_step_t                      jump,
    output col_t                           first_lo,
    output rel_step_t                      walk_jump,
    output rel_step_t       [LANDINGS-1:0] land_shift
);

  localparam int PE_W = $clog2(PES);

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

  msw_tb_band_table #(
      .PES(PES)
  ) u_band (
      .clk      (clk),
      .rst_n    (rst_n),
      .band     (band),
      .passes   (ctx.passes),
      .read     (band_read),
      .read_pass(ACTIVE_PASS_W'(band_read_pass)),
      .lo       (band_lo),
      .prev     (band_prev)
  );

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

endmodule
