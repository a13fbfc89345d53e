-- Berehynia-LL link protocol at message level

const
  -- sizes
  SEQ_N: 8;            -- sequence space (3-bit sequence numbers)
  HALF: 4;             -- window limit: distance from the oldest held flit
  TOK_N: 16;           -- payload token space, twice the sequence space
  REPLAY_N: 3;         -- replay buffer entries
  REORDER_N: 2;        -- reorder buffer entries, must divide SEQ_N
  CHAN_N: 2;           -- flits in flight per direction

  -- run options (run.sh sets them per run)
  PEER_RESET: false;   -- peer reset rule enabled
  RETRAIN: true;       -- retrain rule enabled
  SESSION_FLITS: 0;    -- new DATA flits per session, 0 for no limit
  NORMALIZE: true;     -- fold rotations of the sequence space (never with PEER_RESET)
  CHECK_DRAIN: true;   -- check that every state can drain
  BOTH_DIRS: false;    -- DATA both ways; otherwise endpoint 1 returns NULL flits only
  QUIET: true;         -- a reset endpoint receives nothing for one round trip

type
  seq_t: 0..SEQ_N-1;
  dist_t: 0..SEQ_N-1;
  tok_t: 0..TOK_N-1;
  entry_t: scalarset(REPLAY_N);
  slot_t: 0..REORDER_N-1;
  ep_t: 0..1;
  kind_t: enum { NULLF, DATAF };
  lstate_t: enum { FRESH, SYNC, RUN };
  nakmode_t: enum { SINGLE, RANGE };

  flit_t: record
    kind: kind_t;
    ls: lstate_t;
    seq: seq_t;        -- DATA: sequence number, NULL in RUN: next sequence
    tok: tok_t;        -- DATA only
    ack: seq_t;        -- header fields below are defined in RUN only
    nakv: boolean;
    nakm: nakmode_t;
    naks: seq_t;
  end;

  chan_t: record
    cnt: 0..CHAN_N;
    f: array [0..CHAN_N-1] of flit_t;
  end;

  mapent_t: record
    valid: boolean;
    entry: entry_t;
  end;

  tx_t: record
    next: seq_t;
    tok: tok_t;
    smap: array [seq_t] of mapent_t;
    data: array [entry_t] of tok_t;
    fcnt: 0..REPLAY_N;
    flist: array [0..REPLAY_N-1] of entry_t;
    rs_on: boolean;
    rs_pos: seq_t;
    rs_end: seq_t;
    hold_on: boolean;
    hold_seq: seq_t;
    full_hold: boolean;
  end;

  rx_t: record
    rel: seq_t;                         -- release point
    exp: seq_t;                         -- lowest sequence not received
    valid: array [slot_t] of boolean;
    data: array [slot_t] of tok_t;
    known: seq_t;                       -- every sequence below it was sent; undefined when not beyond exp
    tok: tok_t;                         -- next token expected at the output
  end;

  ep_rec: record
    ls: lstate_t;
    quiet: boolean;                     -- just out of reset, not yet receiving
    tx: tx_t;
    rx: rx_t;
  end;

var
  ep: array [ep_t] of ep_rec;
  link: array [ep_t] of chan_t;         -- link[e] carries the flits that e sends

-- Modular helpers

function Dist(a: seq_t; b: seq_t): dist_t;
begin
  return (b + SEQ_N - a) % SEQ_N;
end;

function Inc(a: seq_t): seq_t;
begin
  return (a + 1) % SEQ_N;
end;

function Dec(a: seq_t): seq_t;
begin
  return (a + SEQ_N - 1) % SEQ_N;
end;

function Add(a: seq_t; d: dist_t): seq_t;
begin
  return (a + d) % SEQ_N;
end;

-- Reset state

procedure ResetTx(var t: tx_t);
var i: 0..REPLAY_N;
begin
  t.next := 0;
  t.tok := 0;
  for s: seq_t do
    t.smap[s].valid := false;
    undefine t.smap[s].entry;
  endfor;
  i := 0;
  for x: entry_t do
    undefine t.data[x];
    t.flist[i] := x;
    i := i + 1;
  endfor;
  t.fcnt := REPLAY_N;
  t.rs_on := false;
  undefine t.rs_pos;
  undefine t.rs_end;
  t.hold_on := false;
  undefine t.hold_seq;
  t.full_hold := false;
