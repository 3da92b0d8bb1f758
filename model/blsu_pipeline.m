const
  THREADS: 2;
  OPS: 3;                      -- ops per thread
  LINES: 2;
  WRITES: 8;                   -- cache writes kept in the history
  OTHER_WRITES: 2;             -- writes by the other core
  SCENARIOS: 7;

type
  thread_t: 0 .. THREADS - 1;
  slot_t: 0 .. OPS - 1;
  index_t: 0 .. OPS;           -- OPS means none
  line_t: 0 .. LINES - 1;
  value_t: 0 .. 8;             -- 0 initial, 1..3 thread 0, 4..6 thread 1, 7..8 other core
  time_t: 0 .. WRITES;
  input_t: 0 .. THREADS * OPS; -- op whose late operand arrives, last means none

  kind_t: enum { K_NONE, K_LD, K_ST };
  phase_t: enum {
    X_NONE,
    L_ADDR, L_READY, L_WAIT, L_P0, L_P1, L_P2, L_P3, L_DONE, L_COMMIT,
    S_ADDR, S_READY, S_S0, S_S1, S_S2, S_S3, S_DONE, S_COMMIT, S_CSB, S_WRITTEN
  };
  reason_t: enum { R_ADDRESS, R_DATA };
  entry_t: enum { E_OPEN, E_ISSUED, E_REFUSED };

  op_r: record
    kind: kind_t;
    line: line_t;
    late: boolean;             -- address operand arrives after dispatch
    late_data: boolean;
    member: boolean;           -- in the store set
    after: index_t;            -- address operand needs this load's result
    phase: phase_t;
    data: boolean;             -- store data present
    value: value_t;            -- load result
    source: index_t;           -- store forwarded from or waited on
    reason: reason_t;
    guard: index_t;            -- store named by the LFST
    opener: slot_t;            -- CSB entry, named by its first store
    entry: entry_t;            -- state of the entry this store opened
    visible: time_t;           -- history index of the write that carried the store
  end;

  state_r: record
    op: array [thread_t] of array [slot_t] of op_r;
    request: array [thread_t] of index_t;    -- presented last cycle, acted on now
    pending: array [thread_t] of index_t;    -- snoop request, presented next cycle
    floor: array [thread_t] of time_t;       -- perform point of the last committed load
    wait: array [thread_t] of 0 .. 3;        -- cycles a ready CSB head was refused the port
    turn: thread_t;
    other_left: 0 .. OTHER_WRITES;
    clock: time_t;
    history_line: array [1 .. WRITES] of line_t;
    history_value: array [1 .. WRITES] of value_t;
    program: 0 .. SCENARIOS - 1;
  end;

var
  st: state_r;

-- QUERIES

function store_value(t: thread_t; i: slot_t): value_t;
begin
  return 1 + 3 * t + i;
end;

function committed(t: thread_t; i: slot_t): boolean;
var p: phase_t;
begin
  p := st.op[t][i].phase;
  return p = X_NONE | p = L_COMMIT | p = S_COMMIT | p = S_CSB | p = S_WRITTEN;
end;

function oldest(t: thread_t): index_t;
begin
  for i: slot_t do
    if !committed(t, i) then return i; end;
  end;
  return OPS;
end;

function complete(t: thread_t; i: slot_t): boolean;
begin
  return st.op[t][i].phase = L_DONE | (st.op[t][i].phase = S_DONE & st.op[t][i].data);
end;

-- Address written into the SQ at S2 is seen from the next cycle.
function resolved(t: thread_t; j: slot_t): boolean;
var p: phase_t;
begin
  p := st.op[t][j].phase;
  return p = S_S3 | p = S_DONE | p = S_COMMIT | p = S_CSB | p = S_WRITTEN;
end;

function memory(x: line_t; at: time_t): value_t;
var v: value_t;
begin
  v := 0;
  for k: 1 .. WRITES do
    if k <= at then
      if st.history_line[k] = x then v := st.history_value[k]; end;
    end;
  end;
  return v;
end;

