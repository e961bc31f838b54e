module msw_ras_repeat
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16,
    parameter int ENTRIES   = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CORES-1:0] run_start,

    input  ras_evt_t evt_in,
    output ras_evt_t evt_out
);

  localparam int VICTIM_W = $clog2(ENTRIES);

  typedef struct packed {
    ras_source_e source;
    core_id_t    core;
    logic [15:0] info;
  } location_t;

  location_t                 entry         [ENTRIES];
  logic       [ ENTRIES-1:0] entry_valid;
  logic       [VICTIM_W-1:0] victim;
  core_mask_t                run_start_any;
  location_t                 location;
  logic                      corrected;
  logic       [ ENTRIES-1:0] match;
  logic                      seen;

  assign run_start_any = core_mask_t'(run_start);
  assign location = '{source: evt_in.source, core: evt_in.core, info: evt_in.info};
  assign corrected = evt_in.valid && (evt_in.kind == RAS_CORRECTED);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) match[e] = entry_valid[e] && (entry[e] == location);
  end

  assign seen = |match;

  // a corrected location already reported in the core's current job run is dropped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_out <= '0;
    end else begin
      evt_out <= evt_in;
      evt_out.valid <= evt_in.valid && !(corrected && seen);
    end
  end

  // a new job run of the owning core forgets its locations, and a new location
  // replaces the oldest one when the table is full
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      victim <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (run_start_any[entry[e].core]) entry_valid[e] <= 1'b0;
      end
      if (corrected && !seen) begin
        entry_valid[victim] <= 1'b1;
        victim <= (32'(victim) == ENTRIES - 1) ? '0 : victim + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (corrected && !seen) entry[victim] <= location;
  end

endmodule