end;

procedure ResetRx(var r: rx_t);
begin
  r.rel := 0;
  r.exp := 0;
  for i: slot_t do
    r.valid[i] := false;
    undefine r.data[i];
  endfor;
  undefine r.known;
  r.tok := 0;
end;

procedure ResetEp(var p: ep_rec);
begin
  p.ls := FRESH;
  p.quiet := false;
  ResetTx(p.tx);
  ResetRx(p.rx);
end;

procedure Push(var c: chan_t; var f: flit_t);
begin
  assert c.cnt < CHAN_N "channel overflow";
  c.f[c.cnt] := f;
  c.cnt := c.cnt + 1;
end;

procedure Pop(var c: chan_t);
begin
  for i := 0 to CHAN_N - 2 do
    c.f[i] := c.f[i + 1];
  endfor;
  undefine c.f[CHAN_N - 1];
  c.cnt := c.cnt - 1;
end;

-- Sender tables

function Oldest(var t: tx_t): seq_t;
var s: seq_t;
begin
  for d := 0 to HALF - 1 do
    s := (t.next + SEQ_N - HALF + d) % SEQ_N;
    if t.smap[s].valid then
      return s;
    endif;
  endfor;
  return t.next;
end;

function Held(var t: tx_t): 0..SEQ_N;
var n: 0..SEQ_N;
begin
  n := 0;
  for s: seq_t do
    if t.smap[s].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure FreeSeq(var t: tx_t; s: seq_t);
var e: entry_t;
begin
  if t.smap[s].valid then
    e := t.smap[s].entry;
    for i := 0 to REPLAY_N - 1 do
      if i < t.fcnt then
        assert t.flist[i] != e "entry freed twice";
      endif;
    endfor;
    t.smap[s].valid := false;
    undefine t.smap[s].entry;
    undefine t.data[e];
    t.flist[t.fcnt] := e;
    t.fcnt := t.fcnt + 1;
    assert Held(t) + t.fcnt = REPLAY_N "replay entry neither mapped nor free";
  endif;
end;

-- End a resend when nothing held is left in its remaining range
procedure TrimResend(var t: tx_t);
var found: boolean;
begin
  if t.rs_on then
    found := false;
    for d := 0 to Dist(t.rs_pos, t.rs_end) do
      if t.smap[Add(t.rs_pos, d)].valid then
        found := true;
      endif;
    endfor;
    if !found then
      t.rs_on := false;
      undefine t.rs_pos;
      undefine t.rs_end;
    endif;
  endif;
end;

procedure StartResend(var t: tx_t; first: seq_t; last: seq_t);
begin
  t.rs_on := true;
  t.rs_pos := first;
  t.rs_end := last;
  TrimResend(t);
end;

-- Receiver header state: ack, NAK and SACK
procedure FillHeader(var f: flit_t; var r: rx_t);
var n1: seq_t;
    s: seq_t;
    first: dist_t;
begin
  if isundefined(r.known) then
    f.ack := Dec(r.exp);
    f.nakv := false;
    undefine f.nakm;
    undefine f.naks;
  else
    f.nakv := true;
    f.naks := r.exp;
    n1 := Inc(r.exp);
    if Dist(r.rel, n1) < REORDER_N & r.valid[n1 % REORDER_N] then
      -- SINGLE: run received from nak_seq+1
      f.nakm := SINGLE;
      s := n1;
      while Dist(r.rel, Inc(s)) < REORDER_N & r.valid[Inc(s) % REORDER_N] do
        s := Inc(s);
      endwhile;
      f.ack := s;
    elsif r.known = n1 then
      -- SINGLE: only nak_seq is known missing
      f.nakm := SINGLE;
      f.ack := r.exp;
    else
      -- RANGE: nak_seq through the flit before the next one held or known
      f.nakm := RANGE;
      first := Dist(r.exp, r.known);
      for d: dist_t do
        if d >= 2 & d < first & Dist(r.rel, Add(r.exp, d)) < REORDER_N then
          if r.valid[Add(r.exp, d) % REORDER_N] then
            first := d;
          endif;
        endif;
      endfor;
      f.ack := Add(r.exp, first - 1);
    endif;
  endif;
