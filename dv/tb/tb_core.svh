// One dispatched op, from dispatch to commit, exception or kill.
class tb_flight;
  int thread;
  int index;  // program position
  tb_op_t op;
  rob_id_t rob_id;
  alloc_tag_t tag;
  int base_wait;  // cycles after dispatch for a late base, 0 with dispatch
  int data_wait;
  longint dispatch_cycle = -1;
  longint base_cycle = -1;
  longint data_cycle = -1;
  longint done_cycle = -1;  // writeback or completion
  longint head_cycle = -1;
  longint commit_cycle = -1;
  longint kill_cycle = -1;
  longint resolve_cycle = -1;  // store S3 seen at the TLB port, -2 when two stores could own it
  bit killed;
  bit snoop_kept;  // oldest op at a snoop of its line, so its value may predate the write
  longint first_access = -1;  // atomics: first cache read, last cache read, effective writes
  longint last_read = -1;
  longint write_cycle = -1;
  int atomic_writes;
  longint unsigned pa;
  xdata_t value;
  exc_cause_e cause;
  va_t tval;
  int stale_operands;

  function string text();
    return $sformatf("thread %0d op %0d (%0s, ROB %h, %0s %0d)", thread, index, op_text(op), rob_id,
                     tag.sq ? "SQ" : "LQ", tag.index);
  endfunction
endclass

class tb_operand_item;
  tb_flight owner;
  operand_kind_e kind;
  longint due;
  tb_flight after;  // due only once this op is written back
  int after_delay;
endclass

// One writeback or completion as the ROB saw it.
typedef struct {
  longint          cycle;
  bit              sq;
  rob_id_t         rob_id;
  xdata_t          data;
  exc_cause_e      cause;
} tb_done_t;

// An LR's hitting read, or a clear of the thread's reservation.
typedef struct {
  longint          cycle;
  bit              set;
  longint unsigned line;
  bit              by_write;  // the other thread's write, answered done in this cycle
  bit              sure;  // a need-writable read, which only the LR makes
  tb_flight        lr;  // the LR at the head when the read was made
} tb_reservation_event_t;

// SC outcomes, the codes of the model
localparam int ScNoRule = 0;
localparam int ScSucceeds = 1;
localparam int ScFails = 2;
localparam int ScOpen = 3;

// One thread of the core: its program, ROB and counts since the last reset.
class tb_thread;
  int id;
  int hart;
  tb_op_t ops[$];
  tb_flight incarnation[int];  // latest flight of each program position
  int next_index;
  tb_flight rob[$];
  rob_id_t tail_id;
  longint last_dispatch_cycle = -100;
  longint hold_met_cycle = -1;
  bit commit_enable = 1;
  bit dispatch_enable = 1;
  bit replay_pending;
  rob_id_t replay_id;
  longint replay_cycle = -1;
  longint flush_cycle = -1;  // directed flush from the op at flush_index
  int flush_index;
  int flush_plan[int];  // program position to flush delay after its dispatch
  int interrupt_plan[int];  // program position to interrupt delay after its dispatch
  longint interrupt_cycle = -1;  // flush of every uncommitted op
  longint interrupt_taken = -1;
  bit interrupt_hold;  // stop dispatch at the interrupt until the test lets it go on
  bit keep_done;
  tb_done_t done_log[$];
  rob_id_t alu_head_id;  // an op of no queue, older than the whole ROB
  longint alu_head_until = -1;  // it is the head up to this cycle and commits in it
  tb_drain drain;

  int wb_ok;
  int wb_exception;
  int completions;
  int store_completions_ok;
  int dropped_expected;
  int committed;
  int exceptions;
  int flushes;
  int directed_flushes;  // planned flush points taken, alone or inside an older replay
  int replays;
  int low_lq_cycles;
  int low_sq_cycles;
  longint last_lq_alloc = -100;
  longint last_sq_alloc = -100;

  function new(int id, int hart);
    this.id = id;
    this.hart = hart;
    tail_id = rob_id_t'(rng.next());
    drain = new(id);
  endfunction

  function bit finished();
    return next_index >= ops.size() && rob.size() == 0;
  endfunction

  function void clear_counts();
    wb_ok = 0;
    wb_exception = 0;
    completions = 0;
    store_completions_ok = 0;
    dropped_expected = 0;
  endfunction
endclass

