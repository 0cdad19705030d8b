-- Link retry and credit protocol of ck_link, one data direction (A sends, B receives).
--
-- A sends sequenced packet words to B and keeps them for replay. B returns ACKs, NAKs and
-- credits in carriers and its training words. The channels lose and corrupt words up to a
-- bound, either end can lose sync or be reset, and every timer fires at any time.
--
-- Left out: the reverse data direction, more than one VC, payload words (so no filler after a
-- partner reset), low power, and real time (the quiet time after reset and the silence limit
-- are ghost conditions). Sequence numbers run modulo 3 with a replay depth of 2, not 256 and
-- 64. make model checks one bad or lost word, one loss of sync and one reset in three separate
-- runs, because combinations of them do not finish in five minutes.

const
  SEQ_MOD:    3;      -- sequence numbers modulo this
  WINDOW:     2;      -- replay buffer words
  NPKT:       4;      -- packets offered by the source of A
  CAP:        2;      -- packets the VC may hold in the input buffer of B
  CNT_MOD:    4;      -- cumulative credit counter modulo this
  CHAN:       2;      -- words in flight each way
  MAX_FAULTS: 1;      -- words corrupted or lost
  MAX_SYNC:   1;      -- losses of sync at either end
  MAX_RESETS: 0;      -- resets of either end
  TRAIN_K:    1;      -- good training words in a row to leave training

  -- Rules the model settled. STRICT_LOSS only tightens the checker.
  KEEPALIVE:        true;   -- B repeats its carrier while the channel back is empty
  EARLY_CREDITS:    true;   -- an up B with no NAK to send puts a freed credit in a carrier at once
  ACK_ON_MARKER:    true;   -- a replay marker makes B send a carrier
  LOAD_SEEN_ONLY:   true;   -- a fresh end loads credits only from a word with seen set
  SURVIVOR_RELOAD:  true;   -- the surviving end takes the counter of the fresh partner
  FRESH_RECOUNT:    true;   -- acting on a fresh partner restarts the training count
  FRESH_ONCE:       true;   -- a fresh partner is acted on once per partner reset
  MARKER_ON_JUMP:   true;   -- an ACK that passes the replay point starts a new marker
  QUIET_AFTER_RESET: true;  -- a reset end stays silent and deaf until the partner noticed
  UP_ON_MARKER:     true;   -- a good replay marker also ends training
  TAIL_IGNORED:     true;   -- an up end retrains only on a training word without seen
  FRESH_ECHO:       true;   -- training words echo that the fresh partner was acted on
  STRICT_LOSS:      false;  -- only packets issued before the reset may be lost
  SILENCE:          true;   -- a silent partner makes an up end retrain and forget it
  SEEN_STICKY:      true;   -- seen stays set for the rest of a training episode, and a word
                            -- that shows the partner up ends training even after a bad word
  ACKED_SENT:       false;  -- acked in training words, and a fresh end leaves only after sending it

type
  seq_t:   0..SEQ_MOD-1;
  cnt_t:   0..CNT_MOD-1;
  id_t:    0..NPKT;
  occ_t:   0..CAP;
  count_t: 0..WINDOW;
  side_t:  0..1;      -- 0 is A, 1 is B; channel d runs from side d to the other

  kind_t: enum { W_DATA, W_MARKER, W_TRAIN, W_CARRIER, W_NAK, W_BAD };

  word_t: record
    kind:  kind_t;
    seq:   seq_t;     -- DATA sequence, MARKER first resent, ACK of CARRIER, NAK and TRAIN
    id:    id_t;      -- DATA packet
    cnt:   cnt_t;     -- credit counter of CARRIER, NAK and TRAIN from B
    occ:   occ_t;     -- occupancy of TRAIN from B
    fresh: boolean;   -- TRAIN
    seen:  boolean;   -- TRAIN, the sender has seen TRAIN_K good training words
    echo:  boolean;   -- TRAIN, the sender has acted on the fresh flag of the receiver
    acked: boolean;   -- TRAIN, the sender is fresh and has seen echo from the receiver
    prior: boolean;   -- sent before the sender was last reset
    stale: boolean;   -- sent before the sender noticed the silence of its reset partner
  end;

  chan_t: record
    n: 0..CHAN;
    w: array [0..CHAN-1] of word_t;
  end;

  lstate_t: enum { L_TRAIN, L_UP };

  train_t: record
    state:        lstate_t;
    fresh:        boolean;     -- left reset and not yet up
    good:         0..TRAIN_K;  -- good training words in a row
    partner_seen: boolean;
    sent_seen:    boolean;     -- sent a training word with seen set
    fresh_done:   boolean;     -- acted on the fresh partner, armed again by a sign of its progress
    echo:         boolean;     -- acted on the fresh partner, which still shows fresh
    silence:      boolean;     -- the partner was reset and its silence is still to come
    quiet:        boolean;     -- after reset, sends nothing and drops what it receives
    echo_seen:    boolean;     -- fresh and the partner has acted on it
    sent_acked:   boolean;     -- sent a training word with acked set
    announce:     boolean;     -- the next training word shows seen clear
  end;

