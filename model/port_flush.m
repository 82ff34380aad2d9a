-- Umangite-LL message-port FIFO flush by phases, at the smallest size where a flush meets traffic

const
  DEPTH        : 2;
  HISTORY      : 4;
  CORE_RESETS  : 3;
  CUTS         : 1;
  INGRESS      : true;   -- true: the port side writes and the core side reads
  LATE_CLOCK   : false;  -- true: the port clock may first tick after rst_n rises

type
  pointer_t      : 0 .. 2 * DEPTH;   -- 2 * DEPTH is noise: a pointer caught jumping, or power-on
  slot_t         : 0 .. DEPTH - 1;
  phase_t        : 0 .. 3;           -- position in the 2-bit Gray sequence 00 01 11 10
  count_t        : 0 .. 4;           -- egress drop count, two bits here, 4 is noise
  port_output_t  : record done : phase_t; pointer : pointer_t; count : count_t; end;
  core_output_t  : record request : phase_t; grant : phase_t; starting : boolean; pointer : pointer_t; end;
  history_count_t  : 0 .. HISTORY;

var
  -- Port side of the crossing, never reset by the port's own reset
  done          : phase_t;
  port_zeroed   : boolean;
  port_agreed   : boolean;
  port_pointer  : pointer_t;
  port_count    : count_t;
  port_view     : core_output_t;
  core_history  : array [0 .. HISTORY - 1] of core_output_t;
  core_pending  : history_count_t;

  -- Core side
  request       : phase_t;
  grant         : phase_t;
  core_reset    : boolean;
  starting      : boolean;
  answered      : boolean;
  core_zeroed   : boolean;
  core_pointer  : pointer_t;
  core_count    : count_t;
  core_view     : port_output_t;
  port_history  : array [0 .. HISTORY - 1] of port_output_t;
  port_pending  : history_count_t;

  -- Bounds and ghost state
  resets_left   : 0 .. CORE_RESETS;
  cuts_left     : 0 .. CUTS;
  drops_owed    : 0 .. CUTS;
  occupied      : array [slot_t] of boolean;
  power_on      : boolean;
  port_settled  : boolean;
  view_settled  : boolean;
  port_fresh    : boolean;
  core_fresh    : boolean;
  fresh_edge    : boolean;

const NOISE : 2 * DEPTH;
const COUNT_NOISE : 4;

function known(pointer : pointer_t) : boolean; begin return pointer != NOISE; end;
function next(pointer : pointer_t) : pointer_t; begin return (pointer + 1) % (2 * DEPTH); end;
function next_phase(phase : phase_t) : phase_t; begin return (phase + 1) % 4; end;
function used(write : pointer_t; read : pointer_t) : pointer_t;
begin
  return (write + 2 * DEPTH - read) % (2 * DEPTH);
end;

function port_agrees() : boolean;
begin
  return !port_view.starting & port_view.request = done & port_view.grant = done;
end;

-- The port side runs from its second edge in a row that sees G = D = R with S clear
function port_running() : boolean;
begin
  return port_agrees() & port_agreed;
end;

function core_running() : boolean;
begin
  return !core_reset & !starting & request = grant;
end;

-- Synchronizer histories: each side later sees these in order, or skips some
procedure send_port(pointer : pointer_t; count : count_t);
begin
  -- A full history drops its oldest value, which the other side then never sees
  if port_pending = HISTORY then
    for i := 0 to HISTORY - 2 do port_history[i] := port_history[i + 1]; end;
    port_pending := HISTORY - 1;
  end;
  port_history[port_pending].done := done;
  port_history[port_pending].pointer := pointer;
  port_history[port_pending].count := count;
  port_pending := port_pending + 1;
end;

procedure send_core(pointer : pointer_t);
begin
  if core_pending = HISTORY then
    for i := 0 to HISTORY - 2 do core_history[i] := core_history[i + 1]; end;
    core_pending := HISTORY - 1;
  end;
  core_history[core_pending].request := request;
  core_history[core_pending].grant := grant;
  core_history[core_pending].starting := starting;
  core_history[core_pending].pointer := pointer;
  core_pending := core_pending + 1;
end;

procedure clear_port_history();
begin
  port_pending := 0;
  for i : 0 .. HISTORY - 1 do
    port_history[i].done := 0; port_history[i].pointer := NOISE; port_history[i].count := 0;
  end;
end;

