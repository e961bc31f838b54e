module msw_dma_write_ids
  import msw_pkg::*;
#(
    parameter int SLOT_INDEX_W = 4,
    parameter int CPL_ENTRIES  = 16
) (
    input logic clk,
    input logic rst_n,

    // id for the next write
    input  logic                      cigar_slot_valid,
    input  logic   [SLOT_INDEX_W-1:0] cigar_slot,
    input  epoch_t                    cigar_epoch,
    output logic                      cigar_id_ready,
    output logic   [    AXI_ID_W-1:0] cigar_id,
    output logic                      cpl_id_ready,
    output logic   [    AXI_ID_W-1:0] cpl_id,

    input logic                           alloc_valid,
    input logic                           alloc_cpl,
    input logic [$clog2(CPL_ENTRIES)-1:0] alloc_entry,

    // write responses
    input  logic                             resp_valid,
    input  logic   [           AXI_ID_W-1:0] resp_id,
    output logic                             resp_cpl,
    output logic   [       SLOT_INDEX_W-1:0] resp_slot,
    output epoch_t                           resp_epoch,
    output logic   [$clog2(CPL_ENTRIES)-1:0] resp_entry,

    output logic busy
);

  localparam int IDS = 1 << AXI_ID_W;
  localparam int CIGAR_IDS = IDS - 1;
  localparam int COUNT_W = 6;
  localparam int CPL_DEPTH = CPL_ENTRIES;
  localparam int ENTRY_W = $clog2(CPL_ENTRIES);

  // completion writes share the last id, and their responses come back in issue order
  assign cpl_id = AXI_ID_W'(IDS - 1);

  logic [            ENTRY_W-1:0] cpl_head;
  logic                           cpl_open;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CPL_DEPTH+1)-1:0] cpl_level;
  /* verilator lint_on UNUSEDSIGNAL */

  msw_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc_valid && alloc_cpl),
      .in_ready (cpl_id_ready),
      .in_data  (alloc_entry),
      .out_valid(cpl_open),
      .out_ready(resp_valid && resp_cpl),
      .out_data (cpl_head),
      .level    (cpl_level)
  );

  // CIGAR writes of one job share an open id, so a slot holds at most one at a time
  logic   [     COUNT_W-1:0] open_count [CIGAR_IDS];
  logic   [SLOT_INDEX_W-1:0] owner_slot [      IDS];
  epoch_t                    owner_epoch[      IDS];
  logic   [   CIGAR_IDS-1:0] matching;
  logic   [   CIGAR_IDS-1:0] unused;
  logic   [   CIGAR_IDS-1:0] usable;

  always_comb begin
    for (int id = 0; id < CIGAR_IDS; id++) begin
      unused[id] = (open_count[id] == '0);
      matching[id] = !unused[id] && (owner_slot[id] == cigar_slot)
          && (owner_epoch[id] == cigar_epoch) && (open_count[id] != '1);
    end
    usable = (matching != '0) ? matching : unused;
  end

  always_comb begin
    cigar_id = '0;
    for (int id = CIGAR_IDS - 1; id >= 0; id--) begin
      if (usable[id]) cigar_id = AXI_ID_W'(id);
    end
  end

  assign cigar_id_ready = rst_n && cigar_slot_valid && (usable != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < CIGAR_IDS; id++) open_count[id] <= '0;
    end else begin
      for (int id = 0; id < CIGAR_IDS; id++) begin
        open_count[id] <= open_count[id]
            + COUNT_W'(alloc_valid && !alloc_cpl && cigar_id == AXI_ID_W'(id))
            - COUNT_W'(resp_valid && resp_id == AXI_ID_W'(id));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && !alloc_cpl) begin
      owner_slot[cigar_id]  <= cigar_slot;
      owner_epoch[cigar_id] <= cigar_epoch;
    end
  end

  assign resp_cpl   = (resp_id == cpl_id);
  assign resp_slot  = owner_slot[resp_id];
  assign resp_epoch = owner_epoch[resp_id];
  assign resp_entry = cpl_head;

  always_comb begin
    busy = cpl_open;
    for (int id = 0; id < CIGAR_IDS; id++) if (!unused[id]) busy = 1'b1;
  end

endmodule
