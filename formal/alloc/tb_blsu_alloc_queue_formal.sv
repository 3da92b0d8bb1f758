// Random run of the allocation queue harness with its properties as assertions.
module tb_blsu_alloc_queue_formal;
  import blsu_pkg::*;

  localparam int unsigned Entries = 8;
  localparam int unsigned Reserve = 2;
  localparam int unsigned Cycles = 5000;
  localparam int unsigned CountW = $clog2(Entries + 1);

  logic clk;
  logic rst_n;
  logic mode_write;
  logic mode_value;
  logic [NumThreads-1:0] pool_cap;
  logic [NumThreads-1:0][LanesPerThread-1:0] lane_second;
  logic [NumThreads-1:0][LanesPerThread-1:0] lane_take;
  logic [Entries-1:0] release_entries;

  blsu_alloc_queue_formal #(
      .Entries(Entries),
      .Reserve(Reserve)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .mode_write_i (mode_write),
      .mode_value_i (mode_value),
      .pool_cap_i   (pool_cap),
      .lane_second_i(lane_second),
      .lane_take_i  (lane_take),
      .release_i    (release_entries)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // Inputs change on the falling edge. The release rate moves through phases so the
  // queue runs both nearly empty and full. In every other phase one thread takes
  // and frees quickly at a low rate, so the other borrows the whole pool.
  int unsigned takes;
  int unsigned releases;
  int unsigned switches;
  int unsigned full_cycles;
  int unsigned late_credit;
  int unsigned pool_taken;
  int unsigned release_rate;
  logic shy_phase;
  logic shy_thread;

  initial begin
    void'($urandom(32'd20261));
    takes = 0;
    releases = 0;
    rst_n = 1'b0;
    mode_write = 1'b0;
    mode_value = 1'b0;
    pool_cap = '0;
    lane_second = '0;
    lane_take = '0;
    release_entries = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      release_rate = ((cycle / 400) % 3 == 0) ? 2 : ((cycle / 400) % 3 == 1) ? 8 : 30;

      mode_write   = ($urandom_range(0, 299) == 0);
      mode_value   = 1'($urandom);
      if ($urandom_range(0, 99) == 0) pool_cap = NumThreads'($urandom);

      shy_phase  = (cycle / 250) % 2 == 1;
      shy_thread = 1'((cycle / 500) % 2);
      if (shy_phase) begin
        release_rate = 30;
      end

      release_entries = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (shy_phase && (u_harness.u_sva.model_owner_q[entry] == shy_thread)) begin
          release_entries[entry] = u_harness.u_sva.model_held_q[entry] &&
              ($urandom_range(0, 3) == 0);
        end else if (u_harness.u_sva.model_held_q[entry]) begin
          release_entries[entry] = $urandom_range(0, release_rate - 1) == 0;
        end
      end

      for (int thread = 0; thread < NumThreads; thread++) begin
        int unsigned count;
        count = $urandom_range(0, 2);
        // one thread lies low in every other phase, so the other borrows the whole pool
        if (shy_phase && (thread[0] == shy_thread) && ($urandom_range(0, 7) != 0)) begin
          count = 0;
        end
        if (u_harness.pending || !u_harness.credit_one[thread]) begin
          count = 0;
        end else if (!u_harness.credit_two[thread] && count == 2) begin
          count = 1;
        end
        lane_second[thread] = 2'($urandom);
        case (count)
          0: lane_take[thread] = 2'b00;
          1: begin
            lane_take[thread] = ($urandom_range(0, 1) == 1) ? 2'b01 : 2'b10;
            if (lane_take[thread][0]) lane_second[thread][0] = 1'b0;
            else lane_second[thread][1] = 1'b0;
          end
          default: begin
            lane_take[thread]   = 2'b11;
            lane_second[thread] = ($urandom_range(0, 1) == 1) ? 2'b10 : 2'b01;
          end
        endcase
      end

      takes += $countones(lane_take);
      releases += $countones(release_entries);
    end

    $display("alloc queue random run: %0d cycles, %0d takes, %0d releases, %0d mode switches",
             Cycles, takes, releases, switches);
    $display("  %0d cycles full, %0d cycles below reserve without credit", full_cycles,
             late_credit);
    $display("  %0d cycles with one thread one below its reserve and the pool taken", pool_taken);
    if (takes == 0 || releases == 0 || switches == 0 || full_cycles == 0) begin
      $error("run did not exercise the queue");
    end
    $finish;
  end

  // RUN STATISTICS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switches    <= 0;
      full_cycles <= 0;
      late_credit <= 0;
      pool_taken  <= 0;
    end else begin
      pool_taken <= pool_taken + 32'(((u_harness.u_sva.model_count[0] == CountW'(Reserve - 1))
          && (u_harness.u_sva.model_count[1] == CountW'(Entries - Reserve)))
          || ((u_harness.u_sva.model_count[1] == CountW'(Reserve - 1))
          && (u_harness.u_sva.model_count[0] == CountW'(Entries - Reserve))));
      switches <= switches + 32'(u_harness.pending && u_harness.quiet);
      full_cycles <= full_cycles + 32'(u_harness.u_sva.model_held_q == '1);
      late_credit <= late_credit
          + 32'((u_harness.u_sva.below_reserve & ~u_harness.credit_one) != '0);
    end
  end

endmodule
