// Formal harness of the committed-store buffer and its property module.
module blsu_csb_formal
  import blsu_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input config_t                        config_i,
    input thread_t                        slot_thread_i,
    input csb_xfer_t     [NumThreads-1:0] xfer_i,
    input csb_search_t   [ LoadPipes-1:0] search_i,
    input write_status_e                  cache_wr_resp_i,
    input mshr_resp_t                     mshr_resp_i,
    input logic                           fill_valid_i,
    input mshr_idx_t                      fill_mshr_i,
    input logic                           inval_valid_i,
    input line_addr_t                     inval_line_i
);

  localparam int unsigned SeqW = 4;  // twice the ring size

  // Head state encodings of the unit, whose enum is local to it
  localparam logic [1:0] HeadReady = 2'd0;
  localparam logic [1:0] HeadWriting = 2'd1;

  typedef logic [SeqW-1:0] seq_t;

  logic          [NumThreads-1:0]                xfer_ready;
  csb_found_t    [ LoadPipes-1:0]                found;
  logic                                          cache_wr_valid;
  cache_wr_req_t                                 cache_wr;
  mshr_req_t                                     mshr_req;
  logic                                          inval_ready;
  logic          [NumThreads-1:0]                write_done;
  logic          [NumThreads-1:0]                empty;
  logic          [NumThreads-1:0][CsbCountW-1:0] csb_count;
  logic                                          mshr_fill;

  // The miss table flags a grant whose entry is filled in the same cycle
  assign mshr_fill = mshr_resp_i.granted && fill_valid_i && (fill_mshr_i == mshr_resp_i.index);

  // UNIT UNDER PROOF
  blsu_csb u_csb (
      .clk_i,
      .rst_ni,
      .config_i,
      .slot_thread_i,
      .xfer_i,
      .xfer_ready_o    (xfer_ready),
      .search_i,
      .found_o         (found),
      .cache_wr_valid_o(cache_wr_valid),
      .cache_wr_o      (cache_wr),
      .cache_wr_resp_i,
      .mshr_req_o      (mshr_req),
      .mshr_resp_i,
      .mshr_fill_i     (mshr_fill),
      .fill_valid_i,
      .fill_mshr_i,
      .inval_valid_i,
      .inval_line_i,
      .inval_ready_o   (inval_ready),
      .atomic_write_i  ('0),
      .atomic_grant_o  (),
      .atomic_window_i ('0),
      .write_done_o    (write_done),
      .write_line_o    (),
      .empty_o         (empty),
      .csb_count_o     (csb_count)
  );

  logic unused_outputs;
  assign unused_outputs = ^{xfer_ready, found, cache_wr, mshr_req};

  // PORT EVENTS
  logic [NumThreads-1:0] grant;
  logic [NumThreads-1:0] merged;
  csb_idx_t [NumThreads-1:0] head;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      grant[t]  = cache_wr_valid && (cache_wr.thread == thread_t'(t));
      merged[t] = u_csb.merge[t];
      head[t]   = u_csb.head_q[t];
    end
  end

  // PROPERTIES
  // The reference model and the properties shared with the top-level testbench. With the
  // atomic ports tied off, every grant of the port is a grant of a ring.
  blsu_csb_sva #(
      .SeqW(SeqW)
  ) u_sva (
      .clk_i,
      .rst_ni,
      .strict_i     (config_i.strict),
      .cache_wr_resp_i,
      .write_req_i  (u_csb.write_req),
      .grant_i      (grant),
      .atomic_done_i('0),
      .write_done_i (write_done),
      .accept_i     (u_csb.accept),
      .merge_i      (u_csb.merge),
      .target_i     (u_csb.target),
      .head_i       (u_csb.head_q),
      .valid_i      (u_csb.valid_q)
  );

  // ENVIRONMENT
  // Transfers follow the port rules: the word lies in the named line and at least
  // one byte is written. The mode changes only after a cycle in which both rings
  // were empty and nothing was transferred, as the register block requires.
  blsu_formal_mode u_mode (
      .clk_i,
      .rst_ni,
      .strict_i (config_i.strict),
      .quiet_i  ((&empty) && !xfer_i[0].valid && !xfer_i[1].valid),
      .started_o(),
      .strict_o ()
  );

  for (genvar t = 0; t < NumThreads; t++) begin : g_env
    a_xfer_line :
    assume property (@(posedge clk_i)
        !xfer_i[t].valid || (xfer_i[t].word[WordAddrW-1:BankW] == xfer_i[t].line));
    a_xfer_mask :
    assume property (@(posedge clk_i) !xfer_i[t].valid || (xfer_i[t].mask != '0));
  end

  // SUPPORTING INVARIANTS
  // Induction needs the ring shape, the numbering of the live entries from the head
  // and the head state that goes with an outstanding answer.
  for (genvar t = 0; t < NumThreads; t++) begin : g_support
    p_ring_tail :
    assert property (@(posedge clk_i)
        !rst_ni || (u_csb.tail_q[t] == head[t] + csb_idx_t'(csb_count[t])));
    p_done_count :
    assert property (@(posedge clk_i)
        !rst_ni || (u_sva.alloc_seq_q[t] == u_sva.done_seq_q[t] + seq_t'(csb_count[t])));
    p_answer_state :
    assert property (@(posedge clk_i)
        !rst_ni || (u_sva.answer_q[t] == (u_csb.state_q[t] == HeadWriting)));
    p_answer_head :
    assert property (@(posedge clk_i)
        !rst_ni || !u_sva.answer_q[t] || (u_sva.granted_index_q[t] == head[t]));
    p_busy_head_live :
    assert property (@(posedge clk_i)
        !rst_ni || (u_csb.state_q[t] == HeadReady) || u_sva.live_q[t][head[t]]);
    p_written_dead :
    assert property (@(posedge clk_i) !rst_ni || ((u_sva.written_q[t] & u_sva.live_q[t]) == '0));
    p_sealed_granted :
    assert property (@(posedge clk_i)
        !rst_ni
        || ((u_csb.sealed_q[t] & u_sva.live_q[t]) == (u_sva.granted_q[t] & u_sva.live_q[t])));

    for (genvar k = 0; k < CsbEntries; k++) begin : g_position
      p_ring_live :
      assert property (@(posedge clk_i)
          !rst_ni || (u_sva.live_q[t][head[t]+csb_idx_t'(k)] == (k < int'(csb_count[t]))));
      p_ring_seq :
      assert property (@(posedge clk_i)
          !rst_ni || !u_sva.live_q[t][head[t]+csb_idx_t'(k)]
          || (u_sva.seq_q[t][head[t]+csb_idx_t'(k)] == u_sva.done_seq_q[t] + seq_t'(k)));
    end
  end

  // INVALIDATION READY
  // The ownership hold keeps back only a notice of a head's line.
  line_addr_t [NumThreads-1:0] head_line;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      head_line[t] = u_csb.line_q[t][head[t]];
    end
  end

  p_ready_other_line :
  assert property (@(posedge clk_i)
      !rst_ni || inval_ready || (inval_line_i == head_line[0]) || (inval_line_i == head_line[1]));

  // COVER
  c_both_full :
  cover property (@(posedge clk_i) rst_ni && (empty == '0) && (csb_count[0] == CsbCountW'(8)));
  logic [NumThreads-1:0] refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        if (u_sva.answer_q[t] && (cache_wr_resp_i == WriteNotWritable)) begin
          refused_q[t] <= 1'b1;
        end
      end
    end
  end

  c_fourth_write :
  cover property (@(posedge clk_i) rst_ni && u_sva.done[0] && (u_sva.done_seq_q[0] == seq_t'(3)));
  c_retry_done :
  cover property (@(posedge clk_i) rst_ni && ((u_sva.done & refused_q) != '0));
  c_merge_after_write :
  cover property (@(posedge clk_i) rst_ni && merged[0] && (u_sva.done_seq_q[0] != '0));
  c_both_wait :
  cover property (@(posedge clk_i) rst_ni && u_sva.write_waiting[0] && grant[1]);

  // TEMPORAL FORM
  // Harness rules outside the shared module, for the random run only
`ifndef FORMAL
  s_ready_other_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !inval_ready |-> ((inval_line_i == head_line[0]) || (inval_line_i == head_line[1])));

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_seq
    s_done_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_sva.done[t] |=> (u_sva.done_seq_q[t] == $past(
        u_sva.done_seq_q[t]
    ) + SeqW'(1)));
    c_wait_then_grant :
    cover property (@(posedge clk_i) disable iff (!rst_ni) u_sva.write_waiting[t] ##1 grant[t]);
  end
`endif

endmodule