procedure clear_core_history();
begin
  core_pending := 0;
  for i : 0 .. HISTORY - 1 do
    core_history[i].request := 0; core_history[i].grant := 0;
    core_history[i].starting := false; core_history[i].pointer := NOISE;
  end;
end;

-- Data moves
procedure write_entry(var write : pointer_t; read : pointer_t);
begin
  assert known(read) "writer uses a read pointer that is noise";
  assert known(write) "writer's own pointer is noise";
  if used(write, read) < DEPTH then
    assert !occupied[write % DEPTH] "write into an occupied entry";
    occupied[write % DEPTH] := true;
    write := next(write);
  end;
end;

procedure read_entry(var read : pointer_t; write : pointer_t);
begin
  assert known(write) "reader uses a write pointer that is noise";
  assert known(read) "reader's own pointer is noise";
  if used(write, read) > 0 then
    assert used(write, read) <= DEPTH "reader sees more entries than the FIFO holds";
    assert occupied[read % DEPTH] "read of an empty entry";
    occupied[read % DEPTH] := false;
    read := next(read);
  end;
end;

-- A flush starts at the reset edge with R one Gray step away from G. After the reset, while S is
-- set, R steps away from G and from the D that the core side sees, and S clears in the first
-- cycle in which R differs from both, so that no power-on value of D passes for an answer.
procedure core_reset_edge();
begin
  if core_fresh then fresh_edge := true; end;
  starting := true;
  if request = grant then request := next_phase(request); end;
  answered := false;
  core_zeroed := false;
  core_count := 0;
  send_core(core_pointer);
end;

-- Power-on: every crossing flop and synchronizer holds any value. The phases are symmetric under
-- a step of the Gray sequence, so R starts at 0. The port side acts on nothing in its view before
-- its first sample, so that view starts at one value.
ruleset done0 : phase_t; zeroed0 : boolean; agreed0 : boolean; grant0 : phase_t;
  done_seen0 : phase_t do
startstate
begin
  done := done0; port_zeroed := zeroed0; port_pointer := NOISE;
  port_count := (INGRESS ? 0 : COUNT_NOISE);
  port_view.request := 0; port_view.grant := 0;
  port_view.starting := false; port_view.pointer := NOISE;
  request := 0; grant := grant0; core_reset := true; starting := true; core_zeroed := false;
  answered := false; port_agreed := agreed0;
  core_pointer := NOISE; core_count := (INGRESS ? 0 : COUNT_NOISE);
  core_view.done := done_seen0; core_view.pointer := NOISE;
  core_view.count := (INGRESS ? 0 : COUNT_NOISE);
  clear_port_history();
  clear_core_history();
  resets_left := CORE_RESETS;
  cuts_left := (INGRESS ? 0 : CUTS);
  drops_owed := 0;
  for s : slot_t do occupied[s] := false; end;
  power_on := true; port_settled := false; view_settled := false;
  port_fresh := false; core_fresh := false; fresh_edge := false;
end;
end;

-- Synchronizers
ruleset k : 0 .. HISTORY - 1 do
  rule "core side samples the port side"
    k < port_pending ==>
  begin
    core_view := port_history[k];
    core_fresh := true;
    if port_settled then view_settled := true; end;
    for i := 0 to HISTORY - 1 do
      if i + k + 1 < port_pending then
        port_history[i] := port_history[i + k + 1];
      else
        port_history[i].done := 0; port_history[i].pointer := NOISE; port_history[i].count := 0;
      end;
    end;
    port_pending := port_pending - (k + 1);
  end;

  rule "port side samples the core side"
    k < core_pending ==>
  begin
    port_view := core_history[k];
    port_fresh := true;
    for i := 0 to HISTORY - 1 do
      if i + k + 1 < core_pending then
        core_history[i] := core_history[i + k + 1];
      else
        core_history[i].request := 0; core_history[i].grant := 0;
        core_history[i].starting := false; core_history[i].pointer := NOISE;
      end;
    end;
    core_pending := core_pending - (k + 1);
  end;
end;

rule "core side catches up"
  core_view.done != done | core_view.pointer != port_pointer | core_view.count != port_count
    | !core_fresh | (port_settled & !view_settled) ==>
begin
  core_view.done := done; core_view.pointer := port_pointer; core_view.count := port_count;
  core_fresh := true;
  if port_settled then view_settled := true; end;
  clear_port_history();
end;

rule "port side catches up"
  port_view.request != request | port_view.grant != grant | port_view.starting != starting
    | port_view.pointer != core_pointer | !port_fresh ==>
