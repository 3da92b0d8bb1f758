// Interrupt sweeps over compiled programs and flush-to-quiet measurement.

import "DPI-C" function int blsu_iss_flow_count();
import "DPI-C" function void blsu_iss_flow_get(input int index, output int is_return,
                                               output longint pc, output longint target,
                                               output int position);
import "DPI-C" function string blsu_iss_dir();

localparam int SweepPrefixOps = 12;  // ops of every run ahead of the window
localparam int SweepLeadOps = 2;  // window ops before the call
localparam int SweepTailOps = 2;  // window ops after the return
localparam int SweepSuffixOps = 12;
localparam int SweepOtherMargin = 4;
localparam int SweepQuietBound = 200;

// One program trace with its calls and returns.
class sweep_trace;
  string name;
  tb_op_t ops[$];
  longint unsigned init_addr[$];
  longint unsigned init_value[$];
  bit flow_return[$];
  int flow_position[$];
  longint unsigned flow_pc[$];
endclass

// SWEEP STATE
sweep_trace sweep_programs[NumThreads];
int sweep_first[NumThreads];  // first trace op of each thread's run
tb_op_t sweep_segment[NumThreads][$];
longint unsigned sweep_memory[longint unsigned];  // PA doubleword at the start of a run
line_state_e sweep_lines[longint unsigned];
longint unsigned sweep_expected[NumThreads][longint unsigned];
tb_done_t sweep_reference[NumThreads][$];  // cycles counted from the reset release
longint sweep_release;

// TRACE
function automatic sweep_trace sweep_load(string name);
  sweep_trace trace;
  string path;
  int count;
  trace = new();
  trace.name = name;
  path = {blsu_iss_dir(), "/", name, ".trace"};
  count = blsu_iss_open(path);
  if (count <= 0) begin
    fail($sformatf("trace %0s did not open or holds no op", path));
    return trace;
  end

  for (int index = 0; index < count; index++) begin
    int is_store;
    int size;
    int is_signed;
    longint pc;
    longint addr;
    longint value;
    mem_size_e code;
    tb_op_t op;
    blsu_iss_op_get(index, is_store, pc, addr, size, is_signed, value);
    code = size == 1 ? SizeByte : size == 2 ? SizeHalf : size == 4 ? SizeWord : SizeDouble;
    if (is_store != 0) begin
      op = env.store(addr, code, value);
    end else begin
      op = env.load(addr, code, 1'(is_signed));
      op.trace_check = 1;
      op.trace_value = value;
    end
    op.pc = pc;
    trace.ops.push_back(op);
  end

  for (int index = 0; index < blsu_iss_init_count(); index++) begin
    longint addr;
    longint value;
    blsu_iss_init_get(index, addr, value);
    trace.init_addr.push_back(addr);
    trace.init_value.push_back(value);
  end

  for (int index = 0; index < blsu_iss_flow_count(); index++) begin
    int is_return;
    int position;
    longint pc;
    longint target;
    blsu_iss_flow_get(index, is_return, pc, target, position);
    trace.flow_return.push_back(1'(is_return));
    trace.flow_position.push_back(position);
    trace.flow_pc.push_back(pc);
  end
  if (trace.flow_pc.size() == 0) fail($sformatf("trace %0s holds no call or return", path));
  return trace;
endfunction

// The first call, in the order of returns, whose callee runs between
// span_min and span_max memory ops, calls on itself, and both stores and
// loads. Its stores hold the saved registers and its loads restore them.
function automatic void sweep_find_call(sweep_trace trace, int span_min, int span_max,
                                        output int call_at, output int return_at,
                                        output longint unsigned call_pc);
  int open[$];
  call_at = -1;
  return_at = -1;
  call_pc = 0;
  foreach (trace.flow_return[index]) begin
    int caller;
    int span;
    int loads;
    int stores;
    if (!trace.flow_return[index]) begin
      open.push_back(index);
      continue;
    end
    if (open.size() == 0) continue;
    caller = open.pop_back();
    span = trace.flow_position[index] - trace.flow_position[caller];
    if (span < span_min || span > span_max || index - caller < 2) continue;
    if (trace.flow_position[caller] < SweepPrefixOps + SweepLeadOps) continue;
    if (trace.flow_position[index] + SweepTailOps + SweepSuffixOps > trace.ops.size()) continue;
    loads = 0;
    stores = 0;
    for (int op = trace.flow_position[caller]; op < trace.flow_position[index]; op++) begin
      if (trace.ops[op].op == OpLoad) loads++;
      else stores++;
    end
    if (loads == 0 || stores == 0) continue;
    call_at = trace.flow_position[caller];
    return_at = trace.flow_position[index];
    call_pc = trace.flow_pc[caller];
    return;
  end
endfunction

// MEMORY IMAGES
function automatic void sweep_map(int thread, longint unsigned va, ref bit mapped[longint unsigned]);
  if (mapped.exists(va >> PageBits)) return;
  void'(env.map_page(thread, va & ~longint'(PageBytes - 1), PageOk));
  mapped[va >> PageBits] = 1;
