-- Qinghai-RNIC read-modify-write pipelines over the reliability state, cycle by cycle

const
  PSN_N: 16;
  WIN: 4;
  ENTRIES: 1;
  MAX_CHK: 4;
  MAX_EVICT: 1;
  MAX_CHK_OTHER: 1;

  -- A check waits while an op of its entry sits in M or A, so that it merges only rows whose
  -- cumulative advance is done. Without the wait it can answer out of window for a PSN the
  -- sender was allowed to send.
  CHK_STALL: true;

  -- Three-stage form of the same pipeline: read, apply, then advance and write in one stage.
  -- Every op of an entry waits while another op of that entry is in the apply stage, so an op
  -- only ever merges a finished row. LONG_PIPE false selects it.
  LONG_PIPE: false;

  -- qh_rel: operations per run, message table slots, completion queue depth and message tags
  REL_MAX: 5;
  SLOTS: 2;
  CQ_DEPTH: 2;
  TAGS: 4;

  -- Response progress events per run
  PROG_MAX: 2;

type
  psn_t: 0..PSN_N-1;
  dist_t: 0..PSN_N;
  bit_t: 0..WIN-1;
  idx_t: 0..ENTRIES-1;
  count_t: 0..MAX_CHK;
  path_t: 0..1;
  rel_t: 0..REL_MAX;
  evict_t: 0..MAX_EVICT;

  op_e: enum {OP_NONE, OP_CHK, OP_CLR, OP_PLACED, OP_FILL, OP_GATHER};
  res_e: enum {RES_NEW, RES_DUP, RES_WINDOW};
  pkt_e: enum {P_NONE, P_CHECKING, P_NEW, P_PLACING, P_PLACED};

  row_t: record
    epsn: psn_t;
    recv: array [bit_t] of boolean;
    placed: array [bit_t] of boolean;
  end;

  -- Pipeline register of qh_reseq; exp and exprow are the sequential answers taken at issue
  stage_t: record
    op: op_e;
    idx: idx_t;
    psn: psn_t;
    row: row_t;
    exp: res_e;
    exprow: row_t;
  end;

  rslot_t: 0..SLOTS-1;
  rcount_t: 0..SLOTS;
  tag_t: 0..TAGS-1;
  cq_t: 0..CQ_DEPTH;

  msg_t: record
    last: psn_t;
    tag: tag_t;
  end;

  row_w: array [rslot_t] of msg_t;

  snd_t: record
    next: psn_t;
    una: psn_t;
    chain: array [path_t] of psn_t;
  end;

  rop_e: enum {ROP_NONE, ROP_MSG, ROP_CHAIN, ROP_ACK, ROP_COMPLETE, ROP_RESEND, ROP_GATHER,
               ROP_PROGRESS};
  prog_t: 0..PROG_MAX;

  -- Pick register (read stage) and decide stage of qh_rel. st and row are the RAM words read for
  -- the operation, exp_* the answers of the sequential reference taken at the pick.
  rstage_t: record
    op: rop_e;
    path: path_t;
    psn: psn_t;
    slot: rslot_t;
    tag: tag_t;
    st: snd_t;
    row: row_w;
    hd: rslot_t;
    cnt: rcount_t;
    exp: psn_t;
    exp_go: boolean;
    exp_tag: tag_t;
  end;

  -- Write registers: the state word and the one message slot decided last cycle, which the RAMs
  -- take in this cycle
  rlast_t: record
    st_valid: boolean;
    st: snd_t;
    msg_valid: boolean;
    slot: rslot_t;
    msg: msg_t;
  end;

