module msw_dma_ids
  import msw_pkg::*;
#(
    parameter int PAYLOAD_W = 8
) (
    input logic clk,
    input logic rst_n,

    // allocation of the lowest free id that is neither reserved nor kept, or of the reused
    // id, which a stream continues on so that its bursts return in order
    output logic                             alloc_ready,
    output logic [             AXI_ID_W-1:0] alloc_id,
    input  logic                             alloc_valid,
    input  logic                             alloc_reuse,
    input  logic [             AXI_ID_W-1:0] alloc_reuse_id,
    input  logic                             reserve_valid,
    input  logic [             AXI_ID_W-1:0] reserve_id,
    input  logic [AXI_READS_OUTSTANDING-1:0] kept,
    input  logic [            PAYLOAD_W-1:0] alloc_payload,

    // lookup and release by the returning id
    input  logic [             AXI_ID_W-1:0] lookup_id,
    output logic [            PAYLOAD_W-1:0] lookup_payload,
    input  logic                             release_valid,
    input  logic [             AXI_ID_W-1:0] release_id,
    output logic [AXI_READS_OUTSTANDING-1:0] busy
);

  localparam int IDS = AXI_READS_OUTSTANDING;
  localparam int COUNT_W = 2;
  localparam int TOTAL_W = $clog2(IDS + 1);

  logic [PAYLOAD_W-1:0] payload     [IDS];
  logic [  COUNT_W-1:0] open_count  [IDS];
  logic [  TOTAL_W-1:0] outstanding;
  logic [      IDS-1:0] claimable;
  logic [ AXI_ID_W-1:0] free_id;

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      busy[id] = (open_count[id] != '0);
      claimable[id] = !busy[id] && !kept[id] && !(reserve_valid && reserve_id == AXI_ID_W'(id));
    end
  end

  always_comb begin
    free_id = '0;
    for (int id = IDS - 1; id >= 0; id--) begin
      if (claimable[id]) free_id = AXI_ID_W'(id);
    end
  end

  assign alloc_id = alloc_reuse ? alloc_reuse_id : free_id;
  assign alloc_ready = rst_n && (outstanding < TOTAL_W'(IDS))
      && (alloc_reuse ? (open_count[alloc_reuse_id] != '1) : (claimable != '0));

  assign lookup_payload = payload[lookup_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      for (int id = 0; id < IDS; id++) open_count[id] <= '0;
    end else begin
      outstanding <= outstanding + TOTAL_W'(alloc_valid && alloc_ready) - TOTAL_W'(release_valid);
      for (int id = 0; id < IDS; id++) begin
        open_count[id] <= open_count[id]
            + COUNT_W'(alloc_valid && alloc_ready && alloc_id == AXI_ID_W'(id))
            - COUNT_W'(release_valid && release_id == AXI_ID_W'(id));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && alloc_ready) payload[alloc_id] <= alloc_payload;
  end

endmodule
