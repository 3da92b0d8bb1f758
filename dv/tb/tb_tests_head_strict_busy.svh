// STRICT MODE, A KEPT HALF BESIDE A BUSY HALF
// Thread 0's crossing load reads behind an ALU op at the ROB head, misses on A and hits
// on B, and a notice with another hart's write then takes B. The load becomes the head.
// Its retry after the fill of A reads in the cycle of a younger load's fill and is
// answered busy on B, so it keeps A, and a notice then takes A. The next retry misses on
// B. From the second round thread 1 also loads from B on a page it shares, and its fill,
// which moves B to thread 1's ways, is swept from the first thread 1 slot after the
// keeping retry to 3 cycles after thread 0's fill of B. The load must not ask for A again
// and must write back 5 cycles after the first fill of B that no fill of thread 1 follows
// before its retry.
localparam int StrictBusyRounds = 10;
localparam int StrictBusyPlan = 18;  // fill of A to thread 0's fill of B
localparam int StrictBusyEarliest = -13;  // thread 1's fill of B from the plan, in the second round

// The cache answers a read in the next cycle, so the lookup waits until then.
task automatic busy_answer_of(longint unsigned line, int thread, longint read, string what,
                              output cache_status_e status);
  while (cycle < read + 2) @(cycle_done);
  if (busy_answer_find(line, thread, read, status)) return;
  fail($sformatf("%0s: no answer to thread %0d's read of line %h in cycle %0d", what, thread, line << LineOffW, read));
endtask

// First fill of the thread for the line after a cycle that no fill of the other thread
// follows before its retry reads, 4 cycles later
function automatic longint busy_bound_fill(longint unsigned line, int thread, longint after);
  foreach (env.l1.fill_log[index]) begin
    longint fill;
    longint other;
    if (env.l1.fill_log[index].line != line || int'(env.l1.fill_log[index].thread) != thread ||
        env.l1.fill_log[index].cycle <= after) continue;
    fill = env.l1.fill_log[index].cycle;
    other = head_fill_of(line, 1 - thread, fill);
    if (other < 0 || other >= fill + 4) return fill;
  end
  return -1;
endfunction

function automatic int busy_misses(longint unsigned line, int thread, longint after);
  int count;
  count = 0;
  foreach (env.l1.miss_log[index]) begin
    if (env.l1.miss_log[index].line == line && int'(env.l1.miss_log[index].thread) == thread &&
        env.l1.miss_log[index].cycle > after) count++;
  end
  return count;
endfunction

