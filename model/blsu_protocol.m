const
  THREADS: 2;
  OPS: 3;                      -- ops per thread
  LINES: 3;                    -- line 2 is used by the quota programs only
  ENTRIES: 2;                  -- MSHRs
  QUOTA: 1;                    -- shared-mode quota, at most ENTRIES - 1
  OTHER_WRITES: 2;             -- writes by the other core
  EVICTIONS: 1;
  WRITES: 8;                   -- cache writes kept in the history
  SCENARIOS: 14;

type
  thread_t: 0 .. THREADS - 1;
  slot_t: 0 .. OPS - 1;
  index_t: 0 .. OPS;           -- OPS means none
  line_t: 0 .. LINES - 1;
  entry_t: 0 .. ENTRIES - 1;
  count_t: 0 .. ENTRIES;
  value_t: 0 .. 8;             -- 0 initial, 1..3 thread 0, 4..6 thread 1, 7..8 other core
  time_t: 0 .. WRITES;
  program_t: 0 .. 7;

  kind_t: enum { K_NONE, K_LD, K_ST, K_AMO, K_LR, K_SC };
  phase_t: enum {
    P_IDLE,                    -- dispatched, access not yet made
    P_MISS,                    -- waiting on an MSHR fill
    P_QUOTA,                   -- waiting for an MSHR within quota
    P_READ,                    -- atomic read in the cache
    P_HELD,                    -- atomic data returned, write next
    P_DONE,                    -- completion presented to the ROB
    P_COMMIT,
    P_BUFFER,                  -- committed store in the SQ or CSB
    P_WRITTEN
  };
  cache_t: enum { C_I, C_S, C_M };
  drain_t: enum { D_READY, D_MISS, D_QUOTA };

  op_r: record
    kind: kind_t;
    line: line_t;
    phase: phase_t;
    value: value_t;            -- load or AMO data, SC result
    entry: entry_t;            -- MSHR waited on
    visible: time_t;           -- history index of the write of a store
  end;

  thread_r: record
    op: array [slot_t] of op_r;
    busy: boolean;             -- atomic busy
    reservation_valid: boolean;
    reservation_line: line_t;
    drain: drain_t;            -- CSB head
    drain_entry: entry_t;
    fill_hold: boolean;        -- invalidation ready held after an ownership fill
    replay_valid: boolean;
    replay_op: slot_t;
    interrupt_left: boolean;
    lr_clean: boolean;         -- no other party wrote the LR line since the LR
    lr_line: line_t;
    fresh: boolean;            -- writer has an ownership fill it has not tried yet
    fresh_line: line_t;
    fill_lost: boolean;
    floor: time_t;             -- perform point of the last committed load
  end;

  entry_r: record
    valid: boolean;
    line: line_t;
    owner: thread_t;
    own: boolean;              -- ownership request
  end;

var
  thread: array [thread_t] of thread_r;
  mshr: array [entry_t] of entry_r;
  l1_state: array [line_t] of cache_t;
  l1_data: array [line_t] of value_t;
  l2_data: array [line_t] of value_t;
  other_own: array [line_t] of boolean;
  other_data: array [line_t] of value_t;
  other_line: array [0 .. OTHER_WRITES - 1] of line_t;
  other_count: 0 .. OTHER_WRITES;
  other_pc: 0 .. OTHER_WRITES;
  port_valid: boolean;
  port_line: line_t;
  evictions_left: 0 .. EVICTIONS;
  clock: time_t;
  history_line: array [1 .. WRITES] of line_t;
  history_value: array [1 .. WRITES] of value_t;

-- QUERIES

function store_value(t: thread_t; i: slot_t): value_t;
begin
  return 1 + 3 * t + i;
end;

function committed(t: thread_t; i: slot_t): boolean;
var p: phase_t;
begin
  p := thread[t].op[i].phase;
  return thread[t].op[i].kind = K_NONE | p = P_COMMIT | p = P_BUFFER | p = P_WRITTEN;
end;

function oldest(t: thread_t): index_t;
begin
  for i: slot_t do
    if !committed(t, i) then return i; end;
  end;
  return OPS;
end;