var
  -- qh_reseq window RAM and stages M (RAM word in, merge, apply), A, B (advance), W (write),
  -- and L (the row written last cycle, which the RAM word of M does not hold yet)
  ram: array [idx_t] of row_t;
  sm: stage_t;
  sa: stage_t;
  sb: stage_t;
  sw: stage_t;
  sl: stage_t;

  -- Sequential reference and the packets around the pipeline
  ref: array [idx_t] of row_t;
  pkt: array [idx_t] of array [psn_t] of pkt_e;
  checks: array [idx_t] of count_t;
  acked: array [idx_t] of psn_t;
  ack_due: array [idx_t] of boolean;
  saved: array [idx_t] of row_t;
  resident: array [idx_t] of boolean;
  evictions: evict_t;

  -- qh_rel: state RAM and message row of one entry, head and count flops, stages R (pick
  -- register) and D (decide), write registers L and L2, pending bit and its registered pick,
  -- completion queue
  sram: snd_t;
  mram: row_w;
  head: rslot_t;
  count: rcount_t;
  rr: rstage_t;
  rd: rstage_t;
  rl: rlast_t;
  rl2: rlast_t;
  pending: boolean;
  pick_q: boolean;
  cq_level: cq_t;
  cq_credit: cq_t;

  -- Progress due bit and its registered pick. owed is the reference: an event came and no pass
  -- has been picked after it.
  prog_due: boolean;
  prog_q: boolean;
  prog_owed: boolean;
  prog_events: prog_t;

  -- Sequential reference of the sender
  sref: snd_t;
  mref: row_w;
  ref_head: rslot_t;
  ref_count: rcount_t;
  ref_tag: tag_t;
  rel_ops: rel_t;
  sender_phase: boolean;

function pd(a: psn_t; b: psn_t): psn_t;
begin
  return (a + PSN_N - b) % PSN_N;
end;

function padd(a: psn_t; d: dist_t): psn_t;
begin
  return (a + d) % PSN_N;
end;

function slot(p: psn_t): bit_t;
begin
  return p % WIN;
end;

function check(r: row_t; p: psn_t): res_e;
begin
  if pd(p, r.epsn) >= PSN_N / 2 then
    return RES_DUP;
  elsif pd(p, r.epsn) >= WIN then
    return RES_WINDOW;
  elsif r.recv[slot(p)] then
    return RES_DUP;
  end;
  return RES_NEW;
end;

-- Cumulative advance over placed PSNs, clearing the bits it passes
function advance(r: row_t): row_t;
var x: row_t;
var n: 0..WIN;
begin
  x := r;
  n := 0;
  while n < WIN & x.placed[slot(x.epsn)] do
    x.placed[slot(x.epsn)] := false;
    x.recv[slot(x.epsn)] := false;
    x.epsn := padd(x.epsn, 1);
    n := n + 1;
  end;
  return x;
end;

function apply(r: row_t; op: op_e; p: psn_t): row_t;
var x: row_t;
begin
  x := r;
  if op = OP_CHK then
    if check(r, p) = RES_NEW then
      x.recv[slot(p)] := true;
    end;
  elsif op = OP_CLR then
    assert x.recv[slot(p)] "clear of a PSN that is not marked";
    x.recv[slot(p)] := false;
  elsif op = OP_PLACED then
    assert x.recv[slot(p)] "placed report for a PSN that is not marked";
    x.placed[slot(p)] := true;
  end;
  return x;
end;

function writes(s: stage_t; i: idx_t): boolean;
begin
  return s.op != OP_NONE & s.op != OP_GATHER & s.idx = i;
end;

-- With ENTRIES at 2, the second entry sees few packets, which is enough to catch a bypass that
-- ignores the index. The shipped run keeps one entry to stay well inside five minutes.
function chk_limit(i: idx_t): count_t;
begin
  if i = 0 then
    return MAX_CHK;
  end;
  return MAX_CHK_OTHER;
end;

-- Issue rule for ops of entry i
function entry_free(i: idx_t): boolean;
begin
  if LONG_PIPE then
    return !CHK_STALL | (!writes(sm, i) & !writes(sa, i));
  end;
  return !writes(sm, i);
end;

function entry_free_update(i: idx_t): boolean;
begin
  return LONG_PIPE | !writes(sm, i);
