-- L1 coherence pipeline

type
  mode_t : enum { TSO, RVWMO };

const
  SB_DEPTH : 2;
  HOLD_MAX : 1;
  SNOOP_BUDGET : 5;
  RESERVATION_RELEASE : 2;
  SNOOP_LIMIT : 2;
  SB_MODE : TSO;
  RESPONSE_HOLD_WAIT : 0;
  LOCK_MAX : 4;
  STOP_WAIT : 1;
  ATOMICS : true;

type
  line_t : scalarset(2);
  value_t : enum { Stale, Fresh };
  seq_t : 0..1;
  state_t : enum { I, S, E, M };
  request_t : enum { ReadShared, ReadUnique, Upgrade, WriteBack, Evict };
  snoop_t : enum { SnpToShared, SnpToInvalid };
  mshr_phase_t : enum { MshrFree, MshrPending, MshrSent, MshrBeat, MshrWrite, MshrHold };
  event_t : enum { NoEvent, Store, Load, AtomicOp, LoadReserved, StoreConditional, Expire, WayOff, WayOn };
  atomic_op_t : enum { Amo, Lr, Sc };
  atomic_phase_t : enum { AtomicIdle, AtomicWait, AtomicRead, AtomicWrite };
  busy_t : enum { DirIdle, DirOurRead, DirOtherRead, DirOtherWrite };
  sb_index_t : 0..SB_DEPTH - 1;
  sb_count_t : 0..SB_DEPTH;
  wait_t : 0..SNOOP_BUDGET;
  hold_t : 0..HOLD_MAX;
  lock_age_t : 0..LOCK_MAX;

  sb_entry_t : record
    line : line_t;
    seq : seq_t;
    owned : boolean;
    draining : boolean;
  end;

  mshr_t : record
    phase : mshr_phase_t;
    line : line_t;
    kind : request_t;
    load : boolean;
    hold : hold_t;
    grant : state_t;
    has_data : boolean;
    data : value_t;
  end;

  atomic_t : record
    phase : atomic_phase_t;
    op : atomic_op_t;
    line : line_t;
    age : lock_age_t;
    filled : boolean;
  end;

  release_t : record
    valid : boolean;
    line : line_t;
    kind : request_t;
    data : value_t;
  end;

  request_msg_t : record
    valid : boolean;
    line : line_t;
    kind : request_t;
    data : value_t;
  end;

  snoop_reg_t : record
    valid : boolean;
    kind : snoop_t;
    wait : wait_t;
  end;

  snoop_resp_t : record
    valid : boolean;
    state : state_t;
    has_data : boolean;
    data : value_t;
  end;

  l1_t : record
    enabled : boolean;
    flushing : boolean;
    tag : line_t;
    state : state_t;
    data : value_t;
    mshr : mshr_t;
    wb : release_t;
    tracked : array [line_t] of boolean;
    sb : array [sb_index_t] of sb_entry_t;
    sb_count : sb_count_t;
    reserved : boolean;
    reservation : line_t;
    snoop : array [line_t] of snoop_reg_t;
    snoop_resp : array [line_t] of snoop_resp_t;
    request : request_msg_t;
    atomic : atomic_t;
    lock_held : boolean;
    beat_write : boolean;
  end;

  response_in_t : record
    valid : boolean;
    foreign : boolean;
    line : line_t;
    last : boolean;
    grant : state_t;
    has_data : boolean;
    data : value_t;
  end;

  ack_in_t : record
    valid : boolean;
    line : line_t;
  end;

  dir_t : record
    ours : state_t;
    other : state_t;
    memory : value_t;
    busy : busy_t;
    snooped : boolean;
    awaited : boolean;
    beats : 0..2;
    grant : state_t;
    has_data : boolean;
    data : value_t;
    ack : boolean;
  end;

var
  l1 : l1_t;
  response_in : response_in_t;
  ack_in : ack_in_t;
  dir : array [line_t] of dir_t;
  drained : array [line_t] of seq_t;
  quiet : boolean;

-- Helpers on a snapshot of the L1

function owned(s : state_t) : boolean;
begin
  return s = E | s = M;
end;

function present(var c : l1_t; x : line_t) : boolean;
begin
  return !isundefined(c.tag) & c.tag = x & c.state != I;
end;

function mshr_on(var c : l1_t; x : line_t) : boolean;
begin
  return c.mshr.phase != MshrFree & c.mshr.line = x;
end;

function draining_on(var c : l1_t; x : line_t) : boolean;
begin
  for i : sb_index_t do
    if i < c.sb_count then
      if c.sb[i].line = x & c.sb[i].draining then
        return true;
      end;
    end;
  end;
  return false;
end;

