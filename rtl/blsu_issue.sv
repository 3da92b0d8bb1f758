// Age matrices and the pickers of the two load pipes and the store-address pipe.
module blsu_issue
  import blsu_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // mode and replay caps only
    input  config_t                                           config_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  thread_t                                           slot_thread_i,  // owner of the next cycle
    input  lane_alloc_t  [NumThreads-1:0][LanesPerThread-1:0] lane_alloc_i,
    input  lq_vec_t                                           lq_ready_i,
    input  lq_vec_t                                           lq_replay_i,
    input  lq_vec_t                                           lq_thread_i,
    input  logic         [ LqEntries-1:0][         BankW-1:0] lq_bank_i,
    input  lq_vec_t                                           lq_split_i,  // crosses its word
    input  lq_vec_t                                           lq_pending_i,
    input  lq_vec_t                                           lq_capped_i,
    input  lq_vec_t                                           lq_head_retry_i,  // held head, retry not picked
    input  logic         [NumThreads-1:0]                     miss_waiting_i,
    input  logic                                              fill_valid_i,
    input  mshr_idx_t                                         fill_mshr_i,
    input  logic                                              atomic_hold_i,  // pick cycle before the atomic's read
    input  thread_t                                           atomic_thread_i,
    input  logic         [     BankW-1:0]                     atomic_bank_i,
    input  logic         [NumThreads-1:0][         BankW-1:0] atomic_request_bank_i,
    output logic         [NumThreads-1:0]                     atomic_arm_ok_o,
    input  sq_vec_t                                           sta_ready_i,
    input  sq_vec_t                                           sq_thread_i,
    /* verilator lint_off UNUSEDSIGNAL */  // valid, outcome and reason only
    input  load_result_t [ LoadPipes-1:0]                     load_result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output lq_pick_t     [ LoadPipes-1:0]                     load_pick_o,
    output logic                                              load_split_o,  // pipe 1 takes pipe 0's second half
    output logic         [NumThreads-1:0]                     fair_yield_o,
    output sq_pick_t                                          sta_pick_o,
    output logic         [ LqEntries-1:0][     LqEntries-1:0] lq_older_o,
    output logic         [ SqEntries-1:0][     SqEntries-1:0] sq_older_o
);

  `include "blsu_assert.svh"

  localparam int unsigned AllocLanes = NumThreads * LanesPerThread;
  localparam int unsigned TreeWidth = 1 << $clog2(LqEntries);

  typedef lq_vec_t [TreeWidth-1:0] lq_rows_t;

  typedef struct packed {
    lq_vec_t any;  // set in at least one row
    lq_vec_t several;  // set in two rows or more
  } row_census_t;

  // Column-wise census of the rows, reduced as a balanced tree
  function automatic row_census_t census(lq_rows_t rows);
    lq_rows_t any_node;
    lq_rows_t several_node;
    row_census_t result;
    any_node = rows;
    several_node = '0;
    for (int unsigned step = 1; step < TreeWidth; step = step * 2) begin
      for (int unsigned node = 0; node < TreeWidth; node = node + 2 * step) begin
        several_node[node] = several_node[node] | several_node[node+step]
            | (any_node[node] & any_node[node+step]);
        any_node[node] = any_node[node] | any_node[node+step];
      end
    end
    result.any = any_node[0];
    result.several = several_node[0];
    return result;
  endfunction

  // AGE MATRICES
  logic [AllocLanes-1:0] lq_insert_valid;
  logic [AllocLanes-1:0] sq_insert_valid;
  logic [AllocLanes-1:0][LqIdxW-1:0] lq_insert_index;
  logic [AllocLanes-1:0][SqIdxW-1:0] sq_insert_index;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
        lq_insert_valid[thread*LanesPerThread+lane] =
            lane_alloc_i[thread][lane].valid && !lane_alloc_i[thread][lane].tag.sq;
        sq_insert_valid[thread*LanesPerThread+lane] =
            lane_alloc_i[thread][lane].valid && lane_alloc_i[thread][lane].tag.sq;
        lq_insert_index[thread*LanesPerThread+lane] = LqIdxW'(lane_alloc_i[thread][lane].tag.index);
        sq_insert_index[thread*LanesPerThread+lane] = SqIdxW'(lane_alloc_i[thread][lane].tag.index);
      end
    end
  end

  blsu_age_matrix #(
      .Entries(LqEntries),
      .Inserts(AllocLanes)
  ) u_lq_age (
      .clk_i,
      .rst_ni,
      .insert_valid_i(lq_insert_valid),
      .insert_index_i(lq_insert_index),
      .older_o       (lq_older_o)
  );

  blsu_age_matrix #(
      .Entries(SqEntries),
      .Inserts(AllocLanes)
  ) u_sq_age (
      .clk_i,
      .rst_ni,
      .insert_valid_i(sq_insert_valid),
      .insert_index_i(sq_insert_index),
      .older_o       (sq_older_o)
  );

  // MODE COPY
  // The pickers take the mode from a flop of their own, one cycle behind the CSR. A mode
  // changes only with the block empty, and no load or store can be allocated until two
  // cycles after the change, so the copy agrees with the CSR for every op it sees.
  logic strict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strict_q <= 1'b0;
    end else begin
      strict_q <= config_i.strict;
    end
  end

  // HEAD-LOAD RETRY
  // In shared mode a held head load goes ahead of every other load on both pipes until its
  // retry is picked. The LQ's mask is registered here first, which keeps it off the path
  // into the reordered matrices, so the head goes ahead from the second cycle after the
  // fill. A bit that stays one cycle after the pick marks an entry that is no longer ready.
  lq_vec_t head_retry_q;
  lq_vec_t head_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_retry_q <= '0;
    end else begin
      head_retry_q <= lq_head_retry_i;
    end
  end

  assign head_first = strict_q ? '0 : head_retry_q;

  // THREAD MASKS
  lq_vec_t [NumThreads-1:0] lq_of_thread;
  lq_vec_t lq_in_slot;
  sq_vec_t sq_in_slot;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      lq_of_thread[thread] = (thread == 0) ? ~lq_thread_i : lq_thread_i;
    end
    lq_in_slot = strict_q ? lq_of_thread[slot_thread_i] : '1;
    sq_in_slot = strict_q ? ((slot_thread_i == '0) ? ~sq_thread_i : sq_thread_i) : '1;
  end

  // REPLAY CAP
  // The capped count is too slow for the pick path, so the cap state is registered.
  // It is formed from this cycle's count plus this cycle's picks of the thread, less
  // the thread's loads written back in P3. That bounds next cycle's count from above
  // because an entry only becomes capped by a pick, and a written-back load is capped
  // now and done in the next cycle.
  localparam int unsigned PickCountW = $clog2(LoadPipes + 1);
  localparam int unsigned BoundSteps = 2 * LoadPipes + 2;  // -LoadPipes to LoadPipes+1
  localparam int unsigned StepW = $clog2(BoundSteps);
  localparam int unsigned PickDepth = 4;  // pick to P3 in strict mode, one less in shared

  logic [NumThreads-1:0][LqCountW-1:0] capped_count;
  logic [NumThreads-1:0][ReplayCapW-1:0] replay_cap;
  logic [NumThreads-1:0][BoundSteps-1:0] cap_reached;  // count plus step reaches the cap plus LoadPipes
  logic [NumThreads-1:0][PickCountW-1:0] thread_picks;
  logic [NumThreads-1:0][PickCountW-1:0] thread_leaves;
  logic [NumThreads-1:0][StepW-1:0] bound_step;
  logic [NumThreads-1:0] cap_changed;
  logic [NumThreads-1:0] at_cap;
  logic [NumThreads-1:0] one_below_cap;
  logic [NumThreads-1:0] at_cap_d, at_cap_q;
  logic [NumThreads-1:0] one_below_cap_d, one_below_cap_q;
  logic [NumThreads-1:0][ReplayCapW-1:0] replay_cap_q;

  assign replay_cap[0] = config_i.replay_cap_0;
  assign replay_cap[1] = config_i.replay_cap_1;

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_cap
    blsu_popcount #(
        .Width(LqEntries)
    ) u_capped_count (
        .clk_i,
        .rst_ni,
        .bits_i (lq_capped_i & lq_of_thread[thread]),
        .count_o(capped_count[thread])
    );

    for (genvar step = 0; step < BoundSteps; step++) begin : g_step
      assign cap_reached[thread][step] =
          ({1'b0, capped_count[thread]} + (LqCountW + 1)'(step))
          >= ((LqCountW + 1)'(replay_cap[thread]) + (LqCountW + 1)'(LoadPipes));
    end
  end

  // A new cap holds a thread at its cap for one cycle, until the flags see it
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      cap_changed[thread] = replay_cap[thread] != replay_cap_q[thread];
      at_cap[thread] = at_cap_q[thread] || cap_changed[thread];
      one_below_cap[thread] = one_below_cap_q[thread] && !cap_changed[thread];
    end
  end

  // OLDEST PENDING LOAD PER THREAD
  lq_vec_t pending_blocked;
  lq_vec_t oldest_pending;

  always_comb begin
    pending_blocked = '0;
    for (int unsigned other = 0; other < LqEntries; other++) begin
      if (lq_pending_i[other]) begin
        pending_blocked = pending_blocked | (lq_older_o[other] & lq_of_thread[lq_thread_i[other]]);
      end
    end
    oldest_pending = lq_pending_i & ~pending_blocked;
  end

  // FAIR SHARE
  // A thread on misses beside one that is not goes behind every load of the other thread,
  // and after FairWindow - 1 cycles without a pick goes ahead once on pipe 0. Pipe 1 keeps
  // it behind even then, so a partner with nothing on pipe 1 still leaves it both pipes.
  // The reordered matrices come from flops only, so they settle before the ready vector.
  // The owed pick can take pipe 0 from a partner whose loads are all on one bank, so the
  // window bounds that partner's loss to 1 / FairWindow. An owed pick of a crossing load
  // also takes pipe 1 and counts as two, so the next one comes a whole window later.
  // The atomic's held cycle counts as a pick of the atomic's thread.
  localparam int unsigned FairWindow = 16;  // owed a pick after this many cycles
  localparam int unsigned FairCountW = $clog2(FairWindow);

  // A thread goes on misses by rate. Each first-time load's P3 outcome takes one from its
  // score, and a wait on an MSHR the thread is not yet waiting on adds MissWeight, so the
  // score passes MissWeight only at more than one new miss in MissWeight first-time loads.
  // Loads that join a miss already counted, and replays, count no miss, so a line's miss
  // counts once however many of its loads wait on the fill. A wait for a free MSHR counts
  // when the load's replay gets one. The counted vector is cleared by the fill, one cycle
  // late like the outcomes, so a load joining in the fill cycle is not counted twice.
  // A load that read the cache in its line's fill cycle misses again after the fill and
  // takes a new MSHR. To keep that from counting the line twice, a wait on the line the
  // thread counted last adds nothing.
  // A thread on misses stays there while miss_waiting_i is set, to avoid releasing a
  // held-back backlog into age order.
  localparam int unsigned MissWeight = 128;
  localparam int unsigned ScoreMax = 2 * MissWeight;
  localparam int unsigned ScoreW = $clog2(ScoreMax + 1);
  localparam int unsigned NewMissW = $clog2(LoadPipes + 1);

  logic [NumThreads-1:0][ScoreW-1:0] miss_score_d, miss_score_q;
  logic [NumThreads-1:0][ScoreW+NewMissW-1:0] score_sum;
  logic [LoadPipes-1:0] miss_in_p3;  // waits on an MSHR
  logic [NumThreads-1:0][PickCountW-1:0] first_in_p3;  // first-time outcomes
  logic [LoadPipes-1:0] miss_result_q;
  thread_t [LoadPipes-1:0] miss_thread_q;
  mshr_idx_t [LoadPipes-1:0] miss_mshr_q;
  logic [NumThreads-1:0][PickCountW-1:0] first_result_q;
  logic fill_valid_q;
  mshr_idx_t fill_mshr_q;
  logic [NumThreads-1:0][MshrEntries-1:0] counted_d, counted_q;  // MSHRs already scored
  line_addr_t [LoadPipes-1:0] miss_line_q;
  line_addr_t [NumThreads-1:0] last_line_d, last_line_q;  // line of the last counted miss
  logic [NumThreads-1:0] last_line_valid_d, last_line_valid_q;
  logic [LoadPipes-1:0] new_miss;
  logic [NumThreads-1:0][NewMissW-1:0] new_misses;
  logic [NumThreads-1:0] on_misses;
  logic [NumThreads-1:0] on_misses_q;
  logic [NumThreads-1:0] yield_d, yield_q;  // on misses beside a thread that is not
  logic [NumThreads-1:0][FairCountW-1:0] idle_d, idle_q;  // cycles since the last pick
  localparam int unsigned DebtW = 2;
  localparam int unsigned DebtMax = (1 << DebtW) - 1;

  logic [NumThreads-1:0][DebtW-1:0] split_debt_d, split_debt_q;  // owed picks already taken
  logic [NumThreads-1:0][DebtW-1:0] debt_taken;  // owed picks taken ahead in this cycle
  logic [NumThreads-1:0] head_ahead;  // head retry took pipe 0 from the other thread unowed
  logic [NumThreads-1:0] counted_pick;  // a fair pick that restarts the count
  logic [NumThreads-1:0] fair_pick;  // a pick or the atomic's held cycle
  logic [NumThreads-1:0] window_over;
  logic [NumThreads-1:0] yielding;
  logic [NumThreads-1:0] owed;
  logic [NumThreads-1:0] owed_pick;  // yielding thread ahead on pipe 0 this cycle
  logic [NumThreads-1:0] fill_quiet;  // yielding thread held to owed picks
  logic reordered;
  thread_t pipe0_first;
  thread_t pipe1_first;
  lq_vec_t pipe0_class;
  lq_vec_t pipe1_class;
  logic [LqEntries-1:0][LqEntries-1:0] pipe0_by_thread;
  logic [LqEntries-1:0][LqEntries-1:0] pipe1_by_thread;
  logic [LqEntries-1:0][LqEntries-1:0] pipe0_older;
  logic [LqEntries-1:0][LqEntries-1:0] pipe1_older;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      yielding[thread] = yield_q[thread] && !strict_q;
      window_over[thread] = idle_q[thread] == FairCountW'(FairWindow - 1);
      owed[thread] = window_over[thread] && (split_debt_q[thread] == '0);
      owed_pick[thread] = yielding[thread] && owed[thread];
    end
    reordered   = |yielding;
    pipe0_first = yielding[0] ? thread_t'(!owed[0]) : thread_t'(owed[1]);
    pipe1_first = thread_t'(yielding[0]);

    for (int unsigned entry = 0; entry < LqEntries; entry++) begin
      pipe0_class[entry] = reordered && (lq_thread_i[entry] == pipe0_first);
      pipe1_class[entry] = reordered && (lq_thread_i[entry] == pipe1_first);
    end
    for (int unsigned row = 0; row < LqEntries; row++) begin
      pipe0_by_thread[row] = pipe0_class[row] ? (lq_older_o[row] | ~pipe0_class)
          : (lq_older_o[row] & ~pipe0_class);
      pipe1_by_thread[row] = pipe1_class[row] ? (lq_older_o[row] | ~pipe1_class)
          : (lq_older_o[row] & ~pipe1_class);
    end

    // held head loads ahead of both orders
    for (int unsigned row = 0; row < LqEntries; row++) begin
      pipe0_older[row] = head_first[row] ? (pipe0_by_thread[row] | ~head_first)
          : (pipe0_by_thread[row] & ~head_first);
      pipe1_older[row] = head_first[row] ? (pipe1_by_thread[row] | ~head_first)
          : (pipe1_by_thread[row] & ~head_first);
    end
  end

  // ELIGIBILITY
  // A thread one below its cap gets first-time picks on pipe 0 only. That keeps pipe 1
  // independent of pipe 0's thread, so the bank winners can be formed in parallel.
  // The atomic reads on port 0 two cycles (strict three) after its held cycle, so that
  // cycle picks nothing on pipe 0 and nothing on the atomic's bank on pipe 1.
  lq_vec_t first_time_allowed;
  lq_vec_t eligible_any;
  lq_vec_t eligible_pipe0;
  lq_vec_t eligible_pipe1;
  lq_vec_t pipe0_only;
  lq_vec_t on_atomic_bank;
  lq_vec_t quiet_pipe0;  // held off pipe 0 unless owed
  lq_vec_t quiet_pipe1;

  // The quiet masks come from flops, like the atomic's held cycle, so they join the
  // ready vector in the same AND as before
  always_comb begin
    for (int unsigned entry = 0; entry < LqEntries; entry++) begin
      first_time_allowed[entry] = lq_replay_i[entry] | oldest_pending[entry]
          | ~at_cap[lq_thread_i[entry]];
      quiet_pipe1[entry] = fill_quiet[lq_thread_i[entry]] && !head_first[entry];
      quiet_pipe0[entry] = fill_quiet[lq_thread_i[entry]] && !owed[lq_thread_i[entry]]
          && !head_first[entry];
    end
    eligible_any   = lq_ready_i & lq_in_slot & first_time_allowed;
    eligible_pipe0 = eligible_any & ~({LqEntries{atomic_hold_i}} | quiet_pipe0);

    for (int unsigned entry = 0; entry < LqEntries; entry++) begin
      pipe0_only[entry] = one_below_cap[lq_thread_i[entry]] & ~lq_replay_i[entry]
          & ~oldest_pending[entry];
      on_atomic_bank[entry] = atomic_hold_i && (lq_bank_i[entry] == atomic_bank_i);
    end
    eligible_pipe1 = eligible_any & ~(pipe0_only | lq_split_i | on_atomic_bank | quiet_pipe1);
  end

  // PIPE 0
  logic pipe0_valid;
  lq_vec_t pipe0_onehot;
  lq_idx_t pipe0_index;

  blsu_pick_oldest #(
      .Entries(LqEntries)
  ) u_pipe0_pick (
      .clk_i,
      .rst_ni,
      .req_i   (eligible_pipe0),
      .older_i (pipe0_older),
      .valid_o (pipe0_valid),
      .onehot_o(pipe0_onehot),
      .index_o (pipe0_index)
  );

  // BANK WINNERS FOR PIPE 1
  lq_vec_t [Banks-1:0] lq_on_bank;
  lq_vec_t bank_blocked;
  lq_vec_t bank_winner;
  lq_rows_t winner_rows;
  row_census_t older_winners;
  lq_vec_t first_winner;
  lq_vec_t second_winner;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned entry = 0; entry < LqEntries; entry++) begin
        lq_on_bank[bank][entry] = lq_bank_i[entry] == BankW'(bank);
      end
    end

    bank_blocked = '0;
    for (int unsigned other = 0; other < LqEntries; other++) begin
      if (eligible_pipe1[other]) begin
        bank_blocked = bank_blocked | (pipe1_older[other] & lq_on_bank[lq_bank_i[other]]);
      end
    end
    bank_winner = eligible_pipe1 & ~bank_blocked;

    winner_rows = '0;
    for (int unsigned other = 0; other < LqEntries; other++) begin
      winner_rows[other] = bank_winner[other] ? pipe1_older[other] : '0;
    end
    older_winners = census(winner_rows);
    first_winner  = bank_winner & ~older_winners.any;
    second_winner = bank_winner & older_winners.any & ~older_winners.several;
  end

  // PIPE 1
  // Pipe 1 takes the oldest bank winner off pipe 0's bank, which is the oldest
  // winner or, when that one shares pipe 0's bank, the second oldest. A crossing load
  // on pipe 0 takes pipe 1 for its second half, so pipe 1 picks nothing of its own.
  logic pipe0_split;
  logic [BankW-1:0] pipe0_bank;
  logic [BankW-1:0] first_bank;
  lq_idx_t first_index;
  lq_idx_t second_index;
  logic use_second;
  logic pipe1_valid;
  lq_vec_t pipe1_onehot;
  lq_idx_t pipe1_index;

  always_comb begin
    pipe0_bank   = '0;
    first_bank   = '0;
    first_index  = '0;
    second_index = '0;
    for (int unsigned entry = 0; entry < LqEntries; entry++) begin
      if (pipe0_onehot[entry]) begin
        pipe0_bank = pipe0_bank | lq_bank_i[entry];
      end
      if (first_winner[entry]) begin
        first_bank  = first_bank | lq_bank_i[entry];
        first_index = first_index | LqIdxW'(entry);
      end
      if (second_winner[entry]) begin
        second_index = second_index | LqIdxW'(entry);
      end
    end

    pipe0_split  = |(pipe0_onehot & lq_split_i);
    use_second   = pipe0_valid && (first_bank == pipe0_bank);
    pipe1_onehot = (use_second ? second_winner : first_winner) & {LqEntries{!pipe0_split}};
    pipe1_index  = use_second ? second_index : first_index;
    pipe1_valid  = |pipe1_onehot;
  end

  assign load_split_o = pipe0_split;

  assign load_pick_o[0].valid = pipe0_valid;
  assign load_pick_o[0].index = pipe0_index;
  assign load_pick_o[1].valid = pipe1_valid;
  assign load_pick_o[1].index = pipe1_index;

  // PICK HISTORY
  // The load pipes never stall, so the op in P3 is the pick of three cycles before, or four
  // in strict mode, where the cache read waits a cycle for the owner's slot.
  logic [PickDepth-1:0][LoadPipes-1:0] history_valid_q;
  logic [PickDepth-1:0][LoadPipes-1:0] history_thread_q;
  logic [PickDepth-1:0][LoadPipes-1:0] history_first_q;  // not a replay
  logic [LoadPipes-1:0] pick_thread_now;
  logic [LoadPipes-1:0] pick_first_now;
  logic [LoadPipes-1:0] leaves_in_p3;
  logic [LoadPipes-1:0] p3_valid;
  logic [LoadPipes-1:0] p3_thread;
  logic [LoadPipes-1:0] p3_first;

  assign p3_valid  = strict_q ? history_valid_q[PickDepth-1] : history_valid_q[PickDepth-2];
  assign p3_thread = strict_q ? history_thread_q[PickDepth-1] : history_thread_q[PickDepth-2];
  assign p3_first  = strict_q ? history_first_q[PickDepth-1] : history_first_q[PickDepth-2];

  assign pick_thread_now[0] = |(pipe0_onehot & lq_thread_i);
  assign pick_thread_now[1] = |(pipe1_onehot & lq_thread_i);
  assign pick_first_now[0]  = |(pipe0_onehot & ~lq_replay_i);
  assign pick_first_now[1]  = |(pipe1_onehot & ~lq_replay_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q  <= '0;
      history_thread_q <= '0;
      history_first_q  <= '0;
    end else begin
      history_valid_q  <= {history_valid_q[PickDepth-2:0], pipe1_valid, pipe0_valid};
      history_thread_q <= {history_thread_q[PickDepth-2:0], pick_thread_now};
      history_first_q  <= {history_first_q[PickDepth-2:0], pick_first_now};
    end
  end

  // Only a write-back is counted. An op killed in P3 also leaves, but one killed
  // earlier reaches P3 without a result after its entry has already left the count.
  for (genvar pipe = 0; pipe < LoadPipes; pipe++) begin : g_leave
    assign leaves_in_p3[pipe] = p3_valid[pipe]
        && load_result_i[pipe].valid && (load_result_i[pipe].outcome == LoadDone);
  end

  // NEXT CAP STATE
  // Every pick counts, replays and exempt loads included, since each one goes in flight.
  // The picks and results arrive late and only select among flags formed from the count.
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      thread_leaves[thread] = '0;
      for (int unsigned pipe = 0; pipe < LoadPipes; pipe++) begin
        if (p3_thread[pipe] == 1'(thread) && leaves_in_p3[pipe]) begin
          thread_leaves[thread] = thread_leaves[thread] + 1'b1;
        end
      end
      thread_picks[thread] = PickCountW'(|(pipe0_onehot & lq_of_thread[thread]))
          + PickCountW'(|(pipe1_onehot & lq_of_thread[thread]));
      bound_step[thread] = StepW'(thread_picks[thread]) + StepW'(LoadPipes)
          - StepW'(thread_leaves[thread]);
      at_cap_d[thread] = cap_reached[thread][bound_step[thread]];
      one_below_cap_d[thread] = cap_reached[thread][bound_step[thread]+1]
          && !cap_reached[thread][bound_step[thread]];
    end
  end

  // The cap copy resets to the register's reset value, so no cycle is held after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_cap_q        <= '0;
      one_below_cap_q <= '0;
      replay_cap_q    <= {NumThreads{ReplayCapW'(ReplayCapDefault)}};
    end else begin
      at_cap_q        <= at_cap_d;
      one_below_cap_q <= one_below_cap_d;
      replay_cap_q    <= replay_cap;
    end
  end

  // P3 OUTCOMES
  // The results come late in the cycle, so they are registered before they reach the count
  always_comb begin
    first_in_p3 = '0;
    for (int unsigned pipe = 0; pipe < LoadPipes; pipe++) begin
      miss_in_p3[pipe] = p3_valid[pipe] && load_result_i[pipe].valid
          && (load_result_i[pipe].outcome == LoadWait) && (load_result_i[pipe].reason == WaitMiss);
      if (p3_valid[pipe] && load_result_i[pipe].valid && p3_first[pipe]) begin
        first_in_p3[p3_thread[pipe]] = first_in_p3[p3_thread[pipe]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_result_q  <= '0;
      miss_thread_q  <= '0;
      miss_mshr_q    <= '0;
      miss_line_q    <= '0;
      first_result_q <= '0;
      fill_valid_q   <= 1'b0;
      fill_mshr_q    <= '0;
    end else begin
      miss_result_q <= miss_in_p3;
      for (int unsigned pipe = 0; pipe < LoadPipes; pipe++) begin
        miss_thread_q[pipe] <= thread_t'(p3_thread[pipe]);
        miss_mshr_q[pipe]   <= load_result_i[pipe].wake_tag[MshrIdxW-1:0];
        miss_line_q[pipe]   <= load_result_i[pipe].pa[PaW-1:LineOffW];
      end
      first_result_q <= first_in_p3;
      fill_valid_q   <= fill_valid_i;
      fill_mshr_q    <= fill_mshr_i;
    end
  end

  // NEW MISSES
  always_comb begin
    new_misses = '0;
    counted_d = counted_q;
    last_line_d = last_line_q;
    last_line_valid_d = last_line_valid_q;
    for (int unsigned pipe = 0; pipe < LoadPipes; pipe++) begin
      new_miss[pipe] = miss_result_q[pipe] && !counted_d[miss_thread_q[pipe]][miss_mshr_q[pipe]]
          && !(last_line_valid_d[miss_thread_q[pipe]]
               && (last_line_d[miss_thread_q[pipe]] == miss_line_q[pipe]));
      if (miss_result_q[pipe]) begin
        counted_d[miss_thread_q[pipe]][miss_mshr_q[pipe]] = 1'b1;
      end
      if (new_miss[pipe]) begin
        new_misses[miss_thread_q[pipe]] = new_misses[miss_thread_q[pipe]] + 1'b1;
        last_line_d[miss_thread_q[pipe]] = miss_line_q[pipe];
        last_line_valid_d[miss_thread_q[pipe]] = 1'b1;
      end
    end
    if (fill_valid_q) begin
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        counted_d[thread][fill_mshr_q] = 1'b0;
      end
    end
  end

  // NEXT FAIR-SHARE STATE
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      on_misses[thread] = (miss_score_q[thread] > ScoreW'(MissWeight))
          || (on_misses_q[thread] && miss_waiting_i[thread]);
      score_sum[thread] = (ScoreW + NewMissW)'(miss_score_q[thread])
          + (ScoreW + NewMissW)'(new_misses[thread]) * (ScoreW + NewMissW)'(MissWeight);
      if (score_sum[thread] <= (ScoreW + NewMissW)'(first_result_q[thread])) begin
        miss_score_d[thread] = '0;
      end else if (score_sum[thread] - (ScoreW + NewMissW)'(first_result_q[thread])
                   >= (ScoreW + NewMissW)'(ScoreMax)) begin
        miss_score_d[thread] = ScoreW'(ScoreMax);
      end else begin
        miss_score_d[thread] = ScoreW'(score_sum[thread] - (ScoreW + NewMissW)'(first_result_q[thread]));
      end
    end

    // A head retry of the thread on misses that takes pipe 0 from a load of the other thread
    // before its owed pick stands for that pick, as the second half of a crossing one does.
    // It leaves the count running, so the owed pick it replaces is the one the count was
    // already heading for.
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      head_ahead[thread] = yielding[thread] && !owed[thread]
          && |(pipe0_onehot & head_first & lq_of_thread[thread])
          && |(eligible_pipe0 & lq_of_thread[NumThreads-1-thread]);
      counted_pick[thread] = |(pipe1_onehot & lq_of_thread[thread])
          || (|(pipe0_onehot & lq_of_thread[thread]) && !head_ahead[thread])
          || (atomic_hold_i && (atomic_thread_i == thread_t'(thread)));
    end

    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      yield_d[thread] = !strict_q && on_misses[thread] && !on_misses[NumThreads-1-thread];
      fair_pick[thread] = (thread_picks[thread] != '0)
          || (atomic_hold_i && (atomic_thread_i == thread_t'(thread)));
      if (counted_pick[thread] || (window_over[thread] && (split_debt_q[thread] != '0))) begin
        idle_d[thread] = '0;
      end else if (owed[thread]) begin
        idle_d[thread] = idle_q[thread];
      end else begin
        idle_d[thread] = idle_q[thread] + 1'b1;
      end
      // The second half of an owed crossing pick stands for one owed pick, and an unowed head
      // retry for one more per half
      debt_taken[thread] = '0;
      if (owed_pick[thread] && pipe0_split && (pick_thread_now[0] == 1'(thread))) begin
        debt_taken[thread] = DebtW'(1);
      end
      if (head_ahead[thread]) begin
        debt_taken[thread] = pipe0_split ? DebtW'(2) : DebtW'(1);
      end
      if (debt_taken[thread] != '0) begin
        split_debt_d[thread] = ({1'b0, split_debt_q[thread]} + {1'b0, debt_taken[thread]} > (DebtW + 1)'(DebtMax))
            ? DebtW'(DebtMax) : split_debt_q[thread] + debt_taken[thread];
      end else if (!fair_pick[thread] && window_over[thread] && (split_debt_q[thread] != '0)) begin
        split_debt_d[thread] = split_debt_q[thread] - DebtW'(1);
      end else begin
        split_debt_d[thread] = split_debt_q[thread];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_score_q      <= '0;
      counted_q         <= '0;
      last_line_q       <= '0;
      last_line_valid_q <= '0;
      on_misses_q       <= '0;
      yield_q           <= '0;
      idle_q            <= '0;
      split_debt_q      <= '0;
    end else begin
      miss_score_q      <= miss_score_d;
      counted_q         <= counted_d;
      last_line_q       <= last_line_d;
      last_line_valid_q <= last_line_valid_d;
      on_misses_q       <= on_misses;
      yield_q           <= yield_d;
      idle_q            <= idle_d;
      split_debt_q      <= split_debt_d;
    end
  end

  assign fair_yield_o = yield_q;

  // FILL QUIET
  // After a busy answer to a read of the other thread, the thread on misses gets only its
  // owed picks for FillQuiet cycles. It was made for fills that make the partner's reads
  // busy, which the cache interface no longer allows in shared mode, so only a busy answer
  // of another cause, such as a write on the bank, starts the count now. The mask waits for
  // a ready load of the partner in the cycle before, because a partner with no read to lose
  // should leave both pipes to the thread on misses.
  localparam int unsigned FillQuiet = 128;
  localparam int unsigned QuietW = $clog2(FillQuiet);

  logic [NumThreads-1:0][QuietW-1:0] quiet_d, quiet_q;  // cycles left
  logic [NumThreads-1:0] busy_in_p3;
  logic [NumThreads-1:0] busy_result_q;  // a read of the thread answered busy
  logic [NumThreads-1:0] partner_ready_d, partner_ready_q;  // the other thread had a ready load

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      busy_in_p3[thread] = 1'b0;
      for (int unsigned pipe = 0; pipe < LoadPipes; pipe++) begin
        if (p3_valid[pipe] && load_result_i[pipe].valid && (p3_thread[pipe] == 1'(thread))
            && (load_result_i[pipe].outcome == LoadWait)
            && (load_result_i[pipe].reason == WaitBusy)) begin
          busy_in_p3[thread] = 1'b1;
        end
      end
      if (busy_result_q[NumThreads-1-thread]) begin
        quiet_d[thread] = QuietW'(FillQuiet - 1);
      end else if (quiet_q[thread] != '0) begin
        quiet_d[thread] = quiet_q[thread] - 1'b1;
      end else begin
        quiet_d[thread] = '0;
      end
      partner_ready_d[thread] = |(lq_ready_i & lq_of_thread[NumThreads-1-thread]);
      fill_quiet[thread] = yielding[thread] && (quiet_q[thread] != '0) && partner_ready_q[thread];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q         <= '0;
      busy_result_q   <= '0;
      partner_ready_q <= '0;
    end else begin
      quiet_q         <= quiet_d;
      busy_result_q   <= busy_in_p3;
      partner_ready_q <= partner_ready_d;
    end
  end

  // ATOMIC ARMING
  // A held cycle leaves a partner whose loads are all on the atomic's bank no pick at all.
  // Each thread has its own budget, which gains one per cycle up to HoldBudgetMax and pays
  // FairWindow for each held cycle of that thread's atomics. An atomic whose bank has a
  // ready load of the other thread arms only on a full budget of its own thread. A shared
  // budget would let one thread's uncontested atomics keep the other's from ever arming.
  // An ownership miss holds twice in about 2 * FairWindow cycles, because the start with
  // the fill an atomic waits on is not gated.
  localparam int unsigned HoldBudgetMax = 2 * FairWindow;
  localparam int unsigned BudgetW = $clog2(HoldBudgetMax + 1);

  logic [NumThreads-1:0][BudgetW-1:0] hold_budget_d, hold_budget_q;
  logic [NumThreads-1:0] bank_contested;
  logic [NumThreads-1:0] own_hold;  // held cycle of the thread's atomic

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      bank_contested[thread] = |(lq_ready_i & lq_of_thread[NumThreads-1-thread]
          & lq_on_bank[atomic_request_bank_i[thread]]);
      atomic_arm_ok_o[thread] = strict_q || !bank_contested[thread]
          || (hold_budget_q[thread] == BudgetW'(HoldBudgetMax));

      own_hold[thread] = atomic_hold_i && (atomic_thread_i == thread_t'(thread));
      if (own_hold[thread]) begin
        hold_budget_d[thread] = (hold_budget_q[thread] > BudgetW'(FairWindow))
            ? hold_budget_q[thread] - BudgetW'(FairWindow) : '0;
      end else if (hold_budget_q[thread] != BudgetW'(HoldBudgetMax)) begin
        hold_budget_d[thread] = hold_budget_q[thread] + 1'b1;
      end else begin
        hold_budget_d[thread] = hold_budget_q[thread];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_budget_q <= {NumThreads{BudgetW'(HoldBudgetMax)}};
    end else begin
      hold_budget_q <= hold_budget_d;
    end
  end

  // STORE-ADDRESS PIPE
  sq_vec_t sta_onehot;

  blsu_pick_oldest #(
      .Entries(SqEntries)
  ) u_sta_pick (
      .clk_i,
      .rst_ni,
      .req_i   (sta_ready_i & sq_in_slot),
      .older_i (sq_older_o),
      .valid_o (sta_pick_o.valid),
      .onehot_o(sta_onehot),
      .index_o (sta_pick_o.index)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  lq_vec_t [LoadPipes-1:0] pick_onehot;
  logic [LoadPipes-1:0][BankW-1:0] pick_bank;
  logic [LoadPipes-1:0] pick_thread;

  assign pick_onehot[0] = pipe0_onehot;
  assign pick_onehot[1] = pipe1_onehot;

  for (genvar pipe = 0; pipe < LoadPipes; pipe++) begin : g_assert_pipe
    assign pick_bank[pipe]   = lq_bank_i[load_pick_o[pipe].index];
    assign pick_thread[pipe] = lq_thread_i[load_pick_o[pipe].index];

    `BLSU_ASSERT_ONEHOT0(PickOnehot, pick_onehot[pipe])
    `BLSU_ASSERT(PickValidMatches, load_pick_o[pipe].valid == |pick_onehot[pipe])
    `BLSU_ASSERT(PickIndexMatches,
                 !load_pick_o[pipe].valid || pick_onehot[pipe][load_pick_o[pipe].index])
    `BLSU_ASSERT(PickReady, !load_pick_o[pipe].valid || lq_ready_i[load_pick_o[pipe].index])
    `BLSU_ASSERT(
        PickInSlot,
        !load_pick_o[pipe].valid || !strict_q || (pick_thread[pipe] == slot_thread_i))
    `BLSU_ASSERT(PickUnderCap,
                 !load_pick_o[pipe].valid || lq_replay_i[load_pick_o[pipe].index]
                 || oldest_pending[load_pick_o[pipe].index] || !at_cap[pick_thread[pipe]])
    `BLSU_ASSERT_KNOWN(PickKnown, load_pick_o[pipe])
  end

  // Fair share against the eligible loads of each thread
  logic [NumThreads-1:0] has_eligible;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      has_eligible[thread] = |(eligible_any & lq_of_thread[thread]);
    end
  end

  logic head_on_pipe0;

  assign head_on_pipe0 = |(pipe0_onehot & head_first);

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_assert_fair
    `BLSU_ASSERT(OwedPickTaken,
                 !owed_pick[thread] || !has_eligible[thread] || atomic_hold_i || head_on_pipe0
                 || (load_pick_o[0].valid && pick_thread[0] == 1'(thread)))
    `BLSU_ASSERT(YieldingThreadBehind,
                 !yielding[thread] || owed[thread] || !has_eligible[NumThreads-1-thread]
                 || atomic_hold_i || head_on_pipe0
                 || (load_pick_o[0].valid && pick_thread[0] != 1'(thread)))
  end

  // A held head load that pipe 0 could take is picked there, and waits at most one cycle
  // behind the other thread's
  logic [NumThreads-1:0] head_waiting;
  logic [NumThreads-1:0][1:0] head_wait_q;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      head_waiting[thread] = |(head_first & eligible_pipe0 & lq_of_thread[thread])
          && !(|((pipe0_onehot | pipe1_onehot) & head_first & lq_of_thread[thread]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wait_q <= '0;
    end else begin
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        head_wait_q[thread] <= head_waiting[thread] ? head_wait_q[thread] + 2'd1 : 2'd0;
      end
    end
  end

  `BLSU_ASSERT(HeadRetryOnPipeZero, !(|(head_first & eligible_pipe0)) || head_on_pipe0)
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_assert_head
    `BLSU_ASSERT(HeadRetryWaitsOneCycle, head_wait_q[thread] <= 2'd1)
  end

  // First-time picks against the capped count of this cycle
  logic [NumThreads-1:0][PickCountW-1:0] first_time_picks;

  always_comb begin
    first_time_picks = '0;
    for (int unsigned pipe = 0; pipe < LoadPipes; pipe++) begin
      if (load_pick_o[pipe].valid && !lq_replay_i[load_pick_o[pipe].index]
          && !oldest_pending[load_pick_o[pipe].index]) begin
        first_time_picks[pick_thread[pipe]] = first_time_picks[pick_thread[pipe]] + 1'b1;
      end
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_assert_thread
    `BLSU_ASSERT(FirstTimePicksUnderCap,
                 first_time_picks[thread] == '0
                 || ({1'b0, capped_count[thread]} + (LqCountW + 1)'(first_time_picks[thread]))
                 <= (LqCountW + 1)'(replay_cap[thread]))
  end

  for (genvar pipe = 0; pipe < LoadPipes; pipe++) begin : g_assert_history
    `BLSU_ASSERT(ResultHasPick, !load_result_i[pipe].valid || p3_valid[pipe])
    `BLSU_ASSERT(ResultThreadMatches,
                 !load_result_i[pipe].valid || (p3_thread[pipe] == lq_thread_i[load_result_i[pipe].index]))
  end

  `BLSU_ASSERT(PipeOneNeedsPipeZero,
               !load_pick_o[1].valid || load_pick_o[0].valid || atomic_hold_i)
  `BLSU_ASSERT(HeldPipeZeroFree, !atomic_hold_i || !load_pick_o[0].valid)
  `BLSU_ASSERT(HeldBankFree,
               !atomic_hold_i || !load_pick_o[1].valid || (pick_bank[1] != atomic_bank_i))
  `BLSU_ASSERT(SplitOnPipeZero, !load_pick_o[1].valid || !lq_split_i[load_pick_o[1].index])
  `BLSU_ASSERT(SplitTakesPipeOne, !load_split_o || (load_pick_o[0].valid && !load_pick_o[1].valid))
  `BLSU_ASSERT(PicksOnDifferentBanks,
               !load_pick_o[1].valid || !load_pick_o[0].valid || (pick_bank[0] != pick_bank[1]))
  `BLSU_ASSERT(
      OneFirstTimePickBelowCap,
      !load_pick_o[1].valid || !load_pick_o[0].valid || !one_below_cap[pick_thread[1]] || (pick_thread[0] != pick_thread[1]) || lq_replay_i[load_pick_o[0].index] || lq_replay_i[load_pick_o[1].index])
  `BLSU_ASSERT(OneYieldingThread, !(&yield_q))
  `BLSU_ASSERT(ModeCopyEmpty,
               (strict_q == config_i.strict)
               || ((lq_ready_i == '0) && (sta_ready_i == '0) && (history_valid_q == '0)))
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_assert_budget
    `BLSU_ASSERT(HoldBudgetBound, hold_budget_q[thread] <= BudgetW'(HoldBudgetMax))
    `BLSU_ASSERT(OtherHoldKeepsBudget,
                 !own_hold[thread] |=> hold_budget_q[thread] >= $past(hold_budget_q[thread]))
  end
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_assert_quiet
    `BLSU_ASSERT(QuietOffPipeOne,
                 !fill_quiet[thread] || !load_pick_o[1].valid || (pick_thread[1] != 1'(thread))
                 || head_first[load_pick_o[1].index])
    `BLSU_ASSERT(QuietOwedOnPipeZero,
                 !fill_quiet[thread] || !load_pick_o[0].valid || (pick_thread[0] != 1'(thread))
                 || owed[thread] || head_first[load_pick_o[0].index])
  end
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_assert_score
    `BLSU_ASSERT(MissScoreBound, miss_score_q[thread] <= ScoreW'(ScoreMax))
  end
  `BLSU_ASSERT(BankWinnerPerBank, $countones(bank_winner) <= Banks)
  `BLSU_ASSERT_ONEHOT0(FirstWinnerOnehot, first_winner)
  `BLSU_ASSERT_ONEHOT0(SecondWinnerOnehot, second_winner)
  `BLSU_ASSERT(
      FirstWinnerIsPipeZero,
      (eligible_pipe1 != eligible_pipe0) || (owed_pick != '0) || (first_winner == pipe0_onehot))

  `BLSU_ASSERT(StaPickReady, !sta_pick_o.valid || sta_ready_i[sta_pick_o.index])
  `BLSU_ASSERT(StaPickIndexMatches, !sta_pick_o.valid || sta_onehot[sta_pick_o.index])
  `BLSU_ASSERT(
      StaPickInSlot,
      !sta_pick_o.valid || !strict_q || (sq_thread_i[sta_pick_o.index] == slot_thread_i))
  `BLSU_ASSERT_KNOWN(StaPickKnown, sta_pick_o)
`endif
endmodule
