// Free vector, generations and reserve and pool credits of one queue.
module blsu_alloc_queue
  import blsu_pkg::*;
#(
    parameter  int unsigned Entries = LqEntries,
    parameter  int unsigned Reserve = LqReserve,
    localparam int unsigned IndexW  = $clog2(Entries),
    localparam int unsigned CountW  = $clog2(Entries + 1)
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  strict_i,
    input  logic                                                  mode_pending_i,
    input  logic [NumThreads-1:0]                                 pool_cap_i,
    input  logic [NumThreads-1:0][LanesPerThread-1:0]             lane_second_i,
    input  logic [NumThreads-1:0][LanesPerThread-1:0]             lane_take_i,
    input  logic [   Entries-1:0]                                 release_i,
    output logic [NumThreads-1:0][LanesPerThread-1:0][IndexW-1:0] lane_index_o,
    output logic [NumThreads-1:0][LanesPerThread-1:0]             lane_gen_o,
    output logic [NumThreads-1:0]                                 credit_one_o,
    output logic [NumThreads-1:0]                                 credit_two_o
);

  `include "blsu_assert.svh"

  localparam int unsigned Half = Entries / NumThreads;
  localparam int unsigned Pool = Entries - NumThreads * Reserve;
  localparam int unsigned CapHeadroom = Reserve;  // pool entries a capped thread leaves free
  localparam int unsigned Candidates = LanesPerThread;
  localparam int unsigned WideW = CountW + 1;

  typedef logic [WideW-1:0] wide_count_t;

  // ENTRY STATE
  logic [Entries-1:0] free_d, free_q;
  logic [Entries-1:0] gen_d, gen_q;
  logic [Entries-1:0] owner_d, owner_q;  // thread 1 when set
  logic [NumThreads-1:0][CountW-1:0] held_d, held_q;
  logic favor_d, favor_q;  // thread given the larger pool share next
  logic [NumThreads-1:0] credit_one_d, credit_one_q;
  logic [NumThreads-1:0] credit_two_d, credit_two_q;

  // CANDIDATES
  // Thread 0 takes the lowest free entries and thread 1 the highest. In strict mode
  // each thread looks at its own half only.
  logic [Entries-1:0] lower_half;
  logic [NumThreads-1:0][Entries-1:0] visible;
  logic [Entries-1:0] visible_reversed;
  logic [Candidates-1:0] low_valid;
  logic [Candidates-1:0] high_valid;
  logic [Candidates-1:0][Entries-1:0] low_onehot;
  logic [Candidates-1:0][Entries-1:0] high_onehot_reversed;
  logic [Candidates-1:0][IndexW-1:0] low_index;
  logic [Candidates-1:0][IndexW-1:0] high_index_reversed;
  logic [NumThreads-1:0][Candidates-1:0][Entries-1:0] candidate_onehot;
  logic [NumThreads-1:0][Candidates-1:0][IndexW-1:0] candidate_index;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      lower_half[entry] = entry < Half;
    end
    visible[0] = strict_i ? free_q & lower_half : free_q;
    visible[1] = strict_i ? free_q & ~lower_half : free_q;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      visible_reversed[entry] = visible[1][Entries-1-entry];
    end
  end

  blsu_find_first #(
      .Width(Entries),
      .Count(Candidates)
  ) u_low_first (
      .clk_i,
      .rst_ni,
      .req_i   (visible[0]),
      .valid_o (low_valid),
      .onehot_o(low_onehot),
      .index_o (low_index)
  );

  blsu_find_first #(
      .Width(Entries),
      .Count(Candidates)
  ) u_high_first (
      .clk_i,
      .rst_ni,
      .req_i   (visible_reversed),
      .valid_o (high_valid),
      .onehot_o(high_onehot_reversed),
      .index_o (high_index_reversed)
  );

  always_comb begin
    for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
      candidate_onehot[0][candidate] = low_onehot[candidate];
      candidate_index[0][candidate]  = low_index[candidate];
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        candidate_onehot[1][candidate][entry] = high_onehot_reversed[candidate][Entries-1-entry];
      end
      candidate_index[1][candidate] = IndexW'(Entries - 1) - high_index_reversed[candidate];
    end
  end

  // LANES
  logic [NumThreads-1:0][LanesPerThread-1:0][Entries-1:0] lane_onehot;
  logic [Entries-1:0] taken;
  logic [NumThreads-1:0][Entries-1:0] taken_by;
  logic [NumThreads-1:0][CountW-1:0] taken_count;

  always_comb begin
    taken = '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      taken_by[thread] = '0;
      taken_count[thread] = '0;
      for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
        lane_onehot[thread][lane]  = candidate_onehot[thread][lane_second_i[thread][lane]];
        lane_index_o[thread][lane] = candidate_index[thread][lane_second_i[thread][lane]];
        lane_gen_o[thread][lane]   = ~|(lane_onehot[thread][lane] & gen_q);
        if (lane_take_i[thread][lane]) begin
          taken_by[thread] = taken_by[thread] | lane_onehot[thread][lane];
          taken_count[thread] = taken_count[thread] + 1'b1;
        end
      end
      taken = taken | taken_by[thread];
    end
  end

  // NEXT ENTRY STATE
  // A released entry is free again from the next cycle on.
  logic [NumThreads-1:0][CountW-1:0] released_count;

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_released
    blsu_popcount #(
        .Width(Entries)
    ) u_released_count (
        .clk_i,
        .rst_ni,
        .bits_i (release_i & ((thread == 0) ? ~owner_q : owner_q)),
        .count_o(released_count[thread])
    );
  end

  always_comb begin
    free_d  = (free_q & ~taken) | release_i;
    gen_d   = gen_q ^ taken;
    owner_d = (owner_q & ~taken) | taken_by[1];
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      held_d[thread] = held_q[thread] + taken_count[thread] - released_count[thread];
    end
  end

  // NEXT CREDITS
  wide_count_t [NumThreads-1:0] owed;
  wide_count_t [NumThreads-1:0] share;
  wide_count_t cap_room;
  wide_count_t [NumThreads-1:0] capped_share;
  wide_count_t [NumThreads-1:0] available;
  wide_count_t free_count;
  wide_count_t pool_free;
  logic uneven_split;

  always_comb begin
    free_count = WideW'(Entries);
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      owed[thread] = (held_d[thread] < CountW'(Reserve))
          ? WideW'(Reserve) - WideW'(held_d[thread]) : '0;
      free_count = free_count - WideW'(held_d[thread]);
    end
    pool_free = free_count - owed[0] - owed[1];

    // Four or more pool entries give two to each thread. Three and one are split
    // unevenly, and the larger share alternates between the threads.
    uneven_split = (pool_free == WideW'(3)) || (pool_free == WideW'(1));
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (pool_free >= WideW'(4)) begin
        share[thread] = WideW'(2);
      end else if (pool_free == WideW'(3)) begin
        share[thread] = (thread == 32'(favor_q)) ? WideW'(2) : WideW'(1);
      end else if (pool_free == WideW'(2)) begin
        share[thread] = WideW'(1);
      end else if (pool_free == WideW'(1)) begin
        share[thread] = (thread == 32'(favor_q)) ? WideW'(1) : WideW'(0);
      end else begin
        share[thread] = '0;
      end
    end

    // Capped pool share
    // A capped thread borrows only while more than CapHeadroom pool entries are free. Beside
    // an idle partner that holds it to half the pool, so a partner that starts late still
    // finds its share without waiting for the capped thread's misses to drain.
    cap_room = (pool_free > WideW'(CapHeadroom)) ? pool_free - WideW'(CapHeadroom) : '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      capped_share[thread] = (share[thread] < cap_room) ? share[thread] : cap_room;
    end

    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (strict_i) begin
        available[thread] = (held_d[thread] < CountW'(Half))
            ? WideW'(Half) - WideW'(held_d[thread]) : '0;
      end else if (pool_cap_i[thread]) begin
        available[thread] = owed[thread] + capped_share[thread];
      end else begin
        available[thread] = owed[thread] + share[thread];
      end
      credit_one_d[thread] = !mode_pending_i && (available[thread] >= WideW'(1));
      credit_two_d[thread] = !mode_pending_i && (available[thread] >= WideW'(2));
    end

    favor_d = (!strict_i && !mode_pending_i && uneven_split) ? ~favor_q : favor_q;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      gen_q        <= '0;
      owner_q      <= '0;
      held_q       <= '0;
      favor_q      <= 1'b0;
      credit_one_q <= '1;
      credit_two_q <= '1;
    end else begin
      free_q       <= free_d;
      gen_q        <= gen_d;
      owner_q      <= owner_d;
      held_q       <= held_d;
      favor_q      <= favor_d;
      credit_one_q <= credit_one_d;
      credit_two_q <= credit_two_d;
    end
  end

  assign credit_one_o = credit_one_q;
  assign credit_two_o = credit_two_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic shared_credit_q;  // credits in this cycle were computed in shared mode
  logic strict_credit_q;
  logic [NumThreads-1:0] capped_credit_q;  // credits in this cycle were capped

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_credit_q <= 1'b1;
      strict_credit_q <= 1'b0;
      capped_credit_q <= '0;
    end else begin
      shared_credit_q <= !strict_i && !mode_pending_i;
      strict_credit_q <= strict_i && !mode_pending_i;
      capped_credit_q <= strict_i ? '0 : pool_cap_i;
    end
  end

  wide_count_t pool_used;
  wide_count_t [NumThreads-1:0] owed_q;  // reserve entries not held, from the registers
  int pool_free_q;  // unheld pool entries behind this cycle's credits

  always_comb begin
    pool_used = '0;
    pool_free_q = int'(Entries);
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (held_q[thread] > CountW'(Reserve)) begin
        pool_used = pool_used + WideW'(held_q[thread]) - WideW'(Reserve);
      end
      owed_q[thread] = (held_q[thread] < CountW'(Reserve))
          ? WideW'(Reserve) - WideW'(held_q[thread]) : '0;
      pool_free_q = pool_free_q - int'(held_q[thread]) - int'(owed_q[thread]);
    end
  end

  `BLSU_ASSERT(ExclusiveAllocation, (taken & ~free_q) == '0)
  `BLSU_ASSERT(DistinctAllocation, $countones(taken)
               == (int'(taken_count[0]) + int'(taken_count[1])))
  `BLSU_ASSERT(ReleaseOfHeldEntry, (release_i & free_q) == '0)
  `BLSU_ASSERT(PoolBound, pool_used <= WideW'(Pool))
  `BLSU_ASSERT(PoolFreeNotNegative, pool_free <= WideW'(Entries))

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_assert_thread
    `BLSU_ASSERT(HeldCountMatches, int'(held_q[thread]) == $countones(
                 ~free_q & ((thread == 0) ? ~owner_q : owner_q)))
    `BLSU_ASSERT(ReserveOne,
                 !shared_credit_q || (held_q[thread] >= CountW'(Reserve)) || credit_one_q[thread])
    `BLSU_ASSERT(ReserveTwo,
                 !shared_credit_q || (held_q[thread] + CountW'(2) > CountW'(Reserve))
                 || credit_two_q[thread])
    `BLSU_ASSERT(CappedPoolOne,
                 !capped_credit_q[thread] || !credit_one_q[thread] || (owed_q[thread] != '0)
                 || (pool_free_q > int'(CapHeadroom)))
    `BLSU_ASSERT(CappedPoolTwo,
                 !capped_credit_q[thread] || !credit_two_q[thread] || (owed_q[thread] >= WideW'(2))
                 || (pool_free_q >= int'(CapHeadroom) + 2 - int'(owed_q[thread])))
    `BLSU_ASSERT(StrictHalfOne,
                 !strict_credit_q || (held_q[thread] >= CountW'(Half)) || credit_one_q[thread])
    `BLSU_ASSERT(
        StrictOwnHalf,
        !strict_i || ((taken_by[thread] & ((thread == 0) ? ~lower_half : lower_half)) == '0))
    `BLSU_ASSERT(CreditCoversTake, (taken_count[thread] <= CountW'(1)) || credit_two_q[thread])

    for (genvar lane = 0; lane < LanesPerThread; lane++) begin : g_assert_lane
      `BLSU_ASSERT(TakeFromCandidate, !lane_take_i[thread][lane] || |lane_onehot[thread][lane])
      `BLSU_ASSERT(TakeWithinFree,
                   !lane_take_i[thread][lane]
                   || ((thread == 0) ? low_valid[lane_second_i[thread][lane]]
                                     : high_valid[lane_second_i[thread][lane]]))
    end
  end
`endif
endmodule
