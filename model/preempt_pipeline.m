-- SIZES
-- The lead, the fragment minimum and the gap are scaled down, and lengths are in words with one
-- word per cycle. The stages and stalls are those of the design.
const
  Lead : 4;            -- selection sample to first word
  SelectStages : 2;    -- eligibility, then the priority pick
  ResLead : 2;         -- reservation to planned start: Lead - SelectStages
  BusyTail : 3;        -- cycles a class stays masked after its start or cancel
  PopLag : 2;          -- start to the new head at the selection input
  MinFrag : 2;         -- words in a non-final fragment and in a remainder
  Gap : 1;             -- cycles of FCS and gap after a fragment's last word
  MaxWords : 5;
  Classes : 3;         -- class 0 express, classes 1 and 2 preemptable, 2 the higher
  MaxFrames : 2;
  ExpressBound : 10;   -- Lead + ResLead + (2 * MinFrag - 1) words + Gap
  ReadyLows : 2;
  RateChanges : 1;
  Steps : 1;
  HoldWindows : 2;

type
  class_t : 0 .. Classes - 1;
  frame_t : 0 .. MaxFrames;
  words_t : 0 .. MaxWords;
  count_t : 0 .. 3;
  lead_t : 0 .. ResLead;
  tail_t : 0 .. BusyTail;
  lag_t : 0 .. PopLag;
  wire_left_t : 0 .. Gap;
  wait_t : 0 .. ExpressBound + 1;

  cand_t : record
    valid : boolean;
    tclass : class_t;
    frame : frame_t;
    resume : boolean;  -- the pending remainder, not a new frame
  end;

  chan_t : record
    reserved : boolean;
    tclass : class_t;
    frame : frame_t;
    resume : boolean;
    lead : lead_t;     -- cycles to the planned start
    rate : boolean;    -- link rate at the reservation
    step_seen : boolean;
  end;

  wire_t : record
    busy : boolean;    -- a fragment is sending words
    express : boolean;
    tclass : class_t;
    frame : frame_t;
    sent : words_t;    -- words of the frame sent so far
    frag : words_t;    -- words of this fragment
    step_seen : boolean;
  end;

var
  -- class queues: head is the frame that the buffer manager pops next, shown the one selection sees
  queued : array [class_t] of frame_t;
  head : array [class_t] of frame_t;
  shown : array [class_t] of frame_t;
  pop_lag : array [class_t] of lag_t;
  tail : array [class_t] of tail_t;
  express_arrived : boolean;

  -- selection stages
  elig : array [class_t] of boolean;
  elig_frame : array [class_t] of frame_t;
  elig_resume : boolean;
  cand_express : cand_t;
  cand_preempt : cand_t;

  -- controller tables
  chan_express : chan_t;
  chan_preempt : chan_t;
  wire : wire_t;
  wire_left : wire_left_t;
  remainder : boolean;
  rem_class : class_t;
  rem_frame : frame_t;
  rem_sent : words_t;
  frame_count : count_t;
  frag_count : count_t;

  -- environment
  rate : boolean;
  hold : boolean;
  ready_lows : 0 .. ReadyLows;
  rate_changes : 0 .. RateChanges;
  steps : 0 .. Steps;
  holds : 0 .. HoldWindows;
  disturbed : boolean;  -- a cancel, step or rate change has occurred in this round
  express_wait : wait_t;

  -- encoder
  in_frame : boolean;
  rx_class : class_t;
  rx_frame : frame_t;
  rx_words : words_t;
  rx_frame_count : count_t;
  rx_frag_count : count_t;
  delivered : array [class_t] of frame_t;

function Size(c : class_t; f : frame_t) : words_t;
begin
  if c = 0 then return 2; endif;
  if c = 1 then
    if f = 0 then return 4; endif;
    return 2;
  endif;
  return 5;
end;

function Frames(c : class_t) : frame_t;
begin
  if c = 1 then return 2; endif;
  return 1;
end;

procedure ClearCand(var k : cand_t);
begin
  k.valid := false;
  k.tclass := 0;
  k.frame := 0;
  k.resume := false;
end;

procedure ClearChan(var ch : chan_t);
begin
  ch.reserved := false;
  ch.tclass := 0;
  ch.frame := 0;
  ch.resume := false;
  ch.lead := 0;
  ch.rate := false;
  ch.step_seen := false;
