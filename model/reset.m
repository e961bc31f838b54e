-- go-back-N link pair with the link reset handshake, over lossy wires in both directions

const
  SEQ_MOD: 4;
  WINDOW: 2;
  CREDITS: 1;
  CREDIT_MOD: 2;
  TAG_MOD: 2;
  FWD_CAP: 2;
  REV_CAP: 2;
  LIFE_MOD: 4;
  FAILS: 3;

  -- a down end follows a reset of the other generation when the flit's peer-seen bit is clear,
  -- at either end; false gives the rule that only the counter-clockwise end follows, always
  FOLLOW_FRESH_ONLY: true;

type
  seq_t: 0..SEQ_MOD-1;
  dist_t: 0..SEQ_MOD-1;
  vc_t: 0..1;
  tag_t: 0..TAG_MOD-1;
  credit_t: 0..CREDITS;
  count_t: 0..CREDIT_MOD-1;
  slot_t: 0..WINDOW-1;
  gen_t: 0..1;
  life_t: 0..LIFE_MOD-1;
  pair_t: 0..LIFE_MOD;
  side_t: enum { TX_END, RX_END };
  kind_t: enum { IDLE, DATA, RESET };

  -- handshake state of one end
  end_t: record
    up: boolean;
    gen: gen_t;
    seen: boolean;
    discarding: boolean;
  end;

  -- life is a ghost: the up period of the sender that a flit belongs to, or the one that the
  -- receiver's up period has taken flits of
  fwd_flit_t: record
    kind: kind_t;
    gen: gen_t;
    seen: boolean;
    seq: seq_t;
    vc: vc_t;
    tag: tag_t;
    life: life_t;
  end;

  rev_flit_t: record
    kind: kind_t;
    gen: gen_t;
    seen: boolean;
    ack: seq_t;
    nak: boolean;
    freed: array [vc_t] of count_t;
    life: pair_t;
  end;

  entry_t: record
    vc: vc_t;
    tag: tag_t;
  end;

var
  ends: array [side_t] of end_t;
  follower: side_t;
  fails: 0..FAILS;

  -- sender, with the ghost count of its up periods
  next_seq: seq_t;
  ack_seq: seq_t;
  tx_ptr: seq_t;
  replay: array [slot_t] of entry_t;
  credits: array [vc_t] of credit_t;
  freed_seen: array [vc_t] of count_t;
  send_tag: array [vc_t] of tag_t;
  tx_life: life_t;

  -- wires, oldest first
  fwd: array [0..FWD_CAP-1] of fwd_flit_t;
  fwd_count: 0..FWD_CAP;
  rev: array [0..REV_CAP-1] of rev_flit_t;
  rev_count: 0..REV_CAP;

  -- receiver, with the ghost sender periods that its present and last up periods took flits of
  expected: seq_t;
  in_gap: boolean;
  nak_pending: boolean;
  held: array [vc_t] of credit_t;
  freed: array [vc_t] of count_t;
  accept_tag: array [vc_t] of tag_t;
  rx_pair: pair_t;
  rx_last: pair_t;

function dist(a: seq_t; b: seq_t): dist_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function outstanding(): dist_t;
begin
  return dist(next_seq, ack_seq);
end;

-- flits of one vc sent once and not yet taken by the receiver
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

-- wires

procedure push_fwd(f: fwd_flit_t);
begin
  fwd[fwd_count] := f;
  fwd_count := fwd_count + 1;
end;

procedure pop_fwd();
begin
  for i := 0 to FWD_CAP - 2 do
    fwd[i] := fwd[i + 1];
  end;
  undefine fwd[FWD_CAP - 1];
  fwd_count := fwd_count - 1;
end;

procedure push_rev(r: rev_flit_t);
begin
  rev[rev_count] := r;
  rev_count := rev_count + 1;
end;

procedure pop_rev();
begin
  for i := 0 to REV_CAP - 2 do
    rev[i] := rev[i + 1];
  end;
  undefine rev[REV_CAP - 1];
  rev_count := rev_count - 1;
end;

function wire_free(s: side_t): boolean;
begin
  if s = TX_END then
    return fwd_count < FWD_CAP;
  else
    return rev_count < REV_CAP;
  end;
end;

-- link state at its reset values

procedure clear_sender();
begin
  next_seq := 0;
  ack_seq := 0;
  tx_ptr := 0;
  undefine replay;
  for v: vc_t do
    credits[v] := CREDITS;
    freed_seen[v] := 0;
    send_tag[v] := 0;
  end;
end;

procedure clear_receiver();
begin
  expected := 0;
  in_gap := false;
  nak_pending := false;
  for v: vc_t do
    held[v] := 0;
    freed[v] := 0;
    accept_tag[v] := 0;
  end;
end;

-- handshake

procedure end_pairing();
begin
  if rx_pair != LIFE_MOD then
    rx_last := rx_pair;
  end;
  rx_pair := LIFE_MOD;
