-- Umangite-LL replay and link-up protocol, message level

const
  SEQ_SPACE   : 8;
  HALF_RANGE  : 4;
  RETRY_DEPTH : 3;
  HOLD_DEPTH  : 2;
  CHAN_DEPTH  : 1;
  RETURN_DEPTH : 1;
  MESSAGES    : 3;
  ESCALATE    : 2;
  BAD_RUN_MAX : 2;
  RESETS      : 0;
  FROM_RESET  : false;
  TRAINING_TIMEOUT : true;
  LANE_LOSS   : false;
  CORRUPTION  : true;
  LOSS        : false;
  -- The established session starts here so that three messages wrap.
  START_SEQ   : 6;

type
  seq_t    : 0..SEQ_SPACE-1;
  tag_t    : 0..MESSAGES-1;
  count_t  : 0..MESSAGES;
  side_t   : enum { X, Y };
  lstate_t : enum { LOCK, EXCH, CHECK, UP };
  bstate_t : enum { B_LOCK, B_EXCH, B_CHECK, B_READY };
  kind_t   : enum { PAY, IDLE, BAD, BLOCK };
  lc_t     : enum { ACK, SEL_NAK, GB_NAK };

  -- one flit or one (already agreed) parameter block
  flit_t : record
    kind    : kind_t;
    seq     : seq_t;
    tag     : tag_t;
    lc      : lc_t;
    lc_seq  : seq_t;
    state   : bstate_t;
    next_e  : seq_t;
    session : boolean;
  end;

  chan_t : record
    count : 0..CHAN_DEPTH;
    slot  : array [0..CHAN_DEPTH-1] of flit_t;
  end;

  link_t : record
    state     : lstate_t;
    session   : boolean;
    checked   : boolean;
    heard     : boolean;
    far_state : bstate_t;
    far_sess  : boolean;
    far_e     : seq_t;
  end;

  tx_t : record
    a         : seq_t;
    n         : seq_t;
    buf       : array [seq_t] of tag_t;
    sel_queue : array [seq_t] of boolean;
    recent    : array [seq_t] of boolean;
    gb_active : boolean;
    gb_from   : seq_t;
    gb_next   : seq_t;
    replays   : 0..ESCALATE;
  end;

  rx_t : record
    e        : seq_t;
    h        : seq_t;
    held     : array [seq_t] of tag_t;
    naked    : array [seq_t] of boolean;
    pend_sel : array [seq_t] of boolean;
    pend_gb  : boolean;
    gb_sent  : boolean;
    bad_run  : 0..BAD_RUN_MAX;
  end;

var
  chan      : array [side_t] of chan_t;   -- chan[X] carries X to Y
  link      : array [side_t] of link_t;
  tx        : tx_t;                       -- transmitter on X
  rx        : rx_t;                       -- receiver on Y
  accepted  : count_t;                    -- ghost: messages taken at X
  delivered : count_t;                    -- ghost: next message due at Y
  lost_ok   : array [tag_t] of boolean;   -- ghost: discarded and counted
  resets    : 0..RESETS;

-- sequence arithmetic

function dist(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_SPACE - b) % SEQ_SPACE;
end;

function inc(a : seq_t; k : seq_t) : seq_t;
begin
  return (a + k) % SEQ_SPACE;
end;

-- channels

procedure push(var c : chan_t; f : flit_t);
begin
  assert c.count < CHAN_DEPTH "channel overflow";
  c.slot[c.count] := f;
  c.count := c.count + 1;
end;

procedure pop(var c : chan_t);
var i : 0..CHAN_DEPTH;
begin
  i := 0;
  while i + 1 < CHAN_DEPTH do
    c.slot[i] := c.slot[i+1];
    i := i + 1;
  end;
  undefine c.slot[CHAN_DEPTH-1];
  c.count := c.count - 1;
end;

function depth(s : side_t) : 0..CHAN_DEPTH;
begin
  if s = X then
    return CHAN_DEPTH;
  else
    return RETURN_DEPTH;
  end;
