// HEAD RETRY WITH THE FIRST HALF MISSING AND THE SECOND BUSY
// Shared mode, thread 0 alone. A store of the thread to line S, present but not
// writable, waits in the CSB on its ownership fill. The thread's crossing load then
// reads behind an ALU op at the ROB head, hits on A (first half) and misses on B
// (second half), and a notice takes A before the load is the head. The fill of S is
// placed 2 cycles after the fill of B, so the CSB's retried write, whose mask covers
// bank 0, falls in the cycle of the head's retry: A misses and B is answered busy.
// The busy answer restarts the hold on both lines, so a notice of B presented from
// the cycle after it must wait until the cycle after the P3 cycle of the retry that
// follows the fill of A, and that retry hits on both lines. The split point, the
// notice delay and the fill of A move from round to round. The last round puts the
// fill of A past the hold's limit, so the notice takes B at the limit and the load
// misses on B once more.
localparam int BusyHalfRounds = 8;
localparam int BusyHalfWriteGap = 2;  // fill of B to the fill of S
localparam int BusyHalfBound = 6;  // fill to the writeback, shared mode
localparam int BusyHalfOffset[BusyHalfRounds] = '{60, 57, 63, 62, 63, 61, 61, 57};  // first byte in A
localparam mem_size_e BusyHalfSize[BusyHalfRounds] = '{SizeDouble, SizeDouble, SizeDouble, SizeWord, SizeHalf,
                                                        SizeDouble, SizeWord, SizeDouble};
localparam int BusyHalfNotice[BusyHalfRounds] = '{0, 0, 1, 3, 0, 6, 0, 2};  // from the cycle after the busy answer
localparam int BusyHalfFill[BusyHalfRounds] = '{15, 6, 10, 20, 27, 30, 33, 40};  // fill of A, from the same cycle

// First cycle in which the notice of B is presented
longint unsigned busy_half_line;
longint busy_half_shown = -1;

