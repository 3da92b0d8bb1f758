// One load pipe, P0 to P3, from the LQ read to writeback or a wait state.
`include "blsu_assert.svh"

// The assertions sample the asynchronous reset to disable themselves
/* verilator lint_off SYNCASYNCNET */
module blsu_load_pipe
  import blsu_pkg::*;
#(
    parameter int unsigned PipeIndex = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            strict_i,
    input  lq_pick_t                        pick_i,
    input  lq_read_t                        read_i,
    input  lq_vec_t                         store_wait_i,      // LQ entries' store-set wait
    input  logic                            high_i,            // second half of the other pipe's pick
    output lq_idx_t                         p1_index_o,
    output lq_read_t                        p1_op_o,
    input  lq_idx_t                         partner_index_i,
    input  lq_read_t                        partner_op_i,
    input  logic                            partner_tlb_hit_i,
    output load_half_t                      half_o,
    input  load_half_t                      partner_i,
    output logic                            kept_high_o,       // P3 second half from the kept word
    input  logic                            kept_i,            // this pipe's P3 half is kept
    output logic           [NumThreads-1:0] head_kept_low_o,        // head's first half kept
    output logic           [NumThreads-1:0] head_kept_high_o,  // head's second half kept
    input  logic           [NumThreads-1:0] flush_valid_i,
    input  rob_id_t        [NumThreads-1:0] flush_rob_id_i,
    input  sq_vec_t                         sq_release_i,
    input  logic                            inval_valid_i,     // notice accepted this cycle
    input  line_addr_t                      inval_line_i,
    input  logic           [NumThreads-1:0] write_done_i,      // CSB write answered done
    input  line_addr_t                      write_line_i,
    input  logic           [NumThreads-1:0] rob_head_valid_i,
    input  rob_id_t        [NumThreads-1:0] rob_head_i,
    output logic                            tlb_req_valid_o,
    output tlb_req_t                        tlb_req_o,
    input  tlb_resp_t                       tlb_resp_i,
    input  walk_mask_t     [NumThreads-1:0] tlb_wake_i,
    output logic                            cache_rd_valid_o,
    output cache_rd_req_t                   cache_rd_o,
    /* verilator lint_off UNUSEDSIGNAL */  // writable matters only to need-writable reads
    input  cache_rd_resp_t                  cache_rd_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output sq_probe_t                       sq_probe_o,
    output sq_search_t                      sq_search_o,
    input  sq_found_t                       sq_found_i,
    output csb_search_t                     csb_search_o,
    input  csb_found_t                      csb_found_i,
    output mshr_req_t                       mshr_req_o,
    input  mshr_resp_t                      mshr_resp_i,
    output logic                            load_wb_valid_o,
    output load_wb_t                        load_wb_o,
    output load_result_t                    result_o,
    output load_result_high_t               result_high_o,
    output events_t        [NumThreads-1:0] events_o
);

  if (PipeIndex >= LoadPipes) begin : g_bad_index
    $error("PipeIndex %0d is not a load pipe", PipeIndex);
  end

  // STAGE REGISTERS
  logic                        p1_valid_q;
  logic                        p1_high_q;
  lq_idx_t                     p1_index_q;
  lq_read_t                    p1_op_q;

  // Each stage of a split load carries its half: the pipe's byte mask, whether the op is
  // one half of a pair, and whether it is the second half
  logic                        p2_valid_q;
  lq_idx_t                     p2_index_q;
  lq_read_t                    p2_op_q;
  byte_mask_t                  p2_mask_q;
  logic                        p2_paired_q;
  logic                        p2_high_q;

  logic                        p3_valid_q;
  lq_idx_t                     p3_index_q;
  lq_read_t                    p3_op_q;
  exc_cause_e                  p3_cause_q;
  logic                        p3_tlb_miss_q;
  walk_tag_t                   p3_walk_tag_q;
  logic                        p3_wake_seen_q;  // walk-tag wake seen in P2
  pa_t                         p3_pa_q;
  logic                        p3_snoop_q;  // cancelled by a snoop in P2
  byte_mask_t                  p3_mask_q;
  logic                        p3_paired_q;
  logic                        p3_high_q;
  logic                        p3_pair_hit_q;  // the other half translated too
  logic                        p3_store_wait_q;  // store-set wait seen in P2

  // Strict mode holds the TLB answer here for one cycle and reads the cache from it
  logic                        hold_valid_q;
  lq_idx_t                     hold_index_q;
  lq_read_t                    hold_op_q;
  exc_cause_e                  hold_cause_q;
  logic                        hold_tlb_hit_q;
  logic                        hold_tlb_miss_q;
  walk_tag_t                   hold_walk_tag_q;
  logic                        hold_wake_seen_q;  // walk-tag wake seen in P2
  pa_t                         hold_pa_q;
  byte_mask_t                  hold_mask_q;
  logic                        hold_paired_q;
  logic                        hold_high_q;
  logic                        hold_pair_hit_q;
  logic                        hold_store_wait_q;

  events_t    [NumThreads-1:0] events_d;
  events_t    [NumThreads-1:0] events_q;

  // FLUSH KILL PER STAGE
  logic                        p0_kill;
  logic                        p1_kill;
  logic                        p2_kill;
  logic                        hold_kill;
  logic                        p3_kill;

  // A flush in the pick cycle is applied in P1 from registered copies, to keep the
  // flush compare off the pick and LQ read path
  logic       [NumThreads-1:0] flush_valid_q;
  rob_id_t    [NumThreads-1:0] flush_rob_id_q;

  // A second half reads the first half's P1 registers from the other pipe
  lq_read_t p1_op;
  lq_idx_t  p1_index;

  assign p1_op = p1_high_q ? partner_op_i : p1_op_q;
  assign p1_index = p1_high_q ? partner_index_i : p1_index_q;
  assign p1_op_o = p1_op_q;
  assign p1_index_o = p1_index_q;

  assign p0_kill = flush_valid_q[p1_op.thread] && rob_killed(
      p1_op.rob_id, flush_rob_id_q[p1_op.thread]
  );
  assign p1_kill = p0_kill || flush_valid_i[p1_op.thread] && rob_killed(
      p1_op.rob_id, flush_rob_id_i[p1_op.thread]
  );
  assign p2_kill = flush_valid_i[p2_op_q.thread] && rob_killed(
      p2_op_q.rob_id, flush_rob_id_i[p2_op_q.thread]
  );
  assign hold_kill = flush_valid_i[hold_op_q.thread] && rob_killed(
      hold_op_q.rob_id, flush_rob_id_i[hold_op_q.thread]
  );
  assign p3_kill = flush_valid_i[p3_op_q.thread] && rob_killed(
      p3_op_q.rob_id, flush_rob_id_i[p3_op_q.thread]
  );

  // SNOOP
  // A load of the line named by an accepted notice or by the other thread's write is cancelled
  // in P2 and P3, unless it is its thread's ROB head.
  function automatic logic snoop_hit(thread_t thread, line_addr_t line);
    logic hit;
    hit = inval_valid_i && (inval_line_i == line);
    for (int unsigned u = 0; u < NumThreads; u++) begin
      if (write_done_i[u] && thread != thread_t'(u) && write_line_i == line) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic snoop_exempt(thread_t thread, rob_id_t rob_id);
    return rob_head_valid_i[thread] && (rob_head_i[thread] == rob_id);
  endfunction

  // P0
  logic p1_valid_d;

  assign p1_valid_d = pick_i.valid;

  // P1
  // A crossing load is translated in two halves, the first on pipe 0 with the load's own
  // address and the second on pipe 1 with the first byte of the next word.
  logic       p1_valid;
  logic       p1_paired;
  va_t        p1_va;
  byte_mask_t p1_mask;
  logic       p2_valid_d;

  assign p1_valid = p1_valid_q || p1_high_q;
  assign p1_paired = crosses_word(p1_op.size, p1_op.va[WordOffW-1:0]);
  assign p1_va = p1_high_q ? next_word_va(p1_op.va) : p1_op.va;
  assign p1_mask = p1_high_q ? split_high_mask(p1_op.size, p1_op.va[WordOffW-1:0]) : size_mask(
      p1_op.size, p1_op.va[WordOffW-1:0]
  );

  assign tlb_req_valid_o = p1_valid && !p1_kill;
  assign tlb_req_o.thread = p1_op.thread;
  assign tlb_req_o.va = p1_va;
  assign tlb_req_o.access = AccessLoad;

  assign p2_valid_d = p1_valid && !p1_kill;

  // P2
  logic       p2_tlb_hit;
  logic       p2_tlb_miss;
  exc_cause_e p2_cause;
  logic       p2_wake_seen;
  logic       p2_pair_hit;
  logic       p2_read;
  logic       hold_valid_d;

  always_comb begin
    p2_tlb_hit  = 1'b0;
    p2_tlb_miss = 1'b0;
    p2_cause    = ExcNone;
    unique case (tlb_resp_i.status)
      TlbHit:         p2_tlb_hit = 1'b1;
      TlbMiss:        p2_tlb_miss = 1'b1;
      TlbPageFault:   p2_cause = ExcLoadPage;
      TlbAccessFault: p2_cause = ExcLoadAccess;
    endcase
  end

  assign p2_wake_seen = tlb_wake_i[p2_op_q.thread][tlb_resp_i.walk_tag];

  // A load picked before its store-set prediction was taken finds the wait here
  logic p2_store_wait;

  assign p2_store_wait = store_wait_i[p2_index_q];

  // A half reads the cache only when both halves hit in the TLB, so a load that faults on
  // either half makes no cache access
  assign p2_pair_hit = !p2_paired_q || partner_tlb_hit_i;

  assign p2_read = !strict_i && p2_valid_q && !p2_kill && p2_tlb_hit && p2_pair_hit;
  assign hold_valid_d = strict_i && p2_valid_q && !p2_kill;

  // P2 HOLD, STRICT MODE
  // A P2 op would read the cache in the other thread's slot, so it waits here one cycle.
  // Wake-ups of its walk tag in this cycle travel with it to P3.
  logic hold_read;
  logic hold_wake_seen;
  logic p3_valid_d;

  assign hold_read = hold_valid_q && !hold_kill && hold_tlb_hit_q && hold_pair_hit_q;
  assign hold_wake_seen = hold_wake_seen_q || tlb_wake_i[hold_op_q.thread][hold_walk_tag_q];

  assign p3_valid_d = strict_i ? hold_valid_q && !hold_kill : p2_valid_q && !p2_kill;

  // CACHE READ
  // The strict-mode select is a registered mode bit, so the TLB answer passes one AND-OR
  // level on its way to the read address.
  assign cache_rd_valid_o = p2_read || hold_read;
  assign cache_rd_o.thread = strict_i ? hold_op_q.thread : p2_op_q.thread;
  assign cache_rd_o.pa = strict_i ? hold_pa_q : tlb_resp_i.pa;
  assign cache_rd_o.need_writable = 1'b0;

  // The read of this cycle returns the data from before the notice, so it is stale. In strict
  // mode the read is made from the hold stage, and a load still in P2 reads after the notice.
  logic p2_snoop;
  logic hold_snoop;
  logic read_snoop;

  assign p2_snoop = p2_read && snoop_hit(
      p2_op_q.thread, tlb_resp_i.pa[PaW-1:LineOffW]
  ) && !snoop_exempt(
      p2_op_q.thread, p2_op_q.rob_id
  );
  assign hold_snoop = hold_read && snoop_hit(
      hold_op_q.thread, hold_pa_q[PaW-1:LineOffW]
  ) && !snoop_exempt(
      hold_op_q.thread, hold_op_q.rob_id
  );
  assign read_snoop = strict_i ? hold_snoop : p2_snoop;

  // SQ PROBE
  // The SQ compares the read address with its entries one cycle ahead of the P3 search, so
  // the search starts from its registered matches.
  assign sq_probe_o.word = cache_rd_o.pa[PaW-1:WordOffW];
  assign sq_probe_o.mask = strict_i ? hold_mask_q : p2_mask_q;

  // P3 SEARCH
  logic       p3_translated;
  logic       p3_live;

  assign p3_translated = p3_valid_q && (p3_cause_q == ExcNone) && !p3_tlb_miss_q && p3_pair_hit_q;
  assign p3_live = p3_valid_q && !p3_kill;

  // The searches are left unqualified by the flush so the flush input stays off the CAM path
  assign sq_search_o.valid = p3_translated;
  assign sq_search_o.thread = p3_op_q.thread;
  assign sq_search_o.word = p3_pa_q[PaW-1:WordOffW];
  assign sq_search_o.mask = p3_mask_q;
  assign sq_search_o.older_stores = p3_op_q.older_stores;

  assign csb_search_o.valid = p3_translated;
  assign csb_search_o.thread = p3_op_q.thread;
  assign csb_search_o.word = p3_pa_q[PaW-1:WordOffW];
  assign csb_search_o.mask = p3_mask_q;

  // KEPT HALF OF A CROSSING HEAD LOAD
  // When one half of the thread's head load has its value and the other waits, pipe 0 keeps
  // that half's word, so the next pass needs only the other half. Without it a notice of the
  // first line while the second is being filled would make every pass miss again. Every older
  // store of a head is committed and was searched, so no later store can change the word.
  logic                             keep_hit;
  logic                             keep_first;
  logic                             keep_second;
  logic                             p3_kept;
  logic    [NumThreads-1:0]         keep_valid_d, keep_valid_q;
  logic    [NumThreads-1:0]         keep_high_d, keep_high_q;  // the second half is kept
  lq_idx_t [NumThreads-1:0]         keep_index_d, keep_index_q;
  rob_id_t [NumThreads-1:0]         keep_rob_id_d, keep_rob_id_q;
  xdata_t  [NumThreads-1:0]         keep_data_d, keep_data_q;

  if (PipeIndex == 0) begin : g_keep
    assign keep_hit = p3_valid_q && p3_paired_q && keep_valid_q[p3_op_q.thread]
        && keep_index_q[p3_op_q.thread] == p3_index_q
        && keep_rob_id_q[p3_op_q.thread] == p3_op_q.rob_id;
    assign keep_first = keep_hit && !keep_high_q[p3_op_q.thread];
    assign keep_second = keep_hit && keep_high_q[p3_op_q.thread];
  end else begin : g_no_keep
    assign keep_hit = 1'b0;
    assign keep_first = 1'b0;
    assign keep_second = 1'b0;
  end

  // Pipe 1 learns from pipe 0 that its second half is kept
  assign head_kept_low_o = keep_valid_q & ~keep_high_q;
  assign head_kept_high_o = keep_valid_q & keep_high_q;
  assign p3_kept = keep_first || (kept_i && p3_high_q);
  assign kept_high_o = keep_second;

  // P3 DECISION OF THIS HALF
  // A half whose partner missed in the TLB or faulted made no access. It counts as done here
  // and the partner's outcome decides.
  logic                         p3_done;
  logic                         p3_fault;
  logic                         p3_from_sq;
  logic                         p3_from_csb;
  logic                         p3_miss;
  wait_reason_e                 p3_reason;
  logic         [QueueIdxW-1:0] p3_wake_tag;
  logic                         p3_wake_seen;

  assign p3_fault = p3_cause_q != ExcNone;

  always_comb begin
    p3_done      = 1'b0;
    p3_from_sq   = 1'b0;
    p3_from_csb  = 1'b0;
    p3_miss      = 1'b0;
    p3_reason    = WaitNone;
    p3_wake_tag  = '0;
    p3_wake_seen = 1'b0;
    if (p3_fault) begin
      p3_done = 1'b1;
    end else if (p3_tlb_miss_q) begin
      p3_reason    = WaitTlb;
      p3_wake_tag  = QueueIdxW'(p3_walk_tag_q);
      p3_wake_seen = p3_wake_seen_q || tlb_wake_i[p3_op_q.thread][p3_walk_tag_q];
    end else if (!p3_pair_hit_q) begin
      p3_done = 1'b1;
    end else if (p3_kept) begin
      p3_done = 1'b1;
    end else if (sq_found_i.hit) begin
      // The source's wake of this cycle comes from the SQ's one-hot select rather than through
      // the SQ index, which keeps the index decode off the LQ's result path.
      p3_wake_tag = QueueIdxW'(sq_found_i.index);
      if (sq_found_i.atomic) begin
        p3_reason    = WaitAtomic;
        p3_wake_seen = sq_found_i.freed;
      end else if (!sq_found_i.covers) begin
        p3_reason = WaitPartial;
      end else if (!sq_found_i.data_valid) begin
        p3_reason    = WaitFwdData;
        p3_wake_seen = sq_found_i.data_arrive || sq_found_i.freed;
      end else begin
        p3_done    = 1'b1;
        p3_from_sq = 1'b1;
      end
    end else if (csb_found_i.hit) begin
      if (csb_found_i.covers) begin
        p3_done     = 1'b1;
        p3_from_csb = 1'b1;
      end else begin
        p3_reason = WaitPartial;
      end
    end else begin
      case (cache_rd_resp_i.status)
        CacheHit: p3_done = 1'b1;
        CacheMiss: begin
          p3_miss = 1'b1;
          if (mshr_resp_i.granted) begin
            p3_reason   = WaitMiss;
            p3_wake_tag = QueueIdxW'(mshr_resp_i.index);
          end else begin
            p3_reason = WaitNoMshr;
          end
        end
        default:  p3_reason = WaitBusy;
      endcase
    end
  end

  // The request skips the forwarding result and the flush to keep both off the miss
  // table path. A load that forwards or dies leaves its MSHR to finish, like a flushed one.
  assign mshr_req_o.valid  = p3_translated && !p3_kept && cache_rd_resp_i.status == CacheMiss;
  assign mshr_req_o.thread = p3_op_q.thread;
  assign mshr_req_o.line   = p3_pa_q[PaW-1:LineOffW];
  assign mshr_req_o.kind   = MissRead;

  // SOURCE WORD
  xdata_t source_data;

  always_comb begin
    if (p3_kept) begin
      source_data = keep_data_q[p3_op_q.thread];
    end else if (p3_from_sq) begin
      source_data = sq_found_i.data;
    end else if (p3_from_csb) begin
      source_data = csb_found_i.data;
    end else begin
      source_data = cache_rd_resp_i.data;
    end
  end

  // SNOOP CANCEL
  // Only a load that would write back is cancelled. A waiting load reads the cache again anyway.
  logic p3_snoop_now;

  assign p3_snoop_now = p3_translated && snoop_hit(
      p3_op_q.thread, p3_pa_q[PaW-1:LineOffW]
  ) && !snoop_exempt(
      p3_op_q.thread, p3_op_q.rob_id
  );

  // HALF TO THE OTHER PIPE
  assign half_o.cause = p3_cause_q;
  assign half_o.va = p3_op_q.va;
  assign half_o.tlb_miss = p3_tlb_miss_q;
  assign half_o.done = p3_done;
  assign half_o.reason = p3_reason;
  assign half_o.wake_tag = p3_wake_tag;
  assign half_o.wake_seen = p3_wake_seen;
  assign half_o.cancel = p3_snoop_q || p3_snoop_now;
  assign half_o.from_sq = p3_from_sq;
  assign half_o.from_csb = p3_from_csb;
  assign half_o.forwarded = p3_from_sq && !sq_found_i.committed;
  assign half_o.source_rob_id = sq_found_i.rob_id;
  assign half_o.word = p3_pa_q[PaW-1:WordOffW];
  assign half_o.data = source_data;

  // MERGE OF THE TWO HALVES
  // The first half's fault wins, then its TLB miss, then the second half's fault, then a
  // wait, first half first. The whole load waits for the one event and both halves run again.
  logic                         merge;
  logic                         load_done;
  logic                         load_fault;
  exc_cause_e                   load_cause;
  va_t                          load_tval;
  wait_reason_e                 load_reason;
  logic         [QueueIdxW-1:0] load_wake_tag;
  logic                         load_wake_seen;
  logic                         load_from_sq;
  logic                         load_from_csb;
  logic                         load_snoop;

  assign merge = p3_paired_q && !p3_high_q;

  always_comb begin
    load_done      = p3_done;
    load_fault     = p3_fault;
    load_cause     = p3_cause_q;
    load_tval      = p3_op_q.va;
    load_reason    = p3_reason;
    load_wake_tag  = p3_wake_tag;
    load_wake_seen = p3_wake_seen;
    load_from_sq   = p3_from_sq;
    load_from_csb  = p3_from_csb;
    load_snoop     = half_o.cancel;
    if (merge) begin
      load_from_sq  = p3_from_sq || partner_i.from_sq;
      load_from_csb = p3_from_csb || partner_i.from_csb;
      load_snoop    = half_o.cancel || partner_i.cancel;
      // A first half still missing in the TLB may fault once walked, and its fault wins
      // over the second half's, so the load waits for the walk first.
      if (p3_fault) begin
        load_done = 1'b1;
      end else if (p3_tlb_miss_q) begin
        load_done = 1'b0;
      end else if (partner_i.cause != ExcNone) begin
        load_done  = 1'b1;
        load_fault = 1'b1;
        load_cause = partner_i.cause;
        load_tval  = partner_i.va;
      end else if (partner_i.tlb_miss || (p3_done && !partner_i.done)) begin
        load_done      = 1'b0;
        load_reason    = partner_i.reason;
        load_wake_tag  = partner_i.wake_tag;
        load_wake_seen = partner_i.wake_seen;
      end
    end
  end

  // P3 ALIGN AND EXTEND
  // The two source words are shifted as one 16-byte value, so the merge is no deeper than
  // the shift of a single word.
  xdata_t partner_data;
  xdata_t shifted_data;
  xdata_t load_data;

  assign partner_data = keep_second ? keep_data_q[p3_op_q.thread] : partner_i.data;
  assign shifted_data = XlenW'({partner_data, source_data} >> {p3_op_q.va[WordOffW-1:0], 3'b000});

  always_comb begin
    case (p3_op_q.size)
      SizeByte: load_data = {{(XlenW - 8) {p3_op_q.sign && shifted_data[7]}}, shifted_data[7:0]};
      SizeHalf: load_data = {{(XlenW - 16) {p3_op_q.sign && shifted_data[15]}}, shifted_data[15:0]};
      SizeWord: load_data = {{(XlenW - 32) {p3_op_q.sign && shifted_data[31]}}, shifted_data[31:0]};
      default: load_data = shifted_data;
    endcase
  end

  // WRITEBACK AND RESULT
  // The second half of a split load writes back nothing of its own. A load whose predicted
  // store was unresolved in P2 waits instead of writing back, and its entry's wait flop keeps
  // it from the pickers until the store resolves.
  logic p3_cancel;
  logic p3_stall;
  logic p3_report;
  logic p3_wb;

  assign p3_cancel = load_done && !load_fault && load_snoop;
  assign p3_stall = load_done && !load_fault && p3_store_wait_q;
  assign p3_report = p3_live && !p3_high_q;
  assign p3_wb = load_done && !p3_cancel && !p3_stall;

  assign load_wb_valid_o = p3_report && p3_wb;
  assign load_wb_o.thread = p3_op_q.thread;
  assign load_wb_o.rob_id = p3_op_q.rob_id;
  assign load_wb_o.lq_index = p3_index_q;
  assign load_wb_o.data = load_fault ? '0 : load_data;
  assign load_wb_o.cause = load_cause;
  assign load_wb_o.tval = load_fault ? load_tval : '0;

  assign result_o.valid = p3_report;
  assign result_o.index = p3_index_q;
  assign result_o.outcome = p3_wb ? LoadDone : LoadWait;
  assign result_o.reason = p3_cancel ? WaitSnoop : p3_stall ? WaitStoreSet : load_reason;
  assign result_o.wake_tag = load_wake_tag;
  assign result_o.wake_seen = load_wake_seen;
  assign result_o.pa = p3_translated ? p3_pa_q : '0;
  // A committed source can have waited in the SQ behind a full CSB for longer than the ROB-ID
  // wrap, so it is marked like a CSB source, which is older than every uncommitted store.
  assign result_o.forwarded = half_o.forwarded;
  assign result_o.source_rob_id = sq_found_i.rob_id;

  assign result_high_o.split = merge;
  assign result_high_o.word = partner_i.word;
  assign result_high_o.forwarded = merge && partner_i.forwarded;
  assign result_high_o.source_rob_id = partner_i.source_rob_id;
  // The result has one reason, the first half's when that half waits, so a busy second half
  // is reported beside it
  assign result_high_o.busy = merge && partner_i.reason == WaitBusy;

  // KEPT WORD UPDATE
  // A half is kept when the merged load waits on the other half. The word goes when the load
  // is written back or killed, and a kill in the P3 cycle stops the write through p3_live.
  // The flush clear compares the stored ROB ID, which may belong to an earlier head, so it
  // is applied ahead of the write. Otherwise a flush of younger ops drops the new word.
  // A load that was not yet the head when it read may carry a snoop cancel on either half,
  // and a cancelled word must not be kept, so that pass keeps nothing.
  logic keep_set;
  logic keep_set_high;

  assign keep_set = p3_live && merge && snoop_exempt(p3_op_q.thread, p3_op_q.rob_id) && !load_done
      && p3_translated && (p3_done != partner_i.done) && !load_snoop;
  assign keep_set_high = partner_i.done;

  always_comb begin
    keep_valid_d  = keep_valid_q;
    keep_high_d   = keep_high_q;
    keep_index_d  = keep_index_q;
    keep_rob_id_d = keep_rob_id_q;
    keep_data_d   = keep_data_q;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if ((load_wb_valid_o && keep_hit && p3_op_q.thread == thread_t'(t))
          || (flush_valid_i[t] && rob_killed(keep_rob_id_q[t], flush_rob_id_i[t]))) begin
        keep_valid_d[t] = 1'b0;
      end
      if (PipeIndex == 0 && keep_set && p3_op_q.thread == thread_t'(t)) begin
        keep_valid_d[t]  = 1'b1;
        keep_high_d[t]   = keep_set_high;
        keep_index_d[t]  = p3_index_q;
        keep_rob_id_d[t] = p3_op_q.rob_id;
        keep_data_d[t]   = keep_set_high ? partner_data : source_data;
      end
    end
  end

  // EVENTS
  // Registered to keep the counters off the P3 decision path, so they count one cycle late
  always_comb begin
    events_d = '0;
    if (p3_report) begin
      events_d[p3_op_q.thread].loads = 2'(p3_wb && !load_fault);
      events_d[p3_op_q.thread].forwards = 2'(p3_wb && !load_fault
                                             && (load_from_sq || load_from_csb));
      events_d[p3_op_q.thread].replay_tlb = 2'(!load_done && load_reason == WaitTlb);
      events_d[p3_op_q.thread].replay_miss = 2'(!load_done && load_reason == WaitMiss);
      events_d[p3_op_q.thread].replay_no_mshr = 2'(!load_done && load_reason == WaitNoMshr);
      events_d[p3_op_q.thread].replay_fwd_data = 2'(!load_done && load_reason == WaitFwdData);
      events_d[p3_op_q.thread].replay_partial = 2'(!load_done && load_reason == WaitPartial);
      events_d[p3_op_q.thread].replay_busy = 2'(!load_done && load_reason == WaitBusy);
    end
  end

  assign events_o = events_q;

  // CONTROL FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_high_q <= 1'b0;
      flush_valid_q <= '0;
      p2_valid_q <= 1'b0;
      hold_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p3_snoop_q <= 1'b0;
      keep_valid_q <= '0;
      events_q <= '0;
    end else begin
      p1_valid_q <= p1_valid_d;
      p1_high_q <= high_i;
      flush_valid_q <= flush_valid_i;
      p2_valid_q <= p2_valid_d;
      hold_valid_q <= hold_valid_d;
      p3_valid_q <= p3_valid_d;
      p3_snoop_q <= read_snoop;
      keep_valid_q <= keep_valid_d;
      events_q <= events_d;
    end
  end

  // PAYLOAD FLOPS
  // Released SQ entries leave the older-store mask in every stage, as they do in the LQ
  always_ff @(posedge clk_i) begin
    flush_rob_id_q <= flush_rob_id_i;
    keep_high_q <= keep_high_d;
    keep_index_q <= keep_index_d;
    keep_rob_id_q <= keep_rob_id_d;
    keep_data_q <= keep_data_d;
    p1_index_q <= pick_i.index;
    p1_op_q <= read_i;
    p1_op_q.older_stores <= read_i.older_stores & ~sq_release_i;

    p2_index_q <= p1_index;
    p2_op_q <= p1_op;
    p2_op_q.va <= p1_va;
    p2_op_q.older_stores <= p1_op.older_stores & ~sq_release_i;
    p2_mask_q <= p1_mask;
    p2_paired_q <= p1_paired;
    p2_high_q <= p1_high_q;

    if (strict_i) begin
      hold_index_q <= p2_index_q;
      hold_op_q <= p2_op_q;
      hold_op_q.older_stores <= p2_op_q.older_stores & ~sq_release_i;
      hold_cause_q <= p2_cause;
      hold_tlb_hit_q <= p2_tlb_hit;
      hold_tlb_miss_q <= p2_tlb_miss;
      hold_walk_tag_q <= tlb_resp_i.walk_tag;
      hold_wake_seen_q <= p2_wake_seen;
      hold_pa_q <= tlb_resp_i.pa;
      hold_mask_q <= p2_mask_q;
      hold_paired_q <= p2_paired_q;
      hold_high_q <= p2_high_q;
      hold_pair_hit_q <= p2_pair_hit;
      hold_store_wait_q <= p2_store_wait;
    end

    if (strict_i) begin
      p3_index_q <= hold_index_q;
      p3_op_q <= hold_op_q;
      p3_op_q.older_stores <= hold_op_q.older_stores & ~sq_release_i;
      p3_cause_q <= hold_cause_q;
      p3_tlb_miss_q <= hold_tlb_miss_q;
      p3_walk_tag_q <= hold_walk_tag_q;
      p3_wake_seen_q <= hold_wake_seen;
      p3_pa_q <= hold_pa_q;
      p3_mask_q <= hold_mask_q;
      p3_paired_q <= hold_paired_q;
      p3_high_q <= hold_high_q;
      p3_pair_hit_q <= hold_pair_hit_q;
      p3_store_wait_q <= hold_store_wait_q;
    end else begin
      p3_index_q <= p2_index_q;
      p3_op_q <= p2_op_q;
      p3_op_q.older_stores <= p2_op_q.older_stores & ~sq_release_i;
      p3_cause_q <= p2_cause;
      p3_tlb_miss_q <= p2_tlb_miss;
      p3_walk_tag_q <= tlb_resp_i.walk_tag;
      p3_wake_seen_q <= p2_wake_seen;
      p3_pa_q <= tlb_resp_i.pa;
      p3_mask_q <= p2_mask_q;
      p3_paired_q <= p2_paired_q;
      p3_high_q <= p2_high_q;
      p3_pair_hit_q <= p2_pair_hit;
      p3_store_wait_q <= p2_store_wait;
    end
  end

  // ASSERTIONS
  `BLSU_ASSERT_KNOWN(a_tlb_req_valid_known, tlb_req_valid_o)
  `BLSU_ASSERT_KNOWN(a_cache_rd_valid_known, cache_rd_valid_o)
  `BLSU_ASSERT_KNOWN(a_wb_valid_known, load_wb_valid_o)
  `BLSU_ASSERT_KNOWN(a_result_valid_known, result_o.valid)
  `BLSU_ASSERT_KNOWN(a_mshr_req_valid_known, mshr_req_o.valid)
  `BLSU_ASSERT_KNOWN(a_search_valid_known, sq_search_o.valid)

  `BLSU_ASSERT(a_pick_known, pick_i.valid |-> !$isunknown({pick_i.index, read_i.thread,
                                                           read_i.rob_id}))
  `BLSU_ASSERT(a_tlb_resp_known, p2_valid_q |-> !$isunknown(tlb_resp_i.status))
  `BLSU_ASSERT(a_cache_resp_known, p3_translated |-> !$isunknown(cache_rd_resp_i.status))
  `BLSU_ASSERT(a_cache_status_legal, p3_translated |-> cache_rd_resp_i.status != 2'd3)
  `BLSU_ASSERT(a_mshr_resp_known, mshr_req_o.valid |-> !$isunknown(mshr_resp_i.granted))

  // The LQ marks a picked entry in flight, so it cannot be in this pipe twice
  logic pick_in_flight;

  assign pick_in_flight = (p1_valid && p1_index == pick_i.index)
      || (p2_valid_q && p2_index_q == pick_i.index) || (hold_valid_q && hold_index_q == pick_i.index)
      || (p3_valid_q && p3_index_q == pick_i.index);

  `BLSU_ASSERT(a_pick_not_in_flight, pick_i.valid |-> !pick_in_flight)

  `BLSU_ASSERT(a_wb_is_done, load_wb_valid_o == (result_o.valid && result_o.outcome == LoadDone))
  `BLSU_ASSERT(a_wait_has_reason,
               result_o.valid && result_o.outcome == LoadWait |-> result_o.reason != WaitNone)
  `BLSU_ASSERT(a_miss_wait_requested, p3_live && p3_miss |-> mshr_req_o.valid)
  `BLSU_ASSERT(a_no_output_when_killed, p3_kill |-> !load_wb_valid_o && !result_o.valid)
  `BLSU_ASSERT(a_no_tlb_req_when_killed, p1_kill |-> !tlb_req_valid_o)
  `BLSU_ASSERT(a_no_cache_rd_when_killed, (strict_i ? hold_kill : p2_kill) |-> !cache_rd_valid_o)

  // The hold stage is used in strict mode only, and a flush of its thread ends its op
  `BLSU_ASSERT(a_hold_strict_only, hold_valid_q |-> strict_i)
  `BLSU_ASSERT(a_p2_kill_not_held, p2_valid_q && p2_kill |=> !hold_valid_q)
  `BLSU_ASSERT(a_hold_kill_not_in_p3, hold_valid_q && hold_kill |=> !p3_valid_q)

  // The mode changes with both threads quiet, so no op is in the pipe across the switch
  logic pipe_busy;

  assign pipe_busy = p1_valid || p2_valid_q || hold_valid_q || p3_valid_q;

  `BLSU_ASSERT(a_mode_change_empty, $changed(strict_i) |-> !pipe_busy)

  logic wb_cause_legal;

  assign wb_cause_legal = load_wb_o.cause inside {ExcNone, ExcLoadMisaligned, ExcLoadAccess,
                                                  ExcLoadPage};

  `BLSU_ASSERT(a_wb_load_cause, load_wb_valid_o |-> wb_cause_legal)
  `BLSU_ASSERT(a_fault_no_access,
               p3_valid_q && p3_fault |-> !sq_search_o.valid && !mshr_req_o.valid)

  `BLSU_ASSERT(a_snoop_p2_no_wb, p3_snoop_q |-> !load_wb_valid_o)
  `BLSU_ASSERT(a_snoop_p3_no_wb, p3_translated && snoop_hit(p3_op_q.thread, p3_pa_q[PaW-1:LineOffW]
                                 ) && !snoop_exempt(p3_op_q.thread, p3_op_q.rob_id
                                 ) |-> !load_wb_valid_o)
  `BLSU_ASSERT(a_split_partner_cancel, merge && partner_i.cancel |-> !load_wb_valid_o)

  // SPLIT LOADS
  // Pipe 0 carries first halves and pipe 1 second halves. The halves move in step, so the
  // second half is in the other pipe's matching stage with the same op.
  if (PipeIndex == 0) begin : g_first_half_pipe
    `BLSU_ASSERT(a_no_high_here, !p1_high_q && !(p2_valid_q && p2_high_q))
  end else begin : g_second_half_pipe
    `BLSU_ASSERT(a_high_alone, p1_high_q |-> !p1_valid_q)
    `BLSU_ASSERT(a_no_first_half_here, p2_valid_q && p2_paired_q |-> p2_high_q)
  end
  `BLSU_ASSERT(a_high_paired, p2_valid_q && p2_high_q |-> p2_paired_q)
  `BLSU_ASSERT(a_high_silent, p3_valid_q && p3_high_q |-> !load_wb_valid_o && !result_o.valid)
  `BLSU_ASSERT(a_pair_no_access, p3_valid_q && !p3_pair_hit_q |-> !sq_search_o.valid
                                 && !mshr_req_o.valid)
  `BLSU_ASSERT(a_pair_no_read, p2_valid_q && !p2_pair_hit |-> !p2_read)
  `BLSU_ASSERT(a_split_fault_tval, load_wb_valid_o && merge && partner_i.cause != ExcNone
                                   && p3_cause_q == ExcNone |-> load_wb_o.tval == next_word_va(
                                   p3_op_q.va))
  `BLSU_ASSERT(a_snoop_translated, p3_snoop_q |-> p3_translated)

  // A kept word belongs to its thread's ROB head, which commits only after its writeback
  for (genvar t = 0; t < NumThreads; t++) begin : g_keep_assert
    `BLSU_ASSERT(a_keep_is_head,
                 keep_valid_q[t] && rob_head_valid_i[t] |-> rob_head_i[t] == keep_rob_id_q[t])
  end
  `BLSU_ASSERT(a_keep_no_miss_request, p3_kept |-> !mshr_req_o.valid)
  `BLSU_COVER(c_keep_wb, load_wb_valid_o && keep_hit)
  `BLSU_COVER(c_keep_second_wb, load_wb_valid_o && keep_second)

  `BLSU_COVER(c_snoop_cancel_p2, p3_live && p3_done && p3_snoop_q)
  `BLSU_COVER(c_snoop_cancel_p3, p3_live && p3_done && p3_snoop_now && !p3_snoop_q)
  `BLSU_COVER(c_snoop_head_kept, p3_live && p3_done && p3_translated && snoop_hit(
              p3_op_q.thread, p3_pa_q[PaW-1:LineOffW]) && snoop_exempt(p3_op_q.thread,
                                                                       p3_op_q.rob_id))
  `BLSU_COVER(c_split_wb, load_wb_valid_o && merge && load_wb_o.cause == ExcNone)
  `BLSU_COVER(c_split_second_fault, load_wb_valid_o && merge && p3_cause_q == ExcNone
              && partner_i.cause != ExcNone)
  `BLSU_COVER(c_split_forward_second, load_wb_valid_o && merge && partner_i.from_sq)
  `BLSU_COVER(c_split_wait_second, result_o.valid && merge && result_o.outcome == LoadWait
              && p3_done && !p3_fault && !p3_tlb_miss_q)
  `BLSU_COVER(c_forward_sq, load_wb_valid_o && p3_from_sq)
  `BLSU_COVER(c_storeset_stall, result_o.valid && p3_stall && !p3_cancel)
  `BLSU_COVER(c_forward_csb, load_wb_valid_o && p3_from_csb)
  `BLSU_COVER(c_wait_fwd_data, result_o.valid && result_o.reason == WaitFwdData)
  `BLSU_COVER(c_wait_partial, result_o.valid && result_o.reason == WaitPartial)
  `BLSU_COVER(c_wait_no_mshr, result_o.valid && result_o.reason == WaitNoMshr)
  `BLSU_COVER(c_tlb_wake_seen, result_o.valid && result_o.reason == WaitTlb && result_o.wake_seen)
  `BLSU_COVER(c_kill_p3, p3_valid_q && p3_kill)
  `BLSU_COVER(c_kill_hold, hold_valid_q && hold_kill)
  `BLSU_COVER(c_tlb_wake_in_hold,
              hold_valid_q && hold_tlb_miss_q && !hold_wake_seen_q && hold_wake_seen)

endmodule
