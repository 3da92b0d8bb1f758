// FAIR-SHARE MEASUREMENTS
// Thread 1 runs a loads-only all-hit stream alone and then beside thread 0, and its
// rate beside thread 0 must reach 0.9 of its rate alone. +fill gives the fill latency
// (1 unless given), +commit_delay the cycles from writeback to commit (1 unless given)
// and +window the measured cycles.

localparam real FairRatio = 0.9;
localparam int FairPickCycles = 16;  // one pick in this many cycles with an eligible load
localparam longint unsigned FairMissVa = 64'h2000_0000;
localparam int FairRareGap = 256;  // loads per miss of a thread missing rarely
localparam int FairEdgeLoads = 8;  // loads the window's edges may move between runs
localparam int FairSeqGap = 16;  // lines per absent line of a sequential partner
localparam int FairIdleLoads = 400;  // loads between the idle gaps of a partner
localparam int FairIdleCycles = 16;  // idle cycles with no LQ entry held
localparam int FairBusyLoads = 8000;  // doubleword misses beside a one-bank partner
localparam int FairStorePages = 32;  // absent pages of a memset, enough for 5,000 cycles

typedef struct {
  real rate;  // ops of the measured thread per cycle
  int other_loads;  // loads of the other thread written back
  int picks;  // picks of the other thread, a crossing load counted twice
  int prepaid;  // 1 when the window opens with the other thread's debt bit set
  int eligible;  // cycles with an eligible load of the other thread
  int held_most;  // most LQ entries the other thread held
  int measured_held_most;
  int hold_cycles;  // held pick cycles of the atomics unit
  int yield_cycles;  // cycles with the other thread's yield bit
  int measured_misses;  // cycles with the measured thread on misses
  int atomics;  // atomics of the other thread completed
} fair_window_t;

int fair_window_cycles;
int fair_warmup_cycles;
longint unsigned fair_miss_next[NumThreads];

task automatic fair_setup(int miss_pages);
  int fill;
  int commit_delay;
  fill = 1;
  commit_delay = 1;
  fair_window_cycles = 3000;
  fair_warmup_cycles = 500;
  void'($value$plusargs("fill=%d", fill));
  void'($value$plusargs("commit_delay=%d", commit_delay));
  void'($value$plusargs("window=%d", fair_window_cycles));
  if (commit_delay < 1) fail($sformatf("commit delay %0d, at least 1 expected", commit_delay));
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = fill;
  knobs.fill_max = fill;
  knobs.commit_delay = commit_delay;
  env.standard_pages(3, 0, 0);
  env.warm_everything();
  knobs.line_absent = 1000;
  for (int thread = 0; thread < NumThreads; thread++) begin
    for (int page = 0; page < miss_pages; page++) begin
      void'(env.map_page(thread, FairMissVa + longint'(page) * PageBytes, PageOk));
    end
    fair_miss_next[thread] = FairMissVa;
  end
  env.tlb.set_capacity(1024);
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  start();
  note($sformatf("fill latency %0d, commit delay %0d, window %0d cycles", fill, commit_delay,
                 fair_window_cycles));
endtask

// Random loads over the thread's three warm pages, and with rare set one load in
// FairRareGap on a line never touched before
function automatic void fair_hit_loads(int thread, bit rare);
  for (int index = 0; index < (fair_window_cycles + fair_warmup_cycles) * 5 / 2; index++) begin
    longint unsigned va;
    if (rare && index % FairRareGap == FairRareGap / 2) begin
      va = fair_miss_next[thread];
      fair_miss_next[thread] += LineBytes;
    end else begin
      va = env.normal_pages[thread][rng.range(0, 2)] + longint'(rng.range(0, PageBytes / 8 - 1) * 8);
    end
    env.add(thread, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));
  end
endfunction

