// Allocation queue properties of the proof, bound into every queue of the top-level testbench.
module blsu_alloc_queue_check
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
    input logic [NumThreads-1:0][LanesPerThread-1:0][IndexW-1:0] lane_index_o,
    input logic [NumThreads-1:0]                                 credit_one_o,
    input logic [   Entries-1:0]                                 free_q,
    input logic [   Entries-1:0]                                 owner_q,
    input logic [NumThreads-1:0][        CountW-1:0]             held_q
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
          model_held_d[lane_index_o[thread][lane]]  = 1'b1;
          model_owner_d[lane_index_o[thread][lane]] = thread[0];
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

  // EXCLUSIVE ALLOCATION
  for (genvar lane = 0; lane < NumThreads * LanesPerThread; lane++) begin : g_lane
    localparam int unsigned Thread = lane / LanesPerThread;
    localparam int unsigned Lane = lane % LanesPerThread;

    s_take_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_take_i[Thread][Lane] |-> !model_held_q[lane_index_o[Thread][Lane]]);

    for (genvar other = lane + 1; other < NumThreads * LanesPerThread; other++) begin : g_other
      localparam int unsigned OtherThread = other / LanesPerThread;
      localparam int unsigned OtherLane = other % LanesPerThread;

      s_take_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (lane_take_i[Thread][Lane] && lane_take_i[OtherThread][OtherLane])
          |-> (lane_index_o[Thread][Lane] != lane_index_o[OtherThread][OtherLane]));
    end
  end

  // RESERVE GUARANTEE
  logic [NumThreads-1:0] below_reserve;

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
    assign below_reserve[thread] = !strict_i && !mode_pending_i
        && (model_count[thread] < CountW'(Reserve));

    s_reserve_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (below_reserve[thread] && !credit_one_o[thread])
        |=> (!below_reserve[thread] || credit_one_o[thread]));

    s_held_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[thread] == model_count[thread]);
  end

  // ENTRY VECTORS
  s_free_vector :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q == ~model_held_q);
  s_owner_vector :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (owner_q & model_held_q) == (model_owner_q & model_held_q));

endmodule

bind blsu_alloc_queue blsu_alloc_queue_check #(
    .Entries(Entries),
    .Reserve(Reserve)
) u_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .strict_i      (strict_i),
    .mode_pending_i(mode_pending_i),
    .lane_take_i   (lane_take_i),
    .release_i     (release_i),
    .lane_index_o  (lane_index_o),
    .credit_one_o  (credit_one_o),
    .free_q        (free_q),
    .owner_q       (owner_q),
    .held_q        (held_q)
);
