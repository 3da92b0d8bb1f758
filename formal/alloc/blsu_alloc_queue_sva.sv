// Allocation queue properties against a reference model of the held entries.
module blsu_alloc_queue_sva
  import blsu_pkg::*;
#(
    parameter  int unsigned Entries = LqEntries,
    parameter  int unsigned Reserve = LqReserve,
    localparam int unsigned IndexW  = $clog2(Entries),
    localparam int unsigned CountW  = $clog2(Entries + 1)
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  strict_i,
    input logic                                                  mode_pending_i,
    input logic [NumThreads-1:0][LanesPerThread-1:0]             lane_take_i,
    input logic [   Entries-1:0]                                 release_i,
    input logic [NumThreads-1:0][LanesPerThread-1:0][IndexW-1:0] lane_index_i,
    input logic [NumThreads-1:0]                                 credit_one_i,
    input logic [   Entries-1:0]                                 free_i,
    input logic [   Entries-1:0]                                 owner_i,
    input logic [NumThreads-1:0][        CountW-1:0]             held_i
);

  // REFERENCE MODEL
  // The entries held and their owners, from the lane takes and the releases alone
  logic [Entries-1:0] model_held_q;
  logic [Entries-1:0] model_held_d;
  logic [Entries-1:0] model_owner_q;  // thread 1 when set
  logic [Entries-1:0] model_owner_d;
  logic [NumThreads-1:0][CountW-1:0] model_count;

  always_comb begin
    model_held_d  = model_held_q & ~release_i;
    model_owner_d = model_owner_q;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
        if (lane_take_i[thread][lane]) begin
          model_held_d[lane_index_i[thread][lane]]  = 1'b1;
          model_owner_d[lane_index_i[thread][lane]] = thread[0];
        end
      end
    end

    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      model_count[thread] = '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (model_held_q[entry] && (model_owner_q[entry] == thread[0])) begin
          model_count[thread] = model_count[thread] + CountW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_held_q  <= '0;
      model_owner_q <= '0;
    end else begin
      model_held_q  <= model_held_d;
      model_owner_q <= model_owner_d;
    end
  end

  // RESERVE STATE
  // A thread below its reserve may lack "can take one" for one cycle, the first after a
  // pending mode change has ended. The flag keeps that cycle for the one-expression form.
  logic [NumThreads-1:0] below_reserve;
  logic [NumThreads-1:0] reserve_waited_q;

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_reserve
    assign below_reserve[thread] = !strict_i && !mode_pending_i
        && (model_count[thread] < CountW'(Reserve));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserve_waited_q[thread] <= 1'b0;
      end else begin
        reserve_waited_q[thread] <= below_reserve[thread] && !credit_one_i[thread];
      end
    end
  end

  // ONE-EXPRESSION FORM
  for (genvar lane = 0; lane < NumThreads * LanesPerThread; lane++) begin : g_lane
    localparam int unsigned Thread = lane / LanesPerThread;
    localparam int unsigned Lane = lane % LanesPerThread;

    p_take_free :
    assert property (@(posedge clk_i)
        !rst_ni || !lane_take_i[Thread][Lane] || !model_held_q[lane_index_i[Thread][Lane]]);

    for (genvar other = lane + 1; other < NumThreads * LanesPerThread; other++) begin : g_other
      localparam int unsigned OtherThread = other / LanesPerThread;
      localparam int unsigned OtherLane = other % LanesPerThread;

      p_take_distinct :
      assert property (@(posedge clk_i)
          !rst_ni || !lane_take_i[Thread][Lane] || !lane_take_i[OtherThread][OtherLane]
          || (lane_index_i[Thread][Lane] != lane_index_i[OtherThread][OtherLane]));
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
    p_reserve_one :
    assert property (@(posedge clk_i)
        !rst_ni || !(reserve_waited_q[thread] && below_reserve[thread] && !credit_one_i[thread]));
    p_held_count :
    assert property (@(posedge clk_i) !rst_ni || (held_i[thread] == model_count[thread]));
  end

  p_free_vector :
  assert property (@(posedge clk_i) !rst_ni || (free_i == ~model_held_q));
  p_owner_vector :
  assert property (@(posedge clk_i)
      !rst_ni || ((owner_i & model_held_q) == (model_owner_q & model_held_q)));

  // TEMPORAL FORM
  // Left out under FORMAL, because read_slang takes only clocked assertions of one expression.
`ifndef FORMAL
  for (genvar lane = 0; lane < NumThreads * LanesPerThread; lane++) begin : g_lane_seq
    localparam int unsigned Thread = lane / LanesPerThread;
    localparam int unsigned Lane = lane % LanesPerThread;

    s_take_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_take_i[Thread][Lane] |-> !model_held_q[lane_index_i[Thread][Lane]]);

    for (genvar other = lane + 1; other < NumThreads * LanesPerThread; other++) begin : g_other
      localparam int unsigned OtherThread = other / LanesPerThread;
      localparam int unsigned OtherLane = other % LanesPerThread;

      s_take_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (lane_take_i[Thread][Lane] && lane_take_i[OtherThread][OtherLane])
          |-> (lane_index_i[Thread][Lane] != lane_index_i[OtherThread][OtherLane]));
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_seq
    s_reserve_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (below_reserve[thread] && !credit_one_i[thread])
        |=> (!below_reserve[thread] || credit_one_i[thread]));
    s_held_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_i[thread] == model_count[thread]);
  end

  s_free_vector :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i == ~model_held_q);
  s_owner_vector :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (owner_i & model_held_q) == (model_owner_q & model_held_q));
`endif

endmodule
