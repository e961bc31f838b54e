module tb_ring;
  import msw_pkg::*;

  parameter int NUM_CORES = 4;
  localparam int N = NUM_CORES;
  localparam int VC_DEPTH = 8;
  localparam int REPLAY_TIMEOUT = 16;
  localparam int REPLAY_COST_LIMIT = 18;
  localparam int CW = 0;
  localparam int CCW = 1;

  typedef enum int {
    ERR_NONE,
    ERR_SINGLE,
    ERR_BURST,
    ERR_NAK,
    ERR_CREDIT,
    ERR_IDLE,
    ERR_RANDOM
  } err_mode_e;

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

  // bench controls
  string test_name;
  int cycle = 0;
  bit traffic_on = 1'b0;
  int inject_permille = 300;
  int ready_permille = 700;
  bit next_core_only = 1'b0;
  bit [1:0] dir_on = 2'b11;
  bit [1:0] inject_enable[N] = '{default: 2'b11};
  err_mode_e err_mode = ERR_NONE;
  int err_permille = 0;
  int errors_forced = 0;
  int errors_on_data = 0;
  bit fail = 1'b0;
  string fail_reason = "";

  // scoreboard, keyed by source, destination and direction
  logic [FLIT_PAYLOAD_W-1:0] expect_q[N][N][2][$];
  int injected[N][2];
  int delivered[N][2];
  int serial[N][2];
  int inject_cycle[N][2];
  int deliver_cycle[N][2];
  int ras_crc[N];
  int ras_replay[N];
  int ras_drop[N][2];
  int stray_permille = 0;
  int strays[N][2];
  int strays_to[N][2];
  int naks_seen = 0;

  // replay cost per wire, index 2*c+d
  bit measuring[2*N];
  int bad_cycle[2*N];
  logic [LINK_SEQ_W-1:0] bad_seq[2*N];
  int replay_cost_max = 0;
  int replays_measured = 0;
  int last_error_cycle = -1000;
  int burst_left[2*N];

  task automatic error(input string reason);
    if (!fail) fail_reason = reason;
    fail = 1'b1;
    $error("%s", reason);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  for (genvar c = 0; c < N; c++) begin : gen_stop
    msw_flit_stream_if cw_tx ();
    msw_flit_stream_if ccw_tx ();
    msw_flit_stream_if cw_rx ();
    msw_flit_stream_if ccw_rx ();

    assign seen_cw[c]  = ring_cw[c] ^ flip_cw[c];
    assign seen_ccw[c] = ring_ccw[c] ^ flip_ccw[c];

    msw_ring_stop #(
        .NUM_CORES(N)
    ) u_stop (
        .clk(clk),
        .rst_n(rst_n),
        .core_id(core_id_t'(c)),
        .isolated(isolated[c]),
        .cw_in(seen_cw[(c+N-1)%N]),
        .ccw_in(seen_ccw[(c+1)%N]),
        .cw_out(ring_cw[c]),
        .ccw_out(ring_ccw[c]),
        .cw_tx(cw_tx),
        .ccw_tx(ccw_tx),
        .cw_rx(cw_rx),
        .ccw_rx(ccw_rx),
        .link_down(),
        .link_fail(),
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

      function automatic int pick_dest();
        int dest;
        if (next_core_only) return (d == CW) ? (c + 1) % N : (c + N - 1) % N;
        // a stray flit goes to an isolated core or to a core the ring does not have
        if ($urandom_range(999) < stray_permille) begin
          do dest = $urandom_range(N); while (dest < N && !isolated[dest]);
          return dest;
        end
        do dest = $urandom_range(N - 1); while (dest == c || isolated[dest]);
        return dest;
      endfunction

      task automatic new_flit();
        int dest;
        dest = pick_dest();
        tx_hdr.ftype <= (d == CW) ? ($urandom_range(
            1
        ) ? FLIT_ROW : FLIT_REDUCE) : ($urandom_range(
            1
        ) ? FLIT_WALK_START : FLIT_HANDOFF);
        tx_hdr.vc <= 1'($urandom_range(1));
        tx_hdr.dest <= core_id_t'(dest);
        tx_hdr.slot <= slot_t'($urandom_range(15));
        tx_hdr.epoch <= epoch_t'($urandom_range(3));
        tx_payload <= {32'(c), 32'(d), 32'(serial[c][d]), $urandom()};
        serial[c][d]++;
      endtask

      initial begin
        tx_valid = 1'b0;
        tx_hdr = '0;
        tx_payload = '0;
        rx_ready = 1'b0;
      end

      always @(posedge clk) begin
        if (tx_valid && tx_ready && (tx_hdr.dest >= N || isolated[tx_hdr.dest])) begin
          strays[c][d]++;
          strays_to[tx_hdr.dest%N][d]++;
          injected[c][d]++;
          tx_valid <= 1'b0;
        end else if (tx_valid && tx_ready) begin
          expect_q[c][tx_hdr.dest][d].push_back(tx_payload);
          injected[c][d]++;
          inject_cycle[c][d] <= cycle;
          tx_valid <= 1'b0;
        end
        if ((!tx_valid || tx_ready) && traffic_on && dir_on[d] && inject_enable[c][d] && !isolated[c] &&
            ($urandom_range(
                999
            ) < inject_permille)) begin
          tx_valid <= 1'b1;
          new_flit();
        end
        rx_ready <= ($urandom_range(999) < ready_permille);
      end

      // sinks
      always @(posedge clk) begin
        if (rst_n && rx_valid && rx_ready) begin
          int src;
          src = int'(rx_payload[127:96]);
          deliver_cycle[c][d] <= cycle;
          delivered[c][d]++;
          if (rx_hdr.dest != c) error($sformatf("stop %0d took a flit for %0d", c, rx_hdr.dest));
          else if (src >= N || int'(rx_payload[95:64]) != d)
            error($sformatf("stop %0d dir %0d took a flit of unknown origin", c, d));
          else if (expect_q[src][c][d].size() == 0)
            error($sformatf("stop %0d dir %0d took a flit from %0d twice", c, d, src));
          else if (expect_q[src][c][d][0] != rx_payload)
            error($sformatf(
                  "stop %0d dir %0d: flit %0d from %0d out of order (expected %0d)",
                  c,
                  d,
                  rx_payload[63:32],
                  src,
                  expect_q[src][c][d][0][63:32]
                  ));
          else void'(expect_q[src][c][d].pop_front());
        end
      end
    end

    // events
    always @(posedge clk) begin
      if (rst_n && ras[c].valid) begin
        if (ras[c].source != RAS_SRC_RING || ras[c].core != core_id_t'(c))
          error($sformatf("stop %0d event with wrong source or core", c));
        if (ras[c].kind == RAS_LINK_CRC) ras_crc[c]++;
        else if (ras[c].kind == RAS_LINK_FAIL) ras_replay[c]++;
        else if (ras[c].kind == RAS_FLIT_DROP) begin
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
    end
  end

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
      default: return 1'b0;
    endcase
  endfunction

  flit_t previous_flit[2*N];
  bit hold_wire[2*N];

  always @(negedge clk) begin
    for (int c = 0; c < N; c++) begin
      for (int d = 0; d < 2; d++) begin
        flit_t f;
        flit_t mask;
        int link_index;
        link_index = 2 * c + d;
        f = (d == CW) ? ring_cw[c] : ring_ccw[c];
        mask = '0;
        if (rst_n && (hold_wire[link_index] || want_error(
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
        previous_flit[link_index] = f;
        if (d == CW) flip_cw[c] = mask;
        else flip_ccw[c] = mask;
      end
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

  function automatic int total_injected();
    int total;
    total = 0;
    for (int c = 0; c < N; c++) total += injected[c][0] + injected[c][1];
    return total;
  endfunction

  task automatic drain(input int limit);
    int waited;
    traffic_on = 1'b0;
    waited = 0;
    while (pending() != 0 && waited < limit) begin
      clocks(1);
      waited++;
    end
    if (pending() != 0) error($sformatf("%0d flits never delivered", pending()));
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
      if (ras_crc[c] != 0 || ras_replay[c] != 0)
        error($sformatf("stop %0d reported link events on clean links", c));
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
    replays = 0;
    for (int c = 0; c < N; c++) replays += ras_replay[c];
    if (naks_seen != 0) error($sformatf("%0d replay requests after idle errors only", naks_seen));
    if (replays != 0) error("replay failure after idle errors only");
    $display("ring: %0d idle flits corrupted, %0d replay requests", errors_forced, naks_seen);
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

  // the reverse link_index of link 0 to 1 fails for longer than the replay timer, so the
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
  endtask

  // a dead link raises a replay failure and recovers when it comes back
  task automatic test_dead_link();
    inject_permille = 300;
    traffic_on = 1'b1;
    clocks(200);
    hold_wire[2*0+CW] = 1'b1;
    clocks(6 * REPLAY_TIMEOUT * 4);
    hold_wire[2*0+CW] = 1'b0;
    drain(20000);
    if (ras_replay[0] == 0) error("no replay failure from stop 0");
    if (ras_crc[1] == 0) error("no crc error from stop 1");
    $display("ring: dead link gave %0d replay failures and %0d crc errors", ras_replay[0],
             ras_crc[1]);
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
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    for (int c = 0; c < N; c++) begin
      flip_cw[c]  = '0;
      flip_ccw[c] = '0;
    end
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
      "rewind_under_load": test_rewind_under_load();
      "bypass": test_bypass();
      "circled": test_circled();
      "ack_during_replay": test_ack_during_replay();
      "dead_link": test_dead_link();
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