function atomic(k: kind_t): boolean;
begin
  return k = K_AMO | k = K_LR | k = K_SC;
end;

function buffered(t: thread_t): index_t;
begin
  for i: slot_t do
    if thread[t].op[i].phase = P_BUFFER then return i; end;
  end;
  return OPS;
end;

-- The window covers the read, so a write by the other thread in the read cycle is held.
function window(t: thread_t; x: line_t): boolean;
begin
  return exists i: slot_t do
    (thread[t].op[i].phase = P_READ | thread[t].op[i].phase = P_HELD) & thread[t].op[i].line = x
  end;
end;

function any_window(t: thread_t): boolean;
begin
  return exists x: line_t do window(t, x) end;
end;

function ready(): boolean;
begin
  return forall t: thread_t do !any_window(t) & !thread[t].fill_hold end;
end;

function held_by(t: thread_t): count_t;
var n: count_t;
begin
  n := 0;
  for e: entry_t do
    if mshr[e].valid & mshr[e].owner = t then n := n + 1; end;
  end;
  return n;
end;

function memory(x: line_t; at: time_t): value_t;
var v: value_t;
begin
  v := 0;
  for k: 1 .. WRITES do
    if k <= at then
      if history_line[k] = x then v := history_value[k]; end;
    end;
  end;
  return v;
end;

-- Youngest older store, AMO or SC on the line of op i.
function source(t: thread_t; i: slot_t): index_t;
var s: index_t;
begin
  s := OPS;
  for j: slot_t do
    if j < i & (thread[t].op[j].kind = K_ST | thread[t].op[j].kind = K_AMO | thread[t].op[j].kind = K_SC) then
      if thread[t].op[j].line = thread[t].op[i].line then s := j; end;
    end;
  end;
  return s;
end;

-- Value a load may return if performed after history index at: its own youngest older
-- store while that store is not yet visible, else memory.
function allowed(t: thread_t; i: slot_t; at: time_t): value_t;
var s: index_t;
begin
  s := source(t, i);
  if s < OPS then
    if thread[t].op[s].kind != K_SC | thread[t].op[s].value = 1 then
      if isundefined(thread[t].op[s].visible) then return store_value(t, s); end;
      if thread[t].op[s].visible > at then return store_value(t, s); end;
    end;
  end;
  return memory(thread[t].op[i].line, at);
end;

-- An AMO or SC is never a forwarding source, so a load behind one waits for its completion.
function blocked(t: thread_t; i: slot_t): boolean;
var s: index_t;
begin
  s := source(t, i);
  if s = OPS then return false; end;
  return atomic(thread[t].op[s].kind) & !(thread[t].op[s].phase = P_DONE | thread[t].op[s].phase = P_COMMIT);
end;

function done(): boolean;
begin
  return (forall t: thread_t do forall i: slot_t do
            committed(t, i) & thread[t].op[i].phase != P_BUFFER
          end end)
         & other_pc = other_count & !port_valid & (forall e: entry_t do !mshr[e].valid end);
end;

-- ACTIONS

-- Every executed, uncommitted load on the line except the oldest op is replayed.
procedure mark_loads(t: thread_t; x: line_t);
begin
  for i: slot_t do
    if thread[t].op[i].kind = K_LD & thread[t].op[i].phase = P_DONE & i != oldest(t) then
      if thread[t].op[i].line = x & (!thread[t].replay_valid | i < thread[t].replay_op) then
        thread[t].replay_valid := true;
        thread[t].replay_op := i;
      end;
    end;
  end;
end;

procedure clear_reservation(t: thread_t; x: line_t);
begin
  if thread[t].reservation_valid & thread[t].reservation_line = x then
    thread[t].reservation_valid := false;
    undefine thread[t].reservation_line;
  end;
end;

procedure record_write(x: line_t; v: value_t);
begin
  clock := clock + 1;
  history_line[clock] := x;
  history_value[clock] := v;
end;

procedure tried(t: thread_t);
begin
  thread[t].fill_hold := false;
  thread[t].fresh := false;
  undefine thread[t].fresh_line;
end;

