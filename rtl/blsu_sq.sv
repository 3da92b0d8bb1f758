// Store queue: store, atomic and fence entries, forwarding, completion and in-order transfer to the CSB.
module blsu_sq
  import blsu_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  config_t                                             config_i,
    input  logic         [  NumThreads-1:0][LanesPerThread-1:0] dispatch_valid_i,
    input  dispatch_op_t [  NumThreads-1:0][LanesPerThread-1:0] dispatch_op_i,
    input  lane_alloc_t  [  NumThreads-1:0][LanesPerThread-1:0] lane_alloc_i,
    input  logic         [OperandPorts-1:0]                     operand_valid_i,
    input  operand_t     [OperandPorts-1:0]                     operand_i,
    input  logic         [  NumThreads-1:0]                     flush_valid_i,
    input  rob_id_t      [  NumThreads-1:0]                     flush_rob_id_i,
    input  logic         [  NumThreads-1:0][   CommitLanes-1:0] commit_valid_i,
    input  alloc_tag_t   [  NumThreads-1:0][   CommitLanes-1:0] commit_tag_i,
    input  logic         [  NumThreads-1:0]                     rob_head_valid_i,
    input  rob_id_t      [  NumThreads-1:0]                     rob_head_i,
    input  logic         [   SqEntries-1:0][     SqEntries-1:0] sq_older_i,
    output sq_vec_t                                             sta_ready_o,
    output sq_vec_t                                             sq_thread_o,
    input  sq_pick_t                                            sta_pick_i,
    output sq_read_t                                            sta_read_o,
    output sta_split_read_t                                     sta_split_read_o,
    input  sta_write_t                                          sta_write_i,
    input  sq_pick_t                                            sta_done_i,
    input  walk_mask_t   [  NumThreads-1:0]                     tlb_wake_i,
    input  sq_probe_t    [   LoadPipes-1:0]                     probe_i,
    input  sq_search_t   [   LoadPipes-1:0]                     search_i,
    output sq_found_t    [   LoadPipes-1:0]                     found_o,
    output csb_xfer_t    [  NumThreads-1:0]                     xfer_o,
    input  logic         [  NumThreads-1:0]                     xfer_ready_i,
    input  logic         [  NumThreads-1:0]                     csb_empty_i,
    output logic         [  NumThreads-1:0]                     complete_valid_o,
    output completion_t  [  NumThreads-1:0]                     complete_o,
    output atomic_req_t  [  NumThreads-1:0]                     atomic_req_o,
    input  atomic_done_t                                        atomic_done_i,
    output sq_vec_t                                             sq_valid_o,
    output sq_vec_t                                             sq_addr_ready_o,
    output sq_vec_t                                             sq_release_o,
    output sq_vec_t                                             sq_release_next_o,
    output sq_vec_t                                             sq_data_arrive_o,
    output logic         [  NumThreads-1:0][      SqCountW-1:0] sq_count_o,
    output events_t      [  NumThreads-1:0]                     events_o
);

  `include "blsu_assert.svh"

  // The assertions are disabled by the asynchronous reset, which Verilator reports as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */

  // ENTRY VIEW
  sq_vec_t                               valid;
  sq_vec_t                               live;
  sq_vec_t                               kill;
  sq_vec_t                               thread;
  sq_vec_t                               gen;
  op_class_e  [ SqEntries-1:0]           op;
  rob_id_t    [ SqEntries-1:0]           rob_id;
  mem_size_e  [ SqEntries-1:0]           size;
  logic       [ SqEntries-1:0][ImmW-1:0] imm;
  sq_vec_t                               base_valid;
  va_t        [ SqEntries-1:0]           va;
  pc_hash_t   [ SqEntries-1:0]           pc_hash;
  sq_vec_t                               data_valid;
  xdata_t     [ SqEntries-1:0]           data;
  sq_vec_t                               translated;
  sq_vec_t                               fault;
  exc_cause_e [ SqEntries-1:0]           cause;
  pa_t        [ SqEntries-1:0]           pa;
  byte_mask_t [ SqEntries-1:0]           mask;
  sq_vec_t                               split;
  sq_vec_t                               first_done;
  sq_vec_t                               fault_high;
  pa_t        [ SqEntries-1:0]           pa_high;
  byte_mask_t [ SqEntries-1:0]           mask_high;
  sq_vec_t                               first_moved;
  sq_vec_t                               searched;
  sq_vec_t                               completed;
  sq_vec_t                               committed;
  sq_vec_t                               fence_drain;
  sq_vec_t                               sta_ready;
  sq_vec_t                               release_event;
  sq_vec_t                               release_q;

  sq_vec_t    [NumThreads-1:0]           of_thread;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned entry = 0; entry < SqEntries; entry++) begin
        of_thread[t][entry] = thread[entry] == thread_t'(t);
      end
    end
  end

  // ALLOCATION DECODE
  sq_vec_t                                           alloc;
  thread_t      [ SqEntries-1:0]                     alloc_thread;
  sq_vec_t                                           alloc_gen;
  dispatch_op_t [ SqEntries-1:0]                     alloc_op;
  va_t          [ SqEntries-1:0]                     alloc_va;
  va_t          [NumThreads-1:0][LanesPerThread-1:0] lane_va;
  pc_hash_t     [NumThreads-1:0][LanesPerThread-1:0] lane_pc_hash;
  pc_hash_t     [ SqEntries-1:0]                     alloc_pc_hash;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned l = 0; l < LanesPerThread; l++) begin
        lane_va[t][l] = dispatch_op_i[t][l].base +
            {{(VaW - ImmW) {dispatch_op_i[t][l].imm[ImmW-1]}}, dispatch_op_i[t][l].imm};
        lane_pc_hash[t][l] = fold_pc(dispatch_op_i[t][l].pc);
      end
    end
  end

  always_comb begin
    alloc        = '0;
    alloc_thread = '0;
    alloc_gen    = '0;
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      alloc_op[entry] = '0;
      alloc_va[entry] = '0;
      alloc_pc_hash[entry] = '0;
    end
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned l = 0; l < LanesPerThread; l++) begin
        for (int unsigned entry = 0; entry < SqEntries; entry++) begin
          if (lane_alloc_i[t][l].valid && lane_alloc_i[t][l].tag.sq &&
              lane_alloc_i[t][l].tag.index == QueueIdxW'(entry)) begin
            alloc[entry]        = 1'b1;
            alloc_thread[entry] = thread_t'(t);
            alloc_gen[entry]    = lane_alloc_i[t][l].tag.gen;
            alloc_op[entry]     = dispatch_op_i[t][l];
            alloc_va[entry]     = lane_va[t][l];
            alloc_pc_hash[entry] = lane_pc_hash[t][l];
          end
        end
      end
    end
  end

  // LATE OPERANDS
  logic    [OperandPorts-1:0][SqEntries-1:0] operand_select;  // tag decode
  logic    [OperandPorts-1:0][SqEntries-1:0] operand_match;  // accepted unless killed now
  logic    [OperandPorts-1:0][SqEntries-1:0] operand_accept;
  logic    [OperandPorts-1:0][     ImmW-1:0] operand_imm;
  va_t     [OperandPorts-1:0]                operand_va;
  logic    [OperandPorts-1:0]                operand_drop;
  sq_vec_t                                   base_write;
  sq_vec_t                                   data_write;
  sq_vec_t                                   data_match;
  va_t     [   SqEntries-1:0]                base_va;
  xdata_t  [   SqEntries-1:0]                data_value;

  always_comb begin
    for (int unsigned p = 0; p < OperandPorts; p++) begin
      operand_imm[p] = '0;
      for (int unsigned entry = 0; entry < SqEntries; entry++) begin
        operand_select[p][entry] = operand_valid_i[p] && operand_i[p].tag.sq &&
            operand_i[p].tag.index == QueueIdxW'(entry);
        operand_match[p][entry] = operand_select[p][entry] && live[entry] &&
            gen[entry] == operand_i[p].tag.gen && thread[entry] == operand_i[p].thread &&
            (operand_i[p].kind == OperandBase ? !base_valid[entry] : !data_valid[entry]);
        operand_accept[p][entry] = operand_match[p][entry] && !kill[entry];
        if (operand_select[p][entry]) begin
          operand_imm[p] = imm[entry];
        end
      end
      operand_va[p] = operand_i[p].value +
          {{(VaW - ImmW) {operand_imm[p][ImmW-1]}}, operand_imm[p]};
      operand_drop[p] = operand_valid_i[p] && operand_i[p].tag.sq && !(|operand_accept[p]);
    end
  end

  always_comb begin
    base_write = '0;
    data_write = '0;
    data_match = '0;
    base_va    = '0;
    data_value = '0;
    for (int unsigned p = 0; p < OperandPorts; p++) begin
      for (int unsigned entry = 0; entry < SqEntries; entry++) begin
        if (operand_match[p][entry] && operand_i[p].kind == OperandData) begin
          data_match[entry] = 1'b1;
        end
        if (operand_accept[p][entry]) begin
          if (operand_i[p].kind == OperandBase) begin
            base_write[entry] = 1'b1;
            base_va[entry]    = operand_va[p];
          end else begin
            data_write[entry] = 1'b1;
            data_value[entry] = operand_i[p].value;
          end
        end
      end
    end
  end

  // COMMIT DECODE
  sq_vec_t commit_hit;
  sq_vec_t commit_store;
  sq_vec_t commit_fence;

  always_comb begin
    commit_hit = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned c = 0; c < CommitLanes; c++) begin
        for (int unsigned entry = 0; entry < SqEntries; entry++) begin
          if (commit_valid_i[t][c] && commit_tag_i[t][c].sq &&
              commit_tag_i[t][c].index == QueueIdxW'(entry)) begin
            commit_hit[entry] = 1'b1;
          end
        end
      end
    end
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      commit_store[entry] = commit_hit[entry] && op[entry] == OpStore;
      // atomics leave at commit like fences
      commit_fence[entry] = commit_hit[entry] && op[entry] != OpStore;
    end
  end

  // STORE-ADDRESS PIPE DECODE
  sq_vec_t                    sta_pick;
  sq_vec_t                    sta_write;
  sq_vec_t                    sta_done;
  sta_write_t [SqEntries-1:0] sta_result;

  always_comb begin
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      sta_pick[entry]  = sta_pick_i.valid && sta_pick_i.index == sq_idx_t'(entry);
      sta_write[entry] = sta_write_i.valid && sta_write_i.index == sq_idx_t'(entry) && live[entry];
      sta_done[entry]  = sta_done_i.valid && sta_done_i.index == sq_idx_t'(entry) && live[entry];
    end
  end

  // Each entry takes its own gated copy of the STA write. The TLB answer then fans out
  // through buffers of this module, and no single gate of the STA pipe drives every entry.
  always_comb begin
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      sta_result[entry] = '0;
      if (sta_write[entry]) begin
        sta_result[entry].valid     = 1'b1;
        sta_result[entry].outcome   = sta_write_i.outcome;
        sta_result[entry].pa        = sta_write_i.pa;
        sta_result[entry].cause     = sta_write_i.cause;
        sta_result[entry].walk_tag  = sta_write_i.walk_tag;
        sta_result[entry].wake_seen = sta_write_i.wake_seen;
      end
    end
  end

  // S3 EXPECTATION
  // S3 follows every S2 write that resolves an address by exactly one cycle. Completion readiness
  // takes it from this register instead of sta_done_i, whose valid carries the flush kill of the
  // pipe's S3 stage.
  sq_vec_t s3_next;
  sq_vec_t s3_now_q;

  always_comb begin
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      s3_next[entry] = sta_write[entry] && !(sta_write_i.outcome inside {StaTlbMiss, StaFirstHalf});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_now_q <= '0;
    end else begin
      s3_now_q <= s3_next;
    end
  end

  // ENTRIES
  sq_vec_t complete_pick;
  sq_vec_t xfer_move;
  sq_vec_t xfer_first;

  for (genvar entry = 0; entry < SqEntries; entry++) begin : g_entry
    blsu_sq_entry u_entry (
        .clk_i,
        .rst_ni,
        .alloc_i         (alloc[entry]),
        .alloc_thread_i  (alloc_thread[entry]),
        .alloc_gen_i     (alloc_gen[entry]),
        .alloc_op_i      (alloc_op[entry]),
        .alloc_va_i      (alloc_va[entry]),
        .alloc_pc_hash_i (alloc_pc_hash[entry]),
        .base_write_i    (base_write[entry]),
        .base_va_i       (base_va[entry]),
        .data_write_i    (data_write[entry]),
        .data_i          (data_value[entry]),
        .flush_valid_i,
        .flush_rob_id_i,
        .commit_store_i  (commit_store[entry]),
        .commit_fence_i  (commit_fence[entry]),
        .pick_i          (sta_pick[entry]),
        .sta_write_i     (sta_write[entry]),
        .sta_result_i    (sta_result[entry]),
        .sta_done_i      (sta_done[entry]),
        .tlb_wake_i,
        .complete_i      (complete_pick[entry]),
        .xfer_move_i     (xfer_move[entry]),
        .xfer_first_i    (xfer_first[entry]),
        .valid_o         (valid[entry]),
        .live_o          (live[entry]),
        .kill_o          (kill[entry]),
        .thread_o        (thread[entry]),
        .gen_o           (gen[entry]),
        .op_o            (op[entry]),
        .rob_id_o        (rob_id[entry]),
        .size_o          (size[entry]),
        .imm_o           (imm[entry]),
        .base_valid_o    (base_valid[entry]),
        .va_o            (va[entry]),
        .pc_hash_o       (pc_hash[entry]),
        .data_valid_o    (data_valid[entry]),
        .data_o          (data[entry]),
        .translated_o    (translated[entry]),
        .fault_o         (fault[entry]),
        .cause_o         (cause[entry]),
        .pa_o            (pa[entry]),
        .mask_o          (mask[entry]),
        .split_o         (split[entry]),
        .first_done_o    (first_done[entry]),
        .fault_high_o    (fault_high[entry]),
        .pa_high_o       (pa_high[entry]),
        .mask_high_o     (mask_high[entry]),
        .first_moved_o   (first_moved[entry]),
        .searched_o      (searched[entry]),
        .completed_o     (completed[entry]),
        .committed_o     (committed[entry]),
        .fence_drain_o   (fence_drain[entry]),
        .sta_ready_o     (sta_ready[entry]),
        .release_o       (release_event[entry])
    );
  end

  // STORE-ADDRESS READ
  always_comb begin
    sta_read_o = '0;
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      if (sta_pick_i.index == sq_idx_t'(entry)) begin
        sta_read_o.thread = thread[entry];
        sta_read_o.rob_id = rob_id[entry];
        sta_read_o.op     = op[entry];
        sta_read_o.va     = va[entry];
        sta_read_o.size   = size[entry];
        sta_read_o.pc_hash = pc_hash[entry];
      end
    end
  end

  always_comb begin
    sta_split_read_o = '0;
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      if (sta_pick_i.index == sq_idx_t'(entry)) begin
        sta_split_read_o.second   = first_done[entry];
        sta_split_read_o.first_word = pa[entry][PaW-1:WordOffW];
      end
    end
  end

  // FORWARDING SEARCH
  // An LR writes nothing, so it is left out. AMO and SC are found and make the load wait.
  sq_vec_t source_ok;
  sq_vec_t atomic;

  always_comb begin
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      source_ok[entry] = live[entry] && translated[entry] && !fault[entry] && op[entry] != OpLr;
      atomic[entry]    = op[entry] inside {OpSc, OpAmo};
    end
  end

  // Address of the STA write, for the compare of the probes in the same cycle. The selects
  // ignore the outcome, because an entry that misses or faults is no source in the next cycle.
  mem_size_e                write_size;
  logic      [WordOffW-1:0] write_offset;
  logic                     write_second;
  byte_mask_t               write_mask;
  sq_vec_t                  write_low;
  sq_vec_t                  write_high;

  always_comb begin
    write_size   = SizeByte;
    write_offset = '0;
    write_second = 1'b0;
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      if (sta_write_i.index == sq_idx_t'(entry)) begin
        write_size   = size[entry];
        write_offset = va[entry][WordOffW-1:0];
        write_second = first_done[entry];
      end
    end
    write_mask = write_second ? split_high_mask(write_size, write_offset) :
        size_mask(write_size, sta_write_i.pa[WordOffW-1:0]);
  end

  assign write_low  = sta_write & ~first_done;
  assign write_high = sta_write & first_done;

  for (genvar pipe = 0; pipe < LoadPipes; pipe++) begin : g_forward
    blsu_sq_forward u_forward (
        .clk_i,
        .rst_ni,
        .probe_i         (probe_i[pipe]),
        .search_i        (search_i[pipe]),
        .source_ok_i     (source_ok),
        .thread_i        (thread),
        .rob_id_i        (rob_id),
        .committed_i     (committed),
        .pa_i            (pa),
        .mask_i          (mask),
        .split_i         (split),
        .pa_high_i       (pa_high),
        .mask_high_i     (mask_high),
        .write_word_i    (sta_write_i.pa[PaW-1:WordOffW]),
        .write_mask_i    (write_mask),
        .write_low_i     (write_low),
        .write_high_i    (write_high),
        .data_valid_i    (data_valid),
        .data_arrive_i   (data_write),
        .release_i       (release_q),
        .atomic_i        (atomic),
        .data_i          (data),
        .sq_older_i,
        .found_o         (found_o[pipe])
    );
  end

  // COMPLETION READINESS
  // S3 and arriving data count in their own cycle, so a store is presented in the cycle after S3.
  // Nothing here depends on the flush of this cycle, which is applied after the pick.
  sq_vec_t older_live;  // a live same-thread entry is older
  sq_vec_t store_ready;
  sq_vec_t fence_ready;
  sq_vec_t atomic_fault_ready;
  sq_vec_t atomic_finished;
  sq_vec_t complete_ready;

  always_comb begin
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      older_live[entry] = 1'b0;
      for (int unsigned other = 0; other < SqEntries; other++) begin
        older_live[entry] = older_live[entry] ||
            (live[other] && thread[other] == thread[entry] && sq_older_i[other][entry]);
      end

      store_ready[entry] = op[entry] == OpStore && translated[entry] &&
          (searched[entry] || s3_now_q[entry]) &&
          (fault[entry] || data_valid[entry] || data_match[entry]);
      fence_ready[entry] = is_fence_op(op[entry]) && rob_head_valid_i[thread[entry]] &&
          rob_head_i[thread[entry]] == rob_id[entry] &&
          (!fence_drain[entry] || (!older_live[entry] && csb_empty_i[thread[entry]]));
      atomic_fault_ready[entry] = is_atomic_op(op[entry]) && translated[entry] && fault[entry] &&
          (searched[entry] || s3_now_q[entry]);
      atomic_finished[entry] = atomic_done_i.valid && atomic_done_i.index == sq_idx_t'(entry);
      complete_ready[entry] = live[entry] && !completed[entry] &&
          (store_ready[entry] || fence_ready[entry] || atomic_fault_ready[entry] ||
           atomic_finished[entry]);
    end
  end

  // COMPLETION PICK
  // A picked op that the flush kills in this cycle is dropped. Every younger op of its thread
  // dies in the same flush, so no other completion was due.
  logic        [NumThreads-1:0] complete_picked;
  logic        [NumThreads-1:0] complete_killed;
  logic        [NumThreads-1:0] complete_valid_d;
  completion_t [NumThreads-1:0] complete_d;
  logic        [NumThreads-1:0] complete_store_d;
  logic        [NumThreads-1:0] complete_store_q;
  logic        [NumThreads-1:0] complete_valid_q;
  completion_t [NumThreads-1:0] complete_q;
  sq_vec_t     [NumThreads-1:0] complete_onehot;

  for (genvar t = 0; t < NumThreads; t++) begin : g_complete
    sq_vec_t request;
    sq_idx_t index;

    assign request = complete_ready & of_thread[t];

    blsu_pick_oldest #(
        .Entries(SqEntries)
    ) u_pick (
        .clk_i,
        .rst_ni,
        .req_i   (request),
        .older_i (sq_older_i),
        .valid_o (complete_picked[t]),
        .onehot_o(complete_onehot[t]),
        .index_o (index)
    );

    assign complete_killed[t]  = |(complete_onehot[t] & kill);
    assign complete_valid_d[t] = complete_picked[t] && !complete_killed[t];

    always_comb begin
      complete_d[t]          = '0;
      complete_d[t].sq_index = index;
      complete_d[t].cause    = ExcNone;
      complete_store_d[t]    = 1'b0;
      for (int unsigned entry = 0; entry < SqEntries; entry++) begin
        if (complete_onehot[t][entry]) begin
          complete_d[t].rob_id = rob_id[entry];
          complete_store_d[t]  = op[entry] == OpStore;
          if (atomic_finished[entry]) begin
            complete_d[t].data = atomic_done_i.data;
          end
          if (fault[entry]) begin
            complete_d[t].cause = cause[entry];
            complete_d[t].tval  = fault_high[entry] ? next_word_va(va[entry]) : va[entry];
          end
        end
      end
    end
  end

  always_comb begin
    complete_pick = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      complete_pick = complete_pick | complete_onehot[t];
    end
    complete_pick = complete_pick & ~kill;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_valid_q <= '0;
      complete_store_q <= '0;
    end else begin
      complete_valid_q <= complete_valid_d;
      complete_store_q <= complete_valid_d & complete_store_d;
    end
  end

  always_ff @(posedge clk_i) begin
    complete_q <= complete_d;
  end

  assign complete_valid_o = complete_valid_q;
  assign complete_o = complete_q;

  // TRANSFER TO THE CSB
  // Committed entries are never killed, so the oldest committed entry of a thread is its next
  // store in program order. A split store moves in two transfers, its first half and then its
  // second, and stays in the SQ for forwarding until the second has moved.
  sq_vec_t [NumThreads-1:0] xfer_onehot;
  logic    [NumThreads-1:0] xfer_high;

  for (genvar t = 0; t < NumThreads; t++) begin : g_xfer
    sq_vec_t request;
    logic    offered;
    sq_idx_t index;

    assign request = valid & committed & of_thread[t];

    blsu_pick_oldest #(
        .Entries(SqEntries)
    ) u_pick (
        .clk_i,
        .rst_ni,
        .req_i   (request),
        .older_i (sq_older_i),
        .valid_o (offered),
        .onehot_o(xfer_onehot[t]),
        .index_o (index)
    );

    logic [2*XlenW-1:0] wide_data;

    always_comb begin
      xfer_o[t]       = '0;
      xfer_o[t].valid = offered;
      xfer_high[t]    = 1'b0;
      wide_data       = '0;
      for (int unsigned entry = 0; entry < SqEntries; entry++) begin
        if (xfer_onehot[t][entry]) begin
          wide_data = {{XlenW{1'b0}}, data[entry]} << {pa[entry][WordOffW-1:0], 3'b000};
          xfer_high[t] = split[entry] && first_moved[entry];
          if (xfer_high[t]) begin
            xfer_o[t].line = pa_high[entry][PaW-1:LineOffW];
            xfer_o[t].word = pa_high[entry][PaW-1:WordOffW];
            xfer_o[t].mask = mask_high[entry];
            xfer_o[t].data = wide_data[2*XlenW-1:XlenW];
          end else begin
            xfer_o[t].first_half = split[entry];
            xfer_o[t].line = pa[entry][PaW-1:LineOffW];
            xfer_o[t].word = pa[entry][PaW-1:WordOffW];
            xfer_o[t].mask = mask[entry];
            xfer_o[t].data = wide_data[XlenW-1:0];
          end
        end
      end
    end

    `BLSU_ASSERT(a_xfer_index, offered |-> xfer_onehot[t][index])
  end

  always_comb begin
    xfer_move  = '0;
    xfer_first = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (xfer_ready_i[t]) begin
        xfer_move  = xfer_move | (xfer_onehot[t] & ~(split & ~first_moved));
        xfer_first = xfer_first | (xfer_onehot[t] & split & ~first_moved);
      end
    end
  end

  // RELEASE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= release_event;
    end
  end

  // COUNTS AND EVENTS
  // An entry stays counted through its release cycle, until allocation can reuse it. The
  // counts are registered from the entries held in the next cycle, which are the valid and
  // the allocated ones, because the release vector drives the LQ and the pipes and is too
  // slow to start the count.
  sq_vec_t                              held;
  sq_vec_t                              held_next;
  sq_vec_t [NumThreads-1:0]             of_thread_next;
  logic    [NumThreads-1:0][SqCountW-1:0] count_next;
  logic    [NumThreads-1:0][SqCountW-1:0] count_q;

  assign held      = valid | release_q;
  assign held_next = valid | alloc;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned entry = 0; entry < SqEntries; entry++) begin
        of_thread_next[t][entry] = alloc[entry] ? alloc_thread[entry] == thread_t'(t) :
            of_thread[t][entry];
      end
    end
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_count
    blsu_popcount #(
        .Width(SqEntries)
    ) u_count (
        .clk_i,
        .rst_ni,
        .bits_i (held_next & of_thread_next[t]),
        .count_o(count_next[t])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_next;
    end
  end

  assign sq_count_o = count_q;

  always_comb begin
    events_o = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      events_o[t].stores = complete_store_q[t];
      for (int unsigned p = 0; p < OperandPorts; p++) begin
        if (operand_drop[p] && operand_i[p].thread == thread_t'(t)) begin
          events_o[t].dropped_operand = events_o[t].dropped_operand + 2'd1;
        end
      end
    end
  end

  // OUTPUTS
  assign sta_ready_o = sta_ready;
  assign sq_thread_o = thread;
  assign sq_valid_o  = live;
  always_comb begin
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      sq_addr_ready_o[entry] = translated[entry] || op[entry] != OpStore;
    end
  end

  assign sq_release_o = release_q;
  assign sq_release_next_o = release_event;
  assign sq_data_arrive_o = data_write;

  // ATOMIC AT THE ROB HEAD
  // An atomic starts once it is the head, its address passed S3 and every older store of its
  // thread has left the SQ and the CSB.
  amo_func_e [SqEntries-1:0] amo_func_q;
  sq_vec_t                   atomic_start;

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      if (alloc[entry]) begin
        amo_func_q[entry] <= alloc_op[entry].amo_func;
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      atomic_start[entry] = live[entry] && is_atomic_op(op[entry]) && translated[entry] &&
          !fault[entry] && searched[entry] && data_valid[entry] && !completed[entry] &&
          rob_head_valid_i[thread[entry]] && rob_head_i[thread[entry]] == rob_id[entry] &&
          !older_live[entry] && csb_empty_i[thread[entry]];
    end
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_atomic
    sq_vec_t start;

    assign start = atomic_start & of_thread[t];

    always_comb begin
      atomic_req_o[t]       = '0;
      atomic_req_o[t].valid = |start;
      for (int unsigned entry = 0; entry < SqEntries; entry++) begin
        if (start[entry]) begin
          atomic_req_o[t].index    = sq_idx_t'(entry);
          atomic_req_o[t].rob_id   = rob_id[entry];
          atomic_req_o[t].op       = op[entry];
          atomic_req_o[t].amo_func = amo_func_q[entry];
          atomic_req_o[t].size     = size[entry];
          atomic_req_o[t].pa       = pa[entry];
          atomic_req_o[t].data     = data[entry];
        end
      end
    end

    // Only the head can start
    `BLSU_ASSERT_ONEHOT0(a_one_atomic_start, start)
  end

  // Strict mode changes nothing in the SQ, because allocation and issue keep the threads apart.
  logic unused_config;
  assign unused_config = ^config_i;

  // ASSERTIONS
  for (genvar t = 0; t < NumThreads; t++) begin : g_lane_assert
    for (genvar l = 0; l < LanesPerThread; l++) begin : g_lane
      `BLSU_ASSERT(a_lane_dispatched, lane_alloc_i[t][l].valid |-> dispatch_valid_i[t][l])
      `BLSU_ASSERT(a_lane_index,
                   lane_alloc_i[t][l].valid && lane_alloc_i[t][l].tag.sq |->
                   lane_alloc_i[t][l].tag.index < QueueIdxW'(SqEntries))
    end
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_xfer_assert
    `BLSU_ASSERT(a_xfer_committed_store,
                 xfer_o[t].valid |-> |(xfer_onehot[t] & committed & data_valid & ~fault))
    `BLSU_ASSERT(a_xfer_mask, xfer_o[t].valid |-> xfer_o[t].mask != '0)
  end

  // Each entry is released exactly once per allocation
`ifndef SYNTHESIS
  sq_vec_t open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= (open_q | alloc) & ~release_q;
    end
  end

  `BLSU_ASSERT(a_release_once, (release_q & ~open_q) == '0)
  `BLSU_ASSERT(a_alloc_released, (alloc & (open_q | release_q)) == '0)
`endif

  // Base and data of one store may arrive together on the two ports
  `BLSU_ASSERT(
      a_operand_same_entry,
      (operand_select[0] & operand_select[1]) == '0 || operand_i[0].kind != operand_i[1].kind)
  `BLSU_ASSERT(a_release_held, (release_event & ~valid) == '0)
  `BLSU_ASSERT(a_count_bound, int'(sq_count_o[0]) + int'(sq_count_o[1]) <= SqEntries)
  `BLSU_ASSERT(a_count_held, sq_count_o[0] == SqCountW'($countones(held & of_thread[0])) &&
                             sq_count_o[1] == SqCountW'($countones(held & of_thread[1])))
  `BLSU_ASSERT(a_xfer_ready_only_offered, (xfer_move & ~committed) == '0)
  `BLSU_ASSERT(a_xfer_first_split, (xfer_first & ~(committed & split)) == '0)
  `BLSU_COVER(c_xfer_second_half, |(xfer_move & split))
  `BLSU_ASSERT(a_complete_threads, (complete_onehot[0] & complete_onehot[1]) == '0)
  `BLSU_ASSERT(a_s3_expected, (s3_now_q & ~kill) == sta_done)

  // An atomic result names a live atomic of its thread that is picked for completion at once
  `BLSU_ASSERT(a_atomic_done_entry,
               atomic_done_i.valid |-> live[atomic_done_i.index] &&
               is_atomic_op(op[atomic_done_i.index]) && !completed[atomic_done_i.index])
  `BLSU_ASSERT(a_atomic_done_picked,
               atomic_done_i.valid |-> complete_pick[atomic_done_i.index])
  `BLSU_ASSERT_KNOWN(a_complete_valid_known, complete_valid_o)
  `BLSU_ASSERT_KNOWN(a_release_known, sq_release_o)
  `BLSU_ASSERT_KNOWN(a_ready_known, sta_ready_o)

  for (genvar t = 0; t < NumThreads; t++) begin : g_complete_assert
    `BLSU_ASSERT(a_drop_whole_thread,
                 complete_killed[t] |-> (complete_ready & of_thread[t] & ~kill) == '0)
  end

endmodule
