-- =============================================================================
-- slot_lifecycle.m : slot ownership and credit messages of one flow
-- =============================================================================

-- One flow, a ring of RING slots, two legs that each deliver the sequence
-- numbers 0..NSEQ-1 in order with any loss. The merge, the writer, the
-- playout, the shaper and the egress exchange the block's events, each unit
-- seeing only its own state. Every message is checked against the state it
-- reaches. Sequence extension and time are left out: a deadline passes
-- whenever the playout chooses to release. A resync whose packet lands
-- beyond the window is modelled by its packet keeping its own number, so
-- any too-far packet may restart a flow that holds no slot.

-- A ring of three is the smallest that holds a released packet, a skipped
-- number and a later released packet at once.
const
  NSEQ  : 5;
  RING  : 3;
  QLEN  : 4;
  NFREE : 6;
  PLACES : 2;

type
  seq_t    : 0..NSEQ-1;
  seqx_t   : 0..NSEQ;
  slot_t   : 0..RING-1;
  leg_t    : 0..1;
  qidx_t   : 0..QLEN-1;
  qcount_t : 0..QLEN;
  credit_t : 0..PLACES;
  place_t  : 0..PLACES-1;
  fidx_t   : 0..NFREE-1;

  slot_state_e : enum {
    S_FREE,
    S_WRITING,
    S_PRESENT,
    S_RELEASED,
    S_QUEUED,
    S_READING,
    S_RETURNING
  };

  write_t : record
    is_cmd : boolean;
    seq    : seq_t;
    start  : boolean;
  end;

  free_msg_t : record
    valid   : boolean;
    word    : boolean;
    slot    : slot_t;
    seq     : seq_t;
    advance : boolean;
  end;

var
  -- legs
  leg_next       : array [leg_t] of seqx_t;
  held_drop      : boolean;
  restarted      : boolean;

  -- merge and slot manager
  merge_enabled  : boolean;
  started        : boolean;
  base           : seqx_t;
  claimed        : array [slot_t] of boolean;
  lap            : array [slot_t] of boolean;

  -- writer queue in decision order
  wq             : array [qidx_t] of write_t;
  wq_count       : qcount_t;

  -- memory and slot lifecycle, seen by no unit
  mem            : array [slot_t] of seqx_t;
  slot_state     : array [slot_t] of slot_state_e;
  slot_seq       : array [slot_t] of seq_t;

  -- playout
  play_started   : boolean;
  play_enabled   : boolean;
  play_ptr       : seqx_t;
  credit         : credit_t;
  credit_msg     : credit_t;

  -- shaper
  shaper_cmd     : boolean;
  reg_count      : credit_t;
  reg_seq        : array [place_t] of seq_t;
  edd_valid      : boolean;
  edd_slot       : slot_t;
  edd_seq        : seq_t;
  disable_done   : boolean;

  -- egress, reads in order
  rq             : array [qidx_t] of seq_t;
  rq_count       : qcount_t;
  last_out       : seqx_t;
  any_out        : boolean;

  -- FREE messages from three sources, taken in any order
  frees          : array [fidx_t] of free_msg_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function slot_of(s : seq_t) : slot_t;
begin
  return s % RING;
end;

function lap_of(s : seq_t) : boolean;
begin
  return ((s / RING) % 2) = 1;
end;

-- A FREE on its way holds its slot until the merge takes it
function flow_empty() : boolean;
begin
  return forall sl : slot_t do !claimed[sl] end;
end;

function start_pending() : boolean;
begin
  return exists i : qidx_t do i < wq_count & wq[i].start end;
end;

procedure send_free(w : boolean; sl : slot_t; s : seq_t; adv : boolean);
var
  placed : boolean;
begin
  placed := false;
  for i : fidx_t do
    if !placed & !frees[i].valid then
      frees[i].valid   := true;
      frees[i].word    := w;
      frees[i].slot    := sl;
      frees[i].seq     := s;
      frees[i].advance := adv;
      placed := true;
    end;
  end;
  assert placed "FREE queue overflow";