-- Value a load may return if it is performed after history index at.
function allowed(t: thread_t; i: slot_t; at: time_t): value_t;
var youngest: index_t;
begin
  youngest := OPS;
  for j: slot_t do
    if j < i & st.op[t][j].kind = K_ST then
      if st.op[t][j].line = st.op[t][i].line then youngest := j; end;
    end;
  end;
  if youngest < OPS then
    if isundefined(st.op[t][youngest].visible) then return store_value(t, youngest); end;
    if st.op[t][youngest].visible > at then return store_value(t, youngest); end;
  end;
  return memory(st.op[t][i].line, at);
end;

-- Youngest CSB entry of the thread, OPS if none.
function youngest_entry(t: thread_t): index_t;
var e: index_t;
begin
  e := OPS;
  for j: slot_t do
    if st.op[t][j].phase = S_CSB then e := st.op[t][j].opener; end;
  end;
  return e;
end;

-- Oldest entry, if it is ready to write. A write waits for the answer to the one before,
-- because a not-writable answer comes a cycle after the issue.
function head_entry(t: thread_t): index_t;
begin
  for j: slot_t do
    if st.op[t][j].phase = S_CSB then
      return (st.op[t][st.op[t][j].opener].entry = E_OPEN ? st.op[t][j].opener : OPS);
    end;
  end;
  return OPS;
end;

function entry_value(t: thread_t; e: slot_t): value_t;
var v: value_t;
begin
  for j: slot_t do
    if st.op[t][j].phase = S_CSB then
      if st.op[t][j].opener = e then v := store_value(t, j); end;
    end;
  end;
  return v;
end;

function done(): boolean;
begin
  return forall t: thread_t do
           forall i: slot_t do
             (st.op[t][i].phase = X_NONE | st.op[t][i].phase = L_COMMIT | st.op[t][i].phase = S_WRITTEN)
           end
           & st.request[t] = OPS & st.pending[t] = OPS
         end;
end;

-- DISPATCH

procedure dispatch(var s: state_r; t: thread_t; i: slot_t);
begin
  undefine s.op[t][i].value;
  undefine s.op[t][i].source;
  undefine s.op[t][i].reason;
  undefine s.op[t][i].guard;
  undefine s.op[t][i].opener;
  undefine s.op[t][i].entry;
  undefine s.op[t][i].data;
  switch s.op[t][i].kind
    case K_NONE:
      s.op[t][i].phase := X_NONE;
    case K_LD:
      s.op[t][i].phase := (s.op[t][i].late ? L_ADDR : L_READY);
      -- The LFST is read in program order at dispatch.
      if s.op[t][i].member then
        s.op[t][i].guard := OPS;
        for j: slot_t do
          if j < i & s.op[t][j].kind = K_ST & s.op[t][j].member then s.op[t][i].guard := j; end;
        end;
      end;
    case K_ST:
      s.op[t][i].phase := (s.op[t][i].late ? S_ADDR : S_READY);
      s.op[t][i].data := !s.op[t][i].late_data;
  end;
end;

procedure set_op(var s: state_r; t: thread_t; i: slot_t; k: kind_t; x: line_t; late: boolean;
                 late_data: boolean; member: boolean; after: index_t);
begin
  s.op[t][i].kind := k;
  if k = K_NONE then
    undefine s.op[t][i].line;
    undefine s.op[t][i].late;
    undefine s.op[t][i].late_data;
    undefine s.op[t][i].member;
    undefine s.op[t][i].after;
  else
    s.op[t][i].line := x;
    s.op[t][i].late := late;
    s.op[t][i].late_data := late_data;
    s.op[t][i].member := member;
    s.op[t][i].after := after;
  end;
  undefine s.op[t][i].visible;
  dispatch(s, t, i);
end;

