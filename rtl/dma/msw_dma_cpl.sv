module msw_dma_cpl
  import msw_pkg::*;
#(
    parameter  int ENTRIES = 16,
    localparam int ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    input logic [63:0] cq_base,
    input logic [ 4:0] cq_size_log2,
    input logic [15:0] cq_head,
    input logic        cq_error_clear,

    input  logic cpl_valid,
    output logic cpl_ready,
    input  cpl_t cpl,

    // single-beat writes
    output logic                  write_valid,
    input  logic                  write_ready,
    output logic [          63:0] write_addr,
    output logic [AXI_DATA_W-1:0] write_data,
    output logic [   ENTRY_W-1:0] write_entry,

    input logic               resp_valid,
    input logic [ENTRY_W-1:0] resp_entry,
    input logic [        1:0] resp_code,

    output logic [15:0] cq_tail,
    output logic        cq_error,
    output logic [ 1:0] cq_error_resp,
    output logic [15:0] cq_error_index,
    output logic        cpl_published,
    output logic        busy
);

  logic [       63:0] ring_base;
  logic [       15:0] head;
  logic [       16:0] producer;
  logic [       16:0] tail;
  logic [       15:0] ring_mask;
  logic [       15:0] used;
  logic [       16:0] ring_size;
  logic [ENTRY_W-1:0] tail_entry;

  cpl_t               entry_data   [ENTRIES];
  logic [       15:0] entry_index  [ENTRIES];
  logic [ENTRIES-1:0] need_issue;
  logic [ENTRIES-1:0] entry_ok;
  logic [ENTRIES-1:0] entry_failed;
  logic [        1:0] entry_resp   [ENTRIES];

  // ring settings, registered so that no logic follows the ports
  always_ff @(posedge clk) begin
    ring_base <= cq_base;
    ring_size <= 17'd1 << cq_size_log2;
    ring_mask <= 16'((17'd1 << cq_size_log2) - 1'b1);
    head      <= cq_head;
  end

  assign used = producer[15:0] - head;
  assign tail_entry = tail[ENTRY_W-1:0];

  // writes go on past a failed entry while the ring has room
  assign cpl_ready = rst_n && (producer - tail < 17'(ENTRIES)) && (17'(used) < ring_size);

  // issue
  logic               pick;
  logic [ENTRY_W-1:0] pick_entry;

  // oldest entry first
  always_comb begin
    pick_entry = '0;
    for (int k = ENTRIES - 1; k >= 0; k--) begin
      if (need_issue[ENTRY_W'(tail_entry+ENTRY_W'(k))])
        pick_entry = ENTRY_W'(tail_entry + ENTRY_W'(k));
    end
  end

  assign pick = (|need_issue) && (!write_valid || write_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else if (pick) begin
      write_valid <= 1'b1;
    end else if (write_ready) begin
      write_valid <= 1'b0;
    end
  end

  // the address sum follows the picked index register, so it is not in series with the pick
  logic [15:0] write_index;

  always_ff @(posedge clk) begin
    if (pick) begin
      write_index <= entry_index[pick_entry];
      write_data  <= entry_data[pick_entry];
      write_entry <= pick_entry;
    end
  end

  assign write_addr = ring_base + {43'd0, write_index, 5'd0};

  // ring order publication
  logic [ENTRIES-1:0] accepted;
  logic [ENTRIES-1:0] picked;
  logic [ENTRIES-1:0] answered_ok;
  logic [ENTRIES-1:0] answered_failed;
  logic [ENTRIES-1:0] rewrite;

  always_comb begin
    accepted = '0;
    picked = '0;
    answered_ok = '0;
    answered_failed = '0;
    if (cpl_valid && cpl_ready) accepted[producer[ENTRY_W-1:0]] = 1'b1;
    if (pick) picked[pick_entry] = 1'b1;
    if (resp_valid) begin
      if (resp_code == AXI_RESP_OKAY) answered_ok[resp_entry] = 1'b1;
      else answered_failed[resp_entry] = 1'b1;
    end
  end

  // The clear rewrites only the entries that had failed before its cycle. An entry that fails
  // in the same cycle keeps its flag, raises the error again and waits for the next clear.
  assign rewrite = (cq_error_clear && cq_error) ? entry_failed : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      producer <= '0;
      tail <= '0;
      need_issue <= '0;
      entry_ok <= '0;
      entry_failed <= '0;
      cq_error <= 1'b0;
      cq_error_resp <= '0;
      cq_error_index <= '0;
      cpl_published <= 1'b0;
    end else begin
      cpl_published <= 1'b0;

      if (cpl_valid && cpl_ready) producer <= producer + 1'b1;
      need_issue <= (need_issue & ~picked) | accepted | rewrite;
      entry_failed <= (entry_failed & ~rewrite) | answered_failed;

      // the tail stops at the earliest failed entry, so the error always names that one
      if (tail != producer && entry_ok[tail_entry]) begin
        entry_ok <= (entry_ok | answered_ok) & ~(ENTRIES'(1) << tail_entry);
        tail <= tail + 1'b1;
        cpl_published <= 1'b1;
      end else begin
        entry_ok <= entry_ok | answered_ok;
        if (tail != producer && entry_failed[tail_entry] && !cq_error) begin
          cq_error <= 1'b1;
          cq_error_resp <= entry_resp[tail_entry];
          cq_error_index <= entry_index[tail_entry];
        end
      end

      if (cq_error_clear && cq_error) cq_error <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_valid && cpl_ready) begin
      entry_data[producer[ENTRY_W-1:0]] <= cpl;
      entry_data[producer[ENTRY_W-1:0]].phase <= !(|(producer & ring_size));
      entry_index[producer[ENTRY_W-1:0]] <= producer[15:0] & ring_mask;
    end
    if (resp_valid) entry_resp[resp_entry] <= resp_code;
  end

  assign cq_tail = tail[15:0];
  assign busy = (tail != producer);

endmodule
