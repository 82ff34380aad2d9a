-- Umangite-LL lane training with receive masks and CTRL.LANES of different widths, one tick at a time

const
  PERIOD        : 8;
  LOCK_BLOCKS   : 2;
  MISS_LIMIT    : 4;
  SETTLE        : 32;
  RETRAIN_TICKS : 16;
  TIMEOUT       : 128;
  CHECK_PASS    : 2;
  START_SPREAD  : 8;
  -- lowest channel mask and CTRL.LANES of the start states
  CHANNEL_LO    : 1;
  LANES_LO      : 15;
  -- PHYs that keep (0) or drop (1) signal detect on idle lanes
  DROP_LO       : 0;
  DROP_HI       : 1;
  -- restarts of X while both sides are up
  RESTARTS      : 0;
  -- true puts back the rule in which the loss of any frozen lane ends the exchange
  ANY_LOSS_ENDS_EXCHANGE : false;
  -- true puts back the rule in which check and up send on lanes outside the sender's CTRL.LANES
  SEND_OUTSIDE_LANES : false;
  -- true puts back the rule in which an exchange can complete on blocks read in lock
  LOCK_KEEPS_FAR_FIELDS : false;

type
  side_t  : enum { X, Y };
  lane_t  : 0..3;
  lanes_t : array [lane_t] of boolean;
  width_t : 0..4;
  state_t : enum { OFF, LOCK, EXCH, CHECK, UP, RETRAIN };
  flit_t  : enum { NO_FLIT, CONTROL, TRAFFIC, BAD };
  timer_t : 0..TIMEOUT;
  phase_t : 0..PERIOD-1;

  -- what one transmitter sends in one tick
  wire_t : record
    tx         : lanes_t;
    block      : boolean;
    blk_state  : state_t;
    blk_ready  : boolean;
    blk_mask   : lanes_t;
    flit       : flit_t;
  end;

  lane_rx_t : record
    seen : 0..LOCK_BLOCKS;
    miss : 0..MISS_LIMIT;
  end;

  link_t : record
    state      : state_t;
    timer      : timer_t;
    frozen     : lanes_t;
    tx         : lanes_t;
    rx         : lanes_t;
    lanes      : array [lane_t] of lane_rx_t;
    chain_ok   : boolean;
    chain_mask : lanes_t;
    mask_ok    : boolean;
    far_mask   : lanes_t;
    last_ok    : boolean;
    last_state : state_t;
    last_ready : boolean;
    state_ok   : boolean;
    far_state  : state_t;
    ready_ok   : boolean;
    far_ready  : boolean;
    pass       : 0..CHECK_PASS;
    passed     : boolean;
    -- CTRL.LANES as written and as taken at the last lock
    ctrl_lanes : lanes_t;
    allowed    : lanes_t;
  end;

var
  link        : array [side_t] of link_t;
  -- wire[s] is what reaches s's receiver in this tick, sent by the other side one tick earlier
  wire        : array [side_t] of wire_t;
  chan        : array [side_t] of lanes_t;
  detect_drop : boolean;
  phase       : phase_t;
  block_phase : array [side_t] of phase_t;
  delay       : 0..START_SPREAD;
  up_seen     : boolean;
  restarts    : 0..RESTARTS;

-- lane sets

function no_lanes() : lanes_t;
var m : lanes_t;
begin
  for l : lane_t do m[l] := false; end;
  return m;
end;

function all_lanes() : lanes_t;
var m : lanes_t;
begin
  for l : lane_t do m[l] := true; end;
  return m;
end;

function from_bits(bits : 0..15) : lanes_t;
var m : lanes_t;
begin
  for l : lane_t do
    m[l] := (bits / (1 << l)) % 2 = 1;
  end;
  return m;
end;

function subset(a : lanes_t; b : lanes_t) : boolean;
begin
  return forall l : lane_t do a[l] -> b[l] endforall;
end;

function meets(a : lanes_t; b : lanes_t) : boolean;
begin
  return exists l : lane_t do a[l] & b[l] endexists;
end;

