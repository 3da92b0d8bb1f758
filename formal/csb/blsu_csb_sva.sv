// Temporal form of the committed-store buffer properties, bound into the formal harness.
module blsu_csb_sva
  import blsu_pkg::*;
#(
    parameter int unsigned SeqW = 4
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic     [NumThreads-1:0]                           grant,
    input logic     [NumThreads-1:0]                           done,
    input logic     [NumThreads-1:0]                           merged,
    input logic     [NumThreads-1:0]                           write_waiting,
    input csb_idx_t [NumThreads-1:0]                           head,
    input csb_idx_t [NumThreads-1:0]                           target,
    input logic     [NumThreads-1:0][CsbEntries-1:0]           live_q,
    input logic     [NumThreads-1:0][CsbEntries-1:0]           written_q,
    input logic     [NumThreads-1:0][CsbEntries-1:0]           granted_q,
    input logic     [NumThreads-1:0][CsbEntries-1:0][SeqW-1:0] seq_q,
    input logic     [NumThreads-1:0][      SeqW-1:0]           done_seq_q,
    input logic                                                inval_ready,
    input line_addr_t                                          inval_line,
    input line_addr_t [NumThreads-1:0]                         head_line
);

  s_ready_other_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !inval_ready |-> ((inval_line == head_line[0]) || (inval_line == head_line[1])));

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    s_drain_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant[t] |-> (live_q[t][head[t]] && (seq_q[t][head[t]] == done_seq_q[t])));
    s_done_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done[t] |=> (done_seq_q[t] == $past(
        done_seq_q[t]
    ) + SeqW'(1)));

    s_write_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_waiting[t] |=> !write_waiting[t]);

    s_no_rewrite :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant[t] |-> !written_q[t][head[t]]);
    s_no_late_merge :
    assert property (@(posedge clk_i) disable iff (!rst_ni) merged[t] |-> !granted_q[t][target[t]]);

    c_wait_then_grant :
    cover property (@(posedge clk_i) disable iff (!rst_ni) write_waiting[t] ##1 grant[t]);
  end

endmodule

bind blsu_csb_formal blsu_csb_sva #(
    .SeqW(SeqW)
) u_sva (
    .clk_i,
    .rst_ni,
    .grant,
    .done,
    .merged,
    .write_waiting,
    .head,
    .target(u_csb.target),
    .live_q,
    .written_q,
    .granted_q,
    .seq_q,
    .done_seq_q,
    .inval_ready,
    .inval_line(inval_line_i),
    .head_line
);
