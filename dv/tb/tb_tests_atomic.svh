// HELPERS
function automatic longint unsigned atomic_slot_va(int thread, int page, int slot);
  return env.normal_pages[thread][page] + longint'(slot % LinesPerPage) * LineBytes +
      longint'((slot / LinesPerPage) % Banks) * WordBytes;
endfunction

// Thread 1 sees thread 0's page at its own VA, for stores to the same words.
longint unsigned shared_va[longint unsigned];

function automatic longint unsigned share_with_other(longint unsigned va0);
  longint unsigned page;
  page = env.translate(0, va0) >> PageBits;
  if (!shared_va.exists(page)) begin
    shared_va[page] = 64'h6000_0000 + longint'(shared_va.num()) * PageBytes;
    env.share_page(1, shared_va[page], page << PageBits);
  end
  return shared_va[page] + (va0 & (PageBytes - 1));
endfunction

task automatic run_thread(int thread, int limit, string what);
  env.core.threads[thread].dispatch_enable = 1;
  wait_thread_idle(thread, limit, what);
endtask

// First effective write of a thread to a line after a cycle, -1 for none.
function automatic longint first_write_after(int thread, longint unsigned line, longint after);
  foreach (env.l1.write_log[index]) begin
    if (env.l1.write_log[index].done && int'(env.l1.write_log[index].thread) == thread &&
        env.l1.write_log[index].line == line && env.l1.write_log[index].cycle > after) begin
      return env.l1.write_log[index].cycle;
    end
  end
  return -1;
endfunction

function automatic void expect_sc(int thread, int index, longint unsigned expected, string what);
  tb_flight flight;
  flight = flight_of(thread, index);
  if (flight == null) return;
  if (flight.value != expected) begin
    fail($sformatf("%0s: %0s returned %0d, %0d expected", what, flight.text(), flight.value, expected));
  end
endfunction

function automatic void expect_commits(int count);
  if (env.core.atomic_commits != count) begin
    fail($sformatf("%0d atomics committed, %0d expected", env.core.atomic_commits, count));
  end
endfunction

