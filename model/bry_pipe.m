-- Berehynia-LL replay and reorder pipelines, cycle level, one direction

const
  SEQ_N: 8;       -- sequence space
  HALF: 4;        -- window limit, also the depth of the sequence map
  TOK_N: 16;      -- payload token space
  REPLAY_N: 3;    -- replay entries
  REORDER_N: 2;   -- reorder entries, must divide SEQ_N
  FWD_DLY: 2;     -- forward channel delay in cycles
  REV_DLY: 2;     -- reverse header path delay in cycles

type
  seq_t: 0..SEQ_N-1;
  dist_t: 0..SEQ_N-1;
  tok_t: 0..TOK_N-1;
  entry_t: 0..REPLAY_N-1;
  mapidx_t: 0..HALF-1;
  slot_t: 0..REORDER_N-1;
  row_t: 0..1;
  kind_t: enum { NULLF, DATAF };
  slotk_t: enum { S_NULL, S_NEW, S_RESEND };
  nakmode_t: enum { SINGLE, RANGE };
  inmode_t: enum { IN_DROP, IN_CUT, IN_STORE };
  rel_t: enum { RL_IDLE, RL_ROW0, RL_ROW1 };

  wrow_t: record        -- one row on the forward channel
    v: boolean;
    kind: kind_t;
    row: row_t;
    seq: seq_t;         -- DATA: sequence, NULL: next sequence (row 0 only)
    tok: tok_t;         -- DATA only
  end;

  hdr_t: record         -- ack and NAK fields on the reverse path
    v: boolean;
    ack: seq_t;
    nakv: boolean;
    nakm: nakmode_t;
    naks: seq_t;
  end;

  mapent_t: record
    valid: boolean;
    entry: entry_t;
  end;

var
  ph: row_t;                                    -- cycle within the flit slot

  -- replay unit
  next: seq_t;
  tok: tok_t;
  base: seq_t;                                  -- free walker position, oldest possibly held
  cum: seq_t;                                   -- everything before cum may be freed
  sk_on: boolean;                               -- SACK run still to free
  sk_pos: seq_t;
  sk_end: seq_t;
  smap: array [mapidx_t] of mapent_t;           -- indexed by seq mod HALF
  flist: array [0..REPLAY_N-1] of entry_t;
  fcnt: 0..REPLAY_N;
  sram: array [entry_t] of array [row_t] of tok_t;
  wh_v: boolean;                                -- write-holding register (row 1)
  wh_e: entry_t;
  wh_d: tok_t;
  rd_d: tok_t;                                  -- SRAM read data, valid the cycle after the read
  cur_k: slotk_t;                               -- slot on the wire
  cur_seq: seq_t;
  cur_e: entry_t;
  cur_tok: tok_t;
  cur_lost: boolean;
  rs_on: boolean;
  rs_pos: seq_t;
  rs_end: seq_t;
  nh_on: boolean;                               -- NAK holdoff running for nh_seq
  nh_seq: seq_t;
  full_hold: boolean;

  -- channels
  fw: array [0..FWD_DLY-1] of wrow_t;
  rv: array [0..REV_DLY-1] of hdr_t;

  -- reorder unit
  rel: seq_t;
  exp: seq_t;
  known: seq_t;                                 -- undefined unless beyond exp
  valid: array [slot_t] of boolean;
  buf: array [slot_t] of array [row_t] of tok_t;
  in_mode: inmode_t;                            -- decision for the arriving flit's row 1
  in_slot: slot_t;
  in_tok: tok_t;
  rl_st: rel_t;
  rl_slot: slot_t;
  rl_d: tok_t;
  out_tok: tok_t;                               -- next token expected at the output
  out_row: row_t;

function Dist(a: seq_t; b: seq_t): dist_t;
begin
  return (b + SEQ_N - a) % SEQ_N;
end;

function Add(a: seq_t; d: dist_t): seq_t;
begin
  return (a + d) % SEQ_N;
end;

function Inc(a: seq_t): seq_t;
begin
  return (a + 1) % SEQ_N;
end;