procedure write_line(t: thread_t; i: slot_t);
var x: line_t; u: thread_t;
begin
  x := thread[t].op[i].line;
  u := 1 - t;
  assert "write without ownership" l1_state[x] = C_M & !other_own[x];
  assert "write during the other thread's window" !window(u, x);
  assert "store written twice" isundefined(thread[t].op[i].visible);
  for j: slot_t do
    if j < i & thread[t].op[j].kind = K_ST then
      assert "store order" !isundefined(thread[t].op[j].visible);
    end;
  end;
  record_write(x, store_value(t, i));
  thread[t].op[i].visible := clock;
  l1_data[x] := store_value(t, i);
  mark_loads(u, x);
  clear_reservation(u, x);
  if thread[u].lr_clean & thread[u].lr_line = x then thread[u].lr_clean := false; end;
end;

procedure allocate(t: thread_t; x: line_t; own: boolean; var found: boolean; var e: entry_t);
begin
  found := false;
  for f: entry_t do
    if !found & mshr[f].valid & mshr[f].line = x then
      found := true;
      e := f;
    end;
  end;
  for f: entry_t do
    if !found & !mshr[f].valid & held_by(t) < QUOTA then
      found := true;
      e := f;
      mshr[f].valid := true;
      mshr[f].line := x;
      mshr[f].owner := t;
      mshr[f].own := own;
    end;
  end;
end;

procedure miss(t: thread_t; i: slot_t; own: boolean);
var found: boolean; e: entry_t;
begin
  allocate(t, thread[t].op[i].line, own, found, e);
  if found then
    thread[t].op[i].phase := P_MISS;
    thread[t].op[i].entry := e;
  else
    thread[t].op[i].phase := P_QUOTA;
  end;
end;

procedure flush(t: thread_t; from: slot_t);
begin
  for i: slot_t do
    if i >= from & !committed(t, i) then
      thread[t].op[i].phase := (thread[t].op[i].kind = K_ST ? P_DONE : P_IDLE);
      undefine thread[t].op[i].value;
      undefine thread[t].op[i].entry;
    end;
  end;
  if thread[t].replay_valid & thread[t].replay_op >= from then
    thread[t].replay_valid := false;
    undefine thread[t].replay_op;
  end;
end;

-- Invalidation or eviction accepted on the port.
procedure lose_line(x: line_t);
begin
  if l1_state[x] = C_M then l2_data[x] := l1_data[x]; end;
  l1_state[x] := C_I;
  undefine l1_data[x];
  for t: thread_t do
    assert "invalidation inside an atomic window" !window(t, x);
    mark_loads(t, x);
    clear_reservation(t, x);
    if thread[t].fresh & thread[t].fresh_line = x then thread[t].fill_lost := true; end;
  end;
end;

procedure other_write(x: line_t);
begin
  assert "other core writes without ownership" other_own[x] & l1_state[x] = C_I;
  other_data[x] := 7 + other_pc;
  record_write(x, 7 + other_pc);
  for t: thread_t do
    if thread[t].lr_clean & thread[t].lr_line = x then thread[t].lr_clean := false; end;
  end;
  other_pc := other_pc + 1;
end;

procedure wake_quota();
begin
  for t: thread_t do
    if held_by(t) < QUOTA then
      for i: slot_t do
        if thread[t].op[i].phase = P_QUOTA then thread[t].op[i].phase := P_IDLE; end;
      end;
      if thread[t].drain = D_QUOTA then thread[t].drain := D_READY; end;
    end;
  end;
end;

-- PROGRAMS

procedure set_op(t: thread_t; i: slot_t; k: kind_t; x: line_t);
begin
  thread[t].op[i].kind := k;
  if k = K_NONE then
    thread[t].op[i].phase := P_COMMIT;
  else
    thread[t].op[i].line := x;
    thread[t].op[i].phase := (k = K_ST ? P_DONE : P_IDLE);
  end;
end;