function same(a : lanes_t; b : lanes_t) : boolean;
begin
  return subset(a, b) & subset(b, a);
end;

function width(m : lanes_t) : width_t;
begin
  if m[0] & m[1] & m[2] & m[3] then return 4; end;
  if (m[0] & m[1]) | (m[2] & m[3]) then return 2; end;
  if m[0] | m[1] | m[2] | m[3] then return 1; end;
  return 0;
end;

function lanes_at(m : lanes_t; w : width_t) : lanes_t;
var r : lanes_t;
var found : boolean;
begin
  r := no_lanes();
  if w = 4 then
    r := all_lanes();
  elsif w = 2 then
    if m[0] & m[1] then
      r[0] := true; r[1] := true;
    else
      r[2] := true; r[3] := true;
    end;
  elsif w = 1 then
    found := false;
    for l : lane_t do
      if m[l] & !found then r[l] := true; found := true; end;
    end;
  end;
  return r;
end;

function both(a : lanes_t; b : lanes_t) : lanes_t;
var m : lanes_t;
begin
  for l : lane_t do m[l] := a[l] & b[l]; end;
  return m;
end;

function good(s : side_t) : lanes_t;
var m : lanes_t;
begin
  for l : lane_t do m[l] := link[s].lanes[l].seen = LOCK_BLOCKS; end;
  return m;
end;

-- transmitter

function output(s : side_t) : wire_t;
var w : wire_t;
begin
  w.tx := link[s].allowed;
  w.flit := NO_FLIT;
  switch link[s].state
  case OFF:
    w.tx := no_lanes();
  case CHECK:
    w.tx := link[s].tx;
    w.flit := CONTROL;
  case UP:
    w.tx := link[s].tx;
    w.flit := TRAFFIC;
  endswitch;
  w.block := link[s].state != OFF & phase = block_phase[s];
  if w.block then
    w.blk_state := link[s].state;
    w.blk_ready := link[s].passed;
    if link[s].state = LOCK then
      w.blk_mask := both(good(s), link[s].allowed);
    else
      w.blk_mask := link[s].frozen;
    end;
  else
    w.blk_state := OFF;
    w.blk_ready := false;
    w.blk_mask := no_lanes();
  end;
  return w;
end;

-- far block fields

procedure forget_status(s : side_t);
begin
  link[s].last_ok := false;
  link[s].last_state := OFF;
  link[s].last_ready := false;
  link[s].state_ok := false;
  link[s].far_state := OFF;
  link[s].ready_ok := false;
  link[s].far_ready := false;
end;

procedure forget_far(s : side_t);
begin
  link[s].chain_ok := false;
  link[s].chain_mask := no_lanes();
  link[s].mask_ok := false;
  link[s].far_mask := no_lanes();
  forget_status(s);
end;

procedure take_block(s : side_t; w : wire_t);
begin
  -- state and ready from any two consecutive blocks
  if link[s].last_ok then
    if link[s].last_state = w.blk_state then
      link[s].state_ok := true;
      link[s].far_state := w.blk_state;
    end;
    if link[s].last_ready = w.blk_ready then
      link[s].ready_ok := true;
      link[s].far_ready := w.blk_ready;
    end;
  end;
  link[s].last_ok := true;
  link[s].last_state := w.blk_state;
  link[s].last_ready := w.blk_ready;

  -- the mask only from blocks in exchange, check or up
  if link[s].state = UP | w.blk_state = EXCH | w.blk_state = CHECK | w.blk_state = UP then
    if link[s].chain_ok & same(link[s].chain_mask, w.blk_mask) then
      link[s].mask_ok := true;
      link[s].far_mask := w.blk_mask;
    end;
    link[s].chain_ok := true;
    link[s].chain_mask := w.blk_mask;
  else
    link[s].chain_ok := false;
    link[s].chain_mask := no_lanes();
  end;
end;

-- link manager

