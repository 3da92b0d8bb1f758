// STRICT-MODE ATOMICS ON A SHARED LINE
localparam int ReviewFill = 2;  // ownership in the requester's next owned cycle
localparam int ReviewAmos = 24;
localparam int ReviewSpins = 400;

// One strict-mode pass of an atomic that misses for ownership, from the figures of
// the design's Atomics section: start slot wait, start to read, miss answer to the
// accepted request, fill, fill hold to the retried read, read to completion.
localparam int AmoPassCycles = 7 + 4 + 3 + ReviewFill + 11 + 6;

// A request of the other thread accepted before the read may still move the line
// once, which costs one more pass, and a read in the other thread's window is made
// again in the next frame.
localparam int AmoBound = 2 * AmoPassCycles + 8;

// X is placed writable in thread 1's ways once strict mode has taken effect.
task automatic review_strict_line(longint unsigned line);
  env.l1.set_line(line, LineWritable);
  env.l1.line_ways[line] = 1;
  env.l1.line_filler[line] = 1;
endtask

function automatic void review_strict_setup();
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = ReviewFill;
  knobs.fill_max = ReviewFill;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  env.l1.keep_read_log = 1;
  foreach (env.core.threads[thread]) env.core.threads[thread].dispatch_enable = 0;
endfunction

function automatic int review_not_writable(longint unsigned line, int thread, longint after);
  int count;
  count = 0;
  foreach (env.l1.write_log[index]) begin
    if (env.l1.write_log[index].line == line && int'(env.l1.write_log[index].thread) == thread &&
        !env.l1.write_log[index].done && env.l1.write_log[index].cycle >= after) count++;
  end
  return count;
endfunction

// Fails when an atomic of the thread has been at its turn for more than AmoBound
// cycles. Its turn starts with the dispatch of the first or the commit of the one before.
int review_next[NumThreads];  // first atomic of each thread not yet completed

function automatic void review_amo_progress(int thread, int first, int last, longint unsigned line,
                                            int bound = AmoBound);
  tb_thread th;
  tb_flight amo;
  longint turn;
  int next;
  th = env.core.threads[thread];
  next = review_next[thread];
  while (next <= last && th.incarnation.exists(next) && th.incarnation[next].done_cycle >= 0) next++;
  review_next[thread] = next;
  if (next > last || !th.incarnation.exists(next)) return;
  amo = th.incarnation[next];
  turn = amo.dispatch_cycle;
  if (next > first) turn = th.incarnation[next - 1].commit_cycle < 0 ? cycle : th.incarnation[next - 1].commit_cycle;
  if (cycle - turn > bound) begin
    fail($sformatf("%0s not completed %0d cycles after its turn in cycle %0d (first read %0d, last read %0d, %0d writes answered not writable since)",
                   amo.text(), cycle - turn, turn, amo.first_access, amo.last_read,
                   review_not_writable(line, thread, turn)));
  end
endfunction

