// One store-queue entry with its payload, address state and drain hold.
module blsu_sq_entry
  import blsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION
    input logic         alloc_i,
    input thread_t      alloc_thread_i,
    input logic         alloc_gen_i,
    input dispatch_op_t alloc_op_i,
    input va_t          alloc_va_i,
    input pc_hash_t     alloc_pc_hash_i,

    // LATE OPERANDS
    input logic   base_write_i,
    input va_t    base_va_i,
    input logic   data_write_i,
    input xdata_t data_i,

    // FLUSH AND COMMIT
    input logic    [NumThreads-1:0] flush_valid_i,
    input rob_id_t [NumThreads-1:0] flush_rob_id_i,
    input logic                     commit_store_i,
    input logic                     commit_fence_i,

    // STORE-ADDRESS PIPE
    input logic                        pick_i,
    input logic                        sta_write_i,
    input sta_write_t                  sta_result_i,
    input logic                        sta_done_i,
    input walk_mask_t [NumThreads-1:0] tlb_wake_i,

    // COMPLETION AND TRANSFER
    input logic complete_i,
    input logic xfer_move_i,
    input logic xfer_first_i,  // first half of a split store moved to the CSB

    // STATE
    output logic                  valid_o,
    output logic                  live_o,
    output logic                  kill_o,
    output thread_t               thread_o,
    output logic                  gen_o,
    output op_class_e             op_o,
    output rob_id_t               rob_id_o,
    output mem_size_e             size_o,
    output logic       [ImmW-1:0] imm_o,
    output logic                  base_valid_o,
    output va_t                   va_o,
    output pc_hash_t              pc_hash_o,
    output logic                  data_valid_o,
    output xdata_t                data_o,
    output logic                  translated_o,
    output logic                  fault_o,
    output exc_cause_e            cause_o,
    output pa_t                   pa_o,
    output byte_mask_t            mask_o,
    output logic                  split_o,
    output logic                  first_done_o,
    output logic                  fault_high_o,
    output pa_t                   pa_high_o,
    output byte_mask_t            mask_high_o,
    output logic                  first_moved_o,
    output logic                  searched_o,
    output logic                  completed_o,
    output logic                  committed_o,
    output logic                  fence_drain_o,
    output logic                  sta_ready_o,
    output logic                  release_o
);

  `include "blsu_assert.svh"

  // CONTROL STATE
  logic valid_q, valid_d;
  logic killed_q, killed_d;
  logic base_valid_q, base_valid_d;
  logic data_valid_q, data_valid_d;
  logic translated_q, translated_d;
  logic fault_q, fault_d;
  logic searched_q, searched_d;
  logic completed_q, completed_d;
  logic committed_q, committed_d;
  logic in_flight_q, in_flight_d;
  logic first_done_q, first_done_d;  // first half of a crossing store translated
  logic fault_high_q, fault_high_d;
  logic first_moved_q, first_moved_d;
  logic tlb_wait_q, tlb_wait_d;
  logic [DrainCountW-1:0] drain_q, drain_d;
  thread_t               thread_q;
  op_class_e             op_q;

  // PAYLOAD
  logic                  gen_q;
  rob_id_t               rob_id_q;
  mem_size_e             size_q;
  logic       [ImmW-1:0] imm_q;
  logic                  fence_drain_q;  // FENCE ordering W before R
  va_t                   va_q;
  pc_hash_t              pc_hash_q;
  xdata_t                data_q;
  pa_t                   pa_q;
  byte_mask_t            mask_q;
  exc_cause_e            cause_q;
  walk_tag_t             walk_tag_q;
  pa_t                   pa_high_q;
  byte_mask_t            mask_high_q;

  // NEXT ADDRESS
  pa_t                   pa_d;
  byte_mask_t            mask_d;
  pa_t                   pa_high_d;
  byte_mask_t            mask_high_d;

  // The sign, ordering bits and AMO function matter to loads and atomics only, and the
  // store-address write is decoded by the queue.
  logic                  unused_alloc_fields;
  assign unused_alloc_fields = ^{alloc_op_i.amo_func, alloc_op_i.fence_pred, alloc_op_i.fence_succ,
                                 alloc_op_i.sign, alloc_op_i.aq, alloc_op_i.rl, alloc_op_i.base, alloc_op_i.pc, sta_result_i.valid, sta_result_i.index};

  // KILL AND WAKE
  logic live;
  logic kill;
  logic wake;
  logic drain_end;
  logic alloc_base_valid;
  logic alloc_data_valid;

  assign live = valid_q && !killed_q;
  assign kill = live && !committed_q && flush_valid_i[thread_q] && rob_killed(
      rob_id_q, flush_rob_id_i[thread_q]
  );
  assign wake = tlb_wake_i[thread_q][walk_tag_q];
  assign drain_end = killed_q && (drain_q == DrainCountW'(1));

  // Fences carry no operand, so they count as complete from dispatch.
  assign alloc_base_valid = alloc_op_i.base_valid || is_fence_op(alloc_op_i.op);
  assign alloc_data_valid = alloc_op_i.data_valid || is_fence_op(
      alloc_op_i.op
  ) || alloc_op_i.op == OpLr;

  // NEXT STATE
  always_comb begin
    valid_d      = valid_q;
    killed_d     = killed_q;
    base_valid_d = base_valid_q;
    data_valid_d = data_valid_q;
    translated_d = translated_q;
    fault_d      = fault_q;
    searched_d   = searched_q;
    completed_d  = completed_q;
    committed_d  = committed_q;
    in_flight_d  = in_flight_q;
    first_done_d = first_done_q;
    fault_high_d = fault_high_q;
    first_moved_d = first_moved_q || xfer_first_i;
    tlb_wait_d   = tlb_wait_q;
    drain_d      = drain_q;
    release_o    = 1'b0;

    if (alloc_i) begin
      valid_d      = 1'b1;
      killed_d     = 1'b0;
      base_valid_d = alloc_base_valid;
      data_valid_d = alloc_data_valid;
      translated_d = 1'b0;
      fault_d      = 1'b0;
      searched_d   = 1'b0;
      completed_d  = 1'b0;
      committed_d  = 1'b0;
      in_flight_d  = 1'b0;
      first_done_d = 1'b0;
      fault_high_d = 1'b0;
      first_moved_d = 1'b0;
      tlb_wait_d   = 1'b0;
      drain_d      = '0;
    end else if (killed_q) begin
      if (drain_end) begin
        valid_d   = 1'b0;
        killed_d  = 1'b0;
        release_o = 1'b1;
      end else begin
        drain_d = drain_q - DrainCountW'(1);
      end
    end else if (kill) begin
      // A late base or data may still be on its way with this tag, so the entry is held until it
      // drains.
      if (base_valid_q && data_valid_q) begin
        valid_d   = 1'b0;
        release_o = 1'b1;
      end else begin
        killed_d = 1'b1;
        drain_d  = DrainCountW'(OperandDrainCycles - 1);
      end
    end else if (valid_q) begin
      if (commit_fence_i || xfer_move_i) begin
        valid_d   = 1'b0;
        release_o = 1'b1;
      end

      // operands
      if (base_write_i) begin
        base_valid_d = 1'b1;
      end
      if (data_write_i) begin
        data_valid_d = 1'b1;
      end

      // address
      if (pick_i) begin
        in_flight_d = 1'b1;
      end
      if (sta_write_i) begin
        in_flight_d = 1'b0;
        case (sta_result_i.outcome)
          StaTranslated: translated_d = 1'b1;
          StaFault: begin
            translated_d = 1'b1;
            fault_d      = 1'b1;
            fault_high_d = first_done_q;
          end
          StaFirstHalf: first_done_d = 1'b1;
          StaTlbMiss:
          tlb_wait_d = !(sta_result_i.wake_seen || tlb_wake_i[thread_q][sta_result_i.walk_tag]);
          default: ;
        endcase
      end else if (tlb_wait_q && wake) begin
        tlb_wait_d = 1'b0;
      end
      if (sta_done_i) begin
        searched_d = 1'b1;
      end

      // completion and commit
      if (complete_i) begin
        completed_d = 1'b1;
      end
      if (commit_store_i) begin
        committed_d = 1'b1;
      end
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      killed_q     <= 1'b0;
      base_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
      translated_q <= 1'b0;
      fault_q      <= 1'b0;
      searched_q   <= 1'b0;
      completed_q  <= 1'b0;
      committed_q  <= 1'b0;
      in_flight_q  <= 1'b0;
      first_done_q <= 1'b0;
      fault_high_q <= 1'b0;
      first_moved_q <= 1'b0;
      tlb_wait_q   <= 1'b0;
      drain_q      <= '0;
      thread_q     <= '0;
      op_q         <= OpStore;
    end else begin
      valid_q      <= valid_d;
      killed_q     <= killed_d;
      base_valid_q <= base_valid_d;
      data_valid_q <= data_valid_d;
      translated_q <= translated_d;
      fault_q      <= fault_d;
      searched_q   <= searched_d;
      completed_q  <= completed_d;
      committed_q  <= committed_d;
      in_flight_q  <= in_flight_d;
      first_done_q <= first_done_d;
      fault_high_q <= fault_high_d;
      first_moved_q <= first_moved_d;
      tlb_wait_q   <= tlb_wait_d;
      drain_q      <= drain_d;
      if (alloc_i) begin
        thread_q <= alloc_thread_i;
        op_q     <= alloc_op_i.op;
      end
    end
  end

  // ADDRESS WRITE
  always_comb begin
    pa_d        = pa_q;
    mask_d      = mask_q;
    pa_high_d   = pa_high_q;
    mask_high_d = mask_high_q;
    if (!alloc_i && sta_write_i) begin
      case (sta_result_i.outcome)
        StaTranslated: begin
          if (first_done_q) begin
            pa_high_d   = sta_result_i.pa;
            mask_high_d = split_high_mask(size_q, va_q[WordOffW-1:0]);
          end else begin
            pa_d   = sta_result_i.pa;
            mask_d = size_mask(size_q, sta_result_i.pa[WordOffW-1:0]);
          end
        end
        StaFirstHalf: begin
          pa_d   = sta_result_i.pa;
          mask_d = size_mask(size_q, sta_result_i.pa[WordOffW-1:0]);
        end
        default: ;
      endcase
    end
  end

  // PAYLOAD REGISTERS
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      gen_q <= alloc_gen_i;
      rob_id_q <= alloc_op_i.rob_id;
      size_q <= alloc_op_i.size;
      imm_q <= alloc_op_i.imm;
      fence_drain_q <= alloc_op_i.op == OpFence && alloc_op_i.fence_pred[FenceW] &&
          alloc_op_i.fence_succ[FenceR];
      va_q <= alloc_va_i;
      pc_hash_q <= alloc_pc_hash_i;
      data_q <= alloc_op_i.data;
      cause_q <= ExcNone;
    end else begin
      if (base_write_i) begin
        va_q <= base_va_i;
      end
      if (data_write_i) begin
        data_q <= data_i;
      end
      if (sta_write_i) begin
        case (sta_result_i.outcome)
          StaFault: cause_q <= sta_result_i.cause;
          StaTlbMiss: walk_tag_q <= sta_result_i.walk_tag;
          default: ;
        endcase
      end
    end
    pa_q        <= pa_d;
    mask_q      <= mask_d;
    pa_high_q   <= pa_high_d;
    mask_high_q <= mask_high_d;
  end

  // OUTPUTS
  assign valid_o = valid_q;
  assign live_o = live;
  assign kill_o = kill;
  assign thread_o = thread_q;
  assign gen_o = gen_q;
  assign op_o = op_q;
  assign rob_id_o = rob_id_q;
  assign size_o = size_q;
  assign imm_o = imm_q;
  assign base_valid_o = base_valid_q;
  assign va_o = va_q;
  assign pc_hash_o = pc_hash_q;
  assign data_valid_o = data_valid_q;
  assign data_o = data_q;
  assign translated_o = translated_q;
  assign fault_o = fault_q;
  assign cause_o = cause_q;
  assign pa_o = pa_q;
  assign mask_o = mask_q;
  assign split_o = crosses_word(size_q, va_q[WordOffW-1:0]);
  assign first_done_o = first_done_q;
  assign fault_high_o = fault_high_q;
  assign pa_high_o = pa_high_q;
  assign mask_high_o = mask_high_q;
  assign first_moved_o = first_moved_q;
  assign searched_o = searched_q;
  assign completed_o = completed_q;
  assign committed_o = committed_q;
  assign fence_drain_o = fence_drain_q;

  assign sta_ready_o = live && !is_fence_op(op_q) && base_valid_q && !translated_q && !in_flight_q &&
      !tlb_wait_q;

  // ASSERTIONS
  // The assertions are disabled by the asynchronous reset, which Verilator reports as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
  `BLSU_ASSERT(a_alloc_free, alloc_i |-> !valid_q)
  `BLSU_ASSERT(a_killed_valid,
               killed_q |-> valid_q && !committed_q && !(base_valid_q && data_valid_q))
  `BLSU_ASSERT(
      a_drain_range,
      killed_q |-> drain_q >= DrainCountW'(1) && drain_q < DrainCountW'(OperandDrainCycles))
  `BLSU_ASSERT(a_operand_missing, base_write_i |-> live && !kill && !base_valid_q)
  `BLSU_ASSERT(a_data_missing, data_write_i |-> live && !kill && !data_valid_q)
  `BLSU_ASSERT(a_pick_ready, pick_i |-> sta_ready_o)
  `BLSU_ASSERT(a_write_flight, sta_write_i |-> in_flight_q && !translated_q)
  `BLSU_ASSERT(a_done_translated, sta_done_i |-> translated_q && !searched_q)
  `BLSU_ASSERT(a_translated_store, translated_q |-> !is_fence_op(op_q))
  `BLSU_ASSERT(a_fault_cause, live && translated_q && fault_q |-> cause_q != ExcNone)
  `BLSU_ASSERT(a_second_half_crossing, sta_write_i && first_done_q |-> split_o)
  `BLSU_ASSERT(a_first_half_crossing, sta_write_i && sta_result_i.outcome == StaFirstHalf |->
                                      split_o && !first_done_q)
  `BLSU_ASSERT(a_split_both_halves, live && translated_q && !fault_q && split_o |-> first_done_q)
  `BLSU_ASSERT(a_first_move_split, xfer_first_i |-> live && committed_q && split_o
                                   && !first_moved_q && !xfer_move_i)
  `BLSU_ASSERT(a_complete_once, complete_i |-> live && !completed_q && !kill)
  `BLSU_ASSERT(
      a_commit_store,
      commit_store_i |-> live && !kill && op_q == OpStore && completed_q && !committed_q && translated_q && !fault_q && data_valid_q)
  `BLSU_ASSERT(a_commit_fence, commit_fence_i |-> live && !kill && !(op_q == OpStore) && completed_q)
  `BLSU_ASSERT(a_move_committed, xfer_move_i |-> live && committed_q)
  `BLSU_ASSERT(a_committed_leaves_by_move, valid_q && committed_q && !valid_d |-> xfer_move_i)
  `BLSU_ASSERT_KNOWN(a_valid_known, valid_q)
  `BLSU_COVER(c_drain_end, drain_end)
  `BLSU_COVER(c_kill_flight, kill && in_flight_q)
  `BLSU_COVER(c_kill_no_data, kill && base_valid_q && !data_valid_q)
  `BLSU_COVER(c_tlb_wake, tlb_wait_q && wake && !sta_write_i)
  `BLSU_COVER(c_split_translated, sta_write_i && sta_result_i.outcome == StaTranslated
              && first_done_q)

endmodule