procedure enter(s : side_t; next : state_t);
begin
  if !(link[s].state = EXCH & next = CHECK) then
    link[s].timer := 0;
  end;
  if next = LOCK then
    link[s].allowed := link[s].ctrl_lanes;
    forget_far(s);
    link[s].frozen := no_lanes();
    link[s].tx := no_lanes();
    link[s].rx := no_lanes();
  end;
  if next = EXCH & !LOCK_KEEPS_FAR_FIELDS then
    forget_far(s);
  end;
  if next = CHECK then
    forget_status(s);
  end;
  if next = UP then
    forget_far(s);
  end;
  if next != UP then
    link[s].pass := 0;
    link[s].passed := false;
  end;
  link[s].state := next;
end;

procedure step_link(s : side_t; f : flit_t);
var lanes_good : lanes_t;
var w : width_t;
var lost : boolean;
begin
  lanes_good := good(s);
  if link[s].state != UP & link[s].timer < TIMEOUT then
    link[s].timer := link[s].timer + 1;
  end;

  switch link[s].state
  case OFF:
    if s = X | delay = 0 then
      enter(s, LOCK);
    end;

  case LOCK:
    lanes_good := both(lanes_good, link[s].allowed);
    if !meets(lanes_good, all_lanes()) then
      link[s].timer := 0;
    elsif subset(link[s].allowed, lanes_good) | link[s].timer >= SETTLE then
      link[s].frozen := lanes_good;
      enter(s, EXCH);
    end;

  case EXCH:
    if ANY_LOSS_ENDS_EXCHANGE then
      lost := !subset(link[s].frozen, lanes_good);
    else
      lost := !meets(link[s].frozen, lanes_good);
    end;
    if lost | link[s].timer >= TIMEOUT then
      enter(s, LOCK);
    elsif link[s].mask_ok then
      w := width(link[s].frozen);
      if width(link[s].far_mask) < w then
        w := width(link[s].far_mask);
      end;
      if w > 0 & (SEND_OUTSIDE_LANES | subset(lanes_at(link[s].far_mask, w), link[s].allowed)) then
        link[s].rx := lanes_at(link[s].frozen, w);
        link[s].tx := lanes_at(link[s].far_mask, w);
        enter(s, CHECK);
      end;
    end;

  case CHECK:
    if !subset(link[s].rx, lanes_good) | link[s].timer >= TIMEOUT
       | (link[s].state_ok & (link[s].far_state = OFF | link[s].far_state = LOCK
                              | link[s].far_state = RETRAIN)) then
      enter(s, LOCK);
    elsif f = TRAFFIC then
      enter(s, UP);
    else
      if f = CONTROL & link[s].pass < CHECK_PASS then
        link[s].pass := link[s].pass + 1;
      elsif f = BAD then
        link[s].pass := 0;
      end;
      if link[s].pass >= CHECK_PASS then
        link[s].passed := true;
      end;
      if link[s].passed & ((link[s].ready_ok & link[s].far_ready)
                           | (link[s].state_ok & link[s].far_state = UP)) then
        enter(s, UP);
      end;
    end;

  case UP:
    if !subset(link[s].rx, lanes_good)
       | (link[s].state_ok & link[s].far_state != CHECK & link[s].far_state != UP) then
      enter(s, RETRAIN);
    end;

  case RETRAIN:
    if link[s].timer >= RETRAIN_TICKS then
      enter(s, LOCK);
    end;
  endswitch;
end;

-- receiver

