// COUNTER CLEAR BESIDE ITS EVENT
// A write clears thread 0's load counter in a cycle in which loads written back
// in the cycle before reach the counter. The write drops that cycle's events, so
// the counter then holds exactly the loads written back from the write cycle on.
task automatic test_csr_clear_event();
  int counted;
  int last;
  tb_thread th;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  start();
  th = env.core.threads[0];
  for (int index = 0; index < 400; index++) begin
    env.add(0, env.load(env.normal_pages[0][index % 2] + longint'(index * 8 % PageBytes), SizeDouble));
  end

  // write presented in the cycle after a cycle with writebacks
  last = th.wb_ok;
  forever begin
    @(cycle_done);
    if (th.wb_ok >= 100 && th.wb_ok > last) break;
    last = th.wb_ok;
    if (cycle > 4000) fail("the load stream never reached 100 writebacks");
  end
  counted = th.wb_ok;
  void'(env.csr.request(1, 'h100, 0));
  note($sformatf("clear of thread 0's load counter in cycle %0d, %0d loads written back in cycle %0d", cycle + 1,
                 th.wb_ok - last, cycle));
  run_programs();
  th.wb_ok = th.wb_ok - counted;
  finish_checks();
  pass();
endtask

// EVERY REQUESTER ALLOCATES IN ONE CYCLE
// Both threads run at a quota of one MSHR, taken by a load miss of each. Thread
// 0's CSB asks for ownership of a line that is readable but not writable, and
// thread 1's AMO misses on an absent line, and both requests are refused while
// the quotas are full. A write of MSHR_QUOTA lets both through in one cycle.
// Thread 0's two loads to absent lines on different banks are added a swept
// number of cycles before that write, so that in one round both load pipes miss
// in that cycle as well and every requester allocates an MSHR at once.
task automatic test_miss_all_alloc();
  int together;
  knobs.quiet_core();
  knobs.quiet_memory();
  knobs.fill_min = 100;
  knobs.fill_max = 100;
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  start();
  together = 0;
  for (int round = 0; round < 8; round++) begin
    longint unsigned store_va;
    longint unsigned amo_va;
    longint unsigned held_va[NumThreads];
    longint unsigned load_va[LoadPipes];
    longint unsigned lines[$];
    int seen;
    int amo_index;
    int waited;
    seen = env.l1.miss_log.size();
    csr_write('h008, 64'h0101);

    // one MSHR held per thread, then the CSB's and the AMO's requests
    store_va = env.normal_pages[0][1] + longint'(round * 4) * LineBytes;
    amo_va = env.normal_pages[1][1] + longint'(round * 4) * LineBytes + longint'(rng.range(0, 7) * 8);
    lines.push_back(line_pa(0, store_va));
    lines.push_back(line_pa(1, amo_va));
    env.l1.set_line(lines[0], LineReadable);
    env.l1.set_line(lines[1], LineAbsent);
    for (int thread = 0; thread < NumThreads; thread++) begin
      held_va[thread] = env.normal_pages[thread][1] + longint'(round * 4 + 1) * LineBytes;
      lines.push_back(line_pa(thread, held_va[thread]));
      env.l1.set_line(lines[$], LineAbsent);
    end
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      load_va[pipe] = env.normal_pages[0][1] + longint'(round * 4 + 2 + pipe) * LineBytes + longint'(pipe * 8);
      lines.push_back(line_pa(0, load_va[pipe]));
      env.l1.set_line(lines[$], LineAbsent);
    end
    env.add(0, env.store(store_va + 16, SizeDouble, rng.next()));
    env.add(0, env.load(held_va[0], SizeDouble));
    amo_index = program_size(1);
    env.add(1, with_operands(env.amo(AmoAdd, amo_va, SizeDouble, rng.next()), 1000, OperandWithDispatch));
    env.add(1, env.load(held_va[1], SizeDouble));
    waited = 0;
    while (env.l1.miss_log.size() < seen + 2) begin
      @(cycle_done);
      if (++waited > 100) fail($sformatf("round %0d: the two held misses were never requested", round));
    end
    release_operands(1, amo_index, amo_index);
    env.core.threads[1].ops[amo_index].base_delay = OperandWithDispatch;
    waited = 0;
    while (!(u_dut.mshr_req[LoadPipes].valid && u_dut.mshr_req[LoadPipes+1].valid)) begin
      @(cycle_done);
      if (++waited > 100) fail($sformatf("round %0d: the CSB and the AMO never requested together", round));
    end

    // loads, then the quota write, presented round cycles later
    env.add(0, env.load(load_va[0], SizeDouble));
    env.add(0, env.load(load_va[1], SizeDouble));
    wait_cycles(round);
    void'(env.csr.request(1, 'h008, 64'h0C0C));
    for (waited = 0; !env.core.finished(); waited++) begin
      @(cycle_done);
      if (&u_dut.u_miss.alloc) begin
        for (int first = 0; first < $bits(u_dut.u_miss.alloc); first++) begin
          for (int second = first + 1; second < $bits(u_dut.u_miss.alloc); second++) begin
            if (u_dut.u_miss.alloc_index[first] == u_dut.u_miss.alloc_index[second]) begin
              fail($sformatf("round %0d: allocations in cycle %0d share MSHR %0d", round, cycle,
                             u_dut.u_miss.alloc_index[first]));
            end
          end
        end
        note($sformatf("round %0d: every requester allocated in cycle %0d", round, cycle));
        together++;
      end
      if (waited > 1000) fail($sformatf("round %0d: programs not done after %0d cycles", round, waited));
    end

    // one request per line, of the right kind
    foreach (lines[position]) begin
      int requests;
      requests = 0;
      for (int index = seen; index < env.l1.miss_log.size(); index++) begin
        if (env.l1.miss_log[index].line == lines[position]) begin
          requests++;
          if (env.l1.miss_log[index].kind != (position < 2 ? MissOwn : MissRead)) begin
            fail($sformatf("round %0d: line %h requested with kind %0d", round, lines[position] << LineOffW,
                           env.l1.miss_log[index].kind));
          end
        end
      end
      if (requests != 1) fail($sformatf("round %0d: %0d miss requests for line %h", round, requests,
                                        lines[position] << LineOffW));
    end
    wait_quiet(1000);
  end
  note($sformatf("%0d rounds with every requester allocating in one cycle", together));
  if (together == 0) fail("no round allocated an MSHR for every requester in one cycle");
  finish_checks();
  pass();
