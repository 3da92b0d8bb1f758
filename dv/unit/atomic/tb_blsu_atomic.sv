// Unit testbench of the atomics unit, with a cache, write port and miss table modelled around it.

module tb_blsu_atomic;
  import blsu_pkg::*;

  localparam int unsigned RandomOps = 3000;  // per thread and mode
  localparam int unsigned OpLimit = 400;  // cycles for one op before the run fails
  localparam int unsigned MaxPrints = 40;
  localparam int unsigned Lines = 4;

  // CLOCK AND RESET
  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // DUT PORTS
  config_t                                         config_i;
  thread_t                                         slot_thread_i;
  atomic_req_t    [NumThreads-1:0]                 request_i;
  logic           [NumThreads-1:0]                 flush_valid_i;
  rob_id_t        [NumThreads-1:0]                 flush_rob_id_i;
  logic           [NumThreads-1:0]                 rob_head_valid_i;
  rob_id_t        [NumThreads-1:0]                 rob_head_i;
  logic           [NumThreads-1:0][CommitLanes-1:0] commit_valid_i;
  alloc_tag_t     [NumThreads-1:0][CommitLanes-1:0] commit_tag_i;
  logic                                            pick_block_o;
  logic                                            cache_rd_valid_o;
  cache_rd_req_t                                   cache_rd_o;
  cache_rd_resp_t                                  cache_rd_resp_i;
  atomic_write_t                                   write_o;
  logic                                            write_grant_i;
  write_status_e                                   write_resp_i;
  atomic_window_t                                  window_o;
  mshr_req_t                                       mshr_req_o;
  mshr_resp_t                                      mshr_resp_i;
  logic                                            mshr_fill_i;
  logic                                            fill_valid_i;
  mshr_idx_t                                       fill_mshr_i;
  logic                                            inval_valid_i;
  line_addr_t                                      inval_line_i;
  logic           [NumThreads-1:0]                 write_done_i;
  line_addr_t                                      write_line_i;
  logic                                            inval_hold_o;
  logic           [NumThreads-1:0]                 claim_valid_o;
  line_addr_t     [NumThreads-1:0]                 claim_line_o;
  logic           [NumThreads-1:0]                 claim_paused_o;
  atomic_done_t                                    done_o;
  logic           [NumThreads-1:0]                 atomic_busy_o;

  blsu_atomic u_dut (
      .clk_i,
      .rst_ni,
      .config_i,
      .slot_thread_i,
      .request_i,
      .flush_valid_i,
      .flush_rob_id_i,
      .rob_head_valid_i,
      .rob_head_i,
      .commit_valid_i,
      .commit_tag_i,
      .arm_ok_i        ('1),
      .pick_block_o,
      .cache_rd_valid_o,
      .cache_rd_o,
      .cache_rd_resp_i,
      .write_o,
      .write_grant_i,
      .write_resp_i,
      .window_o,
      .mshr_req_o,
      .mshr_resp_i,
      .mshr_fill_i,
      .fill_valid_i,
      .fill_mshr_i,
      .inval_valid_i,
      .inval_line_i,
      .write_done_i,
      .write_line_i,
      .inval_hold_o,
      .claim_valid_o,
      .claim_line_o,
      .claim_paused_o,
      .done_o,
      .atomic_busy_o
  );

  // The miss table's flag for a grant whose entry is filled in the same cycle
  assign mshr_fill_i = mshr_resp_i.granted && fill_valid_i && (fill_mshr_i == mshr_resp_i.index);

  // RESULTS
  typedef enum int {
    SeenLr,
    SeenScPass,
    SeenScFail,
    SeenScFailInval,
    SeenScFailWrite,
    SeenScFailMode,
    SeenScPassFlush,
    SeenScPassTrap,
    SeenAmoWord,
    SeenAmoDouble,
    SeenSignExtend,
    SeenMissRetry,
    SeenBothOnFill,
    SeenBusyRetry,
    SeenWindowHeldWrite,
    SeenKillArmed,
    SeenBothWaiting,
    SeenFillInGrant,
    SeenRefusedWrite,
    SeenNoticeAfterLr,
    SeenLrScHeld,
    SeenNoticeBesideWindow,
    SeenLineTaken,
    SeenStrictOverlap,
    SeenClaimTaken,
    SeenClaimBound,
    SeenClaimPaused,
    SeenClaimWithdrawn,
    SeenClaimRefusedWrite,
    SeenClaimAtCompletion,
    SeenCount
  } seen_e;

  int unsigned passed;
  int unsigned failed;
  int unsigned seen[SeenCount];
  longint cycle;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxPrints) $display("[%0d] FAIL %s", cycle, what);
    end
  endfunction

  // REFERENCE
  function automatic longint unsigned ref_amo(amo_func_e func, bit word, longint unsigned old,
                                              longint unsigned operand);
    longint a;
    longint b;
    longint unsigned ua;
    longint unsigned ub;
    longint unsigned value;
    if (word) begin
      a  = longint'(int'(old[31:0]));
      b  = longint'(int'(operand[31:0]));
      ua = {32'd0, old[31:0]};
      ub = {32'd0, operand[31:0]};
    end else begin
      a  = longint'(old);
      b  = longint'(operand);
      ua = old;
      ub = operand;
    end
    case (func)
      AmoAdd:  value = longint'(a + b);
      AmoSwap: value = b;
      AmoXor:  value = a ^ b;
      AmoOr:   value = a | b;
      AmoAnd:  value = a & b;
      AmoMin:  value = (a < b) ? a : b;
      AmoMax:  value = (a > b) ? a : b;
      AmoMinu: value = (ua < ub) ? a : b;
      default: value = (ua > ub) ? a : b;
    endcase
    return word ? {32'd0, value[31:0]} : value;
  endfunction

  // MEMORY AND LINE STATE
  longint unsigned memory[longint unsigned];  // by word address
  bit writable[line_addr_t];
  line_addr_t mshr_line[MshrEntries];
  longint fill_due[MshrEntries];
  line_addr_t lines[Lines];

  function automatic longint unsigned read_word(word_addr_t word);
    if (!memory.exists(longint'(word))) memory[longint'(word)] = {$urandom, $urandom};
    return memory[longint'(word)];
  endfunction

  function automatic void write_bytes(word_addr_t word, byte_mask_t mask, xdata_t data);
    longint unsigned value;
    value = read_word(word);
    for (int b = 0; b < WordBytes; b++) begin
      if (mask[b]) value[8*b+:8] = data[8*b+:8];
    end
    memory[longint'(word)] = value;
  endfunction

  // OPS
  typedef struct {
    bit              valid;
    atomic_req_t     req;
    longint          present_cycle;
    bit              read_seen;
    longint          read_cycle;
    bit              done;
    longint          done_cycle;  // on done_o, a cycle ahead of complete_o
    longint          commit_cycle;
    bit              expect_pass;  // SC
    bit              flush_kept;  // a flush with an older op left kept the reservation
    bit              trap_kept;  // so did a flush with no older op left
    longint unsigned old_value;
    bit              old_known;
    int              fail_cause;  // SeenScFail... of the reservation clear
  } op_t;

  atomic_req_t script[NumThreads][$];
  op_t current[NumThreads];
  rob_id_t next_rob[NumThreads];
  sq_idx_t next_index[NumThreads];
  int ops_done[NumThreads];
  int ops_killed[NumThreads];
  longint gap_until[NumThreads];

  // knobs
  int p_busy;
  int p_grant;
  int p_inval;
  int p_external;
  int p_flush;
  int p_plain;
  int force_flush;  // directed flush kind, -1 random
  int p_mshr_refuse;
  int p_unwritable;
  bit random_ops;
  bit threads_on[NumThreads];
  bit strict_next;  // mode of the next cycle

  // RESERVATION MODEL
  bit model_reserved[NumThreads];
  line_addr_t model_line[NumThreads];
  int model_clear_cause[NumThreads];
  bit model_flush_kept[NumThreads];
  bit model_trap_kept[NumThreads];
  xdata_t last_sc_data[NumThreads];

  // ROB MODEL
  // Beside the atomic at its head a thread may hold one plain op ahead of the next atomic,
  // so a flush can leave an older op uncommitted as a replay does.
  bit plain_valid[NumThreads];
  rob_id_t plain_rob[NumThreads];
  longint plain_until[NumThreads];

  // ACCESS TRACKING
  longint pick_block_at[NumThreads];  // last held pick cycle of each thread
  longint slot;  // strict-mode slot, 0 in the first strict cycle
  bit seq_busy[NumThreads];  // the thread's sequencer has started an access
  bit start_due[NumThreads];  // strict mode: the sequencer must start in this cycle
  bit read_taken;  // the read's line was in the other thread's window
  bit answer_taken;
  longint grant_at[NumThreads];
  longint lr_read_cycle[NumThreads];
  longint lrsc_from[NumThreads];  // cycles in which a notice on the reserved line is held
  longint lrsc_to[NumThreads];
  longint last_notice_cycle;
  bit in_window[NumThreads];
  bit fill_hold[NumThreads];
  bit own_wait[NumThreads];
  mshr_idx_t own_index[NumThreads];
  bit read_pending;
  thread_t read_thread;
  bit read_hit;
  longint unsigned read_data;
  cache_status_e read_status;
  // the read of this cycle, answered in the next, where strict mode may have a read as well
  thread_t next_read_thread;
  longint unsigned next_read_data;
  cache_status_e next_read_status;
  bit answer_pending;
  thread_t answer_thread;
  bit answer_refused;
  bit own_asked[NumThreads];
  int force_line;  // directed notices and ring writes, -1 random
  bit external_pending;
  thread_t external_thread;
  line_addr_t external_line;

  // LINE CLAIM MODEL
  // Strict mode: from the cycle after the op's first read that is not made again for the
  // other thread, through its write answer done or the cycle in which its LR or failed SC is
  // on complete_o, for at most LineClaimCycles counted cycles, once per op. The count stops
  // while the op's granted ownership request waits for its fill, from that fill through the
  // retried read, and from an own busy answer through the next read.
  // A first read answered busy withdraws the claim.
  bit claim[NumThreads];
  longint claim_from[NumThreads];
  int claim_count[NumThreads];
  bit busy_retry[NumThreads];
  bit claimed[NumThreads];
  bit claim_start[NumThreads];
  bit claim_stop[NumThreads];
  longint claim_complete_at[NumThreads];  // LR or failed SC on complete_o

  function automatic atomic_req_t make_op(bit t, op_class_e op, amo_func_e func, mem_size_e size,
                                          int line_pick, int word_pick, bit upper,
                                          longint unsigned data);
    atomic_req_t req;
    req = '0;
    req.valid = 1'b1;
    req.op = op;
    req.amo_func = func;
    req.size = size;
    req.pa = {lines[line_pick], 3'(word_pick), (size == SizeWord && upper) ? 3'd4 : 3'd0};
    req.data = data;
    return req;
  endfunction

  function automatic atomic_req_t random_op(bit t);
    atomic_req_t req;
    int kind;
    amo_func_e funcs[9] = '{AmoAdd, AmoSwap, AmoXor, AmoOr, AmoAnd, AmoMin, AmoMax, AmoMinu,
                            AmoMaxu};
    kind = $urandom_range(99);
    req = make_op(t, kind < 30 ? OpLr : (kind < 60 ? OpSc : OpAmo), funcs[$urandom_range(8)],
                  $urandom_range(1) ? SizeWord : SizeDouble, $urandom_range(Lines - 1),
                  $urandom_range(1), $urandom_range(1), {$urandom, $urandom});
    return req;
  endfunction

  // CYCLE
  task automatic step();
    bit [NumThreads-1:0] busy_expected;
    longint unsigned expected_new;
    xdata_t lane_value;
    byte_mask_t expected_mask;
    bit write_now;
    bit external_now;
    bit refuse_write;
    bit committed_now;
    bit mode_switched;

    @(negedge clk_i);
    cycle++;

    // The new mode takes effect in this cycle and clears both reservations at its end
    mode_switched = config_i.strict != strict_next;
    config_i.strict = strict_next;
    slot = mode_switched ? 0 : slot + 1;

    // FIRST INPUTS: answers, fills, commits, flushes, requests
    flush_valid_i  = '0;
    commit_valid_i = '0;
    fill_valid_i   = 1'b0;
    inval_valid_i  = 1'b0;
    write_done_i   = '0;
    write_grant_i  = 1'b0;
    mshr_resp_i    = '0;
    slot_thread_i  = config_i.strict ? thread_t'(slot[0]) : thread_t'($urandom);

    for (int t = 0; t < NumThreads; t++) begin
      busy_expected[t] = current[t].valid && current[t].read_seen;
    end

    // ROB head before the cycle's commits
    for (int t = 0; t < NumThreads; t++) begin
      rob_head_valid_i[t] = current[t].valid || plain_valid[t];
      rob_head_i[t] = current[t].valid ? current[t].req.rob_id : plain_rob[t];
      if (!rob_head_valid_i[t]) rob_head_i[t] = rob_id_t'($urandom);
      if (plain_valid[t] && cycle >= plain_until[t]) plain_valid[t] = 1'b0;
    end

    cache_rd_resp_i = '0;
    if (read_pending) begin
      cache_rd_resp_i.status = read_status;
      cache_rd_resp_i.writable = read_status == CacheHit;
      cache_rd_resp_i.data = read_status == CacheHit ? read_data : xdata_t'({$urandom, $urandom});
    end

    refuse_write = answer_pending && answer_refused;
    write_resp_i = WriteDone;
    if (answer_pending) begin
      write_resp_i = refuse_write ? WriteNotWritable : WriteDone;
      if (!refuse_write) begin
        write_done_i[answer_thread] = 1'b1;
        write_line_i = current[answer_thread].req.pa[PaW-1:LineOffW];
      end else begin
        seen[SeenRefusedWrite]++;
      end
    end else if (external_pending) begin
      write_done_i[external_thread] = 1'b1;
      write_line_i = external_line;
    end

    for (int e = 0; e < MshrEntries; e++) begin
      if (!fill_valid_i && fill_due[e] >= 0 && fill_due[e] <= cycle) begin
        fill_valid_i = 1'b1;
        fill_mshr_i  = mshr_idx_t'(e);
        fill_due[e]  = -1;
      end
    end

    for (int t = 0; t < NumThreads; t++) begin
      // commit a done op after a short delay
      committed_now = 1'b0;
      if (current[t].valid && current[t].done && cycle >= current[t].commit_cycle) begin
        commit_valid_i[t][$urandom_range(CommitLanes - 1)] = 1'b1;
        commit_tag_i[t] = '0;
        for (int c = 0; c < CommitLanes; c++) begin
          commit_tag_i[t][c].sq = 1'b1;
          commit_tag_i[t][c].index = QueueIdxW'(current[t].req.index);
        end
        current[t].valid = 1'b0;
        committed_now = 1'b1;
        ops_done[t]++;
        gap_until[t] = cycle + $urandom_range(1, 4);
      end

      // A flush may kill the atomic until its read, or name a younger op, also in the cycle
      // of the atomic's commit as an interrupt taken after it does.
      if ((!atomic_busy_o[t] || committed_now) && $urandom_range(999) < p_flush) begin
        flush_valid_i[t] = 1'b1;
        if (current[t].valid && !current[t].done &&
            (force_flush == 0 || (force_flush < 0 && $urandom_range(1)))) begin
          flush_rob_id_i[t] = current[t].req.rob_id;
        end else begin
          flush_rob_id_i[t] = next_rob[t];
        end
      end

      // a plain op ahead of the next atomic
      if (!current[t].valid && !plain_valid[t] && threads_on[t] && !flush_valid_i[t] &&
          $urandom_range(99) < p_plain) begin
        plain_valid[t] = 1'b1;
        plain_rob[t] = next_rob[t];
        plain_until[t] = cycle + $urandom_range(1, 6);
        next_rob[t]++;
      end

      // present the next op
      if (!current[t].valid && !plain_valid[t] && threads_on[t] && cycle >= gap_until[t] &&
          !flush_valid_i[t]) begin
        atomic_req_t req;
        req.valid = 1'b0;
        if (script[t].size() != 0) begin
          req = script[t].pop_front();
        end else if (random_ops) begin
          req = random_op(t);
        end
        if (req.valid) begin
          req.index = next_index[t];
          req.rob_id = next_rob[t];
          // each thread keeps to its own half of the SQ indices
          next_index[t] = sq_idx_t'(t * (SqEntries / 2) + (int'(next_index[t]) + 1) % (SqEntries / 2));
          next_rob[t]++;
          current[t] = '{valid: 1'b1, req: req, present_cycle: cycle, read_seen: 1'b0,
                         read_cycle: -1, done: 1'b0, done_cycle: -1, commit_cycle: -1,
                         expect_pass: 1'b0, flush_kept: 1'b0, trap_kept: 1'b0, old_value: 0, old_known: 1'b0,
                         fail_cause: -1};
        end
      end
      request_i[t] = '0;
      if (current[t].valid && !current[t].done) request_i[t] = current[t].req;
    end

    #1;

    // SECOND INPUTS: write port and miss table answers
    external_now = 1'b0;
    // the ring's port grants an atomic in its own slot in strict mode
    if (write_o.valid && $urandom_range(99) < p_grant &&
        (!config_i.strict || slot_thread_i == write_o.thread)) begin
      write_grant_i = 1'b1;
    end else if ($urandom_range(99) < p_external) begin
      // a ring write of a thread with no atomic, held off a line in the other thread's window
      thread_t u;
      line_addr_t line;
      u = thread_t'($urandom);
      line = lines[$urandom_range(Lines - 1)];
      if (force_line >= 0) begin
        u = 1'b1;
        line = lines[force_line];
      end
      if (config_i.strict) u = slot_thread_i;
      if (current[u].valid) begin
        // its ring is empty while the atomic runs
      end else if (window_o.valid && window_o.thread != u && window_o.line == line) begin
        seen[SeenWindowHeldWrite]++;
      end else if (writable.exists(line) && writable[line]) begin
        external_now = 1'b1;
        external_thread = u;
        external_line = line;
      end
    end

    if (mshr_req_o.valid && $urandom_range(99) >= p_mshr_refuse) begin
      mshr_idx_t index;
      bit joined;
      joined = 1'b0;
      for (int e = 0; e < MshrEntries; e++) begin
        if (fill_due[e] >= 0 && mshr_line[e] == mshr_req_o.line) begin
          index = mshr_idx_t'(e);
          joined = 1'b1;
        end
      end
      if (!joined) begin
        index = mshr_idx_t'($urandom);
        while (fill_due[index] >= 0) index++;
      end
      mshr_resp_i.granted = 1'b1;
      mshr_resp_i.index = index;
      mshr_line[index] = mshr_req_o.line;
      check(mshr_req_o.kind == MissOwn, "ownership request");
      check(!config_i.strict || mshr_req_o.thread == slot_thread_i, "strict ownership slot");
      if (!fill_valid_i && $urandom_range(3) == 0) begin
        fill_valid_i = 1'b1;
        fill_mshr_i = index;
        fill_due[index] = -1;
        seen[SeenFillInGrant]++;
      end else if (!joined) begin
        fill_due[index] = cycle + $urandom_range(1, 12);
      end
    end

    #1;

    // THIRD INPUT: notices, only when the port is ready for the line
    inval_line_i = lines[force_line >= 0 ? force_line : $urandom_range(Lines - 1)];
    #1;
    if ($urandom_range(99) < p_inval) begin
      if (!inval_hold_o) begin
        inval_valid_i = 1'b1;
      end else if (!window_o.valid && !fill_hold[0] && !fill_hold[1]) begin
        seen[SeenLrScHeld]++;
      end
    end

    #1;

    // CHECKS OF THE CYCLE
    // A held pick starts an access. In strict mode it comes exactly in the cycle after the
    // thread's start slot of the frame, whenever the thread's sequencer is free and its op
    // may start, whatever the other thread does.
    for (int t = 0; t < NumThreads; t++) begin
      bit held_now;
      held_now = pick_block_o && cache_rd_o.thread == thread_t'(t);
      if (config_i.strict && !mode_switched) begin
        check(held_now == start_due[t], $sformatf("thread %0d held pick %0b expected %0b", t,
                                                  held_now, start_due[t]));
      end
      if (held_now) begin
        check(!cache_rd_valid_o, "held pick apart from a read");
        check(current[t].valid && !current[t].done, "held pick for a presented op");
        pick_block_at[t] = cycle;
        seq_busy[t] = 1'b1;
      end
    end
    if (config_i.strict && seq_busy[0] && seq_busy[1]) seen[SeenStrictOverlap]++;

    if (cache_rd_valid_o) begin
      thread_t t;
      int lead;
      t = cache_rd_o.thread;
      lead = config_i.strict ? 3 : 2;
      check(current[t].valid && !current[t].done, "read of a presented op");
      check(cache_rd_o.pa == current[t].req.pa, "read address");
      check(cache_rd_o.need_writable, "read needs writable");
      read_taken = 1'b0;
      if (!config_i.strict) begin
        check(!in_window[~t], "read while the other thread is in its window");
      end else if ((in_window[~t] || claim[~t]) && current[~t].req.pa[PaW-1:LineOffW] ==
                   current[t].req.pa[PaW-1:LineOffW]) begin
        read_taken = 1'b1;
        if (!in_window[~t]) seen[SeenClaimTaken]++;
      end
      if (config_i.strict && !read_taken && !claimed[t]) claim_start[t] = 1'b1;
      check(!own_wait[t], "read while waiting for ownership");
      check(!config_i.strict || slot % 8 == t, $sformatf("strict read in frame slot %0d", slot % 8));
      check(pick_block_at[t] == cycle - lead, $sformatf("pick block %0d cycles before the read",
                                                        lead));
      check(atomic_busy_o[t], "busy from the read");
      if (!current[t].read_seen && flush_valid_i[t]) begin
        check(0, "flush presented in the first read cycle");
      end
      current[t].read_seen = 1'b1;
      current[t].read_cycle = cycle;
      if (current[t].req.op == OpLr) lr_read_cycle[t] = cycle;
      if (lrsc_to[t] > cycle) lrsc_to[t] = cycle;
      busy_expected[t] = 1'b1;
      // a read made again for the other thread opens no window
      in_window[t] = !read_taken;
      next_read_thread = t;
      next_read_data = read_word(cache_rd_o.pa[PaW-1:WordOffW]);
      if ($urandom_range(99) < p_busy) begin
        next_read_status = CacheBusy;
        seen[SeenBusyRetry]++;
      end else begin
        next_read_status = (writable.exists(cache_rd_o.pa[PaW-1:LineOffW]) &&
                       writable[cache_rd_o.pa[PaW-1:LineOffW]]) ? CacheHit : CacheMiss;
      end
    end

    check(atomic_busy_o == busy_expected, $sformatf("atomic_busy %b expected %b", atomic_busy_o,
                                                    busy_expected));

    for (int t = 0; t < NumThreads; t++) begin
      check(claim_valid_o[t] == claim[t], $sformatf("thread %0d claim %b expected %b", t,
                                                    claim_valid_o[t], claim[t]));
      if (claim[t]) begin
        bit answer_busy;
        bit paused;
        check(claim_line_o[t] == current[t].req.pa[PaW-1:LineOffW], "claim names the op's line");
        answer_busy = read_pending && read_thread == thread_t'(t) && !answer_taken &&
            read_status == CacheBusy && !(current[t].req.op == OpSc && !(model_reserved[t] &&
            model_line[t] == current[t].req.pa[PaW-1:LineOffW]));
        paused = own_asked[t] || fill_hold[t] || busy_retry[t] || answer_busy;
        if (paused) seen[SeenClaimPaused]++;
        if (answer_busy && claim_from[t] == cycle) begin
          claim_stop[t] = 1'b1;
          claimed[t] = 1'b0;
          seen[SeenClaimWithdrawn]++;
        end else if (answer_busy) begin
          busy_retry[t] = 1'b1;
        end
        if (!paused && claim_count[t] == LineClaimCycles - 1) begin
          claim_stop[t] = 1'b1;
          seen[SeenClaimBound]++;
        end else if (!paused) begin
          claim_count[t]++;
        end
        if (claim_complete_at[t] == cycle) seen[SeenClaimAtCompletion]++;
      end
      if (claim_complete_at[t] == cycle) claim_stop[t] = 1'b1;
    end

    // strict mode shows the window of the thread that does not own the cycle
    for (int t = 0; t < NumThreads; t++) begin
      if (in_window[t] && (!config_i.strict || slot_thread_i != thread_t'(t))) begin
        check(window_o.valid && window_o.thread == thread_t'(t) &&
              window_o.line == current[t].req.pa[PaW-1:LineOffW], "window names the op");
      end
      if (in_window[t]) begin
        if (inval_line_i == current[t].req.pa[PaW-1:LineOffW]) begin
          check(inval_hold_o, "invalidations of the line held in the window");
        end
      end
      if (fill_hold[t] && inval_line_i == current[t].req.pa[PaW-1:LineOffW]) begin
        check(inval_hold_o, "invalidations of the line held after the fill");
      end
    end

    // no hold outside the window and the fill hold
    begin
      bit hold_expected;
      hold_expected = 1'b0;
      for (int t = 0; t < NumThreads; t++) begin
        if (fill_hold[t] && inval_line_i == current[t].req.pa[PaW-1:LineOffW]) begin
          hold_expected = 1'b1;
        end
        if (in_window[t] && inval_line_i == current[t].req.pa[PaW-1:LineOffW]) begin
          hold_expected = 1'b1;
        end
        if (model_reserved[t] && model_line[t] == inval_line_i && cycle >= lrsc_from[t] &&
            cycle <= lrsc_to[t]) begin
          hold_expected = 1'b1;
        end
      end
      for (int t = 0; t < NumThreads; t++) begin
        if (fill_valid_i && own_wait[t] && inval_line_i == current[t].req.pa[PaW-1:LineOffW] &&
            ((own_asked[t] && own_index[t] == fill_mshr_i) ||
             (mshr_resp_i.granted && mshr_req_o.thread == thread_t'(t) &&
              mshr_resp_i.index == fill_mshr_i))) begin
          hold_expected = 1'b1;
        end
      end
      if (config_i.strict) begin
        check(window_o.valid == in_window[~slot_thread_i],
              "window of the other thread exactly while its op is in it");
      end else begin
        check(window_o.valid == (in_window[0] || in_window[1]),
              "window exactly while an op is in it");
      end
      check(inval_hold_o == hold_expected, $sformatf("invalidation hold %b expected %b",
                                                     inval_hold_o, hold_expected));
    end

    // answer of last cycle's read
    if (read_pending) begin
      thread_t t;
      t = read_thread;
      if (current[t].req.op == OpSc) begin
        current[t].expect_pass = model_reserved[t] &&
            model_line[t] == current[t].req.pa[PaW-1:LineOffW];
        current[t].flush_kept = model_flush_kept[t];
        current[t].trap_kept = model_trap_kept[t];
      end
      if (current[t].req.op == OpSc && !current[t].expect_pass) begin
        current[t].fail_cause = model_clear_cause[t];
        model_reserved[t] = 1'b0;
        in_window[t] = 1'b0;
      end else if (answer_taken) begin
        // the other thread's window held the line, so the read is made again
        in_window[t] = 1'b0;
        seq_busy[t] = 1'b0;
        seen[SeenLineTaken]++;
      end else if (read_status == CacheHit) begin
        current[t].old_value = read_data;
        current[t].old_known = 1'b1;
        if (current[t].req.op == OpLr) begin
          model_reserved[t] = 1'b1;
          model_line[t] = current[t].req.pa[PaW-1:LineOffW];
          model_clear_cause[t] = SeenScFail;
          model_flush_kept[t] = 1'b0;
          model_trap_kept[t] = 1'b0;
          lrsc_from[t] = cycle + 1;
          lrsc_to[t] = cycle + LrScHoldCycles;
          in_window[t] = 1'b0;
        end else if (current[t].req.op == OpSc) begin
          model_reserved[t] = 1'b0;
        end
      end else begin
        in_window[t] = 1'b0;
        seq_busy[t] = 1'b0;
        if (read_status == CacheMiss) begin
          own_wait[t] = 1'b1;
          seen[SeenMissRetry]++;
        end
      end
    end

    // ownership requests and fills
    if (mshr_resp_i.granted) begin
      own_index[mshr_req_o.thread] = mshr_resp_i.index;
      own_asked[mshr_req_o.thread] = 1'b1;
      check(own_wait[mshr_req_o.thread], "ownership request of a waiting thread");
      check(mshr_req_o.line == current[mshr_req_o.thread].req.pa[PaW-1:LineOffW],
            "ownership line");
    end
    if (fill_valid_i) begin
      if (fill_valid_i && own_wait[0] && own_wait[1] && own_asked[0] && own_asked[1] && own_index[0] == own_index[1] && own_index[0] == fill_mshr_i) seen[SeenBothOnFill]++;
      for (int t = 0; t < NumThreads; t++) begin
        if (own_wait[t] && own_asked[t] && own_index[t] == fill_mshr_i) begin
          own_wait[t] = 1'b0;
          own_asked[t] = 1'b0;
          fill_hold[t] = 1'b1;
          if (inval_line_i == current[t].req.pa[PaW-1:LineOffW]) begin
            check(inval_hold_o, "invalidations of the line held in the fill cycle");
          end
        end
      end
      writable[mshr_line[fill_mshr_i]] = 1'b1;
    end
    if (own_wait[0] && own_wait[1]) seen[SeenBothWaiting]++;

    // the CSB takes no atomic write in the cycle of an atomic write answer
    check(!(write_o.valid && answer_pending), "write offered in the cycle of a write answer");

    // write
    write_now = write_grant_i;
    if (write_now) begin
      thread_t t;
      bit word;
      t = write_o.thread;
      word = current[t].req.size == SizeWord;
      check(in_window[t] && current[t].old_known, "write inside the window");
      grant_at[t] = cycle;
      check(!config_i.strict || slot % 8 == (t == 0 ? 4 : 7),
            $sformatf("strict write in frame slot %0d", slot % 8));
      check(write_o.word == current[t].req.pa[PaW-1:WordOffW], "write word");
      expected_mask = word ? (current[t].req.pa[2] ? 8'hf0 : 8'h0f) : 8'hff;
      check(write_o.mask == expected_mask, "write mask");
      if (current[t].req.op == OpSc) begin
        check(current[t].expect_pass, "failed SC writes nothing");
        expected_new = word ? {32'd0, current[t].req.data[31:0]} : current[t].req.data;
      end else begin
        longint unsigned old;
        old = (word && current[t].req.pa[2]) ? current[t].old_value >> 32 : current[t].old_value;
        expected_new = ref_amo(current[t].req.amo_func, word, old, current[t].req.data);
      end
      lane_value = (word && current[t].req.pa[2]) ? expected_new << 32 : expected_new;
      for (int b = 0; b < WordBytes; b++) begin
        if (expected_mask[b]) begin
          check(write_o.data[8*b+:8] == lane_value[8*b+:8], $sformatf("write data byte %0d", b));
        end
      end
      // the memory is checked unchanged since the read
      check(read_word(write_o.word) == current[t].old_value, "line unchanged in the window");
      answer_refused = $urandom_range(99) < p_unwritable;
      if (!answer_refused) write_bytes(write_o.word, write_o.mask, write_o.data);
      in_window[t] = 1'b0;
    end
    if (external_now) begin
      write_bytes({external_line, 3'($urandom)}, byte_mask_t'($urandom), {$urandom, $urandom});
    end

    // completion
    if (done_o.valid) begin
      thread_t t;
      bit found;
      longint unsigned expected_result;
      longint complete_cycle;
      bit word;
      found = 1'b0;
      for (int u = 0; u < NumThreads; u++) begin
        if (current[u].valid && !current[u].done && current[u].req.index == done_o.index &&
            current[u].read_seen) begin
          t = thread_t'(u);
          found = 1'b1;
        end
      end
      check(found, "completion of an op in flight");
      if (found) begin
        word = current[t].req.size == SizeWord;
        if (current[t].req.op == OpSc) begin
          expected_result = current[t].expect_pass ? 0 : 1;
          if (current[t].expect_pass) begin
            seen[SeenScPass]++;
            if (current[t].flush_kept) seen[SeenScPassFlush]++;
            if (current[t].trap_kept) seen[SeenScPassTrap]++;
          end
          else begin
            seen[SeenScFail]++;
            if (current[t].fail_cause >= 0) seen[current[t].fail_cause]++;
          end
        end else begin
          longint unsigned old;
          old = (word && current[t].req.pa[2]) ? current[t].old_value >> 32 :
              current[t].old_value;
          expected_result = word ? longint'(int'(old[31:0])) : old;
          if (word && old[31]) seen[SeenSignExtend]++;
          if (current[t].req.op == OpLr) seen[SeenLr]++;
          else if (word) seen[SeenAmoWord]++;
          else seen[SeenAmoDouble]++;
          check(current[t].old_known, "result after a hit");
        end
        if (current[t].req.op == OpSc) last_sc_data[t] = done_o.data;
        check(done_o.data == expected_result, $sformatf("thread %0d %0s result %h expected %h", t,
                                                        current[t].req.op.name(), done_o.data,
                                                        expected_result));
        check(!in_window[t], "completion after the write");
        // The SQ registers done_o, so the op is on complete_o in the next cycle and in strict
        // mode in a slot of its own thread: 4 or 5 for an LR or failed SC, 6 or 1 after a write.
        complete_cycle = cycle + 1;
        if (current[t].req.op == OpLr || (current[t].req.op == OpSc && !current[t].expect_pass)) begin
          check(complete_cycle == current[t].read_cycle + (config_i.strict ? 4 : 3),
                $sformatf("LR or failed SC on complete_o %0d cycles after the read, expected %0d",
                          complete_cycle - current[t].read_cycle, config_i.strict ? 4 : 3));
          check(!config_i.strict || (slot + 1) % 8 == 4 + t,
                $sformatf("thread %0d LR or failed SC on complete_o in frame slot %0d", t,
                          (slot + 1) % 8));
          claim_complete_at[t] = complete_cycle;
        end else begin
          check(complete_cycle == grant_at[t] + 2,
                $sformatf("on complete_o %0d cycles after the write grant, expected 2",
                          complete_cycle - grant_at[t]));
          check(!config_i.strict || (slot + 1) % 8 == (t == 0 ? 6 : 1),
                $sformatf("thread %0d AMO or SC on complete_o in frame slot %0d", t,
                          (slot + 1) % 8));
        end
        seq_busy[t] = 1'b0;
        claimed[t] = 1'b0;
        current[t].done = 1'b1;
        current[t].done_cycle = cycle;
        // the ROB commits after the completion cycle
        current[t].commit_cycle = complete_cycle + 1 + $urandom_range(0, 4);
      end
    end

    if (answer_pending && !refuse_write) claim_stop[answer_thread] = 1'b1;
    if (answer_pending && refuse_write && claim[answer_thread]) seen[SeenClaimRefusedWrite]++;

    // a refused write sends the op back to ownership
    if (answer_pending && refuse_write) begin
      own_wait[answer_thread] = 1'b1;
      seq_busy[answer_thread] = 1'b0;
      writable[current[answer_thread].req.pa[PaW-1:LineOffW]] = 1'b0;
    end

    // RESERVATION EVENTS OF THE CYCLE
    for (int t = 0; t < NumThreads; t++) begin
      if (mode_switched && model_reserved[t]) begin
        model_clear_cause[t] = SeenScFailMode;
        model_reserved[t] = 1'b0;
      end
      if (flush_valid_i[t]) begin
        bit older_left;
        if (current[t].valid && !current[t].read_seen &&
            !rob_older(current[t].req.rob_id, flush_rob_id_i[t])) begin
          current[t].valid = 1'b0;
          ops_killed[t]++;
          if (seq_busy[t]) seen[SeenKillArmed]++;
          seq_busy[t] = 1'b0;
        end
        // no flush clears the reservation, whether or not an older op is left
        older_left = current[t].valid || plain_valid[t];
        if (model_reserved[t] && older_left) model_flush_kept[t] = 1'b1;
        if (model_reserved[t] && !older_left) model_trap_kept[t] = 1'b1;
      end

      if (inval_valid_i && lr_read_cycle[t] == cycle - 2) seen[SeenNoticeAfterLr]++;
      if (inval_valid_i && in_window[t]) seen[SeenNoticeBesideWindow]++;
      if (inval_valid_i && model_reserved[t] && model_line[t] == inval_line_i) begin
        model_reserved[t] = 1'b0;
        model_clear_cause[t] = SeenScFailInval;
      end
      for (int u = 0; u < NumThreads; u++) begin
        if (u != t && write_done_i[u] && model_reserved[t] && model_line[t] == write_line_i) begin
          model_reserved[t] = 1'b0;
          model_clear_cause[t] = SeenScFailWrite;
        end
      end
    end
    if (inval_valid_i) begin
      writable[inval_line_i] = 1'b0;
      last_notice_cycle = cycle;
    end

    // hang check
    for (int t = 0; t < NumThreads; t++) begin
      if (current[t].valid && !current[t].done && cycle - current[t].present_cycle > OpLimit) begin
        check(0, $sformatf("thread %0d op not done after %0d cycles", t, OpLimit));
        current[t].present_cycle = cycle;
      end
    end

    // the fill hold lasts through the retried read
    if (cache_rd_valid_o) fill_hold[cache_rd_o.thread] = 1'b0;
    if (cache_rd_valid_o) busy_retry[cache_rd_o.thread] = 1'b0;
    read_pending = cache_rd_valid_o;
    read_thread = next_read_thread;
    read_data = next_read_data;
    read_status = next_read_status;
    answer_taken = cache_rd_valid_o && read_taken;
    for (int t = 0; t < NumThreads; t++) begin
      start_due[t] = config_i.strict && slot % 8 == 4 + t && current[t].valid &&
          !current[t].done && !seq_busy[t] && !own_wait[t];
    end
    answer_pending = write_grant_i;
    answer_thread = write_o.thread;
    external_pending = external_now;
    for (int t = 0; t < NumThreads; t++) begin
      if (claim_stop[t]) claim[t] = 1'b0;
      if (claim_start[t]) begin
        claim[t] = 1'b1;
        claimed[t] = 1'b1;
        claim_from[t] = cycle + 1;
        claim_count[t] = 0;
      end
      claim_start[t] = 1'b0;
      claim_stop[t] = 1'b0;
    end
  endtask

  // PHASES
  task automatic knobs_quiet();
    p_busy = 0;
    p_grant = 100;
    p_inval = 0;
    p_external = 0;
    p_flush = 0;
    p_plain = 0;
    force_flush = -1;
    p_mshr_refuse = 0;
    p_unwritable = 0;
    force_line = -1;
    random_ops = 1'b0;
  endtask

  task automatic knobs_random();
    p_busy = 5;
    p_grant = 60;
    p_inval = 4;
    p_external = 10;
    p_flush = 6;
    p_plain = 20;
    force_flush = -1;
    p_mshr_refuse = 20;
    p_unwritable = 4;
    force_line = -1;
    random_ops = 1'b1;
  endtask

  task automatic drain(int limit);
    int waited;
    waited = 0;
    while ((current[0].valid || current[1].valid || script[0].size() != 0 ||
            script[1].size() != 0) && waited < limit) begin
      step();
      waited++;
    end
    check(waited < limit, "script drained");
  endtask

  task automatic run_ops(int count);
    int start_0;
    int start_1;
    start_0 = ops_done[0] + ops_killed[0];
    start_1 = ops_done[1] + ops_killed[1];
    while ((ops_done[0] + ops_killed[0] - start_0 < count ||
            ops_done[1] + ops_killed[1] - start_1 < count) && failed < MaxPrints) begin
      step();
    end
  endtask

  // DIRECTED CASES
  amo_func_e all_funcs[9] = '{AmoAdd, AmoSwap, AmoXor, AmoOr, AmoAnd, AmoMin, AmoMax, AmoMinu,
                              AmoMaxu};

  task automatic case_each_op();
    knobs_quiet();
    foreach (lines[l]) writable[lines[l]] = 1'b1;
    memory[longint'({lines[0], 3'd0})] = 64'hffff_fff0_8000_0001;
    memory[longint'({lines[0], 3'd1})] = 64'h7fff_ffff_ffff_fffe;
    for (int f = 0; f < 9; f++) begin
      for (int s = 0; s < 3; s++) begin
        script[0].push_back(make_op(1'b0, OpAmo, all_funcs[f], s == 2 ? SizeDouble : SizeWord, 0,
                                    f % 2, s == 1, 64'h8000_0000_ffff_fff3 ^ 64'(f)));
      end
    end
    script[0].push_back(make_op(1'b0, OpLr, AmoAdd, SizeWord, 0, 0, 1'b1, 0));
    script[0].push_back(make_op(1'b0, OpLr, AmoAdd, SizeDouble, 0, 1, 1'b0, 0));
    script[0].push_back(make_op(1'b0, OpSc, AmoAdd, SizeDouble, 0, 1, 1'b0, 64'h1234));
    script[0].push_back(make_op(1'b0, OpSc, AmoAdd, SizeWord, 0, 1, 1'b0, 64'h5678));
    threads_on[0] = 1'b1;
    drain(4000);
    threads_on[0] = 1'b0;
  endtask

  // LR, then a clearing event or a flush, then SC, on thread 0 while thread 1 writes or notices
  // arrive
  task automatic case_reservation();
    xdata_t sc_expected[9] = '{0, 0, 1, 0, 0, 0, 0, 1, 0};
    int notices_before;
    knobs_quiet();
    foreach (lines[l]) writable[lines[l]] = 1'b1;
    threads_on[0] = 1'b1;
    for (int k = 0; k < 9; k++) begin
      notices_before = seen[SeenNoticeAfterLr];
      if (k == 6) begin
        // notices on another line in every ready cycle, so one lands right after the LR's window
        force_line = 2;
        p_inval = 100;
      end
      script[0].push_back(make_op(1'b0, OpLr, AmoAdd, SizeWord, 1, 0, 1'b0, 0));
      if (k == 8) begin
        // notices on the line from the LR's completion, and the SC right behind it
        while (!current[0].valid || !current[0].done) step();
        force_line = 1;
        p_inval = 100;
        script[0].push_back(make_op(1'b0, OpSc, AmoAdd, SizeWord, 1, 0, 1'b0, 64'(k)));
        drain(200);
        p_inval = 0;
        force_line = -1;
        check(last_sc_data[0] == 0, "SC within the hold succeeds under notices");
      end
      if (k == 5) begin
        // interrupt in the LR's commit cycle
        while (!current[0].valid || !current[0].done) step();
        p_flush = 1000;
        force_flush = 1;
        while (current[0].valid) step();
        p_flush = 0;
        force_flush = -1;
      end
      drain(200);
      case (k)
        0, 5, 8: ;
        1: begin
          // a notice on the line waits for the SC
          force_line = 1;
          p_inval = 100;
          repeat (2) step();
          p_inval = 0;
          force_line = -1;
        end
        2: begin
          force_line = 1;
          p_external = 100;
          repeat (8) step();
          p_external = 0;
          force_line = -1;
        end
        3: begin
          // trap at the head with nothing older
          p_flush = 1000;
          step();
          p_flush = 0;
        end
        4: begin
          // replay of a younger op while an older one is left
          plain_valid[0] = 1'b1;
          plain_rob[0] = next_rob[0];
          plain_until[0] = cycle + 4;
          next_rob[0]++;
          p_flush = 1000;
          force_flush = 1;
          step();
          p_flush = 0;
          force_flush = -1;
        end
        6: begin
          p_inval = 0;
          force_line = -1;
          check(seen[SeenNoticeAfterLr] > notices_before,
                "notice in the cycle after the LR's window");
        end
        default: begin
          // no SC: the first notice gets in right after the hold
          longint set_cycle;
          set_cycle = lrsc_from[0] - 1;
          force_line = 1;
          p_inval = 100;
          last_notice_cycle = -1;
          while (last_notice_cycle < 0 && cycle < set_cycle + 100) step();
          p_inval = 0;
          force_line = -1;
          check(last_notice_cycle == set_cycle + LrScHoldCycles + 1,
                $sformatf("notice after the LR/SC hold in cycle %0d, the LR set in %0d",
                          last_notice_cycle, set_cycle));
        end
      endcase
      foreach (lines[l]) writable[lines[l]] = 1'b1;
      if (k != 8) script[0].push_back(make_op(1'b0, OpSc, AmoAdd, SizeWord, 1, 0, 1'b0, 64'(k)));
      drain(200);
      check(last_sc_data[0] == sc_expected[k], $sformatf("directed SC %0d result %0d expected %0d",
                                                          k, last_sc_data[0], sc_expected[k]));
    end
    threads_on[0] = 1'b0;
  endtask

  // Both threads hammer one word with AMOADD, every line starting unwritable
  task automatic case_serial();
    longint unsigned start_value;
    knobs_quiet();
    p_grant = 50;
    foreach (lines[l]) writable[lines[l]] = 1'b0;
    start_value = read_word({lines[2], 3'd3});
    for (int k = 0; k < 20; k++) begin
      script[0].push_back(make_op(1'b0, OpAmo, AmoAdd, SizeDouble, 2, 3, 1'b0, 64'd1));
      script[1].push_back(make_op(1'b1, OpAmo, AmoAdd, SizeDouble, 2, 3, 1'b0, 64'd100));
    end
    threads_on[0] = 1'b1;
    threads_on[1] = 1'b1;
    drain(8000);
    check(read_word({lines[2], 3'd3}) == start_value + 64'd2020, "serialized sum");
    threads_on[0] = 1'b0;
    threads_on[1] = 1'b0;
  endtask

  task automatic final_checks();
    $display("cases seen:");
    for (int k = 0; k < SeenCount; k++) begin
      seen_e kind;
      kind = seen_e'(k);
      $display("  %-22s %0d", kind.name(), seen[k]);
      check(seen[k] >= 1, $sformatf("no case of %s", kind.name()));
    end
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    for (int l = 0; l < Lines; l++) lines[l] = line_addr_t'({$urandom, $urandom} + 64'(l));
    for (int e = 0; e < MshrEntries; e++) fill_due[e] = -1;
    for (int t = 0; t < NumThreads; t++) begin
      next_rob[t] = rob_id_t'($urandom);
      next_index[t] = sq_idx_t'(t * 24);
      current[t].valid = 1'b0;
      plain_valid[t] = 1'b0;
      lr_read_cycle[t] = -1;
      pick_block_at[t] = -1;
      grant_at[t] = -1;
      seq_busy[t] = 1'b0;
      start_due[t] = 1'b0;
      lrsc_from[t] = -1;
      lrsc_to[t] = -1;
      threads_on[t] = 1'b0;
      claim[t] = 1'b0;
      claimed[t] = 1'b0;
      claim_start[t] = 1'b0;
      claim_stop[t] = 1'b0;
      claim_complete_at[t] = -1;
      claim_from[t] = -1;
      claim_count[t] = 0;
      busy_retry[t] = 1'b0;
      gap_until[t] = 0;
    end
    config_i = '0;
    strict_next = 1'b0;
    request_i = '0;
    flush_valid_i = '0;
    flush_rob_id_i = '0;
    rob_head_valid_i = '0;
    rob_head_i = '0;
    commit_valid_i = '0;
    commit_tag_i = '0;
    cache_rd_resp_i = '0;
    write_grant_i = 1'b0;
    write_resp_i = WriteDone;
    mshr_resp_i = '0;
    fill_valid_i = 1'b0;
    fill_mshr_i = '0;
    inval_valid_i = 1'b0;
    inval_line_i = '0;
    write_done_i = '0;
    write_line_i = '0;
    slot_thread_i = '0;
    knobs_quiet();
    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;

    case_each_op();
    case_reservation();
    case_serial();

    knobs_random();
    threads_on[0] = 1'b1;
    threads_on[1] = 1'b1;
    run_ops(RandomOps);
    threads_on[0] = 1'b0;
    threads_on[1] = 1'b0;
    drain(4000);

    // strict mode from an idle unit
    // an LR reservation does not outlive the mode switch
    knobs_quiet();
    foreach (lines[l]) writable[lines[l]] = 1'b1;
    threads_on[0] = 1'b1;
    script[0].push_back(make_op(1'b0, OpLr, AmoAdd, SizeWord, 1, 0, 1'b0, 0));
    drain(400);
    repeat (4) step();
    check(model_reserved[0], "LR reserved before the mode switch");
    // the reserved line sits on the notice port, so the hold is checked in the switch cycle
    // (held) and the next (released)
    force_line = 1;
    strict_next = 1'b1;
    repeat (2) step();
    force_line = -1;
    last_sc_data[0] = '1;
    script[0].push_back(make_op(1'b0, OpSc, AmoAdd, SizeWord, 1, 0, 1'b0, 64'h77));
    drain(400);
    threads_on[0] = 1'b0;
    check(last_sc_data[0] == 1, "SC after a mode switch fails");
    case_serial();
    knobs_random();
    threads_on[0] = 1'b1;
    threads_on[1] = 1'b1;
    run_ops(RandomOps);
    threads_on[0] = 1'b0;
    threads_on[1] = 1'b0;
    drain(4000);
    repeat (8) step();

    final_checks();
    $display("seed %0d, %0d cycles, ops done %0d and %0d, killed %0d and %0d", seed, cycle,
             ops_done[0], ops_done[1], ops_killed[0], ops_killed[1]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "atomics testbench failed");
    $finish;
  end

endmodule
