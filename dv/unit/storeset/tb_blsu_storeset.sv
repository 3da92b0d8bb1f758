// Unit testbench of the store-set predictor, checked cycle by cycle against a behavioral model.

module tb_blsu_storeset;
  import blsu_pkg::*;

  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned SegmentCycles = 2500;
  localparam int unsigned MaxPrints = 40;
  localparam int unsigned PoolSize = 8;  // load and store PCs per thread
  localparam int unsigned HalfEntries = SsitEntries / NumThreads;
  localparam int unsigned HalfSets = StoreSets / NumThreads;
  localparam int unsigned StoreLifeMax = 30;  // cycles, keeps ROB distances below 100
  localparam int unsigned KilledLifeMax = 33;
  localparam int unsigned MinSeen = 5;

  // CLOCK AND RESET
  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // DUT PORTS
  config_t                                           config_i;
  logic         [NumThreads-1:0][LanesPerThread-1:0] dispatch_valid_i;
  dispatch_op_t [NumThreads-1:0][LanesPerThread-1:0] dispatch_op_i;
  lane_alloc_t  [NumThreads-1:0][LanesPerThread-1:0] lane_alloc_i;
  logic         [NumThreads-1:0]                     flush_valid_i;
  rob_id_t      [NumThreads-1:0]                     flush_rob_id_i;
  sq_vec_t                                           sq_thread_i;
  sq_vec_t                                           sq_release_i;
  ss_train_t                                         train_i;
  logic         [NumThreads-1:0][LanesPerThread-1:0] ssit_hit_o;
  ss_pred_t     [NumThreads-1:0][LanesPerThread-1:0] pred_o;

  blsu_storeset u_dut (
      .clk_i,
      .rst_ni,
      .config_i,
      .dispatch_valid_i,
      .dispatch_op_i,
      .lane_alloc_i,
      .flush_valid_i,
      .flush_rob_id_i,
      .sq_thread_i,
      .sq_release_i,
      .train_i,
      .ssit_hit_o,
      .pred_o
  );

  // RESULTS
  typedef enum int {
    SeenLoadHit,
    SeenLfstNamed,
    SeenGroupNamed,
    SeenGroupOverLfst,
    SeenTwoStoresOneSet,
    SeenReleaseHidden,
    SeenReleaseCleared,
    SeenFlushCleared,
    SeenKilledLane,
    SeenTrainNew,
    SeenTrainJoinLoad,
    SeenTrainJoinStore,
    SeenTrainMerge,
    SeenTrainDropped,
    SeenPulseClear,
    SeenIntervalClear,
    SeenModeClear,
    SeenDisabledLoad,
    SeenDisabledStore,
    SeenOtherSqOp,
    SeenOtherThreadEntry,
    SeenStrictHit,
    SeenKinds
  } seen_e;

  int unsigned seen   [SeenKinds];
  int unsigned passed;
  int unsigned failed;
  longint      cycle;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxPrints) $display("[cycle %0d] FAIL %s", cycle, what);
    end
  endfunction

  // REFERENCE MODEL
  typedef struct {
    bit      hit;
    bit      store;
    int      set;
    int      index;
    rob_id_t rob;
  } stage_t;

  bit             m_ssit_valid     [SsitEntries];
  int             m_ssit_thread    [SsitEntries];
  int             m_ssit_set       [SsitEntries];
  bit             m_lfst_valid     [ NumThreads] [     StoreSets];
  int             m_lfst_sq        [ NumThreads] [     StoreSets];
  rob_id_t        m_lfst_rob       [ NumThreads] [     StoreSets];
  stage_t         m_stage          [ NumThreads] [LanesPerThread];
  bit             m_train_valid;
  int             m_train_thread;
  int             m_train_load_hash;
  int             m_train_store_hash;
  int             m_shared_next;
  int             m_half_next      [ NumThreads];
  bit      [31:0] m_count;
  bit             m_strict_last;

  // The table index folds PC bits 1 and up, so bit k lands on index bit (k - 1) mod 8.
  function automatic int model_hash(va_t pc);
    int hash;
    hash = 0;
    for (int k = 1; k < VaW; k++) begin
      if (pc[k]) hash = hash ^ (1 << ((k - 1) % SsitIdxW));
    end
    return hash;
  endfunction

  function automatic int model_hash_index(int hash, int thread, bit strict);
    return strict ? (hash % HalfEntries) + thread * HalfEntries : hash;
  endfunction

  function automatic int model_index(va_t pc, int thread, bit strict);
    return model_hash_index(model_hash(pc), thread, strict);
  endfunction

  // An op dies when its ROB ID is the flush ID or up to half the ID space after it.
  function automatic bit model_killed(rob_id_t op, rob_id_t flush);
    rob_id_t distance;
    distance = op - flush;
    return distance < rob_id_t'(1 << (RobIdW - 1));
  endfunction

  function automatic bit model_member(int index, int thread);
    return m_ssit_valid[index] && m_ssit_thread[index] == thread;
  endfunction

  task automatic model_reset();
    for (int e = 0; e < SsitEntries; e++) begin
      m_ssit_valid[e]  = 1'b0;
      m_ssit_thread[e] = 0;
      m_ssit_set[e]    = 0;
    end
    for (int t = 0; t < NumThreads; t++) begin
      for (int s = 0; s < StoreSets; s++) begin
        m_lfst_valid[t][s] = 1'b0;
        m_lfst_sq[t][s]    = 0;
        m_lfst_rob[t][s]   = '0;
      end
      for (int l = 0; l < LanesPerThread; l++) begin
        m_stage[t][l] = '{hit: 1'b0, store: 1'b0, set: 0, index: 0, rob: '0};
      end
      m_half_next[t] = 0;
    end
    m_train_valid    = 1'b0;
    m_train_thread   = 0;
    m_train_load_hash  = 0;
    m_train_store_hash = 0;
    m_shared_next    = 0;
    m_count          = 32'd1;
    m_strict_last    = 1'b0;
  endtask

  // expected outputs of the present cycle
  bit       exp_hit [NumThreads][LanesPerThread];
  ss_pred_t exp_pred[NumThreads][LanesPerThread];

  function automatic void model_outputs();
    for (int t = 0; t < NumThreads; t++) begin
      for (int l = 0; l < LanesPerThread; l++) begin
        int index;
        bit accepted;
        index = model_index(dispatch_op_i[t][l].pc, t, config_i.strict);
        accepted = dispatch_valid_i[t][l] && lane_alloc_i[t][l].valid;
        exp_hit[t][l] = accepted && dispatch_op_i[t][l].op == OpLoad
            && config_i.predictor_enable && model_member(index, t);
        if (accepted && dispatch_op_i[t][l].op == OpLoad && !config_i.predictor_enable
            && model_member(
                index, t
            )) begin
          seen[SeenDisabledLoad]++;
        end
        if (accepted && is_sq_op(
                dispatch_op_i[t][l].op
            ) && dispatch_op_i[t][l].op != OpStore && model_member(
                index, t
            )) begin
          seen[SeenOtherSqOp]++;
        end
        if (accepted && m_ssit_valid[index] && m_ssit_thread[index] != t) begin
          seen[SeenOtherThreadEntry]++;
        end
        if (exp_hit[t][l] && config_i.strict) seen[SeenStrictHit]++;

        exp_pred[t][l] = '0;
        if (m_stage[t][l].hit && !m_stage[t][l].store) begin
          int set;
          bit group;
          int group_sq;
          bit lfst;
          set = m_stage[t][l].set;
          group = 1'b0;
          group_sq = 0;
          for (int k = 0; k < l; k++) begin
            if (m_stage[t][k].hit && m_stage[t][k].store && m_stage[t][k].set == set) begin
              group = 1'b1;
              group_sq = m_stage[t][k].index;
            end
          end
          lfst = m_lfst_valid[t][set] && !sq_release_i[m_lfst_sq[t][set]];
          if (m_lfst_valid[t][set] && sq_release_i[m_lfst_sq[t][set]]) seen[SeenReleaseHidden]++;
          exp_pred[t][l].valid = 1'b1;
          exp_pred[t][l].lq_index = lq_idx_t'(m_stage[t][l].index);
          seen[SeenLoadHit]++;
          if (group) begin
            exp_pred[t][l].wait_store = 1'b1;
            exp_pred[t][l].sq_index   = sq_idx_t'(group_sq);
            seen[SeenGroupNamed]++;
            if (lfst && m_lfst_sq[t][set] != group_sq) seen[SeenGroupOverLfst]++;
          end else if (lfst) begin
            exp_pred[t][l].wait_store = 1'b1;
            exp_pred[t][l].sq_index   = sq_idx_t'(m_lfst_sq[t][set]);
            seen[SeenLfstNamed]++;
          end
        end
      end
    end
  endfunction

  function automatic void model_update();
    bit     clear;
    stage_t next_stage[NumThreads][LanesPerThread];
    bit     strict;
    strict = config_i.strict;
    clear = config_i.predictor_clear
        || (config_i.predictor_interval != 0 && m_count >= config_i.predictor_interval)
        || (strict != m_strict_last);
    if (config_i.predictor_clear) seen[SeenPulseClear]++;
    if (config_i.predictor_interval != 0 && m_count >= config_i.predictor_interval) begin
      seen[SeenIntervalClear]++;
    end
    if (strict != m_strict_last) seen[SeenModeClear]++;

    // lookups of this cycle, from the table as it is now
    for (int t = 0; t < NumThreads; t++) begin
      for (int l = 0; l < LanesPerThread; l++) begin
        int index;
        bit accepted;
        op_class_e op;
        index = model_index(dispatch_op_i[t][l].pc, t, strict);
        accepted = dispatch_valid_i[t][l] && lane_alloc_i[t][l].valid;
        op = dispatch_op_i[t][l].op;
        next_stage[t][l].hit = accepted && model_member(index, t) &&
            ((op == OpLoad && config_i.predictor_enable) || op == OpStore);
        next_stage[t][l].store = op == OpStore;
        next_stage[t][l].set = m_ssit_set[index];
        next_stage[t][l].index = int'(lane_alloc_i[t][l].tag.index);
        next_stage[t][l].rob = dispatch_op_i[t][l].rob_id;
      end
    end

    // LFST clears, then last cycle's stores in program order
    for (int t = 0; t < NumThreads; t++) begin
      int live_stores[int];
      for (int s = 0; s < StoreSets; s++) begin
        if (m_lfst_valid[t][s] && sq_release_i[m_lfst_sq[t][s]]) begin
          m_lfst_valid[t][s] = 1'b0;
          seen[SeenReleaseCleared]++;
        end else if (m_lfst_valid[t][s] && flush_valid_i[t] && model_killed(
                m_lfst_rob[t][s], flush_rob_id_i[t]
            )) begin
          m_lfst_valid[t][s] = 1'b0;
          seen[SeenFlushCleared]++;
        end
      end
      for (int l = 0; l < LanesPerThread; l++) begin
        if (m_stage[t][l].hit && m_stage[t][l].store) begin
          if (flush_valid_i[t] && model_killed(m_stage[t][l].rob, flush_rob_id_i[t])) begin
            seen[SeenKilledLane]++;
          end else begin
            if (live_stores.exists(m_stage[t][l].set)) seen[SeenTwoStoresOneSet]++;
            live_stores[m_stage[t][l].set] = l;
            m_lfst_valid[t][m_stage[t][l].set] = 1'b1;
            m_lfst_sq[t][m_stage[t][l].set] = m_stage[t][l].index;
            m_lfst_rob[t][m_stage[t][l].set] = m_stage[t][l].rob;
            if (!config_i.predictor_enable) seen[SeenDisabledStore]++;
          end
        end
      end
    end

    // training registered last cycle
    if (m_train_valid && clear) seen[SeenTrainDropped]++;
    if (m_train_valid && !clear) begin
      int load_index;
      int store_index;
      bit load_member;
      bit store_member;
      int set;
      load_index   = model_hash_index(m_train_load_hash, m_train_thread, strict);
      store_index  = model_hash_index(m_train_store_hash, m_train_thread, strict);
      load_member  = model_member(load_index, m_train_thread);
      store_member = model_member(store_index, m_train_thread);
      if (!load_member && !store_member) begin
        if (strict) begin
          set = m_train_thread * HalfSets + m_half_next[m_train_thread];
          m_half_next[m_train_thread] = (m_half_next[m_train_thread] + 1) % HalfSets;
        end else begin
          set = m_shared_next;
          m_shared_next = (m_shared_next + 1) % StoreSets;
        end
        seen[SeenTrainNew]++;
      end else if (load_member && !store_member) begin
        set = m_ssit_set[load_index];
        seen[SeenTrainJoinLoad]++;
      end else if (!load_member && store_member) begin
        set = m_ssit_set[store_index];
        seen[SeenTrainJoinStore]++;
      end else begin
        set = m_ssit_set[load_index] < m_ssit_set[store_index] ? m_ssit_set[load_index]
            : m_ssit_set[store_index];
        if (m_ssit_set[load_index] != m_ssit_set[store_index]) seen[SeenTrainMerge]++;
      end
      foreach (m_ssit_valid[e]) begin
        if (e == load_index || e == store_index) begin
          m_ssit_valid[e]  = 1'b1;
          m_ssit_thread[e] = m_train_thread;
          m_ssit_set[e]    = set;
        end
      end
    end

    if (clear) begin
      for (int e = 0; e < SsitEntries; e++) m_ssit_valid[e] = 1'b0;
      for (int t = 0; t < NumThreads; t++) begin
        for (int s = 0; s < StoreSets; s++) m_lfst_valid[t][s] = 1'b0;
        m_half_next[t] = 0;
      end
      m_shared_next = 0;
    end

    m_count          = clear ? 32'd1 : m_count + 32'd1;
    m_strict_last    = strict;
    m_train_valid    = train_i.valid;
    m_train_thread   = int'(train_i.thread);
    m_train_load_hash  = int'(train_i.load_pc_hash);
    m_train_store_hash = int'(train_i.store_pc_hash);
    m_stage          = next_stage;
  endfunction

  // OUTPUT AND STATE CHECKS
  function automatic void check_outputs();
    model_outputs();
    for (int t = 0; t < NumThreads; t++) begin
      for (int l = 0; l < LanesPerThread; l++) begin
        check(ssit_hit_o[t][l] == exp_hit[t][l], $sformatf(
              "thread %0d lane %0d hit %0b, expected %0b", t, l, ssit_hit_o[t][l], exp_hit[t][l]));
        check(pred_o[t][l] == exp_pred[t][l], $sformatf(
              "thread %0d lane %0d prediction %p, expected %p", t, l, pred_o[t][l], exp_pred[t][l]
              ));
      end
    end
  endfunction

  // The table contents are compared too, because set IDs are seen at the ports only
  // through later predictions.
  function automatic void check_state();
    bit same;
    same = 1'b1;
    for (int e = 0; e < SsitEntries; e++) begin
      if (u_dut.ssit_valid_q[e] != m_ssit_valid[e]) same = 1'b0;
      if (m_ssit_valid[e] && (int'(u_dut.ssit_q[e].thread) != m_ssit_thread[e]
                              || int'(u_dut.ssit_q[e].set) != m_ssit_set[e])) begin
        same = 1'b0;
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      for (int s = 0; s < StoreSets; s++) begin
        if (u_dut.lfst_valid_q[t][s] != m_lfst_valid[t][s]) same = 1'b0;
        if (m_lfst_valid[t][s] && int'(u_dut.lfst_q[t][s].sq_index) != m_lfst_sq[t][s]) begin
          same = 1'b0;
        end
      end
    end
    check(same, "SSIT and LFST contents match the model");
  endfunction

  // STORE QUEUE AND ROB STAND-IN
  bit      sq_busy      [ SqEntries];
  rob_id_t sq_rob       [ SqEntries];
  int      sq_owner     [ SqEntries];
  longint  sq_release_at[ SqEntries];  // -1 while held
  bit      sq_alloc_now [ SqEntries];
  rob_id_t rob_next     [NumThreads];

  task automatic env_reset();
    for (int j = 0; j < SqEntries; j++) begin
      sq_busy[j] = 1'b0;
      sq_rob[j] = '0;
      sq_owner[j] = 0;
      sq_release_at[j] = -1;
      sq_alloc_now[j] = 1'b0;
    end
    for (int t = 0; t < NumThreads; t++) rob_next[t] = rob_id_t'(t * 100);
    sq_thread_i = '0;
  endtask

  function automatic int free_sq_entry();
    int candidates[$];
    for (int j = 0; j < SqEntries; j++) begin
      if (!sq_busy[j]) candidates.push_back(j);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // DIRECTED EXPECTATIONS
  typedef struct {
    bit    prediction;
    int    thread;
    int    lane;
    bit    value;
    bit    wait_store;
    int    sq_index;
    string what;
  } expect_t;

  expect_t expects[$];

  function automatic void expect_hit(int t, int l, bit value, string what);
    expects.push_back('{prediction: 1'b0, thread: t, lane: l, value: value, wait_store: 1'b0,
                      sq_index: 0, what: what});
  endfunction

  function automatic void expect_pred(int t, int l, bit wait_store, int sq_index, string what);
    expects.push_back('{prediction: 1'b1, thread: t, lane: l, value: 1'b1,
                      wait_store: wait_store, sq_index: sq_index, what: what});
  endfunction

  function automatic void expect_no_pred(int t, int l, string what);
    expects.push_back('{prediction: 1'b1, thread: t, lane: l, value: 1'b0, wait_store: 1'b0,
                      sq_index: 0, what: what});
  endfunction

  function automatic void check_expects();
    foreach (expects[k]) begin
      expect_t  item;
      ss_pred_t pred;
      item = expects[k];
      pred = pred_o[item.thread][item.lane];
      if (!item.prediction) begin
        check(ssit_hit_o[item.thread][item.lane] == item.value, item.what);
      end else if (!item.value) begin
        check(!pred.valid, item.what);
      end else begin
        check(
            pred.valid && pred.wait_store == item.wait_store
              && (!item.wait_store || int'(pred.sq_index) == item.sq_index),
            item.what);
      end
    end
    expects.delete();
  endfunction

  // STIMULUS HELPERS
  function automatic void clear_cycle_inputs();
    dispatch_valid_i = '0;
    dispatch_op_i = '0;
    lane_alloc_i = '0;
    flush_valid_i = '0;
    flush_rob_id_i = '0;
    train_i = '0;
    config_i.predictor_clear = 1'b0;
    sq_release_i = '0;
    for (int j = 0; j < SqEntries; j++) begin
      if (sq_busy[j] && sq_release_at[j] == cycle) sq_release_i[j] = 1'b1;
    end
  endfunction

  // One lane of one thread. Returns the queue index, or -1 when no SQ entry is free.
  function automatic int dispatch(int t, int l, op_class_e op, va_t pc, bit accepted = 1'b1,
                                  int life = -1);
    int index;
    dispatch_valid_i[t][l] = 1'b1;
    dispatch_op_i[t][l] = '0;
    dispatch_op_i[t][l].op = op;
    dispatch_op_i[t][l].pc = pc;
    dispatch_op_i[t][l].rob_id = rob_next[t];
    dispatch_op_i[t][l].size = SizeDouble;
    dispatch_op_i[t][l].base = 64'($urandom);
    dispatch_op_i[t][l].imm = 12'($urandom);
    rob_next[t]++;
    index = -1;
    if (accepted && is_sq_op(op)) begin
      index = free_sq_entry();
      accepted = index >= 0;
    end else if (accepted) begin
      index = $urandom_range(LqEntries - 1);
    end
    lane_alloc_i[t][l].valid = accepted;
    lane_alloc_i[t][l].tag.sq = is_sq_op(op);
    lane_alloc_i[t][l].tag.index = QueueIdxW'(index < 0 ? $urandom : index);
    lane_alloc_i[t][l].tag.gen = 1'($urandom);
    if (accepted && is_sq_op(op)) begin
      sq_busy[index] = 1'b1;
      sq_rob[index] = dispatch_op_i[t][l].rob_id;
      sq_owner[index] = t;
      sq_release_at[index] = life < 0 ? -1 : cycle + life;
      sq_alloc_now[index] = 1'b1;
    end
    return accepted ? index : -1;
  endfunction

  function automatic int store(int t, int l, va_t pc);
    return dispatch(t, l, OpStore, pc);
  endfunction

  function automatic int load(int t, int l, va_t pc);
    return dispatch(t, l, OpLoad, pc);
  endfunction

  function automatic void train(int t, va_t load_pc, va_t store_pc);
    train_i = '{valid: 1'b1, thread: thread_t'(t), load_pc_hash: pc_hash_t'(model_hash(load_pc)),
                store_pc_hash: pc_hash_t'(model_hash(store_pc))};
  endfunction

  // Flush a thread. Killed stores leave the SQ within the drain hold, and dispatch restarts
  // at the flushed ROB ID.
  function automatic void flush(int t, rob_id_t id);
    flush_valid_i[t]  = 1'b1;
    flush_rob_id_i[t] = id;
    for (int j = 0; j < SqEntries; j++) begin
      if (sq_busy[j] && sq_owner[j] == t && model_killed(
              sq_rob[j], id
          ) && (sq_release_at[j] < 0 || sq_release_at[j] > cycle + KilledLifeMax)) begin
        sq_release_at[j] = cycle + 1 + $urandom_range(KilledLifeMax - 1);
      end
    end
    rob_next[t] = id;
  endfunction

  function automatic void release_now(int index);
    sq_release_i[index]  = 1'b1;
    sq_release_at[index] = cycle;
  endfunction

  // CYCLE
  // The model runs in the negative half of each cycle, after the stimulus of the cycle is set,
  // and the stimulus of the next cycle is set just after the clock edge.
  bit   running;
  event stepped;

  always @(negedge clk_i) begin
    if (running) begin
      check_outputs();
      check_expects();
      check_state();
      model_update();
    end
  end

  always @(posedge clk_i) begin
    #1;
    for (int j = 0; j < SqEntries; j++) begin
      if (sq_alloc_now[j]) sq_thread_i[j] = sq_owner[j][0];
      sq_alloc_now[j] = 1'b0;
      if (sq_release_i[j]) begin
        sq_busy[j] = 1'b0;
        sq_release_at[j] = -1;
      end
    end
    cycle++;
    clear_cycle_inputs();
    ->stepped;
  end

  task automatic step(int cycles = 1);
    repeat (cycles) @(stepped);
  endtask

  // Releases every held SQ entry and lets the model settle.
  task automatic release_all();
    for (int j = 0; j < SqEntries; j++) begin
      if (sq_busy[j]) release_now(j);
    end
    step(2);
  endtask

  task automatic set_mode(bit strict);
    config_i.strict = strict;
    step();
  endtask

  task automatic pulse_clear();
    config_i.predictor_clear = 1'b1;
    step();
  endtask

  // Directed PCs with distinct table indices in both modes, for k below 128
  function automatic va_t pc_of(int k);
    return 64'h0000_0000_8000_1000 + 64'(2 * k);
  endfunction

  // same index in both modes (bits 1 and 9 cancel)
  function automatic va_t alias_both(va_t pc);
    return pc ^ 64'h202;
  endfunction

  // same index in strict mode only (bit 8 is the top index bit, replaced by the thread)
  function automatic va_t alias_strict(va_t pc);
    return pc ^ 64'h100;
  endfunction

  // DIRECTED: TRAINING
  task automatic case_training();
    int  s1;
    int  s2;
    int  s3;
    va_t load1;
    va_t load2;
    va_t load3;
    va_t store1;
    va_t store2;
    va_t store3;
    load1  = pc_of(1);
    load2  = pc_of(2);
    load3  = pc_of(3);
    store1 = pc_of(11);
    store2 = pc_of(12);
    store3 = pc_of(13);

    // untrained PCs miss
    void'(store(0, 0, store1));
    step();
    void'(load(0, 0, load1));
    expect_hit(0, 0, 1'b0, "untrained load misses");
    step();
    expect_no_pred(0, 0, "no prediction after a miss");
    step();

    // new set for both PCs, visible two cycles after the request
    train(0, load1, store1);
    step();
    void'(load(0, 0, load1));
    expect_hit(0, 0, 1'b0, "training not yet written in the cycle after the request");
    step();
    s1 = store(0, 0, store1);
    step();
    void'(load(0, 0, load1));
    expect_hit(0, 0, 1'b1, "trained load hits");
    step();
    expect_pred(0, 0, 1'b1, s1, "trained load names the store of its set");
    step();

    // the load joins the store's set
    train(0, load2, store1);
    step(2);
    s1 = store(0, 0, store1);
    step();
    void'(load(0, 0, load2));
    step();
    expect_pred(0, 0, 1'b1, s1, "joined load names the store");
    step();

    // the store joins the load's set
    train(0, load1, store2);
    step(2);
    s2 = store(0, 0, store2);
    step();
    void'(load(0, 0, load1));
    step();
    expect_pred(0, 0, 1'b1, s2, "joined store is named by the load");
    step();

    // merge into the smaller set ID, with load3 and store3 as the newer set
    train(0, load3, store3);
    step(2);
    s3 = store(0, 0, store3);
    step();
    void'(load(0, 0, load3));
    step();
    expect_pred(0, 0, 1'b1, s3, "second set works on its own");
    step();
    check(u_dut.ssit_q[model_index(load3, 0, 1'b0)].set > u_dut.ssit_q[model_index(load1, 0, 1'b0
          )].set, "the newer set has the larger ID");
    train(0, load3, store1);
    step(2);
    check(u_dut.ssit_q[model_index(load3, 0, 1'b0)].set == u_dut.ssit_q[model_index(store1, 0, 1'b0
          )].set, "merged load takes the smaller ID");
    s1 = store(0, 0, store1);
    step();
    void'(load(0, 0, load3));
    step();
    expect_pred(0, 0, 1'b1, s1, "merged load names the store of the older set");
    step();

    // an aliasing PC shares the entry
    s2 = store(0, 0, alias_both(store2));
    step();
    void'(load(0, 0, alias_both(load1)));
    expect_hit(0, 0, 1'b1, "aliasing load hits the same entry");
    step();
    expect_pred(0, 0, 1'b1, s2, "aliasing load names the aliasing store");
    step();
    release_all();
  endtask

  // DIRECTED: PROGRAM ORDER WITHIN A DISPATCH GROUP
  task automatic case_group();
    int  older;
    int  group_store;
    int  late_store;
    int  first;
    int  second;
    va_t load_pc;
    va_t store_pc;
    va_t other_store_pc;
    load_pc = pc_of(21);
    store_pc = pc_of(22);
    other_store_pc = pc_of(23);
    train(0, load_pc, store_pc);
    step();
    train(0, load_pc, other_store_pc);
    step(2);

    // a store in lane 0 comes before the load in lane 1
    older = store(0, 0, store_pc);
    step(2);
    group_store = store(0, 0, store_pc);
    void'(load(0, 1, load_pc));
    expect_hit(0, 1, 1'b1, "lane 1 load hits");
    step();
    expect_pred(0, 1, 1'b1, group_store, "load names the store of lane 0, not the LFST entry");
    check(older != group_store, "two distinct stores");
    step();

    // a store in lane 1 comes after the load in lane 0
    void'(load(0, 0, load_pc));
    late_store = store(0, 1, store_pc);
    step();
    expect_pred(0, 0, 1'b1, group_store, "load in lane 0 ignores the store in lane 1");
    step();
    void'(load(0, 0, load_pc));
    step();
    expect_pred(0, 0, 1'b1, late_store, "the lane 1 store is in the LFST afterwards");
    step();

    // younger of two stores of one set stays
    first  = store(0, 0, store_pc);
    second = store(0, 1, other_store_pc);
    step();
    void'(load(0, 0, load_pc));
    step();
    expect_pred(0, 0, 1'b1, second, "the younger of two stores of a set is named");
    step();

    // the other thread's group does not count
    void'(store(1, 0, store_pc));
    void'(load(0, 0, load_pc));
    step();
    expect_pred(0, 0, 1'b1, second, "thread 1 store does not reach thread 0's load");
    step();
    release_all();
  endtask

  // DIRECTED: RELEASE AND FLUSH
  task automatic case_clearing();
    int kept;
    int index;
    rob_id_t killed_id;
    va_t load_pc;
    va_t store_pc;
    load_pc  = pc_of(31);
    store_pc = pc_of(32);
    train(1, load_pc, store_pc);
    step(2);

    // release clears the entry, and a release in the read cycle already hides it
    index = store(1, 0, store_pc);
    step();
    void'(load(1, 0, load_pc));
    step();
    release_now(index);
    expect_pred(1, 0, 1'b0, 0, "store released in the read cycle is not named");
    step();
    void'(load(1, 0, load_pc));
    step();
    expect_pred(1, 0, 1'b0, 0, "released store is gone from the LFST");
    step();

    // a flush at the store's ROB ID clears the entry, an older flush ID keeps it
    index = store(1, 0, store_pc);
    step(2);
    flush(1, rob_next[1]);
    step();
    void'(load(1, 0, load_pc));
    step();
    expect_pred(1, 0, 1'b1, index, "flush after the store keeps it");
    step();
    flush(1, sq_rob[index]);
    step();
    void'(load(1, 0, load_pc));
    step();
    expect_pred(1, 0, 1'b0, 0, "flush at the store's ROB ID clears the entry");
    step();

    // a store lane killed in its LFST write cycle leaves the older entry in place
    kept = store(1, 0, store_pc);
    step(2);
    killed_id = rob_next[1];
    void'(store(1, 0, store_pc));
    step();
    flush(1, killed_id);
    step();
    void'(load(1, 0, load_pc));
    step();
    expect_pred(1, 0, 1'b1, kept, "killed store lane is not written");
    step();
    release_all();
  endtask

  // DIRECTED: STRICT HALVES AND PER-THREAD SET IDS
  task automatic case_strict();
    int  index;
    va_t load_pc;
    va_t store_pc;
    load_pc  = pc_of(41);
    store_pc = pc_of(42);

    set_mode(1'b1);

    // thread 1 trains, then thread 0 trains the same and aliasing PCs
    train(1, load_pc, store_pc);
    step(2);
    check(u_dut.ssit_q[model_index(load_pc, 1, 1'b1)].set >= store_set_t'(HalfSets),
          "thread 1 set ID from the upper half");
    for (int k = 0; k < 4; k++) begin
      train(0, k[0] ? alias_strict(load_pc) : load_pc, k[1] ? alias_strict(store_pc) : store_pc);
      step();
      train(0, alias_both(load_pc), pc_of(50 + k));
      step();
    end
    step();
    check(u_dut.ssit_q[model_index(load_pc, 0, 1'b1)].set < store_set_t'(HalfSets),
          "thread 0 set ID from the lower half");
    index = store(1, 0, store_pc);
    step();
    void'(load(1, 0, load_pc));
    expect_hit(1, 0, 1'b1, "thread 1 still hits after thread 0 trained aliasing PCs");
    step();
    expect_pred(1, 0, 1'b1, index, "thread 1 prediction unchanged in strict mode");
    step();

    // set IDs wrap within the thread's own half, whatever the other thread allocates
    pulse_clear();
    for (int k = 0; k <= HalfSets; k++) begin
      train(1, pc_of(k), pc_of(64 + k));
      step();
      if (k % 4 == 0) begin
        train(0, pc_of(k), pc_of(100 + k));
        step();
      end
    end
    step();
    index = store(1, 0, pc_of(64));
    step();
    void'(load(1, 0, pc_of(HalfSets)));
    step();
    expect_pred(1, 0, 1'b1, index, "thread 1 wraps onto its first set after its own 32 sets");
    step();
    release_all();

    // in shared mode the same training evicts the other thread's entry
    set_mode(1'b0);
    train(1, load_pc, store_pc);
    step();
    train(0, load_pc, store_pc);
    step(2);
    void'(load(1, 0, load_pc));
    expect_hit(1, 0, 1'b0, "shared mode: thread 0 training evicts thread 1's entry");
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b1, "shared mode: thread 0 hits its own entry");
    step(2);
    release_all();
  endtask

  // DIRECTED: CLEAR, INTERVAL AND ENABLE
  task automatic case_clear_interval();
    localparam int unsigned Interval = 40;
    int  index;
    va_t load_pc;
    va_t store_pc;
    load_pc  = pc_of(61);
    store_pc = pc_of(62);

    // a clear pulse empties the table and the LFST
    train(0, load_pc, store_pc);
    step(2);
    index = store(0, 0, store_pc);
    step();
    config_i.predictor_clear = 1'b1;
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b1, "load in the clear cycle still hits");
    step();
    expect_pred(0, 0, 1'b0, 0, "LFST empty after the clear");
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b0, "table empty after the clear");
    step();

    // Interval clears every Interval cycles. With the clear pulse in cycle 0 the counter is
    // one in cycle 1, so the interval clears come at the end of cycles Interval and
    // 2 * Interval.
    config_i.predictor_clear = 1'b1;
    config_i.predictor_interval = Interval;
    step();
    train(0, load_pc, store_pc);
    step(Interval - 1);
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b1, "hit in the cycle of the interval clear");
    step();
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b0, "miss after the interval clear");
    step();
    train(0, load_pc, store_pc);
    step(Interval - 2);
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b1, "hit in the cycle of the second interval clear");
    step();
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b0, "miss after the second interval clear");
    step();

    // a mode change clears and restarts the interval
    train(0, load_pc, store_pc);
    step(10);
    set_mode(1'b1);
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b0, "mode change cleared the table");
    train(0, load_pc, store_pc);
    step(Interval - 1);
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b1, "hit in the cycle of the interval clear after the mode change");
    step();
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b0, "interval restarted with the mode");
    step();
    config_i.predictor_interval = 0;
    set_mode(1'b0);

    // predictor disabled, stores and training go on
    config_i.predictor_enable = 1'b0;
    train(0, load_pc, store_pc);
    step(2);
    index = store(0, 0, store_pc);
    void'(load(0, 1, load_pc));
    expect_hit(0, 1, 1'b0, "no hit while disabled");
    step();
    expect_no_pred(0, 1, "no prediction while disabled");
    step();
    config_i.predictor_enable = 1'b1;
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b1, "training while disabled is kept");
    step();
    expect_pred(0, 0, 1'b1, index, "store dispatched while disabled is named");
    step();

    // AMO, SC, LR and fences are not members even at a trained PC
    index = store(0, 0, store_pc);
    void'(dispatch(0, 1, OpAmo, store_pc));
    step();
    void'(dispatch(0, 0, OpSc, store_pc));
    void'(dispatch(0, 1, OpFence, store_pc));
    step();
    void'(load(0, 0, load_pc));
    step();
    expect_pred(0, 0, 1'b1, index, "atomics and fences do not enter the LFST");
    step();
    release_all();
  endtask

  // RESET WITH TRAFFIC, THEN AN ACCESS IN THE FIRST CYCLE
  // The registers reset with the block, so the configuration returns to its reset values.
  task automatic reset_in_traffic();
    va_t load_pc;
    va_t store_pc;
    int  index;
    load_pc  = pc_of(71);
    store_pc = pc_of(72);
    train(0, load_pc, store_pc);
    step(2);
    random_cycle();
    #2;
    rst_ni  = 1'b0;
    running = 1'b0;
    #1;
    check(ssit_hit_o == '0, "no hit in reset");
    for (int t = 0; t < NumThreads; t++) begin
      for (int l = 0; l < LanesPerThread; l++) check(!pred_o[t][l].valid, "no prediction in reset");
    end
    config_i = '0;
    config_i.predictor_enable = 1'b1;
    model_reset();
    env_reset();
    expects.delete();
    step(2);
    rst_ni  = 1'b1;
    running = 1'b1;

    // first cycle after reset
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b0, "table empty in the first cycle after reset");
    train(0, load_pc, store_pc);
    index = store(0, 1, store_pc);
    step();
    expect_no_pred(0, 0, "no prediction from before the reset");
    step();
    void'(load(0, 0, load_pc));
    expect_hit(0, 0, 1'b1, "training of the first cycle after reset is written");
    step();
    expect_pred(0, 0, 1'b0, 0, "store of the first cycle missed the empty table");
    step();
    index = store(0, 0, store_pc);
    step();
    void'(load(0, 0, load_pc));
    step();
    expect_pred(0, 0, 1'b1, index, "prediction after reset");
    step();
  endtask

  // RANDOM TRAFFIC
  int p_dispatch;
  int p_second;
  int p_accept;
  int p_train;
  int p_flush_permille;
  int p_clear_permille;
  int p_shared_pool;
  va_t load_pool[NumThreads][PoolSize];
  va_t store_pool[NumThreads][PoolSize];

  function automatic va_t random_pc();
    va_t pc;
    case ($urandom_range(
        3
    ))
      0: pc = {32'h0, $urandom};
      1: pc = {$urandom, $urandom};
      default: pc = 64'h0000_0000_8000_0000 + 64'($urandom_range(32'hffff));
    endcase
    return {pc[VaW-1:1], 1'b0};
  endfunction

  // Pools share some PCs between threads and hold pairs that alias in the table.
  function automatic void new_pools();
    for (int k = 0; k < PoolSize; k++) begin
      load_pool[0][k]  = random_pc();
      store_pool[0][k] = random_pc();
    end
    for (int k = 0; k < PoolSize; k++) begin
      case (k % 4)
        0: begin
          load_pool[1][k]  = load_pool[0][k];
          store_pool[1][k] = store_pool[0][k];
        end
        1: begin
          load_pool[1][k]  = alias_strict(load_pool[0][k]);
          store_pool[1][k] = alias_both(store_pool[0][k]);
        end
        default: begin
          load_pool[1][k]  = random_pc();
          store_pool[1][k] = random_pc();
        end
      endcase
    end
    load_pool[0][PoolSize-1]  = alias_both(load_pool[0][0]);
    store_pool[0][PoolSize-1] = alias_strict(store_pool[0][1]);
  endfunction

  function automatic va_t pool_pc(int t, bit store_side);
    int owner;
    owner = ($urandom_range(99) < p_shared_pool) ? $urandom_range(NumThreads - 1) : t;
    return store_side ? store_pool[owner][$urandom_range(
        PoolSize-1
    )] : load_pool[owner][$urandom_range(
        PoolSize-1
    )];
  endfunction

  function automatic op_class_e random_op();
    int pick;
    pick = $urandom_range(99);
    if (pick < 45) return OpLoad;
    if (pick < 88) return OpStore;
    case ($urandom_range(
        4
    ))
      0: return OpAmo;
      1: return OpSc;
      2: return OpLr;
      3: return OpFence;
      default: return OpFenceTso;
    endcase
  endfunction

  function automatic void random_cycle();
    for (int t = 0; t < NumThreads; t++) begin
      // a lane presented in the flush cycle of its thread is refused
      if ($urandom_range(999) < p_flush_permille) begin
        rob_id_t flush_id;
        flush_id = rob_next[t] - rob_id_t'($urandom_range(10));
        flush(t, flush_id);
        if ($urandom_range(2) == 0) begin
          void'(dispatch(t, 0, random_op(), pool_pc(t, $urandom_range(1)), 1'b0));
          rob_next[t] = flush_id;
        end
        continue;
      end
      if ($urandom_range(99) < p_dispatch) begin
        bit accepted;
        accepted = 1'b1;
        for (int l = 0; l < LanesPerThread; l++) begin
          op_class_e op;
          if (l > 0 && $urandom_range(99) >= p_second) break;
          op = random_op();
          accepted = accepted && $urandom_range(99) < p_accept;
          void'(dispatch(
              t, l, op, pool_pc(t, op != OpLoad), accepted, 2 + $urandom_range(StoreLifeMax - 2)
          ));
          accepted = lane_alloc_i[t][l].valid;
        end
      end
      if ($urandom_range(9) == 0) rob_next[t]++;
    end
    if ($urandom_range(99) < p_train) begin
      int t;
      t = $urandom_range(NumThreads - 1);
      train(t, pool_pc(t, 1'b0), pool_pc(t, 1'b1));
    end
    if ($urandom_range(999) < p_clear_permille) config_i.predictor_clear = 1'b1;
  endfunction

  function automatic void random_knobs();
    new_pools();
    p_dispatch = 40 + $urandom_range(50);
    p_second = 50;
    p_accept = 92;
    p_train = 3 + $urandom_range(12);
    p_flush_permille = 5 + $urandom_range(20);
    p_clear_permille = $urandom_range(1);
    p_shared_pool = $urandom_range(40);
  endfunction

  // Each segment draws new pools, a mode, an interval and the enable.
  task automatic run_random(int cycles);
    for (int k = 0; k < cycles; k++) begin
      if (k % SegmentCycles == 0) begin
        int segment;
        segment = k / SegmentCycles;
        random_knobs();
        config_i.strict = segment % 3 == 1;
        case ($urandom_range(
            3
        ))
          0: config_i.predictor_interval = 0;
          1: config_i.predictor_interval = 32'(1 + $urandom_range(6));
          default: config_i.predictor_interval = 32'(100 + $urandom_range(900));
        endcase
      end
      if (k % 500 == 250) config_i.predictor_enable = $urandom_range(4) != 0;
      if (k == cycles / 2) begin
        reset_in_traffic();
      end else begin
        random_cycle();
        step();
      end
    end
    config_i.predictor_enable = 1'b1;
    release_all();
  endtask

  // FINAL CHECKS
  task automatic final_checks();
    for (int k = 0; k < SeenKinds; k++) begin
      seen_e kind;
      kind = seen_e'(k);
      $display("  %-22s %0d", kind.name(), seen[k]);
      check(seen[k] >= MinSeen, $sformatf("too few cases of %s", kind.name()));
    end
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed  = 0;
    failed  = 0;
    cycle   = 0;
    running = 1'b0;
    for (int k = 0; k < SeenKinds; k++) seen[k] = 0;
    config_i = '0;
    config_i.predictor_enable = 1'b1;
    env_reset();
    model_reset();
    random_knobs();
    clear_cycle_inputs();
    rst_ni = 1'b0;
    step(3);
    rst_ni  = 1'b1;
    running = 1'b1;

    case_training();
    case_group();
    case_clearing();
    case_strict();
    case_clear_interval();
    reset_in_traffic();
    run_random(RandomCycles);
    final_checks();

    $display("seed %0d, %0d cycles", seed, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "store-set predictor testbench failed");
    $finish;
  end

endmodule