task automatic busy_half_monitor();
  forever begin
    @(cycle_done);
    if (busy_half_shown < 0 && env.l1.inval_valid && longint'(env.l1.inval.line) == busy_half_line) begin
      busy_half_shown = cycle;
    end
  end
endtask

// A hold from start through the cycle after the retry's P3, or start+32 at the latest
function automatic bit busy_half_held(longint at, longint start, longint retry_p3);
  longint last;
  last = retry_p3 + 1 < start + HeadHoldCycles ? retry_p3 + 1 : start + HeadHoldCycles;
  return at >= start && at <= last;
endfunction

// First cycle from shown in which neither the restarted hold nor the fill of A holds B
function automatic longint busy_half_expected(longint shown, longint restart, longint fill_a, longint retry_p3);
  longint at;
  at = shown;
  while (busy_half_held(at, restart, retry_p3) || busy_half_held(at, fill_a, retry_p3)) at++;
  return at;
endfunction

task automatic test_head_busy_half();
  int reached;
  int lapsed_rounds;
  tb_thread th;
  review_head_setup();
  knobs.bank_conflict = 1;
  env.set_split_crossing();
  snoop_start();
  fork
    busy_half_monitor();
  join_none
  th = env.core.threads[0];
  reached = 0;
  lapsed_rounds = 0;
  for (int round = 0; round < BusyHalfRounds; round++) begin
    longint unsigned va;
    longint unsigned store_va;
    longint unsigned store_line;
    longint unsigned line[2];
    longint unsigned expected;
    longint own_request;
    longint request;
    longint first_read;
    longint taken;
    longint plan;
    longint fill_b;
    longint fill_store;
    longint retry;
    longint restart;
    longint miss_a;
    longint fill_a;
    longint next_retry;
    longint notice;
    longint held_until;
    longint last_fill;
    int extra_misses;
    int first;
    bit lapsed;
    string what;
    cache_status_e answer[2];
    tb_flight store;
    tb_flight load;
    what = $sformatf("round %0d", round);

    // lines and split point
    va = env.normal_pages[0][1] + longint'(4 * round + 2) * LineBytes + longint'(BusyHalfOffset[round]);
    line[0] = line_pa(0, va);
    line[1] = line_pa(0, va + longint'(size_bytes(BusyHalfSize[round])) - 1);
    if (line[1] != line[0] + 1) fail($sformatf("%0s: load at VA %h does not cross into the next line", what, va));
    env.l1.set_line(line[0], LineReadable);
    env.l1.set_line(line[1], LineAbsent);
    env.l1.fill_not_before[line[1]] = HeadNever;

    // store to S on bank 0 into the CSB, ownership request held
    store_va = env.normal_pages[0][0] + longint'(4 * round + 1) * LineBytes;
    store_line = line_pa(0, store_va);
    env.l1.set_line(store_line, LineReadable);
    env.l1.fill_not_before[store_line] = HeadNever;
    first = program_size(0);
    env.add(0, with_operands(env.store(store_va, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
    while (!th.incarnation.exists(first)) @(cycle_done);
    store = flight_of(0, first);
    head_wait(HeadMiss, store_line, 0, store.dispatch_cycle, what, own_request);
    wait_thread_idle(0, HeadWait, what);

    // load behind an ALU op, first pass, notice of A
    th.alu_head_id = th.tail_id;
    th.tail_id = th.tail_id + rob_id_t'(1);
    th.alu_head_until = HeadNever;
    first = program_size(0);
    env.add(0, with_operands(env.load(va, BusyHalfSize[round]), OperandWithDispatch, 0));
    while (!th.incarnation.exists(first)) @(cycle_done);
    load = flight_of(0, first);
    head_wait(HeadMiss, line[1], 0, load.dispatch_cycle - 1, what, request);
    head_wait(HeadRead, line[0], 0, load.dispatch_cycle - 1, what, first_read);
    busy_answer_of(line[0], 0, first_read, what, answer[0]);
    busy_answer_of(line[1], 0, first_read, what, answer[1]);
    if (answer[0] != CacheHit || answer[1] != CacheMiss) begin
      fail($sformatf("%0s: first pass of %0s in cycle %0d answered %0s on A and %0s on B, hit and miss expected", what,
                     load.text(), first_read, answer[0].name(), answer[1].name()));
    end
    review_notice(line[0], cycle + 1, 0, 0);
    head_wait(HeadNotice, line[0], 0, cycle, what, taken);

    // head, fill of B, fill of S for the retry cycle
    th.alu_head_until = cycle + 1;
    plan = cycle + 4;
    env.l1.fill_not_before[line[1]] = plan;
    env.l1.fill_not_before[store_line] = plan + BusyHalfWriteGap;
    head_wait(HeadFill, line[1], 0, cycle, what, fill_b);
    head_wait(HeadFill, store_line, 0, own_request, what, fill_store);

    // retry: A misses, B busy; notice of B and fill of A placed from the busy answer
    head_wait(HeadRead, line[0], 0, fill_b, what, retry);
    restart = retry + 2;
    busy_half_line = line[1];
    busy_half_shown = -1;
    review_notice(line[1], restart + longint'(BusyHalfNotice[round]), 0, 0);
    env.l1.fill_not_before[line[0]] = restart + longint'(BusyHalfFill[round]);
    busy_answer_of(line[0], 0, retry, what, answer[0]);
    busy_answer_of(line[1], 0, retry, what, answer[1]);
    if (answer[0] != CacheMiss || answer[1] != CacheBusy || !busy_write_on(store_line, 0, retry, 0)) begin
      fail($sformatf("%0s: retry of %0s in cycle %0d answered %0s on A and %0s on B, write of S on bank 0 in that cycle %0d; miss, busy and the write expected",
                     what, load.text(), retry, answer[0].name(), answer[1].name(), busy_write_on(store_line, 0, retry, 0)));
    end
    reached++;

    // miss on A, its fill and the next retry
    head_wait(HeadMiss, line[0], 0, retry, what, miss_a);
    head_wait(HeadFill, line[0], 0, miss_a, what, fill_a);
    head_wait(HeadRead, line[0], 0, fill_a, what, next_retry);
    head_wait(HeadNotice, line[1], 0, restart - 1, what, notice);
    while (load.done_cycle < 0) begin
      @(cycle_done);
      if (cycle > fill_a + HeadWait) fail($sformatf("%0s: %0s not written back %0d cycles after the fill of A in cycle %0d",
                                                   what, load.text(), HeadWait, fill_a));
    end

    // notice of B held through the cycle after the next retry's P3, or the limit
    if (busy_half_shown < 0 || busy_half_shown > notice) fail($sformatf("%0s: notice of B taken in cycle %0d never seen presented",
                                                                       what, notice));
    held_until = busy_half_expected(busy_half_shown, restart, fill_a, next_retry + 1);
    lapsed = held_until < next_retry + 3;
    if (notice != held_until) begin
      fail($sformatf("%0s: notice of B presented from cycle %0d taken in cycle %0d, cycle %0d expected (busy answer %0d, fill of A %0d, next retry P3 %0d)",
                     what, busy_half_shown, notice, held_until, retry + 1, fill_a, next_retry + 1));
    end

    // misses on B, writeback bound from the last fill
    extra_misses = busy_misses(line[1], 0, request);
    if (extra_misses != (lapsed ? 1 : 0)) begin
      fail($sformatf("%0s: %0s made %0d more miss requests for B after its first in cycle %0d, %0d expected", what,
                     load.text(), extra_misses, request, lapsed ? 1 : 0));
    end
    if (busy_misses(line[0], 0, retry) != 1) begin
      fail($sformatf("%0s: %0s made %0d miss requests for A after the busy retry, 1 expected", what, load.text(),
                     busy_misses(line[0], 0, retry)));
    end
    last_fill = lapsed ? head_last_fill(line[1], 0, load.done_cycle) : fill_a;
    if (load.done_cycle > last_fill + BusyHalfBound) begin
      fail($sformatf("%0s: %0s written back in cycle %0d, more than %0d cycles after the fill in cycle %0d", what,
                     load.text(), load.done_cycle, BusyHalfBound, last_fill));
    end
    expected = memory_bytes(0, va, size_bytes(load.op.size));
    if (load.value != xdata_t'(expected) || load.cause != ExcNone) begin
      fail($sformatf("%0s: %0s written back with %h cause %0d, memory holds %h", what, load.text(), load.value,
                     load.cause, expected));
    end
    if (lapsed) lapsed_rounds++;
    note($sformatf("%0s: %0s first read %0d, notice of A %0d, fill of B %0d, fill of S %0d, retry %0d (A %0s, B %0s), miss on A %0d, notice of B shown %0d taken %0d, fill of A %0d, next retry %0d, %0d more misses on B, last fill %0d, writeback %0d",
                   what, load.text(), first_read, taken, fill_b, fill_store, retry, answer[0].name(), answer[1].name(),
                   miss_a, busy_half_shown, notice, fill_a, next_retry, extra_misses, last_fill, load.done_cycle));
    wait_thread_idle(0, 300, what);
    if (load.snoop_kept || load.commit_cycle < 0) fail($sformatf("%0s: %0s committed without its value check", what,
                                                                 load.text()));
    foreach (line[half]) env.l1.fill_not_before.delete(line[half]);
    env.l1.fill_not_before.delete(store_line);
  end
  note($sformatf("%0d of %0d rounds with the retry answered miss on A and busy on B, %0d with the fill of A past the hold's limit",
                 reached, BusyHalfRounds, lapsed_rounds));
  if (lapsed_rounds != 1) fail($sformatf("%0d rounds with the hold lapsed before the fill of A, 1 expected", lapsed_rounds));
  snoop_finish(1);
endtask

task automatic run_head_busy_half_test(string name, output bit found);
  found = 1;
  case (name)
    "head_busy_half": test_head_busy_half();
    default: found = 0;
  endcase
endtask
