// One load-queue entry with its payload, wait state and drain hold.
module blsu_lq_entry
  import blsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION
    input logic                 alloc_i,
    input thread_t              alloc_thread_i,
    input logic                 alloc_gen_i,
    input rob_id_t              alloc_rob_id_i,
    input mem_size_e            alloc_size_i,
    input logic                 alloc_sign_i,
    input logic      [ImmW-1:0] alloc_imm_i,
    input pc_hash_t             alloc_pc_hash_i,
    input logic                 alloc_base_valid_i,
    input va_t                  alloc_va_i,
    input sq_vec_t              alloc_older_i,
    input logic                 alloc_ssit_hit_i,

    // STORE-SET PREDICTION
    input logic    pred_valid_i,
    input logic    pred_wait_i,
    input sq_idx_t pred_sq_index_i,

    // LATE BASE
    input logic base_write_i,
    input va_t  base_va_i,

    // FLUSH AND COMMIT
    input logic    [NumThreads-1:0] flush_valid_i,
    input rob_id_t [NumThreads-1:0] flush_rob_id_i,
    input logic                     commit_i,

    // PICK AND RESULT
    input logic                         pick_i,
    input logic                         result_valid_i,
    input logic                         result_done_i,
    input logic                         result_ready_i,
    input wait_reason_e                 result_reason_i,
    input logic         [QueueIdxW-1:0] result_tag_i,
    input logic                         result_clean_i,      // data without an exception
    input pa_t                          result_pa_i,
    input logic                         result_forwarded_i,
    input rob_id_t                      result_source_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the busy bit serves only the head-load hold
    input load_result_high_t            result_high_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // VIOLATION SEARCH
    /* verilator lint_off UNUSEDSIGNAL */  // SQ index and store PC are for the queue
    input store_resolve_t resolve_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input store_resolve_high_t resolve_high_i,

    // WAKE EVENTS
    input walk_mask_t [NumThreads-1:0] tlb_wake_i,
    input logic                        fill_valid_i,
    input mshr_idx_t                   fill_mshr_i,
    input logic       [NumThreads-1:0] mshr_freed_i,
    input logic       [NumThreads-1:0] csb_write_done_i,
    input sq_vec_t                     sq_data_arrive_i,
    input sq_vec_t                     sq_release_i,
    input sq_vec_t                     sq_addr_ready_i,

    // STATE
    output logic                 valid_o,
    output logic                 live_o,
    output logic                 kill_o,
    output logic                 base_valid_o,
    output thread_t              thread_o,
    output logic                 gen_o,
    output rob_id_t              rob_id_o,
    output mem_size_e            size_o,
    output logic                 sign_o,
    output logic      [ImmW-1:0] imm_o,
    output va_t                  va_o,
    output pc_hash_t             pc_hash_o,
    output sq_vec_t              older_o,

    // SNOOP VIEW
    output line_addr_t line_o,
    output logic       split_o,
    output line_addr_t line_high_o,
    output logic       clean_o,

    // ISSUE VIEW
    output logic ready_o,
    output logic replay_o,
    output logic pending_o,
    output logic capped_o,
    output logic flight_o,
    output logic waiting_o,
    output logic done_o,
    output logic miss_wait_o,
    output logic fill_wait_o,  // waits on the MSHR below
    output mshr_idx_t mshr_o,
    output logic storeset_wait_o,
    output logic store_wait_o,
    output logic violation_o,
    output logic release_o
);

  `include "blsu_assert.svh"

  typedef enum logic [2:0] {
    StateOperand = 3'd0,  // base missing
    StateReady   = 3'd1,
    StateFlight  = 3'd2,
    StateWait    = 3'd3,
    StateDone    = 3'd4
  } entry_state_e;

  // CONTROL STATE
  logic valid_q, valid_d;
  logic killed_q, killed_d;
  logic base_valid_q, base_valid_d;
  logic issued_q, issued_d;  // picked at least once
  logic mark_q;  // picked in the previous cycle
  logic ready_q, ready_d;
  logic hold_q, hold_d;  // SSIT hit, prediction on its way
  logic pred_due_q, pred_due_d;  // registered prediction due
  logic store_wait_q, store_wait_d;  // predicted store unresolved
  logic wait_start_q;  // store-set wait started in the previous cycle
  entry_state_e state_q, state_d;
  logic [DrainCountW-1:0] drain_q, drain_d;

  // PAYLOAD
  thread_t                      thread_q;
  logic                         gen_q;
  rob_id_t                      rob_id_q;
  mem_size_e                    size_q;
  logic                         sign_q;
  logic         [     ImmW-1:0] imm_q;
  va_t                          va_q;
  pc_hash_t                     pc_hash_q;
  sq_vec_t                      older_q;
  sq_idx_t                      store_index_q;
  wait_reason_e                 reason_q;
  logic         [QueueIdxW-1:0] tag_q;
  logic                         clean_q;
  pa_t                          pa_q;
  logic                         forwarded_q;
  rob_id_t                      source_q;
  logic                         split_q;  // second half recorded below
  word_addr_t                   word_high_q;
  logic                         forwarded_high_q;
  rob_id_t                      source_high_q;

  // KILL AND WAKE
  logic                         live;
  logic                         kill;
  logic                         wake;
  logic                         drain_end;

  assign live = valid_q && !killed_q;
  assign kill = live && flush_valid_i[thread_q] && rob_killed(rob_id_q, flush_rob_id_i[thread_q]);
  assign drain_end = killed_q && (drain_q == DrainCountW'(1'b1));

  blsu_lq_wake u_wake (
      .reason_i(reason_q),
      .tag_i   (tag_q),
      .thread_i(thread_q),
      .tlb_wake_i,
      .fill_valid_i,
      .fill_mshr_i,
      .mshr_freed_i,
      .csb_write_done_i,
      .sq_data_arrive_i,
      .sq_release_i,
      .wake_o  (wake)
  );

  // STORE-SET WAIT
  // The entry stays pickable while its prediction is on its way. The prediction comes from the
  // LQ's register two cycles after the allocation, and a store released in between has already
  // left the older-store mask. A load picked before the wait starts reads the wait flop in P2
  // and waits from its P3 result instead of writing back. Both checks read the SQ's registered
  // address-ready vector, so a store that writes its address in S2 lets the load be picked
  // from the cycle after S3.
  logic store_resolved;
  logic pred_take;

  assign store_resolved = sq_addr_ready_i[store_index_q] || sq_release_i[store_index_q];
  assign pred_take = pred_due_q && pred_valid_i && pred_wait_i && live && !kill
      && older_q[pred_sq_index_i] && !sq_release_i[pred_sq_index_i]
      && !sq_addr_ready_i[pred_sq_index_i];

  // NEXT STATE
  always_comb begin
    valid_d      = valid_q;
    killed_d     = killed_q;
    base_valid_d = base_valid_q;
    issued_d     = issued_q || pick_i;
    hold_d       = 1'b0;
    pred_due_d   = hold_q;
    store_wait_d = (store_wait_q && !store_resolved) || pred_take;
    state_d      = state_q;
    drain_d      = drain_q;
    release_o    = 1'b0;

    if (alloc_i) begin
      valid_d      = 1'b1;
      killed_d     = 1'b0;
      base_valid_d = alloc_base_valid_i;
      issued_d     = 1'b0;
      hold_d       = alloc_ssit_hit_i;
      pred_due_d   = 1'b0;
      store_wait_d = 1'b0;
      state_d      = alloc_base_valid_i ? StateReady : StateOperand;
      drain_d      = '0;
    end else if (killed_q) begin
      if (drain_end) begin
        valid_d   = 1'b0;
        killed_d  = 1'b0;
        release_o = 1'b1;
      end else begin
        drain_d = drain_q - DrainCountW'(1'b1);
      end
    end else if (kill) begin
      // A late base may still be on its way with this tag, so the entry is held until it drains.
      if (base_valid_q) begin
        valid_d   = 1'b0;
        release_o = 1'b1;
      end else begin
        killed_d = 1'b1;
        drain_d  = DrainCountW'(OperandDrainCycles - 1);
      end
    end else if (valid_q) begin
      if (mark_q) begin
        state_d = StateFlight;
      end else if (commit_i) begin
        valid_d   = 1'b0;
        release_o = 1'b1;
      end else if (base_write_i) begin
        base_valid_d = 1'b1;
        state_d      = StateReady;
      end else if (result_valid_i) begin
        if (result_done_i) begin
          state_d = StateDone;
        end else if (result_ready_i) begin
          state_d = StateReady;
        end else begin
          state_d = StateWait;
        end
      end else if (state_q == StateWait && wake) begin
        state_d = StateReady;
      end
    end
  end

  // The pick only clears the ready flop and sets the mark, which moves the state next cycle.
  assign ready_d = valid_d && !killed_d && state_d == StateReady && !store_wait_d && !pick_i;

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      killed_q     <= 1'b0;
      base_valid_q <= 1'b0;
      issued_q     <= 1'b0;
      mark_q       <= 1'b0;
      ready_q      <= 1'b0;
      hold_q       <= 1'b0;
      pred_due_q   <= 1'b0;
      store_wait_q <= 1'b0;
      wait_start_q <= 1'b0;
      state_q      <= StateOperand;
      drain_q      <= '0;
    end else begin
      valid_q      <= valid_d;
      killed_q     <= killed_d;
      base_valid_q <= base_valid_d;
      issued_q     <= issued_d;
      mark_q       <= pick_i;
      ready_q      <= ready_d;
      hold_q       <= hold_d;
      pred_due_q   <= pred_due_d;
      store_wait_q <= store_wait_d;
      wait_start_q <= pred_take;
      state_q      <= state_d;
      drain_q      <= drain_d;
    end
  end

  // PAYLOAD REGISTERS
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      thread_q <= alloc_thread_i;
      gen_q    <= alloc_gen_i;
      rob_id_q <= alloc_rob_id_i;
      size_q   <= alloc_size_i;
      sign_q   <= alloc_sign_i;
      imm_q    <= alloc_imm_i;
      pc_hash_q <= alloc_pc_hash_i;
      va_q     <= alloc_va_i;
      older_q  <= alloc_older_i;
    end else begin
      if (base_write_i) begin
        va_q <= base_va_i;
      end
      if (valid_q) begin
        older_q <= older_q & ~sq_release_i;
      end
    end
    if (pred_take) begin
      store_index_q <= pred_sq_index_i;
    end
    if (result_valid_i) begin
      reason_q    <= result_reason_i;
      tag_q       <= result_tag_i;
      clean_q     <= result_clean_i;
      pa_q        <= result_pa_i;
      forwarded_q <= result_forwarded_i;
      source_q    <= result_source_i;
      split_q          <= result_high_i.split;
      word_high_q      <= result_high_i.word;
      forwarded_high_q <= result_high_i.forwarded;
      source_high_q    <= result_high_i.source_rob_id;
    end
  end

  // VIOLATION MATCH
  // A load that forwarded from a store younger than the resolving one read the right bytes.
  // Each half of a split load and each half of a split store are compared on their own.
  function automatic logic half_overlap(word_addr_t load_word, byte_mask_t load_mask);
    logic first;
    logic second;
    first  = load_word == resolve_i.word && |(load_mask & resolve_i.mask);
    second = resolve_high_i.valid && load_word == resolve_high_i.word
        && |(load_mask & resolve_high_i.mask);
    return first || second;
  endfunction

  logic       younger;
  byte_mask_t mask_low;
  byte_mask_t mask_high;
  logic       hit_low;
  logic       hit_high;

  assign younger = rob_older(resolve_i.rob_id, rob_id_q);
  assign mask_low = size_mask(size_q, pa_q[WordOffW-1:0]);
  assign mask_high = split_high_mask(size_q, va_q[WordOffW-1:0]);
  assign hit_low = half_overlap(pa_q[PaW-1:WordOffW], mask_low)
      && !(forwarded_q && rob_older(resolve_i.rob_id, source_q));
  assign hit_high = split_q && half_overlap(word_high_q, mask_high)
      && !(forwarded_high_q && rob_older(resolve_i.rob_id, source_high_q));

  assign violation_o = resolve_i.valid && live && state_q == StateDone && clean_q
      && thread_q == resolve_i.thread && younger && (hit_low || hit_high);

  // OUTPUTS
  assign valid_o = valid_q;
  assign live_o = live;
  assign kill_o = kill;
  assign base_valid_o = base_valid_q;
  assign thread_o = thread_q;
  assign gen_o = gen_q;
  assign rob_id_o = rob_id_q;
  assign size_o = size_q;
  assign sign_o = sign_q;
  assign imm_o = imm_q;
  assign va_o = va_q;
  assign pc_hash_o = pc_hash_q;
  assign older_o = older_q;
  assign line_o = pa_q[PaW-1:LineOffW];
  assign split_o = split_q;
  assign line_high_o = word_high_q[WordAddrW-1:BankW];
  assign clean_o = clean_q;

  assign ready_o = ready_q;
  assign replay_o = live && issued_q;
  assign pending_o = live && state_q != StateDone;
  assign capped_o = live && (state_q inside {StateFlight, StateWait} || mark_q);
  assign flight_o = live && state_q == StateFlight;
  assign waiting_o = live && state_q == StateWait;
  assign done_o = live && state_q == StateDone;
  assign miss_wait_o = waiting_o && reason_q inside {WaitMiss, WaitNoMshr};
  assign fill_wait_o = waiting_o && reason_q == WaitMiss;
  assign mshr_o = mshr_idx_t'(tag_q);
  assign storeset_wait_o = wait_start_q;
  assign store_wait_o = store_wait_q;

  // ASSERTIONS
  // The assertions are disabled by the asynchronous reset, which Verilator reports as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
  `BLSU_ASSERT(a_alloc_free, alloc_i |-> !valid_q)
  `BLSU_ASSERT(a_killed_valid, killed_q |-> valid_q && !base_valid_q && state_q == StateOperand)
  `BLSU_ASSERT(
      a_drain_range,
      killed_q |-> drain_q >= DrainCountW'(1'b1) && drain_q < DrainCountW'(OperandDrainCycles))
  `BLSU_ASSERT(a_state_base, live && state_q != StateOperand |-> base_valid_q)
  `BLSU_ASSERT(a_operand_state, live && !base_valid_q |-> state_q == StateOperand)
  `BLSU_ASSERT(a_base_write_missing, base_write_i |-> live && !base_valid_q && !kill)
  `BLSU_ASSERT(a_pick_ready, pick_i |-> ready_o)
  `BLSU_ASSERT(a_mark_not_ready, mark_q |-> !ready_o)
  `BLSU_ASSERT(a_mark_state, mark_q && live |-> state_q == StateReady)
  `BLSU_ASSERT(a_ready_state, ready_o |-> live && state_q == StateReady && !store_wait_q)
  `BLSU_ASSERT(a_alloc_unmarked, alloc_i |-> !mark_q)
  `BLSU_ASSERT(a_pred_index, pred_take |-> pred_sq_index_i < sq_idx_t'(SqEntries))
  `BLSU_ASSERT(a_violation_clean, violation_o |-> !$isunknown({pa_q, forwarded_q, source_q}))
  `BLSU_ASSERT(a_split_crossing, result_valid_i |-> result_high_i.split == crosses_word(
                                 size_q, va_q[WordOffW-1:0]))
  `BLSU_ASSERT(a_result_flight, result_valid_i |-> flight_o && !kill)
  `BLSU_ASSERT(a_commit_done, commit_i |-> done_o && !kill)
  `BLSU_ASSERT(
      a_wait_reason,
      waiting_o |-> reason_q inside {WaitTlb, WaitMiss, WaitNoMshr, WaitFwdData, WaitPartial,
                                     WaitAtomic})
  `BLSU_ASSERT_KNOWN(a_valid_known, valid_q)
  `BLSU_COVER(c_drain_end, drain_end)
  `BLSU_COVER(c_kill_flight, kill && state_q == StateFlight)
  `BLSU_COVER(c_kill_wait, kill && state_q == StateWait)
  `BLSU_COVER(c_store_wait_end, store_wait_q && store_resolved && !kill)
  `BLSU_COVER(c_kill_marked, kill && mark_q)

endmodule
