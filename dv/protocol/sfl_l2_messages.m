-- L1-L2 coherence messages

const
  L1_COUNT : 3;
  LINE_COUNT : 1;
  WB_DEPTH : 1;
  TRACKER_DEPTH : 1;
  ERROR_RESPONSES : true;

type
  agent_t : scalarset(L1_COUNT);
  line_t : scalarset(LINE_COUNT);
  value_t : 0..1;
  state_t : enum { I, S, E, M };
  read_t : enum { ReadShared, ReadUnique, Upgrade };
  release_t : enum { WriteBack, Evict };
  snoop_t : enum { SnpToShared, SnpToInvalid };
  mshr_t : enum { MshrFree, MshrHeld, MshrSent };
  wb_stage_t : enum { WbFree, WbBuffered, WbTracked };

  cache_line_t : record
    state : state_t;
    data : value_t;
    mshr : mshr_t;
    kind : read_t;
    wb : wb_stage_t;
    wb_kind : release_t;
    wb_data : value_t;
  end;

  read_msg_t : record
    valid : boolean;
    kind : read_t;
  end;

  release_msg_t : record
    valid : boolean;
    kind : release_t;
    data : value_t;
  end;

  response_t : record
    valid : boolean;
    failed : boolean;
    grant : state_t;
    has_data : boolean;
    data : value_t;
  end;

  snoop_msg_t : record
    valid : boolean;
    kind : snoop_t;
  end;

  snoop_resp_t : record
    valid : boolean;
    state : state_t;
    has_data : boolean;
    data : value_t;
  end;

  dir_line_t : record
    has_owner : boolean;
    owner : agent_t;
    sharer : array [agent_t] of boolean;
    memory : value_t;
    busy : boolean;
    requester : agent_t;
    kind : read_t;
    snoop_kind : snoop_t;
    to_send : array [agent_t] of boolean;
    outstanding : array [agent_t] of boolean;
    awaited : array [agent_t] of boolean;
  end;

var
  cache : array [agent_t] of array [line_t] of cache_line_t;
  request : array [agent_t] of array [line_t] of read_msg_t;
  release : array [agent_t] of array [line_t] of release_msg_t;
  response : array [agent_t] of array [line_t] of response_t;
  ack : array [agent_t] of array [line_t] of boolean;
  snoop : array [agent_t] of array [line_t] of snoop_msg_t;
  snoop_resp : array [agent_t] of array [line_t] of snoop_resp_t;
  dir : array [line_t] of dir_line_t;
  last_written : array [line_t] of value_t;
  quiet : boolean;

-- Table occupancy of one L1

function buffer_used(a : agent_t) : 0..LINE_COUNT;
var n : 0..LINE_COUNT;
begin
  n := 0;
  for x : line_t do
    if cache[a][x].wb != WbFree & cache[a][x].wb_kind = WriteBack
       & (cache[a][x].wb = WbBuffered | release[a][x].valid) then
      n := n + 1;
    end;
  end;
  return n;
end;

function tracker_used(a : agent_t) : 0..LINE_COUNT;
var n : 0..LINE_COUNT;
begin
  n := 0;
  for x : line_t do
    if cache[a][x].wb != WbFree then
      n := n + 1;
    end;
  end;
  return n;
end;

function owned(s : state_t) : boolean;
begin
  return s = E | s = M;
end;

function dir_idle(x : line_t) : boolean;
begin
  for b : agent_t do
    if dir[x].to_send[b] | dir[x].outstanding[b] | dir[x].awaited[b] then
      return false;
    end;
  end;
  return true;
end;

function only_holder(x : line_t; a : agent_t) : boolean;
begin
  if dir[x].has_owner then
    return false;
  end;
  for b : agent_t do
    if b != a & dir[x].sharer[b] then
      return false;
    end;
  end;
  return true;
end;

procedure clear_transaction(x : line_t);
begin
  dir[x].busy := false;
  undefine dir[x].requester;
  undefine dir[x].kind;
  undefine dir[x].snoop_kind;
end;

-- A request waits while its line is in the writeback buffer or tracker.
procedure issue(a : agent_t; x : line_t; k : read_t);
begin
  cache[a][x].kind := k;
  if cache[a][x].wb = WbFree then
    request[a][x].valid := true;
    request[a][x].kind := k;
    cache[a][x].mshr := MshrSent;
  else
    cache[a][x].mshr := MshrHeld;
  end;
