module tb_ring;
  import msw_pkg::*;

  parameter int NUM_CORES = 4;
  localparam int N = NUM_CORES;
  localparam int VC_DEPTH = 8;
  localparam int REPLAY_COST_LIMIT = 18;
  localparam int CW = 0;
  localparam int CCW = 1;
  localparam int EPISODES = 64;

  // both ends of a pair come up this long after the fault ends: the handshake, 32 discards and
  // the waits of their reports
  localparam int UP_BOUND = 9 + 32 + 23;

  typedef enum int {
    ERR_NONE,
    ERR_SINGLE,
    ERR_BURST,
    ERR_NAK,
    ERR_CREDIT,
    ERR_IDLE,
    ERR_RANDOM,
    ERR_CREDIT_BURST
  } err_mode_e;

  // an expected flit, and what the bench knows about its risk of being discarded
  typedef struct {
    logic [FLIT_PAYLOAD_W-1:0] payload;
    int tag;
    int inject;
    int pairs;
    bit lossable;
    int risk_pair;
    int risk_episode;
    int doomed_end;
  } tb_flit_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // ring wires as driven, and as seen after the forced corruption
  flit_t ring_cw[N];
  flit_t ring_ccw[N];
  flit_t seen_cw[N];
  flit_t seen_ccw[N];
  flit_t flip_cw[N];
  flit_t flip_ccw[N];
  logic [N-1:0] isolated = '0;
  ras_evt_t ras[N];
  logic [1:0] link_down[N];
  link_fail_t link_fail[N];

  // bench controls
  string test_name;
  int cycle = 0;
  bit traffic_on = 1'b0;
  int inject_permille = 300;
  int ready_permille = 700;
  int ready_override[N][2];
  bit next_core_only = 1'b0;
  bit [1:0] dir_on = 2'b11;
  bit [1:0] inject_enable[N] = '{default: 2'b11};
  err_mode_e err_mode = ERR_NONE;
  int err_permille = 0;
  int errors_forced = 0;
  int errors_on_data = 0;
  bit fail = 1'b0;
  string fail_reason = "";

  // traffic across one pair: cross_from[c][d] lets stop c send over it, and blocked stops every
  // flow that would
  int cross_pair = -1;
  bit [1:0] cross_from[N];
  int cross_permille = 500;
  int blocked_pair = -1;

  // a flit that arrives after an earlier flit of its flow was discarded must be newer than the
  // pair's restart
  bit strict_old = 1'b0;

  // scoreboard, keyed by source, destination and direction
  tb_flit_t expect_q[N][N][2][$];
  int injected[N][2];
  int delivered[N][2];
  int serial[N][2];
  int inject_cycle[N][2];
  int deliver_cycle[N][2];
  int last_delivery = 0;
  int ras_crc[N];
  int ras_fail[N];
  int ras_drop[N][2];
  int stall_run[N][2];
  int stall_max[N][2];
  int stray_permille = 0;
  int strays[N][2];
  int strays_to[N][2];
  int naks_seen = 0;

  // losses and their reports, per pair and slot-epoch tag
  int lost_total = 0;
  int lost_per_pair[N];
  bit [63:0] lost_tags[N];
  bit [63:0] reported_tags[N];
  int reports[N];
  int fence_pair[N][N][2];
  int fence_episode[N][N][2];

  // run starts per stop, and the runs each end reported, which may not enter its pair until
  // the bench starts a run of the same slot and epoch at that stop
  logic run_start[N];
  slot_t run_slot[N];
  epoch_t run_epoch[N];
  bit [63:0] blocked_runs[N][2];
  logic [63:0] design_blocked[N][2];
  int entry_violations = 0;
  int tag_taken[N][2][64];

  // flits the test queues at a port ahead of the random traffic
  typedef struct {
    int dest;
    int tag;
  } tb_manual_t;
  tb_manual_t manual_q[N][2][$];

  // pair state from the link_down ports
  logic [N-1:0] pair_down;
  logic [N-1:0] pair_down_q = '0;
  int down_count[N];
  int down_at[N];
  int up_at[N][EPISODES];
  int link_down_cycles = 0;
  bit [1:0] end_down_q[N];
  int end_downs[N][2];
  int end_ups[2*N][$];

  // replay cost per wire, index 2*c+d
  bit measuring[2*N];
  int bad_cycle[2*N];
  logic [LINK_SEQ_W-1:0] bad_seq[2*N];
  int replay_cost_max = 0;
  int replays_measured = 0;
  int last_error_cycle = -1000;
  int burst_left[2*N];

  function automatic void error(input string reason);
    if (!fail) fail_reason = reason;
    fail = 1'b1;
    $error("%s", reason);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // pair k joins stop k and stop k+1
  function automatic int wire_of(input int pair, input int d);
    return (d == CW) ? 2 * pair + CW : 2 * ((pair + 1) % N) + CCW;
  endfunction

  function automatic int path_pairs(input int src, input int dest, input int d);
    int mask;
    int c;
    mask = 0;
    c = src;
    while (c != dest) begin
      if (d == CW) begin
        mask |= 1 << c;
        c = (c + 1) % N;
      end else begin
        mask |= 1 << ((c + N - 1) % N);
        c = (c + N - 1) % N;
      end
    end
    return mask;
  endfunction

  for (genvar c = 0; c < N; c++) begin : gen_stop
    msw_flit_stream_if cw_tx ();
    msw_flit_stream_if ccw_tx ();
    msw_flit_stream_if cw_rx ();
    msw_flit_stream_if ccw_rx ();

    assign seen_cw[c]  = ring_cw[c] ^ flip_cw[c];
    assign seen_ccw[c] = ring_ccw[c] ^ flip_ccw[c];
    assign pair_down[c] = link_down[c][CW] || link_down[(c+1)%N][CCW];

    msw_ring_stop #(
        .NUM_CORES(N)
    ) u_stop (
        .clk(clk),
        .rst_n(rst_n),
        .core_id(core_id_t'(c)),
        .isolated(isolated[c]),
        .run_start(run_start[c]),
        .run_slot(run_slot[c]),
        .run_epoch(run_epoch[c]),
        .cw_in(seen_cw[(c+N-1)%N]),
        .ccw_in(seen_ccw[(c+1)%N]),
        .cw_out(ring_cw[c]),
        .ccw_out(ring_ccw[c]),
        .cw_tx(cw_tx),
        .ccw_tx(ccw_tx),
        .cw_rx(cw_rx),
        .ccw_rx(ccw_rx),
        .link_down(link_down[c]),
        .link_fail(link_fail[c]),
        .ras(ras[c])
    );

    // pair checkers: clockwise link c to c+1, counter-clockwise link c to c-1
    msw_ring_link_chk #(
        .VC_DEPTH(VC_DEPTH)
    ) u_cw_link_chk (
        .clk(clk),
        .rst_n(rst_n),
        .next_seq(u_stop.gen_dir[CW].u_tx.next_seq),
        .tx_ptr(u_stop.gen_dir[CW].u_tx.tx_ptr),
        .credits0(u_stop.gen_dir[CW].u_tx.credits[0]),
        .credits1(u_stop.gen_dir[CW].u_tx.credits[1]),
        .credit_seen0(u_stop.gen_dir[CW].u_tx.credit_seen[0]),
        .credit_seen1(u_stop.gen_dir[CW].u_tx.credit_seen[1]),
        .replay_entry(u_stop.gen_dir[CW].u_tx.replay_entry),
        .expected(gen_stop[(c+1)%N].u_stop.gen_dir[CW].u_rx.expected),
        .accept(gen_stop[(c+1)%N].u_stop.gen_dir[CW].u_rx.accept),
        .rx_flit(gen_stop[(c+1)%N].u_stop.gen_dir[CW].u_rx.rx_flit),
        .level0(gen_stop[(c+1)%N].u_stop.gen_dir[CW].u_rx.fifo_level[0]),
        .level1(gen_stop[(c+1)%N].u_stop.gen_dir[CW].u_rx.fifo_level[1]),
        .freed0(gen_stop[(c+1)%N].u_stop.gen_dir[CW].u_rx.freed[0]),
        .freed1(gen_stop[(c+1)%N].u_stop.gen_dir[CW].u_rx.freed[1]),
        .forward_error(gen_stop[(c+1)%N].u_stop.gen_dir[CW].u_rx.crc_error),
        .return_error(u_stop.gen_dir[CCW].u_rx.crc_error),
        .sender_down(u_stop.link_down[CW]),
        .receiver_down(gen_stop[(c+1)%N].u_stop.link_down[CCW])
    );

    msw_ring_link_chk #(
        .VC_DEPTH(VC_DEPTH)
    ) u_ccw_link_chk (
        .clk(clk),
        .rst_n(rst_n),
        .next_seq(u_stop.gen_dir[CCW].u_tx.next_seq),
        .tx_ptr(u_stop.gen_dir[CCW].u_tx.tx_ptr),
        .credits0(u_stop.gen_dir[CCW].u_tx.credits[0]),
        .credits1(u_stop.gen_dir[CCW].u_tx.credits[1]),
        .credit_seen0(u_stop.gen_dir[CCW].u_tx.credit_seen[0]),
        .credit_seen1(u_stop.gen_dir[CCW].u_tx.credit_seen[1]),
        .replay_entry(u_stop.gen_dir[CCW].u_tx.replay_entry),
        .expected(gen_stop[(c+N-1)%N].u_stop.gen_dir[CCW].u_rx.expected),
        .accept(gen_stop[(c+N-1)%N].u_stop.gen_dir[CCW].u_rx.accept),
        .rx_flit(gen_stop[(c+N-1)%N].u_stop.gen_dir[CCW].u_rx.rx_flit),
        .level0(gen_stop[(c+N-1)%N].u_stop.gen_dir[CCW].u_rx.fifo_level[0]),
        .level1(gen_stop[(c+N-1)%N].u_stop.gen_dir[CCW].u_rx.fifo_level[1]),
        .freed0(gen_stop[(c+N-1)%N].u_stop.gen_dir[CCW].u_rx.freed[0]),
        .freed1(gen_stop[(c+N-1)%N].u_stop.gen_dir[CCW].u_rx.freed[1]),
        .forward_error(gen_stop[(c+N-1)%N].u_stop.gen_dir[CCW].u_rx.crc_error),
        .return_error(u_stop.gen_dir[CW].u_rx.crc_error),
        .sender_down(u_stop.link_down[CCW]),
        .receiver_down(gen_stop[(c+N-1)%N].u_stop.link_down[CW])
    );

    // sources
    for (genvar d = 0; d < 2; d++) begin : gen_port
      logic tx_valid;
      flit_hdr_t tx_hdr;
      logic [FLIT_PAYLOAD_W-1:0] tx_payload;
      logic tx_ready;
      logic rx_valid;
      flit_hdr_t rx_hdr;
      logic [FLIT_PAYLOAD_W-1:0] rx_payload;
      logic rx_ready;
      bit rx_was_down;

      if (d == CW) begin : gen_cw
        assign cw_tx.valid = tx_valid;
        assign cw_tx.hdr = tx_hdr;
        assign cw_tx.payload = tx_payload;
        assign tx_ready = cw_tx.ready;
        assign rx_valid = cw_rx.valid;
        assign rx_hdr = cw_rx.hdr;
        assign rx_payload = cw_rx.payload;
        assign cw_rx.ready = rx_ready;
      end else begin : gen_ccw
        assign ccw_tx.valid = tx_valid;
        assign ccw_tx.hdr = tx_hdr;
        assign ccw_tx.payload = tx_payload;
        assign tx_ready = ccw_tx.ready;
        assign rx_valid = ccw_rx.valid;
        assign rx_hdr = ccw_rx.hdr;
        assign rx_payload = ccw_rx.payload;
        assign ccw_rx.ready = rx_ready;
      end

      function automatic bit crosses(input int dest, input int pair);
        int pairs;
        pairs = path_pairs(c, dest, d);
        return (pair >= 0) && pairs[pair];
      endfunction

      function automatic int pick_dest();
        int dest;
        int tries;
        if (next_core_only) return (d == CW) ? (c + 1) % N : (c + N - 1) % N;
        // a stray flit goes to an isolated core or to a core the ring does not have
        if ($urandom_range(999) < stray_permille) begin
          do dest = $urandom_range(N); while (dest < N && !isolated[dest]);
          return dest;
        end
        if (cross_pair >= 0 && cross_from[c][d] && $urandom_range(999) < cross_permille) begin
          do dest = $urandom_range(N - 1); while (dest == c || !crosses(dest, cross_pair));
          return dest;
        end
        tries = 0;
        do begin
          dest = $urandom_range(N - 1);
          tries++;
        end while ((dest == c || isolated[dest] || crosses(dest, blocked_pair) ||
                    (cross_pair >= 0 && crosses(dest, cross_pair))) && tries < 100);
        return (tries < 100) ? dest : -1;
      endfunction

      // A new flit never belongs to a run that an end on its way blocks while its pair is up,
      // because a flit sent towards a down pair may be discarded anyway. The stop's own bits are
      // read too, since an end can be up again before its report reaches the bench.
      function automatic bit tag_free(input int dest, input int tag);
        int k;
        k = c;
        for (int hop = 0; hop < N && k != dest; hop++) begin
          if ((blocked_runs[k][d][tag] || design_blocked[k][d][tag]) &&
              !pair_down[(d == CW) ? k : (k + N - 1) % N])
            return 1'b0;
          k = (d == CW) ? (k + 1) % N : (k + N - 1) % N;
        end
        return 1'b1;
      endfunction

      function automatic int pick_tag(input int dest);
        int tag;
        tag = $urandom_range(63);
        for (int tries = 0; tries < 64 && !tag_free(dest, tag); tries++) tag = $urandom_range(63);
        return tag_free(dest, tag) ? tag : -1;
      endfunction

      task automatic manual_flit(input tb_manual_t m);
        tx_hdr.ftype <= (d == CW) ? FLIT_ROW : FLIT_WALK_START;
        tx_hdr.vc <= 1'b0;
        tx_hdr.dest <= core_id_t'(m.dest);
        tx_hdr.slot <= slot_t'(m.tag % 16);
        tx_hdr.epoch <= epoch_t'(m.tag / 16);
        tx_payload <= {32'(c), 32'(d), 32'(serial[c][d]), $urandom()};
        serial[c][d]++;
      endtask

      task automatic new_flit(input int dest, output bit made);
        flit_type_e ftype;
        logic vc;
        int slot;
        int epoch;
        int tag;
        if (d == CW) begin
          case ($urandom_range(2))
            0: ftype = FLIT_REDUCE;
            1: ftype = FLIT_ROW;
            default: ftype = FLIT_SUMMARY;
          endcase
        end else begin
          ftype = $urandom_range(1) ? FLIT_WALK_START : FLIT_HANDOFF;
        end
        vc = 1'($urandom_range(1));
        slot = $urandom_range(15);
        epoch = $urandom_range(3);
        tag = 16 * epoch + slot;
        if (!tag_free(dest, tag)) tag = pick_tag(dest);
        made = (tag >= 0);
        if (!made) return;
        tx_hdr.ftype <= ftype;
        tx_hdr.vc <= vc;
        tx_hdr.dest <= core_id_t'(dest);
        tx_hdr.slot <= slot_t'(tag % 16);
        tx_hdr.epoch <= epoch_t'(tag / 16);
        tx_payload <= {32'(c), 32'(d), 32'(serial[c][d]), $urandom()};
        serial[c][d]++;
      endtask

      function automatic tb_flit_t expectation();
        tb_flit_t e;
        int k;
        e.payload = tx_payload;
        e.tag = {tx_hdr.epoch, tx_hdr.slot};
        e.inject = cycle;
        e.pairs = path_pairs(c, int'(tx_hdr.dest), d);
        e.lossable = 1'b0;
        e.risk_pair = -1;
        e.risk_episode = 0;
        e.doomed_end = -1;
        for (int k = 0; k < N; k++) begin
          if (e.pairs[k] && pair_down[k]) begin
            e.lossable = 1'b1;
            e.risk_pair = k;
            e.risk_episode = down_count[k];
          end
        end
        // a flit whose run an end on its way blocks is discarded at that end
        k = c;
        for (int hop = 0; hop < N && k != int'(tx_hdr.dest); hop++) begin
          if (!e.lossable && (blocked_runs[k][d][e.tag] || design_blocked[k][d][e.tag])) begin
            e.lossable = 1'b1;
            e.risk_pair = (d == CW) ? k : (k + N - 1) % N;
            e.risk_episode = down_count[e.risk_pair];
          end
          k = (d == CW) ? (k + 1) % N : (k + N - 1) % N;
        end
        // a flit offered to this stop's own down end goes to its transmitter
        if (link_down[c][d]) e.doomed_end = 2 * c + d;
        return e;
      endfunction

      initial begin
        tx_valid = 1'b0;
        tx_hdr = '0;
        tx_payload = '0;
        rx_ready = 1'b0;
      end

      always @(posedge clk) begin
        int dest;
        bit made;
        if (tx_valid && tx_ready && (tx_hdr.dest >= N || isolated[tx_hdr.dest])) begin
          strays[c][d]++;
          strays_to[tx_hdr.dest%N][d]++;
          injected[c][d]++;
          tx_valid <= 1'b0;
        end else if (tx_valid && tx_ready) begin
          expect_q[c][tx_hdr.dest][d].push_back(expectation());
          injected[c][d]++;
          inject_cycle[c][d] <= cycle;
          tx_valid <= 1'b0;
        end
        if ((!tx_valid || tx_ready) && manual_q[c][d].size() != 0) begin
          tx_valid <= 1'b1;
          manual_flit(manual_q[c][d].pop_front());
        end else if ((!tx_valid || tx_ready) && traffic_on && dir_on[d] && inject_enable[c][d] &&
                     !isolated[c] && ($urandom_range(999) < inject_permille)) begin
          dest = pick_dest();
          if (dest >= 0) begin
            new_flit(dest, made);
            if (made) tx_valid <= 1'b1;
          end
        end
        rx_ready <= ($urandom_range(999) < ((ready_override[c][d] >= 0) ? ready_override[c][d] :
                                            ready_permille));
        stall_run[c][d] = (tx_valid && !tx_ready) ? stall_run[c][d] + 1 : 0;
        if (stall_run[c][d] > stall_max[c][d]) stall_max[c][d] = stall_run[c][d];
      end

      // sinks
      always @(posedge clk) begin
        if (rst_n && rx_valid && rx_ready) begin
          int src;
          src = int'(rx_payload[127:96]);
          deliver_cycle[c][d] <= cycle;
          last_delivery = cycle;
          tag_taken[c][d][{rx_hdr.epoch, rx_hdr.slot}]++;
          delivered[c][d]++;
          if (rx_hdr.dest != c) error($sformatf("stop %0d took a flit for %0d", c, rx_hdr.dest));
          else if (src >= N || int'(rx_payload[95:64]) != d)
            error($sformatf("stop %0d dir %0d took a flit of unknown origin", c, d));
          else take_delivery(src, c, d, rx_payload);
        end
      end
    end

    // nothing of a blocked run is written into an end's replay buffer
    for (genvar d = 0; d < 2; d++) begin : gen_entry
      assign design_blocked[c][d] = u_stop.blocked[d];

      always @(posedge clk) begin
        flit_hdr_t pushed;
        pushed = u_stop.gen_dir[d].u_router.push_hdr;
        if (rst_n && u_stop.gen_dir[d].u_tx.written && blocked_runs[c][d][{pushed.epoch, pushed.slot}]) begin
          entry_violations++;
          error($sformatf("stop %0d end %0d took a flit of reported slot %0d epoch %0d into its pair",
                          c, d, pushed.slot, pushed.epoch));
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && run_start[c]) begin
        blocked_runs[c][CW][{run_epoch[c], run_slot[c]}] = 1'b0;
        blocked_runs[c][CCW][{run_epoch[c], run_slot[c]}] = 1'b0;
      end
    end

    // events, and the link failure reports that go with them
    always @(posedge clk) begin
      if (rst_n && ras[c].valid) begin
        if (ras[c].source != RAS_SRC_RING || ras[c].core != core_id_t'(c))
          error($sformatf("stop %0d event with wrong source or core", c));
        if (ras[c].kind == RAS_LINK_CRC) ras_crc[c]++;
        else if (ras[c].kind == RAS_LINK_FAIL) begin
          int pair;
          ras_fail[c]++;
          pair = ras[c].info[0] ? (c + N - 1) % N : c;
          if (int'(ras[c].info[15:12]) != pair || ras[c].info[3:1] != '0 || ras[c].info[11:10] != '0)
            error($sformatf("stop %0d link failure info 0x%04h", c, ras[c].info));
          if (!link_fail[c].valid || link_fail[c].slot != ras[c].info[7:4] ||
              link_fail[c].epoch != ras[c].info[9:8])
            error($sformatf("stop %0d link failure event without its link_fail report", c));
          reported_tags[pair][ras[c].info[9:4]] = 1'b1;
          blocked_runs[c][ras[c].info[0]][ras[c].info[9:4]] = 1'b1;
          reports[pair]++;
        end else if (ras[c].kind == RAS_FLIT_DROP) begin
          int dir;
          int dest;
          dir  = int'(ras[c].info[0]);
          dest = int'(ras[c].info[7:4]);
          ras_drop[c][dir]++;
          // a flit circles until the dateline stop of its direction
          if (c != ((dir == CW) ? N - 1 : 0))
            error($sformatf("stop %0d dropped a flit off its dateline", c));
          if (dest < N && !isolated[dest])
            error($sformatf("stop %0d dropped a flit for healthy core %0d", c, dest));
          if (ras[c].info[3:1] != '0 || ras[c].info[15:11] != '0)
            error($sformatf("stop %0d drop event info 0x%04h", c, ras[c].info));
        end else error($sformatf("stop %0d event of kind %0d", c, ras[c].kind));
      end
      if (rst_n && link_fail[c].valid && !(ras[c].valid && ras[c].kind == RAS_LINK_FAIL))
        error($sformatf("stop %0d link_fail report without its event", c));
      if (rst_n && $isunknown(link_down[c])) error($sformatf("stop %0d link_down unknown", c));
    end
  end

  // pair state: a pair that goes down puts every flit queued across it at risk
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < N; k++) begin
        if (pair_down[k] && !pair_down_q[k]) begin
          down_count[k]++;
          down_at[k] = cycle;
          if (down_count[k] < EPISODES) up_at[k][down_count[k]] = -1;
          mark_at_risk(k);
        end
        if (!pair_down[k] && pair_down_q[k] && down_count[k] < EPISODES)
          up_at[k][down_count[k]] = cycle;
        if (pair_down[k]) link_down_cycles++;
        for (int e = 0; e < 2; e++) begin
          if (link_down[k][e] && !end_down_q[k][e]) end_downs[k][e]++;
          if (!link_down[k][e] && end_down_q[k][e]) end_ups[2*k+e].push_back(cycle);
          end_down_q[k][e] = link_down[k][e];
        end
      end
      pair_down_q = pair_down;
    end
  end

  function automatic bit end_up_between(input int index, input int from, input int to);
    for (int k = 0; k < end_ups[index].size(); k++)
      if (end_ups[index][k] > from && end_ups[index][k] <= to) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void mark_at_risk(input int pair);
    for (int s = 0; s < N; s++) begin
      for (int t = 0; t < N; t++) begin
        for (int d = 0; d < 2; d++) begin
          for (int k = 0; k < expect_q[s][t][d].size(); k++) begin
            if (expect_q[s][t][d][k].pairs[pair] && !expect_q[s][t][d][k].lossable) begin
              expect_q[s][t][d][k].lossable = 1'b1;
              expect_q[s][t][d][k].risk_pair = pair;
              expect_q[s][t][d][k].risk_episode = down_count[pair];
            end
          end
        end
      end
    end
  endfunction

  function automatic void note_lost(input int s, input int t, input int d, input tb_flit_t e);
    lost_total++;
    if (e.risk_pair < 0) return;
    lost_per_pair[e.risk_pair]++;
    lost_tags[e.risk_pair][e.tag] = 1'b1;
    fence_pair[s][t][d] = e.risk_pair;
    fence_episode[s][t][d] = e.risk_episode;
  endfunction

  // once, in order, and lost only where a pair on the way went down
  function automatic void take_delivery(input int s, input int t, input int d,
                                        input logic [FLIT_PAYLOAD_W-1:0] payload);
    int index;
    tb_flit_t e;
    index = -1;
    for (int k = 0; k < expect_q[s][t][d].size(); k++) if (index < 0 && expect_q[s][t][d][k].payload == payload) index = k;
    if (index < 0) begin
      error($sformatf("stop %0d dir %0d took flit %0d from %0d twice or never sent", t, d,
                      payload[63:32], s));
      return;
    end
    for (int k = 0; k < index; k++) begin
      if (!expect_q[s][t][d][k].lossable)
        error($sformatf("stop %0d dir %0d: flit %0d from %0d lost ahead of flit %0d", t, d,
                        expect_q[s][t][d][k].payload[63:32], s, payload[63:32]));
      note_lost(s, t, d, expect_q[s][t][d][k]);
    end
    e = expect_q[s][t][d][index];
    repeat (index + 1) void'(expect_q[s][t][d].pop_front());

    // a flit offered to a down end that stays down a while is discarded there
    if (e.doomed_end >= 0 && !end_up_between(e.doomed_end, e.inject, e.inject + 8))
      error($sformatf("stop %0d dir %0d took flit %0d from %0d, sent into down end %0d", t, d,
                      payload[63:32], s, e.doomed_end));
    if (strict_old && fence_pair[s][t][d] >= 0) begin
      int pair;
      int episode;
      pair = fence_pair[s][t][d];
      episode = fence_episode[s][t][d];
      if (episode >= EPISODES || up_at[pair][episode] < 0 || e.inject <= up_at[pair][episode])
        error($sformatf(
              "stop %0d dir %0d took flit %0d from %0d, sent before pair %0d came up after an earlier flit was lost",
              t, d, payload[63:32], s, pair));
    end
  endfunction

  // ring-wide copy of the ring proof
  logic      [N-1:0][1:0]                     chk_push_valid;
  flit_hdr_t [N-1:0][1:0]                     chk_push_hdr;
  logic      [N-1:0][1:0][FLIT_PAYLOAD_W-1:0] chk_push_payload;
  logic      [N-1:0][1:0]                     chk_deliver_take;
  logic      [N-1:0][1:0][FLIT_PAYLOAD_W-1:0] chk_deliver_payload;
  logic      [N-1:0][1:0]                     chk_drop;
  core_id_t  [N-1:0][1:0]                     chk_drop_dest;
  logic      [N-1:0][1:0][FLIT_PAYLOAD_W-1:0] chk_drop_payload;

  for (genvar c = 0; c < N; c++) begin : gen_ring_chk
    for (genvar d = 0; d < 2; d++) begin : gen_dir
      assign chk_push_valid[c][d] = gen_stop[c].u_stop.gen_dir[d].u_router.push_valid;
      assign chk_push_hdr[c][d] = gen_stop[c].u_stop.gen_dir[d].u_router.push_hdr;
      assign chk_push_payload[c][d] = gen_stop[c].u_stop.gen_dir[d].u_router.push_payload;
      assign chk_deliver_take[c][d] = gen_stop[c].u_stop.gen_dir[d].u_router.deliver_valid &&
          gen_stop[c].u_stop.gen_dir[d].u_router.deliver_ready;
      assign chk_deliver_payload[c][d] = gen_stop[c].u_stop.gen_dir[d].u_router.deliver_payload;
      assign chk_drop[c][d] = gen_stop[c].u_stop.gen_dir[d].u_router.drop;
      assign chk_drop_dest[c][d] = gen_stop[c].u_stop.gen_dir[d].u_router.drop_dest;
      assign chk_drop_payload[c][d] = gen_stop[c].u_stop.gen_dir[d].u_router.head_payload[1];
    end
  end

  msw_formal_ring_chk #(
      .NUM_CORES(N)
  ) u_formal_ring_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .isolated       (isolated),
      .push_valid     (chk_push_valid),
      .push_hdr       (chk_push_hdr),
      .push_payload   (chk_push_payload),
      .deliver_take   (chk_deliver_take),
      .deliver_payload(chk_deliver_payload),
      .drop           (chk_drop),
      .drop_dest      (chk_drop_dest),
      .drop_payload   (chk_drop_payload)
  );

  // replays of the clockwise link out of stop 0
  int timer_replays = 0;
  int acks_past_pointer = 0;

  always @(posedge clk) begin
    if (rst_n && gen_stop[0].u_stop.gen_dir[CW].u_tx.timeout) timer_replays++;
    if (rst_n && gen_stop[0].u_stop.gen_dir[CW].u_tx.ack_ok &&
        !gen_stop[0].u_stop.gen_dir[CW].u_tx.rewind && !gen_stop[0].u_stop.gen_dir[CW].u_tx.timeout &&
        (gen_stop[0].u_stop.gen_dir[CW].u_tx.tx_ptr - gen_stop[0].u_stop.gen_dir[CW].u_tx.ack_seq) <
        gen_stop[0].u_stop.gen_dir[CW].u_tx.ack_delta)
      acks_past_pointer++;
  end

  // forced corruption, decided while the flit sits on the wire
  function automatic flit_t one_bit();
    flit_t mask;
    mask = '0;
    mask[$urandom_range(FLIT_W-1)] = 1'b1;
    return mask;
  endfunction

  // bursts of consecutive corrupted flits, counted by where a credit return falls in them
  int burst_length[2*N];
  int burst_position[2*N];
  bit burst_has_credit[2*N];
  int credit_bursts_first = 0;
  int credit_bursts_later = 0;
  int credit_bursts = 0;
  int bursts_total = 0;

  function automatic bit credit_return(input flit_t f, input flit_t previous);
    return f.body.credit0 != previous.body.credit0 || f.body.credit1 != previous.body.credit1;
  endfunction

  function automatic bit want_error(input flit_t f, input flit_t previous, input int link_index);
    case (err_mode)
      ERR_SINGLE:
      return f.body.data && (cycle - last_error_cycle > 80) && ($urandom_range(999) < 20);
      ERR_BURST: begin
        if (burst_left[link_index] > 0) begin
          burst_left[link_index]--;
          return 1'b1;
        end
        if ((cycle - last_error_cycle > 60) && f.body.data && ($urandom_range(999) < 20)) begin
          burst_left[link_index] = $urandom_range(5, 1);
          return 1'b1;
        end
        return 1'b0;
      end
      ERR_NAK:
      return (f.body.nak && ($urandom_range(
          1
      ) == 1)) || ((cycle - last_error_cycle > 60) && f.body.data && ($urandom_range(
          999
      ) < 10));
      ERR_CREDIT: begin
        if (burst_left[link_index] > 0) begin
          burst_left[link_index]--;
          return 1'b1;
        end
        if ((f.body.credit0 != previous.body.credit0 || f.body.credit1 != previous.body.credit1)
            && ($urandom_range(
                999
            ) < 100)) begin
          burst_left[link_index] = $urandom_range(3);
          return 1'b1;
        end
        return 1'b0;
      end
      ERR_IDLE: return !f.body.data && ($urandom_range(999) < 50);
      ERR_RANDOM: return $urandom_range(999_999) < err_permille;
      ERR_CREDIT_BURST: begin
        if (burst_position[link_index] < burst_length[link_index]) begin
          if (credit_return(f, previous)) begin
            if (burst_position[link_index] == 0) credit_bursts_first++;
            else if (!burst_has_credit[link_index]) credit_bursts_later++;
            if (!burst_has_credit[link_index]) credit_bursts++;
            burst_has_credit[link_index] = 1'b1;
          end
          burst_position[link_index]++;
          return 1'b1;
        end
        // a new burst starts on any flit, so a credit return can fall anywhere in it
        if ((cycle - last_error_cycle > 60) && ($urandom_range(999) < 15)) begin
          burst_length[link_index] = $urandom_range(5, 2);
          burst_position[link_index] = 1;
          burst_has_credit[link_index] = credit_return(f, previous);
          bursts_total++;
          if (burst_has_credit[link_index]) begin
            credit_bursts_first++;
            credit_bursts++;
          end
          return 1'b1;
        end
        return 1'b0;
      end
      default: return 1'b0;
    endcase
  endfunction

  // per-wire overrides: held broken, noisy at a rate, or by the stale reset case's rule
  int resets_lost = 0;
  int resets_at_up_end = 0;
  flit_t previous_flit[2*N];
  bit hold_wire[2*N];
  int noise_permille[2*N];
  bit stale_rule = 1'b0;
  int stale_wire = 0;

  function automatic bit forced_error(input flit_t f, input int link_index);
    if (hold_wire[link_index]) return 1'b1;
    if (noise_permille[link_index] > 0 && $urandom_range(999) < noise_permille[link_index])
      return 1'b1;
    if (stale_rule && link_index == stale_wire) return stale_error(f);
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    for (int c = 0; c < N; c++) begin
      for (int d = 0; d < 2; d++) begin
        flit_t f;
        flit_t mask;
        int link_index;
        link_index = 2 * c + d;
        f = (d == CW) ? ring_cw[c] : ring_ccw[c];
        mask = '0;
        if (rst_n && (forced_error(f, link_index) || want_error(
                f, previous_flit[link_index], link_index
            ))) begin
          mask = one_bit();
          if ($urandom_range(3) == 0) mask |= one_bit();
          errors_forced++;
          last_error_cycle = cycle;
          if (f.body.data) errors_on_data++;
          if (f.body.data && !measuring[link_index]) begin
            measuring[link_index] = 1'b1;
            bad_cycle[link_index] = cycle;
            bad_seq[link_index]   = f.body.seq;
          end
        end else if (measuring[link_index] && f.body.data && f.body.seq == bad_seq[link_index]) begin
          int cost;
          cost = cycle - bad_cycle[link_index];
          measuring[link_index] = 1'b0;
          replays_measured++;
          if (cost > replay_cost_max) replay_cost_max = cost;
          if (err_mode == ERR_SINGLE && cost > REPLAY_COST_LIMIT)
            error($sformatf("replay cost %0d cycles on wire %0d", cost, link_index));
        end
        if (rst_n && mask == '0 && f.body.nak) naks_seen++;
        if (rst_n && f.body.rst && mask != '0) resets_lost++;
        if (rst_n && f.body.rst && mask == '0 && !link_down[(d == CW) ? (c + 1) % N : (c + N - 1) % N][1-d])
          resets_at_up_end++;
        previous_flit[link_index] = f;
        if (d == CW) flip_cw[c] = mask;
        else flip_ccw[c] = mask;
      end
    end
  end

  // stale reset case: the counter-clockwise end of pair 0 restarts, fails again while the
  // clockwise end waits, and flits of its ended period reach the waiting end
  typedef enum int {
    STALE_KEEP_DOWN,
    STALE_PASS,
    STALE_HIDE_NEW
  } stale_phase_e;

  stale_phase_e stale_phase = STALE_KEEP_DOWN;
  int stale_pass_from = 0;
  int stale_hide_until = 0;
  logic stale_gen = 1'b1;

  function automatic bit stale_error(input flit_t f);
    case (stale_phase)
      // only resets without peer-seen pass, so the clockwise end goes down and stays down
      STALE_KEEP_DOWN: return !f.body.rst || f.body.seen;
      // flits of the period pass from the set cycle on, and resets of the next target are hidden
      STALE_PASS: begin
        if (f.body.rst) return f.body.gen != stale_gen || (cycle < stale_pass_from);
        return cycle < stale_pass_from;
      end
      STALE_HIDE_NEW: return f.body.rst && f.body.gen != stale_gen && cycle < stale_hide_until;
      default: return 1'b0;
    endcase
  endfunction

  // data flits sent on a watched wire, by sequence number and VC
  int window_wire = -1;
  bit [31:0] window_seqs = '0;
  bit [1:0] window_vcs = '0;

  always @(posedge clk) begin
    if (rst_n && window_wire >= 0) begin
      flit_t f;
      f = (window_wire % 2 == CW) ? ring_cw[window_wire/2] : ring_ccw[window_wire/2];
      if (f.body.data) begin
        window_seqs[f.body.seq] = 1'b1;
        window_vcs[f.body.hdr.vc] = 1'b1;
      end
    end
  end

  // replays seen on a wire as driven: each burst starts again at the oldest sequence
  int burst_starts[$];
  int watch_wire = -1;
  logic [LINK_SEQ_W-1:0] watch_first_seq = '0;

  always @(posedge clk) begin
    if (rst_n && watch_wire >= 0) begin
      flit_t f;
      f = (watch_wire % 2 == CW) ? ring_cw[watch_wire/2] : ring_ccw[watch_wire/2];
      if (f.body.data && f.body.seq == watch_first_seq) burst_starts.push_back(cycle);
    end
  end

  // helpers
  task automatic clocks(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int pending();
    int total;
    total = 0;
    for (int s = 0; s < N; s++)
    for (int t = 0; t < N; t++) for (int d = 0; d < 2; d++) total += expect_q[s][t][d].size();
    return total;
  endfunction

  function automatic int pending_required();
    int total;
    total = 0;
    for (int s = 0; s < N; s++)
    for (int t = 0; t < N; t++)
    for (int d = 0; d < 2; d++) for (int k = 0; k < expect_q[s][t][d].size(); k++) if (!expect_q[s][t][d][k].lossable) total++;
    return total;
  endfunction

  function automatic int total_injected();
    int total;
    total = 0;
    for (int c = 0; c < N; c++) total += injected[c][0] + injected[c][1];
    return total;
  endfunction

  // flits at risk that never arrive were discarded
  function automatic void purge_lost();
    for (int s = 0; s < N; s++) begin
      for (int t = 0; t < N; t++) begin
        for (int d = 0; d < 2; d++) begin
          for (int k = 0; k < expect_q[s][t][d].size(); k++) note_lost(s, t, d, expect_q[s][t][d][k]);
          expect_q[s][t][d].delete();
        end
      end
    end
  endfunction

  task automatic drain(input int limit);
    int waited;
    traffic_on = 1'b0;
    waited = 0;
    while (pending_required() != 0 && waited < limit) begin
      clocks(1);
      waited++;
    end
    if (pending_required() != 0) error($sformatf("%0d flits never delivered", pending_required()));
    while (pending() != 0 && cycle - last_delivery < 300 && waited < limit) begin
      clocks(1);
      waited++;
    end
    purge_lost();
    err_mode = ERR_NONE;
    clocks(40);
  endtask

  task automatic run_traffic(input int cycles);
    traffic_on = 1'b1;
    clocks(cycles);
    drain(20000);
  endtask

  // one flit on a quiet ring, from injection to delivery one stop on
  task automatic measure_hop(input int src, input int d, output int latency);
    int dest;
    int delivered_before;
    dest = (d == CW) ? (src + 1) % N : (src + N - 1) % N;
    delivered_before = delivered[dest][d];
    ready_permille = 1000;
    next_core_only = 1'b1;
    inject_permille = 1000;
    for (int c = 0; c < N; c++) inject_enable[c] = '0;
    inject_enable[src][d] = 1'b1;
    clocks(5);
    traffic_on = 1'b1;
    clocks(1);
    traffic_on = 1'b0;
    while (delivered[dest][d] == delivered_before) clocks(1);
    clocks(1);
    latency = deliver_cycle[dest][d] - inject_cycle[src][d];
    for (int c = 0; c < N; c++) inject_enable[c] = '1;
    next_core_only = 1'b0;
    clocks(20);
  endtask

  task automatic check_quiet_links();
    for (int c = 0; c < N; c++)
      if (ras_crc[c] != 0 || ras_fail[c] != 0)
        error($sformatf("stop %0d reported link events on clean links", c));
    check_no_failure();
  endtask

  // corrupted flits that the replay recovers never take a pair down
  task automatic check_no_failure();
    if (link_down_cycles != 0) error($sformatf("a pair was down for %0d cycles", link_down_cycles));
    if (lost_total != 0) error($sformatf("%0d flits lost", lost_total));
    for (int c = 0; c < N; c++)
      if (ras_fail[c] != 0) error($sformatf("stop %0d reported a link failure", c));
  endtask

  // every lost flit's slot and epoch was reported by an end of its pair; a report may also
  // name a flit that arrived, because a replay entry is discarded unacknowledged
  task automatic check_reports();
    for (int k = 0; k < N; k++) begin
      if ((lost_tags[k] & ~reported_tags[k]) != '0)
        error($sformatf("pair %0d lost flits of tags %016h that no report named", k,
                        lost_tags[k] & ~reported_tags[k]));
    end
  endtask

  task automatic wait_pair(input int pair, input bit down, input int limit, output int waited);
    waited = 0;
    while (pair_down[pair] != down && waited < limit) begin
      clocks(1);
      waited++;
    end
  endtask

  // a run of one slot and epoch starts at the listed stops, one cycle
  task automatic start_run(input bit [N-1:0] stops, input int tag);
    for (int c = 0; c < N; c++) begin
      run_start[c] <= stops[c];
      run_slot[c]  <= slot_t'(tag % 16);
      run_epoch[c] <= epoch_t'(tag / 16);
    end
    clocks(1);
    for (int c = 0; c < N; c++) run_start[c] <= 1'b0;
  endtask

  // new runs of every slot and epoch at every stop, so that traffic after a fault may use any
  // tag again
  task automatic start_every_run();
    for (int tag = 0; tag < 64; tag++) start_run('1, tag);
    clocks(1);
  endtask

  task automatic queue_flits(input int src, input int d, input int dest, input int tag,
                             input int count);
    tb_manual_t m;
    m.dest = dest;
    m.tag  = tag;
    repeat (count) manual_q[src][d].push_back(m);
  endtask

  task automatic clear_traffic_shape();
    cross_pair = -1;
    blocked_pair = -1;
    next_core_only = 1'b0;
    dir_on = 2'b11;
    for (int c = 0; c < N; c++) begin
      cross_from[c] = '0;
      inject_enable[c] = 2'b11;
      ready_override[c] = '{-1, -1};
    end
  endtask

  // tests
  task automatic test_random();
    run_traffic(6000);
    check_quiet_links();
  endtask

  task automatic test_errors(input err_mode_e mode);
    err_mode = mode;
    inject_permille = 400;
    run_traffic(8000);
    if (errors_forced == 0) error("no error was forced");
    check_no_failure();
    $display("ring: %0d errors forced, %0d on data flits, %0d replays measured, worst %0d cycles",
             errors_forced, errors_on_data, replays_measured, replay_cost_max);
  endtask

  // replay requests reach a transmitter that is sending every cycle
  task automatic test_rewind_under_load();
    inject_permille = 1000;
    ready_permille  = 1000;
    next_core_only  = 1'b1;
    test_errors(ERR_SINGLE);
  endtask

  task automatic test_idle_errors();
    int replays;
    inject_permille = 20;
    err_mode = ERR_IDLE;
    run_traffic(6000);
    if (naks_seen != 0) error($sformatf("%0d replay requests after idle errors only", naks_seen));
    check_no_failure();
    $display("ring: %0d idle flits corrupted, %0d replay requests", errors_forced, naks_seen);
  endtask

  // bursts of two to five corrupted flits in a row, with a credit return first in some and
  // later in others; the replay recovers every one and no pair goes down
  task automatic test_crc_credit_burst();
    err_mode = ERR_CREDIT_BURST;
    inject_permille = 400;
    traffic_on = 1'b1;
    for (int k = 0; k < 40 && (credit_bursts_first < 20 || credit_bursts_later < 20); k++)
      clocks(1000);
    drain(20000);
    $display("ring: %0d bursts, %0d with a credit return, first in %0d and later in %0d",
             bursts_total, credit_bursts, credit_bursts_first, credit_bursts_later);
    if (credit_bursts_first < 20 || credit_bursts_later < 20)
      error("too few bursts with a credit return in each place");
    check_no_failure();
  endtask

  task automatic test_bypass();
    int delivered_before[2];
    isolated[2] = 1'b1;
    delivered_before[0] = delivered[2][0];
    delivered_before[1] = delivered[2][1];
    inject_permille = 400;
    run_traffic(6000);
    if (delivered[2][0] != delivered_before[0] || delivered[2][1] != delivered_before[1])
      error("the isolated stop delivered a flit");
    if (injected[2][0] != 0 || injected[2][1] != 0) error("the isolated stop took an injection");
    isolated = '0;
    check_quiet_links();
  endtask

  // flits for an isolated core or a missing one circle to the dateline and are
  // dropped there, each with one event, while every other flit arrives
  task automatic test_circled();
    int strays_total;
    int drops_total;
    isolated[1] = 1'b1;
    stray_permille = 100;
    inject_permille = 400;
    run_traffic(6000);
    strays_total = 0;
    drops_total  = 0;
    for (int c = 0; c < N; c++) begin
      for (int d = 0; d < 2; d++) begin
        strays_total += strays[c][d];
        drops_total += ras_drop[c][d];
      end
    end
    if (strays_total == 0) error("no stray flit was sent");
    if (drops_total != strays_total)
      error($sformatf("%0d stray flits and %0d drop events", strays_total, drops_total));
    $display("ring: %0d stray flits, each dropped once at its dateline", strays_total);
    stray_permille = 0;
    isolated = '0;
    check_quiet_links();
  endtask

  // the reverse link of link 0 to 1 fails for longer than the replay timer, so the
  // sender replays flits that arrived and then sees acknowledgements pass its pointer
  task automatic test_ack_during_replay();
    inject_permille = 600;
    traffic_on = 1'b1;
    clocks(300);
    for (int k = 0; k < 12; k++) begin
      hold_wire[2*1+CCW] = 1'b1;
      clocks(REPLAY_TIMEOUT + k);
      hold_wire[2*1+CCW] = 1'b0;
      clocks(150);
    end
    drain(20000);
    $display("ring: %0d timer replays, %0d acknowledgements past the replay pointer",
             timer_replays, acks_past_pointer);
    if (acks_past_pointer == 0) error("no acknowledgement passed the replay pointer");
    check_no_failure();
  endtask

  // a wire broken for a few replay timeouts, short of the failure limit, costs replays only
  task automatic test_short_break();
    inject_permille = 300;
    traffic_on = 1'b1;
    clocks(200);
    hold_wire[2*0+CW] = 1'b1;
    clocks((REPLAY_FAIL_LIMIT - 3) * REPLAY_TIMEOUT);
    hold_wire[2*0+CW] = 1'b0;
    drain(20000);
    // one run of bad flits, one event
    if (ras_crc[1] != 1) error($sformatf("%0d crc events from stop 1 for one break", ras_crc[1]));
    check_no_failure();
    $display("ring: %0d cycles broken gave %0d crc events and no failure",
             (REPLAY_FAIL_LIMIT - 3) * REPLAY_TIMEOUT, ras_crc[1]);
  endtask

  // Pair 0 is broken on its clockwise wire with stop 0's replay window full on both VCs and
  // flits waiting to enter the pair, and stop 0's counter-clockwise receiver full. The pair
  // must go down, discard and report all of it, come up once the wire is released, and then
  // carry new traffic. Traffic over the pair starts only at its ends and at stop 3, whose
  // flits reach stop 0 while its end is down.
  task automatic test_fail_full();
    int waited;
    int fail_time;
    int up_time;
    int break_cycle;

    clear_traffic_shape();
    strict_old = 1'b1;
    cross_pair = 0;
    cross_permille = 700;
    cross_from[0][CW] = 1'b1;
    cross_from[N-1][CW] = 1'b1;
    cross_from[1][CCW] = 1'b1;
    inject_permille = 500;

    // stop 0's counter-clockwise buffers fill, so stop 1's injection towards it waits
    ready_override[0][CCW] = 0;
    traffic_on = 1'b1;
    clocks(400);
    if (stall_max[1][CCW] < 100) error("stop 0's counter-clockwise buffers never filled");

    // the clockwise wire breaks with the window empty, so stop 0 sends a full window and then
    // holds every flit behind it
    inject_permille = 1000;
    stall_max[0][CW] = 0;
    stall_max[N-1][CW] = 0;
    break_cycle = cycle;
    hold_wire[wire_of(0, CW)] = 1'b1;

    // flits sent before the break are acknowledged within 40 cycles, and the window then holds
    clocks(40);
    window_wire = wire_of(0, CW);
    wait_pair(0, 1'b1, 2000, waited);
    window_wire = -1;
    fail_time = cycle - break_cycle;
    if ($countones(window_seqs) != REPLAY_DEPTH || window_vcs != 2'b11)
      error($sformatf("the window held sequences %08h on VCs %b before pair 0 went down",
                      window_seqs, window_vcs));
    if (stall_max[0][CW] < 100 || stall_max[N-1][CW] < 50)
      error($sformatf("flits waited %0d and %0d cycles to enter pair 0", stall_max[0][CW],
                      stall_max[N-1][CW]));

    // once its held flits are discarded, the down end takes every flit offered to it
    clocks(64);
    stall_run[0][CW] = 0;
    stall_max[0][CW] = 0;
    if (!pair_down[0]) error("pair 0 did not go down");
    if (fail_time < REPLAY_FAIL_LIMIT * REPLAY_TIMEOUT - 8 ||
        fail_time > REPLAY_FAIL_LIMIT * (REPLAY_TIMEOUT + 8) + 20)
      error($sformatf("pair 0 went down %0d cycles after the break", fail_time));

    // local flits keep arriving at the down end
    clocks(236);
    if (stall_max[0][CW] > 4)
      error($sformatf("stop 0's down end held its injection %0d cycles", stall_max[0][CW]));
    traffic_on = 1'b0;
    ready_override[0][CCW] = -1;
    clocks(400);
    if (!pair_down[0]) error("pair 0 came up with its wire broken");

    hold_wire[wire_of(0, CW)] = 1'b0;
    wait_pair(0, 1'b0, 2000, waited);
    up_time = waited;
    if (pair_down[0]) error("pair 0 did not come up after the wire was released");
    else if (up_time > UP_BOUND) error($sformatf("pair 0 came up %0d cycles after the release", up_time));
    if (reports[0] == 0) error("no link failure was reported");

    // new runs and new traffic everywhere
    start_every_run();
    clear_traffic_shape();
    inject_permille = 400;
    run_traffic(4000);
    check_reports();
    if (lost_per_pair[0] == 0) error("nothing was discarded");
    if (down_count[0] != 1) error($sformatf("pair 0 went down %0d times", down_count[0]));
    $display("ring: pair 0 down %0d cycles after the break and up %0d after the release, %0d flits discarded, %0d reports",
             fail_time, up_time, lost_per_pair[0], reports[0]);
  endtask

  // the pair stays broken: flits across it are discarded and reported for as long as it is
  // down, and every other flow is delivered whole
  task automatic test_fail_dead();
    int waited;

    clear_traffic_shape();
    strict_old = 1'b1;
    inject_permille = 400;
    traffic_on = 1'b1;
    clocks(300);
    hold_wire[wire_of(1, CCW)] = 1'b1;
    wait_pair(1, 1'b1, 2000, waited);
    if (!pair_down[1]) error("pair 1 did not go down");
    clocks(8000);
    if (!pair_down[1]) error("pair 1 came up with its wire broken");
    drain(20000);
    if (!pair_down[1]) error("pair 1 came up with its wire broken");
    if (down_count[1] != 1) error($sformatf("pair 1 went down %0d times", down_count[1]));
    check_reports();
    for (int k = 0; k < N; k++)
      if (k != 1 && down_count[k] != 0) error($sformatf("pair %0d went down", k));
    $display("ring: pair 1 held broken, %0d flits discarded, %0d reports", lost_per_pair[1],
             reports[1]);
  endtask

  // Faults that end in the middle of the handshake: the wire is released while one end waits,
  // both wires of the pair then lose flits at random for a while, and in some trials the wire
  // breaks again before both ends are up. Flows across the pair stop while it is down.
  task automatic test_fail_handshake();
    int waited;
    int pair;
    int dir;
    int link_wire;
    int tail;

    clear_traffic_shape();
    strict_old = 1'b1;
    inject_permille = 400;
    for (int trial = 0; trial < 12; trial++) begin
      pair = trial % N;
      dir = (trial / N) % 2;
      link_wire = wire_of(pair, dir);
      blocked_pair = -1;
      traffic_on = 1'b1;
      clocks(400);

      hold_wire[link_wire] = 1'b1;
      wait_pair(pair, 1'b1, 2000, waited);
      if (!pair_down[pair]) error($sformatf("trial %0d: pair %0d did not go down", trial, pair));
      blocked_pair = pair;
      clocks(150 + 20 * trial);

      // the fault ends with noise on both wires
      hold_wire[link_wire] = 1'b0;
      tail = 20 + 15 * trial;
      noise_permille[wire_of(pair, CW)] = 300;
      noise_permille[wire_of(pair, CCW)] = 300;
      clocks(tail);
      if (trial % 3 == 1) begin
        // one end is up again and the wire breaks once more
        waited = 0;
        while (link_down[pair][CW] && link_down[(pair+1)%N][CCW] && waited < 500) begin
          clocks(1);
          waited++;
        end
        hold_wire[link_wire] = 1'b1;
        clocks(2 * REPLAY_FAIL_LIMIT * REPLAY_TIMEOUT);
        hold_wire[link_wire] = 1'b0;
      end
      noise_permille[wire_of(pair, CW)] = 0;
      noise_permille[wire_of(pair, CCW)] = 0;

      wait_pair(pair, 1'b0, 2000, waited);
      if (pair_down[pair])
        error($sformatf("trial %0d: pair %0d did not come up after the fault", trial, pair));
      else if (waited > UP_BOUND)
        error($sformatf("trial %0d: pair %0d came up %0d cycles after the fault", trial, pair,
                        waited));
      start_every_run();
    end
    blocked_pair = -1;
    run_traffic(3000);
    check_reports();
    $display("ring: 12 trials, %0d flits discarded, %0d reset flits lost, %0d reached an up end",
             lost_total, resets_lost, resets_at_up_end);
    if (resets_lost == 0 || resets_at_up_end == 0)
      error("no reset flit was lost or reached an end that was up");
    for (int k = 0; k < N; k++)
      if (down_count[k] < 3) error($sformatf("pair %0d went down %0d times", k, down_count[k]));
  endtask

  // The counter-clockwise end of pair 0 (stop 1) sends to stop 0, fails, restarts on stop 0's
  // reset and fails again while stop 0 still waits. Flits of the ended period reach stop 0 in
  // the cycles before stop 1 goes down, and stop 1's resets of its new target are lost. Each
  // trial passes the period's flits from a different cycle before the predicted last timeout.
  // A flit of the ended period may then arrive, because stop 0 restarted on that period, so
  // the bench does not hold it against the pair. Once the wires are clean the pair must come
  // up in one handshake and stay up: a new period of stop 1 that stop 0 takes for the old one
  // drops its flits as duplicates and fails the pair once more.
  task automatic test_stale_reset();
    int waited;
    int predicted;
    int reached;
    int link_wire;
    int restart_cycle;
    int stop1_down;
    int episodes;

    clear_traffic_shape();
    strict_old = 1'b0;
    next_core_only = 1'b1;
    dir_on = 2'b10;
    for (int c = 0; c < N; c++) inject_enable[c] = '0;
    inject_enable[1][CCW] = 1'b1;
    inject_permille = 1000;
    ready_permille = 1000;
    link_wire = wire_of(0, CCW);
    stale_wire = link_wire;
    reached = 0;

    for (int trial = 0; trial < 6; trial++) begin
      traffic_on = 1'b1;
      clocks(300);

      // stop 1 fails, and its resets bring stop 0 down
      hold_wire[link_wire] = 1'b1;
      waited = 0;
      while (!link_down[1][CCW] && waited < 2000) begin
        clocks(1);
        waited++;
      end
      if (!link_down[1][CCW]) error($sformatf("trial %0d: stop 1 did not go down", trial));
      stale_phase = STALE_KEEP_DOWN;
      stale_rule = 1'b1;
      hold_wire[link_wire] = 1'b0;
      waited = 0;
      while ((!link_down[0][CW] || link_down[1][CCW]) && waited < 2000) begin
        clocks(1);
        waited++;
      end
      if (!link_down[0][CW] || link_down[1][CCW]) begin
        error($sformatf("trial %0d: stop 1 did not restart while stop 0 waits", trial));
        stale_rule = 1'b0;
        break;
      end

      // stop 1's new period: count its replays and predict the last timeout
      stale_gen = ring_ccw[1].body.gen;
      watch_first_seq = '0;
      burst_starts.delete();
      watch_wire = link_wire;
      restart_cycle = cycle;
      while (burst_starts.size() < REPLAY_FAIL_LIMIT && link_down[0][CW] && !link_down[1][CCW] &&
             cycle - restart_cycle < 4000)
        clocks(1);
      if (burst_starts.size() < REPLAY_FAIL_LIMIT) begin
        error($sformatf("trial %0d: %0d replays seen before stop 1 failed", trial,
                        burst_starts.size()));
        watch_wire = -1;
        stale_rule = 1'b0;
        break;
      end
      predicted = burst_starts[REPLAY_FAIL_LIMIT-1] +
          (burst_starts[REPLAY_FAIL_LIMIT-1] - burst_starts[REPLAY_FAIL_LIMIT-2]);
      stale_pass_from = predicted - 1 - trial % 3;
      stale_phase = STALE_PASS;
      stop1_down = -1;
      while (cycle < predicted + 12) begin
        clocks(1);
        if (stop1_down < 0 && link_down[1][CCW]) stop1_down = cycle;
      end
      watch_wire = -1;

      // the case is reached when stop 0 restarts on a flit of stop 1's ended period
      if (!link_down[0][CW] && stop1_down >= 0) reached++;
      stale_hide_until = cycle + 60;
      stale_phase = STALE_HIDE_NEW;
      clocks(60);
      stale_rule = 1'b0;
      episodes = down_count[0];
      wait_pair(0, 1'b0, 5000, waited);
      if (pair_down[0]) error($sformatf("trial %0d: pair 0 did not come up", trial));
      start_every_run();
      clocks(600);
      traffic_on = 1'b0;
      clocks(200);
      if (down_count[0] != episodes || pair_down[0])
        error($sformatf("trial %0d: pair 0 went down %0d more times after the wires were clean",
                        trial, down_count[0] - episodes));
    end
    stale_rule = 1'b0;

    // new traffic both ways
    clear_traffic_shape();
    inject_permille = 400;
    ready_permille = 700;
    run_traffic(3000);
    check_reports();
    $display("ring: the stale reset case was reached in %0d of 6 trials, %0d flits discarded",
             reached, lost_total);
    if (reached == 0) error("the stale reset case was never reached");
  endtask

  // Flits of a run wait in stop 1's clockwise buffer behind a flit for stop 1 that its core
  // does not take, and the clockwise wire of pair 1 breaks while stop 1 sends flits of the
  // same run into it. Stop 1 reports the run, and the pair comes up again before the waiting
  // flits reach its entry. The retry starts under the next epoch while they still wait, and
  // once stop 1 takes its flit, none of the failed run's may enter pair 1, while every flit of
  // the retry arrives. A run of the same slot and epoch, started later, passes again.
  task automatic test_fail_queued();
    int failed_run;
    int retry_run;
    int other_run;
    int waited;
    int queued;

    failed_run = 16 * 1 + 5;
    retry_run = 16 * 2 + 5;
    other_run = 3;
    clear_traffic_shape();
    strict_old = 1'b1;
    traffic_on = 1'b0;
    ready_override[1][CW] = 0;
    start_run(4'b0111, failed_run);
    clocks(20);

    queue_flits(0, CW, 1, other_run, 2);
    queue_flits(0, CW, 2, failed_run, 4);
    clocks(40);
    if (gen_stop[1].u_stop.gen_dir[CW].u_rx.fifo_level[0] != 5)
      error($sformatf("stop 1's clockwise buffer holds %0d flits, not 5",
                      gen_stop[1].u_stop.gen_dir[CW].u_rx.fifo_level[0]));

    hold_wire[wire_of(1, CW)] = 1'b1;
    queue_flits(1, CW, 2, failed_run, 3);
    wait_pair(1, 1'b1, 2000, waited);
    if (!pair_down[1]) error("pair 1 did not go down");
    waited = 0;
    while (!blocked_runs[1][CW][failed_run] && waited < 200) begin
      clocks(1);
      waited++;
    end
    if (!blocked_runs[1][CW][failed_run]) error("stop 1 did not report the run");
    hold_wire[wire_of(1, CW)] = 1'b0;
    wait_pair(1, 1'b0, 2000, waited);
    if (pair_down[1]) error("pair 1 did not come up");

    // the case: the run's flits still wait at the entry of the restarted pair
    queued = gen_stop[1].u_stop.gen_dir[CW].u_rx.fifo_level[0];
    if (queued != 5) error($sformatf("%0d flits wait at stop 1 when pair 1 comes up, not 5", queued));

    start_run(4'b0111, retry_run);
    queue_flits(0, CW, 2, retry_run, 3);
    queue_flits(1, CW, 2, retry_run, 2);
    clocks(30);
    if (gen_stop[1].u_stop.gen_dir[CW].u_rx.fifo_level[0] != 8)
      error("the retry's flits are not queued behind the failed run's");
    ready_override[1][CW] = -1;
    drain(5000);
    if (tag_taken[2][CW][failed_run] != 0)
      error($sformatf("stop 2 took %0d flits of the failed run", tag_taken[2][CW][failed_run]));
    if (tag_taken[2][CW][retry_run] != 5)
      error($sformatf("stop 2 took %0d of the retry's 5 flits", tag_taken[2][CW][retry_run]));
    if (tag_taken[1][CW][other_run] != 2)
      error($sformatf("stop 1 took %0d of its 2 flits", tag_taken[1][CW][other_run]));

    // the slot's epoch comes round
    start_run(4'b0111, failed_run);
    queue_flits(0, CW, 2, failed_run, 2);
    drain(5000);
    if (tag_taken[2][CW][failed_run] != 2)
      error($sformatf("stop 2 took %0d of 2 flits of a new run of the same slot and epoch",
                      tag_taken[2][CW][failed_run]));
    check_reports();
    if (down_count[1] != 1) error($sformatf("pair 1 went down %0d times", down_count[1]));
    $display("ring: %0d flits waited at stop 1 when pair 1 came up, %0d of them of the failed run; %0d entered the pair, the retry's %0d of 5 arrived",
             queued, queued - 1, entry_violations, tag_taken[2][CW][retry_run]);
  endtask

  task automatic test_latency();
    int latency;
    int worst;
    worst = 0;
    for (int c = 0; c < N; c++) begin
      for (int d = 0; d < 2; d++) begin
        measure_hop(c, d, latency);
        if (latency > worst) worst = latency;
      end
    end
    $display("ring: hop latency Lh %0d cycles", worst);
    if (worst > HOP_LATENCY_MAX)
      error($sformatf("hop latency %0d above %0d", worst, HOP_LATENCY_MAX));
  endtask

  // half a flit per cycle of row traffic to the next core, with and without errors
  task automatic test_throughput(input int error_ppm);
    int  start_cycle;
    int  start_count;
    int  window;
    real rate;
    next_core_only = 1'b1;
    dir_on = 2'b01;
    inject_permille = 500;
    ready_permille = 1000;
    err_mode = (error_ppm > 0) ? ERR_RANDOM : ERR_NONE;
    err_permille = error_ppm;
    traffic_on = 1'b1;
    clocks(200);
    start_cycle = cycle;
    start_count = 0;
    for (int c = 0; c < N; c++) start_count += delivered[c][CW];
    window = 20000;
    clocks(window);
    rate = 0.0;
    for (int c = 0; c < N; c++) rate += delivered[c][CW];
    rate = (rate - start_count) / (real'(N) * real'(cycle - start_cycle));
    $display("ring: link throughput %0.3f flits per cycle at 0.5 offered, %0d errors forced", rate,
             errors_forced);
    if (rate < 0.48) error($sformatf("link throughput %0.3f", rate));
    drain(20000);
    check_no_failure();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    for (int c = 0; c < N; c++) begin
      flip_cw[c]  = '0;
      flip_ccw[c] = '0;
      lost_per_pair[c] = 0;
      lost_tags[c] = '0;
      reported_tags[c] = '0;
      reports[c] = 0;
      down_count[c] = 0;
      end_down_q[c] = '0;
      end_downs[c] = '{0, 0};
      stall_run[c] = '{0, 0};
      stall_max[c] = '{0, 0};
      for (int t = 0; t < N; t++) begin
        fence_pair[c][t] = '{-1, -1};
        fence_episode[c][t] = '{0, 0};
      end
    end
    for (int w = 0; w < 2 * N; w++) noise_permille[w] = 0;
    for (int c = 0; c < N; c++) begin
      run_start[c] = 1'b0;
      run_slot[c] = '0;
      run_epoch[c] = '0;
      blocked_runs[c] = '{'0, '0};
      for (int d = 0; d < 2; d++) for (int t = 0; t < 64; t++) tag_taken[c][d][t] = 0;
    end
    clear_traffic_shape();
    clocks(5);
    rst_n <= 1'b1;
    clocks(5);

    case (test_name)
      "random": test_random();
      "single_error": test_errors(ERR_SINGLE);
      "burst_error": test_errors(ERR_BURST);
      "nak_error": test_errors(ERR_NAK);
      "credit_error": test_errors(ERR_CREDIT);
      "idle_error": test_idle_errors();
      "crc_credit_burst": test_crc_credit_burst();
      "rewind_under_load": test_rewind_under_load();
      "bypass": test_bypass();
      "circled": test_circled();
      "ack_during_replay": test_ack_during_replay();
      "short_break": test_short_break();
      "fail_full": test_fail_full();
      "fail_dead": test_fail_dead();
      "fail_handshake": test_fail_handshake();
      "stale_reset": test_stale_reset();
      "fail_queued": test_fail_queued();
      "latency": test_latency();
      "throughput": test_throughput(0);
      "throughput_errors": test_throughput(100);
      default: error($sformatf("unknown test %s", test_name));
    endcase

    if (total_injected() == 0) error("no flit was injected");
    if (fail) $display("TEST ring_%s FAIL %s", test_name, fail_reason);
    else $display("TEST ring_%s PASS (%0d flits)", test_name, total_injected());
    $finish;
  end

  initial begin
    #4_000_000;
    $display("TEST ring_%s FAIL timeout", test_name);
    $fatal(1, "timeout");
  end

endmodule
