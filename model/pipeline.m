-- transmit and receive pipeline of one ring link direction, one rule firing per clock

const
  SEQ_MOD: 4;
  WINDOW: 2;
  CREDITS: 1;
  CREDIT_MOD: 2;
  TAG_MOD: 2;
  TIMEOUT: 16;
  REPLAY_COST_MAX: 18;
  FAULTS: 2;

type
  seq_t: 0..SEQ_MOD-1;
  vc_t: 0..1;
  tag_t: 0..TAG_MOD-1;
  credit_t: 0..CREDITS;
  count_t: 0..CREDIT_MOD-1;
  slot_t: 0..WINDOW-1;
  kind_t: enum { IDLE, DATA };
  inject_t: 0..2;
  cost_t: 0..REPLAY_COST_MAX+1;

  flit_t: record
    kind: kind_t;
    seq: seq_t;
    vc: vc_t;
    tag: tag_t;
  end;

  entry_t: record
    vc: vc_t;
    tag: tag_t;
  end;

  rev_flit_t: record
    ack: seq_t;
    nak: boolean;
    freed: array [vc_t] of count_t;
  end;

var
  -- sender
  next_seq: seq_t;
  ack_seq: seq_t;
  tx_ptr: seq_t;
  replay: array [slot_t] of entry_t;
  credits: array [vc_t] of credit_t;
  freed_seen: array [vc_t] of count_t;
  send_tag: array [vc_t] of tag_t;
  timer: 0..TIMEOUT-1;
  tx_out: flit_t;
  rev_in: rev_flit_t;
  rev_in_ok: boolean;

  -- receiver
  rx_in: flit_t;
  rx_in_ok: boolean;
  expected: seq_t;
  in_gap: boolean;
  nak_pending: boolean;
  held: array [vc_t] of credit_t;
  freed: array [vc_t] of count_t;
  accept_tag: array [vc_t] of tag_t;
  rev_out: rev_flit_t;

  -- observer
  faults_left: 0..FAULTS;
  measuring: boolean;
  single_fault: boolean;
  lost_seq: seq_t;
  cost: cost_t;

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function unaccepted(v: vc_t): 0..WINDOW;
var n: 0..WINDOW;
var s: seq_t;
begin
  n := 0;
  s := expected;
  while s != next_seq do
    if replay[s % WINDOW].vc = v then
      n := n + 1;
    end;
    s := (s + 1) % SEQ_MOD;
  end;
  return n;
end;

