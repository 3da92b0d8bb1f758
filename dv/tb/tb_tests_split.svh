typedef struct {
  longint         cycle;
  int             thread;
  rob_id_t        rob_id;
  replay_reason_e reason;
} split_replay_t;

localparam longint unsigned SplitBase = 64'h6000_0000;
localparam longint unsigned SplitStride = 64'h0100_0000;  // between the threads' pages
localparam int ForwardCounter = 'h10;
localparam int PartialCounter = 'h38;
localparam int SnoopCounter = 'h50;

split_replay_t split_replays[$];
longint split_fault_words[longint unsigned];  // PA word of a faulting TLB answer, to its cycle
longint split_fault_lines[longint unsigned];
bit split_request_last[TlbPorts];
int split_fault_answers;

// PORT MONITOR
// A faulting TLB answer carries a PA with no meaning, so a cache read or miss
// request that uses it means the faulting op reached the cache.
function automatic void split_port_step();
  for (int port = 0; port < TlbPorts; port++) begin
    if (split_request_last[port] && tlb_resp_i[port].status inside {TlbPageFault, TlbAccessFault}) begin
      split_fault_words[longint'(tlb_resp_i[port].pa) >> WordOffW] = cycle;
      split_fault_lines[longint'(tlb_resp_i[port].pa) >> LineOffW] = cycle;
      split_fault_answers++;
    end
    split_request_last[port] = !env.in_reset && tlb_req_valid_o[port];
  end
  if (env.in_reset) return;

  for (int pipe = 0; pipe < LoadPipes; pipe++) begin
    longint unsigned word;
    word = longint'(cache_rd_o[pipe].pa) >> WordOffW;
    if (cache_rd_valid_o[pipe] && split_fault_words.exists(word)) begin
      fail($sformatf("cache read on pipe %0d with PA %h, which the TLB answered with a fault in cycle %0d", pipe,
                     cache_rd_o[pipe].pa, split_fault_words[word]));
    end
  end
  if (miss_valid_o && split_fault_lines.exists(longint'(miss_o.line))) begin
    fail($sformatf("miss request for line %h, which the TLB answered with a fault in cycle %0d",
                   longint'(miss_o.line) << LineOffW, split_fault_lines[longint'(miss_o.line)]));
  end

  for (int thread = 0; thread < NumThreads; thread++) begin
    if (replay_valid_o[thread]) begin
      split_replays.push_back('{cycle, thread, replay_o[thread].rob_id, replay_o[thread].reason});
    end
  end
endfunction

task automatic split_monitor();
  forever begin
    @(cycle_done);
    split_port_step();
  end
endtask

// HELPERS
function automatic longint unsigned split_page(int thread, int page);
  return SplitBase + longint'(thread) * SplitStride + longint'(page) * PageBytes;
endfunction

function automatic void split_setup();
  env.set_split_crossing();
  env.core.keep_flights = 1;
  env.l1.keep_read_log = 1;
endfunction

task automatic split_start(bit predictor);
  start_with_predictor(predictor);
  fork
    split_monitor();
  join_none
endtask

function automatic void map_split_pages(int thread, page_status_e statuses[$]);
  foreach (statuses[page]) void'(env.map_page(thread, split_page(thread, page), statuses[page]));
endfunction

// Adds an op with a fixed PC, so that the store-set predictor sees the same op every round.
function automatic int add_at(int thread, tb_op_t op, longint unsigned pc = 0);
  int index;
  index = program_size(thread);
  env.add(thread, op);
  if (pc != 0) env.core.threads[thread].ops[index].pc = pc;
  return index;
endfunction

function automatic int largest_size(int bytes);
  return bytes >= 4 ? 2 : bytes >= 2 ? 1 : 0;
endfunction

// The op's last incarnation took exactly this exception.
function automatic void expect_fault(int thread, int index, exc_cause_e cause, longint unsigned tval);
  tb_flight flight;
  flight = flight_of(thread, index);
  if (flight == null) return;
  if (flight.commit_cycle < 0 || flight.cause != cause || flight.tval != tval) begin
    fail($sformatf("%0s: cause %0d tval %h taken in cycle %0d, cause %0d tval %h expected", flight.text(),
                   flight.cause, flight.tval, flight.commit_cycle, cause, tval));
  end
endfunction

function automatic void expect_exceptions(int thread, int count);
  if (env.core.threads[thread].exceptions != count) begin
    fail($sformatf("thread %0d took %0d exceptions, %0d expected", thread, env.core.threads[thread].exceptions,
                   count));
  end
endfunction

// Cache reads, line writes and miss requests of a thread on one PA line.
function automatic int line_accesses(int thread, longint unsigned line, output string first);
  int count;
  count = 0;
  first = "";
  foreach (env.l1.read_log[index]) begin
    if (env.l1.read_log[index].thread == thread && (env.l1.read_log[index].pa >> LineOffW) == line) begin
      if (count++ == 0) first = $sformatf("read of PA %h in cycle %0d", env.l1.read_log[index].pa,
                                          env.l1.read_log[index].cycle);
    end
  end
  foreach (env.l1.write_log[index]) begin
    if (env.l1.write_log[index].thread == thread && env.l1.write_log[index].line == line) begin
      if (count++ == 0) first = $sformatf("line write in cycle %0d", env.l1.write_log[index].cycle);
    end
  end
  foreach (env.l1.miss_log[index]) begin
    if (env.l1.miss_log[index].thread == thread && env.l1.miss_log[index].line == line) begin
      if (count++ == 0) first = $sformatf("miss request in cycle %0d", env.l1.miss_log[index].cycle);
    end
  end
  return count;
endfunction

function automatic void expect_untouched(int thread, longint unsigned va, string what);
  string first;
  int count;
  count = line_accesses(thread, line_pa(thread, va), first);
  if (count != 0) begin
    fail($sformatf("thread %0d: %0d cache accesses to the line of VA %h, which only %0s use, the first a %0s",
                   thread, count, va, what, first));
  end
endfunction

function automatic int replays_of(int thread, replay_reason_e reason);
  int count;
  count = 0;
  foreach (split_replays[index]) begin
    if (split_replays[index].thread == thread && split_replays[index].reason == reason) count++;
  end
  return count;
endfunction

// One request of the reason naming the flight, after its writeback; with at set, in that cycle.
function automatic void expect_replay(tb_flight flight, replay_reason_e reason, longint at = -1);
  int count;
  longint seen;
  count = 0;
  seen = -1;
  foreach (split_replays[index]) begin
    split_replay_t request;
    request = split_replays[index];
    if (request.thread != flight.thread || request.rob_id != flight.rob_id || request.reason != reason) continue;
    if (request.cycle <= flight.done_cycle || request.cycle <= flight.dispatch_cycle) continue;
    if (flight.kill_cycle >= 0 && request.cycle >= flight.kill_cycle) continue;
    count++;
    seen = request.cycle;
  end
  if (count != 1 || (at >= 0 && seen != at)) begin
    fail($sformatf("%0d %0s replay requests named %0s (written back in cycle %0d), the last in cycle %0d; one%0s expected",
                   count, reason == ReplaySnoop ? "snoop" : "violation", flight.text(), flight.done_cycle, seen,
                   at >= 0 ? $sformatf(" in cycle %0d", at) : ""));
  end
  if (!flight.killed) fail($sformatf("%0s was not flushed after its replay request", flight.text()));
endfunction

function automatic longint unsigned memory_bytes(int thread, longint unsigned va, int bytes);
  longint unsigned value;
  value = 0;
  for (int index = bytes - 1; index >= 0; index--) begin
    longint unsigned pa;
    pa = env.translate(thread, va + longint'(index));
    value = (value << 8) | ((env.memory.get_dword(pa) >> (8 * (pa & (WordBytes - 1)))) & 64'hFF);
  end
  return value;
endfunction

// VALUES
// Every size and offset that crosses a word, crossing a word inside a line,
// a line inside a page and a page. Each case reads memory, stores, reads the
// store back whole and by its two words, and reads it again behind FENCE W,R.
function automatic void add_split_case(int thread, longint unsigned va, mem_size_e size);
  longint unsigned low;
  low = va & ~longint'(WordBytes - 1);
  env.add(thread, env.load(va, size, 1'(rng.range(0, 1))));
  env.add(thread, env.store(va, size, rng.next()));
  env.add(thread, env.load(va, size, 1'(rng.range(0, 1))));
  env.add(thread, env.load(low, SizeDouble));
  env.add(thread, env.load(low + WordBytes, SizeDouble));
  env.add(thread, env.fence(4'b0001, 4'b0010));
  env.add(thread, env.load(va, size, 1'(rng.range(0, 1))));
endfunction

task automatic test_split_values();
  int cases;
  split_setup();
  knobs.flush_mispredict = 1;
  cases = 0;
  for (int thread = 0; thread < NumThreads; thread++) map_split_pages(thread, '{PageOk, PageOk, PageOk, PageOk});
  for (int thread = 0; thread < NumThreads; thread++) begin
    for (int size = 1; size <= 3; size++) begin
      for (int offset = WordBytes - (1 << size) + 1; offset < WordBytes; offset++) begin
        for (int kind = 0; kind < 3; kind++) begin
          int line;
          int word;
          case (kind)
            0: begin
              line = rng.range(0, LinesPerPage - 1);
              word = rng.range(0, Banks - 2);
            end
            1: begin
              line = rng.range(0, LinesPerPage - 2);
              word = Banks - 1;
            end
            default: begin
              line = LinesPerPage - 1;
              word = Banks - 1;
            end
          endcase
          add_split_case(thread, split_page(thread, rng.range(0, 2)) +
                         longint'(line * LineBytes + word * WordBytes + offset), mem_size_e'(size));
          cases++;
        end
      end
    end
  end
  split_start(1);
  run_programs();
  finish_checks();
  for (int thread = 0; thread < NumThreads; thread++) expect_exceptions(thread, 0);
  note($sformatf("%0d crossing cases of 7 ops each", cases));
  pass();
endtask

// SECOND HALF AND FAULTS
// Pages of each thread, in VA order from split_page(thread, 0):
//   0 ok, 1 page fault, 2 ok, 3 access fault, 4 page fault, 5 access fault,
//   6 access fault, 7 ok, 8 ok (clean ops), then pairs for second-half TLB misses.
localparam int FaultRounds = 6;
localparam int MissPairBase = 9;

task automatic test_split_faults();
  int fault_ops[NumThreads][$];
  exc_cause_e fault_causes[NumThreads][$];
  longint unsigned fault_tvals[NumThreads][$];
  longint unsigned second_lines[NumThreads][$];
  page_status_e statuses[$];

  split_setup();
  knobs.flush_mispredict = 0;
  knobs.flush_interrupt = 0;
  knobs.evict_rate = 0;
  knobs.l2_inval_rate = 0;
  statuses = '{PageOk, PagePageFault, PageOk, PageAccessFault, PagePageFault, PageAccessFault, PageAccessFault,
               PageOk, PageOk};
  for (int pair = 0; pair < 2 * FaultRounds; pair++) statuses.push_back(PageOk);
  for (int pair = 0; pair < 2 * FaultRounds; pair++) statuses.push_back(PageOk);
  for (int thread = 0; thread < NumThreads; thread++) map_split_pages(thread, statuses);
  env.tlb.set_capacity(1024);

  for (int thread = 0; thread < NumThreads; thread++) begin
    // only the first page of each pair is translated ahead
    for (int pair = 0; pair < 2 * FaultRounds; pair++) begin
      env.tlb.spaces[thread].install(split_page(thread, MissPairBase + 2 * pair) >> PageBits);
    end
    env.tlb.spaces[thread].install(split_page(thread, 8) >> PageBits);

    for (int round = 0; round < FaultRounds; round++) begin
      mem_size_e size;
      int offset;
      longint unsigned last_word[8];
      size = mem_size_e'(1 + round % 3);
      offset = rng.range(WordBytes - size_bytes(size) + 1, WordBytes - 1);
      for (int page = 0; page < 8; page++) last_word[page] = split_page(thread, page) + PageBytes - WordBytes;

      for (int kind = 0; kind < 8; kind++) begin
        tb_op_t op;
        exc_cause_e cause;
        longint unsigned tval;
        longint unsigned clean;
        cause = ExcNone;
        tval = 0;
        case (kind)
          0: begin  // second half page fault
            op = env.load(last_word[0] + longint'(offset), size, 1);
            cause = ExcLoadPage;
            tval = split_page(thread, 1);
          end
          1: begin  // second half access fault
            op = env.store(last_word[2] + longint'(offset), size, rng.next());
            cause = ExcStoreAccess;
            tval = split_page(thread, 3);
          end
          2: begin
            op = env.load(last_word[2] + longint'(offset), size, 0);
            cause = ExcLoadAccess;
            tval = split_page(thread, 3);
          end
          3: begin
            op = env.store(last_word[0] + longint'(offset), size, rng.next());
            cause = ExcStorePage;
            tval = split_page(thread, 1);
          end
          4: begin  // both halves, the first one's fault
            op = env.load(last_word[4] + longint'(offset), size, 1);
            cause = ExcLoadPage;
            tval = op.va;
          end
          5: begin  // first half only
            op = env.store(last_word[6] + longint'(offset), size, rng.next());
            cause = ExcStoreAccess;
            tval = op.va;
          end
          6: begin  // second half missing in the TLB
            longint unsigned first_page;
            first_page = split_page(thread, MissPairBase + 4 * round + 2 * (round % 2));
            op = rng.chance(500) ? env.load(first_page + PageBytes - WordBytes + longint'(offset), size, 1) :
                env.store(first_page + PageBytes - WordBytes + longint'(offset), size, rng.next());
          end
          default: begin  // second half missing in the cache
            longint unsigned line_va;
            line_va = split_page(thread, 8) + longint'(2 * round) * LineBytes;
            env.l1.set_line(line_pa(thread, line_va), LineWritable);
            env.l1.set_line(line_pa(thread, line_va + LineBytes), LineAbsent);
            second_lines[thread].push_back(line_pa(thread, line_va + LineBytes));
            op = env.load(line_va + LineBytes - WordBytes + longint'(offset), size, 0);
          end
        endcase
        if (cause != ExcNone) begin
          fault_ops[thread].push_back(program_size(thread));
          fault_causes[thread].push_back(cause);
          fault_tvals[thread].push_back(tval);
        end
        env.add(thread, op);

        // later ops on clean lines of page 8
        clean = split_page(thread, 8) + longint'(rng.range(32, LinesPerPage - 1) * LineBytes + rng.range(0, 7) * 8);
        env.add(thread, env.load(clean, SizeDouble));
        env.add(thread, env.store(clean, SizeWord, rng.next()));
        env.add(thread, env.load(clean, SizeDouble, 1));
      end
    end
  end

  split_start(1);
  run_programs();
  finish_checks();
  for (int thread = 0; thread < NumThreads; thread++) begin
    expect_exceptions(thread, fault_ops[thread].size());
    foreach (fault_ops[thread][position]) begin
      expect_fault(thread, fault_ops[thread][position], fault_causes[thread][position], fault_tvals[thread][position]);
    end
    expect_untouched(thread, split_page(thread, 0) + PageBytes - 1, "faulting split ops");
    expect_untouched(thread, split_page(thread, 2) + PageBytes - 1, "faulting split ops");
    expect_untouched(thread, split_page(thread, 7), "the second halves of faulting split ops");
    foreach (second_lines[thread][position]) begin
      bit requested;
      requested = 0;
      foreach (env.l1.miss_log[index]) if (env.l1.miss_log[index].line == second_lines[thread][position]) requested = 1;
      if (!requested) begin
        fail($sformatf("thread %0d: no miss request for line %h, the absent second half of a split load", thread,
                       second_lines[thread][position] << LineOffW));
      end
    end
  end
  note($sformatf("%0d faulting TLB answers, none used at the cache ports", split_fault_answers));
  pass();
endtask

// FAULT ORDER
// Each half of a split load lands on its own page, which is normal, a page
// fault or an access fault, and is held by the TLB or missing from it. Every
// pairing runs once per thread on a fresh pair of pages, so a missing page is
// walked by this load alone. The cases run one after the other, so that no
// older exception flushes the load and makes it run again after the walk. The
// load reports the first half's fault, else waits for the first half's walk,
// else reports the second half's fault.
localparam int OrderKinds = 6;  // three page states, held or missing

function automatic page_status_e order_status(int kind);
  return kind % 3 == 0 ? PageOk : kind % 3 == 1 ? PagePageFault : PageAccessFault;
endfunction

function automatic exc_cause_e order_cause(int kind);
  return kind % 3 == 0 ? ExcNone : kind % 3 == 1 ? ExcLoadPage : ExcLoadAccess;
endfunction

function automatic bit order_missing(int kind);
  return kind >= 3;
endfunction

task automatic test_split_fault_order();
  int load_ops[NumThreads][$];
  exc_cause_e load_causes[NumThreads][$];
  longint unsigned load_tvals[NumThreads][$];
  longint unsigned walked[NumThreads][$];  // missing pages the load must have waited for

  split_setup();
  knobs.flush_mispredict = 0;
  knobs.flush_interrupt = 0;
  knobs.evict_rate = 0;
  knobs.l2_inval_rate = 0;
  env.tlb.set_capacity(1024);

  for (int thread = 0; thread < NumThreads; thread++) begin
    page_status_e statuses[$];
    for (int pair = 0; pair < OrderKinds * OrderKinds; pair++) begin
      statuses.push_back(order_status(pair / OrderKinds));
      statuses.push_back(order_status(pair % OrderKinds));
    end
    statuses.push_back(PageOk);
    map_split_pages(thread, statuses);
    for (int page = 0; page < statuses.size(); page++) begin
      int kind;
      kind = page % 2 == 0 ? (page / 2) / OrderKinds : (page / 2) % OrderKinds;
      if (page == statuses.size() - 1 || !order_missing(kind)) begin
        env.tlb.spaces[thread].install(split_page(thread, page) >> PageBits);
      end
    end
  end

  split_start(1);
  for (int pair = 0; pair < OrderKinds * OrderKinds; pair++) begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      int first;
      int second;
      mem_size_e size;
      longint unsigned va;
      longint unsigned high;
      longint unsigned clean;
      exc_cause_e cause;
      longint unsigned tval;
      first = pair / OrderKinds;
      second = pair % OrderKinds;
      size = mem_size_e'(1 + pair % 3);
      va = split_page(thread, 2 * pair + 1) - WordBytes + longint'(rng.range(WordBytes - size_bytes(size) + 1,
                                                                            WordBytes - 1));
      high = split_page(thread, 2 * pair + 1);

      // first fault, first walk, second fault
      cause = ExcNone;
      tval = 0;
      if (order_cause(first) != ExcNone) begin
        cause = order_cause(first);
        tval = va;
      end else if (order_cause(second) != ExcNone) begin
        cause = order_cause(second);
        tval = high;
      end
      if (order_missing(first)) walked[thread].push_back(va >> PageBits);
      if (order_missing(second) && order_cause(first) == ExcNone) walked[thread].push_back(high >> PageBits);

      load_ops[thread].push_back(program_size(thread));
      load_causes[thread].push_back(cause);
      load_tvals[thread].push_back(tval);
      env.add(thread, env.load(va, size, 1'(rng.range(0, 1))));

      clean = split_page(thread, 2 * OrderKinds * OrderKinds) +
          longint'(rng.range(0, LinesPerPage - 1) * LineBytes + rng.range(0, Banks - 1) * WordBytes);
      env.add(thread, env.store(clean, SizeWord, rng.next()));
      env.add(thread, env.load(clean, SizeDouble, 1));
    end
    run_programs();
  end
  finish_checks();
  for (int thread = 0; thread < NumThreads; thread++) begin
    int faults;
    faults = 0;
    foreach (load_ops[thread][position]) begin
      if (load_causes[thread][position] != ExcNone) faults++;
      expect_fault(thread, load_ops[thread][position], load_causes[thread][position], load_tvals[thread][position]);
    end
    expect_exceptions(thread, faults);
    foreach (walked[thread][position]) begin
      if (!env.tlb.spaces[thread].holds(walked[thread][position])) begin
        fail($sformatf("thread %0d: page %h was never walked, so no split load waited for it", thread,
                       walked[thread][position] << PageBits));
      end
    end
  end
  note($sformatf("%0d faulting TLB answers, none used at the cache ports", split_fault_answers));
  pass();
endtask

// A store that faults on its second half (every fourth round an aligned store
// on a faulting page) behind a load whose base is held, so the exception waits
// at the head. Younger loads of its bytes execute before and after it
// resolves: none takes its data, no violation is raised, and with the same PCs
// every round the predictor never makes a load wait for it.
task automatic test_split_fault_effects();
  longint unsigned value;
  split_setup();
  knobs.quiet_core();
  knobs.quiet_memory();
  map_split_pages(0, '{PageOk, PagePageFault, PageOk, PageAccessFault});
  map_split_pages(1, '{PageOk, PageOk});
  env.warm_everything();
  split_start(1);

  for (int round = 0; round < 8; round++) begin
    bit aligned;
    longint unsigned store_va;
    longint unsigned word_va;
    int first;
    tb_flight store;
    aligned = round % 4 == 3;
    if (aligned) store_va = split_page(0, 1) + longint'(rng.range(0, PageBytes / WordBytes - 1) * WordBytes);
    else store_va = split_page(0, round % 2 == 0 ? 0 : 2) + PageBytes - WordBytes + longint'(rng.range(1, 7));
    word_va = store_va & ~longint'(WordBytes - 1);

    first = add_at(0, with_operands(env.load(split_page(0, 0) + longint'(round) * LineBytes, SizeDouble), 1000, 0));
    void'(add_at(0, with_operands(env.store(store_va, SizeDouble, rng.next()), 6, OperandWithDispatch),
                 64'h8100_0000));
    void'(add_at(0, with_operands(env.load(word_va, SizeDouble), OperandWithDispatch, 0), 64'h8100_0004));
    wait_done(0, first + 1, first + 2, 200, "faulting store and the load that passes it");
    void'(add_at(0, with_operands(env.load(word_va, SizeDouble), OperandWithDispatch, 0), 64'h8100_0008));
    void'(add_at(0, with_operands(env.load(store_va, SizeByte), OperandWithDispatch, 0), 64'h8100_000C));
    wait_done(0, first + 3, first + 4, 200, "loads behind the faulting store");

    store = flight_of(0, first + 1);
    if (store.cause == ExcNone) fail($sformatf("%0s completed without an exception", store.text()));
    for (int index = first + 2; index <= first + 4; index++) begin
      tb_flight load;
      load = flight_of(0, index);
      if (aligned) begin
        if (load.cause != ExcLoadPage || load.value != 0) begin
          fail($sformatf("%0s written back with cause %0d data %h behind %0s; its own page fault expected",
                         load.text(), load.cause, load.value, store.text()));
        end
      end else if (load.cause != ExcNone ||
                   load.value != memory_bytes(0, load.op.va, size_bytes(load.op.size))) begin
        fail($sformatf("%0s written back with cause %0d data %h behind %0s; memory holds %h", load.text(),
                       load.cause, load.value, store.text(),
                       memory_bytes(0, load.op.va, size_bytes(load.op.size))));
      end
    end
    release_operands(0, first, first);
    wait_thread_idle(0, 500, $sformatf("round %0d", round));
  end

  if (replays_of(0, ReplayViolation) != 0) begin
    fail($sformatf("%0d violation requests for loads that passed only faulting stores",
                   replays_of(0, ReplayViolation)));
  end
  expect_counter(0, ViolationCounter, 0, "store-load violation");
  expect_counter(0, StoreSetWaitCounter, 0, "predicted-store wait");
  expect_counter(0, ForwardCounter, 0, "forwarded load");

  // the queues after the flushes
  env.mix_fault = 0;
  env.standard_pages(2, 4, 0);
  env.random_program(0, 300);
  env.random_program(1, 300);
  run_programs();
  finish_checks();
  // two aligned rounds, whose three loads fault on their own page again after the flush
  expect_exceptions(0, 8 + 2 * 3);
  read_counter(0, ForwardCounter, value);
  note($sformatf("thread 0 forwarded %0d loads in the random tail", value[31:0]));
  pass();
endtask

// FORWARDING
// Split stores forward to aligned loads inside either half and to split
// loads inside the store, with commit held so that no other source exists.
// Aligned stores feed split loads, and partial overlaps wait for the line write.
task automatic test_split_forward();
  int forwarded;
  int partial_cases;
  longint unsigned value;
  split_setup();
  knobs.quiet_core();
  knobs.quiet_memory();
  map_split_pages(0, '{PageOk, PageOk, PageOk, PageOk});
  map_split_pages(1, '{PageOk});
  env.warm_everything();
  split_start(1);

  // split store into aligned and split loads
  forwarded = 0;
  for (int round = 0; round < 14; round++) begin
    longint unsigned va;
    longint unsigned high;
    int offset;
    int first;
    int low_size;
    int high_size;
    offset = 1 + round % 7;
    va = split_page(0, round % 4 == 3 ? 2 : round % 3) +
        longint'((round * 5 % (LinesPerPage - 1)) * LineBytes) +
        longint'((round % 2 == 1 ? Banks - 1 : rng.range(0, Banks - 2)) * WordBytes + offset);
    if (round % 4 == 3) va = split_page(0, 2) + PageBytes - WordBytes + longint'(offset);
    high = (va | (WordBytes - 1)) + 1;
    low_size = largest_size(WordBytes - offset);
    high_size = largest_size(offset);

    env.core.threads[0].commit_enable = 0;
    first = add_at(0, with_operands(env.store(va, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch));
    void'(add_at(0, with_hold(with_operands(env.load(high - longint'(1 << low_size), mem_size_e'(low_size), 1),
                                            OperandWithDispatch, 0), HoldOlderDone, 0)));
    void'(add_at(0, with_operands(env.load(high, mem_size_e'(high_size), 0), OperandWithDispatch, 0)));
    void'(add_at(0, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0)));
    void'(add_at(0, with_operands(env.load(high - 1, SizeHalf, 1), OperandWithDispatch, 0)));
    wait_done(0, first + 1, first + 4, 100, $sformatf("loads inside split store %h with commit held", va));
    forwarded += 4;
    env.core.threads[0].commit_enable = 1;
    wait_thread_idle(0, 300, $sformatf("forwarding round %0d", round));
  end
  read_counter(0, ForwardCounter, value);
  if (value[31:0] != 32'(forwarded)) begin
    fail($sformatf("forwarded-load counter %0d after %0d loads inside uncommitted split stores", value[31:0],
                   forwarded));
  end

  // aligned stores into split loads, one half or both covered
  for (int round = 0; round < 7; round++) begin
    longint unsigned low;
    low = split_page(0, 3) + longint'(round * 3 * LineBytes + rng.range(0, Banks - 2) * WordBytes);
    void'(add_at(0, with_operands(env.store(low + WordBytes, SizeDouble, rng.next()), OperandWithDispatch,
                                  OperandWithDispatch)));
    void'(add_at(0, with_hold(with_operands(env.load(low + longint'(1 + round), SizeDouble), OperandWithDispatch, 0),
                              HoldOlderDone, 0)));
    void'(add_at(0, with_operands(env.store(low, SizeDouble, rng.next()), OperandWithDispatch, OperandWithDispatch)));
    void'(add_at(0, with_hold(with_operands(env.load(low + longint'(7 - round % 4), SizeWord, 1), OperandWithDispatch,
                                            0), HoldOlderDone, 0)));
  end
  run_programs();

  // partial overlaps
  partial_cases = 0;
  for (int round = 0; round < 6; round++) begin
    longint unsigned low;
    longint unsigned store_va;
    longint unsigned load_va;
    mem_size_e store_size;
    int first;
    longint written;
    tb_flight store;
    tb_flight load;
    low = split_page(0, 1) + longint'((round * 7 + 3) * LineBytes + rng.range(0, Banks - 2) * WordBytes);
    case (round % 3)
      0: begin  // aligned store over part of a split load's second half
        store_va = low + WordBytes + 1;
        store_size = SizeHalf;
        load_va = low + 4;
      end
      1: begin  // split store over part of an aligned load
        store_va = low + 5;
        store_size = SizeWord;
        load_va = low;
      end
      default: begin  // split store over part of a split load
        store_va = low + 6;
        store_size = SizeWord;
        load_va = low + 4;
      end
    endcase
    env.core.threads[0].commit_enable = 0;
    first = add_at(0, with_operands(env.store(store_va, store_size, rng.next()), OperandWithDispatch,
                                    OperandWithDispatch));
    void'(add_at(0, with_hold(with_operands(env.load(load_va, SizeDouble, 1), OperandWithDispatch, 0), HoldOlderDone,
                              0)));

    // the store stays in the SQ until the load has had time to search it
    wait_done(0, first, first, 100, "store under a partial overlap");
    wait_cycles(20);
    load = flight_of(0, first + 1);
    if (load.done_cycle >= 0) begin
      fail($sformatf("%0s written back in cycle %0d while a partly covering store waits to commit", load.text(),
                     load.done_cycle));
    end
    env.core.threads[0].commit_enable = 1;
    wait_thread_idle(0, 400, $sformatf("partial overlap round %0d", round));
    store = flight_of(0, first);
    load = flight_of(0, first + 1);
    written = line_written(0, store_va, store.dispatch_cycle);
    if (written < 0 || load.done_cycle <= written) begin
      fail($sformatf("%0s written back in cycle %0d, %0s partly covers it and was written to the cache in cycle %0d",
                     load.text(), load.done_cycle, store.text(), written));
    end
    partial_cases++;
  end
  read_counter(0, PartialCounter, value);
  if (value[31:0] < 32'(partial_cases)) begin
    fail($sformatf("partial-overlap wait counter %0d after %0d partial overlaps", value[31:0], partial_cases));
  end
  finish_checks();
  expect_exceptions(0, 0);
  pass();
endtask

// ONE WRITE PER SPLIT STORE
// Split stores whose halves share a line, on both threads at once so the
// threads share the write port. A round holds the split store alone, or behind
// an older store of another line, or behind an older store of its own line, or
// between older stores of other lines and a younger store of its own line.
// Each split store gets a line of its own, and its bytes must reach the cache in
// exactly one line write whose mask holds both halves.
typedef struct {
  int              thread;
  longint unsigned va;
  longint unsigned line;
  bit [LineBytes-1:0] bytes;
} split_store_t;

localparam int OneWriteRounds = 48;

task automatic test_split_store_one_write();
  split_store_t stores[$];
  int checked;
  split_setup();
  knobs.quiet_core();
  knobs.quiet_memory();
  for (int thread = 0; thread < NumThreads; thread++) map_split_pages(thread, '{PageOk, PageOk});
  env.warm_everything();
  split_start(1);

  for (int round = 0; round < OneWriteRounds; round++) begin
    int kind;
    kind = round % 4;
    for (int thread = 0; thread < NumThreads; thread++) begin
      mem_size_e size;
      int word;
      int other_word;
      longint unsigned line_va;
      longint unsigned other_va;
      split_store_t store;
      size = mem_size_e'(rng.range(1, 3));
      word = rng.range(0, Banks - 2);
      other_word = word + 2 < Banks ? Banks - 1 : 0;
      line_va = split_page(thread, 0) + longint'(round * LineBytes);
      other_va = split_page(thread, 1) + longint'(round * LineBytes + rng.range(0, Banks - 1) * WordBytes);
      store.thread = thread;
      store.va = line_va + longint'(word * WordBytes + rng.range(WordBytes - size_bytes(size) + 1, WordBytes - 1));
      store.line = line_pa(thread, store.va);
      store.bytes = '0;
      for (int offset = 0; offset < size_bytes(size); offset++) store.bytes[int'(store.va % LineBytes) + offset] = 1'b1;
      stores.push_back(store);

      case (kind)
        1: env.add(thread, env.store(other_va, SizeDouble, rng.next()));
        2: env.add(thread, env.store(line_va + longint'(other_word * WordBytes), SizeDouble, rng.next()));
        3: begin
          env.add(thread, env.store(other_va, SizeDouble, rng.next()));
          env.add(thread, env.store(other_va ^ longint'(WordBytes), SizeWord, rng.next()));
        end
        default: ;
      endcase
      env.add(thread, env.store(store.va, size, rng.next()));
      if (kind == 3) env.add(thread, env.store(line_va + longint'(other_word * WordBytes), SizeByte, rng.next()));
      env.add(thread, env.load(store.va, size));
    end
    run_programs();
    wait_quiet(500);
  end
  finish_checks();

  checked = 0;
  foreach (stores[position]) begin
    split_store_t store;
    int writes;
    string seen;
    store = stores[position];
    writes = 0;
    seen = "";
    foreach (env.l1.write_log[index]) begin
      tb_write_log_t write;
      write = env.l1.write_log[index];
      if (write.thread != store.thread || write.line != store.line || (write.mask & store.bytes) == 0) continue;
      writes++;
      seen = {seen, $sformatf(" cycle %0d mask %h%0s", write.cycle, write.mask, write.done ? "" : " not writable")};
      if (!write.done || (write.mask & store.bytes) != store.bytes) writes++;
    end
    if (writes != 1) begin
      fail($sformatf("thread %0d split store at VA %h (bytes %h of line %h) reached the cache in:%0s; one line write of both halves expected",
                     store.thread, store.va, store.bytes, store.line << LineOffW, seen));
    end
    checked++;
  end
  for (int thread = 0; thread < NumThreads; thread++) expect_exceptions(thread, 0);
  note($sformatf("%0d split stores inside one line, each in one line write", checked));
  pass();
endtask

// LATENCY
function automatic int split_median(int values[$]);
  values.sort();
  return values[values.size() / 2];
endfunction

function automatic int split_slowest(int values[$]);
  values.sort();
  return values[$];
endfunction

// Base to writeback of one load alone in the thread.
task automatic load_latency(longint unsigned va, output int latency);
  int index;
  tb_flight flight;
  index = add_at(0, with_hold(with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0), HoldOlderIdle, 4));
  run_programs();
  flight = flight_of(0, index);
  latency = int'(flight.done_cycle - flight.base_cycle);
endtask

task automatic test_split_latency();
  int aligned_hit[$];
  int word_hit[$];
  int line_hit[$];
  int page_hit[$];
  int split_hit[$];
  int aligned_miss[$];
  int first_miss[$];
  int second_miss[$];
  int latency;
  split_setup();
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 10;
  knobs.fill_max = 10;
  map_split_pages(0, '{PageOk, PageOk, PageOk, PageOk});
  env.warm_everything();
  split_start(1);

  for (int round = 0; round < 9; round++) begin
    longint unsigned page;
    longint unsigned line;
    int offset;
    page = split_page(0, round % 3);
    offset = 1 + round % 7;
    line = page + longint'((round * 6 % 54) * LineBytes);

    load_latency(line, latency);
    aligned_hit.push_back(latency);
    load_latency(line + longint'(2 * WordBytes + offset), latency);
    word_hit.push_back(latency);
    load_latency(line + LineBytes - WordBytes + longint'(offset), latency);
    line_hit.push_back(latency);
    load_latency(page + PageBytes - WordBytes + longint'(offset), latency);
    page_hit.push_back(latency);

    env.l1.set_line(line_pa(0, line + 2 * LineBytes), LineAbsent);
    load_latency(line + 2 * LineBytes, latency);
    aligned_miss.push_back(latency);
    env.l1.set_line(line_pa(0, line + 3 * LineBytes), LineAbsent);
    load_latency(line + 4 * LineBytes - WordBytes + longint'(offset), latency);
    first_miss.push_back(latency);
    env.l1.set_line(line_pa(0, line + 5 * LineBytes), LineAbsent);
    load_latency(line + 5 * LineBytes - WordBytes + longint'(offset), latency);
    second_miss.push_back(latency);
  end
  split_hit = {word_hit, line_hit, page_hit};
  note($sformatf("aligned hit %p, split hit across a word %p, a line %p, a page %p", aligned_hit, word_hit,
                 line_hit, page_hit));
  note($sformatf("fill latency 10: aligned miss %p, split with its first half missing %p, its second half %p",
                 aligned_miss, first_miss, second_miss));
  info_measure("load_to_use_aligned_hit", real'(split_slowest(aligned_hit)));
  measure("split_load_to_use_hit", real'(split_slowest(split_hit)), 4.0, 0);
  measure("split_load_first_half_miss", real'(split_slowest(first_miss)), real'(split_median(aligned_miss)), 0);
  measure("split_load_second_half_miss", real'(split_slowest(second_miss)), real'(split_median(aligned_miss)), 0);
  finish_checks();
  pass();
endtask

// STORE DATA IN THE SECOND HALF'S P3
// A split load's second half is covered by an older store whose data comes late,
// with the data delay swept so that in some rounds the data is written in the
// cycle of the load's P3. The wake is then already seen, so the load is ready at
// once and written back 4 cycles after the arrival. Commit is held, so a load
// that waits for the store to leave the SQ is never written back.
task automatic test_split_data_wake();
  int reached;
  split_setup();
  knobs.quiet_core();
  knobs.quiet_memory();
  map_split_pages(0, '{PageOk});
  map_split_pages(1, '{PageOk});
  env.warm_everything();
  split_start(0);

  reached = 0;
  for (int round = 0; round < 14; round++) begin
    longint unsigned low;
    longint arrive;
    int store;
    int load;
    int waited;
    tb_flight flight;
    low = split_page(0, 0) + longint'((round * 3 + 1) * LineBytes + rng.range(0, Banks - 2) * WordBytes);
    env.core.threads[0].commit_enable = 0;
    store = add_at(0, with_operands(env.store(low + WordBytes, SizeDouble, rng.next()), OperandWithDispatch,
                                    2 + round / 2));
    load = add_at(0, with_operands(env.load(low + 4 + longint'(round % 2) * 2, SizeDouble), 2, 0));
    while (!env.core.threads[0].incarnation.exists(load)) @(cycle_done);
    flight = flight_of(0, load);
    arrive = -1;
    waited = 0;
    while (flight.done_cycle < 0) begin
      if (u_dut.g_load_pipe[1].u_load_pipe.p3_valid_q && u_dut.g_load_pipe[1].u_load_pipe.p3_high_q
          && u_dut.sq_found[1].hit && !u_dut.sq_found[1].data_valid && u_dut.sq_found[1].data_arrive) begin
        arrive = cycle;
      end
      @(cycle_done);
      if (++waited > 100) begin
        fail($sformatf("round %0d: %0s not written back with commit held (store data arrived in its P3 in cycle %0d)",
                       round, flight.text(), arrive));
        break;
      end
    end
    if (arrive >= 0) begin
      reached++;
      if (flight.done_cycle > arrive + 4) begin
        fail($sformatf("round %0d: %0s written back in cycle %0d, the store data arrived in its second half's P3 in cycle %0d",
                       round, flight.text(), flight.done_cycle, arrive));
      end
    end
    env.core.threads[0].commit_enable = 1;
    wait_thread_idle(0, 300, $sformatf("data wake round %0d", round));
  end
  note($sformatf("store data arrived in the second half's P3 in %0d of 14 rounds", reached));
  if (reached == 0) fail("the store data never arrived in the second half's P3, so the case was not reached");
  finish_checks();
  pass();
endtask

// REPLAYS ON THE SECOND HALF
// A split load executes ahead of an older store to the first word of its
// second half's line, and is then named by that store's violation request.
// Another split load, held from commit by an older load, is named by a snoop
// request when another hart writes its second half's line.
task automatic test_split_replay();
  int violations;
  int snoops;
  split_setup();
  knobs.quiet_core();
  knobs.quiet_memory();
  map_split_pages(0, '{PageOk, PageOk, PageOk});
  env.warm_everything();
  split_start(0);

  violations = 0;
  for (int round = 0; round < 6; round++) begin
    longint unsigned line;
    int first;
    tb_flight store;
    tb_flight load;
    line = split_page(0, 0) + longint'((4 * round + 1) * LineBytes);
    first = add_at(0, with_operands(env.store(line + LineBytes, SizeDouble, rng.next()), 8, OperandWithDispatch));
    void'(add_at(0, with_operands(env.load(line + LineBytes - WordBytes + longint'(1 + round), SizeDouble, 1),
                                  OperandWithDispatch, 0)));
    wait_thread_idle(0, 400, $sformatf("violation round %0d", round));
    store = first_flight(0, first);
    load = first_flight(0, first + 1);
    if (load.done_cycle < 0 || load.done_cycle >= store.done_cycle) begin
      fail($sformatf("%0s was written back in cycle %0d, not ahead of %0s (cycle %0d)", load.text(), load.done_cycle,
                     store.text(), store.done_cycle));
    end
    expect_replay(load, ReplayViolation);
    violations++;
  end

  snoops = 0;
  for (int round = 0; round < 6; round++) begin
    longint unsigned line;
    longint unsigned second_pa;
    longint unsigned new_value;
    longint taken;
    int first;
    tb_flight load;
    line = split_page(0, 1) + longint'((4 * round + 2) * LineBytes);
    second_pa = env.translate(0, line + LineBytes);
    first = add_at(0, with_operands(env.load(split_page(0, 2) + longint'(round * LineBytes), SizeDouble), 1000, 0));
    void'(add_at(0, with_operands(env.load(line + LineBytes - WordBytes + longint'(1 + round), SizeDouble),
                                  OperandWithDispatch, 0)));
    wait_done(0, first + 1, first + 1, 100, "split load before the notice");
    load = flight_of(0, first + 1);
    take_notice(second_pa >> LineOffW, InvalL2, 1, second_pa, cycle + 1, taken, new_value);
    wait_cycles(3);
    release_operands(0, first, first);
    wait_thread_idle(0, 500, $sformatf("snoop round %0d", round));
    expect_replay(load, ReplaySnoop, taken + 1);
    snoops++;
  end

  finish_checks();
  expect_counter(0, ViolationCounter, violations, "store-load violation");
  expect_counter(0, SnoopCounter, snoops, "snoop replay");
  pass();
endtask

// SPLIT STORE ACROSS A PAGE, SPECULATION MONITOR
// A doubleword store across a page, its base late, and one younger load that
// executes first: inside the second half on the next page, inside the first
// half, or on the next page past the store. The two virtual pages sit on
// unrelated physical pages, so the speculation monitor must compare the
// physical bytes of each half on its own.
localparam int PageViolationRounds = 12;

task automatic test_split_violation_page();
  int stores[$];
  int loads[$];
  page_status_e statuses[$];
  split_setup();
  knobs.quiet_core();
  knobs.quiet_memory();
  for (int page = 0; page <= PageViolationRounds; page++) statuses.push_back(PageOk);
  map_split_pages(0, statuses);
  map_split_pages(1, '{PageOk});
  env.warm_everything();
  fork
    watch_speculation();
  join_none

  for (int round = 0; round < PageViolationRounds; round++) begin
    longint unsigned next_page;
    longint unsigned load_va;
    mem_size_e load_size;
    int offset;
    next_page = split_page(0, round + 1);
    offset = 1 + round % 7;
    case (round % 3)
      0: begin  // second half
        load_va = next_page + longint'(rng.range(0, offset - 1));
        load_size = SizeByte;
      end
      1: begin  // first half
        load_va = next_page - 1;
        load_size = SizeByte;
      end
      default: begin  // past the store
        load_va = next_page + WordBytes;
        load_size = SizeDouble;
      end
    endcase
    stores.push_back(program_size(0));
    env.add(0, with_operands(with_hold(env.store(next_page - WordBytes + longint'(offset), SizeDouble, rng.next()),
                                       HoldOlderIdle, 1), 10, OperandWithDispatch));
    loads.push_back(program_size(0));
    env.add(0, with_operands(env.load(load_va, load_size, 1'(rng.range(0, 1))), OperandWithDispatch, 0));
  end
  split_start(0);
  run_programs();
  finish_checks();

  foreach (loads[round]) begin
    tb_flight store;
    tb_flight load;
    store = flight_of(0, stores[round]);
    load = first_flight(0, loads[round]);
    if (round % 3 == 2) begin
      expect_passed(load, store);
      expect_no_request(load, "it lies past the store's second half");
    end else begin
      expect_violation(load, store);
    end
  end
  expect_counter(0, ViolationCounter, 2 * PageViolationRounds / 3, "violation");
  pass();
endtask

// ALIGNED FAULTS
// Page and access faults of every size on both threads, between clean ops,
// and plain accesses misaligned inside one word, which execute normally.
task automatic test_fault_aligned();
  int fault_ops[NumThreads][$];
  exc_cause_e fault_causes[NumThreads][$];
  split_setup();
  knobs.flush_mispredict = 0;
  knobs.flush_interrupt = 0;
  env.standard_pages(3, 6, 1);
  for (int thread = 0; thread < NumThreads; thread++) begin
    for (int round = 0; round < 8; round++) begin
      for (int kind = 0; kind < 4; kind++) begin
        mem_size_e size;
        longint unsigned page;
        longint unsigned va;
        longint unsigned good;
        int offset;
        size = mem_size_e'(rng.range(0, 3));
        page = kind % 2 == 0 ? env.fault_pages[thread][0] : env.access_pages[thread][0];
        va = page + longint'(rng.range(0, PageBytes / size_bytes(size) - 1) * size_bytes(size));
        fault_ops[thread].push_back(program_size(thread));
        case (kind)
          0: begin
            env.add(thread, env.load(va, size, 1));
            fault_causes[thread].push_back(ExcLoadPage);
          end
          1: begin
            env.add(thread, env.load(va, size, 0));
            fault_causes[thread].push_back(ExcLoadAccess);
          end
          2: begin
            env.add(thread, env.store(va, size, rng.next()));
            fault_causes[thread].push_back(ExcStorePage);
          end
          default: begin
            env.add(thread, env.store(va, size, rng.next()));
            fault_causes[thread].push_back(ExcStoreAccess);
          end
        endcase

        // misaligned inside a word, then clean ops on the same word
        good = env.random_va(thread, SizeDouble, 0) & ~longint'(WordBytes - 1);
        size = mem_size_e'(rng.range(1, 2));
        offset = rng.range(0, WordBytes - size_bytes(size));
        if (offset % size_bytes(size) == 0) offset = offset + 1 > WordBytes - size_bytes(size) ? offset - 1 : offset + 1;
        env.add(thread, env.store(good + longint'(offset), size, rng.next()));
        env.add(thread, env.load(good + longint'(rng.range(0, WordBytes - size_bytes(size))), size, 1));
        env.add(thread, env.load(good, SizeDouble));
      end
    end
  end
  split_start(1);
  run_programs();
  finish_checks();
  for (int thread = 0; thread < NumThreads; thread++) begin
    expect_exceptions(thread, fault_ops[thread].size());
    foreach (fault_ops[thread][position]) begin
      expect_fault(thread, fault_ops[thread][position], fault_causes[thread][position],
                   env.core.threads[thread].ops[fault_ops[thread][position]].va);
    end
  end
  if (split_fault_answers == 0) fail("the TLB never answered with a fault");
  note($sformatf("%0d faulting TLB answers, none used at the cache ports", split_fault_answers));
  pass();
endtask

task automatic run_split_test(string name, output bit found);
  found = 1;
  case (name)
    "split_values": test_split_values();
    "split_faults": test_split_faults();
    "split_fault_order": test_split_fault_order();
    "split_fault_effects": test_split_fault_effects();
    "split_forward": test_split_forward();
    "split_store_one_write": test_split_store_one_write();
    "split_latency": test_split_latency();
    "split_replay": test_split_replay();
    "split_violation_page": test_split_violation_page();
    "split_data_wake": test_split_data_wake();
    "fault_aligned": test_fault_aligned();
    default: found = 0;
  endcase
endtask