endfunction

function automatic longint unsigned sweep_merge(longint unsigned word, tb_op_t op);
  int offset;
  offset = int'(op.va & (WordBytes - 1));
  for (int index = 0; index < size_bytes(op.size); index++) begin
    word[8*(offset+index)+:8] = op.data[8*index+:8];
  end
  return word;
endfunction

// Pages, initial doublewords and the stores ahead of the thread's first op,
// so memory holds what the trace says it holds at that op.
function automatic void sweep_place(int thread, int last);
  sweep_trace trace;
  bit mapped[longint unsigned];
  trace = sweep_programs[thread];
  foreach (trace.init_addr[index]) sweep_map(thread, trace.init_addr[index], mapped);
  for (int index = 0; index < last; index++) sweep_map(thread, trace.ops[index].va, mapped);

  foreach (trace.init_addr[index]) begin
    env.set_dword(env.translate(thread, trace.init_addr[index]), trace.init_value[index]);
  end
  for (int index = 0; index < sweep_first[thread]; index++) begin
    longint unsigned pa;
    if (trace.ops[index].op != OpStore) continue;
    pa = env.translate(thread, trace.ops[index].va) & ~longint'(WordBytes - 1);
    env.set_dword(pa, sweep_merge(env.memory.get_dword(pa), trace.ops[index]));
  end
endfunction

function automatic void sweep_snapshot();
  sweep_memory.delete();
  sweep_lines.delete();
  foreach (env.pa_pages[index]) begin
    for (int line = 0; line < LinesPerPage; line++) begin
      longint unsigned address;
      address = (env.pa_pages[index] << (PageBits - LineOffW)) + longint'(line);
      sweep_lines[address] = env.l1.line_state(address);
    end
    for (int word = 0; word < PageBytes / WordBytes; word++) begin
      longint unsigned pa;
      pa = (env.pa_pages[index] << PageBits) + longint'(word * WordBytes);
      sweep_memory[pa] = env.memory.get_dword(pa);
    end
  end
endfunction

// Memory after the thread's run, from the trace's own stores.
function automatic void sweep_expect(int thread);
  sweep_expected[thread].delete();
  foreach (sweep_segment[thread][index]) begin
    tb_op_t op;
    longint unsigned pa;
    op = sweep_segment[thread][index];
    if (op.op != OpStore) continue;
    pa = env.translate(thread, op.va) & ~longint'(WordBytes - 1);
    if (!sweep_expected[thread].exists(pa)) sweep_expected[thread][pa] = sweep_memory[pa];
    sweep_expected[thread][pa] = sweep_merge(sweep_expected[thread][pa], op);
  end
endfunction

function automatic void sweep_compare_trace(int thread, string where);
  foreach (sweep_memory[pa]) begin
    longint unsigned expected;
    longint unsigned seen;
    if (env.l1.page_thread[pa >> PageBits] != thread) continue;
    expected = sweep_expected[thread].exists(pa) ? sweep_expected[thread][pa] : sweep_memory[pa];
    seen = env.memory.get_dword(pa);
    if (seen != expected) begin
      fail($sformatf("%0s: thread %0d memory at PA %h holds %h, the %0s trace gives %h", where,
                     thread, pa, seen, sweep_programs[thread].name, expected));
      return;
    end
  end
endfunction