end;

function same_as_tail(c : chan_t; f : flit_t) : boolean;
begin
  return c.count > 0 & c.slot[c.count-1] = f;
end;

-- ghost scoreboard

procedure deliver(t : tag_t);
begin
  assert t >= delivered "duplicate or reordered delivery";
  for u : tag_t do
    if u >= delivered & u < t then
      assert lost_ok[u] "silent loss";
    end;
  end;
  delivered := t + 1;
end;

procedure free_entry(s : seq_t);
begin
  assert !isundefined(tx.buf[s]) "freeing an empty retry entry";
  assert tx.buf[s] < delivered "retry entry freed before delivery";
  undefine tx.buf[s];
  tx.sel_queue[s] := false;
  tx.recent[s] := false;
end;

procedure discard_retry();
begin
  for s : seq_t do
    if !isundefined(tx.buf[s]) then
      lost_ok[tx.buf[s]] := true;
      undefine tx.buf[s];
    end;
    tx.sel_queue[s] := false;
    tx.recent[s] := false;
  end;
end;

-- transmitter

procedure clear_replay();
begin
  tx.gb_active := false;
  undefine tx.gb_from;
  undefine tx.gb_next;
  for s : seq_t do
    tx.sel_queue[s] := false;
    tx.recent[s] := false;
  end;
  tx.replays := 0;
end;

procedure tx_restart(start : seq_t);
begin
  discard_retry();
  clear_replay();
  tx.a := start;
  tx.n := start;
end;

procedure start_go_back(x : seq_t);
begin
  for s : seq_t do
    tx.sel_queue[s] := false;
  end;
  if x = tx.n then
    tx.gb_active := false;
    undefine tx.gb_from;
    undefine tx.gb_next;
  else
    tx.gb_active := true;
    tx.gb_from := x;
    tx.gb_next := x;
  end;
end;

-- receiver

procedure rx_clear_naks();
begin
  for s : seq_t do
    rx.naked[s] := false;
    rx.pend_sel[s] := false;
  end;
  rx.pend_gb := false;
  rx.gb_sent := false;
  rx.bad_run := 0;
end;

procedure rx_restart(start : seq_t);
begin
  for s : seq_t do
    undefine rx.held[s];
  end;
  rx_clear_naks();
  rx.e := start;
  rx.h := start;
end;

procedure nak(s : seq_t);
begin
  rx.naked[s] := true;
  rx.pend_sel[s] := true;
end;

procedure nak_gap(upto : seq_t);
var x : seq_t;
begin
  x := rx.h;
  while x != upto do
    if !rx.naked[x] then
      nak(x);
    end;
    x := inc(x, 1);
  end;
end;

procedure rx_payload(s : seq_t; t : tag_t);
var old_e : seq_t;
begin
  rx.bad_run := 0;
  if s = rx.e then
    old_e := rx.e;
    deliver(t);
    rx.naked[s] := false;
    rx.pend_sel[s] := false;
    rx.e := inc(rx.e, 1);
    while !isundefined(rx.held[rx.e]) do
      deliver(rx.held[rx.e]);
      undefine rx.held[rx.e];
      rx.naked[rx.e] := false;
      rx.pend_sel[rx.e] := false;
      rx.e := inc(rx.e, 1);
    end;
    if dist(rx.h, old_e) < dist(rx.e, old_e) then
      rx.h := rx.e;
    end;
    rx.gb_sent := false;
    rx.pend_gb := false;
  elsif dist(s, rx.e) < HALF_RANGE then
    if dist(s, rx.e) >= HOLD_DEPTH then
      if !rx.gb_sent then
        rx.pend_gb := true;
        rx.gb_sent := true;
      end;
    elsif isundefined(rx.held[s]) then
      rx.held[s] := t;
      if dist(s, rx.e) >= dist(rx.h, rx.e) then
        nak_gap(s);
        rx.h := inc(s, 1);
      end;
    else
      assert rx.held[s] = t "held slot holds another message";
    end;
  end;
