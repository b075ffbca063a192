-- =============================================================================
-- merge_pipeline.m : merge and slot manager pipeline against atomic order
-- =============================================================================

-- Two flows share one claimed-plane word. Each cycle one event enters: a
-- packet, a FREE of a claimed slot, or nothing. The pipeline reads the flow
-- state and the word in stage 0 (the memories return the contents before
-- that cycle's write), decides in stage 1 with forwarding from stage 2 and
-- from the write of the cycle before, and writes both memories from stage 2.
-- Every decision and the drained state must equal those of the same events
-- applied one at a time. Legs, sequence extension, stale tests and late
-- runs are left out.
--
-- A too-far packet N or more above H is a resync candidate, and with a run
-- length of one it resyncs at once. Its packet then takes number H + 1.
-- When that lies beyond the window, the flow restarts there if it holds no
-- slot. The pipeline tests this on the claimed bits as written before the
-- event just ahead, and holds the flow while that event claims or frees a
-- slot of it, as the unit does for the ops not yet counted. The reference
-- holds the flow for the slot op of the event that entered one cycle
-- earlier.

const
  NFLOW : 2;
  RING  : 2;
  NSEQ  : 4;
  MAXCYCLES : 7;

type
  flow_t : 0..NFLOW-1;
  slot_t : 0..RING-1;
  seq_t  : 0..NSEQ-1;
  seqx_t : 0..NSEQ;

  kind_e : enum { EV_NONE, EV_PACKET, EV_FREE };

  decision_e : enum {
    D_NONE,
    D_START,
    D_ACCEPT,
    D_LATE,
    D_TOO_FAR,
    D_DUPLICATE,
    D_OVERRUN,
    D_FREED,
    D_RESYNC,
    D_RESTART,
    D_FAR_HELD
  };

  flow_state_t : record
    started : boolean;
    base    : seqx_t;
    high    : seqx_t;
  end;

  claim_t : record
    claimed : boolean;
    lap     : boolean;
  end;

  word_t : array [flow_t] of array [slot_t] of claim_t;

  event_t : record
    kind    : kind_e;
    flow    : flow_t;
    seq     : seq_t;
    advance : boolean;
  end;

  stage_t : record
    valid    : boolean;
    event    : event_t;
    flow_rd  : flow_state_t;
    word_rd  : word_t;
    flow_new : flow_state_t;
    word_new : word_t;
    decision : decision_e;
    slot_op  : boolean;
  end;

var
  -- memories of the pipeline
  flow_ram  : array [flow_t] of flow_state_t;
  word_ram  : word_t;

  -- pipeline registers: stage 1 decides, stage 2 writes, last is the write
  -- of the previous cycle
  stage1    : stage_t;
  stage2    : stage_t;
  last      : stage_t;

  -- reference, applied at entry
  ref_flow  : array [flow_t] of flow_state_t;
  ref_word  : word_t;
  ref_seq   : array [flow_t] of array [slot_t] of seqx_t;
  ref_dec   : array [0..2] of decision_e;
  ref_count : 0..3;
  ref_prev  : event_t;
  ref_prev_op : boolean;
  restarted : boolean;

  cycles    : 0..MAXCYCLES;

-- =============================================================================
-- Decision, shared by the pipeline and the reference
-- =============================================================================

function lap_of(s : seq_t) : boolean;
begin
  return ((s / RING) % 2) = 1;
end;

function holds_slot(w : word_t; f : flow_t) : boolean;
begin
  return exists sl : slot_t do w[f][sl].claimed end;
end;

-- Claim number n for the packet; n is also the number that a FREE names
procedure claim(f : flow_t; n : seq_t; var w : word_t; var d : decision_e;
                accepted : decision_e);
var
  sl : slot_t;
begin
  sl := n % RING;
  if w[f][sl].claimed then
    if w[f][sl].lap = lap_of(n) then
      d := D_DUPLICATE;
    else
      d := D_OVERRUN;
    end;
  else
    w[f][sl].claimed := true;
    w[f][sl].lap     := lap_of(n);
    d := accepted;
  end;
end;

procedure decide(e : event_t; held : boolean; var fs : flow_state_t;
                 var w : word_t; var d : decision_e; var n : seqx_t);
var
  sl : slot_t;
begin
  sl := e.seq % RING;
  n  := e.seq;
  if e.kind = EV_PACKET then
    if !fs.started then
      fs.started := true;
      fs.base    := e.seq;
      fs.high    := e.seq;
      w[e.flow][sl].claimed := true;
      w[e.flow][sl].lap     := lap_of(e.seq);
      d := D_START;
    elsif e.seq < fs.base then
      d := D_LATE;
    elsif e.seq >= fs.base + RING then
      if e.seq < fs.high + RING then
        d := D_TOO_FAR;
      else
        n := fs.high + 1;
        if n < fs.base + RING then
          fs.high := n;
          claim(e.flow, n, w, d, D_RESYNC);
        elsif held then
          d := D_FAR_HELD;
        else
          assert !holds_slot(w, e.flow) "restart of a flow that holds a slot";
          fs.base := n;
          fs.high := n;
          claim(e.flow, n, w, d, D_RESTART);
          assert d = D_RESTART "restart finds its slot claimed";
        end;
      end;
    else
      if e.seq > fs.high then
        fs.high := e.seq;
      end;
      claim(e.flow, e.seq, w, d, D_ACCEPT);
    end;
  elsif e.kind = EV_FREE then
    assert w[e.flow][sl].claimed "FREE of an unclaimed slot";
    w[e.flow][sl].claimed := false;
    if e.advance & e.seq + 1 > fs.base then
      fs.base := e.seq + 1;
    end;
    d := D_FREED;
  else
    d := D_NONE;
  end;
end;

function is_slot_op(d : decision_e) : boolean;
begin
  return d != D_NONE & d != D_LATE & d != D_TOO_FAR & d != D_FAR_HELD;
end;

procedure clear_stage(var st : stage_t);
begin
  st.valid := false;
  undefine st.event;
  undefine st.flow_rd;
  undefine st.word_rd;
  undefine st.flow_new;
  undefine st.word_new;
  undefine st.decision;
  undefine st.slot_op;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

procedure clock(e : event_t);
var
  fs   : flow_state_t;
  w    : word_t;
  wc   : word_t;
  held : boolean;
  d    : decision_e;
  n    : seqx_t;
  nxt2 : stage_t;
  nxt1 : stage_t;
begin
  -- stage 1 decides with forwarding, newest first
  if stage1.valid then
    if stage2.valid & stage2.event.flow = stage1.event.flow then
      fs := stage2.flow_new;
    elsif last.valid & last.event.flow = stage1.event.flow then
      fs := last.flow_new;
    else
      fs := stage1.flow_rd;
    end;
    if stage2.valid then
      w := stage2.word_new;
    elsif last.valid then
      w := last.word_new;
    else
      w := stage1.word_rd;
    end;

    -- hold test without the event just ahead
    if last.valid then
      wc := last.word_new;
    else
      wc := stage1.word_rd;
    end;
    held := holds_slot(wc, stage1.event.flow) |
            (stage2.valid & stage2.slot_op & stage2.event.flow = stage1.event.flow);

    decide(stage1.event, held, fs, w, d, n);
    if d = D_RESTART then
      restarted := true;
    end;
    nxt2 := stage1;
    nxt2.flow_new := fs;
    nxt2.word_new := w;
    nxt2.decision := d;
    nxt2.slot_op  := is_slot_op(d);

    -- compare with the reference in order
    assert ref_count > 0 "decision without a reference";
    assert ref_dec[0] = d "pipeline decision differs from atomic order";
    ref_dec[0] := ref_dec[1];
    ref_dec[1] := ref_dec[2];
    ref_dec[2] := D_NONE;
    ref_count  := ref_count - 1;
  else
    clear_stage(nxt2);
  end;

  -- stage 0 reads the memories before this cycle's write
  if e.kind != EV_NONE then
    nxt1.valid    := true;
    nxt1.event    := e;
    nxt1.flow_rd  := flow_ram[e.flow];
    nxt1.word_rd  := word_ram;
    undefine nxt1.flow_new;
    undefine nxt1.word_new;
    undefine nxt1.decision;
    undefine nxt1.slot_op;
  else
    clear_stage(nxt1);
  end;

  -- stage 2 writes
  if stage2.valid then
    flow_ram[stage2.event.flow] := stage2.flow_new;
    word_ram := stage2.word_new;
  end;

  last   := stage2;
  stage2 := nxt2;
  stage1 := nxt1;
  if cycles < MAXCYCLES then
    cycles := cycles + 1;
  end;
end;

procedure reference(e : event_t);
var
  fs   : flow_state_t;
  w    : word_t;
  d    : decision_e;
  n    : seqx_t;
  held : boolean;
begin
  fs := ref_flow[e.flow];
  w  := ref_word;
  held := holds_slot(ref_word, e.flow) | (ref_prev_op & ref_prev.flow = e.flow);
  decide(e, held, fs, w, d, n);
  if d = D_START | d = D_ACCEPT | d = D_RESYNC | d = D_RESTART then
    ref_seq[e.flow][n % RING] := n;
  elsif d = D_FREED then
    ref_seq[e.flow][n % RING] := NSEQ;
  end;
  ref_prev    := e;
  ref_prev_op := is_slot_op(d);
  ref_flow[e.flow] := fs;
  ref_word := w;
  ref_dec[ref_count] := d;
  ref_count := ref_count + 1;
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate "after initialization"
begin
  for f : flow_t do
    flow_ram[f].started := false;
    flow_ram[f].base    := 0;
    flow_ram[f].high    := 0;
    ref_flow[f].started := false;
    ref_flow[f].base    := 0;
    ref_flow[f].high    := 0;
    for s : slot_t do
      word_ram[f][s].claimed := false;
      word_ram[f][s].lap     := false;
      ref_word[f][s].claimed := false;
      ref_word[f][s].lap     := false;
      ref_seq[f][s]          := NSEQ;
    end;
  end;
  clear_stage(stage1);
  clear_stage(stage2);
  clear_stage(last);
  for i : 0..2 do
    ref_dec[i] := D_NONE;
  end;
  ref_count := 0;
  undefine ref_prev;
  ref_prev_op := false;
  restarted := false;
  cycles    := 0;
end;

-- =============================================================================
-- Inputs
-- =============================================================================

rule "idle cycle"
  true
==>
var
  e : event_t;
begin
  e.kind := EV_NONE;
  undefine e.flow;
  undefine e.seq;
  undefine e.advance;
  undefine ref_prev;
  ref_prev_op := false;
  clock(e);
end;

ruleset f : flow_t; s : seq_t do
  rule "packet enters"
    cycles < MAXCYCLES
  ==>
  var
    e : event_t;
  begin
    e.kind := EV_PACKET;
    e.flow := f;
    e.seq  := s;
    undefine e.advance;
    reference(e);
    clock(e);
  end;
end;

ruleset f : flow_t; s : seq_t; a : boolean do
  rule "FREE of a claimed slot enters"
    ref_seq[f][s % RING] = s
  ==>
  var
    e : event_t;
  begin
    e.kind    := EV_FREE;
    e.flow    := f;
    e.seq     := s;
    e.advance := a;
    reference(e);
    clock(e);
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "drained pipeline equals the reference"
  (!stage1.valid & !stage2.valid) ->
    (flow_ram = ref_flow & word_ram = ref_word);

cover "a flow restarts beyond its window"
  restarted;