procedure program(var s: state_r; t: thread_t; p: 0 .. 7);
begin
  switch p
    case 0:
      set_op(s, t, 0, K_NONE, 0, false, false, false, OPS);
      set_op(s, t, 1, K_NONE, 0, false, false, false, OPS);
      set_op(s, t, 2, K_NONE, 0, false, false, false, OPS);
    case 1:   -- late store address, younger loads
      set_op(s, t, 0, K_ST, 0, true, false, false, OPS);
      set_op(s, t, 1, K_LD, 0, false, false, false, OPS);
      set_op(s, t, 2, K_LD, 1, false, false, false, OPS);
    case 2:   -- loads that execute out of order
      set_op(s, t, 0, K_LD, 1, true, false, false, OPS);
      set_op(s, t, 1, K_LD, 0, false, false, false, OPS);
      set_op(s, t, 2, K_NONE, 0, false, false, false, OPS);
    case 3:   -- late store data, coalescing and a forwarding wait
      set_op(s, t, 0, K_ST, 0, false, true, false, OPS);
      set_op(s, t, 1, K_ST, 0, false, false, false, OPS);
      set_op(s, t, 2, K_LD, 0, false, false, false, OPS);
    case 4:   -- three writes
      set_op(s, t, 0, K_ST, 0, false, false, false, OPS);
      set_op(s, t, 1, K_ST, 1, false, false, false, OPS);
      set_op(s, t, 2, K_ST, 0, false, false, false, OPS);
    case 5:   -- store set of a pointer-chasing loop
      set_op(s, t, 0, K_ST, 0, true, false, true, OPS);
      set_op(s, t, 1, K_LD, 0, true, false, true, OPS);
      set_op(s, t, 2, K_ST, 0, true, false, true, 1);
    case 6:   -- same-address loads
      set_op(s, t, 0, K_LD, 0, true, false, false, OPS);
      set_op(s, t, 1, K_LD, 0, false, false, false, OPS);
      set_op(s, t, 2, K_NONE, 0, false, false, false, OPS);
    case 7:   -- two writes
      set_op(s, t, 0, K_ST, 0, false, false, false, OPS);
      set_op(s, t, 1, K_ST, 1, false, false, false, OPS);
      set_op(s, t, 2, K_NONE, 0, false, false, false, OPS);
  end;
end;

function first(n: 0 .. SCENARIOS - 1): 0 .. 7;
begin
  switch n
    case 0, 1: return 1;
    case 2: return 2;
    case 3: return 3;
    case 4: return 5;
    case 5: return 6;
    case 6: return 4;
  end;
end;

function second(n: 0 .. SCENARIOS - 1): 0 .. 7;
begin
  switch n
    case 0, 2, 5: return 7;
    case 1: return 2;
    case 3: return 6;
    case 4: return 0;
    case 6: return 3;
  end;
end;

procedure reset(var s: state_r; n: 0 .. SCENARIOS - 1);
begin
  s.program := n;
  program(s, 0, first(n));
  program(s, 1, second(n));
  for t: thread_t do
    s.request[t] := OPS;
    s.pending[t] := OPS;
    s.floor[t] := 0;
    s.wait[t] := 0;
  end;
  s.turn := 0;
  s.other_left := OTHER_WRITES;
  s.clock := 0;
  for k: 1 .. WRITES do
    undefine s.history_line[k];
    undefine s.history_value[k];
  end;
end;

ruleset n: 0 .. SCENARIOS - 1 do
  startstate "programs"
  begin
    reset(st, n);
  end;
end;

-- ONE CYCLE

procedure snoop(var n: state_r; u: thread_t; x: line_t; var mark: index_t;
                committing: array [slot_t] of boolean);
var o: index_t;
begin
  o := oldest(u);
  for i: slot_t do
    if st.op[u][i].kind = K_LD & i != o then
      if st.op[u][i].line = x then
        if st.op[u][i].phase = L_P2 | st.op[u][i].phase = L_P3 then
          cover "snoop cancels a load in P2 or P3" true;
          n.op[u][i].phase := L_READY;
          undefine n.op[u][i].value;
          undefine n.op[u][i].source;
          undefine n.op[u][i].reason;
        elsif st.op[u][i].phase = L_DONE & !committing[i] & i < mark then
          mark := i;
        end;
      end;
    end;
  end;