begin
  port_view.request := request; port_view.grant := grant;
  port_view.starting := starting; port_view.pointer := core_pointer;
  port_fresh := true;
  clear_core_history();
end;

-- Core reset, one cycle or longer
rule "core reset"
  !core_reset & resets_left > 0 ==>
begin
  resets_left := resets_left - 1;
  core_reset := true;
  core_reset_edge();
end;

rule "core reset cycle"
  core_reset ==>
begin
  core_reset_edge();
end;

-- rst_n lasts three core cycles or more, so that R is checked against a D the port side held.
-- With the port clock running at power-on, rst_n is also held until the port side has seen it and
-- the core side has sampled the port side after that.
rule "core reset ends"
  core_reset & fresh_edge & (!power_on | LATE_CLOCK | view_settled) ==>
begin
  core_reset := false;
  power_on := false;
  send_core(core_pointer);
end;

-- Port clock edge. The crossing logic of a port holds while its port reset is low, and that reset
-- is held for three port cycles when the clock starts, so the port side first acts on a view that
-- its synchronizers took from the core side.
procedure port_zero();
begin
  if port_pointer != 0 | port_count != 0 then send_port(NOISE, COUNT_NOISE); end;
  port_pointer := 0;
  port_count := 0;

  -- drops not yet counted go with the core reset, which clears EGRESS_DROPS
  drops_owed := 0;
end;

rule "port edge"
  port_fresh ==>
var running : boolean;
begin
  running := port_running();
  port_agreed := port_agrees();
  if port_view.starting | port_view.request != done then
    port_zero();
    if core_reset & port_view.starting then port_settled := true; end;

    -- D steps from the edge after the first zero, and not while S is seen
    if port_zeroed & !port_view.starting then done := next_phase(done); end;
    port_zeroed := true;
  else
    if running then
      if INGRESS then
        write_entry(port_pointer, port_view.pointer);
      else
        read_entry(port_pointer, port_view.pointer);
      end;
    end;
    port_zeroed := false;
  end;
  send_port(port_pointer, port_count);
end;

-- An egress port reset that cuts a message counts it at once
rule "port reset cuts a message"
  !INGRESS & cuts_left > 0 & port_running() & port_fresh ==>
begin
  assert port_count != COUNT_NOISE "port counts from a count that is noise";
  cuts_left := cuts_left - 1;
  drops_owed := drops_owed + 1;
  port_count := (port_count + 1) % 4;
  send_port(port_pointer, port_count);
end;

-- Core clock edge
rule "core edge"
  !core_reset ==>
var seen : boolean;
begin
  seen := core_view.done = request;
  if starting then
    if request = grant | seen then
      request := next_phase(request);
    else
      starting := false;
    end;
    send_core(core_pointer);
  elsif request != grant then
    -- The zero comes with the second edge in a row that sees D = R, and G steps one Gray step
    -- per edge from the edge after it
    core_count := 0;
    if seen & answered then
      -- the flush discards whatever the FIFO held
      for s : slot_t do occupied[s] := false; end;
      if core_pointer != 0 then send_core(NOISE); end;
      core_pointer := 0;
      if core_zeroed then grant := next_phase(grant); end;
      core_zeroed := true;
    else
      core_zeroed := false;
    end;
    answered := seen;
    send_core(core_pointer);
  else
    core_zeroed := false;
    answered := false;
    if INGRESS then
      read_entry(core_pointer, core_view.pointer);
    else
      write_entry(core_pointer, core_view.pointer);
      assert core_view.count != COUNT_NOISE "core counts drops from a count that is noise";
      assert core_count != COUNT_NOISE "core's copy of the drop count is noise";
      assert (core_view.count + 4 - core_count) % 4 <= drops_owed
        "core counts a drop that the port side never made";
      drops_owed := drops_owed - (core_view.count + 4 - core_count) % 4;
      core_count := core_view.count;
    end;
    send_core(core_pointer);
  end;
end;

invariant "occupancy never above the depth while both sides run"
  known(port_pointer) & known(core_pointer) & port_running() & core_running()
    -> (INGRESS -> used(port_pointer, core_pointer) <= DEPTH)
     & (!INGRESS -> used(core_pointer, port_pointer) <= DEPTH);

invariant "no drop is lost while both sides run"
  !INGRESS & port_running() & core_running() & core_view.count = port_count
    & core_count = port_count -> drops_owed = 0;

liveness "both sides run again"
  port_running() & core_running();
