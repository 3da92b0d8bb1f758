// Load queue: load entries, operand capture, wait states, flush and release.
module blsu_lq
  import blsu_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // strict mode is read only by an assertion
    input  config_t                                               config_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [  NumThreads-1:0][LanesPerThread-1:0] dispatch_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // store, atomic and fence fields belong to the SQ
    input  dispatch_op_t   [  NumThreads-1:0][LanesPerThread-1:0] dispatch_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lane_alloc_t    [  NumThreads-1:0][LanesPerThread-1:0] lane_alloc_i,
    input  logic           [  NumThreads-1:0][LanesPerThread-1:0] ssit_hit_i,
    input  ss_pred_t       [  NumThreads-1:0][LanesPerThread-1:0] pred_i,
    input  logic           [OperandPorts-1:0]                     operand_valid_i,
    input  operand_t       [OperandPorts-1:0]                     operand_i,
    input  logic           [  NumThreads-1:0]                     flush_valid_i,
    input  rob_id_t        [  NumThreads-1:0]                     flush_rob_id_i,
    input  logic           [  NumThreads-1:0][   CommitLanes-1:0] commit_valid_i,
    input  alloc_tag_t     [  NumThreads-1:0][   CommitLanes-1:0] commit_tag_i,
    input  sq_vec_t                                               sq_valid_i,
    input  sq_vec_t                                               sq_thread_i,
    input  sq_vec_t                                               sq_addr_ready_i,
    input  sq_vec_t                                               sq_release_i,
    input  sq_vec_t                                               sq_data_arrive_i,
    input  logic           [   LqEntries-1:0][     LqEntries-1:0] lq_older_i,
    output lq_vec_t                                               lq_ready_o,
    output lq_vec_t                                               lq_replay_o,
    output lq_vec_t                                               lq_thread_o,
    output logic           [   LqEntries-1:0][         BankW-1:0] lq_bank_o,
    output lq_vec_t                                               lq_split_o,
    output lq_vec_t                                               lq_pending_o,
    output lq_vec_t                                               lq_capped_o,
    output lq_vec_t                                               lq_store_wait_o,
    output logic           [  NumThreads-1:0]                     miss_waiting_o,
    input  lq_pick_t       [   LoadPipes-1:0]                     pick_i,
    output lq_read_t       [   LoadPipes-1:0]                     read_o,
    input  load_result_t   [   LoadPipes-1:0]                     result_i,
    input  load_result_high_t [LoadPipes-1:0]                     result_high_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the cause tells a clean writeback
    input  load_wb_t       [   LoadPipes-1:0]                     load_wb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  store_resolve_t                                        resolve_i,
    input  store_resolve_high_t                                   resolve_high_i,
    input  walk_mask_t     [  NumThreads-1:0]                     tlb_wake_i,
    input  logic                                                  fill_valid_i,
    input  mshr_idx_t                                             fill_mshr_i,
    input  logic           [  NumThreads-1:0]                     mshr_freed_i,
    /* verilator lint_off UNUSEDSIGNAL */  // read only by the head-load bound assertion
    input  line_addr_t                                            fill_line_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [  NumThreads-1:0]                     csb_write_done_i,
    input  line_addr_t                                            csb_write_line_i,
    input  logic                                                  inval_valid_i,     // accepted
    input  inval_t                                                inval_i,
    input  logic           [  NumThreads-1:0]                     rob_head_valid_i,
    input  rob_id_t        [  NumThreads-1:0]                     rob_head_i,
    input  thread_t                                               slot_thread_i,
    input  logic           [  NumThreads-1:0]                     head_kept_low_i,   // head's first half kept
    input  logic           [  NumThreads-1:0]                     head_kept_high_i,  // head's second half kept
    output logic                                                  head_hold_o,  // notice on inval_i held
    output lq_vec_t                                               head_retry_o,  // held head, retry not picked
    output logic           [  NumThreads-1:0]                     replay_valid_o,
    output replay_req_t    [  NumThreads-1:0]                     replay_o,
    output ss_train_t                                             train_o,
    output lq_vec_t                                               lq_release_o,
    output logic           [  NumThreads-1:0][      LqCountW-1:0] lq_count_o,
    output logic           [  NumThreads-1:0][      LqCountW-1:0] rq_count_o,
    output events_t        [  NumThreads-1:0]                     events_o
);

  `include "blsu_assert.svh"

  // The assertions are disabled by the asynchronous reset, which Verilator reports as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */

  // VA = base + sign-extended immediate. The upper bits are picked from the base and its two
  // neighbors, which do not depend on the immediate, so a late immediate read only feeds a
  // 12-bit add.
  function automatic va_t va_add(xdata_t base, logic [ImmW-1:0] imm);
    logic [      ImmW:0] low;
    logic [VaW-ImmW-1:0] high;
    logic [         1:0] carry_sign;
    low        = {1'b0, base[ImmW-1:0]} + {1'b0, imm};
    high       = base[VaW-1:ImmW];
    carry_sign = {low[ImmW], imm[ImmW-1]};
    case (carry_sign)
      2'b10:   high = high + (VaW - ImmW)'(1'b1);
      2'b01:   high = high - (VaW - ImmW)'(1'b1);
      default: high = high;
    endcase
    return {high, low[ImmW-1:0]};
  endfunction

  function automatic sq_vec_t sq_onehot(logic [QueueIdxW-1:0] index);
    sq_vec_t bits;
    bits = '0;
    for (int unsigned j = 0; j < SqEntries; j++) begin
      bits[j] = index == QueueIdxW'(j);
    end
    return bits;
  endfunction

  // ENTRY STATE
  lq_vec_t                              entry_alloc;
  lq_vec_t                              entry_valid;
  lq_vec_t                              entry_live;
  lq_vec_t                              entry_kill;
  lq_vec_t                              entry_base_valid;
  thread_t   [ LqEntries-1:0]           entry_thread;
  lq_vec_t                              entry_gen;
  rob_id_t   [ LqEntries-1:0]           entry_rob_id;
  mem_size_e [ LqEntries-1:0]           entry_size;
  lq_vec_t                              entry_sign;
  logic      [ LqEntries-1:0][ImmW-1:0] entry_imm;
  va_t       [ LqEntries-1:0]           entry_va;
  sq_vec_t   [ LqEntries-1:0]           entry_older;
  lq_vec_t                              entry_ready;
  lq_vec_t                              entry_replay;
  lq_vec_t                              entry_pending;
  lq_vec_t                              entry_capped;
  lq_vec_t                              entry_flight;
  lq_vec_t                              entry_waiting;
  lq_vec_t                              entry_done;
  lq_vec_t                              entry_miss_wait;
  lq_vec_t                              entry_fill_wait;
  mshr_idx_t [ LqEntries-1:0]           entry_mshr;
  lq_vec_t                              entry_storeset_wait;
  lq_vec_t                              entry_store_wait;
  lq_vec_t                              entry_violation;
  lq_vec_t                              entry_commit;
  pc_hash_t  [ LqEntries-1:0]           entry_pc_hash;
  lq_vec_t                              entry_release;

  // STORE QUEUE VIEW
  sq_vec_t   [NumThreads-1:0]           sq_own;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned j = 0; j < SqEntries; j++) begin
        sq_own[t][j] = sq_valid_i[j] && !sq_release_i[j] && sq_thread_i[j] == thread_t'(t);
      end
    end
  end

  // DISPATCH LANES
  logic    [NumThreads-1:0][LanesPerThread-1:0] lane_lq;
  lq_idx_t [NumThreads-1:0][LanesPerThread-1:0] lane_index;
  va_t     [NumThreads-1:0][LanesPerThread-1:0] lane_va;
  pc_hash_t [NumThreads-1:0][LanesPerThread-1:0] lane_pc_hash;
  sq_vec_t [NumThreads-1:0][LanesPerThread-1:0] lane_older;

  // Stores of the same thread in earlier lanes of this cycle are older than the load.
  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned l = 0; l < LanesPerThread; l++) begin
        lane_lq[t][l]    = lane_alloc_i[t][l].valid && !lane_alloc_i[t][l].tag.sq;
        lane_index[t][l] = lane_alloc_i[t][l].tag.index[LqIdxW-1:0];
        lane_va[t][l]    = va_add(dispatch_op_i[t][l].base, dispatch_op_i[t][l].imm);
        lane_pc_hash[t][l] = fold_pc(dispatch_op_i[t][l].pc);
        lane_older[t][l] = sq_own[t];
        for (int unsigned k = 0; k < l; k++) begin
          if (lane_alloc_i[t][k].valid && lane_alloc_i[t][k].tag.sq) begin
            lane_older[t][l] = lane_older[t][l] | sq_onehot(lane_alloc_i[t][k].tag.index);
          end
        end
      end
    end
  end

  // LATE BASE OPERANDS
  logic    [OperandPorts-1:0] operand_lq;
  logic    [OperandPorts-1:0] operand_match;
  logic    [OperandPorts-1:0] operand_accept;
  logic    [OperandPorts-1:0] operand_drop;
  lq_idx_t [OperandPorts-1:0] operand_index;
  va_t     [OperandPorts-1:0] operand_va;

  always_comb begin
    for (int unsigned p = 0; p < OperandPorts; p++) begin
      operand_lq[p] = operand_valid_i[p] && !operand_i[p].tag.sq;
      operand_index[p] = operand_i[p].tag.index[LqIdxW-1:0];
      operand_va[p] = va_add(operand_i[p].value, entry_imm[operand_index[p]]);
      operand_match[p] = operand_lq[p]
          && operand_i[p].kind == OperandBase
          && entry_live[operand_index[p]]
          && !entry_kill[operand_index[p]]
          && !entry_base_valid[operand_index[p]]
          && entry_gen[operand_index[p]] == operand_i[p].tag.gen
          && entry_thread[operand_index[p]] == operand_i[p].thread;
    end
    // Two ports on one entry is a protocol error. The lower port wins and the other is dropped.
    for (int unsigned p = 0; p < OperandPorts; p++) begin
      operand_accept[p] = operand_match[p];
      for (int unsigned q = 0; q < p; q++) begin
        if (operand_match[q] && operand_index[q] == operand_index[p]) begin
          operand_accept[p] = 1'b0;
        end
      end
      operand_drop[p] = operand_lq[p] && !operand_accept[p];
    end
  end

  // SAME-CYCLE WAKE AT THE RESULT
  // A pipe reports the wake of its SQ source in wake_seen, so the SQ vectors are left out here
  // to keep the SQ index decode off the path into the ready flops.
  logic [LoadPipes-1:0] result_wake;
  logic [LoadPipes-1:0] result_ready;
  logic [LoadPipes-1:0] result_clean;

  for (genvar p = 0; p < LoadPipes; p++) begin : g_result
    blsu_lq_wake u_wake (
        .reason_i(result_i[p].reason),
        .tag_i   (result_i[p].wake_tag),
        .thread_i(entry_thread[result_i[p].index]),
        .tlb_wake_i,
        .fill_valid_i,
        .fill_mshr_i,
        .mshr_freed_i,
        .csb_write_done_i,
        .sq_data_arrive_i('0),
        .sq_release_i    ('0),
        .wake_o  (result_wake[p])
    );

    assign result_ready[p] = result_i[p].wake_seen || result_wake[p];
    assign result_clean[p] = load_wb_i[p].cause == ExcNone;
  end

  // SNOOP VIEW
  line_addr_t [LqEntries-1:0] entry_line;
  lq_vec_t                    entry_split;
  line_addr_t [LqEntries-1:0] entry_line_high;
  lq_vec_t                    entry_clean;

  // STORE-SET PREDICTION
  // The prediction is registered before the entries take it, to keep the predictor's LFST
  // read and the entry's store check in different cycles. The predictions taken are kept one
  // more cycle for the event count.
  ss_pred_t [NumThreads-1:0][LanesPerThread-1:0] pred_q;
  logic     [NumThreads-1:0][LanesPerThread-1:0] pred_past_valid_q;
  lq_idx_t  [NumThreads-1:0][LanesPerThread-1:0] pred_past_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_q            <= '0;
      pred_past_valid_q <= '0;
    end else begin
      pred_q <= pred_i;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        for (int unsigned l = 0; l < LanesPerThread; l++) begin
          pred_past_valid_q[t][l] <= pred_q[t][l].valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned l = 0; l < LanesPerThread; l++) begin
        pred_past_index_q[t][l] <= pred_q[t][l].lq_index;
      end
    end
  end

  // ENTRIES
  for (genvar i = 0; i < LqEntries; i++) begin : g_entry
    logic         [NumThreads*LanesPerThread-1:0] alloc_match;
    thread_t                                      alloc_thread;
    logic                                         alloc_gen;
    rob_id_t                                      alloc_rob_id;
    mem_size_e                                    alloc_size;
    logic                                         alloc_sign;
    logic         [                     ImmW-1:0] alloc_imm;
    pc_hash_t                                     alloc_pc_hash;
    logic                                         alloc_base_valid;
    va_t                                          alloc_va;
    sq_vec_t                                      alloc_older;
    logic                                         alloc_ssit_hit;
    logic                                         pred_valid;
    logic                                         pred_wait;
    sq_idx_t                                      pred_sq_index;
    logic                                         base_write;
    va_t                                          base_va;
    logic                                         commit;
    logic                                         pick;
    logic                                         result_valid;
    logic                                         result_done;
    logic                                         result_wake_now;
    logic                                         result_clean_now;
    wait_reason_e                                 result_reason;
    logic         [                QueueIdxW-1:0] result_tag;
    pa_t                                          result_pa;
    logic                                         result_forwarded;
    rob_id_t                                      result_source;
    load_result_high_t                            result_high;

    always_comb begin
      alloc_match      = '0;
      alloc_thread     = '0;
      alloc_gen        = 1'b0;
      alloc_rob_id     = '0;
      alloc_size       = SizeByte;
      alloc_sign       = 1'b0;
      alloc_imm        = '0;
      alloc_pc_hash    = '0;
      alloc_base_valid = 1'b0;
      alloc_va         = '0;
      alloc_older      = '0;
      alloc_ssit_hit   = 1'b0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        for (int unsigned l = 0; l < LanesPerThread; l++) begin
          if (lane_lq[t][l] && lane_index[t][l] == lq_idx_t'(i)) begin
            alloc_match[t*LanesPerThread+l] = 1'b1;
            alloc_thread                    = thread_t'(t);
            alloc_gen                       = lane_alloc_i[t][l].tag.gen;
            alloc_rob_id                    = dispatch_op_i[t][l].rob_id;
            alloc_size                      = dispatch_op_i[t][l].size;
            alloc_sign                      = dispatch_op_i[t][l].sign;
            alloc_imm                       = dispatch_op_i[t][l].imm;
            alloc_pc_hash                   = lane_pc_hash[t][l];
            alloc_base_valid                = dispatch_op_i[t][l].base_valid;
            alloc_va                        = lane_va[t][l];
            alloc_older                     = lane_older[t][l];
            alloc_ssit_hit                  = ssit_hit_i[t][l];
          end
        end
      end

      pred_valid    = 1'b0;
      pred_wait     = 1'b0;
      pred_sq_index = '0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        for (int unsigned l = 0; l < LanesPerThread; l++) begin
          if (pred_q[t][l].valid && pred_q[t][l].lq_index == lq_idx_t'(i)) begin
            pred_valid    = 1'b1;
            pred_wait     = pred_q[t][l].wait_store;
            pred_sq_index = pred_q[t][l].sq_index;
          end
        end
      end

      base_write = 1'b0;
      base_va    = '0;
      for (int unsigned p = 0; p < OperandPorts; p++) begin
        if (operand_accept[p] && operand_index[p] == lq_idx_t'(i)) begin
          base_write = 1'b1;
          base_va    = operand_va[p];
        end
      end

      commit = 1'b0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        for (int unsigned c = 0; c < CommitLanes; c++) begin
          if (commit_valid_i[t][c] && !commit_tag_i[t][c].sq
              && commit_tag_i[t][c].index[LqIdxW-1:0] == lq_idx_t'(i)) begin
            commit = 1'b1;
          end
        end
      end

      pick = 1'b0;
      for (int unsigned p = 0; p < LoadPipes; p++) begin
        if (pick_i[p].valid && pick_i[p].index == lq_idx_t'(i)) begin
          pick = 1'b1;
        end
      end

      result_valid     = 1'b0;
      result_done      = 1'b0;
      result_wake_now  = 1'b0;
      result_clean_now = 1'b0;
      result_reason    = WaitNone;
      result_tag       = '0;
      result_pa        = '0;
      result_forwarded = 1'b0;
      result_source    = '0;
      result_high      = '0;
      for (int unsigned p = 0; p < LoadPipes; p++) begin
        if (result_i[p].valid && result_i[p].index == lq_idx_t'(i)) begin
          result_valid     = 1'b1;
          result_done      = result_i[p].outcome == LoadDone;
          result_wake_now  = result_ready[p];
          result_clean_now = result_clean[p];
          result_reason    = result_i[p].reason;
          result_tag       = result_i[p].wake_tag;
          result_pa        = result_i[p].pa;
          result_forwarded = result_i[p].forwarded;
          result_source    = result_i[p].source_rob_id;
          result_high      = result_high_i[p];
        end
      end
    end

    assign entry_alloc[i]  = |alloc_match;
    assign entry_commit[i] = commit;

    blsu_lq_entry u_entry (
        .clk_i,
        .rst_ni,
        .alloc_i           (entry_alloc[i]),
        .alloc_thread_i    (alloc_thread),
        .alloc_gen_i       (alloc_gen),
        .alloc_rob_id_i    (alloc_rob_id),
        .alloc_size_i      (alloc_size),
        .alloc_sign_i      (alloc_sign),
        .alloc_imm_i       (alloc_imm),
        .alloc_pc_hash_i   (alloc_pc_hash),
        .alloc_base_valid_i(alloc_base_valid),
        .alloc_va_i        (alloc_va),
        .alloc_older_i     (alloc_older),
        .alloc_ssit_hit_i  (alloc_ssit_hit),
        .pred_valid_i      (pred_valid),
        .pred_wait_i       (pred_wait),
        .pred_sq_index_i   (pred_sq_index),
        .base_write_i      (base_write),
        .base_va_i         (base_va),
        .flush_valid_i,
        .flush_rob_id_i,
        .commit_i          (commit),
        .pick_i            (pick),
        .result_valid_i    (result_valid),
        .result_done_i     (result_done),
        .result_ready_i    (result_wake_now),
        .result_reason_i   (result_reason),
        .result_tag_i      (result_tag),
        .result_clean_i    (result_clean_now),
        .result_pa_i       (result_pa),
        .result_forwarded_i(result_forwarded),
        .result_source_i   (result_source),
        .result_high_i     (result_high),
        .resolve_i,
        .resolve_high_i,
        .tlb_wake_i,
        .fill_valid_i,
        .fill_mshr_i,
        .mshr_freed_i,
        .csb_write_done_i,
        .sq_data_arrive_i,
        .sq_release_i,
        .sq_addr_ready_i,
        .valid_o           (entry_valid[i]),
        .live_o            (entry_live[i]),
        .kill_o            (entry_kill[i]),
        .base_valid_o      (entry_base_valid[i]),
        .thread_o          (entry_thread[i]),
        .gen_o             (entry_gen[i]),
        .rob_id_o          (entry_rob_id[i]),
        .size_o            (entry_size[i]),
        .sign_o            (entry_sign[i]),
        .imm_o             (entry_imm[i]),
        .va_o              (entry_va[i]),
        .pc_hash_o         (entry_pc_hash[i]),
        .older_o           (entry_older[i]),
        .line_o            (entry_line[i]),
        .split_o           (entry_split[i]),
        .line_high_o       (entry_line_high[i]),
        .clean_o           (entry_clean[i]),
        .ready_o           (entry_ready[i]),
        .replay_o          (entry_replay[i]),
        .pending_o         (entry_pending[i]),
        .capped_o          (entry_capped[i]),
        .flight_o          (entry_flight[i]),
        .waiting_o         (entry_waiting[i]),
        .done_o            (entry_done[i]),
        .miss_wait_o       (entry_miss_wait[i]),
        .fill_wait_o       (entry_fill_wait[i]),
        .mshr_o            (entry_mshr[i]),
        .storeset_wait_o   (entry_storeset_wait[i]),
        .store_wait_o      (entry_store_wait[i]),
        .violation_o       (entry_violation[i]),
        .release_o         (entry_release[i])
    );

    `BLSU_ASSERT_ONEHOT0(a_alloc_one_lane, alloc_match)
    `BLSU_ASSERT(a_alloc_not_released, entry_alloc[i] |-> !lq_release_o[i])
  end

  // ISSUE VECTORS
  always_comb begin
    for (int unsigned i = 0; i < LqEntries; i++) begin
      lq_thread_o[i] = entry_thread[i] == thread_t'(1);
      lq_bank_o[i]   = entry_va[i][LineOffW-1:WordOffW];
      lq_split_o[i]  = crosses_word(entry_size[i], entry_va[i][WordOffW-1:0]);
    end
  end

  assign lq_ready_o   = entry_ready;
  assign lq_replay_o  = entry_replay;
  assign lq_pending_o = entry_pending;
  assign lq_capped_o  = entry_capped;
  assign lq_store_wait_o = entry_store_wait;

  // READ PORTS
  // Bits of SQ entries freed this cycle are cleared on the way out, so the pipe never holds
  // a bit that a later allocation of that entry could reuse.
  for (genvar p = 0; p < LoadPipes; p++) begin : g_read
    assign read_o[p].thread = entry_thread[pick_i[p].index];
    assign read_o[p].rob_id = entry_rob_id[pick_i[p].index];
    assign read_o[p].va = entry_va[pick_i[p].index];
    assign read_o[p].size = entry_size[pick_i[p].index];
    assign read_o[p].sign = entry_sign[pick_i[p].index];
    assign read_o[p].older_stores = entry_older[pick_i[p].index] & ~sq_release_i;
  end

  // RECENT MISSES
  // With short fills a miss-streaming thread often has no load waiting at the moment of
  // a pick, so a miss in the last RecentMissCycles cycles also counts for the fair share.
  localparam int unsigned RecentMissCycles = 16;
  localparam int unsigned RecentW = $clog2(RecentMissCycles);

  logic [NumThreads-1:0][RecentW-1:0] miss_recent_d, miss_recent_q;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      miss_recent_d[t] = (miss_recent_q[t] != '0) ? miss_recent_q[t] - RecentW'(1) : '0;
      for (int unsigned p = 0; p < LoadPipes; p++) begin
        if (result_i[p].valid && result_i[p].outcome == LoadWait
            && result_i[p].reason inside {WaitMiss, WaitNoMshr}
            && entry_thread[result_i[p].index] == thread_t'(t)) begin
          miss_recent_d[t] = RecentW'(RecentMissCycles - 1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_recent_q <= '0;
    end else begin
      miss_recent_q <= miss_recent_d;
    end
  end

  // COUNTS
  lq_vec_t [NumThreads-1:0] of_thread;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned i = 0; i < LqEntries; i++) begin
        of_thread[t][i] = entry_thread[i] == thread_t'(t);
      end
      miss_waiting_o[t] = (miss_recent_q[t] != '0) || |(entry_miss_wait & of_thread[t]);
    end
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_count
    blsu_popcount #(
        .Width(LqEntries)
    ) u_lq_count (
        .clk_i,
        .rst_ni,
        .bits_i (entry_valid & of_thread[t]),
        .count_o(lq_count_o[t])
    );

    blsu_popcount #(
        .Width(LqEntries)
    ) u_rq_count (
        .clk_i,
        .rst_ni,
        .bits_i (entry_waiting & of_thread[t]),
        .count_o(rq_count_o[t])
    );
  end

  // VIOLATION SEARCH
  // Loads written back by the end of S2 did not see the store in their P3 search. Those are
  // exactly the done entries in S3, since a result moves its entry to done at the next edge.
  logic    found;
  lq_vec_t found_onehot;
  lq_idx_t found_index;
  logic    found_killed;
  logic    request_d;

  blsu_pick_oldest #(
      .Entries(LqEntries)
  ) u_oldest_violation (
      .clk_i,
      .rst_ni,
      .req_i   (entry_violation),
      .older_i (lq_older_i),
      .valid_o (found),
      .onehot_o(found_onehot),
      .index_o (found_index)
  );

  // A flush that kills the oldest match also kills every younger one of its thread.
  assign found_killed = |(found_onehot & entry_kill);
  assign request_d = found && !found_killed;

  // SNOOP MARK
  // Executed loads of a line that an accepted notice names, or that the other thread's write
  // changed, are marked in the notice cycle. The ROB head keeps its value.
  lq_vec_t snoop_exempt;
  lq_vec_t snoop_line;
  lq_vec_t snoop_mark;
  lq_vec_t snoop_q;

  always_comb begin
    for (int unsigned i = 0; i < LqEntries; i++) begin
      snoop_exempt[i] = rob_head_valid_i[entry_thread[i]]
          && rob_head_i[entry_thread[i]] == entry_rob_id[i];
      snoop_line[i] = inval_valid_i && (entry_line[i] == inval_i.line
          || entry_split[i] && entry_line_high[i] == inval_i.line);
      for (int unsigned u = 0; u < NumThreads; u++) begin
        if (csb_write_done_i[u] && entry_thread[i] != thread_t'(u)
            && (entry_line[i] == csb_write_line_i
            || entry_split[i] && entry_line_high[i] == csb_write_line_i)) begin
          snoop_line[i] = 1'b1;
        end
      end
    end
  end

  assign snoop_mark = snoop_line & entry_done & entry_clean & ~entry_commit & ~entry_kill
      & ~snoop_exempt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_q <= '0;
    end else begin
      snoop_q <= snoop_mark;
    end
  end

  // HEAD-LOAD HOLD
  // A notice between a head load's fill and its retry would make the retry miss again, so
  // notices of its lines are held over that gap. The head's MSHR and lines are registered
  // first, which keeps the head compare and the entry select off the path to inval_ready_o.
  localparam int unsigned HeadAgeW = $clog2(HeadHoldCycles + 1);
  localparam int unsigned StrictRetryCycles = 6;  // fill to the cycle after P3 in strict mode

  logic       [NumThreads-1:0]                record_valid_d, record_valid_q;
  logic       [NumThreads-1:0]                record_late_d, record_late_q;  // filled with its miss answer
  mshr_idx_t  [NumThreads-1:0]                record_mshr_d, record_mshr_q;
  lq_idx_t    [NumThreads-1:0]                record_index_d, record_index_q;
  line_addr_t [NumThreads-1:0]                record_line_d, record_line_q;
  logic       [NumThreads-1:0]                record_split_d, record_split_q;
  line_addr_t [NumThreads-1:0]                record_high_d, record_high_q;
  logic       [NumThreads-1:0]                head_start;
  logic       [NumThreads-1:0]                head_hold_d, head_hold_q;
  logic       [NumThreads-1:0][HeadAgeW-1:0]  head_age_d, head_age_q;
  lq_idx_t    [NumThreads-1:0]                head_index_q;
  line_addr_t [NumThreads-1:0]                head_line_q;
  logic       [NumThreads-1:0]                head_split_q;
  line_addr_t [NumThreads-1:0]                head_high_q;
  logic       [NumThreads-1:0]                head_picked_d, head_picked_q;  // retry picked in the hold
  logic       [NumThreads-1:0]                head_result_d, head_result_q;
  logic       [NumThreads-1:0]                head_busy_d, head_busy_q;
  logic       [NumThreads-1:0]                head_gone;
  logic       [NumThreads-1:0]                head_line_match;

  // Head record, from the waiting entry or from the P3 result of the cycle
  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      record_valid_d[t] = 1'b0;
      record_late_d[t]  = 1'b0;
      record_mshr_d[t]  = '0;
      record_index_d[t] = '0;
      record_line_d[t]  = '0;
      record_split_d[t] = 1'b0;
      record_high_d[t]  = '0;
      for (int unsigned i = 0; i < LqEntries; i++) begin
        if (snoop_exempt[i] && of_thread[t][i] && entry_fill_wait[i] && !entry_kill[i]
            && !(fill_valid_i && fill_mshr_i == entry_mshr[i])) begin
          record_valid_d[t] = 1'b1;
          record_mshr_d[t]  = entry_mshr[i];
          record_index_d[t] = lq_idx_t'(i);
          record_line_d[t]  = entry_line[i];
          record_split_d[t] = entry_split[i];
          record_high_d[t]  = entry_line_high[i];
        end
      end
      for (int unsigned p = 0; p < LoadPipes; p++) begin
        if (result_i[p].valid && result_i[p].outcome == LoadWait && result_i[p].reason == WaitMiss
            && snoop_exempt[result_i[p].index] && of_thread[t][result_i[p].index]
            && !entry_kill[result_i[p].index]) begin
          record_late_d[t]  = fill_valid_i && fill_mshr_i == mshr_idx_t'(result_i[p].wake_tag);
          record_valid_d[t] = !record_late_d[t];
          record_mshr_d[t]  = mshr_idx_t'(result_i[p].wake_tag);
          record_index_d[t] = result_i[p].index;
          record_line_d[t]  = result_i[p].pa[PaW-1:LineOffW];
          record_split_d[t] = result_high_i[p].split;
          record_high_d[t]  = result_high_i[p].word[WordAddrW-1:BankW];
        end
      end
    end
  end

  // The start is kept apart from the result terms below, which depend on the notice taken
  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      head_start[t] = record_late_q[t]
          || (record_valid_q[t] && fill_valid_i && fill_mshr_i == record_mshr_q[t]);
    end
  end

  // Hold per thread, ended in the cycle after a P3 result that is not busy. A result is busy
  // when either half was answered busy, also when the first half missed and the load now
  // waits on that fill, which starts the hold again.
  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      head_gone[t] = !entry_live[head_index_q[t]] || entry_kill[head_index_q[t]];

      // Only a pass picked after the start or the last busy answer is the retry. A start
      // wins over an end in the same cycle.
      head_picked_d[t] = head_picked_q[t] && !head_start[t] && !head_result_q[t];
      for (int unsigned p = 0; p < LoadPipes; p++) begin
        if (pick_i[p].valid
            && pick_i[p].index == (head_start[t] ? record_index_q[t] : head_index_q[t])) begin
          head_picked_d[t] = 1'b1;
        end
      end

      head_result_d[t] = 1'b0;
      head_busy_d[t]   = 1'b0;
      for (int unsigned p = 0; p < LoadPipes; p++) begin
        if (head_hold_q[t] && head_picked_q[t] && result_i[p].valid
            && result_i[p].index == head_index_q[t]) begin
          head_result_d[t] = 1'b1;
          head_busy_d[t]   = result_i[p].outcome == LoadWait
              && (result_i[p].reason == WaitBusy || result_high_i[p].busy);
        end
      end

      head_hold_d[t] = head_hold_q[t];
      head_age_d[t]  = head_age_q[t];
      if (head_start[t]) begin
        head_hold_d[t] = 1'b1;
        head_age_d[t]  = HeadAgeW'(1);
      end else if (head_hold_q[t]) begin
        if (head_gone[t] || (head_result_q[t] && !head_busy_q[t])) begin
          head_hold_d[t] = 1'b0;
        end else if (head_result_q[t]) begin
          head_age_d[t] = HeadAgeW'(1);
        end else if (head_age_q[t] == HeadAgeW'(HeadHoldCycles)) begin
          head_hold_d[t] = 1'b0;
        end else begin
          head_age_d[t] = head_age_q[t] + HeadAgeW'(1);
        end
      end
    end
  end

  // The fill cycle is held as well, since a notice taken with the fill removes the line. A
  // kept half reads nothing the hold protects, so its line is not held. In strict mode a
  // notice comes in the slots of the thread whose ways hold the line, and only the head's
  // own slots are held, so a line in the other thread's ways never waits on this thread.
  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      head_line_match[t] = ((head_start[t] && (!head_kept_low_i[t] && record_line_q[t] == inval_i.line
          || record_split_q[t] && !head_kept_high_i[t] && record_high_q[t] == inval_i.line))
          || (head_hold_q[t] && (!head_kept_low_i[t] && head_line_q[t] == inval_i.line
          || head_split_q[t] && !head_kept_high_i[t] && head_high_q[t] == inval_i.line)))
          && (!config_i.strict || slot_thread_i == thread_t'(t));
    end
  end

  assign head_hold_o = |head_line_match;

  // The issue unit lets the held head go ahead until its retry is picked
  always_comb begin
    head_retry_o = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (head_hold_q[t] && !head_picked_q[t]) begin
        head_retry_o[head_index_q[t]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= '0;
      record_late_q  <= '0;
      head_hold_q    <= '0;
      head_age_q     <= '0;
      head_picked_q  <= '0;
      head_result_q  <= '0;
      head_busy_q    <= '0;
    end else begin
      record_valid_q <= record_valid_d;
      record_late_q  <= record_late_d;
      head_hold_q    <= head_hold_d;
      head_age_q     <= head_age_d;
      head_picked_q  <= head_picked_d;
      head_result_q  <= head_result_d;
      head_busy_q    <= head_busy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    record_mshr_q  <= record_mshr_d;
    record_index_q <= record_index_d;
    record_line_q  <= record_line_d;
    record_split_q <= record_split_d;
    record_high_q  <= record_high_d;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (head_start[t]) begin
        head_index_q[t] <= record_index_q[t];
        head_line_q[t]  <= record_line_q[t];
        head_split_q[t] <= record_split_q[t];
        head_high_q[t]  <= record_high_q[t];
      end
    end
  end

  // SNOOP REQUEST
  // The oldest marked load that is not committing now is named, so a commit in the request
  // cycle never hides a younger marked load. A flush that kills it kills the younger ones too.
  logic    [NumThreads-1:0] snoop_found;
  lq_vec_t [NumThreads-1:0] snoop_onehot;
  lq_idx_t [NumThreads-1:0] snoop_index;
  logic    [NumThreads-1:0] snoop_request;
  rob_id_t [NumThreads-1:0] snoop_rob_id;

  for (genvar t = 0; t < NumThreads; t++) begin : g_snoop
    blsu_pick_oldest #(
        .Entries(LqEntries)
    ) u_oldest_snoop (
        .clk_i,
        .rst_ni,
        .req_i   (snoop_q & of_thread[t] & ~entry_commit),
        .older_i (lq_older_i),
        .valid_o (snoop_found[t]),
        .onehot_o(snoop_onehot[t]),
        .index_o (snoop_index[t])
    );

    assign snoop_request[t] = snoop_found[t] && !(|(snoop_onehot[t] & entry_kill));
    assign snoop_rob_id[t]  = entry_rob_id[snoop_index[t]];
  end

  // REPLAY REQUEST AND TRAINING
  logic    request_q;
  thread_t request_thread_q;
  rob_id_t request_rob_id_q;
  lq_idx_t request_index_q;
  pc_hash_t request_load_hash_q;
  pc_hash_t request_store_hash_q;
  rob_id_t request_store_rob_id_q;
  logic    request_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
    end else begin
      request_q <= request_d;
    end
  end

  always_ff @(posedge clk_i) begin
    request_thread_q       <= resolve_i.thread;
    request_rob_id_q       <= entry_rob_id[found_index];
    request_index_q        <= found_index;
    request_load_hash_q    <= entry_pc_hash[found_index];
    request_store_hash_q   <= resolve_i.pc_hash;
    request_store_rob_id_q <= resolve_i.rob_id;
  end

  assign request_live = request_q && !(flush_valid_i[request_thread_q] && rob_killed(
      request_rob_id_q, flush_rob_id_i[request_thread_q]
  ));

  // Of a violation and a snoop request of one thread, the older is sent. Its flush kills the
  // other load as well.
  logic [NumThreads-1:0] violation_request;
  logic [NumThreads-1:0] snoop_first;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      violation_request[t] = request_live && request_thread_q == thread_t'(t);
      snoop_first[t] = snoop_request[t] &&
          !(violation_request[t] && !rob_older(snoop_rob_id[t], request_rob_id_q));
      replay_valid_o[t] = violation_request[t] || snoop_request[t];
      replay_o[t].rob_id = snoop_first[t] ? snoop_rob_id[t] : request_rob_id_q;
      replay_o[t].reason = snoop_first[t] ? ReplaySnoop : ReplayViolation;
    end
  end

  assign train_o.valid    = request_live && !snoop_first[request_thread_q];
  assign train_o.thread   = request_thread_q;
  assign train_o.load_pc_hash  = request_load_hash_q;
  assign train_o.store_pc_hash = request_store_hash_q;

  // RELEASE AND EVENTS
  lq_vec_t                  release_q;
  events_t [NumThreads-1:0] events_d;
  events_t [NumThreads-1:0] events_q;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      events_d[t] = '0;
      events_d[t].violation = violation_request[t] && !snoop_first[t];
      events_d[t].snoop_replay = snoop_first[t];
      for (int unsigned l = 0; l < LanesPerThread; l++) begin
        if (pred_past_valid_q[t][l] && entry_storeset_wait[pred_past_index_q[t][l]]) begin
          events_d[t].storeset_wait = events_d[t].storeset_wait + 2'd1;
        end
      end
      for (int unsigned p = 0; p < OperandPorts; p++) begin
        if (operand_drop[p] && operand_i[p].thread == thread_t'(t)) begin
          events_d[t].dropped_operand = events_d[t].dropped_operand + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
      events_q  <= '0;
    end else begin
      release_q <= entry_release;
      events_q  <= events_d;
    end
  end

  assign lq_release_o = release_q;
  assign events_o = events_q;

  // ASSERTIONS
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_assert
    for (genvar l = 0; l < LanesPerThread; l++) begin : g_lane
      `BLSU_ASSERT(a_lane_not_flushed, lane_alloc_i[t][l].valid |-> !flush_valid_i[t])
      `BLSU_ASSERT(a_lane_dispatched,
                   lane_alloc_i[t][l].valid |-> dispatch_valid_i[t][l]
                   && lane_alloc_i[t][l].tag.sq == is_sq_op(
                       dispatch_op_i[t][l].op
                   ))
    end
    for (genvar c = 0; c < CommitLanes; c++) begin : g_commit
      `BLSU_ASSERT(a_commit_live,
                   commit_valid_i[t][c] && !commit_tag_i[t][c].sq |->
                   entry_done[commit_tag_i[t][c].index[LqIdxW-1:0]]
                   && entry_gen[commit_tag_i[t][c].index[LqIdxW-1:0]] == commit_tag_i[t][c].gen
                   && entry_thread[commit_tag_i[t][c].index[LqIdxW-1:0]] == thread_t'(t))
    end
    `BLSU_ASSERT(a_rq_within_lq, rq_count_o[t] <= lq_count_o[t])
    `BLSU_ASSERT(a_storeset_waits_counted,
                 $countones(entry_storeset_wait & of_thread[t]) == int'(events_d[t].storeset_wait))
  end

  for (genvar p = 0; p < LoadPipes; p++) begin : g_pipe_assert
    `BLSU_ASSERT(a_pick_ready, pick_i[p].valid |-> lq_ready_o[pick_i[p].index])
    `BLSU_ASSERT(a_no_ready_after_pick,
                 $past(pick_i[p].valid) |-> !lq_ready_o[$past(pick_i[p].index)])
    `BLSU_ASSERT(
        a_result_flight,
        result_i[p].valid |-> entry_flight[result_i[p].index] && !entry_kill[result_i[p].index])
    `BLSU_ASSERT(a_result_reason,
                 result_i[p].valid && result_i[p].outcome == LoadWait |->
                 result_i[p].reason inside {WaitTlb, WaitMiss, WaitNoMshr, WaitFwdData, WaitPartial,
                                            WaitAtomic, WaitBusy, WaitSnoop, WaitStoreSet})
    `BLSU_ASSERT_KNOWN(a_read_known, pick_i[p].valid ? read_o[p] : '0)
    `BLSU_COVER(c_wake_at_result,
                result_i[p].valid && result_i[p].outcome == LoadWait && result_i[p].reason != WaitBusy
                && result_wake[p] && !result_i[p].wake_seen)
    for (genvar q = p + 1; q < LoadPipes; q++) begin : g_pair
      `BLSU_ASSERT(a_picks_apart,
                   pick_i[p].valid && pick_i[q].valid |-> pick_i[p].index != pick_i[q].index
                   && lq_bank_o[pick_i[p].index] != lq_bank_o[pick_i[q].index])
      `BLSU_ASSERT(
          a_results_apart,
          result_i[p].valid && result_i[q].valid |-> result_i[p].index != result_i[q].index)
    end
  end

  for (genvar p = 0; p < OperandPorts; p++) begin : g_operand_assert
    for (genvar q = p + 1; q < OperandPorts; q++) begin : g_pair
      `BLSU_ASSERT(a_operands_apart,
                   operand_lq[p] && operand_lq[q] |-> operand_index[p] != operand_index[q])
    end
  end

  `BLSU_ASSERT(a_count_bound, lq_count_o[0] + lq_count_o[1] <= LqCountW'(LqEntries))
  `BLSU_ASSERT_ONEHOT0(a_one_violation, violation_request)
  `BLSU_ASSERT(a_found_thread, found |-> entry_thread[found_index] == resolve_i.thread && rob_older(
                               resolve_i.rob_id, entry_rob_id[found_index]))
  `BLSU_ASSERT(a_request_younger, request_q |-> rob_older(request_store_rob_id_q, request_rob_id_q))
  `BLSU_ASSERT(
      a_request_entry,
      request_live |-> entry_live[request_index_q] && entry_done[request_index_q] && entry_rob_id[request_index_q] == request_rob_id_q && entry_thread[request_index_q] == request_thread_q)
  `BLSU_ASSERT(a_violation_uncommitted, (entry_violation & entry_commit) == '0)
  `BLSU_ASSERT(a_request_uncommitted, request_q |-> !entry_commit[request_index_q])
  `BLSU_ASSERT_KNOWN(a_replay_known, replay_valid_o)

  for (genvar t = 0; t < NumThreads; t++) begin : g_snoop_assert
    `BLSU_ASSERT(a_snoop_not_committed_before,
                 snoop_found[t] |-> (snoop_onehot[t] & $past(entry_commit)) == '0)
    `BLSU_ASSERT(a_snoop_not_committing, (snoop_onehot[t] & entry_commit) == '0)
    `BLSU_ASSERT(a_snoop_not_head,
                 replay_valid_o[t] && replay_o[t].reason == ReplaySnoop |-> !($past(
                     rob_head_valid_i[t]
                 ) && replay_o[t].rob_id == $past(
                     rob_head_i[t]
                 )))
    `BLSU_ASSERT(a_snoop_entry,
                 snoop_found[t] |-> entry_done[snoop_index[t]]
                 && entry_thread[snoop_index[t]] == thread_t'(t))
    `BLSU_ASSERT(a_oldest_sent,
                 violation_request[t] && snoop_request[t] |-> !rob_older(
                     request_rob_id_q, replay_o[t].rob_id
                 ) && !rob_older(
                     snoop_rob_id[t], replay_o[t].rob_id
                 ))
    `BLSU_COVER(c_snoop_request, snoop_first[t])
    `BLSU_COVER(c_snoop_beats_violation, snoop_first[t] && violation_request[t])
    `BLSU_COVER(c_violation_beats_snoop, snoop_request[t] && !snoop_first[t])
    `BLSU_COVER(c_snoop_commit_skipped, |(snoop_q & of_thread[t] & entry_commit) && snoop_found[t])
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_head_assert
    `BLSU_ASSERT(a_head_hold_bound, head_hold_q[t] |-> head_age_q[t] <= HeadAgeW'(HeadHoldCycles))
    `BLSU_ASSERT(a_head_record_one, !(record_valid_q[t] && record_late_q[t]))
    `BLSU_COVER(c_head_hold_started, head_start[t])
  end

`ifndef SYNTHESIS
  // A retry that reads within the hold finds the line it waits on, since the hold keeps
  // notices of it away. A load that crosses a line may miss once on its other line, because
  // it waits on one fill at a time, but never while that half is kept. In strict mode a fill
  // of the other thread moves a line out of the head's ways without a notice. A miss is then
  // left out after such a fill of the waited line from its fill on, or of the unkept other
  // line from the load's last pass on, in either case up to the retry's read. A notice of an
  // unkept line taken after a hold reached its limit allows one more miss. A retry answered
  // with no free MSHR is checked but not counted, because the miss it reports is made again
  // when an MSHR frees.
  logic       [NumThreads-1:0] other_fill;  // strict mode, a fill not of this thread
  line_addr_t                  fill_line_q;
  line_addr_t [NumThreads-1:0] wait_line_d, wait_line_q;  // line of the fill that started the hold
  logic       [NumThreads-1:0] wait_moved_d, wait_moved_q;
  lq_vec_t                     pass_moved_low_d, pass_moved_low_q;  // since the entry's last pass
  lq_vec_t                     pass_moved_high_d, pass_moved_high_q;
  logic       [NumThreads-1:0] head_crossing;  // its halves lie on two lines
  logic       [NumThreads-1:0] wait_low;  // the first half's line is the waited line
  logic       [NumThreads-1:0] other_kept;  // the half not on the waited line
  logic       [NumThreads-1:0] other_moved;
  logic       [NumThreads-1:0] retry_miss_d, retry_miss_q;
  logic       [NumThreads-1:0] retry_granted_d, retry_granted_q;  // the miss has an MSHR
  logic       [NumThreads-1:0] retry_exempt_d, retry_exempt_q;
  logic       [NumThreads-1:0] retry_may_miss_d, retry_may_miss_q;  // crossing, other half unkept
  logic       [NumThreads-1:0] retry_missed_d, retry_missed_q;  // a retry of this head missed before
  logic       [NumThreads-1:0] busy_wait_d, busy_wait_q;  // busy answer, the other half waits
  logic       [NumThreads-1:0] restart_wait_d, restart_wait_q;  // hold restarted by such an answer
  logic       [NumThreads-1:0] hold_lapsed;  // the hold ends at its limit with no retry
  logic       [NumThreads-1:0] lapse_open_d, lapse_open_q;  // from a lapse to the next start
  logic       [NumThreads-1:0] lapse_notice;  // a notice of an unkept line after a lapse

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      other_fill[t] = config_i.strict && fill_valid_i && !mshr_freed_i[t];
    end
  end

  // Other-thread fills of each entry's lines since its last P3 result, which are the lines of
  // that pass. A fill in the result cycle comes after the pass's read.
  always_comb begin
    for (int unsigned i = 0; i < LqEntries; i++) begin
      pass_moved_low_d[i] = pass_moved_low_q[i]
          || (other_fill[entry_thread[i]] && fill_line_i == entry_line[i]);
      pass_moved_high_d[i] = pass_moved_high_q[i] || (other_fill[entry_thread[i]]
          && entry_split[i] && fill_line_i == entry_line_high[i]);
      for (int unsigned p = 0; p < LoadPipes; p++) begin
        if (result_i[p].valid && result_i[p].index == lq_idx_t'(i)) begin
          pass_moved_low_d[i] = other_fill[entry_thread[i]]
              && fill_line_i == result_i[p].pa[PaW-1:LineOffW];
          pass_moved_high_d[i] = other_fill[entry_thread[i]] && result_high_i[p].split
              && fill_line_i == result_high_i[p].word[WordAddrW-1:BankW];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      wait_line_d[t] = wait_line_q[t];
      if (head_start[t]) begin
        wait_line_d[t] = record_late_q[t] ? fill_line_q : fill_line_i;
      end
      wait_moved_d[t] = (wait_moved_q[t] && !head_start[t])
          || ((head_start[t] || head_hold_q[t]) && other_fill[t] && fill_line_i == wait_line_d[t]);

      // Taken in the result cycle, from the kept word the pass used and the fills up to its
      // read. After a busy answer the half on the waited line can be the kept one, and the
      // first miss then falls on the other line.
      head_crossing[t] = head_split_q[t] && head_high_q[t] != head_line_q[t];
      wait_low[t] = wait_line_q[t] == head_line_q[t];
      other_kept[t] = wait_low[t] ? head_kept_high_i[t] : head_kept_low_i[t];
      other_moved[t] = wait_low[t] ? pass_moved_high_q[head_index_q[t]]
          : pass_moved_low_q[head_index_q[t]];

      retry_miss_d[t] = 1'b0;
      retry_granted_d[t] = 1'b0;
      busy_wait_d[t] = 1'b0;
      for (int unsigned p = 0; p < LoadPipes; p++) begin
        if (head_hold_q[t] && head_picked_q[t] && result_i[p].valid
            && result_i[p].index == head_index_q[t] && result_i[p].outcome == LoadWait) begin
          retry_miss_d[t] = result_i[p].reason inside {WaitMiss, WaitNoMshr};
          retry_granted_d[t] = result_i[p].reason == WaitMiss;
          busy_wait_d[t] = result_high_i[p].busy && result_i[p].reason != WaitBusy;
        end
      end

      // The retry after such a busy answer comes when the other half's wait ends
      restart_wait_d[t] = !head_start[t] && (head_result_q[t] ? busy_wait_q[t] : restart_wait_q[t]);
      retry_exempt_d[t] = wait_moved_q[t] || (head_crossing[t] && !other_kept[t] && other_moved[t]);
      retry_may_miss_d[t] = head_crossing[t] && !other_kept[t];

      hold_lapsed[t] = head_hold_q[t] && !head_start[t] && !head_gone[t] && !head_result_q[t]
          && head_age_q[t] == HeadAgeW'(HeadHoldCycles);
      lapse_open_d[t] = !head_start[t] && !head_gone[t] && (lapse_open_q[t] || hold_lapsed[t]);
      lapse_notice[t] = lapse_open_q[t] && inval_valid_i
          && (!head_kept_low_i[t] && inval_i.line == head_line_q[t]
          || head_split_q[t] && !head_kept_high_i[t] && inval_i.line == head_high_q[t]);

      retry_missed_d[t] = retry_missed_q[t] && !head_gone[t] && !lapse_notice[t]
          && !(head_start[t] && record_index_q[t] != head_index_q[t]);
      if (head_result_q[t] && retry_granted_q[t] && !retry_exempt_q[t]) retry_missed_d[t] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_moved_q      <= '0;
      pass_moved_low_q  <= '0;
      pass_moved_high_q <= '0;
      retry_miss_q      <= '0;
      retry_granted_q   <= '0;
      busy_wait_q       <= '0;
      restart_wait_q    <= '0;
      lapse_open_q      <= '0;
      retry_exempt_q    <= '0;
      retry_may_miss_q  <= '0;
      retry_missed_q    <= '0;
    end else begin
      wait_moved_q      <= wait_moved_d;
      pass_moved_low_q  <= pass_moved_low_d;
      pass_moved_high_q <= pass_moved_high_d;
      retry_miss_q      <= retry_miss_d;
      retry_granted_q   <= retry_granted_d;
      busy_wait_q       <= busy_wait_d;
      restart_wait_q    <= restart_wait_d;
      lapse_open_q      <= lapse_open_d;
      retry_exempt_q    <= retry_exempt_d;
      retry_may_miss_q  <= retry_may_miss_d;
      retry_missed_q    <= retry_missed_d;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_line_q <= fill_line_i;
    wait_line_q <= wait_line_d;
  end

  // In strict mode the retry of a held head load is picked in the cycle after the fill, since
  // no load of the other thread competes in that pick. After a busy answer to one half while
  // the other half waits on a miss, a free MSHR or a store, the retry waits for that.
  for (genvar t = 0; t < NumThreads; t++) begin : g_retry_assert
    `BLSU_ASSERT(a_head_retry_in_time,
                 (config_i.strict && head_hold_q[t] && head_age_q[t] == HeadAgeW'(StrictRetryCycles)
                 && !restart_wait_q[t]) |-> head_result_q[t] || head_gone[t])
    `BLSU_COVER(c_head_busy_half_wait, head_hold_q[t] && restart_wait_q[t] && entry_miss_wait[head_index_q[t]])
    `BLSU_ASSERT(a_head_retry_bound, head_result_q[t] && retry_miss_q[t] && !retry_exempt_q[t]
                 && !head_gone[t] |-> retry_may_miss_q[t] && !retry_missed_q[t])
    `BLSU_COVER(c_head_crossing_second_fill, head_result_q[t] && !retry_miss_q[t] && head_split_q[t]
                && retry_missed_q[t])
    `BLSU_COVER(c_head_hold_lapsed_wait, hold_lapsed[t] && entry_miss_wait[head_index_q[t]])
    `BLSU_COVER(c_head_lapse_notice, lapse_notice[t])
  end
`endif

  `BLSU_ASSERT(a_snoop_mark_exempt, (snoop_mark & snoop_exempt) == '0)
  `BLSU_COVER(c_snoop_head_kept, |(snoop_line & entry_done & snoop_exempt))
  `BLSU_COVER(c_snoop_l2, inval_valid_i && inval_i.kind == InvalL2 && |snoop_mark)
  `BLSU_COVER(c_snoop_eviction, inval_valid_i && inval_i.kind == InvalEvict && |snoop_mark)
  `BLSU_COVER(c_snoop_write, |csb_write_done_i && |snoop_mark)
  `BLSU_COVER(c_violation, request_live)
  `BLSU_COVER(c_violation_dropped, request_q && !request_live)
  `BLSU_COVER(c_violation_several, found && !$onehot(entry_violation))
  `BLSU_ASSERT_KNOWN(a_ready_known, lq_ready_o)
  `BLSU_ASSERT_KNOWN(a_release_known, lq_release_o)
  `BLSU_ASSERT_KNOWN(a_count_known, {lq_count_o, rq_count_o})
  `BLSU_ASSERT_KNOWN(a_events_known, events_o)
  `BLSU_COVER(c_operand_drop, |operand_drop)

`ifndef SYNTHESIS
  // Every allocation is released exactly once.
  lq_vec_t owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= (owed_q & ~lq_release_o) | entry_alloc;
    end
  end

  `BLSU_ASSERT(a_release_owed, (lq_release_o & ~owed_q) == '0)
  `BLSU_ASSERT(a_alloc_unowed, (entry_alloc & owed_q) == '0)
`endif

endmodule
