bind msw_pe msw_pe_chk u_pe_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .advance      (advance),
    .mode         (mode),
    .token_next   (token_next),
    .token_current(token_current),
    .shadow_full  (shadow_full),
    .load_shadow  (load_shadow),
    .cell_computed(cell_computed),
    .computed     (computed),
    .ptr          (ptr),
    .h_out        (h_out)
);

bind msw_pass_ctrl msw_pass_ctrl_chk #(
    .PES(PES)
) u_pass_ctrl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .ctx           (ctx),
    .busy          (busy),
    .evt_valid     (evt_valid),
    .tx_valid      (cw_tx.valid),
    .tx_ready      (cw_tx.ready),
    .tx_hdr        (cw_tx.hdr),
    .tx_payload    (cw_tx.payload),
    .rd_valid      (sbuf_rd.req_valid),
    .rd_ready      (sbuf_rd.req_ready),
    .rd_addr       (sbuf_rd.req_addr),
    .wr_valid      (sbuf_wr.req_valid),
    .wr_ready      (sbuf_wr.req_ready),
    .wr_addr       (sbuf_wr.req_addr),
    .wr_data       (sbuf_wr.req_data),
    .wr_lanes      (sbuf_wr.req_lanes),
    .ptr_valid     (ptr.valid),
    .ptr_step      (ptr.step),
    .advance       (advance),
    .pop           (pop),
    .element_level (element_level),
    .executing_step(executing_step),
    .step_end      (step_end)
);