end;

procedure push_write(c : boolean; s : seq_t; st : boolean);
begin
  assert wq_count < QLEN "writer queue overflow";
  wq[wq_count].is_cmd := c;
  wq[wq_count].seq    := s;
  wq[wq_count].start  := st;
  wq_count := wq_count + 1;
end;

procedure pop_write();
begin
  for i : qidx_t do
    if i + 1 < wq_count then
      wq[i] := wq[i + 1];
    else
      undefine wq[i];
    end;
  end;
  wq_count := wq_count - 1;
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate "enabled flow, empty ring"
begin
  for l : leg_t do
    leg_next[l] := 0;
  end;
  held_drop     := false;
  restarted     := false;
  merge_enabled := true;
  started       := false;
  base          := 0;
  for s : slot_t do
    claimed[s]    := false;
    lap[s]        := false;
    mem[s]        := NSEQ;
    slot_state[s] := S_FREE;
    undefine slot_seq[s];
  end;
  undefine wq;
  wq_count     := 0;
  play_started := false;
  play_enabled := true;
  play_ptr     := 0;
  credit       := PLACES;
  credit_msg   := 0;
  shaper_cmd   := false;
  reg_count    := 0;
  undefine reg_seq;
  edd_valid    := false;
  undefine edd_slot;
  undefine edd_seq;
  disable_done := false;
  undefine rq;
  rq_count     := 0;
  last_out     := 0;
  any_out      := false;
  for i : fidx_t do
    frees[i].valid := false;
    undefine frees[i].word;
    undefine frees[i].slot;
    undefine frees[i].seq;
    undefine frees[i].advance;
  end;
end;

-- =============================================================================
-- Legs and merge
-- =============================================================================

ruleset l : leg_t; s : seq_t do
  rule "leg delivers a copy to the merge"
    leg_next[l] <= s & wq_count < QLEN
  ==>
  var
    sl : slot_t;
  begin
    leg_next[l] := s + 1;
    sl := slot_of(s);

    if !merge_enabled then
      -- disabled drop
    elsif !started then
      assert slot_state[sl] = S_FREE "start finds its slot owned";
      started     := true;
      base        := s;
      claimed[sl] := true;
      lap[sl]     := lap_of(s);
      slot_state[sl] := S_WRITING;
      slot_seq[sl]   := s;
      push_write(false, s, true);
    elsif s < base then
      -- late drop
    elsif s >= base + RING then
      -- too far drop, unless the resync that it completes restarts the flow
    elsif claimed[sl] then
      -- A slot still held by a packet below the window base is a stated
      -- limitation: its discard has not reached the slot manager yet.
      if slot_seq[sl] < base then
        held_drop := true;
      elsif lap[sl] != lap_of(s) then
        assert slot_seq[sl] + RING = s "overrun of another sequence";
      else
        assert slot_seq[sl] = s "duplicate of another sequence";
      end;
    else
      assert slot_state[sl] = S_FREE "accept finds its slot owned";
      claimed[sl]    := true;
      lap[sl]        := lap_of(s);
      slot_state[sl] := S_WRITING;
      slot_seq[sl]   := s;
      push_write(false, s, false);
    end;
  end;
end;

ruleset l : leg_t; s : seq_t do
  rule "resync packet beyond the window restarts an empty flow"
    leg_next[l] <= s & wq_count < QLEN & merge_enabled & started &
    s >= base + RING & flow_empty()
  ==>
  var
    sl : slot_t;
  begin
    leg_next[l] := s + 1;
    sl := slot_of(s);
    assert slot_state[sl] = S_FREE "restart finds its slot owned";
    base        := s;
    claimed[sl] := true;
    lap[sl]     := lap_of(s);
    slot_state[sl] := S_WRITING;
    slot_seq[sl]   := s;
    restarted      := true;
    push_write(false, s, true);
  end;
