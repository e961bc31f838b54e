module msw_sched_alloc
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input  logic     [NUM_CORES-1:0] available,
    input  logic     [NUM_CORES-1:0] healthy,
    input  logic     [NUM_CORES-1:0] pair_up,
    input  logic     [NUM_CORES-1:0] pair_alive,
    input  logic     [          2:0] group_log2,
    output logic                     found,
    output core_id_t                 first_core,
    output logic     [NUM_CORES-1:0] group_mask,
    output logic                     fits
);

  localparam int SIZES = MAX_GROUP_LOG2 + 1;

  logic [    SIZES-1:0][NUM_CORES-1:0] free_start;
  logic [    SIZES-1:0]                healthy_run;
  logic [NUM_CORES-1:0]                available_joined;
  logic [NUM_CORES-1:0]                healthy_joined;

  // a core whose pair to the next core is up can share a group with it; the pair
  // terms come from registers, so they join the cores' own terms off the late path
  assign available_joined = available & pair_up;
  assign healthy_joined   = healthy & pair_alive;

  // windows of 2^g cores that stay inside the ring order, no wrap
  for (genvar size = 0; size < SIZES; size++) begin : gen_size
    localparam int GROUP = 1 << size;

    logic [NUM_CORES-1:0] healthy_start;

    for (genvar start = 0; start < NUM_CORES; start++) begin : gen_start
      if (start + GROUP <= NUM_CORES) begin : gen_window
        if (GROUP == NUM_CORES) begin : gen_ring
          // the whole ring also joins its last core to its first over the dateline pair
          assign free_start[size][start] = &available_joined;
          assign healthy_start[start] = &healthy_joined;
        end else if (GROUP == 1) begin : gen_single
          assign free_start[size][start] = available[start];
          assign healthy_start[start] = healthy[start];
        end else begin : gen_run
          assign free_start[size][start] = (&available_joined[start+:GROUP-1])
              && available[start+GROUP-1];
          assign healthy_start[start] = (&healthy_joined[start+:GROUP-1]) && healthy[start+GROUP-1];
        end
      end else begin : gen_outside
        assign free_start[size][start] = 1'b0;
        assign healthy_start[start] = 1'b0;
      end
    end

    assign healthy_run[size] = |healthy_start;
  end

  logic [NUM_CORES-1:0] starts;
  logic [NUM_CORES-1:0] first_onehot;
  logic [          4:0] group_size;

  assign starts = (group_log2 <= 3'(MAX_GROUP_LOG2)) ? free_start[group_log2] : '0;
  assign fits = (group_log2 <= 3'(MAX_GROUP_LOG2)) && healthy_run[group_log2];
  assign found = |starts;
  assign first_onehot = starts & (~starts + 1'b1);
  assign group_size = 5'd1 << group_log2;

  always_comb begin
    first_core = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (first_onehot[core]) first_core = core_id_t'(core);
    end
  end

  // cores from the first one up to the group size
  always_comb begin
    group_mask = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if ((core >= 32'(first_core)) && (core < 32'(first_core) + 32'(group_size))) begin
        group_mask[core] = found;
      end
    end
  end

endmodule
