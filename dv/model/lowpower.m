-- Low-power entry and wake of ck_link, both ends, with the PHY sideband.
--
-- Each end sends data when it has demand, acknowledges what it receives and enters low power
-- through LP_REQ, LP_ACK and LP_NAK. The PHY of an end goes low while lp_req is high, and the
-- partner then sees lock low, and wake_det while it wakes. Words may be corrupted or lost up to a
-- bound, and words in flight from an end are lost when its PHY goes low.
--
-- Left out: sequence numbers, credits and replay depth (one data word may be unacknowledged at
-- a time, which link.m covers in full), the training handshake (an end leaves training when it
-- has lock and the partner is training or up), wake errors, and real time. Timers fire at any
-- time, except that the requester's answer wait and the responder's wait after LP_ACK end only
-- when no answer or entry can still come, which their lengths guarantee.

const
  CHAN:       2;      -- words in flight each way
  MAX_FAULTS: 1;      -- words corrupted or lost
  DATA_MAX:   2;      -- data words each end sends
  WITHDRAW:   true;   -- demand may arrive while an end waits for its answer

type
  side_t: 0..1;
  kind_t: enum { W_DATA, W_CARRIER, W_NAK, W_REPLAY, W_LP_REQ, W_LP_ACK, W_LP_NAK, W_LP_CANCEL,
                 W_BAD };

  word_t: record
    kind: kind_t;
    ack:  boolean;    -- acknowledges everything the sender has received
    cur:  boolean;    -- LP_REQ: the sender's latest, LP_ACK and LP_NAK: answers the latest
  end;

  chan_t: record
    n: 0..CHAN;
    w: array [0..CHAN-1] of word_t;
  end;

  link_t: enum { L_TRAIN, L_UP, L_LOW };
  lp_t:   enum { LP_OFF, LP_ASK, LP_HOLD, LP_ENTER, LP_SLEEP, LP_WAKE, LP_RETRAIN };
  phy_t:  enum { P_ACTIVE, P_LOW, P_WAKING };
  send_t: enum { S_NONE, S_LP_REQ, S_LP_ACK, S_LP_NAK, S_LP_CANCEL };

  end_t: record
    link:      link_t;
    lp:        lp_t;
    phy:       phy_t;
    demand:    boolean;
    data:      0..DATA_MAX;  -- data words sent
    unacked:   boolean;   -- data sent and not acknowledged
    ack_due:   boolean;   -- data received and not acknowledged
    waiting:   boolean;   -- bad word seen, waiting for a replay
    nak_due:   boolean;
    replay:    boolean;   -- NAK received or ACK timeout, REPLAY to send
    resend:    boolean;   -- data to resend after REPLAY
    send:      send_t;    -- LP word to send
    answer:    boolean;   -- the LP_ACK or LP_NAK to send answers the partner's latest LP_REQ
    sent:      boolean;   -- own LP word of this handshake has left
    answered:  boolean;   -- LP_ASK only: LP_ACK given to a crossing LP_REQ
    wake_seen: boolean;
    probe:     boolean;
  end;

var
  chan:   array [side_t] of chan_t;
  e:      array [side_t] of end_t;
  faults: 0..MAX_FAULTS;

-- CHANNELS

function room(d: side_t): boolean;
begin
  return chan[d].n < CHAN;
end;

procedure push(d: side_t; k: kind_t; c: boolean);
begin
  chan[d].w[chan[d].n].kind := k;
  chan[d].w[chan[d].n].ack := e[d].ack_due;
  if k = W_LP_REQ | k = W_LP_ACK | k = W_LP_NAK then
    chan[d].w[chan[d].n].cur := c;
  else
    undefine chan[d].w[chan[d].n].cur;
  end;
  chan[d].n := chan[d].n + 1;
  e[d].ack_due := false;
end;

procedure pop(d: side_t);
begin
  for i: 0..CHAN-2 do
    chan[d].w[i] := chan[d].w[i+1];
  end;
  undefine chan[d].w[CHAN-1];
  chan[d].n := chan[d].n - 1;
end;

procedure flush(d: side_t);
begin
  undefine chan[d];
  chan[d].n := 0;
end;

