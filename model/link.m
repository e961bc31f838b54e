-- go-back-N and credit protocol of one ring link direction over a lossy wire

const
  SEQ_MOD: 4;
  WINDOW: 2;
  CREDITS: 2;
  CREDIT_MOD: 4;
  TAG_MOD: 2;
  FWD_CAP: 2;

type
  seq_t: 0..SEQ_MOD-1;
  dist_t: 0..SEQ_MOD-1;
  vc_t: 0..1;
  tag_t: 0..TAG_MOD-1;
  credit_t: 0..CREDITS;
  count_t: 0..CREDIT_MOD-1;
  slot_t: 0..WINDOW-1;
  kind_t: enum { IDLE, DATA };

  fwd_flit_t: record
    kind: kind_t;
    seq: seq_t;
    vc: vc_t;
    tag: tag_t;
  end;

  rev_flit_t: record
    ack: seq_t;
    nak: boolean;
    freed: array [vc_t] of count_t;
  end;

  entry_t: record
    vc: vc_t;
    tag: tag_t;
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

  -- wires, oldest first
  fwd: array [0..FWD_CAP-1] of fwd_flit_t;
  fwd_count: 0..FWD_CAP;
  rev: rev_flit_t;
  rev_count: 0..1;

  -- receiver
  expected: seq_t;
  in_gap: boolean;
  nak_pending: boolean;
  held: array [vc_t] of credit_t;
  freed: array [vc_t] of count_t;
  accept_tag: array [vc_t] of tag_t;

function dist(a: seq_t; b: seq_t): dist_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function outstanding(): dist_t;
begin
  return dist(next_seq, ack_seq);
end;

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

procedure pop_rev();
begin
  undefine rev;
  rev_count := 0;
end;

procedure send_data(s: seq_t);
var f: fwd_flit_t;
begin
  f.kind := DATA;
  f.seq := s;
  f.vc := replay[s % WINDOW].vc;
  f.tag := replay[s % WINDOW].tag;
  push_fwd(f);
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

-- sender rules

-- a new flit is written to the replay buffer and leaves in sequence order behind any replay
ruleset v: vc_t do
  rule "queue new flit"
    outstanding() < WINDOW & credits[v] > 0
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
  tx_ptr != next_seq & fwd_count < FWD_CAP
==>
begin
  send_data(tx_ptr);
  tx_ptr := (tx_ptr + 1) % SEQ_MOD;
end;

-- an idle flit behind another flit on the wire adds nothing the model needs
rule "send idle flit"
  tx_ptr = next_seq & fwd_count = 0
==>
var f: fwd_flit_t;
begin
  f.kind := IDLE;
  f.seq := tx_ptr;
  undefine f.vc;
  undefine f.tag;
  push_fwd(f);
end;

-- the timer is free to fire at any time while flits are outstanding
rule "replay timer"
  outstanding() > 0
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
  r := rev;
  pop_rev();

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
  d := dist(f.seq, expected);

  if f.kind = DATA then
    if d = 0 then
      assert held[f.vc] < CREDITS "flit without a credit";
      assert f.tag = accept_tag[f.vc] "flit out of order";
      held[f.vc] := held[f.vc] + 1;
      accept_tag[f.vc] := (accept_tag[f.vc] + 1) % TAG_MOD;
      expected := (expected + 1) % SEQ_MOD;
      in_gap := false;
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

rule "send reverse flit"
  rev_count = 0
==>
begin
  rev.ack := expected;
  rev.nak := nak_pending;
  for v: vc_t do
    rev.freed[v] := freed[v];
  end;
  rev_count := 1;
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
  undefine fwd;
  fwd_count := 0;
  undefine rev;
  rev_count := 0;
  expected := 0;
  in_gap := false;
  nak_pending := false;
end;

invariant "receiver inside the sender window"
  dist(expected, ack_seq) <= outstanding();

invariant "replay pointer inside the window"
  dist(tx_ptr, ack_seq) <= outstanding();

invariant "credits conserved"
  forall v: vc_t do
    credits[v] + unaccepted(v) + held[v]
      + (freed[v] + CREDIT_MOD - freed_seen[v]) % CREDIT_MOD = CREDITS
  end;

liveness "link drains"
  ack_seq = next_seq & tx_ptr = next_seq & held[0] = 0 & held[1] = 0
    & credits[0] = CREDITS & credits[1] = CREDITS;