end;

ruleset l : leg_t do
  rule "leg stops sending"
    leg_next[l] < NSEQ
  ==>
  begin
    leg_next[l] := NSEQ;
  end;
end;

rule "software disables the flow"
  merge_enabled & wq_count < QLEN
==>
begin
  merge_enabled := false;
  push_write(true, 0, false);
end;

ruleset i : fidx_t do
  rule "merge takes a FREE"
    frees[i].valid
  ==>
  var
    sl : slot_t;
  begin
    sl := frees[i].slot;
    assert claimed[sl] "FREE of an unclaimed slot";
    assert slot_state[sl] = S_RETURNING "FREE of a slot still in use";
    if frees[i].advance & frees[i].seq + 1 > base then
      base := frees[i].seq + 1;
    end;
    claimed[sl]    := false;
    slot_state[sl] := S_FREE;
    undefine slot_seq[sl];
    frees[i].valid := false;
    undefine frees[i].word;
    undefine frees[i].slot;
    undefine frees[i].seq;
    undefine frees[i].advance;
  end;
end;

-- =============================================================================
-- Writer and playout
-- =============================================================================

ruleset ok : boolean do
  rule "write response reaches the playout in order"
    wq_count > 0
  ==>
  var
    w  : write_t;
    sl : slot_t;
  begin
    w := wq[0];
    pop_write();

    if w.is_cmd then
      -- flush every present slot by word, then pass the command on
      for f : slot_t do
        if slot_state[f] = S_PRESENT then
          slot_state[f] := S_RETURNING;
          send_free(true, f, slot_seq[f], false);
        end;
      end;
      play_enabled := false;
      shaper_cmd   := true;
    else
      sl := slot_of(w.seq);
      assert slot_state[sl] = S_WRITING "WRITTEN for a slot not being written";
      assert slot_seq[sl] = w.seq "WRITTEN for another sequence";
      if ok then
        mem[sl] := w.seq;
      end;
      if w.start then
        play_started := true;
        play_ptr     := w.seq;
      end;
      -- Only egress FREEs move the base
      if !play_enabled | w.seq < play_ptr | !ok then
        slot_state[sl] := S_RETURNING;
        send_free(false, sl, w.seq, false);
      else
        slot_state[sl] := S_PRESENT;
      end;
    end;
  end;
end;

ruleset c : seq_t do
  rule "deadline of the first present packet passes"
    play_enabled & play_started & credit > 0 &
    c >= play_ptr & c < play_ptr + RING &
    slot_state[slot_of(c)] = S_PRESENT & slot_seq[slot_of(c)] = c &
    (forall p : seq_t do
       (p >= play_ptr & p < c) ->
         !(slot_state[slot_of(p)] = S_PRESENT & slot_seq[slot_of(p)] = p)
     end)
  ==>
  begin
    play_ptr := c + 1;
    credit   := credit - 1;
    slot_state[slot_of(c)] := S_RELEASED;
    assert reg_count < PLACES "RELEASE into a full regulator buffer";
    reg_seq[reg_count] := c;
    reg_count := reg_count + 1;
  end;
end;

rule "credit returns to the playout"
  credit_msg > 0
==>
begin
  assert credit < PLACES "credit beyond the regulator places";
  credit     := credit + 1;
  credit_msg := credit_msg - 1;
end;

-- =============================================================================
-- Shaper and egress
-- =============================================================================

rule "disable reaches the shaper"
  shaper_cmd
==>
begin
  for p : place_t do
    if p < reg_count then
      slot_state[slot_of(reg_seq[p])] := S_RETURNING;
      send_free(false, slot_of(reg_seq[p]), reg_seq[p], false);
    end;
  end;
  reg_count := 0;
  undefine reg_seq;
  shaper_cmd   := false;
  disable_done := true;
end;

