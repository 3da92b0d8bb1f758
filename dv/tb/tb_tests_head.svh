// SHARED HELPERS
localparam longint HeadNever = 64'h7FFF_FFFF_FFFF;
localparam int HeadWait = 100;  // most cycles a directed step may take

function automatic longint head_miss_of(longint unsigned line, int thread, longint after);
  foreach (env.l1.miss_log[index]) begin
    if (env.l1.miss_log[index].line == line && int'(env.l1.miss_log[index].thread) == thread &&
        env.l1.miss_log[index].cycle > after) return env.l1.miss_log[index].cycle;
  end
  return -1;
endfunction

function automatic longint head_fill_of(longint unsigned line, int thread, longint after);
  foreach (env.l1.fill_log[index]) begin
    if (env.l1.fill_log[index].line == line && int'(env.l1.fill_log[index].thread) == thread &&
        env.l1.fill_log[index].cycle > after) return env.l1.fill_log[index].cycle;
  end
  return -1;
endfunction

function automatic longint head_last_fill(longint unsigned line, int thread, longint limit);
  longint last;
  last = -1;
  foreach (env.l1.fill_log[index]) begin
    if (env.l1.fill_log[index].line == line && int'(env.l1.fill_log[index].thread) == thread &&
        env.l1.fill_log[index].cycle < limit) last = env.l1.fill_log[index].cycle;
  end
  return last;
endfunction

typedef enum int {
  HeadRead,
  HeadMiss,
  HeadFill,
  HeadNotice
} head_event_e;

function automatic longint head_lookup(head_event_e kind, longint unsigned line, int thread, longint after);
  case (kind)
    HeadRead: return review_line_read(line, thread, after + 1);
    HeadMiss: return head_miss_of(line, thread, after);
    HeadFill: return head_fill_of(line, thread, after);
    default: return release_notice_taken(line, after + 1);
  endcase
endfunction

// First event of a kind after a cycle, waited for up to HeadWait cycles
task automatic head_wait(head_event_e kind, longint unsigned line, int thread, longint after, string what,
                         output longint seen);
  int waited;
  waited = 0;
  seen = head_lookup(kind, line, thread, after);
  while (seen < 0) begin
    @(cycle_done);
    seen = head_lookup(kind, line, thread, after);
    if (++waited > HeadWait) fail($sformatf("%0s: no %0s of line %h by thread %0d after cycle %0d", what, kind.name(),
                                            line << LineOffW, thread, after));
  end
endtask

// No miss request for the kept half's line from the keeping P3 cycle to the writeback
longint unsigned kept_line;
longint kept_from = -1;
tb_flight kept_load;