function reserved_on(var c : l1_t; x : line_t) : boolean;
begin
  return c.reserved & c.reservation = x;
end;

function locked_on(var c : l1_t; x : line_t) : boolean;
begin
  return (c.atomic.phase = AtomicRead | c.atomic.phase = AtomicWrite) & c.atomic.line = x;
end;

function released(var c : l1_t; x : line_t) : boolean;
begin
  return (c.wb.valid & c.wb.line = x) | c.tracked[x];
end;

function count_on(var c : l1_t; x : line_t) : sb_count_t;
var n : sb_count_t;
begin
  n := 0;
  for i : sb_index_t do
    if i < c.sb_count then
      if c.sb[i].line = x then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function count_upto(var c : l1_t; x : line_t; last : sb_index_t) : sb_count_t;
var n : sb_count_t;
begin
  n := 0;
  for i : sb_index_t do
    if i <= last & i < c.sb_count then
      if c.sb[i].line = x then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- The L1 may hold off the response channel while a snoop that has waited
-- RESPONSE_HOLD_WAIT cycles or more is not yet served, and must hold it off
-- in the cycle after every cycle in which an atomic op holds its line. The
-- ready is registered, so both are decided on the state at the start of the
-- cycle. A last beat on the channel always follows a first beat taken in the
-- cycle before, and it is never held.
function response_hold_allowed(var c : l1_t) : boolean;
begin
  if !response_in.valid | response_in.last then
    return false;
  end;
  if c.lock_held then
    return true;
  end;
  for y : line_t do
    if c.snoop[y].valid then
      if c.snoop[y].wait >= RESPONSE_HOLD_WAIT then
        return true;
      end;
    end;
  end;
  return false;
end;

function response_hold_required(var c : l1_t) : boolean;
begin
  return response_in.valid & !response_in.last & c.lock_held;
end;

-- Atomic ops are taken on the coherence port only while no snoop nears the
-- end of its wait, which stands for the stop of atomics requests and new
-- store buffer entries before a snoop's budget is spent.
function atomic_port_open(var c : l1_t) : boolean;
begin
  for y : line_t do
    if c.snoop[y].valid then
      if c.snoop[y].wait >= STOP_WAIT then
        return false;
      end;
    end;
  end;
  return true;
end;

function snoop_blocked(var c : l1_t; x : line_t) : boolean;
begin
  if mshr_on(c, x) & (c.mshr.phase = MshrWrite | c.mshr.phase = MshrHold) then
    return true;
  end;
  if draining_on(c, x) then
    return true;
  end;
  if reserved_on(c, x) & c.snoop[x].wait < RESERVATION_RELEASE then
    return true;
  end;
  if locked_on(c, x) then
    return true;
  end;
  return false;
end;

procedure clear_owned(x : line_t);
begin
  for i : sb_index_t do
    if i < l1.sb_count then
      if l1.sb[i].line = x then
        l1.sb[i].owned := false;
      end;
    end;
  end;
end;

procedure free_atomic();
begin
  l1.atomic.phase := AtomicIdle;
  undefine l1.atomic.op;
  undefine l1.atomic.line;
  undefine l1.atomic.age;
  undefine l1.atomic.filled;
end;

-- Put the second beat of a response on the channel in the cycle its first
-- beat was taken, as the L2 must.
procedure send_last_beat(x : line_t);
begin
  response_in.valid := true;
  response_in.foreign := false;
  response_in.line := x;
  response_in.last := true;
  response_in.grant := dir[x].grant;
  response_in.has_data := dir[x].has_data;
  if dir[x].has_data then
    response_in.data := dir[x].data;
  end;
  dir[x].busy := DirIdle;
  dir[x].beats := 0;
  undefine dir[x].grant;
  undefine dir[x].has_data;
  undefine dir[x].data;
end;

procedure free_mshr();
begin
  l1.mshr.phase := MshrFree;
  undefine l1.mshr.line;
  undefine l1.mshr.kind;
  undefine l1.mshr.load;
  undefine l1.mshr.hold;
  undefine l1.mshr.grant;
  undefine l1.mshr.has_data;
  undefine l1.mshr.data;
end;

