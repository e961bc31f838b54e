  // job under test, shared by the drivers and checks
  ref_job_t    job;
  ref_job_t    blank_job;
  ref_dp_t     dp;
  ref_result_t expected;
  // a result with every field 0 and no CIGAR, assigned in place of an empty pattern, because
  // the coverage build refuses an empty pattern for the CIGAR queue
  ref_result_t blank_result;
  int          group_cores = 1;
  int          period;
  int          passes;
  // passes whose steps are driven, fewer than passes after a drop
  int          passes_run;
  int          stall_percent = 0;
  int          drain_stall_percent = 0;
  int          ack_delay = 3;
  int          hop_delay = 4;
  logic [CORES-1:0] drive_go;
  int          uniform_steps = 0;
  logic [CORES-1:0] drive_done;

  logic      [CORES-1:0] band_valid;
  pass_t                 band_pass;
  band_off_t             band_lo;

  // An adaptive job has an offset per pass and pointers set cell by cell, keyed by
  // i * 65536 + j, with every other cell a zero pointer.
  int       pass_lo[$];
  int       band_step = 0;
  bit       crafted = 0;
  byte unsigned crafted_ptr[int];
  int       announced = 0;
  bit       announcing = 0;
  int       driven_step[CORES];

  bit path_noise = 0;
  bit on_path[int];

  // Pointer word of core c at step s. A dropped job's lane array computes no cell of a pass after
  // the last one that runs, which the store's derived active set still counts (derived set).
  function automatic void step_word(input int c, input int s, output logic [PES*PTR_W-1:0] word,
                                    output logic [PES-1:0] mask, input bit derived = 0);
    int rows_per_pass;
    rows_per_pass = group_cores * PES;
    word = '0;
    mask = '0;
    for (int k = 0; k < PES; k++) begin
      int x;
      int p;
      int m;
      int i;
      x = s - 2 * k;
      if (x < 0) continue;
      p = x / period;
      m = x - p * period;
      i = p * rows_per_pass + c * PES + k;
      if (m >= job.band_width || i >= job.query.size()) continue;
      if (p >= passes_run && !derived) continue;
      if (crafted) begin
        int j;
        if (p >= passes) continue;
        j = i + pass_lo[p] + m;
        if (j < 0 || j >= job.target.size()) continue;
        mask[k] = 1'b1;
        if (crafted_ptr.exists(i * 65536 + j)) word[k*PTR_W+:PTR_W] = PTR_W'(crafted_ptr[i*65536+j]);
        continue;
      end
      // a uniform stream has every in-window cell of the geometry point the same way
      if (uniform_steps > 0) begin
        if (p < passes && i + job.band_lo + m >= 0 && i + job.band_lo + m < job.target.size()) begin
          mask[k] = 1'b1;
          word[k*PTR_W+:PTR_W] = 4'd6;
        end
        continue;
      end
      if (!dp.computed[i*job.band_width+m]) continue;
      mask[k] = 1'b1;
      word[k*PTR_W+:PTR_W] = PTR_W'(dp.ptr[i*job.band_width+m]);
      // cells off the path may carry any pointer, which makes every record raw
      if (path_noise && !on_path.exists(i * 65536 + i + job.band_lo + m))
        word[k*PTR_W+:PTR_W] = PTR_W'($urandom_range(0, 15));
    end
  endfunction

  function automatic int last_step();
    return (passes_run - 1) * period + 2 * (PES - 1) + job.band_width - 1;
  endfunction

  // pointer streams, one word a step with optional gaps
  for (genvar c = 0; c < CORES; c++) begin : gen_drive
    initial begin
      ptr[c].valid = 1'b0;
      ptr[c].last = 1'b0;
      ptr[c].step = '0;
      ptr[c].word = '0;
      ptr[c].mask = '0;
      drive_done[c] = 1'b0;
      forever begin
        int first;
        int final_step;
        logic [PES*PTR_W-1:0] word;
        logic [PES-1:0] mask;
        @(posedge clk);
        if (!drive_go[c]) continue;
        drive_done[c] = 1'b0;
        final_step = last_step();
        first = -1;
        for (int s = 0; s <= final_step && first < 0; s++) begin
          step_word(c, s, word, mask);
          if (mask != '0) first = s;
        end
        if (first < 0) first = final_step;
        for (int s = first; s <= final_step; s++) begin
          driven_step[c] = s - 1;
          while (crafted && announced <= s / period && announced < passes) begin
            ptr[c].valid <= 1'b0;
            @(posedge clk);
          end
          while ($urandom_range(0, 99) < stall_percent) begin
            ptr[c].valid <= 1'b0;
            @(posedge clk);
          end
          step_word(c, s, word, mask);
          ptr[c].valid <= 1'b1;
          ptr[c].step <= step_t'(s);
          ptr[c].word <= word;
          ptr[c].mask <= mask;
          ptr[c].last <= (s == final_step);
          @(posedge clk);
        end
        ptr[c].valid <= 1'b0;
        ptr[c].last <= 1'b0;
        driven_step[c] = final_step;
        drive_done[c] = 1'b1;
        wait (!drive_go[c]);
      end
    end
  end

  // counter-clockwise ring, every flit delayed by a few cycles
  typedef struct {
    longint    due;
    flit_hdr_t hdr;
    logic [FLIT_PAYLOAD_W-1:0] payload;
  } flit_entry_t;

  flit_entry_t ring_queue[CORES][$];
  longint      cycle = 0;
  int          flits_sent = 0;
  int          handoffs_sent = 0;
  int          handoff_seen[2][4];

  always @(posedge clk) cycle <= cycle + 1;

  for (genvar c = 0; c < CORES; c++) begin : gen_ring
    logic rx_valid;
    flit_hdr_t rx_hdr;
    logic [FLIT_PAYLOAD_W-1:0] rx_payload;

    assign ccw_tx[c].ready = rst_n;
    assign ccw_rx[c].valid = rst_n && rx_valid;
    assign ccw_rx[c].hdr = rx_hdr;
    assign ccw_rx[c].payload = rx_payload;

    initial rx_valid = 1'b0;

    always @(posedge clk) begin
      if (ccw_rx[c].valid && ccw_rx[c].ready) void'(ring_queue[c].pop_front());
      if (ccw_tx[c].valid && ccw_tx[c].ready) begin
        flit_entry_t entry;
        entry.due = cycle + hop_delay * (1 + ((c - int'(ccw_tx[c].hdr.dest) + CORES) % CORES));
        entry.hdr = ccw_tx[c].hdr;
        entry.payload = ccw_tx[c].payload;
        ring_queue[int'(ccw_tx[c].hdr.dest) % CORES].push_back(entry);
        flits_sent++;
        if (ccw_tx[c].hdr.ftype == FLIT_HANDOFF) begin
          handoff_payload_t sent;
          sent = handoff_payload_t'(ccw_tx[c].payload[$bits(handoff_payload_t)-1:0]);
          handoffs_sent++;
          handoff_seen[c == 0][sent.state]++;
        end
      end
    end

    // the head of the queue is shown from the edge after it is due
    always @(negedge clk) begin
      rx_valid <= ring_queue[c].size() > 0 && ring_queue[c][0].due <= cycle;
      rx_hdr <= (ring_queue[c].size() > 0) ? ring_queue[c][0].hdr : '0;
      rx_payload <= (ring_queue[c].size() > 0) ? ring_queue[c][0].payload : '0;
    end
  end

  // shared buffer writes, acknowledged in order after a delay
  logic [31:0] staging_mem[int];
  int          stage_writes = 0;

  for (genvar c = 0; c < CORES; c++) begin : gen_sbuf
    longint ack_due[$];
    logic ready_q;

    always @(posedge clk) ready_q <= rst_n && ($urandom_range(0, 99) >= 20);
    assign sbuf_wr[c].req_ready = ready_q;

    always @(posedge clk) begin
      sbuf_wr[c].ack <= 1'b0;
      if (ack_due.size() > 0 && ack_due[0] <= cycle) begin
        void'(ack_due.pop_front());
        sbuf_wr[c].ack <= 1'b1;
      end
      if (sbuf_wr[c].req_valid && sbuf_wr[c].req_ready) begin
        for (int lane = 0; lane < SBUF_LANES; lane++) begin
          if (sbuf_wr[c].req_lanes[lane]) begin
            staging_mem[int'(sbuf_wr[c].req_addr) * SBUF_LANES + lane] = sbuf_wr[c].req_data[lane*32+:32];
          end
        end
        stage_writes++;
        ack_due.push_back(cycle + ack_delay + $urandom_range(0, 3));
      end
    end

    initial sbuf_wr[c].ack = 1'b0;
  end

  // drain of the staging ring in word order, as far as the cores report staged
  int unsigned drained_words[$];
  bit          draining = 0;
  bit          tight_ring = 0;
  int          ring_words;
  int          ring_base;

  always @(posedge clk) begin
    int staged_max;
    staged_max = 0;
    for (int c = 0; c < CORES; c++) if (int'(cigar_staged[c]) > staged_max) staged_max = int'(cigar_staged[c]);
    if (rst_n && draining && drained_words.size() < staged_max && $urandom_range(0, 99) >= drain_stall_percent) begin
      int w;
      int key;
      w = drained_words.size();
      key = (ring_base + (w / 8) % ring_words) * SBUF_LANES + w % 8;
      if (!staging_mem.exists(key)) $error("staging word %0d missing", w);
      else begin
        drained_words.push_back(staging_mem[key]);
        staging_mem.delete(key);
      end
    end
    // a tight ring reports all but a few words as still in use, so the walkers wait for room
    if (tight_ring) cigar_drained <= CIGAR_COUNT_W'(drained_words.size() + 2 - 8 * ring_words);
    else cigar_drained <= CIGAR_COUNT_W'(drained_words.size());
  end