end;

-- going down discards what the end holds and targets the other generation
procedure go_down(s: side_t; peer_seen: boolean);
begin
  ends[s].up := false;
  ends[s].gen := 1 - ends[s].gen;
  ends[s].seen := peer_seen;
  ends[s].discarding := true;
  if s = TX_END then
    clear_sender();
    tx_life := (tx_life + 1) % LIFE_MOD;
  else
    clear_receiver();
    end_pairing();
  end;
end;

-- the flit that causes a restart is not processed further
procedure restart(s: side_t);
begin
  ends[s].up := true;
  ends[s].seen := false;
end;

procedure take_reset(s: side_t; g: gen_t; peer_seen: boolean);
begin
  if ends[s].up then
    if g = ends[s].gen then
      assert peer_seen "reset without peer-seen at a live end";
      cover "trailing reset at a live end" true;
    else
      go_down(s, true);
    end;
  elsif g = ends[s].gen then
    ends[s].seen := true;
    if peer_seen & !ends[s].discarding then
      restart(s);
    end;
  elsif (FOLLOW_FRESH_ONLY & !peer_seen) | (!FOLLOW_FRESH_ONLY & s = follower) then
    cover "reset of the other generation followed" true;
    ends[s].gen := g;
    ends[s].seen := true;
  end;
end;

-- a good non-reset flit of generation g; true if the link rules take it
function take_link_flit(s: side_t; g: gen_t; data: boolean): boolean;
begin
  if ends[s].up then
    assert g = ends[s].gen "flit of the other generation at a live end";
    return true;
  end;
  if g = ends[s].gen then
    if !ends[s].discarding then
      cover "restart on a data flit" data;
      restart(s);
    end;
  else
    cover "data flit of the other generation at a down end" data;
  end;
  return false;
end;

procedure send_reset(s: side_t; peer_seen: boolean);
var f: fwd_flit_t;
var r: rev_flit_t;
begin
  if s = TX_END then
    undefine f;
    f.kind := RESET;
    f.gen := ends[s].gen;
    f.seen := peer_seen;
    push_fwd(f);
  else
    undefine r;
    r.kind := RESET;
    r.gen := ends[s].gen;
    r.seen := peer_seen;
    push_rev(r);
  end;
end;

ruleset s: side_t do
  -- a transmitter of either direction reaches the replay failure limit, which the model lets
  -- happen at any time while the end is up
  rule "link fails"
    ends[s].up & fails < FAILS
  ==>
  begin
    fails := fails + 1;
    go_down(s, false);
  end;

  rule "discards finished"
    !ends[s].up & ends[s].discarding
  ==>
  begin
    ends[s].discarding := false;
  end;

  -- a down end sends a reset flit every cycle
  rule "send reset flit"
    !ends[s].up & wire_free(s)
  ==>
  begin
    send_reset(s, ends[s].seen);
  end;

end;

-- sender rules

ruleset v: vc_t do
  rule "queue new flit"
    ends[TX_END].up & outstanding() < WINDOW & credits[v] > 0
  ==>
  begin
    replay[next_seq % WINDOW].vc := v;
    replay[next_seq % WINDOW].tag := send_tag[v];
    send_tag[v] := (send_tag[v] + 1) % TAG_MOD;
    credits[v] := credits[v] - 1;
    next_seq := (next_seq + 1) % SEQ_MOD;
  end;
end;

rule "send data flit"
  ends[TX_END].up & tx_ptr != next_seq & fwd_count < FWD_CAP
==>
var f: fwd_flit_t;
begin
  undefine f;
  f.kind := DATA;
  f.gen := ends[TX_END].gen;
  f.seq := tx_ptr;
  f.vc := replay[tx_ptr % WINDOW].vc;
  f.tag := replay[tx_ptr % WINDOW].tag;
  f.life := tx_life;
  push_fwd(f);
  tx_ptr := (tx_ptr + 1) % SEQ_MOD;
end;

rule "send idle flit"
  ends[TX_END].up & tx_ptr = next_seq & fwd_count = 0
==>
var f: fwd_flit_t;
begin
  undefine f;
  f.kind := IDLE;
  f.gen := ends[TX_END].gen;
  f.seq := tx_ptr;
  f.life := tx_life;
  push_fwd(f);
end;

rule "replay timer"
  ends[TX_END].up & outstanding() > 0
==>
begin
  tx_ptr := ack_seq;
end;

rule "take reverse flit"
  rev_count > 0