end;

procedure MakeFlit(var f: flit_t; var p: ep_rec; k: kind_t);
begin
  undefine f;
  f.kind := k;
  f.ls := p.ls;
  if p.ls = RUN then
    FillHeader(f, p.rx);
  endif;
end;

-- Receiver

procedure NoteKnown(var r: rx_t; n: seq_t);
begin
  -- n: every sequence below n has been sent
  if Dist(r.exp, n) != 0 then
    if isundefined(r.known) then
      r.known := n;
    elsif Dist(r.exp, n) > Dist(r.exp, r.known) then
      r.known := n;
    endif;
  endif;
end;

procedure Deliver(var r: rx_t; k: tok_t);
begin
  assert k = r.tok "delivery out of order, duplicated or lost";
  r.tok := (r.tok + 1) % TOK_N;
end;

procedure AdvanceExp(var r: rx_t);
begin
  while Dist(r.rel, r.exp) < REORDER_N & r.valid[r.exp % REORDER_N] do
    r.exp := Inc(r.exp);
  endwhile;
  assert Dist(r.rel, r.exp) <= REORDER_N "in-order run beyond the reorder window";
  if !isundefined(r.known) then
    if r.known = r.exp then
      undefine r.known;
    endif;
  endif;
end;

procedure RxData(var r: rx_t; s: seq_t; k: tok_t);
var p: dist_t;
begin
  if Dist(r.exp, s) >= HALF then
    -- duplicate behind the expected sequence
    if Dist(r.rel, s) < Dist(r.rel, r.exp) then
      assert r.data[s % REORDER_N] = k "duplicate differs from held flit";
    endif;
  else
    p := Dist(r.rel, s);
    if p >= REORDER_N then
      -- too far ahead: drop, NAK as a range later
      NoteKnown(r, Inc(s));
    elsif r.valid[s % REORDER_N] then
      assert r.data[s % REORDER_N] = k "duplicate differs from held flit";
    elsif s = r.exp & r.rel = r.exp then
      -- cut-through when nothing waits for release
      Deliver(r, k);
      r.rel := Inc(r.rel);
      r.exp := Inc(r.exp);
      AdvanceExp(r);
    else
      r.valid[s % REORDER_N] := true;
      r.data[s % REORDER_N] := k;
      NoteKnown(r, Inc(s));
      AdvanceExp(r);
    endif;
  endif;
end;

procedure RxNull(var r: rx_t; n: seq_t);
begin
  assert Dist(r.exp, n) <= HALF "NULL next sequence behind the expected one";
  NoteKnown(r, n);
end;

-- Sender: header from the peer
procedure ApplyHeader(var t: tx_t; var f: flit_t);
var lo: seq_t;
    span: dist_t;
    a: dist_t;
    n: dist_t;
begin
  lo := Oldest(t);
  span := Dist(lo, t.next);
  if !f.nakv then
    a := Dist(lo, Inc(f.ack));
    assert a <= span "ack beyond the last sequence sent";
    for d: dist_t do
      if d < a then
        FreeSeq(t, Add(lo, d));
      endif;
    endfor;
  else
    n := Dist(lo, f.naks);
    assert n < span "NAK beyond the last sequence sent";
    for d: dist_t do
      if d < n then
        FreeSeq(t, Add(lo, d));
      endif;
    endfor;
    assert t.smap[f.naks].valid "protocol error: NAK for an unheld sequence";
    a := Dist(f.naks, f.ack);
    assert n + a < span "NAK ack beyond the last sequence sent";
    if f.nakm = SINGLE then
      for d: dist_t do
        if d >= 1 & d <= a then
          FreeSeq(t, Add(f.naks, d));
        endif;
      endfor;
    endif;
    TrimResend(t);
    -- act on the NAK unless a resend runs or the holdoff blocks it
    if !t.rs_on & !(t.hold_on & t.hold_seq = f.naks) then
      t.hold_on := true;
      t.hold_seq := f.naks;
      if f.nakm = SINGLE then
        StartResend(t, f.naks, f.naks);
      else
        StartResend(t, f.naks, f.ack);
      endif;
    endif;
  endif;
  TrimResend(t);
