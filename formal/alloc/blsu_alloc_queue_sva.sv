// Temporal form of the allocation queue properties, bound into the formal harness.
module blsu_alloc_queue_sva
  import blsu_pkg::*;
#(
    parameter  int unsigned Entries = 8,
    localparam int unsigned IndexW  = $clog2(Entries),
    localparam int unsigned CountW  = $clog2(Entries + 1)
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic [NumThreads-1:0][LanesPerThread-1:0]             lane_take_i,
    input logic [NumThreads-1:0][LanesPerThread-1:0][IndexW-1:0] lane_index,
    input logic [   Entries-1:0]                                 held_q,
    input logic [NumThreads-1:0]                                 below_reserve,
    input logic [NumThreads-1:0]                                 credit_one,
    input logic [NumThreads-1:0][        CountW-1:0]             held_count,
    input logic [NumThreads-1:0][        CountW-1:0]             queue_held
);

  for (genvar lane = 0; lane < NumThreads * LanesPerThread; lane++) begin : g_lane
    localparam int unsigned Thread = lane / LanesPerThread;
    localparam int unsigned Lane = lane % LanesPerThread;

    s_take_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_take_i[Thread][Lane] |-> !held_q[lane_index[Thread][Lane]]);

    for (genvar other = lane + 1; other < NumThreads * LanesPerThread; other++) begin : g_other
      localparam int unsigned OtherThread = other / LanesPerThread;
      localparam int unsigned OtherLane = other % LanesPerThread;

      s_take_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (lane_take_i[Thread][Lane] && lane_take_i[OtherThread][OtherLane])
          |-> (lane_index[Thread][Lane] != lane_index[OtherThread][OtherLane]));
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
    s_reserve_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (below_reserve[thread] && !credit_one[thread])
        |=> (!below_reserve[thread] || credit_one[thread]));

    s_held_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        queue_held[thread] == held_count[thread]);

    c_reserve_late :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        below_reserve[thread] && !credit_one[thread] ##1 credit_one[thread]);
  end

endmodule

bind blsu_alloc_queue_formal blsu_alloc_queue_sva #(
    .Entries(Entries)
) u_sva (
    .clk_i,
    .rst_ni,
    .lane_take_i,
    .lane_index,
    .held_q,
    .below_reserve,
    .credit_one,
    .held_count,
    .queue_held(u_queue.held_q)
);