==>
var r: rev_flit_t;
var delta: count_t;
begin
  r := rev[0];
  pop_rev();

  if r.kind = RESET then
    take_reset(TX_END, r.gen, r.seen);
  elsif take_link_flit(TX_END, r.gen, false) then
    assert r.life = LIFE_MOD | r.life = tx_life "counts of another period taken";
    assert dist(r.ack, ack_seq) <= outstanding() "acknowledgement outside the window";
    if dist(tx_ptr, ack_seq) < dist(r.ack, ack_seq) then
      tx_ptr := r.ack;
    end;
    ack_seq := r.ack;
    if r.nak then
      tx_ptr := r.ack;
    end;
    for v: vc_t do
      delta := (r.freed[v] + CREDIT_MOD - freed_seen[v]) % CREDIT_MOD;
      assert credits[v] + delta <= CREDITS "credit return beyond the buffer";
      credits[v] := credits[v] + delta;
      freed_seen[v] := r.freed[v];
    end;
  end;
end;

-- wire faults

rule "corrupt forward flit"
  fwd_count > 0
==>
begin
  pop_fwd();
end;

rule "corrupt reverse flit"
  rev_count > 0
==>
begin
  pop_rev();
end;

-- receiver rules

rule "take forward flit"
  fwd_count > 0
==>
var f: fwd_flit_t;
var d: dist_t;
begin
  f := fwd[0];
  pop_fwd();

  if f.kind = RESET then
    take_reset(RX_END, f.gen, f.seen);
  elsif take_link_flit(RX_END, f.gen, f.kind = DATA) then
    d := dist(f.seq, expected);
    if f.kind = DATA then
      if d = 0 then
        if rx_pair = LIFE_MOD then
          assert f.life != rx_last "flit of an earlier period accepted after a restart";
          rx_pair := f.life;
        else
          assert f.life = rx_pair "flits of two periods accepted";
        end;
        assert held[f.vc] < CREDITS "flit without a credit";
        assert f.tag = accept_tag[f.vc] "flit out of order";
        held[f.vc] := held[f.vc] + 1;
        accept_tag[f.vc] := (accept_tag[f.vc] + 1) % TAG_MOD;
        expected := (expected + 1) % SEQ_MOD;
        in_gap := false;
        cover "flit accepted after two restarts" rx_pair = 2;
      elsif d < WINDOW then
        if !in_gap then
          nak_pending := true;
          in_gap := true;
        end;
      end;
    else
      assert d <= WINDOW "idle sequence outside the window";
      if d > 0 & !in_gap then
        nak_pending := true;
        in_gap := true;
      end;
    end;
  end;
end;

rule "send reverse flit"
  ends[RX_END].up & rev_count = 0
==>
var r: rev_flit_t;
begin
  undefine r;
  r.kind := IDLE;
  r.gen := ends[RX_END].gen;
  r.ack := expected;
  r.nak := nak_pending;
  for v: vc_t do
    r.freed[v] := freed[v];
  end;
  r.life := rx_pair;
  push_rev(r);
  nak_pending := false;
end;

ruleset v: vc_t do
  rule "deliver flit"
    held[v] > 0
  ==>
  begin
    held[v] := held[v] - 1;
    freed[v] := (freed[v] + 1) % CREDIT_MOD;
  end;
end;

-- the counter-clockwise end of the pair is the receiver when data goes clockwise, and the
-- sender when it goes counter-clockwise
ruleset f: side_t do
  startstate
  begin
    for s: side_t do
      ends[s].up := true;
      ends[s].gen := 0;
      ends[s].seen := false;
      ends[s].discarding := false;
    end;
    follower := f;
    fails := 0;
    clear_sender();
    clear_receiver();
    tx_life := 0;
    rx_pair := 0;
    rx_last := LIFE_MOD;
    undefine fwd;
    fwd_count := 0;
    undefine rev;
    rev_count := 0;
  end;
end;

-- a live sender and a receiver paired with its period share one window
invariant "receiver inside the sender window"
  ends[TX_END].up & ends[RX_END].up & rx_pair = tx_life
    -> dist(expected, ack_seq) <= outstanding();

invariant "replay pointer inside the window"
  ends[TX_END].up -> dist(tx_ptr, ack_seq) <= outstanding();

invariant "credits conserved"
  ends[TX_END].up & ends[RX_END].up & rx_pair = tx_life ->
    forall v: vc_t do
      credits[v] + unaccepted(v) + held[v]
        + (freed[v] + CREDIT_MOD - freed_seen[v]) % CREDIT_MOD = CREDITS
    end;

invariant "live ends of one period share a generation"
  ends[TX_END].up & ends[RX_END].up & rx_pair = tx_life -> ends[TX_END].gen = ends[RX_END].gen;

cover "down ends targeting different generations"
  !ends[TX_END].up & !ends[RX_END].up & ends[TX_END].gen != ends[RX_END].gen;

liveness "pair up and drained"
  ends[TX_END].up & ends[RX_END].up & (rx_pair = tx_life | rx_pair = LIFE_MOD)
    & ack_seq = next_seq & tx_ptr = next_seq & held[0] = 0 & held[1] = 0
    & credits[0] = CREDITS & credits[1] = CREDITS;
