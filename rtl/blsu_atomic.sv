// Atomics unit: AMO, LR and SC of both threads, one access at a time, and the reservations.
module blsu_atomic
  import blsu_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  config_t                                             config_i,
    input  thread_t                                             slot_thread_i,
    input  atomic_req_t    [NumThreads-1:0]                     request_i,
    input  logic           [NumThreads-1:0]                     flush_valid_i,
    input  rob_id_t        [NumThreads-1:0]                     flush_rob_id_i,
    input  logic           [NumThreads-1:0]                     rob_head_valid_i,
    input  rob_id_t        [NumThreads-1:0]                     rob_head_i,
    input  logic           [NumThreads-1:0][   CommitLanes-1:0] commit_valid_i,
    input  alloc_tag_t     [NumThreads-1:0][   CommitLanes-1:0] commit_tag_i,
    input  logic           [NumThreads-1:0]                     arm_ok_i,  // fair-share gate of a new start
    output logic                                                pick_block_o,
    output logic                                                cache_rd_valid_o,
    output cache_rd_req_t                                       cache_rd_o,
    input  cache_rd_resp_t                                      cache_rd_resp_i,
    output atomic_write_t                                       write_o,
    input  logic                                                write_grant_i,
    input  write_status_e                                       write_resp_i,
    output atomic_window_t                                      window_o,
    output mshr_req_t                                           mshr_req_o,
    input  mshr_resp_t                                          mshr_resp_i,
    input  logic                                                mshr_fill_i,  // granted entry filled now
    input  logic                                                fill_valid_i,
    input  mshr_idx_t                                           fill_mshr_i,
    input  logic                                                inval_valid_i,  // accepted
    input  line_addr_t                                          inval_line_i,
    input  logic           [NumThreads-1:0]                     write_done_i,
    input  line_addr_t                                          write_line_i,
    output logic                                                inval_hold_o,
    output atomic_done_t                                        done_o,
    output logic           [NumThreads-1:0]                     atomic_busy_o
);

  `include "blsu_assert.svh"

  // Cycles from the pick block to the cache read, one more in strict mode for the hold stage
  localparam int unsigned LeadShared = 1;
  localparam int unsigned LeadStrict = 2;
  localparam int unsigned LeadW = 2;
  localparam int unsigned LrScCountW = $clog2(LrScHoldCycles);

  typedef enum logic [2:0] {
    StepIdle        = 3'd0,
    StepArm         = 3'd1,  // load picks held in the first cycle
    StepRead        = 3'd2,
    StepAnswer      = 3'd3,
    StepAlu         = 3'd4,
    StepWrite       = 3'd5,  // waiting for the write port
    StepWriteAnswer = 3'd6
  } step_e;

  typedef enum logic [1:0] {
    OwnNone     = 2'd0,
    OwnNeed     = 2'd1,  // asking the miss table
    OwnWaitFill = 2'd2
  } own_state_e;

  // ACCESS IN FLIGHT
  step_e                         step_q;
  step_e                         step_d;
  logic                          arm_first_q;
  logic        [     LeadW-1:0] lead_q;
  logic        [     LeadW-1:0] lead_d;
  thread_t                       thread_q;
  atomic_req_t                   op_q;
  logic                          sc_fail_q;
  xdata_t                        old_q;  // memory word as read
  xdata_t                        result_q;  // value for the completion port
  xdata_t                        new_q;  // value to write, not shifted
  thread_t                       last_thread_q;

  // PER-THREAD STATE
  own_state_e  [NumThreads-1:0]                own_q;
  own_state_e  [NumThreads-1:0]                own_d;
  mshr_idx_t   [NumThreads-1:0]                mshr_q;
  line_addr_t  [NumThreads-1:0]                own_line_q;
  logic        [NumThreads-1:0]                fill_hold_q;
  logic        [NumThreads-1:0]                fill_hold_d;
  logic        [NumThreads-1:0]                busy_q;
  logic        [NumThreads-1:0]                busy_d;
  sq_idx_t     [NumThreads-1:0]                busy_index_q;
  rob_id_t     [NumThreads-1:0]                busy_rob_id_q;
  logic        [NumThreads-1:0]                reserved_q;
  logic        [NumThreads-1:0]                reserved_d;
  line_addr_t  [NumThreads-1:0]                reserved_line_q;
  logic        [NumThreads-1:0]                lrsc_hold_q;
  logic        [NumThreads-1:0]                lrsc_hold_d;
  logic        [NumThreads-1:0][LrScCountW-1:0] lrsc_count_q;
  logic        [NumThreads-1:0][LrScCountW-1:0] lrsc_count_d;
  logic        [NumThreads-1:0]                lrsc_start;
  logic        [NumThreads-1:0]                lrsc_notice_held;
  logic        [NumThreads-1:0]                flush_seen_q;
  rob_id_t     [NumThreads-1:0]                flush_seen_rob_id_q;

  logic unused_config;
  assign unused_config = ^{config_i.mode_pending,
                           config_i.mshr_quota_0,
                           config_i.mshr_quota_1,
                           config_i.replay_cap_0,
                           config_i.replay_cap_1,
                           config_i.predictor_enable,
                           config_i.predictor_clear,
                           config_i.predictor_interval,
                           cache_rd_resp_i.writable,
                           op_q.valid};

  // ALU
  function automatic xdata_t amo_alu(amo_func_e func, mem_size_e size, xdata_t old_value,
                                     xdata_t operand);
    logic [XlenW-1:0] a;
    logic [XlenW-1:0] b;
    logic             less_signed;
    logic             less_unsigned;
    xdata_t           value;
    if (size == SizeWord) begin
      a = {{32{old_value[31]}}, old_value[31:0]};
      b = {{32{operand[31]}}, operand[31:0]};
    end else begin
      a = old_value;
      b = operand;
    end
    less_signed   = $signed(a) < $signed(b);
    less_unsigned = (size == SizeWord) ? (a[31:0] < b[31:0]) : (a < b);
    case (func)
      AmoAdd:  value = a + b;
      AmoSwap: value = b;
      AmoXor:  value = a ^ b;
      AmoOr:   value = a | b;
      AmoAnd:  value = a & b;
      AmoMin:  value = less_signed ? a : b;
      AmoMax:  value = less_signed ? b : a;
      AmoMinu: value = less_unsigned ? a : b;
      AmoMaxu: value = less_unsigned ? b : a;
      default: value = b;
    endcase
    return value;
  endfunction

  // Memory word of the op, word results sign-extended
  function automatic xdata_t extend_old(mem_size_e size, logic upper_half, xdata_t word);
    logic [31:0] half;
    half = upper_half ? word[63:32] : word[31:0];
    return (size == SizeWord) ? {{32{half[31]}}, half} : word;
  endfunction

  // KILL BEFORE THE FIRST ACCESS
  // The ROB may flush the op until atomic_busy_o rises with its read.
  logic op_killed;

  assign op_killed = flush_valid_i[thread_q] && rob_killed(op_q.rob_id, flush_rob_id_i[thread_q]);

  // START
  // One thread at a time. Shared mode alternates, strict mode starts a thread two cycles ahead
  // of a slot it owns, so that its read falls in its own slot. A thread may start with the fill
  // it waits on, which brings its retried read within the 4 cycles of the fill hold. Of the
  // starts in an LR/SC hold only the SC skips the fair-share gate, because an LR spin loop
  // sets a new hold with every LR and would otherwise never be gated.
  logic [NumThreads-1:0] eligible;
  logic [NumThreads-1:0] lrsc_sc;  // SC that ends the thread's LR/SC hold
  logic [NumThreads-1:0] hold_start;
  logic [NumThreads-1:0] start;
  thread_t               start_thread;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      lrsc_sc[t] = lrsc_hold_q[t] && (request_i[t].op == OpSc);
      eligible[t] = request_i[t].valid && ((own_q[t] == OwnNone) || hold_start[t])
          && (arm_ok_i[t] || hold_start[t] || fill_hold_q[t] || lrsc_sc[t])
          && !(flush_valid_i[t] && rob_killed(request_i[t].rob_id, flush_rob_id_i[t]))
          && (!config_i.strict || (slot_thread_i == thread_t'(t)));
    end
    start = '0;
    if (step_q == StepIdle) begin
      start = thread_grant(config_i.strict, slot_thread_i, eligible, last_thread_q);
    end
    start_thread = thread_t'(start[1]);
  end

  // ANSWER
  line_addr_t    op_line;
  logic          reservation_match;
  logic          answer_hit;
  logic          answer_miss;
  logic          answer_sc_fail;
  logic          write_done;
  logic          write_refused;

  assign op_line = op_q.pa[PaW-1:LineOffW];
  assign reservation_match = reserved_q[thread_q] && (reserved_line_q[thread_q] == op_line);

  // A failed SC needs no line. The clears of the read cycle are already in the reservation,
  // and the window keeps every later one away.
  assign answer_sc_fail = (step_q == StepAnswer) && (op_q.op == OpSc) && !reservation_match;
  assign answer_hit = (step_q == StepAnswer) && !answer_sc_fail
      && (cache_rd_resp_i.status == CacheHit);
  assign answer_miss = (step_q == StepAnswer) && !answer_sc_fail
      && (cache_rd_resp_i.status == CacheMiss);
  assign write_done = (step_q == StepWriteAnswer) && (write_resp_i == WriteDone);
  assign write_refused = (step_q == StepWriteAnswer) && (write_resp_i == WriteNotWritable);

  // STEPS
  always_comb begin
    step_d = step_q;
    lead_d = lead_q;
    case (step_q)
      StepIdle: begin
        if (|start) begin
          step_d = StepArm;
          lead_d = config_i.strict ? LeadW'(LeadStrict) : LeadW'(LeadShared);
        end
      end
      StepArm: begin
        if (op_killed) begin
          step_d = StepIdle;
        end else if (lead_q == '0) begin
          step_d = StepRead;
        end else begin
          lead_d = lead_q - LeadW'(1);
        end
      end
      StepRead: step_d = StepAnswer;
      StepAnswer: begin
        if (answer_sc_fail || answer_hit) begin
          step_d = StepAlu;
        end else begin
          // miss or busy bank: the read is made again
          step_d = StepIdle;
        end
      end
      StepAlu: step_d = (op_q.op == OpLr || sc_fail_q) ? StepIdle : StepWrite;
      StepWrite: begin
        if (write_grant_i) begin
          step_d = StepWriteAnswer;
        end
      end
      StepWriteAnswer: step_d = StepIdle;
      default: step_d = StepIdle;
    endcase
  end

  // CACHE READ
  assign pick_block_o = (step_q == StepArm) && arm_first_q;

  assign cache_rd_valid_o = step_q == StepRead;
  assign cache_rd_o.thread = thread_q;
  assign cache_rd_o.pa = op_q.pa;
  assign cache_rd_o.need_writable = 1'b1;

  // CACHE WRITE
  xdata_t     write_value;
  byte_mask_t write_mask;

  assign write_value = new_q << {op_q.pa[WordOffW-1:0], 3'b000};
  assign write_mask = size_mask(op_q.size, op_q.pa[WordOffW-1:0]);

  assign write_o.valid = step_q == StepWrite;
  assign write_o.thread = thread_q;
  assign write_o.word = op_q.pa[PaW-1:WordOffW];
  assign write_o.mask = write_mask;
  assign write_o.data = write_value;

  // The window runs from the read through the cycle of the write grant, and for an LR or a
  // failed SC through the answer
  assign window_o.valid = (step_q inside {StepRead, StepAnswer, StepWrite})
      || ((step_q == StepAlu) && (op_q.op != OpLr) && !sc_fail_q);
  assign window_o.thread = thread_q;
  assign window_o.line = op_line;

  // RESULT
  xdata_t result;

  always_comb begin
    if (op_q.op == OpSc) begin
      result = sc_fail_q ? xdata_t'(1) : '0;
    end else begin
      result = extend_old(op_q.size, op_q.pa[WordOffW-1], old_q);
    end
  end

  // COMPLETION
  // LR and a failed SC finish in the ALU step, AMO and SC once the write is done.
  assign done_o.valid = ((step_q == StepAlu) && (op_q.op == OpLr || sc_fail_q)) || write_done;
  assign done_o.index = op_q.index;
  assign done_o.data = (step_q == StepAlu) ? result : result_q;

  // OWNERSHIP
  logic [NumThreads-1:0] own_req;
  logic [NumThreads-1:0] own_sel;
  thread_t               own_thread;
  logic [NumThreads-1:0] own_grant;
  logic [NumThreads-1:0] fill_now;
  logic [NumThreads-1:0] fill_later;
  thread_t               last_own_q;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      own_req[t] = own_q[t] == OwnNeed;
    end
    own_sel    = thread_grant(config_i.strict, slot_thread_i, own_req, last_own_q);
    own_thread = thread_t'(own_sel[1]);
  end

  assign mshr_req_o.valid = |own_sel;
  assign mshr_req_o.thread = own_thread;
  assign mshr_req_o.line = own_line_q[own_thread];
  assign mshr_req_o.kind = MissOwn;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      own_grant[t]  = own_sel[t] && mshr_resp_i.granted;
      fill_now[t]   = own_sel[t] && mshr_fill_i;
      fill_later[t] = (own_q[t] == OwnWaitFill) && fill_valid_i && (fill_mshr_i == mshr_q[t]);
      hold_start[t] = fill_now[t] || fill_later[t];

      own_d[t] = own_q[t];
      case (own_q[t])
        OwnNone: begin
          if ((answer_miss || write_refused) && (thread_q == thread_t'(t))) begin
            own_d[t] = OwnNeed;
          end
        end
        OwnNeed: begin
          if (own_grant[t]) begin
            own_d[t] = fill_now[t] ? OwnNone : OwnWaitFill;
          end
        end
        default: begin
          if (fill_later[t]) begin
            own_d[t] = OwnNone;
          end
        end
      endcase
    end
  end

  // FILL HOLD
  // From the fill the op waits on until the thread's next read, as for the CSB head. Both
  // threads can wait on one fill, and each keeps its own hold until it has read.
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      fill_hold_d[t] = fill_hold_q[t];
      if (hold_start[t]) begin
        fill_hold_d[t] = 1'b1;
      end else if ((step_q == StepRead) && (thread_q == thread_t'(t))) begin
        fill_hold_d[t] = 1'b0;
      end
    end
  end

  // The window and the fill hold keep back only notices of their own lines
  logic [NumThreads-1:0] fill_notice_held;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      fill_notice_held[t] = (fill_hold_q[t] || hold_start[t]) && (inval_line_i == own_line_q[t]);
    end
  end

  assign inval_hold_o = (window_o.valid && (inval_line_i == op_line)) || (|fill_notice_held)
      || (|lrsc_notice_held);

  // BUSY UNTIL COMMIT
  logic [NumThreads-1:0] commit_seen;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      commit_seen[t] = 1'b0;
      for (int c = 0; c < CommitLanes; c++) begin
        if (commit_valid_i[t][c] && commit_tag_i[t][c].sq
            && (commit_tag_i[t][c].index == QueueIdxW'(busy_index_q[t]))) begin
          commit_seen[t] = 1'b1;
        end
      end
      busy_d[t] = busy_q[t];
      if ((step_q == StepRead) && (thread_q == thread_t'(t))) begin
        busy_d[t] = 1'b1;
      end else if (commit_seen[t]) begin
        busy_d[t] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      atomic_busy_o[t] = busy_q[t] || ((step_q == StepRead) && (thread_q == thread_t'(t)));
    end
  end

  // RESERVATIONS
  // LR sets the thread's reservation with its hit, unless a clear falls in the same cycle. An
  // SC of either outcome, a notice or the other thread's write on the line, and a flush that
  // leaves no older op of the thread clear it.
  // The flush is judged a cycle late by the ROB head: a head older than the flushed ID means a
  // replay or mispredict, which keeps the reservation. No SC or LR of the thread can answer in
  // that cycle, so the late clear is never seen. A flush of the LR itself needs no term, because
  // the LR is busy from its read to its commit.
  // A mode switch clears both reservations, because the cache drops lines at the switch
  // without a notice and a reserved line could leave unseen.
  logic                  strict_q;
  logic                  mode_switch;
  logic [NumThreads-1:0] head_flush;
  logic [NumThreads-1:0] reserve_set;
  logic [NumThreads-1:0] reserve_clear;
  line_addr_t [NumThreads-1:0] reserve_line;  // line a clear of the cycle is matched against

  assign mode_switch = strict_q != config_i.strict;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      head_flush[t] = flush_seen_q[t]
          && !(rob_head_valid_i[t] && rob_older(rob_head_i[t], flush_seen_rob_id_q[t]));
      reserve_set[t] = answer_hit && (op_q.op == OpLr) && (thread_q == thread_t'(t));
      reserve_line[t] = reserve_set[t] ? op_line : reserved_line_q[t];
      reserve_clear[t] = head_flush[t] || mode_switch
          || (((answer_hit && op_q.op == OpSc) || answer_sc_fail) && (thread_q == thread_t'(t)))
          || (inval_valid_i && (inval_line_i == reserve_line[t]));
      for (int u = 0; u < NumThreads; u++) begin
        if ((u != t) && write_done_i[u] && (write_line_i == reserve_line[t])) begin
          reserve_clear[t] = 1'b1;
        end
      end
      // a clear wins over a set of the same cycle
      reserved_d[t] = (reserved_q[t] || reserve_set[t]) && !reserve_clear[t];
    end
  end

  // LR/SC HOLD
  // After an LR hit a notice on the reserved line waits until the thread's next atomic reads
  // or LrScHoldCycles have passed, so two harts' LR/SC loops on one line cannot take it from
  // each other before every SC.
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      lrsc_start[t] = reserve_set[t] && !reserve_clear[t];
      lrsc_hold_d[t] = lrsc_hold_q[t];
      lrsc_count_d[t] = lrsc_count_q[t];
      if (lrsc_start[t]) begin
        lrsc_hold_d[t]  = 1'b1;
        lrsc_count_d[t] = '0;
      end else if (lrsc_hold_q[t]) begin
        lrsc_count_d[t] = lrsc_count_q[t] + LrScCountW'(1);
        if (!reserved_q[t] || ((step_q == StepRead) && (thread_q == thread_t'(t)))
            || (lrsc_count_q[t] == LrScCountW'(LrScHoldCycles - 1))) begin
          lrsc_hold_d[t] = 1'b0;
        end
      end
      lrsc_notice_held[t] = lrsc_hold_q[t] && reserved_q[t]
          && (inval_line_i == reserved_line_q[t]);
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= StepIdle;
      lead_q        <= '0;
      arm_first_q   <= 1'b0;
      thread_q      <= '0;
      last_thread_q <= '0;
      last_own_q    <= '0;
      for (int t = 0; t < NumThreads; t++) begin
        own_q[t] <= OwnNone;
      end
      fill_hold_q   <= '0;
      busy_q        <= '0;
      reserved_q    <= '0;
      strict_q      <= 1'b0;
      flush_seen_q  <= '0;
      lrsc_hold_q   <= '0;
      lrsc_count_q  <= '0;
    end else begin
      step_q      <= step_d;
      lead_q      <= lead_d;
      arm_first_q <= |start;
      if (|start) begin
        thread_q      <= start_thread;
        last_thread_q <= start_thread;
      end
      if (mshr_req_o.valid) begin
        last_own_q <= own_thread;
      end
      own_q       <= own_d;
      fill_hold_q <= fill_hold_d;
      busy_q      <= busy_d;
      reserved_q  <= reserved_d;
      strict_q    <= config_i.strict;
      flush_seen_q <= flush_valid_i;
      lrsc_hold_q  <= lrsc_hold_d;
      lrsc_count_q <= lrsc_count_d;
    end
  end

  // PAYLOAD REGISTERS
  always_ff @(posedge clk_i) begin
    if (|start) begin
      op_q <= request_i[start_thread];
    end
    if (step_q == StepAnswer) begin
      sc_fail_q <= answer_sc_fail;
      old_q     <= cache_rd_resp_i.data;
    end
    // The ALU works from registers only, a cycle after the read answer
    if (step_q == StepAlu) begin
      result_q <= result;
      if (op_q.op == OpSc) begin
        new_q <= op_q.data;
      end else begin
        new_q <= amo_alu(op_q.amo_func, op_q.size,
                         (op_q.size == SizeWord && op_q.pa[WordOffW-1]) ? old_q >> 32 : old_q,
                         op_q.data);
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      if ((answer_miss || write_refused) && (thread_q == thread_t'(t))) begin
        own_line_q[t] <= op_line;
      end
      if (own_grant[t]) begin
        mshr_q[t] <= mshr_resp_i.index;
      end
      if ((step_q == StepRead) && (thread_q == thread_t'(t))) begin
        busy_index_q[t]  <= op_q.index;
        busy_rob_id_q[t] <= op_q.rob_id;
      end
      if (reserve_set[t]) begin
        reserved_line_q[t] <= op_line;
      end
      if (flush_valid_i[t]) begin
        flush_seen_rob_id_q[t] <= flush_rob_id_i[t];
      end
    end
  end

  // ASSERTIONS
  // The assertions are disabled by the asynchronous reset, which Verilator reports as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
  `BLSU_ASSERT_KNOWN(a_step_known, step_q)
  `BLSU_ASSERT_KNOWN(a_busy_known, atomic_busy_o)
  `BLSU_ASSERT_ONEHOT0(a_one_start, start)
  `BLSU_ASSERT_ONEHOT0(a_one_own_request, own_sel)

  // the op in flight stays the head of its thread, and the ROB never flushes a busy atomic
  `BLSU_ASSERT(a_op_still_requested,
               (step_q inside {StepRead, StepAnswer, StepAlu, StepWrite}) |->
               (request_i[thread_q].valid && (request_i[thread_q].index == op_q.index)))
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_assert
    `BLSU_ASSERT(a_no_flush_when_busy,
                 (busy_q[t] && flush_valid_i[t]) |-> !rob_killed(busy_rob_id_q[t], flush_rob_id_i[t]))
    `BLSU_ASSERT(a_waiting_thread_idle,
                 (own_q[t] != OwnNone) |-> !((step_q != StepIdle) && (thread_q == thread_t'(t))))
    `BLSU_ASSERT(a_no_answer_on_head_flush,
                 head_flush[t] |-> !((step_q == StepAnswer) && (thread_q == thread_t'(t))))
    // the hold of one LR counts every cycle and ends after LrScHoldCycles
    `BLSU_ASSERT(a_lrsc_hold_bound,
                 (lrsc_hold_q[t] && !lrsc_start[t]
                  && (lrsc_count_q[t] == LrScCountW'(LrScHoldCycles - 1))) |=> !lrsc_hold_q[t])
    `BLSU_ASSERT(a_lrsc_hold_counts,
                 (lrsc_hold_q[t] && !lrsc_start[t]) |=>
                 (!lrsc_hold_q[t] || (lrsc_count_q[t] == $past(lrsc_count_q[t]) + LrScCountW'(1))))
    `BLSU_COVER(c_lrsc_hold_to_bound,
                lrsc_hold_q[t] && (lrsc_count_q[t] == LrScCountW'(LrScHoldCycles - 1)))
    `BLSU_ASSERT(a_strict_own_slot, (config_i.strict && own_sel[t]) |-> (slot_thread_i == thread_t'(t)))
  end

  // aligned ops only, and a read in the owner's slot
  `BLSU_ASSERT(a_aligned, (step_q != StepIdle) && (step_q != StepArm) |-> !unaligned(
               op_q.size, op_q.pa[WordOffW-1:0]))
  `BLSU_ASSERT(a_strict_read_slot,
               (config_i.strict && cache_rd_valid_o) |-> (slot_thread_i == thread_q))
  `BLSU_ASSERT(a_read_answer_known,
               (step_q == StepAnswer) |-> !$isunknown(cache_rd_resp_i.status))
  `BLSU_ASSERT(a_write_answer_known, (step_q == StepWriteAnswer) |-> !$isunknown(write_resp_i))
  `BLSU_ASSERT(a_done_once, done_o.valid |=> !done_o.valid)
  `BLSU_ASSERT(a_window_holds_inval, (window_o.valid && (inval_line_i == op_line)) |-> inval_hold_o)

  `BLSU_COVER(c_sc_fail, answer_sc_fail)
  `BLSU_COVER(c_miss_retry, answer_miss)
  `BLSU_COVER(c_fill_in_grant_cycle, |fill_now)
  `BLSU_COVER(c_both_wait_fill, &fill_hold_q)
  `BLSU_COVER(c_both_eligible, &eligible && step_q == StepIdle)
  `BLSU_COVER(c_kill_armed, (step_q == StepArm) && op_killed)
  `BLSU_COVER(c_flush_keeps_reservation, |(flush_seen_q & reserved_q & ~head_flush))
  /* verilator lint_on SYNCASYNCNET */

endmodule