// EVERY AMO FUNCTION
// Word and double AMOs of every function with every aq and rl pair, on
// operands around the sign and width limits, each followed by loads of its
// word. The reference model checks every value and the final memory.
task automatic test_atomic_amo();
  amo_func_e functions[9];
  longint unsigned values[7];
  int amos;
  functions = '{AmoSwap, AmoAdd, AmoXor, AmoAnd, AmoOr, AmoMin, AmoMax, AmoMinu, AmoMaxu};
  values = '{64'h0, 64'h1, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0000_0000_7FFF_FFFF, 64'hFFFF_FFFF_8000_0000,
             64'h8000_0000_0000_0000, 64'h7FFF_FFFF_FFFF_FFFF};
  knobs.flush_mispredict = 2;
  env.standard_pages(2, 0, 0);
  amos = 0;
  for (int thread = 0; thread < NumThreads; thread++) begin
    int slot;
    slot = 0;
    foreach (functions[func]) begin
      for (int size = 0; size < 2; size++) begin
        for (int order = 0; order < 4; order++) begin
          longint unsigned va;
          longint unsigned old;
          longint unsigned operand;
          mem_size_e width;
          width = size == 0 ? SizeWord : SizeDouble;
          va = atomic_slot_va(thread, slot % 2, slot);
          if (width == SizeWord && rng.chance(500)) va += 4;
          old = rng.chance(700) ? values[rng.range(0, 6)] : rng.next();
          operand = rng.chance(700) ? values[rng.range(0, 6)] : rng.next();
          if (width == SizeWord && (va & 4) != 0) old = {old[31:0], 32'(rng.next())};
          env.set_dword(env.translate(thread, va & ~64'h7), old);
          env.add(thread, env.amo(functions[func], va, width, operand, 1'(order >> 1), 1'(order & 1)));
          env.add(thread, env.load(va, width, 1'(rng.range(0, 1))));
          env.add(thread, env.load(va & ~64'h7, SizeDouble));
          amos++;
          slot++;
        end
      end
    end
  end
  start();
  run_programs();
  finish_checks();
  expect_commits(amos);
  pass();
endtask

// LOST UPDATE
// Thread 0 swaps values into a word with AMOs while thread 1 keeps storing
// new values to it. Every byte of every value is written once only, so the
// RVWMO checker can place each write and finds any store that fell between
// an AMO's read and its write. The word must end as the last write.
task automatic test_atomic_lost_update();
  localparam int Amos = 80;
  localparam int Stores = 120;
  longint unsigned va0;
  longint unsigned va1;
  longint unsigned pa;
  longint unsigned line;
  longint last_store_write;
  longint last_amo_write;
  longint unsigned expected;
  longint unsigned seen;
  int held;
  knobs.evict_rate = 0;
  knobs.l2_inval_rate = 0;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  va0 = env.normal_pages[0][0] + 5 * LineBytes + 3 * WordBytes;
  va1 = share_with_other(va0);
  pa = env.translate(0, va0);
  line = pa >> LineOffW;
  env.set_dword(pa, 0);
  env.core.unchecked_words[pa >> WordOffW] = 1;
  for (int index = 0; index < Amos; index++) begin
    env.add(0, with_hold(env.amo(AmoSwap, va0, SizeDouble, 64'h8080_8080_8080_8080 + longint'(index) * 64'h0101_0101_0101_0101),
                         HoldNone, rng.range(0, 8)));
  end
  for (int index = 0; index < Stores; index++) begin
    env.add(1, with_hold(env.store(va1, SizeDouble, longint'(index + 1) * 64'h0101_0101_0101_0101), HoldNone, rng.range(0, 3)));
  end
  start();
  run_programs();
  wait_quiet(4000);

  last_store_write = -1;
  foreach (env.l1.write_log[index]) begin
    if (env.l1.write_log[index].done && env.l1.write_log[index].thread == 1 && env.l1.write_log[index].line == line) begin
      last_store_write = env.l1.write_log[index].cycle;
    end
  end
  last_amo_write = -1;
  expected = longint'(Stores) * 64'h0101_0101_0101_0101;
  held = 0;
  for (int index = 0; index < Amos; index++) begin
    tb_flight amo;
    amo = flight_of(0, index);
    if (amo.write_cycle > last_store_write && amo.write_cycle > last_amo_write) begin
      last_amo_write = amo.write_cycle;
      expected = amo.op.data;
    end
    for (int store = 0; store < Stores; store++) begin
      tb_flight other;
      other = flight_of(1, store);
      if (other.commit_cycle >= 0 && other.commit_cycle < amo.last_read &&
          first_write_after(1, line, other.commit_cycle) > amo.write_cycle) begin
        held++;
        break;
      end
    end
  end
  seen = env.memory.get_dword(pa);
  note($sformatf("%0d AMOs, %0d with a committed store of thread 1 held over their window", Amos, held));
  if (seen != expected) fail($sformatf("the word ends as %h, %h expected from the order of the writes", seen, expected));
  if (held == 0) fail("no AMO met a pending store of thread 1, so the case was not reached");

  // the model cannot order the two threads on this word, so it takes the value checked above
  blsu_ref_mem_set(0, pa, seen);
  finish_checks();
  expect_commits(Amos);
  pass();
endtask

// R-3
// An AMO of thread 0 and a store of thread 1 to its word, dispatched at
// offsets that move the store's line write across the AMO's cache read. A
// write taken in the read cycle or up to the AMO's write is a failure (the
// window check of the cache model), and so is a final value that does not
// follow the order of the two writes.
task automatic test_r3_atomic_read_cycle();
  int held;
  int near;
  int iteration;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
  start();
  held = 0;
  near = 0;
  iteration = 0;
  for (int offset = -10; offset <= 14; offset++) begin
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      longint unsigned va0;
      longint unsigned va1;
      longint unsigned pa;
      longint unsigned old;
      longint unsigned value;
      longint unsigned expected;
      longint store_write;
      int amo_index;
      int store_index;
      tb_flight amo;
      tb_flight store;
      va0 = atomic_slot_va(0, 0, iteration);
      va1 = share_with_other(va0);
      pa = env.translate(0, va0);
      old = env.memory.get_dword(pa);
      value = fresh_value(pa);
      env.core.unchecked_words[pa >> WordOffW] = 1;
      amo_index = program_size(0);
      store_index = program_size(1);
      env.add(0, with_operands(env.amo(AmoAdd, va0, SizeDouble, 64'h100), OperandWithDispatch, OperandWithDispatch));
      env.add(1, with_operands(env.store(va1, SizeDouble, value), OperandWithDispatch, OperandWithDispatch));
      if (offset >= 0) begin
        env.core.threads[0].dispatch_enable = 1;
        wait_cycles(offset);
        env.core.threads[1].dispatch_enable = 1;
      end else begin
        env.core.threads[1].dispatch_enable = 1;
        wait_cycles(-offset);
        env.core.threads[0].dispatch_enable = 1;
      end
      wait_thread_idle(0, 2000, "AMO");
      wait_thread_idle(1, 2000, "store");
      wait_quiet(500);
      amo = flight_of(0, amo_index);
      store = flight_of(1, store_index);
      store_write = first_write_after(1, pa >> LineOffW, store.commit_cycle);
      if (store_write < 0) fail($sformatf("thread 1's store of iteration %0d was never written", iteration));
      if (store.commit_cycle < amo.last_read && store_write > amo.write_cycle) held++;
      if (store_write >= amo.last_read - 2 && store_write <= amo.write_cycle + 2) near++;

      // the value the AMO read and the final word follow the order of the writes
      expected = store_write < amo.last_read ? value : old;
      if (amo.value != expected) begin
        fail($sformatf("offset %0d: %0s read %h, %h expected (its read in cycle %0d, thread 1's write in %0d)",
                       offset, amo.text(), amo.value, expected, amo.last_read, store_write));
      end
      expected = store_write < amo.last_read ? value + 64'h100 : value;
      if (env.memory.get_dword(pa) != expected) begin
        fail($sformatf("offset %0d: the word ends as %h, %h expected (AMO read %0d write %0d, thread 1's write %0d)",
                       offset, env.memory.get_dword(pa), expected, amo.last_read, amo.write_cycle, store_write));
      end
      blsu_ref_mem_set(0, pa, expected);
      iteration++;
    end
  end
  note($sformatf("%0d iterations, %0d with thread 1's committed store held over the AMO's window, %0d with its write within two cycles of the window",
                 iteration, held, near));
  if (held == 0) fail("thread 1's store was never pending at the AMO's read, so the case was not reached");
  finish_checks();
  expect_commits(iteration);
  pass();
endtask

// R-5
// Every ownership fill of the AMOs' line comes with an L2 invalidation that
// hands the line to another core. By the hold rule of the invalidation port
// each AMO reads again within 4 cycles of its fill and then holds the line
// through its write, so every AMO needs exactly one ownership request.
task automatic test_r5_atomic_ownership();
  localparam int Amos = 40;
  longint unsigned va;
  longint unsigned line;
  int requests;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.inval_after_own = 1000;
  knobs.fill_min = 10;
  knobs.fill_max = 10;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  va = env.normal_pages[0][1] + 7 * LineBytes;
  line = line_pa(0, va);
  env.l1.set_line(line, LineAbsent);
  for (int index = 0; index < Amos; index++) begin
    env.add(0, env.amo(index % 2 == 0 ? AmoAdd : AmoSwap, va + longint'((index % Banks) * WordBytes), SizeDouble,
                       rng.next()));
  end
  for (int index = 0; index < 100; index++) begin
    env.add(1, env.store(env.normal_pages[1][0] + longint'(rng.range(0, 511) * 8), SizeDouble, rng.next()));
  end
  start();
  run_programs();
  finish_checks();

  requests = 0;
  for (int index = 0; index < Amos; index++) begin
    tb_flight amo;
    longint from;
    longint fill;
    int own;
    amo = flight_of(0, index);
    from = index == 0 ? 0 : flight_of(0, index - 1).write_cycle;
    own = 0;
    fill = -1;
    foreach (env.l1.miss_log[entry]) begin
      if (env.l1.miss_log[entry].line == line && env.l1.miss_log[entry].cycle > from &&
          env.l1.miss_log[entry].cycle <= amo.write_cycle) begin
        own++;
        if (env.l1.miss_log[entry].kind != MissOwn) fail($sformatf("%0s made a read miss request", amo.text()));
      end
    end
    foreach (env.l1.fill_log[entry]) begin
      if (env.l1.fill_log[entry].line == line && env.l1.fill_log[entry].cycle < amo.last_read) fill = env.l1.fill_log[entry].cycle;
    end
    if (own != 1) fail($sformatf("%0s made %0d miss requests for its line, one expected", amo.text(), own));
    if (fill < 0 || amo.last_read - fill > OwnershipHoldCycles) begin
      fail($sformatf("%0s read in cycle %0d, more than %0d cycles after the fill in cycle %0d", amo.text(),
                     amo.last_read, OwnershipHoldCycles, fill));
    end
    requests += own;
  end
  note($sformatf("%0d AMOs on one line with %0d ownership requests, each read within %0d cycles of its fill",
                 Amos, requests, OwnershipHoldCycles));
  expect_commits(Amos);
  pass();
endtask

// LR AND SC
// A reservation that holds gives success, also across an interrupt taken
// between the LR and the SC. An L2 invalidation, an eviction or thread 1's
// write to the word between them gives failure, and so does an SC without an
// LR, a second SC and an SC to another line. A failed SC writes nothing (the
// cache model counts the writes).
task automatic test_atomic_lrsc();
  int slot;
  int checks;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
  start();
  slot = 0;
  checks = 0;
  for (int round = 0; round < 4; round++) begin
    for (int kind = 0; kind < 9; kind++) begin
      longint unsigned va;
      longint unsigned pa;
      longint unsigned value;
      mem_size_e width;
      int first;
      int expected;
      string what;
      width = round % 2 == 0 ? SizeDouble : SizeWord;
      va = atomic_slot_va(0, 0, slot++);
      pa = env.translate(0, va);
      value = fresh_value(pa);
      first = program_size(0);
      expected = 1;
      case (kind)
        0: begin
          what = "success";
          env.add(0, env.lr(va, width, 1'(round >> 1), 0));
          env.add(0, env.sc(va, width, value, 0, 1'(round >> 1)));
          run_thread(0, 500, what);
          expected = 0;
        end
        1, 2: begin
          longint taken;
          longint unsigned unused;
          what = kind == 1 ? "L2 invalidation" : "eviction";
          env.add(0, env.lr(va, width));
          run_thread(0, 500, what);
          take_notice(pa >> LineOffW, kind == 1 ? InvalL2 : InvalEvict, 0, pa, cycle, taken, unused);
          env.add(0, env.sc(va, width, value));
          run_thread(0, 500, what);
        end
        3: begin
          what = "thread 1's write";
          env.add(0, env.lr(va, width));
          run_thread(0, 500, what);
          env.core.unchecked_words[pa >> WordOffW] = 1;
          env.add(1, env.store(share_with_other(va), width, rng.next()));
          run_thread(1, 500, what);
          wait_quiet(500);
          env.add(0, env.sc(va, width, value));
          run_thread(0, 500, what);
        end
        4: begin
          int load_index;
          what = "interrupt";
          env.add(0, env.lr(va, width));
          load_index = program_size(0);
          env.add(0, with_hold(env.load(atomic_slot_va(0, 1, slot), SizeDouble), HoldOlderIdle, 0));
          env.add(0, env.sc(va, width, value));
          env.core.threads[0].interrupt_plan[load_index] = 2;
          run_thread(0, 500, what);
          if (env.core.threads[0].interrupt_taken < flight_of(0, first).commit_cycle) fail("the flush came before the LR's commit");
          expected = 0;
        end
        5: begin
          what = "SC without LR";
          env.add(0, env.sc(va, width, value));
          run_thread(0, 500, what);
        end
        6: begin
          what = "second SC";
          env.add(0, env.lr(va, width));
          env.add(0, env.sc(va, width, value));
          env.add(0, env.sc(va, width, ~value));
          run_thread(0, 500, what);
          expect_sc(0, first + 1, 0, what);
          checks++;
        end
        7: begin
          what = "SC to another line";
          env.add(0, env.lr(va, width));
          env.add(0, env.sc(atomic_slot_va(0, 1, slot), width, value));
          run_thread(0, 500, what);
        end
        default: begin
          what = "store of its own between";
          env.add(0, env.lr(va, width));
          env.add(0, env.store(va, width, ~value));
          env.add(0, env.sc(va, width, value));
          run_thread(0, 500, what);
          expected = -1;
        end
      endcase
      wait_quiet(500);
      if (expected >= 0) begin
        expect_sc(0, program_size(0) - 1, longint'(expected), what);
        checks++;
      end
    end
  end
  note($sformatf("%0d SC results checked", checks));
  finish_checks();
  pass();
endtask

// R-2
// An interrupt offered in every cycle from an atomic's completion to its
// commit, and before its completion. The core model commits the completed
// atomic first, so it runs exactly once, and the cache model counts its
// writes and checks atomic_busy_o from its first access to its commit.
task automatic test_r2_atomic_interrupt();
  localparam int Window = 10;
  int landed;
  int iterations;
  int atomics;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.threads[1].dispatch_enable = 0;
  start();
  landed = 0;
  iterations = 0;
  atomics = 0;
  for (int kind = 0; kind < 3; kind++) begin
    for (int delay = -Window; delay <= Window; delay++) begin
      tb_thread th;
      tb_flight atomic;
      longint unsigned va;
      longint unsigned pa;
      int index;
      int waited;
      th = env.core.threads[0];
      va = atomic_slot_va(0, 0, iterations);
      pa = env.translate(0, va);
      if (kind == 1) begin
        env.add(0, env.lr(va, SizeDouble));
        run_thread(0, 500, "LR before the SC");
        atomics++;
      end
      index = program_size(0);
      case (kind)
        0: env.add(0, env.amo(AmoAdd, va, SizeDouble, rng.next()));
        1: env.add(0, env.sc(va, SizeDouble, fresh_value(pa)));
        default: env.add(0, env.lr(va, SizeDouble));
      endcase
      env.add(0, env.load(atomic_slot_va(0, 1, iterations), SizeDouble));
      env.add(0, env.store(atomic_slot_va(0, 1, iterations + 1), SizeDouble, rng.next()));
      th.interrupt_taken = -1;
      if (delay < 0) begin
        // offered while the atomic is in flight, from its dispatch on
        th.interrupt_plan[index] = delay + Window + 1;
        run_thread(0, 1000, "atomic with an early interrupt");
      end else begin
        th.commit_enable = 0;
        th.dispatch_enable = 1;
        waited = 0;
        while (!th.incarnation.exists(index) || th.incarnation[index].done_cycle < 0) begin
          @(cycle_done);
          if (++waited > 500) fail("the atomic never completed");
        end
        atomic = th.incarnation[index];
        wait_cycles(delay);
        th.interrupt_cycle = cycle + 1;
        waited = 0;
        while (th.interrupt_taken < 0) begin
          @(cycle_done);
          if (++waited > 100) fail("the interrupt was never taken");
        end
        th.commit_enable = 1;
        wait_thread_idle(0, 1000, "ops after the interrupt");
        if (th.incarnation[index] != atomic) fail($sformatf("%0s was dispatched again after the interrupt", atomic.text()));
        if (atomic.commit_cycle != th.interrupt_taken) begin
          fail($sformatf("%0s committed in cycle %0d, not with the interrupt in %0d", atomic.text(), atomic.commit_cycle,
                         th.interrupt_taken));
        end
      end
      atomic = th.incarnation[index];
      if (atomic.first_access >= 0 && th.interrupt_taken >= 0 && th.interrupt_taken < atomic.commit_cycle) begin
        fail($sformatf("the interrupt in cycle %0d landed inside %0s (first access %0d, commit %0d)", th.interrupt_taken,
                       atomic.text(), atomic.first_access, atomic.commit_cycle));
      end
      if (th.interrupt_taken >= 0) landed++;
      wait_quiet(500);
      iterations++;
      atomics++;
    end
  end
  note($sformatf("%0d atomics, %0d interrupts taken around them", iterations, landed));
  if (landed != iterations) fail($sformatf("only %0d of %0d interrupts were taken", landed, iterations));
  finish_checks();
  expect_commits(atomics);
  pass();
endtask

// DR-1
// Loads behind an AMO, a failed SC and a successful SC of the same bytes,
// with the atomic's base late so that the load could otherwise pass it. The
// load must wait for the atomic's completion (checked at writeback) and
// return the memory value (checked by the model).
task automatic test_dr1_atomic_forward();
  int slot;
  knobs.flush_mispredict = 0;
  knobs.flush_interrupt = 0;
  env.standard_pages(2, 0, 0);
  for (int thread = 0; thread < NumThreads; thread++) begin
    slot = 0;
    for (int round = 0; round < 12; round++) begin
      longint unsigned va;
      longint unsigned other;
      int late;
      va = atomic_slot_va(thread, 0, slot++);
      other = atomic_slot_va(thread, 1, slot);
      late = rng.range(4, 12);

      // store, AMO, loads of the word and of its halves
      env.add(thread, with_operands(env.store(va, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
      env.add(thread, with_operands(env.amo(AmoAdd, va, SizeDouble, rng.next()), late, OperandWithDispatch));
      env.add(thread, with_operands(env.load(va, SizeDouble), OperandWithDispatch, OperandWithDispatch));
      env.add(thread, with_operands(env.load(va + 4, SizeWord, 1), OperandWithDispatch, OperandWithDispatch));

      // a word AMO and a double load over it
      env.add(thread, with_operands(env.amo(AmoSwap, va + 4, SizeWord, rng.next()), late, rng.range(1, 8)));
      env.add(thread, with_operands(env.load(va, SizeDouble), OperandWithDispatch, OperandWithDispatch));

      // a failed SC, then an LR and a successful SC, each followed by a load
      env.add(thread, with_operands(env.sc(other, SizeDouble, rng.next()), late, OperandWithDispatch));
      env.add(thread, with_operands(env.load(other, SizeDouble), OperandWithDispatch, OperandWithDispatch));
      env.add(thread, with_operands(env.lr(va, SizeDouble), OperandWithDispatch, OperandWithDispatch));
      env.add(thread, with_operands(env.sc(va, SizeDouble, rng.next()), late, OperandWithDispatch));
      env.add(thread, with_operands(env.load(va, SizeWord, 0), OperandWithDispatch, OperandWithDispatch));
    end
  end
  start();
  run_programs();
  finish_checks();
  pass();
endtask

// EXCEPTIONS
// Misaligned AMO and SC (cause 6) and LR (cause 4), and atomics on the
// page-fault and access-fault pages, between aligned atomics. The model
// checks cause and value, and the cache model fails a faulting atomic that
// read the cache.
task automatic test_atomic_exceptions();
  int faults;
  knobs.flush_mispredict = 0;
  knobs.flush_interrupt = 0;
  env.standard_pages(2, 0, 1);
  faults = 0;
  for (int thread = 0; thread < NumThreads; thread++) begin
    for (int round = 0; round < 24; round++) begin
      longint unsigned va;
      mem_size_e width;
      int pick;
      tb_op_t op;
      width = round % 2 == 0 ? SizeDouble : SizeWord;
      pick = round % 6;
      case (pick)
        0, 1: va = atomic_slot_va(thread, 0, round) + longint'(rng.range(1, size_bytes(width) - 1));
        2: va = env.fault_pages[thread][0] + longint'(rng.range(0, 63) * 8);
        3: va = env.access_pages[thread][0] + longint'(rng.range(0, 63) * 8);
        4: va = env.fault_pages[thread][0] + longint'(rng.range(0, 63) * 8 + 2);
        default: va = atomic_slot_va(thread, 1, round);
      endcase
      case (round % 3)
        0: op = env.amo(AmoOr, va, width, rng.next());
        1: op = env.sc(va, width, rng.next());
        default: op = env.lr(va, width);
      endcase
      if (pick != 5) faults++;
      env.add(thread, op);
      env.add(thread, env.load(atomic_slot_va(thread, 1, round + 32), SizeDouble));
      env.add(thread, env.amo(AmoMaxu, atomic_slot_va(thread, 1, round + 64), width, rng.next()));
    end
  end
  start();
  run_programs();
  finish_checks();
  if (env.core.threads[0].exceptions + env.core.threads[1].exceptions != faults) begin
    fail($sformatf("%0d exceptions taken, %0d expected", env.core.threads[0].exceptions + env.core.threads[1].exceptions,
                   faults));
  end
  pass();
endtask

task automatic run_atomic_test(string name, output bit found);
  found = 1;
  case (name)
    "atomic_amo": test_atomic_amo();
    "atomic_lost_update": test_atomic_lost_update();
    "r3_atomic_read_cycle": test_r3_atomic_read_cycle();
    "r5_atomic_ownership": test_r5_atomic_ownership();
    "atomic_lrsc": test_atomic_lrsc();
    "r2_atomic_interrupt": test_r2_atomic_interrupt();
    "dr1_atomic_forward": test_dr1_atomic_forward();
    "atomic_exceptions": test_atomic_exceptions();
    default: found = 0;
  endcase
endtask