end;

procedure rx_idle(n : seq_t);
begin
  rx.bad_run := 0;
  if dist(n, rx.e) >= HALF_RANGE then
    error "idle announces a number behind E";
  end;
  if dist(n, rx.e) > dist(rx.h, rx.e) then
    nak_gap(n);
    rx.h := n;
  end;
  for s : seq_t do
    if dist(s, rx.e) >= dist(n, rx.e) & dist(s, rx.e) < HALF_RANGE then
      rx.naked[s] := false;
    end;
  end;
end;

-- link manager

procedure retrain(s : side_t);
begin
  link[s].state := LOCK;
  link[s].checked := false;
  undefine link[s].far_state;
  undefine link[s].far_sess;
  undefine link[s].far_e;
  if s = X then
    clear_replay();
  else
    for x : seq_t do
      undefine rx.held[x];
    end;
    rx_clear_naks();
    rx.h := rx.e;
  end;
end;

procedure count_replay(x : seq_t);
begin
  if x = tx.a then
    tx.replays := tx.replays + 1;
    if tx.replays = ESCALATE then
      retrain(X);
    end;
  end;
end;

procedure end_session(s : side_t);
begin
  link[s].session := false;
  if s = X then
    tx_restart(0);
  else
    rx_restart(0);
  end;
end;

procedure link_up(s : side_t);
var x : seq_t;
begin
  link[s].state := UP;
  if !link[s].session then
    link[s].session := true;
    link[s].heard := (s = Y);
    if s = X then
      tx_restart(0);
    else
      rx_restart(0);
    end;
  elsif s = X then
    assert !isundefined(link[X].far_e) "link-up without the far end's E";
    if dist(link[X].far_e, tx.a) > dist(tx.n, tx.a) then
      error "far end's E outside the retry window at link-up";
    end;
    x := tx.a;
    while x != link[X].far_e do
      free_entry(x);
      x := inc(x, 1);
    end;
    tx.a := link[X].far_e;
    start_go_back(tx.a);
  end;

  -- training fields are idle while up
  link[s].checked := false;
  undefine link[s].far_state;
  undefine link[s].far_sess;
  undefine link[s].far_e;
end;

function block_state(s : side_t) : bstate_t;
begin
  switch link[s].state
  case LOCK:
    return B_LOCK;
  case EXCH:
    return B_EXCH;
  else
    if link[s].checked then
      return B_READY;
    else
      return B_CHECK;
    end;
  end;
end;

-- transmitter on X, link control from Y

procedure tx_ack(x : seq_t);
var s : seq_t;
begin
  if dist(x, tx.a) < dist(tx.n, tx.a) then
    s := tx.a;
    while s != inc(x, 1) do
      free_entry(s);
      s := inc(s, 1);
    end;
    tx.a := inc(x, 1);
    tx.replays := 0;
    if tx.gb_active then
      if dist(tx.gb_next, tx.a) >= HALF_RANGE then
        tx.gb_next := tx.a;
      end;
      if tx.gb_next = tx.n then
        tx.gb_active := false;
        undefine tx.gb_from;
        undefine tx.gb_next;
      end;
    end;
  elsif dist(tx.a, x) >= HALF_RANGE then
    error "ACK at or beyond N";
  end;
end;

procedure tx_sel_nak(x : seq_t);
begin
  if dist(x, tx.a) < dist(tx.n, tx.a) then
    if tx.sel_queue[x] | tx.recent[x] then
      -- ignored repeat
    elsif tx.gb_active & dist(x, tx.gb_next) < dist(tx.n, tx.gb_next) then
      -- covered by the go-back in progress
    else
      tx.sel_queue[x] := true;
    end;
  end;
end;