-- Allocate the MSHR for a miss or an ownership request. The victim is
-- chosen at allocation and the new tag is written with state I.
function allocate(var c : l1_t; x : line_t; k : request_t; with_load : boolean) : boolean;
var v : line_t;
begin
  if c.mshr.phase != MshrFree | l1.mshr.phase != MshrFree then
    return false;
  end;
  if present(c, x) then
    if k = ReadShared then
      return false;
    end;
    l1.mshr.kind := Upgrade;
  else
    if !c.enabled then
      return false;
    end;
    if c.state != I then
      v := c.tag;
      -- Skip the line of the entry the drain selects and of the snoop
      -- served in this cycle as well.
      if draining_on(c, v) | draining_on(l1, v) | reserved_on(c, v) | c.wb.valid
         | locked_on(c, v) | locked_on(l1, v)
         | (c.snoop[v].valid & !l1.snoop[v].valid) then
        cover "victim selection skips a busy line" true;
        return false;
      end;
      l1.wb.valid := true;
      l1.wb.line := v;
      if c.state = M then
        l1.wb.kind := WriteBack;
        l1.wb.data := c.data;
      else
        l1.wb.kind := Evict;
      end;
      clear_owned(v);
    end;
    l1.tag := x;
    l1.state := I;
    undefine l1.data;
    l1.mshr.kind := k;
  end;
  l1.mshr.phase := MshrPending;
  l1.mshr.line := x;
  l1.mshr.load := with_load;
  l1.mshr.hold := 0;
  return true;
end;

function ownership_kind(var c : l1_t; x : line_t) : request_t;
begin
  if present(c, x) then
    return Upgrade;
  end;
  return ReadUnique;
end;

function snoops_out() : 0..2;
var n : 0..2;
begin
  n := 0;
  for y : line_t do
    if l1.snoop[y].valid | l1.snoop_resp[y].valid | dir[y].snooped then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Mark every copy of a line stale before a write makes one copy fresh
procedure stale_copies(x : line_t);
begin
  if !isundefined(l1.tag) & !isundefined(l1.data) then
    if l1.tag = x then
      l1.data := Stale;
    end;
  end;
  if l1.mshr.phase != MshrFree & !isundefined(l1.mshr.data) then
    if l1.mshr.line = x then
      l1.mshr.data := Stale;
    end;
  end;
  if l1.wb.valid & !isundefined(l1.wb.data) then
    if l1.wb.line = x then
      l1.wb.data := Stale;
    end;
  end;
  if l1.request.valid & !isundefined(l1.request.data) then
    if l1.request.line = x then
      l1.request.data := Stale;
    end;
  end;
  if l1.snoop_resp[x].valid & !isundefined(l1.snoop_resp[x].data) then
    l1.snoop_resp[x].data := Stale;
  end;
  if response_in.valid & !isundefined(response_in.data) then
    if !response_in.foreign & response_in.line = x then
      response_in.data := Stale;
    end;
  end;
  if !isundefined(dir[x].data) then
    dir[x].data := Stale;
  end;
  dir[x].memory := Stale;
end;

function quiescent() : boolean;
begin
  if l1.sb_count != 0 | l1.mshr.phase != MshrFree | l1.wb.valid | l1.request.valid
     | l1.flushing | l1.atomic.phase != AtomicIdle | response_in.valid | ack_in.valid then
    return false;
  end;
  for x : line_t do
    if l1.tracked[x] | l1.snoop[x].valid | l1.snoop_resp[x].valid
       | dir[x].busy != DirIdle | dir[x].ack | dir[x].awaited then
      return false;
    end;
  end;
  return true;
end;

startstate "reset"
begin
  l1.enabled := true;
  l1.flushing := false;
  undefine l1.tag;
  l1.state := I;
  undefine l1.data;
  l1.mshr.phase := MshrFree;
  free_mshr();
  l1.wb.valid := false;
  undefine l1.wb.line;
  undefine l1.wb.kind;
  undefine l1.wb.data;
  for i : sb_index_t do
    undefine l1.sb[i];
  end;
  l1.sb_count := 0;
  l1.reserved := false;
  undefine l1.reservation;
  l1.request.valid := false;
  undefine l1.request.line;
  undefine l1.request.kind;
  undefine l1.request.data;
  free_atomic();
  l1.lock_held := false;
  l1.beat_write := false;
  for x : line_t do
    l1.tracked[x] := false;
    l1.snoop[x].valid := false;
    undefine l1.snoop[x].kind;
    undefine l1.snoop[x].wait;
    l1.snoop_resp[x].valid := false;
    undefine l1.snoop_resp[x].state;
    undefine l1.snoop_resp[x].has_data;
    undefine l1.snoop_resp[x].data;
    dir[x].ours := I;
    dir[x].other := I;
    dir[x].memory := Fresh;
    dir[x].busy := DirIdle;
    dir[x].snooped := false;
    dir[x].awaited := false;
    dir[x].beats := 0;
    undefine dir[x].grant;
    undefine dir[x].has_data;
    undefine dir[x].data;
    dir[x].ack := false;
    drained[x] := 0;
  end;
  response_in.valid := false;
  undefine response_in.foreign;
  undefine response_in.line;
  undefine response_in.last;
  undefine response_in.grant;
  undefine response_in.has_data;
  undefine response_in.data;
  ack_in.valid := false;
  undefine ack_in.line;
  quiet := false;
