// LOAD-TO-USE OF SSIT HITS
// A violation first trains one store PC and one load PC into a set. Loads with
// that PC are then measured with no store of the set in the SQ, with the set's
// store named and resolved, and with it named and unresolved. The last kind must
// wait for the store's S3 and forward its data without a violation, which also
// shows that the load PC still hits the SSIT after the first two kinds.
localparam longint unsigned SsitStorePc = 64'h8000_3000;
localparam longint unsigned SsitLoadPc = 64'h8000_3008;
localparam int SsitRounds = 9;

function automatic void add_with_pc(int thread, tb_op_t op, longint unsigned pc);
  env.add(thread, op);
  env.core.threads[thread].ops[$].pc = pc;
endfunction

function automatic int largest(int values[$]);
  int result;
  result = values[0];
  foreach (values[index]) if (values[index] > result) result = values[index];
  return result;
endfunction

// The store's base comes 10 cycles late, so the load of its word passes it.
task automatic train_ssit();
  int attempts;
  attempts = 0;
  while (violation_requests[0] == 0) begin
    longint unsigned va;
    if (++attempts > 4) fail("four passing loads gave no violation, so the SSIT was never trained");
    va = env.normal_pages[0][0] + longint'(attempts) * LineBytes;
    add_with_pc(0, with_hold(with_operands(env.store(va, SizeDouble, rng.next()), 10, OperandWithDispatch),
                             HoldOlderIdle, 2), SsitStorePc);
    add_with_pc(0, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0), SsitLoadPc);
    run_programs();
    wait_quiet(200);
  end
  expect_counter(0, ViolationCounter, violation_requests[0], "violation");
endtask

