// Atomic program replay and the reservation corners of the review.

import "DPI-C" function void blsu_iss_op_atomic(input int index, output int func, output longint data);
import "DPI-C" function int blsu_iss_final_count();
import "DPI-C" function void blsu_iss_final_get(input int index, output longint addr, output int mask,
                                                output longint value);

// op kinds of the trace reader beyond load (0) and store (1)
localparam int TraceAmo = 2;
localparam int TraceLr = 3;
localparam int TraceSc = 4;

localparam int AtomicReadableBound = 40;  // cycles past the fill latency for an AMO on a readable line

typedef struct {
  int              thread;
  longint unsigned pa;
  bit [7:0]        mask;  // bytes the trace knows
  longint unsigned value;
} trace_final_t;

trace_final_t trace_finals[$];

// TRACE HELPERS
function automatic tb_op_t trace_atomic_op(int index, int kind, longint unsigned addr, mem_size_e code,
                                           longint unsigned value);
  int func;
  longint data;
  tb_op_t op;
  blsu_iss_op_atomic(index, func, data);
  case (kind)
    TraceAmo: op = env.amo(amo_func_e'(func[4:0]), addr, code, data, func[6], func[5]);
    TraceLr: op = env.lr(addr, code, func[6], func[5]);
    default: op = env.sc(addr, code, data, func[6], func[5]);
  endcase
  op.trace_check = 1;
  op.trace_value = value;
  return op;
endfunction

// Final doublewords of the trace last opened, at the thread's physical addresses.
function automatic void trace_keep_finals(int thread);
  for (int index = 0; index < blsu_iss_final_count(); index++) begin
    longint addr;
    int mask;
    longint value;
    blsu_iss_final_get(index, addr, mask, value);
    trace_finals.push_back('{thread, env.translate(thread, addr), 8'(mask), value});
  end
endfunction

function automatic void trace_check_finals();
  foreach (trace_finals[index]) begin
    trace_final_t entry;
    longint unsigned keep;
    longint unsigned seen;
    entry = trace_finals[index];
    keep = 0;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      if (entry.mask[byte_index]) keep[8*byte_index+:8] = 8'hFF;
    end
    seen = env.memory.get_dword(entry.pa);
    if ((seen & keep) != (entry.value & keep)) begin
      fail($sformatf("thread %0d: memory at PA %h ends as %h, the trace gives %h (byte mask %h)", entry.thread,
                     entry.pa, seen, entry.value, entry.mask));
      return;
    end
  end
endfunction

// A random notice on a reserved line makes an SC fail where the trace says it
// succeeded. Random notices are therefore held off while any thread has an LR
// or SC in its ROB or a committed LR without its SC.
task automatic trace_notice_guard();
  int evict_rate;
  int inval_rate;
  evict_rate = knobs.evict_rate;
  inval_rate = knobs.l2_inval_rate;
  forever begin
    bit live;
    live = 0;
    foreach (env.core.threads[thread]) begin
      if (env.core.lr_line[thread] >= 0) live = 1;
      foreach (env.core.threads[thread].rob[position]) begin
        if (env.core.threads[thread].rob[position].op.op inside {OpLr, OpSc}) live = 1;
      end
    end
    knobs.evict_rate = live ? 0 : evict_rate;
    knobs.l2_inval_rate = live ? 0 : inval_rate;
    @(cycle_done);
  end
endtask