function in_flight(d: side_t; k: kind_t): boolean;
begin
  for i: 0..CHAN-1 do
    if i < chan[d].n then
      if chan[d].w[i].kind = k then return true; end;
    end;
  end;
  return false;
end;

function acks_in_flight(d: side_t): boolean;
begin
  for i: 0..CHAN-1 do
    if i < chan[d].n then
      if chan[d].w[i].kind != W_BAD & chan[d].w[i].ack then return true; end;
    end;
  end;
  return false;
end;

-- SIDEBAND

function lock(s: side_t): boolean;
begin
  return e[1-s].phy = P_ACTIVE;
end;

function wake_det(s: side_t): boolean;
begin
  return e[1-s].phy = P_WAKING;
end;

function lp_req(s: side_t): boolean;
begin
  return e[s].lp = LP_ENTER | e[s].lp = LP_SLEEP | e[s].probe;
end;

function can_send(s: side_t): boolean;
begin
  return e[s].link = L_UP & e[s].phy = P_ACTIVE & room(s)
       & (e[s].lp = LP_OFF | e[s].lp = LP_ASK | e[s].lp = LP_HOLD);
end;

function idle(s: side_t): boolean;
begin
  return !e[s].unacked & !e[s].waiting & !e[s].nak_due & !e[s].replay & !e[s].resend;
end;

-- HANDSHAKE

-- A new LP_REQ makes every earlier request and every answer to one out of date. This stands for
-- request numbers that never wrap, which the design's 256 numbers and the idle count between
-- requests ensure.
procedure new_request(s: side_t);
begin
  for i: 0..CHAN-1 do
    if i < chan[s].n then
      if chan[s].w[i].kind = W_LP_REQ then chan[s].w[i].cur := false; end;
    end;
    if i < chan[1-s].n then
      if chan[1-s].w[i].kind = W_LP_ACK | chan[1-s].w[i].kind = W_LP_NAK then
        chan[1-s].w[i].cur := false;
      end;
    end;
  end;
  if e[1-s].send = S_LP_ACK | e[1-s].send = S_LP_NAK then e[1-s].answer := false; end;
end;

-- A REPLAY still due at entry answers a NAK of a control word and resends nothing, so it is
-- dropped.
procedure commit(s: side_t);
begin
  e[s].lp := LP_ENTER;
  e[s].link := L_LOW;
  e[s].send := S_NONE;
  undefine e[s].answer;
  undefine e[s].answered;
  e[s].waiting := false;
  e[s].nak_due := false;
  e[s].replay := false;
end;

procedure end_handshake(s: side_t);
begin
  e[s].lp := LP_OFF;
  e[s].send := S_NONE;
  undefine e[s].answer;
  undefine e[s].answered;
  e[s].wake_seen := false;
end;

-- Demand withdraws a request that this end has not joined as a responder. LP_CANCEL behind an
-- LP_REQ that has left ends the partner's wait. Request numbers never wrap here and words keep
-- their order, so an LP_CANCEL always names the request its receiver answered last.
procedure withdraw(s: side_t);
begin
  if e[s].sent then
    end_handshake(s);
    e[s].send := S_LP_CANCEL;
  else
    end_handshake(s);
  end;
end;

function withdraws(s: side_t): boolean;
begin
  return e[s].lp = LP_ASK & e[s].demand & !e[s].answered & lock(s)
       & (e[s].send = S_NONE | e[s].send = S_LP_REQ);
end;