task automatic test_latency_ssit();
  int no_store[$];
  int resolved[$];
  int unresolved[$];
  int after_resolve[$];
  int violations_before;
  longint unsigned waits_before;
  longint unsigned waits_after;
  bit missed;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  fork
    watch_speculation();
  join_none
  start_with_predictor(1);

  train_ssit();
  violations_before = violation_requests[0];

  // NO STORE NAMED
  // In odd rounds a store of the set is written to the cache first, so the set's
  // last store has just left the SQ. In even rounds it left long before.
  for (int round = 0; round < SsitRounds; round++) begin
    int first;
    tb_flight flight;
    if (round % 2 == 1) begin
      add_with_pc(0, with_operands(env.store(env.normal_pages[0][1] + longint'(round) * LineBytes, SizeDouble,
                                             rng.next()), OperandWithDispatch, OperandWithDispatch), SsitStorePc);
      run_programs();
      wait_quiet(200);
    end
    first = program_size(0);
    add_with_pc(0, with_hold(with_operands(env.load(env.normal_pages[0][0] + longint'(8 + round) * LineBytes +
                                                    longint'(round % Banks * WordBytes), SizeDouble),
                                           OperandWithDispatch, 0), HoldOlderIdle, 4), SsitLoadPc);
    run_programs();
    wait_quiet(200);
    flight = flight_of(0, first);
    no_store.push_back(int'(flight.done_cycle - flight.base_cycle));
  end

  // STORE NAMED, ADDRESS RESOLVED
  // The load is dispatched once the store has completed, and the store is kept
  // uncommitted in the SQ until the load is written back.
  for (int round = 0; round < SsitRounds; round++) begin
    int first;
    tb_flight store;
    tb_flight load;
    first = program_size(0);
    add_with_pc(0, with_hold(with_operands(env.store(env.normal_pages[0][1] + longint'(20 + round) * LineBytes,
                                                     SizeDouble, rng.next()), OperandWithDispatch,
                                           OperandWithDispatch), HoldOlderIdle, 4), SsitStorePc);
    add_with_pc(0, with_hold(with_operands(env.load(env.normal_pages[0][0] + longint'(20 + round) * LineBytes +
                                                    longint'(round % Banks * WordBytes), SizeDouble),
                                           OperandWithDispatch, 0), HoldOlderDone, 2), SsitLoadPc);
    env.core.threads[0].commit_enable = 1;
    while (!env.core.threads[0].incarnation.exists(first) ||
           env.core.threads[0].incarnation[first].dispatch_cycle < 0) @(cycle_done);
    env.core.threads[0].commit_enable = 0;
    while (!env.core.threads[0].incarnation.exists(first + 1) ||
           env.core.threads[0].incarnation[first + 1].done_cycle < 0) @(cycle_done);
    env.core.threads[0].commit_enable = 1;
    run_programs();
    wait_quiet(200);
    store = flight_of(0, first);
    load = flight_of(0, first + 1);
    if (store.resolve_cycle < 0 || store.resolve_cycle >= load.base_cycle) begin
      fail($sformatf("%0s had its base in cycle %0d, not after the S3 of %0s (cycle %0d)", load.text(),
                     load.base_cycle, store.text(), store.resolve_cycle));
    end
    if (store.commit_cycle <= load.done_cycle) begin
      fail($sformatf("%0s committed in cycle %0d, before %0s was written back", store.text(), store.commit_cycle,
                     load.text()));
    end
    resolved.push_back(int'(load.done_cycle - load.base_cycle));
  end

  // STORE NAMED, ADDRESS UNRESOLVED
  // The load of the store's word has its base at dispatch and the store 10 cycles
  // later. The load must wait for the store's S3 and take its data.
  read_counter(0, StoreSetWaitCounter, waits_before);
  for (int round = 0; round < SsitRounds; round++) begin
    int first;
    longint unsigned va;
    tb_flight store;
    tb_flight load;
    first = program_size(0);
    va = env.normal_pages[0][1] + longint'(40 + round) * LineBytes + longint'(round % Banks * WordBytes);
    add_with_pc(0, with_hold(with_operands(env.store(va, SizeDouble, rng.next()), 10, OperandWithDispatch),
                             HoldOlderIdle, 4), SsitStorePc);
    add_with_pc(0, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0), SsitLoadPc);
    run_programs();
    wait_quiet(200);
    store = flight_of(0, first);
    load = first_flight(0, first + 1);
    expect_no_request(load, "its PC hits the SSIT and the named store is unresolved");
    if (incarnations(0, first + 1) != 1) fail($sformatf("%0s was dispatched more than once", load.text()));
    if (store.resolve_cycle < 0) fail($sformatf("%0s: no translated store-address request was seen", store.text()));
    if (load.done_cycle <= store.resolve_cycle) begin
      fail($sformatf("%0s written back in cycle %0d, not after the S3 of %0s in cycle %0d", load.text(),
                     load.done_cycle, store.text(), store.resolve_cycle));
    end
    unresolved.push_back(int'(load.done_cycle - load.base_cycle));
    after_resolve.push_back(int'(load.done_cycle - store.resolve_cycle));
  end
  read_counter(0, StoreSetWaitCounter, waits_after);
  if (waits_after[31:0] - waits_before[31:0] < SsitRounds) begin
    fail($sformatf("%0d store-set waits for %0d loads on an unresolved named store", waits_after[31:0] - waits_before[31:0],
                   SsitRounds));
  end
  if (violation_requests[0] != violations_before) begin
    fail($sformatf("%0d violations after training", violation_requests[0] - violations_before));
  end

  // FIGURES
  // Each figure is the largest of its nine loads.
  note($sformatf("SSIT hit load to use: no store named %p, named store resolved %p, named store unresolved %p (%p after its S3)",
                 no_store, resolved, unresolved, after_resolve));
  measure("load_to_use_ssit_no_store", real'(largest(no_store)), 4.0, 0);
  measure("load_to_use_ssit_store_resolved", real'(largest(resolved)), 4.0, 0);
  info_measure("load_ssit_unresolved_after_store_s3", real'(largest(after_resolve)));
  $display("| Load-to-use, PC hit in the SSIT, no store named | `latency` | %0d cycles | 4 cycles |", largest(no_store));
  $display("| Load-to-use, PC hit in the SSIT, named store resolved | `latency` | %0d cycles | 4 cycles |", largest(resolved));
  $display("| Load value after the S3 of an unresolved named store | `latency` | %0d cycles | none stated |",
           largest(after_resolve));
  missed = largest(no_store) > 4 || largest(resolved) > 4;
  finish_checks();
  if (missed) begin
    fail($sformatf("load-to-use of SSIT hits over 4 cycles: no store named %0d, named store resolved %0d",
                   largest(no_store), largest(resolved)));
  end
  pass();
endtask

// PREDICTED STORE FLUSHED
// After training, a store of the set with a late base and a load of its word
// with the trained PC, so the load waits on the store. A directed flush 1 to 4
// cycles after their dispatch names the store (even rounds), which kills both,
// or the load alone (odd rounds), so the prediction of the killed load meets the
// flush in t+1 and t+2 and its LQ entry can be taken again at once. The
// core dispatches them again. Every round must finish with the store's data in
// the load, no violation, and the store-set wait counted again.
task automatic test_storeset_flush();
  localparam int Rounds = 16;
  int violations_before;
  int killed;
  longint unsigned waits_before;
  longint unsigned waits_after;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  fork
    watch_speculation();
  join_none
  start_with_predictor(1);
  train_ssit();
  violations_before = violation_requests[0];
  read_counter(0, StoreSetWaitCounter, waits_before);

  killed = 0;
  for (int round = 0; round < Rounds; round++) begin
    int first;
    longint unsigned va;
    tb_flight store;
    tb_flight load;
    first = program_size(0);
    va = env.normal_pages[0][1] + longint'(round) * LineBytes + longint'(round % Banks * WordBytes);
    add_with_pc(0, with_hold(with_operands(env.store(va, SizeDouble, rng.next()), 12, OperandWithDispatch),
                             HoldOlderIdle, 4), SsitStorePc);
    add_with_pc(0, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0), SsitLoadPc);
    add_with_pc(0, with_operands(env.load(va + 2 * LineBytes, SizeDouble), OperandWithDispatch, 0), SsitLoadPc + 64);
    env.core.threads[0].flush_plan[first + round % 2] = 1 + round / 2 % 4;
    run_programs();
    wait_quiet(400);
    store = flight_of(0, first);
    load = flight_of(0, first + 1);
    if (incarnations(0, first + 1) > 1) killed++;
    if (store.resolve_cycle < 0 || load.done_cycle <= store.resolve_cycle) begin
      fail($sformatf("round %0d: %0s written back in cycle %0d, not after the S3 of %0s in cycle %0d", round, load.text(),
                     load.done_cycle, store.text(), store.resolve_cycle));
    end
  end
  read_counter(0, StoreSetWaitCounter, waits_after);
  note($sformatf("%0d of %0d rounds killed the predicted load, %0d store-set waits", killed, Rounds,
                 waits_after[31:0] - waits_before[31:0]));
  if (killed < Rounds / 2) fail($sformatf("only %0d rounds killed the predicted load", killed));
  if (waits_after[31:0] - waits_before[31:0] < Rounds) begin
    fail($sformatf("%0d store-set waits in %0d rounds", waits_after[31:0] - waits_before[31:0], Rounds));
  end
  if (env.core.threads[0].directed_flushes != Rounds) begin
    fail($sformatf("%0d directed flushes taken, %0d planned", env.core.threads[0].directed_flushes, Rounds));
  end
  if (violation_requests[0] != violations_before) begin
    fail($sformatf("%0d violations after training", violation_requests[0] - violations_before));
  end
  finish_checks();
  pass();
endtask
