// Formal harness of the committed-store buffer with a reference model of its entries.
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
  typedef logic [CsbEntries-1:0] csb_vec_t;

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
  logic [NumThreads-1:0] answer_q;  // write answer due this cycle
  logic [NumThreads-1:0] done;
  csb_idx_t [NumThreads-1:0] granted_index_q;
  logic [NumThreads-1:0] allocate;
  logic [NumThreads-1:0] merged;
  csb_idx_t [NumThreads-1:0] head;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      grant[t]    = cache_wr_valid && (cache_wr.thread == thread_t'(t));
      done[t]     = answer_q[t] && (cache_wr_resp_i == WriteDone);
      allocate[t] = u_csb.accept[t] && !u_csb.merge[t];
      merged[t]   = u_csb.merge[t];
      head[t]     = u_csb.head_q[t];
    end
  end

  // REFERENCE MODEL
  // Each new entry gets the next transfer number of its thread. Written marks an
  // entry whose stores reached the cache, and granted one that has had the port.
  logic [NumThreads-1:0][CsbEntries-1:0][SeqW-1:0] seq_q;
  seq_t [NumThreads-1:0] alloc_seq_q;
  seq_t [NumThreads-1:0] done_seq_q;
  csb_vec_t [NumThreads-1:0] live_q;
  csb_vec_t [NumThreads-1:0] written_q;
  csb_vec_t [NumThreads-1:0] granted_q;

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
        answer_q[t] <= grant[t];
        if (grant[t]) begin
          granted_index_q[t]    <= head[t];
          granted_q[t][head[t]] <= 1'b1;
        end
        if (done[t]) begin
          live_q[t][granted_index_q[t]]    <= 1'b0;
          written_q[t][granted_index_q[t]] <= 1'b1;
          done_seq_q[t]                    <= done_seq_q[t] + seq_t'(1);
        end
        if (allocate[t]) begin
          live_q[t][u_csb.target[t]]    <= 1'b1;
          written_q[t][u_csb.target[t]] <= 1'b0;
          granted_q[t][u_csb.target[t]] <= 1'b0;
          seq_q[t][u_csb.target[t]]     <= alloc_seq_q[t];
          alloc_seq_q[t]                <= alloc_seq_q[t] + seq_t'(1);
        end
      end
    end
  end

  // ENVIRONMENT
  // Transfers follow the port rules: the word lies in the named line and at least
  // one byte is written. The mode changes only after a cycle in which both rings
  // were empty and nothing was transferred, as the register block requires.
  logic started_q;
  logic strict_q;
  logic quiet_q;

  // The run starts in reset, which needs an initial value in this harness.
  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    strict_q  <= config_i.strict;
    quiet_q   <= (&empty) && !xfer_i[0].valid && !xfer_i[1].valid;
  end

  a_start_in_reset :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  a_mode_change_quiet :
  assume property (@(posedge clk_i) !started_q || (config_i.strict == strict_q) || quiet_q);

  for (genvar t = 0; t < NumThreads; t++) begin : g_env
    a_xfer_line :
    assume property (@(posedge clk_i)
        !xfer_i[t].valid || (xfer_i[t].word[WordAddrW-1:BankW] == xfer_i[t].line));
    a_xfer_mask :
    assume property (@(posedge clk_i) !xfer_i[t].valid || (xfer_i[t].mask != '0));
  end

  // DRAIN ORDER
  // Only the oldest unwritten entry of a thread is sent to the cache.
  for (genvar t = 0; t < NumThreads; t++) begin : g_order
    p_drain_oldest :
    assert property (@(posedge clk_i)
        !rst_ni || !grant[t] || (live_q[t][head[t]] && (seq_q[t][head[t]] == done_seq_q[t])));
    p_done_reported :
    assert property (@(posedge clk_i) !rst_ni || (write_done[t] == done[t]));
  end

  // BOUNDED WAIT
  // The atomic ports are tied off, so no atomic write or window delays the ring, and a
  // shared-mode request never waits two cycles in a row.
  logic [NumThreads-1:0] write_waiting;
  logic [NumThreads-1:0] write_waited_q;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      write_waiting[t] = !config_i.strict && u_csb.write_req[t] && !grant[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_waited_q <= '0;
    end else begin
      write_waited_q <= write_waiting;
    end
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_wait
    p_write_wait :
    assert property (@(posedge clk_i) !rst_ni || !(write_waited_q[t] && write_waiting[t]));
  end

  // SINGLE WRITE
  // A written entry is not sent again, and no store joins an entry once it has had
  // the port, so every set of stores is written exactly once.
  for (genvar t = 0; t < NumThreads; t++) begin : g_once
    p_no_rewrite :
    assert property (@(posedge clk_i) !rst_ni || !grant[t] || !written_q[t][head[t]]);
    p_no_late_merge :
    assert property (@(posedge clk_i) !rst_ni || !merged[t] || !granted_q[t][u_csb.target[t]]);
    p_valid_matches :
    assert property (@(posedge clk_i) !rst_ni || (u_csb.valid_q[t] == live_q[t]));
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
        !rst_ni || (alloc_seq_q[t] == done_seq_q[t] + seq_t'(csb_count[t])));
    p_answer_state :
    assert property (@(posedge clk_i) !rst_ni || (answer_q[t] == (u_csb.state_q[t] == HeadWriting)));
    p_answer_head :
    assert property (@(posedge clk_i) !rst_ni || !answer_q[t] || (granted_index_q[t] == head[t]));
    p_busy_head_live :
    assert property (@(posedge clk_i) !rst_ni || (u_csb.state_q[t] == HeadReady) || live_q[t][head[t]]);
    p_written_dead :
    assert property (@(posedge clk_i) !rst_ni || ((written_q[t] & live_q[t]) == '0));
    p_sealed_granted :
    assert property (@(posedge clk_i)
        !rst_ni || ((u_csb.sealed_q[t] & live_q[t]) == (granted_q[t] & live_q[t])));

    for (genvar k = 0; k < CsbEntries; k++) begin : g_position
      p_ring_live :
      assert property (@(posedge clk_i)
          !rst_ni || (live_q[t][head[t]+csb_idx_t'(k)] == (k < int'(csb_count[t]))));
      p_ring_seq :
      assert property (@(posedge clk_i)
          !rst_ni || !live_q[t][head[t]+csb_idx_t'(k)]
          || (seq_q[t][head[t]+csb_idx_t'(k)] == done_seq_q[t] + seq_t'(k)));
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
        if (answer_q[t] && (cache_wr_resp_i == WriteNotWritable)) begin
          refused_q[t] <= 1'b1;
        end
      end
    end
  end

  c_fourth_write :
  cover property (@(posedge clk_i) rst_ni && done[0] && (done_seq_q[0] == seq_t'(3)));
  c_retry_done :
  cover property (@(posedge clk_i) rst_ni && ((done & refused_q) != '0));
  c_merge_after_write :
  cover property (@(posedge clk_i) rst_ni && merged[0] && (done_seq_q[0] != '0));
  c_both_wait :
  cover property (@(posedge clk_i) rst_ni && write_waiting[0] && grant[1]);

endmodule