procedure program(t: thread_t; p: program_t);
begin
  switch p
    case 0: set_op(t, 0, K_LD, 1); set_op(t, 1, K_LD, 0); set_op(t, 2, K_NONE, 0);
    case 1: set_op(t, 0, K_LD, 0); set_op(t, 1, K_LD, 0); set_op(t, 2, K_NONE, 0);
    case 2: set_op(t, 0, K_ST, 0); set_op(t, 1, K_LD, 0); set_op(t, 2, K_LD, 1);
    case 3: set_op(t, 0, K_AMO, 0); set_op(t, 1, K_LD, 0); set_op(t, 2, K_NONE, 0);
    case 4: set_op(t, 0, K_LR, 0); set_op(t, 1, K_SC, 0); set_op(t, 2, K_LD, 0);
    case 5: set_op(t, 0, K_ST, 0); set_op(t, 1, K_ST, 1); set_op(t, 2, K_NONE, 0);
    case 6: set_op(t, 0, K_LD, 0); set_op(t, 1, K_LD, 1); set_op(t, 2, K_NONE, 0);
    case 7: set_op(t, 0, K_LD, 2); set_op(t, 1, K_ST, 0); set_op(t, 2, K_NONE, 0);
  end;
end;

-- Program pairs: observer and writer, AMO and LR/SC against stores, and quota pressure.
function pair(n: 0 .. SCENARIOS - 1; t: thread_t): program_t;
begin
  switch n
    case 0: return (t = 0 ? 0 : 5);
    case 1: return (t = 0 ? 0 : 3);
    case 2: return (t = 0 ? 0 : 4);
    case 3: return (t = 0 ? 1 : 5);
    case 4: return (t = 0 ? 2 : 1);
    case 5: return (t = 0 ? 2 : 5);
    case 6: return 3;
    case 7: return (t = 0 ? 3 : 4);
    case 8: return (t = 0 ? 3 : 7);
    case 9: return (t = 0 ? 3 : 5);
    case 10: return 4;
    case 11: return (t = 0 ? 4 : 5);
    case 12: return 5;
    case 13: return (t = 0 ? 6 : 7);
  end;
end;

ruleset scenario: 0 .. SCENARIOS - 1; writes: 1 .. OTHER_WRITES do
  startstate "programs"
  begin
    undefine thread;
    undefine mshr;
    undefine l1_data;
    undefine other_data;
    undefine other_line;
    undefine port_line;
    undefine history_line;
    undefine history_value;
    for t: thread_t do
      thread[t].busy := false;
      thread[t].reservation_valid := false;
      thread[t].drain := D_READY;
      thread[t].fill_hold := false;
      thread[t].replay_valid := false;
      thread[t].interrupt_left := true;
      thread[t].lr_clean := false;
      thread[t].fresh := false;
      thread[t].fill_lost := false;
      thread[t].floor := 0;
    end;
    program(0, pair(scenario, 0));
    program(1, pair(scenario, 1));
    for e: entry_t do mshr[e].valid := false; end;
    for x: line_t do
      l1_state[x] := C_I;
      l2_data[x] := 0;
      other_own[x] := false;
    end;
    other_line[0] := 0;
    if writes = 2 then other_line[1] := 1; end;
    other_count := writes;
    other_pc := 0;
    port_valid := false;
    evictions_left := EVICTIONS;
    clock := 0;
  end;
end;

-- LOADS

ruleset t: thread_t; i: slot_t do
  rule "load access"
    thread[t].op[i].kind = K_LD & thread[t].op[i].phase = P_IDLE & !blocked(t, i)
  ==>
  var s: index_t; x: line_t;
  begin
    s := source(t, i);
    x := thread[t].op[i].line;
    if s < OPS & thread[t].op[s].kind = K_ST & thread[t].op[s].phase != P_WRITTEN then
      thread[t].op[i].value := store_value(t, s);
      thread[t].op[i].phase := P_DONE;
    elsif l1_state[x] != C_I then
      thread[t].op[i].value := l1_data[x];
      thread[t].op[i].phase := P_DONE;
    else
      miss(t, i, false);
    end;
  end;
end;

-- ATOMICS AT THE HEAD