function Dec(a: seq_t): seq_t;
begin
  return (a + SEQ_N - 1) % SEQ_N;
end;

-- A sequence is held when it lies in [base, next) and its map entry is valid
function IsHeld(s: seq_t): boolean;
begin
  return Dist(base, s) < Dist(base, next) & smap[s % HALF].valid;
end;

-- Receiver header state
procedure FillHeader(var h: hdr_t);
var n1: seq_t;
    s: seq_t;
    first: dist_t;
begin
  undefine h;
  h.v := true;
  if isundefined(known) then
    h.ack := Dec(exp);
    h.nakv := false;
  else
    h.nakv := true;
    h.naks := exp;
    n1 := Inc(exp);
    if Dist(rel, n1) < REORDER_N & valid[n1 % REORDER_N] then
      h.nakm := SINGLE;
      s := n1;
      while Dist(rel, Inc(s)) < REORDER_N & valid[Inc(s) % REORDER_N] do
        s := Inc(s);
      endwhile;
      h.ack := s;
    elsif known = n1 then
      h.nakm := SINGLE;
      h.ack := exp;
    else
      h.nakm := RANGE;
      first := Dist(exp, known);
      for d: dist_t do
        if d >= 2 & d < first & Dist(rel, Add(exp, d)) < REORDER_N then
          if valid[Add(exp, d) % REORDER_N] then
            first := d;
          endif;
        endif;
      endfor;
      h.ack := Add(exp, first - 1);
    endif;
  endif;
end;

procedure NoteKnown(n: seq_t; e: seq_t);
begin
  -- e: expected sequence after this cycle
  if Dist(e, n) != 0 & Dist(e, n) <= HALF then
    if isundefined(known) then
      known := n;
    elsif Dist(e, n) > Dist(e, known) then
      known := n;
    endif;
  endif;
end;

procedure UsePort(var port: boolean);
begin
  assert !port "replay SRAM read and write in one cycle";
  port := true;
end;

procedure Output(t: tok_t; r: row_t; var busy: boolean);
begin
  assert !busy "two rows to unpack in one cycle";
  busy := true;
  assert r = out_row "row order broken at the output";
  assert t = out_tok "delivery out of order, duplicated or lost";
  if r = 1 then
    out_tok := (out_tok + 1) % TOK_N;
    out_row := 0;
  else
    out_row := 1;
  endif;
end;

function EntryFree(x: entry_t): boolean;
begin
  for i := 0 to REPLAY_N - 1 do
    if i < fcnt then
      if flist[i] = x then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

procedure FreeSeq(s: seq_t);
var x: entry_t;
begin
  if smap[s % HALF].valid then
    x := smap[s % HALF].entry;
    for i := 0 to REPLAY_N - 1 do
      if i < fcnt then
        assert flist[i] != x "entry freed twice";
      endif;
    endfor;
    smap[s % HALF].valid := false;
    undefine smap[s % HALF].entry;
    -- a free entry's rows are dead: reads of them are errors from here on
    undefine sram[x];
    flist[fcnt] := x;
    fcnt := fcnt + 1;
  endif;
end;


-- Rotation: every sequence moves by sh and every token by th (th = sh mod SEQ_N),
-- and the tables indexed by sequence move with them. The protocol only compares
-- sequences and tokens modulo their spaces, so states that differ by a rotation
-- behave alike; keeping the free walker at sequence 0 folds them into one.
function RS(x: seq_t; sh: seq_t): seq_t;
begin
  return (x + SEQ_N - sh) % SEQ_N;
end;

function RT(x: tok_t; th: tok_t): tok_t;
begin
  return (x + TOK_N - th) % TOK_N;
end;

procedure RotSeq(var x: seq_t; sh: seq_t);
begin
  if !isundefined(x) then
    x := RS(x, sh);
  endif;
end;

procedure RotTok(var x: tok_t; th: tok_t);
begin
  if !isundefined(x) then
    x := RT(x, th);
  endif;
end;

procedure Normalize();
var sh: seq_t;
    th: tok_t;
    m: array [mapidx_t] of mapent_t;
    v: array [slot_t] of boolean;
    b: array [slot_t] of array [row_t] of tok_t;