// E-1
// Both threads stream AMOs to their own words of one line in strict mode, with
// ownership fills in the requester's next owned cycle, which moves the line between
// the threads' ways. Each AMO must complete within AmoBound cycles of its turn.
task automatic test_review_amo_streams();
  longint unsigned va0;
  longint unsigned va1;
  longint unsigned line;
  review_strict_setup();
  va0 = env.normal_pages[0][0] + 3 * LineBytes;
  va1 = share_with_other(va0) + 4 * WordBytes;
  line = line_pa(0, va0);
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  for (int index = 0; index < ReviewAmos; index++) begin
    env.add(0, with_operands(env.amo(AmoAdd, va0, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
    env.add(1, with_operands(env.amo(AmoAdd, va1, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
  end
  start();
  set_mode(1);
  review_strict_line(line);
  wait_slot_of(1);
  foreach (env.core.threads[thread]) env.core.threads[thread].dispatch_enable = 1;

  review_next = '{default: 0};
  while (!env.core.finished()) begin
    @(cycle_done);
    for (int thread = 0; thread < NumThreads; thread++) review_amo_progress(thread, 0, ReviewAmos - 1, line);
  end
  note($sformatf("%0d ownership fills of line %h, %0d writes of thread 0 and %0d of thread 1 answered not writable",
                 env.l1.fill_log.size(), line << LineOffW, review_not_writable(line, 0, 0),
                 review_not_writable(line, 1, 0)));
  finish_checks();
  expect_commits(2 * ReviewAmos);
  pass();
endtask

// E-2
// Thread 1 spins with loads on a lock word that sits in its ways while thread 0
// releases the lock with an amoswap. The swap must complete within AmoBound cycles
// of its dispatch, and thread 1 must read the old value and then only the new one.
task automatic test_review_lock_release();
  longint unsigned va0;
  longint unsigned va1;
  longint unsigned pa;
  longint unsigned line;
  longint unsigned locked;
  longint unsigned released;
  int old_seen;
  int new_seen;
  bit released_seen;
  tb_flight swap;
  review_strict_setup();
  va0 = env.normal_pages[0][0] + 5 * LineBytes + 2 * WordBytes;
  va1 = share_with_other(va0);
  pa = env.translate(0, va0);
  line = pa >> LineOffW;
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  locked = 64'h1;
  released = 64'h0;
  env.set_dword(pa, locked);
  env.core.unchecked_words[pa >> WordOffW] = 1;
  for (int index = 0; index < ReviewSpins; index++) begin
    env.add(1, with_operands(env.load(va1, SizeDouble), OperandWithDispatch, 0));
  end
  env.add(0, with_operands(env.amo(AmoSwap, va0, SizeDouble, released, 0, 1), OperandWithDispatch,
                           OperandWithDispatch));
  start();
  set_mode(1);
  review_strict_line(line);
  env.core.threads[1].dispatch_enable = 1;
  wait_cycles(24);
  env.core.threads[0].dispatch_enable = 1;

  review_next = '{default: 0};
  while (!env.core.finished()) begin
    @(cycle_done);
    review_amo_progress(0, 0, 0, line);
  end
  swap = flight_of(0, 0);
  if (swap.value != locked) fail($sformatf("%0s returned %h, the lock held %h", swap.text(), swap.value, locked));

  // spin values in program order: the old value, then only the new one
  old_seen = 0;
  new_seen = 0;
  released_seen = 0;
  for (int index = 0; index < ReviewSpins; index++) begin
    tb_flight load;
    load = flight_of(1, index);
    if (load.value == released) begin
      released_seen = 1;
      new_seen++;
    end else if (load.value == locked && !released_seen) begin
      old_seen++;
    end else begin
      fail($sformatf("%0s returned %h after %0d loads saw the release (lock %h, release %h)", load.text(), load.value,
                     new_seen, locked, released));
    end
  end
  note($sformatf("swap read %0d, written %0d, done %0d; thread 1 read the lock %0d times and the release %0d times; %0d writes of thread 0 answered not writable",
                 swap.first_access, swap.write_cycle, swap.done_cycle, old_seen, new_seen,
                 review_not_writable(line, 0, 0)));
  if (old_seen == 0 || new_seen == 0) fail("the spin did not overlap the swap, so the case was not reached");
  if (env.memory.get_dword(pa) != released) fail($sformatf("the lock ends as %h, %h expected",
                                                           env.memory.get_dword(pa), released));
  finish_checks();
  expect_commits(1);
  pass();
endtask

// SLOW OWNERSHIP
// Thread 0's miss requests are refused from their first presentation for about
// ClaimRefusalCycles cycles, so each of its ownership requests waits about as long
// as a 20-cycle L2 would take. Thread 1's requests are taken at once.
localparam int ClaimRefusalCycles = 18;
localparam int ClaimBound = AmoBound + 2 * (ClaimRefusalCycles + ReviewFill);

bit claim_refusing;
int claim_refused;
int claim_accepted;

task automatic claim_refusals(int thread);
  longint first;
  first = -1;
  claim_refused = 0;
  claim_accepted = 0;
  env.l1.refuse[thread] = 1;
  while (claim_refusing) begin
    @(cycle_done);
    if (miss_valid_o && miss_o.thread == thread_t'(thread)) begin
      if (miss_ready_i) begin
        claim_accepted++;
        first = -1;
        env.l1.refuse[thread] = 1;
      end else begin
        claim_refused++;
        if (first < 0) first = cycle;
        if (cycle - first >= ClaimRefusalCycles - 2) env.l1.refuse[thread] = 0;
      end
    end
  end
  env.l1.refuse[thread] = 0;
endtask

// H-1
// The AMO streams of review_amo_streams with thread 0's ownership requests refused
// for ClaimRefusalCycles cycles each. Every AMO must complete within ClaimBound
// cycles of its turn.
task automatic test_claim_amo_streams();
  longint unsigned va0;
  longint unsigned va1;
  longint unsigned line;
  review_strict_setup();
  va0 = env.normal_pages[0][0] + 3 * LineBytes;
  va1 = share_with_other(va0) + 4 * WordBytes;
  line = line_pa(0, va0);
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  for (int index = 0; index < ReviewAmos; index++) begin
    env.add(0, with_operands(env.amo(AmoAdd, va0, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
    env.add(1, with_operands(env.amo(AmoAdd, va1, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
  end
  start();
  set_mode(1);
  review_strict_line(line);
  wait_slot_of(1);
  claim_refusing = 1;
  fork
    claim_refusals(0);
  join_none
  foreach (env.core.threads[thread]) env.core.threads[thread].dispatch_enable = 1;

  review_next = '{default: 0};
  while (!env.core.finished()) begin
    @(cycle_done);
    for (int thread = 0; thread < NumThreads; thread++) begin
      review_amo_progress(thread, 0, ReviewAmos - 1, line, ClaimBound);
    end
  end
  claim_refusing = 0;
  note($sformatf("%0d ownership fills of line %h, %0d presentations of thread 0 refused and %0d taken",
                 env.l1.fill_log.size(), line << LineOffW, claim_refused, claim_accepted));
  if (claim_refused == 0) fail("no request of thread 0 was refused, so the case was not reached");
  finish_checks();
  expect_commits(2 * ReviewAmos);
  pass();
endtask

// H-1
// The lock release of review_lock_release with the swap's ownership requests refused
// for ClaimRefusalCycles cycles each. The swap must complete within ClaimBound cycles.
task automatic test_claim_lock_release();
  longint unsigned va0;
  longint unsigned va1;
  longint unsigned pa;
  longint unsigned line;
  longint unsigned locked;
  longint unsigned released;
  int old_seen;
  int new_seen;
  bit released_seen;
  tb_flight swap;
  review_strict_setup();
  va0 = env.normal_pages[0][0] + 5 * LineBytes + 2 * WordBytes;
  va1 = share_with_other(va0);
  pa = env.translate(0, va0);
  line = pa >> LineOffW;
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  locked = 64'h1;
  released = 64'h0;
  env.set_dword(pa, locked);
  env.core.unchecked_words[pa >> WordOffW] = 1;
  for (int index = 0; index < ReviewSpins; index++) begin
    env.add(1, with_operands(env.load(va1, SizeDouble), OperandWithDispatch, 0));
  end
  env.add(0, with_operands(env.amo(AmoSwap, va0, SizeDouble, released, 0, 1), OperandWithDispatch,
                           OperandWithDispatch));
  start();
  set_mode(1);
  review_strict_line(line);
  env.core.threads[1].dispatch_enable = 1;
  wait_cycles(24);
  claim_refusing = 1;
  fork
    claim_refusals(0);
  join_none
  env.core.threads[0].dispatch_enable = 1;

  review_next = '{default: 0};
  while (!env.core.finished()) begin
    @(cycle_done);
    review_amo_progress(0, 0, 0, line, ClaimBound);
  end
  claim_refusing = 0;
  swap = flight_of(0, 0);
  if (swap.value != locked) fail($sformatf("%0s returned %h, the lock held %h", swap.text(), swap.value, locked));

  old_seen = 0;
  new_seen = 0;
  released_seen = 0;
  for (int index = 0; index < ReviewSpins; index++) begin
    tb_flight load;
    load = flight_of(1, index);
    if (load.value == released) begin
      released_seen = 1;
      new_seen++;
    end else if (load.value == locked && !released_seen) begin
      old_seen++;
    end else begin
      fail($sformatf("%0s returned %h after %0d loads saw the release (lock %h, release %h)", load.text(), load.value,
                     new_seen, locked, released));
    end
  end
  note($sformatf("swap read %0d, written %0d, done %0d; thread 1 read the lock %0d times and the release %0d times; %0d presentations of thread 0 refused",
                 swap.first_access, swap.write_cycle, swap.done_cycle, old_seen, new_seen, claim_refused));
  if (claim_refused == 0) fail("no request of thread 0 was refused, so the case was not reached");
  if (old_seen == 0 || new_seen == 0) fail("the spin did not overlap the swap, so the case was not reached");
  if (env.memory.get_dword(pa) != released) fail($sformatf("the lock ends as %h, %h expected",
                                                           env.memory.get_dword(pa), released));
  finish_checks();
  expect_commits(1);
  pass();
endtask

// HEAD-LOAD HOLD
localparam longint ReviewNever = 64'h7FFF_FFFF_FFFF;
localparam int ReviewHoldCycles = 32;  // held through f+32

function automatic void review_head_setup();
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 4;
  knobs.fill_max = 4;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  env.l1.keep_read_log = 1;
endfunction

function automatic void review_notice(longint unsigned line, longint due, bit write, longint unsigned pa);
  tb_notice_t notice;
  notice.due = due;
  notice.line = line;
  notice.kind = InvalL2;
  notice.write = write;
  notice.pa = pa;
  notice.value = write ? fresh_value(pa) : 0;
  env.l1.directed.push_back(notice);
endfunction

function automatic longint review_line_read(longint unsigned line, int thread, longint after);
  foreach (env.l1.read_log[index]) begin
    if ((env.l1.read_log[index].pa >> LineOffW) == line && int'(env.l1.read_log[index].thread) == thread &&
        env.l1.read_log[index].cycle >= after) return env.l1.read_log[index].cycle;
  end
  return -1;
endfunction

function automatic int review_misses(longint unsigned line, longint after);
  int count;
  count = 0;
  foreach (env.l1.miss_log[index]) if (env.l1.miss_log[index].line == line && env.l1.miss_log[index].cycle >= after) count++;
  return count;
endfunction

// D-1
// A crossing head load of thread 0 misses on lines A and B. The L2 fills the two
// lines apart and removes the one present while the other is outstanding, with its
// notice 6 cycles after the fill. The load must be written back at most 4 cycles
// after the fill done that gives it its second line. In the second round B is
// present at the first pass and removed by a notice before the fill of A, so the
// second half is the kept one.
localparam int CrossingGap = 8;  // fill of one line to the release of the other's
localparam int CrossingRounds = 10;

task automatic test_review_head_crossing();
  review_head_setup();
  env.set_split_crossing();
  snoop_start();
  for (int order = 0; order < 2; order++) begin
    longint unsigned va;
    longint unsigned pa;
    longint unsigned line[2];
    longint filled[2];
    longint both;
    int seen;
    int fills;
    int first;
    int notices;
    tb_flight load;
    va = env.normal_pages[0][1] + longint'(5 + 4 * order) * LineBytes + LineBytes - 4;
    pa = env.translate(0, va);
    line[0] = pa >> LineOffW;
    line[1] = line[0] + 1;
    foreach (line[half]) env.l1.set_line(line[half], LineAbsent);
    filled = '{-1, -1};
    notices = env.l1.invalidations;
    if (order == 0) begin
      env.l1.fill_not_before[line[1]] = ReviewNever;
    end else begin
      env.l1.set_line(line[1], LineReadable);
      env.l1.fill_not_before[line[0]] = cycle + 30;
      review_notice(line[1], cycle + 15, 0, 0);
      filled[1] = cycle;
    end
    first = program_size(0);
    env.add(0, env.load(va, SizeDouble));
    while (!env.core.threads[0].incarnation.exists(first)) @(cycle_done);
    load = flight_of(0, first);

    both = -1;
    seen = env.l1.fill_log.size();
    fills = 0;
    while (load.done_cycle < 0) begin
      @(cycle_done);
      for (; seen < env.l1.fill_log.size(); seen++) begin
        tb_miss_log_t fill;
        fill = env.l1.fill_log[seen];
        for (int half = 0; half < 2; half++) begin
          if (fill.line != line[half]) continue;
          filled[half] = fill.cycle;
          fills++;
          env.l1.fill_not_before[line[half]] = ReviewNever;
          env.l1.fill_not_before[line[1 - half]] = fill.cycle + CrossingGap;
          review_notice(line[half], fill.cycle + 6, 0, 0);
          if (both < 0 && filled[1 - half] >= 0) both = fill.cycle;
        end
      end
      if (both >= 0 && cycle > both + 4) begin
        fail($sformatf("%0s not written back 4 cycles after the fill done in cycle %0d that gave it its second line (%0d fills, %0d misses)",
                       load.text(), both, fills, review_misses(line[0], 0) + review_misses(line[1], 0)));
      end
      if (fills > CrossingRounds) fail($sformatf("%0s not written back after %0d fills", load.text(), fills));
    end
    if (order == 1 && (fills != 1 || env.l1.invalidations == notices)) begin
      fail($sformatf("round 1: %0d fills, %0d notices taken, where one fill of A after the notice of B was the case",
                     fills, env.l1.invalidations - notices));
    end
    note($sformatf("%0s written back in cycle %0d, lines filled in %0d and %0d, %0d fills", load.text(),
                   load.done_cycle, filled[0], filled[1], fills));
    foreach (line[half]) env.l1.fill_not_before.delete(line[half]);
    wait_thread_idle(0, 300, $sformatf("crossing round %0d", order));
  end
  snoop_finish(1);
endtask

// D-2
// A younger load has the MSHR of line X, and the head load joins it in P3 in cycle
// p. The fill done comes in p (the registered-copy case) or in p+1, and after every
// fill of X a notice of X with another hart's write is presented 1 to 3 cycles later.
// The head must be written back 4 (shared) or 5 (strict) cycles after its first fill.
task automatic test_review_head_join();
  int rounds;
  rounds = 0;
  review_head_setup();
  snoop_start();
  for (int strict = 0; strict < 2; strict++) begin
    if (strict == 1) set_mode(1);
    for (int round = 0; round < 12; round++) begin
      int thread;
      int fill_offset;
      int notice_offset;
      int bound;
      int first;
      int waited;
      int seen;
      longint unsigned va;
      longint unsigned pa;
      longint unsigned line;
      longint read;
      longint first_fill;
      longint retry;
      tb_flight head;
      thread = round % 2;
      fill_offset = (round / 2) % 2;
      notice_offset = 1 + round / 4;
      bound = strict == 1 ? 5 : 4;
      va = env.normal_pages[thread][1] + longint'(strict * 12 + round) * LineBytes;
      pa = env.translate(thread, va);
      line = pa >> LineOffW;
      env.l1.set_line(line, LineAbsent);
      env.l1.fill_not_before[line] = ReviewNever;

      // head with a late base, younger load of the line at once
      first = program_size(thread);
      env.add(thread, with_operands(env.load(va, SizeDouble), 14, 0));
      env.add(thread, with_operands(env.load(va + 5 * WordBytes, SizeDouble), OperandWithDispatch, 0));
      while (!env.core.threads[thread].incarnation.exists(first)) @(cycle_done);
      head = flight_of(thread, first);
      read = -1;
      waited = 0;
      while (read < 0) begin
        @(cycle_done);
        read = first_read(pa, head.dispatch_cycle);
        if (++waited > 100) fail($sformatf("round %0d: %0s never read", round, head.text()));
      end
      if (review_misses(line, 0) != 1) fail($sformatf("round %0d: %0d miss requests for the line before the head's read",
                                                     round, review_misses(line, 0)));
      env.l1.fill_not_before[line] = read + 1 + fill_offset;

      // a notice after every fill of the line until the head is written back
      first_fill = -1;
      seen = env.l1.fill_log.size();
      waited = 0;
      while (head.done_cycle < 0) begin
        @(cycle_done);
        for (; seen < env.l1.fill_log.size(); seen++) begin
          if (env.l1.fill_log[seen].line != line) continue;
          if (first_fill < 0) first_fill = env.l1.fill_log[seen].cycle;
          review_notice(line, env.l1.fill_log[seen].cycle + notice_offset, 1, pa);
        end
        if (first_fill >= 0 && cycle > first_fill + bound) begin
          fail($sformatf("%0s mode round %0d: %0s (P3 in %0d) not written back %0d cycles after the fill done in %0d (%0d miss requests, notice %0d cycles after each fill)",
                         strict ? "strict" : "shared", round, head.text(), read + 1, bound, first_fill,
                         review_misses(line, 0), notice_offset));
        end
        if (++waited > 200) fail($sformatf("round %0d: %0s never filled", round, head.text()));
      end
      retry = first_read(pa, first_fill + 1);
      note($sformatf("%0s mode round %0d: thread %0d head P3 %0d, fill %0d, retry read %0d, writeback %0d",
                     strict ? "strict" : "shared", round, thread, read + 1, first_fill, retry, head.done_cycle));
      if (first_fill != read + 1 + fill_offset) note($sformatf("round %0d: fill moved to its thread's slot", round));
      env.l1.fill_not_before.delete(line);
      wait_thread_idle(thread, 300, $sformatf("round %0d", round));
      rounds++;
    end
  end
  note($sformatf("%0d rounds", rounds));
  snoop_finish(1);
endtask

// D-3
// Shared mode. Thread 0 streams loads that miss, one per line and each crossing a
// word, so it goes on misses and its owed picks set the debt bit, while thread 1 takes both
// pipes with hit loads. After every fill of the line of thread 0's head load a
// notice of that line is presented at once and held until taken. The hold must
// keep the line until the head's retry has read, so no head needs a second fill.
localparam int OwedLoads = 120;
localparam int OwedPartnerLoads = 9000;
localparam longint unsigned OwedMissVa = 64'h2000_0000;

function automatic longint unsigned review_head_line(tb_flight load);
  return env.translate(load.thread, load.op.va) >> LineOffW;
endfunction

task automatic test_review_head_owed();
  longint unsigned va;
  longint named[2];  // head at the end of the last two cycles, named[1] is rob_head_i of the cycle before
  int seen;
  int held_fills;
  int late_retries;
  int most;
  tb_flight waiting[$];
  longint waiting_fill[$];
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 1;
  knobs.fill_max = 1;
  env.standard_pages(3, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  env.l1.keep_read_log = 1;
  knobs.line_absent = 1000;
  for (int page = 0; page < 2; page++) void'(env.map_page(0, OwedMissVa + longint'(page) * PageBytes, PageOk));
  env.tlb.set_capacity(1024);
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();

  // Only the head reads its line, so its reads are told apart from the others.
  va = OwedMissVa + 4;
  for (int index = 0; index < OwedLoads; index++) begin
    env.add(0, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));
    va += LineBytes;
  end
  for (int index = 0; index < OwedPartnerLoads; index++) begin
    env.add(1, with_operands(env.load(env.normal_pages[1][rng.range(0, 2)] + longint'(rng.range(0, PageBytes / 8 - 1) * 8),
                                      SizeDouble), OperandWithDispatch, 0));
  end
  start();

  seen = 0;
  held_fills = 0;
  late_retries = 0;
  most = 0;
  named = '{-1, -1};
  while (!env.core.threads[0].finished()) begin
    tb_thread th;
    @(cycle_done);
    th = env.core.threads[0];

    // fills of the line of the head named in the cycle before
    for (; seen < env.l1.fill_log.size(); seen++) begin
      tb_miss_log_t fill;
      tb_flight head;
      fill = env.l1.fill_log[seen];
      if (named[1] < 0 || !th.incarnation.exists(int'(named[1]))) continue;
      head = th.incarnation[int'(named[1])];
      if (head.op.op != OpLoad || head.done_cycle >= 0 || fill.cycle != cycle) continue;
      if (review_head_line(head) != fill.line) continue;
      begin
        longint missed;
        missed = review_line_read(fill.line, 0, head.dispatch_cycle);
        if (missed < 0 || missed >= fill.cycle) continue;
      end
      held_fills++;
      foreach (waiting[index]) begin
        if (waiting[index] == head) begin
          fail($sformatf("head %0s needs another fill of line %h in cycle %0d after its fill in cycle %0d",
                         head.text(), fill.line << LineOffW, fill.cycle, waiting_fill[index]));
        end
      end
      waiting.push_back(head);
      waiting_fill.push_back(fill.cycle);
      review_notice(fill.line, fill.cycle + 1, 0, 0);
    end

    // writeback bound
    for (int index = 0; index < waiting.size();) begin
      if (waiting[index].done_cycle >= 0) begin
        longint gap;
        gap = waiting[index].done_cycle - waiting_fill[index];
        if (gap > most) most = int'(gap);
        if (gap > 4) late_retries++;
        waiting.delete(index);
        waiting_fill.delete(index);
      end else begin
        if (cycle > waiting_fill[index] + ReviewHoldCycles + 8) begin
          fail($sformatf("head %0s not written back %0d cycles after its fill in cycle %0d", waiting[index].text(),
                         cycle - waiting_fill[index], waiting_fill[index]));
        end
        index++;
      end
    end
    named[1] = named[0];
    named[0] = th.rob.size() > 0 ? th.rob[0].index : -1;
  end
  note($sformatf("%0d fills of a waiting head's line, %0d heads written back more than 4 cycles after it, the latest %0d",
                 held_fills, late_retries, most));
  if (held_fills == 0) fail("no fill of a waiting head's line, so the case was not reached");
  drop_unissued(1);
  finish_checks();
  pass();
endtask

// D-4
// Strict mode. Both threads' head loads miss on line X, which sits in a page of
// thread 0 shared with thread 1, and the L2 releases both fills together, so one
// thread's fill is followed by the other's in the next cycle. The second fill moves
// X out of the first thread's ways before its retry reads, which then misses. The
// specification's bound for that thread starts again from its next own fill of X,
// after which the other thread no longer fills X, so each head load must be
// written back 5 cycles after its last fill of X, with no fill of the other thread
// in between, and miss on X at most twice.
function automatic int review_thread_misses(longint unsigned line, int thread, longint after);
  int count;
  count = 0;
  foreach (env.l1.miss_log[index]) begin
    if (env.l1.miss_log[index].line == line && int'(env.l1.miss_log[index].thread) == thread &&
        env.l1.miss_log[index].cycle >= after) count++;
  end
  return count;
endfunction

localparam int SharedLineRounds = 8;

task automatic test_review_head_shared_line();
  int reached;
  longint unsigned vas[SharedLineRounds][NumThreads];
  review_head_setup();
  for (int round = 0; round < SharedLineRounds; round++) begin
    vas[round][0] = env.normal_pages[0][1] + longint'(round * 3 + 2) * LineBytes +
        longint'(rng.range(0, Banks - 1)) * WordBytes;
    vas[round][1] = share_with_other(vas[round][0] & ~longint'(LineBytes - 1)) +
        longint'(rng.range(0, Banks - 1)) * WordBytes;
  end
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  snoop_start();
  set_mode(1);
  reached = 0;
  for (int round = 0; round < SharedLineRounds; round++) begin
    longint unsigned va[NumThreads];
    longint unsigned line;
    longint start;
    int first[NumThreads];
    int waited;
    tb_flight load[NumThreads];
    va = vas[round];
    line = line_pa(0, va[0]);
    env.l1.set_line(line, LineAbsent);
    env.l1.fill_not_before[line] = ReviewNever;
    start = cycle;
    for (int thread = 0; thread < NumThreads; thread++) begin
      first[thread] = program_size(thread);
      env.add(thread, env.load(va[thread], SizeDouble));
    end
    waited = 0;
    while (review_thread_misses(line, 0, start) == 0 || review_thread_misses(line, 1, start) == 0) begin
      @(cycle_done);
      if (++waited > 200) fail($sformatf("round %0d: the two threads' misses on line %h were not both presented",
                                         round, line << LineOffW));
    end
    env.l1.fill_not_before[line] = cycle + 2 + round % 2;
    for (int thread = 0; thread < NumThreads; thread++) load[thread] = flight_of(thread, first[thread]);

    waited = 0;
    while (load[0].done_cycle < 0 || load[1].done_cycle < 0) begin
      @(cycle_done);
      if (++waited > 300) fail($sformatf("round %0d: the head loads on line %h were not written back", round,
                                         line << LineOffW));
    end

    for (int thread = 0; thread < NumThreads; thread++) begin
      longint own;
      longint other;
      int misses;
      own = -1;
      other = -1;
      foreach (env.l1.fill_log[index]) begin
        if (env.l1.fill_log[index].line != line || env.l1.fill_log[index].cycle < start ||
            env.l1.fill_log[index].cycle > load[thread].done_cycle) continue;
        if (int'(env.l1.fill_log[index].thread) == thread) own = env.l1.fill_log[index].cycle;
        else other = env.l1.fill_log[index].cycle;
      end
      misses = review_thread_misses(line, thread, start);
      if (misses > 1) reached++;
      if (own < 0) begin
        fail($sformatf("round %0d: %0s written back with no fill of its own thread", round, load[thread].text()));
      end else if (load[thread].done_cycle > own + 5) begin
        fail($sformatf("round %0d: %0s written back in cycle %0d, its last fill done was in cycle %0d",
                       round, load[thread].text(), load[thread].done_cycle, own));
      end
      if (other > own) begin
        fail($sformatf("round %0d: %0s written back after a fill of the other thread in cycle %0d, past its own in %0d",
                       round, load[thread].text(), other, own));
      end
      if (misses > 2) begin
        fail($sformatf("round %0d: %0s missed on line %h %0d times", round, load[thread].text(), line << LineOffW,
                       misses));
      end
      note($sformatf("round %0d: %0s, %0d misses, last own fill %0d, writeback %0d", round, load[thread].text(),
                     misses, own, load[thread].done_cycle));
    end
    env.l1.fill_not_before.delete(line);
    for (int thread = 0; thread < NumThreads; thread++) wait_thread_idle(thread, 300, $sformatf("round %0d", round));
  end
  note($sformatf("a head load missed again after the other thread's fill in %0d of %0d rounds", reached,
                 SharedLineRounds));
  if (reached == 0) fail("no head load missed again after the other thread's fill, so the case was not reached");
  snoop_finish(1);
endtask

task automatic run_review_test(string name, output bit found);
  found = 1;
  case (name)
    "review_amo_streams": test_review_amo_streams();
    "review_lock_release": test_review_lock_release();
    "claim_amo_streams": test_claim_amo_streams();
    "claim_lock_release": test_claim_lock_release();
    "review_head_crossing": test_review_head_crossing();
    "review_head_join": test_review_head_join();
    "review_head_owed": test_review_head_owed();
    "review_head_shared_line": test_review_head_shared_line();
    default: found = 0;
  endcase
endtask