procedure receive(s: side_t; w: word_t);
begin
  if e[s].link = L_UP then
    if w.kind != W_BAD & w.ack then e[s].unacked := false; end;
    switch w.kind
    case W_BAD:
      if !e[s].waiting then
        e[s].waiting := true;
        e[s].nak_due := true;
      end;
    case W_DATA:
      if !e[s].waiting then e[s].ack_due := true; end;
      if e[s].lp = LP_ASK | e[s].lp = LP_HOLD then end_handshake(s); end;
    case W_NAK, W_REPLAY:
      -- Neither ends the wait of an end that has sent LP_ACK, because the partner may be
      -- entering on it and the word may only answer an error.
      if w.kind = W_NAK then
        e[s].replay := true;
      else
        e[s].waiting := false;
        e[s].nak_due := false;
      end;
      if e[s].lp = LP_ASK then
        if !e[s].answered then end_handshake(s); end;
      end;
    case W_LP_CANCEL:
      if e[s].lp = LP_HOLD then
        end_handshake(s);
      elsif e[s].lp = LP_ASK then
        if e[s].answered then e[s].answered := false; end;
      end;
    case W_LP_NAK:
      -- An end that has answered the partner's LP_REQ may still be followed, so it goes on
      -- waiting as a responder.
      if e[s].lp = LP_ASK & w.cur then
        if e[s].answered then
          e[s].lp := LP_HOLD;
          undefine e[s].answered;
        else
          end_handshake(s);
        end;
      end;
    case W_LP_REQ:
      e[s].answer := w.cur;
      switch e[s].lp
      case LP_OFF:
        if idle(s) & !e[s].demand then
          e[s].send := S_LP_ACK;
          e[s].sent := false;
          e[s].lp := LP_HOLD;
          undefine e[s].answered;
        else
          e[s].send := S_LP_NAK;
        end;
      case LP_HOLD:
        e[s].send := S_LP_ACK;
      case LP_ASK:
        -- Both asked. Each answers the other and enters on the answer to its own LP_REQ, so an
        -- end that has meanwhile given up its own request still decides for itself. With
        -- demand, an end that has not joined refuses, and gives up an LP_REQ not yet sent.
        if e[s].demand & !e[s].answered then
          if !e[s].sent then end_handshake(s); end;
          e[s].send := S_LP_NAK;
          e[s].answer := w.cur;
        else
          e[s].send := S_LP_ACK;
          if !e[s].sent then
            e[s].lp := LP_HOLD;
            undefine e[s].answered;
          else
            e[s].answered := true;
          end;
        end;
      else
      end;
    case W_LP_ACK:
      if e[s].lp = LP_ASK & e[s].sent & w.cur then commit(s); end;
    case W_CARRIER:
    end;
  end;
end;