rule "oldest waiting packet enters the scheduler"
  reg_count > 0 & !edd_valid & !shaper_cmd
==>
begin
  assert slot_state[slot_of(reg_seq[0])] = S_RELEASED "entry of a slot not released";
  slot_state[slot_of(reg_seq[0])] := S_QUEUED;
  edd_valid  := true;
  edd_slot   := slot_of(reg_seq[0]);
  edd_seq    := reg_seq[0];
  for p : place_t do
    if p + 1 < reg_count then
      reg_seq[p] := reg_seq[p + 1];
    else
      undefine reg_seq[p];
    end;
  end;
  reg_count  := reg_count - 1;
  assert credit_msg < PLACES "credits in flight beyond the places";
  credit_msg := credit_msg + 1;
end;

rule "packet departs and its read is issued"
  edd_valid & rq_count < QLEN
==>
begin
  assert slot_state[edd_slot] = S_QUEUED "departure of a slot not queued";
  slot_state[edd_slot] := S_READING;
  rq[rq_count] := edd_seq;
  rq_count     := rq_count + 1;
  edd_valid    := false;
  undefine edd_slot;
  undefine edd_seq;
end;

rule "last read beat returns"
  rq_count > 0
==>
var
  s  : seq_t;
  sl : slot_t;
begin
  s  := rq[0];
  sl := slot_of(s);
  assert slot_state[sl] = S_READING "read of a slot not being read";
  assert mem[sl] = s "read returns another packet's data";
  assert !any_out | s > last_out "sequence leaves twice or out of order";
  any_out  := true;
  last_out := s;
  slot_state[sl] := S_RETURNING;
  send_free(false, sl, s, true);
  for i : qidx_t do
    if i + 1 < rq_count then
      rq[i] := rq[i + 1];
    else
      undefine rq[i];
    end;
  end;
  rq_count := rq_count - 1;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "claimed bit matches slot ownership"
  forall sl : slot_t do
    claimed[sl] = (slot_state[sl] != S_FREE)
  end;

invariant "a credit token per regulator place while enabled"
  (play_enabled & !shaper_cmd & !disable_done) ->
    (credit + credit_msg + reg_count = PLACES);

-- A restart moves B ahead of P until its START write reaches the playout
invariant "window base never passes the play pointer"
  (play_started & !start_pending()) -> base <= play_ptr;

invariant "no write behind a pending START lies below the window base"
  forall i : qidx_t do
    (i < wq_count & !wq[i].is_cmd & wq[i].seq < base) ->
      !(exists j : qidx_t do j < i & wq[j].start end)
  end;

invariant "window base never passes a packet still to be sent"
  forall sl : slot_t do
    (slot_state[sl] = S_PRESENT | slot_state[sl] = S_RELEASED |
     slot_state[sl] = S_QUEUED | slot_state[sl] = S_READING) ->
      slot_seq[sl] >= base
  end;

invariant "present packets lie inside the play window"
  forall sl : slot_t do
    slot_state[sl] = S_PRESENT ->
      (slot_seq[sl] >= play_ptr & slot_seq[sl] < play_ptr + RING)
  end;

liveness "every slot is returned after the legs stop"
  (leg_next[0] = NSEQ & leg_next[1] = NSEQ) ->
    (forall sl : slot_t do slot_state[sl] = S_FREE end);

cover "a packet is dropped behind a held slot"
  held_drop;

cover "a discard above a released packet that still waits"
  exists held : slot_t do
    exists late : slot_t do
      (slot_state[held] = S_RELEASED | slot_state[held] = S_QUEUED) &
      slot_state[late] = S_RETURNING & slot_seq[late] > slot_seq[held]
    end
  end;

cover "a lagging copy replaces an errored write"
  any_out & last_out = 0;

cover "a flow restarts beyond its window"
  restarted;

cover "a restarted flow sends its packet"
  restarted & any_out & last_out >= RING;
