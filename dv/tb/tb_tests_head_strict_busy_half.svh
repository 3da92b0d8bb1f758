// STRICT MODE, A MISSED FIRST HALF BESIDE A BUSY SECOND HALF
// Thread 0's crossing load reads behind an ALU op at the ROB head, hits on A and misses
// on B, and a notice then takes A. The load becomes the head. Its retry after the fill of
// B reads in the cycle of a younger load's fill, misses on A and is answered busy on B,
// so it keeps nothing and waits on A. A notice with another hart's write to B is
// presented soon after. The busy answer starts the hold on both lines again, so in most
// rounds the notice of B must wait until the cycle after the P3 of the retry after the
// fill of A, that retry must hit on both lines and the load must write back 5 cycles after
// the fill of A. In the rounds with a long gap the fill of A comes after the limit of the
// restarted hold, the notice takes B in the first slot after the limit, the load misses
// once more on B and must write back 5 cycles after that fill.
localparam int StrictHalfRounds = 8;
localparam int StrictHalfOffset[StrictHalfRounds] = '{60, 57, 63, 62, 61, 63, 59, 63};  // first byte in A
localparam mem_size_e StrictHalfSize[StrictHalfRounds] = '{SizeDouble, SizeDouble, SizeDouble, SizeWord, SizeWord,
                                                           SizeHalf, SizeDouble, SizeDouble};
localparam int StrictHalfGap[StrictHalfRounds] = '{12, 20, 26, 40, 14, 24, 48, 16};  // busy read to the fill of A
localparam int StrictHalfNotice[StrictHalfRounds] = '{0, 2, 6, 0, 10, 3, 1, 4};  // notice due, from the cycle after the busy answer

