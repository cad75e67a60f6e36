-- Fragment stream between the preemption controller and the MAC merge encoder.
-- Sizes are in 4-byte words, scaled down: a fragment needs MinFrag words, so a frame of fewer
-- than 2 * MinFrag words is never cut.

const
  NumFrames : 5;       -- preemptable frames queued at the start, enough to wrap the frame count
  NumExpress : 2;      -- express frames that may arrive
  NumHolds : 2;        -- hold windows that may open
  MinFrag : 3;
  MaxWords : 12;
  ExpressBound : 5;    -- words of preemptable data an express frame may wait behind: 2 * MinFrag - 1
  QueueDepth : 2;

type
  frame_id_t : 0 .. NumFrames;
  words_t : 0 .. MaxWords;
  count_t : 0 .. 3;
  kind_t : enum { Express, Preemptable };
  wire_t : enum { Idle, SendExpress, SendFragment };

  fragment_t : record
    kind : kind_t;
    start : boolean;
    final : boolean;
    frame_count : count_t;
    frag_count : count_t;
    frame : frame_id_t;
    words : words_t;
  end;

var
  -- controller
  size : array [0 .. NumFrames - 1] of words_t;
  next_frame : frame_id_t;          -- next preemptable frame to start
  remainder : boolean;              -- a preempted frame waits to resume
  frame_sent : words_t;             -- words of the current preemptable frame already sent
  frag_sent : words_t;              -- words of the fragment on the wire
  frame_count : count_t;
  frag_count : count_t;             -- carried by the next continuation fragment
  wire : wire_t;
  express_pending : 0 .. NumExpress;
  express_arrived : 0 .. NumExpress;
  express_wait : 0 .. MaxWords;
  hold : boolean;
  holds_used : 0 .. NumHolds;
  verified : boolean;
  ever_unverified : boolean;        -- the express bound holds only while preemption stays active

  -- link to the encoder
  link : array [0 .. QueueDepth - 1] of fragment_t;
  link_count : 0 .. QueueDepth;

  -- encoder reassembly
  in_frame : boolean;
  rx_frame_count : count_t;
  rx_frag_count : count_t;
  rx_words : words_t;
  rx_frame : frame_id_t;
  delivered : frame_id_t;
  express_delivered : 0 .. NumExpress;

procedure Send(f : fragment_t);
begin
  assert link_count < QueueDepth "link overflow";
  link[link_count] := f;
  link_count := link_count + 1;
end;

function CurrentFrame() : frame_id_t;
begin
  if remainder | wire = SendFragment then
    return next_frame - 1;
  endif;
  return next_frame;
end;

function CutAllowed() : boolean;
begin
  return verified & frag_sent >= MinFrag &
         size[next_frame - 1] - frame_sent >= MinFrag;
end;

procedure FreshRound();
begin
  size[0] := 7;
  size[1] := 6;      -- exactly two minimum fragments
  size[2] := 5;      -- the largest frame that cannot be cut
  size[3] := 12;     -- up to four fragments
  size[4] := 3;
  next_frame := 0;
  remainder := false;
  frame_sent := 0;
  frag_sent := 0;
  frame_count := 0;
  frag_count := 0;
  wire := Idle;
  express_pending := 0;
  express_arrived := 0;
  express_wait := 0;
  hold := false;
  holds_used := 0;
  verified := true;
  ever_unverified := false;
  link_count := 0;
  undefine link;
  in_frame := false;
  rx_frame_count := 0;
  rx_frag_count := 0;
  rx_words := 0;
  rx_frame := 0;
  delivered := 0;
  express_delivered := 0;
end;

startstate
begin
  FreshRound();
end;

-- ENVIRONMENT
rule "express frame arrives"
  express_arrived < NumExpress
==>
begin
  express_arrived := express_arrived + 1;
  express_pending := express_pending + 1;
end;

rule "hold opens"
  !hold & holds_used < NumHolds
==>
begin
  hold := true;
  holds_used := holds_used + 1;
end;

rule "hold released"
  hold
==>
begin
  hold := false;
end;

rule "verification lost"
  verified
==>
begin
  verified := false;
  ever_unverified := true;
