-- Umangite-LL receive verdict and replay decision pipelines, cycle level

const
  SEQ_SPACE   : 8;
  HALF_RANGE  : 4;
  RETRY_DEPTH : 2;
  HOLD_DEPTH  : 2;
  READ_CYCLES : 2;
  SENT_MAX    : 4;

type
  seq_t  : 0..SEQ_SPACE-1;
  slot_t : 0..RETRY_DEPTH-1;
  hold_t : 0..HOLD_DEPTH-1;
  pick_t : enum { GO_BACK, SELECTIVE, NEW, IDLE };
  lc_t   : enum { NONE, ACK, SEL_NAK, GB_NAK };
  verdict_t : enum { DIRECT, HOLD, DROP };

var
  -- replay controller
  a         : seq_t;
  n         : seq_t;
  sent      : 0..SENT_MAX;
  retry     : array [slot_t] of seq_t;
  gb_active : boolean;
  gb_next   : seq_t;
  sel_queue : array [seq_t] of boolean;
  read_busy : 0..READ_CYCLES;
  read_seq  : seq_t;
  far_e     : seq_t;                 -- ghost: receiver's E

  -- receive checker
  e         : seq_t;
  hold      : array [hold_t] of seq_t;
  v1_valid  : boolean;
  v1_seq    : seq_t;
  v2_valid  : boolean;
  v2_seq    : seq_t;
  v2_kind   : verdict_t;
  rel_busy  : 0..READ_CYCLES;
  rel_seq   : seq_t;
  released  : seq_t;                 -- ghost: next number due out

function dist(x : seq_t; y : seq_t) : seq_t;
begin
  return (x + SEQ_SPACE - y) % SEQ_SPACE;
end;

function inc(x : seq_t) : seq_t;
begin
  return (x + 1) % SEQ_SPACE;
end;

function outstanding(x : seq_t) : boolean;
begin
  return dist(x, a) < dist(n, a);
end;

startstate
begin
  a := 0;
  n := 0;
  sent := 0;
  for i : slot_t do
    undefine retry[i];
  end;
  gb_active := false;
  undefine gb_next;
  for x : seq_t do
    sel_queue[x] := false;
  end;
  read_busy := 0;
  undefine read_seq;
  far_e := 0;
  e := 0;
  for i : hold_t do
    undefine hold[i];
  end;
  v1_valid := false;
  undefine v1_seq;
  v2_valid := false;
  undefine v2_seq;
  undefine v2_kind;
  rel_busy := 0;
  undefine rel_seq;
  released := 0;
end;

-- Replay controller. Each cycle the flit-boundary pick is made from the
-- registers as they stood at the start of the cycle, while link control
-- decoded in the same cycle is applied. The retry read of the picked flit
-- lasts READ_CYCLES.

ruleset kind : lc_t; x : seq_t; boundary : boolean; packer : boolean do
  rule "replay controller cycle"
    -- link control the receiver can send from its E
    (kind = NONE & x = 0)
    | (kind = ACK & far_e != a & inc(x) = far_e)
    | (kind = SEL_NAK & outstanding(x) & dist(x, far_e) < dist(n, far_e))
    | (kind = GB_NAK & x = far_e & far_e != n)
  ==>
  var pick : pick_t;
      picked : seq_t;
  begin
    -- flit-boundary pick
    undefine picked;
    pick := IDLE;
    -- A replay needs the read port. A new flit is written while a read
    -- may still be running.
    if boundary then
      if read_busy > 0 & (gb_active | exists y : seq_t do sel_queue[y] endexists) then
        -- wait for the read port
      elsif gb_active then
        pick := GO_BACK;
        picked := gb_next;
      elsif exists y : seq_t do sel_queue[y] endexists then
        pick := SELECTIVE;
        for y : seq_t do
          if sel_queue[y] & (isundefined(picked) | dist(y, a) < dist(picked, a)) then
            picked := y;
          end;
        end;
      elsif packer & sent < SENT_MAX & dist(n, a) < RETRY_DEPTH
            & !(read_busy > 0 & read_seq % RETRY_DEPTH = n % RETRY_DEPTH) then
        pick := NEW;
        picked := n;
      end;
    end;

    -- pick takes effect
    switch pick
    case GO_BACK:
      gb_next := inc(gb_next);
      if gb_next = n then
        gb_active := false;
        undefine gb_next;
      end;
    case SELECTIVE:
      sel_queue[picked] := false;
    case NEW:
      assert isundefined(retry[n % RETRY_DEPTH]) "retry slot written while in use";
      retry[n % RETRY_DEPTH] := n;
      n := inc(n);
      sent := sent + 1;
    else
    end;
    if pick = GO_BACK | pick = SELECTIVE then
      assert !isundefined(retry[picked % RETRY_DEPTH]) "replay of a freed slot";
      assert retry[picked % RETRY_DEPTH] = picked "replay reads another flit";
      read_busy := READ_CYCLES;
      read_seq := picked;
    end;

    -- link control in the same cycle
    switch kind
    case ACK:
      while a != inc(x) do
        undefine retry[a % RETRY_DEPTH];
        sel_queue[a] := false;
        a := inc(a);
      end;
      if gb_active & dist(gb_next, a) >= HALF_RANGE then
        gb_next := a;
      end;
      if gb_active & gb_next = n then
        gb_active := false;
        undefine gb_next;
      end;
    case SEL_NAK:
      if !(gb_active & dist(x, gb_next) < dist(n, gb_next)) then
        sel_queue[x] := true;
      end;
    case GB_NAK:
      if !(gb_active & gb_next = x) then
        while a != x do
          undefine retry[a % RETRY_DEPTH];
          a := inc(a);
        end;
        for y : seq_t do
          sel_queue[y] := false;
        end;
        gb_active := true;
        gb_next := x;
      end;
    else
    end;
  end;
