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
        expected[thread]++;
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
  if (env.core.threads[0].flushes != planned) begin
    fail($sformatf("%0d flushes made, %0d planned", env.core.threads[0].flushes, planned));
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
  measure("load_to_use_hit", real'(hit[hit.size() / 2]), 4.0, 0);
  measure("load_to_use_hit_late_base", real'(hit_late[hit_late.size() / 2]), 4.0, 0);
  measure("load_to_use_forward", real'(forward[forward.size() / 2]), 4.0, 0);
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
      if (is_store != 0) begin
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
  end
  start();
  run_programs();
  finish_checks();
  note($sformatf("%0d trace ops replayed on %0d thread(s)", count, dual ? 2 : 1));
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
    "latency": test_latency();
    "throughput": test_throughput();
    "iss_replay": test_iss_replay();
    default: fail($sformatf("no test named %0s", test_name));
  endcase
endtask