end;

procedure send_release(a : agent_t; x : line_t);
begin
  release[a][x].valid := true;
  release[a][x].kind := cache[a][x].wb_kind;
  if cache[a][x].wb_kind = WriteBack then
    release[a][x].data := cache[a][x].wb_data;
  end;
  cache[a][x].wb := WbTracked;
  undefine cache[a][x].wb_data;
end;

startstate "reset"
begin
  for a : agent_t do
    for x : line_t do
      cache[a][x].state := I;
      undefine cache[a][x].data;
      cache[a][x].mshr := MshrFree;
      undefine cache[a][x].kind;
      cache[a][x].wb := WbFree;
      undefine cache[a][x].wb_kind;
      undefine cache[a][x].wb_data;
      request[a][x].valid := false;
      undefine request[a][x].kind;
      release[a][x].valid := false;
      undefine release[a][x].kind;
      undefine release[a][x].data;
      response[a][x].valid := false;
      undefine response[a][x].failed;
      undefine response[a][x].grant;
      undefine response[a][x].has_data;
      undefine response[a][x].data;
      ack[a][x] := false;
      snoop[a][x].valid := false;
      undefine snoop[a][x].kind;
      snoop_resp[a][x].valid := false;
      undefine snoop_resp[a][x].state;
      undefine snoop_resp[a][x].has_data;
      undefine snoop_resp[a][x].data;
    end;
  end;
  for x : line_t do
    dir[x].has_owner := false;
    undefine dir[x].owner;
    for b : agent_t do
      dir[x].sharer[b] := false;
      dir[x].to_send[b] := false;
      dir[x].outstanding[b] := false;
      dir[x].awaited[b] := false;
    end;
    dir[x].memory := 0;
    clear_transaction(x);
    last_written[x] := 0;
  end;
  quiet := false;
end;

-- Deadlock check
--
-- From any state the agents may stop starting work. Every remaining rule
-- then retires a message, so a state in which nothing can fire before the
-- system is quiescent is reported as a deadlock.

function quiescent() : boolean;
begin
  return forall x : line_t do
    !dir[x].busy &
    forall a : agent_t do
      cache[a][x].mshr = MshrFree & cache[a][x].wb = WbFree
    end
  end;
end;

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

-- L1 side

