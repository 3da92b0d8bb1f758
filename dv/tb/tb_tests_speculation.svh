// Loads passing stores: violations, replay requests and the store-set predictor.

typedef struct {
  longint         cycle;
  int             thread;
  rob_id_t        rob_id;
  replay_reason_e reason;
  int             load_index;  // program position of the named op, -1 when none
  longint         load_dispatch;  // dispatch cycle of that incarnation
  int             store_index;  // store with its S3 in the cycle before, -1 when none
} replay_record_t;

localparam int PredictorReg = 'h018;
localparam int ViolationCounter = 'h48;
localparam int StoreSetWaitCounter = 'h68;

replay_record_t replay_log[$];
int violation_requests[NumThreads];
tb_flight resolved_at[longint];  // store by its S3 cycle
bit resolved_ambiguous[longint];
int completion_checks;
int base_producer[int];  // thread 0 program position to the load its base waits for
int base_lag[int];  // extra cycles after the producer's writeback, 0 when absent

// HELPERS
function automatic bit same_word(longint unsigned first, longint unsigned second);
  return (first >> WordOffW) == (second >> WordOffW);
endfunction

// Each byte is translated on its own, because the halves of a split op may sit on two
// unrelated physical pages. A byte on a faulting page has no physical address.
function automatic bit bytes_overlap(int thread, tb_op_t first, tb_op_t second);
  tb_tlb_space space;
  space = env.tlb.spaces[thread];
  for (int first_byte = 0; first_byte < size_bytes(first.size); first_byte++) begin
    longint unsigned first_va;
    first_va = first.va + longint'(first_byte);
    if (!space.pages.exists(first_va >> PageBits) || space.pages[first_va >> PageBits].status != PageOk) continue;
    for (int second_byte = 0; second_byte < size_bytes(second.size); second_byte++) begin
      longint unsigned second_va;
      second_va = second.va + longint'(second_byte);
      if (!space.pages.exists(second_va >> PageBits) || space.pages[second_va >> PageBits].status != PageOk) continue;
      if (env.translate(thread, first_va) == env.translate(thread, second_va)) return 1;
    end
  end
  return 0;
endfunction

function automatic tb_flight first_flight(int thread, int index);
  foreach (env.core.flights[position]) begin
    if (env.core.flights[position].thread == thread && env.core.flights[position].index == index) begin
      return env.core.flights[position];
    end
  end
  fail($sformatf("thread %0d op %0d never dispatched", thread, index));
  return null;
endfunction

function automatic int incarnations(int thread, int index);
  int count;
  count = 0;
  foreach (env.core.flights[position]) begin
    if (env.core.flights[position].thread == thread && env.core.flights[position].index == index) count++;
  end
  return count;
endfunction

// Violation requests naming one incarnation of a load, or every incarnation with any_incarnation.
function automatic void requests_for(tb_flight load, bit any_incarnation, output int count,
                                     output longint first_cycle, output longint last_cycle);
  count = 0;
  first_cycle = -1;
  last_cycle = -1;
  foreach (replay_log[position]) begin
    replay_record_t record;
    record = replay_log[position];
    if (record.reason != ReplayViolation || record.thread != load.thread || record.load_index != load.index) continue;
    if (!any_incarnation && record.load_dispatch != load.dispatch_cycle) continue;
    count++;
    if (first_cycle < 0) first_cycle = record.cycle;
    last_cycle = record.cycle;
  end
endfunction

function automatic void expect_passed(tb_flight load, tb_flight store);
  if (store.resolve_cycle < 0) begin
    fail($sformatf("%0s: no translated store-address request was seen", store.text()));
  end else if (load.done_cycle < 0 || load.done_cycle > store.resolve_cycle + 1) begin
    fail($sformatf("%0s written back in cycle %0d, so it was not past P1 at the S3 of %0s in cycle %0d",
                   load.text(), load.done_cycle, store.text(), store.resolve_cycle));
  end
endfunction

// One request naming the load in the cycle after the store's S3, acted on by the ROB.
function automatic void expect_violation(tb_flight load, tb_flight store);
  int count;
  longint first_cycle;
  longint last_cycle;
  expect_passed(load, store);
  requests_for(load, 0, count, first_cycle, last_cycle);
  if (count == 0) begin
    fail($sformatf("no replay request named %0s, which passed %0s (S3 in cycle %0d)", load.text(),
                   store.text(), store.resolve_cycle));
  end else if (count > 1 || first_cycle != store.resolve_cycle + 1) begin
    fail($sformatf("%0d replay requests named %0s, the first in cycle %0d; one in cycle %0d expected",
                   count, load.text(), first_cycle, store.resolve_cycle + 1));
  end else if (load.kill_cycle != first_cycle + 1) begin
    fail($sformatf("%0s was not flushed in the cycle after its replay request", load.text()));
  end
endfunction

function automatic void expect_no_request(tb_flight load, string why);
  int count;
  longint first_cycle;
  longint last_cycle;
  requests_for(load, 0, count, first_cycle, last_cycle);
  if (count != 0) begin
    fail($sformatf("replay request in cycle %0d named %0s (%0s)", first_cycle, load.text(), why));
  end
endfunction

// First effective write of the line holding va after a cycle, -1 for none.
function automatic longint line_written(int thread, longint unsigned va, longint after);
  foreach (env.l1.write_log[position]) begin
    if (env.l1.write_log[position].done && env.l1.write_log[position].thread == thread &&
        env.l1.write_log[position].line == line_pa(thread, va) &&
        env.l1.write_log[position].cycle > after) begin
      return env.l1.write_log[position].cycle;
    end
  end
  return -1;
endfunction

task automatic set_predictor(bit enable);
  csr_write(PredictorReg, {62'd0, 1'b1, enable});
endtask

// The predictor is cleared before any dispatch, because reset leaves its arrays as they were.
task automatic start_with_predictor(bit enable);
  foreach (env.core.threads[thread]) env.core.threads[thread].dispatch_enable = 0;
  start();
  set_predictor(enable);
  foreach (env.core.threads[thread]) env.core.threads[thread].dispatch_enable = 1;
endtask

