module msw_zdrop_sel
  import msw_pkg::*;
#(
    parameter int PES = 64
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  row_best_t   [        PES-1:0] pe_best,
    input  logic                          step_valid,
    input  logic signed [       STEP_W:0] step,
    output row_best_t                     row_best,
    output logic        [$clog2(PES)-1:0] row_pe,
    output logic                          row_step_valid,
    output logic signed [       STEP_W:0] row_step
);

  localparam int PES_LOG2 = $clog2(PES);
  localparam int GROUP = 8;
  localparam int GROUPS = (PES + GROUP - 1) / GROUP;
  localparam int DATA_W = $bits(row_best_t) - 1;

  typedef logic [DATA_W-1:0] data_t;

  // at most one PE ends a row in a step, so each level ORs the entries that are valid
  logic                 group_valid[GROUPS];
  data_t                group_data [GROUPS];
  logic  [PES_LOG2-1:0] group_pe   [GROUPS];

  for (genvar group = 0; group < GROUPS; group++) begin : gen_group
    logic                 valid_or;
    data_t                data_or;
    logic  [PES_LOG2-1:0] pe_or;

    always_comb begin
      valid_or = 1'b0;
      data_or  = '0;
      pe_or    = '0;
      for (int lane = 0; lane < GROUP; lane++) begin
        if (group * GROUP + lane < PES) begin
          if (pe_best[group*GROUP+lane].valid) begin
            valid_or = 1'b1;
            data_or  = data_or | pe_best[group*GROUP+lane][DATA_W-1:0];
            pe_or    = pe_or | PES_LOG2'(group * GROUP + lane);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear) group_valid[group] <= 1'b0;
      else group_valid[group] <= valid_or;
    end

    always_ff @(posedge clk) begin
      group_data[group] <= data_or;
      group_pe[group]   <= pe_or;
    end
  end

  logic                 pick_valid;
  data_t                pick_data;
  logic  [PES_LOG2-1:0] pick_pe;

  always_comb begin
    pick_valid = 1'b0;
    pick_data  = '0;
    pick_pe    = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_valid[group]) begin
        pick_valid = 1'b1;
        pick_data  = pick_data | group_data[group];
        pick_pe    = pick_pe | group_pe[group];
      end
    end
  end

  // the step rides beside the rows, so the drop unit sees both in step order
  logic signed [STEP_W:0] group_step;
  logic                   group_step_valid;
  logic                   out_valid;
  data_t                  out_data;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      group_step_valid <= 1'b0;
      row_step_valid   <= 1'b0;
      out_valid        <= 1'b0;
    end else begin
      group_step_valid <= step_valid;
      row_step_valid   <= group_step_valid;
      out_valid        <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    group_step <= step;
    row_step  <= group_step;
    out_data   <= pick_data;
    row_pe    <= pick_pe;
  end

  assign row_best = {out_valid, out_data};

endmodule
