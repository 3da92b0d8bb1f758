// SNOOP MONITOR
// Loads of one thread on the line of a notice taken, or of a write of the
// other thread answered done, in one cycle.
class snoop_mark;
  longint cycle;
  int thread;
  longint unsigned line;
  string what;
  bit head_valid;
  rob_id_t head;  // ROB head as presented, before the cycle's commits
  tb_flight loads[$];  // written back before the cycle and not committed, oldest first

  function bit exempt(tb_flight flight);
    return head_valid && flight.rob_id == head;
  endfunction
endclass

typedef struct {
  longint  cycle;
  int      thread;
  rob_id_t rob_id;
} snoop_request_t;

snoop_mark snoop_marks[$];
snoop_request_t snoop_log[$];
snoop_request_t violation_log[$];
int snoop_requests[NumThreads];
int snoop_inval_seen;
int snoop_write_seen;

function automatic string snoop_line_text(longint unsigned line);
  return $sformatf("line %h", line << LineOffW);
endfunction

function automatic bit flight_on_line(tb_flight flight, longint unsigned line);
  return flight.op.op == OpLoad && flight.done_cycle >= 0 && flight.cause == ExcNone &&
      line_pa(flight.thread, flight.op.va) == line;
endfunction

function automatic bit same_or_older(rob_id_t first, rob_id_t second);
  return first == second || rob_older(first, second);
endfunction

// A value read before the line was taken must never reach the writeback port
// in the notice cycle or the next one, except at the ROB head, which keeps it.
function automatic void snoop_writeback_check(snoop_mark mark);
  foreach (env.core.threads[mark.thread].rob[position]) begin
    tb_flight flight;
    flight = env.core.threads[mark.thread].rob[position];
    if (flight_on_line(flight, mark.line) && flight.done_cycle == cycle && mark.exempt(flight)) begin
      flight.snoop_kept = 1;
    end else if (flight_on_line(flight, mark.line) && flight.done_cycle == cycle) begin
      fail($sformatf("%0s written back in cycle %0d with a value read before the %0s of its %0s in cycle %0d",
                     flight.text(), cycle, mark.what, snoop_line_text(mark.line), mark.cycle));
    end
  end
endfunction

function automatic void snoop_mark_loads(int thread, longint unsigned line, string what);
  snoop_mark mark;
  tb_thread th;
  th = env.core.threads[thread];
  mark = new();
  mark.cycle = cycle;
  mark.thread = thread;
  mark.line = line;
  mark.what = what;
  mark.head_valid = env.core.rob_head_valid[thread];
  mark.head = env.core.rob_head[thread];
  foreach (th.rob[position]) begin
    tb_flight flight;
    flight = th.rob[position];
    if (!flight_on_line(flight, line) || flight.done_cycle >= cycle) continue;
    mark.loads.push_back(flight);
    if (mark.exempt(flight)) flight.snoop_kept = 1;
  end
  snoop_writeback_check(mark);
  snoop_marks.push_back(mark);
endfunction

function automatic tb_flight find_flight(int thread, rob_id_t rob_id);
  for (int index = env.core.flights.size() - 1; index >= 0; index--) begin
    if (env.core.flights[index].thread == thread && env.core.flights[index].rob_id == rob_id) begin
      return env.core.flights[index];
    end
  end
  return null;
endfunction

