// Free lists, reserve and pool accounting, dispatch credits and allocation tags.
module blsu_alloc
  import blsu_pkg::*;
(
    input  logic                                              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also gates the credits, which are low in reset
    input  logic                                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // only the mode fields are used here
    input  config_t                                           config_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NumThreads-1:0][LanesPerThread-1:0] dispatch_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the op class is used here
    input  dispatch_op_t [NumThreads-1:0][LanesPerThread-1:0] dispatch_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NumThreads-1:0]                     flush_valid_i,
    input  lq_vec_t                                           lq_release_i,
    input  sq_vec_t                                           sq_release_next_i,
    input  logic         [NumThreads-1:0]                     fair_yield_i,
    output credit_t      [NumThreads-1:0]                     credit_o,
    output alloc_tag_t   [NumThreads-1:0][LanesPerThread-1:0] dispatch_tag_o,
    output lane_alloc_t  [NumThreads-1:0][LanesPerThread-1:0] lane_alloc_o,
    output events_t      [NumThreads-1:0]                     events_o
);

  `include "blsu_assert.svh"

  localparam int unsigned Queues = 2;
  localparam int unsigned QueueLq = 0;
  localparam int unsigned QueueSq = 1;

  // CREDITS
  // The pending gate also acts on the registered credits, so no lane is accepted
  // from the first cycle in which a mode switch is pending.
  logic [Queues-1:0][NumThreads-1:0] credit_one;
  logic [Queues-1:0][NumThreads-1:0] credit_two;
  logic [NumThreads-1:0][Queues-1:0] take_one;
  logic [NumThreads-1:0][Queues-1:0] take_two;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (rst_ni && !config_i.mode_pending) begin
        credit_o[thread].lq_one = credit_one[QueueLq][thread];
        credit_o[thread].lq_two = credit_two[QueueLq][thread];
        credit_o[thread].sq_one = credit_one[QueueSq][thread];
        credit_o[thread].sq_two = credit_two[QueueSq][thread];
      end else begin
        credit_o[thread] = '0;
      end
      take_one[thread][QueueLq] = credit_o[thread].lq_one;
      take_two[thread][QueueLq] = credit_o[thread].lq_two;
      take_one[thread][QueueSq] = credit_o[thread].sq_one;
      take_two[thread][QueueSq] = credit_o[thread].sq_two;
    end
  end

  // LANE ACCEPTANCE
  // Lane 1 is taken only together with lane 0, so program order holds even when
  // the dispatch side breaks the credit rule.
  logic [NumThreads-1:0][LanesPerThread-1:0] lane_queue;  // 1 for the SQ
  logic [NumThreads-1:0][LanesPerThread-1:0] lane_second;  // second entry of its queue
  logic [NumThreads-1:0][LanesPerThread-1:0] lane_covered;
  logic [NumThreads-1:0][LanesPerThread-1:0] lane_allowed;
  logic [NumThreads-1:0][LanesPerThread-1:0] lane_accept;
  logic [NumThreads-1:0][LanesPerThread-1:0] lq_take;
  logic [NumThreads-1:0][LanesPerThread-1:0] sq_take;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
        lane_queue[thread][lane] = is_sq_op(dispatch_op_i[thread][lane].op);
        lane_second[thread][lane] = (lane != 0) && dispatch_valid_i[thread][0]
            && (lane_queue[thread][0] == lane_queue[thread][lane]);
        lane_covered[thread][lane] = lane_second[thread][lane]
            ? take_two[thread][lane_queue[thread][lane]]
            : take_one[thread][lane_queue[thread][lane]];
        lane_allowed[thread][lane] = dispatch_valid_i[thread][lane] && !flush_valid_i[thread]
            && lane_covered[thread][lane];
      end
      for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
        lane_accept[thread][lane] = lane_allowed[thread][lane] && lane_allowed[thread][0];
        lq_take[thread][lane] = lane_accept[thread][lane] && !lane_queue[thread][lane];
        sq_take[thread][lane] = lane_accept[thread][lane] && lane_queue[thread][lane];
      end
    end
  end

  // SQ RELEASE COPY
  // The SQ's release vector is registered here a second time. The SQ's own register drives
  // the LQ entries, the load pipes and the store-set predictor, and behind that fanout the
  // credits did not close timing.
  sq_vec_t sq_release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_release_q <= '0;
    end else begin
      sq_release_q <= sq_release_next_i;
    end
  end

  // QUEUES
  // A thread held back by the fair share keeps its loads in the LQ, so it takes no pool
  // entry there while the other thread holds LQ entries. The SQ pool stays open.
  logic [NumThreads-1:0][LanesPerThread-1:0][LqIdxW-1:0] lq_index;
  logic [NumThreads-1:0][LanesPerThread-1:0][SqIdxW-1:0] sq_index;
  logic [NumThreads-1:0][LanesPerThread-1:0] lq_gen;
  logic [NumThreads-1:0][LanesPerThread-1:0] sq_gen;

  blsu_alloc_queue #(
      .Entries(LqEntries),
      .Reserve(LqReserve)
  ) u_lq_queue (
      .clk_i,
      .rst_ni,
      .strict_i      (config_i.strict),
      .mode_pending_i(config_i.mode_pending),
      .pool_cap_i    (fair_yield_i),
      .lane_second_i (lane_second),
      .lane_take_i   (lq_take),
      .release_i     (lq_release_i),
      .lane_index_o  (lq_index),
      .lane_gen_o    (lq_gen),
      .credit_one_o  (credit_one[QueueLq]),
      .credit_two_o  (credit_two[QueueLq])
  );

  blsu_alloc_queue #(
      .Entries(SqEntries),
      .Reserve(SqReserve)
  ) u_sq_queue (
      .clk_i,
      .rst_ni,
      .strict_i      (config_i.strict),
      .mode_pending_i(config_i.mode_pending),
      .pool_cap_i    ('0),
      .lane_second_i (lane_second),
      .lane_take_i   (sq_take),
      .release_i     (sq_release_q),
      .lane_index_o  (sq_index),
      .lane_gen_o    (sq_gen),
      .credit_one_o  (credit_one[QueueSq]),
      .credit_two_o  (credit_two[QueueSq])
  );

  // TAGS
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
        dispatch_tag_o[thread][lane].sq = lane_queue[thread][lane];
        if (lane_queue[thread][lane]) begin
          dispatch_tag_o[thread][lane].index = QueueIdxW'(sq_index[thread][lane]);
          dispatch_tag_o[thread][lane].gen   = sq_gen[thread][lane];
        end else begin
          dispatch_tag_o[thread][lane].index = QueueIdxW'(lq_index[thread][lane]);
          dispatch_tag_o[thread][lane].gen   = lq_gen[thread][lane];
        end
        lane_alloc_o[thread][lane].valid = lane_accept[thread][lane];
        lane_alloc_o[thread][lane].tag   = dispatch_tag_o[thread][lane];
      end
    end
  end

  // EVENTS
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      events_o[thread] = '0;
      events_o[thread].quota_stall = !credit_o[thread].lq_one || !credit_o[thread].sq_one;
    end
  end

  // ASSERTIONS
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_assert_thread
    `BLSU_ASSERT(LaneOneWithLaneZero, !dispatch_valid_i[thread][1] || dispatch_valid_i[thread][0])
    for (genvar lane = 0; lane < LanesPerThread; lane++) begin : g_assert_lane
      `BLSU_ASSERT(
          LaneCoveredByCredit,
          !dispatch_valid_i[thread][lane] || flush_valid_i[thread] || lane_covered[thread][lane])
      `BLSU_ASSERT_KNOWN(LaneAllocKnown, lane_alloc_o[thread][lane].valid)
    end
    `BLSU_ASSERT_KNOWN(CreditKnown, credit_o[thread])
  end

  for (genvar lane = 0; lane < NumThreads * LanesPerThread; lane++) begin : g_assert_pair
    for (genvar other = lane + 1; other < NumThreads * LanesPerThread; other++) begin : g_other
      `BLSU_ASSERT(DistinctTags,
                   !lane_alloc_o[lane/LanesPerThread][lane%LanesPerThread].valid
                   || !lane_alloc_o[other/LanesPerThread][other%LanesPerThread].valid
                   || (lane_alloc_o[lane/LanesPerThread][lane%LanesPerThread].tag
                       != lane_alloc_o[other/LanesPerThread][other%LanesPerThread].tag))
    end
  end

endmodule