end;

ruleset other: 0 .. LINES; arrive: input_t; stall: 0 .. 3 do
  rule "cycle"
    !done() & (other = LINES | st.other_left > 0) &
    (arrive = THREADS * OPS |
     st.op[arrive / OPS][arrive % OPS].phase = L_ADDR |
     st.op[arrive / OPS][arrive % OPS].phase = S_ADDR |
     (st.op[arrive / OPS][arrive % OPS].kind = K_ST & st.op[arrive / OPS][arrive % OPS].data = false))
  ==>
  var
    n: state_r;
    flush: array [thread_t] of index_t;
    committing: array [thread_t] of array [slot_t] of boolean;
    violation: array [thread_t] of index_t;
    mark: array [thread_t] of index_t;
    grant: 0 .. THREADS;
    granted: index_t;
    refused: boolean;
    count: 0 .. 2;
    i: index_t;
    e: index_t;
    found: boolean;
    y: index_t;
    x: line_t;
    picked: index_t;
    pick_thread: thread_t;
  begin
    n := st;

    -- ROB
    for t: thread_t do
      flush[t] := OPS;
      for j: slot_t do committing[t][j] := false; end;
      if st.request[t] < OPS then
        if !committed(t, st.request[t]) then flush[t] := st.request[t]; end;
      end;
      count := 0;
      i := oldest(t);
      while (stall & (1 << t)) = 0 & count < 2 & i < OPS do
        if i < flush[t] & complete(t, i) then
          committing[t][i] := true;
          if st.op[t][i].kind = K_LD then
            found := false;
            for k: 0 .. WRITES do
              if !found & k >= n.floor[t] & k <= st.clock then
                if allowed(t, i, k) = st.op[t][i].value then
                  found := true;
                  n.floor[t] := k;
                end;
              end;
            end;
            assert "load value not allowed by the memory order" found;
            if st.pending[t] <= i then cover "load committed in the cycle after a notice" true; end;
            n.op[t][i].phase := L_COMMIT;
          else
            n.op[t][i].phase := S_COMMIT;
          end;
          count := count + 1;
          i := i + 1;
          while i < OPS & st.op[t][i].kind = K_NONE do i := i + 1; end;
        else
          i := OPS;
        end;
      end;
    end;

    -- WRITE PORT
    grant := THREADS;
    for t: thread_t do
      if head_entry(t) < OPS & (grant = THREADS | t = st.turn) then grant := t; end;
    end;
    refused := false;
    if grant < THREADS then
      granted := head_entry(grant);
      x := st.op[grant][granted].line;
      -- A write in the cycle of an invalidation of its line is answered not writable.
      if other = x then
        refused := true;
        n.op[grant][granted].entry := E_REFUSED;
        cover "write answered not writable" true;
      else
        n.clock := st.clock + 1;
        n.history_line[n.clock] := x;
        n.history_value[n.clock] := entry_value(grant, granted);
        for j: slot_t do
          if st.op[grant][j].kind = K_ST then
            if st.op[grant][j].phase = S_CSB & st.op[grant][j].opener = granted then
              assert "store written twice" isundefined(st.op[grant][j].visible);
              n.op[grant][j].visible := n.clock;
            elsif j < granted then
              assert "store order" !isundefined(st.op[grant][j].visible);
            end;
          end;
        end;
        n.op[grant][granted].entry := E_ISSUED;
      end;
      n.turn := 1 - grant;
    end;
    for t: thread_t do
      if head_entry(t) < OPS & t != grant then
        n.wait[t] := (st.wait[t] < 3 ? st.wait[t] + 1 : 3);
      else
        n.wait[t] := 0;
      end;
    end;

    -- Answer to last cycle's write. Done retires the entry, not writable reopens it.
    for t: thread_t do
      for j: slot_t do
        if st.op[t][j].phase = S_CSB then
          if st.op[t][st.op[t][j].opener].entry = E_ISSUED then
            n.op[t][j].phase := S_WRITTEN;
            undefine n.op[t][j].opener;
            undefine n.op[t][j].entry;
          elsif j = st.op[t][j].opener & st.op[t][j].entry = E_REFUSED then
            n.op[t][j].entry := E_OPEN;
          end;
        end;
      end;
    end;

    -- OTHER CORE
    if other < LINES then
      assert "two writers of one line in a cycle" !(grant < THREADS & !refused & x = other);
      n.other_left := st.other_left - 1;
      n.clock := n.clock + 1;
      n.history_line[n.clock] := other;
      n.history_value[n.clock] := 7 + OTHER_WRITES - st.other_left;
    end;

    -- SQ TO CSB
    for t: thread_t do
      i := OPS;
      for j: slot_t do
        if i = OPS & st.op[t][j].phase = S_COMMIT then i := j; end;
      end;
      if i < OPS then
        n.op[t][i].phase := S_CSB;
        e := youngest_entry(t);
        found := false;
        if e < OPS then
          if st.op[t][e].line = st.op[t][i].line & st.op[t][e].entry = E_OPEN &
             !(grant = t & granted = e) then
            found := true;
          end;
        end;
        if found then
          n.op[t][i].opener := e;
        else
          n.op[t][i].opener := i;
          n.op[t][i].entry := E_OPEN;
        end;
      end;
    end;

    -- STORE-ADDRESS PIPE
    for t: thread_t do
      violation[t] := OPS;
      for j: slot_t do
        switch st.op[t][j].phase
          case S_S3:
            -- Violation search over executed loads and loads in P2 or P3.
            for k: slot_t do
              if k > j & st.op[t][k].kind = K_LD & violation[t] = OPS then
                if st.op[t][k].line = st.op[t][j].line &
                   (st.op[t][k].phase = L_P2 | st.op[t][k].phase = L_P3 | st.op[t][k].phase = L_DONE) then
                  if st.op[t][k].phase = L_P2 then
                    violation[t] := k;
                  elsif st.op[t][k].source = OPS | st.op[t][k].source < j then
                    violation[t] := k;
                  end;
                end;
              end;
            end;
            n.op[t][j].phase := S_DONE;
          case S_S2: n.op[t][j].phase := S_S3;
          case S_S1: n.op[t][j].phase := S_S2;
          case S_S0: n.op[t][j].phase := S_S1;
        end;
      end;
    end;
    picked := OPS;
    for j: slot_t do
      for t: thread_t do
        if picked = OPS & st.op[t][j].phase = S_READY then
          picked := j;
          pick_thread := t;
        end;
      end;
    end;
    if picked < OPS then n.op[pick_thread][picked].phase := S_S0; end;

    -- LOAD PIPE
    for t: thread_t do
      for j: slot_t do
        switch st.op[t][j].phase
          case L_P3:
            n.op[t][j].phase := L_DONE;
            if !isundefined(st.op[t][j].reason) then n.op[t][j].phase := L_WAIT; end;
          case L_P2:
            -- SQ first, then the CSB, then the cache read from before this cycle's writes.
            y := OPS;
            for k: slot_t do
              if k < j & st.op[t][k].kind = K_ST & st.op[t][k].line = st.op[t][j].line then
                if st.op[t][k].phase = S_S3 | st.op[t][k].phase = S_DONE | st.op[t][k].phase = S_COMMIT then
                  y := k;
                end;
              end;
            end;
            n.op[t][j].phase := L_P3;
            if y < OPS then
              n.op[t][j].source := y;
              if st.op[t][y].data then
                n.op[t][j].value := store_value(t, y);
              else
                n.op[t][j].reason := R_DATA;
              end;
            else
              n.op[t][j].source := OPS;
              e := OPS;
              for k: slot_t do
                if st.op[t][k].phase = S_CSB & st.op[t][k].line = st.op[t][j].line then
                  e := st.op[t][k].opener;
                end;
              end;
              if e < OPS then
                n.op[t][j].value := entry_value(t, e);
              else
                n.op[t][j].value := memory(st.op[t][j].line, st.clock);
              end;
            end;
          case L_P1:
            n.op[t][j].phase := L_P2;
            if !isundefined(st.op[t][j].guard) then
              if st.op[t][j].guard < OPS then
                if !resolved(t, st.op[t][j].guard) then
                  n.op[t][j].phase := L_WAIT;
                  n.op[t][j].reason := R_ADDRESS;
                end;
              end;
            end;
          case L_P0:
            n.op[t][j].phase := L_P1;
          case L_WAIT:
            if st.op[t][j].reason = R_ADDRESS then
              if resolved(t, st.op[t][j].guard) then n.op[t][j].phase := L_READY; end;
            elsif st.op[t][st.op[t][j].source].data then
              n.op[t][j].phase := L_READY;
            end;
            if n.op[t][j].phase = L_READY then
              undefine n.op[t][j].reason;
              undefine n.op[t][j].source;
            end;
        end;
      end;
    end;
    -- Pipe 1 takes the oldest ready load of the other bank.
    picked := OPS;
    for j: slot_t do
      for t: thread_t do
        if st.op[t][j].phase = L_READY then
          if picked = OPS then
            picked := j;
            pick_thread := t;
            n.op[t][j].phase := L_P0;
          elsif st.op[t][j].line != st.op[pick_thread][picked].line &
                !(exists u: thread_t do exists k: slot_t do
                    n.op[u][k].phase = L_P0 & st.op[u][k].phase = L_READY & (u != pick_thread | k != picked)
                  end end) then
            n.op[t][j].phase := L_P0;
            cover "two loads picked in one cycle" true;
          end;
        end;
      end;
    end;

    -- LATE OPERANDS
    if arrive < THREADS * OPS then
      i := arrive % OPS;
      pick_thread := arrive / OPS;
      switch st.op[pick_thread][i].phase
        case L_ADDR:
          n.op[pick_thread][i].phase := L_READY;
        case S_ADDR:
          y := st.op[pick_thread][i].after;
          if y = OPS then
            n.op[pick_thread][i].phase := S_READY;
          elsif st.op[pick_thread][y].phase = L_DONE | st.op[pick_thread][y].phase = L_COMMIT then
            n.op[pick_thread][i].phase := S_READY;
          end;
      else
        n.op[pick_thread][i].data := true;
      end;
    end;

    -- SNOOP
    for t: thread_t do mark[t] := OPS; end;
    if other < LINES then
      for t: thread_t do snoop(n, t, other, mark[t], committing[t]); end;
    end;
    if grant < THREADS & !refused then
      snoop(n, 1 - grant, x, mark[1 - grant], committing[1 - grant]);
    end;

    -- REPLAY REQUESTS AND FLUSH
    for t: thread_t do
      i := violation[t];
      if st.pending[t] < i then i := st.pending[t]; end;
      n.request[t] := (i < flush[t] ? i : OPS);
      n.pending[t] := (mark[t] < flush[t] ? mark[t] : OPS);
      for j: slot_t do
        if j >= flush[t] & !committed(t, j) then dispatch(n, t, j); end;
      end;
    end;

    st := n;
  end;
end;

rule "restart"
  done()
==>
begin
  reset(st, st.program);
end;

-- PROPERTIES

invariant "write port grants a ready thread within two cycles"
  forall t: thread_t do st.wait[t] <= 2 end;

invariant "every committed store written exactly once"
  done() -> forall t: thread_t do
                forall i: slot_t do
                  st.op[t][i].kind = K_ST -> !isundefined(st.op[t][i].visible)
                end
              end;

liveness "every program completes"
  done();

cover "coalesced store"
  exists t: thread_t do st.op[t][1].phase = S_CSB & st.op[t][1].opener = 0 end;

cover "violation replay"
  exists t: thread_t do st.request[t] < OPS end;

cover "load waits on its store set"
  exists t: thread_t do exists i: slot_t do
    st.op[t][i].phase = L_WAIT & st.op[t][i].reason = R_ADDRESS
  end end;
