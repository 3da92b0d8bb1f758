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

// ATOMIC COMPLETION SLOTS
localparam int CompletionFill = 20;
localparam int CompletionRounds = 2;
localparam int CompletionMissLine = 32;  // first absent line of a thread's first page
localparam int CompletionSharedLine = 56;  // lines of the shared-mode phase
localparam longint unsigned CompletionShareBase = 64'h6800_0000;  // the other thread's view of a claim page

typedef struct {
  longint          cycle;
  int              thread;
  longint unsigned line;
  bit              ready;
} completion_miss_t;

bit completion_watch;
completion_miss_t completion_misses[$];  // every miss request presented
int completion_answer[longint];  // status of an atomic's first read, by thread and program position
int completion_counts[string];
int completion_atomics;

function automatic longint completion_key(tb_flight flight);
  return (longint'(flight.thread) << 32) | longint'(flight.index);
endfunction

function automatic longint unsigned completion_va(int thread, int page, int line, int word, int offset = 0);
  return env.normal_pages[thread][page] + longint'(line) * LineBytes + longint'(word * WordBytes + offset);
endfunction

function automatic void completion_add(int thread, tb_op_t op);
  env.add(thread, with_operands(op, OperandWithDispatch, OperandWithDispatch));
  if (is_atomic_op(op.op)) completion_atomics++;
endfunction

function automatic string completion_answer_text(tb_flight flight);
  if (!completion_answer.exists(completion_key(flight))) return "no read";
  case (cache_status_e'(completion_answer[completion_key(flight)]))
    CacheHit: return "hit";
    CacheMiss: return "miss";
    default: return "busy";
  endcase
endfunction

function automatic string completion_kind(tb_flight flight, xdata_t data);
  case (flight.op.op)
    OpAmo: return "AMO";
    OpLr: return "LR";
    default: return data == 0 ? "successful SC" : "failed SC";
  endcase
endfunction

// Every kind of atomic of one thread on its own first page, on writable lines and on
// absent ones. The SCs that fail have no reservation on their line.
function automatic void completion_program(int thread, int round);
  int hit;
  int miss;
  hit = round * 8;
  miss = CompletionMissLine + round * 8;

  // writable lines
  completion_add(thread, env.amo(AmoAdd, completion_va(thread, 0, hit, 0), SizeDouble, rng.next()));
  completion_add(thread, env.lr(completion_va(thread, 0, hit + 1, 1), SizeDouble));
  completion_add(thread, env.sc(completion_va(thread, 0, hit + 1, 1), SizeDouble, rng.next()));
  completion_add(thread, env.sc(completion_va(thread, 0, hit + 2, 2), SizeWord, rng.next()));
  completion_add(thread, env.amo(AmoSwap, completion_va(thread, 0, hit + 3, 3, 4), SizeWord, rng.next()));
  completion_add(thread, env.lr(completion_va(thread, 0, hit + 4, 4), SizeWord));
  completion_add(thread, env.sc(completion_va(thread, 0, hit + 5, 5), SizeDouble, rng.next()));

  // absent lines
  completion_add(thread, env.amo(AmoMaxu, completion_va(thread, 0, miss, 0), SizeDouble, rng.next()));
  completion_add(thread, env.lr(completion_va(thread, 0, miss + 1, 1), SizeDouble));
  completion_add(thread, env.sc(completion_va(thread, 0, miss + 1, 1), SizeDouble, rng.next()));
  completion_add(thread, env.sc(completion_va(thread, 0, miss + 2, 2), SizeWord, rng.next()));
  completion_add(thread, env.lr(completion_va(thread, 0, miss + 3, 3), SizeDouble));
  completion_add(thread, env.sc(completion_va(thread, 0, hit, 6), SizeDouble, rng.next()));
  completion_add(thread, env.amo(AmoOr, completion_va(thread, 0, miss + 4, 7, 4), SizeWord, rng.next()));
endfunction

// One completion on complete_o, judged by the interface's Atomics rules. Slot n counts
// from the first cycle with slot_o.strict high, and thread 0 owns the even slots.
function automatic void completion_check(int thread, completion_t complete);
  tb_flight flight;
  string kind;
  string answer;
  string text;
  bit writes;
  longint slot;
  int owner;
  flight = env.core.sq_owner[complete.sq_index];
  if (flight == null || !is_atomic_op(flight.op.op) || complete.cause != ExcNone) return;
  kind = completion_kind(flight, complete.data);
  writes = flight.op.op == OpAmo || (flight.op.op == OpSc && complete.data == 0);
  answer = completion_answer_text(flight);
  text = $sformatf("%0s thread %0d %0s %0s", slot_o.strict ? "strict" : "shared", thread, kind, answer);
  completion_counts[text]++;

  // slot owner
  slot = slot_o.strict ? cycle - slot_starts[$] : 0;
  owner = int'(slot % NumThreads);
  text = $sformatf("%0s (%0s, first read %0s) last read in cycle %0d", flight.text(), kind, answer, flight.last_read);
  if (writes) text = {text, $sformatf(", write granted in cycle %0d", flight.write_cycle)};
  text = {text, $sformatf(", completed on complete_o in cycle %0d", cycle)};
  if (slot_o.strict) begin
    text = {text, $sformatf(", frame slots %0d", (flight.last_read - slot_starts[$]) % 8)};
    if (writes) text = {text, $sformatf(", %0d", (flight.write_cycle - slot_starts[$]) % 8)};
    text = {text, $sformatf(", %0d", slot % 8)};
  end
  note(text);
  if (slot_o.strict && int'(slot_o.owner) != owner) begin
    fail($sformatf("slot_o names thread %0d in cycle %0d, slot %0d, which thread %0d owns", slot_o.owner, cycle, slot % 8,
                   owner));
  end
  if (slot_o.strict && owner != thread) begin
    fail($sformatf("strict mode: %0s completed on complete_o in cycle %0d, slot %0d of the frame, a slot of thread %0d",
                   flight.text(), cycle, slot % 8, owner));
  end

  // write grant to completion, two cycles in both modes
  if (writes && flight.write_cycle < 0) begin
    fail($sformatf("%0s completed with %h in cycle %0d with no write answered done", flight.text(), complete.data, cycle));
  end else if (writes && cycle != flight.write_cycle + 2) begin
    fail($sformatf("%0s completed on complete_o in cycle %0d, %0d cycles after its write was granted in cycle %0d, 2 expected",
                   flight.text(), cycle, cycle - flight.write_cycle, flight.write_cycle));
  end

  // The claim of an LR or a failed SC stands from the cycle after its first read
  // through its completion cycle. None of these ops counts near the 32-cycle bound.
  if (!writes && slot_o.strict) begin
    longint unsigned line;
    line = flight.pa >> LineOffW;
    foreach (completion_misses[index]) begin
      completion_miss_t miss;
      miss = completion_misses[index];
      if (miss.thread == thread || miss.line != line || miss.cycle <= flight.first_access) continue;
      fail($sformatf("strict mode: thread %0d's miss request for line %h presented in cycle %0d, inside the claim of %0s (first read in cycle %0d, completion on complete_o in cycle %0d)",
                     miss.thread, line << LineOffW, miss.cycle, flight.text(), flight.first_access, cycle));
    end
  end
endfunction

task automatic completion_monitor();
  bit read_last[LoadPipes];
  cache_rd_req_t request_last[LoadPipes];
  read_last = '{default: 0};
  while (completion_watch) begin
    @(cycle_done);

    // answers to last cycle's atomic reads
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      tb_flight flight;
      if (!read_last[pipe] || !request_last[pipe].need_writable) continue;
      flight = env.core.atomic_at(int'(request_last[pipe].thread), longint'(request_last[pipe].pa));
      if (flight != null && flight.first_access == cycle - 1) begin
        completion_answer[completion_key(flight)] = int'(cache_rd_resp_i[pipe].status);
      end
    end
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      read_last[pipe] = cache_rd_valid_o[pipe];
      request_last[pipe] = cache_rd_o[pipe];
    end

    if (miss_valid_o) completion_misses.push_back('{cycle, int'(miss_o.thread), longint'(miss_o.line), miss_ready_i});
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (complete_valid_o[thread]) completion_check(thread, complete_o[thread]);
    end
  end
endtask

function automatic longint unsigned completion_shared_va(int owner, longint unsigned va);
  return CompletionShareBase + longint'(1 - owner) * PageBytes + (va & (PageBytes - 1));
endfunction

// The other thread's load of line X misses and its request is refused until the
// claiming op's first read, so the request is pending when the claim starts. The
// block must not present it again before the cycle after the op's completion.
task automatic completion_claim_round(int owner, bit lr, int line_index);
  int other;
  int op_index;
  int waited;
  longint start_cycle;
  longint held_since;
  longint accepted;
  longint again;
  longint unsigned va;
  longint unsigned line;
  tb_flight op;
  string answer;
  string key;
  other = 1 - owner;
  va = completion_va(owner, 1, line_index, 2);
  line = line_pa(owner, va);
  start_cycle = cycle;
  env.add(other, with_operands(env.load(completion_shared_va(owner, va), SizeDouble), OperandWithDispatch, 0));
  op_index = program_size(owner);
  if (lr) completion_add(owner, env.lr(va, SizeDouble));
  else completion_add(owner, env.sc(va, SizeDouble, rng.next()));

  // the other thread's request, refused
  env.l1.refuse[other] = 1;
  env.core.threads[other].dispatch_enable = 1;
  held_since = -1;
  waited = 0;
  while (held_since < 0) begin
    @(cycle_done);
    foreach (completion_misses[index]) begin
      if (completion_misses[index].cycle > start_cycle && completion_misses[index].thread == other &&
          completion_misses[index].line == line) held_since = completion_misses[index].cycle;
    end
    if (++waited > 200) fail($sformatf("thread %0d made no miss request for line %h", other, line << LineOffW));
  end

  // the claiming op
  env.core.threads[owner].dispatch_enable = 1;
  waited = 0;
  while (!env.core.threads[owner].incarnation.exists(op_index) ||
         env.core.threads[owner].incarnation[op_index].first_access < 0) begin
    @(cycle_done);
    if (++waited > 200) fail($sformatf("thread %0d's op %0d made no cache read", owner, op_index));
  end
  env.l1.refuse[other] = 0;
  op = flight_of(owner, op_index);
  wait_thread_idle(owner, 2000, "claiming op");
  wait_thread_idle(other, 2000, "load");

  // reached: the request was pending when the claim started
  accepted = -1;
  again = -1;
  foreach (completion_misses[index]) begin
    completion_miss_t miss;
    miss = completion_misses[index];
    if (miss.cycle <= start_cycle || miss.thread != other || miss.line != line) continue;
    if (miss.ready && accepted < 0) accepted = miss.cycle;
    if (miss.cycle > op.first_access && again < 0) again = miss.cycle;
  end
  if (held_since > op.first_access || accepted <= op.first_access) begin
    fail($sformatf("thread %0d's request for line %h was not pending at the first read of %0s in cycle %0d, so the case was not reached",
                   other, line << LineOffW, op.text(), op.first_access));
  end
  answer = completion_answer_text(op);
  note($sformatf("claim: %0s (first read %0s) read in cycle %0d, completed in %0d; thread %0d's request held since %0d, presented again in %0d",
                 op.text(), answer, op.first_access, op.done_cycle, other, held_since, again));
  if (op.done_cycle < 0 || (!lr && op.value != 1)) fail($sformatf("%0s did not complete as a failed SC", op.text()));
  key = $sformatf("claim thread %0d %0s %0s", owner, lr ? "LR" : "failed SC", answer);
  completion_counts[key]++;
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
endtask

// Strict mode: AMOs, successful and failed SCs and LRs of both threads complete only in
// their own slots, an AMO or a successful SC two cycles after its write is granted, and
// the claim of an LR or a failed SC lasts through its completion cycle. Shared mode: an
// AMO or a successful SC completes two cycles after its grant.
task automatic test_strict_atomic_slots();
  int claim_line;
  string required[$];
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = CompletionFill;
  knobs.fill_max = CompletionFill;
  env.standard_pages(2, 0, 0);
  env.warm_everything();

  // each thread's second page seen by the other, absent lines for misses
  for (int owner = 0; owner < NumThreads; owner++) begin
    longint unsigned page;
    page = env.translate(owner, env.normal_pages[owner][1]) & ~longint'(PageBytes - 1);
    env.share_page(1 - owner, completion_shared_va(owner, 0), page);
    for (int line = CompletionMissLine; line < CompletionSharedLine; line++) begin
      env.l1.set_line(line_pa(owner, completion_va(owner, 0, line, 0)), LineAbsent);
    end
    for (int line = CompletionSharedLine + 4; line < LinesPerPage; line++) begin
      env.l1.set_line(line_pa(owner, completion_va(owner, 0, line, 0)), LineAbsent);
    end
    for (int line = 8; line < 16; line++) begin
      if (line % 2 == 1) env.l1.set_line(line_pa(owner, completion_va(owner, 1, line, 0)), LineAbsent);
    end
  end
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  completion_atomics = 0;
  for (int round = 0; round < CompletionRounds; round++) begin
    for (int thread = 0; thread < NumThreads; thread++) completion_program(thread, round);
  end
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
  start();
  set_mode(1);
  completion_watch = 1;
  fork
    completion_monitor();
  join_none

  // both threads at once
  env.core.threads[0].dispatch_enable = 1;
  env.core.threads[1].dispatch_enable = 1;
  run_programs();
  wait_quiet(1000);

  // claims against the other thread's pending request, hit lines even and absent lines odd
  for (int owner = 0; owner < NumThreads; owner++) begin
    claim_line = 8;
    for (int lr = 0; lr < 2; lr++) begin
      for (int absent = 0; absent < 2; absent++) begin
        env.core.threads[0].dispatch_enable = 0;
        env.core.threads[1].dispatch_enable = 0;
        completion_claim_round(owner, 1'(lr), claim_line + absent);
        wait_quiet(1000);
      end
      claim_line += 2;
    end
  end

  // shared mode
  set_mode(0);
  for (int thread = 0; thread < NumThreads; thread++) begin
    completion_add(thread, env.amo(AmoAdd, completion_va(thread, 0, CompletionSharedLine, 0), SizeDouble, rng.next()));
    completion_add(thread, env.lr(completion_va(thread, 0, CompletionSharedLine + 1, 1), SizeDouble));
    completion_add(thread, env.sc(completion_va(thread, 0, CompletionSharedLine + 1, 1), SizeDouble, rng.next()));
    completion_add(thread, env.amo(AmoXor, completion_va(thread, 0, CompletionSharedLine + 4, 2, 4), SizeWord, rng.next()));
    completion_add(thread, env.lr(completion_va(thread, 0, CompletionSharedLine + 5, 3), SizeWord));
    completion_add(thread, env.sc(completion_va(thread, 0, CompletionSharedLine + 5, 3), SizeWord, rng.next()));
  end
  env.core.threads[0].dispatch_enable = 1;
  env.core.threads[1].dispatch_enable = 1;
  run_programs();
  wait_quiet(1000);
  completion_watch = 0;

  // the cases must have happened
  foreach (completion_counts[name]) note($sformatf("%0s: %0d", name, completion_counts[name]));
  for (int thread = 0; thread < NumThreads; thread++) begin
    required.delete();
    required.push_back($sformatf("strict thread %0d AMO hit", thread));
    required.push_back($sformatf("strict thread %0d AMO miss", thread));
    required.push_back($sformatf("strict thread %0d successful SC hit", thread));
    required.push_back($sformatf("strict thread %0d failed SC hit", thread));
    required.push_back($sformatf("strict thread %0d failed SC miss", thread));
    required.push_back($sformatf("strict thread %0d LR hit", thread));
    required.push_back($sformatf("strict thread %0d LR miss", thread));
    required.push_back($sformatf("shared thread %0d AMO hit", thread));
    required.push_back($sformatf("shared thread %0d AMO miss", thread));
    required.push_back($sformatf("shared thread %0d successful SC hit", thread));
    required.push_back($sformatf("claim thread %0d LR hit", thread));
    required.push_back($sformatf("claim thread %0d LR miss", thread));
    required.push_back($sformatf("claim thread %0d failed SC hit", thread));
    required.push_back($sformatf("claim thread %0d failed SC miss", thread));
    foreach (required[index]) begin
      if (!completion_counts.exists(required[index])) fail($sformatf("no case of %0s", required[index]));
    end
  end
  begin
    string problem;
    problem = slot_summary();
    if (problem != "") fail(problem);
  end
  finish_checks();
  expect_commits(completion_atomics);
  pass();
endtask