var
  chan:   array [side_t] of chan_t;
  link:   array [side_t] of train_t;

  -- A, transmitter
  base:       seq_t;     -- oldest word not acknowledged
  next:       seq_t;     -- next new sequence number
  txp:        seq_t;     -- next word to send, replay while txp != next
  marker_due: boolean;
  base_id:    id_t;      -- packet held at base
  next_id:    id_t;      -- next packet of the source
  owed:       occ_t;     -- packets sent and not credited back
  seen_cnt:   cnt_t;     -- last credit counter of B applied
  loaded:     boolean;   -- credit state valid after reset

  -- B, receiver
  expect:     seq_t;
  discard:    boolean;   -- dropping sequenced words after a bad one
  nak_due:    boolean;
  ack_due:    boolean;
  drop:       count_t;   -- duplicates still to drop after a marker
  occ:        occ_t;
  freed:      cnt_t;
  sent_ack:   seq_t;     -- values in the last carrier
  sent_cnt:   cnt_t;

  -- Checker
  faults:     0..MAX_FAULTS;
  syncs:      0..MAX_SYNC;
  resets:     0..MAX_RESETS;
  expect_id:  id_t;      -- next packet B must deliver
  may_lose:   id_t;      -- packets below this may be lost to a reset

-- CHANNELS

function room(d: side_t): boolean;
begin
  return chan[d].n < CHAN;
end;

procedure push(d: side_t; w: word_t);
begin
  chan[d].w[chan[d].n] := w;
  chan[d].w[chan[d].n].prior := false;
  chan[d].w[chan[d].n].stale := false;
  chan[d].n := chan[d].n + 1;
end;

procedure pop(d: side_t);
begin
  for i: 0..CHAN-2 do
    chan[d].w[i] := chan[d].w[i+1];
  end;
  undefine chan[d].w[CHAN-1];
  chan[d].n := chan[d].n - 1;
  if chan[d].n < CHAN then
    for i: 0..CHAN-1 do
      if i >= chan[d].n then undefine chan[d].w[i]; end;
    end;
  end;
end;

function dist(from: seq_t; upto: seq_t): 0..SEQ_MOD-1;
begin
  return (upto + SEQ_MOD - from) % SEQ_MOD;
end;

function cdist(from: cnt_t; upto: cnt_t): 0..CNT_MOD-1;
begin
  return (upto + CNT_MOD - from) % CNT_MOD;
end;

-- TRAINING, BOTH ENDS

procedure clear_end(s: side_t; quiet: boolean);
begin
  link[s].state := L_TRAIN;
  link[s].fresh := true;
  link[s].good := 0;
  link[s].partner_seen := false;
  link[s].sent_seen := false;
  link[s].fresh_done := false;
  link[s].echo := false;
  link[s].echo_seen := false;
  link[s].sent_acked := false;
  link[s].announce := false;
  link[s].silence := false;
  link[s].quiet := quiet;
end;

procedure enter_training(s: side_t);
begin
  link[s].state := L_TRAIN;
  link[s].announce := true;
  link[s].good := 0;
  link[s].partner_seen := false;
  link[s].sent_seen := false;
end;

-- A fresh end takes the seen flag only from a partner that has acted on its fresh flag.
procedure count_training(s: side_t; w: word_t);
begin
  if link[s].good < TRAIN_K then link[s].good := link[s].good + 1; end;
  if w.seen & (w.echo | !link[s].fresh | !FRESH_ECHO) then link[s].partner_seen := true; end;
end;