ruleset inject: inject_t; ready0: boolean; ready1: boolean; hit_fwd: boolean; hit_rev: boolean do
  rule "clock"
    (!hit_fwd & !hit_rev) | (hit_fwd != hit_rev & faults_left > 0)
  ==>
  var n_next_seq: seq_t;
  var n_ack_seq: seq_t;
  var n_tx_ptr: seq_t;
  var n_timer: 0..TIMEOUT-1;
  var n_tx_out: flit_t;
  var n_expected: seq_t;
  var n_in_gap: boolean;
  var n_nak_pending: boolean;
  var n_rev_out: rev_flit_t;
  var ready: array [vc_t] of boolean;
  var d: seq_t;
  var delta: count_t;
  var rewind: boolean;
  var progress: boolean;
  var inject_vc: vc_t;
  begin
    ready[0] := ready0;
    ready[1] := ready1;
    n_next_seq := next_seq;
    n_ack_seq := ack_seq;
    n_tx_ptr := tx_ptr;
    n_expected := expected;
    n_in_gap := in_gap;
    n_nak_pending := nak_pending;
    rewind := false;
    progress := false;

    -- observer
    if measuring then
      if cost <= REPLAY_COST_MAX then
        cost := cost + 1;
      end;
    end;

    -- receive check on the input register
    if rx_in_ok then
      d := dist(rx_in.seq, expected);
      if rx_in.kind = DATA then
        if d = 0 then
          assert held[rx_in.vc] < CREDITS "flit without a credit";
          assert rx_in.tag = accept_tag[rx_in.vc] "flit out of order";
          held[rx_in.vc] := held[rx_in.vc] + 1;
          accept_tag[rx_in.vc] := (accept_tag[rx_in.vc] + 1) % TAG_MOD;
          n_expected := (expected + 1) % SEQ_MOD;
          n_in_gap := false;
          if measuring & rx_in.seq = lost_seq then
            assert !single_fault | cost <= REPLAY_COST_MAX "replay cost above the bound";
            measuring := false;
            single_fault := false;
            lost_seq := 0;
            cost := 0;
          end;
        elsif d < WINDOW then
          if !in_gap then
            n_nak_pending := true;
            n_in_gap := true;
          end;
        end;
      else
        assert d <= WINDOW "idle sequence outside the window";
        if d > 0 & !in_gap then
          n_nak_pending := true;
          n_in_gap := true;
        end;
      end;
    elsif rx_in.kind = DATA & dist(rx_in.seq, expected) = 0 & !measuring then
      measuring := true;
      single_fault := true;
      lost_seq := rx_in.seq;
      cost := 0;
    end;

    -- delivery out of the vc buffers
    for v: vc_t do
      if ready[v] & held[v] > 0 then
        held[v] := held[v] - 1;
        freed[v] := (freed[v] + 1) % CREDIT_MOD;
      end;
    end;

    -- reverse flit from the receiver registers
    n_rev_out.ack := expected;
    n_rev_out.nak := nak_pending;
    for v: vc_t do
      n_rev_out.freed[v] := freed[v];
    end;
    if nak_pending then
      n_nak_pending := false;
    end;

    -- injection into the replay buffer
    if inject > 0 then
      inject_vc := inject - 1;
      if dist(next_seq, ack_seq) < WINDOW & credits[inject_vc] > 0 then
        replay[next_seq % WINDOW].vc := inject_vc;
        replay[next_seq % WINDOW].tag := send_tag[inject_vc];
        send_tag[inject_vc] := (send_tag[inject_vc] + 1) % TAG_MOD;
        credits[inject_vc] := credits[inject_vc] - 1;
        n_next_seq := (next_seq + 1) % SEQ_MOD;
      end;
    end;

    -- sender takes the reverse input register
    if rev_in_ok then
      assert dist(rev_in.ack, ack_seq) <= dist(next_seq, ack_seq) "acknowledgement outside the window";
      if rev_in.ack != ack_seq then
        progress := true;
      end;
      n_ack_seq := rev_in.ack;
      if rev_in.nak then
        n_tx_ptr := rev_in.ack;
        rewind := true;
      elsif dist(tx_ptr, ack_seq) < dist(rev_in.ack, ack_seq) then
        n_tx_ptr := rev_in.ack;
      end;
      for v: vc_t do
        delta := (rev_in.freed[v] + CREDIT_MOD - freed_seen[v]) % CREDIT_MOD;
        assert credits[v] + delta <= CREDITS "credit return beyond the buffer";
        credits[v] := credits[v] + delta;
        freed_seen[v] := rev_in.freed[v];
      end;
    end;

    -- replay timer
    if n_ack_seq = next_seq | progress | rewind then
      n_timer := 0;
    elsif timer = TIMEOUT - 1 then
      n_timer := 0;
      n_tx_ptr := n_ack_seq;
    else
      n_timer := timer + 1;
    end;

    -- transmit stage, replay before new flits
    if tx_ptr != next_seq then
      n_tx_out.kind := DATA;
      n_tx_out.seq := tx_ptr;
      n_tx_out.vc := replay[tx_ptr % WINDOW].vc;
      n_tx_out.tag := replay[tx_ptr % WINDOW].tag;
      if n_tx_ptr = tx_ptr then
        n_tx_ptr := (tx_ptr + 1) % SEQ_MOD;
      end;
    else
      n_tx_out.kind := IDLE;
      n_tx_out.seq := tx_ptr;
      undefine n_tx_out.vc;
      undefine n_tx_out.tag;
    end;

    -- wires and faults
    if (hit_fwd | hit_rev) then
      faults_left := faults_left - 1;
      if measuring then
        single_fault := false;
      end;
    end;
    rx_in := tx_out;
    rx_in_ok := !hit_fwd;
    rev_in := rev_out;
    rev_in_ok := !hit_rev;

    next_seq := n_next_seq;
    ack_seq := n_ack_seq;
    tx_ptr := n_tx_ptr;
    timer := n_timer;
    tx_out := n_tx_out;
    expected := n_expected;
    in_gap := n_in_gap;
    nak_pending := n_nak_pending;
    rev_out := n_rev_out;
  end;
end;

startstate
begin
  next_seq := 0;
  ack_seq := 0;
  tx_ptr := 0;
  for i: slot_t do
    undefine replay[i];
  end;
  for v: vc_t do
    credits[v] := CREDITS;
    freed_seen[v] := 0;
    send_tag[v] := 0;
    held[v] := 0;
    freed[v] := 0;
    accept_tag[v] := 0;
  end;
  timer := 0;
  tx_out.kind := IDLE;
  tx_out.seq := 0;
  undefine tx_out.vc;
  undefine tx_out.tag;
  rx_in := tx_out;
  rx_in_ok := true;
  expected := 0;
  in_gap := false;
  nak_pending := false;
  rev_out.ack := 0;
  rev_out.nak := false;
  rev_out.freed[0] := 0;
  rev_out.freed[1] := 0;
  rev_in := rev_out;
  rev_in_ok := true;
  faults_left := FAULTS;
  measuring := false;
  single_fault := false;
  lost_seq := 0;
  cost := 0;
end;

invariant "replay pointer inside the window"
  dist(tx_ptr, ack_seq) <= dist(next_seq, ack_seq);

invariant "credits conserved"
  forall v: vc_t do
    credits[v] + unaccepted(v) + held[v]
      + (freed[v] + CREDIT_MOD - freed_seen[v]) % CREDIT_MOD = CREDITS
  end;

liveness "link drains"
  ack_seq = next_seq & tx_ptr = next_seq & held[0] = 0 & held[1] = 0
    & credits[0] = CREDITS & credits[1] = CREDITS;
