// Atomics unit: AMO, LR and SC with one sequencer per thread, and the reservations.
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
    output logic           [NumThreads-1:0]                     claim_valid_o,  // strict mode
    output line_addr_t     [NumThreads-1:0]                     claim_line_o,
    output logic           [NumThreads-1:0]                     claim_paused_o,
    output atomic_done_t                                        done_o,
    output logic           [NumThreads-1:0]                     atomic_busy_o
);

  `include "blsu_assert.svh"

  // Cycles from the pick block to the cache read, one more in strict mode for the hold stage
  localparam int unsigned LeadShared = 1;
  localparam int unsigned LeadStrict = 2;
  localparam int unsigned LeadW = 2;
  localparam int unsigned LrScCountW = $clog2(LrScHoldCycles);
  localparam int unsigned ClaimCountW = $clog2(LineClaimCycles);

  // Strict-mode frame of eight slots. Thread t starts in slot StartSlot + t and reads in slot t.
  localparam int unsigned PairW = 2;
  localparam int unsigned FrameW = PairW + 1;
  localparam int unsigned StartSlot = 4;

  // Write slots of the frame, three apart. The CSB takes no atomic write in the cycle of an
  // atomic write answer, and the grants in slots 4 and 5 would fall one after the other.
  localparam logic [NumThreads-1:0][FrameW-1:0] WriteSlot = {3'd7, 3'd4};

  typedef enum logic [2:0] {
    StepIdle        = 3'd0,
    StepArm         = 3'd1,  // load picks held in the first cycle
    StepRead        = 3'd2,
    StepAnswer      = 3'd3,
    StepAlu         = 3'd4,
    StepWrite       = 3'd5,  // waiting for the write port
    StepWriteAnswer = 3'd6,
    StepDone        = 3'd7   // strict mode, LR or failed SC a cycle after the ALU
  } step_e;

  // SEQUENCERS
  step_e       [NumThreads-1:0]                 step_q;
  step_e       [NumThreads-1:0]                 step_d;
  logic        [NumThreads-1:0]                 arm_first_q;
  logic        [NumThreads-1:0][     LeadW-1:0] lead_q;
  logic        [NumThreads-1:0][     LeadW-1:0] lead_d;
  atomic_req_t [NumThreads-1:0]                 op_q;
  logic        [NumThreads-1:0]                 sc_fail_q;
  xdata_t      [NumThreads-1:0]                 old_q;  // memory word as read
  xdata_t      [NumThreads-1:0]                 result_q;  // value for the completion port
  xdata_t      [NumThreads-1:0]                 new_q;  // value to write, not shifted
  thread_t                                      last_thread_q;
  logic        [     PairW-1:0]                 pair_q;
  logic        [     PairW-1:0]                 pair_d;

  // OWNERSHIP, HOLDS AND RESERVATIONS
  logic        [NumThreads-1:0]                 own_pending;  // asking or waiting for the fill
  logic        [NumThreads-1:0]                 own_wait_fill;  // granted, waiting for the fill
  line_addr_t  [NumThreads-1:0]                 own_line_q;
  logic        [NumThreads-1:0]                 fill_hold;
  logic        [NumThreads-1:0]                 busy_q;
  logic        [NumThreads-1:0]                 busy_d;
  sq_idx_t     [NumThreads-1:0]                 busy_index_q;
  rob_id_t     [NumThreads-1:0]                 busy_rob_id_q;
  logic        [NumThreads-1:0]                 reserved_q;
  logic        [NumThreads-1:0]                 reserved_d;
  line_addr_t  [NumThreads-1:0]                 reserved_line_q;
  logic        [NumThreads-1:0]                 lrsc_hold_q;
  logic        [NumThreads-1:0]                 lrsc_hold_d;
  logic        [NumThreads-1:0][LrScCountW-1:0] lrsc_count_q;
  logic        [NumThreads-1:0][LrScCountW-1:0] lrsc_count_d;
  logic        [NumThreads-1:0]                 lrsc_start;
  logic        [NumThreads-1:0]                 lrsc_notice_held;
  logic        [NumThreads-1:0]                 claim_q;
  logic        [NumThreads-1:0]                 claim_d;
  logic        [NumThreads-1:0]                 claimed_q;  // the op has made its one claim
  logic        [NumThreads-1:0]                 claimed_d;
  logic        [NumThreads-1:0][ClaimCountW-1:0] claim_count_q;
  logic        [NumThreads-1:0][ClaimCountW-1:0] claim_count_d;
  logic        [NumThreads-1:0]                 claim_new_q;  // started by the read now answered
  logic        [NumThreads-1:0]                 busy_retry_q;  // own busy answer, until the next read
  logic        [NumThreads-1:0]                 busy_retry_d;

  logic unused_config;
  assign unused_config = ^{config_i.mode_pending,
                           config_i.mshr_quota_0,
                           config_i.mshr_quota_1,
                           config_i.replay_cap_0,
                           config_i.replay_cap_1,
                           config_i.predictor_enable,
                           config_i.predictor_clear,
                           config_i.predictor_interval,
                           cache_rd_resp_i.writable};

  // No flush touches a reservation, so the ROB head is not needed
  logic unused_rob_head;
  assign unused_rob_head = ^{rob_head_valid_i, rob_head_i};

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

  // FRAME
  // Slot pairs of strict mode, counted from the first strict cycle, which is thread 0's slot
  logic [FrameW-1:0] frame_slot;

  assign frame_slot = {pair_q, slot_thread_i};
  assign pair_d = config_i.strict ? pair_q + PairW'(slot_thread_i) : '0;

  // KILL BEFORE THE FIRST ACCESS
  // The ROB may flush the op until atomic_busy_o rises with its read.
  logic [NumThreads-1:0] op_killed;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      op_killed[t] = flush_valid_i[t] && rob_killed(op_q[t].rob_id, flush_rob_id_i[t]);
    end
  end

  // START
  // Shared mode runs one access at a time and alternates between the threads. In strict mode
  // each thread starts in its own slot of the frame, four cycles before its read slot, and
  // never looks at the other thread. A thread may start with the fill it waits on, which
  // brings its retried read within the 4 cycles of the fill hold in shared mode. Of the starts
  // in an LR/SC hold only the SC skips the fair-share gate, because an LR spin loop sets a new
  // hold with every LR and would otherwise never be gated.
  logic [NumThreads-1:0] idle;
  logic [NumThreads-1:0] eligible;
  logic [NumThreads-1:0] lrsc_sc;  // SC that ends the thread's LR/SC hold
  logic [NumThreads-1:0] hold_start;
  logic [NumThreads-1:0] start;
  thread_t               start_thread;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      idle[t] = step_q[t] == StepIdle;
      lrsc_sc[t] = lrsc_hold_q[t] && (request_i[t].op == OpSc);
      eligible[t] = request_i[t].valid && (!own_pending[t] || hold_start[t])
          && (arm_ok_i[t] || hold_start[t] || fill_hold[t] || lrsc_sc[t])
          && !(flush_valid_i[t] && rob_killed(request_i[t].rob_id, flush_rob_id_i[t]));
    end
    start = '0;
    if (config_i.strict) begin
      for (int t = 0; t < NumThreads; t++) begin
        start[t] = eligible[t] && idle[t] && (frame_slot == FrameW'(StartSlot + t));
      end
    end else if (&idle) begin
      start = thread_grant(1'b0, slot_thread_i, eligible, last_thread_q);
    end
    start_thread = thread_t'(start[1]);
  end

  // WINDOW
  // The window runs from the read through the cycle of the write grant, and for an LR or a
  // failed SC through the answer. A read made again for the other thread opens none, or the
  // reads of slots 0 and 1 could each meet the other's and neither thread would read. The
  // two threads never read in one cycle, so the other thread's window is checked from its
  // answer on.
  logic [NumThreads-1:0] window_after_read;
  logic [NumThreads-1:0] window;
  logic [NumThreads-1:0] line_taken;
  logic [NumThreads-1:0] line_taken_q;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      window_after_read[t] = ((step_q[t] == StepAnswer) && !line_taken_q[t])
          || (step_q[t] == StepWrite)
          || ((step_q[t] == StepAlu) && (op_q[t].op != OpLr) && !sc_fail_q[t]);
      window[t] = ((step_q[t] == StepRead) && !line_taken[t]) || window_after_read[t];
    end
  end

  // ANSWER
  line_addr_t [NumThreads-1:0] op_line;
  logic       [NumThreads-1:0] armed;
  logic       [NumThreads-1:0] reading;
  logic       [NumThreads-1:0] held;
  logic       [NumThreads-1:0] answering;
  logic       [NumThreads-1:0] reservation_match;
  logic       [NumThreads-1:0] answer_hit;
  logic       [NumThreads-1:0] answer_miss;
  logic       [NumThreads-1:0] answer_busy;  // busy bank, not the other thread's line
  logic       [NumThreads-1:0] answer_sc_fail;
  logic       [NumThreads-1:0] write_answering;
  logic       [NumThreads-1:0] write_grant;
  logic       [NumThreads-1:0] write_done;
  logic       [NumThreads-1:0] write_refused;
  thread_t                     write_thread;

  // A failed SC needs no line. The clears of the read cycle are already in the reservation,
  // and the window keeps every later one away.
  // In strict mode both threads can be in flight. A read of a line that lies in the other
  // thread's window or claim is answered like a busy bank, so two windows never overlap on
  // one line and two claims never stand on one line.
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      op_line[t] = op_q[t].pa[PaW-1:LineOffW];
      armed[t] = step_q[t] == StepArm;
      reading[t] = step_q[t] == StepRead;
      held[t] = armed[t] && arm_first_q[t];
      answering[t] = step_q[t] == StepAnswer;
      line_taken[t] = reading[t] && (window_after_read[1-t] || claim_q[1-t])
          && (op_line[1-t] == op_line[t]);
      reservation_match[t] = reserved_q[t] && (reserved_line_q[t] == op_line[t]);
      answer_sc_fail[t] = answering[t] && (op_q[t].op == OpSc) && !reservation_match[t];
      answer_hit[t] = answering[t] && !answer_sc_fail[t] && !line_taken_q[t]
          && (cache_rd_resp_i.status == CacheHit);
      answer_miss[t] = answering[t] && !answer_sc_fail[t] && !line_taken_q[t]
          && (cache_rd_resp_i.status == CacheMiss);
      answer_busy[t] = answering[t] && !answer_sc_fail[t] && !line_taken_q[t]
          && !answer_hit[t] && !answer_miss[t];
      write_grant[t] = write_grant_i && (write_thread == thread_t'(t));
      write_answering[t] = step_q[t] == StepWriteAnswer;
      write_done[t] = write_answering[t] && (write_resp_i == WriteDone);
      write_refused[t] = write_answering[t] && (write_resp_i == WriteNotWritable);
    end
  end

  // STEPS
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      step_d[t] = step_q[t];
      lead_d[t] = lead_q[t];
      case (step_q[t])
        StepIdle: begin
          if (start[t]) begin
            step_d[t] = StepArm;
            lead_d[t] = config_i.strict ? LeadW'(LeadStrict) : LeadW'(LeadShared);
          end
        end
        StepArm: begin
          if (op_killed[t]) begin
            step_d[t] = StepIdle;
          end else if (lead_q[t] == '0) begin
            step_d[t] = StepRead;
          end else begin
            lead_d[t] = lead_q[t] - LeadW'(1);
          end
        end
        StepRead: step_d[t] = StepAnswer;
        StepAnswer: begin
          if (answer_sc_fail[t] || answer_hit[t]) begin
            step_d[t] = StepAlu;
          end else begin
            // miss or busy bank: the read is made again
            step_d[t] = StepIdle;
          end
        end
        // In strict mode the ALU step lies in a slot of the thread, and the SQ's completion
        // register would move a done given there into the other thread's slot. An LR or a
        // failed SC is therefore done a cycle later.
        StepAlu: begin
          if (op_q[t].op == OpLr || sc_fail_q[t]) begin
            step_d[t] = config_i.strict ? StepDone : StepIdle;
          end else begin
            step_d[t] = StepWrite;
          end
        end
        StepWrite: begin
          if (write_grant[t]) begin
            step_d[t] = StepWriteAnswer;
          end
        end
        StepWriteAnswer: step_d[t] = StepIdle;
        default: step_d[t] = StepIdle;
      endcase
    end
  end

  // CACHE READ
  // The issue unit takes the held pick's thread and bank from the read request. In strict
  // mode one thread's held pick and the other's read can never share a cycle, because the
  // held picks fall in slots 5 and 6 of the frame and the reads in slots 0 and 1.
  thread_t port_thread;

  assign port_thread = (|reading) ? thread_t'(reading[1]) : thread_t'(held[1]);
  assign pick_block_o = |held;

  assign cache_rd_valid_o = |reading;
  assign cache_rd_o.thread = port_thread;
  assign cache_rd_o.pa = op_q[port_thread].pa;
  assign cache_rd_o.need_writable = 1'b1;

  // CACHE WRITE
  // Strict mode offers the slot owner's write, the only one the port can grant, in the
  // owner's write slot of the frame
  logic [NumThreads-1:0] writing;
  xdata_t                write_value;
  byte_mask_t            write_mask;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      writing[t] = step_q[t] == StepWrite;
    end
  end

  assign write_thread = config_i.strict ? slot_thread_i : thread_t'(writing[1]);
  assign write_value = new_q[write_thread] << {op_q[write_thread].pa[WordOffW-1:0], 3'b000};
  assign write_mask = size_mask(op_q[write_thread].size, op_q[write_thread].pa[WordOffW-1:0]);

  assign write_o.valid = writing[write_thread]
      && (!config_i.strict || (frame_slot == WriteSlot[write_thread]));
  assign write_o.thread = write_thread;
  assign write_o.word = op_q[write_thread].pa[PaW-1:WordOffW];
  assign write_o.mask = write_mask;
  assign write_o.data = write_value;

  // WINDOW PORT
  // Strict mode shows the window of the thread that does not own the cycle, because the CSB grants only the owner's ring and checks it against the
  // other thread's window.
  thread_t window_thread;

  assign window_thread = config_i.strict ? ~slot_thread_i : thread_t'(window[1]);
  assign window_o.valid = window[window_thread];
  assign window_o.thread = window_thread;
  assign window_o.line = op_line[window_thread];

  // ALU AND RESULT
  // The two ALU steps never share a cycle, so one ALU serves both threads
  logic [NumThreads-1:0] computing;
  thread_t               alu_thread;
  atomic_req_t           alu_op;
  xdata_t                alu_old;
  xdata_t                alu_value;
  xdata_t                result;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      computing[t] = step_q[t] == StepAlu;
    end
  end

  assign alu_thread = thread_t'(computing[1]);
  assign alu_op = op_q[alu_thread];
  assign alu_old = old_q[alu_thread];

  logic unused_alu_op;
  assign unused_alu_op = ^{alu_op.valid, alu_op.index, alu_op.rob_id};

  always_comb begin
    if (alu_op.op == OpSc) begin
      alu_value = alu_op.data;
      result = sc_fail_q[alu_thread] ? xdata_t'(1) : '0;
    end else begin
      alu_value = amo_alu(alu_op.amo_func, alu_op.size,
                          (alu_op.size == SizeWord && alu_op.pa[WordOffW-1]) ? alu_old >> 32 :
                          alu_old, alu_op.data);
      result = extend_old(alu_op.size, alu_op.pa[WordOffW-1], alu_old);
    end
  end

  // COMPLETION
  // The SQ registers done_o, so an op is on complete_o in the cycle after it is done here. AMO
  // and SC are done with the write answer, two cycles from the grant to complete_o in both
  // modes. LR and a failed SC are done in the ALU step, or in strict mode a cycle later.
  logic [NumThreads-1:0] done;
  logic [NumThreads-1:0] completing_q;  // on complete_o now
  thread_t               done_thread;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      done[t] = (computing[t] && (op_q[t].op == OpLr || sc_fail_q[t]) && !config_i.strict)
          || (step_q[t] == StepDone) || write_done[t];
    end
  end

  assign done_thread = thread_t'(done[1]);
  assign done_o.valid = |done;
  assign done_o.index = op_q[done_thread].index;
  assign done_o.data = computing[done_thread] ? result : result_q[done_thread];

  // OWNERSHIP
  // A miss or a refused write asks for ownership of the op's line, and the fill hold lasts
  // from the fill the op waits on until the thread's next read, with no bound of its own.
  // Both threads can wait on one fill, and each keeps its own hold until it has read.
  logic [NumThreads-1:0] own_refused;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      own_refused[t] = answer_miss[t] || write_refused[t];
    end
  end

  blsu_ownership #(
      .HoldCycles(0)
  ) u_ownership (
      .clk_i,
      .rst_ni,
      .strict_i     (config_i.strict),
      .slot_thread_i,
      .refused_i    (own_refused),
      .line_i       (own_line_q),
      .mshr_req_o,
      .mshr_resp_i,
      .mshr_fill_i,
      .fill_valid_i,
      .fill_mshr_i,
      .retry_i      (reading),
      .restart_i    ('0),
      .pending_o    (own_pending),
      .wait_fill_o  (own_wait_fill),
      .fill_o       (hold_start),
      .hold_o       (fill_hold)
  );

  // The windows and the fill holds keep back only notices of their own lines
  logic [NumThreads-1:0] window_notice_held;
  logic [NumThreads-1:0] fill_notice_held;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      window_notice_held[t] = window[t] && (inval_line_i == op_line[t]);
      fill_notice_held[t] = (fill_hold[t] || hold_start[t]) && (inval_line_i == own_line_q[t]);
    end
  end

  assign inval_hold_o = (|window_notice_held) || (|fill_notice_held) || (|lrsc_notice_held);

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
      if (reading[t]) begin
        busy_d[t] = 1'b1;
      end else if (commit_seen[t]) begin
        busy_d[t] = 1'b0;
      end
    end
  end

  assign atomic_busy_o = busy_q | reading;

  // RESERVATIONS
  // LR sets the thread's reservation with its hit, unless a clear falls in the same cycle. An
  // SC of either outcome and a notice or the other thread's write on the line clear it.
  // Flushes leave it alone. The flush port does not say whether a flush is a trap or a
  // replay, and the ROB head cannot tell them apart once the older ops have committed.
  // A mode switch clears both reservations, because the cache drops lines at the switch
  // without a notice and a reserved line could leave unseen.
  logic                  strict_q;
  logic                  mode_switch;
  logic [NumThreads-1:0] reserve_set;
  logic [NumThreads-1:0] reserve_clear;
  line_addr_t [NumThreads-1:0] reserve_line;  // line a clear of the cycle is matched against

  assign mode_switch = strict_q != config_i.strict;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      reserve_set[t] = answer_hit[t] && (op_q[t].op == OpLr);
      reserve_line[t] = reserve_set[t] ? op_line[t] : reserved_line_q[t];
      reserve_clear[t] = mode_switch || (answer_hit[t] && (op_q[t].op == OpSc))
          || answer_sc_fail[t]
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
        if (!reserved_q[t] || reading[t]
            || (lrsc_count_q[t] == LrScCountW'(LrScHoldCycles - 1))) begin
          lrsc_hold_d[t] = 1'b0;
        end
      end
      lrsc_notice_held[t] = lrsc_hold_q[t] && reserved_q[t]
          && (inval_line_i == reserved_line_q[t]);
    end
  end

  // LINE CLAIM
  // Strict mode. The first read of an op that is not made again for the other thread claims
  // the op's line, hit or miss. While the claim stands the miss table keeps back the other
  // thread's requests for the line, because their fills would move the line out of this
  // thread's ways between its read, its ownership fill and its write. The claim ends with the
  // write answered done, with the cycle in which an LR or a failed SC is on complete_o, or
  // after LineClaimCycles counted cycles, and an op claims once. An AMO or SC is on
  // complete_o after its write answer, when the claim has already ended, so completing_q
  // ends only the claims of LR and failed SC.
  // The count stops while the op's own ownership request waits on the L2, from that fill
  // to the retried read, and from an own busy answer to the next read, because none of
  // these waits is the op's to shorten. A first read answered busy withdraws its claim,
  // which then starts with the next read.
  logic [NumThreads-1:0] claim_start;
  logic [NumThreads-1:0] claim_end;
  logic [NumThreads-1:0] claim_withdraw;
  logic [NumThreads-1:0] claim_paused;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      claim_start[t] = config_i.strict && reading[t] && !line_taken[t] && !claimed_q[t];
      claim_withdraw[t] = claim_new_q[t] && answer_busy[t];
      claim_paused[t] = own_wait_fill[t] || fill_hold[t] || busy_retry_q[t] || answer_busy[t];
      claim_end[t] = write_done[t] || completing_q[t] || claim_withdraw[t]
          || (!claim_paused[t] && (claim_count_q[t] == ClaimCountW'(LineClaimCycles - 1)));
      claim_d[t] = claim_start[t] || (claim_q[t] && !claim_end[t]);
      claim_count_d[t] = claim_start[t] ? '0 :
          claim_count_q[t] + ClaimCountW'(claim_q[t] && !claim_paused[t]);
      claimed_d[t] = (claimed_q[t] || claim_start[t]) && !done[t] && !claim_withdraw[t];
      busy_retry_d[t] = (busy_retry_q[t] || (answer_busy[t] && claim_q[t] && !claim_new_q[t]))
          && !reading[t];
    end
  end

  assign claim_valid_o = claim_q;
  assign claim_line_o  = op_line;
  assign claim_paused_o = claim_paused;

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumThreads; t++) begin
        step_q[t] <= StepIdle;
      end
      lead_q        <= '0;
      arm_first_q   <= '0;
      line_taken_q  <= '0;
      last_thread_q <= '0;
      pair_q        <= '0;
      busy_q        <= '0;
      reserved_q    <= '0;
      strict_q      <= 1'b0;
      lrsc_hold_q   <= '0;
      lrsc_count_q  <= '0;
      claim_q       <= '0;
      claimed_q     <= '0;
      claim_count_q <= '0;
      claim_new_q   <= '0;
      busy_retry_q  <= '0;
      completing_q  <= '0;
    end else begin
      step_q      <= step_d;
      lead_q      <= lead_d;
      arm_first_q <= start;
      line_taken_q <= line_taken;
      if (|start) begin
        last_thread_q <= start_thread;
      end
      pair_q       <= pair_d;
      busy_q       <= busy_d;
      reserved_q   <= reserved_d;
      strict_q     <= config_i.strict;
      lrsc_hold_q  <= lrsc_hold_d;
      lrsc_count_q <= lrsc_count_d;
      claim_q       <= claim_d;
      claimed_q     <= claimed_d;
      claim_count_q <= claim_count_d;
      claim_new_q   <= claim_start;
      busy_retry_q  <= busy_retry_d;
      completing_q  <= done;
    end
  end

  // PAYLOAD REGISTERS
  // The ALU works from registers only, a cycle after the read answer
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumThreads; t++) begin
      if (start[t]) begin
        op_q[t] <= request_i[t];
      end
      if (answering[t]) begin
        sc_fail_q[t] <= answer_sc_fail[t];
        old_q[t]     <= cache_rd_resp_i.data;
      end
      if (computing[t]) begin
        result_q[t] <= result;
        new_q[t]    <= alu_value;
      end
      if (answer_miss[t] || write_refused[t]) begin
        own_line_q[t] <= op_line[t];
      end
      if (reading[t]) begin
        busy_index_q[t]  <= op_q[t].index;
        busy_rob_id_q[t] <= op_q[t].rob_id;
      end
      if (reserve_set[t]) begin
        reserved_line_q[t] <= op_line[t];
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
  // two claims never stand on one line
  `BLSU_ASSERT(a_claims_apart, (&claim_q) |-> (op_line[0] != op_line[1]))

  // the threads never meet at a port, and shared mode runs one access at a time
  `BLSU_ASSERT_ONEHOT0(a_one_read, reading)
  `BLSU_ASSERT_ONEHOT0(a_one_held, held)
  `BLSU_ASSERT_ONEHOT0(a_one_answer, answering)
  `BLSU_ASSERT_ONEHOT0(a_one_alu, computing)
  `BLSU_ASSERT_ONEHOT0(a_one_done, done)
  `BLSU_ASSERT(a_read_apart_from_held, !(cache_rd_valid_o && pick_block_o))
  `BLSU_ASSERT(a_taken_read_no_window, (|line_taken) |-> !(|(window & reading)))
  `BLSU_ASSERT(a_shared_one_access, !config_i.strict |-> $onehot0(~idle))
  `BLSU_ASSERT(a_grant_of_a_write, write_grant_i |-> write_o.valid)

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_assert
    // the op in flight stays the head of its thread, and the ROB never flushes a busy atomic
    `BLSU_ASSERT(a_op_still_requested,
                 (step_q[t] inside {StepRead, StepAnswer, StepAlu, StepWrite}) |->
                 (request_i[t].valid && (request_i[t].index == op_q[t].index)))
    `BLSU_ASSERT(a_no_flush_when_busy,
                 (busy_q[t] && flush_valid_i[t]) |-> !rob_killed(busy_rob_id_q[t], flush_rob_id_i[t]))
    `BLSU_ASSERT(a_waiting_thread_idle, own_pending[t] |-> idle[t])
    `BLSU_ASSERT(a_done_once, done[t] |=> !done[t])
    `BLSU_ASSERT(a_aligned, !(idle[t] || (step_q[t] == StepArm)) |-> !unaligned(
                 op_q[t].size, op_q[t].pa[WordOffW-1:0]))
    `BLSU_ASSERT(a_window_holds_inval, (window[t] && (inval_line_i == op_line[t])) |-> inval_hold_o)
    // the hold of one LR counts every cycle and ends after LrScHoldCycles
    `BLSU_ASSERT(a_lrsc_hold_bound,
                 (lrsc_hold_q[t] && !lrsc_start[t]
                  && (lrsc_count_q[t] == LrScCountW'(LrScHoldCycles - 1))) |=> !lrsc_hold_q[t])
    `BLSU_ASSERT(a_lrsc_hold_counts,
                 (lrsc_hold_q[t] && !lrsc_start[t]) |=>
                 (!lrsc_hold_q[t] || (lrsc_count_q[t] == $past(lrsc_count_q[t]) + LrScCountW'(1))))
    `BLSU_COVER(c_lrsc_hold_to_bound,
                lrsc_hold_q[t] && (lrsc_count_q[t] == LrScCountW'(LrScHoldCycles - 1)))
    // a claim counts every cycle it is not paused, and ends at the bound
    `BLSU_ASSERT(a_claim_bound,
                 (claim_q[t] && !claim_paused[t]
                  && (claim_count_q[t] == ClaimCountW'(LineClaimCycles - 1))) |=> !claim_q[t])
    `BLSU_ASSERT(a_claim_counts,
                 (claim_q[t] && !claim_paused[t]) |=>
                 (!claim_q[t] || (claim_count_q[t] == $past(claim_count_q[t]) + ClaimCountW'(1))))
    `BLSU_ASSERT(a_claim_paused,
                 (claim_q[t] && claim_paused[t]) |=>
                 (!claim_q[t] || (claim_count_q[t] == $past(claim_count_q[t]))))
    // the claim stands through the op's own ownership wait and fill hold
    `BLSU_ASSERT(a_claim_through_wait,
                 (claim_q[t] && (own_wait_fill[t] || fill_hold[t]) && !reading[t]) |=> claim_q[t])
    `BLSU_COVER(c_claim_paused_fill, claim_q[t] && own_wait_fill[t])
    `BLSU_COVER(c_claim_withdrawn, claim_withdraw[t])
    `BLSU_ASSERT(a_claim_strict, claim_q[t] |-> config_i.strict)
    `BLSU_ASSERT(a_claim_busy, claim_q[t] |-> busy_q[t])
    `BLSU_COVER(c_claim_to_bound,
                claim_q[t] && (claim_count_q[t] == ClaimCountW'(LineClaimCycles - 1)))
    `BLSU_COVER(c_read_in_claim, line_taken[t] && claim_q[1-t] && !window[1-t])
    // strict mode: reads and writes in the thread's frame slots
    `BLSU_ASSERT(a_strict_read_slot,
                 (config_i.strict && reading[t]) |-> (frame_slot == FrameW'(t)))
    // done_o comes a cycle ahead of complete_o, so in the other thread's slot
    `BLSU_ASSERT(a_strict_done_slot, (config_i.strict && done[t]) |-> (slot_thread_i != thread_t'(t)))
    `BLSU_ASSERT(a_strict_write_slot,
                 (config_i.strict && write_grant[t]) |-> (frame_slot == WriteSlot[t]))
  end

  `BLSU_ASSERT(a_read_answer_known, (|answering) |-> !$isunknown(cache_rd_resp_i.status))
  `BLSU_ASSERT(a_write_answer_known, (|write_answering) |-> !$isunknown(write_resp_i))

  `BLSU_COVER(c_sc_fail, |answer_sc_fail)
  `BLSU_COVER(c_miss_retry, |answer_miss)
  `BLSU_COVER(c_both_wait_fill, &fill_hold)
  `BLSU_COVER(c_both_eligible, &eligible && &idle)
  `BLSU_COVER(c_kill_armed, |(armed & op_killed))
  `BLSU_COVER(c_flush_keeps_reservation, |(flush_valid_i & reserved_q))
  /* verilator lint_on SYNCASYNCNET */

endmodule
