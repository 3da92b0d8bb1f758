// Store-address pipe, S0 to S3, translating one store address per cycle.
`include "blsu_assert.svh"

// The assertions sample the asynchronous reset to disable themselves
/* verilator lint_off SYNCASYNCNET */
module blsu_sta_pipe
  import blsu_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  sq_pick_t                        pick_i,
    input  sq_read_t                        read_i,
    input  sta_split_read_t                 split_i,
    input  logic           [NumThreads-1:0] flush_valid_i,
    input  rob_id_t        [NumThreads-1:0] flush_rob_id_i,
    output logic                            tlb_req_valid_o,
    output tlb_req_t                        tlb_req_o,
    input  tlb_resp_t                       tlb_resp_i,
    input  walk_mask_t     [NumThreads-1:0] tlb_wake_i,
    output sta_write_t                      write_o,
    output sq_pick_t                        done_o,
    output store_resolve_t                  resolve_o,
    output store_resolve_high_t             resolve_high_o
);

  // STAGE REGISTERS
  logic       s1_valid_q;
  sq_idx_t    s1_index_q;
  thread_t    s1_thread_q;
  rob_id_t    s1_rob_id_q;
  va_t        s1_va_q;
  mem_size_e  s1_size_q;
  pc_hash_t   s1_pc_hash_q;
  op_class_e  s1_op_q;
  logic       s1_second_q;  // second pass of a crossing store
  word_addr_t s1_first_word_q;

  logic       s2_valid_q;
  sq_idx_t    s2_index_q;
  thread_t    s2_thread_q;
  rob_id_t    s2_rob_id_q;
  mem_size_e  s2_size_q;
  pc_hash_t   s2_pc_hash_q;
  op_class_e  s2_op_q;
  logic       s2_misaligned_q;  // atomic not aligned to its size
  logic       s2_crossing_q;
  logic       s2_second_q;
  word_addr_t s2_first_word_q;
  logic [WordOffW-1:0] s2_offset_q;

  logic       s3_valid_q;
  sq_idx_t    s3_index_q;
  thread_t    s3_thread_q;
  rob_id_t    s3_rob_id_q;
  logic       s3_translated_q;  // no fault
  word_addr_t s3_word_q;
  byte_mask_t s3_mask_q;
  pc_hash_t   s3_pc_hash_q;
  logic       s3_lr_q;  // no violation search
  logic       s3_split_q;
  word_addr_t s3_word_high_q;
  byte_mask_t s3_mask_high_q;

  // FLUSH KILL PER STAGE
  logic       s0_kill;
  logic       s1_kill;
  logic       s2_kill;
  logic       s3_kill;

  assign s0_kill = flush_valid_i[read_i.thread] && rob_killed(
      read_i.rob_id, flush_rob_id_i[read_i.thread]
  );
  assign s1_kill = flush_valid_i[s1_thread_q] && rob_killed(
      s1_rob_id_q, flush_rob_id_i[s1_thread_q]
  );
  assign s2_kill = flush_valid_i[s2_thread_q] && rob_killed(
      s2_rob_id_q, flush_rob_id_i[s2_thread_q]
  );
  assign s3_kill = flush_valid_i[s3_thread_q] && rob_killed(
      s3_rob_id_q, flush_rob_id_i[s3_thread_q]
  );

  // S0
  logic s1_valid_d;

  assign s1_valid_d = pick_i.valid && !s0_kill;

  // S1
  // A crossing store takes two passes. The first translates the store's own address and the
  // second the first byte of the next word.
  logic s1_crossing;
  logic s2_valid_d;

  logic s1_misaligned;

  // Atomics are never split and fault when not aligned to their size
  assign s1_misaligned = is_atomic_op(s1_op_q) && unaligned(s1_size_q, s1_va_q[WordOffW-1:0]);
  assign s1_crossing = !is_atomic_op(s1_op_q) && crosses_word(s1_size_q, s1_va_q[WordOffW-1:0]);

  assign tlb_req_valid_o = s1_valid_q && !s1_kill && !s1_misaligned;
  assign tlb_req_o.thread = s1_thread_q;
  assign tlb_req_o.va = s1_second_q ? next_word_va(s1_va_q) : s1_va_q;
  assign tlb_req_o.access = (s1_op_q == OpLr) ? AccessLoad : AccessStore;

  assign s2_valid_d = s1_valid_q && !s1_kill;

  // S2
  sta_outcome_e s2_outcome;
  exc_cause_e   s2_cause;
  logic         s3_valid_d;

  // LR faults as a load
  logic s2_lr;

  assign s2_lr = s2_op_q == OpLr;

  always_comb begin
    s2_outcome = StaFault;
    s2_cause   = ExcNone;
    if (s2_misaligned_q) begin
      s2_cause = s2_lr ? ExcLoadMisaligned : ExcStoreMisaligned;
    end else begin
      unique case (tlb_resp_i.status)
        TlbHit:         s2_outcome = (s2_crossing_q && !s2_second_q) ? StaFirstHalf : StaTranslated;
        TlbMiss:        s2_outcome = StaTlbMiss;
        TlbPageFault:   s2_cause = s2_lr ? ExcLoadPage : ExcStorePage;
        TlbAccessFault: s2_cause = s2_lr ? ExcLoadAccess : ExcStoreAccess;
      endcase
    end
  end

  assign write_o.valid = s2_valid_q && !s2_kill;
  assign write_o.index = s2_index_q;
  assign write_o.outcome = s2_outcome;
  assign write_o.pa = tlb_resp_i.pa;
  assign write_o.cause = s2_cause;
  assign write_o.walk_tag = tlb_resp_i.walk_tag;
  assign write_o.wake_seen = tlb_wake_i[s2_thread_q][tlb_resp_i.walk_tag];

  // TLB misses and first halves leave the pipe at S2 and come back through the picker. The
  // second pass searches both halves, so a store that faults on either half never searches.
  assign s3_valid_d = write_o.valid && !(s2_outcome inside {StaTlbMiss, StaFirstHalf});

  // S3
  assign done_o.valid = s3_valid_q && !s3_kill;
  assign done_o.index = s3_index_q;

  assign resolve_o.valid = done_o.valid && s3_translated_q && !s3_lr_q;
  assign resolve_o.thread = s3_thread_q;
  assign resolve_o.index = s3_index_q;
  assign resolve_o.rob_id = s3_rob_id_q;
  assign resolve_o.word = s3_word_q;
  assign resolve_o.mask = s3_mask_q;
  assign resolve_o.pc_hash = s3_pc_hash_q;

  assign resolve_high_o.valid = resolve_o.valid && s3_split_q;
  assign resolve_high_o.word = s3_word_high_q;
  assign resolve_high_o.mask = s3_mask_high_q;

  // CONTROL FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s1_valid_d;
      s2_valid_q <= s2_valid_d;
      s3_valid_q <= s3_valid_d;
    end
  end

  // PAYLOAD FLOPS
  always_ff @(posedge clk_i) begin
    s1_index_q <= pick_i.index;
    s1_thread_q <= read_i.thread;
    s1_rob_id_q <= read_i.rob_id;
    s1_va_q <= read_i.va;
    s1_size_q <= read_i.size;
    s1_pc_hash_q <= read_i.pc_hash;
    s1_op_q <= read_i.op;
    s1_second_q <= split_i.second;
    s1_first_word_q <= split_i.first_word;

    s2_index_q <= s1_index_q;
    s2_thread_q <= s1_thread_q;
    s2_rob_id_q <= s1_rob_id_q;
    s2_size_q <= s1_size_q;
    s2_pc_hash_q <= s1_pc_hash_q;
    s2_op_q <= s1_op_q;
    s2_misaligned_q <= s1_misaligned;
    s2_crossing_q <= s1_crossing;
    s2_second_q <= s1_second_q;
    s2_first_word_q <= s1_first_word_q;
    s2_offset_q <= s1_va_q[WordOffW-1:0];

    s3_index_q <= s2_index_q;
    s3_thread_q <= s2_thread_q;
    s3_rob_id_q <= s2_rob_id_q;
    s3_translated_q <= s2_outcome == StaTranslated;
    s3_pc_hash_q <= s2_pc_hash_q;
    s3_lr_q <= s2_lr;
    s3_split_q <= s2_crossing_q;
    s3_word_high_q <= tlb_resp_i.pa[PaW-1:WordOffW];
    s3_mask_high_q <= split_high_mask(s2_size_q, s2_offset_q);
    if (s2_crossing_q) begin
      s3_word_q <= s2_first_word_q;
      s3_mask_q <= size_mask(s2_size_q, s2_offset_q);
    end else begin
      s3_word_q <= tlb_resp_i.pa[PaW-1:WordOffW];
      s3_mask_q <= size_mask(s2_size_q, tlb_resp_i.pa[WordOffW-1:0]);
    end
  end

  // ASSERTIONS
  `BLSU_ASSERT_KNOWN(a_tlb_req_valid_known, tlb_req_valid_o)
  `BLSU_ASSERT_KNOWN(a_write_valid_known, write_o.valid)
  `BLSU_ASSERT_KNOWN(a_done_valid_known, done_o.valid)

  `BLSU_ASSERT(a_pick_known, pick_i.valid |-> !$isunknown({pick_i.index, read_i.thread,
                                                           read_i.rob_id}))
  `BLSU_ASSERT(a_pick_is_store, pick_i.valid |-> read_i.op inside {OpStore, OpLr, OpSc, OpAmo})
  `BLSU_ASSERT(a_tlb_resp_known, s2_valid_q && !s2_misaligned_q |-> !$isunknown(tlb_resp_i.status))

  // The SQ marks a picked entry in flight, so it cannot be in the pipe twice
  logic pick_in_flight;
  logic fault_cause_legal;
  logic write_resolved;

  assign pick_in_flight = (s1_valid_q && s1_index_q == pick_i.index)
      || (s2_valid_q && s2_index_q == pick_i.index) || (s3_valid_q && s3_index_q == pick_i.index);
  assign fault_cause_legal = write_o.cause inside {ExcStoreMisaligned, ExcStoreAccess,
                                                   ExcStorePage, ExcLoadMisaligned, ExcLoadAccess,
                                                   ExcLoadPage};
  assign write_resolved = write_o.valid && !(write_o.outcome inside {StaTlbMiss, StaFirstHalf});

  `BLSU_ASSERT(a_pick_not_in_flight, pick_i.valid |-> !pick_in_flight)
  `BLSU_ASSERT(a_no_tlb_req_when_killed, s1_kill |-> !tlb_req_valid_o)
  `BLSU_ASSERT(a_no_write_when_killed, s2_kill |-> !write_o.valid)
  `BLSU_ASSERT(a_no_done_when_killed, s3_kill |-> !done_o.valid)
  `BLSU_ASSERT(a_fault_has_cause,
               write_o.valid && write_o.outcome == StaFault |-> fault_cause_legal)
  `BLSU_ASSERT(a_done_follows_write, done_o.valid |-> $past(write_resolved) && $past(write_o.index)
                                     == done_o.index)

  `BLSU_COVER(c_tlb_miss_wake_seen,
              write_o.valid && write_o.outcome == StaTlbMiss && write_o.wake_seen)
  `BLSU_COVER(c_misaligned, write_o.valid && write_o.cause == ExcStoreMisaligned)
  `BLSU_ASSERT(a_load_cause_lr, write_o.valid && write_o.outcome == StaFault &&
                               write_o.cause inside {ExcLoadMisaligned, ExcLoadAccess, ExcLoadPage}
                               |-> s2_lr)
  `BLSU_ASSERT(a_second_crossing, s1_valid_q && s1_second_q |-> s1_crossing)
  `BLSU_ASSERT(a_second_aligned, tlb_req_valid_o && s1_second_q |-> tlb_req_o.va[WordOffW-1:0] == '0)
  `BLSU_ASSERT(a_resolve_high_mask, resolve_high_o.valid |-> resolve_high_o.mask != '0
                                    && resolve_o.mask[WordBytes-1])
  `BLSU_COVER(c_first_half, write_o.valid && write_o.outcome == StaFirstHalf)
  `BLSU_COVER(c_second_fault, write_o.valid && write_o.outcome == StaFault && s2_second_q)
  `BLSU_COVER(c_split_resolve, resolve_high_o.valid)
  `BLSU_COVER(c_back_to_back, s1_valid_q && s2_valid_q && s3_valid_q)
  `BLSU_COVER(c_resolve_back_to_back, resolve_o.valid && $past(resolve_o.valid))

endmodule
