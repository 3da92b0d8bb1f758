// Miss table: MSHR allocation with same-line merging, quotas, miss requests and fills.
module blsu_miss
  import blsu_pkg::*;
#(
    parameter int unsigned Requesters = 3
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  config_t                                     config_i,
    input  thread_t                                     slot_thread_i,
    input  mshr_req_t  [Requesters-1:0]                 req_i,
    output mshr_resp_t [Requesters-1:0]                 resp_o,
    output logic       [Requesters-1:0]                 fill_join_o,  // granted entry filled now
    input  logic       [NumThreads-1:0]                 claim_valid_i,  // strict mode, by an atomic
    input  line_addr_t [NumThreads-1:0]                 claim_line_i,
    input  logic       [NumThreads-1:0]                 claim_paused_i,  // its count stopped
    output logic                                        filled_o,  // a held entry is filled now
    output line_addr_t                                  filled_line_o,
    output logic                                        miss_valid_o,
    output miss_req_t                                   miss_o,
    input  logic                                        miss_ready_i,
    input  logic                                        fill_valid_i,
    input  mshr_idx_t                                   fill_mshr_i,
    output logic       [NumThreads-1:0]                 mshr_freed_o,  // by the fill, per thread
    output logic       [NumThreads-1:0][MshrCountW-1:0] mshr_count_o
);

  `include "blsu_assert.svh"

  localparam int unsigned RankW = $clog2(Requesters + 1);
  localparam int unsigned RequesterW = $clog2(Requesters);

  // TABLE
  mshr_vec_t                                     valid_q;
  mshr_vec_t                                     valid_d;
  mshr_vec_t                                     pending_q;  // miss request not sent yet
  mshr_vec_t                                     pending_d;
  line_addr_t [MshrEntries-1:0]                  line_q;
  thread_t    [MshrEntries-1:0]                  owner_q;
  miss_kind_e [MshrEntries-1:0]                  kind_q;
  logic       [MshrEntries-1:0][MshrEntries-1:0] older;  // [i][j]: i allocated before j

  // QUOTAS
  logic       [ NumThreads-1:0][ MshrCountW-1:0] quota;
  logic       [ NumThreads-1:0][ MshrCountW-1:0] held;
  mshr_vec_t  [ NumThreads-1:0]                  owned;

  // REQUEST MATCHING
  logic       [ Requesters-1:0]                  req_valid;
  mshr_vec_t  [ Requesters-1:0]                  table_hit;
  logic       [ Requesters-1:0]                  table_join;
  mshr_idx_t  [ Requesters-1:0]                  table_index;
  logic       [ Requesters-1:0]                  follower;
  logic       [ Requesters-1:0][      RankW-1:0] leader;
  logic       [ Requesters-1:0]                  group_own;
  logic       [ Requesters-1:0]                  alloc;
  mshr_idx_t  [ Requesters-1:0]                  alloc_index;
  mshr_vec_t                                     alloc_vec;
  logic       [ Requesters-1:0]                  free_avail;
  mshr_idx_t  [ Requesters-1:0]                  free_index;
  mshr_vec_t                                     upgrade;

  // MISS REQUEST
  mshr_vec_t                                     candidate;
  mshr_vec_t                                     oldest;
  mshr_idx_t                                     send_index;
  logic                                          send;

  mshr_vec_t  [ Requesters-1:0]                  unused_free_onehot;
  logic                                          unused_config;
  assign unused_config = ^{config_i.mode_pending,
                           config_i.replay_cap_0,
                           config_i.replay_cap_1,
                           config_i.predictor_enable,
                           config_i.predictor_clear,
                           config_i.predictor_interval};

  function automatic mshr_idx_t encode(mshr_vec_t onehot);
    mshr_idx_t index;
    index = '0;
    for (int e = 0; e < MshrEntries; e++) begin
      if (onehot[e]) begin
        index |= mshr_idx_t'(e);
      end
    end
    return index;
  endfunction

  function automatic logic [MshrCountW-1:0] clamp_quota(logic [MshrCountW-1:0] value);
    return (value > MshrCountW'(MshrQuotaMax)) ? MshrCountW'(MshrQuotaMax) : value;
  endfunction

  // QUOTAS AND HOLDINGS
  always_comb begin
    quota[0] = config_i.strict ? MshrCountW'(MshrQuotaStrict) : clamp_quota(config_i.mshr_quota_0);
    quota[1] = config_i.strict ? MshrCountW'(MshrQuotaStrict) : clamp_quota(config_i.mshr_quota_1);
    for (int t = 0; t < NumThreads; t++) begin
      for (int e = 0; e < MshrEntries; e++) begin
        owned[t][e] = valid_q[e] && (owner_q[e] == thread_t'(t));
      end
    end
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_held
    blsu_popcount #(
        .Width(MshrEntries)
    ) u_held (
        .clk_i,
        .rst_ni,
        .bits_i (owned[t]),
        .count_o(held[t])
    );
  end

  assign mshr_count_o = held;

  // FREED BY THE FILL
  // A strict-mode load without an MSHR waits for an entry of its own thread, because a wake-up
  // on the other thread's fill would move its pick with the other thread's traffic.
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      mshr_freed_o[t] = fill_valid_i && (!config_i.strict
          || (valid_q[fill_mshr_i] && (owner_q[fill_mshr_i] == thread_t'(t))));
    end
  end

  // FREE ENTRIES
  // The lowest free entries, one for each requester that may allocate
  blsu_find_first #(
      .Width(MshrEntries),
      .Count(Requesters)
  ) u_free (
      .clk_i,
      .rst_ni,
      .req_i   (~valid_q),
      .valid_o (free_avail),
      .onehot_o(unused_free_onehot),
      .index_o (free_index)
  );

  // TABLE MATCH
  // In strict mode a request matches only entries of its own thread.
  always_comb begin
    for (int r = 0; r < Requesters; r++) begin
      req_valid[r] = req_i[r].valid;
      for (int e = 0; e < MshrEntries; e++) begin
        table_hit[r][e] = valid_q[e] && (line_q[e] == req_i[r].line)
            && (!config_i.strict || (owner_q[e] == req_i[r].thread));
      end
      table_join[r]  = |table_hit[r];
      table_index[r] = encode(table_hit[r]);
    end
  end

  // SAME-CYCLE MERGE
  // The lowest requester on a line leads, and the others take its answer.
  always_comb begin
    group_own = '0;
    for (int r = 0; r < Requesters; r++) begin
      follower[r] = 1'b0;
      leader[r]   = RankW'(r);
      for (int q = r - 1; q >= 0; q--) begin
        if (req_i[q].valid && (req_i[q].line == req_i[r].line)
            && (!config_i.strict || (req_i[q].thread == req_i[r].thread))) begin
          follower[r] = 1'b1;
          leader[r]   = RankW'(q);
        end
      end
      if (req_i[r].valid && (req_i[r].kind == MissOwn)) begin
        group_own[RequesterW'(leader[r])] = 1'b1;
      end
    end
  end

  // FILL IN THE GRANT CYCLE
  // A request that joins the entry filled in this cycle is told so apart from its answer.
  // The compare uses the filled entry's line rather than the answer's index, which keeps
  // the same-cycle merge and the allocation ranks off the CSB's and the atomics unit's
  // path into the invalidation port.
  line_addr_t fill_line;
  thread_t    fill_owner;
  logic       fill_held;

  always_comb begin
    fill_line  = line_q[fill_mshr_i];
    fill_owner = owner_q[fill_mshr_i];
    fill_held  = fill_valid_i && valid_q[fill_mshr_i];
    for (int r = 0; r < Requesters; r++) begin
      fill_join_o[r] = req_i[r].valid && fill_held && (req_i[r].line == fill_line)
          && (!config_i.strict || (fill_owner == req_i[r].thread));
    end
  end

  assign filled_o      = fill_held;
  assign filled_line_o = fill_line;

  // ALLOCATION AND ANSWERS
  // Leaders that miss the table allocate in requester order, each within its thread's quota.
  always_comb begin
    logic [     RankW-1:0]                 rank;
    logic [NumThreads-1:0][MshrCountW-1:0] held_now;
    rank        = '0;
    held_now    = held;
    alloc       = '0;
    alloc_index = '0;
    resp_o      = '0;
    for (int r = 0; r < Requesters; r++) begin
      if (req_i[r].valid) begin
        if (follower[r]) begin
          resp_o[r] = resp_o[leader[r]];
        end else if (table_join[r]) begin
          resp_o[r].granted = 1'b1;
          resp_o[r].index   = table_index[r];
        end else if (free_avail[RequesterW'(rank)] && (held_now[req_i[r].thread] < quota[req_i[r].thread])) begin
          alloc[r]                  = 1'b1;
          alloc_index[r]            = free_index[RequesterW'(rank)];
          resp_o[r].granted         = 1'b1;
          resp_o[r].index           = free_index[RequesterW'(rank)];
          rank                      = rank + RankW'(1);
          held_now[req_i[r].thread] = held_now[req_i[r].thread] + MshrCountW'(1);
        end
      end
    end
  end

  // ALLOCATION ORDER
  blsu_age_matrix #(
      .Entries(MshrEntries),
      .Inserts(Requesters)
  ) u_age (
      .clk_i,
      .rst_ni,
      .insert_valid_i(alloc),
      .insert_index_i(alloc_index),
      .older_o       (older)
  );

  // LINE CLAIMS
  // Strict mode. An entry on a line that the other thread's atomic has claimed keeps its
  // request back until the claim ends, because its fill would move the line out of the
  // atomic's ways. Younger entries of the thread go out past it.
  mshr_vec_t claim_held;

  always_comb begin
    for (int e = 0; e < MshrEntries; e++) begin
      claim_held[e] = 1'b0;
      for (int t = 0; t < NumThreads; t++) begin
        if (claim_valid_i[t] && (owner_q[e] != thread_t'(t)) && (line_q[e] == claim_line_i[t])) begin
          claim_held[e] = 1'b1;
        end
      end
    end
  end

  // OLDEST PENDING REQUEST
  // In strict mode only the slot owner's entries may go out.
  always_comb begin
    for (int e = 0; e < MshrEntries; e++) begin
      candidate[e] = pending_q[e]
          && (!config_i.strict || ((owner_q[e] == slot_thread_i) && !claim_held[e]));
    end
  end

  blsu_pick_oldest #(
      .Entries(MshrEntries)
  ) u_oldest (
      .clk_i,
      .rst_ni,
      .req_i   (candidate),
      .older_i (older),
      .valid_o (miss_valid_o),
      .onehot_o(oldest),
      .index_o (send_index)
  );

  assign miss_o.mshr   = send_index;
  assign miss_o.line   = line_q[send_index];
  assign miss_o.thread = owner_q[send_index];
  assign miss_o.kind   = kind_q[send_index];
  assign send          = miss_valid_o && miss_ready_i;

  // KIND UPGRADE
  // An ownership request that joins a read entry turns it into an ownership miss, unless
  // the request has already left or is on the port now.
  always_comb begin
    upgrade = '0;
    for (int r = 0; r < Requesters; r++) begin
      if (req_i[r].valid && !follower[r] && table_join[r] && group_own[r]) begin
        upgrade[table_index[r]] = 1'b1;
      end
    end
    upgrade &= pending_q & ~oldest;
  end

  // NEXT TABLE STATE
  // A fill of a free entry is left over from before a reset and changes nothing.
  always_comb begin
    valid_d   = valid_q;
    pending_d = pending_q;
    alloc_vec = '0;

    if (fill_valid_i) begin
      valid_d[fill_mshr_i] = 1'b0;
    end

    if (send) begin
      pending_d[send_index] = 1'b0;
    end

    for (int r = 0; r < Requesters; r++) begin
      if (alloc[r]) begin
        valid_d[alloc_index[r]]   = 1'b1;
        pending_d[alloc_index[r]] = 1'b1;
        alloc_vec[alloc_index[r]] = 1'b1;
      end
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      pending_q <= '0;
    end else begin
      valid_q   <= valid_d;
      pending_q <= pending_d;
    end
  end

  // ENTRY FIELDS
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < MshrEntries; e++) begin
      if (upgrade[e]) begin
        kind_q[e] <= MissOwn;
      end
    end
    for (int r = 0; r < Requesters; r++) begin
      if (alloc[r]) begin
        line_q[alloc_index[r]]  <= req_i[r].line;
        owner_q[alloc_index[r]] <= req_i[r].thread;
        kind_q[alloc_index[r]]  <= group_own[r] ? MissOwn : MissRead;
      end
    end
  end

  // ASSERTIONS
  // The assertions are disabled by the asynchronous reset, which Verilator reports as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  logic      same_line_twice;
  logic      miss_held_q;
  miss_req_t miss_q;

  always_comb begin
    same_line_twice = 1'b0;
    for (int i = 0; i < MshrEntries; i++) begin
      for (int j = i + 1; j < MshrEntries; j++) begin
        if (valid_q[i] && valid_q[j] && (line_q[i] == line_q[j])
            && (!config_i.strict || (owner_q[i] == owner_q[j]))) begin
          same_line_twice = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_held_q <= 1'b0;
      miss_q      <= '0;
    end else begin
      miss_held_q <= miss_valid_o && !miss_ready_i && !config_i.strict;
      miss_q      <= miss_o;
    end
  end

  // counted cycles in a row that each pending entry has been kept back by a claim
  localparam int unsigned ClaimAgeW = $clog2(LineClaimCycles + 2);
  logic [MshrEntries-1:0][ClaimAgeW-1:0] claim_age_q;
  mshr_vec_t                             claim_counted;

  always_comb begin
    for (int e = 0; e < MshrEntries; e++) begin
      claim_counted[e] = 1'b0;
      for (int t = 0; t < NumThreads; t++) begin
        if (claim_valid_i[t] && !claim_paused_i[t] && (owner_q[e] != thread_t'(t))
            && (line_q[e] == claim_line_i[t])) begin
          claim_counted[e] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_age_q <= '0;
    end else begin
      for (int e = 0; e < MshrEntries; e++) begin
        if (!(pending_q[e] && claim_held[e] && config_i.strict)) begin
          claim_age_q[e] <= '0;
        end else if (claim_counted[e] && (claim_age_q[e] <= ClaimAgeW'(LineClaimCycles))) begin
          claim_age_q[e] <= claim_age_q[e] + ClaimAgeW'(1);
        end
      end
    end
  end

  // one entry per line, per thread in strict mode
  `BLSU_ASSERT(a_one_entry_per_line, !same_line_twice)

  // a fill of a held entry comes after its request has left
  `BLSU_ASSERT(a_fill_sent, (fill_valid_i && valid_q[fill_mshr_i]) |-> !pending_q[fill_mshr_i])
  `BLSU_ASSERT(a_pending_valid, (pending_q & ~valid_q) == '0)

  // in strict mode a fill frees an entry of exactly one thread
  `BLSU_ASSERT(a_freed_strict, config_i.strict |-> $onehot0(mshr_freed_o))

  // occupancy
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_assert
    `BLSU_ASSERT(a_held_shared, !config_i.strict |-> (held[t] <= MshrCountW'(MshrQuotaMax)))
    `BLSU_ASSERT(a_held_strict, config_i.strict |-> (held[t] <= MshrCountW'(MshrQuotaStrict)))
  end

  for (genvar r = 0; r < Requesters; r++) begin : g_req_assert
    `BLSU_ASSERT_ONEHOT0(a_table_hit_onehot, table_hit[r])
    `BLSU_ASSERT(a_grant_needs_request, resp_o[r].granted |-> req_i[r].valid)
    `BLSU_ASSERT(a_grant_names_entry,
                 resp_o[r].granted |-> (valid_q[resp_o[r].index] || alloc_vec[resp_o[r].index]))
    `BLSU_ASSERT(a_alloc_below_quota, alloc[r] |-> (held[req_i[r].thread] < quota[req_i[r].thread]))
    `BLSU_ASSERT(a_alloc_free, alloc[r] |-> !valid_q[alloc_index[r]])
    `BLSU_ASSERT_KNOWN(a_req_known, req_i[r].valid)
    `BLSU_ASSERT(a_fill_join_answer, fill_join_o[r] == (resp_o[r].granted && fill_held
                 && (resp_o[r].index == fill_mshr_i)))
  end

  // the miss port holds its request until taken, and in strict mode keeps to the slot
  `BLSU_ASSERT(a_miss_hold, miss_held_q |-> (miss_valid_o && (miss_o == miss_q)))
  `BLSU_ASSERT(a_miss_pending, miss_valid_o |-> pending_q[miss_o.mshr])
  `BLSU_ASSERT(a_miss_slot, (miss_valid_o && config_i.strict) |-> (miss_o.thread == slot_thread_i))

  // a claimed line's entry stays back, for at most LineClaimCycles counted cycles in a row
  `BLSU_ASSERT(a_claim_kept_back, (miss_valid_o && config_i.strict) |-> !claim_held[send_index])
  for (genvar e = 0; e < MshrEntries; e++) begin : g_claim_assert
    `BLSU_ASSERT(a_claim_hold_bound, claim_age_q[e] <= ClaimAgeW'(LineClaimCycles))
  end
  `BLSU_ASSERT(a_claim_strict, (|claim_valid_i) |-> config_i.strict)
  `BLSU_ASSERT_KNOWN(a_miss_known, miss_valid_o)

  `BLSU_COVER(c_same_cycle_merge, |(follower & req_valid))
  `BLSU_COVER(c_join, |(table_join & ~follower & req_valid))
  `BLSU_COVER(c_three_alloc, &alloc)
  `BLSU_COVER(c_upgrade, |upgrade)
  `BLSU_COVER(c_quota_refusal, req_i[0].valid && !resp_o[0].granted)
  `BLSU_COVER(c_claim_held, config_i.strict && |(pending_q & claim_held))
  `BLSU_COVER(c_claim_held_paused, config_i.strict && |(pending_q & claim_held & ~claim_counted))
`else
  logic unused_claim_paused;
  assign unused_claim_paused = ^claim_paused_i;
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
