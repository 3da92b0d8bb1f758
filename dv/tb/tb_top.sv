module tb_top;
  import blsu_pkg::*;
  import tb_pkg::*;

  localparam int unsigned HalfPeriod = 1250;
  localparam int unsigned DriveDelay = 1;
  localparam int unsigned ResetDelay = 100;  // asynchronous reset lands here
  localparam int unsigned SampleDelay = 200;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #(HalfPeriod) clk_i = ~clk_i;

  // DUT PORTS
  logic         [NumThreads-1:0][LanesPerThread-1:0] dispatch_valid_i;
  dispatch_op_t [NumThreads-1:0][LanesPerThread-1:0] dispatch_op_i;
  credit_t      [NumThreads-1:0]                     credit_o;
  alloc_tag_t   [NumThreads-1:0][LanesPerThread-1:0] dispatch_tag_o;
  logic         [OperandPorts-1:0]                   operand_valid_i;
  operand_t     [OperandPorts-1:0]                   operand_i;
  logic         [LoadPipes-1:0]                      load_wb_valid_o;
  load_wb_t     [LoadPipes-1:0]                      load_wb_o;
  logic         [NumThreads-1:0]                     complete_valid_o;
  completion_t  [NumThreads-1:0]                     complete_o;
  logic         [NumThreads-1:0]                     replay_valid_o;
  replay_req_t  [NumThreads-1:0]                     replay_o;
  logic         [NumThreads-1:0][CommitLanes-1:0]    commit_valid_i;
  alloc_tag_t   [NumThreads-1:0][CommitLanes-1:0]    commit_tag_i;
  logic         [NumThreads-1:0]                     rob_head_valid_i;
  rob_id_t      [NumThreads-1:0]                     rob_head_i;
  logic         [NumThreads-1:0]                     flush_valid_i;
  rob_id_t      [NumThreads-1:0]                     flush_rob_id_i;
  logic         [NumThreads-1:0]                     atomic_busy_o;
  logic         [TlbPorts-1:0]                       tlb_req_valid_o;
  tlb_req_t     [TlbPorts-1:0]                       tlb_req_o;
  tlb_resp_t    [TlbPorts-1:0]                       tlb_resp_i;
  walk_mask_t   [NumThreads-1:0]                     tlb_wake_i;
  logic         [LoadPipes-1:0]                      cache_rd_valid_o;
  cache_rd_req_t [LoadPipes-1:0]                     cache_rd_o;
  cache_rd_resp_t [LoadPipes-1:0]                    cache_rd_resp_i;
  logic                                              cache_wr_valid_o;
  cache_wr_req_t                                     cache_wr_o;
  write_status_e                                     cache_wr_resp_i;
  logic                                              miss_valid_o;
  miss_req_t                                         miss_o;
  logic                                              miss_ready_i;
  logic                                              fill_valid_i;
  mshr_idx_t                                         fill_mshr_i;
  logic                                              inval_valid_i;
  logic                                              inval_ready_o;
  inval_t                                            inval_i;
  logic                                              csr_valid_i;
  logic                                              csr_write_i;
  logic         [CsrAddrW-1:0]                       csr_addr_i;
  xdata_t                                            csr_wdata_i;
  logic                                              csr_rvalid_o;
  xdata_t                                            csr_rdata_o;
  status_t      [NumThreads-1:0]                     status_o;
  slot_t                                             slot_o;

  blsu_top u_dut (
    .clk_i,
    .rst_ni,
    .dispatch_valid_i,
    .dispatch_op_i,
    .credit_o,
    .dispatch_tag_o,
    .operand_valid_i,
    .operand_i,
    .load_wb_valid_o,
    .load_wb_o,
    .complete_valid_o,
    .complete_o,
    .replay_valid_o,
    .replay_o,
    .commit_valid_i,
    .commit_tag_i,
    .rob_head_valid_i,
    .rob_head_i,
    .flush_valid_i,
    .flush_rob_id_i,
    .atomic_busy_o,
    .tlb_req_valid_o,
    .tlb_req_o,
    .tlb_resp_i,
    .tlb_wake_i,
    .cache_rd_valid_o,
    .cache_rd_o,
    .cache_rd_resp_i,
    .cache_wr_valid_o,
    .cache_wr_o,
    .cache_wr_resp_i,
    .miss_valid_o,
    .miss_o,
    .miss_ready_i,
    .fill_valid_i,
    .fill_mshr_i,
    .inval_valid_i,
    .inval_ready_o,
    .inval_i,
    .csr_valid_i,
    .csr_write_i,
    .csr_addr_i,
    .csr_wdata_i,
    .csr_rvalid_o,
    .csr_rdata_o,
    .status_o,
    .slot_o
  );

  // ENVIRONMENT
  tb_env env;
  event cycle_done;
  bit reset_assert_request;
  bit reset_release_request;
  status_t [NumThreads-1:0] status_seen;
  credit_t [NumThreads-1:0] credit_seen;
  slot_t slot_seen;
  int first_cycle_dispatches;
  int first_cycle_invalidations;

  function automatic void drive_ports();
    dispatch_valid_i = env.core.dispatch_valid;
    dispatch_op_i = env.core.dispatch_op;
    operand_valid_i = env.core.operand_valid;
    operand_i = env.core.operand;
    commit_valid_i = env.core.commit_valid;
    commit_tag_i = env.core.commit_tag;
    rob_head_valid_i = env.core.rob_head_valid;
    rob_head_i = env.core.rob_head;
    flush_valid_i = env.core.flush_valid;
    flush_rob_id_i = env.core.flush_rob_id;
    for (int port = 0; port < TlbPorts; port++) tlb_resp_i[port] = env.tlb.resp[port];
    for (int thread = 0; thread < NumThreads; thread++) tlb_wake_i[thread] = env.tlb.wake[thread];
    for (int pipe = 0; pipe < LoadPipes; pipe++) cache_rd_resp_i[pipe] = env.l1.rd_resp[pipe];
    cache_wr_resp_i = env.l1.wr_resp;
    miss_ready_i = env.l1.miss_ready;
    fill_valid_i = env.l1.fill_valid;
    fill_mshr_i = env.l1.fill_mshr;
    inval_valid_i = env.l1.inval_valid;
    inval_i = env.l1.inval;
    csr_valid_i = env.csr.valid;
    csr_write_i = env.csr.write;
    csr_addr_i = env.csr.addr;
    csr_wdata_i = env.csr.wdata;
  endfunction

  // While the block is in reset every valid, credit and ready output is low.
  function automatic void check_reset_outputs();
    if (load_wb_valid_o !== '0 || complete_valid_o !== '0 || replay_valid_o !== '0 ||
        tlb_req_valid_o !== '0 || cache_rd_valid_o !== '0 || cache_wr_valid_o !== 1'b0 ||
        miss_valid_o !== 1'b0 || csr_rvalid_o !== 1'b0) begin
      fail("a valid output is not low in reset");
    end
    if (credit_o !== '0) fail("a credit is not low in reset");
    if (inval_ready_o !== 1'b0) fail("inval_ready_o is not low in reset");
    if (atomic_busy_o !== '0) fail("atomic_busy_o is not low in reset");
  endfunction

  initial begin : cycle_loop
    bit in_reset;
    bit first;
    dispatch_valid_i = '0;
    operand_valid_i = '0;
    commit_valid_i = '0;
    rob_head_valid_i = '0;
    flush_valid_i = '0;
    miss_ready_i = 1'b0;
    fill_valid_i = 1'b0;
    inval_valid_i = 1'b0;
    csr_valid_i = 1'b0;
    tlb_wake_i = '0;
    wait (env != null);
    forever begin
      @(negedge clk_i);
      cycle++;
      blsu_ref_set_cycle(cycle);
      first = 0;
      if (reset_release_request) begin
        rst_ni = 1'b1;
        reset_release_request = 0;
        env.leave_reset();
        first = 1;
      end
      #(DriveDelay);
      in_reset = !rst_ni;
      credit_seen = credit_o;
      status_seen = status_o;
      slot_seen = slot_o;
      env.l1.slot = in_reset ? slot_t'(0) : slot_o;
      if (first) begin
        for (int thread = 0; thread < NumThreads; thread++) begin
          if (credit_o[thread] !== 4'b1111) begin
            fail($sformatf("thread %0d credits are %b in the first cycle after reset", thread,
                           credit_o[thread]));
          end
        end
      end
      env.csr.drive(in_reset);
      env.core.drive(in_reset, credit_seen);
      env.tlb.drive();
      env.l1.drive();
      drive_ports();
      if (first && dispatch_valid_i != '0) first_cycle_dispatches++;

      #(ResetDelay - DriveDelay);
      if (reset_assert_request) begin
        rst_ni = 1'b0;
        reset_assert_request = 0;
      end

      #(SampleDelay - ResetDelay);
      in_reset = !rst_ni;
      if (in_reset && !env.in_reset) env.enter_reset();
      if (in_reset) begin
        check_reset_outputs();
      end else begin
        if (credit_o !== credit_seen) fail("credit_o changed within a cycle");
        if (status_o !== status_seen) fail("status_o changed within a cycle");
        if (slot_o !== slot_seen) fail("slot_o changed within a cycle");
        if (first && inval_valid_i) begin
          if (!inval_ready_o) fail("invalidation refused in the first cycle after reset");
          first_cycle_invalidations++;
        end
        env.core.sample(dispatch_tag_o, load_wb_valid_o, load_wb_o, complete_valid_o, complete_o,
                        replay_valid_o, replay_o, atomic_busy_o, status_o, credit_o);
      end
      if (verbose > 1 && miss_valid_o) begin
        note($sformatf("miss port MSHR %0d line %h thread %0d kind %0d ready %b", miss_o.mshr,
                       longint'(miss_o.line) << LineOffW, miss_o.thread, miss_o.kind, miss_ready_i));
      end
      check_slot_owner(in_reset);
      env.tlb.sample(in_reset, tlb_req_valid_o, tlb_req_o);
      env.l1.sample(in_reset, cache_rd_valid_o, cache_rd_o, cache_wr_valid_o, cache_wr_o,
                    miss_valid_o, miss_o, inval_ready_o, atomic_busy_o);
      env.csr.sample(in_reset, csr_rvalid_o, csr_rdata_o);
      env.watch();
      ->cycle_done;
    end
  end

  // PORT PROTOCOL
  // Shared mode holds a miss request until ready. Strict mode is checked in the cache model.
  bit strict_mode;

  always @(negedge clk_i) strict_mode <= env != null && env.l1.strict_mode;

  property miss_held;
    @(posedge clk_i) disable iff (!rst_ni || strict_mode)
    miss_valid_o && !miss_ready_i |=> miss_valid_o && miss_o == $past(miss_o);
  endproperty

  assert property (miss_held)
  else fail("miss request dropped or changed before miss_ready_i");

  // TEST CONTROL
  string missed_targets[$];

  task automatic wait_cycles(int count);
    repeat (count) @(cycle_done);
  endtask

  task automatic start();
    int entries;
    knobs.read_plusargs();
    if ($value$plusargs("knob_tlb_entries=%d", entries)) env.tlb.set_capacity(entries);
    wait_cycles(4);
    reset_release_request = 1;
    @(cycle_done);
  endtask

  task automatic csr_write(int addr, longint unsigned data);
    void'(env.csr.request(1, addr, data));
    @(cycle_done);
    while (env.csr.queue.size() > 0) @(cycle_done);
  endtask

  task automatic csr_read(int addr, output longint unsigned data);
    int id;
    id = env.csr.request(0, addr, 0);
    while (!env.csr.results.exists(id)) @(cycle_done);
    data = env.csr.results[id];
    env.csr.results.delete(id);
  endtask

  task automatic run_programs();
    while (!env.core.finished()) @(cycle_done);
  endtask

  task automatic wait_quiet(int limit);
    int waited;
    waited = 0;
    while (!(status_o[0].quiet && status_o[1].quiet && env.l1.outstanding() == 0)) begin
      @(cycle_done);
      if (++waited > limit) begin
        fail($sformatf("block not quiet %0d cycles after the last commit (thread 0 %p, thread 1 %p)",
                       limit, status_o[0], status_o[1]));
      end
    end
  endtask

  // Final state: quiet, every store written once, memory as the model has it,
  // and the counters the testbench can count exactly.
  task automatic finish_checks();
    longint unsigned value;
    wait_quiet(4000);
    wait_cycles(OperandDrainCycles + 4);
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (status_o[thread].lq != 0 || status_o[thread].sq != 0 || status_o[thread].csb != 0 ||
          status_o[thread].mshr != 0 || status_o[thread].rq != 0 || status_o[thread].quiet !== 1'b1) begin
        fail($sformatf("thread %0d status %p at the end", thread, status_o[thread]));
      end
    end
    env.check_drained();
    env.compare_memory();
    if (blsu_rvwmo_check() != 0) fail("the recorded execution breaks RVWMO");
    for (int thread = 0; thread < NumThreads; thread++) begin
      tb_thread th;
      int base;
      th = env.core.threads[thread];
      base = thread == 0 ? 'h100 : 'h180;
      csr_read(base + 'h00, value);
      if (value[31:0] != 32'(th.wb_ok)) begin
        fail($sformatf("thread %0d load counter %0d, %0d loads written back without exception",
                       thread, value[31:0], th.wb_ok));
      end
      csr_read(base + 'h08, value);
      if (value[31:0] < 32'(th.store_completions_ok) || value[31:0] > 32'(th.completions)) begin
        fail($sformatf("thread %0d store counter %0d outside %0d..%0d completions", thread,
                       value[31:0], th.store_completions_ok, th.completions));
      end
      csr_read(base + 'h60, value);
      if (value[31:0] != 32'(th.dropped_expected)) begin
        fail($sformatf("thread %0d dropped-operand counter %0d, %0d stale operands sent", thread,
                       value[31:0], th.dropped_expected));
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      string text;
      text = $sformatf("thread %0d counters:", thread);
      for (int offset = 0; offset <= 'h60; offset += 8) begin
        csr_read((thread == 0 ? 'h100 : 'h180) + offset, value);
        text = {text, $sformatf(" %0d", value[31:0])};
      end
      note(text);
    end
  endtask

  task automatic pass();
    if (missed_targets.size() != 0) begin
      string names;
      foreach (missed_targets[index]) names = {names, index == 0 ? "" : ", ", missed_targets[index]};
      fail($sformatf("target missed: %0s", names));
    end
    $display("[%0d] stats: commits %0d/%0d exceptions %0d/%0d flushes %0d/%0d replays %0d/%0d dropped %0d/%0d",
             cycle, env.core.threads[0].committed, env.core.threads[1].committed,
             env.core.threads[0].exceptions, env.core.threads[1].exceptions,
             env.core.threads[0].flushes, env.core.threads[1].flushes,
             env.core.threads[0].replays, env.core.threads[1].replays,
             env.core.threads[0].dropped_expected, env.core.threads[1].dropped_expected);
    $display("[%0d] stats: tlb requests %0d misses %0d walks %0d; cache reads %0d misses %0d fills %0d invalidations %0d; line writes %0d/%0d merged %0d/%0d",
             cycle, env.tlb.requests, env.tlb.misses, env.tlb.walks, env.l1.reads, env.l1.read_misses,
             env.l1.fills, env.l1.invalidations, env.core.threads[0].drain.writes,
             env.core.threads[1].drain.writes, env.core.threads[0].drain.merged_writes,
             env.core.threads[1].drain.merged_writes);
    $display("TEST PASSED %0s", test_name);
    $finish;
  endtask

  `include "tb_tests.svh"
  `include "tb_tests_speculation.svh"
  `include "tb_tests_sweep.svh"
  `include "tb_tests_strict.svh"
  `include "tb_tests_snoop.svh"
  `include "tb_tests_atomic.svh"
  `include "tb_tests_atomic2.svh"
  `include "tb_tests_split.svh"
  `include "tb_tests_fair.svh"
  `include "tb_tests_corner.svh"
  `include "tb_tests_review.svh"
  `include "tb_tests_strict_atomic.svh"
  `include "tb_tests_storeset.svh"
  `include "tb_tests_release.svh"
  `include "tb_tests_head.svh"
  `include "tb_tests_head_busy.svh"
  `include "tb_tests_head_strict_busy.svh"
  `include "tb_tests_head_busy_half.svh"
  `include "tb_tests_head_strict_busy_half.svh"

  initial begin : control
    int seed;
    string name;
    bit found;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if ($value$plusargs("test=%s", name)) test_name = name;
    void'($value$plusargs("verbose=%d", verbose));
    rng = new(longint'(seed));
    knobs.read_plusargs();
    blsu_ref_reset(1);
    env = new();
    void'($value$plusargs("max_cycles=%d", env.max_cycles));
    $display("test %0s seed %0d", test_name, seed);
    run_release_test(test_name, found);
    if (!found) run_test();
  end
endmodule
