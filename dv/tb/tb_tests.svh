// HELPERS
function automatic void apply_profile(string profile);
  case (profile)
    "default", "strict": ;
    "flush": begin
      knobs.flush_mispredict = 15;
      knobs.flush_interrupt = 5;
      knobs.base_late = 500;
      knobs.data_late = 500;
      knobs.late_max = 30;
      knobs.stale_keep = 900;
    end
    "miss": begin
      knobs.line_absent = 700;
      knobs.line_readable = 200;
      knobs.evict_rate = 30;
      knobs.l2_inval_rate = 20;
      knobs.fill_min = 8;
      knobs.fill_max = 80;
      knobs.miss_ready = 400;
      env.mix_hot = 300;
    end
    "tlb": begin
      knobs.tlb_entries = 2;
      knobs.walk_max = 60;
      env.mix_hot = 300;
    end
    "stress": begin
      knobs.dispatch_stall = 0;
      knobs.lane1_skip = 0;
      knobs.commit_stall = 700;
      env.mix_hot = 900;
    end
    default: fail($sformatf("unknown profile %0s", profile));
  endcase
  env.tlb.set_capacity(knobs.tlb_entries);
endfunction

task automatic set_mode(bit strict);
  longint unsigned value;
  int tries;
  env.core.mode_settled = 0;
  csr_write('h000, longint'(strict));
  tries = 0;
  do begin
    csr_read('h000, value);
    if (++tries > 2000) fail("mode change never took effect");
  end while (value[1] || value[0] != strict);
  env.core.strict_mode = strict;
  env.l1.strict_mode = strict;
  env.core.mode_settled = 1;
endtask

function automatic longint unsigned line_pa(int thread, longint unsigned va);
  return env.translate(thread, va) >> LineOffW;
endfunction

function automatic tb_flight flight_of(int thread, int index);
  if (!env.core.threads[thread].incarnation.exists(index)) begin
    fail($sformatf("thread %0d op %0d never dispatched", thread, index));
    return null;
  end
  return env.core.threads[thread].incarnation[index];
endfunction

function automatic int program_size(int thread);
  return env.core.threads[thread].ops.size();
endfunction

function automatic tb_op_t with_hold(tb_op_t op, hold_e hold, int gap);
  op.hold = hold;
  op.gap = gap;
  return op;
endfunction

function automatic tb_op_t with_operands(tb_op_t op, int base_delay, int data_delay);
  op.base_delay = base_delay;
  op.data_delay = data_delay;
  return op;
endfunction

task automatic read_counter(int thread, int offset, output longint unsigned value);
  csr_read((thread == 0 ? 'h100 : 'h180) + offset, value);
endtask

function automatic void measure(string name, real value, real target, bit higher_better);
  bit met;
  met = higher_better ? value >= target : value <= target;
  $display("MEASURE %0s %0.3f target %0.3f %0s", name, value, target, met ? "MET" : "MISSED");
  if (!met) missed_targets.push_back(name);
endfunction

// RANDOM
task automatic test_random();
  string profile;
  int threads;
  int ops;
  int pages;
  profile = "default";
  threads = NumThreads;
  ops = 2500;
  void'($value$plusargs("profile=%s", profile));
  void'($value$plusargs("threads=%d", threads));
  void'($value$plusargs("ops=%d", ops));
  apply_profile(profile);
  pages = (profile == "miss" || profile == "tlb") ? 8 : 4;
  env.standard_pages(pages, 12, 1);
  for (int thread = 0; thread < threads; thread++) env.random_program(thread, ops);
  if (profile == "strict") begin
    foreach (env.core.threads[thread]) env.core.threads[thread].dispatch_enable = 0;
  end
  start();
  if (profile == "strict") begin
    set_mode(1);
    foreach (env.core.threads[thread]) env.core.threads[thread].dispatch_enable = 1;
  end
  run_programs();
  finish_checks();
  pass();
endtask

// Resets of the block alone in mid-traffic, each followed by a dispatch, a
// register read and an invalidation in the first cycle after it.
task automatic test_reset();
  int resets;
  int dispatches_due;
  env.standard_pages(4, 12, 1);
  for (int thread = 0; thread < NumThreads; thread++) env.random_program(thread, 2500);
  start();
  dispatches_due = 1;
  resets = 0;
  repeat (3) begin
    int id;
    int held;
    wait_cycles(rng.range(300, 900));
    if (env.core.finished()) break;
    held = 0;
    foreach (env.core.threads[thread]) held += env.core.threads[thread].rob.size();
    note($sformatf("block reset with %0d ops in flight", held));
    reset_assert_request = 1;
    @(cycle_done);
    wait_cycles(rng.range(0, 5));
    id = env.csr.request(0, 'h000, 0);
    if (env.l1.state.num() > 0) begin
      longint unsigned line;
      void'(env.l1.state.first(line));
      env.l1.l2_invalidate(line);
    end
    reset_release_request = 1;
    @(cycle_done);
    resets++;
    if (!env.core.finished()) dispatches_due++;
    while (!env.csr.results.exists(id)) @(cycle_done);
    if (env.csr.results[id] != 0) fail("MODE reads nonzero after reset");
  end
  run_programs();
  finish_checks();
  if (first_cycle_dispatches < dispatches_due) begin
    fail($sformatf("dispatch in the first cycle after reset in %0d of %0d resets",
                   first_cycle_dispatches, dispatches_due));
  end
  if (first_cycle_invalidations < resets) begin
    fail($sformatf("an invalidation was presented in the first cycle after only %0d of %0d resets",
                   first_cycle_invalidations, resets));
  end
  pass();
endtask

// FORWARDING
// A store covering only some bytes of a younger load: the load waits for the
// store's line write and then returns memory with the store's bytes.
task automatic test_fwd_partial();
  int store_indices[$];
  int load_indices[$];
  longint unsigned value;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  for (int round = 0; round < 12; round++) begin
    longint unsigned word;
    tb_op_t first;
    word = env.normal_pages[0][0] + longint'(round) * LineBytes + longint'(rng.range(0, 7) * 8);
    case (round % 4)
      0: first = env.store(word + 3, SizeWord, rng.next());  // bytes 3 to 6
      1: first = env.store(word + 5, SizeByte, rng.next());
      2: first = env.store(word + 2, SizeHalf, rng.next());
      default: first = with_operands(env.store(word + 3, SizeWord, rng.next()), OperandWithDispatch, 15);
    endcase
    first = with_hold(first, HoldOlderIdle, 2);
    store_indices.push_back(program_size(0));
    env.add(0, first);
    load_indices.push_back(program_size(0));
    env.add(0, with_operands(env.load(word, SizeDouble, 1'(round[0])), OperandWithDispatch, 0));
  end
  start();
  run_programs();
  finish_checks();
  foreach (load_indices[index]) begin
    tb_flight store;
    tb_flight load;
    longint written;
    store = flight_of(0, store_indices[index]);
    load = flight_of(0, load_indices[index]);
    written = -1;
    foreach (env.l1.write_log[position]) begin
      if (written < 0 && env.l1.write_log[position].done && env.l1.write_log[position].thread == 0 &&
          env.l1.write_log[position].line == line_pa(0, store.op.va) &&
          env.l1.write_log[position].cycle > store.commit_cycle) begin
        written = env.l1.write_log[position].cycle;
      end
    end
    if (written < 0) fail($sformatf("%0s never written to the cache", store.text()));
    if (load.done_cycle <= written) begin
      fail($sformatf("%0s written back in cycle %0d, before the partly overlapping %0s reached the cache in cycle %0d",
                     load.text(), load.done_cycle, store.text(), written));
    end
  end
  read_counter(0, 'h38, value);
  if (value[31:0] < load_indices.size()) begin
    fail($sformatf("partial-overlap wait counter %0d for %0d partly covered loads", value[31:0],
                   load_indices.size()));
  end
  pass();
endtask

// Full forwards of every size and offset inside a store; with late_data the
// store data comes 20 cycles after dispatch and each load must wait for it.
// Commit is held until every load is written back, so the store cannot have
// reached the cache and each value must come from the SQ.
task automatic test_forward(bit late_data);
  int loads[$];
  int stores[int];
  longint unsigned value;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  for (int round = 0; round < 16; round++) begin
    longint unsigned word;
    int store_index;
    word = env.normal_pages[0][round % 2] + longint'(round) * LineBytes + longint'(rng.range(0, 7) * 8);
    store_index = program_size(0);
    env.add(0, with_operands(env.store(word, SizeDouble, rng.next()), OperandWithDispatch,
                             late_data ? 20 : OperandWithDispatch));
    for (int part = 0; part < 3; part++) begin
      mem_size_e size;
      int bytes;
      size = mem_size_e'(rng.range(0, 3));
      bytes = size_bytes(size);
      stores[program_size(0)] = store_index;
      loads.push_back(program_size(0));
      env.add(0, with_operands(env.load(word + longint'(rng.range(0, 8 / bytes - 1) * bytes), size,
                                        1'(rng.range(0, 1))), OperandWithDispatch, 0));
    end
  end
  env.core.threads[0].commit_enable = 0;
  start();
  begin
    bit all_done;
    do begin
      @(cycle_done);
      all_done = 1;
      foreach (loads[index]) begin
        if (!env.core.threads[0].incarnation.exists(loads[index]) ||
            env.core.threads[0].incarnation[loads[index]].done_cycle < 0) all_done = 0;
      end
    end while (!all_done);
  end
  if (env.l1.write_log.size() != 0) fail("a line write before any commit");
  foreach (loads[index]) begin
    tb_flight load;
    tb_flight store;
    load = flight_of(0, loads[index]);
    store = flight_of(0, stores[loads[index]]);
    if (load.done_cycle <= store.data_cycle) begin
      fail($sformatf("%0s written back in cycle %0d, before the store data came in cycle %0d",
                     load.text(), load.done_cycle, store.data_cycle));
    end
  end
  env.core.threads[0].commit_enable = 1;
  run_programs();
  finish_checks();
  read_counter(0, 'h10, value);
  if (value[31:0] != loads.size()) begin
    fail($sformatf("forwarded-load counter %0d, %0d loads forwarded", value[31:0], loads.size()));
  end
  if (late_data) begin
    read_counter(0, 'h30, value);
    if (value[31:0] == 0) fail("store-data wait counter is zero");
  end
  pass();
endtask

// Stores whose base and data both come late and in the same cycle, on the
// two ports, each followed by a load of its bytes.
task automatic test_operand_pair();
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  for (int round = 0; round < 16; round++) begin
    longint unsigned va;
    int wait_cycles;
    va = env.normal_pages[0][round % 2] + longint'(round * 3) * LineBytes + longint'(rng.range(0, 7) * 8);
    wait_cycles = rng.range(1, 8);
    env.add(0, with_hold(with_operands(env.store(va, SizeDouble, rng.next()), wait_cycles, wait_cycles),
                         HoldOlderIdle, 1));
    env.add(0, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));
  end
  start();
  run_programs();
  finish_checks();
  pass();
endtask

// MISSES
task automatic test_miss();
  int requests[longint unsigned];
  knobs.quiet_core();
  knobs.line_absent = 1000;
  knobs.evict_rate = 0;
  knobs.l2_inval_rate = 0;
  knobs.miss_ready = 500;
  knobs.fill_min = 5;
  knobs.fill_max = 40;
  env.standard_pages(2, 0, 0);
  env.tlb.set_capacity(64);
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  env.l1.keep_read_log = 1;
  for (int thread = 0; thread < NumThreads; thread++) begin
    longint unsigned lines[$];
    for (int line = 0; line < 16; line++) begin
      lines.push_back(env.normal_pages[thread][line % 2] + longint'(line * 3) * LineBytes);
    end
    for (int index = 0; index < 64; index++) begin
      mem_size_e size;
      size = mem_size_e'(rng.range(0, 3));
      env.add(thread, env.load(lines[rng.range(0, 15)] +
                               longint'(rng.range(0, LineBytes / size_bytes(size) - 1) * size_bytes(size)),
                               size, 1'(rng.range(0, 1))));
    end
  end
  start();
  run_programs();
  finish_checks();
  foreach (env.l1.miss_log[index]) begin
    if (env.l1.miss_log[index].kind != MissRead) fail("ownership request for a load miss");
    if (requests.exists(env.l1.miss_log[index].line)) requests[env.l1.miss_log[index].line]++;
    else requests[env.l1.miss_log[index].line] = 1;
  end
  // A line is requested again only by a load that read it in the cycle of its fill.
  foreach (env.l1.miss_log[index]) begin
    longint unsigned line;
    bit raced;
    line = env.l1.miss_log[index].line;
    raced = 0;
    for (int earlier = 0; earlier < index; earlier++) begin
      if (env.l1.miss_log[earlier].line != line) continue;
      foreach (env.l1.fill_log[fill]) begin
        if (env.l1.fill_log[fill].line != line || env.l1.fill_log[fill].cycle >= env.l1.miss_log[index].cycle) continue;
        foreach (env.l1.read_log[read]) begin
          if ((env.l1.read_log[read].pa >> LineOffW) == line && env.l1.read_log[read].cycle == env.l1.fill_log[fill].cycle) raced = 1;
        end
      end
      if (!raced) begin
        fail($sformatf("line %h requested again in cycle %0d, though it never left the cache",
                       line << LineOffW, env.l1.miss_log[index].cycle));
      end
      break;
    end
  end
  if (requests.num() != 2 * 16) begin
    fail($sformatf("%0d lines requested, %0d loaded", requests.num(), 2 * 16));
  end
  pass();
endtask

// Two loads on one absent line, on different banks, picked together: one MSHR
// and one miss request.
task automatic test_miss_same_line();
  int firsts[$];
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.line_absent = 1000;
  knobs.fill_min = 10;
  knobs.fill_max = 20;
  env.standard_pages(2, 0, 0);
  env.tlb.set_capacity(64);
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  env.l1.keep_read_log = 1;
  for (int round = 0; round < 8; round++) begin
    longint unsigned line;
    int bank;
    line = env.normal_pages[0][0] + longint'(round * 5) * LineBytes;
    bank = rng.range(0, Banks - 2);
    firsts.push_back(program_size(0));
    env.add(0, with_hold(with_operands(env.load(line + longint'(bank * 8), SizeDouble),
                                       OperandWithDispatch, 0), HoldOlderIdle, 3));
    env.add(0, with_operands(env.load(line + longint'((bank + 1 + rng.range(0, 6 - bank)) * 8), SizeWord),
                             OperandWithDispatch, 0));
  end
  start();
  run_programs();
  finish_checks();
  foreach (firsts[round]) begin
    tb_flight first;
    tb_flight second;
    longint unsigned line;
    longint first_read;
    longint second_read;
    int requests;
    first = flight_of(0, firsts[round]);
    second = flight_of(0, firsts[round] + 1);
    if (first.dispatch_cycle != second.dispatch_cycle) fail("the two loads were not dispatched together");
    line = line_pa(0, first.op.va);
    first_read = -1;
    second_read = -1;
    foreach (env.l1.read_log[index]) begin
      if (first_read < 0 && env.l1.read_log[index].pa == env.translate(0, first.op.va)) first_read = env.l1.read_log[index].cycle;
      if (second_read < 0 && env.l1.read_log[index].pa == env.translate(0, second.op.va)) second_read = env.l1.read_log[index].cycle;
    end
    if (first_read != second_read) begin
      fail($sformatf("loads on line %h read the cache in cycles %0d and %0d, not together", line << LineOffW,
                     first_read, second_read));
    end
    requests = 0;
    foreach (env.l1.miss_log[index]) if (env.l1.miss_log[index].line == line) requests++;
    if (requests != 1) begin
      fail($sformatf("two loads missing together on line %h made %0d miss requests", line << LineOffW,
                     requests));
    end
  end
  pass();
endtask

// STORE DRAIN
// Runs of stores over a few lines on both threads, some lines needing
// ownership first: the line writes of each thread follow its store order.
task automatic test_csb_order();
  longint unsigned expected[NumThreads][$];
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 10;
  knobs.fill_max = 30;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  for (int thread = 0; thread < NumThreads; thread++) begin
    longint unsigned lines[4];
    for (int line = 0; line < 4; line++) lines[line] = env.normal_pages[thread][0] + longint'(line * 7) * LineBytes;
    env.l1.set_line(line_pa(thread, lines[3]), LineReadable);
    for (int run = 0; run < 40; run++) begin
      longint unsigned line;
      int count;
      line = lines[rng.range(0, 3)];
      count = rng.range(1, 4);
      for (int index = 0; index < count; index++) begin
        mem_size_e size;
        size = mem_size_e'(rng.range(0, 3));
        env.add(thread, env.store(line + longint'(rng.range(0, LineBytes / size_bytes(size) - 1) * size_bytes(size)),
                                  size, rng.next()));
        if (expected[thread].size() == 0 || expected[thread][$] != line_pa(thread, line)) begin
          expected[thread].push_back(line_pa(thread, line));
        end
      end
      if (rng.chance(300)) env.add(thread, env.load(line, SizeDouble));
    end
  end
  start();
  run_programs();
  finish_checks();
  for (int thread = 0; thread < NumThreads; thread++) begin
    longint unsigned seen[$];
    foreach (env.l1.write_log[index]) begin
      if (env.l1.write_log[index].done && env.l1.write_log[index].thread == thread &&
          (seen.size() == 0 || seen[$] != env.l1.write_log[index].line)) begin
        seen.push_back(env.l1.write_log[index].line);
      end
    end
    if (seen != expected[thread]) begin
      fail($sformatf("thread %0d line write order %p, store order %p", thread, seen, expected[thread]));
    end
  end
  note($sformatf("merged line writes: thread 0 %0d of %0d, thread 1 %0d of %0d",
                 env.core.threads[0].drain.merged_writes, env.core.threads[0].drain.writes,
                 env.core.threads[1].drain.merged_writes, env.core.threads[1].drain.writes));
  pass();
endtask

// Stores to lines that are readable or absent: the write answers not
// writable, an ownership request follows, and the retry after the fill is
// done. An L2 invalidation of the line arrives with every ownership fill and
// must be taken only after the retry.
task automatic test_write_miss();
  longint unsigned lines[$];
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.inval_after_own = 1000;
  knobs.fill_min = 5;
  knobs.fill_max = 25;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  for (int thread = 0; thread < NumThreads; thread++) begin
    for (int line = 0; line < 8; line++) begin
      longint unsigned va;
      va = env.normal_pages[thread][1] + longint'(line * 3) * LineBytes;
      env.l1.set_line(line_pa(thread, va), line % 2 ? LineReadable : LineAbsent);
      lines.push_back(line_pa(thread, va));
      for (int index = 0; index < 2; index++) begin
        env.add(thread, env.store(va + longint'(rng.range(0, 7) * 8), SizeDouble, rng.next()));
      end
      if (line >= 6) env.add(thread, env.load(va, SizeWord));
      else env.l1.store_only[line_pa(thread, va)] = 1;
    end
  end
  start();
  run_programs();
  finish_checks();
  foreach (lines[position]) begin
    longint unsigned line;
    longint refused;
    longint owned;
    longint fill;
    longint retried;
    line = lines[position];
    refused = -1;
    owned = -1;
    fill = -1;
    retried = -1;
    foreach (env.l1.write_log[index]) begin
      if (env.l1.write_log[index].line != line) continue;
      if (refused < 0 && !env.l1.write_log[index].done) refused = env.l1.write_log[index].cycle;
    end
    foreach (env.l1.miss_log[index]) begin
      if (owned < 0 && env.l1.miss_log[index].line == line && env.l1.miss_log[index].kind == MissOwn &&
          env.l1.miss_log[index].cycle > refused) owned = env.l1.miss_log[index].cycle;
    end
    foreach (env.l1.fill_log[index]) begin
      if (fill < 0 && env.l1.fill_log[index].line == line && env.l1.fill_log[index].kind == MissOwn &&
          env.l1.fill_log[index].cycle > owned) fill = env.l1.fill_log[index].cycle;
    end
    foreach (env.l1.write_log[index]) begin
      if (retried < 0 && env.l1.write_log[index].line == line && env.l1.write_log[index].done &&
          env.l1.write_log[index].cycle > fill) retried = env.l1.write_log[index].cycle;
    end
    if (refused < 0 || owned < 0 || fill < 0 || retried < 0) begin
      fail($sformatf("line %h: refused write %0d, ownership request %0d, fill %0d, retry %0d",
                     line << LineOffW, refused, owned, fill, retried));
    end

    // each ownership fill of the line is followed by a write before the invalidation is taken
    foreach (env.l1.fill_log[index]) begin
      longint taken;
      longint written;
      if (env.l1.fill_log[index].line != line || env.l1.fill_log[index].kind != MissOwn) continue;
      taken = -1;
      written = -1;
      foreach (env.l1.inval_log[other]) begin
        if (taken < 0 && env.l1.inval_log[other].line == line && env.l1.inval_log[other].cycle >= env.l1.fill_log[index].cycle) begin
          taken = env.l1.inval_log[other].cycle;
        end
      end
      foreach (env.l1.write_log[other]) begin
        if (written < 0 && env.l1.write_log[other].line == line && env.l1.write_log[other].cycle > env.l1.fill_log[index].cycle) begin
          written = env.l1.write_log[other].cycle;
        end
      end
      if (taken >= 0 && (written < 0 || written > taken)) begin
        fail($sformatf("line %h: invalidation taken in cycle %0d after the ownership fill in cycle %0d, before the write retry (%0d)",
                       line << LineOffW, taken, env.l1.fill_log[index].cycle, written));
      end
    end
  end
  pass();
endtask

// FENCES
task automatic test_fence();
  int fences;
  knobs.flush_mispredict = 0;
  knobs.flush_interrupt = 0;
  knobs.fill_min = 20;
  knobs.fill_max = 60;
  knobs.evict_rate = 0;
  knobs.l2_inval_rate = 0;
  env.standard_pages(3, 8, 0);
  fences = 0;
  for (int thread = 0; thread < NumThreads; thread++) begin
    for (int round = 0; round < 24; round++) begin
      int stores;
      stores = rng.range(1, 4);
      for (int index = 0; index < stores; index++) begin
        env.add(thread, env.store(env.random_va(thread, SizeDouble, 0) & ~longint'(7), SizeDouble, rng.next()));
      end
      case (round % 4)
        3: env.add(thread, env.make_op(OpFenceTso, 0, SizeByte, 0, 0));
        2: env.add(thread, env.fence(4'b0011, 4'b0011));
        default: env.add(thread, env.fence(4'b0001, 4'b0010));
      endcase
      fences++;
      for (int index = 0; index < 2; index++) begin
        env.add(thread, env.load(env.random_va(thread, SizeWord, 0), SizeWord, 1));
      end
    end
  end
  start();
  run_programs();
  finish_checks();
  note($sformatf("%0d fences completed", fences));
  pass();
endtask

// EXCEPTIONS
// Every cause of this build, each between older and younger ops. The
// exception is taken at the head and the thread goes on after the op.
task automatic test_exceptions();
  int expected[NumThreads];
  knobs.flush_mispredict = 0;
  knobs.flush_interrupt = 0;
  env.standard_pages(3, 6, 1);
  for (int thread = 0; thread < NumThreads; thread++) begin
    expected[thread] = 0;
    for (int round = 0; round < 6; round++) begin
      for (int kind = 0; kind < 6; kind++) begin
        longint unsigned good;
        tb_op_t op;
        good = env.random_va(thread, SizeDouble, 0) & ~longint'(7);
        env.add(thread, env.load(good, SizeDouble));
        case (kind)
          0: op = env.load(env.fault_pages[thread][0] + longint'(rng.range(0, 511) * 8), SizeDouble);
          1: op = env.load(env.access_pages[thread][0] + longint'(rng.range(0, 1023) * 4), SizeWord, 1);
          2: op = env.store(env.fault_pages[thread][0] + longint'(rng.range(0, 2047) * 2), SizeHalf, rng.next());
          3: op = env.store(env.access_pages[thread][0] + longint'(rng.range(0, 4095)), SizeByte, rng.next());
          4: op = env.load(good + 6, SizeWord);
          default: op = env.store(good + 5, SizeDouble, rng.next());
        endcase
        env.add(thread, op);
        // word-crossing kinds are split and must not fault
        if (kind < 4) expected[thread]++;
        env.add(thread, env.store(good, SizeDouble, rng.next()));
        env.add(thread, env.load(good + 4, SizeWord, 1));
      end
    end
  end
  start();
  run_programs();
  finish_checks();
  for (int thread = 0; thread < NumThreads; thread++) begin
    if (env.core.threads[thread].exceptions != expected[thread]) begin
      fail($sformatf("thread %0d took %0d exceptions, %0d faulting ops", thread,
                     env.core.threads[thread].exceptions, expected[thread]));
    end
  end
  pass();
endtask

// FLUSHES
// A flush from one op swept over the cycles after its dispatch, for a load
// hit, a load miss, a store and a forwarded load.
task automatic test_flush_sweep();
  int planned;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 6;
  knobs.fill_max = 12;
  env.standard_pages(3, 0, 0);
  env.warm_everything();
  planned = 0;
  for (int delay = 1; delay <= 12; delay++) begin
    for (int kind = 0; kind < 4; kind++) begin
      longint unsigned va;
      tb_op_t op;
      va = env.normal_pages[0][kind % 3] + longint'((delay * 4 + kind) % LinesPerPage) * LineBytes +
          longint'(rng.range(0, 7) * 8);
      if (kind == 1) env.l1.set_line(line_pa(0, va), LineAbsent);
      if (kind == 3) begin
        env.add(0, with_hold(with_operands(env.store(va, SizeDouble, rng.next()),
                                           OperandWithDispatch, OperandWithDispatch), HoldOlderIdle, 2));
        op = with_operands(env.load(va, SizeWord), OperandWithDispatch, 0);
      end else if (kind == 2) begin
        op = with_hold(with_operands(env.store(va, SizeDouble, rng.next()), OperandWithDispatch,
                                     OperandWithDispatch), HoldOlderIdle, 2);
      end else begin
        op = with_hold(with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0), HoldOlderIdle, 2);
      end
      env.core.threads[0].flush_plan[program_size(0)] = delay;
      env.add(0, op);
      planned++;
    end
  end
  env.random_program(1, 300);
  start();
  run_programs();
  finish_checks();
  if (env.core.threads[0].directed_flushes != planned) begin
    fail($sformatf("%0d flushes made, %0d planned", env.core.threads[0].directed_flushes, planned));
  end
  pass();
endtask

// A load killed while its base is still to come: the stale base arrives
// within the drain limit and is dropped, the entry stays out of allocation
// for the limit and is then allocated again.
task automatic test_operand_flush();
  int reused;
  int stale;
  knobs.quiet_core();
  knobs.stale_keep = 1000;
  env.standard_pages(3, 8, 0);
  env.core.keep_flights = 1;
  for (int round = 0; round < 10; round++) begin
    env.core.threads[0].flush_plan[program_size(0)] = rng.range(1, 6);
    env.add(0, with_hold(with_operands(env.load(env.random_va(0, SizeDouble, 0) & ~longint'(7), SizeDouble),
                                       rng.range(20, 30), 0), HoldOlderIdle, 40));
    for (int index = 0; index < 6; index++) begin
      env.add(0, with_operands(env.random_op(0), OperandWithDispatch, OperandRandom));
    end
  end
  knobs.base_late = 300;
  env.random_program(1, 400);
  start();
  run_programs();
  finish_checks();
  reused = 0;
  stale = 0;
  foreach (env.core.flights[index]) begin
    tb_flight killed;
    killed = env.core.flights[index];
    if (!killed.killed || killed.thread != 0 || killed.stale_operands == 0) continue;
    stale++;
    foreach (env.core.flights[other]) begin
      if (env.core.flights[other].dispatch_cycle > killed.kill_cycle &&
          env.core.flights[other].tag.sq == killed.tag.sq &&
          env.core.flights[other].tag.index == killed.tag.index) begin
        reused++;
        break;
      end
    end
  end
  if (stale == 0) fail("no stale operand was sent");
  if (reused == 0) fail("no killed entry was allocated again");
  note($sformatf("%0d killed loads got a stale base, %0d of their entries were allocated again", stale, reused));
  pass();
endtask

// QUEUE SHARING
// Thread 1 idle: thread 0 fills its reserve and the whole pool. Thread 1 then
// gets its reserve, and once thread 0 drains it borrows from the pool.
task automatic test_pool_borrow();
  int max_held[NumThreads];
  int late_held;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(3, 8, 0);
  env.warm_everything();
  for (int queue = 0; queue < 2; queue++) begin
    int limit;
    int capacity;
    limit = queue == 0 ? LqReserve + (LqEntries - 2 * LqReserve) : SqReserve + (SqEntries - 2 * SqReserve);
    capacity = queue == 0 ? LqEntries : SqEntries;
    env.core.threads[0].ops.delete();
    env.core.threads[1].ops.delete();
    env.core.threads[0].next_index = 0;
    env.core.threads[1].next_index = 0;
    for (int index = 0; index < capacity; index++) begin
      tb_op_t op;
      op = queue == 0 ? env.load(env.random_va(0, SizeDouble, 0) & ~longint'(7), SizeDouble) :
          env.store(env.random_va(0, SizeDouble, 0) & ~longint'(7), SizeDouble, rng.next());
      env.add(0, queue == 0 ? with_operands(op, 300, 0) : with_operands(op, OperandWithDispatch, 300));
      op = queue == 0 ? env.load(env.random_va(1, SizeDouble, 0) & ~longint'(7), SizeDouble) :
          env.store(env.random_va(1, SizeDouble, 0) & ~longint'(7), SizeDouble, rng.next());
      env.add(1, queue == 0 ? with_operands(op, 300, 0) : with_operands(op, OperandWithDispatch, 300));
    end
    env.core.threads[1].dispatch_enable = 0;
    if (queue == 0) start();
    max_held = '{default: 0};
    late_held = 0;
    repeat (150) begin
      @(cycle_done);
      max_held[0] = max_held[0] > int'(queue == 0 ? status_o[0].lq : status_o[0].sq) ? max_held[0] :
          int'(queue == 0 ? status_o[0].lq : status_o[0].sq);
    end
    if (max_held[0] != limit) begin
      fail($sformatf("%0s: thread 0 alone held at most %0d entries, reserve and pool are %0d",
                     queue == 0 ? "LQ" : "SQ", max_held[0], limit));
    end
    env.core.threads[1].dispatch_enable = 1;
    while (!env.core.finished()) begin
      int held;
      @(cycle_done);
      held = int'(queue == 0 ? status_o[1].lq : status_o[1].sq);
      if (env.core.threads[0].rob.size() == 0 && env.core.threads[0].next_index == capacity) begin
        late_held = held > late_held ? held : late_held;
      end else begin
        max_held[1] = held > max_held[1] ? held : max_held[1];
      end
    end
    if (max_held[1] < (queue == 0 ? LqReserve : SqReserve)) begin
      fail($sformatf("%0s: thread 1 got %0d entries beside the full pool, its reserve is %0d",
                     queue == 0 ? "LQ" : "SQ", max_held[1], queue == 0 ? LqReserve : SqReserve));
    end
    if (late_held <= (queue == 0 ? LqReserve : SqReserve)) begin
      fail($sformatf("%0s: thread 1 held at most %0d entries after thread 0 drained, no borrowing",
                     queue == 0 ? "LQ" : "SQ", late_held));
    end
    note($sformatf("%0s: thread 0 alone %0d, thread 1 beside it %0d, thread 1 after it %0d",
                   queue == 0 ? "LQ" : "SQ", max_held[0], max_held[1], late_held));
    wait_quiet(4000);
  end
  finish_checks();
  pass();
endtask

// Thread 1 takes its reserve and the whole pool, thread 0 sits one below its
// reserve: its credit for one more must be there, and once at the reserve with
// the pool empty it must be gone.
task automatic test_reserve();
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(3, 8, 0);
  env.warm_everything();
  for (int queue = 0; queue < 2; queue++) begin
    int reserve;
    int pool;
    int low_seen;
    longint deadline;
    reserve = queue == 0 ? LqReserve : SqReserve;
    pool = queue == 0 ? LqEntries - 2 * LqReserve : SqEntries - 2 * SqReserve;
    foreach (env.core.threads[thread]) begin
      env.core.threads[thread].ops.delete();
      env.core.threads[thread].next_index = 0;
    end
    for (int index = 0; index < reserve + pool; index++) begin
      tb_op_t op;
      op = queue == 0 ? env.load(env.random_va(1, SizeDouble, 0) & ~longint'(7), SizeDouble) :
          env.store(env.random_va(1, SizeDouble, 0) & ~longint'(7), SizeDouble, rng.next());
      env.add(1, queue == 0 ? with_operands(op, 500, 0) : with_operands(op, OperandWithDispatch, 500));
    end
    for (int index = 0; index < reserve; index++) begin
      tb_op_t op;
      op = queue == 0 ? env.load(env.random_va(0, SizeDouble, 0) & ~longint'(7), SizeDouble) :
          env.store(env.random_va(0, SizeDouble, 0) & ~longint'(7), SizeDouble, rng.next());
      op = queue == 0 ? with_operands(op, 500, 0) : with_operands(op, OperandWithDispatch, 500);
      if (index == reserve - 1) op = with_hold(op, HoldNone, 120);
      env.add(0, op);
    end
    if (queue == 0) start();
    deadline = cycle + 140;
    while (env.core.threads[0].next_index < reserve && cycle < deadline) @(cycle_done);
    if (env.core.threads[0].next_index < reserve) begin
      fail($sformatf("%0s: thread 0 one below its reserve could not dispatch (credit %b, holding %0d, thread 1 %0d)",
                     queue == 0 ? "LQ" : "SQ", credit_o[0], queue == 0 ? status_o[0].lq : status_o[0].sq,
                     queue == 0 ? status_o[1].lq : status_o[1].sq));
    end
    low_seen = 0;
    repeat (40) begin
      int held0;
      int held1;
      bit credit;
      @(cycle_done);
      held0 = int'(queue == 0 ? status_o[0].lq : status_o[0].sq);
      held1 = int'(queue == 0 ? status_o[1].lq : status_o[1].sq);
      credit = queue == 0 ? credit_o[0].lq_one : credit_o[0].sq_one;
      if (held0 == reserve && held1 == reserve + pool) begin
        low_seen++;
        if (credit) fail($sformatf("%0s: thread 0 at its reserve with the pool full still has credit",
                                   queue == 0 ? "LQ" : "SQ"));
      end
    end
    if (low_seen == 0) begin
      fail($sformatf("%0s: thread 1 never held the whole pool beside thread 0's reserve",
                     queue == 0 ? "LQ" : "SQ"));
    end
    run_programs();
    wait_quiet(4000);
  end
  finish_checks();
  pass();
endtask

// REGISTERS
task automatic test_csr();
  longint unsigned value;
  int addrs[11];
  longint unsigned resets[11];
  start();
  addrs = '{'h000, 'h008, 'h010, 'h018, 'h100, 'h160, 'h180, 'h1E0, 'h020, 'h0F8, 'h1F0};
  resets = '{0, 64'h0C0C, 64'h0808, 1, 0, 0, 0, 0, 0, 0, 0};
  foreach (addrs[index]) begin
    csr_read(addrs[index], value);
    if (value != resets[index]) begin
      fail($sformatf("register %h reads %h after reset, expected %h", addrs[index], value,
                     resets[index]));
    end
  end

  // written value read in the next cycle, clamping, read-only bits
  void'(env.csr.request(1, 'h008, 64'h0503));
  void'(env.csr.request(0, 'h008, 0));
  csr_read('h008, value);
  if (value != 64'h0503) fail($sformatf("MSHR_QUOTA reads %h after writing 0503", value));
  csr_write('h008, 64'h1F00);
  csr_read('h008, value);
  if (value != 64'h0F01) fail($sformatf("MSHR_QUOTA reads %h after writing 1F00, expected clamped 0F01", value));
  csr_write('h010, 64'h7F00);
  csr_read('h010, value);
  if (value != 64'h4001) fail($sformatf("REPLAY_CAP reads %h after writing 7F00, expected clamped 4001", value));
  csr_write('h018, 64'h0000_0100_0000_0003);
  csr_read('h018, value);
  if (value != 64'h0000_0100_0000_0001) fail($sformatf("PREDICTOR reads %h", value));
  csr_write('h000, 64'h2);
  csr_read('h000, value);
  if (value != 0) fail($sformatf("MODE reads %h after a write of the pending bit alone", value));
  csr_write('h020, 64'hFFFF);
  csr_read('h020, value);
  if (value != 0) fail("an unmapped register kept a write");
  set_mode(1);
  set_mode(0);
  csr_write('h008, 64'h0C0C);
  csr_write('h010, 64'h0808);

  // counters count, and a write clears one
  env.standard_pages(2, 4, 0);
  env.random_program(0, 200);
  env.random_program(1, 200);
  run_programs();
  wait_quiet(4000);
  read_counter(0, 'h00, value);
  if (value == 0) fail("thread 0 load counter stayed zero");
  csr_write('h100, 0);
  read_counter(0, 'h00, value);
  if (value != 0) fail("thread 0 load counter not cleared by a write");
  env.core.threads[0].wb_ok = 0;
  read_counter(1, 'h00, value);
  if (value[31:0] != 32'(env.core.threads[1].wb_ok)) fail("clearing thread 0's counter changed thread 1's");
  finish_checks();
  pass();
endtask

// MEASUREMENTS
task automatic test_latency();
  int hit[$];
  int hit_late[$];
  int forward[$];
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  start();
  for (int round = 0; round < 9; round++) begin
    int first;
    longint unsigned va;
    tb_flight flight;
    va = env.normal_pages[0][0] + longint'(round * 5 % LinesPerPage) * LineBytes + longint'(round % 8 * 8);
    first = program_size(0);
    env.add(0, with_hold(with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0), HoldOlderIdle, 4));
    env.add(0, with_hold(with_operands(env.load(va + 64, SizeDouble), 3, 0), HoldOlderIdle, 4));
    env.add(0, with_hold(with_operands(env.store(va + 128, SizeDouble, rng.next()), OperandWithDispatch,
                                       OperandWithDispatch), HoldOlderIdle, 4));
    env.add(0, with_hold(with_operands(env.load(va + 128, SizeDouble), OperandWithDispatch, 0), HoldOlderDone, 2));
    env.core.threads[0].commit_enable = 1;
    while (!env.core.threads[0].incarnation.exists(first + 2) ||
           env.core.threads[0].incarnation[first + 2].dispatch_cycle < 0) @(cycle_done);
    env.core.threads[0].commit_enable = 0;
    while (!env.core.threads[0].incarnation.exists(first + 3) ||
           env.core.threads[0].incarnation[first + 3].done_cycle < 0) @(cycle_done);
    env.core.threads[0].commit_enable = 1;
    run_programs();
    flight = flight_of(0, first);
    hit.push_back(int'(flight.done_cycle - flight.base_cycle));
    flight = flight_of(0, first + 1);
    hit_late.push_back(int'(flight.done_cycle - flight.base_cycle));
    flight = flight_of(0, first + 3);
    forward.push_back(int'(flight.done_cycle - flight.base_cycle));
  end
  hit.sort();
  hit_late.sort();
  forward.sort();
  note($sformatf("load to use: hit %p, hit with late base %p, full forward %p", hit, hit_late, forward));
  measure("load_to_use_hit", real'(hit[$]), 4.0, 0);
  measure("load_to_use_hit_late_base", real'(hit_late[$]), 4.0, 0);
  measure("load_to_use_forward", real'(forward[$]), 4.0, 0);
  finish_checks();
  pass();
endtask

// 2:1 loads to stores from both threads, every access a hit: loads written
// back and stores completed per cycle over a fixed window.
task automatic test_throughput();
  int window;
  int warmup;
  longint loads;
  longint stores;
  window = 20000;
  warmup = 2000;
  void'($value$plusargs("window=%d", window));
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(4, 0, 0);
  env.warm_everything();
  for (int thread = 0; thread < NumThreads; thread++) begin
    longint unsigned store_line;
    int store_word;
    store_line = env.normal_pages[thread][3];
    store_word = 0;
    for (int index = 0; index < (window + warmup) * 3 / NumThreads * 11 / 10; index++) begin
      if (index % 3 == 2) begin
        env.add(thread, with_operands(env.store(store_line + longint'(store_word * 8), SizeDouble, rng.next()),
                                      OperandWithDispatch, OperandWithDispatch));
        store_word = (store_word + 1) % (PageBytes / 8);
      end else begin
        env.add(thread, with_operands(env.load(env.normal_pages[thread][rng.range(0, 2)] +
                                               longint'(rng.range(0, PageBytes / 8 - 1) * 8), SizeDouble),
                                      OperandWithDispatch, 0));
      end
    end
  end
  start();
  wait_cycles(warmup);
  loads = 0;
  stores = 0;
  repeat (window) begin
    @(cycle_done);
    for (int pipe = 0; pipe < LoadPipes; pipe++) loads += load_wb_valid_o[pipe];
    for (int thread = 0; thread < NumThreads; thread++) stores += complete_valid_o[thread];
  end
  if (env.core.finished()) fail("the stream ran dry inside the measurement window");
  measure("loads_per_cycle", real'(loads) / real'(window), 1.8, 1);
  measure("stores_per_cycle", real'(stores) / real'(window), 0.9, 1);
  env.core.truncate();
  run_programs();
  finish_checks();
  pass();
endtask

// PROGRAM REPLAY
// A single-thread program trace through thread 0, or with +dual the same
// program on both threads on their own physical pages.
task automatic test_iss_replay();
  string path;
  int count;
  bit dual;
  longint unsigned pages[$];
  if (!$value$plusargs("trace=%s", path)) fail("no +trace= given");
  dual = $test$plusargs("dual");
  count = blsu_iss_open(path);
  if (count <= 0) fail($sformatf("trace %0s did not open or holds no op", path));
  for (int thread = 0; thread < (dual ? NumThreads : 1); thread++) begin
    bit mapped[longint unsigned];
    for (int index = 0; index < count; index++) begin
      int is_store;
      int size;
      int is_signed;
      longint pc;
      longint addr;
      longint value;
      tb_op_t op;
      mem_size_e code;
      blsu_iss_op_get(index, is_store, pc, addr, size, is_signed, value);
      code = size == 1 ? SizeByte : size == 2 ? SizeHalf : size == 4 ? SizeWord : SizeDouble;
      if (!mapped.exists(longint'(addr) >> PageBits)) begin
        void'(env.map_page(thread, longint'(addr) & ~longint'(PageBytes - 1), PageOk));
        mapped[longint'(addr) >> PageBits] = 1;
      end
      if (is_store >= TraceAmo) begin
        op = trace_atomic_op(index, is_store, addr, code, value);
      end else if (is_store != 0) begin
        op = env.store(addr, code, value);
      end else begin
        op = env.load(addr, code, 1'(is_signed));
        op.trace_check = 1;
        op.trace_value = value;
      end
      env.add(thread, op);
      env.core.threads[thread].ops[index].pc = pc;
    end
    for (int index = 0; index < blsu_iss_init_count(); index++) begin
      longint addr;
      longint value;
      blsu_iss_init_get(index, addr, value);
      if (!mapped.exists(longint'(addr) >> PageBits)) begin
        void'(env.map_page(thread, longint'(addr) & ~longint'(PageBytes - 1), PageOk));
        mapped[longint'(addr) >> PageBits] = 1;
      end
      env.set_dword(env.translate(thread, addr), value);
    end
    trace_keep_finals(thread);
  end
  fork
    trace_notice_guard();
  join_none
  start();
  run_programs();
  finish_checks();
  trace_check_finals();
  note($sformatf("%0d trace ops replayed on %0d thread(s)", count, dual ? 2 : 1));
  pass();
endtask

// STEERING
// Late operands of program positions first to last of a thread fall due now.
function automatic void release_operands(int thread, int first, int last);
  foreach (env.core.operands[index]) begin
    tb_operand_item item;
    item = env.core.operands[index];
    if (item.owner.thread == thread && item.owner.index >= first && item.owner.index <= last &&
        !item.owner.killed) begin
      item.due = cycle;
      item.after = null;
    end
  end
endfunction

// Every held operand of a thread falls due now, and the ops still to come carry theirs.
function automatic void release_program(int thread);
  tb_thread th;
  th = env.core.threads[thread];
  release_operands(thread, 0, th.ops.size());
  for (int index = th.next_index; index < th.ops.size(); index++) begin
    th.ops[index].base_delay = OperandWithDispatch;
    th.ops[index].data_delay = OperandWithDispatch;
  end
endfunction

function automatic int held(int thread, bit queue_sq);
  return queue_sq ? int'(status_o[thread].sq) : int'(status_o[thread].lq);
endfunction

function automatic bit thread_idle(int thread);
  return env.core.threads[thread].finished();
endfunction

task automatic wait_thread_idle(int thread, int limit, string what);
  int waited;
  waited = 0;
  while (!thread_idle(thread)) begin
    @(cycle_done);
    if (++waited > limit) fail($sformatf("thread %0d %0s not done after %0d cycles", thread, what, limit));
  end
endtask

task automatic wait_held(int thread, bit queue_sq, int count, int limit, string what);
  int waited;
  waited = 0;
  while (held(thread, queue_sq) != count) begin
    @(cycle_done);
    if (++waited > limit) begin
      fail($sformatf("%0s: thread %0d holds %0d %0s entries after %0d cycles, %0d expected", what,
                     thread, held(thread, queue_sq), queue_sq ? "SQ" : "LQ", limit, count));
    end
  end
endtask

function automatic void drop_unissued(int thread);
  tb_thread th;
  th = env.core.threads[thread];
  while (th.ops.size() > th.next_index) void'(th.ops.pop_back());
endfunction

function automatic void lines_absent(int thread);
  foreach (env.pa_pages[index]) begin
    if (env.l1.page_thread[env.pa_pages[index]] != thread) continue;
    for (int line = 0; line < LinesPerPage; line++) begin
      env.l1.set_line((env.pa_pages[index] << (PageBits - LineOffW)) + longint'(line), LineAbsent);
    end
  end
endfunction

function automatic void info_measure(string name, real value);
  $display("MEASURE %0s %0.3f target none INFO", name, value);
endfunction

// REVIEW CASES
// Thread 0 at its replay cap with loads waiting for forwarded store data, its
// oldest load arriving last, thread 1 at its cap on misses. The oldest load is
// picked at once. In the odd rounds the store data waits for that load's value.
task automatic test_dr3_cap_oldest();
  int rounds;
  int line;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 150;
  knobs.fill_max = 150;
  env.standard_pages(4, 0, 0);
  env.warm_everything();
  lines_absent(1);
  rounds = 8;
  line = 0;
  start();
  for (int round = 0; round < rounds; round++) begin
    bit dependent;
    int oldest;
    int stores[$];
    tb_flight load;
    longint base_seen;
    int waited;
    dependent = round % 2;

    // thread 1 on misses up to its cap
    for (int index = 0; index < 12; index++) begin
      env.add(1, with_operands(env.load(env.normal_pages[1][line / LinesPerPage] +
                                        longint'(line % LinesPerPage) * LineBytes + longint'(rng.range(0, 7) * 8),
                                        SizeDouble), OperandWithDispatch, 0));
      line++;
    end
    waited = 0;
    while (int'(status_o[1].rq) < ReplayCapDefault) begin
      @(cycle_done);
      if (++waited > 200) fail($sformatf("round %0d: thread 1 never reached its replay cap (%0d waiting)",
                                         round, status_o[1].rq));
    end

    // thread 0: oldest load with a late base, then stores and their forwarded loads
    oldest = program_size(0);
    env.add(0, with_hold(with_operands(env.load(env.normal_pages[0][0] + longint'(round * 8 + 1) * LineBytes,
                                                SizeDouble), 40, 0), HoldOlderIdle, 0));
    for (int index = 0; index < 10; index++) begin
      longint unsigned va;
      tb_op_t op;
      mem_size_e size;
      va = env.normal_pages[0][1 + index % 3] + longint'(round * 10 + index) * 8 % PageBytes;
      op = with_operands(env.store(va, SizeDouble, rng.next()), OperandWithDispatch, dependent ? 2 : 80);
      if (dependent) op.data_after = oldest;
      stores.push_back(program_size(0));
      env.add(0, op);
      size = mem_size_e'(rng.range(0, 3));
      env.add(0, with_operands(env.load(va + longint'(rng.range(0, 8 / size_bytes(size) - 1) * size_bytes(size)),
                                        size, 1'(rng.range(0, 1))), OperandWithDispatch, 0));
    end

    // both threads at their caps when the oldest base arrives
    base_seen = -1;
    waited = 0;
    while (base_seen < 0) begin
      @(cycle_done);
      if (++waited > 300) fail($sformatf("round %0d: the oldest load's base was never presented", round));
      if (!env.core.threads[0].incarnation.exists(oldest)) continue;
      load = env.core.threads[0].incarnation[oldest];
      if (load.base_cycle == cycle) begin
        base_seen = cycle;
        if (int'(status_o[0].rq) < ReplayCapDefault) begin
          fail($sformatf("round %0d: thread 0 has %0d waiting loads when its oldest base arrives, cap %0d",
                         round, status_o[0].rq, ReplayCapDefault));
        end
        if (int'(status_o[1].rq) < ReplayCapDefault) begin
          fail($sformatf("round %0d: thread 1 has %0d waiting loads, below its cap", round, status_o[1].rq));
        end
      end
    end
    wait_thread_idle(0, 1500, $sformatf("round %0d (a deadlock)", round));

    load = flight_of(0, oldest);
    if (load.done_cycle - load.base_cycle > 8) begin
      fail($sformatf("round %0d: oldest %0s written back %0d cycles after its base, held by the cap",
                     round, load.text(), load.done_cycle - load.base_cycle));
    end
    foreach (stores[position]) begin
      tb_flight store;
      store = flight_of(0, stores[position]);
      if (store.data_cycle <= load.done_cycle) begin
        fail($sformatf("round %0d: %0s got its data in cycle %0d, before the oldest load's writeback in %0d",
                       round, store.text(), store.data_cycle, load.done_cycle));
      end
    end
  end
  run_programs();
  finish_checks();
  pass();
endtask

// Both load pipes miss on one line in one cycle while a committed store to
// that line is refused by the cache and the miss port is saturated.
task automatic test_dr5_miss_merge();
  int rounds;
  int sequential_rounds;
  string extra[$];
  sequential_rounds = 0;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 12;
  knobs.fill_max = 12;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.l1.keep_read_log = 1;
  rounds = 26;
  for (int round = 0; round < rounds; round++) begin
    env.l1.set_line(line_pa(round % 2, env.normal_pages[round % 2][round % 2] + longint'(round * 2) * LineBytes),
                    LineAbsent);
  end
  start();
  for (int round = 0; round < rounds; round++) begin
    int thread;
    int gap;
    int first;
    int store_word;
    int bank;
    longint unsigned line_va;
    longint unsigned line;
    longint released;
    longint round_start;
    tb_flight store;
    tb_flight loads[2];
    longint reads[2];
    longint refused;
    longint fill;
    int requests;
    int fills;
    int written;
    int waited;
    thread = round % 2;
    gap = 1 + round / 2;
    line_va = env.normal_pages[thread][round % 2] + longint'(round * 2) * LineBytes;
    line = line_pa(thread, line_va);
    store_word = rng.range(0, 7);
    bank = (store_word + 1 + rng.range(0, 5)) % 8;
    round_start = cycle;
    knobs.miss_ready = 0;

    first = program_size(thread);
    env.add(thread, with_hold(with_operands(env.store(line_va + longint'(store_word * 8), SizeDouble, rng.next()),
                                            OperandWithDispatch, OperandWithDispatch), HoldOlderIdle, 0));
    env.add(thread, with_hold(with_operands(env.load(line_va + longint'(bank * 8), SizeDouble), OperandWithDispatch, 0),
                              HoldNone, gap));
    begin
      int other;
      other = (bank + 1) % 8;
      if (other == store_word) other = (other + 1) % 8;
      env.add(thread, with_operands(env.load(line_va + longint'(other * 8), SizeWord, 1), OperandWithDispatch, 0));
    end

    // the miss port refuses everything for 45 cycles from the store's dispatch
    waited = 0;
    while (!env.core.threads[thread].incarnation.exists(first) ||
           env.core.threads[thread].incarnation[first].dispatch_cycle < round_start) begin
      @(cycle_done);
      if (++waited > 200) fail($sformatf("round %0d: the store was never dispatched", round));
    end
    wait_cycles(45);
    released = cycle;
    knobs.miss_ready = 1000;
    wait_thread_idle(thread, 1000, $sformatf("round %0d", round));
    wait_quiet(1000);

    store = flight_of(thread, first);
    loads[0] = flight_of(thread, first + 1);
    loads[1] = flight_of(thread, first + 2);
    if (loads[0].dispatch_cycle != loads[1].dispatch_cycle) fail($sformatf("round %0d: loads not dispatched together", round));
    for (int index = 0; index < 2; index++) begin
      reads[index] = -1;
      foreach (env.l1.read_log[position]) begin
        if (reads[index] < 0 && env.l1.read_log[position].cycle > round_start &&
            env.l1.read_log[position].pa == env.translate(thread, loads[index].op.va)) begin
          reads[index] = env.l1.read_log[position].cycle;
        end
      end
    end
    if (reads[0] < 0 || reads[0] != reads[1]) begin
      fail($sformatf("round %0d: the two loads read line %h in cycles %0d and %0d, not together", round,
                     line << LineOffW, reads[0], reads[1]));
    end
    refused = -1;
    written = 0;
    foreach (env.l1.write_log[position]) begin
      if (env.l1.write_log[position].line != line || env.l1.write_log[position].cycle < round_start) continue;
      if (!env.l1.write_log[position].done && refused < 0) refused = env.l1.write_log[position].cycle;
      if (env.l1.write_log[position].done) written++;
    end
    if (refused < 0 || refused >= released) begin
      fail($sformatf("round %0d: no refused store write on line %h while the miss port was held (%0d)",
                     round, line << LineOffW, refused));
    end
    requests = 0;
    foreach (env.l1.miss_log[position]) begin
      if (env.l1.miss_log[position].line == line && env.l1.miss_log[position].cycle >= round_start) requests++;
    end
    fills = 0;
    fill = -1;
    foreach (env.l1.fill_log[position]) begin
      if (env.l1.fill_log[position].line == line && env.l1.fill_log[position].cycle >= round_start) begin
        fills++;
        if (fill < 0) fill = env.l1.fill_log[position].cycle;
      end
    end
    // A write miss that joins a read request already on the port waits for the read fill
    // and then asks for ownership: two requests in turn, never two entries at once. The
    // loads reach the miss table the cycle after their read and the write miss two cycles
    // after its write, so this is allowed only when the write was not earlier than the reads.
    if (requests == 2 && fills == 2) begin
      tb_miss_log_t first_request;
      tb_miss_log_t second_request;
      int found;
      found = 0;
      foreach (env.l1.miss_log[position]) begin
        if (env.l1.miss_log[position].line == line && env.l1.miss_log[position].cycle >= round_start) begin
          if (found == 0) first_request = env.l1.miss_log[position];
          else second_request = env.l1.miss_log[position];
          found++;
        end
      end
      if (first_request.kind == MissRead && second_request.kind == MissOwn &&
          second_request.cycle > fill && reads[0] <= refused) begin
        requests = 1;
        fills = 1;
        sequential_rounds++;
      end
    end
    if (requests != 1 || fills != 1) begin
      string kinds;
      kinds = "";
      foreach (env.l1.miss_log[position]) begin
        if (env.l1.miss_log[position].line == line && env.l1.miss_log[position].cycle >= round_start) begin
          kinds = {kinds, $sformatf(" %0s in %0d", env.l1.miss_log[position].kind == MissOwn ? "own" : "read",
                                    env.l1.miss_log[position].cycle - round_start)};
        end
      end
      extra.push_back($sformatf("gap %0d: store write refused in %0d, loads read in %0d, requests%0s", gap,
                                refused - round_start, reads[0] - round_start, kinds));
    end
    for (int index = 0; index < 2; index++) begin
      if (loads[index].done_cycle <= fill) begin
        fail($sformatf("round %0d: %0s written back in cycle %0d, before the fill in %0d", round,
                       loads[index].text(), loads[index].done_cycle, fill));
      end
    end
    if (written != 1) fail($sformatf("round %0d: line %h written %0d times for one store", round, line << LineOffW, written));
    if (verbose > 0) note($sformatf("round %0d: gap %0d, reads %0d, refused write %0d, fill %0d", round, gap,
                                    reads[0], refused, fill));
  end
  finish_checks();
  foreach (extra[index]) note(extra[index]);
  note($sformatf("%0d of %0d rounds: read request on the port before the write miss, then ownership",
                 sequential_rounds, rounds));
  if (sequential_rounds == rounds) fail("no round merged the write miss into the loads' request");
  if (extra.size() > 0) fail($sformatf("%0d of %0d rounds made more than one miss request for the line", extra.size(), rounds));
  pass();
endtask

// Thread 0 borrows the whole pool while thread 1 is idle. Thread 1 then gets
// its reserve at once, the pool comes back as thread 0 commits, and a thread
// one below its reserve beside a full pool dispatches one op.
task automatic test_dr6_pool_return();
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(3, 8, 0);
  env.warm_everything();
  start();
  for (int queue = 0; queue < 2; queue++) begin
    int reserve;
    int pool;
    int first[NumThreads];
    int enabled;
    int reached;
    int both_borrowed;
    int max_late;
    int committed;
    bit queue_sq;
    string name;
    queue_sq = queue == 1;
    name = queue_sq ? "SQ" : "LQ";
    reserve = queue_sq ? SqReserve : LqReserve;
    pool = queue_sq ? SqEntries - 2 * SqReserve : LqEntries - 2 * LqReserve;

    // operands held back until released
    for (int thread = 0; thread < NumThreads; thread++) begin
      first[thread] = program_size(thread);
      for (int index = 0; index < (thread == 0 ? 2 * (reserve + pool) : reserve + pool); index++) begin
        tb_op_t op;
        longint unsigned va;
        va = env.random_va(thread, SizeDouble, 0) & ~longint'(7);
        op = queue_sq ? with_operands(env.store(va, SizeDouble, rng.next()), OperandWithDispatch, 4000) :
            with_operands(env.load(va, SizeDouble), 4000, 0);
        env.add(thread, op);
      end
    end

    // thread 0 alone takes reserve and pool
    env.core.threads[1].dispatch_enable = 0;
    wait_held(0, queue_sq, reserve + pool, 200, {name, " thread 0 alone"});
    wait_cycles(10);
    if (held(0, queue_sq) != reserve + pool) fail($sformatf("%0s: thread 0 went beyond reserve and pool", name));
    if (!(queue_sq ? credit_o[1].sq_two : credit_o[1].lq_two)) begin
      fail($sformatf("%0s: idle thread 1 has no credit for two beside thread 0's full pool", name));
    end

    // thread 1 starts: its reserve at once, nothing from the pool
    env.core.threads[1].dispatch_enable = 1;
    enabled = int'(cycle);
    reached = -1;
    repeat (reserve + 20) begin
      @(cycle_done);
      if (reached < 0 && held(1, queue_sq) == reserve) reached = int'(cycle);
      if (held(1, queue_sq) <= reserve - 3 && !(queue_sq ? credit_o[1].sq_one : credit_o[1].lq_one)) begin
        fail($sformatf("%0s: thread 1 holds %0d, below its reserve, and has no credit", name, held(1, queue_sq)));
      end
      if (held(1, queue_sq) > reserve) fail($sformatf("%0s: thread 1 took a pool entry held by thread 0", name));
    end
    if (reached < 0 || reached - enabled > reserve / 2 + 4) begin
      fail($sformatf("%0s: thread 1 reached its reserve of %0d %0d cycles after it started", name, reserve,
                     reached < 0 ? -1 : reached - enabled));
    end

    // thread 0 commits two ops every four cycles and keeps dispatching
    both_borrowed = 0;
    max_late = 0;
    committed = env.core.threads[1].committed;
    for (int index = 0; index < reserve + pool; index += 2) begin
      release_operands(0, first[0] + index, first[0] + index + 1);
      repeat (4) begin
        @(cycle_done);
        if (held(0, queue_sq) > reserve && held(1, queue_sq) > reserve) both_borrowed++;
        if (held(1, queue_sq) > max_late) max_late = held(1, queue_sq);
        if (held(0, queue_sq) + held(1, queue_sq) > (queue_sq ? SqEntries : LqEntries)) begin
          fail($sformatf("%0s: %0d and %0d entries held", name, held(0, queue_sq), held(1, queue_sq)));
        end
      end
      if (index == 8) release_operands(1, first[1], first[1] + reserve + pool);
    end
    note($sformatf("%0s: thread 1 reserve after %0d cycles, at most %0d while thread 0 committed, both borrowing in %0d cycles",
                   name, reached - enabled, max_late, both_borrowed));
    if (max_late <= reserve || both_borrowed == 0) begin
      fail($sformatf("%0s: the pool did not come back while thread 0 committed (thread 1 at most %0d, both above reserve in %0d cycles)",
                     name, max_late, both_borrowed));
    end
    if (env.core.threads[1].committed == committed) fail($sformatf("%0s: thread 1 made no progress", name));
    release_program(0);
    release_program(1);
    run_programs();
    wait_quiet(4000);

    // one below the reserve beside a full pool: exactly one more op
    for (int thread = 1; thread >= 0; thread--) begin
      first[thread] = program_size(thread);
      for (int index = 0; index < (thread == 0 ? reserve + 2 : reserve + pool); index++) begin
        tb_op_t op;
        longint unsigned va;
        va = env.random_va(thread, SizeDouble, 0) & ~longint'(7);
        op = queue_sq ? with_operands(env.store(va, SizeDouble, rng.next()), OperandWithDispatch, 4000) :
            with_operands(env.load(va, SizeDouble), 4000, 0);
        if (thread == 0 && index == reserve - 1) op = with_hold(op, HoldNone, 30);
        env.add(thread, op);
      end
    end
    env.core.threads[0].dispatch_enable = 0;
    wait_held(1, queue_sq, reserve + pool, 200, {name, " thread 1 alone"});
    env.core.threads[0].dispatch_enable = 1;
    wait_held(0, queue_sq, reserve - 1, 100, {name, " thread 0 below its reserve"});
    wait_cycles(6);
    if (!(queue_sq ? credit_o[0].sq_one : credit_o[0].lq_one) || (queue_sq ? credit_o[0].sq_two : credit_o[0].lq_two)) begin
      fail($sformatf("%0s: thread 0 one below its reserve beside a full pool has credits %b", name, credit_o[0]));
    end
    wait_held(0, queue_sq, reserve, 40, {name, " thread 0 at its reserve"});
    wait_cycles(20);
    if (held(0, queue_sq) != reserve) fail($sformatf("%0s: thread 0 went beyond its reserve beside a full pool", name));
    release_program(0);
    release_program(1);
    run_programs();
    wait_quiet(4000);
  end
  finish_checks();
  pass();
endtask

// Interrupts, each flushing every uncommitted op of a thread, swept over 48
// cycles of a call and return sequence with late operands. In the second run
// of each cycle the thread waits until its LQ and SQ are empty, which gives
// the flush-to-quiet time.
task automatic test_dr8_interrupt_sweep();
  int window;
  int quiet_max[NumThreads];
  int quiet_sum[NumThreads];
  int quiet_runs;
  window = 48;
  knobs.quiet_core();
  knobs.base_late = 400;
  knobs.data_late = 500;
  knobs.late_max = 20;
  knobs.stale_keep = 1000;
  knobs.evict_rate = 0;
  knobs.l2_inval_rate = 0;
  knobs.fill_min = 6;
  knobs.fill_max = 20;
  env.standard_pages(3, 0, 0);
  env.tlb.set_capacity(64);
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  for (int thread = 0; thread < NumThreads; thread++) begin
    for (int line = 0; line < LinesPerPage; line++) begin
      env.l1.set_line(line_pa(thread, env.normal_pages[thread][0] + longint'(line) * LineBytes), LineWritable);
    end
  end
  quiet_max = '{default: 0};
  quiet_sum = '{default: 0};
  quiet_runs = 0;
  start();
  for (int delay = 1; delay <= window; delay++) begin
    for (int hold = 0; hold < 2; hold++) begin
      int first[NumThreads];
      bit measured[NumThreads];
      int waited;
      for (int thread = 0; thread < NumThreads; thread++) begin
        longint unsigned sp;
        longint unsigned data_page;
        sp = env.normal_pages[thread][0] + 64'h800 - longint'(rng.range(0, 15) * 64);
        data_page = env.normal_pages[thread][1 + rng.range(0, 1)];
        first[thread] = program_size(thread);
        env.add(thread, with_hold(env.store(sp - 8, SizeDouble, rng.next()), HoldOlderIdle, 0));
        env.add(thread, env.store(sp - 16, SizeDouble, rng.next()));
        env.add(thread, env.store(sp - 24, SizeDouble, rng.next()));
        env.add(thread, env.load(data_page + longint'(rng.range(0, 511) * 8), SizeDouble));
        env.add(thread, env.load(data_page + longint'(rng.range(0, 1023) * 4), SizeWord, 1));
        env.add(thread, env.store(data_page + longint'(rng.range(0, 511) * 8), SizeDouble, rng.next()));
        env.add(thread, env.store(sp - 32, SizeDouble, rng.next()));
        env.add(thread, env.store(sp - 40, SizeWord, rng.next()));
        env.add(thread, env.load(data_page + longint'(rng.range(0, 2047) * 2), SizeHalf));
        env.add(thread, env.load(sp - 40, SizeWord, 1));
        env.add(thread, env.load(sp - 32, SizeDouble));
        env.add(thread, env.store(data_page + longint'(rng.range(0, 4095)), SizeByte, rng.next()));
        env.add(thread, env.load(sp - 24, SizeDouble));
        env.add(thread, env.load(sp - 16, SizeDouble));
        env.add(thread, env.load(sp - 8, SizeDouble));
        env.add(thread, env.load(sp - 12, SizeWord));
        env.add(thread, env.load(data_page + longint'(rng.range(0, 511) * 8), SizeDouble));
        env.add(thread, env.store(sp - 8, SizeDouble, rng.next()));
        env.core.threads[thread].interrupt_plan[first[thread]] = thread == 0 ? delay : window + 1 - delay;
        env.core.threads[thread].interrupt_hold = hold;
        env.core.threads[thread].interrupt_taken = -1;
        measured[thread] = !hold;
      end
      waited = 0;
      while (!(thread_idle(0) && thread_idle(1) && env.core.threads[0].interrupt_taken >= 0 &&
               env.core.threads[1].interrupt_taken >= 0)) begin
        @(cycle_done);
        if (++waited > 3000) fail($sformatf("interrupt run at cycle %0d (hold %0d) did not finish", delay, hold));
        for (int thread = 0; thread < NumThreads; thread++) begin
          tb_thread th;
          int quiet;
          th = env.core.threads[thread];
          if (measured[thread] || th.interrupt_taken < 0 || cycle <= th.interrupt_taken) continue;
          if (status_o[thread].lq != 0 || status_o[thread].sq != 0) begin
            if (cycle - th.interrupt_taken > 200) begin
              fail($sformatf("thread %0d LQ %0d SQ %0d still held 200 cycles after an interrupt", thread,
                             status_o[thread].lq, status_o[thread].sq));
            end
            continue;
          end
          quiet = int'(cycle - th.interrupt_taken);
          measured[thread] = 1;
          quiet_max[thread] = quiet > quiet_max[thread] ? quiet : quiet_max[thread];
          quiet_sum[thread] += quiet;
          th.dispatch_enable = 1;
        end
      end
      if (hold) quiet_runs++;
    end
  end
  run_programs();
  finish_checks();
  for (int thread = 0; thread < NumThreads; thread++) begin
    note($sformatf("thread %0d: flush to quiet at most %0d cycles, mean %0.1f over %0d interrupts, %0d stale operands dropped",
                   thread, quiet_max[thread], real'(quiet_sum[thread]) / real'(quiet_runs), quiet_runs,
                   env.core.threads[thread].dropped_expected));
  end
  if (env.core.threads[0].dropped_expected == 0 || env.core.threads[1].dropped_expected == 0) begin
    fail("no stale operand of a killed op was sent");
  end
  $display("MEASURE flush_to_quiet_max %0d target none INFO", quiet_max[0] > quiet_max[1] ? quiet_max[0] : quiet_max[1]);
  pass();
endtask

// A killed load's entry, its stale base and two allocations to thread 1.
// Thread 0 is steered onto the top LQ entries (thread 0 takes the lowest free
// entries and thread 1 the highest), so the killed entry is the highest free
// one once its drain hold ends, and would be the first thread 1 gets without
// the hold.
task automatic test_r4_generation_reuse();
  int held_back;
  int victim;
  int t1_first;
  longint kill_cycle;
  tb_flight killed;
  int got[$];
  longint value;
  held_back = 5000;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.stale_keep = 1000;
  knobs.stale_delay = OperandDrainCycles - 2;
  env.standard_pages(3, 8, 0);
  env.warm_everything();
  env.core.keep_flights = 1;

  // thread 0: X0..X47, then Z0..Z14 and the victim
  for (int index = 0; index < LqEntries; index++) begin
    tb_op_t op;
    op = env.load(env.random_va(0, SizeDouble, 0) & ~longint'(7), SizeDouble);
    op = with_operands(op, index == LqEntries - 1 ? 30 : held_back, 0);
    env.add(0, op);
  end
  victim = LqEntries - 1;
  env.core.threads[0].flush_plan[victim] = 5;

  // thread 1: Y0..Y15, W0..W15, then T1 to T4
  for (int index = 0; index < 2 * LqReserve; index++) begin
    env.add(1, with_operands(env.load(env.random_va(1, SizeDouble, 0) & ~longint'(7), SizeDouble), held_back, 0));
  end
  t1_first = program_size(1);
  env.add(1, with_operands(env.load(env.random_va(1, SizeDouble, 0) & ~longint'(7), SizeDouble), OperandWithDispatch, 0));
  env.add(1, with_operands(env.load(env.random_va(1, SizeDouble, 0) & ~longint'(7), SizeDouble), 25, 0));
  env.add(1, with_hold(with_operands(env.load(env.random_va(1, SizeDouble, 0) & ~longint'(7), SizeDouble),
                                     OperandWithDispatch, 0), HoldOlderIdle, 0));
  env.add(1, with_hold(with_operands(env.load(env.random_va(1, SizeDouble, 0) & ~longint'(7), SizeDouble), 25, 0),
                       HoldOlderIdle, 4));

  // X takes 0..47, Y 63..48
  env.core.threads[1].dispatch_enable = 0;
  start();
  wait_held(0, 0, LqReserve + 2 * LqReserve, 200, "thread 0 alone");
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 1;
  wait_held(1, 0, LqReserve, 200, "thread 1 reserve");

  // X0..X15 commit, W takes 15..0
  env.core.threads[1].dispatch_enable = 0;
  release_operands(0, 0, LqReserve - 1);
  wait_held(0, 0, 2 * LqReserve, 400, "thread 0 after X0..X15 commit");
  env.core.threads[1].dispatch_enable = 1;
  wait_held(1, 0, 2 * LqReserve, 400, "thread 1 in the freed low entries");
  env.core.threads[1].dispatch_enable = 0;

  // Y commits, Z and the victim take 48..63
  release_operands(1, 0, LqReserve - 1);
  wait_held(1, 0, LqReserve, 400, "thread 1 after Y commits");
  env.core.threads[0].dispatch_enable = 1;
  wait_held(0, 0, LqReserve + 2 * LqReserve, 400, "thread 0 in the top entries");
  for (int index = 0; index < LqEntries; index++) begin
    if (int'(flight_of(0, index).tag.index) != index) begin
      fail($sformatf("steering: thread 0 op %0d got LQ %0d, the lowest-free rule gives %0d", index,
                     flight_of(0, index).tag.index, index));
    end
  end
  for (int index = 0; index < 2 * LqReserve; index++) begin
    int expected;
    expected = index < LqReserve ? LqEntries - 1 - index : LqReserve - 1 - (index - LqReserve);
    if (int'(flight_of(1, index).tag.index) != expected) begin
      fail($sformatf("steering: thread 1 op %0d got LQ %0d, the highest-free rule gives %0d", index,
                     flight_of(1, index).tag.index, expected));
    end
  end

  // the victim is killed 5 cycles after its dispatch, W commits at once
  killed = flight_of(0, victim);
  while (!killed.killed) @(cycle_done);
  kill_cycle = killed.kill_cycle;
  env.core.threads[1].dispatch_enable = 1;
  release_operands(1, LqReserve, 2 * LqReserve - 1);
  while (cycle < kill_cycle + OperandDrainCycles + 2) @(cycle_done);
  if (killed.stale_operands != 1) fail($sformatf("%0d stale bases sent for the killed load", killed.stale_operands));
  foreach (env.core.flights[index]) begin
    tb_flight flight;
    flight = env.core.flights[index];
    if (flight.tag.sq || flight.dispatch_cycle <= kill_cycle || flight.tag.index != killed.tag.index) continue;
    if (flight.dispatch_cycle < kill_cycle + OperandDrainCycles) begin
      fail($sformatf("LQ %0d allocated to %0s %0d cycles after the flush, inside the drain limit",
                     killed.tag.index, flight.text(), flight.dispatch_cycle - kill_cycle));
    end
  end

  // after the hold thread 1 takes the victim's entry twice in a row
  wait_thread_idle(1, 400, "T1 to T4");
  release_program(0);
  run_programs();
  for (int index = 0; index < 4; index++) got.push_back(int'(flight_of(1, t1_first + index).tag.index));
  note($sformatf("victim LQ %0d generation %0d killed in cycle %0d; thread 1 loads got LQ %p", killed.tag.index,
                 killed.tag.gen, kill_cycle, got));
  if (got[2] != int'(killed.tag.index) || got[3] != int'(killed.tag.index)) begin
    fail($sformatf("thread 1 loads after the hold got LQ %0d and %0d, the highest-free rule gives %0d", got[2], got[3],
                   killed.tag.index));
  end
  if (flight_of(1, t1_first + 3).tag.gen != killed.tag.gen) fail("the second reuse does not repeat the stale generation");
  read_counter(0, 'h60, value);
  if (value[31:0] == 0) fail("thread 0 dropped-operand counter is zero");
  finish_checks();
  pass();
endtask

// Steady fill latency, and an L2 invalidation of every line in the cycle of
// its ownership fill, held until taken. Each retried write succeeds and the
// invalidation is taken only after it.
task automatic test_r5_ownership_hold();
  r5_ownership_hold(0);
endtask

// Thread 1's hitting stores share the write port, so a retry after an ownership fill can
// wait for a grant and the hold must last past the fill cycle
task automatic test_r5_ownership_busy();
  r5_ownership_hold(1);
endtask

task automatic r5_ownership_hold(bit busy_port);
  longint unsigned lines[$];
  int checked;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.inval_after_own = 1000;
  knobs.fill_min = 10;
  knobs.fill_max = 10;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  for (int thread = 0; thread < NumThreads; thread++) begin
    longint unsigned vas[3];
    if (busy_port && thread == 1) begin
      for (int index = 0; index < 3000; index++) begin
        env.add(thread, env.store(env.normal_pages[thread][0] + longint'(rng.range(0, 511) * 8), SizeDouble,
                                  rng.next()));
      end
      continue;
    end
    for (int line = 0; line < 3; line++) begin
      vas[line] = env.normal_pages[thread][1] + longint'(line * 5) * LineBytes;
      env.l1.set_line(line_pa(thread, vas[line]), LineAbsent);
      env.l1.store_only[line_pa(thread, vas[line])] = 1;
      lines.push_back(line_pa(thread, vas[line]));
    end
    for (int index = 0; index < 60; index++) begin
      mem_size_e size;
      size = mem_size_e'(rng.range(0, 3));
      env.add(thread, env.store(vas[rng.range(0, 2)] + longint'(rng.range(0, LineBytes / size_bytes(size) - 1) * size_bytes(size)),
                                size, rng.next()));
      if (rng.chance(300)) env.add(thread, env.load(env.normal_pages[thread][0] + longint'(rng.range(0, 511) * 8), SizeDouble));
    end
  end

  // one thread at a time, because the port holds one notice
  if (!busy_port) env.core.threads[1].dispatch_enable = 0;
  start();
  wait_thread_idle(0, 20000, "store stream");
  if (!busy_port) wait_quiet(1000);
  env.core.threads[1].dispatch_enable = 1;
  run_programs();
  finish_checks();
  checked = 0;
  foreach (env.l1.fill_log[index]) begin
    longint fill;
    longint unsigned line;
    longint retried;
    longint taken;
    if (env.l1.fill_log[index].kind != MissOwn) continue;
    fill = env.l1.fill_log[index].cycle;
    line = env.l1.fill_log[index].line;
    retried = -1;
    taken = -1;
    foreach (env.l1.write_log[other]) begin
      if (retried < 0 && env.l1.write_log[other].line == line && env.l1.write_log[other].cycle > fill) begin
        retried = env.l1.write_log[other].cycle;
        if (!env.l1.write_log[other].done) begin
          fail($sformatf("line %h: the retry in cycle %0d after the ownership fill in %0d was refused",
                         line << LineOffW, retried, fill));
        end
      end
    end
    foreach (env.l1.inval_log[other]) begin
      if (taken < 0 && env.l1.inval_log[other].line == line && env.l1.inval_log[other].cycle >= fill) begin
        taken = env.l1.inval_log[other].cycle;
      end
    end
    if (retried < 0 || retried - fill > OwnershipHoldCycles) begin
      fail($sformatf("line %h: no write retry within %0d cycles of the ownership fill in cycle %0d (retry %0d)",
                     line << LineOffW, OwnershipHoldCycles, fill, retried));
    end
    if (taken < retried || taken - fill > OwnershipHoldCycles + 1) begin
      fail($sformatf("line %h: invalidation taken in cycle %0d, ownership fill %0d, retry %0d", line << LineOffW,
                     taken, fill, retried));
    end
    checked++;
  end
  note($sformatf("%0d ownership fills each followed by an invalidation, every retry done first", checked));
  if (checked < 40) fail($sformatf("only %0d ownership fills", checked));
  pass();
endtask

// Thread 0's MSHR quota written as 16 reads back 15. Thread 0 takes 15 MSHRs
// with a stream of misses, then thread 1's first load misses and must get the
// last one at once.
task automatic test_r6_quota_full();
  longint unsigned value;
  int most;
  int first_fill;
  int request;
  tb_flight load;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.line_absent = 1000;
  knobs.fill_min = 400;
  knobs.fill_max = 400;
  env.standard_pages(2, 0, 0);
  env.tlb.set_capacity(64);
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  for (int index = 0; index < 40; index++) begin
    env.add(0, with_operands(env.load(env.normal_pages[0][index % 2] + longint'(index) * LineBytes, SizeDouble),
                             OperandWithDispatch, 0));
  end
  for (int index = 0; index < 4; index++) begin
    env.add(1, with_operands(env.load(env.normal_pages[1][0] + longint'(index * 3) * LineBytes + 8, SizeDouble),
                             OperandWithDispatch, 0));
  end
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
  start();
  csr_write('h008, 64'h0C10);
  csr_read('h008, value);
  if (value != 64'h0C0F) fail($sformatf("MSHR_QUOTA reads %h after writing 0C10, expected 0C0F", value));
  csr_write('h010, 64'h0840);
  csr_read('h010, value);
  if (value != 64'h0840) fail($sformatf("REPLAY_CAP reads %h after writing 0840", value));

  env.core.threads[0].dispatch_enable = 1;
  most = 0;
  repeat (200) begin
    @(cycle_done);
    most = env.l1.outstanding_of(0) > most ? env.l1.outstanding_of(0) : most;
    if (env.l1.outstanding_of(0) > MshrQuotaMax) fail($sformatf("thread 0 holds %0d MSHRs", env.l1.outstanding_of(0)));
  end
  if (most != MshrQuotaMax) fail($sformatf("thread 0 reached only %0d MSHRs with its quota at %0d", most, MshrQuotaMax));
  env.core.threads[1].dispatch_enable = 1;
  while (!env.core.finished()) begin
    @(cycle_done);
    if (env.l1.outstanding_of(0) > MshrQuotaMax) fail($sformatf("thread 0 holds %0d MSHRs", env.l1.outstanding_of(0)));
  end
  first_fill = -1;
  foreach (env.l1.fill_log[index]) if (first_fill < 0) first_fill = int'(env.l1.fill_log[index].cycle);
  request = -1;
  foreach (env.l1.miss_log[index]) begin
    if (request < 0 && env.l1.miss_log[index].thread == 1) request = int'(env.l1.miss_log[index].cycle);
  end
  load = flight_of(1, 0);
  note($sformatf("thread 1 miss request in cycle %0d, first fill in %0d, thread 1 load written back in %0d",
                 request, first_fill, load.done_cycle));
  if (request < 0 || request >= first_fill) begin
    fail($sformatf("thread 1's first miss request in cycle %0d, not before thread 0's first fill in %0d", request,
                   first_fill));
  end
  csr_write('h008, 64'h0C0C);
  csr_write('h010, 64'h0808);
  finish_checks();
  pass();
endtask

// A MODE write during traffic: pending, every credit low until both threads
// are quiet, then the mode. Returns the cycle in which MODE first read back
// the new mode.
task automatic switch_during_traffic(bit strict, output longint active);
  int reads[$];
  longint written;
  longint quiet_seen;
  bit pending_seen;
  int slot_changes;
  active = -1;
  slot_changes = strict ? slot_starts.size() : slot_ends.size();
  pending_seen = 0;
  quiet_seen = -1;
  env.core.mode_settled = 0;
  void'(env.csr.request(1, 'h000, longint'(strict)));
  @(cycle_done);
  written = cycle;
  while (active < 0) begin
    reads.push_back(env.csr.request(0, 'h000, 0));
    @(cycle_done);
    if (cycle - written > 4000) fail($sformatf("mode %0d never took effect", strict));
    if (status_o[0].quiet && status_o[1].quiet && quiet_seen < 0) quiet_seen = cycle;
    if (cycle >= written + 2 && quiet_seen < 0 && credit_o != '0) begin
      fail($sformatf("credits %b %b while a mode change is pending", credit_o[0], credit_o[1]));
    end
    while (reads.size() > 0 && env.csr.results.exists(reads[0])) begin
      longint unsigned value;
      value = env.csr.results[reads[0]];
      env.csr.results.delete(reads[0]);
      void'(reads.pop_front());
      if (active >= 0) continue;
      if (value[1]) pending_seen = 1;
      if (value[0] == strict && !value[1]) active = cycle;
      else if (value[0] != !strict) fail($sformatf("MODE reads %h while the change is pending", value));
    end
  end
  while (reads.size() > 0) begin
    @(cycle_done);
    while (reads.size() > 0 && env.csr.results.exists(reads[0])) begin
      env.csr.results.delete(reads[0]);
      void'(reads.pop_front());
    end
  end
  if (!pending_seen) fail("MODE never showed the pending bit");
  if (quiet_seen < 0) fail("the mode changed before both threads were quiet");
  if (active - quiet_seen > 4) begin
    fail($sformatf("both threads quiet in cycle %0d, the mode read back only in %0d", quiet_seen, active));
  end

  // slot_o follows the mode, and strict mode starts in thread 0's slot
  begin
    longint changed;
    if ((strict ? slot_starts.size() : slot_ends.size()) != slot_changes + 1) begin
      fail($sformatf("slot_o.strict changed %0d times for one mode change", (strict ? slot_starts.size() : slot_ends.size()) - slot_changes));
    end
    changed = strict ? slot_starts[$] : slot_ends[$];
    if (changed < quiet_seen || changed > active) begin
      fail($sformatf("slot_o.strict changed in cycle %0d, outside the quiet cycle %0d and the readback in %0d", changed,
                     quiet_seen, active));
    end
    if (strict && slot_mismatches[SlotOrder] != 0) fail(slot_first_mismatch[SlotOrder]);
  end
  env.core.strict_mode = strict;
  env.l1.strict_mode = strict;
  env.core.mode_settled = 1;
  note($sformatf("mode %0d written in cycle %0d, both threads quiet in %0d, read back active in %0d", strict,
                 written, quiet_seen, active));
endtask

// Strict mode: every cache read, taken miss request and line write of a cycle
// belongs to one thread, and the owner alternates with the cycle.
function automatic void check_slots(longint first, longint last);
  int owner[longint];
  int phase;
  phase = -1;
  foreach (env.l1.read_log[index]) begin
    if (env.l1.read_log[index].cycle < first || env.l1.read_log[index].cycle > last) continue;
    check_slot(owner, phase, env.l1.read_log[index].cycle, int'(env.l1.read_log[index].thread), "cache read");
  end
  foreach (env.l1.miss_log[index]) begin
    if (env.l1.miss_log[index].cycle < first || env.l1.miss_log[index].cycle > last) continue;
    check_slot(owner, phase, env.l1.miss_log[index].cycle, int'(env.l1.miss_log[index].thread), "miss request");
  end
  foreach (env.l1.write_log[index]) begin
    if (env.l1.write_log[index].cycle < first || env.l1.write_log[index].cycle > last) continue;
    check_slot(owner, phase, env.l1.write_log[index].cycle, int'(env.l1.write_log[index].thread), "line write");
  end
  note($sformatf("strict mode: %0d cycles with port traffic between cycles %0d and %0d", owner.num(), first, last));
endfunction

function automatic void check_slot(ref int owner[longint], ref int phase, input longint at, input int thread,
                                   input string what);
  if (owner.exists(at) && owner[at] != thread) begin
    fail($sformatf("strict mode: %0s of thread %0d in cycle %0d, which thread %0d uses", what, thread, at, owner[at]));
  end
  owner[at] = thread;
  if (phase < 0) phase = int'((at + thread) % 2);
  if (int'((at + thread) % 2) != phase) begin
    fail($sformatf("strict mode: %0s of thread %0d in cycle %0d, the other thread's slot", what, thread, at));
  end
endfunction

// Mode changes during traffic both ways, strict-mode slots, and quota and cap
// writes during traffic.
task automatic test_mode_switch();
  longint active;
  longint strict_end;
  longint written;
  longint unsigned value;
  knobs.flush_mispredict = 1;
  knobs.flush_interrupt = 1;
  knobs.fill_min = 6;
  knobs.fill_max = 40;
  env.standard_pages(4, 12, 0);
  env.l1.keep_read_log = 1;
  for (int thread = 0; thread < NumThreads; thread++) env.random_program(thread, 600);
  start();

  // to strict during traffic, then strict traffic
  wait_cycles(300);
  switch_during_traffic(1, active);
  for (int thread = 0; thread < NumThreads; thread++) env.random_program(thread, 600);
  run_programs();
  wait_quiet(4000);
  strict_end = cycle;
  begin
    string problem;
    problem = slot_summary();
    if (problem != "") fail(problem);
  end
  check_slots(active + 1, strict_end);

  // back to shared during traffic
  for (int thread = 0; thread < NumThreads; thread++) env.random_program(thread, 600);
  wait_cycles(300);
  switch_during_traffic(0, active);

  // quota and cap writes during miss traffic
  knobs.line_absent = 900;
  for (int thread = 0; thread < NumThreads; thread++) begin
    for (int page = 0; page < 4; page++) begin
      void'(env.map_page(thread, 64'h6000_0000 + longint'(thread) * 64'h0100_0000 + longint'(page) * PageBytes,
                         PageOk));
    end
  end
  env.tlb.set_capacity(64);
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  for (int thread = 0; thread < NumThreads; thread++) env.random_program(thread, 1200);
  wait_cycles(200);
  csr_write('h010, 64'h4002);
  csr_write('h008, 64'h0F02);
  written = cycle;
  csr_read('h010, value);
  if (value != 64'h4002) fail($sformatf("REPLAY_CAP reads %h after writing 4002 during traffic", value));
  csr_read('h008, value);
  if (value != 64'h0F02) fail($sformatf("MSHR_QUOTA reads %h after writing 0F02 during traffic", value));
  begin
    int seen;
    int over;
    int requests;
    seen = env.l1.miss_log.size();
    over = 0;
    requests = 0;
    repeat (2000) begin
      @(cycle_done);
      while (seen < env.l1.miss_log.size()) begin
        if (env.l1.miss_log[seen].thread == 0 && env.l1.miss_log[seen].cycle > written + 40) begin
          requests++;
          if (env.l1.outstanding_of(0) > 2) over++;
        end
        seen++;
      end
      if (cycle > written + 40 && int'(status_o[0].rq) > 3) begin
        fail($sformatf("thread 0 has %0d waiting loads with its replay cap at 2", status_o[0].rq));
      end
    end
    note($sformatf("thread 0 made %0d miss requests under a quota of 2", requests));
    if (over > 0) fail($sformatf("thread 0 held more than 2 MSHRs at %0d of its miss requests", over));
    if (requests == 0) fail("thread 0 made no miss request under its new quota");
  end
  csr_write('h008, 64'h0C0C);
  csr_write('h010, 64'h0808);

  // strict again and back to shared, each with traffic in flight
  for (int thread = 0; thread < NumThreads; thread++) env.random_program(thread, 600);
  wait_cycles(150);
  switch_during_traffic(1, active);
  for (int thread = 0; thread < NumThreads; thread++) env.random_program(thread, 400);
  wait_cycles(150);
  switch_during_traffic(0, active);
  run_programs();
  if (slot_starts.size() != 2 || slot_ends.size() != 2) begin
    fail($sformatf("slot_o entered strict mode %0d times and left it %0d times, 2 each expected", slot_starts.size(),
                   slot_ends.size()));
  end
  begin
    string problem;
    problem = slot_summary();
    if (problem != "") fail(problem);
  end
  finish_checks();
  pass();
endtask

// MEASUREMENTS
// One thread's all-hit rate alone and beside the other thread streaming misses.
// +measured names the measured thread (1 unless given), +fill the fill latency
// (1 unless given, the shortest the model gives) and +commit_delay the cycles from
// writeback to commit (1 unless given). A ratio under 0.9, a miss thread under its
// minimum pick rate or a miss thread over its LQ reserve fails the run.
task automatic test_fairness();
  localparam real FairnessRatio = 0.9;
  localparam int MissPickCycles = 16;  // at least one pick in this many cycles with an eligible load
  localparam int Streams = 3;
  localparam int Patterns = 4;
  localparam int MissPages = 256;
  int window;
  int warmup;
  int measured;
  int missing;
  int fill;
  int commit_delay;
  real solo[Streams];
  real rates[Streams][Patterns];
  real pick_ratios[Streams][Patterns];
  bit runs[Streams][Patterns];
  string stream_names[Streams];
  string pattern_names[Patterns];
  string missed[$];
  longint unsigned miss_next;
  window = 3000;
  warmup = 500;
  measured = 1;
  fill = 1;
  commit_delay = 1;
  stream_names = '{"", "loads_only_", "same_bank_"};
  pattern_names = '{"sequential", "strided", "byte", "halfword"};
  runs = '{'{1, 1, 0, 0}, '{1, 1, 1, 1}, '{0, 1, 0, 0}};
  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("measured=%d", measured));
  void'($value$plusargs("fill=%d", fill));
  void'($value$plusargs("commit_delay=%d", commit_delay));
  if (measured != 0 && measured != 1) fail($sformatf("no thread %0d to measure", measured));
  if (commit_delay < 1) fail($sformatf("commit delay %0d, at least 1 expected", commit_delay));
  missing = 1 - measured;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = fill;
  knobs.fill_max = fill;
  knobs.commit_delay = commit_delay;
  env.standard_pages(3, 0, 0);
  env.warm_everything();
  knobs.line_absent = 1000;
  for (int page = 0; page < MissPages; page++) begin
    void'(env.map_page(missing, 64'h2000_0000 + longint'(page) * PageBytes, PageOk));
  end
  env.tlb.set_capacity(1024);
  foreach (env.tlb.spaces[thread]) env.tlb.spaces[thread].prefill();
  start();
  note($sformatf("thread %0d measured, thread %0d on misses, fill latency %0d, commit delay %0d", measured, missing,
                 fill, commit_delay));

  // Stream 0 is the 2:1 all-hit stream of the throughput target and stream 1 loads only.
  // Stream 2 loads word 0 of 64-byte records, so every load of both threads is on bank 0.
  // Every phase with misses starts on a page no earlier phase has touched.
  miss_next = 64'h2000_0000;
  for (int stream = 0; stream < Streams; stream++) begin
    for (int phase = 0; phase <= Patterns; phase++) begin
      int pattern;
      int ops;
      int others;
      int picks;
      int eligible;
      int measured_idle;
      int held_most;
      longint held[2];
      pattern = phase - 1;
      if (phase > 0 && !runs[stream][pattern]) continue;

      // measured thread
      for (int index = 0; index < (window + warmup) * 5 / 2; index++) begin
        longint unsigned va;
        if (stream == 2) begin
          va = env.normal_pages[measured][rng.range(0, 2)] + longint'(rng.range(0, LinesPerPage - 1) * LineBytes);
        end else begin
          va = env.normal_pages[measured][rng.range(0, 2)] + longint'(rng.range(0, PageBytes / 8 - 1) * 8);
        end
        if (stream == 0 && index % 3 == 2) begin
          env.add(measured, with_operands(env.store(va, SizeDouble, rng.next()), OperandWithDispatch,
                                          OperandWithDispatch));
        end else begin
          env.add(measured, with_operands(env.load(va, SizeDouble), OperandWithDispatch, 0));
        end
      end

      // thread on misses
      case (pattern)
        0: begin
          for (int index = 0; index < 8000; index++) begin
            env.add(missing, with_operands(env.load(miss_next, SizeDouble), OperandWithDispatch, 0));
            miss_next += 8;
          end
        end
        1: begin
          for (int index = 0; index < 48 * LinesPerPage; index++) begin
            longint unsigned word;
            word = (stream == 2) ? 0 : longint'(index % 8);
            env.add(missing, with_operands(env.load(miss_next + word * 8, SizeDouble), OperandWithDispatch, 0));
            miss_next += LineBytes;
          end
        end
        2: begin
          for (int index = 0; index < 16000; index++) begin
            env.add(missing, with_operands(env.load(miss_next, SizeByte), OperandWithDispatch, 0));
            miss_next += 1;
          end
        end
        3: begin
          for (int index = 0; index < 16000; index++) begin
            env.add(missing, with_operands(env.load(miss_next, SizeHalf), OperandWithDispatch, 0));
            miss_next += 2;
          end
        end
        default: ;
      endcase
      miss_next = (miss_next + PageBytes - 1) / PageBytes * PageBytes;
      if (miss_next > 64'h2000_0000 + longint'(MissPages) * PageBytes) fail("the miss streams ran past their pages");

      wait_cycles(warmup);
      ops = 0;
      others = 0;
      picks = 0;
      eligible = 0;
      measured_idle = 0;
      held_most = 0;
      held = '{0, 0};

      // The issue unit's eligible vector is not on a port, so it is read inside the block
      repeat (window) begin
        @(cycle_done);
        for (int port = 0; port < LoadPipes; port++) begin
          if (tlb_req_valid_o[port] && tlb_req_o[port].thread == thread_t'(missing)) picks++;
        end
`ifdef BLSU_GLS
        fail("the netlist keeps no name for the issue unit's eligible vector");
`else
        if (u_dut.u_issue.has_eligible[missing]) eligible++;
        if (!u_dut.u_issue.has_eligible[measured]) measured_idle++;
`endif
        held[0] += longint'(status_o[0].lq);
        held[1] += longint'(status_o[1].lq);
        if (int'(status_o[missing].lq) > held_most) held_most = int'(status_o[missing].lq);
        for (int pipe = 0; pipe < LoadPipes; pipe++) begin
          if (load_wb_valid_o[pipe] && load_wb_o[pipe].thread == thread_t'(measured)) ops++;
          if (load_wb_valid_o[pipe] && load_wb_o[pipe].thread == thread_t'(missing)) others++;
        end
        if (complete_valid_o[measured]) ops++;
      end
      if (env.core.threads[measured].next_index >= program_size(measured)) begin
        fail($sformatf("thread %0d's stream ran dry inside the window", measured));
      end
      if (phase > 0 && env.core.threads[missing].next_index >= program_size(missing)) begin
        fail($sformatf("thread %0d's stream ran dry inside the window", missing));
      end
      if (phase > 0 && eligible < MissPickCycles) begin
        fail($sformatf("thread %0d had an eligible load in only %0d cycles", missing, eligible));
      end
      if (phase == 0) begin
        solo[stream] = real'(ops) / real'(window);
      end else begin
        rates[stream][pattern] = real'(ops) / real'(window);
        // whole periods only, so the measure is exactly the guarantee
        pick_ratios[stream][pattern] = real'(picks) / real'(eligible / MissPickCycles);
      end
      note($sformatf("stream %0d phase %0d: thread %0d %0.3f ops per cycle, thread %0d %0.3f loads and %0.3f load-pipe picks per cycle, eligible in %0d of %0d cycles",
                     stream, phase, measured, real'(ops) / real'(window), missing, real'(others) / real'(window),
                     real'(picks) / real'(window), eligible, window));
      note($sformatf("  thread %0d without an eligible load in %0d cycles, LQ entries held on average %0.1f and %0.1f, thread %0d at most %0d",
                     measured, measured_idle, real'(held[0]) / real'(window), real'(held[1]) / real'(window),
                     missing, held_most));

      // The thread on misses borrows only while more than LqReserve pool entries are free, so
      // it holds at most its reserve and half the pool
      if (phase > 0 && held_most > LqReserve + (LqEntries - NumThreads * LqReserve) / 2) begin
        fail($sformatf("stream %0d, %0s misses: thread %0d held %0d LQ entries beside a thread on hits, at most %0d allowed",
                       stream, pattern_names[pattern], missing, held_most,
                       LqReserve + (LqEntries - NumThreads * LqReserve) / 2));
      end
      drop_unissued(0);
      drop_unissued(1);
      run_programs();
      wait_quiet(4000);
    end
  end

  for (int stream = 0; stream < Streams; stream++) begin
    info_measure($sformatf("fairness_%0ssolo_rate", stream_names[stream]), solo[stream]);
    for (int pattern = 0; pattern < Patterns; pattern++) begin
      string name;
      real ratio;
      if (!runs[stream][pattern]) continue;
      ratio = rates[stream][pattern] / solo[stream];
      name = $sformatf("fairness_%0s%0s_misses", stream_names[stream], pattern_names[pattern]);
      measure(name, ratio, FairnessRatio, 1);
      if (ratio < FairnessRatio) missed.push_back(name);
      name = $sformatf("fairness_%0s%0s_miss_picks", stream_names[stream], pattern_names[pattern]);
      measure(name, pick_ratios[stream][pattern], 1.0, 1);
      if (pick_ratios[stream][pattern] < 1.0) missed.push_back(name);
    end
  end
  if (missed.size() != 0) fail($sformatf("fairness targets missed: %p", missed));
  finish_checks();
  pass();
endtask

// Strict mode with a cache whose reads answer busy on a bank written in the
// same cycle: thread 1's writeback and completion trace alone, and beside
// several kinds of thread 0 traffic.
task automatic test_strict_trace();
  localparam int Runs = 6;
  string kinds[Runs];
  longint unsigned pages[Runs][$];
  tb_op_t solo_ops[$];
  rob_id_t start_id;
  tb_done_t traces[Runs][$];
  longint starts[Runs];
  int differences[Runs];
  int total;
  int runs;
  string problem;
  kinds = '{"idle", "mixed", "misses", "passing", "flushes", "atomics"};
  runs = $test$plusargs("atomic_kind") ? Runs : Runs - 1;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.walk_min = 6;
  knobs.walk_max = 6;
  knobs.fill_min = 10;
  knobs.fill_max = 10;
  knobs.tlb_entries = 3;
  knobs.bank_conflict = 1;
  env.tlb.set_capacity(3);

  // thread 0 pages, thread 1 pages and a copy of them for every later run
  for (int page = 0; page < 24; page++) void'(env.map_page(0, 64'h4000_0000 + longint'(page) * PageBytes, PageOk));
  void'(env.map_page(0, 64'h5000_0000, PagePageFault));
  void'(env.map_page(0, 64'h5080_0000, PageAccessFault));
  for (int page = 0; page < 4; page++) begin
    longint unsigned va;
    va = 64'h4100_0000 + longint'(page) * PageBytes;
    void'(env.map_page(1, va, PageOk));
    pages[0].push_back(va);
  end
  for (int line = 0; line < 8; line++) env.hot_lines[1].push_back(pages[0][line % 4] + longint'(line * 7) * LineBytes);
  for (int line = 0; line < 8; line++) env.hot_lines[0].push_back(env.normal_pages[0][line % 4] + longint'(line * 5) * LineBytes);
  env.mix_fence = 20;
  env.mix_misaligned = 60;
  env.mix_crossing = 10;
  for (int index = 0; index < 400; index++) begin
    tb_op_t op;
    op = env.random_op(1);
    op.base_delay = OperandWithDispatch;
    op.data_delay = OperandWithDispatch;
    solo_ops.push_back(op);
  end
  for (int run = 1; run < runs; run++) begin
    for (int page = 0; page < 4; page++) begin
      longint unsigned va;
      longint unsigned from;
      longint unsigned to;
      va = 64'h4200_0000 + longint'(run) * 64'h10_0000 + longint'(page) * PageBytes;
      to = env.map_page(1, va, PageOk);
      pages[run].push_back(va);
      from = env.translate(1, pages[0][page]);
      for (int line = 0; line < LinesPerPage; line++) env.l1.set_line((to >> LineOffW) + longint'(line), LineAbsent);
      for (int word = 0; word < PageBytes / 8; word++) begin
        env.set_dword(to + longint'(word * 8), env.memory.get_dword(from + longint'(word * 8)));
      end
      for (int line = 0; line < LinesPerPage; line++) begin
        env.l1.set_line((to >> LineOffW) + longint'(line), env.l1.line_state((from >> LineOffW) + longint'(line)));
      end
    end
  end
  env.core.threads[0].dispatch_enable = 0;
  env.core.threads[1].dispatch_enable = 0;
  start_id = env.core.threads[1].tail_id;
  start();
  set_mode(1);

  for (int run = 0; run < runs; run++) begin
    int misses_before;
    int flushes_before;
    int committed_before;

    // the same program, ROB IDs and PCs on this run's pages, an empty TLB and predictor
    foreach (solo_ops[index]) begin
      tb_op_t op;
      op = solo_ops[index];
      for (int page = 0; page < 4; page++) begin
        if ((op.va >> PageBits) == (pages[0][page] >> PageBits)) op.va = op.va - pages[0][page] + pages[run][page];
      end
      env.add(1, op);
      env.core.threads[1].ops[$].pc = solo_ops[index].pc;
    end
    env.core.threads[1].tail_id = start_id;
    env.tlb.spaces[1].cached.delete();
    csr_write(PredictorReg, 64'h3);
    wait_cycles(20);
    env.core.threads[1].done_log.delete();
    env.core.threads[1].keep_done = 1;
    // every run starts from an untrained predictor (enable and clear)
    csr_write('h018, 64'h3);
    misses_before = 0;
    foreach (env.l1.miss_log[index]) if (env.l1.miss_log[index].thread == 0) misses_before++;
    flushes_before = env.core.threads[0].flushes + env.core.threads[0].exceptions;
    committed_before = env.core.threads[0].committed;

    // thread 0 starts first, so that its traffic is in flight throughout
    if (run > 0) begin
      add_strict_traffic(kinds[run], 4000);
      env.core.threads[0].dispatch_enable = 1;
      wait_cycles(200);
    end
    wait_slot_of(1);

    // An atomic reads only in every fourth slot of its thread, so every run starts
    // in the same place of the eight-slot frame as the run alone.
    if (run > 0) while ((cycle + 1 - starts[0]) % (4 * NumThreads) != 0) @(cycle_done);
    env.core.threads[1].dispatch_enable = 1;
    starts[run] = cycle + 1;
    while (!env.core.threads[1].finished()) begin
      @(cycle_done);
      if (run > 0 && env.core.threads[0].finished()) fail($sformatf("thread 0's %0s traffic ended before thread 1's program", kinds[run]));
    end
    env.core.threads[1].keep_done = 0;
    traces[run] = env.core.threads[1].done_log;
    if (run > 0) begin
      int misses;
      drop_unissued(0);
      run_programs();
      misses = -misses_before;
      foreach (env.l1.miss_log[index]) if (env.l1.miss_log[index].thread == 0) misses++;
      note($sformatf("thread 0 %0s: %0d ops committed, %0d miss requests, %0d flushes and exceptions", kinds[run],
                     env.core.threads[0].committed - committed_before, misses,
                     env.core.threads[0].flushes + env.core.threads[0].exceptions - flushes_before));
      if (env.core.threads[0].committed - committed_before < 200) fail($sformatf("thread 0 %0s: too few ops committed", kinds[run]));
      if (kinds[run] == "misses" && misses < 150) fail($sformatf("thread 0 made only %0d miss requests", misses));
      if (kinds[run] == "flushes" && env.core.threads[0].flushes + env.core.threads[0].exceptions - flushes_before < 20) begin
        fail("thread 0 took fewer than 20 flushes and exceptions");
      end
    end
    wait_quiet(4000);
    env.core.threads[0].dispatch_enable = 0;
    env.core.threads[1].dispatch_enable = 0;
  end
  if (env.l1.late_fills != 0) fail($sformatf("%0d fills came late, so the cache model coupled the threads", env.l1.late_fills));
  if (traces[0].size() < solo_ops.size() / 2) fail("thread 1's trace is too short");
  note($sformatf("%0d reads answered busy for a write or fill of their bank", env.l1.bank_clashes));
  if (env.l1.bank_clashes == 0) fail("no read met a write or fill on its bank");

  // compare every run with the run alone
  total = 0;
  for (int run = 1; run < runs; run++) begin
    differences[run] = trace_differences(traces[0], traces[run], starts[0], starts[run], kinds[run]);
    note($sformatf("thread 1 trace: %0d entries alone, %0d beside thread 0 %0s traffic, %0d differences",
                   traces[0].size(), traces[run].size(), kinds[run], differences[run]));
    total += differences[run];
  end
  measure("strict_trace_differences", real'(total), 0.0, 0);
  problem = slot_summary();
  if (total != 0) fail($sformatf("thread 1's trace differs in %0d entries beside thread 0's traffic", total));
  if (problem != "") fail(problem);
  set_mode(0);
  finish_checks();
  pass();
endtask

task automatic run_test();
  case (test_name)
    "random": test_random();
    "reset": test_reset();
    "fwd_partial": test_fwd_partial();
    "fwd_full": test_forward(0);
    "fwd_wait_data": test_forward(1);
    "operand_pair": test_operand_pair();
    "miss": test_miss();
    "miss_same_line": test_miss_same_line();
    "csb_order": test_csb_order();
    "write_miss": test_write_miss();
    "fence": test_fence();
    "exceptions": test_exceptions();
    "flush_sweep": test_flush_sweep();
    "operand_flush": test_operand_flush();
    "pool_borrow": test_pool_borrow();
    "reserve": test_reserve();
    "csr": test_csr();
    "latency": if ($test$plusargs("ssit")) test_latency_ssit();
      else test_latency();
    "throughput": test_throughput();
    "iss_replay": test_iss_replay();
    "dr3_cap_oldest": test_dr3_cap_oldest();
    "dr5_miss_merge": test_dr5_miss_merge();
    "dr6_pool_return": test_dr6_pool_return();
    "dr8_interrupt_sweep": test_dr8_interrupt_sweep();
    "r4_generation_reuse": test_r4_generation_reuse();
    "r5_ownership_hold": test_r5_ownership_hold();
    "r5_ownership_busy": test_r5_ownership_busy();
    "r6_quota_full": test_r6_quota_full();
    "mode_switch": test_mode_switch();
    "fairness": test_fairness();
    "strict_trace": test_strict_trace();
    "storeset_flush": test_storeset_flush();
    default: begin
      bit found;
      run_speculation_test(test_name, found);
      if (!found) run_sweep_test(test_name, found);
      if (!found) run_strict_test(test_name, found);
      if (!found) run_snoop_test(test_name, found);
      if (!found) run_atomic_test(test_name, found);
      if (!found) run_atomic2_test(test_name, found);
      if (!found) run_split_test(test_name, found);
      if (!found) run_fair_test(test_name, found);
      if (!found) run_corner_test(test_name, found);
      if (!found) run_review_test(test_name, found);
      if (!found) run_head_test(test_name, found);
      if (!found) run_head_busy_test(test_name, found);
      if (!found) run_head_strict_busy_test(test_name, found);
      if (!found) run_head_busy_half_test(test_name, found);
      if (!found) run_head_strict_busy_half_test(test_name, found);
      if (!found) fail($sformatf("no test named %0s", test_name));
    end
  endcase
endtask
