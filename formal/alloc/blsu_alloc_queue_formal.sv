// Formal harness of one allocation queue and its property module.
module blsu_alloc_queue_formal
  import blsu_pkg::*;
#(
    parameter  int unsigned Entries = 8,
    parameter  int unsigned Reserve = 2,
    localparam int unsigned IndexW  = $clog2(Entries),
    localparam int unsigned CountW  = $clog2(Entries + 1)
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      mode_write_i,
    input logic                                      mode_value_i,
    input logic [NumThreads-1:0]                     pool_cap_i,
    input logic [NumThreads-1:0][LanesPerThread-1:0] lane_second_i,
    input logic [NumThreads-1:0][LanesPerThread-1:0] lane_take_i,
    input logic [   Entries-1:0]                     release_i
);

  localparam int unsigned Half = Entries / NumThreads;

  logic [NumThreads-1:0][LanesPerThread-1:0][IndexW-1:0] lane_index;
  logic [NumThreads-1:0][LanesPerThread-1:0] lane_gen;
  logic [NumThreads-1:0] credit_one;
  logic [NumThreads-1:0] credit_two;

  logic unused_gen;
  assign unused_gen = ^lane_gen;

  // MODE REGISTER
  // Mirrors the register block: a change waits until the queue is empty, and the
  // credits are gated while it waits.
  logic requested_q;
  logic strict_q;
  logic pending;
  logic quiet;

  assign pending = requested_q != strict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= 1'b0;
      strict_q    <= 1'b0;
    end else begin
      if (mode_write_i) begin
        requested_q <= mode_value_i;
      end
      if (pending && quiet) begin
        strict_q <= requested_q;
      end
    end
  end

  // UNIT UNDER PROOF
  blsu_alloc_queue #(
      .Entries(Entries),
      .Reserve(Reserve)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .strict_i      (strict_q),
      .mode_pending_i(pending),
      .pool_cap_i,
      .lane_second_i,
      .lane_take_i,
      .release_i,
      .lane_index_o  (lane_index),
      .lane_gen_o    (lane_gen),
      .credit_one_o  (credit_one),
      .credit_two_o  (credit_two)
  );

  // PROPERTIES
  // The reference model and the properties shared with the top-level testbench
  blsu_alloc_queue_sva #(
      .Entries(Entries),
      .Reserve(Reserve)
  ) u_sva (
      .clk_i,
      .rst_ni,
      .strict_i      (strict_q),
      .mode_pending_i(pending),
      .lane_take_i,
      .release_i,
      .lane_index_i  (lane_index),
      .credit_one_i  (credit_one),
      .free_i        (u_queue.free_q),
      .owner_i       (u_queue.owner_q),
      .held_i        (u_queue.held_q)
  );

  logic [NumThreads-1:0][1:0] take_count;

  assign quiet = u_sva.model_held_q == '0;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      take_count[thread] = '0;
      for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
        if (lane_take_i[thread][lane]) begin
          take_count[thread] = take_count[thread] + 2'd1;
        end
      end
    end
  end

  // ENVIRONMENT
  // Lanes follow the dispatch rules of the allocation unit: a lone take uses the
  // first candidate, two takes use both, and every take is covered by a credit
  // that the pending mode change has not gated.
  // The run starts in reset, which needs an initial value in this harness.
  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  a_start_in_reset :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  a_idle_in_reset :
  assume property (@(posedge clk_i) rst_ni || ((lane_take_i == '0) && (release_i == '0)));

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_env
    a_lane_candidates :
    assume property (@(posedge clk_i)
        !(lane_take_i[thread][0] && lane_take_i[thread][1])
        || (lane_second_i[thread][0] != lane_second_i[thread][1]));
    a_lone_first :
    assume property (@(posedge clk_i)
        (lane_take_i[thread] != 2'b01 || !lane_second_i[thread][0])
        && (lane_take_i[thread] != 2'b10 || !lane_second_i[thread][1]));
    a_take_one_credit :
    assume property (@(posedge clk_i)
        (take_count[thread] == 2'd0) || (credit_one[thread] && !pending));
    a_take_two_credit :
    assume property (@(posedge clk_i)
        (take_count[thread] != 2'd2) || (credit_two[thread] && !pending));
  end

  a_release_held :
  assume property (@(posedge clk_i) (release_i & ~u_sva.model_held_q) == '0);

  // SUPPORTING INVARIANTS
  // Induction needs the pool bound and, in strict mode, that each thread holds only
  // its own half. Both follow from the mode change waiting for an empty queue.
  logic [Entries-1:0] lower_half;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      lower_half[entry] = entry < Half;
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_support
    p_pool_bound :
    assert property (@(posedge clk_i)
        !rst_ni || (u_sva.model_count[thread] <= CountW'(Entries - Reserve)));
  end

  p_strict_halves :
  assert property (@(posedge clk_i)
      !rst_ni || !strict_q
      || ((u_sva.model_held_q & ((u_sva.model_owner_q & lower_half)
          | (~u_sva.model_owner_q & ~lower_half))) == '0));

  // COVER
  c_both_threads_two :
  cover property (@(posedge clk_i) rst_ni && (take_count[0] == 2'd2) && (take_count[1] == 2'd2));
  c_full :
  cover property (@(posedge clk_i) rst_ni && (u_sva.model_held_q == '1));
  c_strict_take :
  cover property (@(posedge clk_i) rst_ni && strict_q && (take_count[1] != 2'd0));

  // Temporal cover, for the random run only
`ifndef FORMAL
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_cover
    c_reserve_late :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        u_sva.below_reserve[thread] && !credit_one[thread] ##1 credit_one[thread]);
  end
`endif

endmodule
