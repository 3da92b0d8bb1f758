// Committed-store buffer properties of the proof, bound into the CSB of the top-level testbench.
module blsu_csb_check
  import blsu_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           strict_i,
    input write_status_e                                  cache_wr_resp_i,
    input logic          [NumThreads-1:0]                 write_req,
    input logic          [NumThreads-1:0]                 write_grant,
    input logic          [NumThreads-1:0]                 atomic_done,
    input logic          [NumThreads-1:0]                 write_done_o,
    input logic          [NumThreads-1:0]                 accept,
    input logic          [NumThreads-1:0]                 merge,
    input csb_idx_t      [NumThreads-1:0]                 target,
    input csb_idx_t      [NumThreads-1:0]                 head_q,
    input logic          [NumThreads-1:0][CsbEntries-1:0] valid_q
);

  localparam int unsigned SeqW = 4;  // twice the ring size

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [CsbEntries-1:0] csb_vec_t;

  // REFERENCE MODEL
  // Each new entry gets the next transfer number of its thread. Written marks an entry
  // whose stores reached the cache, and granted one that has had the port. Atomic writes
  // share the port but not the ring, so only ring grants count here.
  logic [NumThreads-1:0] answer_q;  // ring write answer due this cycle
  logic [NumThreads-1:0] done;
  logic [NumThreads-1:0] allocate;
  csb_idx_t [NumThreads-1:0] granted_index_q;
  logic [NumThreads-1:0][CsbEntries-1:0][SeqW-1:0] seq_q;
  seq_t [NumThreads-1:0] alloc_seq_q;
  seq_t [NumThreads-1:0] done_seq_q;
  csb_vec_t [NumThreads-1:0] live_q;
  csb_vec_t [NumThreads-1:0] written_q;
  csb_vec_t [NumThreads-1:0] granted_q;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      done[t]     = answer_q[t] && (cache_wr_resp_i == WriteDone);
      allocate[t] = accept[t] && !merge[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q        <= '0;
      granted_index_q <= '0;
      seq_q           <= '0;
      alloc_seq_q     <= '0;
      done_seq_q      <= '0;
      live_q          <= '0;
      written_q       <= '0;
      granted_q       <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        answer_q[t] <= write_grant[t];
        if (write_grant[t]) begin
          granted_index_q[t]      <= head_q[t];
          granted_q[t][head_q[t]] <= 1'b1;
        end
        if (done[t]) begin
          live_q[t][granted_index_q[t]]    <= 1'b0;
          written_q[t][granted_index_q[t]] <= 1'b1;
          done_seq_q[t]                    <= done_seq_q[t] + seq_t'(1);
        end
        if (allocate[t]) begin
          live_q[t][target[t]]    <= 1'b1;
          written_q[t][target[t]] <= 1'b0;
          granted_q[t][target[t]] <= 1'b0;
          seq_q[t][target[t]]     <= alloc_seq_q[t];
          alloc_seq_q[t]          <= alloc_seq_q[t] + seq_t'(1);
        end
      end
    end
  end

  // BOUNDED WAIT
  logic [NumThreads-1:0] write_waiting;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      write_waiting[t] = !strict_i && write_req[t] && !write_grant[t];
    end
  end

  // PROPERTIES
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    s_drain_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_grant[t] |-> (live_q[t][head_q[t]] && (seq_q[t][head_q[t]] == done_seq_q[t])));
    s_done_reported :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_done_o[t] == (done[t] || atomic_done[t]));
    s_write_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_waiting[t] |=> !write_waiting[t]);
    s_no_rewrite :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_grant[t] |-> !written_q[t][head_q[t]]);
    s_no_late_merge :
    assert property (@(posedge clk_i) disable iff (!rst_ni) merge[t] |-> !granted_q[t][target[t]]);
    s_valid_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[t] == live_q[t]);
  end

endmodule

bind blsu_csb blsu_csb_check u_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .strict_i       (config_i.strict),
    .cache_wr_resp_i(cache_wr_resp_i),
    .write_req      (write_req),
    .write_grant    (write_grant),
    .atomic_done    (atomic_done),
    .write_done_o   (write_done_o),
    .accept         (accept),
    .merge          (merge),
    .target         (target),
    .head_q         (head_q),
    .valid_q        (valid_q)
);
