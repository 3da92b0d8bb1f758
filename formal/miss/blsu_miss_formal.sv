// Formal harness of the miss table with a reference model of its entries.
module blsu_miss_formal
  import blsu_pkg::*;
#(
    parameter int unsigned Requesters = 3
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input config_t                    config_i,
    input thread_t                    slot_thread_i,
    input mshr_req_t [Requesters-1:0] req_i,
    input logic      [NumThreads-1:0] claim_valid_i,
    input line_addr_t [NumThreads-1:0] claim_line_i,
    input logic      [NumThreads-1:0] claim_paused_i,
    input logic                       miss_ready_i,
    input logic                       fill_valid_i,
    input mshr_idx_t                  fill_mshr_i
);

  localparam int unsigned LineCount = 4;

  mshr_resp_t [Requesters-1:0] resp;
  logic miss_valid;
  miss_req_t miss;
  logic [NumThreads-1:0] mshr_freed;
  logic [NumThreads-1:0][MshrCountW-1:0] mshr_count;

  // UNIT UNDER PROOF
  blsu_miss #(
      .Requesters(Requesters)
  ) u_miss (
      .clk_i,
      .rst_ni,
      .config_i,
      .slot_thread_i,
      .req_i,
      .resp_o      (resp),
      .claim_valid_i,
      .claim_line_i,
      .claim_paused_i,
      .miss_valid_o(miss_valid),
      .miss_o      (miss),
      .miss_ready_i,
      .fill_valid_i,
      .fill_mshr_i,
      .mshr_freed_o(mshr_freed),
      .mshr_count_o(mshr_count)
  );

  logic unused_outputs;
  assign unused_outputs = ^{mshr_freed, miss, mshr_count};

  // REFERENCE MODEL
  // Held marks an entry between its allocation and its fill, and sent one whose miss
  // request has been taken. A granted request is remembered with its line, so the next
  // cycle can check that its entry holds that line.
  mshr_vec_t held_q;
  mshr_vec_t sent_q;
  logic [Requesters-1:0] granted_q;
  mshr_idx_t [Requesters-1:0] granted_index_q;
  line_addr_t [Requesters-1:0] granted_line_q;
  logic [Requesters-1:0] granted_fill_q;  // its entry was filled in the grant cycle
  logic send;

  assign send = miss_valid && miss_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q          <= '0;
      sent_q          <= '0;
      granted_q       <= '0;
      granted_index_q <= '0;
      granted_line_q  <= '0;
      granted_fill_q  <= '0;
    end else begin
      if (fill_valid_i) begin
        held_q[fill_mshr_i] <= 1'b0;
        sent_q[fill_mshr_i] <= 1'b0;
      end
      if (send) begin
        sent_q[miss.mshr] <= 1'b1;
      end
      for (int r = 0; r < Requesters; r++) begin
        if (u_miss.alloc[r]) begin
          held_q[u_miss.alloc_index[r]] <= 1'b1;
          sent_q[u_miss.alloc_index[r]] <= 1'b0;
        end
        granted_q[r]       <= resp[r].granted;
        granted_index_q[r] <= resp[r].index;
        granted_line_q[r]  <= req_i[r].line;
        granted_fill_q[r]  <= fill_valid_i && (fill_mshr_i == resp[r].index);
      end
    end
  end

  // ENVIRONMENT
  // The L2 fills only entries whose request it has taken, or a free entry left over
  // from before a reset. The mode changes only after a cycle with an empty table and
  // no request, as the register block waits for every thread to be quiet.
  logic started;
  logic last_strict;

  blsu_formal_mode u_mode (
      .clk_i,
      .rst_ni,
      .strict_i (config_i.strict),
      .quiet_i  ((held_q == '0) && !req_i[0].valid && !req_i[1].valid && !req_i[2].valid),
      .started_o(started),
      .strict_o (last_strict)
  );

  a_fill_sent :
  assume property (@(posedge clk_i) !fill_valid_i || !held_q[fill_mshr_i] || sent_q[fill_mshr_i]);

  // An atomic claims a line only in strict mode
  a_claim_strict :
  assume property (@(posedge clk_i) (claim_valid_i == '0) || config_i.strict);

  // Four lines are enough to meet on a line and to miss it, and keep the proof small.
  for (genvar r = 0; r < Requesters; r++) begin : g_env
    a_few_lines :
    assume property (@(posedge clk_i) req_i[r].line < line_addr_t'(LineCount));
  end

  // NO DUPLICATE
  // One entry per line, per thread in strict mode
  for (genvar i = 0; i < MshrEntries; i++) begin : g_entry
    for (genvar j = i + 1; j < MshrEntries; j++) begin : g_other
      p_one_entry_per_line :
      assert property (@(posedge clk_i)
          !rst_ni || !held_q[i] || !held_q[j] || (u_miss.line_q[i] != u_miss.line_q[j])
          || (config_i.strict && (u_miss.owner_q[i] != u_miss.owner_q[j])));
    end
  end

  // NOTHING LOST
  // A granted request names an entry that holds its line until the fill, so the fill
  // wakes it. The entry's request leaves exactly once.
  for (genvar r = 0; r < Requesters; r++) begin : g_grant
    p_grant_holds_line :
    assert property (@(posedge clk_i)
        !rst_ni || !granted_q[r] || granted_fill_q[r]
        || (held_q[granted_index_q[r]] && (u_miss.line_q[granted_index_q[r]] == granted_line_q[r])));
  end

  p_send_once :
  assert property (@(posedge clk_i) !rst_ni || !send || (held_q[miss.mshr] && !sent_q[miss.mshr]));
  p_valid_matches :
  assert property (@(posedge clk_i) !rst_ni || (u_miss.valid_q == held_q));
  p_pending_matches :
  assert property (@(posedge clk_i) !rst_ni || (u_miss.pending_q == (held_q & ~sent_q)));

  // LINE CLAIMS
  // No request goes out for a line that the other thread claims
  logic miss_claimed;

  always_comb begin
    miss_claimed = 1'b0;
    for (int t = 0; t < NumThreads; t++) begin
      if (claim_valid_i[t] && (miss.thread != thread_t'(t)) && (miss.line == claim_line_i[t])) begin
        miss_claimed = 1'b1;
      end
    end
  end

  p_claim_kept_back :
  assert property (@(posedge clk_i) !rst_ni || !miss_valid || !miss_claimed);

  // SUPPORTING INVARIANTS
  for (genvar e = 0; e < MshrEntries; e++) begin : g_range
    p_line_range :
    assert property (@(posedge clk_i) !rst_ni || !held_q[e] || (u_miss.line_q[e] < line_addr_t'(LineCount)));
  end
  p_sent_held :
  assert property (@(posedge clk_i) !rst_ni || ((sent_q & ~held_q) == '0));
  p_quiet_strict :
  assert property (@(posedge clk_i) !rst_ni || !started || (config_i.strict == last_strict)
      || (held_q == '0));

  // COVER
  c_three_alloc :
  cover property (@(posedge clk_i) rst_ni && (u_miss.alloc == '1));
  c_join_sent :
  cover property (@(posedge clk_i) rst_ni && resp[0].granted && sent_q[resp[0].index]);
  c_claim_held :
  cover property (@(posedge clk_i) rst_ni && u_miss.pending_q[0] && u_miss.claim_held[0]
      && (u_miss.owner_q[0] == slot_thread_i));
  c_same_line_strict :
  cover property (@(posedge clk_i) rst_ni && config_i.strict && held_q[0] && held_q[1]
      && (u_miss.line_q[0] == u_miss.line_q[1]));

endmodule
