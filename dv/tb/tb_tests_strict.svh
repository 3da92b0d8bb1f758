// SLOT OWNERS AT THE PORTS
typedef enum int {
  SlotTlb   = 0,
  SlotRead  = 1,
  SlotWrite = 2,
  SlotMiss  = 3,
  SlotOrder = 4,
  SlotKinds = 5
} slot_kind_e;

int slot_mismatches[SlotKinds];
string slot_first_mismatch[SlotKinds];
slot_t slot_last;
longint strict_cycles;
longint slot_starts[$];  // first strict cycle after each change to strict mode
longint slot_ends[$];  // first shared cycle after each change back

function automatic string slot_kind_text(slot_kind_e kind);
  case (kind)
    SlotTlb: return "TLB request";
    SlotRead: return "cache read";
    SlotWrite: return "cache write";
    SlotMiss: return "miss request";
    default: return "slot order";
  endcase
endfunction

function automatic void slot_mismatch(slot_kind_e kind, string text);
  if (slot_mismatches[kind] == 0) slot_first_mismatch[kind] = $sformatf("cycle %0d: %0s", cycle, text);
  slot_mismatches[kind]++;
endfunction

// Counted rather than failed at once, so that a test can still report its
// trace comparison while the slot alignment is wrong.
function automatic void check_slot_owner(bit in_reset);
  if (in_reset) begin
    slot_last = '0;
    return;
  end
  if (!slot_o.strict) begin
    if (slot_last.strict) slot_ends.push_back(cycle);
    slot_last = slot_o;
    return;
  end
  strict_cycles++;

  // owner sequence
  if (!slot_last.strict) begin
    slot_starts.push_back(cycle);
    if (slot_o.owner != 0) slot_mismatch(SlotOrder, "thread 1 owns the first strict-mode cycle");
  end else if (slot_o.owner == slot_last.owner) begin
    slot_mismatch(SlotOrder, $sformatf("thread %0d owns two cycles in a row", slot_o.owner));
  end

  // every request of the cycle
  for (int port = 0; port < TlbPorts; port++) begin
    if (tlb_req_valid_o[port] && tlb_req_o[port].thread != slot_o.owner) begin
      slot_mismatch(SlotTlb, $sformatf("port %0d asks for thread %0d in thread %0d's slot", port,
                                       tlb_req_o[port].thread, slot_o.owner));
    end
  end
  for (int pipe = 0; pipe < LoadPipes; pipe++) begin
    if (cache_rd_valid_o[pipe] && cache_rd_o[pipe].thread != slot_o.owner) begin
      slot_mismatch(SlotRead, $sformatf("port %0d reads for thread %0d in thread %0d's slot", pipe,
                                        cache_rd_o[pipe].thread, slot_o.owner));
    end
  end
  if (cache_wr_valid_o && cache_wr_o.thread != slot_o.owner) begin
    slot_mismatch(SlotWrite, $sformatf("thread %0d writes in thread %0d's slot", cache_wr_o.thread, slot_o.owner));
  end
  if (miss_valid_o && miss_o.thread != slot_o.owner) begin
    slot_mismatch(SlotMiss, $sformatf("thread %0d requests MSHR %0d in thread %0d's slot", miss_o.thread,
                                      miss_o.mshr, slot_o.owner));
  end
  slot_last = slot_o;
endfunction