// Dispatch, late operands, ROB, commit and flush for both threads.
class tb_core;
  int lsu;
  tb_thread threads[NumThreads];
  tb_flight lq_owner[LqEntries];
  tb_flight sq_owner[SqEntries];
  longint lq_free_at[LqEntries];
  longint sq_free_at[SqEntries];
  int lq_gen[LqEntries];
  int sq_gen[SqEntries];
  tb_flight killed_now[$];
  tb_flight lane_flight[NumThreads][LanesPerThread];
  tb_operand_item operands[$];
  tb_operand_item stale_after_reset;
  bit first_cycle;  // first cycle after a reset of the block
  longint last_progress;
  bit strict_mode;
  bit keep_flights;
  tb_flight flights[$];
  bit mode_settled = 1;
  bit check_values = 1;  // cleared where harts share memory and a load has more than one legal value
  bit unchecked_words[longint unsigned];  // PA words both threads write, left to the RVWMO checker
  tb_flight atomic_checks[$];  // committed atomics, their writes counted at the end of the cycle
  tb_tlb tlb;  // page maps, to find the word of an atomic
  longint lr_line[NumThreads];  // PA line of the thread's last committed LR, -1 once an SC follows
  int atomic_commits;
  tb_reservation_event_t reservation_log[NumThreads][$];  // since the thread's last SC or mode switch
  int sc_judged;
  int sc_open;  // SCs whose outcome the rule leaves open

  // port values
  logic [NumThreads-1:0][LanesPerThread-1:0] dispatch_valid;
  dispatch_op_t [NumThreads-1:0][LanesPerThread-1:0] dispatch_op;
  logic [OperandPorts-1:0] operand_valid;
  operand_t [OperandPorts-1:0] operand;
  logic [NumThreads-1:0][CommitLanes-1:0] commit_valid;
  alloc_tag_t [NumThreads-1:0][CommitLanes-1:0] commit_tag;
  logic [NumThreads-1:0] rob_head_valid;
  rob_id_t [NumThreads-1:0] rob_head;
  logic [NumThreads-1:0] flush_valid;
  rob_id_t [NumThreads-1:0] flush_rob_id;

  function new(int lsu);
    this.lsu = lsu;
    foreach (threads[thread]) threads[thread] = new(thread, lsu * NumThreads + thread);
    lr_line = '{default: -1};
    forget_entries();
  endfunction

  function void forget_entries();
    foreach (lq_owner[index]) begin
      lq_owner[index] = null;
      lq_free_at[index] = 0;
      lq_gen[index] = -1;
    end
    foreach (sq_owner[index]) begin
      sq_owner[index] = null;
      sq_free_at[index] = 0;
      sq_gen[index] = -1;
    end
  endfunction

  function bit finished();
    foreach (threads[thread]) if (!threads[thread].finished()) return 0;
    return 1;
  endfunction

  function void truncate();
    foreach (threads[thread]) begin
      while (threads[thread].ops.size() > threads[thread].next_index) begin
        void'(threads[thread].ops.pop_back());
      end
    end
  endfunction

  function string drain_write(int lsu_id, thread_t thread, line_addr_t line,
                              logic [LineBytes-1:0] mask, logic [LineW-1:0] data, bit effective);
    return threads[thread].drain.write(longint'(line), mask, data, effective);
  endfunction

  // HELPERS
  function int execute(tb_thread thread, tb_flight flight, output longint unsigned value,
                       output longint unsigned tval, output longint unsigned pa);
    return blsu_ref_execute(thread.hart, int'(flight.op.op), func_bits(flight.op), flight.op.va,
                            int'(flight.op.size), int'(flight.op.sign), flight.op.data,
                            int'(flight.op.pred), int'(flight.op.succ), flight.value, value, tval,
                            pa);
  endfunction

  function int func_bits(tb_op_t op);
    return int'(op.func) | (int'(op.rl) << 5) | (int'(op.aq) << 6);
  endfunction

  // An atomic at the head that may have started its access is never flushed.
  function bit head_atomic(tb_thread thread);
    return thread.rob.size() > 0 && is_atomic_op(thread.rob[0].op.op) &&
        !(thread.rob[0].done_cycle >= 0 && thread.rob[0].cause != ExcNone);
  endfunction

  function longint unsigned base_value(tb_op_t op);
    return op.va - sext_imm(op.imm);
  endfunction

  function int operand_wait(int field, int late_rate);
    if (field == OperandWithDispatch) return 0;
    if (field == OperandRandom) begin
      return rng.chance(late_rate) ? rng.range(knobs.late_min, knobs.late_max) : 0;
    end
    return field;
  endfunction

  function bit covers(credit_t credit, bit first_sq, bit two, bit second_sq);
    if (!two) return first_sq ? credit.sq_one : credit.lq_one;
    if (!first_sq && !second_sq) return credit.lq_two;
    if (first_sq && second_sq) return credit.sq_two;
    return credit.lq_one && credit.sq_one;
  endfunction

  function void release_entry(tb_flight flight, longint free_at);
    if (flight.tag.sq) begin
      if (sq_owner[flight.tag.index] == flight) sq_owner[flight.tag.index] = null;
      sq_free_at[flight.tag.index] = free_at;
    end else begin
      if (lq_owner[flight.tag.index] == flight) lq_owner[flight.tag.index] = null;
      lq_free_at[flight.tag.index] = free_at;
    end
  endfunction

  // DRIVE
  function void drive(bit in_reset, credit_t [NumThreads-1:0] credit);
    dispatch_valid = '0;
    operand_valid = '0;
    commit_valid = '0;
    rob_head_valid = '0;
    flush_valid = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int lane = 0; lane < LanesPerThread; lane++) begin
        dispatch_op[thread][lane] = dispatch_op_t'({rng.next(), rng.next(), rng.next(), rng.next()});
        commit_tag[thread][lane] = alloc_tag_t'(rng.next());
        lane_flight[thread][lane] = null;
      end
      rob_head[thread] = rob_id_t'(rng.next());
      flush_rob_id[thread] = rob_id_t'(rng.next());
    end
    foreach (operand[port]) operand[port] = operand_t'({rng.next(), rng.next()});
    killed_now.delete();
    if (in_reset) return;

    foreach (threads[thread]) thread_step(threads[thread], credit[thread]);
    drive_operands();
    first_cycle = 0;
  endfunction

  function void thread_step(tb_thread thread, credit_t credit);
    int flush_from;
    int restart;
    int replay_from;
    int count;
    int limit;
    bit flushed;
    bit commit_first;

    flush_from = -1;
    commit_first = 0;
    restart = -1;
    replay_from = -1;
    flushed = 0;

    // ROB head, as it stands before this cycle's commits
    if (thread.alu_head_until >= cycle) begin
      rob_head_valid[thread.id] = 1;
      rob_head[thread.id] = thread.alu_head_id;
    end else if (thread.rob.size() > 0) begin
      rob_head_valid[thread.id] = 1;
      rob_head[thread.id] = thread.rob[0].rob_id;
      if (thread.rob[0].head_cycle < 0) thread.rob[0].head_cycle = cycle;
    end

    // Replay request of the last cycle. An op dispatched in the request cycle
    // or later reuses the ROB ID of a killed op, so it is never the one named.
    if (thread.replay_pending) begin
      thread.replay_pending = 0;
      foreach (thread.rob[position]) begin
        if (thread.rob[position].rob_id == thread.replay_id && flush_from < 0 &&
            thread.rob[position].dispatch_cycle < thread.replay_cycle) begin
          flush_from = position;
          restart = thread.rob[position].index;
          replay_from = position;
        end
      end
    end

    // exception at the head, then directed and random flushes
    if (flush_from != 0 && thread.rob.size() > 0 && thread.rob[0].done_cycle >= 0 &&
        thread.rob[0].done_cycle < cycle && thread.rob[0].cause != ExcNone) begin
      take_exception(thread, thread.rob[0]);
      flush_from = 0;
      restart = thread.rob[0].index + 1;
    end else if (flush_from != 0 && thread.interrupt_cycle == cycle && head_atomic(thread) &&
                 (thread.rob[0].done_cycle < 0 || thread.rob[0].done_cycle >= cycle)) begin
      // the atomic at the head may be busy, so the interrupt waits for its completion
      thread.interrupt_cycle = cycle + 1;
    end else if (flush_from != 0 && thread.interrupt_cycle == cycle) begin
      thread.interrupt_taken = cycle;
      if (thread.interrupt_hold) thread.dispatch_enable = 0;
      if (head_atomic(thread)) begin
        // a completed atomic commits first and the interrupt lands after it
        commit_first = 1;
        flush_from = 1;
        restart = thread.rob[0].index + 1;
      end else if (thread.rob.size() > 0) begin
        flush_from = 0;
        restart = thread.rob[0].index;
      end else begin
        flush_valid[thread.id] = 1;
        flush_rob_id[thread.id] = thread.tail_id;
        thread.flushes++;
        flushed = 1;
      end
    end else if (flush_from != 0 && thread.flush_cycle == cycle) begin
      thread.directed_flushes++;
      // a replay in the same cycle loses to an older directed flush point
      foreach (thread.rob[position]) begin
        if ((flush_from < 0 || position < flush_from) && thread.rob[position].index >= thread.flush_index) begin
          flush_from = position;
          restart = thread.rob[position].index;
        end
      end
      if (flush_from < 0) begin
        flush_valid[thread.id] = 1;
        flush_rob_id[thread.id] = thread.tail_id;
        thread.flushes++;
        flushed = 1;
      end
    end else if (flush_from < 0 && thread.rob.size() > 0) begin
      if (rng.chance(knobs.flush_interrupt)) flush_from = 0;
      else if (rng.chance(knobs.flush_mispredict)) flush_from = rng.range(0, thread.rob.size() - 1);
      if (flush_from == 0 && head_atomic(thread)) flush_from = thread.rob.size() > 1 ? 1 : -1;
      if (flush_from >= 0) restart = thread.rob[flush_from].index;
    end

    // a replay counts only when its own flush is the one applied
    if (replay_from >= 0 && flush_from == replay_from) thread.replays++;

    // in-order commit of ops done in an earlier cycle
    count = 0;
    if (thread.commit_enable && thread.alu_head_until < cycle && !rng.chance(knobs.commit_stall)) begin
      limit = rng.chance(knobs.commit_single) ? 1 : CommitLanes;
      while (count < limit && count < thread.rob.size() && (flush_from < 0 || count < flush_from)) begin
        tb_flight flight;
        flight = thread.rob[count];
        if (flight.done_cycle < 0 || flight.done_cycle + knobs.commit_delay > cycle || flight.cause != ExcNone) break;
        // an op a directed flush is still to kill stays uncommitted, as behind a mispredict
        if (thread.flush_cycle >= cycle && flight.index >= thread.flush_index) break;
        count++;
      end
    end
    if (commit_first && count == 0) count = 1;
    for (int lane = 0; lane < count; lane++) begin
      commit_op(thread, thread.rob.pop_front(), lane);
    end

    if (flush_from >= 0 && flush_from - count >= thread.rob.size()) begin
      // nothing left behind the committed atomic, so the flush names the tail
      flush_valid[thread.id] = 1;
      flush_rob_id[thread.id] = thread.tail_id;
      thread.next_index = restart;
      thread.hold_met_cycle = -1;
      thread.flushes++;
      flushed = 1;
    end else if (flush_from >= 0) begin
      apply_flush(thread, flush_from - count, restart);
      flushed = 1;
    end

    if (!flushed) dispatch(thread, credit);
    else if (rng.chance(knobs.flush_dispatch)) refused_dispatch(thread, credit);
  endfunction

  // Lanes presented in the cycle of a flush of their thread are not accepted,
  // so they are driven within the credits and then forgotten.
  function void refused_dispatch(tb_thread thread, credit_t credit);
    int lanes;
    if (thread.next_index >= thread.ops.size()) return;
    lanes = thread.next_index + 1 < thread.ops.size() &&
        covers(credit, is_sq_op(thread.ops[thread.next_index].op), 1,
               is_sq_op(thread.ops[thread.next_index + 1].op)) ? 2 :
        covers(credit, is_sq_op(thread.ops[thread.next_index].op), 0, 0) ? 1 : 0;
    for (int lane = 0; lane < lanes; lane++) begin
      tb_flight ghost;
      ghost = new();
      ghost.op = thread.ops[thread.next_index + lane];
      ghost.rob_id = thread.tail_id + rob_id_t'(lane);
      dispatch_valid[thread.id][lane] = 1;
      dispatch_op[thread.id][lane] = dispatch_fields(ghost);
    end
  endfunction

  function void commit_op(tb_thread thread, tb_flight flight, int lane);
    longint unsigned value;
    longint unsigned tval;
    longint unsigned pa;
    int cause;
    int sc_rule;
    string sc_reason;

    commit_valid[thread.id][lane] = 1;
    commit_tag[thread.id][lane] = flight.tag;
    if (verbose > 0) note($sformatf("commit lane %0d %0s", lane, flight.text()));
    if (flight.op.op == OpSc) begin
      sc_rule = judge_sc(thread.id, flight, sc_reason);
      blsu_ref_sc_rule(thread.hart, sc_rule);
    end
    cause = execute(thread, flight, value, tval, pa);
    if (cause != 0) begin
      fail($sformatf("%0s completed without an exception; the model expects cause %0d tval %h",
                     flight.text(), cause, tval));
    end
    if (flight.op.op == OpLoad) check_atomic_wait(thread, flight);
    if (flight.op.op == OpLoad && check_values) begin
      if (value != flight.value && !flight.snoop_kept && !unchecked_words.exists(pa >> WordOffW)) begin
        fail($sformatf("%0s returned %h, the model expects %h (written back in cycle %0d)",
                       flight.text(), flight.value, value, flight.done_cycle));
      end
      if (flight.op.trace_check && value != flight.op.trace_value) begin
        fail($sformatf("%0s: the model gives %h and the trace %h", flight.text(), value,
                       flight.op.trace_value));
      end
    end else if (flight.op.op == OpStore) begin
      int low_bytes;
      low_bytes = WordBytes - int'(flight.op.va & (WordBytes - 1));
      // the halves of a split store may sit on two pages
      if (low_bytes < size_bytes(flight.op.size)) begin
        thread.drain.commit(pa, low_bytes, flight.op.data);
        thread.drain.commit(blsu_ref_pa_high(), size_bytes(flight.op.size) - low_bytes,
                            flight.op.data >> (8 * low_bytes));
      end else begin
        thread.drain.commit(pa, size_bytes(flight.op.size), flight.op.data);
      end
    end else if (is_atomic_op(flight.op.op)) begin
      flight.pa = pa;
      if (flight.op.op == OpSc && flight.value != value) begin
        fail($sformatf("%0s returned %0d where %0s", flight.text(), flight.value, sc_reason));
      end
      commit_atomic(flight, value);
    end
    flight.commit_cycle = cycle;
    release_entry(flight, cycle + 1);
    thread.committed++;
    last_progress = cycle;
  endfunction

  // The sequential value decides an AMO or LR. The outcome of an SC comes from
  // the reservation rule (judge_sc), and a success needs at least an LR of the
  // same line since the thread's last SC.
  function void commit_atomic(tb_flight flight, longint unsigned expected);
    bit checked;
    checked = check_values && !unchecked_words.exists(flight.pa >> WordOffW);
    if (flight.op.op == OpLr) lr_line[flight.thread] = longint'(flight.pa >> LineOffW);
    if (flight.op.op == OpSc) begin
      if (flight.value > 1) fail($sformatf("%0s completed with %h, not 0 or 1", flight.text(), flight.value));
      if (flight.value == 0 && lr_line[flight.thread] != longint'(flight.pa >> LineOffW)) begin
        fail($sformatf("%0s succeeded without an LR of its line since the last SC", flight.text()));
      end
      lr_line[flight.thread] = -1;
    end
    if (flight.op.op != OpSc && checked && flight.value != expected) begin
      fail($sformatf("%0s returned %h, the model expects %h (completed in cycle %0d)", flight.text(),
                     flight.value, expected, flight.done_cycle));
    end
    if (flight.op.trace_check && flight.value != flight.op.trace_value) begin
      fail($sformatf("%0s returned %h, the trace gives %h", flight.text(), flight.value, flight.op.trace_value));
    end
    atomic_commits++;
    atomic_checks.push_back(flight);
  endfunction

  function void take_exception(tb_thread thread, tb_flight flight);
    longint unsigned value;
    longint unsigned tval;
    longint unsigned pa;
    int cause;

    cause = execute(thread, flight, value, tval, pa);
    if (cause == 0) begin
      fail($sformatf("%0s raised cause %0d tval %h; the model expects no exception", flight.text(),
                     flight.cause, flight.tval));
    end else if (cause != int'(flight.cause) || tval != flight.tval) begin
      fail($sformatf("%0s raised cause %0d tval %h; the model expects cause %0d tval %h",
                     flight.text(), flight.cause, flight.tval, cause, tval));
    end
    flight.commit_cycle = cycle;
    thread.exceptions++;
    last_progress = cycle;
  endfunction

  function void apply_flush(tb_thread thread, int position, int restart);
    rob_id_t flush_id;
    flush_id = thread.rob[position].rob_id;
    if (verbose > 0) note($sformatf("flush thread %0d from %0s", thread.id, thread.rob[position].text()));
    while (thread.rob.size() > position) kill(thread.rob.pop_back());
    thread.next_index = restart;
    thread.tail_id = flush_id;
    thread.hold_met_cycle = -1;
    thread.flushes++;
    flush_valid[thread.id] = 1;
    flush_rob_id[thread.id] = flush_id;
  endfunction

  function void kill(tb_flight flight);
    bit lacks;
    if (is_atomic_op(flight.op.op) && flight.first_access >= 0) begin
      fail($sformatf("the core flushed %0s after its first cache access in cycle %0d", flight.text(),
                     flight.first_access));
    end
    flight.killed = 1;
    flight.kill_cycle = cycle;
    killed_now.push_back(flight);
    lacks = (uses_base(flight.op.op) && flight.base_cycle < 0) ||
        (uses_data(flight.op.op) && flight.data_cycle < 0);
    release_entry(flight, lacks ? cycle + OperandDrainCycles : cycle + 1);

    // a late operand still in flight may be sent within the drain limit
    for (int index = operands.size() - 1; index >= 0; index--) begin
      if (operands[index].owner != flight) continue;
      operands[index].after = null;
      if (!rng.chance(knobs.stale_keep)) operands.delete(index);
      else if (knobs.stale_delay >= 0) operands[index].due = cycle + knobs.stale_delay;
      else operands[index].due = rng.range(int'(cycle), int'(cycle) + OperandDrainCycles);
    end
  endfunction

  function bit hold_met(tb_thread thread, tb_op_t op);
    bit met;
    longint ready;
    met = 1;
    if (op.hold == HoldOlderDone) begin
      foreach (thread.rob[position]) begin
        if (thread.rob[position].done_cycle < 0 || thread.rob[position].done_cycle >= cycle) met = 0;
      end
    end else if (op.hold == HoldOlderIdle) begin
      met = thread.rob.size() == 0;
    end
    if (!met) begin
      thread.hold_met_cycle = -1;
      return 0;
    end
    if (thread.hold_met_cycle < 0) thread.hold_met_cycle = cycle;
    ready = thread.last_dispatch_cycle + 1;
    if (op.hold != HoldNone && thread.hold_met_cycle > ready) ready = thread.hold_met_cycle;
    return cycle >= ready + op.gap;
  endfunction

  function void dispatch(tb_thread thread, credit_t credit);
    int lanes;
    bit first_sq;
    bit second_sq;
    bit two;

    if (!thread.dispatch_enable || thread.next_index >= thread.ops.size()) return;
    if (!hold_met(thread, thread.ops[thread.next_index])) return;
    if (!first_cycle && rng.chance(knobs.dispatch_stall)) return;

    first_sq = is_sq_op(thread.ops[thread.next_index].op);
    two = thread.next_index + 1 < thread.ops.size() &&
        thread.ops[thread.next_index + 1].hold == HoldNone &&
        thread.ops[thread.next_index + 1].gap == 0 && !rng.chance(knobs.lane1_skip);
    second_sq = two && is_sq_op(thread.ops[thread.next_index + 1].op);
    if (two && covers(credit, first_sq, 1, second_sq)) lanes = 2;
    else if (covers(credit, first_sq, 0, 0)) lanes = 1;
    else return;

    for (int lane = 0; lane < lanes; lane++) begin
      tb_flight flight;
      rob_id_t rob_id;
      rob_id = thread.tail_id + rob_id_t'(rng.range(0, knobs.rob_gap));
      if (thread.rob.size() > 0 && int'(rob_id_t'(rob_id - thread.rob[0].rob_id)) >= knobs.rob_window) break;
      flight = new();
      flight.thread = thread.id;
      flight.index = thread.next_index;
      flight.op = thread.ops[thread.next_index];
      flight.rob_id = rob_id;
      flight.dispatch_cycle = cycle;
      dispatch_valid[thread.id][lane] = 1;
      dispatch_op[thread.id][lane] = dispatch_fields(flight);
      lane_flight[thread.id][lane] = flight;
      thread.rob.push_back(flight);
      thread.incarnation[flight.index] = flight;
      if (keep_flights) flights.push_back(flight);
      if (thread.flush_plan.exists(flight.index)) begin
        thread.flush_cycle = cycle + thread.flush_plan[flight.index];
        thread.flush_index = flight.index;
        thread.flush_plan.delete(flight.index);
      end
      if (thread.interrupt_plan.exists(flight.index)) begin
        thread.interrupt_cycle = cycle + thread.interrupt_plan[flight.index];
        thread.interrupt_plan.delete(flight.index);
      end
      thread.tail_id = rob_id + 1;
      thread.next_index++;
      thread.last_dispatch_cycle = cycle;
      thread.hold_met_cycle = -1;
      if (flight.op.op == OpLoad) thread.last_lq_alloc = cycle;
      else thread.last_sq_alloc = cycle;
    end
  endfunction

  function dispatch_op_t dispatch_fields(tb_flight flight);
    dispatch_op_t fields;
    tb_op_t op;
    op = flight.op;
    fields = dispatch_op_t'({rng.next(), rng.next(), rng.next(), rng.next()});
    fields.rob_id = flight.rob_id;
    fields.op = op.op;
    fields.amo_func = op.func;
    fields.fence_pred = op.pred;
    fields.fence_succ = op.succ;
    fields.size = op.size;
    fields.sign = op.sign;
    fields.aq = op.aq;
    fields.rl = op.rl;
    fields.pc = op.pc;
    fields.imm = op.imm;

    // Operands an op does not use are presented valid, as a core marks x0.
    flight.base_wait = uses_base(op.op) ? operand_wait(op.base_delay, knobs.base_late) : 0;
    flight.data_wait = uses_data(op.op) ? operand_wait(op.data_delay, knobs.data_late) : 0;
    if (uses_data(op.op) && op.data_after >= 0) flight.data_wait = 1;
    fields.base_valid = flight.base_wait == 0;
    fields.data_valid = flight.data_wait == 0;
    if (fields.base_valid) begin
      fields.base = uses_base(op.op) ? base_value(op) : '0;
      flight.base_cycle = cycle;
    end
    if (fields.data_valid) begin
      fields.data = uses_data(op.op) ? op.data : '0;
      flight.data_cycle = cycle;
    end
    return fields;
  endfunction

  function void drive_operands();
    int candidates[$];
    int taken[$];
    int port;

    port = 0;
    if (first_cycle && stale_after_reset != null) begin
      present(port, stale_after_reset);
      port++;
    end
    stale_after_reset = null;

    for (int index = operands.size() - 1; index >= 0; index--) begin
      if (operands[index].owner.killed && cycle > operands[index].owner.kill_cycle + OperandDrainCycles) begin
        operands.delete(index);
      end
    end
    foreach (operands[index]) begin
      tb_operand_item item;
      item = operands[index];
      if (item.after != null && item.after.done_cycle >= 0) begin
        item.due = item.after.done_cycle + item.after_delay;
        if (item.owner.op.data_add) begin
          item.owner.op.data += item.after.value;
          item.owner.op.data_add = 0;
        end
        item.after = null;
      end
    end
    foreach (operands[index]) if (operands[index].due <= cycle) candidates.push_back(index);
    for (int index = candidates.size() - 1; index > 0; index--) begin
      int other;
      int swap;
      other = rng.range(0, index);
      swap = candidates[index];
      candidates[index] = candidates[other];
      candidates[other] = swap;
    end
    foreach (candidates[position]) begin
      tb_operand_item item;
      bit clash;
      if (port >= OperandPorts) break;
      item = operands[candidates[position]];
      clash = 0;
      for (int other = 0; other < port; other++) begin
        if (operand[other].tag.sq == item.owner.tag.sq && operand[other].tag.index == item.owner.tag.index &&
            operand[other].kind == item.kind) clash = 1;
      end
      if (clash) continue;
      present(port, item);
      taken.push_back(candidates[position]);
      port++;
    end
    taken.rsort();
    foreach (taken[position]) operands.delete(taken[position]);
  endfunction

  function void present(int port, tb_operand_item item);
    tb_flight owner;
    owner = item.owner;
    operand_valid[port] = 1;
    operand[port].tag = owner.tag;
    operand[port].thread = thread_t'(owner.thread);
    operand[port].kind = item.kind;
    operand[port].value = item.kind == OperandBase ? base_value(owner.op) : owner.op.data;
    if (verbose > 0) note($sformatf("operand port %0d %0s for %0s%0s", port, item.kind == OperandBase ? "base" : "data",
                                    owner.text(), owner.killed ? " (killed)" : ""));
    if (owner.killed) begin
      threads[owner.thread].dropped_expected++;
      owner.stale_operands++;
    end else if (item.kind == OperandBase) begin
      owner.base_cycle = cycle;
    end else begin
      owner.data_cycle = cycle;
    end
  endfunction

  // SAMPLE
  function void sample(alloc_tag_t [NumThreads-1:0][LanesPerThread-1:0] tags,
                       logic [LoadPipes-1:0] wb_valid, load_wb_t [LoadPipes-1:0] wb,
                       logic [NumThreads-1:0] complete_valid,
                       completion_t [NumThreads-1:0] complete,
                       logic [NumThreads-1:0] replay_valid, replay_req_t [NumThreads-1:0] replay,
                       logic [NumThreads-1:0] atomic_busy, status_t [NumThreads-1:0] status,
                       credit_t [NumThreads-1:0] credit);
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int lane = 0; lane < LanesPerThread; lane++) begin
        if (lane_flight[thread][lane] != null) take_tag(lane_flight[thread][lane], tags[thread][lane]);
      end
    end
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (wb_valid[pipe]) writeback(pipe, wb[pipe]);
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (complete_valid[thread]) completion(threads[thread], complete[thread]);
      if (replay_valid[thread]) begin
        threads[thread].replay_pending = 1;
        threads[thread].replay_id = replay[thread].rob_id;
        threads[thread].replay_cycle = cycle;
        if (verbose > 0) note($sformatf("replay request thread %0d ROB %h reason %0d", thread,
                                        replay[thread].rob_id, replay[thread].reason));
      end
    end
    check_credits(status, credit);
  endfunction

  function void take_tag(tb_flight flight, alloc_tag_t tag);
    int index;
    bit queue_sq;
    index = int'(tag.index);
    queue_sq = is_sq_op(flight.op.op);
    flight.tag = tag;
    if (verbose > 0) note($sformatf("dispatch %0s base %0d data %0d", flight.text(), flight.base_wait,
                                    flight.data_wait));
    if (tag.sq != queue_sq) begin
      fail($sformatf("%0s got a tag for the %0s", flight.text(), tag.sq ? "SQ" : "LQ"));
    end
    if (queue_sq) begin
      if (index >= SqEntries) fail($sformatf("%0s: SQ index out of range", flight.text()));
      if (sq_owner[index] != null) begin
        fail($sformatf("%0s allocated SQ %0d, still held by %0s", flight.text(), index,
                       sq_owner[index].text()));
      end
      if (cycle < sq_free_at[index]) begin
        fail($sformatf("%0s allocated SQ %0d %0d cycles before its release (drain hold or commit)",
                       flight.text(), index, sq_free_at[index] - cycle));
      end
      if (sq_gen[index] >= 0 && int'(tag.gen) == sq_gen[index]) begin
        fail($sformatf("%0s: SQ %0d generation did not toggle", flight.text(), index));
      end
      sq_owner[index] = flight;
      sq_gen[index] = int'(tag.gen);
    end else begin
      if (lq_owner[index] != null) begin
        fail($sformatf("%0s allocated LQ %0d, still held by %0s", flight.text(), index,
                       lq_owner[index].text()));
      end
      if (cycle < lq_free_at[index]) begin
        fail($sformatf("%0s allocated LQ %0d %0d cycles before its release (drain hold or commit)",
                       flight.text(), index, lq_free_at[index] - cycle));
      end
      if (lq_gen[index] >= 0 && int'(tag.gen) == lq_gen[index]) begin
        fail($sformatf("%0s: LQ %0d generation did not toggle", flight.text(), index));
      end
      lq_owner[index] = flight;
      lq_gen[index] = int'(tag.gen);
    end

    if (flight.base_wait > 0) schedule(flight, OperandBase, flight.base_wait);
    if (flight.data_wait > 0) schedule(flight, OperandData, flight.data_wait);
    if (flight.data_wait > 0 && flight.op.data_after >= 0) begin
      tb_operand_item item;
      item = operands[$];
      item.after = threads[flight.thread].incarnation[flight.op.data_after];
      item.after_delay = flight.op.data_delay > 0 ? flight.op.data_delay : 1;
      item.due = longint'(1) << 62;
    end
  endfunction

  function void schedule(tb_flight flight, operand_kind_e kind, int wait_cycles);
    tb_operand_item item;
    item = new();
    item.owner = flight;
    item.kind = kind;
    item.due = cycle + wait_cycles;
    operands.push_back(item);
  endfunction

  function tb_flight killed_entry(bit queue_sq, int index);
    foreach (killed_now[position]) begin
      if (killed_now[position].tag.sq == queue_sq && int'(killed_now[position].tag.index) == index) begin
        return killed_now[position];
      end
    end
    return null;
  endfunction

  function void writeback(int pipe, load_wb_t wb);
    tb_flight flight;
    tb_thread thread;
    thread = threads[wb.thread];
    if (wb.cause == ExcNone) thread.wb_ok++;
    else thread.wb_exception++;
    flight = lq_owner[wb.lq_index];
    if (flight == null) begin
      if (killed_entry(0, int'(wb.lq_index)) != null) return;
      fail($sformatf("pipe %0d writes back thread %0d ROB %h LQ %0d, which holds no live load", pipe,
                     wb.thread, wb.rob_id, wb.lq_index));
      return;
    end
    if (flight.thread != int'(wb.thread) || flight.rob_id != wb.rob_id) begin
      fail($sformatf("pipe %0d writes back thread %0d ROB %h for LQ %0d, which holds %0s", pipe,
                     wb.thread, wb.rob_id, wb.lq_index, flight.text()));
    end
    if (flight.done_cycle >= 0) begin
      fail($sformatf("%0s written back again on pipe %0d (first in cycle %0d)", flight.text(), pipe,
                     flight.done_cycle));
    end
    if (flight.base_cycle < 0) begin
      fail($sformatf("%0s written back before its base operand was presented", flight.text()));
    end else if (cycle < flight.base_cycle + 4) begin
      fail($sformatf("%0s written back %0d cycles after its base, earlier than the pipeline allows",
                     flight.text(), cycle - flight.base_cycle));
    end
    if (wb.cause != ExcNone && wb.data != 0) begin
      fail($sformatf("%0s written back with cause %0d and nonzero data", flight.text(), wb.cause));
    end
    if (verbose > 0) note($sformatf("writeback pipe %0d %0s data %h cause %0d", pipe, flight.text(), wb.data, wb.cause));
    if (thread.keep_done) thread.done_log.push_back('{cycle, 0, wb.rob_id, wb.data, wb.cause});
    flight.done_cycle = cycle;
    flight.value = wb.data;
    flight.cause = wb.cause;
    flight.tval = wb.tval;
  endfunction

  function void completion(tb_thread thread, completion_t complete);
    tb_flight flight;
    thread.completions++;
    flight = sq_owner[complete.sq_index];
    if (flight == null) begin
      if (killed_entry(1, int'(complete.sq_index)) != null) return;
      fail($sformatf("thread %0d completes ROB %h SQ %0d, which holds no live op", thread.id,
                     complete.rob_id, complete.sq_index));
      return;
    end
    if (flight.thread != thread.id || flight.rob_id != complete.rob_id) begin
      fail($sformatf("thread %0d completes ROB %h for SQ %0d, which holds %0s", thread.id,
                     complete.rob_id, complete.sq_index, flight.text()));
    end
    if (flight.done_cycle >= 0) begin
      fail($sformatf("%0s completed again (first in cycle %0d)", flight.text(), flight.done_cycle));
    end
    if (complete.data != 0 && !(is_atomic_op(flight.op.op) && complete.cause == ExcNone)) begin
      fail($sformatf("%0s completed with nonzero data %h", flight.text(), complete.data));
    end
    if (is_atomic_op(flight.op.op)) check_atomic_completion(thread, flight, complete);
    if (flight.op.op == OpStore) begin
      if (flight.base_cycle < 0 || cycle < flight.base_cycle + 5) begin
        fail($sformatf("%0s completed %0d cycles after its base, earlier than its violation search",
                       flight.text(), cycle - flight.base_cycle));
      end
      if (complete.cause == ExcNone && (flight.data_cycle < 0 || cycle <= flight.data_cycle)) begin
        fail($sformatf("%0s completed before its data was presented", flight.text()));
      end
      if (complete.cause == ExcNone) thread.store_completions_ok++;
    end else if (is_fence_op(flight.op.op)) begin
      if (flight.head_cycle < 0 || flight.head_cycle > cycle) begin
        fail($sformatf("%0s completed before the ROB head named it", flight.text()));
      end
      if (fence_orders_stores(flight.op) &&
          (!thread.drain.all_written() || thread.drain.last_write_cycle >= cycle)) begin
        fail($sformatf("%0s completed with %0d older stores not yet written to the cache",
                       flight.text(), thread.drain.pending()));
      end
    end
    if (verbose > 0) note($sformatf("complete %0s cause %0d", flight.text(), complete.cause));
    if (thread.keep_done) thread.done_log.push_back('{cycle, 1, complete.rob_id, complete.data, complete.cause});
    flight.done_cycle = cycle;
    flight.value = complete.data;
    flight.cause = complete.cause;
    flight.tval = complete.tval;
  endfunction

  // A thread below its reserve (its half in strict mode) must get a credit
  // for one more entry within two cycles of the free. Status is registered,
  // so the check waits for four quiet cycles without an allocation.
  function void check_credits(status_t [NumThreads-1:0] status, credit_t [NumThreads-1:0] credit);
    int lq_limit;
    int sq_limit;
    lq_limit = strict_mode ? LqEntries / NumThreads : LqReserve;
    sq_limit = strict_mode ? SqEntries / NumThreads : SqReserve;
    foreach (threads[index]) begin
      tb_thread thread;
      thread = threads[index];
      if (int'(status[index].lq) < lq_limit && cycle - thread.last_lq_alloc > 2) thread.low_lq_cycles++;
      else thread.low_lq_cycles = 0;
      if (int'(status[index].sq) < sq_limit && cycle - thread.last_sq_alloc > 2) thread.low_sq_cycles++;
      else thread.low_sq_cycles = 0;
      if (!mode_settled) continue;
      if (thread.low_lq_cycles >= 4 && !credit[index].lq_one) begin
        fail($sformatf("thread %0d holds %0d LQ entries, below %0d, and has no LQ credit", index,
                       status[index].lq, lq_limit));
      end
      if (thread.low_sq_cycles >= 4 && !credit[index].sq_one) begin
        fail($sformatf("thread %0d holds %0d SQ entries, below %0d, and has no SQ credit", index,
                       status[index].sq, sq_limit));
      end
    end
  endfunction

  // ATOMICS
  function bit overlaps(tb_op_t first, tb_op_t second);
    return first.va < second.va + longint'(size_bytes(second.size)) &&
        second.va < first.va + longint'(size_bytes(first.size));
  endfunction

  function bit [LineBytes-1:0] access_mask(longint unsigned address, mem_size_e size);
    bit [LineBytes-1:0] mask;
    mask = '0;
    for (int index = 0; index < size_bytes(size); index++) mask[int'(address & (LineBytes - 1)) + index] = 1'b1;
    return mask;
  endfunction

  // A committed load whose youngest older overlapping op is an AMO or SC was
  // written back after that op completed. A load that passed the atomic
  // before its address was known is replayed, so only commits are judged.
  function void check_atomic_wait(tb_thread thread, tb_flight load);
    for (int index = load.index - 1; index >= 0 && index >= load.index - 64; index--) begin
      tb_flight older;
      if (!thread.incarnation.exists(index)) continue;
      older = thread.incarnation[index];
      if (!(older.op.op inside {OpStore, OpSc, OpAmo}) || !overlaps(older.op, load.op)) continue;
      if (older.op.op != OpStore && (older.done_cycle < 0 || older.done_cycle >= load.done_cycle)) begin
        fail($sformatf("%0s committed with its writeback in cycle %0d, not after the completion of the older %0s (cycle %0d)",
                       load.text(), load.done_cycle, older.text(), older.done_cycle));
      end
      break;
    end
  endfunction

  function bit live_lr(int thread, longint unsigned va);
    foreach (threads[thread].rob[index]) begin
      if (threads[thread].rob[index].op.op == OpLr && threads[thread].rob[index].op.va == va) return 1;
    end
    return 0;
  endfunction

  function void check_atomic_completion(tb_thread thread, tb_flight flight, completion_t complete);
    if (complete.cause != ExcNone) begin
      if (flight.first_access >= 0) begin
        fail($sformatf("%0s raised cause %0d after a cache access in cycle %0d", flight.text(),
                       complete.cause, flight.first_access));
      end
      return;
    end
    if (flight.base_cycle < 0 || cycle < flight.base_cycle + 5) begin
      fail($sformatf("%0s completed %0d cycles after its base, earlier than its violation search",
                     flight.text(), cycle - flight.base_cycle));
    end
    if (uses_data(flight.op.op) && (flight.data_cycle < 0 || cycle <= flight.data_cycle)) begin
      fail($sformatf("%0s completed before its data was presented", flight.text()));
    end
    if (flight.head_cycle < 0) fail($sformatf("%0s completed before it was the ROB head", flight.text()));
    if (flight.op.op == OpSc && complete.data > 1) begin
      fail($sformatf("%0s completed with %h, not 0 or 1", flight.text(), complete.data));
    end
  endfunction

  function longint unsigned pa_of(int thread, longint unsigned va);
    if (tlb == null || !tlb.spaces[thread].pages.exists(va >> PageBits)) return '1;
    return (tlb.spaces[thread].pages[va >> PageBits].ppn << PageBits) | (va & (PageBytes - 1));
  endfunction

  function tb_flight atomic_at(int thread, longint unsigned pa);
    foreach (threads[thread].rob[index]) begin
      tb_flight flight;
      flight = threads[thread].rob[index];
      if (is_atomic_op(flight.op.op) && (pa_of(thread, flight.op.va) >> WordOffW) == (pa >> WordOffW)) return flight;
    end
    return null;
  endfunction

  // A cache read of a thread on the word of its live atomic. Need-writable
  // marks an AMO or SC. An LR may read without it, so a plain read counts for
  // an LR only at the ROB head.
  function string atomic_read(int thread, longint unsigned pa, bit need_writable);
    tb_flight flight;
    flight = atomic_at(thread, pa);
    if (need_writable && flight == null) begin
      return $sformatf("need-writable read of thread %0d at PA %h with no live AMO or SC on that word", thread, pa);
    end
    if (flight == null) return "";
    if (!need_writable && !(flight.op.op == OpLr && threads[thread].rob[0] == flight && flight.done_cycle < 0)) return "";
    if (!need_writable) begin
      // A younger load anywhere in the word may be the reader, even one whose bytes
      // miss the LR's, because reads are matched to atomics by word.
      foreach (threads[thread].rob[index]) begin
        if (threads[thread].rob[index].op.op == OpLoad && threads[thread].rob[index].done_cycle < 0 &&
            (pa_of(thread, threads[thread].rob[index].op.va) >> WordOffW) == (pa >> WordOffW)) return "";
      end
    end
    if (threads[thread].rob[0] != flight) return $sformatf("%0s read the cache while not at the ROB head", flight.text());
    if (flight.first_access < 0) flight.first_access = cycle;
    flight.last_read = cycle;
    flight.pa = pa;
    return "";
  endfunction

  // An uncommitted atomic of the thread that has read the line.
  function bit atomic_on_line(int thread, longint unsigned line);
    foreach (threads[thread].rob[index]) begin
      tb_flight flight;
      flight = threads[thread].rob[index];
      if (is_atomic_op(flight.op.op) && flight.first_access >= 0 && (pa_of(thread, flight.op.va) >> LineOffW) == line) return 1;
    end
    return 0;
  endfunction

  function tb_flight atomic_for_write(int thread, line_addr_t line, bit [LineBytes-1:0] mask);
    foreach (threads[thread].rob[index]) begin
      tb_flight flight;
      flight = threads[thread].rob[index];
      if (!(flight.op.op inside {OpSc, OpAmo}) || flight.first_access < 0) continue;
      if ((pa_of(thread, flight.op.va) >> LineOffW) != longint'(line)) continue;
      if (access_mask(flight.op.va, flight.op.size) == mask) return flight;
    end
    return null;
  endfunction

  // The bytes an AMO or SC writes, from the line as it was before the write.
  function string atomic_write(tb_flight flight, bit [LineW-1:0] old_line, bit [LineBytes-1:0] mask,
                               bit [LineW-1:0] data, bit effective);
    longint unsigned old;
    longint unsigned expected;
    longint unsigned seen;
    int offset;
    int bytes;
    offset = int'(flight.op.va & (LineBytes - 1));
    bytes = size_bytes(flight.op.size);
    old = 0;
    seen = 0;
    for (int index = 0; index < bytes; index++) begin
      old[8*index+:8] = old_line[8*(offset+index)+:8];
      seen[8*index+:8] = data[8*(offset+index)+:8];
    end
    expected = flight.op.op == OpAmo ? blsu_ref_amo_result(func_bits(flight.op), old, flight.op.data, bytes) :
        flight.op.data;
    if (bytes < 8) expected &= (64'd1 << (8 * bytes)) - 1;
    if (seen != expected) begin
      return $sformatf("%0s writes %h over %h, where %h is right", flight.text(), seen, old, expected);
    end
    if (flight.first_access < 0) return $sformatf("%0s writes the cache without a read before", flight.text());
    if (effective) begin
      flight.atomic_writes++;
      flight.write_cycle = cycle;
    end
    if (verbose > 0) note($sformatf("atomic write %0s %h over %h%0s", flight.text(), seen, old, effective ? "" : " refused"));
    return "";
  endfunction

  // Atomic-busy from the first access through the commit, and the writes of
  // each committed atomic counted.
  function void check_atomic_cycle(logic [NumThreads-1:0] busy);
    foreach (threads[thread]) begin
      tb_flight started;
      bit committed_now;
      bit may_start;
      started = null;
      committed_now = 0;
      may_start = threads[thread].rob.size() > 0 && is_atomic_op(threads[thread].rob[0].op.op) &&
          threads[thread].rob[0].done_cycle < 0;
      foreach (threads[thread].rob[index]) begin
        if (is_atomic_op(threads[thread].rob[index].op.op) && threads[thread].rob[index].first_access >= 0) begin
          started = threads[thread].rob[index];
        end
      end
      foreach (atomic_checks[index]) begin
        if (atomic_checks[index].thread == thread && atomic_checks[index].commit_cycle == cycle &&
            atomic_checks[index].first_access >= 0) committed_now = 1;
      end
      if (started != null && !busy[thread]) begin
        fail($sformatf("atomic_busy_o low for %0s, between its first access in cycle %0d and its commit",
                       started.text(), started.first_access));
      end
      if (busy[thread] && started == null && !committed_now && !may_start) begin
        fail($sformatf("atomic_busy_o high for thread %0d with no atomic between its first access and its commit",
                       thread));
      end
    end
    foreach (atomic_checks[index]) begin
      tb_flight flight;
      int expected;
      flight = atomic_checks[index];
      expected = flight.op.op == OpAmo || (flight.op.op == OpSc && flight.value == 0) ? 1 : 0;
      if (flight.atomic_writes != expected) begin
        fail($sformatf("%0s (result %h) made %0d effective cache writes by its commit in cycle %0d, where %0d is right",
                       flight.text(), flight.value, flight.atomic_writes, flight.commit_cycle, expected));
      end
    end
    atomic_checks.delete();
  endfunction

  // LR RESERVATION
  // Each thread's reservation follows the rule of the specification: an LR that
  // hits sets it on its line at its read, and a notice accepted on the line, the
  // other thread's write to the line answered done, a mode switch and the
  // thread's SC clear it, a clear winning over a set of the same cycle. No flush
  // clears it. A read that hits on the word of an LR at the ROB head is taken as
  // the LR's read. A plain read can also be a younger load's, so it is kept as a
  // candidate unless a need-writable read of the LR hits as well.
  function void reservation_read(int thread, longint unsigned pa, bit need_writable, longint read_cycle);
    tb_flight head;
    tb_reservation_event_t event_item;
    if (threads[thread].rob.size() == 0) return;
    head = threads[thread].rob[0];
    if (head.op.op != OpLr || head.done_cycle >= 0) return;
    if ((pa_of(thread, head.op.va) >> WordOffW) != (pa >> WordOffW)) return;
    event_item.cycle = read_cycle;
    event_item.set = 1;
    event_item.line = pa >> LineOffW;
    event_item.by_write = 0;
    event_item.sure = need_writable;
    event_item.lr = head;
    reservation_log[thread].push_back(event_item);
    // LRs without an SC would grow the log without end, and old ones are superseded
    if (reservation_log[thread].size() > 1024) void'(reservation_log[thread].pop_front());
  endfunction

  // Only clears of the line of an LR that has read or is still to read can matter.
  // A write's clear is logged a cycle ahead, before the read of that cycle.
  function void reservation_clear(int thread, longint at, longint unsigned line, bit by_write);
    tb_reservation_event_t event_item;
    bit relevant;
    relevant = 0;
    foreach (reservation_log[thread][index]) begin
      if (reservation_log[thread][index].set && reservation_log[thread][index].line == line) relevant = 1;
    end
    if (threads[thread].rob.size() > 0 && threads[thread].rob[0].op.op == OpLr &&
        (pa_of(thread, threads[thread].rob[0].op.va) >> LineOffW) == line) relevant = 1;
    if (!relevant) return;
    event_item.cycle = at;
    event_item.set = 0;
    event_item.line = line;
    event_item.by_write = by_write;
    event_item.sure = 0;
    event_item.lr = null;
    reservation_log[thread].push_back(event_item);
  endfunction

  function void reservation_clear_all(int thread);
    reservation_log[thread].delete();
  endfunction

  // The outcome of an SC from the reservation in the cycle after its last cache
  // read (or its completion without one). The latest LR that read before it and
  // completed without an exception set the reservation. Each candidate read of
  // that LR gives an outcome, and the SC's is open only when they disagree, or
  // when the other thread's write was answered done in the cycle of the LR's
  // read, which the rule does not place before or after the set.
  function int judge_sc(int thread, tb_flight sc, output string reason);
    tb_reservation_event_t log_items[$];
    longint read_at;
    longint unsigned line;
    tb_flight lr;
    int holds;
    int cleared;
    int open;
    bit sure;
    string why;
    log_items = reservation_log[thread];
    reservation_log[thread].delete();
    sc_judged++;
    read_at = sc.last_read >= 0 ? sc.last_read : cycle;
    line = pa_of(thread, sc.op.va) >> LineOffW;
    lr = null;
    foreach (log_items[index]) begin
      if (log_items[index].set && log_items[index].cycle < read_at && log_items[index].lr.done_cycle >= 0 &&
          log_items[index].lr.cause == ExcNone) lr = log_items[index].lr;
    end
    if (lr == null) begin
      reason = $sformatf("no LR has read since the thread's last SC or mode switch, so the SC reading in cycle %0d must fail",
                         read_at);
      return ScFails;
    end

    // each candidate read of the LR
    holds = 0;
    cleared = 0;
    open = 0;
    why = "";
    sure = 0;
    foreach (log_items[index]) begin
      if (log_items[index].set && log_items[index].lr == lr && log_items[index].cycle < read_at && log_items[index].sure) sure = 1;
    end
    foreach (log_items[index]) begin
      bit clear_found;
      bit clear_open;
      if (!log_items[index].set || log_items[index].lr != lr || log_items[index].cycle >= read_at) continue;
      if (sure && !log_items[index].sure) continue;
      if (log_items[index].line != line) begin
        cleared++;
        why = $sformatf("the reservation of %0s is on line %h, not the SC's line", lr.text(),
                        log_items[index].line << LineOffW);
        continue;
      end
      clear_found = 0;
      clear_open = 0;
      foreach (log_items[later]) begin
        if (log_items[later].set || log_items[later].line != line) continue;
        if (log_items[later].cycle < log_items[index].cycle || log_items[later].cycle > read_at + 1) continue;
        if (log_items[later].cycle == log_items[index].cycle && log_items[later].by_write) begin
          clear_open = 1;
        end else if (!clear_found) begin
          clear_found = 1;
          why = $sformatf("%0s in cycle %0d cleared the reservation that %0s set in cycle %0d, by the cycle after the SC's read in cycle %0d",
                          log_items[later].by_write ? "the other thread's write answered done" : "a notice accepted",
                          log_items[later].cycle, lr.text(), log_items[index].cycle, read_at);
        end
      end
      if (clear_found) cleared++;
      else if (clear_open) open++;
      else holds++;
    end

    if (open > 0 || (holds > 0 && cleared > 0)) begin
      sc_open++;
      reason = "the rule leaves the outcome open";
      note($sformatf("%0s: outcome open (%0d candidate LR reads keep the reservation, %0d clear it, %0d meet a write done in the read cycle)",
                     sc.text(), holds, cleared, open));
      return ScOpen;
    end
    if (holds > 0) begin
      reason = $sformatf("the reservation of %0s holds at the SC's read in cycle %0d, so the SC must succeed", lr.text(), read_at);
      return ScSucceeds;
    end
    reason = $sformatf("%0s, so the SC must fail", why);
    return ScFails;
  endfunction

  // RESET
  // The core is reset with the block. Each thread restarts at its oldest
  // uncommitted op. One late operand of the old state may be sent in the first
  // cycle after reset, where it must be dropped.
  function void block_reset();
    tb_operand_item keep;
    keep = null;
    if (operands.size() > 0) keep = operands[rng.range(0, operands.size() - 1)];
    foreach (threads[index]) begin
      tb_thread thread;
      thread = threads[index];
      if (thread.rob.size() > 0) thread.next_index = thread.rob[0].index;
      foreach (thread.rob[position]) thread.rob[position].killed = 1;
      thread.rob.delete();
      thread.tail_id = rob_id_t'(rng.next());
      thread.hold_met_cycle = -1;
      thread.replay_pending = 0;
      thread.flush_cycle = -1;
      thread.interrupt_cycle = -1;
      thread.clear_counts();
      thread.drain.clear();
    end
    operands.delete();
    atomic_checks.delete();
    lr_line = '{default: -1};
    foreach (reservation_log[thread]) reservation_log[thread].delete();
    stale_after_reset = keep;
    forget_entries();
  endfunction
endclass