-- The fresh flag of the partner; act is set when this end acts on it now. A fresh partner
-- that has already seen this end act on it sets acked, and such words are not acted on again.
procedure partner_fresh(s: side_t; w: word_t; var act: boolean);
begin
  act := false;
  if w.echo & link[s].fresh then link[s].echo_seen := true; end;
  if !w.fresh | (w.acked & ACKED_SENT) then link[s].fresh_done := false; end;
  if !w.fresh then link[s].echo := false; end;
  if w.fresh & !(FRESH_ONCE & (link[s].fresh_done | (w.acked & ACKED_SENT))) then
    act := true;
    link[s].fresh_done := true;
    link[s].echo := true;
  end;
end;

procedure recount(s: side_t; w: word_t);
begin
  if FRESH_RECOUNT then
    link[s].good := 1;
    link[s].partner_seen := w.seen & (w.echo | !link[s].fresh | !FRESH_ECHO);
    link[s].sent_seen := false;
  end;
end;

-- Leaving training happens in the same step as the word that completes it.
procedure try_leave(s: side_t; marker: boolean);
begin
  if link[s].state = L_TRAIN & (link[s].good = TRAIN_K | (marker & SEEN_STICKY)) & link[s].sent_seen
     & (!link[s].fresh | link[s].sent_acked | !ACKED_SENT)
     & (link[s].partner_seen | (marker & UP_ON_MARKER)) & (s = 1 | loaded) then
    link[s].state := L_UP;
    link[s].fresh := false;
    link[s].echo_seen := false;
    if s = 0 then
      txp := base;
      marker_due := true;
    else
      ack_due := true;
      discard := true;
      drop := 0;
    end;
  end;
end;

-- A, TRANSMITTER

procedure a_ack(ack: seq_t);
var d: 0..SEQ_MOD-1; pos: 0..SEQ_MOD-1;
begin
  d := dist(base, ack);
  if d > dist(base, next) then error "ACK outside the replay window"; end;
  if d > 0 & base_id + d > expect_id then error "ACK for a packet not delivered"; end;
  pos := dist(base, txp);
  if pos < d then
    txp := ack;
    if MARKER_ON_JUMP then marker_due := true; end;
  end;
  base := ack;
  base_id := base_id + d;
end;

procedure a_credit(cnt: cnt_t);
var d: 0..CNT_MOD-1;
begin
  d := cdist(seen_cnt, cnt);
  if d > owed then error "credit returned that was never taken"; end;
  owed := owed - d;
  seen_cnt := cnt;
end;

procedure a_drop_replay();
begin
  if next_id > may_lose & !STRICT_LOSS then may_lose := next_id; end;
  base := 0;
  next := 0;
  txp := 0;
  marker_due := false;
  base_id := next_id;
end;

procedure a_receive(w: word_t);
var act: boolean;
begin
  switch w.kind
  case W_CARRIER, W_NAK:
    link[0].fresh_done := false;
    link[0].echo := false;
    try_leave(0, true);
    if link[0].state = L_UP then
      a_ack(w.seq);
      a_credit(w.cnt);
      if w.kind = W_NAK then
        txp := base;
        marker_due := true;
      end;
    end;
  case W_TRAIN:
    partner_fresh(0, w, act);
    if link[0].state = L_UP & w.seen & !act & TAIL_IGNORED then
      if loaded then
        a_ack(w.seq);
        a_credit(w.cnt);
      end;
      return;
    end;
    if link[0].state = L_UP then enter_training(0); end;
    count_training(0, w);
    if act then recount(0, w); end;
    if act then
      a_drop_replay();
      owed := 0;
      if SURVIVOR_RELOAD | !loaded then seen_cnt := w.cnt; end;
      loaded := true;
    elsif link[0].fresh then
      if (w.seen & (w.echo | !FRESH_ECHO)) | !LOAD_SEEN_ONLY then
        owed := w.occ;
        seen_cnt := w.cnt;
        loaded := true;
      end;
    elsif loaded then
      a_ack(w.seq);
      a_credit(w.cnt);
    end;
    try_leave(0, false);
  case W_BAD:
    if link[0].state = L_TRAIN then link[0].good := 0; end;
  else
    error "A received a word that only A sends";
  end;
end;

-- B, RECEIVER

