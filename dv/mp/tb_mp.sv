module tb_mp;
  import blsu_pkg::*;
  import tb_pkg::*;
  import tb_mp_pkg::*;

  localparam int unsigned HalfPeriod = 1250;
  localparam int unsigned DriveDelay = 1;
  localparam int unsigned SampleDelay = 200;
  localparam longint unsigned SharedVa = 64'h6000_0000;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #(HalfPeriod) clk_i = ~clk_i;

  // DUT PORTS
  logic         [NumThreads-1:0][LanesPerThread-1:0] dispatch_valid_i [Lsus];
  dispatch_op_t [NumThreads-1:0][LanesPerThread-1:0] dispatch_op_i    [Lsus];
  credit_t      [NumThreads-1:0]                     credit_o         [Lsus];
  alloc_tag_t   [NumThreads-1:0][LanesPerThread-1:0] dispatch_tag_o   [Lsus];
  logic         [OperandPorts-1:0]                   operand_valid_i  [Lsus];
  operand_t     [OperandPorts-1:0]                   operand_i        [Lsus];
  logic         [LoadPipes-1:0]                      load_wb_valid_o  [Lsus];
  load_wb_t     [LoadPipes-1:0]                      load_wb_o        [Lsus];
  logic         [NumThreads-1:0]                     complete_valid_o [Lsus];
  completion_t  [NumThreads-1:0]                     complete_o       [Lsus];
  logic         [NumThreads-1:0]                     replay_valid_o   [Lsus];
  replay_req_t  [NumThreads-1:0]                     replay_o         [Lsus];
  logic         [NumThreads-1:0][CommitLanes-1:0]    commit_valid_i   [Lsus];
  alloc_tag_t   [NumThreads-1:0][CommitLanes-1:0]    commit_tag_i     [Lsus];
  logic         [NumThreads-1:0]                     rob_head_valid_i [Lsus];
  rob_id_t      [NumThreads-1:0]                     rob_head_i       [Lsus];
  logic         [NumThreads-1:0]                     flush_valid_i    [Lsus];
  rob_id_t      [NumThreads-1:0]                     flush_rob_id_i   [Lsus];
  logic         [NumThreads-1:0]                     atomic_busy_o    [Lsus];
  logic         [TlbPorts-1:0]                       tlb_req_valid_o  [Lsus];
  tlb_req_t     [TlbPorts-1:0]                       tlb_req_o        [Lsus];
  tlb_resp_t    [TlbPorts-1:0]                       tlb_resp_i       [Lsus];
  walk_mask_t   [NumThreads-1:0]                     tlb_wake_i       [Lsus];
  logic         [LoadPipes-1:0]                      cache_rd_valid_o [Lsus];
  cache_rd_req_t [LoadPipes-1:0]                     cache_rd_o       [Lsus];
  cache_rd_resp_t [LoadPipes-1:0]                    cache_rd_resp_i  [Lsus];
  logic                                              cache_wr_valid_o [Lsus];
  cache_wr_req_t                                     cache_wr_o       [Lsus];
  write_status_e                                     cache_wr_resp_i  [Lsus];
  logic                                              miss_valid_o     [Lsus];
  miss_req_t                                         miss_o           [Lsus];
  logic                                              miss_ready_i     [Lsus];
  logic                                              fill_valid_i     [Lsus];
  mshr_idx_t                                         fill_mshr_i      [Lsus];
  logic                                              inval_valid_i    [Lsus];
  logic                                              inval_ready_o    [Lsus];
  inval_t                                            inval_i          [Lsus];
  logic                                              csr_valid_i      [Lsus];
  logic                                              csr_write_i      [Lsus];
  logic         [CsrAddrW-1:0]                       csr_addr_i       [Lsus];
  xdata_t                                            csr_wdata_i      [Lsus];
  logic                                              csr_rvalid_o     [Lsus];
  xdata_t                                            csr_rdata_o      [Lsus];
  status_t      [NumThreads-1:0]                     status_o         [Lsus];
  slot_t                                             slot_o           [Lsus];

  for (genvar lsu = 0; lsu < Lsus; lsu++) begin : g_lsu
    blsu_top u_dut (
      .clk_i,
      .rst_ni,
      .dispatch_valid_i(dispatch_valid_i[lsu]),
      .dispatch_op_i   (dispatch_op_i[lsu]),
      .credit_o        (credit_o[lsu]),
      .dispatch_tag_o  (dispatch_tag_o[lsu]),
      .operand_valid_i (operand_valid_i[lsu]),
      .operand_i       (operand_i[lsu]),
      .load_wb_valid_o (load_wb_valid_o[lsu]),
      .load_wb_o       (load_wb_o[lsu]),
      .complete_valid_o(complete_valid_o[lsu]),
      .complete_o      (complete_o[lsu]),
      .replay_valid_o  (replay_valid_o[lsu]),
      .replay_o        (replay_o[lsu]),
      .commit_valid_i  (commit_valid_i[lsu]),
      .commit_tag_i    (commit_tag_i[lsu]),
      .rob_head_valid_i(rob_head_valid_i[lsu]),
      .rob_head_i      (rob_head_i[lsu]),
      .flush_valid_i   (flush_valid_i[lsu]),
      .flush_rob_id_i  (flush_rob_id_i[lsu]),
      .atomic_busy_o   (atomic_busy_o[lsu]),
      .tlb_req_valid_o (tlb_req_valid_o[lsu]),
      .tlb_req_o       (tlb_req_o[lsu]),
      .tlb_resp_i      (tlb_resp_i[lsu]),
      .tlb_wake_i      (tlb_wake_i[lsu]),
      .cache_rd_valid_o(cache_rd_valid_o[lsu]),
      .cache_rd_o      (cache_rd_o[lsu]),
      .cache_rd_resp_i (cache_rd_resp_i[lsu]),
      .cache_wr_valid_o(cache_wr_valid_o[lsu]),
      .cache_wr_o      (cache_wr_o[lsu]),
      .cache_wr_resp_i (cache_wr_resp_i[lsu]),
      .miss_valid_o    (miss_valid_o[lsu]),
      .miss_o          (miss_o[lsu]),
      .miss_ready_i    (miss_ready_i[lsu]),
      .fill_valid_i    (fill_valid_i[lsu]),
      .fill_mshr_i     (fill_mshr_i[lsu]),
      .inval_valid_i   (inval_valid_i[lsu]),
      .inval_ready_o   (inval_ready_o[lsu]),
      .inval_i         (inval_i[lsu]),
      .csr_valid_i     (csr_valid_i[lsu]),
      .csr_write_i     (csr_write_i[lsu]),
      .csr_addr_i      (csr_addr_i[lsu]),
      .csr_wdata_i     (csr_wdata_i[lsu]),
      .csr_rvalid_o    (csr_rvalid_o[lsu]),
      .csr_rdata_o     (csr_rdata_o[lsu]),
      .status_o        (status_o[lsu]),
      .slot_o          (slot_o[lsu])
    );
  end

  // ENVIRONMENT
  tb_directory directory;
  tb_env env[Lsus];
  event cycle_done;
  bit reset_release_request;

  function automatic void drive_ports(int lsu);
    tb_env lsu_env;
    lsu_env = env[lsu];
    dispatch_valid_i[lsu] = lsu_env.core.dispatch_valid;
    dispatch_op_i[lsu] = lsu_env.core.dispatch_op;
    operand_valid_i[lsu] = lsu_env.core.operand_valid;
    operand_i[lsu] = lsu_env.core.operand;
    commit_valid_i[lsu] = lsu_env.core.commit_valid;
    commit_tag_i[lsu] = lsu_env.core.commit_tag;
    rob_head_valid_i[lsu] = lsu_env.core.rob_head_valid;
    rob_head_i[lsu] = lsu_env.core.rob_head;
    flush_valid_i[lsu] = lsu_env.core.flush_valid;
    flush_rob_id_i[lsu] = lsu_env.core.flush_rob_id;
    for (int port = 0; port < TlbPorts; port++) tlb_resp_i[lsu][port] = lsu_env.tlb.resp[port];
    for (int thread = 0; thread < NumThreads; thread++) tlb_wake_i[lsu][thread] = lsu_env.tlb.wake[thread];
    for (int pipe = 0; pipe < LoadPipes; pipe++) cache_rd_resp_i[lsu][pipe] = lsu_env.l1.rd_resp[pipe];
    cache_wr_resp_i[lsu] = lsu_env.l1.wr_resp;
    miss_ready_i[lsu] = lsu_env.l1.miss_ready;
    fill_valid_i[lsu] = lsu_env.l1.fill_valid;
    fill_mshr_i[lsu] = lsu_env.l1.fill_mshr;
    inval_valid_i[lsu] = lsu_env.l1.inval_valid;
    inval_i[lsu] = lsu_env.l1.inval;
    csr_valid_i[lsu] = lsu_env.csr.valid;
    csr_write_i[lsu] = lsu_env.csr.write;
    csr_addr_i[lsu] = lsu_env.csr.addr;
    csr_wdata_i[lsu] = lsu_env.csr.wdata;
  endfunction

  function automatic void check_reset_outputs(int lsu);
    if (load_wb_valid_o[lsu] !== '0 || complete_valid_o[lsu] !== '0 || replay_valid_o[lsu] !== '0 ||
        tlb_req_valid_o[lsu] !== '0 || cache_rd_valid_o[lsu] !== '0 || cache_wr_valid_o[lsu] !== 1'b0 ||
        miss_valid_o[lsu] !== 1'b0 || csr_rvalid_o[lsu] !== 1'b0) begin
      fail($sformatf("LSU %0d: a valid output is not low in reset", lsu));
    end
    if (credit_o[lsu] !== '0) fail($sformatf("LSU %0d: a credit is not low in reset", lsu));
    if (inval_ready_o[lsu] !== 1'b0) fail($sformatf("LSU %0d: inval_ready_o is not low in reset", lsu));
  endfunction

  function automatic bit quiet();
    foreach (env[lsu]) begin
      if (!(status_o[lsu][0].quiet && status_o[lsu][1].quiet && env[lsu].l1.outstanding() == 0)) return 0;
    end
    return 1;
  endfunction

  initial begin : cycle_loop
    bit in_reset;
    credit_t [NumThreads-1:0] credit_seen[Lsus];
    status_t [NumThreads-1:0] status_seen[Lsus];
    bit miss_waiting[Lsus];
    miss_req_t miss_last[Lsus];
    for (int lsu = 0; lsu < Lsus; lsu++) begin
      dispatch_valid_i[lsu] = '0;
      operand_valid_i[lsu] = '0;
      commit_valid_i[lsu] = '0;
      rob_head_valid_i[lsu] = '0;
      flush_valid_i[lsu] = '0;
      miss_ready_i[lsu] = 1'b0;
      fill_valid_i[lsu] = 1'b0;
      inval_valid_i[lsu] = 1'b0;
      csr_valid_i[lsu] = 1'b0;
      tlb_wake_i[lsu] = '0;
    end
    wait (env[Lsus-1] != null);
    forever begin
      @(negedge clk_i);
      cycle++;
      if (reset_release_request) begin
        rst_ni = 1'b1;
        reset_release_request = 0;
        foreach (env[lsu]) env[lsu].leave_reset();
      end
      #(DriveDelay);
      in_reset = !rst_ni;
      foreach (env[lsu]) begin
        credit_seen[lsu] = credit_o[lsu];
        status_seen[lsu] = status_o[lsu];
        env[lsu].l1.slot = in_reset ? slot_t'(0) : slot_o[lsu];
        env[lsu].csr.drive(in_reset);
        env[lsu].core.drive(in_reset, credit_seen[lsu]);
        env[lsu].tlb.drive();
      end
      directory.step();
      foreach (env[lsu]) begin
        env[lsu].l1.drive();
        drive_ports(lsu);
      end

      #(SampleDelay - DriveDelay);
      foreach (env[lsu]) begin
        if (in_reset) begin
          check_reset_outputs(lsu);
        end else begin
          if (credit_o[lsu] !== credit_seen[lsu]) fail($sformatf("LSU %0d: credit_o changed within a cycle", lsu));
          if (status_o[lsu] !== status_seen[lsu]) fail($sformatf("LSU %0d: status_o changed within a cycle", lsu));
          env[lsu].core.sample(dispatch_tag_o[lsu], load_wb_valid_o[lsu], load_wb_o[lsu],
                               complete_valid_o[lsu], complete_o[lsu], replay_valid_o[lsu],
                               replay_o[lsu], atomic_busy_o[lsu], status_o[lsu], credit_o[lsu]);
        end
        // shared mode holds a miss request with its content until ready
        if (!in_reset && miss_waiting[lsu] && (miss_valid_o[lsu] !== 1'b1 || miss_o[lsu] !== miss_last[lsu])) begin
          fail($sformatf("LSU %0d miss request dropped or changed before miss_ready_i", lsu));
        end
        miss_waiting[lsu] = !in_reset && miss_valid_o[lsu] && !miss_ready_i[lsu];
        miss_last[lsu] = miss_o[lsu];
        if (verbose > 1 && miss_valid_o[lsu]) begin
          note($sformatf("LSU %0d miss port MSHR %0d line %h thread %0d kind %0d ready %b", lsu,
                         miss_o[lsu].mshr, longint'(miss_o[lsu].line) << LineOffW, miss_o[lsu].thread,
                         miss_o[lsu].kind, miss_ready_i[lsu]));
        end
        env[lsu].tlb.sample(in_reset, tlb_req_valid_o[lsu], tlb_req_o[lsu]);
        env[lsu].l1.sample(in_reset, cache_rd_valid_o[lsu], cache_rd_o[lsu], cache_wr_valid_o[lsu],
                           cache_wr_o[lsu], miss_valid_o[lsu], miss_o[lsu], inval_ready_o[lsu],
                           atomic_busy_o[lsu]);
        env[lsu].csr.sample(in_reset, csr_rvalid_o[lsu], csr_rdata_o[lsu]);
        env[lsu].watch();
      end
      directory.check_single_writer();
      ->cycle_done;
    end
  end

  // TEST CONTROL
  task automatic wait_cycles(int count);
    repeat (count) @(cycle_done);
  endtask

  task automatic csr_read(int lsu, int addr, output longint unsigned data);
    int id;
    id = env[lsu].csr.request(0, addr, 0);
    while (!env[lsu].csr.results.exists(id)) @(cycle_done);
    data = env[lsu].csr.results[id];
    env[lsu].csr.results.delete(id);
  endtask

  // Both blocks quiet, every store written, and the counters the testbench counts exactly.
  task automatic finish_checks();
    int waited;
    waited = 0;
    while (!quiet()) begin
      @(cycle_done);
      if (++waited > 4000) fail("blocks not quiet 4000 cycles after the last commit");
    end
    wait_cycles(OperandDrainCycles + 4);
    foreach (env[lsu]) begin
      env[lsu].check_drained();
      for (int thread = 0; thread < NumThreads; thread++) begin
        tb_thread th;
        longint unsigned value;
        int base;
        th = env[lsu].core.threads[thread];
        base = thread == 0 ? 'h100 : 'h180;
        if (status_o[lsu][thread].lq != 0 || status_o[lsu][thread].sq != 0 ||
            status_o[lsu][thread].csb != 0 || status_o[lsu][thread].mshr != 0) begin
          fail($sformatf("LSU %0d thread %0d status %p at the end", lsu, thread, status_o[lsu][thread]));
        end
        csr_read(lsu, base + 'h00, value);
        if (value[31:0] != 32'(th.wb_ok)) begin
          fail($sformatf("hart %0d load counter %0d, %0d loads written back without exception",
                         th.hart, value[31:0], th.wb_ok));
        end
        csr_read(lsu, base + 'h60, value);
        if (value[31:0] != 32'(th.dropped_expected)) begin
          fail($sformatf("hart %0d dropped-operand counter %0d, %0d stale operands sent", th.hart,
                         value[31:0], th.dropped_expected));
        end
      end
    end
  endtask

  function automatic tb_thread hart_thread(int hart);
    return env[hart / NumThreads].core.threads[hart % NumThreads];
  endfunction

  // Pages every hart maps at the same VA, enough for fresh lines in every iteration.
  function automatic void map_shared(int pages, ref longint unsigned lines[$]);
    for (int page = 0; page < pages; page++) begin
      longint unsigned pa_page;
      longint unsigned va;
      pa_page = env[0].new_pa_page();
      va = SharedVa + longint'(page) * PageBytes;
      foreach (env[lsu]) begin
        env[lsu].pa_used[pa_page] = 1;
        env[lsu].pa_pages.push_back(pa_page);
        env[lsu].l1.page_thread[pa_page] = -1;
        for (int thread = 0; thread < NumThreads; thread++) begin
          env[lsu].tlb.spaces[thread].map(va, pa_page << PageBits, PageOk);
          blsu_ref_map(env[lsu].core.threads[thread].hart, va, pa_page << PageBits, int'(PageOk));
        end
      end
      for (int line = 0; line < LinesPerPage; line++) begin
        lines.push_back((pa_page << (PageBits - LineOffW)) + longint'(line));
      end
    end
    for (int index = lines.size() - 1; index > 0; index--) begin
      int other;
      longint unsigned swap;
      other = rng.range(0, index);
      swap = lines[index];
      lines[index] = lines[other];
      lines[other] = swap;
    end
  endfunction

  function automatic longint unsigned va_of(longint unsigned pa, longint unsigned pa_pages[$]);
    foreach (pa_pages[index]) begin
      if (pa_pages[index] == pa >> PageBits) return SharedVa + longint'(index) * PageBytes + (pa & (PageBytes - 1));
    end
    fail($sformatf("PA %h is on no shared page", pa));
    return 0;
  endfunction

  task automatic test_litmus();
    tb_litmus litmus;
    string file;
    string problem;
    string hart_text;
    int iterations;
    int skew;
    int pages;
    longint unsigned lines[$];
    longint unsigned shared_pages[$];

    iterations = 200;
    skew = 24;
    knobs.fill_min = 2;
    knobs.fill_max = 20;
    knobs.read_plusargs();
    void'($value$plusargs("iterations=%d", iterations));
    void'($value$plusargs("skew=%d", skew));
    if (!$value$plusargs("litmus=%s", file)) fail("no litmus file given (+litmus=PATH)");
    litmus = new();
    problem = litmus.load(file);
    if (problem != "") fail(problem);

    // +harts=0213 places litmus thread i on the i-th hart named
    if ($value$plusargs("harts=%s", hart_text)) begin
      if (hart_text.len() != litmus.threads.size()) fail($sformatf("+harts=%0s does not name %0d harts", hart_text, litmus.threads.size()));
      litmus.harts.delete();
      for (int index = 0; index < hart_text.len(); index++) begin
        int hart;
        hart = hart_text.getc(index) - "0";
        if (hart < 0 || hart >= Lsus * NumThreads || hart inside {litmus.harts}) fail($sformatf("+harts=%0s is not a set of harts 0 to 3", hart_text));
        litmus.harts.push_back(hart);
      end
    end
    begin
      string text;
      text = $sformatf("litmus %0s from %0s, %0d iterations, skew up to %0d cycles, harts", litmus.name, file, iterations, skew);
      foreach (litmus.harts[thread]) text = {text, $sformatf(" %0d (LSU %0d thread %0d)", litmus.harts[thread], litmus.harts[thread] / NumThreads, litmus.harts[thread] % NumThreads)};
      note(text);
    end

    foreach (env[lsu]) env[lsu].core.check_values = 0;
    pages = (iterations * litmus.locations.size() + LinesPerPage - 1) / LinesPerPage + 1;
    map_shared(pages, lines);
    foreach (env[0].pa_pages[index]) shared_pages.push_back(env[0].pa_pages[index]);

    wait_cycles(4);
    reset_release_request = 1;
    @(cycle_done);

    for (int iteration = 0; iteration < iterations; iteration++) begin
      longint unsigned pa[$];
      int first[$];
      longint start[$];
      bit done;

      // FRESH LINES
      directory.focus.delete();
      foreach (litmus.locations[location]) begin
        longint unsigned line;
        line = lines.pop_front();
        pa.push_back((line << LineOffW) + longint'(rng.range(0, Banks - 1) * WordBytes));
        directory.set_dword(pa[location], litmus.init[location]);
        blsu_ref_mem_set(0, pa[location], litmus.init[location]);
        directory.focus.push_back(line);
        directory.place_line(line);
      end

      // PROGRAMS
      foreach (litmus.threads[thread]) begin
        tb_thread th;
        tb_env lsu_env;
        th = hart_thread(litmus.harts[thread]);
        lsu_env = env[litmus.harts[thread] / NumThreads];
        th.dispatch_enable = 0;
        first.push_back(th.ops.size());
        foreach (litmus.threads[thread].ops[index]) begin
          tb_litmus_op_t op;
          op = litmus.threads[thread].ops[index];
          case (op.kind)
            LitmusLoad: lsu_env.add(th.id, lsu_env.load(va_of(pa[op.location], shared_pages), SizeDouble));
            LitmusStore: lsu_env.add(th.id, lsu_env.store(va_of(pa[op.location], shared_pages), SizeDouble, op.value));
            LitmusFence: lsu_env.add(th.id, lsu_env.fence(op.pred, op.succ));
            default: begin
              tb_op_t fence_tso;
              fence_tso = lsu_env.make_op(OpFenceTso, 0, SizeByte, 0, 0);
              lsu_env.add(th.id, fence_tso);
            end
          endcase
        end
        start.push_back(cycle + longint'(rng.range(0, skew)));
      end

      // RUN WITH SKEW
      done = 0;
      while (!done) begin
        @(cycle_done);
        done = 1;
        foreach (litmus.threads[thread]) begin
          tb_thread th;
          th = hart_thread(litmus.harts[thread]);
          if (cycle >= start[thread] && !th.dispatch_enable) begin
            th.dispatch_enable = 1;
            env[litmus.harts[thread] / NumThreads].core.last_progress = cycle;
          end
          if (!th.finished() || !th.drain.all_written()) done = 0;
        end
        foreach (env[lsu]) if (env[lsu].l1.outstanding() != 0) done = 0;
      end

      // The last line write reaches the memory model in the cycle after it.
      wait_cycles(2);

      // OUTCOME
      litmus.start_iteration();
      foreach (litmus.threads[thread]) begin
        tb_thread th;
        th = hart_thread(litmus.harts[thread]);
        foreach (litmus.threads[thread].ops[index]) begin
          tb_litmus_op_t op;
          op = litmus.threads[thread].ops[index];
          if (op.kind == LitmusLoad) begin
            litmus.registers[thread][op.register_index] = th.incarnation[first[thread] + index].value;
          end
        end
      end
      foreach (litmus.locations[location]) litmus.finals[location] = directory.get_dword(pa[location]);
      problem = litmus.impossible_value();
      if (problem != "") fail($sformatf("iteration %0d: %0s (outcome %0s)", iteration, problem, litmus.outcome()));
      if (verbose > 0) note($sformatf("iteration %0d: %0s", iteration, litmus.outcome()));
      litmus.record(iteration);
    end

    finish_checks();
    litmus.report();
    $display("[%0d] stats: L2 requests %0d invalidations sent %0d waits %0d; fills %0d/%0d invalidations taken %0d/%0d",
             cycle, directory.started, directory.sent, directory.waits, env[0].l1.fills, env[1].l1.fills,
             env[0].l1.invalidations, env[1].l1.invalidations);
    foreach (litmus.forbidden[index]) begin
      if (litmus.forbidden[index].hits > 0) begin
        fail($sformatf("forbidden outcome %0s in iteration %0d (%0s), %0d of %0d iterations",
                       litmus.forbidden[index].text, litmus.forbidden[index].first_iteration,
                       litmus.forbidden[index].first_outcome, litmus.forbidden[index].hits,
                       litmus.iterations));
      end
    end
    $display("TEST PASSED %0s", test_name);
    $finish;
  endtask

  initial begin : control
    int seed;
    string name;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if ($value$plusargs("test=%s", name)) test_name = name;
    void'($value$plusargs("verbose=%d", verbose));
    rng = new(longint'(seed));
    knobs.read_plusargs();
    blsu_ref_reset(1);
    directory = new();
    directory.read_plusargs();
    for (int lsu = 0; lsu < Lsus; lsu++) env[lsu] = new(directory, lsu);
    foreach (env[lsu]) void'($value$plusargs("max_cycles=%d", env[lsu].max_cycles));
    $display("test %0s seed %0d", test_name, seed);
    case (test_name)
      "litmus": test_litmus();
      default: fail($sformatf("no test named %0s", test_name));
    endcase
  end
endmodule