task automatic expect_counter(int thread, int offset, int expected, string what);
  longint unsigned value;
  read_counter(thread, offset, value);
  if (value[31:0] != 32'(expected)) begin
    fail($sformatf("thread %0d %0s counter %0d, %0d expected", thread, what, value[31:0], expected));
  end
endtask

function automatic bit flight_in(tb_flight flights[$], int thread, rob_id_t rob_id, longint dispatched_before,
                                 output tb_flight found);
  found = null;
  foreach (flights[position]) begin
    if (flights[position].thread == thread && flights[position].rob_id == rob_id &&
        flights[position].dispatch_cycle < dispatched_before) found = flights[position];
  end
  return found != null;
endfunction

// PORT MONITOR
// A store's S3 is two cycles after its store-address TLB request that hits. A
// split store searches in the S3 of its second pass, which translates the first
// byte of the next word, so its first pass only makes a match ambiguous.
function automatic void note_resolve(tlb_req_t request, longint s3);
  tb_thread thread;
  tb_flight candidates[$];
  bit crossing;
  thread = env.core.threads[request.thread];
  crossing = 0;
  foreach (thread.rob[position]) begin
    tb_flight flight;
    bit split;
    flight = thread.rob[position];
    if (flight.op.op != OpStore || flight.resolve_cycle != -1 || flight.done_cycle >= 0) continue;
    if (flight.base_cycle < 0 || flight.base_cycle > s3 - 4) continue;
    split = crosses_word(flight.op.size, WordOffW'(flight.op.va));
    if (split && request.va == ((flight.op.va | longint'(WordBytes - 1)) + 1)) candidates.push_back(flight);
    else if (flight.op.va != request.va) continue;
    else if (split) crossing = 1;
    else candidates.push_back(flight);
  end
  if (candidates.size() == 0) return;
  resolved_at[s3] = candidates[0];
  resolved_ambiguous[s3] = candidates.size() > 1 || crossing;
  if (resolved_ambiguous[s3]) foreach (candidates[position]) candidates[position].resolve_cycle = -2;
  else candidates[0].resolve_cycle = s3;
  if (verbose > 0) note($sformatf("S3 of %0s%0s", candidates[0].text(), resolved_ambiguous[s3] ? " (ambiguous)" : ""));
endfunction

function automatic void check_replay(int thread, replay_req_t request, tb_flight killed_last[$]);
  replay_record_t record;
  tb_flight named;
  tb_flight store;
  named = null;
  store = null;
  record.cycle = cycle;
  record.thread = thread;
  record.rob_id = request.rob_id;
  record.reason = request.reason;
  record.load_index = -1;
  record.load_dispatch = -1;
  record.store_index = -1;
  if (!flight_in(env.core.threads[thread].rob, thread, request.rob_id, cycle, named) &&
      !flight_in(env.core.killed_now, thread, request.rob_id, cycle, named)) begin
    void'(flight_in(killed_last, thread, request.rob_id, cycle, named));
  end
  if (named != null) begin
    record.load_index = named.index;
    record.load_dispatch = named.dispatch_cycle;
  end
  if (resolved_at.exists(cycle - 1) && resolved_at[cycle - 1].thread == thread) begin
    store = resolved_at[cycle - 1];
    record.store_index = store.index;
  end
  replay_log.push_back(record);
  if (request.reason != ReplayViolation) return;
  violation_requests[thread]++;

  if (named == null) begin
    fail($sformatf("thread %0d violation request for ROB %h, which is no live load and none killed in this cycle or the one before",
                   thread, request.rob_id));
  end else if (named.op.op != OpLoad) begin
    fail($sformatf("violation request names %0s, which is not a load", named.text()));
  end else if (store == null) begin
    fail($sformatf("violation request for %0s with no store of thread %0d in S3 in cycle %0d",
                   named.text(), thread, cycle - 1));
  end else if (!resolved_ambiguous[cycle - 1] && store.index >= named.index) begin
    fail($sformatf("violation request for %0s, which is not younger than %0s", named.text(), store.text()));
  end else if (!resolved_ambiguous[cycle - 1] && !bytes_overlap(thread, store.op, named.op)) begin
    fail($sformatf("violation request for %0s, which does not overlap %0s", named.text(), store.text()));
  end else if (store.done_cycle >= 0 && store.done_cycle < cycle) begin
    fail($sformatf("%0s completed in cycle %0d, before the replay request it causes", store.text(),
                   store.done_cycle));
  end
endfunction

function automatic void check_completion(int thread, completion_t complete);
  tb_flight flight;
  flight = env.core.sq_owner[complete.sq_index];
  if (flight == null || flight.op.op != OpStore || complete.cause != ExcNone || flight.done_cycle != cycle) return;
  if (flight.resolve_cycle == -2) return;
  if (flight.resolve_cycle < 0) begin
    fail($sformatf("%0s completed with no translated store-address request seen", flight.text()));
  end else if (cycle < flight.resolve_cycle + 1) begin
    fail($sformatf("%0s completed in cycle %0d, its S3 was in cycle %0d", flight.text(), cycle,
                   flight.resolve_cycle));
  end
  completion_checks++;
endfunction

task automatic watch_speculation();
  tb_flight killed_last[$];
  bit request_last;
  tlb_req_t request;
  forever begin
    @(cycle_done);
    if (env.in_reset) begin
      request_last = 0;
      killed_last.delete();
      continue;
    end

    if (request_last && env.tlb.resp[TlbStaPort].status == TlbHit) note_resolve(request, cycle + 1);
    request_last = tlb_req_valid_o[TlbStaPort];
    request = tlb_req_o[TlbStaPort];

    for (int thread = 0; thread < NumThreads; thread++) begin
      if (replay_valid_o[thread]) check_replay(thread, replay_o[thread], killed_last);
      if (complete_valid_o[thread]) check_completion(thread, complete_o[thread]);
    end
    killed_last = env.core.killed_now;
  end
endtask

// A base that needs a load's value is presented in the cycle after that load's writeback.
task automatic follow_base_producers();
  forever begin
    @(cycle_done);
    foreach (env.core.operands[position]) begin
      tb_operand_item item;
      tb_flight producer;
      item = env.core.operands[position];
      if (item.owner.thread != 0 || item.kind != OperandBase || item.owner.killed) continue;
      if (!base_producer.exists(item.owner.index)) continue;
      if (!env.core.threads[0].incarnation.exists(base_producer[item.owner.index])) continue;
      producer = env.core.threads[0].incarnation[base_producer[item.owner.index]];
      if (producer.killed || producer.done_cycle < 0) continue;
      if (base_lag.exists(item.owner.index) && cycle < producer.done_cycle + base_lag[item.owner.index]) continue;
      if (item.due > cycle + 1) item.due = cycle + 1;
    end
  end
endtask

// VIOLATIONS
// A store covering bytes 3 to 6 of a younger 8-byte load, resolving after the
// load has executed (even rounds) and before the load is picked (odd rounds).
task automatic test_violation_corner();
  int stores[$];
  int loads[$];
  int early_rounds;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  for (int round = 0; round < 12; round++) begin
    longint unsigned word;
    bit early;
    tb_op_t store;
    word = env.normal_pages[0][round % 2] + longint'(round) * LineBytes + longint'(rng.range(0, 7) * 8);
    early = round % 2 == 0;
    store = with_hold(env.store(word + 3, SizeWord, rng.next()), HoldOlderIdle, 2);
    stores.push_back(program_size(0));
    env.add(0, with_operands(store, early ? 12 : OperandWithDispatch, OperandWithDispatch));
    loads.push_back(program_size(0));
    env.add(0, with_operands(env.load(word, SizeDouble, 1'(round[1])), early ? OperandWithDispatch : 10, 0));
  end
  start_with_predictor(0);
  run_programs();
  finish_checks();

  early_rounds = 0;
  foreach (loads[round]) begin
    tb_flight store;
    tb_flight first;
    tb_flight last;
    longint written;
    store = flight_of(0, stores[round]);
    first = first_flight(0, loads[round]);
    last = flight_of(0, loads[round]);
    if (round % 2 == 0) begin
      expect_violation(first, store);
      early_rounds++;
    end else begin
      if (first.base_cycle < store.resolve_cycle) begin
        fail($sformatf("%0s had its base before the S3 of %0s", first.text(), store.text()));
      end
      expect_no_request(first, "the store resolved before the load was picked");
    end
    written = line_written(0, store.op.va, store.commit_cycle);
    if (written < 0 || last.done_cycle <= written) begin
      fail($sformatf("%0s written back in cycle %0d, the partly overlapping %0s reached the cache in cycle %0d",
                     last.text(), last.done_cycle, store.text(), written));
    end
  end
  expect_counter(0, ViolationCounter, early_rounds, "violation");
  if (violation_requests[0] != early_rounds) begin
    fail($sformatf("%0d violation requests, %0d expected", violation_requests[0], early_rounds));
  end
  pass();
endtask

// Every store size and offset inside a word against loads of every size and
// offset in the same word, the load executing before the store resolves.
task automatic test_violation_overlap();
  int stores[$];
  int loads[$];
  int overlaps;
  int positions[$];
  int stride;
  for (int size = 0; size < 4; size++) begin
    for (int offset = 0; offset + (1 << size) <= WordBytes; offset++) positions.push_back(size * WordBytes + offset);
  end
  stride = 1;
  void'($value$plusargs("stride=%d", stride));
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(4, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  for (int store_position = 0; store_position < positions.size(); store_position++) begin
    for (int load_position = 0; load_position < positions.size(); load_position += stride) begin
      longint unsigned word;
      int round;
      tb_op_t store;
      tb_op_t load;
      round = stores.size();
      word = env.normal_pages[0][round % 4] + longint'((round / 4) % LinesPerPage) * LineBytes +
          longint'(rng.range(0, 7) * 8);
      store = env.store(word + longint'(positions[store_position] % WordBytes),
                        mem_size_e'(positions[store_position] / WordBytes), rng.next());
      load = env.load(word + longint'(positions[load_position] % WordBytes),
                      mem_size_e'(positions[load_position] / WordBytes), 1'(rng.range(0, 1)));
      stores.push_back(program_size(0));
      env.add(0, with_operands(with_hold(store, HoldOlderIdle, 1), 10, OperandWithDispatch));
      loads.push_back(program_size(0));
      env.add(0, with_operands(load, OperandWithDispatch, 0));
    end
  end
  start_with_predictor(0);
  run_programs();
  finish_checks();

  overlaps = 0;
  foreach (loads[round]) begin
    tb_flight store;
    tb_flight load;
    store = flight_of(0, stores[round]);
    load = first_flight(0, loads[round]);
    if (bytes_overlap(0, store.op, load.op)) begin
      expect_violation(load, store);
      overlaps++;
    end else begin
      expect_passed(load, store);
      expect_no_request(load, "no byte overlaps the store");
    end
  end
  note($sformatf("%0d rounds, %0d with overlap", loads.size(), overlaps));
  expect_counter(0, ViolationCounter, overlaps, "violation");
  pass();
endtask

// Several younger loads overlapping one store, the younger ones often picked
// first. The request names the oldest, never an older load or one that misses.
task automatic test_violation_oldest();
  int stores[$];
  int groups[$][$];
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  for (int round = 0; round < 24; round++) begin
    longint unsigned line;
    longint unsigned word;
    tb_op_t store;
    int group[$];
    bit overlapping;
    line = env.normal_pages[0][round % 2] + longint'(round) * LineBytes;
    word = line + longint'(rng.range(0, 7) * 8);
    store = env.store(word + longint'(rng.range(0, 3) * 2), mem_size_e'(rng.range(1, 3)), rng.next());
    if (store.size == SizeDouble) store.va = word;
    if (store.size == SizeWord) store.va = word + longint'(rng.range(0, 1) * 4);

    // an older load of the same bytes, which must never be named
    env.add(0, with_operands(with_hold(env.load(word, SizeDouble), HoldOlderIdle, 1), OperandWithDispatch, 0));
    stores.push_back(program_size(0));
    env.add(0, with_operands(store, 16, OperandWithDispatch));
    overlapping = 0;
    for (int younger = 0; younger < 5; younger++) begin
      tb_op_t load;
      mem_size_e size;
      longint unsigned va;
      size = mem_size_e'(rng.range(0, 3));
      if (rng.chance(500) || (younger == 4 && !overlapping)) va = word;
      else va = line + longint'(rng.range(0, 7) * 8);
      va += longint'(rng.range(0, WordBytes / size_bytes(size) - 1) * size_bytes(size));
      load = env.load(va, size, 1'(rng.range(0, 1)));
      if (younger == 4 && !overlapping) begin
        load.va = store.va;
        load.size = store.size;
      end
      if (bytes_overlap(0, store, load)) overlapping = 1;
      group.push_back(program_size(0));
      env.add(0, with_operands(load, (4 - younger) * 2, 0));
    end
    groups.push_back(group);
  end
  start_with_predictor(0);
  run_programs();
  finish_checks();

  foreach (stores[round]) begin
    tb_flight store;
    bit named;
    store = flight_of(0, stores[round]);
    expect_no_request(first_flight(0, stores[round] - 1), "older than the store");
    named = 0;
    foreach (groups[round][position]) begin
      tb_flight load;
      load = first_flight(0, groups[round][position]);
      expect_passed(load, store);
      if (!named && bytes_overlap(0, store.op, load.op)) begin
        expect_violation(load, store);
        named = 1;
      end else if (!named) begin
        expect_no_request(load, "no byte overlaps the store");
      end else if (incarnations(0, load.index) < 2) begin
        fail($sformatf("%0s was not fetched again after the replay of an older load", load.text()));
      end
    end
  end
  pass();
endtask

// Two stores resolving in consecutive cycles. In even rounds each has its own
// violating load, the younger store's load being the older of the two, so
// both requests are acted on. In odd rounds one load overlaps both stores,
// and the second request, for a load the first replay kills in that cycle,
// may be dropped.
task automatic test_violation_back_to_back();
  int first_stores[$];
  int loads[$][$];
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  for (int round = 0; round < 16; round++) begin
    longint unsigned line;
    longint unsigned first_word;
    longint unsigned second_word;
    int group[$];
    line = env.normal_pages[0][round % 2] + longint'(round) * LineBytes;
    first_word = line + longint'(rng.range(0, 3) * 8);
    second_word = line + longint'(rng.range(4, 7) * 8);
    first_stores.push_back(program_size(0));
    env.add(0, with_operands(with_hold(env.store(first_word, SizeDouble, rng.next()), HoldOlderIdle, 1), 14,
                             OperandWithDispatch));
    if (round % 2 == 0) begin
      env.add(0, with_operands(env.store(second_word + 4, SizeWord, rng.next()), 14, OperandWithDispatch));
      group.push_back(program_size(0));
      env.add(0, with_operands(env.load(second_word, SizeDouble), OperandWithDispatch, 0));
      group.push_back(program_size(0));
      env.add(0, with_operands(env.load(first_word + 2, SizeHalf), OperandWithDispatch, 0));
    end else begin
      env.add(0, with_operands(env.store(first_word + 4, SizeWord, rng.next()), 14, OperandWithDispatch));
      group.push_back(program_size(0));
      env.add(0, with_operands(env.load(first_word, SizeDouble, 1), OperandWithDispatch, 0));
    end
    loads.push_back(group);
  end
  start_with_predictor(0);
  run_programs();
  finish_checks();

  foreach (first_stores[round]) begin
    tb_flight first_store;
    tb_flight second_store;
    first_store = flight_of(0, first_stores[round]);
    second_store = flight_of(0, first_stores[round] + 1);
    if (first_store.resolve_cycle < 0 || second_store.resolve_cycle != first_store.resolve_cycle + 1) begin
      fail($sformatf("round %0d: S3 in cycles %0d and %0d, not consecutive", round,
                     first_store.resolve_cycle, second_store.resolve_cycle));
    end
    if (round % 2 == 0) begin
      expect_violation(first_flight(0, loads[round][1]), first_store);
      expect_violation(first_flight(0, loads[round][0]), second_store);
    end else begin
      tb_flight load;
      int count;
      longint first_cycle;
      longint last_cycle;
      load = first_flight(0, loads[round][0]);
      expect_passed(load, first_store);
      requests_for(load, 1, count, first_cycle, last_cycle);
      if (count < 1 || count > 2 || first_cycle != first_store.resolve_cycle + 1 ||
          (count == 2 && last_cycle != second_store.resolve_cycle + 1)) begin
        fail($sformatf("%0s named %0d times, first in cycle %0d and last in %0d; once in cycle %0d and at most once more in cycle %0d expected",
                       load.text(), count, first_cycle, last_cycle, first_store.resolve_cycle + 1,
                       second_store.resolve_cycle + 1));
      end
      if (load.kill_cycle != first_store.resolve_cycle + 2) begin
        fail($sformatf("%0s was not flushed in the cycle after the first request", load.text()));
      end
    end
  end
  if (env.core.threads[0].replays != 3 * first_stores.size() / 2) begin
    fail($sformatf("the ROB acted on %0d replay requests, %0d expected", env.core.threads[0].replays,
                   3 * first_stores.size() / 2));
  end
  pass();
endtask

// A violating load flushed by the core two cycles before the request, one
// cycle before, or in the request cycle. A request for it may only come in
// the last two cases, and the ROB must ignore it.
task automatic test_violation_flush();
  int stores[$];
  int loads[$];
  int kinds[$];
  tb_thread thread;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  thread = env.core.threads[0];
  for (int round = 0; round < 18; round++) begin
    longint unsigned word;
    word = env.normal_pages[0][round % 2] + longint'(round) * LineBytes + longint'(rng.range(0, 7) * 8);
    stores.push_back(program_size(0));
    env.add(0, with_operands(with_hold(env.store(word, SizeWord, rng.next()), HoldOlderIdle, 1), 12,
                             OperandWithDispatch));
    loads.push_back(program_size(0));
    env.add(0, with_operands(env.load(word, SizeDouble), OperandWithDispatch, 0));
    kinds.push_back(round % 3);
  end
  start_with_predictor(0);

  // flush from the load relative to the store's TLB request r, whose S3 is r+2
  foreach (stores[round]) begin
    longint unsigned va;
    int waited;
    va = thread.ops[stores[round]].va;
    waited = 0;
    while (!(thread.incarnation.exists(stores[round]) && tlb_req_valid_o[TlbStaPort] &&
             tlb_req_o[TlbStaPort].thread == 0 && same_word(tlb_req_o[TlbStaPort].va, va))) begin
      @(cycle_done);
      if (++waited > 2000) fail($sformatf("round %0d: no store-address request", round));
    end
    thread.flush_index = loads[round];
    thread.flush_cycle = cycle + 1 + kinds[round];
  end
  run_programs();
  finish_checks();

  foreach (loads[round]) begin
    tb_flight store;
    tb_flight first;
    int count;
    longint first_cycle;
    longint last_cycle;
    store = flight_of(0, stores[round]);
    first = first_flight(0, loads[round]);
    if (first.done_cycle < 0 || first.done_cycle >= store.resolve_cycle - 1) begin
      fail($sformatf("%0s written back in cycle %0d, not before the S3 of %0s in cycle %0d",
                     first.text(), first.done_cycle, store.text(), store.resolve_cycle));
    end
    if (first.kill_cycle != store.resolve_cycle - 1 + kinds[round]) begin
      fail($sformatf("%0s killed in cycle %0d, the directed flush was due in cycle %0d", first.text(),
                     first.kill_cycle, store.resolve_cycle - 1 + kinds[round]));
    end
    if (kinds[round] == 0) begin
      expect_no_request(first, "the load was killed before the store's S3");
    end else begin
      requests_for(first, 0, count, first_cycle, last_cycle);
      if (count > 1 || (count == 1 && first_cycle != store.resolve_cycle + 1)) begin
        fail($sformatf("%0s named %0d times, first in cycle %0d", first.text(), count, first_cycle));
      end
    end
    if (incarnations(0, loads[round]) != 2) begin
      fail($sformatf("thread 0 op %0d dispatched %0d times, twice expected", loads[round],
                     incarnations(0, loads[round])));
    end
    expect_no_request(flight_of(0, loads[round]), "fetched again after the store resolved");
  end
  if (thread.replays != 0) fail($sformatf("the ROB acted on %0d replay requests for killed loads", thread.replays));
  pass();
endtask

// Where a passing load took its data decides: from a store younger than the
// resolving one no replay, from an older store, the CSB or the cache a replay.
task automatic test_violation_source();
  int stores[$];
  int loads[$];
  int kinds[$];
  int csb_stores[int];
  int expected;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 120;
  knobs.fill_max = 120;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  for (int round = 0; round < 16; round++) begin
    longint unsigned word;
    int kind;
    kind = round % 4;
    word = env.normal_pages[0][round % 2] + longint'(round) * LineBytes + longint'(rng.range(0, 7) * 8);
    case (kind)
      0: begin
        stores.push_back(program_size(0));
        env.add(0, with_operands(with_hold(env.store(word, SizeDouble, rng.next()), HoldOlderIdle, 1), 18,
                                 OperandWithDispatch));
        env.add(0, with_operands(env.store(word, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
        loads.push_back(program_size(0));
        env.add(0, with_operands(env.load(word + 4, SizeWord, 1), 6, 0));
      end
      1: begin
        env.add(0, with_operands(with_hold(env.store(word, SizeDouble, rng.next()), HoldOlderIdle, 1),
                                 OperandWithDispatch, OperandWithDispatch));
        stores.push_back(program_size(0));
        env.add(0, with_operands(env.store(word + 2, SizeHalf, rng.next()), 18, OperandWithDispatch));
        loads.push_back(program_size(0));
        env.add(0, with_operands(env.load(word, SizeWord), 6, 0));
      end
      2: begin
        // the line needs ownership, so the committed store waits in the CSB for the fill
        env.l1.set_line(line_pa(0, word), LineReadable);
        csb_stores[round] = program_size(0);
        env.add(0, with_operands(with_hold(env.store(word, SizeDouble, rng.next()), HoldOlderIdle, 1),
                                 OperandWithDispatch, OperandWithDispatch));
        stores.push_back(program_size(0));
        env.add(0, with_operands(with_hold(env.store(word + 6, SizeByte, rng.next()), HoldOlderIdle, 1), 12,
                                 OperandWithDispatch));
        loads.push_back(program_size(0));
        env.add(0, with_operands(env.load(word, SizeDouble), OperandWithDispatch, 0));
      end
      default: begin
        env.add(0, with_operands(with_hold(env.store(word, SizeDouble, rng.next()), HoldOlderIdle, 1),
                                 OperandWithDispatch, OperandWithDispatch));
        stores.push_back(program_size(0));
        env.add(0, with_operands(with_hold(env.store(word + 1, SizeByte, rng.next()), HoldOlderIdle, 60), 12,
                                 OperandWithDispatch));
        loads.push_back(program_size(0));
        env.add(0, with_operands(env.load(word, SizeDouble), OperandWithDispatch, 0));
      end
    endcase
    kinds.push_back(kind);
  end
  start_with_predictor(0);
  run_programs();
  finish_checks();

  expected = 0;
  foreach (loads[round]) begin
    tb_flight store;
    tb_flight load;
    store = flight_of(0, stores[round]);
    load = first_flight(0, loads[round]);
    if (kinds[round] != 2) begin
      tb_flight other;
      other = flight_of(0, store.index + (kinds[round] == 0 ? 1 : -1));
      if (other.resolve_cycle < 0 || other.resolve_cycle >= load.base_cycle) begin
        fail($sformatf("round %0d: %0s had not resolved when %0s got its base", round, other.text(), load.text()));
      end
    end
    if (kinds[round] == 0) begin
      expect_passed(load, store);
      expect_no_request(load, "its data came from a store younger than the resolving one");
    end else begin
      expect_violation(load, store);
      expected++;
    end
    if (kinds[round] == 2) begin
      tb_flight held;
      longint written;
      held = flight_of(0, csb_stores[round]);
      written = line_written(0, held.op.va, held.commit_cycle);
      if (written < 0 || written <= load.done_cycle) begin
        fail($sformatf("%0s reached the cache in cycle %0d, before %0s read it from the CSB in cycle %0d",
                       held.text(), written, load.text(), load.done_cycle));
      end
    end
  end
  expect_counter(0, ViolationCounter, expected, "violation");
  pass();
endtask

// STORE-SET PREDICTOR
// R-1: L loads p = p->next and S stores to [p], so S and the next L wait for
// the value of this L. Every 32 ops the thread drains and the violation
// counter is read, to compare the first and last 16 iterations.
task automatic test_r1_pointer_chase();
  longint unsigned nodes[$];
  int iterations;
  int predictor;
  int boundaries[3];
  longint unsigned counts[4];
  int requests[3];
  longint last_commit;
  longint unsigned waits;
  predictor = 1;
  void'($value$plusargs("predictor=%d", predictor));
  iterations = 64;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;

  // nodes on separate lines, each holding the address of the next
  for (int node = 0; node < iterations + 2; node++) begin
    nodes.push_back(env.normal_pages[0][node % 2] + longint'(node / 2) * LineBytes + longint'((node % 8) * 8));
  end
  for (int node = 0; node + 1 < nodes.size(); node++) env.set_dword(env.translate(0, nodes[node]), nodes[node + 1]);

  // L(i) at 2i, S(i) at 2i+1, and each loop pass keeps its two PCs
  for (int step = 0; step < iterations; step++) begin
    tb_op_t load;
    tb_op_t store;
    load = with_operands(env.load(nodes[step], SizeDouble), step == 0 ? OperandWithDispatch : 1 << 20, 0);
    if (step == 16 || step == 48) load = with_hold(load, HoldOlderIdle, 30);
    env.add(0, load);
    env.core.threads[0].ops[$].pc = 64'h8000_1000;
    if (step > 0) base_producer[2 * step] = 2 * step - 2;
    store = with_operands(env.store(nodes[step + 1], SizeDouble, nodes[step + 2]), 1 << 20, OperandWithDispatch);
    env.add(0, store);
    env.core.threads[0].ops[$].pc = 64'h8000_1004;
    base_producer[2 * step + 1] = 2 * step;
    // S's address takes one add more than the next L's, so an untrained L passes S
    base_lag[2 * step + 1] = 1;
  end
  boundaries = '{32, 96, 2 * iterations};

  fork
    follow_base_producers();
  join_none
  start_with_predictor(1'(predictor));
  for (int window = 0; window < 2; window++) begin
    while (!(env.core.threads[0].next_index == boundaries[window] && env.core.threads[0].rob.size() == 0)) @(cycle_done);
    read_counter(0, ViolationCounter, counts[window]);
  end
  run_programs();
  read_counter(0, ViolationCounter, counts[2]);
  read_counter(0, StoreSetWaitCounter, waits);
  finish_checks();

  // progress: every iteration within 200 cycles of the one before
  last_commit = flight_of(0, 0).commit_cycle;
  for (int step = 1; step < iterations; step++) begin
    tb_flight load;
    load = flight_of(0, 2 * step);
    if (load.commit_cycle - last_commit > 200) begin
      fail($sformatf("iteration %0d committed %0d cycles after the one before", step, load.commit_cycle - last_commit));
    end
    last_commit = load.commit_cycle;
  end

  requests = '{0, 0, 0};
  foreach (replay_log[position]) begin
    if (replay_log[position].reason != ReplayViolation) continue;
    for (int window = 0; window < 3; window++) begin
      if (replay_log[position].load_index < boundaries[window]) begin
        requests[window]++;
        break;
      end
    end
  end
  note($sformatf("violations: first 16 iterations %0d (counter %0d), last 16 iterations %0d (counter %0d), all %0d (counter %0d); store-set waits %0d",
                 requests[0], counts[0][31:0], requests[2], counts[2][31:0] - counts[1][31:0],
                 violation_requests[0], counts[2][31:0], waits[31:0]));
  if (counts[2][31:0] != 32'(violation_requests[0])) begin
    fail($sformatf("violation counter %0d, %0d violation requests", counts[2][31:0], violation_requests[0]));
  end
  if (requests[0] == 0 || counts[0][31:0] == 0) fail("no violation in the first iterations");
  if (predictor != 0) begin
    if (requests[2] >= requests[0] || counts[2][31:0] - counts[1][31:0] >= counts[0][31:0]) begin
      fail("violations did not fall after training");
    end
    if (waits[31:0] == 0) fail("store-set wait counter is zero with the predictor on");
  end else begin
    if (requests[2] < requests[0] || counts[2][31:0] - counts[1][31:0] < counts[0][31:0]) begin
      fail("violations fell with the predictor off");
    end
    if (waits[31:0] != 0) fail($sformatf("store-set wait counter %0d with the predictor off", waits[31:0]));
  end
  pass();
endtask

// A loop of one store and one overlapping load with fixed PCs, first with the
// predictor off, then on. Once trained the load waits for its store.
task automatic test_predictor_counters();
  int stores[2][$];
  int loads[2][$];
  int requests[2];
  longint unsigned value;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  start_with_predictor(0);
  for (int phase = 0; phase < 2; phase++) begin
    int earlier;
    int trained;
    if (phase == 1) begin
      set_predictor(1);
      csr_write('h100 + ViolationCounter, 0);
      csr_write('h100 + StoreSetWaitCounter, 0);
    end
    earlier = violation_requests[0];
    for (int step = 0; step < 20; step++) begin
      longint unsigned word;
      word = env.normal_pages[0][step % 2] + longint'(step + 20 * phase) * LineBytes + longint'(rng.range(0, 7) * 8);
      stores[phase].push_back(program_size(0));
      env.add(0, with_operands(with_hold(env.store(word, SizeWord, rng.next()), HoldOlderIdle, 1), 10,
                               OperandWithDispatch));
      env.core.threads[0].ops[$].pc = 64'h8000_2000;
      loads[phase].push_back(program_size(0));
      env.add(0, with_operands(env.load(word, SizeDouble), OperandWithDispatch, 0));
      env.core.threads[0].ops[$].pc = 64'h8000_2008;
    end
    run_programs();
    wait_cycles(10);
    requests[phase] = violation_requests[0] - earlier;
    expect_counter(0, ViolationCounter, requests[phase], "violation");
    read_counter(0, StoreSetWaitCounter, value);
    note($sformatf("predictor %0s: %0d violations, %0d store-set waits", phase == 0 ? "off" : "on",
                   requests[phase], value[31:0]));
    if (phase == 0) begin
      if (requests[0] != loads[0].size()) begin
        fail($sformatf("%0d violations for %0d passing loads with the predictor off", requests[0], loads[0].size()));
      end
      if (value[31:0] != 0) fail($sformatf("store-set wait counter %0d with the predictor off", value[31:0]));
      continue;
    end
    if (value[31:0] == 0) fail("store-set wait counter is zero after training");
    if (requests[1] == 0 || requests[1] >= requests[0]) begin
      fail($sformatf("%0d violations with the predictor on, %0d with it off", requests[1], requests[0]));
    end

    // from the second pass after the first violation every load waits for its store's S3
    trained = -1;
    foreach (loads[1][step]) begin
      tb_flight load;
      tb_flight store;
      load = first_flight(0, loads[1][step]);
      store = flight_of(0, stores[1][step]);
      if (trained >= 0 && step > trained + 1 && load.done_cycle <= store.resolve_cycle) begin
        fail($sformatf("%0s written back in cycle %0d, before the S3 of its predicted %0s in cycle %0d",
                       load.text(), load.done_cycle, store.text(), store.resolve_cycle));
      end
      if (trained < 0 && incarnations(0, loads[1][step]) > 1) trained = step;
    end
  end
  finish_checks();
  pass();
endtask

// A load whose PC hits the SSIT, trained by a store and load pair, in three cases
// each round: no store of its set in the SQ, the named store resolved and held
// uncommitted, and the named store still without its address. The first two are
// written back four cycles after the base, the last no earlier than four cycles
// after the store's S3, and only the last counts a store-set wait.
task automatic test_ssit_load_to_use();
  localparam longint unsigned StorePc = 64'h8000_3000;
  localparam longint unsigned LoadPc = 64'h8000_3008;
  localparam int Rounds = 8;
  int no_store[$];
  int resolved[$];
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.keep_flights = 1;
  start_with_predictor(1);

  // training: each store resolves after its younger overlapping load executed
  for (int step = 0; step < 4; step++) begin
    longint unsigned word;
    word = env.normal_pages[0][0] + longint'(step) * LineBytes;
    env.add(0, with_operands(with_hold(env.store(word, SizeWord, rng.next()), HoldOlderIdle, 1), 10,
                             OperandWithDispatch));
    env.core.threads[0].ops[$].pc = StorePc;
    env.add(0, with_operands(env.load(word, SizeDouble), OperandWithDispatch, 0));
    env.core.threads[0].ops[$].pc = LoadPc;
  end
  run_programs();
  wait_cycles(10);
  if (violation_requests[0] == 0) fail("no violation trained the predictor");
  csr_write('h100 + StoreSetWaitCounter, 0);

  for (int round = 0; round < Rounds; round++) begin
    longint unsigned line;
    int first;
    tb_flight load;
    tb_flight store;
    line = env.normal_pages[0][1] + longint'(round * 3 % LinesPerPage) * LineBytes;

    // no store of the set in the SQ
    first = program_size(0);
    env.add(0, with_hold(with_operands(env.load(line, SizeDouble), OperandWithDispatch, 0), HoldOlderIdle, 4));
    env.core.threads[0].ops[$].pc = LoadPc;
    run_programs();
    load = flight_of(0, first);
    no_store.push_back(int'(load.done_cycle - load.base_cycle));

    // the named store resolved, kept in the SQ by holding commit
    env.core.threads[0].commit_enable = 0;
    first = program_size(0);
    env.add(0, with_hold(with_operands(env.store(line + 16, SizeDouble, rng.next()), OperandWithDispatch,
                                       OperandWithDispatch), HoldOlderIdle, 4));
    env.core.threads[0].ops[$].pc = StorePc;
    env.add(0, with_hold(with_operands(env.load(line + 32, SizeDouble), OperandWithDispatch, 0), HoldOlderDone, 3));
    env.core.threads[0].ops[$].pc = LoadPc;
    while (!env.core.threads[0].incarnation.exists(first + 1) ||
           env.core.threads[0].incarnation[first + 1].done_cycle < 0) @(cycle_done);
    env.core.threads[0].commit_enable = 1;
    run_programs();
    load = flight_of(0, first + 1);
    resolved.push_back(int'(load.done_cycle - load.base_cycle));

    // the named store without its address
    first = program_size(0);
    env.add(0, with_operands(with_hold(env.store(line + 48, SizeDouble, rng.next()), HoldOlderIdle, 4), 10,
                             OperandWithDispatch));
    env.core.threads[0].ops[$].pc = StorePc;
    env.add(0, with_operands(env.load(line + 56, SizeDouble), OperandWithDispatch, 0));
    env.core.threads[0].ops[$].pc = LoadPc;
    run_programs();
    store = flight_of(0, first);
    load = flight_of(0, first + 1);
    if (store.resolve_cycle < 0) begin
      fail($sformatf("no single S3 seen for %0s", store.text()));
    end else if (load.done_cycle < store.resolve_cycle + 4) begin
      fail($sformatf("%0s written back in cycle %0d, less than four cycles after the S3 of its predicted %0s in cycle %0d",
                     load.text(), load.done_cycle, store.text(), store.resolve_cycle));
    end
  end
  expect_counter(0, StoreSetWaitCounter, Rounds, "store-set wait");

  no_store.sort();
  resolved.sort();
  note($sformatf("SSIT hit load to use: no store %p, resolved store %p", no_store, resolved));
  measure("ssit_load_to_use_no_store", real'(no_store[$]), 4.0, 0);
  measure("ssit_load_to_use_resolved_store", real'(resolved[$]), 4.0, 0);
  if (no_store[$] != 4 || resolved[$] != 4) begin
    fail($sformatf("SSIT hit load to use above four cycles: no store %p, resolved store %p", no_store, resolved));
  end
  finish_checks();
  pass();
endtask

// DR-2: commits as early as the interface allows, checked by the port monitor
// on every store completion and violation request.
task automatic test_dr2_store_commit();
  int groups;
  int completions;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  for (int thread = 0; thread < NumThreads; thread++) begin
    for (int group = 0; group < 300; group++) begin
      longint unsigned word;
      mem_size_e size;
      size = mem_size_e'(rng.range(0, 3));
      word = env.normal_pages[thread][(group / 64) % 2] + longint'(group % 64) * LineBytes + longint'((group % 8) * 8);
      env.add(thread, with_operands(env.store(word + longint'(rng.range(0, 8 / size_bytes(size) - 1) * size_bytes(size)),
                                              size, rng.next()),
                                    rng.chance(700) ? rng.range(2, 14) : OperandWithDispatch, OperandRandom));
      for (int load = rng.range(1, 3); load > 0; load--) begin
        mem_size_e load_size;
        load_size = mem_size_e'(rng.range(0, 3));
        env.add(thread, with_operands(env.load(word + longint'(rng.range(0, 8 / size_bytes(load_size) - 1) *
                                                           size_bytes(load_size)), load_size, 1'(rng.range(0, 1))),
                                      OperandWithDispatch, 0));
      end
    end
  end
  start_with_predictor(0);
  run_programs();
  finish_checks();
  completions = env.core.threads[0].store_completions_ok + env.core.threads[1].store_completions_ok;
  note($sformatf("%0d store completions checked of %0d, %0d and %0d violation requests", completion_checks,
                 completions, violation_requests[0], violation_requests[1]));
  if (completion_checks != completions) fail("a store completion was not checked against its S3");
  if (violation_requests[0] + violation_requests[1] < 20) fail("fewer than 20 violations, so few loads passed stores");
  pass();
endtask

// DR-9: thread 0 trains heavily with the PCs of thread 1's program while the
// strict-mode trace of thread 1 is compared with a run alone.
task automatic test_dr9_strict_alias();
  longint unsigned first_pages[$];
  longint unsigned second_pages[$];
  tb_op_t solo_ops[$];
  longint unsigned load_pcs[$];
  longint unsigned store_pcs[$];
  rob_id_t start_id;
  tb_done_t traces[2][$];
  longint starts[2];
  longint unsigned value;
  int differences;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.walk_min = 6;
  knobs.walk_max = 6;
  knobs.fill_min = 10;
  knobs.fill_max = 10;
  knobs.tlb_entries = 3;
  env.tlb.set_capacity(3);

  for (int page = 0; page < 4; page++) void'(env.map_page(0, 64'h4000_0000 + longint'(page) * PageBytes, PageOk));
  for (int page = 0; page < 4; page++) begin
    longint unsigned va;
    va = 64'h4100_0000 + longint'(page) * PageBytes;
    void'(env.map_page(1, va, PageOk));
    first_pages.push_back(va);
  end
  for (int line = 0; line < 8; line++) env.hot_lines[1].push_back(first_pages[line % 4] + longint'(line * 7) * LineBytes);
  env.mix_fence = 20;
  env.mix_crossing = 0;
  for (int index = 0; index < 400; index++) begin
    tb_op_t op;
    op = env.random_op(1);
    op.base_delay = OperandWithDispatch;
    op.data_delay = OperandWithDispatch;
    op.pc = 64'h8010_0000 + longint'(index) * 4;
    if (op.op == OpLoad) load_pcs.push_back(op.pc);
    if (op.op == OpStore) store_pcs.push_back(op.pc);
    solo_ops.push_back(op);
  end
  for (int page = 0; page < 4; page++) begin
    longint unsigned va;
    longint unsigned from;
    longint unsigned to;
    va = 64'h4200_0000 + longint'(page) * PageBytes;
    to = env.map_page(1, va, PageOk);
    second_pages.push_back(va);
    from = env.translate(1, first_pages[page]);
    for (int word = 0; word < PageBytes / 8; word++) begin
      env.set_dword(to + longint'(word * 8), env.memory.get_dword(from + longint'(word * 8)));
    end
    for (int line = 0; line < LinesPerPage; line++) begin
      env.l1.set_line((to >> LineOffW) + longint'(line), env.l1.line_state((from >> LineOffW) + longint'(line)));
    end
  end

  // thread 0: a store and an overlapping load in one dispatch group, on thread 1's PCs
  for (int pair = 0; pair < 1500; pair++) begin
    longint unsigned word;
    word = env.normal_pages[0][pair % 4] + longint'((pair / 4) % 8) * LineBytes + longint'(rng.range(0, 7) * 8);
    env.add(0, with_operands(env.store(word, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
    env.core.threads[0].ops[$].pc = store_pcs[rng.range(0, store_pcs.size() - 1)];
    env.add(0, with_operands(env.load(word + longint'(rng.range(0, 1) * 4), SizeWord), OperandWithDispatch, 0));
    env.core.threads[0].ops[$].pc = load_pcs[rng.range(0, load_pcs.size() - 1)];
  end
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
  start_id = env.core.threads[1].tail_id;
  start();
  set_mode(1);

  for (int run = 0; run < 2; run++) begin
    set_predictor(1);
    foreach (solo_ops[index]) begin
      tb_op_t op;
      op = solo_ops[index];
      if (run == 1) begin
        for (int page = 0; page < 4; page++) begin
          if ((op.va >> PageBits) == (first_pages[page] >> PageBits)) op.va = op.va - first_pages[page] + second_pages[page];
        end
      end
      env.add(1, op);
      env.core.threads[1].ops[$].pc = solo_ops[index].pc;
    end
    env.core.threads[1].tail_id = start_id;
    env.tlb.spaces[1].cached.delete();
    env.core.threads[1].done_log.delete();
    env.core.threads[1].keep_done = 1;
    if (run == 1) begin
      env.core.threads[0].dispatch_enable = 1;
      wait_cycles(200);
    end
    while ((cycle + 1 - starts[0]) % 2 != 0 || cycle < 10) @(cycle_done);
    env.core.threads[1].dispatch_enable = 1;
    starts[run] = cycle + 1;
    while (!env.core.threads[1].finished()) begin
      @(cycle_done);
      if (run == 1 && env.core.threads[0].finished()) fail("thread 0's traffic ended before thread 1's program");
    end
    env.core.threads[1].keep_done = 0;
    traces[run] = env.core.threads[1].done_log;
    if (run == 1) begin
      drop_unissued(0);
      run_programs();
    end
    wait_quiet(4000);
    env.core.threads[0].dispatch_enable = 0;
    env.core.threads[1].dispatch_enable = 0;
  end
  if (env.l1.late_fills != 0) fail($sformatf("%0d fills came late, so the cache model coupled the threads", env.l1.late_fills));

  differences = traces[0].size() > traces[1].size() ? traces[0].size() - traces[1].size() :
      traces[1].size() - traces[0].size();
  for (int index = 0; index < traces[0].size() && index < traces[1].size(); index++) begin
    tb_done_t alone;
    tb_done_t beside;
    alone = traces[0][index];
    beside = traces[1][index];
    if (alone.cycle - starts[0] != beside.cycle - starts[1] || alone.sq != beside.sq ||
        alone.rob_id != beside.rob_id || alone.data != beside.data || alone.cause != beside.cause) begin
      if (differences == 0) begin
        note($sformatf("first difference at entry %0d: alone cycle %0d ROB %h, beside thread 0 cycle %0d ROB %h",
                       index, alone.cycle - starts[0], alone.rob_id, beside.cycle - starts[1], beside.rob_id));
      end
      differences++;
    end
  end
  note($sformatf("thread 1 trace: %0d entries alone, %0d beside thread 0; thread 0 %0d violation requests",
                 traces[0].size(), traces[1].size(), violation_requests[0]));
  if (traces[0].size() < solo_ops.size() / 2) fail("thread 1's trace is too short");
  if (differences != 0) fail($sformatf("thread 1's trace differs in %0d entries beside thread 0", differences));
  read_counter(0, ViolationCounter, value);
  if (value[31:0] == 0 || violation_requests[0] == 0) fail("thread 0 had no violation, so the predictor was never trained");
  read_counter(0, StoreSetWaitCounter, value);
  if (value[31:0] == 0) fail("thread 0 never waited on a predicted store");
  set_mode(0);
  finish_checks();
  pass();
endtask

// RANDOM
// Random programs with late store bases, loads mostly with their base, and
// load and store PCs drawn from small pools, as in a loop body.
task automatic test_random_speculation();
  int predictor;
  int ops;
  longint unsigned value;
  predictor = 1;
  ops = 2500;
  void'($value$plusargs("predictor=%d", predictor));
  void'($value$plusargs("ops=%d", ops));
  env.mix_hot = 850;
  env.standard_pages(4, 12, 1);
  for (int thread = 0; thread < NumThreads; thread++) begin
    env.random_program(thread, ops);
    foreach (env.core.threads[thread].ops[index]) begin
      tb_op_t op;
      op = env.core.threads[thread].ops[index];
      if (op.op == OpStore) begin
        op.base_delay = rng.chance(700) ? rng.range(1, 20) : OperandWithDispatch;
        op.pc = 64'h8000_4000 + longint'(rng.range(0, 31)) * 4;
      end else if (op.op == OpLoad) begin
        op.base_delay = rng.chance(800) ? OperandWithDispatch : rng.range(1, 6);
        op.pc = 64'h8000_5000 + longint'(rng.range(0, 31)) * 4;
      end
      env.core.threads[thread].ops[index] = op;
    end
  end
  start_with_predictor(1'(predictor));
  run_programs();
  finish_checks();
  for (int thread = 0; thread < NumThreads; thread++) begin
    read_counter(thread, ViolationCounter, value);
    if (value[31:0] < 32'(violation_requests[thread])) begin
      fail($sformatf("thread %0d violation counter %0d, %0d violation requests presented", thread,
                     value[31:0], violation_requests[thread]));
    end
    read_counter(thread, StoreSetWaitCounter, value);
    note($sformatf("thread %0d: %0d violation requests, %0d acted on, %0d store-set waits", thread,
                   violation_requests[thread], env.core.threads[thread].replays, value[31:0]));
    if (predictor == 0 && value[31:0] != 0) begin
      fail($sformatf("thread %0d store-set wait counter %0d with the predictor off", thread, value[31:0]));
    end
  end
  if (violation_requests[0] + violation_requests[1] == 0) fail("no violation, so no load passed a store");
  pass();
endtask

task automatic run_speculation_test(string name, output bit found);
  found = 1;
  case (name)
    "violation_corner", "violation_overlap", "violation_oldest", "violation_back_to_back",
        "violation_flush", "violation_source", "r1_pointer_chase", "predictor_counters",
        "dr2_store_commit", "dr9_strict_alias", "random_speculation", "ssit_load_to_use": begin
      fork
        watch_speculation();
      join_none
    end
    default: begin
      found = 0;
      return;
    end
  endcase
  case (name)
    "violation_corner": test_violation_corner();
    "violation_overlap": test_violation_overlap();
    "violation_oldest": test_violation_oldest();
    "violation_back_to_back": test_violation_back_to_back();
    "violation_flush": test_violation_flush();
    "violation_source": test_violation_source();
    "r1_pointer_chase": test_r1_pointer_chase();
    "predictor_counters": test_predictor_counters();
    "dr2_store_commit": test_dr2_store_commit();
    "dr9_strict_alias": test_dr9_strict_alias();
    "ssit_load_to_use": test_ssit_load_to_use();
    default: test_random_speculation();
  endcase
endtask