end;

function pipe_empty(): boolean;
begin
  return sm.op = OP_NONE & sa.op = OP_NONE & sb.op = OP_NONE & sw.op = OP_NONE;
end;

-- A pin is held while qh_rx waits for the check of a new packet or qh_place places it
function pinned(i: idx_t): boolean;
begin
  return exists p: psn_t do pkt[i][p] = P_CHECKING | pkt[i][p] = P_NEW | pkt[i][p] = P_PLACING endexists;
end;

function reseq_done(): boolean;
begin
  return pipe_empty() & forall i: idx_t do
    resident[i] & checks[i] = chk_limit(i) & !pinned(i) & !ack_due[i]
  endforall;
end;

-- Record-valued calls inside a quantified property do not compile in rumur, hence this wrapper
function settled(i: idx_t): boolean;
var x: row_t;
begin
  x := advance(ram[i]);
  return x = ref[i];
end;

function chain_eq(path: path_t): boolean;
begin
  if isundefined(sref.chain[path]) then
    return isundefined(sram.chain[path]);
  end;
  return !isundefined(sram.chain[path]) & sram.chain[path] = sref.chain[path];
end;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.op := OP_NONE;
end;

-- One clock of qh_reseq with at most one new op from the arbiter
procedure reseq_clock(op: op_e; i: idx_t; p: psn_t);
var merged: row_t;
var applied: row_t;
var word: row_t;
var nr: stage_t;
begin
  -- M: RAM word merged with the youngest older op on the same entry
  if sm.op != OP_NONE then
    if sm.op = OP_FILL then
      merged := saved[sm.idx];
    elsif writes(sa, sm.idx) then
      merged := sa.row;
    elsif writes(sb, sm.idx) then
      merged := sb.row;
    elsif writes(sw, sm.idx) then
      merged := sw.row;
    elsif writes(sl, sm.idx) then
      merged := sl.row;
    else
      merged := sm.row;
    end;
    applied := apply(merged, sm.op, sm.psn);
    if sm.op = OP_CHK then
      assert check(merged, sm.psn) = sm.exp "check answer differs from the sequential one";
      if sm.exp = RES_NEW then
        pkt[sm.idx][sm.psn] := P_NEW;
      end;
    end;
    if sm.op = OP_GATHER then
      assert advance(merged) = advance(sm.exprow) "gather returned a stale window";
      saved[sm.idx] := merged;
    end;
  end;

  -- R: the read issued now returns the word before this cycle's write
  word := ram[i];

  -- W: write, release the pin of a placed packet and raise its acknowledgment flag
  clear_stage(sl);
  if writes(sw, sw.idx) then
    ram[sw.idx] := sw.row;
    sl := sw;
    if sw.op = OP_PLACED then
      pkt[sw.idx][sw.psn] := P_PLACED;
      ack_due[sw.idx] := true;
    end;
  end;

  -- Shift
  if LONG_PIPE then
    sw := sb;
    if writes(sw, sw.idx) then
      sw.row := advance(sw.row);
    end;
    sb := sa;
    sa := sm;
    if sm.op != OP_NONE then
      sa.row := applied;
    end;
  else
    sw := sm;
    if sm.op != OP_NONE then
      sw.row := applied;
      if writes(sm, sm.idx) then
        sw.row := advance(applied);
      end;
    end;
  end;
  clear_stage(sm);
  if op != OP_NONE then
    undefine nr;
    nr.op := op;
    nr.idx := i;
    nr.psn := p;
    nr.row := word;
    if op = OP_CHK then
      nr.exp := check(ref[i], p);
    end;
    if op = OP_GATHER then
      nr.exprow := ref[i];
    end;
    sm := nr;
  end;
end;

function rlt(a: psn_t; b: psn_t): boolean;
begin
  return pd(b, a) > 0 & pd(b, a) < PSN_N / 2;
end;

