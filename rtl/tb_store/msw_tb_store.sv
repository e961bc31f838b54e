module msw_tb_store
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int TB_STORE_KIB = 128,
    localparam int STORE_LANES = TB_STORE_KIB / 8,
    localparam int WORD_W = STORE_LANES * LANE_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
           msw_ptr_if.sink                      ptr,
           msw_band_if.sink                     band,
    input  logic                                start,
    /* verilator lint_off SYMRSVDWORD */
    input  logic                                abort,
    /* verilator lint_on SYMRSVDWORD */
    input  job_ctx_t                            ctx,
    input  core_id_t                            core_id,
    output logic                                tb_overflow,
    output qlen_t                               lost_row,
    output logic                                ptr_space,
    input  logic                                index_req_valid,
    output logic                                index_req_ready,
    input  logic            [BLOCK_INDEX_W-1:0] index_req_addr,
    output logic                                index_rsp_valid,
    output index_entry_t                        index_rsp_data,
    output logic                                index_rsp_error,
    input  logic                                word_req_valid,
    output logic                                word_req_ready,
    input  logic            [ STORE_ADDR_W-1:0] word_req_addr,
    output logic                                word_rsp_valid,
    output logic            [       WORD_W-1:0] word_rsp_data,
    output logic            [  STORE_LANES-1:0] word_rsp_lane_error,
    output logic                                info_done,
    output step_t                               info_first_step,
    output logic            [  BLOCK_INDEX_W:0] info_blocks,
    output logic            [LANE_ADDR_MAX_W:0] info_end_lane,
    output ras_evt_t                            ras
);

  localparam int PE_W = $clog2(PES);
  localparam int COUNT_W = $clog2(PES + 1);
  localparam int RECORD_W = record_max_bits(PES);
  localparam int LENGTH_W = $clog2(RECORD_W + 1);
  localparam int CODE_W = STORE_LANES * ECC_CODE_W;

  // Cycles from the controller's step enable to the record leaving the assembly with a step
  // every cycle. The encoder holds a step until the two steps after it arrive, and the
  // assembly holds a record until the next record's group flags are known, so up to three
  // records can wait longer when the steps pause.
  localparam int ENABLE_LATENCY = 2;
  localparam int ENC_LATENCY = 14;
  localparam int REC_LATENCY = 5;
  localparam int STEP_LATENCY = ENABLE_LATENCY + ACTIVE_LATENCY + ENC_LATENCY + REC_LATENCY;
  localparam int HELD_STEPS = 3;

  // a record queue only where a raw record and its lane padding outgrow a store word
  localparam bit QUEUED = RECORD_W + LANE_W - 1 > WORD_W;
  // the register-file macros the queue maps to are 64 words deep
  localparam int QUEUE_DEPTH = 64;
  localparam int QUEUE_W = RECORD_W + LENGTH_W + 1;
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int GRANT_W = $clog2(STEP_LATENCY + 1);

  // job control
  logic     clear;
  logic     enabled;
  logic     first_seen;
  job_ctx_t job;

  assign clear = start || abort;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      enabled <= 1'b0;
      first_seen <= 1'b0;
    end else if (start) begin
      enabled <= !ctx.score_only;
      first_seen <= 1'b0;
    end else if (ptr.valid && enabled) begin
      first_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) job <= ctx;
    if (start) info_first_step <= '0;
    else if (ptr.valid && enabled && !first_seen) info_first_step <= ptr.step;
  end

  // active set of every step, and the pointer words held until it arrives
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      active_valid;
  step_t                     active_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [          PES-1:0] active_mask;
  logic  [          PES-1:0] active_start;
  logic  [          PES-1:0] active_last_row;
  logic  [      COUNT_W-1:0] active_count;
  logic  [         PE_W-1:0] active_first_pe;
  logic  [ACTIVE_PASS_W-1:0] active_first_pass;
  logic                      active_row_step;

  // Offsets of the last eight announced passes. An announcement can run two passes ahead of
  // the pointer words, and a lookup reads the pass of a word and the pass before it.
  localparam int RECENT = 8;
  localparam int RECENT_W = $clog2(RECENT);

  band_off_t [       RECENT-1:0] recent_lo;
  logic                          lookup;
  logic      [ACTIVE_PASS_W-1:0] lookup_pass;
  band_off_t                     lookup_lo;
  band_off_t                     lookup_prev;

  always_ff @(posedge clk) begin
    if (band.valid) recent_lo[band.pass[RECENT_W-1:0]] <= band.lo;
  end

  always_ff @(posedge clk) begin
    if (lookup) begin
      lookup_lo <= recent_lo[lookup_pass[RECENT_W-1:0]];
      lookup_prev <= (lookup_pass == '0) ? recent_lo[0] : recent_lo[lookup_pass[RECENT_W-1:0]-1'b1];
    end
  end

  msw_tb_active #(
      .PES(PES)
  ) u_active (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx           (job),
      .step_valid    (ptr.valid && enabled),
      .step_load     (!first_seen),
      .step_value    (ptr.step),
      .lookup        (lookup),
      .lookup_pass   (lookup_pass),
      .lookup_lo     (lookup_lo),
      .lookup_prev   (lookup_prev),
      .out_valid     (active_valid),
      .out_step      (active_step),
      .out_mask      (active_mask),
      .out_start     (active_start),
      .out_last_row  (active_last_row),
      .out_count     (active_count),
      .out_first_pe  (active_first_pe),
      .out_first_pass(active_first_pass),
      .out_row_step  (active_row_step)
  );

  logic [ACTIVE_LATENCY-1:0]                valid_delay;
  logic [ACTIVE_LATENCY-1:0]                last_delay;
  logic [ACTIVE_LATENCY-1:0][PES*PTR_W-1:0] word_delay;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ACTIVE_LATENCY-1:0][      PES-1:0] mask_delay;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n || clear) valid_delay <= '0;
    else valid_delay <= {valid_delay[ACTIVE_LATENCY-2:0], ptr.valid && enabled};
    last_delay <= {last_delay[ACTIVE_LATENCY-2:0], ptr.last};
    word_delay <= {word_delay[ACTIVE_LATENCY-2:0], ptr.word};
    mask_delay <= {mask_delay[ACTIVE_LATENCY-2:0], ptr.mask};
  end

  // encoder, record assembly and packer
  logic                              enc_valid;
  record_kind_e                      enc_kind;
  logic                              enc_empty;
  logic                              enc_segment_start;
  logic                              enc_segment_last;
  logic         [     PES*PTR_W-1:0] enc_cells;
  logic         [           PES-1:0] enc_predicted;
  logic         [           PES-1:0] enc_second;
  logic         [           PES-1:0] enc_live;
  logic         [       COUNT_W-1:0] enc_count;
  logic         [           PES-1:0] enc_low_side;
  logic         [       COUNT_W-1:0] enc_split;
  logic         [PALETTE_PAIR_W-1:0] enc_palettes;
  logic                              enc_last;
  logic                              rec_valid;
  logic         [      RECORD_W-1:0] rec_data;
  logic         [      LENGTH_W-1:0] rec_length;
  logic                              rec_last;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              pack_valid;
  logic                              pack_ready;
  logic         [      RECORD_W-1:0] pack_data;
  logic         [      LENGTH_W-1:0] pack_length;
  logic                              pack_last;
  logic                              store_write;
  logic         [  STORE_ADDR_W-1:0] store_addr;
  logic         [        WORD_W-1:0] store_data;
  logic                              index_write;
  logic         [ BLOCK_INDEX_W-1:0] index_addr;
  index_entry_t                      index_data;
  logic                              pack_overflow;
  logic                              pack_lose;
  logic                              pack_done;

  msw_tb_enc #(
      .PES(PES)
  ) u_enc (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .mode             (job.mode),
      .every_end        (job.zdrop != '0),
      .in_valid         (valid_delay[ACTIVE_LATENCY-1]),
      .in_word          (word_delay[ACTIVE_LATENCY-1]),
      .in_mask          (active_mask),
      .in_start         (active_start),
      .in_last_row      (active_last_row),
      .in_count         (active_count),
      .in_first_pe      (active_first_pe),
      .in_row_step      (active_row_step),
      .in_last          (last_delay[ACTIVE_LATENCY-1]),
      .out_valid        (enc_valid),
      .out_kind         (enc_kind),
      .out_empty        (enc_empty),
      .out_segment_start(enc_segment_start),
      .out_segment_last (enc_segment_last),
      .out_cells        (enc_cells),
      .out_predicted    (enc_predicted),
      .out_second       (enc_second),
      .out_live         (enc_live),
      .out_count        (enc_count),
      .out_low_side     (enc_low_side),
      .out_split        (enc_split),
      .out_palettes     (enc_palettes),
      .out_last         (enc_last)
  );

  msw_tb_rec #(
      .PES(PES)
  ) u_rec (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .in_valid        (enc_valid),
      .in_kind         (enc_kind),
      .in_empty        (enc_empty),
      .in_segment_start(enc_segment_start),
      .in_segment_last (enc_segment_last),
      .in_cells        (enc_cells),
      .in_predicted    (enc_predicted),
      .in_second       (enc_second),
      .in_live         (enc_live),
      .in_count        (enc_count),
      .in_low_side     (enc_low_side),
      .in_split        (enc_split),
      .in_palettes     (enc_palettes),
      .in_last         (enc_last),
      .out_valid       (rec_valid),
      .out_record      (rec_data),
      .out_length      (rec_length),
      .out_last        (rec_last)
  );

  if (QUEUED) begin : gen_queue
    // A step enabled while ptr_space is high reaches the queue STEP_LATENCY cycles later
    // unless the encoder or the assembly holds it. Space is granted only while the queue can
    // take every step that may still arrive, counting each grant of the last STEP_LATENCY
    // cycles and every step that may be held as a record on its way.
    logic [LEVEL_W-1:0] level;
    logic [STEP_LATENCY-1:0] grants;
    logic [GRANT_W-1:0] granted;
    logic space_next;

    msw_fifo #(
        .WIDTH(QUEUE_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n && !clear),
        .in_valid (rec_valid),
        .in_ready (queue_ready),
        .in_data  ({rec_last, rec_length, rec_data}),
        .out_valid(pack_valid),
        .out_ready(pack_ready),
        .out_data ({pack_last, pack_length, pack_data}),
        .level    (level)
    );

    assign space_next = 32'(level) + 32'(rec_valid) + 32'(granted) + HELD_STEPS + 1 <= QUEUE_DEPTH;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ptr_space <= 1'b0;
        grants <= '0;
        granted <= '0;
      end else begin
        ptr_space <= space_next;
        grants <= {grants[STEP_LATENCY-2:0], space_next};
        granted <= granted + GRANT_W'(space_next) - GRANT_W'(grants[STEP_LATENCY-1]);
      end
    end
  end else begin : gen_direct
    assign ptr_space   = 1'b1;
    assign queue_ready = pack_ready;
    assign pack_valid  = rec_valid;
    assign pack_data   = rec_data;
    assign pack_length = rec_length;
    assign pack_last   = rec_last;
  end

  msw_tb_pack #(
      .PES        (PES),
      .STORE_LANES(STORE_LANES)
  ) u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .rec_valid  (pack_valid),
      .rec_ready  (pack_ready),
      .rec_data   (pack_data),
      .rec_length (pack_length),
      .rec_last   (pack_last),
      .store_write(store_write),
      .store_addr (store_addr),
      .store_data (store_data),
      .index_write(index_write),
      .index_addr (index_addr),
      .index_data (index_data),
      .overflow   (pack_overflow),
      .lose       (pack_lose),
      .done       (pack_done),
      .blocks     (info_blocks),
      .end_lane   (info_end_lane)
  );

  assign tb_overflow = pack_overflow;

  // A dropped job can walk a store that lost blocks after its end cell's row, so the stream
  // counts as written once the packer has flushed, whether or not it overflowed.
  assign info_done = pack_done;

  msw_tb_lost #(
      .PES(PES)
  ) u_lost (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .group_log2(job.group_log2),
      .group_pos (job.group_pos),
      .step_valid(valid_delay[ACTIVE_LATENCY-1]),
      .step_any  (active_count != '0),
      .step_pass (active_first_pass),
      .step_pe   (active_first_pe),
      .lose      (pack_lose),
      .lose_block(info_blocks[2:0]),
      .lost_row  (lost_row)
  );

  // store array, SECDED on every lane
  logic [      CODE_W-1:0] store_code_in;
  logic [      CODE_W-1:0] store_code_out;
  logic [      WORD_W-1:0] store_enc_data;
  logic                    word_read;
  logic                    word_scrub;
  logic [ STORE_LANES-1:0] word_scrub_lanes;
  logic [STORE_ADDR_W-1:0] word_addr_r;

  // a scrub writes the corrected word back through the same encoders
  assign store_enc_data = store_write ? store_data : word_rsp_data;

  for (genvar lane = 0; lane < STORE_LANES; lane++) begin : gen_store_enc
    msw_ecc_enc u_enc (
        .data(store_enc_data[lane*LANE_W+:LANE_W]),
        .code(store_code_in[lane*ECC_CODE_W+:ECC_CODE_W])
    );
  end

  assign word_req_ready = rst_n && !store_write && !word_scrub;
  assign word_read = word_req_valid && word_req_ready;

  msw_ram_sp #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(CODE_W),
      .LANES(STORE_LANES)
  ) u_store (
      .clk  (clk),
      .en   (rst_n && (store_write || word_scrub || word_read)),
      .we   (store_write ? {STORE_LANES{1'b1}} : (word_scrub ? word_scrub_lanes : '0)),
      .addr (store_write ? store_addr : (word_scrub ? word_addr_r : word_req_addr)),
      .wdata(store_code_in),
      .rdata(store_code_out)
  );

  // block index
  logic [   ECC_CODE_W-1:0] index_code_in;
  logic [   ECC_CODE_W-1:0] index_code_out;
  logic [   ECC_DATA_W-1:0] index_scrub_data;
  logic                     index_read;
  logic                     index_scrub;
  logic [BLOCK_INDEX_W-1:0] index_addr_r;

  msw_ecc_enc u_index_enc (
      .data(index_write ? ECC_DATA_W'(index_data) : index_scrub_data),
      .code(index_code_in)
  );

  assign index_req_ready = rst_n && !index_write && !index_scrub;
  assign index_read = index_req_valid && index_req_ready;

  msw_ram_sp #(
      .DEPTH(TB_INDEX_DEPTH),
      .WIDTH(ECC_CODE_W),
      .LANES(1)
  ) u_index (
      .clk  (clk),
      .en   (rst_n && (index_write || index_scrub || index_read)),
      .we   (index_write || index_scrub),
      .addr (index_write ? index_addr : (index_scrub ? index_addr_r : index_req_addr)),
      .wdata(index_code_in),
      .rdata(index_code_out)
  );

  // read decode, one registered stage after the array
  logic                     word_read_q;
  logic                     index_read_q;
  logic [ STORE_ADDR_W-1:0] word_addr_q;
  logic [BLOCK_INDEX_W-1:0] index_addr_q;
  logic [       WORD_W-1:0] word_data;
  logic [  STORE_LANES-1:0] word_corrected;
  logic [  STORE_LANES-1:0] word_uncorrectable;
  logic [   ECC_DATA_W-1:0] index_data_out;
  logic                     index_corrected;
  logic                     index_uncorrectable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_read_q  <= 1'b0;
      index_read_q <= 1'b0;
    end else begin
      word_read_q  <= word_read;
      index_read_q <= index_read;
    end
    if (word_read) word_addr_q <= word_req_addr;
    if (index_read) index_addr_q <= index_req_addr;
  end

  for (genvar lane = 0; lane < STORE_LANES; lane++) begin : gen_store_dec
    msw_ecc_dec u_dec (
        .code         (store_code_out[lane*ECC_CODE_W+:ECC_CODE_W]),
        .data         (word_data[lane*LANE_W+:LANE_W]),
        .corrected    (word_corrected[lane]),
        .uncorrectable(word_uncorrectable[lane])
    );
  end

  msw_ecc_dec u_index_dec (
      .code         (index_code_out),
      .data         (index_data_out),
      .corrected    (index_corrected),
      .uncorrectable(index_uncorrectable)
  );

  // Corrected lanes are written back (scrubbed) two cycles after the read, so a walk
  // that reads the word again counts the upset once. The one read that can see the
  // word before its scrub lands is the one taken the cycle before, and it is neither
  // reported nor scrubbed again. An uncorrectable word is reported once per job run,
  // so that repeated reads of one upset never add up to a second uncorrectable error.
  logic word_stale;
  logic index_stale;
  logic word_new_corrected;
  logic word_new_uncorrectable;
  logic index_new_corrected;
  logic index_new_uncorrectable;
  logic word_bad_valid;
  logic index_bad_valid;
  logic [STORE_ADDR_W-1:0] word_bad_addr;
  logic [BLOCK_INDEX_W-1:0] index_bad_addr;

  assign word_stale = word_scrub && (word_addr_q == word_addr_r);
  assign index_stale = index_scrub && (index_addr_q == index_addr_r);
  assign word_new_corrected = word_read_q && (|word_corrected) && !word_stale;
  assign word_new_uncorrectable = word_read_q && (|word_uncorrectable)
      && !(word_bad_valid && (word_addr_q == word_bad_addr));
  assign index_new_corrected = index_read_q && index_corrected && !index_stale;
  assign index_new_uncorrectable = index_read_q && index_uncorrectable
      && !(index_bad_valid && (index_addr_q == index_bad_addr));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      word_scrub <= 1'b0;
      index_scrub <= 1'b0;
      word_bad_valid <= 1'b0;
      index_bad_valid <= 1'b0;
    end else begin
      word_scrub  <= word_new_corrected;
      index_scrub <= index_new_corrected;
      if (word_new_uncorrectable) word_bad_valid <= 1'b1;
      if (index_new_uncorrectable) index_bad_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (word_new_uncorrectable) word_bad_addr <= word_addr_q;
    if (index_new_uncorrectable) index_bad_addr <= index_addr_q;
  end

  // responses
  logic word_report;
  logic word_report_bad;
  logic index_report;
  logic index_report_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_rsp_valid <= 1'b0;
      index_rsp_valid <= 1'b0;
      word_report <= 1'b0;
      index_report <= 1'b0;
    end else begin
      word_rsp_valid <= word_read_q;
      index_rsp_valid <= index_read_q;
      word_report <= word_new_corrected || word_new_uncorrectable;
      index_report <= index_new_corrected || index_new_uncorrectable;
    end
    word_rsp_data <= word_data;
    word_rsp_lane_error <= word_uncorrectable;
    word_scrub_lanes <= word_corrected;
    word_report_bad <= word_new_uncorrectable;
    word_addr_r <= word_addr_q;
    index_rsp_data <= index_entry_t'(index_data_out[$bits(index_entry_t)-1:0]);
    index_rsp_error <= index_uncorrectable;
    index_scrub_data <= index_data_out;
    index_report_bad <= index_new_uncorrectable;
    index_addr_r <= index_addr_q;
  end

  // error reports, an index report that meets a store report waits a cycle
  ras_evt_t word_event;
  ras_evt_t index_event;
  ras_evt_t index_held;
  logic     index_pending;

  always_comb begin
    word_event = '0;
    word_event.valid = word_report;
    word_event.kind = word_report_bad ? RAS_UNCORRECTED : RAS_CORRECTED;
    word_event.source = RAS_SRC_TB_STORE;
    word_event.core = core_id;
    word_event.info = 16'(word_addr_r);

    index_event = '0;
    index_event.valid = index_report;
    index_event.kind = index_report_bad ? RAS_UNCORRECTED : RAS_CORRECTED;
    index_event.source = RAS_SRC_TB_INDEX;
    index_event.core = core_id;
    index_event.info = 16'(index_addr_r);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_pending <= 1'b0;
      ras <= '0;
    end else begin
      if (word_report) begin
        ras <= word_event;
        index_pending <= index_pending || index_report;
      end else if (index_pending) begin
        ras <= index_held;
        index_pending <= index_report;
      end else begin
        ras <= index_event;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (index_report && (word_report || index_pending)) index_held <= index_event;
  end

endmodule
