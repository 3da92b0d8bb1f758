// STRICT-MODE ATOMICS
// Both threads run AMOs and LR/SC pairs on their own hot lines, and the L2
// invalidates those lines at fixed cycles of each thread's run, in the slots of
// the thread that holds them. The measured thread (+measured=N) runs its
// program alone, then beside the other thread's atomics on warm lines, and
// beside the same on absent lines with notices about twice as often. Its
// writebacks, completions (SC outcomes and AMO old values included) and taken
// notices must fall in the same cycles as in its run alone. With +other_plain
// the other thread runs the plain loads and stores of its mix only.
localparam int StrictAtomicOps = 360;
localparam int StrictAtomicLines = 8;
localparam int MeasuredNoticePeriod = 11;

// Atomics with plain ops between them. The plain ops keep off the atomic's own
// word, so no load waits for the commit of an atomic it follows.
function automatic void atomic_mix(longint unsigned lines[$], int count, bit plain_only, ref tb_op_t ops[$]);
  amo_func_e functions[9];
  functions = '{AmoSwap, AmoAdd, AmoXor, AmoAnd, AmoOr, AmoMin, AmoMax, AmoMinu, AmoMaxu};
  while (ops.size() < count) begin
    longint unsigned line;
    longint unsigned va;
    int word;
    int pick;
    mem_size_e size;
    tb_op_t op;
    line = lines[rng.range(0, lines.size() - 1)];
    word = rng.range(0, Banks - 1);
    size = rng.chance(300) ? SizeWord : SizeDouble;
    va = line + longint'(word * WordBytes) + (size == SizeWord && rng.chance(500) ? 4 : 0);
    pick = plain_only ? 9 : rng.range(0, 9);

    // LR, up to three plain ops, then SC, one in ten on another word
    if (pick < 4) begin
      ops.push_back(env.lr(va, size, 1'(rng.range(0, 1)), 1'(rng.range(0, 1))));
      repeat (rng.range(0, 3)) ops.push_back(plain_beside(lines, va));
      if (rng.chance(100)) va = lines[rng.range(0, lines.size() - 1)] + longint'((word + 1) % Banks * WordBytes);
      ops.push_back(env.sc(va, size, rng.next(), 1'(rng.range(0, 1)), 1'(rng.range(0, 1))));
    end else if (pick == 4) begin
      ops.push_back(env.sc(va, size, rng.next()));
    end else if (pick < 8) begin
      op = env.amo(functions[rng.range(0, 8)], va, size, rng.next());
      op.aq = 1'(rng.range(0, 1));
      op.rl = 1'(rng.range(0, 1));
      ops.push_back(op);
    end else begin
      repeat (rng.range(2, 4)) ops.push_back(plain_beside(lines, va));
    end
  end
  foreach (ops[index]) begin
    ops[index].base_delay = OperandWithDispatch;
    ops[index].data_delay = OperandWithDispatch;
  end
endfunction

function automatic tb_op_t plain_beside(longint unsigned lines[$], longint unsigned atomic_va);
  longint unsigned va;
  do begin
    va = lines[rng.range(0, lines.size() - 1)] + longint'(rng.range(0, Banks - 1) * WordBytes);
  end while ((va >> WordOffW) == (atomic_va >> WordOffW));
  if (rng.chance(350)) return env.store(va, SizeDouble, rng.next());
  return env.load(va, SizeDouble);
endfunction