ruleset s: side_t do

  -- DATA AND ACKNOWLEDGEMENT

  rule "send data"
    can_send(s) & e[s].lp = LP_OFF & e[s].demand & !e[s].unacked & !e[s].replay & !e[s].resend
    & e[s].data < DATA_MAX
  ==>
  begin
    push(s, W_DATA, false);
    e[s].unacked := true;
    e[s].data := e[s].data + 1;
  end;

  rule "send carrier"
    can_send(s) & e[s].ack_due
  ==>
  begin
    push(s, W_CARRIER, false);
  end;

  rule "send NAK"
    can_send(s) & e[s].nak_due
  ==>
  begin
    push(s, W_NAK, false);
    e[s].nak_due := false;
  end;

  -- The NAK and ACK timers are long, so they fire only when nothing already sent can end the
  -- wait.
  rule "repeat NAK"
    e[s].link = L_UP & e[s].waiting & !e[s].nak_due
    & !in_flight(s, W_NAK) & !in_flight(1-s, W_REPLAY) & !e[1-s].replay
  ==>
  begin
    e[s].nak_due := true;
  end;

  rule "ACK timeout"
    e[s].link = L_UP & e[s].unacked & !e[s].replay & !e[s].resend
    & !in_flight(s, W_DATA) & !e[1-s].ack_due & !acks_in_flight(1-s)
  ==>
  begin
    e[s].replay := true;
  end;

  rule "send REPLAY"
    can_send(s) & e[s].replay
  ==>
  begin
    push(s, W_REPLAY, false);
    e[s].replay := false;
    e[s].resend := e[s].unacked;
  end;

  rule "resend data"
    can_send(s) & e[s].resend
  ==>
  begin
    push(s, W_DATA, false);
    e[s].resend := false;
  end;

  rule "receive"
    chan[1-s].n > 0
  ==>
  var w: word_t;
  begin
    w := chan[1-s].w[0];
    pop(1-s);
    receive(s, w);
  end;

  -- DEMAND
  -- A sleeping end gets new demand only while its partner sleeps too, so an end left asleep
  -- alone must be woken by the protocol.

  -- Demand may also arrive while the end waits for the answer to its LP_REQ, which it withdraws
  -- or, once answered, enters with.
  rule "demand changes"
    e[s].lp = LP_OFF | (WITHDRAW & e[s].lp = LP_ASK & !e[s].demand)
    | (e[s].lp = LP_SLEEP & e[1-s].lp = LP_SLEEP & !e[s].demand)
  ==>
  begin
    e[s].demand := !e[s].demand;
  end;

  rule "withdraw request"
    e[s].link = L_UP & withdraws(s)
  ==>
  begin
    withdraw(s);
  end;

  -- ENTRY

  rule "request low power"
    can_send(s) & e[s].lp = LP_OFF & e[s].send = S_NONE & !e[s].demand & idle(s)
  ==>
  begin
    e[s].lp := LP_ASK;
    e[s].send := S_LP_REQ;
    e[s].sent := false;
    e[s].answered := false;
  end;

  rule "send LP word"
    can_send(s) & e[s].send != S_NONE
  ==>
  begin
    switch e[s].send
    case S_LP_REQ:
      new_request(s);
      push(s, W_LP_REQ, true);
    case S_LP_ACK: push(s, W_LP_ACK, e[s].answer);
    case S_LP_NAK: push(s, W_LP_NAK, e[s].answer);
    case S_LP_CANCEL: push(s, W_LP_CANCEL, false);
    end;
    e[s].send := S_NONE;
    e[s].sent := true;
    undefine e[s].answer;
  end;

  rule "lock lost in handshake"
    (e[s].lp = LP_ASK | e[s].lp = LP_HOLD) & e[s].link = L_UP & !lock(s)
  ==>
  begin
    if e[s].sent then
      commit(s);
      if wake_det(s) then e[s].wake_seen := true; end;
    else
      end_handshake(s);
      e[s].link := L_TRAIN;
    end;
  end;

  -- Lock low ends a wait before its timer does.
  rule "answer wait ends"
    e[s].lp = LP_ASK & e[s].sent & e[s].send = S_NONE & lock(s)
    & !in_flight(s, W_LP_REQ) & !in_flight(s, W_LP_ACK)
    & !in_flight(1-s, W_LP_ACK) & !in_flight(1-s, W_LP_REQ)
    & !in_flight(1-s, W_LP_NAK) & e[1-s].send = S_NONE
    & e[1-s].lp != LP_ENTER & e[1-s].lp != LP_SLEEP
  ==>
  begin
    end_handshake(s);
  end;

  rule "hold wait ends"
    e[s].lp = LP_HOLD & !in_flight(s, W_LP_ACK) & e[s].send = S_NONE & lock(s)
    & e[1-s].lp != LP_ENTER & e[1-s].lp != LP_SLEEP
  ==>
  begin
    end_handshake(s);
  end;

  -- wake_det comes with lock low, so an end still waiting in the handshake notes it as it
  -- follows the partner.
  rule "observe wake"
    (e[s].lp = LP_ENTER | e[s].lp = LP_SLEEP) & wake_det(s) & !e[s].wake_seen
  ==>
  begin
    e[s].wake_seen := true;
  end;

  rule "PHY low"
    e[s].lp = LP_ENTER & e[s].phy = P_LOW
  ==>
  begin
    e[s].lp := LP_SLEEP;
  end;

  -- WAKE

  rule "wake"
    e[s].lp = LP_SLEEP & (e[s].demand | e[s].wake_seen | wake_det(s) | e[s].ack_due)
  ==>
  begin
    e[s].lp := LP_WAKE;
  end;

  rule "PHY left low"
    e[s].lp = LP_WAKE & e[s].phy != P_LOW
  ==>
  begin
    e[s].lp := LP_RETRAIN;
    e[s].link := L_TRAIN;
    e[s].wake_seen := false;
  end;

  -- TRAINING

  rule "trained"
    e[s].link = L_TRAIN & lock(s) & e[s].phy = P_ACTIVE
    & (e[1-s].link = L_TRAIN | e[1-s].link = L_UP)
  ==>
  begin
    e[s].link := L_UP;
    if e[s].lp = LP_RETRAIN then e[s].lp := LP_OFF; end;
  end;

  rule "lock lost"
    e[s].link = L_UP & !lock(s) & e[s].lp = LP_OFF
  ==>
  begin
    e[s].link := L_TRAIN;
    e[s].waiting := false;
    e[s].nak_due := false;
  end;

  rule "partner training"
    e[s].link = L_UP & e[1-s].link = L_TRAIN & lock(s) & e[1-s].phy = P_ACTIVE
  ==>
  begin
    if e[s].lp = LP_ASK | e[s].lp = LP_HOLD then end_handshake(s); end;
    e[s].link := L_TRAIN;
    e[s].waiting := false;
    e[s].nak_due := false;
  end;

  -- The probe waits 1,024 cycles of lock low after the start of training and the last wake_det,
  -- longer than any wake the partner has a reason for, so it fires only at a partner that stays
  -- asleep.
  rule "wake probe"
    e[s].link = L_TRAIN & !lock(s) & (e[s].lp = LP_OFF | e[s].lp = LP_RETRAIN) & !e[s].probe
    & e[1-s].lp = LP_SLEEP & !e[1-s].demand & !e[1-s].wake_seen & !wake_det(1-s)
    & !e[1-s].ack_due
  ==>
  begin
    e[s].probe := true;
  end;

  rule "probe done"
    e[s].probe & e[s].phy = P_LOW
  ==>
  begin
    e[s].probe := false;
  end;

  -- PHY

  rule "PHY enters low power"
    e[s].phy = P_ACTIVE & lp_req(s)
  ==>
  begin
    e[s].phy := P_LOW;
    flush(s);
  end;

  rule "PHY wakes"
    e[s].phy = P_LOW & !lp_req(s)
  ==>
  begin
    e[s].phy := P_WAKING;
  end;

  -- wake_det lasts the PHY's wake delay, longer than the cycle the partner needs to note it.
  rule "PHY active"
    e[s].phy = P_WAKING
    & !((e[1-s].lp = LP_ASK | e[1-s].lp = LP_HOLD | e[1-s].lp = LP_ENTER | e[1-s].lp = LP_SLEEP)
        & !e[1-s].wake_seen)
  ==>
  begin
    e[s].phy := P_ACTIVE;
  end;

  -- FAULTS

  rule "corrupt word"
    chan[s].n > 0 & faults < MAX_FAULTS
  ==>
  begin
    chan[s].w[0].kind := W_BAD;
    faults := faults + 1;
  end;

  rule "lose word"
    chan[s].n > 0 & faults < MAX_FAULTS
  ==>
  begin
    pop(s);
    faults := faults + 1;
  end;

