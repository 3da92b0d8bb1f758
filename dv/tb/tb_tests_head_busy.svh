// HEAD RETRY WITH THE OTHER HALF BUSY
// Shared mode, thread 0 alone. A store of the thread to line S, present but not
// writable, waits in the CSB on its ownership fill. The thread's crossing load then
// reads behind an ALU op at the ROB head, misses on line A and hits on line B, and a
// notice takes B before the load is the head. The fill of S is placed BusyWriteGap
// cycles after the fill of A, so the CSB's retried write of S, whose mask covers the
// bank of B, falls in the cycle of the head's retry and makes its read of B busy. The
// retry keeps the half on A, and the next one misses on B, the load's first miss on
// that line. A notice then takes A and B is filled. The load must not ask for A again
// and must write back the memory value by BusyBound cycles after the fill of B. Odd
// rounds put A on the second half, and the split point moves every two rounds.
localparam int BusyRounds = 8;
localparam int BusyWriteGap = 2;  // fill of A to the fill of S
localparam int BusyBound = 6;  // fill of B to the writeback, shared mode
localparam int BusyOffset[4] = '{60, 57, 63, 62};  // first byte in the first line, per two rounds
localparam mem_size_e BusySize[4] = '{SizeDouble, SizeDouble, SizeDouble, SizeWord};

// Answer to a read, from the cache's read log
function automatic bit busy_answer_find(longint unsigned line, int thread, longint read, output cache_status_e status);
  foreach (env.l1.read_log[index]) begin
    if (env.l1.read_log[index].cycle == read && int'(env.l1.read_log[index].thread) == thread &&
        (env.l1.read_log[index].pa >> LineOffW) == line && env.l1.read_log[index].answered) begin
      status = env.l1.read_log[index].status;
      return 1;
    end
  end
  return 0;
endfunction

function automatic string busy_answer_text(longint unsigned line, int thread, longint read);
  cache_status_e status;
  if (!busy_answer_find(line, thread, read, status)) return "no read";
  case (status)
    CacheHit: return "hit";
    CacheMiss: return "miss";
    default: return "busy";
  endcase
endfunction

function automatic bit busy_write_on(longint unsigned line, int thread, longint at, int bank);
  foreach (env.l1.write_log[index]) begin
    if (env.l1.write_log[index].line == line && int'(env.l1.write_log[index].thread) == thread &&
        env.l1.write_log[index].cycle == at && env.l1.write_log[index].mask[bank*WordBytes+:WordBytes] != 0) begin
      return 1;
    end
  end
  return 0;
endfunction