task automatic kept_monitor();
  int seen;
  seen = 0;
  forever begin
    @(cycle_done);
    for (; seen < env.l1.miss_log.size(); seen++) begin
      tb_miss_log_t miss;
      miss = env.l1.miss_log[seen];
      if (kept_from < 0 || miss.line != kept_line || int'(miss.thread) != kept_load.thread) continue;
      if (miss.cycle > kept_from && kept_load.done_cycle < 0) begin
        fail($sformatf("%0s: miss request for line %h in cycle %0d, the line of the half it kept in cycle %0d",
                       kept_load.text(), kept_line << LineOffW, miss.cycle, kept_from));
      end
    end
  end
endtask

// KEPT HALF AND A FLUSH OF YOUNGER OPS
// Thread 0's crossing load (first half on A, second on B) reads behind an ALU op at the
// ROB head: A misses, B hits and nothing is kept. A notice then takes B, and the load
// becomes the head. The retry after the fill of A keeps the half on A and waits on B.
// A flush of the ops behind the load falls 1 to KeptRounds cycles after the fill of A,
// so one round puts it in the P3 cycle that keeps A. A notice then takes A. The load
// must not ask for A again and must write back by 6 (shared) or 5 (strict) cycles after
// the fill of B. The thread's last load that kept a half lies KeptDistance ROB IDs back,
// more than half the ID space.
localparam int KeptRounds = 8;
localparam int KeptDistance = 160;
localparam int KeptYounger = 4;

// Notice of the kept line, fill of the other, writeback bound
task automatic kept_finish(tb_flight load, longint unsigned kept, longint unsigned waited, longint keep, int bound,
                           string what, output longint taken, output longint fill);
  kept_line = kept;
  kept_from = keep;
  kept_load = load;
  review_notice(kept, cycle + 1 > keep + 2 ? cycle + 1 : keep + 2, 0, 0);
  head_wait(HeadNotice, kept, 0, cycle, what, taken);
  env.l1.fill_not_before[waited] = cycle + 2;
  head_wait(HeadFill, waited, 0, cycle, what, fill);
  while (load.done_cycle < 0) begin
    if (cycle >= fill + bound) begin
      fail($sformatf("%0s: %0s not written back %0d cycles after the fill in cycle %0d of the line it waits on (kept half read in cycle %0d, its line noticed in %0d)",
                     what, load.text(), bound, fill, keep - 1, taken));
    end
    @(cycle_done);
  end
  kept_from = -1;
  env.l1.fill_not_before.delete(waited);
endtask

// First kept half of the thread
task automatic kept_prime(int bound, output rob_id_t kept_id);
  longint unsigned va;
  longint unsigned line[2];
  longint request;
  longint read;
  longint taken;
  longint fill;
  int first;
  tb_flight load;
  va = env.normal_pages[0][1] + longint'(60) * LineBytes + 60;
  line[0] = line_pa(0, va);
  line[1] = line_pa(0, va + 8);
  env.l1.set_line(line[1], LineAbsent);
  env.l1.fill_not_before[line[1]] = HeadNever;
  first = program_size(0);
  env.add(0, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));
  while (!env.core.threads[0].incarnation.exists(first)) @(cycle_done);
  load = flight_of(0, first);
  head_wait(HeadMiss, line[1], 0, load.dispatch_cycle - 1, "first kept half", request);
  head_wait(HeadRead, line[0], 0, load.dispatch_cycle - 1, "first kept half", read);
  kept_finish(load, line[0], line[1], read + 1, bound, "first kept half", taken, fill);
  note($sformatf("%0s read %0d, notice of its first line %0d, fill of its second line %0d, writeback %0d", load.text(),
                 read, taken, fill, load.done_cycle));
  wait_thread_idle(0, 300, "first kept half");
  kept_id = load.rob_id;
endtask