end;

-- One clock cycle of the L1

ruleset ev : event_t; el : line_t; port_pick : line_t; replay : boolean; hold_response : boolean do
rule "cycle"
  !(quiet & (ev = Store | ev = Load | ev = AtomicOp | ev = LoadReserved | ev = StoreConditional
              | ev = WayOff))
  & (!replay | l1.mshr.phase = MshrHold)
  & (!hold_response | response_hold_allowed(l1))
  & (hold_response | !response_hold_required(l1))
  & (port_pick = el | (l1.snoop[el].valid & l1.snoop[port_pick].valid))
  & (ev != Store | l1.atomic.phase = AtomicIdle)
  & (ATOMICS | !(ev = AtomicOp | ev = LoadReserved | ev = StoreConditional | ev = Expire))
  & (!(ev = AtomicOp | ev = LoadReserved | ev = StoreConditional)
     | (l1.atomic.phase = AtomicIdle & l1.sb_count = 0))
==>
var
  c : l1_t;
  port : boolean;
  served : boolean;
  x : line_t;
  pick : line_t;
  freed : boolean;
  freed_index : sb_index_t;
  head : sb_count_t;
  ok : boolean;
  store_seq : seq_t;
  first_beat : boolean;
  other_set : boolean;
  chained : boolean;