task automatic test_head_busy_other();
  int reached;
  tb_thread th;
  review_head_setup();
  knobs.bank_conflict = 1;
  env.set_split_crossing();
  snoop_start();
  fork
    kept_monitor();
  join_none
  th = env.core.threads[0];
  reached = 0;
  for (int round = 0; round < BusyRounds; round++) begin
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
    longint fill_a;
    longint fill_store;
    longint retry;
    longint fill_b;
    int kept;
    int bank;
    int first;
    bit write_met;
    string what;
    string answer[2];
    tb_flight store;
    tb_flight load;
    what = $sformatf("round %0d", round);

    // split point and size, A on the first half in even rounds
    kept = round % 2;
    va = env.normal_pages[0][1] + longint'(4 * round + 2) * LineBytes + longint'(BusyOffset[round / 2]);
    line[0] = line_pa(0, va);
    line[1] = line_pa(0, va + longint'(size_bytes(BusySize[round / 2])) - 1);
    bank = kept == 0 ? 0 : Banks - 1;
    env.l1.set_line(line[kept], LineAbsent);
    env.l1.set_line(line[1 - kept], LineReadable);
    env.l1.fill_not_before[line[kept]] = HeadNever;

    // store to S into the CSB, ownership request held
    store_va = env.normal_pages[0][0] + longint'(4 * round + 1) * LineBytes + longint'(bank) * WordBytes;
    store_line = line_pa(0, store_va);
    env.l1.set_line(store_line, LineReadable);
    env.l1.fill_not_before[store_line] = HeadNever;
    first = program_size(0);
    env.add(0, with_operands(env.store(store_va, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
    while (!th.incarnation.exists(first)) @(cycle_done);
    store = flight_of(0, first);
    head_wait(HeadMiss, store_line, 0, store.dispatch_cycle, what, own_request);
    wait_thread_idle(0, HeadWait, what);

    // load behind an ALU op, first pass, notice of B
    th.alu_head_id = th.tail_id;
    th.tail_id = th.tail_id + rob_id_t'(1);
    th.alu_head_until = HeadNever;
    first = program_size(0);
    env.add(0, with_operands(env.load(va, BusySize[round / 2]), OperandWithDispatch, 0));
    while (!th.incarnation.exists(first)) @(cycle_done);
    load = flight_of(0, first);
    head_wait(HeadMiss, line[kept], 0, load.dispatch_cycle - 1, what, request);
    head_wait(HeadRead, line[1 - kept], 0, load.dispatch_cycle - 1, what, first_read);
    review_notice(line[1 - kept], cycle + 1, 0, 0);
    head_wait(HeadNotice, line[1 - kept], 0, cycle, what, taken);
    answer[0] = busy_answer_text(line[kept], 0, first_read);
    answer[1] = busy_answer_text(line[1 - kept], 0, first_read);
    if (answer[0] != "miss" || answer[1] != "hit") begin
      fail($sformatf("%0s: %0s first read in cycle %0d answered %0s on A and %0s on B, a miss and a hit expected", what,
                     load.text(), first_read, answer[0], answer[1]));
    end

    // head, fill of A, fill of S for the retry cycle
    th.alu_head_until = cycle + 1;
    plan = cycle + 4;
    env.l1.fill_not_before[line[kept]] = plan;
    env.l1.fill_not_before[store_line] = plan + BusyWriteGap;
    head_wait(HeadFill, line[kept], 0, cycle, what, fill_a);
    head_wait(HeadFill, store_line, 0, own_request, what, fill_store);

    // retry keeps A, the next misses on B
    head_wait(HeadRead, line[kept], 0, fill_a, what, retry);
    kept_line = line[kept];
    kept_from = retry + 1;
    kept_load = load;
    head_wait(HeadMiss, line[1 - kept], 0, retry, what, request);
    answer[0] = busy_answer_text(line[kept], 0, retry);
    answer[1] = busy_answer_text(line[1 - kept], 0, retry);
    write_met = busy_write_on(store_line, 0, retry, bank);
    if (load.done_cycle >= 0) fail($sformatf("%0s: %0s written back before the fill of B", what, load.text()));
    if (answer[0] == "hit" && answer[1] == "busy" && write_met &&
        head_miss_of(line[1 - kept], 0, load.dispatch_cycle - 1) == request) begin
      reached++;
    end else begin
      note($sformatf("%0s: retry in cycle %0d answered %0s on A and %0s on B, write of S in that cycle %0d, so the case was missed",
                     what, retry, answer[0], answer[1], write_met));
    end

    // notice of A, fill of B, writeback bound and value
    kept_finish(load, line[kept], line[1 - kept], retry + 1, BusyBound, what, taken, fill_b);
    expected = memory_bytes(0, va, size_bytes(load.op.size));
    if (load.value != xdata_t'(expected) || load.cause != ExcNone) begin
      fail($sformatf("%0s: %0s written back with %h cause %0d, memory holds %h", what, load.text(), load.value,
                     load.cause, expected));
    end
    note($sformatf("%0s: %0s A %0s half, first read %0d, fill of A %0d, fill of S %0d, retry %0d (A %0s, B %0s), miss on B %0d, notice of A %0d, fill of B %0d, writeback %0d",
                   what, load.text(), kept == 0 ? "first" : "second", first_read, fill_a, fill_store, retry, answer[0],
                   answer[1], request, taken, fill_b, load.done_cycle));
    wait_thread_idle(0, 300, what);
    if (load.snoop_kept || load.commit_cycle < 0) fail($sformatf("%0s: %0s committed without its value check", what,
                                                                 load.text()));
    env.l1.fill_not_before.delete(line[kept]);
    env.l1.fill_not_before.delete(store_line);
  end
  note($sformatf("%0d of %0d rounds with the retry after the fill of A answered hit on A and busy on B for the CSB's write",
                 reached, BusyRounds));
  if (reached == 0) fail("no retry after the fill of A met the CSB's write on the bank of B, so the case was not reached");
  snoop_finish(1);
endtask

task automatic run_head_busy_test(string name, output bit found);
  found = 1;
  case (name)
    "head_busy_other": test_head_busy_other();
    default: found = 0;
  endcase
endtask