procedure clear_receiver();
begin
  expect := 0; discard := false; nak_due := false; ack_due := false; drop := 0;
  occ := 0; freed := 0; sent_ack := 0; sent_cnt := 0;
end;

-- CARRIER or NAK with the receiver status
procedure b_send_status(kind: kind_t);
var w: word_t;
begin
  undefine w;
  w.kind := kind;
  w.seq := expect;
  w.cnt := freed;
  push(1, w);
  sent_ack := expect;
  sent_cnt := freed;
end;

procedure b_bad();
begin
  drop := 0;
  if !discard then
    discard := true;
    nak_due := true;
    if faults = 0 & syncs = 0 & resets = 0 then error "NAK without a fault"; end;
  end;
end;

procedure b_receive(w: word_t);
var act: boolean;
begin
  switch w.kind
  case W_DATA:
    link[1].fresh_done := false;
    link[1].echo := false;
    if link[1].state = L_UP then
      if drop > 0 then
        if w.seq = (expect + SEQ_MOD - drop) % SEQ_MOD then
          drop := drop - 1;
        else
          b_bad();
        end;
      elsif w.seq = expect then
        if occ = CAP then error "input buffer overflow"; end;
        if w.id < expect_id then error "packet delivered twice"; end;
        if w.id > expect_id & w.id > may_lose then error "packet skipped"; end;
        if w.id < NPKT then expect_id := w.id + 1; end;
        occ := occ + 1;
        expect := (expect + 1) % SEQ_MOD;
        discard := false;
      elsif !discard then
        b_bad();
      end;
    end;
  case W_MARKER:
    link[1].fresh_done := false;
    link[1].echo := false;
    try_leave(1, true);
    if link[1].state = L_UP then
      if dist(w.seq, expect) > WINDOW then error "marker outside the replay window"; end;
      drop := dist(w.seq, expect);
      discard := false;
      nak_due := false;
      if ACK_ON_MARKER then ack_due := true; end;
    end;
  case W_TRAIN:
    partner_fresh(1, w, act);
    if link[1].state = L_UP & w.seen & !act & TAIL_IGNORED then return; end;
    if link[1].state = L_UP then enter_training(1); end;
    count_training(1, w);
    if act then recount(1, w); end;
    try_leave(1, false);
    if act then
      expect := 0;
      discard := false;
      nak_due := false;
      drop := 0;
    end;
  case W_BAD:
    if link[1].state = L_TRAIN then
      link[1].good := 0;
    else
      b_bad();
    end;
  else
    error "B received a word that only B sends";
  end;
end;

-- START

startstate
  undefine chan;
  for s: side_t do
    chan[s].n := 0;
    clear_end(s, false);
  end;
  base := 0; next := 0; txp := 0; marker_due := false;
  base_id := 0; next_id := 0; owed := 0; seen_cnt := 0; loaded := false;
  clear_receiver();
  faults := 0; syncs := 0; resets := 0; expect_id := 0; may_lose := 0;
end;

-- TRAINING WORDS AND BRING-UP