task automatic test_head_kept_flush();
  bit strict;
  int bound;
  int reached;
  rob_id_t kept_id;
  tb_thread th;
  strict = $test$plusargs("strict");
  bound = strict ? 5 : 6;
  review_head_setup();
  env.set_split_crossing();
  snoop_start();
  fork
    kept_monitor();
  join_none
  if (strict) set_mode(1);
  th = env.core.threads[0];
  kept_prime(bound, kept_id);
  reached = 0;
  for (int round = 0; round < KeptRounds; round++) begin
    longint unsigned va;
    longint unsigned line[2];
    longint first_read;
    longint fill[2];
    longint retry;
    longint flush;
    longint taken;
    longint request;
    int first;
    string what;
    tb_flight load;
    tb_flight younger[$];
    what = $sformatf("%0s mode round %0d", strict ? "strict" : "shared", round);
    va = env.normal_pages[0][1] + longint'(4 * round + 2) * LineBytes + 60;
    line[0] = line_pa(0, va);
    line[1] = line_pa(0, va + 8);
    env.l1.set_line(line[0], LineAbsent);
    foreach (line[half]) env.l1.fill_not_before[line[half]] = HeadNever;

    // load and younger ops behind an ALU op
    th.alu_head_id = kept_id + rob_id_t'(KeptDistance - 1);
    th.tail_id = kept_id + rob_id_t'(KeptDistance);
    th.alu_head_until = HeadNever;
    first = program_size(0);
    env.add(0, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));
    for (int index = 0; index < KeptYounger; index++) begin
      env.add(0, with_operands(env.load(env.normal_pages[0][0] + longint'(8 * round + index) * LineBytes +
                                        longint'(index) * WordBytes, SizeDouble), OperandWithDispatch, 0));
    end
    while (!th.incarnation.exists(first + KeptYounger)) @(cycle_done);
    load = flight_of(0, first);
    younger.delete();
    for (int index = 1; index <= KeptYounger; index++) younger.push_back(flight_of(0, first + index));
    if (younger[0].rob_id != load.rob_id + rob_id_t'(1)) fail($sformatf("%0s: %0s does not follow %0s", what,
                                                                         younger[0].text(), load.text()));

    // first pass, notice of B
    head_wait(HeadMiss, line[0], 0, load.dispatch_cycle - 1, what, request);
    head_wait(HeadRead, line[1], 0, load.dispatch_cycle - 1, what, first_read);
    review_notice(line[1], cycle + 1, 0, 0);
    head_wait(HeadNotice, line[1], 0, cycle, what, taken);

    // head, fill of A, flush
    th.alu_head_until = cycle + 1;
    env.l1.fill_not_before[line[0]] = cycle + 4;
    head_wait(HeadFill, line[0], 0, cycle, what, fill[0]);
    flush = fill[0] + 1 + round;
    th.flush_index = first + 1;
    th.flush_cycle = flush;

    // retry keeps A
    head_wait(HeadRead, line[0], 0, fill[0], what, retry);
    head_wait(HeadMiss, line[1], 0, retry, what, request);
    while (cycle <= flush) @(cycle_done);
    foreach (younger[index]) begin
      if (younger[index].kill_cycle != flush) fail($sformatf("%0s: %0s not killed by the flush in cycle %0d", what,
                                                             younger[index].text(), flush));
    end
    if (load.killed || load.done_cycle >= 0) fail($sformatf("%0s: %0s killed or written back before the fill of B", what,
                                                            load.text()));
    if (flush == retry + 1) reached++;

    // notice of A, fill of B
    kept_finish(load, line[0], line[1], retry + 1, bound, what, taken, fill[1]);
    note($sformatf("%0s: %0s first read %0d, fill of A %0d, retry read %0d, flush %0d, notice of A %0d, fill of B %0d, writeback %0d",
                   what, load.text(), first_read, fill[0], retry, flush, taken, fill[1], load.done_cycle));
    wait_thread_idle(0, 300, what);
    env.l1.fill_not_before.delete(line[0]);
    kept_id = load.rob_id;
  end
  note($sformatf("%0d of %0d rounds with the flush in the P3 cycle that keeps the half", reached, KeptRounds));
  if (reached == 0) fail("no flush fell in the P3 cycle of the pass that keeps the half, so the case was not reached");
  snoop_finish(1);
endtask

// STRICT MODE, THE OTHER THREAD'S FILL OF THE UNKEPT LINE
// Thread 1's crossing load reads lines A and B of a page that thread 0 maps as well. Its
// first pass, behind an ALU op at the ROB head, hits on A and misses on B, and a notice
// then takes A. The retry after thread 1's fill of B misses on A and is answered busy
// on B, so it keeps nothing and waits on A. Thread 0 then misses on B, and its fill,
// which moves B to thread 0's ways, is swept from 6 cycles before thread 1's fill of A
// to 3 after it. Where it comes first, the retry after the fill of A keeps A and misses
// on B, and thread 1 fills B again. Every value must match the model, and the load must
// write back 5 cycles after thread 1's last fill of its lines.
localparam int RefillRounds = 10;
localparam int RefillEarliest = -6;
localparam int RefillGap = 16;  // retry to the fill of A, room for thread 0's miss

task automatic test_head_strict_refill();
  int reached;
  longint unsigned vas[RefillRounds];
  tb_thread th;
  review_head_setup();
  env.set_split_crossing();
  for (int round = 0; round < RefillRounds; round++) begin
    vas[round] = share_with_other(env.normal_pages[0][1] + longint'(4 * round + 2) * LineBytes) + 59;
  end
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  snoop_start();
  set_mode(1);
  th = env.core.threads[1];
  reached = 0;
  for (int round = 0; round < RefillRounds; round++) begin
    longint unsigned va;
    longint unsigned line[2];
    longint unsigned busy_pa;
    longint plan;
    longint request;
    longint first_read;
    longint taken;
    longint own_fill;
    longint other_fill;
    longint fill_a;
    longint retry[2];
    longint last_own;
    int offset;
    int first;
    string what;
    tb_flight load;
    tb_flight other;
    what = $sformatf("round %0d", round);
    offset = RefillEarliest + round;
    va = vas[round];
    line[0] = line_pa(1, va);
    line[1] = line_pa(1, va + 8);
    busy_pa = env.translate(1, va + 8) & ~longint'(WordBytes - 1);
    env.l1.set_line(line[0], LineAbsent);
    env.l1.set_line(line[1], LineAbsent);
    review_strict_line(line[0]);
    env.l1.thread_fill_not_before[1][line[0]] = HeadNever;
    env.l1.thread_fill_not_before[1][line[1]] = HeadNever;
    env.l1.thread_fill_not_before[0][line[1]] = HeadNever;

    // first pass behind an ALU op, notice of A
    th.alu_head_id = th.tail_id;
    th.tail_id = th.tail_id + rob_id_t'(1);
    th.alu_head_until = HeadNever;
    first = program_size(1);
    env.add(1, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));
    while (!th.incarnation.exists(first)) @(cycle_done);
    load = flight_of(1, first);
    head_wait(HeadRead, line[0], 1, load.dispatch_cycle - 1, what, first_read);
    head_wait(HeadMiss, line[1], 1, load.dispatch_cycle - 1, what, request);
    review_notice(line[0], first_read + 1 + round % 3, 0, 0);
    head_wait(HeadNotice, line[0], 1, first_read, what, taken);

    // fill of B, busy retry
    th.alu_head_until = cycle + 1;
    env.l1.thread_fill_not_before[1][line[1]] = cycle + 4;
    head_wait(HeadFill, line[1], 1, cycle, what, own_fill);
    env.l1.thread_fill_not_before[1][line[1]] = HeadNever;
    env.l1.answer_busy(1, busy_pa);
    head_wait(HeadRead, line[0], 1, own_fill, what, retry[0]);

    // thread 0's miss on B, both fills placed
    first = program_size(0);
    env.add(0, with_operands(env.load(env.normal_pages[0][1] + longint'(4 * round + 3) * LineBytes + 3 * WordBytes,
                                      SizeDouble), OperandWithDispatch, 0));
    while (!env.core.threads[0].incarnation.exists(first)) @(cycle_done);
    other = flight_of(0, first);
    head_wait(HeadMiss, line[1], 0, other.dispatch_cycle - 1, what, request);
    plan = retry[0] + RefillGap;
    if (plan <= cycle + 2) fail($sformatf("%0s: thread 0's miss on B came in cycle %0d, too late for the fill of A in %0d",
                                           what, request, plan));
    env.l1.thread_fill_not_before[1][line[0]] = plan;
    env.l1.thread_fill_not_before[0][line[1]] = plan + offset;
    head_wait(HeadFill, line[0], 1, retry[0], what, fill_a);
    head_wait(HeadFill, line[1], 0, request, what, other_fill);
    head_wait(HeadRead, line[0], 1, fill_a, what, retry[1]);
    if (!env.l1.busy_next.num() && other_fill > retry[0] && other_fill < fill_a) reached++;

    // thread 1 fills B again
    env.l1.thread_fill_not_before[1][line[1]] = cycle + 2;
    while (load.done_cycle < 0) begin
      @(cycle_done);
      if (cycle > fill_a + HeadWait) fail($sformatf("%0s: %0s not written back %0d cycles after the fill of A in cycle %0d",
                                                   what, load.text(), HeadWait, fill_a));
    end

    // bound from the last own fill
    last_own = head_last_fill(line[0], 1, load.done_cycle);
    if (head_last_fill(line[1], 1, load.done_cycle) > last_own) last_own = head_last_fill(line[1], 1, load.done_cycle);
    note($sformatf("%0s: %0s first read %0d, notice of A %0d, thread 1 fill of B %0d, busy retry %0d, fill of A %0d, thread 0 fill of B %0d, retry %0d, last own fill %0d, writeback %0d",
                   what, load.text(), first_read, taken, own_fill, retry[0], fill_a, other_fill, retry[1], last_own,
                   load.done_cycle));
    if (load.done_cycle > last_own + 5) begin
      fail($sformatf("%0s: %0s written back in cycle %0d, 5 cycles after thread 1's last fill of its lines in cycle %0d expected",
                     what, load.text(), load.done_cycle, last_own));
    end
    wait_thread_idle(1, 300, what);
    wait_thread_idle(0, 300, what);
    env.l1.busy_next.delete();
    foreach (line[half]) begin
      env.l1.thread_fill_not_before[0].delete(line[half]);
      env.l1.thread_fill_not_before[1].delete(line[half]);
    end
  end
  note($sformatf("%0d of %0d rounds with thread 0's fill of B between the busy retry and thread 1's fill of A", reached,
                 RefillRounds));
  if (reached == 0) fail("thread 0's fill of B never fell between the busy retry and the fill of A, so the case was not reached");
  snoop_finish(1);
endtask

task automatic run_head_test(string name, output bit found);
  found = 1;
  case (name)
    "head_kept_flush": test_head_kept_flush();
    "head_strict_refill": test_head_strict_refill();
    default: found = 0;
  endcase
endtask
