// Store-set dependence predictor with a thread-tagged SSIT and a per-thread LFST.
module blsu_storeset
  import blsu_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only the mode and predictor fields are used here
    input  config_t                                           config_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NumThreads-1:0][LanesPerThread-1:0] dispatch_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the op class, PC and ROB ID are used here
    input  dispatch_op_t [NumThreads-1:0][LanesPerThread-1:0] dispatch_op_i,
    input  lane_alloc_t  [NumThreads-1:0][LanesPerThread-1:0] lane_alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NumThreads-1:0]                     flush_valid_i,
    input  rob_id_t      [NumThreads-1:0]                     flush_rob_id_i,
    /* verilator lint_off UNUSEDSIGNAL */  // read by the assertions only
    input  sq_vec_t                                           sq_thread_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sq_vec_t                                           sq_release_i,
    input  ss_train_t                                         train_i,
    output logic         [NumThreads-1:0][LanesPerThread-1:0] ssit_hit_o,
    output ss_pred_t     [NumThreads-1:0][LanesPerThread-1:0] pred_o
);

  `include "blsu_assert.svh"

  // The assertions are disabled by the asynchronous reset, which Verilator reports as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned HalfSetW = StoreSetW - ThreadW;
  localparam logic [CounterW-1:0] IntervalStart = 1;

  typedef logic [SsitIdxW-1:0] ssit_idx_t;
  typedef logic [HalfSetW-1:0] half_set_t;

  typedef struct packed {
    thread_t    thread;
    store_set_t set;
  } ssit_entry_t;

  typedef struct packed {
    sq_idx_t sq_index;
    rob_id_t rob_id;
  } lfst_entry_t;

  // Registered SSIT result of one dispatch lane
  typedef struct packed {
    logic                 store;
    store_set_t           set;
    logic [QueueIdxW-1:0] index;   // LQ index of a load, SQ index of a store
    rob_id_t              rob_id;
  } lookup_t;

  // In strict mode the thread replaces the top hash bit, so each thread owns half the table.
  function automatic ssit_idx_t ssit_index(pc_hash_t hash, thread_t thread, logic strict);
    ssit_idx_t index;
    index = hash;
    if (strict) begin
      index[SsitIdxW-1-:ThreadW] = thread;
    end
    return index;
  endfunction

  function automatic store_set_t smaller_set(store_set_t a, store_set_t b);
    return (a < b) ? a : b;
  endfunction

  // STATE
  logic        [SsitEntries-1:0]                     ssit_valid_q;
  logic        [SsitEntries-1:0]                     ssit_valid_d;
  ssit_entry_t [SsitEntries-1:0]                     ssit_q;
  logic        [ NumThreads-1:0][     StoreSets-1:0] lfst_valid_q;
  logic        [ NumThreads-1:0][     StoreSets-1:0] lfst_valid_d;
  lfst_entry_t [ NumThreads-1:0][     StoreSets-1:0] lfst_q;
  logic        [ NumThreads-1:0][LanesPerThread-1:0] hit_q;
  logic        [ NumThreads-1:0][LanesPerThread-1:0] hit_d;
  lookup_t     [ NumThreads-1:0][LanesPerThread-1:0] lookup_q;
  lookup_t     [ NumThreads-1:0][LanesPerThread-1:0] lookup_d;
  logic                                              train_valid_q;
  thread_t                                           train_thread_q;
  pc_hash_t                                          train_load_hash_q;
  pc_hash_t                                          train_store_hash_q;
  store_set_t                                        shared_next_q;
  store_set_t                                        shared_next_d;
  half_set_t   [ NumThreads-1:0]                     half_next_q;
  half_set_t   [ NumThreads-1:0]                     half_next_d;
  logic        [   CounterW-1:0]                     interval_count_q;
  logic        [   CounterW-1:0]                     interval_count_d;
  logic                                              strict_q;  // mode of the last cycle

  // CLEAR
  // The table is also cleared when the mode changes. Entries trained in shared mode can sit in
  // the other thread's half or carry the other half's set IDs, and a clean start keeps strict
  // mode free of anything the other thread trained before.
  logic                                              mode_change;
  logic                                              interval_due;
  logic                                              clear;

  always_comb begin
    mode_change = config_i.strict != strict_q;
    interval_due = (config_i.predictor_interval != '0)
        && (interval_count_q >= config_i.predictor_interval);
    clear = config_i.predictor_clear || interval_due || mode_change;

    // Restart at one, so the next clear comes exactly predictor_interval cycles later.
    interval_count_d = clear ? IntervalStart : interval_count_q + IntervalStart;
  end

  // DISPATCH LOOKUP
  ssit_entry_t [NumThreads-1:0][LanesPerThread-1:0] lane_entry;
  logic        [NumThreads-1:0][LanesPerThread-1:0] lane_entry_valid;
  logic        [NumThreads-1:0][LanesPerThread-1:0] lane_member;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
        ssit_idx_t index;
        index = ssit_index(fold_pc(dispatch_op_i[thread][lane].pc), thread_t'(thread),
                           config_i.strict);
        lane_entry[thread][lane] = ssit_q[index];
        lane_entry_valid[thread][lane] = ssit_valid_q[index];
        lane_member[thread][lane] = ssit_valid_q[index]
            && (ssit_q[index].thread == thread_t'(thread));
      end
    end
  end

  // Loads look up only while the predictor is enabled. Stores always keep the LFST current, so
  // that loads find their stores as soon as the enable is set.
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
        logic accepted;
        logic is_load;
        logic is_store;
        accepted = dispatch_valid_i[thread][lane] && lane_alloc_i[thread][lane].valid;
        is_load = dispatch_op_i[thread][lane].op == OpLoad;
        is_store = dispatch_op_i[thread][lane].op == OpStore;

        ssit_hit_o[thread][lane] = accepted && is_load && config_i.predictor_enable
            && lane_member[thread][lane];
        hit_d[thread][lane] = ssit_hit_o[thread][lane]
            || (accepted && is_store && lane_member[thread][lane]);

        lookup_d[thread][lane].store = is_store;
        lookup_d[thread][lane].set = lane_entry[thread][lane].set;
        lookup_d[thread][lane].index = lane_alloc_i[thread][lane].tag.index;
        lookup_d[thread][lane].rob_id = dispatch_op_i[thread][lane].rob_id;
      end
    end
  end

  // LFST STATE
  logic [NumThreads-1:0][StoreSets-1:0] lfst_released;
  logic [NumThreads-1:0][StoreSets-1:0] lfst_killed;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned set = 0; set < StoreSets; set++) begin
        lfst_released[thread][set] = sq_release_i[lfst_q[thread][set].sq_index];
        lfst_killed[thread][set] = flush_valid_i[thread] &&
            rob_killed(lfst_q[thread][set].rob_id, flush_rob_id_i[thread]);
      end
    end
  end

  // PREDICTIONS
  // An older store of the same group takes the place of the LFST entry. A store released in
  // this cycle is not named, because the load would then wait on a free SQ entry. The entry is
  // selected by set before its release bit is read, which keeps the SQ's release vector one
  // select away from the output.
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
        store_set_t set;
        sq_idx_t    last_store;
        set        = lookup_q[thread][lane].set;
        last_store = lfst_q[thread][set].sq_index;

        pred_o[thread][lane] = '0;
        if (hit_q[thread][lane] && !lookup_q[thread][lane].store) begin
          pred_o[thread][lane].valid    = 1'b1;
          pred_o[thread][lane].lq_index = lq_idx_t'(lookup_q[thread][lane].index);
          if (lfst_valid_q[thread][set] && !sq_release_i[last_store]) begin
            pred_o[thread][lane].wait_store = 1'b1;
            pred_o[thread][lane].sq_index   = last_store;
          end
          for (int unsigned older = 0; older < lane; older++) begin
            if (hit_q[thread][older] && lookup_q[thread][older].store
                && (lookup_q[thread][older].set == set)) begin
              pred_o[thread][lane].wait_store = 1'b1;
              pred_o[thread][lane].sq_index   = sq_idx_t'(lookup_q[thread][older].index);
            end
          end
        end
      end
    end
  end

  // LFST WRITES
  // A store killed by a flush in this cycle is not written. Of two stores of one set in a
  // group, the younger lane writes.
  logic [NumThreads-1:0][LanesPerThread-1:0]                     store_live;
  logic [NumThreads-1:0][LanesPerThread-1:0]                     store_write;
  logic [NumThreads-1:0][     StoreSets-1:0][LanesPerThread-1:0] set_write;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
        store_live[thread][lane] = hit_q[thread][lane] && lookup_q[thread][lane].store
            && !(flush_valid_i[thread]
                 && rob_killed(lookup_q[thread][lane].rob_id, flush_rob_id_i[thread]));
      end
      for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
        store_write[thread][lane] = store_live[thread][lane];
        for (int unsigned younger = lane + 1; younger < LanesPerThread; younger++) begin
          if (store_live[thread][younger]
              && (lookup_q[thread][younger].set == lookup_q[thread][lane].set)) begin
            store_write[thread][lane] = 1'b0;
          end
        end
      end
      for (int unsigned set = 0; set < StoreSets; set++) begin
        for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
          set_write[thread][set][lane] = store_write[thread][lane]
              && (lookup_q[thread][lane].set == store_set_t'(set));
        end
      end
    end
  end

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned set = 0; set < StoreSets; set++) begin
        if (clear) begin
          lfst_valid_d[thread][set] = 1'b0;
        end else if (set_write[thread][set] != '0) begin
          lfst_valid_d[thread][set] = 1'b1;
        end else begin
          lfst_valid_d[thread][set] = lfst_valid_q[thread][set] && !lfst_released[thread][set]
              && !lfst_killed[thread][set];
        end
      end
    end
  end

  // TRAINING
  // The request is registered first, so the two table reads start from a flop.
  ssit_idx_t  train_load_index;
  ssit_idx_t  train_store_index;
  logic       train_load_member;
  logic       train_store_member;
  store_set_t train_new_set;
  store_set_t train_set;
  logic       train_allocate;
  logic       train_write;

  always_comb begin
    thread_t thread;
    thread = train_thread_q;

    train_load_index = ssit_index(train_load_hash_q, thread, config_i.strict);
    train_store_index = ssit_index(train_store_hash_q, thread, config_i.strict);
    train_load_member  = ssit_valid_q[train_load_index]
        && (ssit_q[train_load_index].thread == thread);
    train_store_member = ssit_valid_q[train_store_index]
        && (ssit_q[train_store_index].thread == thread);
    train_new_set = config_i.strict ? {thread, half_next_q[thread]} : shared_next_q;

    train_allocate = 1'b0;
    unique case ({
      train_load_member, train_store_member
    })
      2'b00: begin
        train_set      = train_new_set;
        train_allocate = 1'b1;
      end
      2'b10: train_set = ssit_q[train_load_index].set;
      2'b01: train_set = ssit_q[train_store_index].set;
      2'b11: train_set = smaller_set(ssit_q[train_load_index].set, ssit_q[train_store_index].set);
    endcase

    // a clear in the same cycle wins
    train_write   = train_valid_q && !clear;

    shared_next_d = shared_next_q;
    half_next_d   = half_next_q;
    if (clear) begin
      shared_next_d = '0;
      half_next_d   = '0;
    end else if (train_write && train_allocate) begin
      if (config_i.strict) begin
        half_next_d[thread] = half_next_q[thread] + HalfSetW'(1);
      end else begin
        shared_next_d = shared_next_q + StoreSetW'(1);
      end
    end
  end

  logic [SsitEntries-1:0] ssit_write;

  always_comb begin
    for (int unsigned entry = 0; entry < SsitEntries; entry++) begin
      ssit_write[entry] = train_write && ((train_load_index == ssit_idx_t'(entry))
          || (train_store_index == ssit_idx_t'(entry)));
      if (clear) begin
        ssit_valid_d[entry] = 1'b0;
      end else begin
        ssit_valid_d[entry] = ssit_valid_q[entry] || ssit_write[entry];
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ssit_valid_q     <= '0;
      lfst_valid_q     <= '0;
      hit_q            <= '0;
      train_valid_q    <= 1'b0;
      shared_next_q    <= '0;
      half_next_q      <= '0;
      interval_count_q <= IntervalStart;
      strict_q         <= 1'b0;
    end else begin
      ssit_valid_q     <= ssit_valid_d;
      lfst_valid_q     <= lfst_valid_d;
      hit_q            <= hit_d;
      train_valid_q    <= train_i.valid;
      shared_next_q    <= shared_next_d;
      half_next_q      <= half_next_d;
      interval_count_q <= interval_count_d;
      strict_q         <= config_i.strict;
    end
  end

  // PAYLOAD REGISTERS
  always_ff @(posedge clk_i) begin
    lookup_q         <= lookup_d;
    train_thread_q   <= train_i.thread;
    train_load_hash_q  <= train_i.load_pc_hash;
    train_store_hash_q <= train_i.store_pc_hash;
    for (int unsigned entry = 0; entry < SsitEntries; entry++) begin
      if (ssit_write[entry]) begin
        ssit_q[entry].thread <= train_thread_q;
        ssit_q[entry].set    <= train_set;
      end
    end
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned set = 0; set < StoreSets; set++) begin
        for (int unsigned lane = 0; lane < LanesPerThread; lane++) begin
          if (set_write[thread][set][lane]) begin
            lfst_q[thread][set].sq_index <= sq_idx_t'(lookup_q[thread][lane].index);
            lfst_q[thread][set].rob_id   <= lookup_q[thread][lane].rob_id;
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumThreads-1:0][LanesPerThread-1:0] load_hit_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_hit_past_q <= '0;
    end else begin
      load_hit_past_q <= ssit_hit_o;
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    for (genvar lane = 0; lane < LanesPerThread; lane++) begin : g_lane_assert
      // lookups stay within the thread
      `BLSU_ASSERT(a_hit_own_thread,
                   hit_d[thread][lane] |-> (lane_entry_valid[thread][lane]
                                            && (lane_entry[thread][lane].thread == thread)))
      `BLSU_ASSERT(a_pred_own_store,
                   (pred_o[thread][lane].valid && pred_o[thread][lane].wait_store)
                   |-> (sq_thread_i[pred_o[thread][lane].sq_index] == thread))

      // predictions come exactly for the loads that hit one cycle earlier
      `BLSU_ASSERT(a_pred_after_hit, pred_o[thread][lane].valid == load_hit_past_q[thread][lane])

      `BLSU_ASSERT(a_lane_queue,
                   (dispatch_valid_i[thread][lane] && lane_alloc_i[thread][lane].valid)
                   |-> (lane_alloc_i[thread][lane].tag.sq
                        == is_sq_op(
                       dispatch_op_i[thread][lane].op
                   )))
      `BLSU_ASSERT(a_no_lane_in_flush, lane_alloc_i[thread][lane].valid |-> !flush_valid_i[thread])

      `BLSU_ASSERT_KNOWN(a_hit_known, ssit_hit_o[thread][lane])
      `BLSU_ASSERT_KNOWN(a_pred_known, pred_o[thread][lane])
    end

    // at most one LFST write per set, after the in-group ordering
    for (genvar set = 0; set < StoreSets; set++) begin : g_set_assert
      `BLSU_ASSERT_ONEHOT0(a_one_lfst_write, set_write[thread][set])
    end
  end

  // training stays within the thread, and in strict mode within its half and its set IDs
  for (genvar entry = 0; entry < SsitEntries; entry++) begin : g_entry_assert
    `BLSU_ASSERT(a_train_own_thread,
                 ssit_write[entry] |=> (ssit_valid_q[entry] && (ssit_q[entry].thread == $past(
                     train_thread_q
                 ))))
    `BLSU_ASSERT(a_train_own_half,
                 (ssit_write[entry] && config_i.strict)
                 |-> ((thread_t'(entry >> (SsitIdxW - ThreadW)) == train_thread_q)
                      && (train_set[StoreSetW-1-:ThreadW] == train_thread_q)
                      && (!ssit_valid_q[entry] || (ssit_q[entry].thread == train_thread_q))))
  end

  `BLSU_ASSERT_KNOWN(a_train_known, train_i.valid)
  `BLSU_ASSERT_KNOWN(a_config_known, {config_i.strict, config_i.predictor_enable,
                                      config_i.predictor_clear})

  `BLSU_COVER(
      c_train_merge,
      train_write && train_load_member && train_store_member && (ssit_q[train_load_index].set != ssit_q[train_store_index].set))
  `BLSU_COVER(c_group_store_named, pred_o[0][1].wait_store && hit_q[0][0] && lookup_q[0][0].store)
  `BLSU_COVER(
      c_release_hides_store,
      hit_q[1][0] && !lookup_q[1][0].store && lfst_valid_q[1][lookup_q[1][0].set] && lfst_released[1][lookup_q[1][0].set])
  `BLSU_COVER(c_killed_store_lane, hit_q[0][0] && lookup_q[0][0].store && !store_live[0][0])
  `BLSU_COVER(c_interval_clear, interval_due)
`endif

  /* verilator lint_on SYNCASYNCNET */

endmodule