procedure tx_gb_nak(x : seq_t);
var s : seq_t;
begin
  if dist(x, tx.a) > dist(tx.n, tx.a) then
    error "go-back NAK outside the window";
  end;
  if tx.gb_active & tx.gb_from = x then
    return;
  end;
  s := tx.a;
  while s != x do
    free_entry(s);
    s := inc(s, 1);
  end;
  tx.a := x;
  start_go_back(x);
  if tx.gb_active then
    count_replay(x);
  end;
end;

procedure tx_link_control(f : flit_t);
begin
  switch f.lc
  case ACK:
    tx_ack(f.lc_seq);
  case SEL_NAK:
    tx_sel_nak(f.lc_seq);
  case GB_NAK:
    tx_gb_nak(f.lc_seq);
  end;
end;

-- start states

startstate
begin
  for s : side_t do
    chan[s].count := 0;
    for i : 0..CHAN_DEPTH-1 do
      undefine chan[s].slot[i];
    end;
    link[s].state := LOCK;
    link[s].session := false;
    link[s].checked := false;
    link[s].heard := false;
    undefine link[s].far_state;
    undefine link[s].far_sess;
    undefine link[s].far_e;
  end;
  for t : tag_t do
    lost_ok[t] := false;
  end;
  accepted := 0;
  delivered := 0;
  resets := 0;
  if FROM_RESET then
    tx_restart(0);
    rx_restart(0);
  else
    -- established session near the wrap
    for s : side_t do
      link[s].state := UP;
      link[s].session := true;
      link[s].heard := true;
    end;
    tx_restart(START_SEQ);
    rx_restart(START_SEQ);
  end;
end;

-- X sends

rule "X sends go-back replay"
  link[X].state = UP & tx.gb_active & chan[X].count < CHAN_DEPTH
==>
var f : flit_t;
begin
  undefine f;
  f.kind := PAY;
  f.seq := tx.gb_next;
  f.tag := tx.buf[tx.gb_next];
  push(chan[X], f);
  tx.recent[tx.gb_next] := true;
  tx.gb_next := inc(tx.gb_next, 1);
  if tx.gb_next = tx.n then
    tx.gb_active := false;
    undefine tx.gb_from;
    undefine tx.gb_next;
  end;
end;

ruleset x : seq_t do
  rule "X sends selective replay"
    link[X].state = UP & !tx.gb_active & tx.sel_queue[x]
    & chan[X].count < CHAN_DEPTH
    & !exists y : seq_t do
         tx.sel_queue[y] & dist(y, tx.a) < dist(x, tx.a)
       endexists
  ==>
  var f : flit_t;
  begin
    undefine f;
    f.kind := PAY;
    f.seq := x;
    f.tag := tx.buf[x];
    push(chan[X], f);
    tx.sel_queue[x] := false;
    tx.recent[x] := true;
    count_replay(x);
  end;
end;

rule "X sends new payload"
  link[X].state = UP & link[X].heard & !tx.gb_active
  & !exists y : seq_t do tx.sel_queue[y] endexists
  & accepted < MESSAGES & dist(tx.n, tx.a) < RETRY_DEPTH
  & chan[X].count < CHAN_DEPTH
==>
var f : flit_t;
begin
  undefine f;
  f.kind := PAY;
  f.seq := tx.n;
  f.tag := accepted;
  push(chan[X], f);
  tx.buf[tx.n] := accepted;
  accepted := accepted + 1;
  tx.n := inc(tx.n, 1);
end;

rule "X sends idle"
  link[X].state = UP & !tx.gb_active
  & !exists y : seq_t do tx.sel_queue[y] endexists
  & chan[X].count < CHAN_DEPTH
==>
var f : flit_t;
begin
  undefine f;
  f.kind := IDLE;
  f.seq := tx.n;
  if !same_as_tail(chan[X], f) then
    push(chan[X], f);
  end;
end;

-- Y sends idle flits with link control

rule "Y sends go-back NAK"
  link[Y].state = UP & rx.pend_gb & chan[Y].count < RETURN_DEPTH