// Prints the slot findings and returns the first problem, or "" when there is none.
function automatic string slot_summary();
  string problem;
  problem = "";
  note($sformatf("strict mode: %0d cycles, slot mismatches: TLB %0d, read %0d, write %0d, miss %0d, order %0d",
                 strict_cycles, slot_mismatches[SlotTlb], slot_mismatches[SlotRead], slot_mismatches[SlotWrite],
                 slot_mismatches[SlotMiss], slot_mismatches[SlotOrder]));
  for (int kind = 0; kind < SlotKinds; kind++) begin
    if (slot_mismatches[kind] == 0) continue;
    note($sformatf("first %0s mismatch, %0s", slot_kind_text(slot_kind_e'(kind)), slot_first_mismatch[kind]));
    if (problem == "") begin
      problem = $sformatf("strict mode: %0d %0s mismatches with slot_o, the first in %0s", slot_mismatches[kind],
                          slot_kind_text(slot_kind_e'(kind)), slot_first_mismatch[kind]);
    end
  end
  if (strict_cycles == 0 && problem == "") problem = "slot_o never showed strict mode";
  return problem;
endfunction

// Waits for a cycle owned by the thread, so that the next cycle is the other's.
task automatic wait_slot_of(int thread);
  int waited;
  waited = 0;
  while (!(slot_o.strict && int'(slot_o.owner) == thread)) begin
    @(cycle_done);
    if (++waited > 100) fail($sformatf("slot_o showed no strict-mode cycle of thread %0d in 100 cycles", thread));
  end
endtask

// THREAD 0 TRAFFIC
function automatic void randomize_lines(int thread);
  foreach (env.pa_pages[index]) begin
    if (env.l1.page_thread[env.pa_pages[index]] == thread) env.l1.init_line_states(env.pa_pages[index] << PageBits);
  end
endfunction

localparam int AtomicGroup = 10;  // ops per atomic in the atomics traffic

// Appends one kind of traffic to thread 0's program. Every choice is made here,
// so the run itself draws nothing that could change thread 1's timing.
function automatic void add_strict_traffic(string kind, int count);
  tb_thread th;
  int first;
  th = env.core.threads[0];
  first = program_size(0);
  case (kind)
    // loads, stores, fences and faults on a small TLB, some operands late
    "mixed": begin
      randomize_lines(0);
      env.mix_fence = 30;
      env.mix_fault = 15;
      env.mix_hot = 500;
      for (int index = 0; index < count; index++) begin
        tb_op_t op;
        op = env.random_op(0);
        op.base_delay = rng.chance(300) ? rng.range(1, 12) : OperandWithDispatch;
        op.data_delay = rng.chance(300) ? rng.range(1, 12) : OperandWithDispatch;
        env.add(0, op);
      end
    end

    // a new line on every load, stores to absent lines for ownership
    "misses": begin
      int line;
      lines_absent(0);
      line = 0;
      for (int index = 0; index < count; index++) begin
        longint unsigned va;
        tb_op_t op;
        va = env.normal_pages[0][(line / LinesPerPage) % env.normal_pages[0].size()] +
            longint'(line % LinesPerPage) * LineBytes + longint'(rng.range(0, Banks - 1) * WordBytes);
        line++;
        if (index % 4 == 3) op = env.store(va, SizeDouble, rng.next());
        else op = env.load(va, SizeDouble);
        env.add(0, with_operands(op, OperandWithDispatch, OperandWithDispatch));
      end
    end

    // a store with a late base, then loads of its word that could pass it
    "passing": begin
      randomize_lines(0);
      for (int index = 0; index + 3 < count; index += 4) begin
        longint unsigned va;
        va = env.hot_lines[0][rng.range(0, env.hot_lines[0].size() - 1)] + longint'(rng.range(0, Banks - 1) * WordBytes);
        env.add(0, with_operands(env.store(va, SizeDouble, rng.next()), rng.range(6, 14), OperandWithDispatch));
        env.add(0, with_operands(env.load(va, SizeDouble), OperandWithDispatch, OperandWithDispatch));
        env.add(0, with_operands(env.load(va + 4, SizeWord), OperandWithDispatch, OperandWithDispatch));
        env.add(0, with_operands(env.random_op(0), OperandWithDispatch, OperandWithDispatch));
      end
    end

    // an atomic on a hot line, then plain loads and stores to its other words
    "atomics": begin
      amo_func_e functions[9];
      functions = '{AmoSwap, AmoAdd, AmoXor, AmoAnd, AmoOr, AmoMin, AmoMax, AmoMinu, AmoMaxu};
      randomize_lines(0);
      for (int index = 0; index < count; index += AtomicGroup) begin
        longint unsigned line;
        int word;
        tb_op_t op;
        line = env.hot_lines[0][rng.range(0, env.hot_lines[0].size() - 1)];
        word = rng.range(0, Banks - 1);
        case (rng.range(0, 9))
          7: op = env.lr(line + longint'(word * WordBytes), SizeDouble);
          8, 9: op = env.sc(line + longint'(word * WordBytes), SizeDouble, rng.next());
          default: op = env.amo(functions[rng.range(0, 8)], line + longint'(word * WordBytes), SizeDouble, rng.next());
        endcase
        op.aq = 1'(rng.range(0, 1));
        op.rl = 1'(rng.range(0, 1));
        env.add(0, with_operands(op, OperandWithDispatch, OperandWithDispatch));

        // Plain ops skip the atomic's own word, to keep clear of the LQ fault
        // listed for loads behind an AMO of their word.
        for (int plain = 1; plain < AtomicGroup && index + plain < count; plain++) begin
          longint unsigned va;
          va = line + longint'((word + rng.range(1, Banks - 1)) % Banks * WordBytes);
          if (rng.chance(400)) op = env.store(va, SizeDouble, rng.next());
          else op = env.load(va, SizeDouble);
          env.add(0, with_operands(op, OperandWithDispatch, OperandWithDispatch));
        end
      end
    end

    // mispredict flushes, interrupts and exceptions
    "flushes": begin
      randomize_lines(0);
      env.mix_fault = 40;
      for (int index = 0; index < count; index++) begin
        tb_op_t op;
        op = env.random_op(0);
        op.base_delay = rng.chance(200) ? rng.range(1, 8) : OperandWithDispatch;
        op.data_delay = OperandWithDispatch;
        env.add(0, op);
        if (index % 17 == 5) th.flush_plan[first + index] = rng.range(1, 8);
        if (index % 71 == 40) th.interrupt_plan[first + index] = rng.range(2, 12);
      end
    end
    default: fail($sformatf("unknown thread 0 traffic %0s", kind));
  endcase
endfunction

function automatic int trace_differences(input tb_done_t alone[$], input tb_done_t beside[$], input longint alone_start,
                                         input longint beside_start, input string kind);
  int differences;
  differences = alone.size() > beside.size() ? alone.size() - beside.size() : beside.size() - alone.size();
  for (int index = 0; index < alone.size() && index < beside.size(); index++) begin
    if (alone[index].cycle - alone_start != beside[index].cycle - beside_start || alone[index].sq != beside[index].sq ||
        alone[index].rob_id != beside[index].rob_id || alone[index].data != beside[index].data ||
        alone[index].cause != beside[index].cause) begin
      if (differences == 0) begin
        note($sformatf("%0s: first difference at entry %0d: alone cycle %0d %0s ROB %h data %h, beside cycle %0d %0s ROB %h data %h",
                       kind, index, alone[index].cycle - alone_start, alone[index].sq ? "completion" : "writeback",
                       alone[index].rob_id, alone[index].data, beside[index].cycle - beside_start,
                       beside[index].sq ? "completion" : "writeback", beside[index].rob_id, beside[index].data));
      end
      differences++;
    end
  end
  return differences;
endfunction

// LOAD-TO-USE
// Lone hits of each thread in strict mode, the base presented at dispatch or
// late and in cycles of either owner. The best case must be five cycles.
task automatic test_strict_load_to_use();
  int latency[NumThreads][NumThreads][$];  // by thread and by owner of the base cycle
  string problem;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.bank_conflict = 1;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  start();
  set_mode(1);

  for (int thread = 0; thread < NumThreads; thread++) begin
    for (int round = 0; round < 16; round++) begin
      int first;
      int base_owner;
      longint unsigned va;
      tb_flight flight;
      va = env.normal_pages[thread][0] + longint'(round * 7 % LinesPerPage) * LineBytes + longint'(round % Banks * 8);
      first = program_size(thread);
      env.add(thread, with_hold(with_operands(env.load(va, SizeDouble), round % 2 == 0 ? OperandWithDispatch : 1 + round % 3,
                                              0), HoldOlderIdle, 3 + round % 4));
      run_programs();
      flight = flight_of(thread, first);
      base_owner = int'((flight.base_cycle - slot_starts[$]) % NumThreads);
      latency[thread][base_owner].push_back(int'(flight.done_cycle - flight.base_cycle));
    end
  end

  for (int thread = 0; thread < NumThreads; thread++) begin
    int best;
    best = 1000;
    for (int owner = 0; owner < NumThreads; owner++) begin
      foreach (latency[thread][owner][index]) begin
        if (latency[thread][owner][index] < best) best = latency[thread][owner][index];
      end
    end
    note($sformatf("thread %0d strict load to use: base in thread 0's cycle %p, in thread 1's cycle %p", thread,
                   latency[thread][0], latency[thread][1]));
    $display("MEASURE strict_load_to_use_thread%0d %0.3f target 5.000 %0s", thread, real'(best),
             best == 5 ? "MET" : "MISSED");
    if (best != 5) fail($sformatf("thread %0d strict-mode load to use is %0d cycles at best, not 5", thread, best));
  end
  problem = slot_summary();
  if (problem != "") fail(problem);
  finish_checks();
  pass();
endtask

// RANDOM STRICT TRAFFIC
// Both threads on random programs with misses, flushes and the bank-coupled
// cache, checked against slot_o in every cycle.
task automatic test_strict_random();
  string problem;
  knobs.bank_conflict = 1;
  knobs.flush_mispredict = 6;
  knobs.flush_interrupt = 2;
  knobs.line_absent = 500;
  knobs.fill_max = 40;
  env.standard_pages(4, 12, 1);
  env.tlb.set_capacity(3);
  for (int thread = 0; thread < NumThreads; thread++) env.random_program(thread, 2000);
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
  start();
  set_mode(1);
  env.core.threads[0].dispatch_enable = 1;
  env.core.threads[1].dispatch_enable = 1;
  run_programs();
  note($sformatf("%0d reads answered busy for a write or fill of their bank", env.l1.bank_clashes));
  if (env.l1.bank_clashes == 0) fail("no read met a write or fill on its bank");
  problem = slot_summary();
  if (problem != "") fail(problem);
  finish_checks();
  pass();
endtask

// MISS COUPLING
// Thread 1 takes its eight MSHRs with misses, a ninth miss waits for an MSHR,
// and hits on the ninth load's bank follow. Thread 1 runs this program alone
// and then beside thread 0's misses, and its trace must not move.
localparam int CouplingMisses = MshrQuotaStrict + 1;
localparam int CouplingHits = 20;
localparam int CouplingBank = 5;
localparam int CouplingLead = 100;  // cycles thread 0 runs ahead of thread 1

// Thread 1's lines as at the start of every run: misses absent, hits present.
function automatic void coupling_lines();
  for (int index = 0; index < CouplingMisses; index++) begin
    env.l1.set_line(env.translate(1, env.normal_pages[1][0] + longint'(index) * LineBytes) >> LineOffW, LineAbsent);
  end
  for (int index = 0; index < CouplingHits; index++) begin
    env.l1.set_line(env.translate(1, env.normal_pages[1][1] + longint'(index) * LineBytes) >> LineOffW,
                    LineWritable);
  end
endfunction

function automatic void coupling_program();
  for (int index = 0; index < CouplingMisses; index++) begin
    env.add(1, env.load(env.normal_pages[1][0] + longint'(index) * LineBytes +
                        longint'((index + CouplingBank + Banks - CouplingMisses + 1) % Banks * WordBytes),
                        SizeDouble));
  end
  for (int index = 0; index < CouplingHits; index++) begin
    env.add(1, env.load(env.normal_pages[1][1] + longint'(index) * LineBytes + longint'(CouplingBank * WordBytes),
                        SizeDouble));
  end
endfunction

// Thread 0 misses on a new line every load, over both of its pages.
function automatic void coupling_traffic(int count);
  lines_absent(0);
  for (int index = 0; index < count; index++) begin
    longint unsigned va;
    va = env.normal_pages[0][(index / LinesPerPage) % 2] + longint'(index % LinesPerPage) * LineBytes +
        longint'(index % Banks * WordBytes);
    env.add(0, env.load(va, SizeDouble));
  end
endfunction

function automatic int fills_of(int thread, longint first, longint last);
  int count;
  count = 0;
  foreach (env.l1.fill_log[index]) begin
    if (int'(env.l1.fill_log[index].thread) == thread && env.l1.fill_log[index].cycle >= first &&
        env.l1.fill_log[index].cycle <= last) count++;
  end
  return count;
endfunction

// Cycles of thread 1's miss requests taken in a run.
function automatic void thread1_requests(longint from, ref longint requests[$]);
  requests.delete();
  foreach (env.l1.miss_log[index]) begin
    if (env.l1.miss_log[index].thread == 1 && env.l1.miss_log[index].cycle >= from) begin
      requests.push_back(env.l1.miss_log[index].cycle);
    end
  end
endfunction

// The kind "fills" lets thread 0's fills fall while thread 1's ninth miss waits
// for an MSHR. The kind "refused" has the L2 refuse every miss request in
// thread 0's slots while thread 1 runs, so thread 0's oldest request stays
// pending throughout.
task automatic test_strict_coupling(string kind);
  localparam int Runs = 2;
  tb_done_t traces[Runs][$];
  longint starts[Runs];
  longint requests[$];
  rob_id_t start_id;
  int differences;
  int refused;
  string problem;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 40;
  knobs.fill_max = 40;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
  start_id = env.core.threads[1].tail_id;
  start();
  csr_write('h010, 64'h4040);  // no replay cap, so the hits pass the waiting misses
  set_mode(1);

  refused = 0;
  for (int run = 0; run < Runs; run++) begin
    coupling_lines();
    coupling_program();
    env.core.threads[1].tail_id = start_id;
    env.core.threads[1].done_log.delete();
    env.core.threads[1].keep_done = 1;
    if (run > 0) begin
      coupling_traffic(4 * LinesPerPage / 2);
      env.l1.refuse[0] = kind == "refused";
      env.core.threads[0].dispatch_enable = 1;
      wait_cycles(CouplingLead);
    end
    wait_slot_of(1);
    env.core.threads[1].dispatch_enable = 1;
    starts[run] = cycle + 1;
    while (!env.core.threads[1].finished()) begin
      @(cycle_done);
      if (miss_valid_o && miss_o.thread == 0 && !miss_ready_i) refused++;
      if (run > 0 && env.core.threads[0].finished()) fail($sformatf("thread 0's %0s traffic ended before thread 1's program", kind));
    end
    env.core.threads[1].keep_done = 0;
    traces[run] = env.core.threads[1].done_log;

    // the coupling case must have happened
    thread1_requests(starts[run], requests);
    if (requests.size() != CouplingMisses) begin
      fail($sformatf("run %0d: thread 1 made %0d miss requests, %0d planned", run, requests.size(), CouplingMisses));
    end else if (fills_of(1, starts[run], requests[CouplingMisses-1]) == 0) begin
      fail($sformatf("run %0d: thread 1's last miss did not wait for an MSHR", run));
    end else if (run > 0 && kind == "fills") begin
      int fills;
      fills = fills_of(0, requests[CouplingMisses-2], requests[CouplingMisses-1]);
      note($sformatf("%0d fills of thread 0 while thread 1 waited for an MSHR", fills));
      if (fills == 0) fail("no fill of thread 0 fell while thread 1 waited for an MSHR");
    end
    if (run > 0 && kind == "refused") begin
      note($sformatf("%0d miss requests of thread 0 refused while thread 1 ran", refused));
      if (refused == 0) fail("no miss request of thread 0 was refused while thread 1 ran");
    end

    env.l1.refuse[0] = 0;
    drop_unissued(0);
    run_programs();
    wait_quiet(4000);
    env.core.threads[0].dispatch_enable = 0;
    env.core.threads[1].dispatch_enable = 0;
  end

  if (env.l1.late_fills != 0) fail($sformatf("%0d fills came late, so the cache model coupled the threads", env.l1.late_fills));
  differences = trace_differences(traces[0], traces[1], starts[0], starts[1], kind);
  note($sformatf("thread 1 trace: %0d entries alone, %0d beside thread 0 %0s, %0d differences", traces[0].size(),
                 traces[1].size(), kind, differences));
  if (traces[0].size() != CouplingMisses + CouplingHits) fail("thread 1's trace is not one writeback per load");
  if (differences != 0) fail($sformatf("thread 1's trace differs in %0d entries beside thread 0 %0s", differences, kind));
  problem = slot_summary();
  if (problem != "") fail(problem);
  set_mode(0);
  finish_checks();
  pass();
endtask

// INVALIDATION PORT
// Thread 1 hits on its lines while the L2 invalidates some of them at fixed
// cycles of its run. Beside it, thread 0 stores to absent lines, so its CSB head
// holds the invalidation port after every ownership fill, and an eviction of
// that line follows at once. Thread 1's writebacks, completions, commits and
// taken notices must fall in the same cycles as in its run alone. The stores
// of the first run change the values that the second run loads, so values are
// not compared.
localparam int InvalOps = 240;
localparam int InvalPeriod = 7;

function automatic void inval_thread1_lines();
  for (int index = 0; index < LinesPerPage; index++) begin
    env.l1.set_line(env.translate(1, env.normal_pages[1][0] + longint'(index) * LineBytes) >> LineOffW, LineWritable);
  end
endfunction

function automatic void inval_thread1_program();
  for (int index = 0; index < InvalOps; index++) begin
    longint unsigned va;
    va = env.normal_pages[1][0] + longint'(index * 5 % LinesPerPage) * LineBytes + longint'(index % Banks * WordBytes);
    if (index % 6 == 5) env.add(1, env.store(va, SizeDouble, rng.next()));
    else env.add(1, env.load(va, SizeDouble));
  end
endfunction

// Stores over every line of thread 0's pages, again and again.
function automatic void inval_thread0_traffic(int count);
  lines_absent(0);
  for (int index = 0; index < count; index++) begin
    longint unsigned va;
    int line;
    line = index % (2 * LinesPerPage);
    va = env.normal_pages[0][line / LinesPerPage] + longint'(line % LinesPerPage) * LineBytes +
        longint'(index % Banks * WordBytes);
    if (index % 4 == 3) env.add(0, env.load(va, SizeDouble));
    else env.add(0, env.store(va, SizeDouble, rng.next()));
  end
endfunction

task automatic test_strict_invalidation();
  localparam int Runs = 2;
  string traces[Runs][$];
  longint starts[Runs];
  rob_id_t start_id;
  int differences;
  int thread1_notices[Runs];
  int overlaps;
  int evictions;
  string problem;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 10;
  knobs.fill_max = 10;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
  start_id = env.core.threads[1].tail_id;
  start();
  set_mode(1);

  overlaps = 0;
  evictions = 0;
  for (int run = 0; run < Runs; run++) begin
    int seen_fills;
    int seen_notices;
    int next_notice;
    inval_thread1_lines();
    inval_thread1_program();
    env.core.threads[1].tail_id = start_id;
    env.core.threads[1].done_log.delete();
    env.core.threads[1].keep_done = 1;
    if (run > 0) begin
      inval_thread0_traffic(2000);
      env.core.threads[0].dispatch_enable = 1;
      wait_cycles(100);
    end
    seen_fills = env.l1.fill_log.size();
    seen_notices = env.l1.inval_log.size();
    wait_slot_of(1);
    env.core.threads[1].dispatch_enable = 1;
    starts[run] = cycle + 1;
    next_notice = 1;
    thread1_notices[run] = 0;
    while (!env.core.threads[1].finished()) begin
      @(cycle_done);

      // thread 1's notices at fixed cycles of its run
      if (cycle + 1 == starts[run] + longint'(next_notice * InvalPeriod)) begin
        tb_notice_t notice;
        notice.due = cycle + 1;
        notice.line = env.translate(1, env.normal_pages[1][0] + longint'(next_notice * 3 % LinesPerPage) * LineBytes)
            >> LineOffW;
        notice.kind = InvalL2;
        env.l1.directed.push_back(notice);
        next_notice++;
      end

      // an eviction of every line thread 0 gets ownership of
      for (; seen_fills < env.l1.fill_log.size(); seen_fills++) begin
        tb_notice_t notice;
        if (env.l1.fill_log[seen_fills].thread != 0 || env.l1.fill_log[seen_fills].kind != MissOwn) continue;
        notice.due = cycle + 1;
        notice.line = env.l1.fill_log[seen_fills].line;
        notice.kind = InvalEvict;
        env.l1.directed.push_back(notice);
        evictions++;
      end

      for (int lane = 0; lane < CommitLanes; lane++) begin
        if (commit_valid_i[1][lane]) traces[run].push_back($sformatf("commit cycle %0d lane %0d", cycle - starts[run], lane));
      end
      for (; seen_notices < env.l1.inval_log.size(); seen_notices++) begin
        tb_inval_log_t taken;
        taken = env.l1.inval_log[seen_notices];
        if (env.l1.line_thread(taken.line) != 1) continue;
        traces[run].push_back($sformatf("notice cycle %0d line %h", taken.cycle - starts[run], taken.line));
        thread1_notices[run]++;
        foreach (env.l1.fill_log[index]) begin
          if (env.l1.fill_log[index].thread == 0 && env.l1.fill_log[index].kind == MissOwn &&
              env.l1.fill_log[index].cycle <= taken.cycle &&
              taken.cycle - env.l1.fill_log[index].cycle <= OwnershipHoldCycles) begin
            overlaps++;
            break;
          end
        end
      end
      if (run > 0 && env.core.threads[0].finished()) fail("thread 0's stores ended before thread 1's program");
    end
    env.core.threads[1].keep_done = 0;
    foreach (env.core.threads[1].done_log[index]) begin
      tb_done_t done;
      done = env.core.threads[1].done_log[index];
      traces[run].push_back($sformatf("%0s cycle %0d ROB %h cause %0d", done.sq ? "completion" : "writeback",
                                      done.cycle - starts[run], done.rob_id, done.cause));
    end

    drop_unissued(0);
    run_programs();
    wait_quiet(4000);
    env.core.threads[0].dispatch_enable = 0;
    env.core.threads[1].dispatch_enable = 0;
  end

  // the coupling case must have happened
  note($sformatf("%0d evictions of thread 0's lines, %0d of thread 1's notices taken within %0d cycles of a thread 0 ownership fill",
                 evictions, overlaps, OwnershipHoldCycles));
  if (evictions == 0) fail("thread 0 got no line for ownership, so nothing held the port");
  if (overlaps == 0) fail("no notice of thread 1 met an ownership hold of thread 0");
  if (thread1_notices[0] < InvalOps / InvalPeriod / 2) fail($sformatf("only %0d notices of thread 1 taken", thread1_notices[0]));
  if (env.l1.late_fills != 0) fail($sformatf("%0d fills came late, so the cache model coupled the threads", env.l1.late_fills));

  differences = traces[0].size() > traces[1].size() ? traces[0].size() - traces[1].size() : traces[1].size() - traces[0].size();
  for (int index = 0; index < traces[0].size() && index < traces[1].size(); index++) begin
    if (traces[0][index] == traces[1][index]) continue;
    if (differences == 0) note($sformatf("first difference at entry %0d: alone %0s, beside %0s", index, traces[0][index],
                                         traces[1][index]));
    differences++;
  end
  note($sformatf("thread 1 trace: %0d entries alone, %0d beside thread 0, %0d differences", traces[0].size(),
                 traces[1].size(), differences));
  if (differences != 0) fail($sformatf("thread 1's trace differs in %0d entries beside thread 0's ownership holds", differences));
  problem = slot_summary();
  if (problem != "") fail(problem);
  set_mode(0);
  finish_checks();
  pass();
endtask

// LINES AT THE SWITCH
// Thread 1 warms half of its page in shared mode, and in the second run thread 0
// warms a page that thread 1 maps as well. After the switch to strict mode
// thread 1 reads its page and the shared one, and its misses and trace must be
// those of the run without thread 0.
localparam longint unsigned SwitchSharedVa = 64'h6000_0000;

function automatic void switch_lines_absent();
  for (int index = 0; index < LinesPerPage; index++) begin
    env.l1.set_line(line_pa(1, env.normal_pages[1][0] + longint'(index) * LineBytes), LineAbsent);
    env.l1.set_line(line_pa(1, SwitchSharedVa + longint'(index) * LineBytes), LineAbsent);
  end
endfunction

function automatic int thread1_misses(longint from);
  int count;
  count = 0;
  foreach (env.l1.miss_log[index]) if (env.l1.miss_log[index].thread == 1 && env.l1.miss_log[index].cycle >= from) count++;
  return count;
endfunction

task automatic test_strict_switch_lines();
  localparam int Runs = 2;
  tb_done_t traces[Runs][$];
  longint starts[Runs];
  int misses[Runs];
  int kept;
  int differences;
  rob_id_t start_id;
  string problem;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 10;
  knobs.fill_max = 10;
  env.standard_pages(2, 0, 0);
  env.share_page(1, SwitchSharedVa, env.translate(0, env.normal_pages[0][0]));
  env.warm_everything();
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
  start_id = env.core.threads[1].tail_id;
  start();

  kept = 0;
  for (int run = 0; run < Runs; run++) begin
    int drops;
    switch_lines_absent();

    // shared mode: thread 1 warms its lines, then thread 0 the shared page
    for (int index = 0; index < LinesPerPage / 2; index++) begin
      env.add(1, env.load(env.normal_pages[1][0] + longint'(index) * LineBytes, SizeDouble));
    end
    env.core.threads[1].dispatch_enable = 1;
    run_programs();
    if (run > 0) begin
      for (int index = 0; index < LinesPerPage; index++) begin
        env.add(0, env.load(env.normal_pages[0][0] + longint'(index) * LineBytes + longint'(index % Banks * WordBytes),
                            SizeDouble));
      end
      env.core.threads[0].dispatch_enable = 1;
      run_programs();
    end
    wait_quiet(4000);
    env.core.threads[0].dispatch_enable = 0;
    env.core.threads[1].dispatch_enable = 0;

    drops = env.l1.strict_drops;
    set_mode(1);
    note($sformatf("run %0d: %0d lines dropped as strict mode took effect", run, env.l1.strict_drops - drops));
    if (run > 0) begin
      for (int index = 0; index < LinesPerPage; index++) begin
        if (env.l1.line_state(line_pa(1, SwitchSharedVa + longint'(index) * LineBytes)) != LineAbsent) kept++;
      end
    end

    // strict mode: thread 1 reads its page and the shared one
    for (int index = 0; index < LinesPerPage; index++) begin
      env.add(1, env.load(env.normal_pages[1][0] + longint'(index) * LineBytes + longint'(index % Banks * WordBytes),
                          SizeDouble));
      env.add(1, env.load(SwitchSharedVa + longint'(index) * LineBytes + longint'((index + 3) % Banks * WordBytes),
                          SizeDouble));
    end
    env.core.threads[1].tail_id = start_id;
    env.core.threads[1].done_log.delete();
    env.core.threads[1].keep_done = 1;
    wait_slot_of(1);
    env.core.threads[1].dispatch_enable = 1;
    starts[run] = cycle + 1;
    run_programs();
    env.core.threads[1].keep_done = 0;
    traces[run] = env.core.threads[1].done_log;
    misses[run] = thread1_misses(starts[run]);
    wait_quiet(4000);
    env.core.threads[1].dispatch_enable = 0;
    problem = slot_summary();
    if (problem != "") fail(problem);
    set_mode(0);
  end

  // thread 0's warm lines must have been there at the switch
  note($sformatf("%0d lines of the shared page kept in thread 0's ways at the switch", kept));
  if (kept == 0) fail("no line that thread 0 warmed was kept at the switch");
  if (misses[0] >= 2 * LinesPerPage) fail("thread 1 kept none of its own lines across the switch");
  differences = trace_differences(traces[0], traces[1], starts[0], starts[1], "warm");
  note($sformatf("thread 1: %0d and %0d miss requests, trace of %0d entries alone, %0d beside thread 0's warm lines, %0d differences",
                 misses[0], misses[1], traces[0].size(), traces[1].size(), differences));
  if (traces[0].size() != 2 * LinesPerPage) fail("thread 1's trace is not one writeback per load");
  if (misses[0] != misses[1]) fail($sformatf("thread 1 made %0d miss requests alone and %0d beside thread 0's warm lines",
                                             misses[0], misses[1]));
  if (differences != 0) fail($sformatf("thread 1's trace differs in %0d entries beside thread 0's warm lines", differences));
  finish_checks();
  pass();
endtask

task automatic run_strict_test(string name, output bit found);
  found = 1;
  case (name)
    "strict_load_to_use": test_strict_load_to_use();
    "strict_random": test_strict_random();
    "strict_mshr_wake": test_strict_coupling("fills");
    "strict_miss_request": test_strict_coupling("refused");
    "strict_invalidation": test_strict_invalidation();
    "strict_switch_lines": test_strict_switch_lines();
    "strict_trace_atomics": test_strict_trace_atomics();
    "strict_atomic_slots": test_strict_atomic_slots();
    default: found = 0;
  endcase
endtask