procedure receive(s : side_t);
var w : wire_t;
var f : flit_t;
begin
  w := wire[s];

  -- lane lock
  for l : lane_t do
    if w.tx[l] & chan[s][l] then
      if w.block then
        if link[s].lanes[l].seen < LOCK_BLOCKS then
          link[s].lanes[l].seen := link[s].lanes[l].seen + 1;
        else
          link[s].lanes[l].miss := 0;
        end;
      end;
    elsif !chan[s][l] | detect_drop then
      link[s].lanes[l].seen := 0;
      link[s].lanes[l].miss := 0;
    elsif w.block then
      if link[s].lanes[l].seen < LOCK_BLOCKS then
        link[s].lanes[l].seen := 0;
      elsif link[s].lanes[l].miss + 1 >= MISS_LIMIT then
        link[s].lanes[l].seen := 0;
        link[s].lanes[l].miss := 0;
      else
        link[s].lanes[l].miss := link[s].lanes[l].miss + 1;
      end;
    end;
  end;

  -- a block is read from any good lane that carries it
  if w.block & meets(w.tx, good(s)) then
    take_block(s, w);
  end;

  -- flits at the chosen width
  f := NO_FLIT;
  if (link[s].state = CHECK | link[s].state = UP) & w.flit != NO_FLIT then
    if same(w.tx, link[s].rx) & subset(link[s].rx, good(s)) then
      f := w.flit;
    else
      f := BAD;
    end;
  end;

  step_link(s, f);
end;

function both_up() : boolean;
begin
  return link[X].state = UP & link[Y].state = UP;
end;

rule "tick"
  true
==>
var to_x : wire_t;
var to_y : wire_t;
begin
  to_y := output(X);
  to_x := output(Y);
  receive(X);
  receive(Y);
  wire[X] := to_x;
  wire[Y] := to_y;
  phase := (phase + 1) % PERIOD;
  if delay > 0 then
    delay := delay - 1;
  end;
  if both_up() then
    up_seen := true;
  end;
end;

rule "restart X"
  restarts > 0 & both_up()
==>
begin
  restarts := restarts - 1;
  up_seen := false;
  enter(X, LOCK);
end;

-- Every pair of channel masks and of CTRL.LANES in range, both sides from reset with Y up to
-- START_SPREAD ticks late or both up at x4 when the masks appear, Y's block phase, and the PHY
-- behaviours on idle lanes. With restarts, X is also restarted in the first tick from up.
ruleset x_mask : CHANNEL_LO..15; y_mask : CHANNEL_LO..15; x_lanes : LANES_LO..15;
        y_lanes : LANES_LO..15; late : 0..START_SPREAD-1; y_phase : phase_t;
        drop : DROP_LO..DROP_HI; from_up : boolean do
startstate "start"
begin
  chan[X] := from_bits(x_mask);
  chan[Y] := from_bits(y_mask);
  link[X].ctrl_lanes := from_bits(x_lanes);
  link[Y].ctrl_lanes := from_bits(y_lanes);
  detect_drop := drop = 1;
  restarts := RESTARTS;
  phase := 0;
  block_phase[X] := 0;
  block_phase[Y] := y_phase;
  up_seen := false;
  for s : side_t do
    link[s].allowed := all_lanes();
    link[s].timer := 0;
    link[s].pass := 0;
    link[s].passed := false;
    forget_far(s);
    if from_up then
      link[s].state := UP;
      link[s].frozen := all_lanes();
      link[s].tx := all_lanes();
      link[s].rx := all_lanes();
    else
      link[s].state := OFF;
      link[s].frozen := no_lanes();
      link[s].tx := no_lanes();
      link[s].rx := no_lanes();
    end;
    for l : lane_t do
      link[s].lanes[l].miss := 0;
      if from_up & chan[s][l] then
        link[s].lanes[l].seen := LOCK_BLOCKS;
      else
        link[s].lanes[l].seen := 0;
      end;
    end;
  end;
  if from_up & RESTARTS > 0 then
    enter(X, LOCK);
  end;
  if from_up then
    delay := 0;
  else
    delay := late;
  end;
  wire[X] := output(Y);
  wire[Y] := output(X);
end;
end;

-- a lane each way that the channel delivers and both ends' CTRL.LANES allow
function linkable() : boolean;
begin
  return meets(both(chan[X], link[X].ctrl_lanes), link[Y].ctrl_lanes)
         & meets(both(chan[Y], link[Y].ctrl_lanes), link[X].ctrl_lanes);
end;

invariant "lanes agree when both are up"
  both_up() -> (same(link[X].tx, link[Y].rx) & same(link[Y].tx, link[X].rx));

invariant "both stay up once up"
  up_seen -> both_up();

liveness "both up"
  both_up() | !linkable();