end;

-- A freed slot stays readable until its read ends: the read checks the
-- slot at every cycle.
rule "retry read cycle"
  read_busy > 0
==>
begin
  assert !isundefined(retry[read_seq % RETRY_DEPTH])
       | dist(read_seq, a) >= HALF_RANGE "read slot rewritten";
  if !isundefined(retry[read_seq % RETRY_DEPTH]) then
    assert retry[read_seq % RETRY_DEPTH] = read_seq "read slot rewritten";
  end;
  read_busy := read_busy - 1;
  if read_busy = 0 then
    undefine read_seq;
  end;
end;

rule "receiver E advances"
  far_e != n
==>
begin
  far_e := inc(far_e);
end;

-- Receive checker. A verdict is read from E and the hold slots in V1 and
-- written in V2. V2's write is forwarded to V1. Release of one flit takes
-- READ_CYCLES, and E advances when it ends.

ruleset s : seq_t do
  rule "good payload verdict enters V1"
    !v1_valid
    & (dist(s, released) <= HOLD_DEPTH | dist(released, s) = 1)
  ==>
  begin
    v1_valid := true;
    v1_seq := s;
  end;
end;

rule "verdict pipeline cycle"
  v1_valid | v2_valid | rel_busy > 0
  | (!isundefined(hold[e % HOLD_DEPTH]) & hold[e % HOLD_DEPTH] = e)
==>
var full : boolean;
    kind : verdict_t;
begin
  -- V2 writes
  if v2_valid then
    switch v2_kind
    case DIRECT:
      assert rel_busy = 0 "direct flit meets a busy release path";
      rel_busy := READ_CYCLES;
      rel_seq := v2_seq;
    case HOLD:
      assert isundefined(hold[v2_seq % HOLD_DEPTH]) "hold slot overwritten";
      hold[v2_seq % HOLD_DEPTH] := v2_seq;
    else
    end;
    v2_valid := false;
    undefine v2_seq;
    undefine v2_kind;
  end;

  -- release path
  if rel_busy > 0 then
    rel_busy := rel_busy - 1;
    if rel_busy = 0 then
      assert rel_seq = released "release out of order or duplicated";
      released := inc(released);
      if !isundefined(hold[rel_seq % HOLD_DEPTH]) then
        if hold[rel_seq % HOLD_DEPTH] = rel_seq then
          undefine hold[rel_seq % HOLD_DEPTH];
        end;
      end;
      e := inc(e);
      undefine rel_seq;
    end;
  elsif !isundefined(hold[e % HOLD_DEPTH]) then
    if hold[e % HOLD_DEPTH] = e then
      rel_busy := READ_CYCLES;
      rel_seq := e;
    end;
  end;

  -- V1 reads E, the slots and the release path after this cycle's writes
  if v1_valid then
    full := !isundefined(hold[v1_seq % HOLD_DEPTH])
            & hold[v1_seq % HOLD_DEPTH] = v1_seq;
    if dist(v1_seq, e) >= HALF_RANGE | dist(v1_seq, e) >= HOLD_DEPTH | full
       | (rel_busy > 0 & rel_seq = v1_seq) then
      kind := DROP;
    elsif v1_seq = e & rel_busy = 0 then
      kind := DIRECT;
    else
      kind := HOLD;
    end;
    v2_valid := true;
    v2_seq := v1_seq;
    v2_kind := kind;
    v1_valid := false;
    undefine v1_seq;
  end;
end;

invariant "retry depth"
  dist(n, a) <= RETRY_DEPTH;

invariant "E never passes the released count"
  e = released;

liveness "replay controller drains"
  sent = SENT_MAX & a = n & read_busy = 0;