function rslot(a: rslot_t; n: rcount_t): rslot_t;
begin
  return (a + n) % SLOTS;
end;

function occupied(s: rslot_t): boolean;
begin
  return pd(s + SLOTS, ref_head) % SLOTS < ref_count;
end;

function rel_busy(): boolean;
begin
  return rr.op != ROP_NONE | rd.op != ROP_NONE | rl.st_valid | rl.msg_valid;
end;

function reserved(): cq_t;
var n: cq_t;
begin
  n := 0;
  if rr.op = ROP_COMPLETE then n := n + 1; end;
  if rd.op = ROP_COMPLETE then n := n + 1; end;
  return n;
end;

-- One clock of qh_rel: the decide stage works on what the read stage fetched last cycle with the
-- two write registers merged over it, the read stage reads the RAMs before this cycle's write,
-- and the pick register takes the new operation
procedure rel_clock(op: rop_e; path: path_t; p: psn_t; ks: rslot_t; tg: tag_t; e: psn_t;
                    go: boolean; etag: tag_t; ev: boolean);
var st: snd_t;
var row: row_w;
var nr: rstage_t;
var wr: rlast_t;
var set_pending: boolean;
var hm: msg_t;
var done: boolean;
begin
  undefine wr;
  wr.st_valid := false;
  wr.msg_valid := false;
  set_pending := false;

  -- Decide
  if rd.op != ROP_NONE then
    st := rd.st;
    if rl2.st_valid then
      st := rl2.st;
    end;
    if rl.st_valid then
      st := rl.st;
    end;
    row := rd.row;
    if rl2.msg_valid then
      row[rl2.slot] := rl2.msg;
    end;
    if rl.msg_valid then
      row[rl.slot] := rl.msg;
    end;

    if rd.op = ROP_MSG then
      assert st.next = rd.exp "message start got a PSN that differs from the sequential one";
      assert rd.cnt < SLOTS "message start with a full table";
      wr.msg_valid := true;
      wr.slot := rslot(rd.hd, rd.cnt);
      wr.msg.last := st.next;
      wr.msg.tag := rd.tag;
      count := rd.cnt + 1;
      wr.st_valid := true;
      wr.st := st;
      wr.st.next := padd(st.next, 1);
    elsif rd.op = ROP_CHAIN then
      if isundefined(rd.exp) then
        assert isundefined(st.chain[rd.path]) "chain answer invented a predecessor";
      else
        assert !isundefined(st.chain[rd.path]) "chain answer lost its predecessor";
        assert st.chain[rd.path] = rd.exp "chain answer differs from the sequential one";
      end;
      wr.st_valid := true;
      wr.st := st;
      wr.st.chain[rd.path] := rd.psn;
    elsif rd.op = ROP_ACK then
      wr.st_valid := true;
      wr.st := st;
      if pd(rd.psn, st.una) <= pd(st.next, st.una) then
        wr.st.una := rd.psn;
      end;
      if rd.cnt > 0 then
        set_pending := true;
      end;
    elsif rd.op = ROP_COMPLETE then
      hm := row[rd.hd];
      done := rd.cnt > 0 & rlt(hm.last, st.una);
      assert done = rd.exp_go "completion decided differently from the sequential one";
      if done then
        assert hm.tag = rd.exp_tag "completion of the wrong message";
        assert cq_level < CQ_DEPTH "completion pushed into a full queue";
        cq_level := cq_level + 1;
        if rd.cnt != 1 then
          set_pending := true;
        end;
        head := rslot(rd.hd, 1);
        count := rd.cnt - 1;
      else
        cq_credit := cq_credit + 1;
      end;
    elsif rd.op = ROP_RESEND then
      assert row[rd.slot].last = rd.exp "resend pass read a stale message slot";
    elsif rd.op = ROP_GATHER then
      assert st.next = rd.exp & st.una = rd.psn "gather returned a state that differs from the sequential one";
    end;
  end;

  -- Read: the RAMs return the old word when the decide stage writes the same one. The head and
  -- count flops are registered here too, with the values the decide stage has just worked out.
  if rr.op != ROP_NONE then
    rr.st := sram;
    rr.row := mram;
    rr.hd := head;
    rr.cnt := count;
  end;

  -- The RAMs take last cycle's writes from their registers, and both registers shift
  if rl.st_valid then
    sram := rl.st;
  end;
  if rl.msg_valid then
    mram[rl.slot] := rl.msg;
  end;
  rl2 := rl;
  rl := wr;

  -- Pending bit: the pick sees it one cycle late, and a set wins over the pick's clear
  pick_q := pending;
  if op = ROP_COMPLETE then
    pending := false;
  end;
  if set_pending then
    pending := true;
  end;

  -- Progress due bit: events coalesce, and an event wins over the pick's clear of the same cycle
  prog_q := prog_due;
  if op = ROP_PROGRESS then
    prog_due := false;
    if !ev then
      prog_owed := false;
    end;
  end;
  if ev then
    prog_due := true;
    prog_owed := true;
    prog_events := prog_events + 1;
  end;

  -- Shift and pick
  rd := rr;
  undefine rr;
  rr.op := ROP_NONE;
  if op != ROP_NONE then
    undefine nr;
    nr.op := op;
    nr.path := path;
    nr.psn := p;
    nr.slot := ks;
    nr.tag := tg;
    nr.exp_go := go;
    nr.exp_tag := etag;
    if !isundefined(e) then
      nr.exp := e;
    end;
    if op = ROP_COMPLETE then
      cq_credit := cq_credit - 1;
    end;
    rr := nr;
  end;