task automatic test_head_strict_busy_other();
  int kept_rounds;
  int before_rounds;
  int between_rounds;
  longint unsigned shared[StrictBusyRounds];
  tb_thread th;
  review_head_setup();
  env.set_split_crossing();
  for (int round = 1; round < StrictBusyRounds; round++) begin
    shared[round] = share_with_other(env.normal_pages[0][1] + longint'(4 * round + 3) * LineBytes) + 2 * WordBytes;
  end
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  snoop_start();
  fork
    kept_monitor();
  join_none
  set_mode(1);
  th = env.core.threads[0];
  kept_rounds = 0;
  before_rounds = 0;
  between_rounds = 0;
  for (int round = 0; round < StrictBusyRounds; round++) begin
    longint unsigned va;
    longint unsigned younger_va;
    longint unsigned line[2];
    longint unsigned younger_line;
    longint unsigned busy_pa;
    longint request;
    longint first_read;
    longint taken;
    longint fill_a;
    longint plan;
    longint retry;
    longint younger_fill;
    longint miss_read;
    longint kept_taken;
    longint own_fill;
    longint other_fill;
    longint bound;
    int offset;
    int first;
    string what;
    cache_status_e answer[2];
    tb_flight load;
    tb_flight younger;
    tb_flight other;
    what = $sformatf("round %0d", round);
    offset = StrictBusyEarliest + 2 * (round - 1);
    va = env.normal_pages[0][1] + longint'(4 * round + 2) * LineBytes + 60;
    younger_va = env.normal_pages[0][0] + longint'(round) * LineBytes + 3 * WordBytes;
    line[0] = line_pa(0, va);
    line[1] = line_pa(0, va + 8);
    younger_line = line_pa(0, younger_va);
    busy_pa = env.translate(0, va + 8) & ~longint'(WordBytes - 1);
    env.l1.set_line(line[0], LineAbsent);
    env.l1.set_line(younger_line, LineAbsent);
    if (env.l1.line_state(line[1]) == LineAbsent || env.l1.ways_of(line[1]) != 0) begin
      fail($sformatf("%0s: line B %h is not in thread 0's ways at the start", what, line[1] << LineOffW));
    end
    foreach (line[half]) env.l1.thread_fill_not_before[0][line[half]] = HeadNever;
    env.l1.thread_fill_not_before[0][younger_line] = HeadNever;
    env.l1.thread_fill_not_before[1][line[1]] = HeadNever;

    // thread 1's miss on B
    other = null;
    if (round > 0) begin
      if (line_pa(1, shared[round]) != line[1]) fail($sformatf("%0s: thread 1's load is not on line B", what));
      first = program_size(1);
      env.add(1, with_operands(env.load(shared[round], SizeDouble), OperandWithDispatch, 0));
      while (!env.core.threads[1].incarnation.exists(first)) @(cycle_done);
      other = flight_of(1, first);
      head_wait(HeadMiss, line[1], 1, other.dispatch_cycle - 1, what, request);
    end

    // first pass behind an ALU op, notice of B
    th.alu_head_id = th.tail_id;
    th.tail_id = th.tail_id + rob_id_t'(1);
    th.alu_head_until = HeadNever;
    first = program_size(0);
    env.add(0, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));
    env.add(0, with_operands(env.load(younger_va, SizeDouble), OperandWithDispatch, 0));
    while (!th.incarnation.exists(first + 1)) @(cycle_done);
    load = flight_of(0, first);
    younger = flight_of(0, first + 1);
    head_wait(HeadMiss, line[0], 0, load.dispatch_cycle - 1, what, request);
    head_wait(HeadRead, line[1], 0, load.dispatch_cycle - 1, what, first_read);
    busy_answer_of(line[0], 0, first_read, what, answer[0]);
    busy_answer_of(line[1], 0, first_read, what, answer[1]);
    if (answer[0] != CacheMiss || answer[1] != CacheHit) begin
      fail($sformatf("%0s: first pass of %0s in cycle %0d answered %0s on A and %0s on B, miss and hit expected", what,
                     load.text(), first_read, answer[0].name(), answer[1].name()));
    end
    review_notice(line[1], cycle + 1, 1, busy_pa);
    head_wait(HeadNotice, line[1], 0, cycle, what, taken);
    head_wait(HeadMiss, younger_line, 0, younger.dispatch_cycle - 1, what, request);

    // head, fill of A, fills placed from it
    th.alu_head_until = cycle + 1;
    env.l1.thread_fill_not_before[0][line[0]] = cycle + 4;
    head_wait(HeadFill, line[0], 0, cycle, what, fill_a);
    if (cycle != fill_a) fail($sformatf("%0s: fill of A in cycle %0d seen only in cycle %0d", what, fill_a, cycle));
    // The younger load's fill lands in the retry's read cycle, where a strict-mode fill may
    // make a read busy. B's busy answer comes from the busy control, because the cache's bank
    // conflict would answer A busy as well.
    env.l1.thread_fill_not_before[0][younger_line] = fill_a + 4;
    env.l1.answer_busy(0, busy_pa);
    plan = fill_a + StrictBusyPlan;
    env.l1.thread_fill_not_before[0][line[1]] = plan;
    if (round > 0) env.l1.thread_fill_not_before[1][line[1]] = plan + offset;

    // retry keeps A, notice of A
    head_wait(HeadRead, line[0], 0, fill_a, what, retry);
    kept_line = line[0];
    kept_from = retry + 1;
    kept_load = load;
    review_notice(line[0], retry + 2, 0, 0);  // no write, the kept half predates it
    busy_answer_of(line[0], 0, retry, what, answer[0]);
    busy_answer_of(line[1], 0, retry, what, answer[1]);
    younger_fill = head_fill_of(younger_line, 0, fill_a);
    if (younger_fill != retry) begin
      fail($sformatf("%0s: retry of %0s read in cycle %0d, the younger load's fill came in cycle %0d, so B's busy answer has no fill in its cycle",
                     what, load.text(), retry, younger_fill));
    end
    if (answer[0] != CacheHit || answer[1] != CacheBusy) begin
      fail($sformatf("%0s: retry of %0s in cycle %0d answered %0s on A and %0s on B, hit and busy expected", what,
                     load.text(), retry, answer[0].name(), answer[1].name()));
    end

    // next retry misses on B
    head_wait(HeadRead, line[1], 0, retry, what, miss_read);
    busy_answer_of(line[1], 0, miss_read, what, answer[1]);
    if (answer[1] != CacheMiss) begin
      fail($sformatf("%0s: retry of %0s in cycle %0d answered %0s on B, miss expected", what, load.text(), miss_read,
                     answer[1].name()));
    end
    head_wait(HeadMiss, line[1], 0, miss_read, what, request);
    if (request + knobs.fill_max > plan) begin
      fail($sformatf("%0s: thread 0's miss on B came in cycle %0d, too late for its fill in %0d", what, request, plan));
    end
    kept_rounds++;
    head_wait(HeadNotice, line[0], 0, retry, what, kept_taken);
    head_wait(HeadFill, line[1], 0, retry, what, own_fill);
    while (load.done_cycle < 0) begin
      @(cycle_done);
      if (cycle > own_fill + HeadWait) fail($sformatf("%0s: %0s not written back %0d cycles after the fill of B in cycle %0d",
                                                     what, load.text(), HeadWait, own_fill));
    end
    kept_from = -1;

    // bound from thread 0's fill of B
    other_fill = round > 0 ? head_fill_of(line[1], 1, retry) : -1;
    if (round > 0 && other_fill < 0) fail($sformatf("%0s: thread 1's fill of B never came", what));
    if (other_fill > retry && other_fill < own_fill) before_rounds++;
    if (other_fill > own_fill && other_fill < own_fill + 4) between_rounds++;
    bound = busy_bound_fill(line[1], 0, retry);
    note($sformatf("%0s: %0s first read %0d, notice of B %0d, fill of A %0d, retry %0d with the younger fill, notice of A %0d, miss read %0d, fills of B %0d (thread 0) and %0d (thread 1), %0d misses on B after the retry, last own fill %0d, writeback %0d",
                   what, load.text(), first_read, taken, fill_a, retry, kept_taken, miss_read, own_fill, other_fill,
                   busy_misses(line[1], 0, retry), bound, load.done_cycle));
    if (bound < 0 || load.done_cycle != bound + 5) begin
      fail($sformatf("%0s: %0s written back in cycle %0d, 5 cycles after thread 0's fill of B in cycle %0d expected", what,
                     load.text(), load.done_cycle, bound));
    end
    wait_thread_idle(0, 300, what);
    wait_thread_idle(1, 300, what);
    if (load.commit_cycle < 0 || load.snoop_kept) fail($sformatf("%0s: the value of %0s was not compared with the model", what,
                                                                 load.text()));
    foreach (line[half]) begin
      env.l1.thread_fill_not_before[0].delete(line[half]);
      env.l1.thread_fill_not_before[1].delete(line[half]);
    end
    env.l1.thread_fill_not_before[0].delete(younger_line);
  end
  note($sformatf("%0d of %0d rounds kept A beside a busy B and missed on B, thread 1's fill of B fell before thread 0's in %0d and between thread 0's fill and its retry in %0d",
                 kept_rounds, StrictBusyRounds, before_rounds, between_rounds));
  if (before_rounds == 0) fail("thread 1's fill of B never fell between the keeping retry and thread 0's fill of B");
  if (between_rounds == 0) fail("thread 1's fill of B never fell between thread 0's fill of B and its retry, so no round took one more pass");
  snoop_finish(1);
endtask

task automatic run_head_strict_busy_test(string name, output bit found);
  found = 1;
  case (name)
    "head_strict_busy_other": test_head_strict_busy_other();
    default: found = 0;
  endcase
endtask