begin
  c := l1;
  store_seq := (drained[el] + count_on(c, el) + 1) % 2;
  port := false;
  freed := false;
  l1.beat_write := false;

  -- Reach the atomic op cases
  --
  -- Runs without atomic ops pass these covers at once, and the document
  -- names the run that reaches them.
  cover "fill beat written into a locked way"
    !ATOMICS | (c.atomic.phase = AtomicRead & c.beat_write);
  cover "response held for a line lock"
    !ATOMICS | (response_in.valid & !response_in.last & hold_response & c.lock_held);
  cover "snoop waits for the line lock"
    !ATOMICS | exists y : line_t do c.snoop[y].valid & locked_on(c, y) end;
  cover "snoop waits for the reservation"
    !ATOMICS | exists y : line_t do
      c.snoop[y].valid & reserved_on(c, y) & c.snoop[y].wait < RESERVATION_RELEASE
    end;
  cover "SC waits with its reservation lost"
    !ATOMICS | (c.atomic.phase = AtomicWait & c.atomic.op = Sc & !reserved_on(c, c.atomic.line));
  cover "atomic op requests ownership"
    !ATOMICS | (c.atomic.phase = AtomicWait & mshr_on(c, c.atomic.line) & c.mshr.kind != ReadShared);

  -- Write the last fill beat into the array
  if c.mshr.phase = MshrWrite then
    x := c.mshr.line;
    assert c.tag = x "fill lost its way";
    l1.state := c.mshr.grant;
    if c.mshr.has_data then
      l1.data := c.mshr.data;
    end;
    if c.mshr.grant = E then
      for i : sb_index_t do
        if i < c.sb_count then
          if c.sb[i].line = x then
            l1.sb[i].owned := true;
          end;
        end;
      end;
    end;
    if c.mshr.load then
      l1.mshr.phase := MshrHold;
      l1.mshr.hold := 0;
    else
      free_mshr();
    end;
  end;

  -- Replay merged loads once after the fill
  if c.mshr.phase = MshrHold then
    x := c.mshr.line;
    if replay | c.mshr.hold = HOLD_MAX then
      assert present(c, x) "merged load replays on a line it lost";
      free_mshr();
    else
      l1.mshr.hold := c.mshr.hold + 1;
    end;
  end;

  -- Read the locked line once no fill beat is written into its way
  --
  -- The hold-off starts in the cycle after the lock is taken, and a second
  -- beat still goes through then, so the last beat is written two cycles
  -- after the take.
  if c.atomic.phase = AtomicRead then
    if c.beat_write then
      if c.atomic.age > 2 then
        error "fill beat written into a locked way after the hold-off";
      end;
      if c.atomic.age + 1 >= LOCK_MAX then
        error "line lock held past its bound";
      end;
    else
      l1.atomic.phase := AtomicWrite;
    end;
    l1.atomic.age := c.atomic.age + 1;
  end;

  -- Write the word, or set the reservation, and end the lock
  if c.atomic.phase = AtomicWrite then
    x := c.atomic.line;
    assert present(c, x) & owned(c.state) "atomic op writes a line it does not own";
    if c.atomic.op = Lr then
      l1.reserved := true;
      l1.reservation := x;
    else
      stale_copies(x);
      l1.data := Fresh;
      l1.state := M;
      if c.atomic.op = Sc then
        l1.reserved := false;
        undefine l1.reservation;
      end;
    end;
    free_atomic();
  end;

  -- Take a response beat unless the L1 holds off the channel
  if response_in.valid & hold_response then
    if !c.lock_held then
      cover "response held while a snoop waits" true;
    end;
  end;
  if response_in.valid & !hold_response then
    l1.beat_write := c.atomic.phase != AtomicIdle;
    first_beat := !response_in.last;
    other_set := response_in.foreign;
    if !other_set then
      x := response_in.line;
      if !mshr_on(c, x) then
        error "response without an MSHR";
      end;
      if response_in.last then
        if c.mshr.phase != MshrBeat then
          error "last beat out of order";
        end;
        l1.mshr.phase := MshrWrite;
        l1.mshr.grant := response_in.grant;
        l1.mshr.has_data := response_in.has_data;
        if response_in.has_data then
          l1.mshr.data := response_in.data;
        elsif c.state != S then
          error "Upgrade grant without data for a lost copy";
        end;
      else
        if c.mshr.phase != MshrSent then
          error "first beat without a request";
        end;
        l1.mshr.phase := MshrBeat;
      end;
    end;
    response_in.valid := false;
    undefine response_in.foreign;
    undefine response_in.line;
    undefine response_in.last;
    undefine response_in.grant;
    undefine response_in.has_data;
    undefine response_in.data;
    if first_beat then
      if other_set then
        response_in.valid := true;
        response_in.foreign := true;
        response_in.last := true;
      else
        send_last_beat(x);
      end;
    end;
  end;

  -- Serve the oldest ready snoop on the coherence port
  served := false;
  for y : line_t do
    if c.snoop[y].valid & !snoop_blocked(c, y) then
      if !served then
        served := true;
        pick := y;
      elsif c.snoop[y].wait > c.snoop[pick].wait
            | (c.snoop[y].wait = c.snoop[pick].wait & y = port_pick) then
        pick := y;
      end;
    end;
  end;
  for y : line_t do
    if c.snoop[y].valid & !(served & pick = y) then
      if mshr_on(c, y) & c.mshr.phase = MshrWrite then
        cover "snoop waits for a fill write" true;
      end;
      if mshr_on(c, y) & c.mshr.phase = MshrHold then
        cover "snoop waits for merged loads" true;
      end;
      if draining_on(c, y) then
        cover "snoop waits for the store buffer write" true;
      end;
      if c.snoop[y].wait = SNOOP_BUDGET then
        error "snoop held past its budget";
      end;
      l1.snoop[y].wait := c.snoop[y].wait + 1;
    end;
  end;
  if served then
    x := pick;
    port := true;
    l1.snoop_resp[x].valid := true;
    l1.snoop_resp[x].has_data := false;
    l1.snoop_resp[x].state := I;
    if mshr_on(c, x) & (c.mshr.phase = MshrPending | c.mshr.phase = MshrSent) then
      cover "snoop while request outstanding" true;
      if c.mshr.kind = Upgrade & present(c, x) & c.snoop[x].kind = SnpToInvalid then
        cover "SnpToInvalid takes S under Upgrade" true;
      end;
    end;
    if released(c, x) then
      if present(c, x) then
        error "valid line in the writeback buffer or tracker";
      end;
      if c.wb.valid then
        cover "snoop hits writeback buffer" true;
      else
        cover "snoop hits tracker" true;
      end;
    elsif present(c, x) then
      if owned(c.state) then
        l1.snoop_resp[x].has_data := true;
        l1.snoop_resp[x].data := c.data;
        if count_on(c, x) != 0 then
          cover "snoop takes a line from a waiting store" true;
        end;
        clear_owned(x);
        if reserved_on(c, x) then
          l1.reserved := false;
          undefine l1.reservation;
        end;
      end;
      if c.snoop[x].kind = SnpToShared then
        if c.state != M then
          l1.snoop_resp[x].has_data := false;
          undefine l1.snoop_resp[x].data;
        end;
        l1.snoop_resp[x].state := S;
        l1.state := S;
      else
        l1.state := I;
        undefine l1.data;
        if reserved_on(c, x) then
          l1.reserved := false;
          undefine l1.reservation;
        end;
      end;
    end;
    l1.snoop[x].valid := false;
    undefine l1.snoop[x].kind;
    undefine l1.snoop[x].wait;
  end;

  -- Write the draining store buffer entry
  for i : sb_index_t do
    if i < c.sb_count then
      if c.sb[i].draining then
        x := c.sb[i].line;
        assert present(c, x) & owned(c.state) & c.sb[i].owned "store buffer writes a line it does not own";
        assert c.sb[i].seq = (drained[x] + 1) % 2 "store lost or written twice";
        drained[x] := c.sb[i].seq;
        stale_copies(x);
        l1.data := Fresh;
        l1.state := M;
        freed := true;
        freed_index := i;
      end;
    end;
  end;

  -- Select the next entry to drain
  head := SB_DEPTH;
  for i : sb_index_t do
    if i < c.sb_count & head = SB_DEPTH & !c.sb[i].draining then
      if SB_MODE = TSO | (c.sb[i].owned & count_upto(c, c.sb[i].line, i) = 1) then
        head := i;
      end;
    end;
  end;
  -- A waiting snoop keeps the drain off its line, but the next entry of the
  -- line that is being written can still start in the same cycle until the
  -- snoop's stop, because the RTL blocks it only from the next cycle.
  chained := false;
  if head != SB_DEPTH then
    x := c.sb[head].line;
    if c.sb[head].owned & (!c.snoop[x].valid | (draining_on(c, x) & c.snoop[x].wait < STOP_WAIT)) then
      l1.sb[head].draining := true;
      chained := c.snoop[x].valid;
    end;
  end;
  cover "next entry of a snooped line starts" !(SB_MODE = TSO & SB_DEPTH > 1) | chained;

  -- Take an acknowledge
  if ack_in.valid then
    x := ack_in.line;
    if !c.tracked[x] then
      error "acknowledge without a tracked release";
    end;
    l1.tracked[x] := false;
    ack_in.valid := false;
    undefine ack_in.line;
  end;

  -- Drive the request channel
  --
  -- A release waits until the L2 has taken the snoop response of its line,
  -- and a request waits while its line is in the writeback buffer or tracker.
  if !c.request.valid then
    if c.wb.valid & !l1.snoop_resp[c.wb.line].valid then
      l1.request.valid := true;
      l1.request.line := c.wb.line;
      l1.request.kind := c.wb.kind;
      if c.wb.kind = WriteBack then
        l1.request.data := c.wb.data;
      end;
      l1.tracked[c.wb.line] := true;
      l1.wb.valid := false;
      undefine l1.wb.line;
      undefine l1.wb.kind;
      undefine l1.wb.data;
    elsif c.mshr.phase = MshrPending & !released(c, c.mshr.line) then
      l1.request.valid := true;
      l1.request.line := c.mshr.line;
      l1.request.kind := c.mshr.kind;
      l1.mshr.phase := MshrSent;
    elsif c.mshr.phase = MshrPending then
      cover "request held behind writeback" true;
    end;
  end;

  -- Flush engine on the coherence port
  if c.flushing & !port then
    if c.state != I then
      x := c.tag;
      if mshr_on(c, x) | draining_on(c, x) | draining_on(l1, x) | reserved_on(c, x) | locked_on(c, x)
         | c.wb.valid then
        cover "flush engine waits at a busy line" true;
      else
        port := true;
        l1.wb.valid := true;
        l1.wb.line := x;
        if c.state = M then
          l1.wb.kind := WriteBack;
          l1.wb.data := c.data;
        else
          l1.wb.kind := Evict;
        end;
        l1.state := I;
        undefine l1.data;
        clear_owned(x);
      end;
    elsif c.mshr.phase = MshrFree then
      l1.flushing := false;
    end;
  end;

  -- Request ownership again at the drain point
  if !port then
    head := SB_DEPTH;
    for i : sb_index_t do
      if i < c.sb_count & head = SB_DEPTH & !c.sb[i].draining then
        if SB_MODE = TSO | !c.sb[i].owned then
          head := i;
        end;
      end;
    end;
    if head != SB_DEPTH then
      if !c.sb[head].owned & !c.sb[head].draining then
        x := c.sb[head].line;
        if present(c, x) & owned(c.state) then
          port := true;
          l1.sb[head].owned := true;
        elsif c.mshr.phase = MshrFree then
          if allocate(c, x, ownership_kind(c, x), false) then
            cover "ownership requested again at the drain point" true;
            port := true;
          end;
        end;
      end;
    end;
  end;

  -- Take the atomic op on the coherence port
  if c.atomic.phase = AtomicWait & !port & atomic_port_open(c) then
    x := c.atomic.line;
    if c.atomic.op = Sc & !reserved_on(c, x) then
      free_atomic();
    elsif present(c, x) & owned(c.state) then
      port := true;
      l1.atomic.phase := AtomicRead;
      l1.atomic.age := 1;
    elsif allocate(c, x, ownership_kind(c, x), false) then
      port := true;
    end;
  end;

  -- Core event
  x := el;
  switch ev
  case Store:
    if c.sb_count < SB_DEPTH then
      l1.sb[c.sb_count].line := x;
      l1.sb[c.sb_count].seq := store_seq;
      l1.sb[c.sb_count].owned := false;
      l1.sb[c.sb_count].draining := false;
      l1.sb_count := c.sb_count + 1;
      if !port then
        if present(c, x) & owned(c.state) then
          port := true;
          l1.sb[c.sb_count].owned := true;
        elsif c.mshr.phase = MshrFree then
          if allocate(c, x, ownership_kind(c, x), false) then
            port := true;
          end;
        end;
      end;
    end;
  case Load:
    if present(c, x) then
      cover "load hit" true;
    elsif mshr_on(c, x) then
      l1.mshr.load := true;
    else
      ok := allocate(c, x, ReadShared, true);
    end;
  case AtomicOp:
    l1.atomic.phase := AtomicWait;
    l1.atomic.op := Amo;
    l1.atomic.line := x;
    l1.atomic.filled := false;
  case LoadReserved:
    l1.atomic.phase := AtomicWait;
    l1.atomic.op := Lr;
    l1.atomic.line := x;
    l1.atomic.filled := false;
  case StoreConditional:
    if reserved_on(c, x) then
      l1.atomic.phase := AtomicWait;
      l1.atomic.op := Sc;
      l1.atomic.line := x;
      l1.atomic.filled := false;
    else
      l1.reserved := false;
      undefine l1.reservation;
    end;
  case Expire:
    l1.reserved := false;
    undefine l1.reservation;
  case WayOff:
    if c.enabled then
      l1.enabled := false;
      l1.flushing := true;
    end;
  case WayOn:
    if !c.enabled & !c.flushing then
      l1.enabled := true;
    end;
  end;

  -- Forget the count of a line without buffered stores
  for y : line_t do
    if count_on(l1, y) = 0 then
      drained[y] := 0;
    end;
  end;

  -- Forget the tag of an idle invalid way
  if l1.state = I & l1.mshr.phase = MshrFree then
    undefine l1.tag;
  end;

  -- Register the lock for the hold-off of the next cycle
  l1.lock_held := c.atomic.phase = AtomicRead | c.atomic.phase = AtomicWrite
                  | l1.atomic.phase = AtomicRead;

  -- Retire the written entry
  if freed then
    for i : sb_index_t do
      if i >= freed_index & i < SB_DEPTH - 1 then
        l1.sb[i] := l1.sb[i + 1];
      end;
    end;
    undefine l1.sb[SB_DEPTH - 1];
    l1.sb_count := l1.sb_count - 1;
  end;
