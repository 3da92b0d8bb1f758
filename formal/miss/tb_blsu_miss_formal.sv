// Random run of the miss table harness with its properties as assertions.
module tb_blsu_miss_formal;
  import blsu_pkg::*;

  localparam int unsigned Requesters = 3;
  localparam int unsigned Cycles = 6000;
  localparam int unsigned ModePeriod = 1500;

  logic clk;
  logic rst_n;
  config_t config_value;
  thread_t slot_thread;
  mshr_req_t [Requesters-1:0] req;
  logic [NumThreads-1:0] claim_valid;
  line_addr_t [NumThreads-1:0] claim_line;
  logic [NumThreads-1:0] claim_paused;
  int unsigned claim_age[NumThreads];
  logic miss_ready;
  logic fill_valid;
  mshr_idx_t fill_mshr;

  blsu_miss_formal #(
      .Requesters(Requesters)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .config_i     (config_value),
      .slot_thread_i(slot_thread),
      .req_i        (req),
      .claim_valid_i(claim_valid),
      .claim_line_i (claim_line),
      .claim_paused_i(claim_paused),
      .miss_ready_i (miss_ready),
      .fill_valid_i (fill_valid),
      .fill_mshr_i  (fill_mshr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // Four lines keep joins and same-cycle merges frequent. Before each mode change the
  // requests stop until the table has drained.
  int unsigned allocations;
  int unsigned joins;
  int unsigned sends;
  int unsigned fills;
  int unsigned refusals;
  int unsigned strict_cycles;
  int unsigned claim_cycles;
  int unsigned request_rate;
  logic draining;
  logic quiet_seen;

  task automatic pick_fill();
    mshr_vec_t   sent;
    int unsigned start;
    sent = u_harness.held_q & u_harness.sent_q;
    fill_valid = 1'b0;
    fill_mshr = '0;
    if ($urandom_range(0, 99) == 0) begin
      fill_mshr  = mshr_idx_t'($urandom);
      fill_valid = !u_harness.held_q[fill_mshr];
    end else if ((sent != '0) && ($urandom_range(0, 2) == 0)) begin
      start = $urandom_range(0, MshrEntries - 1);
      for (int k = 0; k < MshrEntries; k++) begin
        if (!fill_valid && sent[(start+k)%MshrEntries]) begin
          fill_valid = 1'b1;
          fill_mshr  = mshr_idx_t'((start + k) % MshrEntries);
        end
      end
    end
  endtask

  initial begin
    void'($urandom(32'd20263));
    rst_n = 1'b0;
    config_value = '0;
    config_value.mshr_quota_0 = MshrCountW'(MshrQuotaMax);
    config_value.mshr_quota_1 = MshrCountW'(MshrQuotaMax);
    slot_thread = '0;
    req = '0;
    claim_valid = '0;
    claim_line = '0;
    claim_paused = '0;
    miss_ready = 1'b0;
    fill_valid = 1'b0;
    fill_mshr = '0;
    draining = 1'b0;
    quiet_seen = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      request_rate = ((cycle / 250) % 2 == 0) ? 60 : 20;
      slot_thread  = ~slot_thread;

      // mode change
      if (cycle % ModePeriod == ModePeriod - 100) begin
        draining = 1'b1;
      end
      if (draining && quiet_seen) begin
        config_value.strict = ~config_value.strict;
        draining = 1'b0;
        quiet_seen = 1'b0;
      end else if (draining && (u_harness.held_q == '0) && (req == '0)) begin
        quiet_seen = 1'b1;
      end

      // quotas, as register writes
      if ($urandom_range(0, 199) == 0) begin
        config_value.mshr_quota_0 = MshrCountW'($urandom_range(0, MshrEntries));
        config_value.mshr_quota_1 = MshrCountW'($urandom_range(0, MshrEntries));
      end

      for (int r = 0; r < Requesters; r++) begin
        req[r].valid  = !draining && ($urandom_range(0, 99) < request_rate);
        req[r].thread = thread_t'($urandom);
        req[r].line   = line_addr_t'($urandom_range(0, 3));
        req[r].kind   = ($urandom_range(0, 3) == 0) ? MissOwn : MissRead;
      end

      // strict-mode claims of a line, each for at most LineClaimCycles counted cycles, with
      // pauses that stand for the atomic's ownership and busy waits
      for (int t = 0; t < NumThreads; t++) begin
        claim_paused[t] = claim_valid[t] && ($urandom_range(0, 3) == 0);
        if (!config_value.strict) begin
          claim_valid[t] = 1'b0;
        end else if (!claim_valid[t] && ($urandom_range(0, 19) == 0)) begin
          claim_valid[t] = 1'b1;
          claim_line[t]  = line_addr_t'($urandom_range(0, 3));
          claim_age[t]   = 1;
        end else if (claim_valid[t] && ((claim_age[t] == LineClaimCycles)
                                        || ($urandom_range(0, 15) == 0))) begin
          claim_valid[t] = 1'b0;
        end else if (!claim_paused[t]) begin
          claim_age[t]++;
        end
      end

      miss_ready = ((cycle / 400) % 2 == 0) ?
          ($urandom_range(0, 3) != 0) : ($urandom_range(0, 3) == 0);
      pick_fill();
    end

    $display("miss random run: %0d cycles, %0d allocations, %0d joins, %0d refusals", Cycles,
             allocations, joins, refusals);
    $display("  %0d requests sent, %0d fills, %0d strict cycles, %0d held by a claim", sends,
             fills, strict_cycles, claim_cycles);
    if (allocations == 0 || joins == 0 || refusals == 0 || sends == 0 || fills == 0
        || strict_cycles == 0 || claim_cycles == 0) begin
      $error("run did not exercise the table");
    end
    $finish;
  end

  // RUN STATISTICS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocations   <= 0;
      joins         <= 0;
      sends         <= 0;
      fills         <= 0;
      refusals      <= 0;
      strict_cycles <= 0;
      claim_cycles  <= 0;
    end else begin
      allocations <= allocations + $countones(u_harness.u_miss.alloc);
      joins <= joins + $countones(u_harness.u_miss.table_join & u_harness.u_miss.req_valid);
      sends <= sends + 32'(u_harness.send);
      fills <= fills + 32'(fill_valid);
      refusals <= refusals + 32'(req[0].valid && !u_harness.resp[0].granted)
          + 32'(req[1].valid && !u_harness.resp[1].granted)
          + 32'(req[2].valid && !u_harness.resp[2].granted);
      strict_cycles <= strict_cycles + 32'(config_value.strict);
      claim_cycles <= claim_cycles + 32'(|(u_harness.u_miss.pending_q & u_harness.u_miss.claim_held));
    end
  end

endmodule