ruleset s: side_t do
  rule "send training word"
    link[s].state = L_TRAIN & !link[s].quiet & room(s)
  ==>
  var w: word_t;
  begin
    undefine w;
    w.kind := W_TRAIN;
    w.fresh := link[s].fresh;
    w.echo := link[s].echo;
    w.acked := link[s].echo_seen;
    if w.acked then link[s].sent_acked := true; end;
    w.seen := (link[s].good = TRAIN_K | (link[s].sent_seen & SEEN_STICKY)) & !link[s].announce;
    link[s].announce := false;
    if w.seen then link[s].sent_seen := true; end;
    try_leave(s, false);
    if s = 1 then
      w.seq := expect;
      w.cnt := freed;
      w.occ := occ;
    end;
    push(s, w);
  end;

  rule "notice silence"
    link[s].silence
    & !exists i: 0..CHAN-1 do i < chan[1-s].n & chan[1-s].w[i].prior endexists
  ==>
  begin
    link[s].silence := false;
    link[s].fresh_done := false;
    link[s].echo := false;
    enter_training(s);
    for i: 0..CHAN-1 do
      if i < chan[s].n then chan[s].w[i].stale := true; end;
    end;
  end;

  rule "end quiet"
    link[s].quiet & !link[1-s].silence
    & !exists i: 0..CHAN-1 do i < chan[1-s].n & chan[1-s].w[i].stale endexists
  ==>
  begin
    link[s].quiet := false;
  end;

  rule "loss of sync"
    syncs < MAX_SYNC
  ==>
  begin
    syncs := syncs + 1;
    enter_training(s);
  end;

  rule "reset"
    resets < MAX_RESETS
  ==>
  begin
    resets := resets + 1;
    for i: 0..CHAN-1 do
      if i < chan[s].n then chan[s].w[i].prior := true; end;
    end;
    clear_end(s, QUIET_AFTER_RESET);
    if SILENCE then link[1-s].silence := true; end;
    if next_id > may_lose then may_lose := next_id; end;
    if s = 0 then
      a_drop_replay();
      owed := 0;
      seen_cnt := 0;
      loaded := false;
    else
      clear_receiver();
    end;
  end;

  rule "corrupt word"
    faults < MAX_FAULTS & chan[s].n > 0 & chan[s].w[0].kind != W_BAD
  ==>
  var w: word_t;
  begin
    faults := faults + 1;
    w := chan[s].w[0];
    undefine chan[s].w[0];
    chan[s].w[0].kind := W_BAD;
    chan[s].w[0].prior := w.prior;
    chan[s].w[0].stale := w.stale;
  end;

  rule "lose word"
    faults < MAX_FAULTS & chan[s].n > 0
  ==>
  begin
    faults := faults + 1;
    pop(s);
  end;
end;

-- A SENDS

rule "A sends new packet"
  link[0].state = L_UP & txp = next & !marker_due & dist(base, next) < WINDOW & owed < CAP
  & next_id < NPKT & room(0)
==>
var w: word_t;
begin
  undefine w;
  w.kind := W_DATA;
  w.seq := next;
  w.id := next_id;
  push(0, w);
  next := (next + 1) % SEQ_MOD;
  txp := next;
  next_id := next_id + 1;
  owed := owed + 1;
end;

rule "A sends replay marker"
  link[0].state = L_UP & marker_due & room(0)
==>
var w: word_t;
begin
  undefine w;
  w.kind := W_MARKER;
  w.seq := txp;
  push(0, w);
  marker_due := false;
end;

rule "A resends packet"
  link[0].state = L_UP & !marker_due & txp != next & room(0)
==>
var w: word_t;
begin
  undefine w;
  w.kind := W_DATA;
  w.seq := txp;
  w.id := base_id + dist(base, txp);
  push(0, w);
  txp := (txp + 1) % SEQ_MOD;
end;

rule "A ACK timeout"
  link[0].state = L_UP & base != next & !(txp = base & marker_due)
==>
begin
  txp := base;
  marker_due := true;
end;

rule "A receives"
  chan[1].n > 0
==>
var w: word_t;
begin
  w := chan[1].w[0];
  pop(1);
  if !link[0].quiet then a_receive(w); end;
end;

-- B SENDS

rule "B sends carrier"
  link[1].state = L_UP & room(1)
  & (ack_due | sent_ack != expect | sent_cnt != freed | (KEEPALIVE & chan[1].n = 0))
==>
begin
  b_send_status(W_CARRIER);
  ack_due := false;
end;

rule "B sends NAK"
  link[1].state = L_UP & discard & room(1)
==>
begin
  b_send_status(W_NAK);
  nak_due := false;
end;

rule "B frees packet"
  occ > 0
==>
begin
  occ := occ - 1;
  freed := (freed + 1) % CNT_MOD;
  -- Without room the link is busy and the change waits for "B sends carrier".
  if EARLY_CREDITS & link[1].state = L_UP & !nak_due & room(1) then
    b_send_status(W_CARRIER);
    ack_due := false;
  end;
end;

rule "B receives"
  chan[0].n > 0
==>
var w: word_t;
begin
  w := chan[0].w[0];
  pop(0);
  if !link[1].quiet then b_receive(w); end;
end;

-- PROPERTIES

-- Without a reset every packet A owes is in flight, in the buffer or freed and not yet seen.
invariant "credits conserved"
  resets > 0
  | owed = (next_id - expect_id) + occ + cdist(seen_cnt, freed);

liveness "every packet delivered or lost, every credit back"
  next_id = NPKT & base = next & occ = 0 & owed = 0
  & link[0].state = L_UP & link[1].state = L_UP;