// Doubleword loads in address order over the warm pages, where one line in FairSeqGap is
// replaced by a line never touched before, so every load of that line after the first
// joins the first one's miss
function automatic void fair_seq_loads(int thread);
  int warm_line;
  warm_line = 0;
  for (int line = 0; line < (fair_window_cycles + fair_warmup_cycles) * 5 / 16; line++) begin
    longint unsigned base;
    if (line % FairSeqGap == FairSeqGap - 1) begin
      base = fair_miss_next[thread];
      fair_miss_next[thread] += LineBytes;
    end else begin
      base = env.normal_pages[thread][(warm_line / LinesPerPage) % 3]
          + longint'((warm_line % LinesPerPage) * LineBytes);
      warm_line++;
    end
    for (int word = 0; word < LineBytes / 8; word++) begin
      env.add(thread, with_operands(env.load(base + longint'(word * 8), SizeDouble), OperandWithDispatch, 0));
    end
  end
endfunction

// Random hits as fair_hit_loads, where every FairIdleLoads-th load waits until the
// thread holds nothing and then FairIdleCycles more cycles
function automatic void fair_idle_gap_loads(int thread);
  for (int index = 0; index < (fair_window_cycles + fair_warmup_cycles) * 5 / 2; index++) begin
    tb_op_t op;
    op = env.load(env.normal_pages[thread][rng.range(0, 2)] + longint'(rng.range(0, PageBytes / 8 - 1) * 8),
                  SizeDouble);
    if (index % FairIdleLoads == FairIdleLoads - 1) op = with_hold(op, HoldOlderIdle, FairIdleCycles);
    env.add(thread, with_operands(op, OperandWithDispatch, 0));
  end
endfunction

// Doubleword loads of one word in random lines over the warm pages, so all on that word's bank
function automatic void fair_bank_loads(int thread, int word);
  for (int index = 0; index < (fair_window_cycles + fair_warmup_cycles) * 5 / 2; index++) begin
    longint unsigned va;
    va = env.normal_pages[thread][rng.range(0, 2)] + longint'(rng.range(0, LinesPerPage - 1) * LineBytes)
        + longint'(word * 8);
    env.add(thread, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));
  end
endfunction

// Doubleword loads one line apart, so that every load takes its own MSHR and the thread
// frees its LQ entries only as fast as the MSHR quota lets its fills come back
function automatic void fair_stride_loads(int thread, int count);
  for (int index = 0; index < count; index++) begin
    env.add(thread, with_operands(env.load(fair_miss_next[thread], SizeDouble), OperandWithDispatch, 0));
    fair_miss_next[thread] += LineBytes;
  end
endfunction

// Doubleword loads in address order, one miss per line, or with crossing set each load
// 4 bytes into its word, so that it crosses into the next word
function automatic void fair_miss_loads(int thread, int count, bit crossing);
  for (int index = 0; index < count; index++) begin
    env.add(thread, with_operands(env.load(fair_miss_next[thread] + (crossing ? 4 : 0), SizeDouble),
                                  OperandWithDispatch, 0));
    fair_miss_next[thread] += 8;
  end
endfunction

// AMOs on lines never touched before, so each needs an ownership fill
function automatic void fair_miss_amos(int thread, int count);
  for (int index = 0; index < count; index++) begin
    env.add(thread, with_operands(env.amo(AmoAdd, fair_miss_next[thread], SizeDouble, rng.next()),
                                  OperandWithDispatch, OperandWithDispatch));
    fair_miss_next[thread] += LineBytes;
  end
endfunction

// One window after the warm-up, then both programs are cut and drained
task automatic fair_window(int measured, output fair_window_t result);
  int other;
  int ops;
  bit opening;
  bit [NumThreads-1:0] streaming;
  other = 1 - measured;
  opening = 1;
  for (int thread = 0; thread < NumThreads; thread++) begin
    streaming[thread] = env.core.threads[thread].next_index < program_size(thread);
  end
  wait_cycles(fair_warmup_cycles);
  result = '{default: 0};
  ops = 0;

  // The issue unit's eligible vector and miss state are not on a port, so they are read inside the block
  repeat (fair_window_cycles) begin
    @(cycle_done);
    if (opening) result.prepaid = int'(u_dut.u_issue.split_debt_q[other]);
    opening = 0;
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (u_dut.u_issue.load_pick_o[pipe].valid
          && u_dut.u_issue.lq_thread_i[u_dut.u_issue.load_pick_o[pipe].index] == thread_t'(other)) begin
        result.picks++;
      end
      if (load_wb_valid_o[pipe] && load_wb_o[pipe].thread == thread_t'(measured)) ops++;
      if (load_wb_valid_o[pipe] && load_wb_o[pipe].thread == thread_t'(other)) result.other_loads++;
    end
    if (u_dut.u_issue.load_split_o && u_dut.u_issue.lq_thread_i[u_dut.u_issue.load_pick_o[0].index]
        == thread_t'(other)) begin
      result.picks++;
    end
    if (complete_valid_o[measured]) ops++;
    if (complete_valid_o[other]) result.atomics++;
    if (u_dut.u_issue.has_eligible[other]) result.eligible++;
    if (u_dut.u_issue.atomic_hold_i) result.hold_cycles++;
    if (u_dut.u_issue.fair_yield_o[other]) result.yield_cycles++;
    if (u_dut.u_issue.on_misses[measured]) result.measured_misses++;
    if (int'(status_o[other].lq) > result.held_most) result.held_most = int'(status_o[other].lq);
    if (int'(status_o[measured].lq) > result.measured_held_most) begin
      result.measured_held_most = int'(status_o[measured].lq);
    end
  end
  result.rate = real'(ops) / real'(fair_window_cycles);
  for (int thread = 0; thread < NumThreads; thread++) begin
    if (streaming[thread] && env.core.threads[thread].next_index >= program_size(thread)) begin
      fail($sformatf("thread %0d's stream ran dry inside the window", thread));
    end
  end
  note($sformatf("thread %0d %0.3f ops per cycle, thread %0d %0.3f loads and %0.3f picks per cycle, eligible in %0d cycles",
                 measured, result.rate, other, real'(result.other_loads) / real'(fair_window_cycles),
                 real'(result.picks) / real'(fair_window_cycles), result.eligible));
  note($sformatf("  held pick cycles %0d, thread %0d yielding in %0d cycles and at most %0d LQ entries, thread %0d on misses in %0d cycles and at most %0d LQ entries",
                 result.hold_cycles, other, result.yield_cycles, result.held_most, measured,
                 result.measured_misses, result.measured_held_most));
  drop_unissued(0);
  drop_unissued(1);
  run_programs();
  wait_quiet(4000);
endtask

// The ratio against solo, and with picks set the other thread's pick guarantee
function automatic void fair_judge(string name, real solo, fair_window_t shared, bit picks);
  real ratio;
  ratio = shared.rate / solo;
  measure(name, ratio, FairRatio, 1);
  if (ratio < FairRatio) fail($sformatf("%0s: %0.3f of the solo rate, %0.2f expected", name, ratio, FairRatio));
  if (picks) begin
    real pick_ratio;
    if (shared.eligible < FairPickCycles) begin
      fail($sformatf("%0s: the thread on misses had an eligible load in only %0d cycles", name, shared.eligible));
      return;
    end
    // Whole periods only, so the measure is exactly the guarantee. An owed crossing pick
    // counts as two and its second pick stands for the period after it, which the debt bit
    // records, so a window that opens in that period counts it.
    pick_ratio = real'(shared.picks + shared.prepaid) / real'(shared.eligible / FairPickCycles);
    measure({name, "_miss_picks"}, pick_ratio, 1.0, 1);
    if (pick_ratio < 1.0) fail($sformatf("%0s: the thread on misses took %0.3f of its guaranteed picks", name, pick_ratio));
  end
endfunction

// Thread 0 runs AMOs that each miss for ownership. Every atomic holds the pick cycle two
// cycles before its read, once before the miss and once for the retry after the fill.
task automatic test_fair_atomics();
  localparam int Amos = 1200;
  fair_window_t solo;
  fair_window_t shared;
  fair_setup(Amos / LinesPerPage + 1);
  fair_hit_loads(1, 0);
  fair_window(1, solo);
  fair_hit_loads(1, 0);
  fair_miss_amos(0, Amos);
  fair_window(1, shared);
  note($sformatf("thread 0 completed %0d AMOs in the window", shared.atomics));
  if (shared.atomics < 10) fail($sformatf("thread 0 completed only %0d AMOs in the window", shared.atomics));
  if (shared.hold_cycles < 2 * shared.atomics - 2) begin
    fail($sformatf("%0d held pick cycles for %0d AMOs that miss, two each expected", shared.hold_cycles,
                   shared.atomics));
  end
  info_measure("fair_atomics_solo_rate", solo.rate);
  fair_judge("fair_atomics", solo.rate, shared, 0);
  finish_checks();
  pass();
endtask

// Thread 0 streams crossing loads that miss, so every owed pick takes both pipes. Thread 1
// may lose one pick in 16 cycles, so its loads-only stream keeps all but window / 16 loads.
task automatic test_fair_split();
  localparam int Loads = 8000;
  fair_window_t solo;
  fair_window_t shared;
  real lost;
  fair_setup(Loads * 8 / PageBytes + 1);
  fair_hit_loads(1, 0);
  fair_window(1, solo);
  fair_hit_loads(1, 0);
  fair_miss_loads(0, Loads, 1);
  fair_window(1, shared);
  if (shared.yield_cycles < fair_window_cycles / 2) begin
    fail($sformatf("thread 0 yielded in only %0d cycles", shared.yield_cycles));
  end
  info_measure("fair_split_solo_rate", solo.rate);
  fair_judge("fair_split", solo.rate, shared, 1);
  lost = (solo.rate - shared.rate) * real'(fair_window_cycles);
  measure("fair_split_lost_per_16_cycles", lost * real'(FairPickCycles) / real'(fair_window_cycles),
          real'(fair_window_cycles / FairPickCycles + FairEdgeLoads) * real'(FairPickCycles)
          / real'(fair_window_cycles), 0);
  if (lost > real'(fair_window_cycles / FairPickCycles + FairEdgeLoads)) begin
    fail($sformatf("thread 1 lost %0.0f loads in %0d cycles beside crossing loads, at most %0d allowed", lost,
                   fair_window_cycles, fair_window_cycles / FairPickCycles + FairEdgeLoads));
  end
  finish_checks();
  pass();
endtask

// Thread 1 misses once in FairRareGap loads, which is under the rate that puts a thread on
// misses, so thread 0's miss stream stays behind it
task automatic test_fair_rare_misses();
  localparam int Loads = 8000;
  fair_window_t solo;
  fair_window_t shared;
  fair_setup(Loads * 8 / PageBytes + 1);
  fair_hit_loads(1, 1);
  fair_window(1, solo);
  fair_hit_loads(1, 1);
  fair_miss_loads(0, Loads, 0);
  fair_window(1, shared);
  if (solo.measured_misses != 0 || shared.measured_misses != 0) begin
    fail($sformatf("thread 1, missing once in %0d loads, was on misses in %0d cycles alone and %0d beside thread 0",
                   FairRareGap, solo.measured_misses, shared.measured_misses));
  end
  if (shared.yield_cycles < fair_window_cycles / 2) begin
    fail($sformatf("thread 0 yielded in only %0d cycles", shared.yield_cycles));
  end
  info_measure("fair_rare_misses_solo_rate", solo.rate);
  fair_judge("fair_rare_misses", solo.rate, shared, 1);
  finish_checks();
  pass();
endtask

// Thread 1 streams in address order with one new line miss in 128 loads, at the edge of
// the rate that puts a thread on misses. The loads that join the line's miss must not put
// it there, so thread 0's miss stream stays behind it.
task automatic test_fair_seq_partner();
  localparam int Loads = 8000;
  fair_window_t solo;
  fair_window_t shared;
  fair_setup(Loads * 8 / PageBytes + 1);
  fair_seq_loads(1);
  fair_window(1, solo);
  fair_seq_loads(1);
  fair_miss_loads(0, Loads, 0);
  fair_window(1, shared);
  if (solo.measured_misses != 0 || shared.measured_misses != 0) begin
    fail($sformatf("thread 1, missing one line in %0d, was on misses in %0d cycles alone and %0d beside thread 0",
                   FairSeqGap, solo.measured_misses, shared.measured_misses));
  end
  if (shared.yield_cycles < fair_window_cycles / 2) begin
    fail($sformatf("thread 0 yielded in only %0d cycles", shared.yield_cycles));
  end
  info_measure("fair_seq_partner_solo_rate", solo.rate);
  fair_judge("fair_seq_partner", solo.rate, shared, 1);
  finish_checks();
  pass();
endtask

// Thread 1 goes idle with no LQ entry for 16 cycles every few hundred loads while thread 0's
// slow miss stream waits on long fills. Thread 0 may take pool entries in the gaps only while
// more than 16 stay free, so thread 1 finds its share when it starts again.
task automatic test_fair_lq_gaps();
  localparam int Loads = 2000;
  fair_window_t solo;
  fair_window_t shared;
  fair_setup(Loads * LineBytes / PageBytes + 1);
  fair_idle_gap_loads(1);
  fair_window(1, solo);
  fair_idle_gap_loads(1);
  fair_stride_loads(0, Loads);
  fair_window(1, shared);
  if (shared.yield_cycles < fair_window_cycles / 2) begin
    fail($sformatf("thread 0 yielded in only %0d cycles", shared.yield_cycles));
  end
  if (shared.held_most > LqReserve + (LqEntries - NumThreads * LqReserve) / 2) begin
    fail($sformatf("thread 0 on misses held %0d LQ entries, at most %0d allowed", shared.held_most,
                   LqReserve + (LqEntries - NumThreads * LqReserve) / 2));
  end
  info_measure("fair_lq_gaps_solo_rate", solo.rate);
  fair_judge("fair_lq_gaps", solo.rate, shared, 1);
  finish_checks();
  pass();
endtask

// Thread 0 on misses borrows pool entries only while more than 16 are free, which holds it
// to half the pool beside an idle thread 1
task automatic test_fair_lq_share();
  localparam int Loads = 16000;
  localparam int OldCap = LqReserve + (LqEntries - NumThreads * LqReserve) / 2;
  fair_window_t solo;
  fair_window_t alone;
  fair_window_t shared;
  fair_setup(2 * Loads * 8 / PageBytes + 1);
  fair_hit_loads(1, 0);
  fair_window(1, solo);
  fair_miss_loads(0, Loads, 0);
  fair_window(1, alone);
  if (alone.yield_cycles < fair_window_cycles / 2) begin
    fail($sformatf("thread 0 alone yielded in only %0d cycles", alone.yield_cycles));
  end
  if (alone.held_most <= LqReserve || alone.held_most > OldCap) begin
    fail($sformatf("thread 0 on misses beside an idle thread 1 held at most %0d LQ entries, %0d to %0d expected",
                   alone.held_most, LqReserve + 1, OldCap));
  end
  fair_hit_loads(1, 0);
  fair_miss_loads(0, Loads, 0);
  fair_window(1, shared);
  if (shared.held_most > OldCap) begin
    fail($sformatf("thread 0 on misses held %0d LQ entries beside thread 1, at most %0d allowed", shared.held_most,
                   OldCap));
  end
  info_measure("fair_lq_share_solo_rate", solo.rate);
  info_measure("fair_lq_share_alone_held", real'(alone.held_most));
  fair_judge("fair_lq_share", solo.rate, shared, 1);
  finish_checks();
  pass();
endtask

// Thread 1's loads all fall on bank 0, the bank of every AMO of thread 0, so a held pick
// cycle leaves thread 1 no pick at all
task automatic test_fair_atomics_bank();
  localparam int Amos = 1200;
  fair_window_t solo;
  fair_window_t shared;
  fair_setup(Amos / LinesPerPage + 1);
  fair_bank_loads(1, 0);
  fair_window(1, solo);
  fair_bank_loads(1, 0);
  fair_miss_amos(0, Amos);
  fair_window(1, shared);
  note($sformatf("thread 0 completed %0d AMOs in the window", shared.atomics));
  if (shared.atomics < 10) fail($sformatf("thread 0 completed only %0d AMOs in the window", shared.atomics));
  if (shared.hold_cycles < 2 * shared.atomics - 2) begin
    fail($sformatf("%0d held pick cycles for %0d AMOs that miss, two each expected", shared.hold_cycles,
                   shared.atomics));
  end
  info_measure("fair_atomics_bank_solo_rate", solo.rate);
  fair_judge("fair_atomics_bank", solo.rate, shared, 0);
  finish_checks();
  pass();
endtask

// The cache answers busy to every read that meets a write or, in strict mode, a fill on its
// bank. In shared mode the interface forbids busy answers for fills, so the reads of thread 1,
// all on bank 0, in the fill cycles of thread 0's doubleword miss stream must hit.
task automatic test_fair_fill_busy();
  fair_window_t solo;
  fair_window_t shared;
  int clashes;
  int spared;
  fair_setup(FairBusyLoads * 8 / PageBytes + 1);
  knobs.bank_conflict = 1;
  fair_bank_loads(1, 0);
  fair_window(1, solo);
  clashes = env.l1.bank_clashes;
  spared = env.l1.fill_reads_spared;
  fair_bank_loads(1, 0);
  fair_miss_loads(0, FairBusyLoads, 0);
  fair_window(1, shared);
  clashes = env.l1.bank_clashes - clashes;
  spared = env.l1.fill_reads_spared - spared;
  note($sformatf("%0d reads answered busy for a write of their bank, %0d reads in fill cycles not busy", clashes,
                 spared));
  if (spared == 0) fail("no read met a fill");
  if (clashes != 0) fail($sformatf("%0d reads answered busy in a loads-only window", clashes));
  if (shared.yield_cycles < fair_window_cycles / 2) begin
    fail($sformatf("thread 0 yielded in only %0d cycles", shared.yield_cycles));
  end
  info_measure("fair_fill_busy_solo_rate", solo.rate);
  fair_judge("fair_fill_busy", solo.rate, shared, 1);
  finish_checks();
  pass();
endtask

// Doubleword stores in address order, one a cycle at most, so that the thread's CSB
// writes one line in eight cycles. With absent set they start on lines never touched
// before (a memset), and otherwise they run at stride 64 over the warm pages, one line
// write per store.
function automatic void fair_store_stream(int thread, bit absent);
  for (int index = 0; index < (fair_window_cycles + fair_warmup_cycles) * 3; index++) begin
    longint unsigned va;
    if (absent) begin
      va = fair_miss_next[thread];
      fair_miss_next[thread] += 8;
    end else begin
      va = env.normal_pages[thread][(index / LinesPerPage) % 3] + longint'((index % LinesPerPage) * LineBytes)
          + longint'((index / (3 * LinesPerPage)) % (LineBytes / 8) * 8);
    end
    env.add(thread, with_operands(env.store(va, SizeDouble, rng.next()), OperandWithDispatch,
                                  OperandWithDispatch));
  end
endfunction

// The cache answers busy to every read that meets a write on its bank. Thread 0 runs a
// store stream beside thread 1's all-hit loads, and in shared mode the interface lets
// thread 0's writes make only its own reads busy, so thread 1 must keep its rate.
task automatic fair_store_run(string name, bit absent);
  fair_window_t solo;
  fair_window_t shared;
  int spared;
  fair_setup(FairStorePages);
  knobs.bank_conflict = 1;
  fair_hit_loads(1, 0);
  fair_window(1, solo);
  spared = env.l1.write_reads_spared;
  fair_hit_loads(1, 0);
  fair_store_stream(0, absent);
  fair_window(1, shared);
  spared = env.l1.write_reads_spared - spared;
  note($sformatf("%0d reads of thread 1 on a bank of thread 0's line write not busy", spared));
  if (spared == 0) fail("no read of thread 1 met a line write of thread 0");
  info_measure({name, "_solo_rate"}, solo.rate);
  fair_judge(name, solo.rate, shared, 0);
  finish_checks();
  pass();
endtask

// Thread 1 runs an AMO on bank 2 between every four loads on bank 5, and thread 0 runs
// AMOs on bank 5 only, so thread 0's atomics face thread 1's ready loads and must still
// complete beside thread 1's atomics
task automatic test_fair_atomics_both();
  localparam int Rounds = 2000;
  localparam int Loads = 4;
  fair_window_t shared;
  fair_setup(1);
  for (int round = 0; round < Rounds; round++) begin
    longint unsigned va;
    va = env.normal_pages[1][rng.range(0, 2)] + longint'(rng.range(0, LinesPerPage - 1) * LineBytes) + 2 * 8;
    env.add(1, with_operands(env.amo(AmoAdd, va, SizeDouble, rng.next()), OperandWithDispatch,
                             OperandWithDispatch));
    for (int load = 0; load < Loads; load++) begin
      va = env.normal_pages[1][rng.range(0, 2)] + longint'(rng.range(0, LinesPerPage - 1) * LineBytes)
          + 5 * 8;
      env.add(1, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));
    end
  end
  for (int index = 0; index < Rounds; index++) begin
    longint unsigned va;
    va = env.normal_pages[0][rng.range(0, 2)] + longint'(rng.range(0, LinesPerPage - 1) * LineBytes) + 5 * 8;
    env.add(0, with_operands(env.amo(AmoAdd, va, SizeDouble, rng.next()), OperandWithDispatch,
                             OperandWithDispatch));
  end
  fair_window(1, shared);
  note($sformatf("thread 0 completed %0d AMOs in the window", shared.atomics));
  if (shared.atomics < fair_window_cycles / (8 * FairPickCycles)) begin
    fail($sformatf("thread 0 completed only %0d AMOs in %0d cycles beside thread 1's atomics, at least %0d expected",
                   shared.atomics, fair_window_cycles, fair_window_cycles / (8 * FairPickCycles)));
  end
  measure("fair_atomics_both_other_amos", real'(shared.atomics), real'(fair_window_cycles / (8 * FairPickCycles)), 1);
  finish_checks();
  pass();
endtask

// Thread 0 spins on LR to one line on bank 0 and thread 1's loads are all on bank 0. Every
// LR hit opens an LR/SC hold, and only the SC that ends it may start without the budget,
// so the spin loop holds about once in a window.
task automatic test_fair_lr_spin();
  localparam int Spins = 2000;
  fair_window_t solo;
  fair_window_t shared;
  longint unsigned lock_va;
  fair_setup(1);
  lock_va = env.normal_pages[0][0];
  fair_bank_loads(1, 0);
  fair_window(1, solo);
  fair_bank_loads(1, 0);
  for (int index = 0; index < Spins; index++) begin
    env.add(0, env.lr(lock_va, SizeWord));
  end
  fair_window(1, shared);
  note($sformatf("thread 0 completed %0d LRs in the window", shared.atomics));
  if (shared.atomics < 10) fail($sformatf("thread 0 completed only %0d LRs in the window", shared.atomics));
  // a start that meets no ready load of thread 1 is not gated, hence the quarter
  if (shared.hold_cycles > fair_window_cycles * 5 / (4 * FairPickCycles)) begin
    fail($sformatf("%0d held pick cycles in %0d cycles, at most %0d expected", shared.hold_cycles,
                   fair_window_cycles, fair_window_cycles * 5 / (4 * FairPickCycles)));
  end
  info_measure("fair_lr_spin_solo_rate", solo.rate);
  fair_judge("fair_lr_spin", solo.rate, shared, 0);
  finish_checks();
  pass();
endtask

task automatic run_fair_test(string name, output bit found);
  found = 1;
  case (name)
    "fair_atomics": test_fair_atomics();
    "fair_split": test_fair_split();
    "fair_rare_misses": test_fair_rare_misses();
    "fair_lq_share": test_fair_lq_share();
    "fair_seq_partner": test_fair_seq_partner();
    "fair_lq_gaps": test_fair_lq_gaps();
    "fair_atomics_bank": test_fair_atomics_bank();
    "fair_fill_busy": test_fair_fill_busy();
    "fair_store_memset": fair_store_run("fair_store_memset", 1);
    "fair_store_hits": fair_store_run("fair_store_hits", 0);
    "fair_atomics_both": test_fair_atomics_both();
    "fair_lr_spin": test_fair_lr_spin();
    default: found = 0;
  endcase
endtask