==>
var f : flit_t;
begin
  undefine f;
  f.kind := IDLE;
  f.seq := 0;
  f.lc := GB_NAK;
  f.lc_seq := rx.e;
  push(chan[Y], f);
  rx.pend_gb := false;
end;

ruleset x : seq_t do
  rule "Y sends selective NAK"
    link[Y].state = UP & !rx.pend_gb & rx.pend_sel[x]
    & chan[Y].count < RETURN_DEPTH
    & !exists y : seq_t do
         rx.pend_sel[y] & dist(y, rx.e) < dist(x, rx.e)
       endexists
  ==>
  var f : flit_t;
  begin
    undefine f;
    f.kind := IDLE;
    f.seq := 0;
    f.lc := SEL_NAK;
    f.lc_seq := x;
    push(chan[Y], f);
    rx.pend_sel[x] := false;
  end;
end;

rule "Y sends ACK"
  link[Y].state = UP & chan[Y].count < RETURN_DEPTH
==>
var f : flit_t;
begin
  undefine f;
  f.kind := IDLE;
  f.seq := 0;
  f.lc := ACK;
  f.lc_seq := inc(rx.e, SEQ_SPACE - 1);
  if !same_as_tail(chan[Y], f) then
    push(chan[Y], f);
  end;
end;

-- parameter blocks during training

ruleset s : side_t do
  rule "send parameter block"
    link[s].state != UP & chan[s].count < depth(s)
  ==>
  var f : flit_t;
  begin
    undefine f;
    f.kind := BLOCK;
    f.state := block_state(s);
    f.session := link[s].session;
    if s = Y then
      f.next_e := rx.e;
    end;
    if !same_as_tail(chan[s], f) then
      push(chan[s], f);
    end;
  end;
end;

-- channel faults

ruleset s : side_t do
  rule "channel loses a flit"
    LOSS & chan[s].count > 0
  ==>
  begin
    pop(chan[s]);
  end;

  rule "channel corrupts a flit"
    CORRUPTION & chan[s].count > 0 & chan[s].slot[0].kind != BAD
  ==>
  begin
    if chan[s].slot[0].kind = BLOCK then
      pop(chan[s]);
    else
      undefine chan[s].slot[0];
      chan[s].slot[0].kind := BAD;
    end;
  end;
end;

-- receive at Y

rule "Y receives from X"
  chan[X].count > 0
==>
var f : flit_t;
begin
  f := chan[X].slot[0];
  pop(chan[X]);
  switch f.kind
  case BLOCK:
    switch link[Y].state
    case LOCK:
    case EXCH, CHECK:
      link[Y].far_state := f.state;
      link[Y].far_sess := f.session;
      if f.state = B_LOCK & link[Y].state = CHECK then
        retrain(Y);
      end;
    case UP:
      if f.state = B_LOCK | f.state = B_EXCH then
        retrain(Y);
      end;
    end;
  case BAD:
    if link[Y].state = UP then
      if rx.bad_run < BAD_RUN_MAX then
        rx.bad_run := rx.bad_run + 1;
      end;
      -- re-NAK of the oldest missing flit is a separate rule
      if dist(inc(rx.h, rx.bad_run - 1), rx.e) < HALF_RANGE then
        if !rx.naked[inc(rx.h, rx.bad_run - 1)] then
          nak(inc(rx.h, rx.bad_run - 1));
        end;
      end;
    end;
  case PAY, IDLE:
    if link[Y].state = CHECK then
      link_up(Y);
    end;
    if link[Y].state = UP then
      if f.kind = PAY then
        rx_payload(f.seq, f.tag);
      else
        rx_idle(f.seq);
      end;
    end;
  end;
end;

rule "Y receives bad flit a round trip after its NAK"
  chan[X].count > 0 & chan[X].slot[0].kind = BAD & link[Y].state = UP
  & rx.e != rx.h & rx.naked[rx.e]
==>
begin
  pop(chan[X]);
  if rx.bad_run < BAD_RUN_MAX then
    rx.bad_run := rx.bad_run + 1;
  end;
  rx.pend_sel[rx.e] := true;