task automatic test_head_strict_busy_half();
  int within_rounds;
  int lapsed_rounds;
  tb_thread th;
  review_head_setup();
  env.set_split_crossing();
  snoop_start();
  fork
    kept_monitor();
  join_none
  set_mode(1);
  th = env.core.threads[0];
  within_rounds = 0;
  lapsed_rounds = 0;
  for (int round = 0; round < StrictHalfRounds; round++) begin
    longint unsigned va;
    longint unsigned younger_va;
    longint unsigned line[2];
    longint unsigned younger_line;
    longint unsigned busy_pa;
    longint unsigned expected;
    longint request;
    longint first_read;
    longint taken_a;
    longint fill_b;
    longint retry;
    longint younger_fill;
    longint restart;
    longint request_a;
    longint fill_a;
    longint next_retry;
    longint taken_b;
    longint request_b;
    longint refill_b;
    longint bound;
    int misses_a;
    int misses_b;
    int first;
    bit lapsed;
    string what;
    cache_status_e answer[2];
    tb_flight load;
    tb_flight younger;
    what = $sformatf("round %0d", round);
    lapsed = StrictHalfGap[round] > HeadHoldCycles + 1;

    // lines and their fills held back
    va = env.normal_pages[0][1] + longint'(4 * round + 2) * LineBytes + longint'(StrictHalfOffset[round]);
    younger_va = env.normal_pages[0][0] + longint'(round) * LineBytes + 3 * WordBytes;
    line[0] = line_pa(0, va);
    line[1] = line_pa(0, va + longint'(size_bytes(StrictHalfSize[round])) - 1);
    younger_line = line_pa(0, younger_va);
    busy_pa = line[1] << LineOffW;
    if (line[1] != line[0] + 1) fail($sformatf("%0s: load at VA %h does not cross into the next line", what, va));
    env.l1.set_line(line[0], LineReadable);
    env.l1.set_line(line[1], LineAbsent);
    env.l1.set_line(younger_line, LineAbsent);
    if (env.l1.ways_of(line[0]) != 0) fail($sformatf("%0s: line A %h is not in thread 0's ways", what, line[0] << LineOffW));
    foreach (line[half]) env.l1.thread_fill_not_before[0][line[half]] = HeadNever;
    env.l1.thread_fill_not_before[0][younger_line] = HeadNever;

    // first pass behind an ALU op, notice of A
    th.alu_head_id = th.tail_id;
    th.tail_id = th.tail_id + rob_id_t'(1);
    th.alu_head_until = HeadNever;
    first = program_size(0);
    env.add(0, with_operands(env.load(va, StrictHalfSize[round]), OperandWithDispatch, 0));
    env.add(0, with_operands(env.load(younger_va, SizeDouble), OperandWithDispatch, 0));
    while (!th.incarnation.exists(first + 1)) @(cycle_done);
    load = flight_of(0, first);
    younger = flight_of(0, first + 1);
    head_wait(HeadMiss, line[1], 0, load.dispatch_cycle - 1, what, request);
    head_wait(HeadRead, line[0], 0, load.dispatch_cycle - 1, what, first_read);
    busy_answer_of(line[0], 0, first_read, what, answer[0]);
    busy_answer_of(line[1], 0, first_read, what, answer[1]);
    if (answer[0] != CacheHit || answer[1] != CacheMiss) begin
      fail($sformatf("%0s: first pass of %0s in cycle %0d answered %0s on A and %0s on B, hit and miss expected", what,
                     load.text(), first_read, answer[0].name(), answer[1].name()));
    end
    review_notice(line[0], cycle + 1, 0, 0);
    head_wait(HeadNotice, line[0], 0, cycle, what, taken_a);
    head_wait(HeadMiss, younger_line, 0, younger.dispatch_cycle - 1, what, request);

    // head, fill of B
    th.alu_head_until = cycle + 1;
    env.l1.thread_fill_not_before[0][line[1]] = cycle + 4;
    head_wait(HeadFill, line[1], 0, cycle, what, fill_b);
    if (cycle != fill_b) fail($sformatf("%0s: fill of B in cycle %0d seen only in cycle %0d", what, fill_b, cycle));

    // The younger load's fill lands in the retry's read cycle, which lets a strict-mode
    // cache answer that read busy. Only B is answered busy, from the busy control,
    // because the bank conflict knob would answer A busy as well.
    env.l1.thread_fill_not_before[0][younger_line] = fill_b + 4;
    env.l1.answer_busy(0, busy_pa);

    // retry misses on A and is busy on B
    head_wait(HeadRead, line[1], 0, fill_b, what, retry);
    restart = retry + 2;
    review_notice(line[1], restart + StrictHalfNotice[round], 1, busy_pa);
    env.l1.thread_fill_not_before[0][line[0]] = retry + StrictHalfGap[round];
    busy_answer_of(line[0], 0, retry, what, answer[0]);
    busy_answer_of(line[1], 0, retry, what, answer[1]);
    younger_fill = head_fill_of(younger_line, 0, fill_b);
    if (younger_fill != retry) begin
      fail($sformatf("%0s: retry of %0s read in cycle %0d, the younger load's fill came in cycle %0d, so B's busy answer has no fill in its cycle",
                     what, load.text(), retry, younger_fill));
    end
    if (answer[0] != CacheMiss || answer[1] != CacheBusy) begin
      fail($sformatf("%0s: retry of %0s in cycle %0d answered %0s on A and %0s on B, miss and busy expected", what,
                     load.text(), retry, answer[0].name(), answer[1].name()));
    end

    // miss on A, its fill, the next retry
    head_wait(HeadMiss, line[0], 0, retry, what, request_a);
    head_wait(HeadFill, line[0], 0, retry, what, fill_a);
    if ((fill_a - (retry + 1) > HeadHoldCycles) != lapsed) begin
      fail($sformatf("%0s: fill of A in cycle %0d, %0d cycles after the busy answer, where the plan put it %0s the hold's limit",
                     what, fill_a, fill_a - (retry + 1), lapsed ? "after" : "inside"));
    end
    head_wait(HeadRead, line[0], 0, fill_a, what, next_retry);
    if (lapsed) begin
      kept_line = line[0];
      kept_from = next_retry + 1;
      kept_load = load;
    end
    env.l1.thread_fill_not_before[0].delete(line[1]);
    busy_answer_of(line[0], 0, next_retry, what, answer[0]);
    busy_answer_of(line[1], 0, next_retry, what, answer[1]);

    // The checks wait for the writeback, so that an assertion on the same event fails first.
    while (load.done_cycle < 0) begin
      @(cycle_done);
      if (cycle > fill_a + HeadWait) fail($sformatf("%0s: %0s not written back %0d cycles after the fill of A in cycle %0d",
                                                   what, load.text(), HeadWait, fill_a));
    end
    expected = memory_bytes(0, va, size_bytes(load.op.size));
    kept_from = -1;
    refill_b = head_fill_of(line[1], 0, next_retry);
    bound = lapsed ? refill_b : fill_a;
    head_wait(HeadNotice, line[1], 0, retry, what, taken_b);

    // answers after the fill of A
    if (answer[0] != CacheHit || answer[1] != (lapsed ? CacheMiss : CacheHit)) begin
      fail($sformatf("%0s: retry of %0s in cycle %0d after the fill of A answered %0s on A and %0s on B, hit and %0s expected (notice of B taken in cycle %0d)",
                     what, load.text(), next_retry, answer[0].name(), answer[1].name(), lapsed ? "miss" : "hit",
                     taken_b));
    end

    // notice of B against the hold
    if (lapsed) begin
      if (taken_b <= restart + HeadHoldCycles || taken_b > restart + HeadHoldCycles + 2) begin
        fail($sformatf("%0s: notice of B taken in cycle %0d, the hold restarted in cycle %0d holds it through cycle %0d and no later",
                       what, taken_b, restart, restart + HeadHoldCycles));
      end
    end else if (taken_b <= next_retry + 2 || taken_b > next_retry + 4) begin
      fail($sformatf("%0s: notice of B taken in cycle %0d, the retry after the fill of A read in cycle %0d, so the hold ends after cycle %0d",
                     what, taken_b, next_retry, next_retry + 2));
    end

    // miss requests
    misses_a = busy_misses(line[0], 0, retry);
    misses_b = busy_misses(line[1], 0, retry);
    request_b = head_miss_of(line[1], 0, retry);
    if (misses_a != 1 || misses_b != (lapsed ? 1 : 0) || (lapsed && request_b <= next_retry)) begin
      fail($sformatf("%0s: after the busy retry %0s asked for A %0d times and for B %0d times (first in cycle %0d), once for A and %0s for B expected",
                     what, load.text(), misses_a, misses_b, request_b, lapsed ? "once after the next retry" : "never"));
    end

    // writeback cycle and value
    note($sformatf("%0s: %0s first read %0d, notice of A %0d, fill of B %0d, busy retry %0d with the younger fill, miss on A %0d, fill of A %0d (%0d after the busy answer), retry %0d, notice of B %0d, miss on B %0d, fill of B %0d, writeback %0d",
                   what, load.text(), first_read, taken_a, fill_b, retry, request_a, fill_a, fill_a - (retry + 1),
                   next_retry, taken_b, request_b, refill_b, load.done_cycle));
    if (load.done_cycle != bound + 5) begin
      fail($sformatf("%0s: %0s written back in cycle %0d, 5 cycles after the fill of %0s in cycle %0d expected", what,
                     load.text(), load.done_cycle, lapsed ? "B" : "A", bound));
    end
    if (load.value != xdata_t'(expected) || load.cause != ExcNone) begin
      fail($sformatf("%0s: %0s written back with %h cause %0d, memory holds %h", what, load.text(), load.value,
                     load.cause, expected));
    end
    wait_thread_idle(0, 300, what);
    if (load.commit_cycle < 0 || load.snoop_kept) fail($sformatf("%0s: the value of %0s was not compared with the model", what,
                                                                 load.text()));
    if (lapsed) lapsed_rounds++;
    else within_rounds++;
    foreach (line[half]) env.l1.thread_fill_not_before[0].delete(line[half]);
    env.l1.thread_fill_not_before[0].delete(younger_line);
  end
  note($sformatf("%0d rounds filled A inside the restarted hold and %0d after its limit", within_rounds, lapsed_rounds));
  if (within_rounds == 0) fail("no round filled A inside the restarted hold");
  if (lapsed_rounds == 0) fail("no round filled A after the limit of the restarted hold");
  snoop_finish(1);
endtask

task automatic run_head_strict_busy_half_test(string name, output bit found);
  found = 1;
  case (name)
    "head_strict_busy_half": test_head_strict_busy_half();
    default: found = 0;
  endcase
endtask