// The replay request of the cycle after a mark: it must name the oldest load
// that the mark left to replay (or an older op), and a snoop request must name
// a load marked in the cycle before that is neither committed nor exempt.
function automatic void snoop_request_check(int thread);
  tb_flight due;
  tb_flight named;
  snoop_mark named_mark;
  bit valid;
  replay_req_t request;
  valid = replay_valid_o[thread];
  request = replay_o[thread];
  due = null;
  named = null;
  named_mark = null;
  foreach (snoop_marks[index]) begin
    snoop_mark mark;
    mark = snoop_marks[index];
    if (mark.thread != thread || mark.cycle != cycle - 1) continue;
    snoop_writeback_check(mark);
    foreach (mark.loads[position]) begin
      tb_flight flight;
      flight = mark.loads[position];
      if (valid && flight.rob_id == request.rob_id && !(flight.killed && flight.kill_cycle < cycle)) begin
        named = flight;
        named_mark = mark;
      end
      if (flight.killed || flight.commit_cycle >= 0 || mark.exempt(flight)) continue;
      if (due == null || rob_older(flight.rob_id, due.rob_id)) due = flight;
    end
  end

  if (valid && request.reason == ReplayViolation) violation_log.push_back('{cycle, thread, request.rob_id});
  if (valid && request.reason == ReplaySnoop) begin
    snoop_requests[thread]++;
    snoop_log.push_back('{cycle, thread, request.rob_id});
    if (named == null) begin
      tb_flight other;
      other = find_flight(thread, request.rob_id);
      fail($sformatf("thread %0d snoop replay in cycle %0d names ROB %h (%0s), which no notice or write of cycle %0d left to replay",
                     thread, cycle, request.rob_id,
                     other == null ? "no op" : $sformatf("%0s, written back in %0d, committed in %0d",
                                                         other.text(), other.done_cycle, other.commit_cycle),
                     cycle - 1));
    end else if (named.commit_cycle >= 0) begin
      fail($sformatf("snoop replay in cycle %0d names %0s, committed in cycle %0d, the cycle after the %0s",
                     cycle, named.text(), named.commit_cycle, named_mark.what));
    end else if (named_mark.exempt(named)) begin
      fail($sformatf("snoop replay in cycle %0d names %0s, the ROB head of its thread in cycle %0d",
                     cycle, named.text(), named_mark.cycle));
    end
  end

  if (due != null && !(valid && same_or_older(request.rob_id, due.rob_id))) begin
    fail($sformatf("%0s, written back in cycle %0d on %0s, was not named by a replay request in cycle %0d after the snoop of cycle %0d (%0s)",
                   due.text(), due.done_cycle, snoop_line_text(line_pa(thread, due.op.va)), cycle, cycle - 1,
                   valid ? $sformatf("request for ROB %h", request.rob_id) : "no request"));
  end
endfunction

function automatic void snoop_step();
  while (snoop_inval_seen < env.l1.inval_log.size()) begin
    tb_inval_log_t entry;
    entry = env.l1.inval_log[snoop_inval_seen];
    snoop_inval_seen++;
    for (int thread = 0; thread < NumThreads; thread++) begin
      snoop_mark_loads(thread, entry.line, entry.kind == InvalEvict ? "eviction" : "L2 invalidation");
    end
  end

  // a write takes effect in the cycle of its done answer
  while (snoop_write_seen < env.l1.write_log.size() && env.l1.write_log[snoop_write_seen].cycle < cycle) begin
    tb_write_log_t entry;
    entry = env.l1.write_log[snoop_write_seen];
    snoop_write_seen++;
    if (entry.done) begin
      snoop_mark_loads(1 - int'(entry.thread), entry.line, $sformatf("thread %0d write", entry.thread));
    end
  end

  for (int thread = 0; thread < NumThreads; thread++) snoop_request_check(thread);
  while (snoop_marks.size() > 0 && snoop_marks[0].cycle < cycle - 1) void'(snoop_marks.pop_front());
endfunction

task automatic snoop_monitor();
  forever begin
    @(cycle_done);
    if (!env.in_reset) snoop_step();
  end
endtask

// HELPERS
localparam int StormBound = 150;  // most cycles between two commits under the storm

// Commits of a thread start in the cycle that lies ahead by the given count.
task automatic enable_commit(int thread, int ahead);
  fork
    begin
      automatic int wait_count = ahead - 1;
      automatic int target = thread;
      wait_cycles(wait_count);
      env.core.threads[target].commit_enable = 1;
    end
  join_none
endtask

function automatic void snoop_setup();
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 10;
  knobs.fill_max = 10;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  env.l1.keep_read_log = 1;
endfunction

task automatic snoop_start();
  start();
  fork
    snoop_monitor();
  join_none
endtask

// With exact set, counter 0x50 must equal the snoop requests seen.
task automatic snoop_finish(bit exact);
  longint unsigned value;
  finish_checks();
  for (int thread = 0; thread < NumThreads; thread++) begin
    read_counter(thread, 'h50, value);
    note($sformatf("thread %0d: %0d snoop replay requests, counter 0x50 reads %0d", thread,
                   snoop_requests[thread], value[31:0]));
    if (exact && value[31:0] != 32'(snoop_requests[thread])) begin
      fail($sformatf("thread %0d snoop replay counter %0d, %0d snoop replay requests presented", thread,
                     value[31:0], snoop_requests[thread]));
    end
  end
  note($sformatf("%0d notices taken, %0d writes of another hart", env.l1.invalidations,
                 env.l1.remote_writes));
  pass();
endtask

function automatic longint unsigned fresh_value(longint unsigned pa);
  longint unsigned value;
  do value = rng.next(); while (value == env.memory.get_dword(pa));
  return value;
endfunction

// A notice for a present line from cycle due, waited for until taken. With
// write set, another hart writes a new value to the word at pa behind it.
task automatic take_notice(longint unsigned line, inval_kind_e kind, bit write, longint unsigned pa,
                           longint due, output longint taken, output longint unsigned value,
                           input int limit = 40);
  tb_notice_t notice;
  int seen;
  int waited;
  if (env.l1.line_state(line) == LineAbsent) fail($sformatf("notice for %0s, which is absent", snoop_line_text(line)));
  notice.due = due;
  notice.line = line;
  notice.kind = kind;
  notice.write = write;
  notice.pa = pa;
  notice.value = write ? fresh_value(pa) : 0;
  value = notice.value;
  seen = env.l1.inval_log.size();
  env.l1.directed.push_back(notice);
  taken = -1;
  waited = 0;
  while (taken < 0) begin
    @(cycle_done);
    for (int index = seen; index < env.l1.inval_log.size(); index++) begin
      if (env.l1.inval_log[index].line == line) taken = env.l1.inval_log[index].cycle;
    end
    if (++waited > limit) fail($sformatf("notice for %0s not taken within %0d cycles", snoop_line_text(line), limit));
  end
endtask

task automatic wait_done(int thread, int first, int last, int limit, string what);
  int waited;
  bit all_done;
  waited = 0;
  do begin
    all_done = 1;
    for (int index = first; index <= last; index++) begin
      if (!env.core.threads[thread].incarnation.exists(index) ||
          env.core.threads[thread].incarnation[index].done_cycle < 0) all_done = 0;
    end
    if (!all_done) begin
      @(cycle_done);
      if (++waited > limit) fail($sformatf("%0s: thread %0d ops %0d to %0d not done after %0d cycles", what, thread,
                                           first, last, limit));
    end
  end while (!all_done);
endtask

function automatic int requests_in(int thread, longint at);
  int count;
  count = 0;
  foreach (snoop_log[index]) if (snoop_log[index].thread == thread && snoop_log[index].cycle == at) count++;
  return count;
endfunction

// Exactly one snoop request in cycle at, naming the given op.
function automatic void expect_named(tb_flight flight, longint at);
  bit found;
  found = 0;
  foreach (snoop_log[index]) begin
    if (snoop_log[index].thread == flight.thread && snoop_log[index].cycle == at) begin
      if (snoop_log[index].rob_id != flight.rob_id || found) begin
        fail($sformatf("snoop replay in cycle %0d names ROB %h, %0s expected", at, snoop_log[index].rob_id,
                       flight.text()));
      end
      found = 1;
    end
  end
  if (!found) fail($sformatf("no snoop replay in cycle %0d naming %0s", at, flight.text()));
endfunction

function automatic longint first_read(longint unsigned pa, longint after);
  foreach (env.l1.read_log[index]) begin
    if (env.l1.read_log[index].pa == pa && env.l1.read_log[index].cycle >= after) return env.l1.read_log[index].cycle;
  end
  return -1;
endfunction

// TESTS
// Two loads of one word, the younger executed first, with another hart's
// write and its invalidation between them. The younger is replayed, so both
// return the new value and the pair never reads new then old.
task automatic test_snoop_corr();
  snoop_setup();
  snoop_start();
  for (int round = 0; round < 12; round++) begin
    longint unsigned va;
    longint unsigned pa;
    longint unsigned old_value;
    longint unsigned new_value;
    int first;
    longint taken;
    tb_flight older;
    tb_flight younger;
    va = env.normal_pages[0][round % 2] + longint'(round * 5) * LineBytes + longint'(rng.range(0, 7) * 8);
    pa = env.translate(0, va);
    old_value = env.memory.get_dword(pa);
    first = program_size(0);
    env.add(0, with_hold(with_operands(env.load(va, SizeDouble), 1000, 0), HoldOlderIdle, 0));
    env.add(0, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));

    wait_done(0, first + 1, first + 1, 100, "younger load");
    younger = flight_of(0, first + 1);
    wait_cycles(round % 3);
    take_notice(pa >> LineOffW, InvalL2, 1, pa, cycle + 1, taken, new_value);
    wait_cycles(1 + round % 4);
    release_operands(0, first, first);
    wait_thread_idle(0, 500, $sformatf("round %0d", round));

    expect_named(younger, taken + 1);
    older = flight_of(0, first);
    if (older.value == new_value && flight_of(0, first + 1).value == old_value) begin
      fail($sformatf("round %0d: %0s read the new value %h and the younger %0s the old %h", round, older.text(),
                     new_value, younger.text(), old_value));
    end
    if (older.value != new_value || flight_of(0, first + 1).value != new_value) begin
      fail($sformatf("round %0d: loads after the write of cycle %0d read %h and %h, new value %h", round, taken,
                     older.value, flight_of(0, first + 1).value, new_value));
    end
  end
  snoop_finish(1);
endtask

// Eviction notices for lines with executed loads that wait to commit. Every
// load but the oldest uncommitted op is replayed.
task automatic test_snoop_evict();
  longint unsigned written_value;
  snoop_setup();
  snoop_start();
  for (int round = 0; round < 12; round++) begin
    int thread;
    bit head_on_line;
    longint unsigned line_va;
    int first;
    int head;
    longint taken;
    tb_flight expected;
    thread = round % 2;
    head_on_line = round % 4 < 2;
    line_va = env.normal_pages[thread][0] + longint'((round * 7) % LinesPerPage) * LineBytes;
    env.core.threads[thread].commit_enable = 0;
    head = program_size(thread);
    if (!head_on_line) begin
      env.add(thread, with_hold(env.load(env.normal_pages[thread][1] + longint'(round * 8), SizeDouble),
                                HoldOlderIdle, 0));
    end
    first = program_size(thread);
    for (int index = 0; index < 4; index++) begin
      mem_size_e size;
      tb_op_t op;
      size = mem_size_e'(rng.range(0, 3));
      op = env.load(line_va + longint'(rng.range(0, LineBytes / size_bytes(size) - 1) * size_bytes(size)), size,
                    1'(rng.range(0, 1)));
      if (head_on_line && index == 0) op = with_hold(op, HoldOlderIdle, 0);
      env.add(thread, op);
    end

    wait_done(thread, head, first + 3, 200, $sformatf("round %0d", round));
    wait_cycles(rng.range(0, 3));
    expected = flight_of(thread, head_on_line ? first + 1 : first);
    take_notice(line_pa(thread, line_va), InvalEvict, 0, 0, cycle + 1, taken, written_value);
    wait_cycles(3);
    expect_named(expected, taken + 1);
    env.core.threads[thread].commit_enable = 1;
    wait_thread_idle(thread, 500, $sformatf("round %0d", round));
  end
  snoop_finish(1);
endtask

// Thread 1 stores to a line of a page both threads map, while thread 0 holds
// executed loads of the line uncommitted. The write answered done marks them.
// In odd rounds thread 0 loads the stored word twice, the younger load first.
task automatic test_snoop_csb_write();
  longint unsigned shared_va;
  longint unsigned shared_pa;
  snoop_setup();
  shared_pa = env.translate(1, env.normal_pages[1][0]);
  shared_va = 64'h6000_0000;
  env.share_page(0, shared_va, shared_pa);
  env.tlb.spaces[0].prefill();
  snoop_start();
  for (int round = 0; round < 12; round++) begin
    bit same_word;
    bit head_on_line;
    int stored_word;
    longint unsigned offset;
    longint unsigned store_pa;
    longint unsigned old_value;
    longint unsigned new_value;
    int head;
    int first;
    int store_index;
    longint written;
    tb_flight store;
    tb_flight expected;
    same_word = round % 2;
    head_on_line = round % 4 < 2;
    offset = longint'((round * 5) % LinesPerPage) * LineBytes;
    stored_word = rng.range(0, 7);
    store_pa = shared_pa + offset + longint'(stored_word * 8);
    old_value = env.memory.get_dword(store_pa);
    new_value = fresh_value(store_pa);
    if (same_word) env.core.unchecked_words[store_pa >> WordOffW] = 1;

    // thread 0 loads, held before commit
    env.core.threads[0].commit_enable = 0;
    head = program_size(0);
    if (!head_on_line) env.add(0, with_hold(env.load(env.normal_pages[0][1] + longint'(round * 8), SizeDouble),
                                            HoldOlderIdle, 0));
    first = program_size(0);
    if (same_word) begin
      env.add(0, with_hold(with_operands(env.load(shared_va + offset + longint'(stored_word * 8), SizeDouble),
                                         1000, 0), head_on_line ? HoldOlderIdle : HoldNone, 0));
      env.add(0, with_operands(env.load(shared_va + offset + longint'(stored_word * 8), SizeDouble),
                               OperandWithDispatch, 0));
    end else begin
      for (int index = 0; index < 3; index++) begin
        tb_op_t op;
        op = env.load(shared_va + offset + longint'(((stored_word + 1 + index * 2) % 8) * 8), SizeDouble);
        if (head_on_line && index == 0) op = with_hold(op, HoldOlderIdle, 0);
        env.add(0, op);
      end
    end
    wait_done(0, same_word ? first + 1 : head, first + (same_word ? 1 : 2), 200, $sformatf("round %0d", round));
    expected = flight_of(0, same_word || head_on_line ? first + 1 : first);

    // thread 1 store, then its line write
    store_index = program_size(1);
    env.add(1, env.store(env.normal_pages[1][0] + offset + longint'(stored_word * 8), SizeDouble, new_value));
    wait_thread_idle(1, 300, $sformatf("round %0d store", round));
    store = flight_of(1, store_index);
    written = -1;
    while (written < 0) begin
      foreach (env.l1.write_log[index]) begin
        if (env.l1.write_log[index].thread == 1 && env.l1.write_log[index].done &&
            env.l1.write_log[index].line == (store_pa >> LineOffW) &&
            env.l1.write_log[index].cycle > store.commit_cycle) written = env.l1.write_log[index].cycle;
      end
      if (written < 0) @(cycle_done);
      if (cycle > store.commit_cycle + 100) fail($sformatf("round %0d: %0s never written", round, store.text()));
    end
    wait_cycles(3);

    // the oldest load left to replay is named in the cycle after the done answer
    expect_named(expected, written + 2);
    if (same_word) release_operands(0, first, first);
    env.core.threads[0].commit_enable = 1;
    wait_thread_idle(0, 500, $sformatf("round %0d", round));
    if (same_word) begin
      longint unsigned older;
      longint unsigned younger;
      older = flight_of(0, first).value;
      younger = flight_of(0, first + 1).value;
      if (older == new_value && younger == old_value) begin
        fail($sformatf("round %0d: thread 0 read thread 1's store %h and then the older value %h", round,
                       new_value, old_value));
      end
      if (younger != new_value) begin
        fail($sformatf("round %0d: younger load returned %h after thread 1's write of %h", round, younger,
                       new_value));
      end
    end
  end
  snoop_finish(1);
endtask

// One load released at a chosen cycle, with another hart's write to its word
// taken 0 to 7 cycles later, an older load on another line at the head. Then
// a load committing in the notice cycle or the next, and the oldest load.
task automatic test_snoop_stages();
  longint unsigned written_value;
  int rows[string];
  int shifts[4];
  snoop_setup();
  snoop_start();
  env.core.threads[0].commit_enable = 0;
  for (int round = 0; round < 16; round++) begin
    int offset;
    longint unsigned va;
    longint unsigned pa;
    longint unsigned new_value;
    longint base;
    longint taken;
    longint read;
    int head;
    tb_flight load;
    string row;
    offset = round % 8;
    va = env.normal_pages[0][0] + longint'(round * 3) * LineBytes + longint'(rng.range(0, 7) * 8);
    pa = env.translate(0, va);
    head = program_size(0);
    env.add(0, with_hold(env.load(env.normal_pages[0][1] + longint'(round * 8), SizeDouble), HoldOlderIdle, 0));
    env.add(0, with_operands(env.load(va, SizeDouble), 1000, 0));
    wait_done(0, head, head, 100, "head load");
    while (!env.core.threads[0].incarnation.exists(head + 1)) @(cycle_done);
    load = flight_of(0, head + 1);
    wait_cycles(2);

    // base in cycle base, notice in base + offset
    release_operands(0, head + 1, head + 1);
    base = cycle + 1;

    // A replayed load is dispatched again from the program. Its base then comes with
    // dispatch, where the held base of the first dispatch would keep it waiting.
    env.core.threads[0].ops[head + 1].base_delay = OperandWithDispatch;
    take_notice(pa >> LineOffW, InvalL2, 1, pa, base + offset, taken, new_value);
    if (load.base_cycle != base || taken != base + offset) begin
      fail($sformatf("round %0d: base in cycle %0d and notice taken in %0d, planned %0d and %0d", round,
                     load.base_cycle, taken, base, base + offset));
    end
    wait_done(0, head + 1, head + 1, 100, $sformatf("round %0d", round));
    wait_cycles(3);
    read = first_read(pa, base);
    if (load.done_cycle >= 0 && load.done_cycle < taken) row = "written back";
    else if (read == taken || read == taken - 1) row = "P2 or P3";
    else if (read > taken) row = "P0 or P1";
    else row = "other";
    rows[row] = rows.exists(row) ? rows[row] + 1 : 1;
    note($sformatf("round %0d: base %0d, read %0d, notice %0d, first writeback %0d: %0s", round, base, read, taken,
                   load.done_cycle, row));
    if (row == "written back") expect_named(load, taken + 1);
    else if (requests_in(0, taken + 1) != 0) fail($sformatf("round %0d: snoop replay for a load in %0s", round, row));
    if (row == "P2 or P3" && first_read(pa, taken + 1) < 0) begin
      fail($sformatf("round %0d: load cancelled in %0s never read the cache again", round, row));
    end
    env.core.threads[0].commit_enable = 1;
    wait_thread_idle(0, 300, $sformatf("round %0d", round));
    env.core.threads[0].commit_enable = 0;
    if (flight_of(0, head + 1).value != new_value) begin
      fail($sformatf("round %0d: %0s returned %h, the new value %h was written in cycle %0d", round,
                     flight_of(0, head + 1).text(), flight_of(0, head + 1).value, new_value, taken));
    end
  end
  foreach (rows[row]) note($sformatf("%0d rounds with the load %0s at the notice", rows[row], row));
  if (!rows.exists("P0 or P1") || !rows.exists("P2 or P3") || !rows.exists("written back")) begin
    fail("the sweep did not reach every stage");
  end

  // committing in the notice cycle or the next, one or two commits a cycle
  shifts = '{0, 1, -1, 0};
  for (int round = 0; round < 4; round++) begin
    longint unsigned va;
    longint unsigned pa;
    longint unsigned old_value;
    longint planned;
    longint taken;
    int head;
    tb_flight load;
    knobs.commit_single = round < 2 ? 0 : 1000;
    va = env.normal_pages[0][0] + longint'(50 + round) * LineBytes;
    pa = env.translate(0, va);
    old_value = env.memory.get_dword(pa);
    head = program_size(0);
    env.add(0, with_hold(env.load(env.normal_pages[0][1] + longint'(round * 8 + 256), SizeDouble), HoldOlderIdle, 0));
    env.add(0, env.load(va, SizeDouble));
    wait_done(0, head, head + 1, 100, "commit round");
    load = flight_of(0, head + 1);
    planned = cycle + 3;
    enable_commit(0, int'(planned - cycle) + shifts[round]);
    take_notice(pa >> LineOffW, InvalL2, 1, pa, planned, taken, written_value);
    wait_thread_idle(0, 300, "commit round");
    if (load.commit_cycle != taken && load.commit_cycle != taken + 1) begin
      fail($sformatf("%0s committed in cycle %0d, notice in %0d", load.text(), load.commit_cycle, taken));
    end
    if (load.value != old_value) fail($sformatf("%0s committed in cycle %0d lost its value", load.text(), load.commit_cycle));
    if (requests_in(0, taken + 1) != 0) fail($sformatf("snoop replay for %0s, committed in %0d", load.text(), load.commit_cycle));
    env.core.threads[0].commit_enable = 0;
  end
  knobs.commit_single = 0;

  // the oldest uncommitted memory op keeps its value
  for (int round = 0; round < 4; round++) begin
    longint unsigned va;
    longint unsigned pa;
    longint unsigned old_value;
    longint taken;
    int head;
    tb_flight load;
    tb_flight younger;
    va = env.normal_pages[0][0] + longint'(56 + round) * LineBytes;
    pa = env.translate(0, va);
    old_value = env.memory.get_dword(pa);
    head = program_size(0);
    env.add(0, with_hold(env.load(va, SizeDouble), HoldOlderIdle, 0));
    env.add(0, env.load(va + 8 * longint'(1 + round), SizeDouble));
    wait_done(0, head, head + 1, 100, "oldest round");
    load = flight_of(0, head);
    younger = flight_of(0, head + 1);
    take_notice(pa >> LineOffW, InvalL2, 1, pa, cycle + 1, taken, written_value);
    wait_cycles(3);
    expect_named(younger, taken + 1);
    env.core.threads[0].commit_enable = 1;
    wait_thread_idle(0, 300, "oldest round");
    if (flight_of(0, head) != load || load.value != old_value) begin
      fail($sformatf("oldest %0s did not keep its value %h", load.text(), old_value));
    end
    env.core.threads[0].commit_enable = 0;
  end
  env.core.threads[0].commit_enable = 1;
  snoop_finish(1);
endtask

// A steady storm on thread 0's working line: a notice follows every
// writeback on the line, and the ROB commits a load only three cycles after
// its writeback, so only the oldest-op exemption lets the thread move on.
task automatic test_snoop_storm();
  longint unsigned line_va;
  longint unsigned line;
  longint last_commit;
  int last_count;
  int notices;
  int ops;
  tb_thread th;
  snoop_setup();
  line_va = env.normal_pages[0][0] + 17 * LineBytes;
  line = line_pa(0, line_va);
  ops = 40;
  for (int index = 0; index < ops; index++) begin
    mem_size_e size;
    size = mem_size_e'(rng.range(0, 3));
    env.add(0, env.load(line_va + longint'(rng.range(0, LineBytes / size_bytes(size) - 1) * size_bytes(size)), size,
                        1'(rng.range(0, 1))));
  end
  th = env.core.threads[0];
  snoop_start();
  last_commit = cycle;
  last_count = 0;
  notices = 0;
  while (!th.finished()) begin
    bit pending;
    @(cycle_done);
    th.commit_enable = th.rob.size() > 0 && th.rob[0].done_cycle >= 0 && cycle + 1 - th.rob[0].done_cycle >= 3;
    pending = 0;
    foreach (th.rob[position]) if (flight_on_line(th.rob[position], line)) pending = 1;
    if (pending && !env.l1.inval_valid && env.l1.directed.size() == 0 && env.l1.line_state(line) != LineAbsent) begin
      tb_notice_t notice;
      notice.due = cycle + 1;
      notice.line = line;
      notice.kind = notices % 2 ? InvalEvict : InvalL2;
      notice.write = notices % 2 == 0;
      notice.pa = (line << LineOffW) + longint'(rng.range(0, 7) * 8);
      notice.value = fresh_value(notice.pa);
      env.l1.directed.push_back(notice);
      notices++;
    end
    if (th.committed != last_count) begin
      last_count = th.committed;
      last_commit = cycle;
    end else if (cycle - last_commit > StormBound) begin
      fail($sformatf("thread 0 committed nothing for %0d cycles under the storm (%0d of %0d ops, %0d notices)",
                     StormBound, th.committed, ops, notices));
    end
  end
  th.commit_enable = 1;
  note($sformatf("%0d ops under %0d notices, %0d cycles", ops, notices, cycle));
  if (notices < ops / 2) fail($sformatf("only %0d notices for %0d loads", notices, ops));
  snoop_finish(1);
endtask

// A store's write is refused on a readable line, and the notice for another
// hart's write arrives from the cycle of the ownership fill on. Ready stays low
// until the retry, then the notice is taken and the loads behind the store
// that wait to commit are replayed.
task automatic test_snoop_ownership_hold();
  longint unsigned written_value;
  int presented_at_fill;
  snoop_setup();
  knobs.commit_single = 1000;
  snoop_start();
  presented_at_fill = 0;
  for (int round = 0; round < 12; round++) begin
    int thread;
    int delay;
    longint unsigned line_va;
    longint unsigned line;
    longint unsigned target;
    int store_index;
    longint own_request;
    longint fill;
    longint taken;
    longint retried;
    tb_flight store;
    tb_flight expected;
    tb_thread th;
    thread = round % 2;
    delay = (round / 2) % 4;
    th = env.core.threads[thread];
    line_va = env.normal_pages[thread][1] + longint'(round * 5) * LineBytes;
    line = line_pa(thread, line_va);
    target = env.translate(thread, line_va + 56);
    env.l1.set_line(line, LineReadable);
    store_index = program_size(thread);
    env.add(thread, with_hold(env.store(line_va, SizeDouble, rng.next()), HoldOlderIdle, 0));
    for (int index = 1; index < 4; index++) env.add(thread, env.load(line_va + longint'(index * 16 + 8), SizeDouble));

    // commit the store alone and hold the loads
    while (!th.incarnation.exists(store_index) || th.incarnation[store_index].commit_cycle < 0) begin
      @(cycle_done);
      if (th.incarnation.exists(store_index) && th.incarnation[store_index].commit_cycle >= 0) th.commit_enable = 0;
    end
    th.commit_enable = 0;
    store = flight_of(thread, store_index);
    wait_done(thread, store_index + 1, store_index + 3, 100, "loads behind the store");
    expected = flight_of(thread, store_index + 2);

    own_request = -1;
    while (own_request < 0) begin
      foreach (env.l1.miss_log[index]) begin
        if (env.l1.miss_log[index].line == line && env.l1.miss_log[index].kind == MissOwn) own_request = env.l1.miss_log[index].cycle;
      end
      if (own_request < 0) @(cycle_done);
      if (cycle > store.commit_cycle + 100) fail($sformatf("round %0d: no ownership request for %0s", round, store.text()));
    end
    take_notice(line, InvalL2, 1, target, own_request + knobs.fill_min + delay, taken, written_value);
    wait_cycles(3);

    fill = -1;
    retried = -1;
    foreach (env.l1.fill_log[index]) if (env.l1.fill_log[index].line == line && env.l1.fill_log[index].kind == MissOwn) fill = env.l1.fill_log[index].cycle;
    foreach (env.l1.write_log[index]) begin
      if (retried < 0 && env.l1.write_log[index].line == line && env.l1.write_log[index].cycle > fill && fill >= 0) begin
        retried = env.l1.write_log[index].cycle;
      end
    end
    note($sformatf("round %0d: ownership fill %0d, retry %0d, notice from %0d taken %0d", round, fill, retried,
                   own_request + knobs.fill_min + delay, taken));
    if (fill < 0 || retried < 0) fail($sformatf("round %0d: fill %0d, retry %0d", round, fill, retried));
    if (own_request + knobs.fill_min + delay == fill) begin
      presented_at_fill++;
      if (taken == fill) fail($sformatf("round %0d: notice taken in the cycle of the ownership fill", round));
    end
    if (taken < retried || taken > fill + OwnershipHoldCycles + 1) begin
      fail($sformatf("round %0d: notice taken in cycle %0d, fill %0d, retry %0d", round, taken, fill, retried));
    end
    expect_named(expected, taken + 1);
    th.commit_enable = 1;
    wait_thread_idle(thread, 500, $sformatf("round %0d", round));
  end
  if (presented_at_fill == 0) fail("no notice was presented in the cycle of an ownership fill");
  snoop_finish(1);
endtask

// A load committing in the notice cycle or the next keeps its value and is
// never named. The commit start is swept from three cycles before the notice
// to three after, with one or two commits a cycle, on both threads.
task automatic test_dr2_snoop_commit();
  longint unsigned written_value;
  int kept_now;
  int kept_next;
  int replayed;
  snoop_setup();
  snoop_start();
  kept_now = 0;
  kept_next = 0;
  replayed = 0;
  for (int round = 0; round < 28; round++) begin
    int thread;
    int shift;
    longint unsigned line_va;
    longint unsigned pa;
    longint unsigned old_value;
    longint planned;
    longint taken;
    int first;
    tb_thread th;
    thread = round % 2;
    shift = (round / 2) % 7 - 3;
    knobs.commit_single = round / 14 == 0 ? 0 : 1000;
    th = env.core.threads[thread];
    line_va = env.normal_pages[thread][0] + longint'(round * 2) * LineBytes;
    pa = env.translate(thread, line_va + 8 * longint'(round % 4));
    old_value = env.memory.get_dword(pa);
    th.commit_enable = 0;
    first = program_size(thread);
    env.add(thread, with_hold(env.load(env.normal_pages[thread][1] + longint'(round * 8), SizeDouble), HoldOlderIdle, 0));
    env.add(thread, env.load(env.normal_pages[thread][1] + longint'(round * 8 + 512), SizeDouble));
    for (int index = 0; index < 4; index++) env.add(thread, env.load(line_va + 8 * longint'(index), SizeDouble));
    wait_done(thread, first, first + 5, 200, $sformatf("round %0d", round));

    planned = cycle + 4;
    enable_commit(thread, int'(planned - cycle) + shift);
    take_notice(pa >> LineOffW, InvalL2, 1, pa, planned, taken, written_value);
    if (taken != planned) fail($sformatf("round %0d: notice taken in cycle %0d, planned %0d", round, taken, planned));
    wait_cycles(4);
    th.commit_enable = 1;
    wait_thread_idle(thread, 500, $sformatf("round %0d", round));

    for (int index = first + 2; index < first + 6; index++) begin
      tb_flight load;
      load = flight_of(thread, index);
      if (load.commit_cycle == taken || load.commit_cycle == taken + 1) begin
        if (load.commit_cycle == taken) kept_now++;
        else kept_next++;
        if (load.op.va == pa - env.translate(thread, line_va) + line_va && load.value != old_value) begin
          fail($sformatf("%0s committed in cycle %0d, notice in %0d, returned %h, not its value %h", load.text(),
                         load.commit_cycle, taken, load.value, old_value));
        end
      end
    end
    replayed += requests_in(thread, taken + 1);
  end
  note($sformatf("loads committed in the notice cycle %0d, in the next %0d; %0d replays", kept_now, kept_next, replayed));
  if (kept_now == 0 || kept_next == 0 || replayed == 0) begin
    fail($sformatf("the sweep needs loads committed in the notice cycle (%0d), in the next (%0d) and replayed (%0d)",
                   kept_now, kept_next, replayed));
  end
  knobs.commit_single = 0;
  snoop_finish(1);
endtask

// RANDOM
// The random programs with frequent evictions and L2 invalidations, and
// another hart writing words the threads only load. Every notice is checked
// by the monitor. Flushes can drop a request, so counter 0x50 is only reported.
task automatic test_snoop_random();
  int rate;
  longint unsigned targets[$];
  bit stored[longint unsigned];
  bit listed[longint unsigned];
  rate = 20;
  void'($value$plusargs("remote_rate=%d", rate));
  knobs.evict_rate = 20;
  knobs.l2_inval_rate = 10;
  void'($value$plusargs("knob_evict_rate=%d", knobs.evict_rate));
  void'($value$plusargs("knob_l2_inval_rate=%d", knobs.l2_inval_rate));
  env.standard_pages(4, 12, 1);
  env.core.keep_flights = 1;
  for (int thread = 0; thread < NumThreads; thread++) env.random_program(thread, 2500);

  // words no store touches, so the other hart is their only writer
  for (int thread = 0; thread < NumThreads; thread++) begin
    foreach (env.core.threads[thread].ops[index]) begin
      tb_op_t op;
      op = env.core.threads[thread].ops[index];
      if (op.op != OpStore || !env.tlb.spaces[thread].pages.exists(op.va >> PageBits)) continue;
      stored[env.translate(thread, op.va) >> WordOffW] = 1;
      stored[(env.translate(thread, op.va) + 7) >> WordOffW] = 1;
    end
  end
  for (int thread = 0; thread < NumThreads; thread++) begin
    foreach (env.core.threads[thread].ops[index]) begin
      tb_op_t op;
      longint unsigned word;
      op = env.core.threads[thread].ops[index];
      if (op.op != OpLoad || !env.tlb.spaces[thread].pages.exists(op.va >> PageBits) ||
          env.tlb.spaces[thread].pages[op.va >> PageBits].status != PageOk) continue;
      word = env.translate(thread, op.va) >> WordOffW;
      if (stored.exists(word) || listed.exists(word)) continue;
      listed[word] = 1;
      targets.push_back(word << WordOffW);
    end
  end
  note($sformatf("%0d words for the other hart", targets.size()));

  snoop_start();
  while (!env.core.finished()) begin
    @(cycle_done);
    if (targets.size() > 0 && env.l1.directed.size() == 0 && rng.chance(rate)) begin
      tb_notice_t notice;
      notice.pa = targets[rng.range(0, targets.size() - 1)];
      notice.due = cycle + 1;
      notice.line = notice.pa >> LineOffW;
      notice.kind = InvalL2;
      notice.write = 1;
      notice.value = fresh_value(notice.pa);
      env.l1.directed.push_back(notice);
    end
  end
  snoop_finish(0);
endtask

// An ALU op is the ROB head up to the notice cycle and commits in it, and the
// load right behind it is at each stage of the sweep. The head of the notice
// cycle is the ALU op, so the load is cancelled or named as any younger load,
// though it is the head from the next cycle.
task automatic test_snoop_head_cycle();
  int rows[string];
  snoop_setup();
  snoop_start();
  env.core.threads[0].commit_enable = 0;
  for (int round = 0; round < 16; round++) begin
    int offset;
    longint unsigned va;
    longint unsigned pa;
    longint unsigned new_value;
    longint base;
    longint taken;
    longint read;
    int first;
    tb_thread th;
    tb_flight load;
    string row;
    th = env.core.threads[0];
    offset = round % 8;
    va = env.normal_pages[0][0] + longint'(round * 3 + 1) * LineBytes + longint'(rng.range(0, 7) * 8);
    pa = env.translate(0, va);

    // the ALU op takes the ROB ID ahead of the load and is the head from now on
    th.alu_head_id = th.tail_id;
    th.tail_id = th.tail_id + rob_id_t'(1);
    th.alu_head_until = cycle + 1000;
    first = program_size(0);
    env.add(0, with_operands(env.load(va, SizeDouble), 1000, 0));
    while (!th.incarnation.exists(first)) @(cycle_done);
    load = flight_of(0, first);
    if (load.rob_id != th.alu_head_id + rob_id_t'(1)) fail($sformatf("%0s does not follow the ALU op", load.text()));
    wait_cycles(2);

    // base in cycle base, notice in base + offset, where the ALU op commits
    release_operands(0, first, first);
    base = cycle + 1;
    th.alu_head_until = base + offset;
    th.ops[first].base_delay = OperandWithDispatch;
    take_notice(pa >> LineOffW, InvalL2, 1, pa, base + offset, taken, new_value);
    if (load.base_cycle != base || taken != base + offset) begin
      fail($sformatf("round %0d: base in cycle %0d and notice taken in %0d, planned %0d and %0d", round,
                     load.base_cycle, taken, base, base + offset));
    end
    wait_done(0, first, first, 100, $sformatf("round %0d", round));
    wait_cycles(3);
    read = first_read(pa, base);
    if (load.done_cycle >= 0 && load.done_cycle < taken) row = "written back";
    else if (read == taken || read == taken - 1) row = "P2 or P3";
    else if (read > taken) row = "P0 or P1";
    else row = "other";
    rows[row] = rows.exists(row) ? rows[row] + 1 : 1;
    note($sformatf("round %0d: base %0d, read %0d, notice and ALU commit %0d, first writeback %0d: %0s", round, base,
                   read, taken, load.done_cycle, row));
    if (load.head_cycle != taken + 1) fail($sformatf("round %0d: %0s became the head in cycle %0d, not %0d", round,
                                                   load.text(), load.head_cycle, taken + 1));
    if (row == "written back") expect_named(load, taken + 1);
    else if (requests_in(0, taken + 1) != 0) fail($sformatf("round %0d: snoop replay for a load in %0s", round, row));
    if (row == "P2 or P3" && first_read(pa, taken + 1) < 0) begin
      fail($sformatf("round %0d: load cancelled in %0s never read the cache again", round, row));
    end
    env.core.threads[0].commit_enable = 1;
    wait_thread_idle(0, 300, $sformatf("round %0d", round));
    env.core.threads[0].commit_enable = 0;
    if (flight_of(0, first).value != new_value) begin
      fail($sformatf("round %0d: %0s returned %h, the new value %h was written in cycle %0d", round,
                     flight_of(0, first).text(), flight_of(0, first).value, new_value, taken));
    end
  end
  foreach (rows[row]) note($sformatf("%0d rounds with the load %0s at the notice", rows[row], row));
  if (!rows.exists("P2 or P3") || !rows.exists("written back")) fail("the sweep did not reach P2, P3 and writeback");
  snoop_finish(1);
endtask

// A load of a line commits in c-1, an older load of another line waits for its
// base as the ROB head, and a younger load of the first line is written back.
// The notice of c must be answered in c+1 by a request naming the younger load,
// not the committed one, which the ROB would ignore.
task automatic test_snoop_commit_before();
  snoop_setup();
  snoop_start();
  env.core.threads[0].commit_enable = 0;
  knobs.commit_single = 0;
  for (int round = 0; round < 8; round++) begin
    longint unsigned va;
    longint unsigned pa;
    longint unsigned new_value;
    longint planned;
    longint taken;
    int first;
    tb_flight committed;
    tb_flight head;
    tb_flight younger;
    va = env.normal_pages[0][0] + longint'(round * 7 + 2) * LineBytes;
    pa = env.translate(0, va);
    first = program_size(0);
    env.add(0, env.load(va + longint'(round % 4 * 8), SizeDouble));
    env.add(0, with_operands(env.load(env.normal_pages[0][1] + longint'(round * 64), SizeDouble), 1000, 0));
    env.add(0, env.load(va + longint'((round + 1) % 8 * 8), SizeDouble));
    wait_done(0, first, first, 100, "committing load");
    wait_done(0, first + 2, first + 2, 100, "younger load");
    committed = flight_of(0, first);
    head = flight_of(0, first + 1);
    younger = flight_of(0, first + 2);

    // the first load commits in planned - 1, the notice is taken in planned
    planned = cycle + 4;
    enable_commit(0, 3);
    take_notice(pa >> LineOffW, InvalL2, 1, pa + longint'((round + 1) % 8 * 8), planned, taken, new_value);
    env.core.threads[0].commit_enable = 0;
    if (committed.commit_cycle != planned - 1 || taken != planned) begin
      fail($sformatf("round %0d: %0s committed in cycle %0d and the notice taken in %0d, planned %0d and %0d", round,
                     committed.text(), committed.commit_cycle, taken, planned - 1, planned));
    end
    if (head.done_cycle >= 0 || younger.commit_cycle >= 0) fail($sformatf("round %0d: the ROB moved past its head", round));
    wait_cycles(2);
    expect_named(younger, taken + 1);

    release_operands(0, first + 1, first + 1);
    env.core.threads[0].commit_enable = 1;
    wait_thread_idle(0, 300, $sformatf("round %0d", round));
    env.core.threads[0].commit_enable = 0;
    if (flight_of(0, first + 2).value != new_value) begin
      fail($sformatf("round %0d: %0s returned %h, the new value %h was written in cycle %0d", round,
                     flight_of(0, first + 2).text(), flight_of(0, first + 2).value, new_value, taken));
    end
  end
  snoop_finish(1);
endtask

// A head load misses, and after every fill of its line a notice for the line is
// presented from a cycle swept over the gap to the retry and past it. The hold
// keeps the line until the retry, so the load must miss exactly once and write
// back 4 cycles after the fill in shared mode and 5 in strict mode. The cache
// cannot present a notice for a line it does not hold yet, so the sweep starts
// in the cycle after the fill.
localparam int HeadNoticeLast = 7;  // latest notice offset from the fill

task automatic test_snoop_head_fill();
  int held;
  snoop_setup();
  snoop_start();
  held = 0;
  for (int strict = 0; strict < 2; strict++) begin
    if (strict == 1) set_mode(1);
    for (int round = 0; round < 2 * HeadNoticeLast; round++) begin
      int thread;
      int offset;
      int first;
      int bound;
      int misses;
      int fills_seen;
      int notices_seen;
      int waited;
      longint unsigned va;
      longint unsigned pa;
      longint unsigned line;
      longint first_fill;
      longint fill;
      longint read;
      longint presented;
      longint taken;
      tb_thread th;
      tb_flight load;
      thread = round % 2;
      offset = 1 + round / 2;
      bound = strict == 1 ? 5 : 4;
      th = env.core.threads[thread];
      va = env.normal_pages[thread][1] + longint'(strict * 2 * HeadNoticeLast + round) * LineBytes
          + longint'(rng.range(0, 7) * 8);
      pa = env.translate(thread, va);
      line = pa >> LineOffW;
      env.l1.set_line(line, LineAbsent);
      first = program_size(thread);
      env.add(thread, env.load(va, SizeDouble));
      while (!th.incarnation.exists(first)) @(cycle_done);
      load = flight_of(thread, first);

      // a notice after every fill of the line, until the load is written back
      misses = 0;
      fills_seen = 0;
      notices_seen = env.l1.inval_log.size();
      first_fill = -1;
      fill = -1;
      waited = 0;
      while (load.done_cycle < 0) begin
        @(cycle_done);
        misses = 0;
        foreach (env.l1.miss_log[index]) if (env.l1.miss_log[index].line == line) misses++;
        for (int index = 0; index < env.l1.fill_log.size(); index++) begin
          if (env.l1.fill_log[index].line == line && env.l1.fill_log[index].cycle > fill) begin
            tb_notice_t notice;
            fill = env.l1.fill_log[index].cycle;
            if (first_fill < 0) first_fill = fill;
            fills_seen++;
            notice.due = fill + offset;
            notice.line = line;
            notice.kind = round % 4 < 2 ? InvalL2 : InvalEvict;
            notice.write = notice.kind == InvalL2;
            notice.pa = pa;
            notice.value = notice.write ? fresh_value(pa) : 0;
            env.l1.directed.push_back(notice);
          end
        end
        if (first_fill >= 0 && cycle > first_fill + bound) begin
          fail($sformatf("%0s mode round %0d: %0s not written back %0d cycles after its fill in cycle %0d (%0d misses, %0d fills, notice %0d cycles after each fill)",
                         strict ? "strict" : "shared", round, load.text(), bound, first_fill, misses, fills_seen, offset));
        end
        if (++waited > 200) fail($sformatf("round %0d: %0s never filled", round, load.text()));
      end

      // the notice of the fill is taken only after the retry has read
      read = first_read(pa, first_fill + 1);
      presented = first_fill + offset;
      taken = -1;
      waited = 0;
      while (taken < 0) begin
        for (int index = notices_seen; index < env.l1.inval_log.size(); index++) begin
          if (env.l1.inval_log[index].line == line && taken < 0) taken = env.l1.inval_log[index].cycle;
        end
        if (taken < 0) begin
          @(cycle_done);
          if (++waited > HeadHoldCycles + 8) fail($sformatf("round %0d: notice for %0s never taken", round,
                                                             snoop_line_text(line)));
        end
      end
      note($sformatf("%0s mode round %0d: thread %0d fill %0d, retry read %0d, writeback %0d, notice due %0d taken %0d",
                     strict ? "strict" : "shared", round, thread, first_fill, read, load.done_cycle, presented, taken));
      if (misses != 1 || fills_seen != 1) fail($sformatf("round %0d: %0d misses and %0d fills for %0s", round, misses,
                                                        fills_seen, load.text()));
      if (load.done_cycle != first_fill + bound) fail($sformatf("round %0d: %0s written back in cycle %0d, fill in %0d",
                                                              round, load.text(), load.done_cycle, first_fill));
      if (read < 0 || taken <= read) begin
        fail($sformatf("round %0d: notice taken in cycle %0d, retry read in cycle %0d", round, taken, read));
      end
      if (presented <= read && taken > presented) held++;
      wait_thread_idle(thread, 300, $sformatf("round %0d", round));
    end
  end
  note($sformatf("%0d notices held past their due cycle", held));
  if (held == 0) fail("no notice was held");
  snoop_finish(1);
endtask

// The head load joins an MSHR that a younger load of its thread took for the
// same line, with its base swept so that its miss answer falls from several
// cycles before the fill done to that cycle. A notice of the line follows the
// fill by one cycle. The head must miss at most once and write back 4 cycles
// after the fill, also when its miss answer comes one cycle before the fill.
task automatic test_snoop_head_join();
  int just_before;
  int with_fill;
  snoop_setup();
  snoop_start();
  just_before = 0;
  with_fill = 0;
  for (int round = 0; round < 12; round++) begin
    int thread;
    int first;
    int waited;
    longint unsigned va;
    longint unsigned pa;
    longint unsigned line;
    longint request;
    longint fill;
    longint answer;
    longint taken;
    tb_thread th;
    tb_flight head;
    thread = round % 2;
    th = env.core.threads[thread];
    va = env.normal_pages[thread][1] + longint'(round) * LineBytes;
    pa = env.translate(thread, va);
    line = pa >> LineOffW;
    env.l1.set_line(line, LineAbsent);
    first = program_size(thread);
    env.add(thread, with_operands(env.load(va, SizeDouble), 1000, 0));
    env.add(thread, env.load(va + 8, SizeDouble));
    while (!th.incarnation.exists(first)) @(cycle_done);
    head = flight_of(thread, first);

    // the younger load's miss request, then the head's base swept against its fill
    request = -1;
    waited = 0;
    while (request < 0) begin
      @(cycle_done);
      foreach (env.l1.miss_log[index]) if (env.l1.miss_log[index].line == line) request = env.l1.miss_log[index].cycle;
      if (++waited > 100) fail($sformatf("round %0d: no miss request for %0s", round, snoop_line_text(line)));
    end
    wait_cycles(round / 2);
    release_operands(thread, first, first);
    th.ops[first].base_delay = OperandWithDispatch;

    // a notice in the cycle after the fill
    fill = -1;
    waited = 0;
    while (fill < 0) begin
      foreach (env.l1.fill_log[index]) if (env.l1.fill_log[index].line == line && fill < 0) fill = env.l1.fill_log[index].cycle;
      if (fill < 0) begin
        @(cycle_done);
        if (++waited > 100) fail($sformatf("round %0d: no fill of %0s", round, snoop_line_text(line)));
      end
    end
    begin
      tb_notice_t notice;
      int seen;
      seen = env.l1.inval_log.size();
      notice.due = fill + 1;
      notice.line = line;
      notice.kind = InvalL2;
      notice.write = 1;
      notice.pa = pa;
      notice.value = fresh_value(pa);
      env.l1.directed.push_back(notice);
      taken = -1;
      waited = 0;
      while (taken < 0) begin
        @(cycle_done);
        for (int index = seen; index < env.l1.inval_log.size(); index++) begin
          if (env.l1.inval_log[index].line == line) taken = env.l1.inval_log[index].cycle;
        end
        if (++waited > HeadHoldCycles + 8) fail($sformatf("round %0d: notice for %0s never taken", round,
                                                           snoop_line_text(line)));
      end
    end
    wait_thread_idle(thread, 300, $sformatf("round %0d", round));

    answer = first_read(pa, request) + 1;
    note($sformatf("round %0d: thread %0d fill %0d, head's first answer %0d, notice taken %0d, writeback %0d", round,
                   thread, fill, answer, taken, head.done_cycle));
    if (answer > fill) fail($sformatf("round %0d: the head's first answer in cycle %0d came after the fill", round,
                                      answer));
    if (answer == fill - 1) just_before++;
    if (answer == fill) with_fill++;
    if (head.done_cycle > fill + 4) fail($sformatf("round %0d: %0s written back in cycle %0d, fill in cycle %0d", round,
                                                  head.text(), head.done_cycle, fill));
    foreach (env.l1.miss_log[index]) begin
      if (env.l1.miss_log[index].line == line && env.l1.miss_log[index].cycle > request) begin
        fail($sformatf("round %0d: %0s requested again in cycle %0d", round, snoop_line_text(line),
                       env.l1.miss_log[index].cycle));
      end
    end
  end
  note($sformatf("%0d rounds with the head's miss answer one cycle before the fill, %0d in its cycle", just_before,
                 with_fill));
  if (just_before == 0 || with_fill == 0) fail("no round had the head's miss answer in the cycle before the fill and in it");
  snoop_finish(1);
endtask

// A store resolves late under a younger load of its word, and a notice lands on
// the line of another load of the thread, swept over the cycles around the
// store's S3. The other load follows the violating load in even round pairs and
// comes between the store and it in odd ones. When both replay requests of the
// thread fall in one cycle, the request naming the older load is sent, the other
// is dropped, and the flush of the sent one kills both loads. The formed
// violation request is read from the LQ, because a dropped one never reaches the
// port.
task automatic test_violation_with_snoop();
  int both[2];
  int early;
  int late;
  longint formed[NumThreads][$];
  snoop_setup();
  start_with_predictor(0);
  fork
    snoop_monitor();
    forever begin
      @(cycle_done);
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (u_dut.u_lq.violation_request[thread]) formed[thread].push_back(cycle);
      end
    end
  join_none
  both = '{0, 0};
  early = 0;
  late = 0;
  for (int round = 0; round < 32; round++) begin
    int thread;
    int order;
    int offset;
    int first;
    int violating;
    int other;
    longint unsigned store_va;
    longint unsigned other_va;
    longint unsigned other_pa;
    longint unsigned new_value;
    longint base;
    longint taken;
    longint violation;
    tb_thread th;
    tb_flight load;
    tb_flight marked;
    thread = round % 2;
    order = (round / 2) % 2;
    offset = 1 + round / 4;
    th = env.core.threads[thread];
    store_va = env.normal_pages[thread][0] + longint'((round * 2 + 2) % LinesPerPage) * LineBytes + longint'(rng.range(0, 7) * 8);
    other_va = env.normal_pages[thread][0] + longint'((round * 2 + 3) % LinesPerPage) * LineBytes + longint'(rng.range(0, 7) * 8);
    other_pa = env.translate(thread, other_va);
    first = program_size(thread);
    violating = order == 0 ? first + 1 : first + 2;
    other = order == 0 ? first + 2 : first + 1;
    env.add(thread, with_operands(env.store(store_va, SizeDouble, rng.next()), 1000, OperandWithDispatch));
    if (order == 1) env.add(thread, env.load(other_va, SizeDouble));
    env.add(thread, env.load(store_va, SizeDouble));
    if (order == 0) env.add(thread, env.load(other_va, SizeDouble));
    wait_done(thread, first + 1, first + 2, 100, $sformatf("round %0d loads", round));
    load = flight_of(thread, violating);
    marked = flight_of(thread, other);
    wait_cycles(2);

    // store base in cycle base, notice from base + offset
    release_operands(thread, first, first);
    base = cycle + 1;
    th.ops[first].base_delay = OperandWithDispatch;
    take_notice(other_pa >> LineOffW, InvalL2, 1, other_pa, base + offset, taken, new_value);
    wait_thread_idle(thread, 300, $sformatf("round %0d", round));

    violation = -1;
    foreach (formed[thread][index]) if (formed[thread][index] > base && violation < 0) violation = formed[thread][index];
    note($sformatf("round %0d: thread %0d, other load %0s, store base %0d, notice taken %0d, violation request %0d",
                   round, thread, order == 0 ? "younger" : "older", base, taken, violation));
    if (taken + 1 < violation || violation < 0) begin
      // the snoop request's flush kills the violating load first, or before its store resolves
      early++;
      expect_named(marked, taken + 1);
    end else if (taken + 1 == violation) begin
      both[order]++;
      if (order == 0) begin
        if (requests_in(thread, violation) != 0) fail($sformatf("round %0d: snoop request sent beside the older violation",
                                                               round));
        foreach (violation_log[index]) begin
          if (violation_log[index].thread == thread && violation_log[index].cycle == violation &&
              violation_log[index].rob_id != load.rob_id) begin
            fail($sformatf("round %0d: violation request names ROB %h, not %0s", round, violation_log[index].rob_id,
                           load.text()));
          end
        end
      end else begin
        expect_named(marked, violation);
        foreach (violation_log[index]) begin
          if (violation_log[index].thread == thread && violation_log[index].cycle == violation) begin
            fail($sformatf("round %0d: violation request sent beside the older snoop request", round));
          end
        end
      end
      if (!load.killed || !marked.killed) fail($sformatf("round %0d: %0s and %0s not both killed", round, load.text(),
                                                        marked.text()));
    end else begin
      late++;
    end
    if (taken < violation && flight_of(thread, other).value != new_value) begin
      fail($sformatf("round %0d: %0s returned %h, another hart wrote %h in cycle %0d", round,
                     flight_of(thread, other).text(), flight_of(thread, other).value, new_value, taken));
    end
  end
  note($sformatf("notice before the violation request in %0d rounds, with it in %0d (younger other load) and %0d (older), after it in %0d",
                 early, both[0], both[1], late));
  if (both[0] == 0 || both[1] == 0 || early == 0 || late == 0) begin
    fail("the sweep did not place the notice before, with and after the violation for both orders");
  end
  snoop_finish(1);
endtask

// Shared mode. The head load of one thread misses beside a stream of the other
// thread, which misses on every load in the first phase (both threads on misses)
// and hits in the second (the head's thread yields). Four misses of its own, done
// before the head is added, put the head's thread on misses first. After every fill of the head's line a notice
// for the line is presented from a cycle swept over the whole hold. The held head
// goes ahead of the other thread's loads, so it must miss exactly once and write
// back at most 6 cycles after its fill.
localparam longint unsigned HeadStreamVa = 64'h3000_0000;
localparam int HeadStreamPages = 48;
localparam int HeadStreamMisses = 64;  // misses of the other thread per round
localparam int HeadStreamHits = 200;  // hits of the other thread per round
localparam int HeadOwnMisses = 4;  // misses of the head's thread before the head
localparam int HeadSharedBound = 6;  // cycles from the fill to the writeback
localparam int HeadSharedLast = HeadHoldCycles + 2;  // latest notice offset from the fill

task automatic test_snoop_head_shared();
  longint unsigned stream_next[NumThreads];
  int both_on_misses;
  int yielding;
  int held;
  int late;
  snoop_setup();
  for (int thread = 0; thread < NumThreads; thread++) begin
    for (int page = 0; page < HeadStreamPages; page++) begin
      void'(env.map_page(thread, HeadStreamVa + longint'(page) * PageBytes, PageOk));
    end
    stream_next[thread] = HeadStreamVa;
  end
  env.tlb.set_capacity(1024);
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  snoop_start();
  both_on_misses = 0;
  yielding = 0;
  held = 0;
  late = 0;
  for (int phase = 0; phase < 2; phase++) begin
    for (int round = 0; round < 2 * HeadSharedLast; round++) begin
      int thread;
      int other;
      int offset;
      int first;
      int misses;
      int fills_seen;
      int notices_seen;
      int waited;
      longint unsigned va;
      longint unsigned pa;
      longint unsigned line;
      longint first_fill;
      longint fill;
      longint read;
      longint presented;
      longint taken;
      tb_thread th;
      tb_flight load;
      thread = round % 2;
      other = 1 - thread;
      offset = 1 + round / 2;
      th = env.core.threads[thread];

      // the other thread's stream, then the head's own misses and, once they are done, the head
      for (int index = 0; index < (phase == 0 ? HeadStreamMisses : HeadStreamHits); index++) begin
        if (phase == 0) begin
          env.add(other, env.load(stream_next[other], SizeDouble));
          stream_next[other] += LineBytes;
        end else begin
          env.add(other, env.load(env.normal_pages[other][rng.range(0, 1)]
                                  + longint'(rng.range(0, PageBytes / 8 - 1) * 8), SizeDouble));
        end
      end
      for (int index = 0; index < HeadOwnMisses; index++) begin
        env.add(thread, env.load(stream_next[thread], SizeDouble));
        stream_next[thread] += LineBytes;
      end
      wait_thread_idle(thread, 300, $sformatf("phase %0d round %0d, own misses", phase, round));
      va = env.normal_pages[thread][phase] + longint'(round / 2) * LineBytes + longint'(rng.range(0, 7) * 8);
      pa = env.translate(thread, va);
      line = pa >> LineOffW;
      env.l1.set_line(line, LineAbsent);
      first = program_size(thread);
      env.add(thread, env.load(va, SizeDouble));
      while (!th.incarnation.exists(first)) @(cycle_done);
      load = flight_of(thread, first);

      misses = 0;
      fills_seen = 0;
      notices_seen = env.l1.inval_log.size();
      first_fill = -1;
      fill = -1;
      waited = 0;
      while (load.done_cycle < 0) begin
        @(cycle_done);
        misses = 0;
        foreach (env.l1.miss_log[index]) if (env.l1.miss_log[index].line == line) misses++;
        for (int index = 0; index < env.l1.fill_log.size(); index++) begin
          if (env.l1.fill_log[index].line == line && env.l1.fill_log[index].cycle > fill) begin
            tb_notice_t notice;
            fill = env.l1.fill_log[index].cycle;
            if (first_fill < 0) begin
              first_fill = fill;
              if (u_dut.u_issue.on_misses == '1) both_on_misses++;
              if (u_dut.u_issue.fair_yield_o[thread]) yielding++;
            end
            fills_seen++;
            notice.due = fill + offset;
            notice.line = line;
            notice.kind = round % 4 < 2 ? InvalL2 : InvalEvict;
            notice.write = notice.kind == InvalL2;
            notice.pa = pa;
            notice.value = notice.write ? fresh_value(pa) : 0;
            env.l1.directed.push_back(notice);
          end
        end
        if (first_fill >= 0 && cycle > first_fill + HeadSharedBound) begin
          fail($sformatf("phase %0d round %0d: %0s not written back %0d cycles after its fill in cycle %0d (%0d misses, %0d fills, notice %0d cycles after each fill)",
                         phase, round, load.text(), HeadSharedBound, first_fill, misses, fills_seen, offset));
        end
        if (++waited > 400) fail($sformatf("phase %0d round %0d: %0s never filled", phase, round, load.text()));
      end

      read = first_read(pa, first_fill + 1);
      presented = first_fill + offset;
      taken = -1;
      waited = 0;
      while (taken < 0) begin
        for (int index = notices_seen; index < env.l1.inval_log.size(); index++) begin
          if (env.l1.inval_log[index].line == line && taken < 0) taken = env.l1.inval_log[index].cycle;
        end
        if (taken < 0) begin
          @(cycle_done);
          if (++waited > HeadHoldCycles + 8) fail($sformatf("phase %0d round %0d: notice for %0s never taken", phase,
                                                             round, snoop_line_text(line)));
        end
      end
      note($sformatf("phase %0d round %0d: thread %0d fill %0d, retry read %0d, writeback %0d, notice due %0d taken %0d",
                     phase, round, thread, first_fill, read, load.done_cycle, presented, taken));
      if (misses != 1 || fills_seen != 1) fail($sformatf("phase %0d round %0d: %0d misses and %0d fills for %0s", phase,
                                                        round, misses, fills_seen, load.text()));
      if (read < 0 || taken <= read) begin
        fail($sformatf("phase %0d round %0d: notice taken in cycle %0d, retry read in cycle %0d", phase, round, taken,
                       read));
      end
      if (presented <= read && taken > presented) held++;
      if (load.done_cycle > first_fill + 4) late++;
      wait_thread_idle(thread, 600, $sformatf("phase %0d round %0d", phase, round));
      wait_thread_idle(other, 600, $sformatf("phase %0d round %0d, other thread", phase, round));
    end
  end
  note($sformatf("%0d notices held past their due cycle, %0d fills with both threads on misses, %0d with the head's thread yielding, %0d writebacks later than 4 cycles after the fill",
                 held, both_on_misses, yielding, late));
  if (held == 0) fail("no notice was held");
  if (both_on_misses == 0) fail("no head fill came with both threads on misses");
  if (yielding == 0) fail("no head fill came with the head's thread yielding");
  snoop_finish(1);
endtask

task automatic run_snoop_test(string name, output bit found);
  found = 1;
  case (name)
    "snoop_corr": test_snoop_corr();
    "snoop_evict": test_snoop_evict();
    "snoop_csb_write": test_snoop_csb_write();
    "snoop_stages": test_snoop_stages();
    "snoop_storm": test_snoop_storm();
    "snoop_ownership_hold": test_snoop_ownership_hold();
    "dr2_snoop_commit": test_dr2_snoop_commit();
    "snoop_random": test_snoop_random();
    "snoop_head_cycle": test_snoop_head_cycle();
    "snoop_commit_before": test_snoop_commit_before();
    "snoop_head_fill": test_snoop_head_fill();
    "snoop_head_join": test_snoop_head_join();
    "snoop_head_shared": test_snoop_head_shared();
    "violation_with_snoop": test_violation_with_snoop();
    default: found = 0;
  endcase
endtask
