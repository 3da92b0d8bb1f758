// Committed-store buffer properties against a reference model of the ring entries.
module blsu_csb_sva
  import blsu_pkg::*;
#(
    parameter int unsigned SeqW = 4  // twice the ring size
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           strict_i,
    input write_status_e                                  cache_wr_resp_i,
    input logic          [NumThreads-1:0]                 write_req_i,
    input logic          [NumThreads-1:0]                 grant_i,
    input logic          [NumThreads-1:0]                 atomic_done_i,
    input logic          [NumThreads-1:0]                 write_done_i,
    input logic          [NumThreads-1:0]                 accept_i,
    input logic          [NumThreads-1:0]                 merge_i,
    input csb_idx_t      [NumThreads-1:0]                 target_i,
    input csb_idx_t      [NumThreads-1:0]                 head_i,
    input logic          [NumThreads-1:0][CsbEntries-1:0] valid_i
);

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [CsbEntries-1:0] csb_vec_t;

  // REFERENCE MODEL
  // Each new entry gets the next transfer number of its thread. Written marks an entry
  // whose stores reached the cache, and granted one that has had the port. Atomic writes
  // share the port but not the ring, so only ring grants may be given on grant_i.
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
      allocate[t] = accept_i[t] && !merge_i[t];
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
        answer_q[t] <= grant_i[t];
        if (grant_i[t]) begin
          granted_index_q[t]      <= head_i[t];
          granted_q[t][head_i[t]] <= 1'b1;
        end
        if (done[t]) begin
          live_q[t][granted_index_q[t]]    <= 1'b0;
          written_q[t][granted_index_q[t]] <= 1'b1;
          done_seq_q[t]                    <= done_seq_q[t] + seq_t'(1);
        end
        if (allocate[t]) begin
          live_q[t][target_i[t]]    <= 1'b1;
          written_q[t][target_i[t]] <= 1'b0;
          granted_q[t][target_i[t]] <= 1'b0;
          seq_q[t][target_i[t]]     <= alloc_seq_q[t];
          alloc_seq_q[t]            <= alloc_seq_q[t] + seq_t'(1);
        end
      end
    end
  end

  // BOUNDED WAIT
  // A shared-mode request that is not granted marks the cycle for the one-expression form.
  logic [NumThreads-1:0] write_waiting;
  logic [NumThreads-1:0] write_waited_q;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      write_waiting[t] = !strict_i && write_req_i[t] && !grant_i[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_waited_q <= '0;
    end else begin
      write_waited_q <= write_waiting;
    end
  end

  // ONE-EXPRESSION FORM
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    p_drain_oldest :
    assert property (@(posedge clk_i)
        !rst_ni || !grant_i[t]
        || (live_q[t][head_i[t]] && (seq_q[t][head_i[t]] == done_seq_q[t])));
    p_done_reported :
    assert property (@(posedge clk_i)
        !rst_ni || (write_done_i[t] == (done[t] || atomic_done_i[t])));
    p_write_wait :
    assert property (@(posedge clk_i) !rst_ni || !(write_waited_q[t] && write_waiting[t]));
    p_no_rewrite :
    assert property (@(posedge clk_i) !rst_ni || !grant_i[t] || !written_q[t][head_i[t]]);
    p_no_late_merge :
    assert property (@(posedge clk_i) !rst_ni || !merge_i[t] || !granted_q[t][target_i[t]]);
    p_valid_matches :
    assert property (@(posedge clk_i) !rst_ni || (valid_i[t] == live_q[t]));
  end

  // TEMPORAL FORM
  // Left out under FORMAL, because read_slang takes only clocked assertions of one expression.
`ifndef FORMAL
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_seq
    s_drain_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_i[t] |-> (live_q[t][head_i[t]] && (seq_q[t][head_i[t]] == done_seq_q[t])));
    s_done_reported :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_done_i[t] == (done[t] || atomic_done_i[t]));
    s_write_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_waiting[t] |=> !write_waiting[t]);
    s_no_rewrite :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i[t] |-> !written_q[t][head_i[t]]);
    s_no_late_merge :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        merge_i[t] |-> !granted_q[t][target_i[t]]);
    s_valid_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i[t] == live_q[t]);
  end
`endif

endmodule