begin
  sh := base;
  th := (tok + TOK_N - Dist(base, next)) % TOK_N;

  RotSeq(next, sh);
  RotSeq(base, sh);
  RotSeq(cum, sh);
  RotSeq(sk_pos, sh);
  RotSeq(sk_end, sh);
  RotSeq(cur_seq, sh);
  RotSeq(rs_pos, sh);
  RotSeq(rs_end, sh);
  RotSeq(nh_seq, sh);
  RotSeq(rel, sh);
  RotSeq(exp, sh);
  RotSeq(known, sh);
  RotTok(tok, th);
  RotTok(wh_d, th);
  RotTok(rd_d, th);
  RotTok(cur_tok, th);
  RotTok(in_tok, th);
  RotTok(rl_d, th);
  RotTok(out_tok, th);
  for x: entry_t do
    for r: row_t do
      RotTok(sram[x][r], th);
    endfor;
  endfor;
  for i := 0 to FWD_DLY - 1 do
    RotSeq(fw[i].seq, sh);
    RotTok(fw[i].tok, th);
  endfor;
  for i := 0 to REV_DLY - 1 do
    RotSeq(rv[i].ack, sh);
    RotSeq(rv[i].naks, sh);
  endfor;

  -- tables indexed by sequence
  for i: mapidx_t do
    m[i] := smap[(i + sh) % HALF];
  endfor;
  smap := m;
  for i: slot_t do
    v[i] := valid[(i + sh) % REORDER_N];
    b[i] := buf[(i + sh) % REORDER_N];
  endfor;
  valid := v;
  buf := b;
  for r: row_t do
    for i: slot_t do
      RotTok(buf[i][r], th);
    endfor;
  endfor;
  if !isundefined(in_slot) then
    in_slot := (in_slot + REORDER_N - sh % REORDER_N) % REORDER_N;
  endif;
  if !isundefined(rl_slot) then
    rl_slot := (rl_slot + REORDER_N - sh % REORDER_N) % REORDER_N;
  endif;
end;

ruleset avail: boolean; lose: boolean; rlose: boolean; tmo: boolean; hx: boolean; fx: boolean do
rule "clock"
  (ph = 1 | (!avail & !tmo))
  & (ph = 0 | !lose)
  & (ph = 0 | !rlose)
  & (nh_on | !hx) & (ph = 0 | !hx)
  & (full_hold | !fx) & (ph = 0 | !fx)
  & (!tmo | (!rs_on & !full_hold & base != next))
==>
var
  o: wrow_t;
  a: wrow_t;
  h: hdr_t;
  busy: boolean;
  port: boolean;
  base0: seq_t;
  next0: seq_t;
  rel0: seq_t;
  exp0: seq_t;
  nk: slotk_t;
  ns: seq_t;
  ne: entry_t;
  nt: tok_t;
  found: boolean;
  s: seq_t;
  x: entry_t;
  w1: boolean;
  start: seq_t;
  d: dist_t;
  p: dist_t;
  rlstart: boolean;