ruleset t: thread_t; i: slot_t do
  rule "atomic access"
    atomic(thread[t].op[i].kind) & thread[t].op[i].phase = P_IDLE & oldest(t) = i &
    buffered(t) = OPS & !any_window(1 - t)
  ==>
  var x: line_t;
  begin
    x := thread[t].op[i].line;
    thread[t].busy := true;
    tried(t);
    if thread[t].op[i].kind = K_SC & !(thread[t].reservation_valid & thread[t].reservation_line = x) then
      thread[t].op[i].value := 0;
      thread[t].op[i].phase := P_DONE;
      cover "SC without reservation" true;
    elsif l1_state[x] != C_M then
      miss(t, i, true);
    elsif thread[t].op[i].kind = K_LR then
      thread[t].op[i].value := l1_data[x];
      thread[t].op[i].phase := P_DONE;
      thread[t].reservation_valid := true;
      thread[t].reservation_line := x;
      thread[t].lr_clean := true;
      thread[t].lr_line := x;
    else
      if thread[t].op[i].kind = K_AMO then thread[t].op[i].value := l1_data[x]; end;
      thread[t].op[i].phase := P_READ;
      if port_valid then cover "invalidation held by an atomic window" true; end;
    end;
  end;

  rule "atomic data return"
    thread[t].op[i].phase = P_READ
  ==>
  begin
    thread[t].op[i].phase := P_HELD;
  end;

  rule "atomic write"
    thread[t].op[i].phase = P_HELD
  ==>
  var x: line_t;
  begin
    x := thread[t].op[i].line;
    if l1_state[x] = C_M & (thread[t].op[i].kind = K_AMO | (thread[t].reservation_valid & thread[t].reservation_line = x)) then
      if thread[t].op[i].kind = K_AMO then
        assert "AMO read and write not adjacent" memory(x, clock) = thread[t].op[i].value;
      else
        assert "SC succeeded after another write" thread[t].lr_clean;
        thread[t].op[i].value := 1;
        clear_reservation(t, x);
        cover "SC success" true;
      end;
      write_line(t, i);
      thread[t].op[i].phase := P_DONE;
    elsif thread[t].op[i].kind = K_AMO then
      thread[t].op[i].phase := P_IDLE;
      undefine thread[t].op[i].value;
    else
      thread[t].op[i].value := 0;
      clear_reservation(t, x);
      thread[t].op[i].phase := P_DONE;
    end;
  end;
end;

-- CSB DRAIN

ruleset t: thread_t do
  rule "CSB write"
    buffered(t) < OPS & thread[t].drain = D_READY & !window(1 - t, thread[t].op[buffered(t)].line)
  ==>
  var i: slot_t; x: line_t; found: boolean; e: entry_t;
  begin
    i := buffered(t);
    x := thread[t].op[i].line;
    tried(t);
    if l1_state[x] = C_M then
      write_line(t, i);
      thread[t].op[i].phase := P_WRITTEN;
    else
      allocate(t, x, true, found, e);
      thread[t].drain := (found ? D_MISS : D_QUOTA);
      if found then thread[t].drain_entry := e; end;
    end;
  end;
end;

-- ROB

ruleset t: thread_t do
  rule "ROB commit"
    oldest(t) < OPS & thread[t].op[oldest(t)].phase = P_DONE &
    !(thread[t].replay_valid & thread[t].replay_op <= oldest(t))
  ==>
  var i: slot_t; found: boolean;
  begin
    i := oldest(t);
    if thread[t].op[i].kind = K_LD | thread[t].op[i].kind = K_LR then
      found := false;
      for k: 0 .. WRITES do
        if !found & k >= thread[t].floor & k <= clock then
          if allowed(t, i, k) = thread[t].op[i].value then
            found := true;
            thread[t].floor := k;
          end;
        end;
      end;
      assert "load value not allowed by the memory order" found;
    end;
    thread[t].op[i].phase := (thread[t].op[i].kind = K_ST ? P_BUFFER : P_COMMIT);
    if atomic(thread[t].op[i].kind) then thread[t].busy := false; end;
  end;

  rule "ROB replay"
    thread[t].replay_valid
  ==>
  begin
    assert "replay request for a committed op" !committed(t, thread[t].replay_op);
    cover "snoop replay" true;
    flush(t, thread[t].replay_op);
  end;

  rule "ROB interrupt"
    thread[t].interrupt_left & !thread[t].busy & oldest(t) < OPS & atomic(thread[t].op[oldest(t)].kind)
  ==>
  begin
    thread[t].interrupt_left := false;
    flush(t, oldest(t));
  end;