end;

-- receive at X

rule "X receives from Y"
  chan[Y].count > 0
==>
var f : flit_t;
begin
  f := chan[Y].slot[0];
  pop(chan[Y]);
  switch f.kind
  case BLOCK:
    switch link[X].state
    case LOCK:
    case EXCH, CHECK:
      link[X].far_state := f.state;
      link[X].far_sess := f.session;
      link[X].far_e := f.next_e;
      if f.state = B_LOCK & link[X].state = CHECK then
        retrain(X);
      end;
    case UP:
      if f.state = B_LOCK | f.state = B_EXCH then
        retrain(X);
      end;
    end;
  case BAD:
  case PAY:
    error "payload flit from Y";
  case IDLE:
    if link[X].state = CHECK then
      link_up(X);
    end;
    if link[X].state = UP then
      link[X].heard := true;
      tx_link_control(f);
    end;
  end;
end;

-- link manager steps

ruleset s : side_t do
  -- Lock takes longer than the channel latency, so nothing sent before
  -- it began is still in flight in either direction.
  rule "lanes lock"
    link[s].state = LOCK & chan[X].count = 0 & chan[Y].count = 0
  ==>
  begin
    link[s].state := EXCH;
  end;

  rule "exchange done"
    link[s].state = EXCH & !isundefined(link[s].far_state)
    & link[s].far_state = B_EXCH
  ==>
  begin
    if link[s].session & !link[s].far_sess then
      end_session(s);
    end;
    if link[s].session = link[s].far_sess then
      link[s].state := CHECK;
      -- forget the far state on entering check
      undefine link[s].far_state;
    end;
  end;

  rule "own check passes"
    link[s].state = CHECK & !link[s].checked
  ==>
  begin
    link[s].checked := true;
  end;

  rule "check done"
    link[s].state = CHECK & link[s].checked
    & !isundefined(link[s].far_state) & link[s].far_state = B_READY
  ==>
  begin
    link_up(s);
  end;

  -- lane loss while up, or a training timeout
  rule "retrain"
    (LANE_LOSS & link[s].state = UP)
    | (TRAINING_TIMEOUT & link[s].state != LOCK)
  ==>
  begin
    retrain(s);
  end;

  rule "reset"
    resets < RESETS
  ==>
  begin
    resets := resets + 1;
    link[s].state := LOCK;
    link[s].session := false;
    link[s].checked := false;
    link[s].heard := false;
    undefine link[s].far_state;
    undefine link[s].far_sess;
    undefine link[s].far_e;
    if s = X then
      tx_restart(0);
    else
      rx_restart(0);
    end;
  end;
end;

-- timers

-- The timer restarts when a go-back starts, so it cannot expire
-- during one.
rule "X replay timer"
  link[X].state = UP & tx.a != tx.n & !tx.gb_active
==>
begin
  start_go_back(tx.a);
  tx.gb_from := tx.a;
  count_replay(tx.a);
end;

rule "X replays age past a round trip"
  exists x : seq_t do tx.recent[x] endexists
==>
begin
  for x : seq_t do
    tx.recent[x] := false;
  end;
end;

rule "Y NAK retry timer"
  link[Y].state = UP & rx.e != rx.h & !rx.pend_sel[rx.e]
==>
begin
  rx.pend_sel[rx.e] := true;
end;

-- properties

invariant "retry depth"
  dist(tx.n, tx.a) <= RETRY_DEPTH;

invariant "retry entries match the window"
  forall s : seq_t do
    isundefined(tx.buf[s]) = (dist(s, tx.a) >= dist(tx.n, tx.a))
  endforall;

invariant "receiver window"
  dist(rx.h, rx.e) < HALF_RANGE;

liveness "link up and every message delivered or counted lost"
  link[X].state = UP & link[Y].state = UP & accepted = MESSAGES
  & tx.a = tx.n
  & forall t : tag_t do t < delivered | lost_ok[t] endforall;
