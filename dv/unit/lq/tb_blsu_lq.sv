// Unit testbench of the load queue against a reference model of the entry rules.
module tb_blsu_lq;
  import blsu_pkg::*;

  // CLOCK AND RESET
  logic clk;
  logic rst_n = 1'b0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  config_t                                               config_in;
  logic           [  NumThreads-1:0][LanesPerThread-1:0] dispatch_valid;
  dispatch_op_t   [  NumThreads-1:0][LanesPerThread-1:0] dispatch_op;
  lane_alloc_t    [  NumThreads-1:0][LanesPerThread-1:0] lane_alloc;
  logic           [  NumThreads-1:0][LanesPerThread-1:0] ssit_hit;
  ss_pred_t       [  NumThreads-1:0][LanesPerThread-1:0] pred;
  logic           [OperandPorts-1:0]                     operand_valid;
  operand_t       [OperandPorts-1:0]                     operand;
  logic           [  NumThreads-1:0]                     flush_valid;
  rob_id_t        [  NumThreads-1:0]                     flush_rob_id;
  logic           [  NumThreads-1:0][   CommitLanes-1:0] commit_valid;
  alloc_tag_t     [  NumThreads-1:0][   CommitLanes-1:0] commit_tag;
  sq_vec_t                                               sq_valid;
  sq_vec_t                                               sq_thread;
  sq_vec_t                                               sq_addr_ready;
  sq_vec_t                                               sq_release;
  sq_vec_t                                               sq_data_arrive;
  logic           [   LqEntries-1:0][     LqEntries-1:0] lq_older;
  lq_vec_t                                               lq_ready;
  lq_vec_t                                               lq_replay;
  lq_vec_t                                               lq_thread;
  logic           [   LqEntries-1:0][         BankW-1:0] lq_bank;
  lq_vec_t                                               lq_pending;
  lq_vec_t                                               lq_capped;
  lq_vec_t                                               lq_store_wait;
  logic           [  NumThreads-1:0]                     miss_waiting;
  lq_pick_t       [   LoadPipes-1:0]                     pick;
  lq_read_t       [   LoadPipes-1:0]                     read;
  load_result_t   [   LoadPipes-1:0]                     result;
  load_result_high_t [LoadPipes-1:0]                     result_high;
  lq_vec_t                                               lq_split;
  store_resolve_high_t                                   resolve_high;
  load_wb_t       [   LoadPipes-1:0]                     load_wb;
  store_resolve_t                                        resolve;
  ss_train_t                                             train;
  walk_mask_t     [  NumThreads-1:0]                     tlb_wake;
  logic                                                  fill_valid;
  mshr_idx_t                                             fill_mshr;
  logic           [  NumThreads-1:0]                     mshr_freed;  // shared-mode rule
  logic           [  NumThreads-1:0]                     csb_write_done;
  line_addr_t                                            csb_write_line;
  logic                                                  inval_valid;
  inval_t                                                inval;
  logic           [  NumThreads-1:0]                     rob_head_valid;
  rob_id_t        [  NumThreads-1:0]                     rob_head;
  logic           [  NumThreads-1:0]                     replay_valid;
  replay_req_t    [  NumThreads-1:0]                     replay;
  lq_vec_t                                               lq_release;
  logic           [  NumThreads-1:0][      LqCountW-1:0] lq_count;
  logic           [  NumThreads-1:0][      LqCountW-1:0] rq_count;
  events_t        [  NumThreads-1:0]                     events;

  line_addr_t                                            fill_line;  // strict mode only
  thread_t                                               slot_thread;
  logic           [  NumThreads-1:0]                     head_kept_low;
  logic           [  NumThreads-1:0]                     head_kept_high;
  logic                                                  head_hold;

  assign mshr_freed = {NumThreads{fill_valid}};
  assign fill_line  = '0;

  blsu_lq dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .config_i        (config_in),
      .dispatch_valid_i(dispatch_valid),
      .dispatch_op_i   (dispatch_op),
      .lane_alloc_i    (lane_alloc),
      .ssit_hit_i      (ssit_hit),
      .pred_i          (pred),
      .operand_valid_i (operand_valid),
      .operand_i       (operand),
      .flush_valid_i   (flush_valid),
      .flush_rob_id_i  (flush_rob_id),
      .commit_valid_i  (commit_valid),
      .commit_tag_i    (commit_tag),
      .sq_valid_i      (sq_valid),
      .sq_thread_i     (sq_thread),
      .sq_addr_ready_i (sq_addr_ready),
      .sq_release_i    (sq_release),
      .sq_data_arrive_i(sq_data_arrive),
      .lq_older_i      (lq_older),
      .lq_ready_o      (lq_ready),
      .lq_replay_o     (lq_replay),
      .lq_thread_o     (lq_thread),
      .lq_bank_o       (lq_bank),
      .lq_split_o      (lq_split),
      .lq_pending_o    (lq_pending),
      .lq_capped_o     (lq_capped),
      .lq_store_wait_o (lq_store_wait),
      .miss_waiting_o  (miss_waiting),
      .pick_i          (pick),
      .read_o          (read),
      .result_i        (result),
      .result_high_i   (result_high),
      .load_wb_i       (load_wb),
      .resolve_i       (resolve),
      .resolve_high_i  (resolve_high),
      .tlb_wake_i      (tlb_wake),
      .fill_valid_i    (fill_valid),
      .fill_mshr_i     (fill_mshr),
      .mshr_freed_i    (mshr_freed),
      .fill_line_i     (fill_line),
      .csb_write_done_i(csb_write_done),
      .csb_write_line_i(csb_write_line),
      .inval_valid_i   (inval_valid),
      .inval_i         (inval),
      .rob_head_valid_i(rob_head_valid),
      .rob_head_i      (rob_head),
      .slot_thread_i   (slot_thread),
      .head_kept_low_i (head_kept_low),
      .head_kept_high_i(head_kept_high),
      .head_hold_o     (head_hold),
      .replay_valid_o  (replay_valid),
      .replay_o        (replay),
      .train_o         (train),
      .lq_release_o    (lq_release),
      .lq_count_o      (lq_count),
      .rq_count_o      (rq_count),
      .events_o        (events)
  );

  // RESULTS
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint      cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // RANDOM NUMBERS (xorshift, fixed seed unless +seed= is given)
  int unsigned seed = 32'h1234_5678;

  function automatic int unsigned rnd();
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return seed;
  endfunction

  function automatic int unsigned below(int unsigned n);
    return rnd() % n;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic logic [63:0] rnd64();
    return {rnd(), rnd()};
  endfunction

  // REFERENCE MODEL
  // MHeld is a flushed entry that still waits out the operand drain limit.
  typedef enum int {
    MFree,
    MOperand,
    MReady,
    MFlight,
    MWait,
    MDone,
    MHeld
  } mstate_e;

  mstate_e             ms                                      [ LqEntries];
  int                  mthread                                 [ LqEntries];
  bit                  mgen                                    [ LqEntries];
  rob_id_t             mrob                                    [ LqEntries];
  mem_size_e           msize                                   [ LqEntries];
  bit                  msign                                   [ LqEntries];
  logic         [11:0] mimm                                    [ LqEntries];
  logic         [63:0] mva                                     [ LqEntries];
  sq_vec_t             molder                                  [ LqEntries];
  bit                  mpicked                                 [ LqEntries];
  wait_reason_e        mreason                                 [ LqEntries];
  int                  mtag                                    [ LqEntries];
  va_t                 mpc                                     [ LqEntries];
  bit                  mhold                                   [ LqEntries];
  bit                  mpred_due                               [ LqEntries];
  bit                  mswait                                  [ LqEntries];
  int                  mswidx                                  [ LqEntries];
  bit                  mclean                                  [ LqEntries];
  pa_t                 mpa                                     [ LqEntries];
  bit                  mfwd                                    [ LqEntries];
  rob_id_t             msource                                 [ LqEntries];
  bit                  msplit                                  [ LqEntries];
  word_addr_t          mword_high                              [ LqEntries];
  bit                  mfwd_high                               [ LqEntries];
  rob_id_t             msource_high                            [ LqEntries];
  longint              mseq                                    [ LqEntries];
  longint              m_next_seq;
  longint              mrelease_at                             [ LqEntries];
  lq_vec_t             m_release;  // pulses visible this cycle
  int                  m_drop                                  [NumThreads];
  int                  m_ss_count                              [NumThreads];
  int                  m_ss_started                            [NumThreads];
  ss_pred_t            [NumThreads-1:0][LanesPerThread-1:0]    mpred_q;  // registered predictions
  bit                  m_viol_event                            [NumThreads];
  bit                  m_snoop_event                           [NumThreads];
  bit                  msnoop                                  [ LqEntries];  // marked last cycle

  // replay request expected in the next cycle, before that cycle's flush
  bit                  mreq_valid;
  int                  mreq_thread;
  rob_id_t             mreq_rob;
  va_t                 mreq_load_pc;
  pc_hash_t            mreq_store_hash;

  // Coverage of the rules exercised
  int                  cov_kill                                [         7];
  int                  cov_wake_now                            [        16];
  int                  cov_wake_later                          [        16];
  int                  cov_wake_seen;
  int                  cov_held_drop;
  int                  cov_flush_cycle_drop;
  int                  cov_release_commit;
  int                  cov_release_kill;
  int                  cov_release_drain;
  int                  cov_lane_store_older;
  int                  cov_blocked;
  int                  cov_ss_wait;
  int                  cov_ss_resolved;
  int                  cov_ss_released;
  int                  cov_viol;
  int                  cov_viol_several;
  int                  cov_viol_dropped;
  int                  cov_viol_presented_kill;
  int                  cov_fwd_younger;
  int                  cov_fwd_older;
  int                  cov_snoop_mark;
  int                  cov_snoop_exempt;
  int                  cov_snoop_commit_now;
  int                  cov_snoop_commit_next;
  int                  cov_snoop_killed;
  int                  cov_snoop_request;
  int                  cov_snoop_wins;
  int                  cov_viol_wins;
  int                  cov_snoop_write;
  int                  cov_snoop_cancel;
  int                  cov_split_viol_low;
  int                  cov_split_viol_high;
  int                  cov_split_viol_store_high;
  int                  cov_split_fwd_high_younger;
  int                  cov_split_snoop_high;

  function automatic void model_reset();
    for (int i = 0; i < LqEntries; i++) begin
      ms[i] = MFree;
      mpicked[i] = 1'b0;
    end
    m_release = '0;
    m_drop = '{0, 0};
    m_ss_count = '{0, 0};
    m_ss_started = '{0, 0};
    mpred_q = '0;
    m_viol_event = '{0, 0};
    m_snoop_event = '{0, 0};
    for (int i = 0; i < LqEntries; i++) msnoop[i] = 1'b0;
    mreq_valid = 1'b0;
    m_next_seq = 0;
  endfunction

  // a is older than b when b - a, modulo the ID space, lies in the lower half
  function automatic bit m_older(rob_id_t a, rob_id_t b);
    int unsigned distance;
    distance = (int'(b) - int'(a) + 256) % 256;
    return distance >= 1 && distance <= 127;
  endfunction

  function automatic bit m_live(int i);
    return ms[i] inside {MOperand, MReady, MFlight, MWait, MDone};
  endfunction

  function automatic bit m_kill(int i);
    return m_live(i) && flush_valid[mthread[i]] && !m_older(mrob[i], flush_rob_id[mthread[i]]);
  endfunction

  // Ready is registered, so it reflects the store-set state left by the previous cycle. An
  // SSIT hit does not hold the entry while its prediction is on its way.
  function automatic bit m_ready(int i);
    return ms[i] == MReady && !mswait[i];
  endfunction

  // Byte ranges of the load and the store overlap on one 8-byte word
  function automatic bit m_overlap(pa_t load_pa, mem_size_e load_size, word_addr_t store_word,
                                   int store_first, int store_bytes);
    int load_first;
    int load_bytes;
    load_first = int'(load_pa[2:0]);
    load_bytes = 1 << int'(load_size);
    if (load_pa[PaW-1:3] != store_word) return 1'b0;
    return load_first < store_first + store_bytes && store_first < load_first + load_bytes;
  endfunction

  // Bytes of a load in the word at its address and, for a crossing load, in the next word
  function automatic byte_mask_t m_mask_first(int offset, mem_size_e size);
    byte_mask_t mask;
    mask = '0;
    for (int b = offset; b < offset + (1 << int'(size)) && b < 8; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  function automatic byte_mask_t m_mask_second(int offset, mem_size_e size);
    byte_mask_t mask;
    mask = '0;
    for (int b = 8; b < offset + (1 << int'(size)); b++) mask[b-8] = 1'b1;
    return mask;
  endfunction

  function automatic bit m_crosses(int i);
    return int'(mva[i][2:0]) + (1 << int'(msize[i])) > 8;
  endfunction

  // A load word overlaps either half of the resolving store
  function automatic bit m_store_hit(word_addr_t word, byte_mask_t mask, output bit by_high);
    by_high = resolve_high.valid && resolve_high.word == word && (resolve_high.mask & mask) != 0;
    return (resolve.word == word && (resolve.mask & mask) != 0) || by_high;
  endfunction

  function automatic int mask_first(byte_mask_t mask);
    for (int b = 0; b < 8; b++) if (mask[b]) return b;
    return 8;
  endfunction

  function automatic int mask_bytes(byte_mask_t mask);
    return $countones(mask);
  endfunction

  // The search as the rule states it: done, clean, same thread, younger, overlapping, not fed
  // by a store younger than the resolving one. The oldest in allocation order is named.
  function automatic int m_search();
    int found;
    int count;
    found = -1;
    count = 0;
    if (!resolve.valid) return -1;
    for (int e = 0; e < LqEntries; e++) begin
      if (ms[e] == MDone && mclean[e] && mthread[e] == int'(resolve.thread) && m_older(
              resolve.rob_id, mrob[e]
          )) begin
        bit first_hit;
        bit second_hit;
        bit first_by_high;
        bit second_by_high;
        first_hit = m_overlap(
            mpa[e], msize[e], resolve.word, mask_first(resolve.mask), mask_bytes(resolve.mask)
        ) || (resolve_high.valid && m_store_hit(
            mpa[e][PaW-1:3], m_mask_first(int'(mpa[e][2:0]), msize[e]), first_by_high
        ));
        second_hit = msplit[e] && m_store_hit(
            mword_high[e], m_mask_second(int'(mva[e][2:0]), msize[e]), second_by_high
        );
        if (first_hit && mfwd[e] && m_older(resolve.rob_id, msource[e])) begin
          cov_fwd_younger++;
          first_hit = 1'b0;
        end
        if (second_hit && mfwd_high[e] && m_older(resolve.rob_id, msource_high[e])) begin
          cov_split_fwd_high_younger++;
          second_hit = 1'b0;
        end
        if (first_hit || second_hit) begin
          if (mfwd[e]) cov_fwd_older++;
          if (msplit[e] && first_hit) cov_split_viol_low++;
          if (second_hit) cov_split_viol_high++;
          if (resolve_high.valid) cov_split_viol_store_high++;
          count++;
          if (found < 0 || mseq[e] < mseq[found]) found = e;
        end
      end
    end
    if (count > 1) cov_viol_several++;
    return found;
  endfunction

  function automatic bit m_committed(int i);
    for (int t = 0; t < NumThreads; t++) begin
      for (int c = 0; c < CommitLanes; c++) begin
        if (commit_valid[t][c] && !commit_tag[t][c].sq && int'(commit_tag[t][c].index) == i) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A notice names the line for both threads, a cache write only for the other thread
  function automatic bit m_snoop_line(int i, output bit by_write);
    line_addr_t line;
    line_addr_t second;
    bit hit;
    line = mpa[i][PaW-1:LineOffW];
    second = line_addr_t'(mword_high[i] >> (LineOffW - 3));
    by_write = 1'b0;
    for (int u = 0; u < NumThreads; u++) begin
      if (csb_write_done[u] && u != mthread[i] && (csb_write_line == line
          || msplit[i] && csb_write_line == second)) begin
        by_write = 1'b1;
      end
    end
    hit = (inval_valid && (inval.line == line || msplit[i] && inval.line == second)) || by_write;
    if (hit && msplit[i] && !(inval_valid && inval.line == line) && !(by_write
        && csb_write_line == line)) begin
      cov_split_snoop_high++;
    end
    return hit;
  endfunction

  function automatic bit m_exempt(int i);
    return rob_head_valid[mthread[i]] && rob_head[mthread[i]] == mrob[i];
  endfunction

  // Oldest load marked last cycle and not committing now, -1 for none
  function automatic int m_snoop_pick(int t);
    int found;
    found = -1;
    for (int e = 0; e < LqEntries; e++) begin
      if (msnoop[e] && mthread[e] == t) begin
        if (m_committed(e)) begin
          cov_snoop_commit_next++;
        end else if (found < 0 || mseq[e] < mseq[found]) begin
          found = e;
        end
      end
    end
    return found;
  endfunction

  function automatic bit m_wake(wait_reason_e reason, int tag, int thread);
    case (reason)
      WaitTlb:     return tlb_wake[thread][tag%WalkTags] == 1'b1;
      WaitMiss:    return fill_valid && int'(fill_mshr) == tag;
      WaitNoMshr:  return mshr_freed[thread];
      WaitFwdData: return tag < SqEntries && (sq_data_arrive[tag] || sq_release[tag]);
      WaitPartial: return csb_write_done[thread];
      WaitBusy:    return 1'b1;
      WaitSnoop:   return 1'b1;
      default:     return 1'b0;
    endcase
  endfunction

  // At the result the pipe reports its SQ source's wake in wake_seen, so the LQ reads no SQ
  // vector there.
  function automatic bit m_result_wake(wait_reason_e reason, int tag, int thread);
    return reason != WaitFwdData && m_wake(reason, tag, thread);
  endfunction

  function automatic logic [63:0] m_va(logic [63:0] base, logic [11:0] imm);
    logic [63:0] offset;
    offset = {{52{imm[11]}}, imm};
    return base + offset;
  endfunction

  // a miss wait of the thread within the last 16 cycles keeps miss_waiting high
  int m_recent[NumThreads] = '{0, 0};

  function automatic void model_recent();
    for (int t = 0; t < NumThreads; t++) if (m_recent[t] > 0) m_recent[t]--;
    for (int p = 0; p < LoadPipes; p++) begin
      if (result[p].valid && result[p].outcome == LoadWait &&
          result[p].reason inside {WaitMiss, WaitNoMshr}) begin
        m_recent[mthread[int'(result[p].index)]] = 15;
      end
    end
  endfunction

  function automatic void model_step();
    bit             taken        [ LqEntries];
    logic    [63:0] taken_va     [ LqEntries];
    lq_vec_t        release_next;
    int             drop_next    [NumThreads];
    int             i;

    release_next = '0;
    drop_next = '{0, 0};
    for (int e = 0; e < LqEntries; e++) taken[e] = 1'b0;

    // violation search against the state at the start of the cycle
    begin
      int found;
      found = m_search();
      mreq_valid = 1'b0;
      if (found >= 0) begin
        cov_viol++;
        if (m_kill(found)) begin
          cov_viol_dropped++;
        end else begin
          mreq_valid = 1'b1;
          mreq_thread = mthread[found];
          mreq_rob = mrob[found];
          mreq_load_pc = mpc[found];
          mreq_store_hash = resolve.pc_hash;
        end
      end
    end

    // snoop marks against the state at the start of the cycle
    for (int e = 0; e < LqEntries; e++) begin
      bit by_write;
      msnoop[e] = 1'b0;
      if (ms[e] == MDone && mclean[e] && m_snoop_line(e, by_write)) begin
        if (m_committed(e)) cov_snoop_commit_now++;
        else if (m_kill(e)) cov_snoop_killed++;
        else if (m_exempt(e)) cov_snoop_exempt++;
        else begin
          msnoop[e] = 1'b1;
          cov_snoop_mark++;
          if (by_write) cov_snoop_write++;
        end
      end
    end
    for (int p = 0; p < LoadPipes; p++) begin
      if (result[p].valid && result[p].reason == WaitSnoop) cov_snoop_cancel++;
    end

    // store-set predictions, registered for a cycle, then waits counted a cycle later
    m_ss_count = m_ss_started;
    m_ss_started = '{0, 0};
    for (int e = 0; e < LqEntries; e++) begin
      bit take;
      take = 1'b0;
      if (mpred_due[e] && m_live(e) && !m_kill(e)) begin
        for (int t = 0; t < NumThreads; t++) begin
          for (int l = 0; l < LanesPerThread; l++) begin
            if (mpred_q[t][l].valid && int'(mpred_q[t][l].lq_index) == e
                && mpred_q[t][l].wait_store) begin
              int j;
              j = int'(mpred_q[t][l].sq_index);
              if (molder[e][j] && !sq_release[j] && !sq_addr_ready[j]) begin
                take = 1'b1;
                m_ss_started[t]++;
                mswidx[e] = j;
                cov_ss_wait++;
              end
            end
          end
        end
      end
      if (!take && mswait[e] && (sq_addr_ready[mswidx[e]] || sq_release[mswidx[e]])) begin
        mswait[e] = 1'b0;
        if (sq_release[mswidx[e]]) cov_ss_released++;
        else cov_ss_resolved++;
      end
      if (take) mswait[e] = 1'b1;
      mpred_due[e] = mhold[e];
      mhold[e] = 1'b0;
    end
    mpred_q = pred;

    // late operands against the state at the start of the cycle
    for (int p = 0; p < OperandPorts; p++) begin
      if (operand_valid[p] && !operand[p].tag.sq) begin
        bit ok;
        i = int'(operand[p].tag.index);
        ok = operand[p].kind == OperandBase && ms[i] == MOperand
            && mgen[i] == operand[p].tag.gen && mthread[i] == int'(operand[p].thread)
            && !m_kill(i) && !taken[i];
        if (ok) begin
          taken[i] = 1'b1;
          taken_va[i] = m_va(operand[p].value, mimm[i]);
        end else begin
          drop_next[operand[p].thread]++;
          if (ms[i] == MHeld && mgen[i] == operand[p].tag.gen) cov_held_drop++;
          if (m_kill(i) && ms[i] == MOperand && mgen[i] == operand[p].tag.gen)
            cov_flush_cycle_drop++;
        end
      end
    end

    for (int e = 0; e < LqEntries; e++) begin
      if (ms[e] == MHeld) begin
        if (cycle + 1 == mrelease_at[e]) begin
          ms[e] = MFree;
          release_next[e] = 1'b1;
          cov_release_drain++;
        end
      end else if (m_live(e)) begin
        bit committed;
        bit picked;
        int port;
        committed = 1'b0;
        for (int t = 0; t < NumThreads; t++) begin
          for (int c = 0; c < CommitLanes; c++) begin
            if (commit_valid[t][c] && !commit_tag[t][c].sq && int'(commit_tag[t][c].index) == e) begin
              committed = 1'b1;
            end
          end
        end
        picked = 1'b0;
        port   = -1;
        for (int p = 0; p < LoadPipes; p++) begin
          if (pick[p].valid && int'(pick[p].index) == e) picked = 1'b1;
          if (result[p].valid && int'(result[p].index) == e) port = p;
        end

        if (m_kill(e)) begin
          cov_kill[int'(ms[e])]++;
          if (ms[e] == MOperand) begin
            ms[e] = MHeld;
            mrelease_at[e] = cycle + longint'(OperandDrainCycles);
          end else begin
            ms[e] = MFree;
            release_next[e] = 1'b1;
            cov_release_kill++;
          end
        end else if (committed) begin
          ms[e] = MFree;
          release_next[e] = 1'b1;
          cov_release_commit++;
        end else if (taken[e]) begin
          ms[e]  = MReady;
          mva[e] = taken_va[e];
        end else if (picked) begin
          ms[e] = MFlight;
          mpicked[e] = 1'b1;
        end else if (port >= 0) begin
          mclean[e]  = load_wb[port].cause == ExcNone;
          mpa[e]     = result[port].pa;
          mfwd[e]    = result[port].forwarded;
          msource[e] = result[port].source_rob_id;
          msplit[e] = result_high[port].split;
          mword_high[e] = result_high[port].word;
          mfwd_high[e] = result_high[port].forwarded;
          msource_high[e] = result_high[port].source_rob_id;
          if (result[port].outcome == LoadDone) begin
            ms[e] = MDone;
          end else if (result[port].wake_seen) begin
            ms[e] = MReady;
            cov_wake_seen++;
          end else if (m_result_wake(result[port].reason, int'(result[port].wake_tag), mthread[e])) begin
            ms[e] = MReady;
            cov_wake_now[int'(result[port].reason)]++;
          end else begin
            ms[e] = MWait;
            mreason[e] = result[port].reason;
            mtag[e] = int'(result[port].wake_tag);
          end
        end else if (ms[e] == MWait && m_wake(mreason[e], mtag[e], mthread[e])) begin
          ms[e] = MReady;
          cov_wake_later[int'(mreason[e])]++;
        end
      end
      molder[e] = molder[e] & ~sq_release;
    end

    // allocation, in lane order
    for (int t = 0; t < NumThreads; t++) begin
      for (int l = 0; l < LanesPerThread; l++) begin
        if (lane_alloc[t][l].valid && !lane_alloc[t][l].tag.sq) begin
          i = int'(lane_alloc[t][l].tag.index);
          ms[i] = dispatch_op[t][l].base_valid ? MReady : MOperand;
          mthread[i] = t;
          mgen[i] = lane_alloc[t][l].tag.gen;
          mrob[i] = dispatch_op[t][l].rob_id;
          msize[i] = dispatch_op[t][l].size;
          msign[i] = dispatch_op[t][l].sign;
          mimm[i] = dispatch_op[t][l].imm;
          mva[i] = m_va(dispatch_op[t][l].base, dispatch_op[t][l].imm);
          mpicked[i] = 1'b0;
          mpc[i] = dispatch_op[t][l].pc;
          mhold[i] = ssit_hit[t][l];
          mpred_due[i] = 1'b0;
          mswait[i] = 1'b0;
          mseq[i] = m_next_seq++;
          for (int j = 0; j < LqEntries; j++) begin
            lq_older[i][j] = 1'b0;
            if (j != i) lq_older[j][i] = 1'b1;
          end
          molder[i] = '0;
          for (int j = 0; j < SqEntries; j++) begin
            if (sq_valid[j] && !sq_release[j] && int'(sq_thread[j]) == t) molder[i][j] = 1'b1;
          end
          for (int k = 0; k < l; k++) begin
            if (lane_alloc[t][k].valid && lane_alloc[t][k].tag.sq) begin
              molder[i][lane_alloc[t][k].tag.index] = 1'b1;
              cov_lane_store_older++;
            end
          end
        end
      end
    end

    m_release = release_next;
    m_drop = drop_next;
  endfunction

  // OUTPUT COMPARISON
  function automatic void check_outputs();
    lq_vec_t exp_ready, exp_replay, exp_pending, exp_capped;
    logic [NumThreads-1:0] exp_miss;
    int exp_count[NumThreads];
    int exp_rq[NumThreads];
    bit thread_ok, bank_ok;
    exp_ready   = '0;
    exp_replay  = '0;
    exp_pending = '0;
    exp_capped  = '0;
    for (int t = 0; t < NumThreads; t++) exp_miss[t] = m_recent[t] > 0;
    exp_count = '{0, 0};
    exp_rq = '{0, 0};
    thread_ok = 1'b1;
    bank_ok = 1'b1;
    for (int i = 0; i < LqEntries; i++) begin
      exp_ready[i]   = m_ready(i);
      exp_replay[i]  = m_live(i) && mpicked[i];
      exp_pending[i] = m_live(i) && ms[i] != MDone;
      exp_capped[i]  = ms[i] inside {MFlight, MWait};
      if (ms[i] == MReady && !exp_ready[i]) cov_blocked++;
      if (ms[i] != MFree) begin
        exp_count[mthread[i]]++;
        if (int'(lq_thread[i]) != mthread[i]) thread_ok = 1'b0;
      end
      if (ms[i] == MWait) begin
        exp_rq[mthread[i]]++;
        if (mreason[i] inside {WaitMiss, WaitNoMshr}) exp_miss[mthread[i]] = 1'b1;
      end
      if (ms[i] inside {MReady, MFlight, MWait, MDone} && lq_bank[i] != mva[i][5:3]) bank_ok = 1'b0;
    end
    check(lq_ready === exp_ready, $sformatf("ready %h expected %h", lq_ready, exp_ready));
    check(lq_replay === exp_replay, $sformatf("replay %h expected %h", lq_replay, exp_replay));
    check(lq_pending === exp_pending, $sformatf("pending %h expected %h", lq_pending, exp_pending));
    check(lq_capped === exp_capped, $sformatf("capped %h expected %h", lq_capped, exp_capped));
    for (int i = 0; i < LqEntries; i++) begin
      if (m_live(i)) begin
        check(lq_store_wait[i] === mswait[i], $sformatf("store wait of entry %0d", i));
      end
    end
    check(miss_waiting === exp_miss, $sformatf("miss_waiting %b expected %b", miss_waiting, exp_miss
          ));
    for (int i = 0; i < LqEntries; i++) begin
      if (ms[i] inside {MReady, MFlight, MWait, MDone} && lq_split[i] !== m_crosses(i)) begin
        bank_ok = 1'b0;
      end
    end
    check(thread_ok, "thread vector");
    check(bank_ok, "bank vector");
    check(lq_release === m_release, $sformatf("release %h expected %h", lq_release, m_release));
    for (int t = 0; t < NumThreads; t++) begin
      events_t exp_events;
      exp_events = '0;
      exp_events.dropped_operand = 2'(m_drop[t]);
      exp_events.storeset_wait = 2'(m_ss_count[t]);
      exp_events.violation = m_viol_event[t];
      exp_events.snoop_replay = m_snoop_event[t];
      check(int'(lq_count[t]) == exp_count[t], $sformatf(
            "lq_count[%0d] %0d expected %0d", t, lq_count[t], exp_count[t]));
      check(int'(rq_count[t]) == exp_rq[t], $sformatf(
            "rq_count[%0d] %0d expected %0d", t, rq_count[t], exp_rq[t]));
      check(events[t] === exp_events, $sformatf(
            "events[%0d] dropped %0d/%0d, store-set waits %0d/%0d, violation %0d/%0d, snoop %0d/%0d",
            t,
            events[t].dropped_operand,
            m_drop[t],
            events[t].storeset_wait,
            m_ss_count[t],
            events[t].violation,
            m_viol_event[t],
            events[t].snoop_replay,
            m_snoop_event[t]
            ));
    end
    begin
      logic [NumThreads-1:0] exp_replay_valid;
      logic [NumThreads-1:0] exp_violation;
      logic [NumThreads-1:0] exp_snoop;
      for (int t = 0; t < NumThreads; t++) begin
        int pick;
        bit violation;
        violation = mreq_valid && mreq_thread == t && !killed_now(t, mreq_rob);
        if (mreq_valid && mreq_thread == t && killed_now(t, mreq_rob)) cov_viol_presented_kill++;
        pick = m_snoop_pick(t);
        if (pick >= 0 && killed_now(t, mrob[pick])) begin
          cov_snoop_killed++;
          pick = -1;
        end
        exp_snoop[t] = pick >= 0 && (!violation || m_older(mrob[pick], mreq_rob));
        exp_violation[t] = violation && !exp_snoop[t];
        exp_replay_valid[t] = violation || pick >= 0;
        if (pick >= 0) cov_snoop_request++;
        if (pick >= 0 && violation) begin
          if (exp_snoop[t]) cov_snoop_wins++;
          else cov_viol_wins++;
        end
        if (exp_violation[t]) begin
          check(replay[t].rob_id == mreq_rob && replay[t].reason == ReplayViolation, $sformatf(
                "replay[%0d] ROB ID %0d reason %0d, expected %0d violation", t, replay[t].rob_id,
                replay[t].reason, mreq_rob));
        end
        if (exp_snoop[t]) begin
          check(replay[t].rob_id == mrob[pick] && replay[t].reason == ReplaySnoop, $sformatf(
                "replay[%0d] ROB ID %0d reason %0d, expected %0d snoop", t, replay[t].rob_id,
                replay[t].reason, mrob[pick]));
        end
      end
      check(replay_valid === exp_replay_valid, $sformatf(
            "replay_valid %b expected %b", replay_valid, exp_replay_valid));
      check(train.valid === |exp_violation, "train valid with the violation request");
      if (|exp_violation) begin
        check(
            int'(train.thread) == mreq_thread && train.load_pc_hash == fold_pc(mreq_load_pc)
              && train.store_pc_hash == mreq_store_hash,
            "train content");
      end
      for (int t = 0; t < NumThreads; t++) begin
        m_viol_event[t]  = exp_violation[t];
        m_snoop_event[t] = exp_snoop[t];
      end
    end
    for (int p = 0; p < LoadPipes; p++) begin
      if (pick[p].valid) begin
        int i;
        i = int'(pick[p].index);
        check(
            int'(read[p].thread) == mthread[i] && read[p].rob_id == mrob[i]
              && read[p].va == mva[i] && read[p].size == msize[i] && read[p].sign == msign[i]
              && read[p].older_stores == (molder[i] & ~sq_release),
            $sformatf("read port %0d entry %0d", p, i));
      end
    end
  endfunction

  // ALLOCATION BOOKKEEPING (independent of the model)
  lq_vec_t tb_owed = '0;  // allocated and not yet released
  lq_vec_t tb_free = '1;  // may be allocated
  bit      tb_gen                                          [LqEntries];

  function automatic void track_releases();
    for (int t = 0; t < NumThreads; t++) begin
      for (int l = 0; l < LanesPerThread; l++) begin
        if (lane_alloc[t][l].valid && !lane_alloc[t][l].tag.sq) begin
          int i;
          i = int'(lane_alloc[t][l].tag.index);
          check(tb_free[i] && !tb_owed[i], $sformatf("stimulus allocates busy entry %0d", i));
          tb_owed[i] = 1'b1;
          tb_free[i] = 1'b0;
          tb_gen[i]  = lane_alloc[t][l].tag.gen;
        end
      end
    end
    for (int i = 0; i < LqEntries; i++) begin
      if (lq_release[i] === 1'b1) begin
        check(tb_owed[i], $sformatf("release of entry %0d without an allocation", i));
        tb_owed[i] = 1'b0;
        tb_free[i] = 1'b1;
      end
    end
  endfunction

  // CYCLE
  task automatic clear_inputs();
    dispatch_valid = '0;
    dispatch_op = '0;
    lane_alloc = '0;
    operand_valid = '0;
    operand = '0;
    flush_valid = '0;
    flush_rob_id = '0;
    commit_valid = '0;
    commit_tag = '0;
    sq_release = '0;
    sq_data_arrive = '0;
    pick = '0;
    result = '0;
    result_high = '0;
    load_wb = '0;
    resolve = '0;
    resolve_high = '0;
    ssit_hit = '0;
    pred = '0;
    tlb_wake = '0;
    fill_valid = 1'b0;
    fill_mshr = '0;
    csb_write_done = '0;
    csb_write_line = '0;
    inval_valid = 1'b0;
    inval = '0;
    rob_head_valid = '0;
    rob_head = '0;
    slot_thread = '0;
    head_kept_low = '0;
    head_kept_high = '0;
  endtask

  // Inputs change just after the rising edge; the model and the checks run at the falling edge.
  always @(negedge clk) begin
    if (rst_n) begin
      check_outputs();
      track_releases();
      model_recent();
      model_step();
    end
  end

  task automatic tick();
    @(posedge clk);
    #1;
    cycle++;
  endtask

  // DIRECTED STIMULUS HELPERS
  task automatic put_load(int t, int l, int index, rob_id_t rob, bit base_valid, logic [63:0] base,
                          logic [11:0] imm, mem_size_e size = SizeDouble, bit sign = 1'b0);
    dispatch_valid[t][l] = 1'b1;
    dispatch_op[t][l] = '0;
    dispatch_op[t][l].rob_id = rob;
    dispatch_op[t][l].op = OpLoad;
    dispatch_op[t][l].size = size;
    dispatch_op[t][l].sign = sign;
    dispatch_op[t][l].pc = 64'h8000_0000 + 64'(index * 4);
    dispatch_op[t][l].imm = imm;
    dispatch_op[t][l].base_valid = base_valid;
    dispatch_op[t][l].base = base;
    lane_alloc[t][l].valid = 1'b1;
    lane_alloc[t][l].tag.sq = 1'b0;
    lane_alloc[t][l].tag.index = QueueIdxW'(index);
    lane_alloc[t][l].tag.gen = !tb_gen[index];
  endtask

  task automatic put_store(int t, int l, int index, rob_id_t rob);
    dispatch_valid[t][l] = 1'b1;
    dispatch_op[t][l] = '0;
    dispatch_op[t][l].rob_id = rob;
    dispatch_op[t][l].op = OpStore;
    dispatch_op[t][l].size = SizeDouble;
    lane_alloc[t][l].valid = 1'b1;
    lane_alloc[t][l].tag.sq = 1'b1;
    lane_alloc[t][l].tag.index = QueueIdxW'(index);
    lane_alloc[t][l].tag.gen = 1'b0;
  endtask

  task automatic put_operand(int p, int index, bit gen, int thread, logic [63:0] value,
                             operand_kind_e kind = OperandBase, bit to_sq = 1'b0);
    operand_valid[p] = 1'b1;
    operand[p].tag.sq = to_sq;
    operand[p].tag.index = QueueIdxW'(index);
    operand[p].tag.gen = gen;
    operand[p].thread = thread_t'(thread);
    operand[p].kind = kind;
    operand[p].value = value;
  endtask

  task automatic put_pick(int p, int index);
    pick[p].valid = 1'b1;
    pick[p].index = lq_idx_t'(index);
  endtask

  task automatic put_result(int p, int index, load_outcome_e outcome,
                            wait_reason_e reason = WaitNone, int tag = 0, bit wake_seen = 1'b0);
    result[p].valid = 1'b1;
    result[p].index = lq_idx_t'(index);
    result[p].outcome = outcome;
    result[p].reason = reason;
    result[p].wake_tag = QueueIdxW'(tag);
    result[p].wake_seen = wake_seen;
    result[p].pa = PaW'(64'h1000 + 64'(index * 8));
    result[p].forwarded = 1'b0;
    result[p].source_rob_id = '0;
    result_high[p] = '0;
    result_high[p].split = m_crosses(index);
    result_high[p].word = result[p].pa[PaW-1:3] + 1;
    load_wb[p] = '0;
    load_wb[p].lq_index = lq_idx_t'(index);
    load_wb[p].cause = ExcNone;
  endtask

  // Done result with the fields the violation search reads
  task automatic put_done(int p, int index, pa_t pa, bit clean = 1'b1, bit forwarded = 1'b0,
                          rob_id_t source = '0);
    put_result(p, index, LoadDone);
    result[p].pa = pa;
    result[p].forwarded = forwarded;
    result[p].source_rob_id = source;
    result_high[p].word = pa[PaW-1:3] + 1;
    load_wb[p].cause = clean ? ExcNone : ExcLoadPage;
  endtask

  // Second half of a split store
  task automatic put_resolve_high(word_addr_t word, byte_mask_t mask);
    resolve_high.valid = 1'b1;
    resolve_high.word  = word;
    resolve_high.mask  = mask;
  endtask

  task automatic put_resolve(int t, int sq_index, rob_id_t rob, word_addr_t word, mem_size_e size,
                             int offset, va_t pc = 64'h4000_0000);
    resolve.valid = 1'b1;
    resolve.thread = thread_t'(t);
    resolve.index = sq_idx_t'(sq_index);
    resolve.rob_id = rob;
    resolve.word = word;
    resolve.mask = byte_mask_t'(((1 << (1 << int'(size))) - 1) << offset);
    resolve.pc_hash = fold_pc(pc);
  endtask

  task automatic put_pred(int t, int l, int index, bit wait_store, int sq_index);
    pred[t][l].valid = 1'b1;
    pred[t][l].lq_index = lq_idx_t'(index);
    pred[t][l].wait_store = wait_store;
    pred[t][l].sq_index = sq_idx_t'(sq_index);
  endtask

  task automatic put_commit(int t, int c, int index);
    commit_valid[t][c] = 1'b1;
    commit_tag[t][c].sq = 1'b0;
    commit_tag[t][c].index = QueueIdxW'(index);
    commit_tag[t][c].gen = tb_gen[index];
  endtask

  task automatic put_flush(int t, rob_id_t rob);
    flush_valid[t]  = 1'b1;
    flush_rob_id[t] = rob;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      clear_inputs();
      tick();
    end
  endtask

  // Run one load from pick to commit: picked now, done three cycles later, then committed.
  task automatic run_to_commit(int index, int t);
    clear_inputs();
    put_pick(0, index);
    tick();
    idle(2);
    clear_inputs();
    put_result(0, index, LoadDone);
    tick();
    clear_inputs();
    put_commit(t, 0, index);
    tick();
    check(lq_release[index] === 1'b1, $sformatf(
          "entry %0d released the cycle after its commit", index));
    idle(1);
  endtask

  // DIRECTED: CAPTURE FROM DISPATCH AND LATE PORTS
  task automatic test_capture();
    bit gen40;
    $display("directed: capture");
    clear_inputs();
    put_load(0, 0, 5, 8'd10, 1'b1, 64'h1000_0000_0000_0FF0, 12'h020);
    put_load(0, 1, 6, 8'd11, 1'b1, 64'h0000_0000_0000_0100, 12'h800, SizeHalf, 1'b1);
    put_load(1, 0, 40, 8'd50, 1'b0, 64'hDEAD_BEEF_DEAD_BEEF, 12'hFFC, SizeWord, 1'b1);
    tick();
    check(lq_ready[5] && lq_ready[6] && !lq_ready[40], "dispatch with base ready next cycle");
    check(lq_bank[5] == 3'd2 && lq_bank[6] == 3'd0, "bank from VA[5:3]");
    check(lq_count[0] == 2 && lq_count[1] == 1, "counts after dispatch");
    check(lq_pending[40] && !lq_capped[40], "entry without base pending, not capped");
    clear_inputs();
    put_pick(0, 5);
    put_pick(1, 6);
    #1;
    check(read[0].va == 64'h1000_0000_0000_1010, "VA with carry out of the immediate field");
    check(read[1].va == 64'hFFFF_FFFF_FFFF_F900, "VA with a negative immediate");
    check(read[1].rob_id == 8'd11 && read[1].size == SizeHalf && read[1].sign, "read payload");
    tick();
    check(!lq_ready[5] && lq_capped[5] && lq_replay[5], "picked entry in flight");

    // late base: stale generation, wrong thread, data kind, then the right tag
    gen40 = tb_gen[40];
    clear_inputs();
    put_operand(0, 40, !gen40, 1, 64'h1);
    put_operand(1, 41, 1'b0, 1, 64'h1);
    tick();
    check(!lq_ready[40], "stale generation dropped");
    check(events[1].dropped_operand == 2'd2, "two drops counted for thread 1");
    clear_inputs();
    put_operand(0, 40, gen40, 0, 64'h1);
    put_operand(1, 40, gen40, 1, 64'h1, OperandBase, 1'b1);
    tick();
    check(!lq_ready[40] && events[0].dropped_operand == 2'd1 && events[1].dropped_operand == 2'd0,
          "wrong thread dropped, SQ tag ignored");
    clear_inputs();
    put_operand(1, 40, gen40, 1, 64'h1, OperandData);
    tick();
    check(!lq_ready[40] && events[1].dropped_operand == 2'd1, "data operand for a load dropped");
    clear_inputs();
    put_operand(1, 40, gen40, 1, 64'h8000_0000_0000_0002);
    tick();
    check(lq_ready[40] && events[1].dropped_operand == 2'd0, "late base captured");
    clear_inputs();
    put_operand(0, 40, gen40, 1, 64'h5);
    put_pick(0, 40);
    #1;
    check(read[0].va == 64'h7FFF_FFFF_FFFF_FFFE, "late VA = base + sign-extended immediate");
    tick();
    check(events[1].dropped_operand == 2'd1, "second base for one entry dropped");

    // results and commits
    idle(1);
    clear_inputs();
    put_result(0, 5, LoadDone);
    put_result(1, 6, LoadDone);
    tick();
    check(lq_pending[5] == 1'b0 && lq_pending[6] == 1'b0, "done entries not pending");
    clear_inputs();
    put_result(0, 40, LoadDone);
    put_commit(0, 0, 5);
    put_commit(0, 1, 6);
    commit_valid[1][0] = 1'b1;
    commit_tag[1][0].sq = 1'b1;
    commit_tag[1][0].index = QueueIdxW'(40);
    tick();
    check(lq_release[5] && lq_release[6] && !lq_release[40], "commit releases, SQ commit ignored");
    clear_inputs();
    put_commit(1, 0, 40);
    tick();
    check(!lq_release[5] && lq_release[40] && lq_count[0] == 0, "release is a single pulse");
    idle(1);
    check(lq_count[1] == 0, "queue empty");
  endtask

  // DIRECTED: OLDER STORES
  task automatic test_older_stores();
    $display("directed: older stores");
    sq_valid = '0;
    sq_thread = '0;
    sq_addr_ready = '0;
    sq_valid[3] = 1'b1;
    sq_valid[7] = 1'b1;
    sq_thread[7] = 1'b1;
    sq_addr_ready[7] = 1'b1;
    sq_valid[9] = 1'b1;
    sq_addr_ready[9] = 1'b1;
    sq_valid[11] = 1'b1;
    clear_inputs();
    sq_release[11] = 1'b1;
    put_store(0, 0, 20, 8'd30);
    put_load(0, 1, 10, 8'd31, 1'b1, 64'h4000, 12'h0);
    put_load(1, 0, 11, 8'd60, 1'b1, 64'h4008, 12'h0);
    put_store(1, 1, 21, 8'd61);
    tick();
    sq_valid[11]  = 1'b0;
    sq_valid[20]  = 1'b1;
    sq_valid[21]  = 1'b1;
    sq_thread[21] = 1'b1;
    check(lq_ready[10] && lq_ready[11], "loads ready with older store addresses unresolved");
    clear_inputs();
    put_pick(0, 11);
    #1;
    check(read[0].older_stores == sq_vec_t'(1) << 7,
          "thread 1 mask: its own store, not the younger one");
    tick();
    check(!lq_ready[11] && lq_capped[11], "picked load leaves the ready vector at once");
    sq_addr_ready[3] = 1'b1;
    idle(1);
    sq_valid[20] = 1'b0;
    clear_inputs();
    sq_release[20] = 1'b1;
    tick();
    clear_inputs();
    put_pick(0, 10);
    #1;
    begin
      sq_vec_t expected;
      expected = '0;
      expected[3] = 1'b1;
      expected[9] = 1'b1;
      check(read[0].older_stores == expected, "older mask: same-thread stores, release cleared");
    end
    tick();
    idle(2);
    clear_inputs();
    put_result(0, 10, LoadDone);
    put_result(1, 11, LoadDone);
    tick();
    clear_inputs();
    put_commit(0, 0, 10);
    put_commit(1, 0, 11);
    tick();
    sq_valid = '0;
    sq_addr_ready = '0;
    idle(2);
  endtask

  // DIRECTED: WAIT REASONS AND WAKE-UPS
  // mode 0 wakes in a later cycle, 1 at the result, 2 through wake_seen
  task automatic test_wake(wait_reason_e reason, int tag, int mode, int t);
    int index;
    index = 20 + t;
    clear_inputs();
    put_load(t, 0, index, 8'd70, 1'b1, 64'h8000, 12'h10);
    tick();
    clear_inputs();
    put_pick(0, index);
    tick();
    idle(2);
    clear_inputs();
    put_result(0, index, LoadWait, reason, tag, mode == 2);
    if (mode == 1) begin
      case (reason)
        WaitTlb:     tlb_wake[t][tag] = 1'b1;
        WaitMiss: begin
          fill_valid = 1'b1;
          fill_mshr  = mshr_idx_t'(tag);
        end
        WaitNoMshr: begin
          fill_valid = 1'b1;
          fill_mshr  = 4'd9;
        end
        WaitFwdData: sq_data_arrive[tag] = 1'b1;
        WaitPartial: csb_write_done[t] = 1'b1;
        default:     ;
      endcase
    end
    tick();
    // Store data arriving in the result cycle reaches the LQ through wake_seen only, so in
    // mode 1 a forwarding wait goes on like mode 0.
    if (mode == 2 || reason == WaitBusy || (mode == 1 && reason != WaitFwdData)) begin
      check(lq_ready[index] && lq_replay[index] && rq_count[t] == 0, $sformatf(
            "%s ready at once (mode %0d)", reason.name(), mode));
    end else begin
      check(!lq_ready[index] && lq_capped[index] && rq_count[t] == 1, $sformatf(
            "%s waits", reason.name()));
      check(
          miss_waiting[t] == ((reason inside {WaitMiss, WaitNoMshr}) || m_recent[t] > 0)
            && miss_waiting[1-t] == (m_recent[1-t] > 0),
          $sformatf("%s miss_waiting", reason.name()));
      // events that must not wake it
      clear_inputs();
      case (reason)
        WaitTlb: begin
          tlb_wake[t] = ~(walk_mask_t'(1) << tag);
          tlb_wake[1-t][tag] = 1'b1;
        end
        WaitMiss: begin
          fill_valid = 1'b1;
          fill_mshr  = mshr_idx_t'(tag + 1);
        end
        WaitNoMshr: csb_write_done = '1;
        WaitFwdData: begin
          sq_data_arrive[tag+1] = 1'b1;
          sq_release[tag-1] = 1'b1;
        end
        WaitPartial: csb_write_done[1-t] = 1'b1;
        default: ;
      endcase
      tick();
      check(!lq_ready[index] && rq_count[t] == 1, $sformatf("%s ignores other events", reason.name()
            ));
      clear_inputs();
      case (reason)
        WaitTlb:     tlb_wake[t][tag] = 1'b1;
        WaitMiss: begin
          fill_valid = 1'b1;
          fill_mshr  = mshr_idx_t'(tag);
        end
        WaitNoMshr: begin
          fill_valid = 1'b1;
          fill_mshr  = 4'd2;
        end
        WaitFwdData: sq_release[tag] = 1'b1;
        WaitPartial: csb_write_done[t] = 1'b1;
        default:     ;
      endcase
      tick();
      check(lq_ready[index] && lq_replay[index] && rq_count[t] == 0, $sformatf(
            "%s woken", reason.name()));
    end
    run_to_commit(index, t);
  endtask

  task automatic test_wakes();
    wait_reason_e reasons[6] = '{WaitTlb, WaitMiss, WaitNoMshr, WaitFwdData, WaitPartial, WaitBusy};
    int tags[6] = '{2, 5, 0, 30, 0, 0};
    $display("directed: wake-ups");
    for (int t = 0; t < NumThreads; t++) begin
      for (int r = 0; r < 6; r++) begin
        for (int mode = 0; mode < 3; mode++) begin
          test_wake(reasons[r], tags[r], mode, t);
        end
      end
    end
    // store data arriving also ends a forwarding wait
    clear_inputs();
    put_load(0, 0, 25, 8'd80, 1'b1, 64'h8000, 12'h10);
    tick();
    clear_inputs();
    put_pick(0, 25);
    tick();
    idle(2);
    clear_inputs();
    put_result(0, 25, LoadWait, WaitFwdData, 47);
    tick();
    clear_inputs();
    sq_data_arrive[47] = 1'b1;
    tick();
    check(lq_ready[25], "forwarding wait ends on data arrival");
    run_to_commit(25, 0);
  endtask

  // DIRECTED: FLUSH IN EVERY STATE AND THE DRAIN HOLD
  task automatic test_flush();
    int flush_cycle;
    $display("directed: flush");
    clear_inputs();
    put_load(0, 0, 10, 8'd20, 1'b0, 64'h0, 12'h0);  // base missing
    put_load(0, 1, 11, 8'd21, 1'b1, 64'h1000, 12'h0);  // ready, picked in the flush cycle
    put_load(1, 0, 50, 8'd22, 1'b1, 64'h1000, 12'h0);  // other thread
    tick();
    clear_inputs();
    put_load(0, 0, 12, 8'd22, 1'b1, 64'h1008, 12'h0);  // in flight
    put_load(0, 1, 13, 8'd23, 1'b1, 64'h1010, 12'h0);  // waiting
    tick();
    clear_inputs();
    put_load(0, 0, 14, 8'd24, 1'b1, 64'h1018, 12'h0);  // done
    put_load(0, 1, 15, 8'd25, 1'b0, 64'h0, 12'h0);  // base arrives in the flush cycle
    put_pick(0, 12);
    put_pick(1, 13);
    tick();
    clear_inputs();
    put_load(0, 0, 16, 8'd19, 1'b1, 64'h1020, 12'h0);  // older than the flush
    put_load(0, 1, 17, 8'd26, 1'b1, 64'h1028, 12'h0);  // plain ready
    put_pick(0, 14);
    tick();
    clear_inputs();
    put_result(1, 13, LoadWait, WaitMiss, 3);
    tick();
    clear_inputs();
    put_result(0, 14, LoadDone);
    tick();
    check(lq_capped[12] && rq_count[0] == 1 && !lq_pending[14], "states before the flush");

    clear_inputs();
    put_flush(0, 8'd20);
    put_pick(0, 11);
    put_operand(0, 15, tb_gen[15], 0, 64'h40);
    flush_cycle = int'(cycle);
    tick();
    begin
      lq_vec_t expected;
      expected = '0;
      expected[11] = 1'b1;
      expected[12] = 1'b1;
      expected[13] = 1'b1;
      expected[14] = 1'b1;
      expected[17] = 1'b1;
      check(lq_release == expected, "entries with a base released the cycle after the flush");
    end
    check(events[0].dropped_operand == 2'd1, "operand in the flush cycle dropped");
    check(lq_count[0] == 3 && lq_count[1] == 1, "held entries still counted");
    check(!lq_pending[10] && !lq_pending[15] && lq_ready[16] && lq_ready[50],
          "survivors untouched");
    check(rq_count[0] == 0, "waiting entry gone");
    clear_inputs();
    put_operand(0, 10, tb_gen[10], 0, 64'h40);
    tick();
    check(events[0].dropped_operand == 2'd1, "operand for a held entry dropped");
    while (int'(cycle) < flush_cycle + OperandDrainCycles) begin
      check(!lq_release[10] && !lq_release[15], "no release during the drain hold");
      idle(1);
    end
    check(lq_release[10] && lq_release[15], "held entries released 32 cycles after the flush");
    check(lq_count[0] == 1, "held entries no longer counted");
    clear_inputs();
    put_flush(1, 8'd22);
    tick();
    check(lq_release[50] && !lq_release[16], "flush of thread 1 leaves thread 0");
    run_to_commit(16, 0);
    check(lq_count[0] == 0 && lq_count[1] == 0, "queue empty after the flush test");
  endtask

  // DIRECTED: VIOLATION SEARCH
  // A load of thread t in entry index written back with the given address and source
  task automatic make_done(int t, int index, rob_id_t rob, mem_size_e size, pa_t pa,
                           bit clean = 1'b1, bit forwarded = 1'b0, rob_id_t source = '0);
    clear_inputs();
    put_load(t, 0, index, rob, 1'b1, 64'(pa), 12'h0, size);
    tick();
    clear_inputs();
    put_pick(0, index);
    tick();
    idle(2);
    clear_inputs();
    put_done(0, index, pa, clean, forwarded, source);
    tick();
  endtask

  task automatic expect_request(int t, bit valid, rob_id_t rob, string what);
    check(replay_valid[t] == valid && replay_valid[1-t] == 1'b0, $sformatf(
          "%s: request %b expected %b", what, replay_valid[t], valid));
    if (valid && replay_valid[t]) begin
      check(replay[t].rob_id == rob && replay[t].reason == ReplayViolation, $sformatf(
            "%s: names ROB ID %0d, expected %0d", what, replay[t].rob_id, rob));
    end
  endtask

  task automatic commit_all(int t, int indices[$]);
    for (int k = 0; k < indices.size(); k++) begin
      clear_inputs();
      put_commit(t, 0, indices[k]);
      tick();
    end
    idle(1);
  endtask

  // Every load size and offset against every store size and offset, one resolve per cycle
  task automatic test_search_pairs();
    mem_size_e sizes[$];
    int offsets[$];
    int indices[$];
    int expected_hits;
    int seen_hits;
    $display("directed: overlap pairs");
    for (int size = 0; size < 4; size++) begin
      for (int offset = 0; offset + (1 << size) <= 8; offset++) begin
        sizes.push_back(mem_size_e'(size));
        offsets.push_back(offset);
      end
    end
    for (int k = 0; k < sizes.size(); k++) begin
      indices.push_back(30 + k);
      make_done(0, 30 + k, rob_id_t'(50 + k), sizes[k], PaW'(64'h9000 + 64'(k * 8) + offsets[k]));
    end
    expected_hits = 0;
    seen_hits = 0;
    for (int k = 0; k < sizes.size(); k++) begin
      for (int n = 0; n < sizes.size(); n++) begin
        bit hit;
        int load_end;
        int store_end;
        load_end = offsets[k] + (1 << int'(sizes[k]));
        store_end = offsets[n] + (1 << int'(sizes[n]));
        hit = offsets[k] < store_end && offsets[n] < load_end;
        expected_hits += int'(hit);
        clear_inputs();
        put_resolve(0, 5, 8'd40, word_addr_t'((64'h9000 + 64'(k * 8)) >> 3), sizes[n], offsets[n],
                    64'h7000 + 64'(n));
        tick();
        expect_request(0, hit, rob_id_t'(50 + k), $sformatf(
                       "load size %0d at %0d, store size %0d at %0d",
                       sizes[k],
                       offsets[k],
                       sizes[n],
                       offsets[n]
                       ));
        if (hit) begin
          check(
              train.valid && train.thread == 1'b0
                && train.load_pc_hash == fold_pc(64'h8000_0000 + 64'((30 + k) * 4))
                && train.store_pc_hash == fold_pc(64'h7000 + 64'(n)),
              "training with the load and store PCs");
        end
        seen_hits += int'(replay_valid[0]);
      end
    end
    idle(1);
    check(seen_hits == expected_hits, $sformatf(
          "%0d requests for %0d overlapping pairs", seen_hits, expected_hits));
    // the neighbouring word and an older store never match
    clear_inputs();
    put_resolve(0, 5, 8'd40, word_addr_t'((64'h9000 + 64'(sizes.size() * 8)) >> 3), SizeDouble, 0);
    tick();
    expect_request(0, 1'b0, '0, "word after the last load");
    clear_inputs();
    put_resolve(0, 5, 8'd60, word_addr_t'(64'h9000 >> 3), SizeDouble, 0);
    tick();
    expect_request(0, 1'b0, '0, "store younger than the load");
    clear_inputs();
    put_resolve(1, 5, 8'd40, word_addr_t'(64'h9000 >> 3), SizeDouble, 0);
    tick();
    expect_request(1, 1'b0, '0, "store of the other thread");
    commit_all(0, indices);
    check(lq_count[0] == 0, "pair loads committed");
  endtask

  // DIRECTED: SPLIT LOADS AND STORES
  // A load word at offset 6 has bytes 6 and 7 in one word and bytes 0 and 1 in a word of
  // another page. Each half is searched against each half of a resolving store.
  task automatic split_done(int index, rob_id_t rob, pa_t pa, word_addr_t second,
                            bit forwarded = 1'b0, rob_id_t source = '0);
    clear_inputs();
    put_load(0, 0, index, rob, 1'b1, 64'(pa), 12'h0, SizeWord);
    tick();
    clear_inputs();
    put_pick(0, index);
    tick();
    idle(2);
    clear_inputs();
    put_done(0, index, pa);
    result_high[0].word = second;
    result_high[0].forwarded = forwarded;
    result_high[0].source_rob_id = source;
    tick();
  endtask

  task automatic test_split();
    pa_t        first;
    word_addr_t second;
    word_addr_t lower;
    $display("directed: split loads and stores");
    first  = PaW'(64'hA006);
    second = word_addr_t'(64'hB000 >> 3);
    lower  = word_addr_t'(64'h9FF8 >> 3);
    split_done(3, 8'd10, first, second);
    #1;
    check(lq_split[3] === 1'b1 && lq_split[4] === 1'b0, "crossing load flagged");

    clear_inputs();
    put_resolve(0, 5, 8'd8, second, SizeDouble, 0);
    tick();
    expect_request(0, 1'b1, 8'd10, "store on the second half");
    clear_inputs();
    put_resolve(0, 5, 8'd8, second, SizeByte, 2);
    tick();
    expect_request(0, 1'b0, '0, "store past the second half");
    clear_inputs();
    put_resolve(0, 5, 8'd8, first[PaW-1:3], SizeWord, 2);
    tick();
    expect_request(0, 1'b0, '0, "store before the first half");
    clear_inputs();
    put_resolve(0, 5, 8'd8, first[PaW-1:3], SizeByte, 7);
    tick();
    expect_request(0, 1'b1, 8'd10, "store on the first half");

    // split stores
    clear_inputs();
    put_resolve(0, 5, 8'd8, lower, SizeDouble, 4);
    resolve.mask = 8'hF0;
    put_resolve_high(first[PaW-1:3], 8'h0F);
    tick();
    expect_request(0, 1'b0, '0, "split store ending below the load");
    clear_inputs();
    put_resolve(0, 5, 8'd8, lower, SizeDouble, 7);
    resolve.mask = 8'h80;
    put_resolve_high(first[PaW-1:3], 8'h7F);
    tick();
    expect_request(0, 1'b1, 8'd10, "second half of a split store on the first half");
    clear_inputs();
    put_resolve(0, 5, 8'd8, first[PaW-1:3], SizeWord, 7);
    resolve.mask = 8'h80;
    put_resolve_high(second, 8'h07);
    tick();
    expect_request(0, 1'b1, 8'd10, "split store on both halves");
    clear_inputs();
    put_resolve(1, 5, 8'd8, first[PaW-1:3], SizeWord, 7);
    resolve.mask = 8'h80;
    put_resolve_high(second, 8'h07);
    tick();
    expect_request(1, 1'b0, '0, "split store of the other thread");

    // the second half took its bytes from a store younger than the resolving one
    clear_inputs();
    put_flush(0, 8'd10);
    tick();
    idle(1);
    split_done(4, 8'd20, first, second, 1'b1, 8'd18);
    clear_inputs();
    put_resolve(0, 6, 8'd17, second, SizeDouble, 0);
    tick();
    expect_request(0, 1'b0, '0, "second half forwarded from a younger store");
    clear_inputs();
    put_resolve(0, 6, 8'd19, second, SizeDouble, 0);
    tick();
    expect_request(0, 1'b1, 8'd20, "second half forwarded from an older store");
    clear_inputs();
    put_resolve(0, 6, 8'd17, first[PaW-1:3], SizeByte, 6);
    tick();
    expect_request(0, 1'b1, 8'd20, "first half read the cache");

    // a notice on the line of the second half names the load
    clear_inputs();
    put_inval(line_addr_t'(second >> (LineOffW - 3)));
    put_head(0, 8'd1);
    tick();
    clear_inputs();
    expect_replay(0, 1'b1, 8'd20, ReplaySnoop, "notice on the second half's line");
    tick();
    clear_inputs();
    put_flush(0, 8'd10);
    tick();
    idle(2);
    check(lq_count[0] == 0, "split loads flushed");
  endtask

  task automatic test_search_rules();
    pa_t pa;
    $display("directed: search rules");
    pa = PaW'(64'hA010);

    // age order differs from index order
    make_done(1, 12, 8'd18, SizeDouble, pa);  // older than every store below
    make_done(1, 40, 8'd20, SizeWord, pa);
    make_done(1, 7, 8'd22, SizeDouble, pa);
    make_done(1, 22, 8'd24, SizeByte, pa + 2);
    make_done(0, 13, 8'd90, SizeDouble, pa);  // other thread
    make_done(1, 14, 8'd26, SizeHalf, pa + 4, 1'b0);  // faulted
    clear_inputs();
    put_resolve(1, 9, 8'd19, pa[PaW-1:3], SizeDouble, 0);
    tick();
    expect_request(1, 1'b1, 8'd20, "oldest of three younger loads");
    clear_inputs();
    put_resolve(1, 10, 8'd21, pa[PaW-1:3], SizeHalf, 2);
    tick();
    expect_request(1, 1'b1, 8'd22, "back to back, the next store names its own oldest");
    clear_inputs();
    put_resolve(1, 11, 8'd23, pa[PaW-1:3], SizeByte, 2);
    tick();
    expect_request(1, 1'b1, 8'd24, "third resolve in a row");
    clear_inputs();
    put_resolve(1, 11, 8'd25, pa[PaW-1:3], SizeDouble, 0);
    tick();
    expect_request(1, 1'b0, '0, "faulted load is not named");

    // flushes in the request cycle and in the search cycle
    clear_inputs();
    put_resolve(1, 9, 8'd19, pa[PaW-1:3], SizeDouble, 0);
    tick();
    clear_inputs();
    put_flush(0, 8'd95);
    #1;
    expect_request(1, 1'b1, 8'd20, "flush of the other thread leaves the request");
    tick();
    clear_inputs();
    put_resolve(1, 9, 8'd19, pa[PaW-1:3], SizeDouble, 0);
    tick();
    clear_inputs();
    put_flush(1, 8'd22);
    #1;
    expect_request(1, 1'b1, 8'd20, "flush of younger loads leaves the request");
    tick();
    clear_inputs();
    put_resolve(1, 9, 8'd19, pa[PaW-1:3], SizeDouble, 0);
    tick();
    clear_inputs();
    put_flush(1, 8'd20);
    #1;
    expect_request(1, 1'b0, '0, "request dropped by a flush of its load");
    tick();
    make_done(1, 41, 8'd30, SizeDouble, pa);
    clear_inputs();
    put_resolve(1, 9, 8'd29, pa[PaW-1:3], SizeDouble, 0);
    put_flush(1, 8'd30);
    tick();
    expect_request(1, 1'b0, '0, "pending request dropped by a flush in the search cycle");
    clear_inputs();
    put_commit(1, 0, 12);
    tick();
    idle(1);
    check(lq_count[1] == 0, "thread 1 flushed and committed");

    // forwarded from a store younger than the resolving one, from an older one, from the CSB
    make_done(0, 50, 8'd100, SizeDouble, pa, 1'b1, 1'b1, 8'd97);
    make_done(0, 51, 8'd102, SizeDouble, pa + 8, 1'b1, 1'b1, 8'd95);
    make_done(0, 52, 8'd104, SizeDouble, pa + 16);
    clear_inputs();
    put_resolve(0, 1, 8'd96, pa[PaW-1:3], SizeDouble, 0);
    tick();
    expect_request(0, 1'b0, '0, "forwarded from a younger store");
    clear_inputs();
    put_resolve(0, 1, 8'd98, pa[PaW-1:3], SizeDouble, 0);
    tick();
    expect_request(0, 1'b1, 8'd100, "forwarded from an older store");
    clear_inputs();
    put_resolve(0, 1, 8'd96, pa[PaW-1:3] + 1, SizeWord, 4);
    tick();
    expect_request(0, 1'b1, 8'd102, "forwarded from a store older than the resolving one");
    clear_inputs();
    put_resolve(0, 1, 8'd96, pa[PaW-1:3] + 2, SizeByte, 7);
    tick();
    expect_request(0, 1'b1, 8'd104, "data from the CSB or the cache");
    commit_all(0, '{50, 51, 52, 13});
    check(lq_count[0] == 0, "thread 0 committed");
  endtask

  // DIRECTED: STORE-SET WAIT AND THE PICK MARK
  task automatic test_storeset();
    $display("directed: store-set wait");
    sq_valid = '0;
    sq_thread = '0;
    sq_addr_ready = '0;
    sq_valid[4] = 1'b1;
    sq_valid[6] = 1'b1;
    sq_valid[8] = 1'b1;
    sq_addr_ready[8] = 1'b1;
    sq_valid[9] = 1'b1;
    sq_thread[9] = 1'b1;

    // wait until the predicted store resolves
    clear_inputs();
    put_load(0, 0, 20, 8'd40, 1'b1, 64'h3000, 12'h0);
    put_load(0, 1, 21, 8'd41, 1'b1, 64'h3008, 12'h0);
    ssit_hit[0][0] = 1'b1;
    tick();
    check(lq_ready[20] && lq_ready[21], "SSIT hit leaves the load ready");
    clear_inputs();
    put_pred(0, 0, 20, 1'b1, 4);
    tick();
    check(lq_ready[20] && !lq_store_wait[20], "ready while the registered prediction is taken");
    idle(1);
    check(!lq_ready[20] && lq_store_wait[20], "waits on the predicted store");
    check(events[0].storeset_wait == 2'd0, "wait counted from a register");
    idle(1);
    check(events[0].storeset_wait == 2'd1, "one store-set wait counted");
    idle(1);
    check(events[0].storeset_wait == 2'd0, "counted once");
    idle(2);
    check(!lq_ready[20] && lq_pending[20], "still waiting");
    sq_addr_ready[6] = 1'b1;
    idle(1);
    check(!lq_ready[20], "another store resolving does not end the wait");
    sq_addr_ready[4] = 1'b1;
    #1;
    check(!lq_ready[20], "address ready is seen through a register");
    tick();
    check(lq_ready[20], "ready the cycle after the store resolves");
    run_to_commit(20, 0);
    run_to_commit(21, 0);

    // wait until the predicted store is released
    sq_addr_ready[4] = 1'b0;
    clear_inputs();
    put_load(0, 1, 22, 8'd42, 1'b1, 64'h3010, 12'h0);
    ssit_hit[0][1] = 1'b1;
    tick();
    clear_inputs();
    put_pred(0, 1, 22, 1'b1, 4);
    tick();
    idle(2);
    check(!lq_ready[22], "waits on the predicted store");
    clear_inputs();
    sq_release[4] = 1'b1;
    tick();
    sq_valid[4] = 1'b0;
    check(lq_ready[22], "ready the cycle after the store is released");
    run_to_commit(22, 0);

    // predictions that do not wait: no store, a resolved store, a store of the other thread
    clear_inputs();
    put_load(0, 0, 23, 8'd43, 1'b1, 64'h3018, 12'h0);
    put_load(0, 1, 24, 8'd44, 1'b1, 64'h3020, 12'h0);
    put_load(1, 0, 25, 8'd70, 1'b1, 64'h3028, 12'h0);
    ssit_hit = '1;
    ssit_hit[1][1] = 1'b0;
    tick();
    check(lq_ready[23] && lq_ready[24] && lq_ready[25], "three loads ready at once");
    clear_inputs();
    put_pred(0, 0, 23, 1'b0, 0);
    put_pred(0, 1, 24, 1'b1, 8);
    put_pred(1, 0, 25, 1'b1, 6);
    tick();
    check(lq_ready[23] && lq_ready[24] && lq_ready[25], "ready as the predictions are taken");
    idle(1);
    check(lq_ready[23] && lq_ready[24] && lq_ready[25] && lq_store_wait[25:23] == '0,
          "still ready without a wait");
    idle(1);
    check(events[0].storeset_wait == 2'd0 && events[1].storeset_wait == 2'd0,
          "nothing counted without a wait");
    run_to_commit(23, 0);
    run_to_commit(24, 0);
    run_to_commit(25, 1);

    // a flush in the prediction cycle
    clear_inputs();
    put_load(0, 0, 26, 8'd45, 1'b1, 64'h3030, 12'h0);
    ssit_hit[0][0] = 1'b1;
    tick();
    clear_inputs();
    put_pred(0, 0, 26, 1'b1, 6);
    put_flush(0, 8'd45);
    tick();
    check(lq_release[26] && !lq_ready[26], "killed entry released, prediction ignored");
    idle(2);
    check(events[0].storeset_wait == 2'd0, "prediction for a killed entry not counted");

    // a flush in the cycle that takes the registered prediction
    clear_inputs();
    put_load(0, 0, 29, 8'd45, 1'b1, 64'h3030, 12'h0);
    ssit_hit[0][0] = 1'b1;
    tick();
    clear_inputs();
    put_pred(0, 0, 29, 1'b1, 6);
    tick();
    clear_inputs();
    put_flush(0, 8'd45);
    tick();
    check(lq_release[29] && !lq_ready[29], "entry killed as it takes the prediction");
    idle(1);
    check(events[0].storeset_wait == 2'd0, "wait of a killed entry not counted");

    // the named store leaves the SQ while the prediction is in the register
    clear_inputs();
    put_load(0, 0, 30, 8'd46, 1'b1, 64'h3038, 12'h0);
    ssit_hit[0][0] = 1'b1;
    tick();
    clear_inputs();
    put_pred(0, 0, 30, 1'b1, 6);
    sq_release[6] = 1'b1;
    tick();
    sq_valid[6] = 1'b0;
    check(lq_ready[30], "ready while the prediction is taken");
    idle(1);
    check(lq_ready[30], "released store is not waited on");
    idle(1);
    check(events[0].storeset_wait == 2'd0, "no wait counted for a released store");
    run_to_commit(30, 0);

    // the pick mark: gone from ready for good on both pipes, never picked twice
    $display("directed: pick mark");
    clear_inputs();
    put_load(0, 0, 27, 8'd45, 1'b1, 64'h3000, 12'h0);
    put_load(0, 1, 28, 8'd46, 1'b1, 64'h3008, 12'h0);
    tick();
    clear_inputs();
    put_pick(1, 27);
    put_pick(0, 28);
    tick();
    check(!lq_ready[27] && !lq_ready[28] && lq_capped[27] && lq_capped[28] && lq_replay[27],
          "both picks marked the next cycle");
    idle(1);
    check(!lq_ready[27] && !lq_ready[28] && lq_capped[27], "and in flight after that");
    idle(1);
    clear_inputs();
    put_result(1, 27, LoadWait, WaitBusy);
    put_result(0, 28, LoadDone);
    tick();
    check(lq_ready[27] && !lq_ready[28], "busy replay ready again");
    clear_inputs();
    put_pick(0, 27);
    tick();
    check(!lq_ready[27], "second pick marked as well");
    idle(2);
    clear_inputs();
    put_result(0, 27, LoadDone);
    tick();
    commit_all(0, '{27, 28});
    sq_valid = '0;
    sq_thread = '0;
    sq_addr_ready = '0;
    check(lq_count[0] == 0 && lq_count[1] == 0, "queue empty after the store-set test");
  endtask

  // DIRECTED: SNOOP REPLAY
  task automatic put_inval(line_addr_t line, inval_kind_e kind = InvalL2);
    inval_valid = 1'b1;
    inval.line  = line;
    inval.kind  = kind;
  endtask

  task automatic put_write(int t, line_addr_t line);
    csb_write_done[t] = 1'b1;
    csb_write_line    = line;
  endtask

  task automatic put_head(int t, rob_id_t rob);
    rob_head_valid[t] = 1'b1;
    rob_head[t] = rob;
  endtask

  // Checked in the request cycle with its own inputs already applied
  task automatic expect_replay(int t, bit valid, rob_id_t rob, replay_reason_e reason,
                               string what);
    #1;
    check(replay_valid[t] === valid, $sformatf("%s: thread %0d request %b expected %b", what, t,
                                               replay_valid[t], valid));
    if (valid && replay_valid[t]) begin
      check(replay[t].rob_id == rob && replay[t].reason == reason, $sformatf(
            "%s: names ROB ID %0d reason %0d, expected %0d reason %0d", what, replay[t].rob_id,
            replay[t].reason, rob, reason));
    end
  endtask

  // A load of thread t picked now and left waiting on MSHR tag with its address recorded
  task automatic make_waiting(int t, int index, rob_id_t rob, pa_t pa, int tag);
    clear_inputs();
    put_load(t, 0, index, rob, 1'b1, 64'(pa), 12'h0);
    tick();
    clear_inputs();
    put_pick(0, index);
    tick();
    idle(2);
    clear_inputs();
    put_result(0, index, LoadWait, WaitMiss, tag);
    result[0].pa = pa;
    tick();
  endtask

  // HEAD-LOAD HOLD
  // Thread 0's head load waits on MSHR 5 for line X and is filled. Notices of X are held
  // while it is owed its retry, except a notice in thread 1's slot in strict mode and a
  // notice of the line whose half is kept.
  task automatic hold_check(line_addr_t line, bit strict, int slot, bit kept, bit expected,
                            string what);
    clear_inputs();
    put_head(0, 8'd130);
    config_in.strict = strict;
    slot_thread = thread_t'(slot);
    head_kept_low[0] = kept;
    put_inval(line);
    #1;
    check(head_hold === expected, $sformatf("head hold: %s, held %b expected %b", what, head_hold,
                                            expected));
    tick();
  endtask

  task automatic test_head_hold();
    pa_t x;
    line_addr_t line_x;
    $display("directed: head-load hold");
    x = PaW'(64'h7000);
    line_x = x[PaW-1:LineOffW];
    make_waiting(0, 40, 8'd130, x, 5);
    clear_inputs();
    put_head(0, 8'd130);
    tick();
    clear_inputs();
    put_head(0, 8'd130);
    put_inval(line_x);
    fill_valid = 1'b1;
    fill_mshr  = mshr_idx_t'(5);
    #1;
    check(head_hold === 1'b1, "head hold: notice with the fill held");
    tick();

    hold_check(line_x, 1'b0, 1, 1'b0, 1'b1, "shared mode, any slot");
    hold_check(line_x + 1, 1'b0, 0, 1'b0, 1'b0, "another line");
    hold_check(line_x, 1'b1, 1, 1'b0, 1'b0, "strict mode, other thread's slot");
    hold_check(line_x, 1'b1, 0, 1'b0, 1'b1, "strict mode, own slot");
    hold_check(line_x, 1'b0, 0, 1'b1, 1'b0, "kept first half");
    config_in = '0;

    clear_inputs();
    put_flush(0, 8'd130);
    tick();
    idle(OperandDrainCycles + 2);
    check(lq_count[0] == 0, "head hold: thread 0 flushed");
  endtask

  task automatic test_snoop();
    pa_t x;
    pa_t y;
    line_addr_t line_x;
    int named_head;
    $display("directed: snoop replay");
    x = PaW'(64'h5000);
    y = PaW'(64'h6000);
    line_x = x[PaW-1:LineOffW];

    // one load in each state on line X, only the written-back one is named
    make_done(0, 20, 8'd110, SizeDouble, x + 8);
    clear_inputs();
    put_load(0, 0, 21, 8'd111, 1'b0, 64'(x), 12'h0);
    tick();
    clear_inputs();
    put_load(0, 0, 22, 8'd112, 1'b1, 64'(x + 16), 12'h0);
    tick();
    make_waiting(0, 24, 8'd113, x + 32, 3);
    clear_inputs();
    put_load(0, 0, 23, 8'd114, 1'b1, 64'(x + 24), 12'h0);
    tick();
    clear_inputs();
    put_pick(0, 23);
    tick();
    clear_inputs();
    put_inval(line_x);
    put_head(0, 8'd105);
    tick();
    clear_inputs();
    expect_replay(0, 1'b1, 8'd110, ReplaySnoop, "loads in every state, the done one named");
    check(!replay_valid[1], "no request for the other thread");
    tick();
    clear_inputs();
    expect_replay(0, 1'b0, '0, ReplaySnoop, "one request per notice");
    tick();
    // the in-flight load is cancelled by its pipe and is ready again at once
    clear_inputs();
    put_result(0, 23, LoadWait, WaitSnoop);
    tick();
    clear_inputs();
    #1;
    check(lq_ready[23] && !lq_ready[24], "cancelled load ready at once, the miss still waits");
    clear_inputs();
    put_flush(0, 8'd110);
    tick();
    idle(OperandDrainCycles + 2);
    check(lq_count[0] == 0, "thread 0 flushed");

    // commit in the notice cycle, exempt head, commit in the request cycle, both notice kinds
    make_done(0, 30, 8'd120, SizeDouble, x);
    make_done(0, 31, 8'd121, SizeWord, x + 60);
    make_done(0, 32, 8'd122, SizeByte, x + 3);
    clear_inputs();
    put_inval(line_x, InvalL2);
    put_head(0, 8'd119);
    put_commit(0, 0, 30);
    tick();
    clear_inputs();
    expect_replay(0, 1'b1, 8'd121, ReplaySnoop, "load committed in the notice cycle not named");
    tick();
    clear_inputs();
    put_inval(line_x, InvalEvict);
    put_head(0, 8'd121);
    tick();
    clear_inputs();
    expect_replay(0, 1'b1, 8'd122, ReplaySnoop, "eviction, the ROB head keeps its value");
    tick();
    clear_inputs();
    put_inval(line_x, InvalEvict);
    put_head(0, 8'd121);
    tick();
    clear_inputs();
    put_commit(0, 0, 31);
    put_commit(0, 1, 32);
    expect_replay(0, 1'b0, '0, ReplaySnoop, "loads committed in the request cycle not named");
    tick();
    idle(1);
    check(lq_count[0] == 0, "commit window loads committed");

    make_done(0, 33, 8'd130, SizeDouble, x + 8);
    make_done(0, 34, 8'd131, SizeDouble, x + 16);
    make_done(0, 35, 8'd132, SizeDouble, x + 24);
    clear_inputs();
    put_inval(line_x);
    put_head(0, 8'd129);
    tick();
    clear_inputs();
    put_commit(0, 0, 33);
    expect_replay(0, 1'b1, 8'd131, ReplaySnoop,
                  "oldest marked load commits in the request cycle, the next is named");
    tick();
    commit_all(0, '{34, 35});
    check(lq_count[0] == 0, "second commit window loads committed");

    // the other thread's cache write, own writes, another line, both threads at once
    make_done(0, 40, 8'd140, SizeDouble, x + 40);
    make_done(1, 41, 8'd60, SizeDouble, x + 48);
    clear_inputs();
    put_write(1, line_x);
    tick();
    clear_inputs();
    expect_replay(0, 1'b1, 8'd140, ReplaySnoop, "thread 1 write replays thread 0");
    expect_replay(1, 1'b0, '0, ReplaySnoop, "own write replays nothing");
    tick();
    clear_inputs();
    put_write(0, line_x);
    tick();
    clear_inputs();
    expect_replay(1, 1'b1, 8'd60, ReplaySnoop, "thread 0 write replays thread 1");
    expect_replay(0, 1'b0, '0, ReplaySnoop, "own write replays nothing");
    tick();
    clear_inputs();
    put_write(0, line_x + 1);
    tick();
    clear_inputs();
    expect_replay(1, 1'b0, '0, ReplaySnoop, "write to another line");
    tick();
    clear_inputs();
    put_inval(line_x);
    tick();
    clear_inputs();
    expect_replay(0, 1'b1, 8'd140, ReplaySnoop, "notice names thread 0");
    expect_replay(1, 1'b1, 8'd60, ReplaySnoop, "and thread 1 in the same cycle");
    tick();
    commit_all(0, '{40});
    commit_all(1, '{41});

    // snoop and violation requests of one thread in one cycle, the older is sent
    make_done(0, 42, 8'd150, SizeDouble, x);
    make_done(0, 43, 8'd155, SizeDouble, y);
    clear_inputs();
    put_inval(line_x);
    put_head(0, 8'd149);
    put_resolve(0, 3, 8'd152, y[PaW-1:3], SizeDouble, 0);
    tick();
    clear_inputs();
    expect_replay(0, 1'b1, 8'd150, ReplaySnoop, "older snoop load beats the violation");
    check(!train.valid, "no training when the snoop request is sent");
    tick();
    commit_all(0, '{42, 43});
    make_done(0, 44, 8'd158, SizeDouble, y);
    make_done(0, 45, 8'd160, SizeDouble, x);
    clear_inputs();
    put_inval(line_x);
    put_head(0, 8'd149);
    put_resolve(0, 3, 8'd157, y[PaW-1:3], SizeDouble, 0);
    tick();
    clear_inputs();
    expect_replay(0, 1'b1, 8'd158, ReplayViolation, "older violation load beats the snoop");
    check(train.valid, "training with the violation request");
    tick();
    commit_all(0, '{44, 45});
    check(lq_count[0] == 0, "meeting loads committed");

    // flushes in the notice cycle and in the request cycle
    make_done(0, 46, 8'd170, SizeDouble, x);
    make_done(0, 47, 8'd171, SizeDouble, x);
    clear_inputs();
    put_inval(line_x);
    put_head(0, 8'd169);
    put_flush(0, 8'd171);
    tick();
    clear_inputs();
    expect_replay(0, 1'b1, 8'd170, ReplaySnoop, "flush in the notice cycle kills the younger");
    tick();
    make_done(0, 47, 8'd171, SizeDouble, x);
    clear_inputs();
    put_inval(line_x);
    put_head(0, 8'd169);
    tick();
    clear_inputs();
    put_flush(0, 8'd170);
    expect_replay(0, 1'b0, '0, ReplaySnoop, "flush in the request cycle drops it");
    tick();
    idle(1);
    check(lq_count[0] == 0, "flushed loads released");

    // same address: the younger load read first, the older one still misses
    make_waiting(0, 50, 8'd180, x + 8, 5);
    make_done(0, 51, 8'd181, SizeDouble, x + 8);
    clear_inputs();
    put_inval(line_x);
    put_head(0, 8'd180);
    tick();
    clear_inputs();
    expect_replay(0, 1'b1, 8'd181, ReplaySnoop, "younger same-address load replayed");
    tick();
    clear_inputs();
    fill_valid = 1'b1;
    fill_mshr  = mshr_idx_t'(5);
    tick();
    clear_inputs();
    #1;
    check(lq_ready[50], "older load woken by its fill reads again");
    put_flush(0, 8'd181);
    tick();
    run_to_commit(50, 0);
    check(lq_count[0] == 0, "same-address loads done");

    // a storm of notices against the oldest op, which still commits
    make_done(0, 52, 8'd190, SizeDouble, x);
    make_done(0, 53, 8'd191, SizeDouble, x + 8);
    named_head = 0;
    for (int n = 0; n < 24; n++) begin
      clear_inputs();
      put_inval(line_x, n % 2 == 0 ? InvalL2 : InvalEvict);
      put_head(0, n > 20 ? 8'd191 : 8'd190);
      if (n == 20) put_commit(0, 0, 52);
      #1;
      if (replay_valid[0] && replay[0].rob_id == 8'd190) named_head++;
      if (n > 0 && n <= 21) begin
        check(replay_valid[0] && replay[0].rob_id == 8'd191,
              $sformatf("storm cycle %0d: the younger load is named", n));
      end
      tick();
    end
    clear_inputs();
    #1;
    check(named_head == 0, $sformatf("ROB head named %0d times in the storm", named_head));
    check(lq_count[0] == 1, "the oldest load committed during the storm");
    put_commit(0, 0, 53);
    tick();
    idle(1);
    check(lq_count[0] == 0, "storm loads committed");
  endtask

  // RANDOM ENVIRONMENT
  typedef struct {
    bit      is_load;
    int      index;
    rob_id_t rob;
  } rob_op_t;

  typedef struct {
    longint      due;
    int          index;
    bit          gen;
    int          thread;
    rob_id_t     rob;
    bit          dead;    // its load was flushed
    logic [63:0] value;
  } pending_t;

  typedef struct {
    bit      valid;
    int      index;
    int      thread;
    rob_id_t rob;
  } slot_t;

  rob_op_t rob_list[NumThreads][$];
  rob_id_t next_rob[NumThreads];
  pending_t pending[$];
  slot_t stage[LoadPipes][1:3];  // P1 to P3 at the start of the cycle

  // store queue stand-in
  bit sqs_busy[SqEntries];
  bit sqs_valid[SqEntries];
  int sqs_thread[SqEntries];
  bit sqs_ready[SqEntries];
  bit sqs_keep[SqEntries];  // still valid in its release cycle
  longint sqs_release_at[SqEntries];
  longint sqs_resolved_at[SqEntries];

  // SSIT hits of the last cycle, answered with a prediction in this one
  typedef struct {
    int thread;
    int lane;
    int index;
  } pred_due_t;

  pred_due_t pred_due [$];
  pred_due_t pred_next[$];

  // A few words, so that loads and resolving stores meet often
  function automatic pa_t random_pa(mem_size_e size);
    int offset;
    offset = int'(below(8 - (1 << int'(size)) + 1));
    return PaW'(64'h2000 + 64'(below(3) * 8) + 64'(offset));
  endfunction
  int flush_percent = 2;
  int snoop_percent = 10;
  line_addr_t snoop_line = line_addr_t'(64'h2000 >> LineOffW);
  bit dispatch_on = 1'b1;
  bit flush_all = 1'b0;

  function automatic int free_lq();
    int candidates[$];
    for (int i = 0; i < LqEntries; i++) if (tb_free[i]) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    return candidates[below(candidates.size())];
  endfunction

  function automatic int free_sq();
    int candidates[$];
    for (int j = 0; j < SqEntries; j++) if (!sqs_busy[j]) candidates.push_back(j);
    if (candidates.size() == 0) return -1;
    return candidates[below(candidates.size())];
  endfunction

  function automatic bit killed_now(int t, rob_id_t rob);
    return flush_valid[t] && !m_older(rob, flush_rob_id[t]);
  endfunction

  task automatic random_drive();
    lq_vec_t used_index;
    int lq_taken[$];
    clear_inputs();

    // predictions for last cycle's SSIT hits
    foreach (pred_due[k]) begin
      int candidates[$];
      int sq_index;
      for (int j = 0; j < SqEntries; j++) begin
        if (sqs_busy[j] && sqs_thread[j] == pred_due[k].thread) candidates.push_back(j);
      end
      sq_index = (candidates.size() > 0 && chance(80)) ? candidates[below(candidates.size())] :
          int'(below(SqEntries));
      put_pred(pred_due[k].thread, pred_due[k].lane, pred_due[k].index, chance(75), sq_index);
    end

    // store queue view
    for (int j = 0; j < SqEntries; j++) begin
      sq_release[j] = sqs_busy[j] && sqs_release_at[j] == cycle;
      sq_valid[j] = sqs_valid[j] && (!sq_release[j] || sqs_keep[j]);
      sq_thread[j] = sqs_thread[j][0];
      sq_addr_ready[j] = sqs_ready[j];
      if (sqs_valid[j] && chance(2)) sq_data_arrive[j] = 1'b1;
    end

    // flushes name a live op or the next ID
    for (int t = 0; t < NumThreads; t++) begin
      if (flush_all) begin
        put_flush(t, rob_list[t].size() > 0 ? rob_list[t][0].rob : next_rob[t]);
      end else if (chance(flush_percent)) begin
        int pos;
        pos = below(rob_list[t].size() + 1);
        put_flush(t, pos < rob_list[t].size() ? rob_list[t][pos].rob : next_rob[t]);
      end
    end

    // dispatch
    for (int t = 0; t < NumThreads; t++) begin
      if (dispatch_on && !flush_valid[t]) begin
        for (int l = 0; l < LanesPerThread; l++) begin
          if ((l == 0 || lane_alloc[t][0].valid) && chance(45) && rob_list[t].size() < 100) begin
            if (chance(65)) begin
              int i;
              i = free_lq();
              foreach (lq_taken[k]) if (lq_taken[k] == i) i = -1;
              if (i >= 0) begin
                bit base_valid;
                logic [63:0] base;
                base_valid = chance(50);
                base = chance(30) ? {rnd(), 20'hFFFFF, 12'(rnd())} : rnd64();
                put_load(t, l, i, next_rob[t], base_valid, base, 12'(rnd()), mem_size_e'(below(4)),
                         chance(50));
                lq_taken.push_back(i);
                if (chance(20)) begin
                  pred_due_t due;
                  ssit_hit[t][l] = 1'b1;
                  due.thread = t;
                  due.lane = l;
                  due.index = i;
                  pred_next.push_back(due);
                end
                if (!base_valid) begin
                  pending_t item;
                  item.due = cycle + 1 + longint'(below(chance(20) ? 60 : 12));
                  item.index = i;
                  item.gen = lane_alloc[t][l].tag.gen;
                  item.thread = t;
                  item.rob = next_rob[t];
                  item.dead = 1'b0;
                  item.value = chance(30) ? {rnd(), 20'hFFFFF, 12'(rnd())} : rnd64();
                  pending.push_back(item);
                end
                begin
                  rob_op_t op;
                  op.is_load = 1'b1;
                  op.index = i;
                  op.rob = next_rob[t];
                  rob_list[t].push_back(op);
                end
                next_rob[t]++;
              end
            end else begin
              int j;
              j = free_sq();
              if (j >= 0) begin
                put_store(t, l, j, next_rob[t]);
                sqs_busy[j] = 1'b1;
                sqs_thread[j] = t;
                sqs_ready[j] = 1'b0;
                sqs_release_at[j] = -1;
                begin
                  rob_op_t op;
                  op.is_load = 1'b0;
                  op.index = j;
                  op.rob = next_rob[t];
                  rob_list[t].push_back(op);
                end
                next_rob[t]++;
              end
            end
          end
        end
      end
    end

    // late operands, due ones first, then strays
    used_index = '0;
    for (int p = 0; p < OperandPorts; p++) begin
      int found;
      found = -1;
      foreach (pending[k]) begin
        if (found < 0 && pending[k].due <= cycle && !used_index[pending[k].index]) found = k;
      end
      if (found >= 0) begin
        put_operand(p, pending[found].index, pending[found].gen, pending[found].thread,
                    pending[found].value);
        used_index[pending[found].index] = 1'b1;
        pending.delete(found);
      end else if (chance(10)) begin
        int i;
        int kind;
        i = int'(below(LqEntries));
        kind = int'(below(4));
        // a stray never lands on an entry still waiting for its own base
        if (!used_index[i] && ms[i] != MOperand) begin
          used_index[i] = 1'b1;
          case (kind)
            0: put_operand(p, i, 1'(rnd()), int'(below(2)), rnd64());
            1: put_operand(p, i, mgen[i], mthread[i], rnd64());
            2: put_operand(p, i, mgen[i], mthread[i], rnd64(), OperandData);
            default: put_operand(p, i, 1'(rnd()), int'(below(2)), rnd64(), mixed_kind(), 1'b1);
          endcase
        end
      end
    end

    // results from P3, with the wake event forced into the same cycle now and then
    for (int p = 0; p < LoadPipes; p++) begin
      if (stage[p][3].valid && !killed_now(stage[p][3].thread, stage[p][3].rob)) begin
        int i;
        i = stage[p][3].index;
        check(ms[i] == MFlight, $sformatf("stimulus: result for entry %0d not in flight", i));
        if (chance(45)) begin
          put_done(p, i, random_pa(msize[i]), chance(92), chance(30), mrob[i] - rob_id_t'(1 + below(
                   12)));
          // a crossing load keeps its offset, and its second half may sit on another page
          if (m_crosses(i)) begin
            result[p].pa = PaW'(64'h2000 + 64'(below(3) * 8) + 64'(mva[i][2:0]));
            result_high[p].word = chance(70) ? result[p].pa[PaW-1:3] + 1
                : word_addr_t'((64'h2000 >> 3) + 64'(below(4)));
            result_high[p].forwarded = chance(30);
            result_high[p].source_rob_id = mrob[i] - rob_id_t'(1 + below(12));
          end
        end else begin
          wait_reason_e reason;
          int tag;
          int th;
          th = stage[p][3].thread;
          case (below(
              7
          ))
            0: begin
              reason = WaitTlb;
              tag = int'(below(WalkTags));
            end
            1: begin
              reason = WaitMiss;
              tag = int'(below(chance(50) ? 4 : MshrEntries));
            end
            2: begin
              reason = WaitNoMshr;
              tag = int'(below(64));
            end
            3: begin
              reason = WaitFwdData;
              tag = int'(below(SqEntries));
            end
            4: begin
              reason = WaitPartial;
              tag = int'(below(64));
            end
            5: begin
              reason = WaitSnoop;
              tag = int'(below(64));
            end
            default: begin
              reason = WaitBusy;
              tag = int'(below(64));
            end
          endcase
          // A held line stays in the cache, so the retry of a held head load never misses
          if (reason inside {WaitMiss, WaitNoMshr} && dut.head_hold_q[th] && dut.head_picked_q[th]
              && int'(dut.head_index_q[th]) == i) begin
            reason = WaitBusy;
          end
          put_result(p, i, LoadWait, reason, tag, reason == WaitTlb && chance(15));
          if (chance(25)) begin
            case (reason)
              WaitTlb:     tlb_wake[th][tag] = 1'b1;
              WaitMiss: begin
                fill_valid = 1'b1;
                fill_mshr  = mshr_idx_t'(tag);
              end
              WaitNoMshr:  fill_valid = 1'b1;
              WaitFwdData: sq_data_arrive[tag] = 1'b1;
              WaitPartial: csb_write_done[th] = 1'b1;
              default:     ;
            endcase
          end
        end
      end
    end

    // one store resolves its address, never one that this cycle's flush kills
    if (chance(30)) begin
      int t;
      int choices[$];
      t = int'(below(NumThreads));
      foreach (rob_list[t][k]) begin
        if (!rob_list[t][k].is_load && !sqs_ready[rob_list[t][k].index] && !killed_now(
                t, rob_list[t][k].rob
            )) begin
          choices.push_back(k);
        end
      end
      if (choices.size() > 0) begin
        rob_op_t store;
        mem_size_e size;
        pa_t pa;
        store = rob_list[t][choices[below(choices.size())]];
        size = mem_size_e'(below(4));
        pa = random_pa(size);
        put_resolve(t, store.index, store.rob, pa[PaW-1:3], size, int'(pa[2:0]), {rnd(), rnd()});
        // a split store: its first half ends the word, its second starts another one
        if (size != SizeByte && chance(25)) begin
          int offset;
          offset = 7 - int'(below((1 << int'(size)) - 1));
          resolve.mask = m_mask_first(offset, size);
          put_resolve_high(chance(70) ? pa[PaW-1:3] + 1 : word_addr_t'((64'h2000 >> 3) + 64'(below(
                           4))), m_mask_second(offset, size));
        end
        sq_addr_ready[store.index] = 1'b1;
        sqs_ready[store.index] = 1'b1;
        sqs_resolved_at[store.index] = cycle;
      end
    end

    // background wake events
    for (int t = 0; t < NumThreads; t++) begin
      if (chance(8)) tlb_wake[t] = tlb_wake[t] | walk_mask_t'(rnd());
      if (chance(8)) csb_write_done[t] = 1'b1;
    end

    // snoops, mostly on the line of the random addresses, and the ROB head before the commits
    csb_write_line = chance(70) ? snoop_line : line_addr_t'(rnd64());
    if (chance(snoop_percent)) begin
      inval_valid = 1'b1;
      inval.line = chance(80) ? snoop_line : line_addr_t'(rnd64());
      inval.kind = chance(50) ? InvalL2 : InvalEvict;
    end
    for (int t = 0; t < NumThreads; t++) begin
      if (rob_list[t].size() > 0) begin
        rob_head_valid[t] = 1'b1;
        rob_head[t] = chance(75) ? rob_list[t][0].rob : rob_list[t][0].rob - rob_id_t'(1);
      end else if (chance(50)) begin
        rob_head_valid[t] = 1'b1;
        rob_head[t] = next_rob[t] - rob_id_t'(1);
      end
    end
    if (!fill_valid && chance(15)) begin
      fill_valid = 1'b1;
      fill_mshr  = mshr_idx_t'(below(chance(50) ? 4 : MshrEntries));
    end

    // picks: random ready entries, the second on another bank
    for (int p = 0; p < LoadPipes; p++) begin
      int candidates[$];
      if (chance(85)) begin
        for (int i = 0; i < LqEntries; i++) begin
          if (m_ready(
                  i
              ) && !(p == 1 && pick[0].valid &&
                     (int'(pick[0].index) == i || mva[i][5:3] == mva[pick[0].index][5:3]))) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() > 0) put_pick(p, candidates[below(candidates.size())]);
      end
    end

    // commits in program order from the head
    for (int t = 0; t < NumThreads; t++) begin
      int c;
      int pos;
      c   = 0;
      pos = 0;
      while (c < CommitLanes && pos < rob_list[t].size() && chance(
          70
      )) begin
        rob_op_t head;
        head = rob_list[t][pos];
        if (killed_now(t, head.rob)) break;
        if (head.is_load) begin
          if (ms[head.index] != MDone) break;
          put_commit(t, c, head.index);
        end else begin
          if (!sqs_ready[head.index] || sqs_resolved_at[head.index] + 2 > cycle) break;
          commit_valid[t][c] = 1'b1;
          commit_tag[t][c].sq = 1'b1;
          commit_tag[t][c].index = QueueIdxW'(head.index);
        end
        c++;
        pos++;
      end
    end
  endtask

  function automatic operand_kind_e mixed_kind();
    return chance(50) ? OperandBase : OperandData;
  endfunction

  // Bookkeeping after the clock edge of the cycle just driven.
  function automatic void random_update(longint now);
    pred_due = pred_next;
    pred_next.delete();
    // commits leave the ROB, committed stores drain later
    for (int t = 0; t < NumThreads; t++) begin
      for (int c = 0; c < CommitLanes; c++) begin
        if (commit_valid[t][c]) begin
          rob_op_t head;
          head = rob_list[t].pop_front();
          if (!head.is_load) sqs_release_at[head.index] = now + 1 + longint'(below(8));
        end
      end
    end

    // flushes
    for (int t = 0; t < NumThreads; t++) begin
      if (flush_valid[t]) begin
        while (rob_list[t].size() > 0 && killed_now(
            t, rob_list[t][$].rob
        )) begin
          rob_op_t victim;
          victim = rob_list[t].pop_back();
          if (!victim.is_load) sqs_release_at[victim.index] = now + 1 + longint'(below(33));
        end
        next_rob[t] = flush_rob_id[t];
        // the core delivers a stale base no later than the drain limit
        foreach (pending[k]) begin
          if (pending[k].thread == t && !pending[k].dead && killed_now(t, pending[k].rob)) begin
            longint latest;
            latest = now + longint'(below(OperandDrainCycles + 1));
            if (pending[k].due > latest) pending[k].due = latest;
            pending[k].dead = 1'b1;
          end
        end
      end
    end

    // load pipes
    for (int p = 0; p < LoadPipes; p++) begin
      stage[p][3] = stage[p][2];
      stage[p][2] = stage[p][1];
      stage[p][1].valid = pick[p].valid;
      stage[p][1].index = int'(pick[p].index);
      stage[p][1].thread = mthread[pick[p].index];
      stage[p][1].rob = mrob[pick[p].index];
      for (int s = 1; s <= 3; s++) begin
        if (stage[p][s].valid && killed_now(stage[p][s].thread, stage[p][s].rob))
          stage[p][s].valid = 1'b0;
      end
    end

    // store queue stand-in
    for (int t = 0; t < NumThreads; t++) begin
      for (int l = 0; l < LanesPerThread; l++) begin
        if (lane_alloc[t][l].valid && lane_alloc[t][l].tag.sq) begin
          sqs_valid[lane_alloc[t][l].tag.index] = 1'b1;
          sqs_keep[lane_alloc[t][l].tag.index]  = chance(50);
        end
      end
    end
    for (int j = 0; j < SqEntries; j++) begin
      if (sq_release[j]) begin
        sqs_busy[j]  = 1'b0;
        sqs_valid[j] = 1'b0;
        sqs_ready[j] = 1'b0;
      end
    end
  endfunction

  // Random traffic, then no dispatch, then a flush of everything and the drain limit.
  task automatic random_run(int cycles);
    int total;
    total = cycles + 200 + 1 + OperandDrainCycles + 40;
    for (int n = 0; n < total; n++) begin
      longint now;
      now = cycle;
      if (n < cycles) begin
        if (n % 4000 == 0) flush_percent = (n / 4000) % 3 == 1 ? 8 : 2;
      end else begin
        dispatch_on   = 1'b0;
        flush_percent = 0;
      end
      flush_all = n == cycles + 200;
      random_drive();
      tick();
      random_update(now);
    end
    check(lq_count[0] == 0 && lq_count[1] == 0, "queue empty after the final flush");
    check(tb_owed == '0, $sformatf("every allocation released (outstanding %h)", tb_owed));
  endtask

  // MAIN
  int unsigned random_cycles = 60000;

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($value$plusargs("cycles=%d", random_cycles));
    for (int i = 0; i < LqEntries; i++) tb_gen[i] = 1'b0;
    for (int j = 0; j < SqEntries; j++) begin
      sqs_busy[j] = 1'b0;
      sqs_valid[j] = 1'b0;
      sqs_ready[j] = 1'b0;
      sqs_keep[j] = 1'b0;
      sqs_thread[j] = 0;
      sqs_release_at[j] = -1;
      sqs_resolved_at[j] = -1;
    end
    for (int i = 0; i < LqEntries; i++) begin
      mhold[i]  = 1'b0;
      mpred_due[i] = 1'b0;
      mswait[i] = 1'b0;
      mseq[i]   = -1;
    end
    for (int p = 0; p < LoadPipes; p++) for (int s = 1; s <= 3; s++) stage[p][s].valid = 1'b0;
    next_rob = '{8'd0, 8'd200};
    config_in = '0;
    lq_older = '0;
    sq_valid = '0;
    sq_thread = '0;
    sq_addr_ready = '0;
    clear_inputs();
    model_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    check(lq_ready == '0 && lq_release == '0 && lq_count == '0, "idle after reset");

    test_capture();
    test_older_stores();
    test_wakes();
    test_flush();
    test_search_pairs();
    test_search_rules();
    test_storeset();
    test_snoop();
    test_head_hold();
    test_split();
    $display("directed: %0d passed, %0d failed", passed, failed);

    $display("random: %0d cycles", random_cycles);
    random_run(int'(random_cycles));

    // coverage of the rules: each must have been exercised
    for (int s = int'(MOperand); s <= int'(MDone); s++) begin
      mstate_e state;
      state = mstate_e'(s);
      $display("kill in %s: %0d", state.name(), cov_kill[s]);
      check(cov_kill[s] > 0, $sformatf("coverage: flush in %s", state.name()));
    end
    for (int r = int'(WaitTlb); r <= int'(WaitPartial); r++) begin
      wait_reason_e reason;
      reason = wait_reason_e'(r);
      $display("wake %s: at result %0d, later %0d", reason.name(), cov_wake_now[r],
               cov_wake_later[r]);
      // a forwarding wait never ends at its result, whose data arrival comes in wake_seen
      check((cov_wake_now[r] > 0 || reason == WaitFwdData) && cov_wake_later[r] > 0, $sformatf(
            "coverage: wake %s", reason.name()));
    end
    $display("wake_seen %0d, stale drops on held entries %0d, drops in the flush cycle %0d",
             cov_wake_seen, cov_held_drop, cov_flush_cycle_drop);
    $display("releases: commit %0d, flush %0d, drain %0d; lane stores %0d; blocked cycles %0d",
             cov_release_commit, cov_release_kill, cov_release_drain, cov_lane_store_older,
             cov_blocked);
    check(cov_wake_seen > 0 && cov_held_drop > 0 && cov_flush_cycle_drop > 0,
          "coverage: stale operands");
    check(cov_release_commit > 0 && cov_release_kill > 0 && cov_release_drain > 0,
          "coverage: every release path");
    check(cov_lane_store_older > 0 && cov_blocked > 0, "coverage: older stores");
    $display("store-set waits %0d, ended by address %0d, by release %0d", cov_ss_wait,
             cov_ss_resolved, cov_ss_released);
    $display(
        "violations %0d (several %0d), dropped in the search cycle %0d, in the request cycle %0d",
        cov_viol, cov_viol_several, cov_viol_dropped, cov_viol_presented_kill);
    $display("forwarded loads: from younger stores %0d, from older stores %0d", cov_fwd_younger,
             cov_fwd_older);
    check(cov_ss_wait > 0 && cov_ss_resolved > 0 && cov_ss_released > 0,
          "coverage: store-set wait");
    check(
        cov_viol > 0 && cov_viol_several > 0 && cov_viol_dropped > 0 && cov_viol_presented_kill > 0,
        "coverage: violation requests");
    check(cov_fwd_younger > 0 && cov_fwd_older > 0, "coverage: forwarding sources");
    $display(
        "snoop marks %0d (by a write %0d), exempt %0d, committed in the notice cycle %0d, killed %0d",
        cov_snoop_mark, cov_snoop_write, cov_snoop_exempt, cov_snoop_commit_now, cov_snoop_killed);
    $display("snoop requests %0d, skipped commits %0d, beat a violation %0d, lost to one %0d",
             cov_snoop_request, cov_snoop_commit_next, cov_snoop_wins, cov_viol_wins);
    $display("snoop cancels %0d", cov_snoop_cancel);
    $display("split loads: violations on the first half %0d, on the second %0d, by split stores %0d",
             cov_split_viol_low, cov_split_viol_high, cov_split_viol_store_high);
    $display("split loads: second half from a younger store %0d, snoops on the second line %0d",
             cov_split_fwd_high_younger, cov_split_snoop_high);
    check(cov_split_viol_low > 0 && cov_split_viol_high > 0 && cov_split_viol_store_high > 0
          && cov_split_fwd_high_younger > 0 && cov_split_snoop_high > 0, "coverage: split halves");
    check(cov_snoop_mark > 0 && cov_snoop_write > 0 && cov_snoop_exempt > 0
          && cov_snoop_commit_now > 0 && cov_snoop_killed > 0, "coverage: snoop marks");
    check(cov_snoop_request > 0 && cov_snoop_commit_next > 0 && cov_snoop_wins > 0
          && cov_viol_wins > 0 && cov_snoop_cancel > 0, "coverage: snoop requests");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_blsu_lq failed");
    $finish;
  end

endmodule