end;


-- Rotation of one direction: every sequence moves by sh and every token by th,
-- and the tables indexed by sequence move with them. The protocol compares
-- sequences and tokens only modulo their spaces, so rotated states behave alike.
-- Resets restart sequences at 0 and break this, so it is used only without them.
procedure RotSeq(var x: seq_t; sh: seq_t);
begin
  if !isundefined(x) then
    x := (x + SEQ_N - sh) % SEQ_N;
  endif;
end;

procedure RotTok(var x: tok_t; th: tok_t);
begin
  if !isundefined(x) then
    x := (x + TOK_N - th) % TOK_N;
  endif;
end;

procedure Normalize(e: ep_t; o: ep_t);
var sh: seq_t;
    th: tok_t;
    m: array [seq_t] of mapent_t;
    v: array [slot_t] of boolean;
    b: array [slot_t] of tok_t;
begin
  alias t: ep[e].tx; r: ep[o].rx do
    sh := Oldest(t);
    th := (t.tok + TOK_N - Dist(sh, t.next)) % TOK_N;
    if sh != 0 | th != 0 then
      RotSeq(t.next, sh);
      RotTok(t.tok, th);
      for q: seq_t do
        m[q] := t.smap[(q + sh) % SEQ_N];
      endfor;
      t.smap := m;
      for x: entry_t do
        RotTok(t.data[x], th);
      endfor;
      RotSeq(t.rs_pos, sh);
      RotSeq(t.rs_end, sh);
      RotSeq(t.hold_seq, sh);
      RotSeq(r.rel, sh);
      RotSeq(r.exp, sh);
      RotSeq(r.known, sh);
      RotTok(r.tok, th);
      for i: slot_t do
        v[i] := r.valid[(i + sh) % REORDER_N];
        if isundefined(r.data[(i + sh) % REORDER_N]) then
          undefine b[i];
        else
          b[i] := r.data[(i + sh) % REORDER_N];
        endif;
      endfor;
      r.valid := v;
      r.data := b;
      for i: slot_t do
        RotTok(r.data[i], th);
      endfor;
      for i := 0 to CHAN_N - 1 do
        if i < link[e].cnt then
          RotSeq(link[e].f[i].seq, sh);
          RotTok(link[e].f[i].tok, th);
        endif;
        if i < link[o].cnt then
          RotSeq(link[o].f[i].ack, sh);
          RotSeq(link[o].f[i].naks, sh);
        endif;
      endfor;
    endif;
  endalias;
end;

procedure NormalizeAll();
begin
  if NORMALIZE then
    Normalize(0, 1);
    if BOTH_DIRS then
      Normalize(1, 0);
    endif;
  endif;
end;

-- Rules