end;

procedure ClearWire();
begin
  wire.busy := false;
  wire.express := false;
  wire.tclass := 0;
  wire.frame := 0;
  wire.sent := 0;
  wire.frag := 0;
  wire.step_seen := false;
end;

procedure FreshRound();
begin
  for c : class_t do
    queued[c] := Frames(c);
    head[c] := 0;
    shown[c] := 0;
    pop_lag[c] := 0;
    tail[c] := 0;
    elig[c] := false;
    elig_frame[c] := 0;
    delivered[c] := 0;
  endfor;
  queued[0] := 0;
  express_arrived := false;
  elig_resume := false;
  ClearCand(cand_express);
  ClearCand(cand_preempt);
  ClearChan(chan_express);
  ClearChan(chan_preempt);
  ClearWire();
  wire_left := 0;
  remainder := false;
  rem_class := 1;
  rem_frame := 0;
  rem_sent := 0;
  frame_count := 0;
  frag_count := 0;
  rate := false;
  hold := false;
  ready_lows := 0;
  rate_changes := 0;
  steps := 0;
  holds := 0;
  disturbed := false;
  express_wait := 0;
  in_frame := false;
  rx_class := 1;
  rx_frame := 0;
  rx_words := 0;
  rx_frame_count := 0;
  rx_frag_count := 0;
end;

startstate
begin
  FreshRound();
end;

-- WIRE TIME
-- Cycles until the wire is free, counting a cut at the first legal boundary when a yield is due
function FreeIn(yield : boolean) : 0 .. MaxWords + Gap;
var left : 0 .. MaxWords;
var size : words_t;
begin
  if !wire.busy then return wire_left; endif;
  size := Size(wire.tclass, wire.frame);
  left := size - wire.sent;
  if !wire.express & yield then
    for k : 0 .. MaxWords do
      if k <= left & wire.frag + k >= MinFrag & left - k >= MinFrag & k < left then
        return k + Gap;
      endif;
    endfor;
  endif;
  return left + Gap;
end;

function ExpressDue() : boolean;
begin
  return cand_express.valid | chan_express.reserved;
end;

-- ENCODER
procedure FragmentStart(express : boolean; c : class_t; f : frame_t; first : boolean);
begin
  if !express then
    if first then
      assert !in_frame "a preemptable frame starts while another is unfinished";
      in_frame := true;
      rx_class := c;
      rx_frame := f;
      rx_words := 0;
      rx_frame_count := frame_count;
      rx_frag_count := 0;
    else
      assert in_frame "continuation without a start";
      assert rx_class = c & rx_frame = f "continuation carries another frame";
      assert rx_frame_count = frame_count "frame count changed within a frame";
      assert rx_frag_count = frag_count "fragment count out of sequence";
      rx_frag_count := (rx_frag_count + 1) % 4;
    endif;
  endif;
end;

procedure FrameDelivered(c : class_t; f : frame_t);
begin
  assert delivered[c] = f "frames of one class out of order";
  delivered[c] := delivered[c] + 1;
end;

-- CYCLE
ruleset ready : boolean; rate_flip : boolean; step : boolean; hold_flip : boolean do
rule "clock"
  (ready | ready_lows < ReadyLows) &
  (!rate_flip | rate_changes < RateChanges) &
  (!step | steps < Steps) &
  (!hold_flip | hold | holds < HoldWindows)