end;
end;

-- Abstract L2, directory and other agent

-- The other agent writes back at once after its store, so that it only
-- ever keeps a line in S.
procedure other_takes(x : line_t; write : boolean);
begin
  assert dir[x].memory = Fresh "other agent reads stale data";
  if write then
    stale_copies(x);
    dir[x].memory := Fresh;
    dir[x].other := I;
  else
    dir[x].other := S;
  end;
  dir[x].busy := DirIdle;
end;

ruleset x : line_t do

  rule "L2 accepts release"
    l1.request.valid & l1.request.line = x
    & (l1.request.kind = WriteBack | l1.request.kind = Evict) & !dir[x].ack
  ==>
  begin
    if l1.request.kind = WriteBack then
      if dir[x].ours = E then
        dir[x].memory := l1.request.data;
        dir[x].ours := I;
      elsif dir[x].awaited then
        cover "WriteBack completes an awaited snoop" true;
        dir[x].memory := l1.request.data;
        dir[x].awaited := false;
      else
        error "unexpected WriteBack";
      end;
    else
      if dir[x].ours != I then
        dir[x].ours := I;
      elsif dir[x].awaited then
        dir[x].awaited := false;
      end;
    end;
    if (dir[x].busy = DirOtherRead | dir[x].busy = DirOtherWrite)
       & !dir[x].snooped & !dir[x].awaited then
      other_takes(x, dir[x].busy = DirOtherWrite);
    end;
    dir[x].ack := true;
    l1.request.valid := false;
    undefine l1.request.line;
    undefine l1.request.kind;
    undefine l1.request.data;
  end;

  rule "L2 accepts read"
    l1.request.valid & l1.request.line = x
    & l1.request.kind != WriteBack & l1.request.kind != Evict & dir[x].busy = DirIdle
  ==>
  begin
    if dir[x].ours = E then
      error "read request from the recorded owner";
    end;
    if l1.request.kind != Upgrade & dir[x].ours = S then
      error "ReadShared or ReadUnique from a recorded sharer";
    end;
    dir[x].has_data := true;
    dir[x].data := dir[x].memory;
    if l1.request.kind = ReadShared & dir[x].other = S then
      dir[x].grant := S;
    else
      dir[x].grant := E;
      dir[x].other := I;
      if l1.request.kind = Upgrade & dir[x].ours = S then
        dir[x].has_data := false;
        undefine dir[x].data;
      end;
    end;
    dir[x].ours := dir[x].grant;
    dir[x].busy := DirOurRead;
    dir[x].beats := 2;
    if !response_in.valid then
      response_in.valid := true;
      response_in.foreign := false;
      response_in.line := x;
      response_in.last := false;
      dir[x].beats := 1;
    end;
    l1.request.valid := false;
    undefine l1.request.line;
    undefine l1.request.kind;
    undefine l1.request.data;
  end;

  rule "L2 sends first beat"
    dir[x].busy = DirOurRead & dir[x].beats = 2 & !response_in.valid
  ==>
  begin
    response_in.valid := true;
    response_in.foreign := false;
    response_in.line := x;
    response_in.last := false;
    dir[x].beats := 1;
  end;

  rule "L2 sends acknowledge"
    dir[x].ack & !ack_in.valid
  ==>
  begin
    ack_in.valid := true;
    ack_in.line := x;
    dir[x].ack := false;
  end;

  -- A snoop goes out only after the L1 accepted the line's last beat.
  ruleset write : boolean do
  rule "other agent requests"
    !quiet & dir[x].busy = DirIdle & (write | dir[x].other = I)
    & !(response_in.valid & !response_in.foreign & response_in.line = x)
    & snoops_out() < SNOOP_LIMIT
  ==>
  begin
    if dir[x].ours = E | (write & dir[x].ours = S) then
      l1.snoop[x].valid := true;
      if write then
        l1.snoop[x].kind := SnpToInvalid;
        dir[x].busy := DirOtherWrite;
      else
        l1.snoop[x].kind := SnpToShared;
        dir[x].busy := DirOtherRead;
      end;
      l1.snoop[x].wait := 0;
      dir[x].snooped := true;
    else
      other_takes(x, write);
    end;
  end;
  end;

  rule "L2 takes snoop response"
    l1.snoop_resp[x].valid
  ==>
  begin
    if !dir[x].snooped then
      error "snoop response without a snoop";
    end;
    if l1.snoop_resp[x].has_data then
      dir[x].memory := l1.snoop_resp[x].data;
    elsif dir[x].ours = E & l1.snoop_resp[x].state = I then
      dir[x].awaited := true;
    end;
    dir[x].ours := l1.snoop_resp[x].state;
    dir[x].snooped := false;
    if !dir[x].awaited then
      other_takes(x, dir[x].busy = DirOtherWrite);
    end;
    l1.snoop_resp[x].valid := false;
    undefine l1.snoop_resp[x].state;
    undefine l1.snoop_resp[x].has_data;
    undefine l1.snoop_resp[x].data;
  end;

  rule "other agent drops the line"
    dir[x].other = S
  ==>
  begin
    dir[x].other := I;
  end;