ruleset e: ep_t do

  rule "send resend flit"
    ep[e].ls = RUN & ep[e].tx.rs_on & link[e].cnt < CHAN_N
  ==>
  var f: flit_t;
      s: seq_t;
      found: boolean;
  begin
    alias t: ep[e].tx do
      found := false;
      for d := 0 to Dist(t.rs_pos, t.rs_end) do
        if !found & t.smap[Add(t.rs_pos, d)].valid then
          found := true;
          s := Add(t.rs_pos, d);
        endif;
      endfor;
      assert found "resend running with nothing held";
      MakeFlit(f, ep[e], DATAF);
      f.seq := s;
      f.tok := t.data[t.smap[s].entry];
      Push(link[e], f);
      if s = t.rs_end then
        t.rs_on := false;
        undefine t.rs_pos;
        undefine t.rs_end;
      else
        t.rs_pos := Inc(s);
        TrimResend(t);
      endif;
    endalias;
    NormalizeAll();
  endrule;

  rule "send new DATA flit"
    (BOTH_DIRS | e = 0)
    & (SESSION_FLITS = 0 | ep[e].tx.tok < SESSION_FLITS)
    & ep[e].ls = RUN & !ep[e].tx.rs_on & link[e].cnt < CHAN_N & ep[e].tx.fcnt > 0
    & Dist(Oldest(ep[e].tx), ep[e].tx.next) < HALF
  ==>
  var f: flit_t;
      x: entry_t;
  begin
    alias t: ep[e].tx do
      x := t.flist[0];
      for i := 0 to REPLAY_N - 2 do
        if i + 1 < t.fcnt then
          t.flist[i] := t.flist[i + 1];
        endif;
      endfor;
      t.fcnt := t.fcnt - 1;
      undefine t.flist[t.fcnt];
      assert !t.smap[t.next].valid "sequence reused while held";
      for q: seq_t do
        if t.smap[q].valid then
          assert t.smap[q].entry != x "free entry still mapped";
        endif;
      endfor;
      t.smap[t.next].valid := true;
      t.smap[t.next].entry := x;
      t.data[x] := t.tok;
      MakeFlit(f, ep[e], DATAF);
      f.seq := t.next;
      f.tok := t.tok;
      Push(link[e], f);
      t.next := Inc(t.next);
      t.tok := (t.tok + 1) % TOK_N;
      assert Dist(Oldest(t), t.next) <= HALF "outstanding sequences beyond half the space";
      assert Held(t) + t.fcnt = REPLAY_N "replay entry neither mapped nor free";
    endalias;
    NormalizeAll();
  endrule;

  -- a NULL flit fills an idle slot, so it only goes into an empty channel
  rule "send NULL flit"
    !ep[e].tx.rs_on & link[e].cnt = 0
  ==>
  var f: flit_t;
  begin
    MakeFlit(f, ep[e], NULLF);
    if ep[e].ls = RUN then
      f.seq := ep[e].tx.next;
    endif;
    Push(link[e], f);
    NormalizeAll();
  endrule;

  rule "lose flit"
    link[e].cnt > 0
  ==>
  begin
    Pop(link[e]);
    NormalizeAll();
  endrule;

  rule "release flit"
    ep[e].ls = RUN & ep[e].rx.rel != ep[e].rx.exp
  ==>
  begin
    alias r: ep[e].rx do
      assert r.valid[r.rel % REORDER_N] "release of an empty slot";
      Deliver(r, r.data[r.rel % REORDER_N]);
      r.valid[r.rel % REORDER_N] := false;
      undefine r.data[r.rel % REORDER_N];
      r.rel := Inc(r.rel);
    endalias;
    NormalizeAll();
  endrule;

  rule "NAK holdoff expires"
    ep[e].tx.hold_on
  ==>
  begin
    ep[e].tx.hold_on := false;
    undefine ep[e].tx.hold_seq;
    NormalizeAll();
  endrule;

  rule "full resend holdoff expires"
    ep[e].tx.full_hold
  ==>
  begin
    ep[e].tx.full_hold := false;
    NormalizeAll();
  endrule;

  rule "replay timeout"
    ep[e].ls = RUN & !ep[e].tx.rs_on & !ep[e].tx.full_hold & Held(ep[e].tx) > 0
  ==>
  begin
    alias t: ep[e].tx do
      t.full_hold := true;
      StartResend(t, Oldest(t), Dec(t.next));
    endalias;
    NormalizeAll();
  endrule;

  rule "peer reset"
    PEER_RESET & !ep[e].quiet
  ==>
  begin
    ResetEp(ep[e]);
    ep[e].quiet := QUIET;
    NormalizeAll();
  endrule;

  ruleset o: ep_t do
    rule "receive flit"
      e != o & link[o].cnt > 0
    ==>
    var f: flit_t;
        go: boolean;
    begin
      f := link[o].f[0];
      Pop(link[o]);
      go := !ep[e].quiet;

      -- link-state handshake
      if go then
        switch ep[e].ls
        case FRESH:
          if f.ls = RUN then
            go := false;
          else
            ep[e].ls := SYNC;
          endif;
        case SYNC:
          if f.ls != FRESH then
            ep[e].ls := RUN;
          endif;
        case RUN:
          if f.ls = FRESH then
            ResetEp(ep[e]);
            go := false;
          endif;
        endswitch;
      endif;

      if go then
        if f.kind = DATAF then
          assert f.ls = RUN "DATA flit outside RUN";
          assert ep[e].ls = RUN "DATA flit accepted outside RUN";
        endif;
        if ep[e].ls = RUN & f.ls = RUN then
          ApplyHeader(ep[e].tx, f);
          if f.kind = DATAF then
            RxData(ep[e].rx, f.seq, f.tok);
          else
            RxNull(ep[e].rx, f.seq);
          endif;
        endif;
      endif;
      NormalizeAll();
    endrule;

    -- a reset endpoint receives again one round trip after its reset
    rule "reset quiet time ends"
      e != o & ep[e].quiet & link[e].cnt = 0
    ==>
    begin
      while link[o].cnt > 0 do
        Pop(link[o]);
      endwhile;
      ep[e].quiet := false;
      NormalizeAll();
    endrule;
  endruleset;

