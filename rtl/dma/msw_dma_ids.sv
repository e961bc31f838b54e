module msw_dma_ids
  import msw_pkg::*;
#(
    parameter int PAYLOAD_W = 8
) (
    input logic clk,
    input logic rst_n,

    // allocation of the lowest free id
    output logic                 alloc_ready,
    output logic [ AXI_ID_W-1:0] alloc_id,
    input  logic                 alloc_valid,
    input  logic [PAYLOAD_W-1:0] alloc_payload,

    // lookup and release by the returning id
    input  logic [             AXI_ID_W-1:0] lookup_id,
    output logic [            PAYLOAD_W-1:0] lookup_payload,
    input  logic                             release_valid,
    input  logic [             AXI_ID_W-1:0] release_id,
    output logic [AXI_READS_OUTSTANDING-1:0] busy
);

  localparam int IDS = AXI_READS_OUTSTANDING;

  logic [PAYLOAD_W-1:0] payload[IDS];

  assign alloc_ready = rst_n && (busy != '1);

  always_comb begin
    alloc_id = '0;
    for (int id = IDS - 1; id >= 0; id--) begin
      if (!busy[id]) alloc_id = AXI_ID_W'(id);
    end
  end

  assign lookup_payload = payload[lookup_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (alloc_valid && alloc_ready && alloc_id == AXI_ID_W'(id)) busy[id] <= 1'b1;
        else if (release_valid && release_id == AXI_ID_W'(id)) busy[id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && alloc_ready) payload[alloc_id] <= alloc_payload;
  end

endmodule
