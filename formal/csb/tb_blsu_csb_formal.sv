// Random run of the committed-store buffer harness with its properties as assertions.
module tb_blsu_csb_formal;
  import blsu_pkg::*;

  localparam int unsigned Cycles = 6000;
  localparam int unsigned ModePeriod = 1500;

  logic clk;
  logic rst_n;
  config_t config_value;
  thread_t slot_thread;
  csb_xfer_t [NumThreads-1:0] xfer;
  csb_search_t [LoadPipes-1:0] search;
  write_status_e cache_wr_resp;
  mshr_resp_t mshr_resp;
  logic fill_valid;
  mshr_idx_t fill_mshr;
  logic inval_valid;
  line_addr_t inval_line;

  blsu_csb_formal u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .config_i       (config_value),
      .slot_thread_i  (slot_thread),
      .xfer_i         (xfer),
      .search_i       (search),
      .cache_wr_resp_i(cache_wr_resp),
      .mshr_resp_i    (mshr_resp),
      .fill_valid_i   (fill_valid),
      .fill_mshr_i    (fill_mshr),
      .inval_valid_i  (inval_valid),
      .inval_line_i   (inval_line)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // A few lines per thread keep merging frequent. Before each mode change the
  // transfers stop until both rings have been empty for a cycle.
  int unsigned grants;
  int unsigned dones;
  int unsigned refusals;
  int unsigned merges;
  int unsigned waits;
  int unsigned full_cycles;
  int unsigned strict_cycles;
  int unsigned xfer_rate;
  logic draining;
  logic quiet_seen;

  task automatic drive_xfer(input int thread);
    line_addr_t line;
    line = line_addr_t'({thread[0], 4'($urandom_range(0, 3))});
    xfer[thread].valid = !draining && ($urandom_range(0, 99) < xfer_rate);
    xfer[thread].line = line;
    xfer[thread].word = {line, BankW'($urandom)};
    xfer[thread].mask = byte_mask_t'($urandom_range(1, 255));
    xfer[thread].data = {$urandom, $urandom};
  endtask

  initial begin
    void'($urandom(32'd20262));
    rst_n = 1'b0;
    config_value = '0;
    slot_thread = '0;
    xfer = '0;
    search = '0;
    cache_wr_resp = WriteDone;
    mshr_resp = '0;
    fill_valid = 1'b0;
    fill_mshr = '0;
    inval_valid = 1'b0;
    inval_line = '0;
    draining = 1'b0;
    quiet_seen = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      xfer_rate   = ((cycle / 300) % 2 == 0) ? 90 : 30;
      slot_thread = ~slot_thread;

      // mode change
      if (cycle % ModePeriod == ModePeriod - 60) begin
        draining = 1'b1;
      end
      if (draining && quiet_seen) begin
        config_value.strict = ~config_value.strict;
        draining = 1'b0;
        quiet_seen = 1'b0;
      end else if (draining && (u_harness.empty == '1) && !xfer[0].valid && !xfer[1].valid) begin
        quiet_seen = 1'b1;
      end

      drive_xfer(0);
      drive_xfer(1);
      if (quiet_seen) begin
        xfer[0].valid = 1'b0;
        xfer[1].valid = 1'b0;
      end

      cache_wr_resp = ($urandom_range(0, 5) == 0) ? WriteNotWritable : WriteDone;
      mshr_resp.granted = 1'($urandom);
      mshr_resp.index = mshr_idx_t'($urandom);
      fill_valid = $urandom_range(0, 3) == 0;
      case ($urandom_range(
          0, 3
      ))
        0: fill_mshr = u_harness.u_csb.u_ownership.mshr_q[0];
        1: fill_mshr = u_harness.u_csb.u_ownership.mshr_q[1];
        2: fill_mshr = mshr_resp.index;
        default: fill_mshr = mshr_idx_t'($urandom);
      endcase
      inval_valid = 1'($urandom);
      inval_line  = line_addr_t'({1'($urandom), 4'($urandom_range(0, 3))});
      for (int pipe = 0; pipe < LoadPipes; pipe++) begin
        search[pipe].valid  = 1'($urandom);
        search[pipe].thread = thread_t'($urandom);
        search[pipe].word   = {line_addr_t'($urandom_range(0, 31)), BankW'($urandom)};
        search[pipe].mask   = byte_mask_t'($urandom);
      end
    end

    $display("csb random run: %0d cycles, %0d grants, %0d writes done, %0d refused, %0d merges",
             Cycles, grants, dones, refusals, merges);
    $display("  %0d one-cycle waits, %0d cycles with a full ring, %0d strict cycles", waits,
             full_cycles, strict_cycles);
    if (dones == 0 || refusals == 0 || merges == 0 || waits == 0 || full_cycles == 0
        || strict_cycles == 0) begin
      $error("run did not exercise the buffer");
    end
    $finish;
  end

  // RUN STATISTICS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants        <= 0;
      dones         <= 0;
      merges        <= 0;
      waits         <= 0;
      refusals      <= 0;
      full_cycles   <= 0;
      strict_cycles <= 0;
    end else begin
      grants <= grants + $countones(u_harness.grant);
      dones <= dones + $countones(u_harness.u_sva.done);
      merges <= merges + $countones(u_harness.merged);
      waits <= waits + $countones(u_harness.u_sva.write_waiting);
      refusals <= refusals
          + 32'((u_harness.u_sva.answer_q != '0) && (cache_wr_resp == WriteNotWritable));
      full_cycles <= full_cycles + 32'((u_harness.csb_count[0] == CsbCountW'(CsbEntries))
          || (u_harness.csb_count[1] == CsbCountW'(CsbEntries)));
      strict_cycles <= strict_cycles + 32'(config_value.strict);
    end
  end

endmodule