// Hot lines spread over the pages, seven lines apart.
function automatic void hot_lines_of(longint unsigned pages[$], ref longint unsigned lines[$]);
  lines.delete();
  for (int line = 0; line < StrictAtomicLines; line++) begin
    lines.push_back(pages[line % pages.size()] + longint'(line * 7 % LinesPerPage) * LineBytes);
  end
endfunction

function automatic void push_notice(int thread, longint unsigned va);
  tb_notice_t notice;
  notice.due = cycle + 1;
  notice.line = env.translate(thread, va) >> LineOffW;
  notice.kind = InvalL2;
  notice.write = 0;
  env.l1.directed.push_back(notice);
endfunction

task automatic test_strict_trace_atomics();
  localparam int Runs = 3;
  string kinds[Runs];
  int other_periods[Runs];
  int measured;
  int other;
  bit other_plain;  // the other thread runs plain loads and stores only
  longint unsigned pages[Runs][$];
  longint unsigned other_lines[$];
  tb_op_t solo_ops[$];
  rob_id_t start_id;
  string traces[Runs][$];
  longint starts[Runs];
  int notices[Runs];
  int other_notices;
  int other_atomics;
  int sc_successes[Runs];
  int sc_failures[Runs];
  int differences;
  int total;
  string problem;
  measured = 1;
  void'($value$plusargs("measured=%d", measured));
  other_plain = $test$plusargs("other_plain");
  other = 1 - measured;
  if (other_plain) kinds = '{"alone", "plain", "plain misses"};
  else kinds = '{"alone", "atomics", "atomic misses"};
  other_periods = '{0, 9, 5};
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.walk_min = 6;
  knobs.walk_max = 6;
  knobs.fill_min = 10;
  knobs.fill_max = 10;
  knobs.tlb_entries = 3;
  knobs.bank_conflict = 1;
  env.tlb.set_capacity(3);

  // the other thread's pages, the measured thread's pages and a copy of them for each later run
  for (int page = 0; page < 4; page++) begin
    void'(env.map_page(other, 64'h4000_0000 + longint'(page) * PageBytes, PageOk));
    void'(env.map_page(measured, 64'h4100_0000 + longint'(page) * PageBytes, PageOk));
    pages[0].push_back(64'h4100_0000 + longint'(page) * PageBytes);
  end
  hot_lines_of(env.normal_pages[other], other_lines);
  for (int run = 1; run < Runs; run++) begin
    for (int page = 0; page < 4; page++) begin
      longint unsigned va;
      longint unsigned from;
      longint unsigned to;
      va = 64'h4200_0000 + longint'(run) * 64'h10_0000 + longint'(page) * PageBytes;
      to = env.map_page(measured, va, PageOk);
      pages[run].push_back(va);
      from = env.translate(measured, pages[0][page]);
      for (int line = 0; line < LinesPerPage; line++) env.l1.set_line((to >> LineOffW) + longint'(line), LineAbsent);
      for (int word = 0; word < PageBytes / 8; word++) begin
        env.set_dword(to + longint'(word * 8), env.memory.get_dword(from + longint'(word * 8)));
      end
      for (int line = 0; line < LinesPerPage; line++) begin
        env.l1.set_line((to >> LineOffW) + longint'(line), env.l1.line_state((from >> LineOffW) + longint'(line)));
      end
    end
  end
  begin
    longint unsigned lines[$];
    hot_lines_of(pages[0], lines);
    atomic_mix(lines, StrictAtomicOps, 0, solo_ops);
  end
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
  start_id = env.core.threads[measured].tail_id;
  start();
  set_mode(1);

  other_notices = 0;
  other_atomics = 0;
  for (int run = 0; run < Runs; run++) begin
    longint unsigned lines[$];
    int seen_notices;
    int seen_done;
    int next_notice;
    int next_other_notice;
    int other_first;

    // the same program, ROB IDs and PCs on this run's pages, an empty TLB and predictor
    foreach (solo_ops[index]) begin
      tb_op_t op;
      op = solo_ops[index];
      for (int page = 0; page < 4; page++) begin
        if ((op.va >> PageBits) == (pages[0][page] >> PageBits)) op.va = op.va - pages[0][page] + pages[run][page];
      end
      env.add(measured, op);
      env.core.threads[measured].ops[$].pc = solo_ops[index].pc;
    end
    hot_lines_of(pages[run], lines);
    env.core.threads[measured].tail_id = start_id;
    env.tlb.spaces[measured].cached.delete();
    csr_write('h018, 64'h3);
    wait_cycles(20);
    env.core.threads[measured].done_log.delete();
    env.core.threads[measured].keep_done = 1;

    // the other thread starts first, so that its traffic is in flight throughout
    other_first = program_size(other);
    next_other_notice = 0;
    if (run > 0) begin
      tb_op_t other_ops[$];
      if (run == 2) lines_absent(other);
      else randomize_lines(other);
      atomic_mix(other_lines, 4000, other_plain, other_ops);
      foreach (other_ops[index]) env.add(other, other_ops[index]);
      env.core.threads[other].dispatch_enable = 1;
      wait_cycles(200);
    end
    seen_notices = env.l1.inval_log.size();
    wait_slot_of(measured);

    // An atomic reads only in every fourth slot of its thread, so every run starts
    // in the same place of the eight-slot frame as the run alone.
    if (run > 0) while ((cycle + 1 - starts[0]) % (4 * NumThreads) != 0) @(cycle_done);
    env.core.threads[measured].dispatch_enable = 1;
    starts[run] = cycle + 1;
    next_notice = 1;
    notices[run] = 0;
    seen_done = 0;
    while (!env.core.threads[measured].finished()) begin
      @(cycle_done);

      // the measured thread's notices at fixed cycles of its run, the other's at its own period
      if (cycle + 1 == starts[run] + longint'(next_notice * MeasuredNoticePeriod)) begin
        push_notice(measured, lines[next_notice * 3 % lines.size()]);
        next_notice++;
      end
      if (run > 0 && ++next_other_notice == other_periods[run]) begin
        push_notice(other, other_lines[rng.range(0, other_lines.size() - 1)]);
        next_other_notice = 0;
      end

      for (; seen_done < env.core.threads[measured].done_log.size(); seen_done++) begin
        tb_done_t done;
        done = env.core.threads[measured].done_log[seen_done];
        traces[run].push_back($sformatf("%0s cycle %0d ROB %h data %h cause %0d", done.sq ? "completion" : "writeback",
                                        done.cycle - starts[run], done.rob_id, done.data, done.cause));
      end
      for (; seen_notices < env.l1.inval_log.size(); seen_notices++) begin
        tb_inval_log_t taken;
        taken = env.l1.inval_log[seen_notices];
        if (env.l1.line_thread(taken.line) != measured) begin
          other_notices++;
          continue;
        end
        traces[run].push_back($sformatf("notice cycle %0d line %h", taken.cycle - starts[run],
                                        (taken.line << LineOffW) & (PageBytes - 1)));
        notices[run]++;
      end
      if (run > 0 && env.core.threads[other].finished()) begin
        fail($sformatf("thread %0d's %0s traffic ended before thread %0d's program", other, kinds[run], measured));
      end
    end
    env.core.threads[measured].keep_done = 0;
    sc_successes[run] = 0;
    sc_failures[run] = 0;
    foreach (solo_ops[index]) begin
      tb_flight flight;
      if (solo_ops[index].op != OpSc) continue;
      flight = flight_of(measured, program_size(measured) - solo_ops.size() + index);
      if (flight.value == 0) sc_successes[run]++;
      else sc_failures[run]++;
    end

    if (run > 0) begin
      for (int index = other_first; index < env.core.threads[other].next_index; index++) begin
        if (is_atomic_op(env.core.threads[other].ops[index].op)) other_atomics++;
      end
      drop_unissued(other);
      run_programs();
    end
    note($sformatf("%0s: thread %0d took %0d notices, %0d SCs succeeded and %0d failed", kinds[run], measured,
                   notices[run], sc_successes[run], sc_failures[run]));
    wait_quiet(4000);
    env.core.threads[0].dispatch_enable = 0;
    env.core.threads[1].dispatch_enable = 0;
  end

  // the cases must have happened
  note($sformatf("thread %0d dispatched %0d atomics beside thread %0d and took %0d notices", other, other_atomics,
                 measured, other_notices));
  if (!other_plain && other_atomics < 100) fail($sformatf("thread %0d dispatched only %0d atomics", other, other_atomics));
  if (other_plain && other_atomics != 0) fail($sformatf("thread %0d dispatched %0d atomics", other, other_atomics));
  if (other_notices < 20) fail($sformatf("thread %0d took only %0d notices", other, other_notices));
  if (notices[0] < 10) fail($sformatf("thread %0d took only %0d notices alone", measured, notices[0]));
  if (sc_successes[0] == 0 || sc_failures[0] == 0) fail("the run alone needs both successful and failed SCs");
  if (env.l1.late_fills != 0) fail($sformatf("%0d fills came late, so the cache model coupled the threads", env.l1.late_fills));

  // every run against the run alone
  total = 0;
  for (int run = 1; run < Runs; run++) begin
    bit first;
    first = 1;
    differences = traces[0].size() > traces[run].size() ? traces[0].size() - traces[run].size() :
        traces[run].size() - traces[0].size();
    for (int index = 0; index < traces[0].size() && index < traces[run].size(); index++) begin
      if (traces[0][index] == traces[run][index]) continue;
      if (first) begin
        first = 0;
        note($sformatf("%0s: first difference at entry %0d: alone %0s, beside %0s", kinds[run], index,
                       traces[0][index], traces[run][index]));
      end
      differences++;
    end
    note($sformatf("thread %0d trace: %0d entries alone, %0d beside thread %0d %0s, %0d differences", measured,
                   traces[0].size(), traces[run].size(), other, kinds[run], differences));
    total += differences;
  end
  measure($sformatf("strict_trace_atomics_differences_thread%0d", measured), real'(total), 0.0, 0);
  problem = slot_summary();
  if (total != 0) begin
    fail($sformatf("thread %0d's trace differs in %0d entries beside thread %0d's traffic", measured, total, other));
  end
  if (problem != "") fail(problem);
  set_mode(0);
  finish_checks();
  pass();
endtask