ruleset a : agent_t; x : line_t do

  rule "load miss"
    !quiet & cache[a][x].state = I & cache[a][x].mshr = MshrFree
  ==>
  begin
    issue(a, x, ReadShared);
  end;

  rule "store"
    !quiet & owned(cache[a][x].state)
  ==>
  begin
    cache[a][x].data := 1 - cache[a][x].data;
    cache[a][x].state := M;
    last_written[x] := cache[a][x].data;
  end;

  rule "ownership request"
    !quiet & cache[a][x].mshr = MshrFree & (cache[a][x].state = I | cache[a][x].state = S)
  ==>
  begin
    if cache[a][x].state = S then
      issue(a, x, Upgrade);
    else
      issue(a, x, ReadUnique);
    end;
  end;

  -- Victim selection and the flush engine skip a line with a live MSHR.
  rule "evict"
    !quiet & cache[a][x].state != I & cache[a][x].mshr = MshrFree & cache[a][x].wb = WbFree
    & tracker_used(a) < TRACKER_DEPTH
    & (cache[a][x].state != M | buffer_used(a) < WB_DEPTH)
  ==>
  begin
    if cache[a][x].state = M then
      cache[a][x].wb_kind := WriteBack;
      cache[a][x].wb_data := cache[a][x].data;
    else
      cache[a][x].wb_kind := Evict;
    end;
    cache[a][x].state := I;
    undefine cache[a][x].data;
    cache[a][x].wb := WbBuffered;
    if !snoop_resp[a][x].valid then
      send_release(a, x);
    end;
  end;

  -- A release waits until the line's snoop response was accepted.
  rule "send release"
    cache[a][x].wb = WbBuffered & !release[a][x].valid & !snoop_resp[a][x].valid
  ==>
  begin
    send_release(a, x);
  end;

  rule "receive ack"
    ack[a][x]
  ==>
  begin
    if cache[a][x].wb != WbTracked then
      error "acknowledge without a tracked release";
    end;
    cache[a][x].wb := WbFree;
    undefine cache[a][x].wb_kind;
    ack[a][x] := false;
    if cache[a][x].mshr = MshrHeld then
      issue(a, x, cache[a][x].kind);
    end;
  end;

  rule "receive response"
    response[a][x].valid
  ==>
  var r : response_t;
  begin
    r := response[a][x];
    if cache[a][x].mshr != MshrSent then
      error "response without an outstanding request";
    end;
    -- An error response installs nothing
    if !r.failed then
      switch cache[a][x].kind
      case ReadShared:
        if !r.has_data | !(r.grant = S | r.grant = E) then
          error "bad grant for ReadShared";
        end;
      case ReadUnique:
        if !r.has_data | r.grant != E then
          error "bad grant for ReadUnique";
        end;
      case Upgrade:
        if r.grant != E then
          error "bad grant for Upgrade";
        end;
        if r.has_data then
          if cache[a][x].state = I then
            cover "Upgrade response brings data after SnpToInvalid" true;
          end;
        elsif cache[a][x].state != S then
          error "Upgrade grant without data for an invalidated copy";
        end;
      end;
      if r.has_data then
        cache[a][x].data := r.data;
      end;
      cache[a][x].state := r.grant;
    end;
    cache[a][x].mshr := MshrFree;
    undefine cache[a][x].kind;
    response[a][x].valid := false;
    undefine response[a][x].failed;
    undefine response[a][x].grant;
    undefine response[a][x].has_data;
    undefine response[a][x].data;
  end;

  rule "receive snoop"
    snoop[a][x].valid & !snoop_resp[a][x].valid
  ==>
  var s : state_t;
  begin
    s := cache[a][x].state;
    if cache[a][x].mshr = MshrSent then
      cover "snoop while request outstanding" true;
      if cache[a][x].kind = Upgrade & s = S & snoop[a][x].kind = SnpToInvalid then
        cover "SnpToInvalid takes S under Upgrade" true;
      end;
    end;
    snoop_resp[a][x].valid := true;
    snoop_resp[a][x].has_data := false;
    if cache[a][x].wb != WbFree then
      if s != I then
        error "valid line in the writeback tracker";
      end;
      if cache[a][x].wb = WbBuffered | release[a][x].valid then
        cover "snoop hits writeback buffer" true;
      else
        cover "snoop hits tracker" true;
      end;
      snoop_resp[a][x].state := I;
    elsif snoop[a][x].kind = SnpToShared then
      if s = M then
        snoop_resp[a][x].has_data := true;
        snoop_resp[a][x].data := cache[a][x].data;
      end;
      if s = I then
        snoop_resp[a][x].state := I;
      else
        snoop_resp[a][x].state := S;
        cache[a][x].state := S;
      end;
    else
      -- E returns its clean data too, so that I without data from the
      -- owner always means a WriteBack or Evict is on its way.
      if owned(s) then
        snoop_resp[a][x].has_data := true;
        snoop_resp[a][x].data := cache[a][x].data;
      end;
      snoop_resp[a][x].state := I;
      cache[a][x].state := I;
      undefine cache[a][x].data;
    end;
    snoop[a][x].valid := false;
    undefine snoop[a][x].kind;
  end;

end;

-- Directory side