// One trace as the program of a thread on its own pages.
function automatic int trace_load(int thread, string path);
  int count;
  bit mapped[longint unsigned];
  count = blsu_iss_open(path);
  if (count <= 0) begin
    fail($sformatf("trace %0s did not open or holds no op", path));
    return 0;
  end
  for (int index = 0; index < count; index++) begin
    int kind;
    int size;
    int is_signed;
    longint pc;
    longint addr;
    longint value;
    tb_op_t op;
    mem_size_e code;
    blsu_iss_op_get(index, kind, pc, addr, size, is_signed, value);
    code = size == 1 ? SizeByte : size == 2 ? SizeHalf : size == 4 ? SizeWord : SizeDouble;
    if (!mapped.exists(longint'(addr) >> PageBits)) begin
      void'(env.map_page(thread, longint'(addr) & ~longint'(PageBytes - 1), PageOk));
      mapped[longint'(addr) >> PageBits] = 1;
    end
    if (kind >= TraceAmo) begin
      op = trace_atomic_op(index, kind, addr, code, value);
    end else if (kind != 0) begin
      op = env.store(addr, code, value);
    end else begin
      op = env.load(addr, code, 1'(is_signed));
      op.trace_check = 1;
      op.trace_value = value;
    end
    env.add(thread, op);
    env.core.threads[thread].ops[env.core.threads[thread].ops.size() - 1].pc = pc;
  end
  for (int index = 0; index < blsu_iss_init_count(); index++) begin
    longint addr;
    longint value;
    blsu_iss_init_get(index, addr, value);
    if (!mapped.exists(longint'(addr) >> PageBits)) begin
      void'(env.map_page(thread, longint'(addr) & ~longint'(PageBytes - 1), PageOk));
      mapped[longint'(addr) >> PageBits] = 1;
    end
    env.set_dword(env.translate(thread, addr), value);
  end
  trace_keep_finals(thread);
  return count;
endfunction

// PROGRAM REPLAY WITH ATOMICS
// Thread 0 runs one compiled program and thread 1 another, each on its own
// pages. Every load, AMO, LR and SC value is checked against the trace at
// commit and the written doublewords against the trace at the end.
task automatic test_atomic_replay();
  string names[NumThreads];
  int counts[NumThreads];
  names[0] = "lrsc";
  names[1] = "amo";
  void'($value$plusargs("program=%s", names[0]));
  void'($value$plusargs("other=%s", names[1]));
  for (int thread = 0; thread < NumThreads; thread++) begin
    counts[thread] = trace_load(thread, {blsu_iss_dir(), "/", names[thread], ".trace"});
  end
  fork
    trace_notice_guard();
  join_none
  start();
  run_programs();
  finish_checks();
  trace_check_finals();
  note($sformatf("%0s (%0d ops) on thread 0 and %0s (%0d ops) on thread 1, %0d atomics committed, %0d final doublewords checked",
                 names[0], counts[0], names[1], counts[1], env.core.atomic_commits, trace_finals.size()));
  pass();
endtask

// RESERVATION HELPERS
function automatic void atomic2_setup();
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 20;
  knobs.fill_max = 20;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
endfunction

// The latest flight of a program position that a flush killed after a cycle.
function automatic tb_flight killed_after(int thread, int index, longint after);
  for (int position = env.core.flights.size() - 1; position >= 0; position--) begin
    tb_flight flight;
    flight = env.core.flights[position];
    if (flight.thread == thread && flight.index == index && flight.killed && flight.kill_cycle > after) return flight;
  end
  return null;
endfunction

task automatic wait_atomic_read(tb_flight flight, int limit, string what);
  int waited;
  waited = 0;
  while (flight.first_access < 0) begin
    @(cycle_done);
    if (++waited > limit) fail($sformatf("%0s: %0s made no cache read within %0d cycles", what, flight.text(), limit));
  end
endtask

task automatic wait_dispatched(int thread, int index, int limit, string what);
  int waited;
  waited = 0;
  while (!env.core.threads[thread].incarnation.exists(index)) begin
    @(cycle_done);
    if (++waited > limit) fail($sformatf("%0s: thread %0d op %0d not dispatched within %0d cycles", what, thread, index,
                                         limit));
  end
endtask

// B-5, FLUSHES THAT KEEP THE RESERVATION
// A committed LR, then a store whose base comes late, a younger load
// of the store's bytes and the SC. The store's address makes a violation
// replay of the load, a flush that neither kills the LR nor names the ROB
// head (the store is still uncommitted). In the odd rounds a directed flush
// names the SC itself while the store is the head. Either way the SC must
// succeed, as it does on the instruction-set simulator.
task automatic test_b5_flush_keeps_reservation();
  int reached;
  atomic2_setup();
  knobs.commit_delay = 4;
  start();
  csr_write('h018, 64'h0);
  reached = 0;
  for (int round = 0; round < 16; round++) begin
    tb_thread th;
    longint unsigned reserved_va;
    longint unsigned other_va;
    mem_size_e width;
    int first;
    int flushes;
    tb_flight lr;
    tb_flight store;
    tb_flight killed;
    string what;
    th = env.core.threads[0];
    width = round % 4 < 2 ? SizeDouble : SizeWord;
    reserved_va = atomic_slot_va(0, 0, round);
    other_va = atomic_slot_va(0, 1, round + 5);
    first = program_size(0);
    what = $sformatf("round %0d (%0s)", round, round % 2 == 0 ? "violation replay" : "flush of the SC");
    flushes = th.flushes;
    env.add(0, env.lr(reserved_va, width, 1'(round % 3 == 0), 0));
    env.add(0, with_operands(env.store(other_va, SizeDouble, rng.next()), 24, OperandWithDispatch));
    env.add(0, with_operands(env.load(other_va, SizeDouble), OperandWithDispatch, 0));
    env.add(0, env.sc(reserved_va, width, fresh_value(env.translate(0, reserved_va)), 0, 1'(round % 3 == 1)));
    if (round % 2 == 1) th.flush_plan[first + 3] = 20;
    run_thread(0, 1000, what);
    wait_quiet(500);

    lr = flight_of(0, first);
    store = flight_of(0, first + 1);
    killed = killed_after(0, round % 2 == 0 ? first + 2 : first + 3, lr.commit_cycle);
    if (killed == null || th.flushes == flushes) begin
      note($sformatf("%0s: no flush after the LR's commit in cycle %0d, the case was not reached", what,
                     lr.commit_cycle));
      continue;
    end
    if (store.commit_cycle < killed.kill_cycle) begin
      note($sformatf("%0s: the store committed in cycle %0d before the flush in %0d, the case was not reached", what,
                     store.commit_cycle, killed.kill_cycle));
      continue;
    end
    reached++;
    expect_sc(0, first + 3, 0, $sformatf("%0s, flush in cycle %0d after the LR's commit in %0d", what,
                                         killed.kill_cycle, lr.commit_cycle));
  end
  note($sformatf("%0d of 16 rounds flushed between the LR and the SC without naming the head", reached));
  if (reached < 8) fail($sformatf("only %0d rounds reached a flush between the LR and the SC", reached));
  finish_checks();
  pass();
endtask

// B-5, FLUSHES AROUND THE LR
// An LR behind a head load whose base comes late is killed by a directed
// flush before it can read. In the even rounds the path after the flush
// holds the SC in the LR's place, which must fail because no LR reserved the
// line, and in the odd rounds it holds the LR again, and the SC must succeed.
// Then a committed LR, a head load and the SC, with an interrupt that names
// the head load, so no older op is left. No flush clears a reservation, so
// that SC must succeed. A failed SC writes nothing, which the cache model
// counts.
task automatic test_b5_flush_clears_reservation();
  atomic2_setup();
  start();
  for (int round = 0; round < 12; round++) begin
    tb_thread th;
    longint unsigned reserved_va;
    longint unsigned head_va;
    mem_size_e width;
    int first;
    string what;
    th = env.core.threads[0];
    width = round % 4 < 2 ? SizeDouble : SizeWord;
    reserved_va = atomic_slot_va(0, 0, round);
    head_va = atomic_slot_va(0, 1, round + 7);
    first = program_size(0);

    if (round < 8) begin
      int flushes;
      tb_op_t replacement;
      what = $sformatf("round %0d (LR killed, %0s after the flush)", round, round % 2 == 0 ? "SC" : "LR");
      env.add(0, with_operands(env.load(head_va, SizeDouble), 30, 0));
      env.add(0, env.lr(reserved_va, width));
      th.flush_plan[first + 1] = 4 + round % 3;
      flushes = th.directed_flushes;
      th.dispatch_enable = 1;
      while (th.directed_flushes == flushes) begin
        @(cycle_done);
        if (th.incarnation.exists(first + 1) && th.incarnation[first + 1].first_access >= 0) begin
          fail($sformatf("%0s: the LR read the cache behind an unfinished head", what));
        end
      end
      if (th.next_index != first + 1) fail($sformatf("%0s: the flush restarted at op %0d", what, th.next_index));
      if (round % 2 == 0) begin
        replacement = env.sc(reserved_va, width, fresh_value(env.translate(0, reserved_va)));
        replacement.pc = th.ops[first + 1].pc;
        th.ops[first + 1] = replacement;
      end else begin
        env.add(0, env.sc(reserved_va, width, fresh_value(env.translate(0, reserved_va))));
      end
      wait_thread_idle(0, 1000, what);
      wait_quiet(500);
      expect_sc(0, program_size(0) - 1, round % 2 == 0 ? 1 : 0, what);
    end else begin
      tb_flight lr;
      what = $sformatf("round %0d (interrupt naming the head)", round);
      env.add(0, env.lr(reserved_va, width));
      env.add(0, with_operands(env.load(head_va, SizeDouble), 30, 0));
      env.add(0, env.sc(reserved_va, width, fresh_value(env.translate(0, reserved_va))));
      th.interrupt_taken = -1;
      th.interrupt_plan[first + 1] = 18 + round % 4;
      run_thread(0, 1000, what);
      wait_quiet(500);
      lr = flight_of(0, first);
      if (th.interrupt_taken < 0 || th.interrupt_taken <= lr.commit_cycle) begin
        fail($sformatf("%0s: the interrupt in cycle %0d did not fall after the LR's commit in %0d", what,
                       th.interrupt_taken, lr.commit_cycle));
      end
      expect_sc(0, first + 2, 0, what);
    end
  end
  finish_checks();
  pass();
endtask

// B-2, THE LR WINDOW
// An L2 invalidation of the reserved line presented one to three cycles after
// the LR's cache read, and thread 1's store to another word of the line
// dispatched at offsets that move its line write across the LR's read. A
// notice or write that is taken at or after the LR's read must make the later
// SC fail. A write taken before the read leaves the reservation, and that SC
// must succeed.
task automatic test_b2_lr_window();
  int right_after;
  int notice_lags[$];
  int pending;
  int write_lags[$];
  int at_read;
  int iteration;
  atomic2_setup();
  start();
  right_after = 0;
  pending = 0;
  at_read = 0;
  iteration = 0;

  // notice after the read
  for (int round = 0; round < 12; round++) begin
    longint unsigned va;
    longint unsigned pa;
    longint taken;
    longint unsigned unused;
    int first;
    tb_flight lr;
    string what;
    va = atomic_slot_va(0, 0, iteration++);
    pa = env.translate(0, va);
    first = program_size(0);
    what = $sformatf("notice round %0d", round);
    env.add(0, env.lr(va, round % 2 == 0 ? SizeDouble : SizeWord));
    env.core.threads[0].dispatch_enable = 1;
    wait_dispatched(0, first, 200, what);
    lr = flight_of(0, first);
    wait_atomic_read(lr, 200, what);
    take_notice(pa >> LineOffW, InvalL2, 0, pa, lr.first_access + 1 + round % 3, taken, unused);
    if (taken == lr.first_access + 1) right_after++;
    notice_lags.push_back(int'(taken - lr.first_access));
    wait_thread_idle(0, 500, what);
    env.add(0, env.sc(va, round % 2 == 0 ? SizeDouble : SizeWord, fresh_value(pa)));
    wait_thread_idle(0, 500, what);
    wait_quiet(500);
    // an LR that read again after the notice holds a new reservation
    if (lr.last_read >= taken) begin
      note($sformatf("%0s: the LR read again in cycle %0d after the notice of %0d", what, lr.last_read, taken));
      continue;
    end
    expect_sc(0, first + 1, 1, $sformatf("%0s, LR read in cycle %0d, notice taken in %0d", what, lr.last_read, taken));
  end
  note($sformatf("%0d of 12 notices taken in the cycle after the LR's read, cycles from the read to each notice %p",
                 right_after, notice_lags));

  // thread 1's write across the read
  env.core.threads[0].dispatch_enable = 0;
  for (int offset = -8; offset <= 16; offset++) begin
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      longint unsigned va0;
      longint unsigned va1;
      longint unsigned pa;
      longint store_write;
      int lr_index;
      int store_index;
      int expected;
      tb_flight lr;
      tb_flight store;
      string what;
      va0 = atomic_slot_va(0, 0, iteration++);
      pa = env.translate(0, va0);
      va1 = share_with_other(va0 ^ 64'h8);
      lr_index = program_size(0);
      store_index = program_size(1);
      what = $sformatf("write offset %0d", offset);
      env.add(0, with_operands(env.lr(va0, SizeDouble), OperandWithDispatch, OperandWithDispatch));
      env.add(1, with_operands(env.store(va1, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
      if (offset >= 0) begin
        env.core.threads[0].dispatch_enable = 1;
        wait_cycles(offset);
        env.core.threads[1].dispatch_enable = 1;
      end else begin
        env.core.threads[1].dispatch_enable = 1;
        wait_cycles(-offset);
        env.core.threads[0].dispatch_enable = 1;
      end
      wait_thread_idle(0, 1000, what);
      wait_thread_idle(1, 1000, what);
      wait_quiet(500);
      lr = flight_of(0, lr_index);
      store = flight_of(1, store_index);
      store_write = first_write_after(1, pa >> LineOffW, store.commit_cycle);
      if (store_write < 0) fail($sformatf("%0s: thread 1's store was never written", what));
      if (store.commit_cycle < lr.last_read && store_write >= lr.last_read) begin
        pending++;
        write_lags.push_back(int'(store_write - lr.last_read));
      end
      if (store_write == lr.last_read) at_read++;

      env.add(0, env.sc(va0, SizeDouble, fresh_value(pa)));
      wait_thread_idle(0, 500, what);
      wait_quiet(500);
      expected = store_write >= lr.last_read ? 1 : 0;
      expect_sc(0, lr_index + 1, longint'(expected),
                $sformatf("%0s, LR read in cycle %0d, thread 1's write in %0d", what, lr.last_read, store_write));
      env.core.threads[0].dispatch_enable = 0;
      env.core.threads[1].dispatch_enable = 0;
    end
  end
  note($sformatf("%0d writes of thread 1 pending at the LR's read, %0d of them written in the read cycle, cycles from the read to each write %p",
                 pending, at_read, write_lags));
  if (pending == 0) fail("thread 1's store was never pending at the LR's read, so the case was not reached");
  finish_checks();
  pass();
endtask

// B-1, AN ATOMIC ON A READABLE LINE
// Each AMO, and each SC after an LR, finds its line present but not
// writable. It must make one ownership request for the line, no read
// request, and complete within the fill latency plus a fixed bound.
task automatic test_b1_atomic_readable();
  amo_func_e functions[4];
  int rounds;
  atomic2_setup();
  functions = '{AmoAdd, AmoSwap, AmoMaxu, AmoXor};
  start();
  rounds = 0;
  for (int thread = 0; thread < NumThreads; thread++) begin
    for (int round = 0; round < 12; round++) begin
      longint unsigned va;
      longint unsigned pa;
      longint unsigned line;
      longint from;
      int first;
      int own;
      int read;
      tb_flight atomic;
      mem_size_e width;
      string what;
      width = round % 2 == 0 ? SizeDouble : SizeWord;
      va = atomic_slot_va(thread, round % 2, round * 3 + 1);
      pa = env.translate(thread, va);
      line = pa >> LineOffW;
      first = program_size(thread);
      from = cycle;
      what = $sformatf("thread %0d round %0d", thread, round);
      if (round % 3 == 2) begin
        env.add(thread, env.lr(va, width));
        run_thread(thread, 500, {what, " LR"});
        env.core.threads[thread].dispatch_enable = 0;
      end
      env.l1.set_line(line, LineReadable);
      if (round % 3 == 2) env.add(thread, env.sc(va, width, fresh_value(pa), 0, 1'(round % 2)));
      else env.add(thread, env.amo(functions[round % 4], va, width, rng.next(), 1'(round % 2), 1'(round % 4 == 1)));
      run_thread(thread, 500, what);
      env.core.threads[thread].dispatch_enable = 0;
      wait_quiet(500);
      atomic = flight_of(thread, program_size(thread) - 1);
      own = 0;
      read = 0;
      foreach (env.l1.miss_log[entry]) begin
        if (env.l1.miss_log[entry].line != line || env.l1.miss_log[entry].cycle < from) continue;
        if (env.l1.miss_log[entry].kind == MissOwn) own++;
        else read++;
      end
      if (own != 1 || read != 0) begin
        fail($sformatf("%0s: %0s made %0d ownership and %0d read requests for its readable line, one ownership request expected",
                       what, atomic.text(), own, read));
      end
      if (atomic.done_cycle - atomic.head_cycle > longint'(knobs.fill_max + AtomicReadableBound)) begin
        fail($sformatf("%0s: %0s completed %0d cycles after reaching the ROB head, more than %0d", what, atomic.text(),
                       atomic.done_cycle - atomic.head_cycle, knobs.fill_max + AtomicReadableBound));
      end
      if (round % 3 == 2) expect_sc(thread, first + 1, 0, what);
      rounds++;
    end
  end
  note($sformatf("%0d atomics on readable lines, each with one ownership request", rounds));
  finish_checks();
  pass();
endtask

// A-14, A NOTICE THE CYCLE AFTER A COMMIT
// Loads A, M and B of thread 0, A and B on one line, M on another. With all
// three written back, A alone commits in cycle c-1 and a notice of the line,
// with another hart's write, is taken in c, while M is the ROB head. B must
// be named by the replay request of c+1 and return the new value. The snoop
// monitor checks the request, the model checks B's value.
task automatic test_a14_commit_notice();
  int exact;
  snoop_setup();
  snoop_start();
  exact = 0;
  for (int round = 0; round < 12; round++) begin
    tb_thread th;
    longint unsigned line_va;
    longint unsigned pa_b;
    longint unsigned new_value;
    longint taken;
    int first;
    tb_flight older;
    tb_flight younger;
    string what;
    th = env.core.threads[0];
    what = $sformatf("round %0d", round);
    line_va = env.normal_pages[0][round % 2] + longint'((round * 7 + 3) % LinesPerPage) * LineBytes;
    pa_b = env.translate(0, line_va + longint'((round % 2 == 0 ? 0 : 5) * WordBytes));
    th.commit_enable = 0;
    first = program_size(0);
    env.add(0, with_operands(env.load(line_va, SizeDouble), OperandWithDispatch, 0));
    env.add(0, with_operands(env.load(env.normal_pages[0][1 - round % 2] + longint'(round * 8), SizeDouble),
                             OperandWithDispatch, 0));
    env.add(0, with_operands(env.load(line_va + longint'((round % 2 == 0 ? 0 : 5) * WordBytes), SizeDouble),
                             OperandWithDispatch, 0));
    wait_done(0, first, first + 2, 200, what);

    // A alone commits
    knobs.commit_single = 1000;
    th.commit_enable = 1;
    @(cycle_done);
    th.commit_enable = 0;
    knobs.commit_single = 0;
    older = flight_of(0, first);
    younger = flight_of(0, first + 2);
    if (older.commit_cycle != cycle || flight_of(0, first + 1).commit_cycle >= 0) begin
      fail($sformatf("%0s: %0s committed in cycle %0d, not alone in %0d", what, older.text(), older.commit_cycle, cycle));
    end
    take_notice(pa_b >> LineOffW, InvalL2, 1, pa_b, cycle + 1, taken, new_value);
    if (taken == older.commit_cycle + 1) exact++;
    wait_cycles(2);
    th.commit_enable = 1;
    wait_thread_idle(0, 500, what);
    expect_named(younger, taken + 1);
    if (flight_of(0, first + 2).value != new_value) begin
      fail($sformatf("%0s: %0s returned %h after the write of cycle %0d, new value %h", what,
                     flight_of(0, first + 2).text(), flight_of(0, first + 2).value, taken, new_value));
    end
  end
  note($sformatf("%0d of 12 notices taken in the cycle after the commit of the older load", exact));
  if (exact == 0) fail("no notice was taken in the cycle after the older load's commit");
  snoop_finish(1);
endtask

task automatic run_atomic2_test(string name, output bit found);
  found = 1;
  case (name)
    "atomic_replay": test_atomic_replay();
    "b5_flush_keeps_reservation": test_b5_flush_keeps_reservation();
    "b5_flush_clears_reservation": test_b5_flush_clears_reservation();
    "b2_lr_window": test_b2_lr_window();
    "b1_atomic_readable": test_b1_atomic_readable();
    "a14_commit_notice": test_a14_commit_notice();
    default: found = 0;
  endcase
endtask