begin
  base0 := base;
  next0 := next;
  rel0 := rel;
  exp0 := exp;
  busy := false;
  port := false;

  ------------------------------------------------------------------
  -- Replay: row on the wire this cycle
  undefine o;
  o.v := true;
  o.row := ph;
  if ph = 0 then
    cur_lost := lose;
  endif;
  if cur_k = S_NULL then
    o.kind := NULLF;
    if ph = 0 then
      o.seq := cur_seq;
    endif;
  else
    o.kind := DATAF;
    o.seq := cur_seq;
    if cur_k = S_NEW then
      o.tok := cur_tok;
    else
      o.tok := rd_d;
    endif;
  endif;
  if cur_lost then
    undefine o;
    o.v := false;
  endif;

  ------------------------------------------------------------------
  -- Replay: SRAM port, first cycle of the slot
  if ph = 0 then
    undefine rd_d;
    if cur_k = S_NEW then
      assert !wh_v "row 0 write with a held row pending";
      sram[cur_e][0] := cur_tok;
      UsePort(port);
    elsif cur_k = S_RESEND then
      -- read row 1, bypassing the held row when it is this entry's
      if wh_v & wh_e = cur_e then
        rd_d := wh_d;
      else
        rd_d := sram[cur_e][1];
      endif;
      UsePort(port);
    elsif wh_v then
      if !EntryFree(wh_e) then
        sram[wh_e][1] := wh_d;
      endif;
      wh_v := false;
      undefine wh_e;
      undefine wh_d;
      UsePort(port);
    endif;
  endif;

  ------------------------------------------------------------------
  -- Replay: free walker, one sequence a cycle
  if base != cum then
    FreeSeq(base);
    base := Inc(base);
  elsif sk_on then
    if Dist(base, sk_pos) < Dist(base, next) then
      FreeSeq(sk_pos);
    endif;
    if sk_pos = sk_end then
      sk_on := false;
      undefine sk_pos;
      undefine sk_end;
    else
      sk_pos := Inc(sk_pos);
    endif;
  endif;

  ------------------------------------------------------------------
  -- Replay: second cycle, choose the next slot and read its row 0
  if ph = 1 then
    if tmo then
      full_hold := true;
      rs_on := true;
      rs_pos := base0;
      rs_end := Dec(next0);
    endif;

    nk := S_NULL;
    undefine ne;
    undefine nt;
    if rs_on then
      found := false;
      start := rs_pos;
      if Dist(base0, rs_pos) >= Dist(base0, next0) then
        start := base0;
      endif;
      if Dist(base0, rs_end) < Dist(base0, next0) & Dist(base0, start) <= Dist(base0, rs_end) then
        for k := 0 to HALF - 1 do
          if !found & k <= Dist(start, rs_end) then
            s := Add(start, k);
            if smap[s % HALF].valid then
              found := true;
              ns := s;
            endif;
          endif;
        endfor;
      endif;
      if found then
        nk := S_RESEND;
        ne := smap[ns % HALF].entry;
        if ns = rs_end then
          rs_on := false;
          undefine rs_pos;
          undefine rs_end;
        else
          rs_pos := Inc(ns);
        endif;
      else
        rs_on := false;
        undefine rs_pos;
        undefine rs_end;
      endif;
    endif;
    if nk = S_NULL & avail & fcnt > 0 & Dist(base0, next0) < HALF then
      nk := S_NEW;
      ne := flist[0];
      for i := 0 to REPLAY_N - 2 do
        if i + 1 < fcnt then
          flist[i] := flist[i + 1];
        endif;
      endfor;
      fcnt := fcnt - 1;
      undefine flist[fcnt];
      assert !smap[next0 % HALF].valid "sequence map slot still in use";
      smap[next0 % HALF].valid := true;
      smap[next0 % HALF].entry := ne;
      ns := next0;
      nt := tok;
      next := Inc(next0);
      tok := (tok + 1) % TOK_N;
    endif;
    if nk = S_NULL then
      ns := next0;
    endif;

    -- SRAM port: row 1 of a new flit against row 0 of a resend
    w1 := cur_k = S_NEW;
    undefine rd_d;
    if nk = S_RESEND then
      rd_d := sram[ne][0];
      UsePort(port);
      if w1 then
        assert !wh_v "second row for the write-holding register";
        wh_v := true;
        wh_e := cur_e;
        wh_d := cur_tok;
      endif;
    elsif w1 then
      assert !wh_v "row 1 write with a held row pending";
      sram[cur_e][1] := cur_tok;
      UsePort(port);
    elsif wh_v then
      if !EntryFree(wh_e) then
        sram[wh_e][1] := wh_d;
      endif;
      wh_v := false;
      undefine wh_e;
      undefine wh_d;
      UsePort(port);
    endif;

    cur_k := nk;
    cur_seq := ns;
    undefine cur_e;
    undefine cur_tok;
    if nk != S_NULL then
      cur_e := ne;
    endif;
    if nk = S_NEW then
      cur_tok := nt;
    endif;
    undefine cur_lost;
  endif;

  ------------------------------------------------------------------
  -- Replay: header from the reverse path
  h := rv[REV_DLY - 1];
  if h.v then
    if !h.nakv then
      assert Dist(base0, Inc(h.ack)) <= Dist(base0, next0) "ack beyond the last sequence sent";
      if Dist(base, Inc(h.ack)) > Dist(base, cum) then
        cum := Inc(h.ack);
      endif;
    else
      assert Dist(base0, h.naks) < Dist(base0, next0) "NAK outside the window";
      assert smap[h.naks % HALF].valid "protocol error: NAK for an unheld sequence";
      d := Dist(h.naks, h.ack);
      assert Dist(base0, h.naks) + d < Dist(base0, next0) "NAK ack beyond the last sequence sent";
      if Dist(base, h.naks) > Dist(base, cum) then
        cum := h.naks;
      endif;
      if h.nakm = SINGLE & d > 0 then
        sk_on := true;
        sk_pos := Inc(h.naks);
        sk_end := h.ack;
      endif;
      if !rs_on & !(nh_on & nh_seq = h.naks) then
        nh_on := true;
        nh_seq := h.naks;
        rs_on := true;
        rs_pos := h.naks;
        if h.nakm = SINGLE then
          rs_end := h.naks;
        else
          rs_end := h.ack;
        endif;
      endif;
    endif;
  endif;

  -- Replay: holdoff timers
  if hx then
    nh_on := false;
    undefine nh_seq;
  endif;
  if fx then
    full_hold := false;
  endif;

  ------------------------------------------------------------------
  -- Reorder: release engine, one flit every two cycles
  rlstart := false;
  if rl_st = RL_ROW0 then
    Output(rl_d, 0, busy);
    rl_d := buf[rl_slot][1];
    undefine buf[rl_slot][1];
    rl_st := RL_ROW1;
  elsif rl_st = RL_ROW1 then
    Output(rl_d, 1, busy);
    rl_st := RL_IDLE;
    undefine rl_d;
    undefine rl_slot;
  endif;
  if rl_st = RL_IDLE & rel0 != exp0 then
    rlstart := true;
    assert valid[rel0 % REORDER_N] "release of an empty slot";
    rl_slot := rel0 % REORDER_N;
    rl_d := buf[rl_slot][0];
    undefine buf[rl_slot][0];
    rl_st := RL_ROW0;
    valid[rl_slot] := false;
    rel := Inc(rel0);
  endif;

  -- Reorder: arriving row
  a := fw[FWD_DLY - 1];
  if a.v & a.row = 0 then
    in_mode := IN_DROP;
    undefine in_slot;
    undefine in_tok;
    if a.kind = NULLF then
      assert Dist(exp0, a.seq) <= HALF "NULL next sequence behind the expected one";
      NoteKnown(a.seq, exp);
    else
      d := Dist(exp0, a.seq);
      p := Dist(rel0, a.seq);
      if d >= HALF then
        -- duplicate behind the expected sequence
      elsif p >= REORDER_N then
        NoteKnown(Inc(a.seq), exp);
      elsif valid[a.seq % REORDER_N] then
        assert buf[a.seq % REORDER_N][0] = a.tok "duplicate differs from held flit";
      elsif a.seq = exp0 & rel0 = exp0 & rl_st = RL_IDLE & !rlstart then
        in_mode := IN_CUT;
        in_tok := a.tok;
        Output(a.tok, 0, busy);
        rel := Inc(exp0);
        exp := Inc(exp0);
      else
        in_mode := IN_STORE;
        in_slot := a.seq % REORDER_N;
        in_tok := a.tok;
        buf[in_slot][0] := a.tok;
        valid[in_slot] := true;
      endif;
      -- find the first missing sequence
      while Dist(rel, exp) < REORDER_N & valid[exp % REORDER_N] do
        exp := Inc(exp);
      endwhile;
      if in_mode = IN_STORE & a.seq != exp0 then
        NoteKnown(Inc(a.seq), exp);
      endif;
    endif;
    if !isundefined(known) then
      if Dist(exp, known) = 0 | Dist(exp, known) > HALF then
        undefine known;
      endif;
    endif;
  elsif a.v & a.row = 1 then
    if in_mode = IN_CUT then
      assert a.tok = in_tok "row 1 from another flit";
      Output(a.tok, 1, busy);
    elsif in_mode = IN_STORE then
      assert a.tok = in_tok "row 1 from another flit";
      buf[in_slot][1] := a.tok;
    endif;
    in_mode := IN_DROP;
    undefine in_slot;
    undefine in_tok;
  endif;

  ------------------------------------------------------------------
  -- Channels
  for i := FWD_DLY - 1 to 1 by -1 do
    fw[i] := fw[i - 1];
  endfor;
  fw[0] := o;
  for i := REV_DLY - 1 to 1 by -1 do
    rv[i] := rv[i - 1];
  endfor;
  undefine rv[0];
  rv[0].v := false;
  if ph = 0 & !rlose then
    -- header sampled after this cycle's sequence check
    FillHeader(rv[0]);
  endif;

  ph := 1 - ph;
  Normalize();