end;

-- L2 AND FILLS

ruleset e: entry_t do
  rule "L2 fill"
    mshr[e].valid & !(port_valid & port_line = mshr[e].line)
  ==>
  var x: line_t; own: boolean; writer: boolean;
  begin
    x := mshr[e].line;
    own := mshr[e].own;
    if other_own[x] then
      l2_data[x] := other_data[x];
      other_own[x] := false;
      undefine other_data[x];
    end;
    l1_state[x] := ((own | l1_state[x] = C_M) ? C_M : C_S);
    l1_data[x] := l2_data[x];
    undefine mshr[e];
    mshr[e].valid := false;

    -- Fill done wakes its waiters. An ownership fill holds the invalidation port until
    -- the waiting atomic or CSB head has tried once.
    for t: thread_t do
      writer := false;
      for i: slot_t do
        if thread[t].op[i].phase = P_MISS then
          if thread[t].op[i].entry = e then
            thread[t].op[i].phase := P_IDLE;
            undefine thread[t].op[i].entry;
            writer := writer | atomic(thread[t].op[i].kind);
          end;
        end;
      end;
      if thread[t].drain = D_MISS then
        if thread[t].drain_entry = e then
          thread[t].drain := D_READY;
          undefine thread[t].drain_entry;
          writer := true;
        end;
      end;
      if writer & own then
        thread[t].fill_hold := true;
        thread[t].fresh := true;
        thread[t].fresh_line := x;
      end;
    end;
    wake_quota();
  end;
end;

-- OTHER CORE

-- The L2 serves the other core's ownership request by an invalidation when the L1 holds the line.
rule "other core write"
  other_pc < other_count & !port_valid
==>
var x: line_t;
begin
  x := other_line[other_pc];
  if other_own[x] then
    other_write(x);
  elsif l1_state[x] = C_I then
    other_own[x] := true;
    other_data[x] := l2_data[x];
    other_write(x);
  else
    port_valid := true;
    port_line := x;
  end;
end;

ruleset x: line_t do
  rule "L1 eviction"
    evictions_left > 0 & l1_state[x] != C_I & ready() & !port_valid &
    !(exists e: entry_t do mshr[e].valid & mshr[e].line = x end)
  ==>
  begin
    evictions_left := evictions_left - 1;
    lose_line(x);
  end;
end;

rule "invalidation accepted"
  port_valid & ready()
==>
var x: line_t;
begin
  x := port_line;
  if other_line[other_pc] != x then error "invalidation nobody asked for"; end;
  lose_line(x);
  port_valid := false;
  undefine port_line;
  other_own[x] := true;
  other_data[x] := l2_data[x];
  other_write(x);
end;

rule "finished"
  done()
==>
begin
end;

-- PROPERTIES

invariant "single writer"
  forall x: line_t do !(other_own[x] & l1_state[x] != C_I) end;

invariant "every copy holds the latest value"
  forall x: line_t do
    (l1_state[x] != C_I -> l1_data[x] = memory(x, clock)) &
    (other_own[x] -> other_data[x] = memory(x, clock)) &
    ((l1_state[x] != C_M & !other_own[x]) -> l2_data[x] = memory(x, clock))
  end;

invariant "one atomic window at a time"
  !(any_window(0) & any_window(1));

invariant "ownership fill used before it is taken away"
  forall t: thread_t do !thread[t].fill_lost end;

invariant "every store written exactly once"
  done() -> forall t: thread_t do forall i: slot_t do
              (thread[t].op[i].kind = K_ST | thread[t].op[i].kind = K_AMO) -> !isundefined(thread[t].op[i].visible)
            end end;

liveness "every program completes"
  done();

cover "load forwarded from a committed store"
  exists t: thread_t do
    thread[t].op[1].kind = K_LD & thread[t].op[1].phase = P_DONE & thread[t].op[0].phase = P_BUFFER
  end;

cover "load waits for an MSHR within quota"
  exists t: thread_t do exists i: slot_t do thread[t].op[i].phase = P_QUOTA end end;

cover "invalidation waits on a fill hold"
  port_valid & (exists t: thread_t do thread[t].fill_hold end);
