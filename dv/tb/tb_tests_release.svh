// SHARED HELPERS
localparam longint ReleaseNever = 64'h7FFF_FFFF_FFFF;

function automatic void release_directed_setup(int fill);
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = fill;
  knobs.fill_max = fill;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  env.l1.keep_read_log = 1;
endfunction

function automatic longint release_fill_of(longint unsigned line, longint after);
  foreach (env.l1.fill_log[index]) begin
    if (env.l1.fill_log[index].line == line && env.l1.fill_log[index].cycle >= after) return env.l1.fill_log[index].cycle;
  end
  return -1;
endfunction

function automatic longint release_notice_taken(longint unsigned line, longint after);
  foreach (env.l1.inval_log[index]) begin
    if (env.l1.inval_log[index].line == line && env.l1.inval_log[index].cycle >= after) return env.l1.inval_log[index].cycle;
  end
  return -1;
endfunction

function automatic longint release_write_of(int thread, longint unsigned line, longint after, int done);
  foreach (env.l1.write_log[index]) begin
    if (int'(env.l1.write_log[index].thread) == thread && env.l1.write_log[index].line == line &&
        env.l1.write_log[index].cycle > after && (done < 0 || int'(env.l1.write_log[index].done) == done)) begin
      return env.l1.write_log[index].cycle;
    end
  end
  return -1;
endfunction

function automatic longint release_miss_of(longint unsigned line, miss_kind_e kind, longint after);
  foreach (env.l1.miss_log[index]) begin
    if (env.l1.miss_log[index].line == line && env.l1.miss_log[index].kind == kind &&
        env.l1.miss_log[index].cycle > after) return env.l1.miss_log[index].cycle;
  end
  return -1;
endfunction

// C-3
// A load of one thread misses on line X, and a store of the other thread to X is
// committed. The fill done of the load's MSHR is placed 1 to JoinOffsets cycles after
// that commit, which moves it across the cycle in which the CSB's write miss reaches
// the miss table. A CSB that joined the MSHR retries its write before it asks for
// ownership, and one that came after the fill asks for ownership at once, so the
// smallest offset that joins is the join in the fill cycle, and the offset below it
// must not join. A notice of X one cycle after the fill must wait for the retry.
localparam int JoinOffsets = 10;
localparam int JoinStoreBound = 300;

task automatic test_c3_csb_fill_join();
  longint unsigned shared_base;
  int line_index;
  int first_join[NumThreads];
  int last_miss[NumThreads];
  bit order_broken;
  release_directed_setup(2);
  shared_base = share_with_other(env.normal_pages[0][1]);
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  snoop_start();
  line_index = 0;
  order_broken = 0;
  for (int writer = 0; writer < NumThreads; writer++) begin
    first_join[writer] = -1;
    last_miss[writer] = -1;
    for (int offset = 1; offset <= JoinOffsets; offset++) begin
      int reader;
      int first;
      int waited;
      longint unsigned reader_va;
      longint unsigned writer_va;
      longint unsigned pa;
      longint unsigned line;
      longint requested;
      longint committed;
      longint refused;
      longint fill;
      longint retry;
      longint owned;
      longint written;
      longint taken;
      bit joined;
      tb_flight store;
      reader = 1 - writer;
      line_index++;
      reader_va = (reader == 0 ? env.normal_pages[0][1] : shared_base) + longint'(line_index) * LineBytes;
      writer_va = (writer == 0 ? env.normal_pages[0][1] : shared_base) + longint'(line_index) * LineBytes;
      pa = env.translate(reader, reader_va);
      line = pa >> LineOffW;
      env.l1.set_line(line, LineAbsent);
      env.l1.fill_not_before[line] = ReleaseNever;

      // The older store keeps the reader's load off the ROB head, so only the CSB holds X.
      env.add(reader, with_operands(env.store(env.normal_pages[reader][0] + longint'(line_index) * LineBytes,
                                              SizeDouble, rng.next()), OperandWithDispatch, 60));
      env.add(reader, with_operands(env.load(reader_va + 2 * WordBytes, SizeDouble), OperandWithDispatch, 0));
      requested = -1;
      waited = 0;
      while (requested < 0) begin
        @(cycle_done);
        requested = release_miss_of(line, MissRead, 0);
        if (++waited > 100) fail($sformatf("writer %0d offset %0d: no read miss for line %h", writer, offset, line << LineOffW));
      end

      first = program_size(writer);
      env.add(writer, with_operands(env.store(writer_va + 5 * WordBytes, SizeDouble, rng.next()), OperandWithDispatch,
                                    OperandWithDispatch));
      while (!env.core.threads[writer].incarnation.exists(first)) @(cycle_done);
      store = flight_of(writer, first);
      waited = 0;
      while (store.commit_cycle < 0) begin
        @(cycle_done);
        if (++waited > 100) fail($sformatf("writer %0d offset %0d: %0s never committed", writer, offset, store.text()));
      end
      committed = store.commit_cycle;
      env.l1.fill_not_before[line] = committed + offset;
      review_notice(line, committed + offset + 1, 1, pa);

      written = -1;
      waited = 0;
      while (written < 0) begin
        @(cycle_done);
        written = release_write_of(writer, line, committed, 1);
        if (++waited > JoinStoreBound) begin
          fail($sformatf("writer %0d offset %0d: %0s not written %0d cycles after its commit (fill %0d, ownership request %0d)",
                         writer, offset, store.text(), JoinStoreBound, release_fill_of(line, requested),
                         release_miss_of(line, MissOwn, committed)));
        end
      end
      refused = release_write_of(writer, line, committed, 0);
      fill = release_fill_of(line, requested);
      if (fill != committed + offset) begin
        fail($sformatf("writer %0d offset %0d: fill done of line %h in cycle %0d, %0d placed", writer, offset,
                       line << LineOffW, fill, committed + offset));
      end
      retry = release_write_of(writer, line, refused, -1);
      owned = release_miss_of(line, MissOwn, refused);
      joined = refused >= 0 && refused < fill && retry >= 0 && (owned < 0 || retry < owned);
      taken = release_notice_taken(line, fill);
      note($sformatf("writer %0d offset %0d: commit %0d, refused write %0d, fill %0d, retry %0d, ownership request %0d, notice taken %0d, %0s",
                     writer, offset, committed, refused, fill, retry, owned, taken, joined ? "joined" : "not joined"));
      if (refused < 0) fail($sformatf("writer %0d offset %0d: the first write to line %h was not refused", writer, offset,
                                      line << LineOffW));
      if (joined) begin
        if (retry <= fill || retry > fill + 4) begin
          fail($sformatf("writer %0d offset %0d: CSB retry in cycle %0d after the fill done it joined in cycle %0d, 1 to 4 cycles expected",
                         writer, offset, retry, fill));
        end
        if (taken >= 0 && taken < retry) begin
          fail($sformatf("writer %0d offset %0d: notice of line %h taken in cycle %0d, before the CSB's retried write in cycle %0d",
                         writer, offset, line << LineOffW, taken, retry));
        end
        if (first_join[writer] < 0) first_join[writer] = offset;
      end else begin
        if (first_join[writer] >= 0) order_broken = 1;
        last_miss[writer] = offset;
      end
      env.l1.fill_not_before.delete(line);
      wait_thread_idle(reader, 400, $sformatf("writer %0d offset %0d reader", writer, offset));
      wait_thread_idle(writer, 400, $sformatf("writer %0d offset %0d writer", writer, offset));
      wait_quiet(400);
    end
  end

  // The boundary of the sweep is the fill-cycle join.
  for (int writer = 0; writer < NumThreads; writer++) begin
    note($sformatf("thread %0d CSB: last offset without a join %0d, first offset with one %0d", writer,
                   last_miss[writer], first_join[writer]));
    if (first_join[writer] < 0 || last_miss[writer] < 0 || first_join[writer] != last_miss[writer] + 1) begin
      fail($sformatf("thread %0d CSB: the sweep did not show the join in the fill cycle (last offset without a join %0d, first with one %0d)",
                     writer, last_miss[writer], first_join[writer]));
    end
  end
  if (order_broken) fail("a CSB write miss joined at an offset below one where it did not");
  snoop_finish(1);
endtask

// F-1
// Thread 0 streams loads to new lines and is on misses. Thread 1 runs short bursts of
// loads on bank 0, which the fills of thread 0 answer busy, and then holds no LQ entry
// for IdleGap cycles. In those idle spans thread 1 has no ready load, so the quiet masks
// do not apply and thread 0 must run at its solo rate. Spans whose last busy answer to
// thread 1 lies within the 127-cycle count reach the case.
localparam int IdleBursts = 10;
localparam int IdleBurstLoads = 24;
localparam int IdleGap = 300;
localparam int IdleSoloCycles = 1500;
localparam int IdleSettle = 4;  // status_o is registered and the last commit frees the entries
localparam int IdleQuietCycles = 127;
localparam int IdleLoads = 12000;

task automatic test_f1_idle_partner();
  int solo_loads;
  int span_loads;
  int span_cycles;
  int spans;
  int reached;
  int burst_loads;
  int burst_cycles;
  longint last_busy;
  longint span_start;
  bit in_span;
  bit read_last[LoadPipes];
  thread_t thread_last[LoadPipes];
  real solo_rate;
  real span_rate;
  fair_setup(IdleLoads / LinesPerPage + 1);
  knobs.bank_conflict = 1;
  fair_stride_loads(0, IdleLoads);

  // thread 0 alone
  wait_cycles(300);
  solo_loads = 0;
  repeat (IdleSoloCycles) begin
    @(cycle_done);
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (load_wb_valid_o[pipe] && load_wb_o[pipe].thread == thread_t'(0)) solo_loads++;
    end
  end
  solo_rate = real'(solo_loads) / real'(IdleSoloCycles);

  for (int burst = 0; burst < IdleBursts; burst++) begin
    for (int index = 0; index < IdleBurstLoads; index++) begin
      tb_op_t op;
      op = env.load(env.normal_pages[1][rng.range(0, 2)] + longint'(rng.range(0, LinesPerPage - 1) * LineBytes),
                    SizeDouble);
      if (index == 0 && burst > 0) op = with_hold(op, HoldOlderIdle, IdleGap);
      env.add(1, with_operands(op, OperandWithDispatch, 0));
    end
  end

  last_busy = -1000;
  in_span = 0;
  spans = 0;
  reached = 0;
  span_loads = 0;
  span_cycles = 0;
  burst_loads = 0;
  burst_cycles = 0;
  read_last = '{default: 0};
  while (!env.core.threads[1].finished()) begin
    @(cycle_done);
    if (env.core.threads[0].finished()) fail("thread 0's miss stream ran dry beside the bursts");
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (read_last[pipe] && thread_last[pipe] == thread_t'(1) && cache_rd_resp_i[pipe].status == CacheBusy) begin
        last_busy = cycle;
      end
      read_last[pipe] = cache_rd_valid_o[pipe];
      thread_last[pipe] = cache_rd_o[pipe].thread;
    end

    // spans with no LQ entry of thread 1, less their first cycles
    if (status_o[1].lq == 0 && !in_span) begin
      in_span = 1;
      span_start = cycle;
      spans++;
      if (cycle - last_busy <= IdleQuietCycles) reached++;
    end else if (status_o[1].lq != 0) begin
      in_span = 0;
    end
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (load_wb_valid_o[pipe] && load_wb_o[pipe].thread == thread_t'(0)) begin
        if (in_span && cycle >= span_start + IdleSettle && span_start - last_busy <= IdleQuietCycles) span_loads++;
        if (!in_span) burst_loads++;
      end
    end
    if (in_span && cycle >= span_start + IdleSettle && span_start - last_busy <= IdleQuietCycles) span_cycles++;
    if (!in_span) burst_cycles++;
  end

  span_rate = span_cycles == 0 ? 0.0 : real'(span_loads) / real'(span_cycles);
  note($sformatf("thread 0 alone %0.3f loads per cycle, beside bursts %0.3f, beside an idle thread 1 after a busy answer %0.3f (%0d cycles)",
                 solo_rate, burst_cycles == 0 ? 0.0 : real'(burst_loads) / real'(burst_cycles), span_rate, span_cycles));
  note($sformatf("%0d idle spans, %0d opened within %0d cycles of a busy answer to thread 1", spans, reached,
                 IdleQuietCycles));
  if (reached < IdleBursts / 2) fail($sformatf("only %0d idle spans followed a busy answer to thread 1", reached));
  info_measure("f1_idle_partner_solo_rate", solo_rate);
  measure("f1_idle_partner", span_rate / solo_rate, FairRatio, 1);
  if (span_rate < FairRatio * solo_rate) begin
    fail($sformatf("thread 0 on misses ran at %0.3f of its solo rate beside an idle thread 1, %0.2f expected",
                   span_rate / solo_rate, FairRatio));
  end
  drop_unissued(0);
  run_programs();
  finish_checks();
  pass();
endtask

// F-3
// Thread 1 runs an AMO on bank 2, where thread 0 has no load, between groups of 40 loads
// on bank 5. It dispatches them faster than the one pipe that takes bank 5 picks them,
// and the group is long enough for its loads to commit behind it, so loads of thread 1
// wait on bank 5 at every start. Thread 0 runs AMOs on bank 5 only. The testbench models one budget shared by both
// threads from the held cycles seen at the read port (two cycles before each atomic
// read). An AMO of thread 0 that meets a ready load of thread 1 while that shared budget
// is below full reaches the case, since a shared budget would hold it back. It must
// start only on a full budget of its own (no closer than 16 cycles after thread 0's
// last held cycle) and no later than one access of thread 1 and the offer and start of
// its own (BudgetStart) after that budget is full (32 cycles after its last held cycle).
localparam int BudgetGroups = 400;
localparam int BudgetLoads = 40;
localparam int BudgetAmos = 120;
localparam int BudgetFull = 32;
localparam int BudgetHeld = 16;
localparam int BudgetReadAfterHeld = 2;
localparam int BudgetStart = 4;
localparam int BudgetReached = 12;

task automatic test_f3_atomic_budget();
  int based_by[longint];
  int read_by[longint];
  int shared_budget[longint];
  bit held_at[longint];
  int based;
  int read;
  int budget;
  int next;
  int reached;
  int contested_count;
  int checked;
  int closest;
  int latest;
  int longest_other;
  longint last_held;
  tb_thread th;
  tb_thread partner;
  fair_setup(1);
  env.core.keep_flights = 1;
  for (int group = 0; group < BudgetGroups; group++) begin
    env.add(1, with_operands(env.amo(AmoAdd, env.normal_pages[1][rng.range(0, 2)] +
                                     longint'(rng.range(0, LinesPerPage - 1) * LineBytes) + 2 * WordBytes, SizeDouble,
                                     rng.next()), OperandWithDispatch, OperandWithDispatch));
    for (int load = 0; load < BudgetLoads; load++) begin
      env.add(1, with_operands(env.load(env.normal_pages[1][rng.range(0, 2)] +
                                        longint'(rng.range(0, LinesPerPage - 1) * LineBytes) + 5 * WordBytes,
                                        SizeDouble), OperandWithDispatch, 0));
    end
  end

  // Every load of thread 1 hits and reads once, so loads with their base less loads read
  // are the loads waiting for a pick (a read comes two cycles after its pick). Both counts
  // start before thread 1's first dispatch, and thread 0's AMOs come 200 cycles later.
  th = env.core.threads[0];
  partner = env.core.threads[1];
  based = 0;
  read = 0;
  budget = BudgetFull;
  next = -1;
  reached = 0;
  contested_count = 0;
  checked = 0;
  closest = 1000;
  latest = 0;
  longest_other = 0;
  last_held = -1;
  while (next < program_size(0)) begin
    @(cycle_done);
    if (partner.finished()) fail("thread 1's program ran dry");
    if (next < 0 && cycle >= 200) begin
      next = program_size(0);
      for (int index = 0; index < BudgetAmos; index++) begin
        env.add(0, with_operands(env.amo(AmoAdd, env.normal_pages[0][rng.range(0, 2)] +
                                         longint'(rng.range(0, LinesPerPage - 1) * LineBytes) + 5 * WordBytes,
                                         SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
      end
    end
    foreach (partner.rob[position]) begin
      if (partner.rob[position].op.op == OpLoad && partner.rob[position].base_cycle == cycle) based++;
    end
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (cache_rd_valid_o[pipe] && cache_rd_o[pipe].need_writable) held_at[cycle - BudgetReadAfterHeld] = 1;
      else if (cache_rd_valid_o[pipe] && cache_rd_o[pipe].thread == thread_t'(1)) read++;
    end
    based_by[cycle] = based;
    read_by[cycle] = read;

    // shared budget up to the cycle whose held cycle is now known
    budget = budget + 1 > BudgetFull ? BudgetFull : budget + 1;
    if (held_at.exists(cycle - BudgetReadAfterHeld)) budget = budget < BudgetHeld ? 0 : budget - BudgetHeld;
    shared_budget[cycle - BudgetReadAfterHeld] = budget;

    // thread 0's AMOs in order, each once its read is seen
    while (next >= 0 && next < program_size(0) && th.incarnation.exists(next) && th.incarnation[next].first_access >= 0 &&
           th.incarnation[next].first_access <= cycle - BudgetReadAfterHeld) begin
      tb_flight amo;
      longint held;
      longint ready;
      bit contested;
      amo = th.incarnation[next];
      held = amo.first_access - BudgetReadAfterHeld;
      // The start is decided in h-1. A load with its base by h-2 is ready then, and one not
      // read by h was not picked before h-1.
      contested = based_by.exists(held - 2) && read_by.exists(held) && based_by[held - 2] > read_by[held];
      if (contested) contested_count++;
      if (last_held >= 0) begin
        ready = amo.head_cycle > last_held + BudgetFull ? amo.head_cycle : last_held + BudgetFull;
        if (contested && shared_budget.exists(held - 2) && shared_budget[held - 2] < BudgetFull - 1) begin
          reached++;
          if (held - last_held < closest) closest = int'(held - last_held);
          if (held - ready > latest) latest = int'(held - ready);
          // one cycle of tolerance for the order of the gain and the charge in a held cycle
          if (held - last_held < BudgetHeld - 1) begin
            fail($sformatf("%0s held in cycle %0d, %0d cycles after thread 0's last held cycle, with a ready load of thread 1 on its bank",
                           amo.text(), held, held - last_held));
          end
        end
        checked++;
      end
      last_held = held;
      next++;
    end
    if (based_by.exists(cycle - 64)) based_by.delete(cycle - 64);
    if (read_by.exists(cycle - 64)) read_by.delete(cycle - 64);
    if (shared_budget.exists(cycle - 64)) shared_budget.delete(cycle - 64);
    if (held_at.exists(cycle - 64)) held_at.delete(cycle - 64);
  end

  // One access of thread 1 runs from its held cycle to its completion.
  foreach (env.core.flights[index]) begin
    tb_flight flight;
    flight = env.core.flights[index];
    if (flight.thread == 1 && flight.op.op == OpAmo && flight.first_access >= 0 && flight.done_cycle >= 0 &&
        flight.done_cycle - flight.first_access + BudgetReadAfterHeld > longest_other) begin
      longest_other = int'(flight.done_cycle - flight.first_access) + BudgetReadAfterHeld;
    end
  end
  note($sformatf("%0d AMOs of thread 0 checked, %0d met a ready load of thread 1, %0d of them with a shared budget below full; closest %0d cycles after the last held cycle, at most %0d cycles past a full budget; longest access of thread 1 %0d cycles",
                 checked, contested_count, reached, closest, latest, longest_other));
  if (reached < BudgetReached) begin
    fail($sformatf("only %0d AMOs of thread 0 met a ready load of thread 1 with a shared budget below full, %0d needed",
                   reached, BudgetReached));
  end
  measure("f3_atomic_budget_wait_past_full", real'(latest), real'(longest_other + BudgetStart), 0);
  if (latest > longest_other + BudgetStart) begin
    fail($sformatf("a contested AMO of thread 0 held %0d cycles after its budget was full, one access of thread 1 is %0d cycles",
                   latest, longest_other));
  end
  drop_unissued(1);
  run_programs();
  finish_checks();
  pass();
endtask

// D-8
// The head load misses on X. A flush kills it in the cycle before its fill done (even
// rounds) or in that cycle (odd rounds). A notice of X is presented from the cycle after
// the fill. A kill before the fill leaves the load out of the record, so no hold starts
// and the notice is taken at once. A kill in the fill cycle ends the hold in the next
// cycle, which is low as the cycle after the retry's P3 is, so the notice is taken one
// cycle later.
localparam int FlushRounds = 8;

task automatic test_d8_head_flush();
  int rounds;
  release_directed_setup(4);
  snoop_start();
  rounds = 0;
  for (int round = 0; round < FlushRounds; round++) begin
    int thread;
    int first;
    int waited;
    bit in_fill;
    longint unsigned va;
    longint unsigned pa;
    longint unsigned line;
    longint missed;
    longint fill;
    longint kill;
    longint taken;
    tb_flight head;
    tb_thread th;
    thread = (round / 2) % 2;
    in_fill = round % 2;
    th = env.core.threads[thread];
    va = env.normal_pages[thread][1] + longint'(round + 3) * LineBytes;
    pa = env.translate(thread, va);
    line = pa >> LineOffW;
    env.l1.set_line(line, LineAbsent);
    env.l1.fill_not_before[line] = ReleaseNever;
    first = program_size(thread);
    env.add(thread, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));
    missed = -1;
    waited = 0;
    while (missed < 0) begin
      @(cycle_done);
      missed = release_miss_of(line, MissRead, 0);
      if (++waited > 100) fail($sformatf("round %0d: no miss request for line %h", round, line << LineOffW));
    end
    head = flight_of(thread, first);
    fill = cycle + 4;
    kill = in_fill ? fill : fill - 1;
    env.l1.fill_not_before[line] = fill;
    th.dispatch_enable = 0;
    th.flush_index = first;
    th.flush_cycle = kill;
    review_notice(line, fill + 1, 1, pa);
    while (cycle < fill + 6) @(cycle_done);

    if (release_fill_of(line, missed) != fill) begin
      fail($sformatf("round %0d: fill done of line %h in cycle %0d, %0d placed", round, line << LineOffW,
                     release_fill_of(line, missed), fill));
    end
    if (!head.killed || head.kill_cycle != kill || head.done_cycle >= 0) begin
      fail($sformatf("round %0d: %0s killed %0d in cycle %0d, written back in %0d, a kill in cycle %0d expected", round,
                     head.text(), head.killed, head.kill_cycle, head.done_cycle, kill));
    end
    taken = release_notice_taken(line, fill);
    note($sformatf("round %0d: thread %0d head killed in cycle %0d, fill %0d, notice taken %0d", round, thread, kill,
                   fill, taken));
    if (taken != fill + 1 + int'(in_fill)) begin
      fail($sformatf("round %0d: notice of line %h taken in cycle %0d, %0d expected, since the flush in cycle %0d killed the head before its fill done in %0d",
                     round, line << LineOffW, taken, fill + 1 + int'(in_fill), kill, fill));
    end
    env.l1.fill_not_before.delete(line);
    th.dispatch_enable = 1;
    wait_thread_idle(thread, 300, $sformatf("round %0d", round));
    rounds++;
  end
  note($sformatf("%0d rounds", rounds));
  snoop_finish(1);
endtask

// A-6
// An atomic whose base comes 16 cycles late and a younger load of the same word with its
// base at dispatch. The load reads memory before the atomic resolves, and the atomic's S3
// must name it in a violation request in the next cycle. The replayed load waits for the
// atomic's commit. An LR makes no search, so its younger load is never named.
localparam int PassLateBase = 16;
localparam int PassRounds = 16;
localparam int PredictorOff = 'h018;

task automatic test_a6_amo_late_base();
  int requests;
  release_directed_setup(2);
  start();
  csr_write(PredictorOff, 0);
  requests = 0;
  for (int round = 0; round < PassRounds; round++) begin
    int thread;
    int kind;  // 0 amoadd, 1 amoswap, 2 SC after an LR, 3 LR
    int atomic_index;
    int load_index;
    int waited;
    longint unsigned va;
    longint unsigned pa;
    longint resolved;
    longint violation;
    tb_op_t atomic;
    tb_flight first_load;
    tb_flight last_load;
    tb_flight atomic_flight;
    thread = round % 2;
    kind = (round / 2) % 4;
    va = env.normal_pages[thread][0] + longint'(round + 1) * LineBytes + 3 * WordBytes;
    pa = env.translate(thread, va);
    case (kind)
      0: atomic = env.amo(AmoAdd, va, SizeDouble, rng.next());
      1: atomic = env.amo(AmoSwap, va, SizeDouble, rng.next());
      2: atomic = env.sc(va, SizeDouble, rng.next());
      default: atomic = env.lr(va, SizeDouble);
    endcase
    if (kind == 2) env.add(thread, with_operands(env.lr(va, SizeDouble), OperandWithDispatch, 0));
    atomic_index = program_size(thread);
    env.add(thread, with_operands(atomic, PassLateBase, OperandWithDispatch));
    load_index = program_size(thread);
    env.add(thread, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));

    resolved = -1;
    violation = -1;
    first_load = null;
    waited = 0;
    while (!thread_idle(thread)) begin
      @(cycle_done);
      if (first_load == null && env.core.threads[thread].incarnation.exists(load_index)) begin
        first_load = env.core.threads[thread].incarnation[load_index];
      end
      // the LR before an SC resolves the same address earlier
      if (resolved < 0 && env.core.threads[thread].incarnation.exists(atomic_index) &&
          env.core.threads[thread].incarnation[atomic_index].base_cycle >= 0 && tlb_req_valid_o[TlbStaPort] &&
          tlb_req_o[TlbStaPort].thread == thread_t'(thread) && tlb_req_o[TlbStaPort].va == va_t'(va)) begin
        resolved = cycle + 2;
      end
      if (replay_valid_o[thread] && replay_o[thread].reason == ReplayViolation) begin
        requests++;
        if (first_load == null || replay_o[thread].rob_id != first_load.rob_id || violation >= 0) begin
          fail($sformatf("round %0d: violation request for ROB %h in cycle %0d", round, replay_o[thread].rob_id, cycle));
        end
        violation = cycle;
      end
      if (++waited > 400) fail($sformatf("round %0d: thread %0d not idle after 400 cycles", round, thread));
    end
    atomic_flight = flight_of(thread, atomic_index);
    last_load = flight_of(thread, load_index);
    note($sformatf("round %0d: %0s S3 %0d, load written back %0d, violation request %0d, replayed load written back %0d, atomic committed %0d",
                   round, atomic_flight.text(), resolved, first_load.done_cycle, violation, last_load.done_cycle,
                   atomic_flight.commit_cycle));
    if (resolved < 0) fail($sformatf("round %0d: no store-address request for %0s", round, atomic_flight.text()));
    if (first_load.done_cycle < 0 || first_load.done_cycle >= resolved) begin
      fail($sformatf("round %0d: %0s written back in cycle %0d, not before the S3 of %0s in cycle %0d, so it did not pass the atomic",
                     round, first_load.text(), first_load.done_cycle, atomic_flight.text(), resolved));
    end
    if (kind == 3) begin
      if (violation >= 0 || last_load != first_load) begin
        fail($sformatf("round %0d: %0s was replayed behind an LR (request in cycle %0d)", round, first_load.text(),
                       violation));
      end
    end else begin
      if (violation != resolved + 1) begin
        fail($sformatf("round %0d: violation request for %0s in cycle %0d, the cycle after the S3 of %0s (%0d) expected",
                       round, first_load.text(), violation, atomic_flight.text(), resolved));
      end
      if (last_load == first_load || last_load.done_cycle <= atomic_flight.commit_cycle) begin
        fail($sformatf("round %0d: %0s written back in cycle %0d, the atomic committed in cycle %0d", round,
                       last_load.text(), last_load.done_cycle, atomic_flight.commit_cycle));
      end
      if (last_load.value != xdata_t'(env.memory.get_dword(pa))) begin
        fail($sformatf("round %0d: %0s returned %h, memory after %0s holds %h", round, last_load.text(),
                       last_load.value, atomic_flight.text(), env.memory.get_dword(pa)));
      end
    end
  end
  note($sformatf("%0d violation requests", requests));
  finish_checks();
  pass();
endtask

// C-9
// Thread 1 has an MSHR quota of 1 and writes one new line 96 loads before each of its
// rare misses, so every rare miss is told that no MSHR is free and waits while the
// write's ownership fill is outstanding. The store commits about when the load 48 ops
// younger dispatches (the LQ share of thread 1), so a shorter lead lets the load take
// the MSHR first. Such a wait adds nothing to the score until the
// load's replay gets an MSHR, so at one new miss in FairRareGap loads the thread is never
// on misses and thread 0's miss stream stays behind it.
localparam int WaitStoreLead = 96;
localparam int WaitCounter = 'h28;
localparam int QuotaRegister = 'h008;

function automatic void c9_partner_loads();
  for (int index = 0; index < (fair_window_cycles + fair_warmup_cycles) * 5 / 2; index++) begin
    longint unsigned va;
    if (index % FairRareGap == FairRareGap / 2 - WaitStoreLead) begin
      longint unsigned store_va;
      store_va = fair_miss_next[1];
      fair_miss_next[1] += LineBytes;
      env.l1.store_only[line_pa(1, store_va)] = 1;
      env.add(1, with_operands(env.store(store_va, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
    end
    if (index % FairRareGap == FairRareGap / 2) begin
      va = fair_miss_next[1];
      fair_miss_next[1] += LineBytes;
    end else begin
      va = env.normal_pages[1][rng.range(0, 2)] + longint'(rng.range(0, PageBytes / 8 - 1) * 8);
    end
    env.add(1, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));
  end
endfunction

task automatic test_c9_mshr_wait_score();
  localparam int Loads = 8000;
  fair_window_t solo;
  fair_window_t shared;
  longint unsigned waits_before;
  longint unsigned waits_after;
  fair_setup(2 * Loads * 8 / PageBytes + 1);
  csr_write(QuotaRegister, (64'd1 << 8) | 64'(MshrQuotaShared));
  c9_partner_loads();
  fair_window(1, solo);
  c9_partner_loads();
  fair_miss_loads(0, Loads, 0);
  read_counter(1, WaitCounter, waits_before);
  fair_window(1, shared);
  read_counter(1, WaitCounter, waits_after);
  note($sformatf("thread 1: %0d load waits for an MSHR within quota beside thread 0", waits_after[31:0] - waits_before[31:0]));
  if (waits_after[31:0] - waits_before[31:0] < 4) begin
    fail($sformatf("thread 1 waited for an MSHR within quota only %0d times, so the case was not reached",
                   waits_after[31:0] - waits_before[31:0]));
  end
  if (solo.measured_misses != 0 || shared.measured_misses != 0) begin
    fail($sformatf("thread 1, missing once in %0d loads behind a wait for a free MSHR, was on misses in %0d cycles alone and %0d beside thread 0",
                   FairRareGap, solo.measured_misses, shared.measured_misses));
  end
  if (shared.yield_cycles < fair_window_cycles / 2) begin
    fail($sformatf("thread 0 yielded in only %0d cycles", shared.yield_cycles));
  end
  info_measure("c9_mshr_wait_score_solo_rate", solo.rate);
  fair_judge("c9_mshr_wait_score", solo.rate, shared, 1);
  finish_checks();
  pass();
endtask

// D-6
// A younger load has the MSHR of X and the head load's miss answer falls in the cycle
// of its fill done, as in review_head_join. The cache presents a notice of X with
// another hart's write in that fill cycle. Ready must be low for it in the fill cycle and
// through the cycle after the retry's P3, and the head writes back 4 cycles after the fill.
localparam int NoticeRounds = 12;

task automatic test_d6_fill_notice();
  int reached;
  release_directed_setup(4);
  env.l1.fill_notice_write = 1;
  snoop_start();
  reached = 0;
  for (int round = 0; round < NoticeRounds; round++) begin
    int thread;
    int first;
    int waited;
    longint unsigned va;
    longint unsigned pa;
    longint unsigned line;
    longint read;
    longint fill;
    longint retry;
    longint taken;
    tb_flight head;
    thread = round % 2;
    va = env.normal_pages[thread][1] + longint'(round + 20) * LineBytes;
    pa = env.translate(thread, va);
    line = pa >> LineOffW;
    env.l1.set_line(line, LineAbsent);
    env.l1.fill_not_before[line] = ReleaseNever;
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
    env.l1.fill_not_before[line] = read + 1;
    env.l1.fill_notice = 1000;
    @(cycle_done);
    env.l1.fill_notice = 0;

    fill = release_fill_of(line, read);
    waited = 0;
    while (head.done_cycle < 0) begin
      @(cycle_done);
      if (++waited > 100) fail($sformatf("round %0d: %0s not written back", round, head.text()));
    end
    wait_cycles(HeadHoldCycles + 4);
    retry = first_read(pa, read + 1);
    taken = release_notice_taken(line, read);
    note($sformatf("round %0d: thread %0d head P3 %0d, fill %0d, notice in the fill cycle %0d, retry read %0d, notice taken %0d, writeback %0d",
                   round, thread, read + 1, fill, env.l1.fill_notice_log.size() > 0 &&
                   env.l1.fill_notice_log[$].cycle == fill, retry, taken, head.done_cycle));
    if (fill == read + 1 && env.l1.fill_notice_log.size() > 0 && env.l1.fill_notice_log[$].cycle == fill &&
        env.l1.fill_notice_log[$].line == line) begin
      reached++;
      if (head.done_cycle > fill + 4) begin
        fail($sformatf("round %0d: %0s written back in cycle %0d, 4 cycles after the fill done in %0d expected", round,
                       head.text(), head.done_cycle, fill));
      end
      if (taken < 0 || taken < retry + 3) begin
        fail($sformatf("round %0d: notice of line %h presented in the fill cycle %0d taken in cycle %0d, the retry read in cycle %0d, so its P3 was %0d",
                       round, line << LineOffW, fill, taken, retry, retry + 1));
      end
      if (taken > fill + HeadHoldCycles + 1) begin
        fail($sformatf("round %0d: notice of line %h held from the fill in cycle %0d to cycle %0d", round, line << LineOffW,
                       fill, taken));
      end
    end
    env.l1.fill_not_before.delete(line);
    wait_thread_idle(thread, 300, $sformatf("round %0d", round));
  end
  note($sformatf("%0d of %0d rounds with the head's miss answer and a notice in the fill cycle", reached, NoticeRounds));
  if (reached < NoticeRounds / 2) fail($sformatf("only %0d rounds reached the fill-cycle notice", reached));
  snoop_finish(1);
endtask

task automatic run_release_test(string name, output bit found);
  found = 1;
  case (name)
    "c3_csb_fill_join": test_c3_csb_fill_join();
    "f1_idle_partner": test_f1_idle_partner();
    "f3_atomic_budget": test_f3_atomic_budget();
    "d8_head_flush": test_d8_head_flush();
    "a6_amo_late_base": test_a6_amo_late_base();
    "c9_mshr_wait_score": test_c9_mshr_wait_score();
    "d6_fill_notice": test_d6_fill_notice();
    default: found = 0;
  endcase
endtask