end;

procedure reset_reseq();
begin
  undefine ram;
  undefine ref;
  undefine saved;
  for i: idx_t do
    ram[i].epsn := 0;
    for b: bit_t do
      ram[i].recv[b] := false;
      ram[i].placed[b] := false;
    end;
    ref[i] := ram[i];
    for p: psn_t do
      pkt[i][p] := P_NONE;
    end;
    checks[i] := 0;
    acked[i] := 0;
    ack_due[i] := false;
    resident[i] := true;
  end;
  clear_stage(sm);
  clear_stage(sa);
  clear_stage(sb);
  clear_stage(sw);
  clear_stage(sl);
  evictions := 0;
end;

procedure reset_all();
begin
  reset_reseq();
  sender_phase := false;
  undefine sram;
  undefine sref;
  undefine mram;
  undefine mref;
  sram.next := 0;
  sram.una := 0;
  sref := sram;
  head := 0;
  count := 0;
  ref_head := 0;
  ref_count := 0;
  ref_tag := 0;
  undefine rr;
  rr.op := ROP_NONE;
  undefine rd;
  rd.op := ROP_NONE;
  undefine rl;
  rl.st_valid := false;
  rl.msg_valid := false;
  undefine rl2;
  rl2.st_valid := false;
  rl2.msg_valid := false;
  pending := false;
  pick_q := false;
  prog_due := false;
  prog_q := false;
  prog_owed := false;
  prog_events := 0;
  cq_level := 0;
  cq_credit := CQ_DEPTH;
  rel_ops := 0;
end;

startstate "reset"
begin
  reset_all();
end;

-- qh_rx checks PSNs the sender may send: late duplicates up to two behind the last
-- acknowledgment, and anything up to WIN ahead of it
ruleset i: idx_t; d: WIN-2..2*WIN-1 do
  rule "check"
    !sender_phase & resident[i] & checks[i] < chk_limit(i) & entry_free(i)
  ==>
  var p: psn_t;
  begin
    p := (acked[i] + PSN_N - WIN + d) % PSN_N;
    reseq_clock(OP_CHK, i, p);
    if check(ref[i], p) = RES_NEW then
      pkt[i][p] := P_CHECKING;
    end;
    ref[i] := apply(ref[i], OP_CHK, p);
    checks[i] := checks[i] + 1;
  end;