// RUNS
// Every run starts from a reset of the block with the same memory, line
// states, empty TLBs and generator state, so a run repeats the reference run
// exactly up to its interrupt.
task automatic sweep_restart(int seed, int swept, longint interrupt_at);
  reset_assert_request = 1;
  @(cycle_done);
  wait_cycles(1);

  foreach (sweep_lines[line]) env.l1.set_line(line, sweep_lines[line]);
  foreach (sweep_memory[pa]) env.set_dword(pa, sweep_memory[pa]);
  env.l1.notices.delete();
  env.l1.inval_valid = 0;
  env.l1.inval_taken = 0;
  foreach (env.tlb.spaces[thread]) begin
    env.tlb.spaces[thread].cached.delete();
    env.tlb.spaces[thread].walk_busy = '{default: 0};
  end

  rng = new(longint'(seed));
  env.core.operands.delete();
  env.core.stale_after_reset = null;
  env.core.flights.delete();
  foreach (env.core.threads[thread]) begin
    tb_thread th;
    th = env.core.threads[thread];
    th.ops = sweep_segment[thread];
    th.next_index = 0;
    th.incarnation.delete();
    th.tail_id = rob_id_t'(rng.next());
    th.dispatch_enable = 1;
    th.interrupt_plan.delete();
    th.flush_plan.delete();
    th.interrupt_taken = -1;
    th.interrupt_hold = thread == swept;
    th.keep_done = 1;
    th.done_log.delete();
  end

  sweep_release = cycle + 1;
  if (interrupt_at >= 0) env.core.threads[swept].interrupt_cycle = sweep_release + interrupt_at;
  reset_release_request = 1;
  @(cycle_done);
endtask

// Quiet, every committed store written, memory as the model and the traces have it.
task automatic sweep_settle(string where);
  int waited;
  waited = 0;
  while (!(status_o[0].quiet && status_o[1].quiet && env.l1.outstanding() == 0 &&
           env.core.operands.size() == 0)) begin
    @(cycle_done);
    if (++waited > 4000) begin
      fail($sformatf("%0s: block not quiet 4000 cycles after the last commit", where));
    end
  end
  for (int thread = 0; thread < NumThreads; thread++) begin
    if (status_o[thread].lq != 0 || status_o[thread].sq != 0 || status_o[thread].csb != 0 ||
        status_o[thread].mshr != 0 || status_o[thread].rq != 0) begin
      fail($sformatf("%0s: thread %0d status %p at the end", where, thread, status_o[thread]));
    end
  end
  env.check_drained();
  env.compare_memory();
  for (int thread = 0; thread < NumThreads; thread++) sweep_compare_trace(thread, where);
endtask

// A run must repeat the reference run in every writeback and completion
// before its interrupt, or its interrupt did not land where the sweep says.
function automatic void sweep_same_prefix(int thread, longint interrupt_at, string where);
  tb_thread th;
  int position;
  th = env.core.threads[thread];
  position = 0;
  foreach (th.done_log[index]) begin
    tb_done_t seen;
    tb_done_t expected;
    seen = th.done_log[index];
    seen.cycle -= sweep_release;
    if (seen.cycle >= interrupt_at) break;
    if (position >= sweep_reference[thread].size()) begin
      fail($sformatf("%0s: thread %0d has more writebacks and completions than the reference run",
                     where, thread));
      return;
    end
    expected = sweep_reference[thread][position++];
    if (seen.cycle != expected.cycle || seen.sq != expected.sq || seen.rob_id != expected.rob_id ||
        seen.data != expected.data || seen.cause != expected.cause) begin
      fail($sformatf("%0s: thread %0d differs from the reference run before the interrupt (%p, %p)",
                     where, thread, seen, expected));
      return;
    end
  end
  if (position < sweep_reference[thread].size() &&
      sweep_reference[thread][position].cycle < interrupt_at) begin
    fail($sformatf("%0s: thread %0d misses writebacks or completions of the reference run", where,
                   thread));
  end
endfunction

function automatic real sweep_median(int values[$]);
  int count;
  values.sort();
  count = values.size();
  if (count == 0) return 0.0;
  if (count % 2 == 1) return real'(values[count / 2]);
  return (real'(values[count / 2 - 1]) + real'(values[count / 2])) / 2.0;
endfunction

// INTERRUPT SWEEP
// The swept thread runs a window around a call and its return in its program,
// beside the other thread running its own program from its start. Each
// cycle of the window gets its own run with one interrupt of the swept
// thread. The thread holds dispatch from the interrupt until its LQ, SQ and
// waiting-load counts are zero, then dispatches again from the flushed op.
task automatic test_iss_sweep();
  string swept_program;
  string other_program;
  int swept;
  int other;
  int seed;
  int span_min;
  int span_max;
  int call_at;
  int return_at;
  longint unsigned call_pc;
  int window_first;
  int window_last;
  int last;
  longint window_start;
  longint window_end;
  longint reference_cycles;
  longint run_limit;
  int other_count;
  int quiet_cycles[$];
  int quiet_without_hold[$];  // interrupts that killed no op waiting for an operand
  int killing_runs;
  int killed_ops;

  swept_program = "calls";
  other_program = "list";
  swept = 0;
  seed = 1;
  span_min = 150;
  span_max = 260;
  void'($value$plusargs("program=%s", swept_program));
  void'($value$plusargs("other=%s", other_program));
  void'($value$plusargs("swept=%d", swept));
  void'($value$plusargs("seed=%d", seed));
  void'($value$plusargs("span_min=%d", span_min));
  void'($value$plusargs("span_max=%d", span_max));
  if (swept < 0 || swept >= NumThreads) fail($sformatf("no thread %0d", swept));
  other = 1 - swept;

  knobs.flush_mispredict = 0;
  knobs.flush_interrupt = 0;

  // program and window
  sweep_programs[swept] = sweep_load(swept_program);
  sweep_programs[other] = sweep_load(other_program);
  sweep_find_call(sweep_programs[swept], span_min, span_max, call_at, return_at, call_pc);
  if (call_at < 0) begin
    fail($sformatf("%0s has no call of %0d to %0d memory ops with a nested call, loads and stores",
                   swept_program, span_min, span_max));
  end
  window_first = call_at - SweepLeadOps;
  window_last = return_at + SweepTailOps - 1;
  sweep_first[swept] = window_first - SweepPrefixOps;
  sweep_first[other] = 0;
  last = window_last + 1 + SweepSuffixOps;
  for (int index = sweep_first[swept]; index < last; index++) begin
    sweep_segment[swept].push_back(sweep_programs[swept].ops[index]);
  end
  for (int index = 0; index < 4 * (last - sweep_first[swept]); index++) begin
    if (index >= sweep_programs[other].ops.size()) break;
    sweep_segment[other].push_back(sweep_programs[other].ops[index]);
  end
  sweep_place(swept, last);
  sweep_place(other, sweep_segment[other].size());
  sweep_snapshot();
  sweep_expect(swept);
  sweep_expect(other);
  env.core.keep_flights = 1;
  start();

  // reference run without an interrupt
  sweep_restart(seed, swept, -1);
  while (!env.core.finished()) @(cycle_done);
  reference_cycles = cycle - sweep_release;
  sweep_settle("reference run");
  foreach (env.core.threads[thread]) begin
    tb_thread th;
    th = env.core.threads[thread];
    sweep_reference[thread].delete();
    foreach (th.done_log[index]) begin
      tb_done_t entry;
      entry = th.done_log[index];
      entry.cycle -= sweep_release;
      sweep_reference[thread].push_back(entry);
    end
  end
  window_start = flight_of(swept, window_first - sweep_first[swept]).dispatch_cycle - sweep_release;
  window_end = flight_of(swept, window_last - sweep_first[swept]).commit_cycle - sweep_release;

  // The other thread's program is cut a few ops after those dispatched by the
  // window end. No dispatch up to then looks past the cut, so runs still repeat
  // the reference run until their interrupt. Every dispatch counts, because an op
  // that a replay dispatched again after the window end was first dispatched
  // before it.
  other_count = 0;
  foreach (env.core.flights[index]) begin
    tb_flight flight;
    flight = env.core.flights[index];
    if (flight.thread == other && flight.dispatch_cycle - sweep_release <= window_end + 1 &&
        flight.index >= other_count) begin
      other_count = flight.index + 1;
    end
  end
  other_count += SweepOtherMargin;
  if (other_count >= sweep_segment[other].size()) begin
    fail($sformatf("the %0s run of thread %0d ends inside the window", other_program, other));
  end
  while (sweep_segment[other].size() > other_count) void'(sweep_segment[other].pop_back());
  sweep_expect(other);

  note($sformatf("sweep of thread %0d over %0s: call at pc %h before trace op %0d, return before op %0d",
                 swept, swept_program, call_pc, call_at, return_at));
  note($sformatf("window ops %0d to %0d, runs from op %0d to %0d, cycles %0d to %0d after the reset (%0d runs)",
                 window_first, window_last, sweep_first[swept], last - 1, window_start, window_end,
                 window_end - window_start + 1));
  note($sformatf("thread %0d runs ops 0 to %0d of %0s, reference run %0d cycles", other,
                 other_count - 1, other_program, reference_cycles));

  run_limit = 4 * reference_cycles + 500;
  env.max_cycles = cycle + (window_end - window_start + 2) * (run_limit + 4200);
  killing_runs = 0;
  killed_ops = 0;

  // one run per cycle of the window
  for (longint offset = window_start; offset <= window_end; offset++) begin
    tb_thread th;
    string where;
    int flushes;
    int other_flushes;
    bit measured;
    int killed;
    bit lacking;
    where = $sformatf("interrupt %0d cycles after the reset", offset);
    th = env.core.threads[swept];
    // replay requests flush too, so only the other flushes are counted
    flushes = th.flushes - th.replays;
    other_flushes = env.core.threads[other].flushes - env.core.threads[other].replays;
    sweep_restart(seed, swept, offset);
    measured = 0;
    while (!(env.core.finished() && measured)) begin
      if (cycle - sweep_release > run_limit) begin
        fail($sformatf("%0s: run not done after %0d cycles", where, run_limit));
      end
      if (th.interrupt_taken >= 0 && !measured && cycle > th.interrupt_taken) begin
        if (status_o[swept].lq == 0 && status_o[swept].sq == 0 && status_o[swept].rq == 0) begin
          quiet_cycles.push_back(int'(cycle - th.interrupt_taken));
          th.dispatch_enable = 1;
          measured = 1;
        end else if (cycle - th.interrupt_taken >= SweepQuietBound) begin
          fail($sformatf("%0s: thread %0d LQ %0d SQ %0d waiting %0d still held %0d cycles after it",
                         where, swept, status_o[swept].lq, status_o[swept].sq, status_o[swept].rq,
                         SweepQuietBound));
        end
      end
      if (env.core.finished() && th.interrupt_taken < 0) break;
      @(cycle_done);
    end
    if (th.interrupt_taken != sweep_release + offset || th.flushes - th.replays != flushes + 1) begin
      fail($sformatf("%0s: the interrupt landed in cycle %0d with %0d flushes, planned once in %0d",
                     where, th.interrupt_taken - sweep_release, th.flushes - th.replays - flushes, offset));
    end
    if (env.core.threads[other].flushes - env.core.threads[other].replays != other_flushes) begin
      fail($sformatf("%0s: thread %0d flushed", where, other));
    end
    sweep_settle(where);
    sweep_same_prefix(swept, offset, where);
    sweep_same_prefix(other, offset, where);

    killed = 0;
    lacking = 0;
    foreach (env.core.flights[index]) begin
      tb_flight flight;
      flight = env.core.flights[index];
      if (flight.thread != swept || flight.kill_cycle != th.interrupt_taken) continue;
      killed++;
      if ((uses_base(flight.op.op) && flight.base_cycle < 0) ||
          (uses_data(flight.op.op) && flight.data_cycle < 0)) begin
        lacking = 1;
      end
    end
    if (killed > 0) killing_runs++;
    killed_ops += killed;
    if (!lacking) quiet_without_hold.push_back(quiet_cycles[$]);
  end

  finish_checks();
  note($sformatf("%0d runs, %0d interrupts killed ops (%0d ops in all)", quiet_cycles.size(),
                 killing_runs, killed_ops));
  if (killing_runs == 0) fail("no interrupt of the sweep killed an op");
  begin
    int maximum;
    maximum = 0;
    foreach (quiet_without_hold[index]) begin
      maximum = quiet_without_hold[index] > maximum ? quiet_without_hold[index] : maximum;
    end
    note($sformatf("%0d interrupts killed no op waiting for an operand, flush to quiet at most %0d, median %0.1f",
                   quiet_without_hold.size(), maximum, sweep_median(quiet_without_hold)));
    maximum = 0;
    foreach (quiet_cycles[index]) maximum = quiet_cycles[index] > maximum ? quiet_cycles[index] : maximum;
    $display("measure flush_to_quiet thread %0d max %0d median %0.1f", swept, maximum,
             sweep_median(quiet_cycles));
    info_measure($sformatf("flush_to_quiet_max_thread%0d", swept), real'(maximum));
    info_measure($sformatf("flush_to_quiet_median_thread%0d", swept), sweep_median(quiet_cycles));
  end
  pass();
endtask

task automatic run_sweep_test(string name, output bit found);
  found = 1;
  case (name)
    "iss_sweep": test_iss_sweep();
    default: found = 0;
  endcase
endtask
