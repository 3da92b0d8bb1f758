// Committed-store buffer: per-thread line rings, forwarding and the cache write port.
module blsu_csb
  import blsu_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  config_t                                       config_i,
    input  thread_t                                       slot_thread_i,
    input  csb_xfer_t     [NumThreads-1:0]                xfer_i,
    output logic          [NumThreads-1:0]                xfer_ready_o,
    input  csb_search_t   [ LoadPipes-1:0]                search_i,
    output csb_found_t    [ LoadPipes-1:0]                found_o,
    output logic                                          cache_wr_valid_o,
    output cache_wr_req_t                                 cache_wr_o,
    input  write_status_e                                 cache_wr_resp_i,
    output mshr_req_t                                     mshr_req_o,
    input  mshr_resp_t                                    mshr_resp_i,
    input  logic                                          mshr_fill_i,  // granted entry filled now
    input  logic                                          fill_valid_i,
    input  mshr_idx_t                                     fill_mshr_i,
    input  logic                                          inval_valid_i,
    input  line_addr_t                                    inval_line_i,
    output logic                                          inval_ready_o,
    input  atomic_write_t                                 atomic_write_i,
    output logic                                          atomic_grant_o,
    input  atomic_window_t                                atomic_window_i,
    output logic          [NumThreads-1:0]                write_done_o,
    output line_addr_t                                    write_line_o,
    output logic          [NumThreads-1:0]                empty_o,
    output logic          [NumThreads-1:0][CsbCountW-1:0] csb_count_o
);

  `include "blsu_assert.svh"

  typedef logic [CsbEntries-1:0] csb_vec_t;
  typedef logic [Banks-1:0][XlenW-1:0] line_data_t;
  typedef logic [Banks-1:0][WordBytes-1:0] line_mask_t;

  typedef enum logic {
    HeadReady   = 1'b0,  // may ask for the write port unless ownership is pending
    HeadWriting = 1'b1   // write answer arrives this cycle
  } head_state_e;

  // ENTRIES
  csb_vec_t    [NumThreads-1:0]                 valid_q;
  csb_vec_t    [NumThreads-1:0]                 valid_d;
  csb_vec_t    [NumThreads-1:0]                 sealed_q;  // granted the port once, no merging
  csb_vec_t    [NumThreads-1:0]                 sealed_d;
  line_addr_t  [NumThreads-1:0][CsbEntries-1:0] line_q;
  line_data_t  [NumThreads-1:0][CsbEntries-1:0] data_q;
  line_mask_t  [NumThreads-1:0][CsbEntries-1:0] mask_q;
  csb_idx_t    [NumThreads-1:0]                 head_q;
  csb_idx_t    [NumThreads-1:0]                 head_d;
  csb_idx_t    [NumThreads-1:0]                 tail_q;
  csb_idx_t    [NumThreads-1:0]                 tail_d;
  logic        [NumThreads-1:0]                 open_q;  // youngest entry waits for a second half
  logic        [NumThreads-1:0]                 open_d;

  // HEAD CONTROL
  head_state_e [NumThreads-1:0]                 state_q;
  head_state_e [NumThreads-1:0]                 state_d;
  thread_t                                      last_write_q;
  thread_t                                      last_write_d;

  // PER-THREAD DECISIONS
  csb_idx_t    [NumThreads-1:0]                 youngest;
  logic        [NumThreads-1:0]                 nonempty;
  logic        [NumThreads-1:0]                 full;
  logic        [NumThreads-1:0]                 write_req;
  logic        [NumThreads-1:0]                 head_open;
  logic        [NumThreads-1:0]                 window_held;  // head line in an atomic window
  logic        [NumThreads-1:0]                 atomic_req;
  logic        [NumThreads-1:0]                 port_grant;
  logic        [NumThreads-1:0]                 atomic_grant;
  logic                                         atomic_answer_q;
  thread_t                                      atomic_thread_q;
  line_addr_t                                   atomic_line_q;
  logic        [NumThreads-1:0]                 atomic_done;
  logic        [NumThreads-1:0]                 write_grant;
  thread_t                                      write_thread;
  logic        [NumThreads-1:0]                 write_answer;
  logic        [NumThreads-1:0]                 write_done;
  logic        [NumThreads-1:0]                 write_refused;
  logic        [NumThreads-1:0]                 own_pending;  // asking or waiting for the fill
  logic        [NumThreads-1:0]                 hold_start;
  logic        [NumThreads-1:0]                 hold;
  line_addr_t  [NumThreads-1:0]                 head_line;
  logic        [NumThreads-1:0]                 hold_line;  // the notice names the held head line
  logic        [NumThreads-1:0]                 merge_ok;
  logic        [NumThreads-1:0]                 accept;
  logic        [NumThreads-1:0]                 merge;
  csb_idx_t    [NumThreads-1:0]                 target;
  line_mask_t  [NumThreads-1:0]                 store_mask;

  logic                                         unused_config;
  assign unused_config = ^{config_i.mode_pending,
                           config_i.mshr_quota_0,
                           config_i.mshr_quota_1,
                           config_i.replay_cap_0,
                           config_i.replay_cap_1,
                           config_i.predictor_enable,
                           config_i.predictor_clear,
                           config_i.predictor_interval};

  // Youngest set bit of a ring whose oldest slot is head
  function automatic csb_vec_t youngest_in_ring(csb_vec_t hits, csb_idx_t head);
    csb_vec_t rotated;
    csb_vec_t pick_rotated;
    csb_vec_t pick;
    for (int k = 0; k < CsbEntries; k++) begin
      rotated[k] = hits[head+csb_idx_t'(k)];
    end
    pick_rotated = '0;
    for (int k = 0; k < CsbEntries; k++) begin
      if (rotated[k]) begin
        pick_rotated = csb_vec_t'(1) << k;
      end
    end
    for (int k = 0; k < CsbEntries; k++) begin
      pick[head+csb_idx_t'(k)] = pick_rotated[k];
    end
    return pick;
  endfunction

  function automatic xdata_t byte_expand(byte_mask_t mask);
    xdata_t bits;
    for (int b = 0; b < WordBytes; b++) begin
      bits[8*b+:8] = {8{mask[b]}};
    end
    return bits;
  endfunction

  // RING STATUS
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      youngest[t]  = tail_q[t] - csb_idx_t'(1);
      nonempty[t]  = |valid_q[t];
      full[t]      = &valid_q[t];
      window_held[t] = atomic_window_i.valid && (atomic_window_i.thread != thread_t'(t))
          && (atomic_window_i.line == line_q[t][head_q[t]]);
      head_open[t] = open_q[t] && (head_q[t] == youngest[t]);
      write_req[t] = nonempty[t] && (state_q[t] == HeadReady) && !own_pending[t]
          && !window_held[t] && !head_open[t];
      atomic_req[t] = atomic_write_i.valid && (atomic_write_i.thread == thread_t'(t));
      head_line[t] = line_q[t][head_q[t]];
    end
  end

  // WRITE PORT ARBITER
  // Shared mode alternates between two requests. Strict mode follows the slot.
  // Strict mode grants the slot owner, shared mode alternates when both threads ask
  // An atomic runs with its thread's ring empty, so it asks for the port in the ring's place.
  always_comb begin
    port_grant   = thread_grant(config_i.strict, slot_thread_i, write_req | atomic_req,
                                last_write_q);
    write_grant  = port_grant & write_req;
    atomic_grant = port_grant & atomic_req;
    write_thread = thread_t'(port_grant[1]);
  end

  assign atomic_grant_o = |atomic_grant;

  // ATOMIC WRITE DATA
  line_data_t atomic_data;
  line_mask_t atomic_mask;

  always_comb begin
    atomic_data = '0;
    atomic_mask = '0;
    atomic_data[atomic_write_i.word[BankW-1:0]] = atomic_write_i.data;
    atomic_mask[atomic_write_i.word[BankW-1:0]] = atomic_write_i.mask;
  end

  assign cache_wr_valid_o  = |port_grant;
  assign cache_wr_o.thread = write_thread;
  assign cache_wr_o.line   = atomic_grant_o ? atomic_write_i.word[WordAddrW-1:BankW] :
      line_q[write_thread][head_q[write_thread]];
  assign cache_wr_o.data   = atomic_grant_o ? atomic_data : data_q[write_thread][head_q[write_thread]];
  assign cache_wr_o.mask   = atomic_grant_o ? atomic_mask : mask_q[write_thread][head_q[write_thread]];

  // WRITE ANSWER
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      write_answer[t]  = state_q[t] == HeadWriting;
      write_done[t]    = write_answer[t] && (cache_wr_resp_i == WriteDone);
      write_refused[t] = write_answer[t] && (cache_wr_resp_i == WriteNotWritable);
    end
  end

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      atomic_done[t] = atomic_answer_q && (atomic_thread_q == thread_t'(t))
          && (cache_wr_resp_i == WriteDone);
    end
  end

  // An atomic write acts on the other thread's loads and reservation like a ring write
  assign write_done_o = write_done | atomic_done;

  // The answered entry is still the head, since the head moves at the end of the done cycle.
  thread_t answer_thread;

  assign answer_thread = thread_t'(write_answer[1]);
  assign write_line_o  = atomic_answer_q ? atomic_line_q :
      line_q[answer_thread][head_q[answer_thread]];

  // OWNERSHIP
  // A head answered not writable asks for ownership of its line and writes again after the
  // fill. A notice of the head's line waits from the fill until the retried write, for at
  // most OwnershipHoldCycles cycles, so the fresh line cannot be taken away before the
  // retry. An atomic window on the line holds the retry and the invalidation port alike, so
  // the hold starts again behind it.
  logic [NumThreads-1:0] unused_wait_fill;

  blsu_ownership #(
      .HoldCycles(OwnershipHoldCycles)
  ) u_ownership (
      .clk_i,
      .rst_ni,
      .strict_i     (config_i.strict),
      .slot_thread_i,
      .refused_i    (write_refused),
      .line_i       (head_line),
      .mshr_req_o,
      .mshr_resp_i,
      .mshr_fill_i,
      .fill_valid_i,
      .fill_mshr_i,
      .retry_i      (write_grant),
      .restart_i    (window_held),
      .pending_o    (own_pending),
      .wait_fill_o  (unused_wait_fill),
      .fill_o       (hold_start),
      .hold_o       (hold)
  );

  // HEAD STATE
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      state_d[t] = write_grant[t] ? HeadWriting : HeadReady;
    end
    last_write_d = cache_wr_valid_o ? write_thread : last_write_q;
  end

  // The hold covers the fill cycle too, or an invalidation taken with the fill would
  // remove the line before the retry. Notices of other lines pass, so in strict mode one
  // thread's hold never delays a notice of the other thread's lines.
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      hold_line[t] = (hold[t] || hold_start[t]) && (head_line[t] == inval_line_i);
    end
  end

  assign inval_ready_o = rst_ni && !(|hold_line);

  // TRANSFER FROM THE STORE QUEUE
  // A store merges into the youngest entry of its line unless that entry has been
  // granted the port, including a grant in this cycle.
  // The entry that takes a split store's first half stays off the port until the next
  // transfer, which is the second half, so a store inside one line is written once. A
  // grant in between would seal the entry and send the halves in two writes.
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      open_d[t] = accept[t] ? xfer_i[t].first_half : open_q[t];
    end
  end

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      merge_ok[t] = valid_q[t][youngest[t]] && !sealed_q[t][youngest[t]]
          && (line_q[t][youngest[t]] == xfer_i[t].line)
          && !(write_grant[t] && (youngest[t] == head_q[t]));
      xfer_ready_o[t] = rst_ni && (merge_ok[t] || !full[t]);
      accept[t] = xfer_i[t].valid && xfer_ready_o[t];
      merge[t] = accept[t] && merge_ok[t];
      target[t] = merge_ok[t] ? youngest[t] : tail_q[t];
      store_mask[t] = '0;
      store_mask[t][xfer_i[t].word[BankW-1:0]] = xfer_i[t].mask;
    end
  end

  // RING POINTERS
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      valid_d[t]  = valid_q[t];
      sealed_d[t] = sealed_q[t];
      head_d[t]   = head_q[t];
      tail_d[t]   = tail_q[t];

      if (write_grant[t]) begin
        sealed_d[t][head_q[t]] = 1'b1;
      end

      if (write_done[t]) begin
        valid_d[t][head_q[t]] = 1'b0;
        head_d[t] = head_q[t] + csb_idx_t'(1);
      end

      if (accept[t] && !merge[t]) begin
        valid_d[t][tail_q[t]] = 1'b1;
        sealed_d[t][tail_q[t]] = 1'b0;
        tail_d[t] = tail_q[t] + csb_idx_t'(1);
      end
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      sealed_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      open_q   <= '0;
      for (int t = 0; t < NumThreads; t++) begin
        state_q[t] <= HeadReady;
      end
      last_write_q <= '0;
      atomic_answer_q <= 1'b0;
      atomic_thread_q <= '0;
    end else begin
      atomic_answer_q <= atomic_grant_o;
      if (atomic_grant_o) begin
        atomic_thread_q <= atomic_write_i.thread;
      end
      valid_q      <= valid_d;
      sealed_q     <= sealed_d;
      head_q       <= head_d;
      tail_q       <= tail_d;
      open_q       <= open_d;
      state_q      <= state_d;
      last_write_q <= last_write_d;
    end
  end

  // LINE DATA
  always_ff @(posedge clk_i) begin
    if (atomic_grant_o) begin
      atomic_line_q <= atomic_write_i.word[WordAddrW-1:BankW];
    end
    for (int t = 0; t < NumThreads; t++) begin
      if (accept[t]) begin
        line_q[t][target[t]] <= xfer_i[t].line;
        mask_q[t][target[t]] <= merge[t] ? (mask_q[t][target[t]] | store_mask[t]) : store_mask[t];
        for (int b = 0; b < WordBytes; b++) begin
          if (xfer_i[t].mask[b]) begin
            data_q[t][target[t]][xfer_i[t].word[BankW-1:0]][8*b+:8] <= xfer_i[t].data[8*b+:8];
          end
        end
      end
    end
  end

  // FORWARDING SEARCH
  // Bytes outside the source entry's mask are returned as zero.
  for (genvar p = 0; p < LoadPipes; p++) begin : g_search
    line_addr_t             search_line;
    logic       [BankW-1:0] search_bank;
    csb_vec_t               hits;
    csb_vec_t               source;
    byte_mask_t             source_mask;
    xdata_t                 source_data;

    assign search_line = search_i[p].word[WordAddrW-1:BankW];
    assign search_bank = search_i[p].word[BankW-1:0];

    always_comb begin
      for (int i = 0; i < CsbEntries; i++) begin
        hits[i] = valid_q[search_i[p].thread][i]
            && (line_q[search_i[p].thread][i] == search_line)
            && |(mask_q[search_i[p].thread][i][search_bank] & search_i[p].mask);
      end
      source = youngest_in_ring(hits, head_q[search_i[p].thread]);

      source_mask = '0;
      source_data = '0;
      for (int i = 0; i < CsbEntries; i++) begin
        if (source[i]) begin
          source_mask = mask_q[search_i[p].thread][i][search_bank];
          source_data = data_q[search_i[p].thread][i][search_bank];
        end
      end

      found_o[p].hit = search_i[p].valid && |hits;
      found_o[p].covers = search_i[p].valid && |hits
          && ((source_mask & search_i[p].mask) == search_i[p].mask);
      found_o[p].data = source_data & byte_expand(source_mask);
    end
  end

  // OCCUPANCY
  for (genvar t = 0; t < NumThreads; t++) begin : g_count
    blsu_popcount #(
        .Width(CsbEntries)
    ) u_count (
        .clk_i,
        .rst_ni,
        .bits_i (valid_q[t]),
        .count_o(csb_count_o[t])
    );
  end

  assign empty_o = ~nonempty;

  // ASSERTIONS
  // The assertions are disabled by the asynchronous reset, which Verilator reports as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  localparam int unsigned SeqW = 16;

  // Shadow numbering of entries in allocation order and of the stores they hold
  logic       [NumThreads-1:0][CsbEntries-1:0][SeqW-1:0] seq_q;
  logic       [NumThreads-1:0][      SeqW-1:0]           alloc_seq_q;
  logic       [NumThreads-1:0][      SeqW-1:0]           done_seq_q;
  logic       [NumThreads-1:0][CsbEntries-1:0][SeqW-1:0] stores_q;
  line_mask_t [NumThreads-1:0][CsbEntries-1:0]           union_q;
  logic       [NumThreads-1:0][          31:0]           stores_in_q;
  logic       [NumThreads-1:0][          31:0]           stores_out_q;
  logic       [NumThreads-1:0][          31:0]           stores_held;
  logic       [NumThreads-1:0]                           write_waited_q;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      stores_held[t] = '0;
      for (int i = 0; i < CsbEntries; i++) begin
        if (valid_q[t][i]) begin
          stores_held[t] += 32'(stores_q[t][i]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q          <= '0;
      alloc_seq_q    <= '0;
      done_seq_q     <= '0;
      stores_q       <= '0;
      union_q        <= '0;
      stores_in_q    <= '0;
      stores_out_q   <= '0;
      write_waited_q <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        write_waited_q[t] <= write_req[t] && !write_grant[t];
        if (write_done[t]) begin
          done_seq_q[t] <= done_seq_q[t] + SeqW'(1);
          stores_out_q[t] <= stores_out_q[t] + 32'(stores_q[t][head_q[t]]);
          stores_q[t][head_q[t]] <= '0;
        end
        if (accept[t]) begin
          stores_in_q[t] <= stores_in_q[t] + 32'd1;
          if (merge[t]) begin
            stores_q[t][target[t]] <= stores_q[t][target[t]] + SeqW'(1);
            union_q[t][target[t]]  <= union_q[t][target[t]] | store_mask[t];
          end else begin
            stores_q[t][target[t]] <= SeqW'(1);
            union_q[t][target[t]]  <= store_mask[t];
            seq_q[t][target[t]]    <= alloc_seq_q[t];
            alloc_seq_q[t]         <= alloc_seq_q[t] + SeqW'(1);
          end
        end
      end
    end
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_assert
    // each thread drains in allocation order
    `BLSU_ASSERT(a_drain_order, write_done[t] |-> (seq_q[t][head_q[t]] == done_seq_q[t]))
    `BLSU_ASSERT(a_done_has_entry, write_done[t] |-> valid_q[t][head_q[t]])

    // every transferred store is written exactly once
    `BLSU_ASSERT(a_stores_conserved, (stores_in_q[t] - stores_out_q[t]) == stores_held[t])
    `BLSU_ASSERT(a_entry_has_store, valid_q[t][head_q[t]] |-> (stores_q[t][head_q[t]] != '0))
    `BLSU_ASSERT(a_write_mask_union,
                 write_grant[t] |-> (mask_q[t][head_q[t]] == union_q[t][head_q[t]]))
    `BLSU_ASSERT(a_write_mask_nonzero, write_grant[t] |-> (mask_q[t][head_q[t]] != '0))

    // ring shape
    `BLSU_ASSERT(a_ring_count, csb_idx_t'(tail_q[t] - head_q[t]) == csb_idx_t'($countones(valid_q[t]
                 )))
    `BLSU_ASSERT(a_no_overwrite, (accept[t] && !merge[t]) |-> !valid_q[t][tail_q[t]])

    // bounded wait at the write port, in strict mode for the own slot
    `BLSU_ASSERT(a_write_wait_bound, !(write_waited_q[t] && write_req[t] && !write_grant[t]))
    `BLSU_ASSERT(a_strict_write_slot,
                 (config_i.strict && write_grant[t]) |-> (slot_thread_i == thread_t'(t)))
    `BLSU_ASSERT(a_refused_head_pending, write_refused[t] |=> own_pending[t])

    // an atomic writes with its own ring empty, and the other ring keeps off its line
    `BLSU_ASSERT(a_atomic_ring_empty, atomic_req[t] |-> !nonempty[t])
    `BLSU_ASSERT(a_window_line_held,
                 (write_grant[t] && atomic_window_i.valid && (atomic_window_i.thread != thread_t'(t)))
                 |-> (line_q[t][head_q[t]] != atomic_window_i.line))

    // the second half follows its first half at once and joins its entry on the same line
    `BLSU_ASSERT(a_second_half_next, open_q[t] |-> xfer_i[t].valid && !xfer_i[t].first_half)
    `BLSU_ASSERT(a_second_half_joins,
                 (open_q[t] && (xfer_i[t].line == line_q[t][youngest[t]])) |-> merge[t])
    `BLSU_ASSERT(a_open_not_granted, write_grant[t] |-> !head_open[t])

    `BLSU_ASSERT(a_xfer_line_word,
                 xfer_i[t].valid |-> (xfer_i[t].word[WordAddrW-1:BankW] == xfer_i[t].line))
    `BLSU_ASSERT(a_xfer_mask, xfer_i[t].valid |-> (xfer_i[t].mask != '0))
    `BLSU_ASSERT_KNOWN(a_xfer_known, {xfer_i[t].valid, xfer_ready_o[t]})
  end

  `BLSU_ASSERT_ONEHOT0(a_one_write_outstanding, {write_answer, atomic_answer_q})
  `BLSU_ASSERT(a_atomic_no_answer_overlap, atomic_write_i.valid |-> !atomic_answer_q)
  `BLSU_ASSERT_ONEHOT0(a_one_grant, write_grant)
  `BLSU_ASSERT_KNOWN(a_write_known, cache_wr_valid_o)
  `BLSU_ASSERT_KNOWN(a_answer_known, (|write_answer) ? cache_wr_resp_i : WriteDone)

  `BLSU_COVER(c_merge, |merge)
  `BLSU_COVER(c_merge_when_full, merge[0] && full[0])
  `BLSU_COVER(c_second_half_joins_head, merge[0] && open_q[0] && (head_q[0] == youngest[0]))
  `BLSU_COVER(c_both_request, &write_req)
  `BLSU_COVER(c_refused, |write_refused)
  `BLSU_COVER(c_inval_held, inval_valid_i && !inval_ready_o)
  `BLSU_COVER(c_inval_past_hold, inval_valid_i && inval_ready_o && |hold)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