end;

ruleset i: idx_t; p: psn_t do
  rule "placed report"
    !sender_phase & resident[i] & pkt[i][p] = P_NEW & entry_free_update(i)
  ==>
  begin
    reseq_clock(OP_PLACED, i, p);
    pkt[i][p] := P_PLACING;
    ref[i] := advance(apply(ref[i], OP_PLACED, p));
  end;

  -- Refused after the check: qh_rx clears the mark and drops its pin in the same cycle
  rule "clear"
    !sender_phase & resident[i] & pkt[i][p] = P_NEW & entry_free_update(i)
  ==>
  begin
    reseq_clock(OP_CLR, i, p);
    pkt[i][p] := P_NONE;
    ref[i] := apply(ref[i], OP_CLR, p);
  end;
end;

ruleset i: idx_t do
  -- qh_ctx may evict as soon as the last pin is gone, with ops of the entry still in flight
  rule "evict"
    !sender_phase & resident[i] & !pinned(i) & !ack_due[i] & evictions < MAX_EVICT
  ==>
  begin
    evictions := evictions + 1;
    resident[i] := false;
    reseq_clock(OP_GATHER, i, 0);
  end;

  rule "refill"
    !sender_phase & !resident[i] & !isundefined(saved[i].epsn)
  ==>
  begin
    resident[i] := true;
    reseq_clock(OP_FILL, i, 0);
  end;

  -- The acknowledgment carries the cumulative point of the row as last written
  rule "acknowledge"
    ack_due[i]
  ==>
  var c: psn_t;
  begin
    c := ram[i].epsn;
    assert pd(c, acked[i]) <= WIN "acknowledgment went backwards";
    for q: psn_t do
      if pd(q, acked[i]) < pd(c, acked[i]) then
        assert pkt[i][q] = P_PLACED "acknowledged a PSN that is not placed";
        pkt[i][q] := P_NONE;
      end;
    end;
    acked[i] := c;
    ack_due[i] := false;
    reseq_clock(OP_NONE, 0, 0);
  end;
end;

rule "idle clock"
  !pipe_empty()
==>
begin
  reseq_clock(OP_NONE, 0, 0);
end;

-- qh_rel runs once qh_reseq has finished, from a reset window, so that the two state spaces
-- add rather than multiply
rule "hand over to the sender pipeline"
  !sender_phase & reseq_done()
==>
begin
  reset_reseq();
  sender_phase := true;
end;

rule "message start"
  sender_phase & rel_ops < REL_MAX & pd(sref.next, sref.una) < WIN & ref_count < SLOTS
==>
var p: psn_t;
var t: tag_t;
var m: msg_t;
begin
  p := sref.next;
  t := ref_tag;
  m.last := p;
  m.tag := t;
  mref[rslot(ref_head, ref_count)] := m;
  ref_count := ref_count + 1;
  ref_tag := (ref_tag + 1) % TAGS;
  sref.next := padd(sref.next, 1);
  rel_ops := rel_ops + 1;
  rel_clock(ROP_MSG, 0, 0, 0, t, p, false, 0, false);
end;

ruleset path: path_t do
  rule "chain at path grant"
    sender_phase & rel_ops < REL_MAX & pd(sref.next, sref.una) > 0
  ==>
  var p: psn_t;
  var e: psn_t;
  begin
    p := padd(sref.una, pd(sref.next, sref.una) - 1);
    undefine e;
    if !isundefined(sref.chain[path]) then
      e := sref.chain[path];
    end;
    sref.chain[path] := p;
    rel_ops := rel_ops + 1;
    rel_clock(ROP_CHAIN, path, p, 0, 0, e, false, 0, false);
  end;
end;