end;
endruleset;

startstate
begin
  ph := 0;
  next := 0;
  tok := 0;
  base := 0;
  cum := 0;
  sk_on := false;
  undefine sk_pos;
  undefine sk_end;
  for i: mapidx_t do
    smap[i].valid := false;
    undefine smap[i].entry;
  endfor;
  for i := 0 to REPLAY_N - 1 do
    flist[i] := i;
  endfor;
  fcnt := REPLAY_N;
  undefine sram;
  wh_v := false;
  undefine wh_e;
  undefine wh_d;
  undefine rd_d;
  cur_k := S_NULL;
  cur_seq := 0;
  undefine cur_e;
  undefine cur_tok;
  undefine cur_lost;
  rs_on := false;
  undefine rs_pos;
  undefine rs_end;
  nh_on := false;
  undefine nh_seq;
  full_hold := false;
  for i := 0 to FWD_DLY - 1 do
    undefine fw[i];
    fw[i].v := false;
  endfor;
  for i := 0 to REV_DLY - 1 do
    undefine rv[i];
    rv[i].v := false;
  endfor;
  rel := 0;
  exp := 0;
  undefine known;
  for i: slot_t do
    valid[i] := false;
  endfor;
  undefine buf;
  in_mode := IN_DROP;
  undefine in_slot;
  undefine in_tok;
  rl_st := RL_IDLE;
  undefine rl_slot;
  undefine rl_d;
  out_tok := 0;
  out_row := 0;