==>
var yield : boolean;
var ending : boolean;
var final : boolean;
var size : words_t;
var start_express : boolean;
var start_preempt : boolean;
var pick : cand_t;
var busy : array [class_t] of boolean;
var next_elig : array [class_t] of boolean;
var next_resume : boolean;
var fresh_tail : array [class_t] of boolean;
var old_tail : array [class_t] of tail_t;
var old_shown : array [class_t] of frame_t;
var old_express : chan_t;
var old_preempt : chan_t;
var old_remainder : boolean;
var old_hold : boolean;
begin
  -- Selection and the reservation see the registers as they were at the start of the cycle
  old_tail := tail;
  old_shown := shown;
  old_express := chan_express;
  old_preempt := chan_preempt;
  old_remainder := remainder;
  old_hold := hold;
  for c : class_t do fresh_tail[c] := false; endfor;

  -- WIRE: one word per cycle, cut decision at each word boundary
  yield := ExpressDue() | hold | wire.step_seen | step;
  if wire.busy then
    size := Size(wire.tclass, wire.frame);
    wire.sent := wire.sent + 1;
    wire.frag := wire.frag + 1;
    if !wire.express then
      rx_words := rx_words + 1;
    endif;
    final := wire.sent = size;
    ending := final |
              (!wire.express & yield & wire.frag >= MinFrag & size - wire.sent >= MinFrag);
    if ending then
      if wire.express then
        FrameDelivered(wire.tclass, wire.frame);
      else
        assert wire.frag >= MinFrag | final "fragment below the minimum";
        if final then
          assert rx_words = size "frame reassembled with the wrong length";
          FrameDelivered(wire.tclass, wire.frame);
          in_frame := false;
          frame_count := (frame_count + 1) % 4;
        else
          assert !remainder "second remainder";
          remainder := true;
          rem_class := wire.tclass;
          rem_frame := wire.frame;
          rem_sent := wire.sent;
        endif;
      endif;
      ClearWire();
      wire_left := Gap;
    elsif step then
      wire.step_seen := true;
    endif;
  elsif wire_left > 0 then
    wire_left := wire_left - 1;
  endif;

  -- START AT THE PLANNED CYCLE
  start_express := false;
  start_preempt := false;
  if chan_express.reserved & chan_express.lead = 0 then
    assert !wire.busy & wire_left = 0 "express start on a busy wire";
    if ready & chan_express.rate = rate & !chan_express.step_seen & !step then
      start_express := true;
      assert head[0] = chan_express.frame "express start of a frame that is not the head";
      head[0] := head[0] + 1;
      pop_lag[0] := PopLag;
      wire.busy := true;
      wire.express := true;
      wire.tclass := 0;
      wire.frame := chan_express.frame;
      FragmentStart(true, 0, chan_express.frame, true);
      express_wait := 0;
    else
      disturbed := true;
    endif;
    tail[0] := BusyTail;
    fresh_tail[0] := true;
    ClearChan(chan_express);
  elsif chan_preempt.reserved & chan_preempt.lead = 0 then
    assert !wire.busy & wire_left = 0 "preemptable start on a busy wire";
    if ready & chan_preempt.rate = rate & !chan_preempt.step_seen & !step then
      start_preempt := true;
      wire.busy := true;
      wire.express := false;
      wire.tclass := chan_preempt.tclass;
      wire.frame := chan_preempt.frame;
      if chan_preempt.resume then
        assert remainder & rem_class = chan_preempt.tclass & rem_frame = chan_preempt.frame
          "resume of a frame that is not the remainder";
        remainder := false;
        wire.sent := rem_sent;
        FragmentStart(false, chan_preempt.tclass, chan_preempt.frame, false);
        frag_count := (frag_count + 1) % 4;
      else
        assert !remainder "new preemptable frame while a remainder is pending";
        assert head[chan_preempt.tclass] = chan_preempt.frame
          "preemptable start of a frame that is not the head";
        head[chan_preempt.tclass] := head[chan_preempt.tclass] + 1;
        pop_lag[chan_preempt.tclass] := PopLag;
        frag_count := 0;
        FragmentStart(false, chan_preempt.tclass, chan_preempt.frame, true);
      endif;
    else
      disturbed := true;
    endif;
    tail[chan_preempt.tclass] := BusyTail;
    fresh_tail[chan_preempt.tclass] := true;
    ClearChan(chan_preempt);
  endif;
  if !ready then ready_lows := ready_lows + 1; endif;

  -- LEAD COUNTDOWN
  if chan_express.reserved & !start_express then
    chan_express.lead := chan_express.lead - 1;
    chan_express.step_seen := chan_express.step_seen | step;
  endif;
  if chan_preempt.reserved & !start_preempt then
    chan_preempt.lead := chan_preempt.lead - 1;
    chan_preempt.step_seen := chan_preempt.step_seen | step;
  endif;

  -- RESERVATION
  -- One booking at a time, express first, and only when the wire is free at the planned start.
  if cand_express.valid & !old_express.reserved & !old_preempt.reserved &
     FreeIn(true) <= ResLead then
    assert head[0] = cand_express.frame "express reservation of a stale head";
    chan_express.reserved := true;
    chan_express.tclass := 0;
    chan_express.frame := cand_express.frame;
    chan_express.resume := false;
    chan_express.lead := ResLead - 1;
    chan_express.rate := rate;
    chan_express.step_seen := step;
  -- A preemptable candidate sampled before a cut is refused once the cut has made a remainder,
  -- including a cut decided in this cycle, because only the remainder may follow.
  elsif cand_preempt.valid & !cand_express.valid & !old_express.reserved &
        !old_preempt.reserved & FreeIn(false) <= ResLead &
        cand_preempt.resume = remainder then
    if cand_preempt.resume then
      assert remainder & rem_class = cand_preempt.tclass "resume candidate without a remainder";
    else
      assert head[cand_preempt.tclass] = cand_preempt.frame
        "preemptable reservation of a stale head";
    endif;
    chan_preempt.reserved := true;
    chan_preempt.tclass := cand_preempt.tclass;
    chan_preempt.frame := cand_preempt.frame;
    chan_preempt.resume := cand_preempt.resume;
    chan_preempt.lead := ResLead - 1;
    chan_preempt.rate := rate;
    chan_preempt.step_seen := step;
  endif;

  -- SELECTION STAGE 2: PRIORITY PICK
  ClearCand(pick);
  if elig[0] then
    pick.valid := true;
    pick.tclass := 0;
    pick.frame := elig_frame[0];
  endif;
  cand_express := pick;
  ClearCand(pick);
  if elig_resume then
    pick.valid := true;
    pick.tclass := rem_class;
    pick.frame := rem_frame;
    pick.resume := true;
  elsif elig[2] then
    pick.valid := true;
    pick.tclass := 2;
    pick.frame := elig_frame[2];
  elsif elig[1] then
    pick.valid := true;
    pick.tclass := 1;
    pick.frame := elig_frame[1];
  endif;
  cand_preempt := pick;

  -- SELECTION STAGE 1: SAMPLE
  for c : class_t do
    busy[c] := old_tail[c] > 0 |
               (old_express.reserved & old_express.tclass = c) |
               (old_preempt.reserved & old_preempt.tclass = c) |
               (old_remainder & rem_class = c);
    next_elig[c] := old_shown[c] < queued[c] & !busy[c] & (c = 0 | !old_hold);
    elig_frame[c] := old_shown[c];
  endfor;
  next_resume := old_remainder & !old_hold & !(old_preempt.reserved & old_preempt.resume) &
                 old_tail[rem_class] = 0;
  if old_remainder then
    next_elig[1] := false;
    next_elig[2] := false;
  endif;
  elig := next_elig;
  elig_resume := next_resume;

  -- QUEUE UPDATE AND TAILS
  for c : class_t do
    if pop_lag[c] > 0 then
      pop_lag[c] := pop_lag[c] - 1;
      if pop_lag[c] = 0 then
        shown[c] := head[c];
      endif;
    endif;
    if tail[c] > 0 & !fresh_tail[c] then
      tail[c] := tail[c] - 1;
    endif;
  endfor;

  -- EXPRESS WAIT
  if express_arrived & head[0] < queued[0] & !start_express then
    if express_wait <= ExpressBound then
      express_wait := express_wait + 1;
    endif;
  endif;

  -- ENVIRONMENT
  if rate_flip then
    rate := !rate;
    rate_changes := rate_changes + 1;
    disturbed := true;
  endif;
  if step then
    steps := steps + 1;
    disturbed := true;
  endif;
  if hold_flip then
    if !hold then holds := holds + 1; endif;
    hold := !hold;
  endif;
end;
end;

rule "express frame arrives"
  !express_arrived
==>
begin
  express_arrived := true;
  queued[0] := 1;
end;

-- ROUND END
-- A finished round starts a fresh one, so that Rumur's deadlock check sees a successor in the only
-- legitimate end state.
rule "next round"
  express_arrived & delivered[0] = Frames(0) & delivered[1] = Frames(1) &
  delivered[2] = Frames(2) & !wire.busy & wire_left = 0
==>
begin
  assert !remainder "remainder left after the last frame";
  FreshRound();
end;

-- PROPERTIES
invariant "one booking at a time"
  !(chan_express.reserved & chan_preempt.reserved);

invariant "express waits at most its bound"
  disturbed | hold | express_wait <= ExpressBound;
