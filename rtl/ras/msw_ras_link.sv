module msw_ras_link
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CORES-1:0] link_down,
    input logic [NUM_CORES-1:0] link_clear,

    input  ras_evt_t [NUM_CORES-1:0] ring_evt,
    output ras_evt_t [NUM_CORES-1:0] ring_once,

    output logic [NUM_CORES-1:0] pair_down,
    output logic [NUM_CORES-1:0] pair_dead
);

  localparam int TIMER_W = $clog2(LINK_DEAD_CYCLES + 1);
  localparam int INFO_SLOT_LSB = 4;
  localparam int INFO_EPOCH_LSB = 8;
  localparam int INFO_PAIR_LSB = 12;

  typedef struct packed {
    slot_t  slot;
    epoch_t epoch;
  } run_t;

  // down timers and dead flags
  for (genvar pair = 0; pair < NUM_CORES; pair++) begin : gen_pair
    logic [TIMER_W-1:0] down_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pair_down[pair] <= 1'b0;
        pair_dead[pair] <= 1'b0;
        down_cycles <= '0;
      end else begin
        pair_down[pair] <= link_down[pair];
        if (link_clear[pair]) begin
          pair_dead[pair] <= 1'b0;
          down_cycles <= '0;
        end else if (!pair_down[pair]) begin
          down_cycles <= '0;
        end else if (down_cycles != TIMER_W'(LINK_DEAD_CYCLES)) begin
          down_cycles <= down_cycles + 1'b1;
          if (down_cycles == TIMER_W'(LINK_DEAD_CYCLES - 1)) pair_dead[pair] <= 1'b1;
        end
      end
    end
  end

  // link failures of a run already logged for their pair
  logic       [NUM_CORES-1:0] failure;
  core_id_t   [NUM_CORES-1:0] failed_pair;
  run_t       [NUM_CORES-1:0] failed_run;
  logic       [NUM_CORES-1:0] repeated;
  core_mask_t                 last_valid;
  run_t       [MAX_CORES-1:0] last_run;

  for (genvar source = 0; source < NUM_CORES; source++) begin : gen_source
    assign failed_pair[source] = ring_evt[source].info[INFO_PAIR_LSB+:CORE_ID_W];
    assign failed_run[source] = '{
            slot: ring_evt[source].info[INFO_SLOT_LSB+:SLOT_W],
            epoch: ring_evt[source].info[INFO_EPOCH_LSB+:EPOCH_W]
        };
    assign failure[source] = ring_evt[source].valid && (ring_evt[source].kind == RAS_LINK_FAIL)
        && (32'(failed_pair[source]) < NUM_CORES);
  end

  // both ends of a pair can report the same run in one cycle, and the lower source is kept
  always_comb begin
    for (int source = 0; source < NUM_CORES; source++) begin
      repeated[source] = last_valid[failed_pair[source]]
          && (last_run[failed_pair[source]] == failed_run[source]);
      for (int other = 0; other < source; other++) begin
        if (failure[other] && (failed_pair[other] == failed_pair[source])
            && (failed_run[other] == failed_run[source])) begin
          repeated[source] = 1'b1;
        end
      end
      repeated[source] = repeated[source] && failure[source];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= '0;
    end else begin
      for (int source = 0; source < NUM_CORES; source++) begin
        if (failure[source]) last_valid[failed_pair[source]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < NUM_CORES; source++) begin
      if (failure[source] && !repeated[source]) last_run[failed_pair[source]] <= failed_run[source];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_once <= '0;
    end else begin
      for (int source = 0; source < NUM_CORES; source++) begin
        ring_once[source] <= ring_evt[source];
        ring_once[source].valid <= ring_evt[source].valid && !repeated[source];
      end
    end
  end

endmodule