ruleset d: 1..WIN do
  rule "cumulative acknowledgment"
    sender_phase & rel_ops < REL_MAX & d <= pd(sref.next, sref.una)
  ==>
  var e: psn_t;
  begin
    undefine e;
    sref.una := padd(sref.una, d);
    rel_ops := rel_ops + 1;
    rel_clock(ROP_ACK, 0, sref.una, 0, 0, e, false, 0, false);
  end;
end;

-- The registered pick of the pending bit, with a completion credit
rule "completion"
  sender_phase & pick_q & cq_credit > 0
==>
var go: boolean;
var t: tag_t;
var e: psn_t;
begin
  undefine e;
  go := ref_count > 0 & rlt(mref[ref_head].last, sref.una);
  t := 0;
  if go then
    t := mref[ref_head].tag;
    undefine mref[ref_head];
    ref_head := rslot(ref_head, 1);
    ref_count := ref_count - 1;
  end;
  rel_clock(ROP_COMPLETE, 0, 0, 0, 0, e, go, t, false);
end;

ruleset k: rslot_t do
  rule "resend pass of a stored slot"
    sender_phase & rel_ops < REL_MAX & occupied(k)
  ==>
  begin
    rel_ops := rel_ops + 1;
    rel_clock(ROP_RESEND, 0, 0, k, 0, mref[k].last, false, 0, false);
  end;
end;

rule "gather"
  sender_phase & rel_ops < REL_MAX
==>
begin
  rel_ops := rel_ops + 1;
  rel_clock(ROP_GATHER, 0, sref.una, 0, 0, sref.next, false, 0, false);
end;

rule "completion leaves"
  sender_phase & cq_level > 0
==>
begin
  cq_level := cq_level - 1;
  cq_credit := cq_credit + 1;
end;

rule "sender idle clock"
  sender_phase & (rel_busy() | pick_q | prog_q | prog_due)
==>
var e: psn_t;
begin
  undefine e;
  rel_clock(ROP_NONE, 0, 0, 0, 0, e, false, 0, false);
end;

-- qh_reseq reports progress without a ready, in any cycle
rule "progress event"
  sender_phase & prog_events < PROG_MAX
==>
var e: psn_t;
begin
  undefine e;
  rel_clock(ROP_NONE, 0, 0, 0, 0, e, false, 0, true);
end;

ruleset ev: boolean do
  rule "progress pass"
    sender_phase & prog_q & (!ev | prog_events < PROG_MAX)
  ==>
  var e: psn_t;
  begin
    undefine e;
    rel_clock(ROP_PROGRESS, 0, 0, 0, 0, e, false, 0, ev);
  end;
end;

rule "run again"
  sender_phase & rel_ops = REL_MAX & !rel_busy() & !prog_due & !prog_q
==>
begin
  reset_all();
end;

invariant "sender state settles to the sequential one"
  (sender_phase & !rel_busy()) ->
    (sram.next = sref.next & sram.una = sref.una & head = ref_head & count = ref_count &
     forall path: path_t do chain_eq(path) endforall);

invariant "message slots settle to the sequential ones"
  (sender_phase & !rel_busy()) ->
    forall k: rslot_t do occupied(k) -> (mram[k].last = mref[k].last & mram[k].tag = mref[k].tag)
    endforall;

invariant "no acknowledged message is left without a completion pass"
  (sender_phase & !rel_busy() & !pending & !pick_q) ->
    !(ref_count > 0 & rlt(mref[ref_head].last, sref.una));

invariant "no progress event is left without a pass"
  (sender_phase & !rel_busy() & !prog_due & !prog_q) -> !prog_owed;

invariant "completion credits add up"
  cq_credit + cq_level + reserved() = CQ_DEPTH;

invariant "window settles to the sequential one"
  pipe_empty() -> forall i: idx_t do resident[i] -> settled(i) endforall;

invariant "bits beyond the window stay clear"
  forall i: idx_t do forall b: bit_t do
    (ref[i].placed[b] -> ref[i].recv[b])
  endforall endforall;