endtask

// ATOMIC KILLED WHILE ARMED
// An AMO at the ROB head is flushed in an armed cycle before its first cache
// read, while atomic_busy_o is still low. It must make no access before the
// flush, and its second run must write its line once.
task automatic test_atomic_kill_armed();
  int killed;
  knobs.quiet_core();
  knobs.quiet_memory();
  env.standard_pages(2, 0, 0);
  env.warm_everything();
  env.l1.keep_read_log = 1;
  start();
  killed = 0;
  for (int strict = 0; strict < 2; strict++) begin
    if (strict == 1) set_mode(1);
    for (int round = 0; round < 4; round++) begin
      int thread;
      int first;
      int reads;
      int early;
      int writes;
      longint unsigned va;
      longint unsigned line;
      longint armed;
      tb_thread th;
      tb_flight amo;
      thread = round % 2;
      th = env.core.threads[thread];
      va = env.normal_pages[thread][1] + longint'(strict * 8 + round) * LineBytes + longint'(rng.range(0, 7) * 8);
      line = line_pa(thread, va);
      env.l1.set_line(line, LineWritable);
      first = program_size(thread);
      env.add(thread, env.amo(AmoAdd, va, SizeDouble, rng.next()));
      while (!th.incarnation.exists(first)) @(cycle_done);
      amo = flight_of(thread, first);

      // the first armed cycle holds the picks, and the flush lands in the next one
      armed = -1;
      while (armed < 0) begin
        @(cycle_done);
        if (u_dut.u_atomic.held[thread]) begin
          armed = cycle;
          th.flush_index = first;
          th.flush_cycle = cycle + 1;
        end
        if (cycle > amo.dispatch_cycle + 100) fail($sformatf("round %0d: %0s never armed", round, amo.text()));
      end
      @(cycle_done);
      if (atomic_busy_o[thread]) fail($sformatf("round %0d: atomic_busy_o high in the flush cycle %0d", round, cycle));
      wait_thread_idle(thread, 300, $sformatf("round %0d", round));

      reads = 0;
      early = 0;
      writes = 0;
      foreach (env.l1.read_log[index]) begin
        if (env.l1.read_log[index].pa >> LineOffW == line) begin
          reads++;
          if (env.l1.read_log[index].cycle <= armed + 1) early++;
        end
      end
      foreach (env.l1.write_log[index]) if (env.l1.write_log[index].line == line) writes++;
      note($sformatf("%0s mode round %0d: %0s armed in cycle %0d, flushed in %0d, %0d reads and %0d writes of its line",
                     strict ? "strict" : "shared", round, amo.text(), armed, amo.kill_cycle, reads, writes));
      if (!amo.killed || amo.kill_cycle != armed + 1) begin
        fail($sformatf("round %0d: %0s not killed in cycle %0d", round, amo.text(), armed + 1));
      end
      if (early != 0 || reads == 0 || writes != 1) begin
        fail($sformatf("round %0d: %0d reads of the AMO's line up to the flush, %0d in all, %0d writes", round,
                       early, reads, writes));
      end
      killed++;
    end
  end
  note($sformatf("%0d AMOs killed while armed", killed));
  finish_checks();
  pass();
endtask

task automatic run_corner_test(string name, output bit found);
  found = 1;
  case (name)
    "csr_clear_event": test_csr_clear_event();
    "miss_all_alloc": test_miss_all_alloc();
    "atomic_kill_armed": test_atomic_kill_armed();
    default: found = 0;
  endcase
endtask