end;

startstate
begin
  undefine chan;
  undefine e;
  faults := 0;
  for s: side_t do
    chan[s].n := 0;
    e[s].link := L_UP;
    e[s].lp := LP_OFF;
    e[s].phy := P_ACTIVE;
    e[s].demand := false;
    e[s].data := 0;
    e[s].unacked := false;
    e[s].ack_due := false;
    e[s].waiting := false;
    e[s].nak_due := false;
    e[s].replay := false;
    e[s].resend := false;
    e[s].send := S_NONE;
    e[s].sent := false;
    e[s].wake_seen := false;
    e[s].probe := false;
  end;
end;

-- PROPERTIES

invariant "low power owes nothing"
  forall s: side_t do
    (e[s].lp = LP_ENTER | e[s].lp = LP_SLEEP) -> (!e[s].unacked & !e[s].ack_due)
  end;

-- An end up and outside a handshake never sees lock fall, so a single bad or lost word never
-- costs a retrain and the wake probe. The model has no lock glitch.
invariant "no lock loss outside a handshake"
  forall s: side_t do
    (e[s].link = L_UP & e[s].lp = LP_OFF) -> lock(s)
  end;

-- Without faults an end sleeps only when its partner has agreed, so the wake probe is never
-- needed.
invariant "low power only after agreement"
  faults > 0
  | forall s: side_t do
      e[s].lp = LP_SLEEP -> (e[1-s].lp != LP_OFF & !e[1-s].probe)
    end;

liveness "both up with nothing owed, or both asleep"
  (e[0].link = L_UP & e[1].link = L_UP & e[0].lp = LP_OFF & e[1].lp = LP_OFF
   & idle(0) & idle(1) & !e[0].ack_due & !e[1].ack_due)
  | (e[0].lp = LP_SLEEP & e[1].lp = LP_SLEEP);