end;

-- Tables agree: every entry is mapped or free, exactly once
invariant "replay entries all mapped or free"
  fcnt + (smap[0].valid ? 1 : 0) + (smap[1].valid ? 1 : 0)
       + (smap[2].valid ? 1 : 0) + (smap[3].valid ? 1 : 0) = REPLAY_N;

invariant "map valid only inside the window"
  forall i: mapidx_t do
    smap[i].valid -> exists k: dist_t do
      k < Dist(base, next) & Add(base, k) % HALF = i
    endexists
  endforall;

invariant "outstanding within half the space"
  Dist(base, next) <= HALF;

liveness "every sent flit delivered and freed"
  base = next & fcnt = REPLAY_N & !rs_on & rel = next & exp = next
  & rl_st = RL_IDLE & out_tok = tok & !wh_v;

-- Cases the run must reach
cover "write-holding register in use"
  wh_v;

cover "row 1 read bypassed from the write-holding register"
  ph = 0 & cur_k = S_RESEND & wh_v & wh_e = cur_e;

cover "cut-through"
  in_mode = IN_CUT;

cover "release and a stored arrival in one flit time"
  rl_st != RL_IDLE & in_mode = IN_STORE;

cover "SACK run being freed"
  sk_on;

cover "RANGE NAK on the reverse path"
  rv[REV_DLY - 1].v & rv[REV_DLY - 1].nakv & rv[REV_DLY - 1].nakm = RANGE;

cover "flit dropped beyond the reorder window"
  !isundefined(known) & Dist(rel, known) > REORDER_N;