endruleset;

rule "retrain"
  RETRAIN
==>
begin
  for e: ep_t do
    while link[e].cnt > 0 do
      Pop(link[e]);
    endwhile;
    alias t: ep[e].tx do
      if ep[e].ls = RUN & !t.full_hold & Held(t) > 0 then
        t.full_hold := true;
        StartResend(t, Oldest(t), Dec(t.next));
      endif;
    endalias;
  endfor;
  NormalizeAll();
end;

startstate
begin
  for e: ep_t do
    ResetEp(ep[e]);
    link[e].cnt := 0;
    undefine link[e].f;
  endfor;
end;

-- Properties

-- The window, the entry count and the reorder window are asserted where they change
function PeerConsistent(var t: tx_t; var r: rx_t): boolean;
var lo: seq_t;
begin
  lo := Oldest(t);
  return Dist(lo, r.exp) <= Dist(lo, t.next)
         & (t.tok + TOK_N - r.tok) % TOK_N = Dist(r.rel, t.next);
end;

function Drained(var t: tx_t; var r: rx_t): boolean;
begin
  return t.fcnt = REPLAY_N & !t.rs_on & r.rel = t.next & r.exp = t.next;
end;

invariant "receiver between oldest held and next, tokens match"
  (ep[0].ls = RUN & ep[1].ls = RUN) ->
    (PeerConsistent(ep[0].tx, ep[1].rx) & PeerConsistent(ep[1].tx, ep[0].rx));

liveness "every sent flit delivered and freed"
  !CHECK_DRAIN
  | ep[0].ls = RUN & ep[1].ls = RUN & link[0].cnt = 0 & link[1].cnt = 0
  & Drained(ep[0].tx, ep[1].rx) & Drained(ep[1].tx, ep[0].rx);

-- Cases the run must reach
-- A one-flit SACK run frees too little for this below HALF entries
cover "window full while an entry is free"
  REPLAY_N < HALF
  | ep[0].ls = RUN & ep[0].tx.fcnt > 0 & Dist(Oldest(ep[0].tx), ep[0].tx.next) = HALF;

cover "RANGE NAK on the wire"
  link[1].cnt > 0 & link[1].f[0].ls = RUN & link[1].f[0].nakv & link[1].f[0].nakm = RANGE;

cover "SINGLE NAK with a SACK run on the wire"
  link[1].cnt > 0 & link[1].f[0].ls = RUN & link[1].f[0].nakv & link[1].f[0].nakm = SINGLE
  & link[1].f[0].ack != link[1].f[0].naks;

cover "flit dropped beyond the reorder window"
  !isundefined(ep[1].rx.known) & Dist(ep[1].rx.rel, ep[1].rx.known) > REORDER_N;

cover "release point behind the expected sequence"
  ep[1].rx.rel != ep[1].rx.exp;

cover "resend running"
  ep[0].tx.rs_on;