end;

-- Send one fill of another set into the L1's one way around the take of an
-- atomic op, while no fill of the model's lines is under way. Elsewhere such
-- a fill only delays the channel, as any gap of the L2 does.
rule "L2 sends a fill of another set"
  !quiet & !response_in.valid
  & (l1.atomic.phase = AtomicRead
     | (l1.atomic.phase = AtomicWait & present(l1, l1.atomic.line) & owned(l1.state)))
  & !l1.atomic.filled
  & forall x : line_t do dir[x].busy != DirOurRead end
==>
begin
  response_in.valid := true;
  response_in.foreign := true;
  response_in.last := false;
  l1.atomic.filled := true;
end;

-- Deadlock check
--
-- From any state the core and the other agent may stop starting work.
-- Every remaining step then retires work, so a state in which nothing but
-- idle cycles can fire before the system is quiescent is a deadlock.

rule "stop new work"
  !quiet
==>
begin
  quiet := true;
end;

rule "resume new work"
  quiet & quiescent()
==>
begin
  quiet := false;
end;

-- Properties

invariant "single writer"
  forall x : line_t do
    present(l1, x) & owned(l1.state) -> dir[x].other = I
  end;

invariant "cached data is the last written value"
  forall x : line_t do
    present(l1, x) -> l1.data = Fresh
  end;

invariant "every committed store is in the store buffer until written"
  forall i : sb_index_t do
    i < l1.sb_count ->
      l1.sb[i].seq = (drained[l1.sb[i].line] + count_upto(l1, l1.sb[i].line, i)) % 2
  end;

invariant "the reservation keeps its line in E or M"
  l1.reserved -> present(l1, l1.reservation) & owned(l1.state);

invariant "a locked line stays in E or M"
  (l1.atomic.phase = AtomicRead | l1.atomic.phase = AtomicWrite)
    -> present(l1, l1.atomic.line) & owned(l1.state);