ruleset a : agent_t; x : line_t do

  rule "directory accepts read"
    request[a][x].valid & !dir[x].busy
  ==>
  var k : read_t;
  begin
    k := request[a][x].kind;
    if dir[x].has_owner & dir[x].owner = a then
      error "read request from the recorded owner";
    end;
    if k != Upgrade & dir[x].sharer[a] then
      error "ReadShared or ReadUnique from a recorded sharer";
    end;
    dir[x].busy := true;
    dir[x].requester := a;
    dir[x].kind := k;
    if k = ReadShared then
      dir[x].snoop_kind := SnpToShared;
    else
      dir[x].snoop_kind := SnpToInvalid;
    end;
    for b : agent_t do
      if b != a then
        if (dir[x].has_owner & dir[x].owner = b) | (k != ReadShared & dir[x].sharer[b]) then
          if response[b][x].valid then
            dir[x].to_send[b] := true;
          else
            snoop[b][x].valid := true;
            snoop[b][x].kind := dir[x].snoop_kind;
            dir[x].outstanding[b] := true;
          end;
        end;
      end;
    end;
    request[a][x].valid := false;
    undefine request[a][x].kind;
  end;

  rule "directory rejects read"
    ERROR_RESPONSES & request[a][x].valid & !dir[x].busy
  ==>
  begin
    response[a][x].valid := true;
    response[a][x].failed := true;
    request[a][x].valid := false;
    undefine request[a][x].kind;
  end;

  -- A snoop goes out only after the L1 accepted the line's last response.
  rule "directory sends snoop"
    dir[x].to_send[a] & !response[a][x].valid & !snoop[a][x].valid
  ==>
  begin
    snoop[a][x].valid := true;
    snoop[a][x].kind := dir[x].snoop_kind;
    dir[x].to_send[a] := false;
    dir[x].outstanding[a] := true;
  end;

  rule "directory receives snoop response"
    snoop_resp[a][x].valid
  ==>
  var r : snoop_resp_t;
  begin
    r := snoop_resp[a][x];
    if !dir[x].outstanding[a] then
      error "snoop response without a snoop";
    end;
    if dir[x].snoop_kind = SnpToInvalid & r.state != I then
      error "line kept after SnpToInvalid";
    end;
    dir[x].outstanding[a] := false;
    if r.has_data then
      dir[x].memory := r.data;
    end;
    if dir[x].has_owner & dir[x].owner = a then
      dir[x].has_owner := false;
      undefine dir[x].owner;
      if r.state = S then
        dir[x].sharer[a] := true;
      elsif !r.has_data then
        -- Owner answered from its writeback buffer or tracker
        dir[x].awaited[a] := true;
      end;
    else
      dir[x].sharer[a] := (r.state = S);
    end;
    snoop_resp[a][x].valid := false;
    undefine snoop_resp[a][x].state;
    undefine snoop_resp[a][x].has_data;
    undefine snoop_resp[a][x].data;
  end;

  -- WriteBack and Evict are accepted whatever the line's transaction.
  rule "directory receives release"
    release[a][x].valid & !ack[a][x]
  ==>
  var m : release_msg_t;
  begin
    m := release[a][x];
    if m.kind = WriteBack then
      if dir[x].has_owner & dir[x].owner = a then
        dir[x].memory := m.data;
        dir[x].has_owner := false;
        undefine dir[x].owner;
      elsif dir[x].awaited[a] then
        cover "WriteBack completes an awaited snoop" true;
        dir[x].memory := m.data;
        dir[x].awaited[a] := false;
      else
        error "unexpected WriteBack";
      end;
    else
      if dir[x].has_owner & dir[x].owner = a then
        dir[x].has_owner := false;
        undefine dir[x].owner;
      elsif dir[x].sharer[a] then
        dir[x].sharer[a] := false;
      elsif dir[x].awaited[a] then
        dir[x].awaited[a] := false;
      else
        cover "Evict of a copy already invalidated" true;
      end;
    end;
    ack[a][x] := true;
    release[a][x].valid := false;
    undefine release[a][x].kind;
    undefine release[a][x].data;
  end;

  rule "directory responds"
    dir[x].busy & dir[x].requester = a & dir_idle(x) & !response[a][x].valid
  ==>
  begin
    response[a][x].valid := true;
    response[a][x].failed := false;
    response[a][x].grant := E;
    response[a][x].has_data := true;
    response[a][x].data := dir[x].memory;
    if dir[x].kind = ReadShared & !only_holder(x, a) then
      response[a][x].grant := S;
      dir[x].sharer[a] := true;
    else
      if dir[x].kind = Upgrade & dir[x].sharer[a] then
        response[a][x].has_data := false;
        undefine response[a][x].data;
      end;
      for b : agent_t do
        dir[x].sharer[b] := false;
      end;
      dir[x].has_owner := true;
      dir[x].owner := a;
    end;
    clear_transaction(x);
  end;

end;

-- Properties

invariant "single writer"
  forall x : line_t do
    forall a : agent_t do
      owned(cache[a][x].state) ->
        forall b : agent_t do
          b = a | cache[b][x].state = I
        end
    end
  end;

invariant "reads return the last written value"
  forall x : line_t do
    forall a : agent_t do
      cache[a][x].state != I -> cache[a][x].data = last_written[x]
    end
  end;

cover "error response"
  !ERROR_RESPONSES |
  exists a : agent_t do
    exists x : line_t do
      response[a][x].valid & response[a][x].failed
    end
  end;

cover "request held behind writeback"
  exists a : agent_t do
    exists x : line_t do
      cache[a][x].mshr = MshrHeld & cache[a][x].wb != WbFree
    end
  end;