end;

-- CONTROLLER
rule "start express frame"
  wire = Idle & express_pending > 0 & link_count < QueueDepth
==>
begin
  wire := SendExpress;
end;

rule "finish express frame"
  wire = SendExpress & link_count < QueueDepth
==>
var f : fragment_t;
begin
  undefine f;
  f.kind := Express;
  f.start := true;
  f.final := true;
  f.frame_count := 0;
  f.frag_count := 0;
  f.frame := 0;
  f.words := MinFrag;
  Send(f);
  express_pending := express_pending - 1;
  express_wait := 0;
  wire := Idle;
end;

rule "start preemptable frame"
  wire = Idle & express_pending = 0 & !hold & !remainder & next_frame < NumFrames
==>
begin
  next_frame := next_frame + 1;
  frame_sent := 0;
  frag_sent := 0;
  frag_count := 0;
  wire := SendFragment;
end;

rule "resume remainder"
  wire = Idle & express_pending = 0 & !hold & remainder
==>
begin
  remainder := false;
  frag_sent := 0;
  wire := SendFragment;
end;

rule "send word"
  wire = SendFragment & frame_sent < size[next_frame - 1] &
  !((express_pending > 0 | hold) & CutAllowed())
==>
begin
  frame_sent := frame_sent + 1;
  frag_sent := frag_sent + 1;
  if express_pending > 0 then
    express_wait := express_wait + 1;
  endif;
end;

rule "end fragment"
  wire = SendFragment & link_count < QueueDepth &
  (frame_sent = size[next_frame - 1] | ((express_pending > 0 | hold) & CutAllowed()))
==>
var f : fragment_t;
begin
  f.kind := Preemptable;
  f.start := frame_sent = frag_sent;
  f.final := frame_sent = size[next_frame - 1];
  f.frame_count := frame_count;
  f.frag_count := frag_count;
  f.frame := next_frame - 1;
  f.words := frag_sent;
  Send(f);
  if f.final then
    frame_count := (frame_count + 1) % 4;
  else
    remainder := true;
  endif;
  if !f.start then
    frag_count := (frag_count + 1) % 4;
  endif;
  wire := Idle;
end;

-- ENCODER
rule "receive fragment"
  link_count > 0
==>
var f : fragment_t;
begin
  f := link[0];
  for i : 0 .. QueueDepth - 2 do
    link[i] := link[i + 1];
  endfor;
  undefine link[QueueDepth - 1];
  link_count := link_count - 1;

  if f.kind = Express then
    express_delivered := express_delivered + 1;
  else
    assert f.words >= MinFrag "fragment below the minimum size";
    if f.start then
      assert !in_frame "start fragment inside a frame";
      in_frame := true;
      rx_frame_count := f.frame_count;
      rx_frag_count := 0;
      rx_words := f.words;
      rx_frame := f.frame;
    else
      assert in_frame "continuation without a start";
      assert f.frame_count = rx_frame_count "frame count changed within a frame";
      assert f.frag_count = rx_frag_count "fragment count out of sequence";
      assert f.frame = rx_frame "continuation carries another frame's data";
      rx_frag_count := (rx_frag_count + 1) % 4;
      rx_words := rx_words + f.words;
    endif;
    if f.final then
      assert rx_frame = delivered "frames out of order";
      assert rx_words = size[rx_frame] "frame reassembled with the wrong length";
      delivered := delivered + 1;
      in_frame := false;
      rx_words := 0;
    endif;
  endif;
end;

-- ROUND END
-- A finished round starts a fresh one, so that Rumur's deadlock check sees a successor in the only
-- legitimate end state. The environment may still hold its last hold window open here.
rule "next round"
  delivered = NumFrames & express_delivered = express_arrived & express_pending = 0 &
  link_count = 0 & wire = Idle
==>
begin
  assert !remainder "remainder left after the last frame";
  FreshRound();
end;

-- PROPERTIES

invariant "express waits at most the uncuttable bound"
  !ever_unverified -> express_wait <= ExpressBound;

invariant "remainder only while a frame is open"
  remainder -> (next_frame > 0 & frame_sent < size[next_frame - 1]);
