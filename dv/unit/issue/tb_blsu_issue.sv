// Unit testbench of blsu_issue against a sequence-number model of allocation order.
module tb_blsu_issue;
  import blsu_pkg::*;

  localparam int unsigned Seed = 32'h5EED_0017;
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned ReportLimit = 20;
  localparam int unsigned PickDepth = 4;  // pick to P3 in strict mode, one less in shared
  localparam int unsigned StreamCycles = 200;
  localparam int unsigned FairWindow = 16;  // a thread on misses is owed a pick after 15 idle cycles
  localparam int unsigned FairCycles = 800;
  localparam int unsigned MissWeight = 128;  // score of a miss cycle, on misses above it
  localparam int unsigned ScoreMax = 2 * MissWeight;
  localparam int unsigned FillQuiet = 128;  // owed picks only after the thread's own fill
  localparam int unsigned HoldBudgetMax = 2 * FairWindow;  // held-cycle budget of the atomics
  localparam int unsigned HeadGap = 4;  // a thread's next held head comes after its retry's P3

  // CLOCK AND RESET
  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // DUT
  config_t config_i;
  thread_t slot_thread_i;
  lane_alloc_t [NumThreads-1:0][LanesPerThread-1:0] lane_alloc_i;
  lq_vec_t lq_ready_i;
  lq_vec_t lq_replay_i;
  lq_vec_t lq_thread_i;
  logic [LqEntries-1:0][BankW-1:0] lq_bank_i;
  lq_vec_t lq_split_i;
  lq_vec_t lq_pending_i;
  lq_vec_t lq_capped_i;
  lq_vec_t lq_head_retry_i;
  logic [NumThreads-1:0] miss_waiting_i;
  logic fill_valid_i;
  mshr_idx_t fill_mshr_i;
  logic atomic_hold_i;
  thread_t atomic_thread_i;
  logic [BankW-1:0] atomic_bank_i;
  logic [NumThreads-1:0][BankW-1:0] atomic_request_bank_i;
  logic [NumThreads-1:0] atomic_arm_ok_o;
  sq_vec_t sta_ready_i;
  sq_vec_t sq_thread_i;
  load_result_t [LoadPipes-1:0] load_result_i;
  lq_pick_t [LoadPipes-1:0] load_pick_o;
  logic load_split_o;
  logic [NumThreads-1:0] fair_yield_o;
  sq_pick_t sta_pick_o;
  logic [LqEntries-1:0][LqEntries-1:0] lq_older_o;
  logic [SqEntries-1:0][SqEntries-1:0] sq_older_o;

  blsu_issue u_dut (
    .clk_i,
    .rst_ni,
    .config_i,
    .slot_thread_i,
    .lane_alloc_i,
    .lq_ready_i,
    .lq_replay_i,
    .lq_thread_i,
    .lq_bank_i,
    .lq_split_i,
    .lq_pending_i,
    .lq_capped_i,
    .lq_head_retry_i,
    .miss_waiting_i,
    .fill_valid_i,
    .fill_mshr_i,
    .atomic_hold_i,
    .atomic_thread_i,
    .atomic_bank_i,
    .atomic_request_bank_i,
    .atomic_arm_ok_o,
    .sta_ready_i,
    .sq_thread_i,
    .load_result_i,
    .load_pick_o,
    .load_split_o,
    .fair_yield_o,
    .sta_pick_o,
    .lq_older_o,
    .sq_older_o
  );

  // MODEL STATE
  // Every allocation gets the next sequence number, in lane order. Age is the
  // comparison of sequence numbers.
  longint unsigned lq_sequence[LqEntries];
  longint unsigned sq_sequence[SqEntries];
  lq_vec_t lq_live;
  sq_vec_t sq_live;
  lq_vec_t lq_owner;
  sq_vec_t sq_owner;
  logic [LqEntries-1:0][BankW-1:0] lq_entry_bank;
  longint unsigned next_sequence;
  logic [NumThreads-1:0] yield_state;  // on misses beside a thread that is not, last cycle
  logic strict_copy;  // the issue unit's own copy of the mode, a cycle behind config_i
  int head_entry[NumThreads];  // held head load of the random phase, until picked
  int unsigned head_gap[NumThreads];  // cycles before the thread's next held head
  lq_vec_t head_before;  // held head loads of the cycle before, ahead of every other load
  int unsigned miss_score[NumThreads];  // new misses weighed against first-time results
  logic [NumThreads-1:0] on_misses_before;  // on misses in the cycle before
  int unsigned split_debt[NumThreads];  // owed picks already taken, at most 3
  logic [LoadPipes-1:0] miss_result_before;  // P3 waits on an MSHR in the cycle before
  int unsigned miss_thread_before[LoadPipes];
  int unsigned miss_mshr_before[LoadPipes];
  int unsigned first_result_before[NumThreads];
  logic fill_before;
  int unsigned fill_mshr_before;
  logic [NumThreads-1:0][MshrEntries-1:0] mshr_counted;  // MSHRs already in the score
  longint unsigned miss_line_before[LoadPipes];
  longint unsigned last_line[NumThreads];  // line of the last counted miss
  logic [NumThreads-1:0] last_line_valid;
  longint unsigned next_line;  // fresh line of the directed misses
  int unsigned quiet_cycles[NumThreads];  // owed picks only while above zero and yielding
  logic [NumThreads-1:0] busy_before;  // a read of the thread answered busy in P3 last cycle
  logic [NumThreads-1:0] partner_ready_before;  // the other thread had a ready load last cycle
  int unsigned hold_budget[NumThreads];  // each thread pays for its own held cycles
  int unsigned next_mshr;  // fresh MSHR of the directed misses
  longint unsigned next_mshr_cycle;
  int unsigned idle_cycles[NumThreads];  // cycles since the thread's last pick, saturating
  int unsigned starve_run[NumThreads];  // yielding cycles with an eligible load and no pick
  longint ahead_cycle[NumThreads];  // last pick ahead of an eligible load of the other thread
  int unsigned ahead_units[NumThreads];  // owed picks taken ahead since that pick
  longint cycle_count;
  logic [NumThreads-1:0] bound_at_cap;  // capped count plus picks of the cycle before
  logic [NumThreads-1:0] bound_one_below;
  int unsigned cap_before[NumThreads];  // cap of the cycle before
  lq_vec_t lq_flight;  // picked and no result yet, so capped
  lq_vec_t lq_waiting;  // wait result and not yet woken, so capped
  lq_vec_t lq_picked;  // picked since allocation, so a replay
  int bound_value[NumThreads];  // bound on this cycle's capped count
  logic bound_known;  // bound formed from a random cycle, so checked

  // Pick history of the load pipes, index 0 picked in the cycle before
  logic [PickDepth-1:0][LoadPipes-1:0] history_valid;
  logic [PickDepth-1:0][LoadPipes-1:0] history_first;  // picked while not a replay
  int unsigned history_index[PickDepth][LoadPipes];
  longint unsigned history_sequence[PickDepth][LoadPipes];
  logic [LoadPipes-1:0] kill_in_p3;  // P3 op killed, entry freed after this cycle

  int unsigned passed;
  int unsigned failed;

  // Loop bounds are variables so that the simulator does not unroll the model loops
  int lq_size;
  int sq_size;

  // coverage of the interesting situations, from the model
  int unsigned seen_second_pick;
  int unsigned seen_cap_block;
  int unsigned seen_oldest_pending_at_cap;
  int unsigned seen_below_cap_single;
  int unsigned seen_fair_behind;
  int unsigned seen_fair_owed;
  int unsigned seen_fair_leftover;
  int unsigned seen_both_misses;
  int unsigned seen_miss_clear;
  int unsigned seen_strict_pick;
  int unsigned seen_two_picks;
  int unsigned seen_four_inserts;
  int unsigned seen_cap_change;
  int unsigned seen_bound_above_count;
  int unsigned seen_leave_credit;
  int unsigned seen_wait_result;
  int unsigned seen_wait_woken;
  int unsigned seen_p3_kill;
  int unsigned seen_stale_p3;
  int unsigned seen_held_pipe1;
  int unsigned seen_held_owed;
  int unsigned seen_split_owed;
  int unsigned seen_rare_miss;
  int unsigned seen_same_line;
  int unsigned seen_quiet_block;
  int unsigned seen_arm_refused;
  int unsigned seen_head_ahead;
  int unsigned seen_head_first;

  typedef struct {
    logic pipe0_valid;
    int unsigned pipe0_index;
    logic pipe1_valid;
    int unsigned pipe1_index;
    logic sta_valid;
    int unsigned sta_index;
    logic [NumThreads-1:0] yielding;
    logic [NumThreads-1:0] owed;
    logic [NumThreads-1:0] has_eligible;
    lq_vec_t eligible;
    lq_vec_t pipe0_class;
    lq_vec_t pipe1_class;
    logic [NumThreads-1:0] at_cap;
    logic [NumThreads-1:0] one_below;
    int unsigned capped[NumThreads];
    int oldest_pending[NumThreads];
    logic pipe0_split;
    lq_vec_t head_first;
    logic head_jumped;  // pipe 0's head pick passed an older load
    logic [NumThreads-1:0] head_ahead;
    logic [NumThreads-1:0] window_over;
    logic [NumThreads-1:0] quiet;
    logic [NumThreads-1:0] arm_ok;
  } expect_t;

  expect_t expected;

  // CHECKS
  function automatic void check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= ReportLimit) begin
        $display("FAIL at %0t: %s", $time, what);
      end
    end
  endfunction

  function automatic int unsigned thread_cap(input int unsigned thread);
    return (thread == 0) ? int'(config_i.replay_cap_0) : int'(config_i.replay_cap_1);
  endfunction

  // A first-time load of the thread other than its oldest pending one is ready
  function automatic logic first_time_ready(input int thread);
    int oldest;
    oldest = oldest_lq(lq_pending_i & ((thread == 0) ? ~lq_thread_i : lq_thread_i));
    for (int entry = 0; entry < lq_size; entry++) begin
      if (lq_ready_i[entry] && !lq_replay_i[entry] && int'(lq_thread_i[entry]) == thread
          && entry != oldest) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Oldest set entry of a vector by sequence number, or -1
  function automatic int oldest_lq(input lq_vec_t request);
    int best;
    best = -1;
    for (int entry = 0; entry < lq_size; entry++) begin
      if (request[entry] && (best < 0 || lq_sequence[entry] < lq_sequence[best])) begin
        best = entry;
      end
    end
    return best;
  endfunction

  // The same with the loads of first_class ahead of all others
  function automatic int first_lq(input lq_vec_t request, input lq_vec_t first_class,
                                  input lq_vec_t head);
    int best;
    best = oldest_lq(request & head & first_class);
    if (best < 0) best = oldest_lq(request & head & ~first_class);
    if (best < 0) best = oldest_lq(request & ~head & first_class);
    if (best < 0) best = oldest_lq(request & ~head & ~first_class);
    return best;
  endfunction

  function automatic int oldest_sq(input sq_vec_t request);
    int best;
    best = -1;
    for (int entry = 0; entry < sq_size; entry++) begin
      if (request[entry] && (best < 0 || sq_sequence[entry] < sq_sequence[best])) begin
        best = entry;
      end
    end
    return best;
  endfunction

  // EXPECTED PICKS
  // Pipe 0 takes the oldest eligible load. Pipe 1 takes the oldest eligible load on
  // another bank, where a thread one below its cap may not place a first-time load.
  // The cap stops first-time
  // picks except for the oldest pending load of the thread. The cap is checked against
  // the capped count plus the thread's picks of the cycle before, and a cycle in
  // which the cap differs from the cycle before counts as at the cap.
  // A thread is on misses while its score is above MissWeight, or while it was on misses
  // in the cycle before and has miss_waiting_i set. A wait on an MSHR that the thread has
  // not yet counted adds MissWeight to the score and each first-time result takes one
  // away, within 0 and ScoreMax, from the second cycle after P3. A fill clears the MSHR's
  // counted bit one cycle late. In shared mode a thread that
  // was on misses in the cycle before, beside a thread that was not, goes behind every load
  // of the other thread. Once it has gone FairWindow - 1 cycles without a pick it goes ahead
  // on pipe 0, and stays behind on pipe 1. An owed pick of a crossing load skips the next
  // owed pick, and the atomic's held cycle counts as a pick of its thread. The held cycle
  // picks nothing on pipe 0 and nothing on the atomic's bank on pipe 1.
  function automatic expect_t predict();
    expect_t result;
    lq_vec_t eligible;
    lq_vec_t pipe0_candidates;
    lq_vec_t pipe1_candidates;
    sq_vec_t store_candidates;
    int pick;

    for (int thread = 0; thread < NumThreads; thread++) begin
      result.capped[thread] = 0;
      for (int entry = 0; entry < lq_size; entry++) begin
        if (lq_capped_i[entry] && int'(lq_thread_i[entry]) == thread) begin
          result.capped[thread]++;
        end
      end
      result.oldest_pending[thread] = oldest_lq(lq_pending_i
          & ((thread == 0) ? ~lq_thread_i : lq_thread_i));
      if (thread_cap(thread) != cap_before[thread]) begin
        result.at_cap[thread] = 1'b1;
        result.one_below[thread] = 1'b0;
      end else begin
        result.at_cap[thread] = bound_at_cap[thread];
        result.one_below[thread] = bound_one_below[thread];
      end
      result.yielding[thread] = yield_state[thread] && !strict_copy;
      result.window_over[thread] = idle_cycles[thread] == FairWindow - 1;
      result.owed[thread] = result.window_over[thread] && split_debt[thread] == 0;
      result.quiet[thread] = result.yielding[thread] && quiet_cycles[thread] != 0
          && partner_ready_before[thread];
    end

    // An atomic arms on a bank with a ready load of the other thread only on a full budget
    for (int thread = 0; thread < NumThreads; thread++) begin
      logic contested;
      contested = 1'b0;
      for (int entry = 0; entry < lq_size; entry++) begin
        if (lq_ready_i[entry] && int'(lq_thread_i[entry]) != thread
            && lq_bank_i[entry] == atomic_request_bank_i[thread]) begin
          contested = 1'b1;
        end
      end
      result.arm_ok[thread] = strict_copy || !contested || hold_budget[thread] == HoldBudgetMax;
    end

    eligible = '0;
    for (int entry = 0; entry < lq_size; entry++) begin
      int thread;
      thread = int'(lq_thread_i[entry]);
      if (lq_ready_i[entry] && (!strict_copy || thread == int'(slot_thread_i))
          && (lq_replay_i[entry] || entry == result.oldest_pending[thread]
              || !result.at_cap[thread])) begin
        eligible[entry] = 1'b1;
      end
    end
    result.eligible = eligible;
    for (int thread = 0; thread < NumThreads; thread++) begin
      result.has_eligible[thread] = |(eligible & ((thread == 0) ? ~lq_thread_i : lq_thread_i));
    end

    result.pipe0_class = '0;
    result.pipe1_class = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (result.yielding[thread]) begin
        int first;
        first = result.owed[thread] ? thread : 1 - thread;
        result.pipe0_class = (first == 0) ? ~lq_thread_i : lq_thread_i;
        result.pipe1_class = (thread == 0) ? lq_thread_i : ~lq_thread_i;
      end
    end

    // After a busy answer to the other thread the thread on misses gets only owed picks,
    // and a held head load goes ahead of everything in shared mode
    result.head_first = strict_copy ? '0 : head_before;
    pipe0_candidates = eligible;
    for (int entry = 0; entry < lq_size; entry++) begin
      int thread;
      thread = int'(lq_thread_i[entry]);
      if (result.quiet[thread] && !result.owed[thread] && !result.head_first[entry]) begin
        pipe0_candidates[entry] = 1'b0;
      end
    end
    pick = atomic_hold_i ? -1 : first_lq(pipe0_candidates, result.pipe0_class, result.head_first);
    result.pipe0_valid = pick >= 0;
    result.pipe0_index = (pick >= 0) ? pick : 0;
    result.pipe0_split = result.pipe0_valid && lq_split_i[result.pipe0_index];
    result.head_jumped = pick >= 0 && result.head_first[pick]
        && first_lq(pipe0_candidates, result.pipe0_class, '0) != pick;
    for (int thread = 0; thread < NumThreads; thread++) begin
      result.head_ahead[thread] = result.yielding[thread] && !result.owed[thread]
          && result.pipe0_valid && result.head_first[result.pipe0_index]
          && int'(lq_thread_i[result.pipe0_index]) == thread
          && |(pipe0_candidates & ((thread == 0) ? lq_thread_i : ~lq_thread_i));
    end

    pipe1_candidates = '0;
    if ((result.pipe0_valid && !result.pipe0_split) || atomic_hold_i) begin
      for (int entry = 0; entry < lq_size; entry++) begin
        int thread;
        thread = int'(lq_thread_i[entry]);
        pipe1_candidates[entry] = eligible[entry] && !lq_split_i[entry]
            && !(result.quiet[thread] && !result.head_first[entry])
            && !(result.pipe0_valid && lq_bank_i[entry] == lq_bank_i[result.pipe0_index])
            && !(atomic_hold_i && lq_bank_i[entry] == atomic_bank_i)
            && !(result.one_below[thread] && !lq_replay_i[entry]
                 && entry != result.oldest_pending[thread]);
      end
    end
    pick = first_lq(pipe1_candidates, result.pipe1_class, result.head_first);
    result.pipe1_valid = pick >= 0;
    result.pipe1_index = (pick >= 0) ? pick : 0;

    for (int entry = 0; entry < sq_size; entry++) begin
      store_candidates[entry] = sta_ready_i[entry]
          && (!strict_copy || sq_thread_i[entry] == slot_thread_i);
    end
    pick = oldest_sq(store_candidates);
    result.sta_valid = pick >= 0;
    result.sta_index = (pick >= 0) ? pick : 0;
    return result;
  endfunction

  // COMPARE ONE CYCLE
  function automatic void compare_cycle();
    int unsigned first_time[NumThreads];
    int unsigned picks_of[NumThreads];

    expected = predict();

    check(load_pick_o[0].valid == expected.pipe0_valid, $sformatf(
          "pipe 0 valid %0d, model %0d", load_pick_o[0].valid, expected.pipe0_valid));
    if (expected.pipe0_valid) begin
      check(load_pick_o[0].index == lq_idx_t'(expected.pipe0_index), $sformatf(
            "pipe 0 index %0d, model %0d", load_pick_o[0].index, expected.pipe0_index));
    end
    check(load_pick_o[1].valid == expected.pipe1_valid, $sformatf(
          "pipe 1 valid %0d, model %0d", load_pick_o[1].valid, expected.pipe1_valid));
    if (expected.pipe1_valid) begin
      check(load_pick_o[1].index == lq_idx_t'(expected.pipe1_index), $sformatf(
            "pipe 1 index %0d, model %0d", load_pick_o[1].index, expected.pipe1_index));
    end
    check(load_split_o == expected.pipe0_split, $sformatf(
          "load_split_o %0d, model %0d", load_split_o, expected.pipe0_split));
    check(fair_yield_o == yield_state, $sformatf(
          "fair_yield_o %b, model %b", fair_yield_o, yield_state));
    check(atomic_arm_ok_o == expected.arm_ok, $sformatf(
          "atomic_arm_ok_o %b, model %b", atomic_arm_ok_o, expected.arm_ok));
    if (expected.arm_ok != '1) seen_arm_refused++;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (expected.quiet[thread] && !expected.owed[thread] && expected.has_eligible[thread]) begin
        seen_quiet_block++;
      end
    end
    check(sta_pick_o.valid == expected.sta_valid, $sformatf(
          "store pick valid %0d, model %0d", sta_pick_o.valid, expected.sta_valid));
    if (expected.sta_valid) begin
      check(sta_pick_o.index == sq_idx_t'(expected.sta_index), $sformatf(
            "store pick index %0d, model %0d", sta_pick_o.index, expected.sta_index));
    end

    // rules that hold whatever the choice among eligible loads
    for (int thread = 0; thread < NumThreads; thread++) begin
      first_time[thread] = 0;
      picks_of[thread] = 0;
    end
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (load_pick_o[pipe].valid) begin
        int entry;
        int thread;
        entry = int'(load_pick_o[pipe].index);
        thread = int'(lq_thread_i[entry]);
        picks_of[thread]++;
        check(lq_ready_i[entry] == 1'b1, $sformatf("pipe %0d picked a load not ready", pipe));
        check(!strict_copy || thread == int'(slot_thread_i), $sformatf(
              "pipe %0d picked thread %0d outside its slot", pipe, thread));
        if (!lq_replay_i[entry] && entry != expected.oldest_pending[thread]) begin
          first_time[thread]++;
        end
      end
    end
    if (load_pick_o[0].valid && load_pick_o[1].valid) begin
      check(lq_bank_i[load_pick_o[0].index] != lq_bank_i[load_pick_o[1].index],
            "both pipes on one bank");
      seen_two_picks++;
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      int unsigned room;
      if (bound_known) begin
        check(int'(expected.capped[thread]) <= bound_value[thread], $sformatf(
              "thread %0d capped count %0d above the bound %0d", thread,
              expected.capped[thread], bound_value[thread]));
      end
      room = (expected.capped[thread] >= thread_cap(thread)) ? 0
          : thread_cap(thread) - expected.capped[thread];
      check(first_time[thread] <= room, $sformatf(
            "thread %0d took %0d first-time picks with room for %0d", thread,
            first_time[thread], room));
    end

    // fair share, from the eligible loads alone
    for (int thread = 0; thread < NumThreads; thread++) begin
      int other;
      logic pipe0_ahead;
      logic pipe1_ahead;
      other = 1 - thread;
      if (!expected.yielding[thread]) continue;
      pipe0_ahead = load_pick_o[0].valid && int'(lq_thread_i[load_pick_o[0].index]) == thread
          && expected.has_eligible[other];
      pipe1_ahead = 1'b0;
      if (load_pick_o[1].valid && int'(lq_thread_i[load_pick_o[1].index]) == thread
          && !expected.head_first[load_pick_o[1].index]) begin
        for (int entry = 0; entry < lq_size; entry++) begin
          if (expected.eligible[entry] && int'(lq_thread_i[entry]) == other && !lq_split_i[entry]
              && !(load_pick_o[0].valid && lq_bank_i[entry] == lq_bank_i[load_pick_o[0].index])
              && !(atomic_hold_i && lq_bank_i[entry] == atomic_bank_i)
              && !(expected.one_below[other] && !lq_replay_i[entry]
                   && entry != expected.oldest_pending[other])) begin
            pipe1_ahead = 1'b1;
          end
        end
      end
      check(!pipe1_ahead, $sformatf("thread %0d on misses took pipe 1 ahead of thread %0d",
                                    thread, other));
      if (pipe0_ahead) begin
        longint spacing;
        logic head_pick;
        // a head retry goes ahead whenever it comes, and unowed it stands for the next owed pick
        head_pick = expected.head_first[load_pick_o[0].index];
        spacing = longint'((1 + ahead_units[thread]) * FairWindow);
        check(expected.owed[thread] || head_pick, $sformatf(
              "thread %0d on misses took pipe 0 ahead of thread %0d before its owed pick",
              thread, other));
        check(head_pick || cycle_count - ahead_cycle[thread] >= spacing, $sformatf(
              "thread %0d on misses went ahead twice in %0d cycles", thread,
              cycle_count - ahead_cycle[thread]));
        if (head_pick && !expected.owed[thread]) begin
          ahead_units[thread] += lq_split_i[load_pick_o[0].index] ? 2 : 1;
          if (ahead_units[thread] > 3) ahead_units[thread] = 3;
        end else begin
          ahead_cycle[thread] = cycle_count;
          ahead_units[thread] = lq_split_i[load_pick_o[0].index] ? 1 : 0;
        end
        seen_fair_owed++;
        if (lq_split_i[load_pick_o[0].index] && !head_pick) seen_split_owed++;
      end
      // A crossing owed pick counts as two, and a held cycle takes pipe 0 from every thread
      if (atomic_hold_i && expected.owed[thread]) seen_held_owed++;
      if (atomic_hold_i && int'(atomic_thread_i) == thread) begin
        starve_run[thread] = 0;
      end else if (expected.has_eligible[thread] && picks_of[thread] == 0) begin
        // a held cycle or a head retry of the other thread puts the owed pick off by a cycle
        if (!atomic_hold_i && !(load_pick_o[0].valid && expected.head_first[load_pick_o[0].index]
                                && int'(lq_thread_i[load_pick_o[0].index]) == other)) begin
          starve_run[thread]++;
        end
        check(starve_run[thread] < (1 + ahead_units[thread]) * FairWindow,
              $sformatf("thread %0d on misses had an eligible load and no pick for %0d cycles",
                        thread, starve_run[thread]));
      end else begin
        starve_run[thread] = 0;
      end
      if (picks_of[thread] != 0 && !pipe0_ahead) seen_fair_leftover++;
      if (expected.pipe0_valid && int'(lq_thread_i[expected.pipe0_index]) == other
          && oldest_lq(expected.eligible) != int'(expected.pipe0_index)) begin
        seen_fair_behind++;
      end
    end
    if (sta_pick_o.valid) begin
      check(sta_ready_i[sta_pick_o.index] == 1'b1, "store pick not ready");
      check(!strict_copy || sq_thread_i[sta_pick_o.index] == slot_thread_i,
            "store pick outside its slot");
    end

    // coverage
    if (expected.pipe1_valid && expected.pipe0_valid) begin
      lq_vec_t others;
      others = '0;
      for (int entry = 0; entry < lq_size; entry++) begin
        others[entry] = lq_ready_i[entry] && lq_sequence[entry] < lq_sequence[expected.pipe1_index]
            && entry != int'(expected.pipe0_index) && lq_live[entry];
      end
      if (others != '0) seen_second_pick++;
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (expected.at_cap[thread]) begin
        for (int entry = 0; entry < lq_size; entry++) begin
          if (lq_ready_i[entry] && int'(lq_thread_i[entry]) == thread && !lq_replay_i[entry]) begin
            if (entry == expected.oldest_pending[thread]) seen_oldest_pending_at_cap++;
            else seen_cap_block++;
          end
        end
      end
      if (expected.one_below[thread] && first_time[thread] == 1 && picks_of[thread] == 1) begin
        seen_below_cap_single++;
      end
      if (thread_cap(thread) != cap_before[thread] && first_time_ready(thread)) begin
        seen_cap_change++;
      end
      if (expected.at_cap[thread] && expected.capped[thread] < thread_cap(thread)
          && first_time_ready(thread)) begin
        seen_bound_above_count++;
      end
      if (!expected.yielding[thread]) starve_run[thread] = 0;
    end
    if (atomic_hold_i && load_pick_o[1].valid) seen_held_pipe1++;
    if (strict_copy && (load_pick_o[0].valid || sta_pick_o.valid)) seen_strict_pick++;
    if (!strict_copy && miss_waiting_i == '1 && expected.has_eligible == '1) seen_both_misses++;
  endfunction

  // Age matrices against sequence numbers, for every pair of live entries
  function automatic void compare_age();
    logic lq_ok;
    logic sq_ok;
    lq_ok = 1'b1;
    sq_ok = 1'b1;
    for (int row = 0; row < lq_size; row++) begin
      if (lq_older_o[row][row] != 1'b0) lq_ok = 1'b0;
      if (!lq_live[row]) continue;
      for (int column = 0; column < lq_size; column++) begin
        if (row == column || !lq_live[column]) continue;
        if (lq_older_o[row][column] != (lq_sequence[row] < lq_sequence[column])) begin
          if (lq_ok) $display("LQ age [%0d][%0d] = %0d", row, column, lq_older_o[row][column]);
          lq_ok = 1'b0;
        end
      end
    end
    for (int row = 0; row < sq_size; row++) begin
      if (sq_older_o[row][row] != 1'b0) sq_ok = 1'b0;
      if (!sq_live[row]) continue;
      for (int column = 0; column < sq_size; column++) begin
        if (row == column || !sq_live[column]) continue;
        if (sq_older_o[row][column] != (sq_sequence[row] < sq_sequence[column])) begin
          if (sq_ok) $display("SQ age [%0d][%0d] = %0d", row, column, sq_older_o[row][column]);
          sq_ok = 1'b0;
        end
      end
    end
    check(lq_ok, "LQ age matrix differs from allocation order");
    check(sq_ok, "SQ age matrix differs from allocation order");
  endfunction

  // ONE CYCLE
  // Inputs are set after the falling edge, checked before the rising edge, and the
  // model takes the allocations and the fair-share state at the rising edge.
  task automatic step();
    int unsigned inserts;
    lq_pick_t [LoadPipes-1:0] picks;
    load_result_t [LoadPipes-1:0] results;
    int leaves_of[NumThreads];
    logic [NumThreads-1:0] on_misses;
    logic [LoadPipes-1:0] miss_of;
    logic [NumThreads-1:0] busy_of;
    int first_of[NumThreads];
    int new_of[NumThreads];
    logic [LoadPipes-1:0] pick_first;
    logic [NumThreads-1:0] partner_ready_now;
    #1;
    partner_ready_now = '0;
    for (int entry = 0; entry < lq_size; entry++) begin
      if (lq_ready_i[entry]) partner_ready_now[1-int'(lq_thread_i[entry])] = 1'b1;
    end
    compare_age();
    compare_cycle();
    picks = load_pick_o;
    results = load_result_i;
    for (int thread = 0; thread < NumThreads; thread++) begin
      leaves_of[thread] = 0;
      first_of[thread]  = 0;
      new_of[thread]    = 0;
    end
    miss_of = '0;
    busy_of = '0;
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      pick_first[pipe] = picks[pipe].valid && !lq_replay_i[picks[pipe].index];
      if (results[pipe].valid && results[pipe].outcome == LoadDone) begin
        leaves_of[lq_thread_i[results[pipe].index]]++;
      end
      if (results[pipe].valid && history_first[p3_depth()][pipe]) begin
        first_of[lq_thread_i[results[pipe].index]]++;
      end
      if (results[pipe].valid && results[pipe].outcome == LoadWait
          && results[pipe].reason == WaitMiss) begin
        miss_of[pipe] = 1'b1;
      end
      if (results[pipe].valid && results[pipe].outcome == LoadWait
          && results[pipe].reason == WaitBusy) begin
        busy_of[lq_thread_i[results[pipe].index]] = 1'b1;
      end
    end
    @(posedge clk_i);

    // results and P3 kills take effect
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (results[pipe].valid) begin
        lq_flight[results[pipe].index] = 1'b0;
        lq_waiting[results[pipe].index] = results[pipe].outcome == LoadWait
            && !results[pipe].wake_seen;
      end
      if (kill_in_p3[pipe]) begin
        lq_live[history_index[p3_depth()][pipe]] = 1'b0;
        lq_flight[history_index[p3_depth()][pipe]] = 1'b0;
      end
    end
    kill_in_p3 = '0;

    // picks enter the history
    for (int depth = PickDepth - 1; depth > 0; depth--) begin
      history_valid[depth] = history_valid[depth-1];
      history_first[depth] = history_first[depth-1];
      for (int pipe = 0; pipe < LoadPipes; pipe++) begin
        history_index[depth][pipe] = history_index[depth-1][pipe];
        history_sequence[depth][pipe] = history_sequence[depth-1][pipe];
      end
    end
    history_first[0] = pick_first;
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      history_valid[0][pipe] = picks[pipe].valid;
      history_index[0][pipe] = int'(picks[pipe].index);
      history_sequence[0][pipe] = lq_sequence[picks[pipe].index];
    end
    inserts = 0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int lane = 0; lane < LanesPerThread; lane++) begin
        if (lane_alloc_i[thread][lane].valid) begin
          int entry;
          entry = int'(lane_alloc_i[thread][lane].tag.index);
          inserts++;
          if (lane_alloc_i[thread][lane].tag.sq) begin
            sq_sequence[entry] = next_sequence;
            sq_live[entry] = 1'b1;
            sq_owner[entry] = thread_t'(thread);
          end else begin
            lq_sequence[entry] = next_sequence;
            lq_live[entry] = 1'b1;
            lq_owner[entry] = thread_t'(thread);
            lq_flight[entry] = 1'b0;
            lq_waiting[entry] = 1'b0;
            lq_picked[entry] = 1'b0;
          end
          next_sequence++;
        end
      end
    end
    if (inserts == NumThreads * LanesPerThread) seen_four_inserts++;
    // A busy answer to the other thread's read starts the quiet time, a cycle late
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (busy_before[1-thread]) begin
        quiet_cycles[thread] = FillQuiet - 1;
      end else if (quiet_cycles[thread] != 0) begin
        quiet_cycles[thread]--;
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (atomic_hold_i && int'(atomic_thread_i) == thread) begin
        hold_budget[thread] = (hold_budget[thread] > FairWindow)
            ? hold_budget[thread] - FairWindow : 0;
      end else if (hold_budget[thread] < HoldBudgetMax) begin
        hold_budget[thread]++;
      end
    end

    // A wait counts once per MSHR, and not at all on the line counted last
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      int thread;
      thread = miss_thread_before[pipe];
      if (!miss_result_before[pipe]) continue;
      if (!mshr_counted[thread][miss_mshr_before[pipe]]) begin
        if (last_line_valid[thread] && last_line[thread] == miss_line_before[pipe]) begin
          seen_same_line++;
        end else begin
          new_of[thread]++;
          last_line[thread] = miss_line_before[pipe];
          last_line_valid[thread] = 1'b1;
        end
      end
      mshr_counted[thread][miss_mshr_before[pipe]] = 1'b1;
    end
    if (fill_before) begin
      for (int thread = 0; thread < NumThreads; thread++) mshr_counted[thread][fill_mshr_before] = 1'b0;
    end
    busy_before = busy_of;
    partner_ready_before = partner_ready_now;
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      miss_result_before[pipe] = miss_of[pipe];
      miss_thread_before[pipe] = lq_thread_i[results[pipe].index];
      miss_mshr_before[pipe] = int'(results[pipe].wake_tag[MshrIdxW-1:0]);
      miss_line_before[pipe] = longint'(results[pipe].pa >> LineOffW);
    end
    fill_before = fill_valid_i;
    fill_mshr_before = int'(fill_mshr_i);
    for (int thread = 0; thread < NumThreads; thread++) begin
      logic picked;
      int score;
      picked = (expected.pipe0_valid && int'(lq_thread_i[expected.pipe0_index]) == thread)
          || (expected.pipe1_valid && int'(lq_thread_i[expected.pipe1_index]) == thread)
          || (atomic_hold_i && int'(atomic_thread_i) == thread);
      // the second half of an owed crossing pick stands for one owed pick, an unowed head
      // retry for one per half
      if (expected.owed[thread] && expected.yielding[thread] && expected.pipe0_split
          && int'(lq_thread_i[expected.pipe0_index]) == thread) begin
        split_debt[thread] = (split_debt[thread] < 3) ? split_debt[thread] + 1 : 3;
      end else if (expected.head_ahead[thread]) begin
        seen_head_ahead++;
        split_debt[thread] = split_debt[thread] + (expected.pipe0_split ? 2 : 1);
        if (split_debt[thread] > 3) split_debt[thread] = 3;
      end else if (!picked && expected.window_over[thread] && split_debt[thread] != 0) begin
        split_debt[thread]--;
      end
      // an unowed head retry ahead of the other thread leaves the count running
      if ((expected.pipe1_valid && int'(lq_thread_i[expected.pipe1_index]) == thread)
          || (expected.pipe0_valid && int'(lq_thread_i[expected.pipe0_index]) == thread
              && !expected.head_ahead[thread])
          || (atomic_hold_i && int'(atomic_thread_i) == thread)
          || (expected.window_over[thread] && !expected.owed[thread])) begin
        idle_cycles[thread] = 0;
      end else if (idle_cycles[thread] < FairWindow - 1) begin
        idle_cycles[thread]++;
      end
      on_misses[thread] = miss_score[thread] > MissWeight
          || (on_misses_before[thread] && miss_waiting_i[thread]);
      if (on_misses[thread] && miss_score[thread] <= MissWeight) seen_miss_clear++;
      score = int'(miss_score[thread]) - int'(first_result_before[thread])
          + new_of[thread] * int'(MissWeight);
      if (score < 0) score = 0;
      if (score > ScoreMax) score = ScoreMax;
      if (new_of[thread] != 0 && miss_score[thread] == 0 && score <= MissWeight) begin
        seen_rare_miss++;
      end
      miss_score[thread] = score;
      first_result_before[thread] = first_of[thread];
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      yield_state[thread] = !strict_copy && on_misses[thread] && !on_misses[1-thread];
    end
    on_misses_before = on_misses;
    cycle_count++;
    for (int thread = 0; thread < NumThreads; thread++) begin
      int bound;
      bound = int'(expected.capped[thread]);
      if (expected.pipe0_valid && int'(lq_thread_i[expected.pipe0_index]) == thread) bound++;
      if (expected.pipe1_valid && int'(lq_thread_i[expected.pipe1_index]) == thread) bound++;
      if (leaves_of[thread] != 0 && bound >= int'(thread_cap(thread))
          && bound - leaves_of[thread] < int'(thread_cap(thread))) begin
        seen_leave_credit++;
      end
      bound = bound - leaves_of[thread];
      bound_at_cap[thread] = bound >= int'(thread_cap(thread));
      bound_one_below[thread] = bound + 1 == int'(thread_cap(thread));
      bound_value[thread] = bound;
      cap_before[thread] = thread_cap(thread);
    end
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (picks[pipe].valid) begin
        lq_flight[picks[pipe].index] = 1'b1;
        lq_picked[picks[pipe].index] = 1'b1;
      end
    end
    if (expected.head_jumped) seen_head_first++;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (head_gap[thread] != 0) head_gap[thread]--;
      for (int pipe = 0; pipe < LoadPipes; pipe++) begin
        if (picks[pipe].valid && int'(picks[pipe].index) == head_entry[thread]) begin
          head_entry[thread] = -1;
          head_gap[thread] = HeadGap;
        end
      end
    end
    strict_copy = config_i.strict;
    head_before = lq_head_retry_i;
    @(negedge clk_i);
    lane_alloc_i = '0;
    fill_valid_i = 1'b0;
  endtask

  task automatic apply_reset();
    rst_ni = 1'b0;
    lane_alloc_i = '0;
    lq_ready_i = '0;
    lq_replay_i = '0;
    lq_pending_i = '0;
    lq_capped_i = '0;
    lq_head_retry_i = '0;
    load_result_i = '0;
    sta_ready_i = '0;
    miss_waiting_i = '0;
    lq_split_i = '0;
    atomic_hold_i = 1'b0;
    repeat (2) @(negedge clk_i);
    rst_ni = 1'b1;
    lq_live = '0;
    sq_live = '0;
    yield_state = '0;
    strict_copy = 1'b0;
    head_before = '0;
    head_entry = '{default: -1};
    head_gap = '{default: 0};
    miss_result_before = '0;
    fill_before = 1'b0;
    fill_mshr_before = 0;
    mshr_counted = '0;
    last_line_valid = '0;
    busy_before = '0;
    partner_ready_before = '0;
    hold_budget = '{default: HoldBudgetMax};
    next_mshr = 0;
    next_mshr_cycle = '1;
    fill_valid_i = 1'b0;
    fill_mshr_i = '0;
    on_misses_before = '0;
    split_debt = '{default: 0};
    ahead_units = '{default: 0};
    for (int thread = 0; thread < NumThreads; thread++) begin
      miss_score[thread] = 0;
      quiet_cycles[thread] = 0;
      last_line[thread] = 0;
      first_result_before[thread] = 0;
      idle_cycles[thread] = 0;
      starve_run[thread] = 0;
      ahead_cycle[thread] = cycle_count - longint'(FairWindow);
    end
    bound_at_cap = '0;
    bound_one_below = '0;
    for (int thread = 0; thread < NumThreads; thread++) cap_before[thread] = ReplayCapDefault;
    lq_flight = '0;
    lq_waiting = '0;
    lq_picked = '0;
    history_valid = '0;
    history_first = '0;
    kill_in_p3 = '0;
    bound_known = 1'b0;
  endtask

  function automatic void set_mode(input logic strict, input int unsigned cap_0,
                                   input int unsigned cap_1);
    config_i = '0;
    config_i.strict = strict;
    config_i.replay_cap_0 = ReplayCapW'(cap_0);
    config_i.replay_cap_1 = ReplayCapW'(cap_1);
  endfunction

  // DIRECTED HELPERS
  function automatic void clear_vectors();
    lq_ready_i = '0;
    lq_head_retry_i = '0;
    lq_replay_i = '0;
    lq_pending_i = '0;
    lq_capped_i = '0;
    load_result_i = '0;
    sta_ready_i = '0;
    miss_waiting_i = '0;
    lq_split_i = '0;
    atomic_hold_i = 1'b0;
  endfunction

  function automatic void allocate(input int unsigned thread, input int unsigned lane,
                                   input logic store, input int unsigned entry);
    lane_alloc_i[thread][lane].valid = 1'b1;
    lane_alloc_i[thread][lane].tag.sq = store;
    lane_alloc_i[thread][lane].tag.index = QueueIdxW'(entry);
    lane_alloc_i[thread][lane].tag.gen = 1'b0;
    if (store) begin
      sq_thread_i[entry] = thread_t'(thread);
    end else begin
      lq_thread_i[entry] = thread_t'(thread);
    end
  endfunction

  // A load that is ready, pending and of the given kind
  function automatic void ready_load(input int unsigned entry, input int unsigned bank,
                                     input logic replay);
    lq_ready_i[entry] = 1'b1;
    lq_pending_i[entry] = 1'b1;
    lq_replay_i[entry] = replay;
    lq_bank_i[entry] = BankW'(bank);
  endfunction

  // Write-backs in P3 of the picks in the history. A directed entry can be picked again
  // while in flight, so the random phase's flight check is left out.
  function automatic void done_results();
    load_result_i = '0;
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (!history_valid[p3_depth()][pipe]) continue;
      load_result_i[pipe].valid = 1'b1;
      load_result_i[pipe].index = lq_idx_t'(history_index[p3_depth()][pipe]);
      load_result_i[pipe].outcome = LoadDone;
    end
  endfunction

  // A miss result on a new MSHR, shared by the pipes of one cycle like a line's leader and
  // follower. The fill of an MSHR half the table away keeps fresh ones free.
  function automatic void new_miss_result(int pipe);
    if (next_mshr_cycle != cycle_count) begin
      next_mshr = (next_mshr + 1) % MshrEntries;
      next_mshr_cycle = cycle_count;
      fill_valid_i = 1'b1;
      fill_mshr_i = mshr_idx_t'((next_mshr + MshrEntries / 2) % MshrEntries);
      next_line++;
    end
    load_result_i[pipe].pa = pa_t'(next_line << LineOffW);
    load_result_i[pipe].outcome = LoadWait;
    load_result_i[pipe].reason = WaitMiss;
    load_result_i[pipe].wake_seen = 1'b1;
    load_result_i[pipe].wake_tag = QueueIdxW'(next_mshr);
  endfunction

  // Miss results in P3 for the picks in the history
  function automatic void miss_results();
    done_results();
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (!load_result_i[pipe].valid) continue;
      new_miss_result(pipe);
    end
  endfunction

  // Steps with miss results until the yield bits read the given value
  task automatic step_until_yield(input logic [NumThreads-1:0] yield, input logic misses,
                                  input int unsigned limit, input string name);
    int unsigned cycles;
    cycles = 0;
    #1;
    while (fair_yield_o != yield && cycles < limit) begin
      if (misses) miss_results();
      else done_results();
      step();
      cycles++;
      #1;
    end
    load_result_i = '0;
    check(fair_yield_o == yield, $sformatf("%s: yield bits %b after %0d cycles, %b expected",
                                           name, fair_yield_o, cycles, yield));
  endtask

  function automatic void expect_picks(input logic pipe0_valid, input int unsigned pipe0_index,
                                       input logic pipe1_valid, input int unsigned pipe1_index,
                                       input string name);
    check(load_pick_o[0].valid == pipe0_valid
          && (!pipe0_valid || load_pick_o[0].index == lq_idx_t'(pipe0_index)),
          $sformatf("%s: pipe 0 %0d/%0d, expected %0d/%0d", name, load_pick_o[0].valid,
                    load_pick_o[0].index, pipe0_valid, pipe0_index));
    check(load_pick_o[1].valid == pipe1_valid
          && (!pipe1_valid || load_pick_o[1].index == lq_idx_t'(pipe1_index)),
          $sformatf("%s: pipe 1 %0d/%0d, expected %0d/%0d", name, load_pick_o[1].valid,
                    load_pick_o[1].index, pipe1_valid, pipe1_index));
  endfunction

  // Hand-written expectations, checked against the design before the model runs
  task automatic directed_step(input logic pipe0_valid, input int unsigned pipe0_index,
                               input logic pipe1_valid, input int unsigned pipe1_index,
                               input string name);
    #1;
    expect_picks(pipe0_valid, pipe0_index, pipe1_valid, pipe1_index, name);
    step();
  endtask

  // A cycle without ready loads, after which the cap state follows the count again
  task automatic idle_step(input string name);
    lq_vec_t ready;
    ready = lq_ready_i;
    lq_ready_i = '0;
    directed_step(1'b0, 0, 1'b0, 0, name);
    lq_ready_i = ready;
  endtask

  // A mode change with nothing ready and the pipes empty, as the block allows it
  task automatic directed_mode(input logic strict, input string name);
    lq_vec_t lq_ready;
    sq_vec_t sta_ready;
    lq_ready = lq_ready_i;
    sta_ready = sta_ready_i;
    lq_ready_i = '0;
    sta_ready_i = '0;
    for (int unsigned cycle = 0; cycle < PickDepth; cycle++) begin
      directed_step(1'b0, 0, 1'b0, 0, name);
    end
    config_i.strict = strict;
    directed_step(1'b0, 0, 1'b0, 0, name);
    lq_ready_i = lq_ready;
    sta_ready_i = sta_ready;
  endtask

  // Shared mode, caps of 16, and two loads of each thread allocated in one cycle
  task automatic four_loads();
    apply_reset();
    set_mode(1'b0, 16, 16);
    clear_vectors();
    slot_thread_i = '0;
    allocate(0, 0, 1'b0, 0);
    allocate(0, 1, 1'b0, 1);
    allocate(1, 0, 1'b0, 32);
    allocate(1, 1, 1'b0, 33);
    directed_step(1'b0, 0, 1'b0, 0, "allocate");
  endtask

  // Thread 0's loads on banks 0 and 1, thread 1's on banks 2 and 3
  function automatic void ready_four(input logic replay_0, input logic replay_1);
    ready_load(0, 0, replay_0);
    ready_load(1, 1, replay_0);
    ready_load(32, 2, replay_1);
    ready_load(33, 3, replay_1);
  endfunction

  // DIRECTED CASES
  task automatic directed_age_and_banks();
    apply_reset();
    set_mode(1'b0, 8, 8);
    clear_vectors();
    slot_thread_i = '0;
    // four loads in one cycle, then one more
    allocate(0, 0, 1'b0, 10);
    allocate(0, 1, 1'b0, 3);
    allocate(1, 0, 1'b0, 60);
    allocate(1, 1, 1'b0, 7);
    directed_step(1'b0, 0, 1'b0, 0, "allocate four");
    allocate(0, 0, 1'b0, 5);
    directed_step(1'b0, 0, 1'b0, 0, "allocate one");
    check(lq_older_o[10][3] && lq_older_o[3][60] && lq_older_o[60][7] && lq_older_o[7][5]
          && !lq_older_o[5][10] && !lq_older_o[7][3], "order of five loads");

    // all on one bank: one pick
    for (int entry = 0; entry < lq_size; entry++) if (lq_live[entry]) ready_load(entry, 0, 1'b0);
    directed_step(1'b1, 10, 1'b0, 0, "one bank");

    // banks 0 0 1 2 1: pipe 1 gets the oldest off bank 0
    lq_bank_i[60] = 1;
    lq_bank_i[7] = 2;
    lq_bank_i[5] = 1;
    directed_step(1'b1, 10, 1'b1, 60, "other bank");

    // the oldest leaves: the bank winner of bank 0 moves on
    lq_ready_i[10] = 1'b0;
    lq_pending_i[10] = 1'b0;
    directed_step(1'b1, 3, 1'b1, 60, "next oldest");

    // entry 10 comes back as the youngest load
    lq_live[10] = 1'b0;
    allocate(1, 0, 1'b0, 10);
    directed_step(1'b1, 3, 1'b1, 60, "reallocate");
    ready_load(10, 3, 1'b0);
    lq_ready_i[3] = 1'b0;
    lq_ready_i[60] = 1'b0;
    directed_step(1'b1, 7, 1'b1, 5, "reallocated is youngest");
    check(lq_older_o[5][10] && !lq_older_o[10][3], "reallocated entry is youngest");
  endtask

  task automatic directed_cap();
    apply_reset();
    set_mode(1'b0, 3, 8);
    clear_vectors();
    slot_thread_i = '0;
    // thread 0 loads 20..25 in order, thread 1 load 40 after them
    for (int entry = 20; entry < 26; entry += 2) begin
      allocate(0, 0, 1'b0, entry);
      allocate(0, 1, 1'b0, entry + 1);
      directed_step(1'b0, 0, 1'b0, 0, "allocate");
    end
    allocate(1, 0, 1'b0, 40);
    directed_step(1'b0, 0, 1'b0, 0, "allocate");

    // 20 waits for its base, 21 and 22 are capped: thread 0 is one below a cap of 3
    // once the registered cap state has seen the count
    lq_pending_i[20] = 1'b1;
    lq_pending_i[21] = 1'b1;
    lq_capped_i[21] = 1'b1;
    lq_pending_i[22] = 1'b1;
    lq_capped_i[22] = 1'b1;
    directed_step(1'b0, 0, 1'b0, 0, "count reaches the cap state");
    ready_load(23, 0, 1'b0);
    ready_load(24, 1, 1'b0);
    ready_load(25, 2, 1'b1);
    directed_step(1'b1, 23, 1'b1, 25, "one below cap: replay on pipe 1");

    // two picks on a count of 2 bound the next count at 4, so the next cycle is at the cap
    lq_replay_i[25] = 1'b0;
    directed_step(1'b0, 0, 1'b0, 0, "bound at cap after two picks");
    directed_step(1'b1, 23, 1'b0, 0, "one below cap: one first-time pick");
    directed_step(1'b0, 0, 1'b0, 0, "bound at cap after one pick");
    ready_load(40, 3, 1'b0);
    directed_step(1'b1, 23, 1'b1, 40, "one below cap: other thread on pipe 1");

    // at the cap only the replay and the oldest pending load go
    lq_capped_i[20] = 1'b1;
    lq_ready_i[40] = 1'b0;
    directed_step(1'b0, 0, 1'b0, 0, "at cap: nothing");
    lq_replay_i[24] = 1'b1;
    directed_step(1'b1, 24, 1'b0, 0, "at cap: replay");
    lq_capped_i[20] = 1'b0;
    lq_capped_i[23] = 1'b1;
    lq_ready_i[23] = 1'b0;
    ready_load(20, 1, 1'b0);
    directed_step(1'b1, 20, 1'b0, 0, "at cap: oldest pending, replay on its bank");
    lq_bank_i[24] = 5;
    directed_step(1'b1, 20, 1'b1, 24, "at cap: oldest pending and replay");

    // a new cap holds the thread at its cap for one cycle
    lq_ready_i[20] = 1'b0;
    lq_replay_i[24] = 1'b0;
    lq_ready_i[25] = 1'b1;
    config_i.replay_cap_0 = 8;
    directed_step(1'b0, 0, 1'b0, 0, "new cap: held for a cycle");
    directed_step(1'b1, 24, 1'b1, 25, "new cap: two first-time picks");
    config_i.replay_cap_0 = 4;
    directed_step(1'b0, 0, 1'b0, 0, "lower cap: held for a cycle");
    directed_step(1'b1, 24, 1'b0, 0, "lower cap: one below");
    lq_capped_i[24] = 1'b1;
    lq_ready_i[24] = 1'b0;
    directed_step(1'b0, 0, 1'b0, 0, "lower cap: at cap");
  endtask

  task automatic directed_second_winner();
    apply_reset();
    set_mode(1'b0, 2, 8);
    clear_vectors();
    slot_thread_i = '0;
    // thread 0: 1 capped, 2 first-time. thread 1: 50 and 51.
    allocate(0, 0, 1'b0, 1);
    allocate(0, 1, 1'b0, 2);
    allocate(1, 0, 1'b0, 50);
    allocate(1, 1, 1'b0, 51);
    directed_step(1'b0, 0, 1'b0, 0, "allocate");
    lq_pending_i[1] = 1'b1;
    lq_capped_i[1] = 1'b1;
    directed_step(1'b0, 0, 1'b0, 0, "count reaches the cap state");
    ready_load(2, 3, 1'b0);
    ready_load(50, 3, 1'b0);
    ready_load(51, 5, 1'b0);
    // 2 is on pipe 0 only, and the oldest pipe 1 candidate shares its bank
    directed_step(1'b1, 2, 1'b1, 51, "skip the winner on pipe 0's bank");
    idle_step("bound back to the count");
    lq_bank_i[50] = 4;
    directed_step(1'b1, 2, 1'b1, 50, "oldest pipe 1 winner");
    idle_step("bound back to the count");
    lq_bank_i[50] = 5;
    lq_bank_i[51] = 3;
    directed_step(1'b1, 2, 1'b1, 50, "older winner on another bank");
  endtask

  task automatic directed_fair_share();
    four_loads();
    allocate(1, 0, 1'b0, 34);
    directed_step(1'b0, 0, 1'b0, 0, "allocate");
    ready_four(1'b1, 1'b0);
    ready_load(34, 4, 1'b0);
    directed_step(1'b1, 0, 1'b1, 1, "no misses: age order");

    // thread 0's misses put it behind thread 1, and it is owed a pick every 16th cycle
    step_until_yield(2'b01, 1'b1, 12, "two miss results");
    for (int unsigned cycle = 1; cycle < FairWindow; cycle++) begin
      directed_step(1'b1, 32, 1'b1, 33, "on misses: behind thread 1");
    end
    directed_step(1'b1, 0, 1'b1, 32, "owed pick on pipe 0");
    directed_step(1'b1, 32, 1'b1, 33, "behind again after the owed pick");
    lq_ready_i[0] = 1'b0;
    lq_ready_i[1] = 1'b0;
    for (int unsigned cycle = 2; cycle < FairWindow; cycle++) begin
      directed_step(1'b1, 32, 1'b1, 33, "on misses, nothing ready");
    end
    lq_ready_i[0] = 1'b1;
    lq_ready_i[1] = 1'b1;
    lq_ready_i[32] = 1'b0;
    lq_ready_i[33] = 1'b0;
    lq_ready_i[34] = 1'b0;
    directed_step(1'b1, 0, 1'b1, 1, "owed, other thread idle: both pipes");
    lq_ready_i[32] = 1'b1;
    directed_step(1'b1, 32, 1'b1, 0, "left-over pipe 1 slot");
    lq_ready_i[32] = 1'b0;
    directed_step(1'b1, 0, 1'b1, 1, "other thread idle: both pipes");

    // miss_waiting_i keeps the thread on misses whatever its score
    miss_waiting_i[0] = 1'b1;
    lq_replay_i[0] = 1'b0;
    lq_replay_i[1] = 1'b0;
    for (int unsigned cycle = 0; cycle < 2 * ScoreMax / LoadPipes; cycle++) begin
      done_results();
      step();
    end
    #1;
    check(fair_yield_o == 2'b01, "miss_waiting_i: still on misses after 256 clean results");
    miss_waiting_i[0] = 1'b0;
    load_result_i = '0;
    directed_step(1'b1, 0, 1'b1, 1, "other thread idle: both pipes");
    lq_ready_i[32] = 1'b1;
    lq_ready_i[33] = 1'b1;
    directed_step(1'b1, 0, 1'b1, 1, "score low, miss_waiting_i low: age order from now");
    #1;
    check(fair_yield_o == 2'b00, "score low: yield bit clear");
    directed_step(1'b1, 0, 1'b1, 1, "age order");

    // both on misses: age order throughout
    step_until_yield(2'b01, 1'b1, 12, "thread 0 misses again");
    lq_ready_i[0] = 1'b0;
    lq_ready_i[1] = 1'b0;
    step_until_yield(2'b00, 1'b1, 12, "thread 1 misses too");
    lq_ready_i[0] = 1'b1;
    lq_ready_i[1] = 1'b1;
    directed_step(1'b1, 0, 1'b1, 1, "both on misses: age order");
    directed_step(1'b1, 0, 1'b1, 1, "both on misses: age order");
  endtask

  task automatic directed_fair_share_thread1();
    apply_reset();
    set_mode(1'b0, 16, 16);
    clear_vectors();
    slot_thread_i = '0;
    allocate(1, 0, 1'b0, 32);
    allocate(1, 1, 1'b0, 33);
    directed_step(1'b0, 0, 1'b0, 0, "allocate");
    allocate(0, 0, 1'b0, 2);
    allocate(0, 1, 1'b0, 3);
    directed_step(1'b0, 0, 1'b0, 0, "allocate");
    ready_load(32, 2, 1'b1);
    ready_load(33, 3, 1'b1);
    ready_load(2, 5, 1'b0);
    ready_load(3, 6, 1'b0);
    directed_step(1'b1, 32, 1'b1, 33, "age order");
    step_until_yield(2'b10, 1'b1, 12, "thread 1 misses");

    for (int unsigned cycle = 1; cycle < FairWindow; cycle++) begin
      directed_step(1'b1, 2, 1'b1, 3, "thread 1 on misses: behind younger loads of thread 0");
    end
    directed_step(1'b1, 32, 1'b1, 2, "thread 1 owed pick on pipe 0");

    // an owed thread keeps both pipes in its strict slot
    for (int unsigned cycle = 1; cycle < FairWindow; cycle++) begin
      directed_step(1'b1, 2, 1'b1, 3, "thread 1 behind until owed");
    end
    directed_mode(1'b1, "mode change");
    slot_thread_i = 1'b1;
    directed_step(1'b1, 32, 1'b1, 33, "strict slot: age order on both pipes");
    slot_thread_i = 1'b0;
    directed_step(1'b1, 2, 1'b1, 3, "strict slot of the other thread");
  endtask

  // An owed crossing pick counts as two, so the next owed pick comes 2 * FairWindow later
  task automatic directed_split_owed();
    four_loads();
    ready_four(1'b1, 1'b1);
    directed_step(1'b1, 0, 1'b1, 1, "age order");
    step_until_yield(2'b01, 1'b1, 12, "thread 0 misses");
    lq_split_i[0] = 1'b1;
    for (int unsigned cycle = 1; cycle < FairWindow; cycle++) begin
      directed_step(1'b1, 32, 1'b1, 33, "behind thread 1");
    end
    #1;
    check(load_split_o, "owed crossing pick: load_split_o");
    directed_step(1'b1, 0, 1'b0, 0, "owed crossing pick takes both pipes");
    for (int unsigned cycle = 1; cycle < 2 * FairWindow; cycle++) begin
      directed_step(1'b1, 32, 1'b1, 33, "crossing pick counted twice: behind thread 1");
    end
    directed_step(1'b1, 0, 1'b0, 0, "next owed pick");
    lq_split_i[0] = 1'b0;
    for (int unsigned cycle = 1; cycle < 2 * FairWindow; cycle++) begin
      directed_step(1'b1, 32, 1'b1, 33, "behind thread 1");
    end
    directed_step(1'b1, 0, 1'b1, 32, "owed plain pick");
    for (int unsigned cycle = 1; cycle < FairWindow; cycle++) begin
      directed_step(1'b1, 32, 1'b1, 33, "behind thread 1");
    end
    directed_step(1'b1, 0, 1'b1, 32, "owed plain pick one window later");
  endtask

  // The atomic's held cycle: nothing on pipe 0, pipe 1 off the atomic's bank, and a pick
  // of the atomic's thread for the fair share
  // A busy answer to a read of thread 1 keeps thread 0, on misses, to its owed picks, also
  // with pipe 1 left free by thread 1
  task automatic directed_fill_quiet();
    int unsigned quiet_seen;
    four_loads();
    ready_four(1'b1, 1'b1);
    directed_step(1'b1, 0, 1'b1, 1, "age order");
    step_until_yield(2'b01, 1'b1, 12, "thread 0 misses");
    lq_ready_i[32] = 1'b0;
    quiet_seen = seen_quiet_block;
    for (int unsigned cycle = 0; cycle < 8; cycle++) begin
      done_results();
      for (int pipe = 0; pipe < LoadPipes; pipe++) begin
        if (load_result_i[pipe].valid && lq_thread_i[load_result_i[pipe].index]) begin
          load_result_i[pipe].outcome = LoadWait;
          load_result_i[pipe].reason = WaitBusy;
        end
      end
      step();
    end
    load_result_i = '0;
    check(seen_quiet_block > quiet_seen, "busy answers to thread 1: thread 0 never held to owed picks");
  endtask

  // A held head load of the thread on misses goes ahead on pipe 0 a cycle after the LQ
  // marks it and stands for the next owed pick. The count keeps running from the last pick,
  // so the owed pick after it comes 2 * FairWindow cycles after that pick.
  task automatic directed_head_retry();
    four_loads();
    ready_four(1'b1, 1'b1);
    directed_step(1'b1, 0, 1'b1, 1, "age order");
    step_until_yield(2'b01, 1'b1, 12, "thread 0 misses");
    for (int unsigned cycle = 0; cycle < 3; cycle++) begin
      directed_step(1'b1, 32, 1'b1, 33, "behind thread 1");
    end
    lq_head_retry_i[1] = 1'b1;
    directed_step(1'b1, 32, 1'b1, 33, "head marked, not yet seen");
    directed_step(1'b1, 1, 1'b1, 32, "head retry ahead on pipe 0");
    lq_head_retry_i[1] = 1'b0;
    lq_ready_i[1] = 1'b0;
    directed_step(1'b1, 32, 1'b1, 33, "head picked, its mark a cycle stale");
    lq_ready_i[1] = 1'b1;
    for (int unsigned cycle = 7; cycle < 2 * FairWindow; cycle++) begin
      directed_step(1'b1, 32, 1'b1, 33, "the head retry stood for the owed pick");
    end
    directed_step(1'b1, 0, 1'b1, 32, "owed pick two windows after the last counted pick");
  endtask

  task automatic directed_atomic_hold();
    four_loads();
    ready_four(1'b1, 1'b1);
    atomic_hold_i = 1'b1;
    atomic_thread_i = 1'b1;
    atomic_bank_i = 0;
    directed_step(1'b0, 0, 1'b1, 1, "held: pipe 1 skips the atomic's bank");
    atomic_bank_i = 3;
    directed_step(1'b0, 0, 1'b1, 0, "held: oldest on pipe 1");
    lq_split_i[0] = 1'b1;
    directed_step(1'b0, 0, 1'b1, 1, "held: no crossing load on pipe 1");
    lq_split_i[0] = 1'b0;
    atomic_hold_i = 1'b0;
    directed_step(1'b1, 0, 1'b1, 1, "released: age order");
    step_until_yield(2'b01, 1'b1, 12, "thread 0 misses");
    for (int unsigned cycle = 1; cycle < FairWindow; cycle++) begin
      directed_step(1'b1, 32, 1'b1, 33, "behind thread 1");
    end
    atomic_hold_i = 1'b1;
    atomic_thread_i = 1'b0;
    atomic_bank_i = 2;
    directed_step(1'b0, 0, 1'b1, 33, "thread 0's held cycle stands for its owed pick");
    atomic_hold_i = 1'b0;
    for (int unsigned cycle = 1; cycle < FairWindow; cycle++) begin
      directed_step(1'b1, 32, 1'b1, 33, "behind thread 1 after the held cycle");
    end
    directed_step(1'b1, 0, 1'b1, 32, "owed pick one window after the held cycle");
    for (int unsigned cycle = 1; cycle < FairWindow; cycle++) begin
      directed_step(1'b1, 32, 1'b1, 33, "behind thread 1");
    end
    atomic_hold_i = 1'b1;
    atomic_thread_i = 1'b1;
    atomic_bank_i = 1;
    directed_step(1'b0, 0, 1'b1, 32, "thread 1's held cycle: owed pick put off");
    atomic_hold_i = 1'b0;
    directed_step(1'b1, 0, 1'b1, 32, "owed pick in the next cycle");
  endtask

  // Thread 1's atomics hold every ten cycles, which keeps its own budget below full. Thread
  // 0's atomic on a bank with a ready load of thread 1 must still arm, and only thread 0's
  // own held cycle takes its arm away for a window.
  task automatic directed_budget_per_thread();
    apply_reset();
    set_mode(1'b0, 16, 16);
    clear_vectors();
    slot_thread_i = '0;
    atomic_request_bank_i[0] = 5;
    atomic_request_bank_i[1] = 2;
    allocate(1, 0, 1'b0, 32);
    directed_step(1'b0, 0, 1'b0, 0, "allocate");
    ready_load(32, 5, 1'b1);

    for (int unsigned round = 0; round < 6; round++) begin
      atomic_hold_i = 1'b1;
      atomic_thread_i = 1'b1;
      atomic_bank_i = 2;
      #1;
      check(atomic_arm_ok_o == 2'b11, $sformatf(
            "thread 1 held, round %0d: arms %b, expected 11", round, atomic_arm_ok_o));
      directed_step(1'b0, 0, 1'b1, 32, "thread 1 held: its load on pipe 1");
      atomic_hold_i = 1'b0;
      for (int unsigned cycle = 1; cycle < 10; cycle++) begin
        #1;
        check(atomic_arm_ok_o[0], $sformatf(
              "between thread 1's holds, round %0d: thread 0 not armed", round));
        directed_step(1'b1, 32, 1'b0, 0, "thread 1 on pipe 0");
      end
    end

    atomic_hold_i = 1'b1;
    atomic_thread_i = 1'b0;
    atomic_bank_i = 5;
    directed_step(1'b0, 0, 1'b0, 0, "thread 0 held on the bank of thread 1's load");
    atomic_hold_i = 1'b0;
    for (int unsigned cycle = 0; cycle < FairWindow; cycle++) begin
      #1;
      check(atomic_arm_ok_o == 2'b10, $sformatf(
            "%0d cycles after thread 0's hold: arms %b, expected 10", cycle, atomic_arm_ok_o));
      directed_step(1'b1, 32, 1'b0, 0, "thread 1 on pipe 0");
    end
    #1;
    check(atomic_arm_ok_o == 2'b11, $sformatf(
          "thread 0's budget full again: arms %b, expected 11", atomic_arm_ok_o));
    directed_step(1'b1, 32, 1'b0, 0, "thread 1 on pipe 0");
    atomic_request_bank_i = '0;
  endtask

  // A miss once in 128 clean results never puts a thread on misses, two misses close
  // together do, and 128 clean results take it off again
  task automatic directed_miss_score();
    four_loads();
    ready_four(1'b0, 1'b0);
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned cycle = 0; cycle <= MissWeight / LoadPipes; cycle++) begin
        done_results();
        if (cycle == 0 && round != 0) new_miss_result(0);
        directed_step(1'b1, 0, 1'b1, 1, "rare misses: age order");
        check(fair_yield_o == 2'b00, "one miss in 128 clean results: not on misses");
      end
    end

    // written-back replays do not count
    step_until_yield(2'b01, 1'b1, 12, "two misses");
    lq_replay_i[0] = 1'b1;
    lq_replay_i[1] = 1'b1;
    lq_ready_i[32] = 1'b0;
    lq_ready_i[33] = 1'b0;
    for (int unsigned cycle = 0; cycle < ScoreMax; cycle++) begin
      done_results();
      directed_step(1'b1, 0, 1'b1, 1, "replays, thread 1 idle: both pipes");
    end
    #1;
    check(fair_yield_o == 2'b01, "replays written back: still on misses");

    // first-time results take the score down by one each
    lq_replay_i[0] = 1'b0;
    lq_replay_i[1] = 1'b0;
    for (int unsigned cycle = 0; cycle < MissWeight / LoadPipes - 8; cycle++) begin
      done_results();
      directed_step(1'b1, 0, 1'b1, 1, "clean results");
    end
    #1;
    check(fair_yield_o == 2'b01, "about 110 clean results: still on misses");
    step_until_yield(2'b00, 1'b0, 16, "about 128 clean results");
  endtask

  // A line's miss counts once however many loads join it, so a stream with one new miss in
  // 128 first-time loads stays off misses. One in 126 goes on within a few lines.
  task automatic directed_miss_joiners();
    logic went_on;
    four_loads();
    ready_four(1'b0, 1'b0);
    for (int unsigned cycle = 0; cycle < 4; cycle++) begin
      done_results();
      directed_step(1'b1, 0, 1'b1, 1, "hits: age order");
    end
    for (int unsigned line = 0; line < 24; line++) begin
      for (int unsigned cycle = 0; cycle < MissWeight / LoadPipes; cycle++) begin
        done_results();
        if (cycle == 0) begin
          new_miss_result(0);
          new_miss_result(1);
        end else if (cycle < 4) begin
          for (int pipe = 0; pipe < LoadPipes; pipe++) begin
            load_result_i[pipe].outcome = LoadWait;
            load_result_i[pipe].reason = WaitMiss;
            load_result_i[pipe].wake_seen = 1'b1;
            load_result_i[pipe].wake_tag = QueueIdxW'(next_mshr);
          end
        end
        directed_step(1'b1, 0, 1'b1, 1, "joined misses: age order");
        check(fair_yield_o == 2'b00, $sformatf("line %0d, one new miss in 128 loads: not on misses", line));
      end
    end
    went_on = 1'b0;
    for (int unsigned line = 0; line < 8 && !went_on; line++) begin
      for (int unsigned cycle = 0; cycle < MissWeight / LoadPipes - 1; cycle++) begin
        done_results();
        if (cycle == 0) new_miss_result(0);
        step();
        if (fair_yield_o == 2'b01) went_on = 1'b1;
      end
    end
    check(went_on, "one new miss in 126 loads: on misses");
    load_result_i = '0;
  endtask

  task automatic directed_strict();
    apply_reset();
    set_mode(1'b1, 8, 8);
    clear_vectors();
    slot_thread_i = '0;
    allocate(1, 0, 1'b0, 40);
    allocate(1, 1, 1'b1, 30);
    directed_step(1'b0, 0, 1'b0, 0, "allocate");
    allocate(0, 0, 1'b0, 4);
    allocate(0, 1, 1'b1, 2);
    directed_step(1'b0, 0, 1'b0, 0, "allocate");
    allocate(0, 0, 1'b1, 3);
    directed_step(1'b0, 0, 1'b0, 0, "allocate");
    ready_load(40, 0, 1'b0);
    ready_load(4, 1, 1'b0);
    sta_ready_i[30] = 1'b1;
    sta_ready_i[2] = 1'b1;
    sta_ready_i[3] = 1'b1;
    slot_thread_i = 1'b0;
    directed_step(1'b1, 4, 1'b0, 0, "slot 0");
    check(sta_pick_o.valid && sta_pick_o.index == 2, "slot 0 store pick");
    slot_thread_i = 1'b1;
    directed_step(1'b1, 40, 1'b0, 0, "slot 1");
    check(sta_pick_o.valid && sta_pick_o.index == 30, "slot 1 store pick");
    directed_mode(1'b0, "mode change");
    directed_step(1'b1, 40, 1'b1, 4, "shared");
    check(sta_pick_o.valid && sta_pick_o.index == 30, "shared store pick");
    sta_ready_i[30] = 1'b0;
    #1;
    check(sta_pick_o.valid && sta_pick_o.index == 2, "next store pick");
    step();
  endtask

  // RANDOM CYCLES
  int unsigned alloc_percent;
  int unsigned free_per_mille;
  int unsigned ready_percent;
  int unsigned leave_percent;
  int unsigned wait_percent;
  int unsigned kill_percent;
  int unsigned bank_range;
  logic [NumThreads-1:0] miss_threads;  // threads that may raise miss_waiting_i
  int unsigned split_percent;
  int unsigned hold_percent;
  int unsigned head_percent;

  function automatic int free_entry(input logic store, input logic [63:0] taken);
    int unsigned entries;
    int unsigned start;
    entries = store ? sq_size : lq_size;
    start = $urandom_range(entries - 1);
    for (int unsigned offset = 0; offset < entries; offset++) begin
      int unsigned entry;
      entry = (start + offset) % entries;
      if (taken[entry]) continue;
      if (store ? !sq_live[entry] : !lq_live[entry]) return int'(entry);
    end
    return -1;
  endfunction

  // History index of the op in P3. Strict mode holds the TLB answer a cycle before the
  // cache read, so P3 is four cycles after the pick instead of three.
  function automatic int unsigned p3_depth();
    return config_i.strict ? PickDepth - 1 : PickDepth - 2;
  endfunction

  // P3 results for the picks of three (strict mode four) cycles before. An op whose entry
  // was freed since its pick was killed on the way and has no result.
  function automatic void drive_results(input int unsigned wait_chance,
                                        input int unsigned kill_chance);
    int unsigned depth;
    depth = p3_depth();
    load_result_i = '0;
    kill_in_p3 = '0;
    fill_valid_i = $urandom_range(3) == 0;
    fill_mshr_i = mshr_idx_t'($urandom_range(MshrEntries - 1));
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      int entry;
      if (!history_valid[depth][pipe]) continue;
      entry = int'(history_index[depth][pipe]);
      if (!lq_live[entry] || lq_sequence[entry] != history_sequence[depth][pipe]) begin
        seen_stale_p3++;
        continue;
      end
      check(lq_flight[entry], $sformatf("P3 entry %0d not in flight", entry));
      if ($urandom_range(99) < kill_chance) begin
        kill_in_p3[pipe] = 1'b1;
        seen_p3_kill++;
        continue;
      end
      load_result_i[pipe].valid = 1'b1;
      load_result_i[pipe].index = lq_idx_t'(entry);
      if ($urandom_range(99) < wait_chance) begin
        load_result_i[pipe].outcome = LoadWait;
        case ($urandom_range(4))
          0: load_result_i[pipe].reason = WaitNoMshr;
          1: load_result_i[pipe].reason = WaitTlb;
          2: load_result_i[pipe].reason = WaitBusy;
          default: load_result_i[pipe].reason = WaitMiss;
        endcase
        load_result_i[pipe].wake_seen = $urandom_range(3) == 0;
        load_result_i[pipe].wake_tag = QueueIdxW'($urandom_range(MshrEntries - 1));
        load_result_i[pipe].pa = pa_t'(longint'($urandom_range(7)) << LineOffW);
        if (load_result_i[pipe].wake_seen) seen_wait_woken++;
        else seen_wait_result++;
      end else begin
        load_result_i[pipe].outcome = LoadDone;
      end
    end
  endfunction

  function automatic void random_inputs();
    logic [63:0] lq_taken;
    logic [63:0] sq_taken;

    // frees, which stand for flushes and commits, and wake-ups
    for (int entry = 0; entry < lq_size; entry++) begin
      if (lq_live[entry] && $urandom_range(999) < free_per_mille) begin
        lq_live[entry] = 1'b0;
        lq_flight[entry] = 1'b0;
        lq_waiting[entry] = 1'b0;
      end
      if (lq_waiting[entry] && $urandom_range(99) < leave_percent) lq_waiting[entry] = 1'b0;
    end
    for (int entry = 0; entry < sq_size; entry++) begin
      if (sq_live[entry] && $urandom_range(999) < free_per_mille) sq_live[entry] = 1'b0;
    end

    drive_results(wait_percent, kill_percent);

    // allocations in lane order
    lane_alloc_i = '0;
    lq_taken = '0;
    sq_taken = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int lane = 0; lane < LanesPerThread; lane++) begin
        logic store;
        int entry;
        if (lane != 0 && !lane_alloc_i[thread][0].valid) continue;
        if ($urandom_range(99) >= alloc_percent) continue;
        store = $urandom_range(2) == 0;
        entry = free_entry(store, store ? sq_taken : lq_taken);
        if (entry < 0) continue;
        if (store) sq_taken[entry] = 1'b1;
        else lq_taken[entry] = 1'b1;
        lane_alloc_i[thread][lane].valid = 1'b1;
        lane_alloc_i[thread][lane].tag.sq = store;
        lane_alloc_i[thread][lane].tag.index = QueueIdxW'(entry);
        lane_alloc_i[thread][lane].tag.gen = 1'($urandom_range(1));
        if (!store) lq_entry_bank[entry] = BankW'($urandom_range(bank_range - 1));
      end
    end

    // Load vectors: only live entries are ready, pending, capped or replays. An entry is
    // capped only after a pick, as in the LQ, which the registered cap state relies on.
    for (int entry = 0; entry < lq_size; entry++) begin
      lq_thread_i[entry] = lq_live[entry] ? lq_owner[entry] : 1'($urandom_range(1));
      lq_bank_i[entry] = lq_live[entry] ? lq_entry_bank[entry] : BankW'($urandom_range(7));
      lq_ready_i[entry] = 1'b0;
      lq_replay_i[entry] = 1'b0;
      lq_capped_i[entry] = 1'b0;
      lq_pending_i[entry] = 1'b0;
      if (lq_live[entry]) begin
        if (lq_flight[entry] || lq_waiting[entry]) begin
          lq_capped_i[entry] = 1'b1;
          lq_pending_i[entry] = 1'b1;
        end else if ($urandom_range(99) < ready_percent) begin
          lq_ready_i[entry] = 1'b1;
          lq_replay_i[entry] = lq_picked[entry];
          lq_pending_i[entry] = 1'b1;
        end else begin
          lq_pending_i[entry] = $urandom_range(1) == 0;
        end
      end
      if ($urandom_range(99) < 5) lq_entry_bank[entry] = BankW'($urandom_range(bank_range - 1));
    end

    for (int entry = 0; entry < sq_size; entry++) begin
      sq_thread_i[entry] = sq_live[entry] ? sq_owner[entry] : 1'($urandom_range(1));
      sta_ready_i[entry] = sq_live[entry] && ($urandom_range(99) < ready_percent);
    end

    if ($urandom_range(9) == 0) miss_waiting_i = 2'($urandom_range(3)) & miss_threads;
    for (int entry = 0; entry < lq_size; entry++) begin
      lq_split_i[entry] = lq_ready_i[entry] && $urandom_range(99) < split_percent;
    end
    atomic_hold_i = $urandom_range(99) < hold_percent;
    atomic_thread_i = 1'($urandom_range(1));

    // held head loads, one per thread, each kept until its pick
    lq_head_retry_i = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (head_entry[thread] >= 0 && !lq_live[head_entry[thread]]) head_entry[thread] = -1;
      if (head_entry[thread] < 0 && head_gap[thread] == 0 && $urandom_range(99) < head_percent) begin
        int start;
        start = $urandom_range(lq_size - 1);
        for (int offset = 0; offset < lq_size; offset++) begin
          int entry;
          entry = (start + offset) % lq_size;
          if (lq_live[entry] && lq_picked[entry] && !lq_flight[entry]
              && int'(lq_owner[entry]) == thread) begin
            head_entry[thread] = entry;
            break;
          end
        end
      end
      if (head_entry[thread] >= 0) lq_head_retry_i[head_entry[thread]] = 1'b1;
    end
    atomic_bank_i = BankW'($urandom_range(bank_range - 1));
    for (int thread = 0; thread < NumThreads; thread++) begin
      atomic_request_bank_i[thread] = BankW'($urandom_range(bank_range - 1));
    end
    slot_thread_i = ~slot_thread_i;
  endfunction

  // The block changes mode only with both threads quiet, so the pipes are empty across a
  // switch. Picks stop until every op in flight has had its P3 cycle.
  task automatic drain_pipes();
    int unsigned saved_ready;
    saved_ready = ready_percent;
    ready_percent = 0;
    for (int unsigned cycle = 0; cycle < PickDepth; cycle++) begin
      random_inputs();
      step();
    end
    ready_percent = saved_ready;
  endtask

  task automatic random_phase(input int unsigned cycles);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % 500 == 0) begin
        drain_pipes();
        set_mode($urandom_range(3) == 0, $urandom_range(1, 10), $urandom_range(1, 10));
        drain_pipes();
        alloc_percent = $urandom_range(20, 90);
        free_per_mille = $urandom_range(5, 120);
        ready_percent = $urandom_range(5, 60);
        leave_percent = $urandom_range(2, 40);
        wait_percent = $urandom_range(0, 80);
        kill_percent = $urandom_range(0, 10);
        bank_range = ($urandom_range(2) == 0) ? 2 : 8;
        miss_threads = 2'($urandom_range(3));
        split_percent = $urandom_range(2) == 0 ? 0 : $urandom_range(1, 20);
        hold_percent = $urandom_range(2) == 0 ? 0 : $urandom_range(1, 10);
        head_percent = $urandom_range(2) == 0 ? 0 : $urandom_range(1, 20);
      end
      if (cycle != 0 && cycle % 9973 == 0) begin
        apply_reset();
      end
      random_inputs();
      step();
      bound_known = 1'b1;
    end
  endtask

  // SINGLE-THREAD HIT STREAM
  // Thread 0 allocates two loads a cycle on different banks, every load hits in P3
  // and commits in the cycle after. With six loads in flight and the default cap the
  // thread must keep two first-time picks a cycle.
  task automatic stream_phase();
    int unsigned stream_picks;
    apply_reset();
    set_mode(1'b0, ReplayCapDefault, ReplayCapDefault);
    clear_vectors();
    slot_thread_i = '0;
    stream_picks = 0;
    for (int unsigned cycle = 0; cycle < StreamCycles + 10; cycle++) begin
      logic [63:0] lq_taken;
      drive_results(0, 0);
      for (int entry = 0; entry < lq_size; entry++) begin
        if (lq_live[entry] && lq_picked[entry] && !lq_flight[entry]) lq_live[entry] = 1'b0;
      end
      lane_alloc_i = '0;
      lq_taken = '0;
      for (int lane = 0; lane < LanesPerThread; lane++) begin
        int entry;
        entry = free_entry(1'b0, lq_taken);
        if (entry < 0) continue;
        lq_taken[entry] = 1'b1;
        allocate(0, lane, 1'b0, entry);
        lq_entry_bank[entry] = BankW'(2 * $urandom_range(3) + lane);
      end
      for (int entry = 0; entry < lq_size; entry++) begin
        lq_thread_i[entry] = lq_live[entry] ? lq_owner[entry] : 1'b0;
        lq_bank_i[entry] = lq_entry_bank[entry];
        lq_capped_i[entry] = lq_live[entry] && lq_flight[entry];
        lq_ready_i[entry] = lq_live[entry] && !lq_flight[entry];
        lq_pending_i[entry] = lq_live[entry];
        lq_replay_i[entry] = 1'b0;
      end
      #1;
      if (cycle >= 10) begin
        for (int pipe = 0; pipe < LoadPipes; pipe++) begin
          if (load_pick_o[pipe].valid) stream_picks++;
        end
      end
      step();
      bound_known = 1'b1;
    end
    $display("hit stream: %0d loads in %0d cycles", stream_picks, StreamCycles);
    check(stream_picks == LoadPipes * StreamCycles, $sformatf(
          "hit stream picked %0d loads in %0d cycles", stream_picks, StreamCycles));
  endtask

  // FAIR-SHARE STREAMS
  // Both threads allocate two loads a cycle, with the yielding thread's share of the LQ
  // held low. Every load of thread on_misses misses, and with both so does every load of
  // the other, while the loads of a thread not on misses hit. The other thread can fill both pipes every cycle, or
  // with every load of both threads on bank 0 pipe 0 alone.
  task automatic fair_stream_phase(input int unsigned on_misses, input logic both,
                                   input logic strict, input logic same_bank);
    int unsigned picks[NumThreads];
    int unsigned other;
    string name;
    other = 1 - on_misses;
    apply_reset();
    set_mode(strict, ReplayCapDefault, ReplayCapDefault);
    clear_vectors();
    slot_thread_i = '0;
    for (int thread = 0; thread < NumThreads; thread++) picks[thread] = 0;
    for (int unsigned cycle = 0; cycle < FairCycles + 20; cycle++) begin
      logic [63:0] lq_taken;
      int unsigned live[NumThreads];
      drive_results(0, 0);
      for (int pipe = 0; pipe < LoadPipes; pipe++) begin
        int unsigned thread;
        if (!load_result_i[pipe].valid) continue;
        thread = lq_thread_i[load_result_i[pipe].index];
        if (thread == on_misses || both) new_miss_result(pipe);
      end
      for (int entry = 0; entry < lq_size; entry++) begin
        if (lq_live[entry] && lq_picked[entry] && !lq_flight[entry]) lq_live[entry] = 1'b0;
      end
      for (int thread = 0; thread < NumThreads; thread++) live[thread] = 0;
      for (int entry = 0; entry < lq_size; entry++) begin
        if (lq_live[entry]) live[lq_owner[entry]]++;
      end
      lane_alloc_i = '0;
      lq_taken = '0;
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (live[thread] >= ((thread == int'(on_misses)) ? 12 : 24)) continue;
        for (int lane = 0; lane < LanesPerThread; lane++) begin
          int entry;
          entry = free_entry(1'b0, lq_taken);
          if (entry < 0) continue;
          lq_taken[entry] = 1'b1;
          allocate(thread, lane, 1'b0, entry);
          lq_entry_bank[entry] = same_bank ? '0 : BankW'(2 * $urandom_range(3) + lane);
        end
      end
      for (int entry = 0; entry < lq_size; entry++) begin
        lq_thread_i[entry] = lq_live[entry] ? lq_owner[entry] : 1'b0;
        lq_bank_i[entry] = lq_entry_bank[entry];
        lq_capped_i[entry] = lq_live[entry] && lq_flight[entry];
        lq_ready_i[entry] = lq_live[entry] && !lq_flight[entry];
        lq_pending_i[entry] = lq_live[entry];
        lq_replay_i[entry] = 1'b0;
      end
      #1;
      if (cycle >= 20) begin
        for (int pipe = 0; pipe < LoadPipes; pipe++) begin
          if (load_pick_o[pipe].valid) picks[lq_thread_i[load_pick_o[pipe].index]]++;
        end
      end
      step();
      bound_known = 1'b1;
      if (strict) slot_thread_i = ~slot_thread_i;
    end
    name = $sformatf("thread %0d on misses", on_misses);
    if (both) name = {name, ", both on misses"};
    if (strict) name = {name, ", strict"};
    if (same_bank) name = {name, ", one bank"};
    $display("fair stream, %s: %0d and %0d picks of threads 0 and 1 in %0d cycles", name,
             picks[0], picks[1], FairCycles);
    if (strict) begin
      check(picks[on_misses] >= FairCycles - 2, $sformatf(
            "strict: thread %0d took %0d picks in %0d slots", on_misses, picks[on_misses],
            FairCycles / 2));
    end else if (both) begin
      check(picks[on_misses] > FairCycles / FairWindow + 1, $sformatf(
            "both on misses: thread %0d limited to %0d picks", on_misses, picks[on_misses]));
    end else begin
      check(picks[on_misses] >= FairCycles / FairWindow, $sformatf(
            "thread %0d on misses took %0d picks in %0d cycles", on_misses, picks[on_misses],
            FairCycles));
      check(picks[other] >= (same_bank ? 1 : LoadPipes) * FairCycles
            - (FairCycles / FairWindow + 1), $sformatf(
            "thread %0d took %0d picks beside thread %0d on misses", other, picks[other],
            on_misses));
    end
  endtask

  // MAIN
  initial begin
    void'($urandom(Seed));
    lq_size = LqEntries;
    sq_size = SqEntries;
    passed = 0;
    failed = 0;
    next_sequence = 1;
    lq_owner = '0;
    sq_owner = '0;
    lq_entry_bank = '0;
    lq_thread_i = '0;
    sq_thread_i = '0;
    lq_bank_i = '0;
    slot_thread_i = '0;
    set_mode(1'b0, ReplayCapDefault, ReplayCapDefault);
    seen_second_pick = 0;
    seen_cap_block = 0;
    seen_oldest_pending_at_cap = 0;
    seen_below_cap_single = 0;
    seen_fair_behind = 0;
    seen_fair_owed = 0;
    seen_fair_leftover = 0;
    seen_both_misses = 0;
    seen_miss_clear = 0;
    cycle_count = 0;
    seen_strict_pick = 0;
    seen_two_picks = 0;
    seen_four_inserts = 0;
    seen_cap_change = 0;
    seen_bound_above_count = 0;
    seen_leave_credit = 0;
    seen_wait_result = 0;
    seen_wait_woken = 0;
    seen_p3_kill = 0;
    seen_stale_p3 = 0;
    seen_held_pipe1 = 0;
    seen_held_owed = 0;
    seen_split_owed = 0;
    seen_rare_miss = 0;
    seen_same_line = 0;
    seen_quiet_block = 0;
    seen_arm_refused = 0;
    seen_head_ahead = 0;
    seen_head_first = 0;
    next_line = 0;
    atomic_request_bank_i = '0;
    @(negedge clk_i);

    directed_age_and_banks();
    directed_cap();
    directed_second_winner();
    directed_fair_share();
    directed_fair_share_thread1();
    directed_split_owed();
    directed_fill_quiet();
    directed_head_retry();
    directed_atomic_hold();
    directed_budget_per_thread();
    directed_miss_score();
    directed_miss_joiners();
    directed_strict();
    stream_phase();
    fair_stream_phase(0, 1'b0, 1'b0, 1'b0);
    fair_stream_phase(1, 1'b0, 1'b0, 1'b0);
    fair_stream_phase(0, 1'b1, 1'b0, 1'b0);
    fair_stream_phase(1, 1'b0, 1'b1, 1'b0);
    fair_stream_phase(0, 1'b0, 1'b0, 1'b1);
    fair_stream_phase(1, 1'b0, 1'b0, 1'b1);

    apply_reset();
    random_phase(RandomCycles);

    $display("coverage: second picks %0d, cap blocks %0d, oldest pending at cap %0d,",
             seen_second_pick, seen_cap_block, seen_oldest_pending_at_cap);
    $display("  single first-time below cap %0d, behind the other thread %0d,",
             seen_below_cap_single, seen_fair_behind);
    $display("  owed picks ahead %0d, left-over picks %0d, both on misses %0d,",
             seen_fair_owed, seen_fair_leftover, seen_both_misses);
    $display("  strict picks %0d, two picks %0d, four inserts %0d,", seen_strict_pick,
             seen_two_picks, seen_four_inserts);
    $display("  cap changes %0d, bound at cap above the count %0d", seen_cap_change,
             seen_bound_above_count);
    $display("  cap kept by a write-back %0d, wait results %0d, woken wait results %0d,",
             seen_leave_credit, seen_wait_result, seen_wait_woken);
    $display("  P3 kills %0d, P3 ops of freed entries %0d, held on misses by miss_waiting_i %0d,",
             seen_p3_kill, seen_stale_p3, seen_miss_clear);
    $display("  pipe 1 picks in held cycles %0d, held owed cycles %0d, owed crossing picks %0d,",
             seen_held_pipe1, seen_held_owed, seen_split_owed);
    $display("  single misses below the score %0d", seen_rare_miss);
    $display("  waits on the line counted last %0d", seen_same_line);
    $display("  cycles held to owed picks after a fill %0d", seen_quiet_block);
    $display("  atomic starts refused %0d", seen_arm_refused);
    $display("  head loads ahead of an older load %0d, of the other thread's while owed nothing %0d",
             seen_head_first, seen_head_ahead);
    if (seen_second_pick == 0 || seen_cap_block == 0 || seen_oldest_pending_at_cap == 0
        || seen_below_cap_single == 0 || seen_fair_behind == 0 || seen_fair_owed == 0
        || seen_fair_leftover == 0 || seen_both_misses == 0
        || seen_strict_pick == 0 || seen_two_picks == 0 || seen_four_inserts == 0
        || seen_cap_change == 0 || seen_bound_above_count == 0 || seen_leave_credit == 0
        || seen_wait_result == 0 || seen_wait_woken == 0 || seen_p3_kill == 0
        || seen_stale_p3 == 0 || seen_miss_clear == 0 || seen_held_pipe1 == 0
        || seen_held_owed == 0 || seen_split_owed == 0 || seen_rare_miss == 0
        || seen_same_line == 0 || seen_quiet_block == 0 || seen_arm_refused == 0
        || seen_head_first == 0 || seen_head_ahead == 0) begin
      failed++;
      $display("FAIL: a situation of the random phase was never reached");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_blsu_issue failed");
    $finish;
  end

endmodule
