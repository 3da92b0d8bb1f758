// Unit testbench of the store queue, checked cycle by cycle against a behavioral model.

module tb_blsu_sq;
  import blsu_pkg::*;

  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned DrainLimit = 4000;
  localparam int unsigned MaxPrints = 40;
  localparam int unsigned HeldLimit = 30;  // entries per thread in the random phase
  localparam int unsigned RobListLimit = 48;

  // CLOCK AND RESET
  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // DUT PORTS
  config_t                                             config_i;
  logic         [  NumThreads-1:0][LanesPerThread-1:0] dispatch_valid_i;
  dispatch_op_t [  NumThreads-1:0][LanesPerThread-1:0] dispatch_op_i;
  lane_alloc_t  [  NumThreads-1:0][LanesPerThread-1:0] lane_alloc_i;
  logic         [OperandPorts-1:0]                     operand_valid_i;
  operand_t     [OperandPorts-1:0]                     operand_i;
  logic         [  NumThreads-1:0]                     flush_valid_i;
  rob_id_t      [  NumThreads-1:0]                     flush_rob_id_i;
  logic         [  NumThreads-1:0][   CommitLanes-1:0] commit_valid_i;
  alloc_tag_t   [  NumThreads-1:0][   CommitLanes-1:0] commit_tag_i;
  logic         [  NumThreads-1:0]                     rob_head_valid_i;
  rob_id_t      [  NumThreads-1:0]                     rob_head_i;
  logic         [   SqEntries-1:0][     SqEntries-1:0] sq_older_i;
  sq_vec_t                                             sta_ready_o;
  sq_vec_t                                             sq_thread_o;
  sq_pick_t                                            sta_pick_i;
  sq_read_t                                            sta_read_o;
  sta_split_read_t                                     sta_split_read_o;
  sta_write_t                                          sta_write_i;
  sq_pick_t                                            sta_done_i;
  walk_mask_t   [  NumThreads-1:0]                     tlb_wake_i;
  sq_probe_t    [   LoadPipes-1:0]                     probe_i;
  sq_search_t   [   LoadPipes-1:0]                     search_i;
  sq_found_t    [   LoadPipes-1:0]                     found_o;
  csb_xfer_t    [  NumThreads-1:0]                     xfer_o;
  logic         [  NumThreads-1:0]                     xfer_ready_i;
  logic         [  NumThreads-1:0]                     csb_empty_i;
  logic         [  NumThreads-1:0]                     complete_valid_o;
  completion_t  [  NumThreads-1:0]                     complete_o;
  atomic_req_t  [  NumThreads-1:0]                     atomic_req_o;
  atomic_done_t                                        atomic_done_i;
  sq_vec_t                                             sq_valid_o;
  sq_vec_t                                             sq_addr_ready_o;
  sq_vec_t                                             sq_release_o;
  sq_vec_t                                             sq_release_next_o;
  sq_vec_t                                             sq_data_arrive_o;
  logic         [  NumThreads-1:0][      SqCountW-1:0] sq_count_o;
  events_t      [  NumThreads-1:0]                     events_o;

  blsu_sq u_dut (
      .clk_i,
      .rst_ni,
      .config_i,
      .dispatch_valid_i,
      .dispatch_op_i,
      .lane_alloc_i,
      .operand_valid_i,
      .operand_i,
      .flush_valid_i,
      .flush_rob_id_i,
      .commit_valid_i,
      .commit_tag_i,
      .rob_head_valid_i,
      .rob_head_i,
      .sq_older_i,
      .sta_ready_o,
      .sq_thread_o,
      .sta_pick_i,
      .sta_read_o,
      .sta_split_read_o,
      .sta_write_i,
      .sta_done_i,
      .tlb_wake_i,
      .probe_i,
      .search_i,
      .found_o,
      .xfer_o,
      .xfer_ready_i,
      .csb_empty_i,
      .complete_valid_o,
      .complete_o,
      .atomic_req_o,
      .atomic_done_i,
      .sq_valid_o,
      .sq_addr_ready_o,
      .sq_release_o,
      .sq_release_next_o,
      .sq_data_arrive_o,
      .sq_count_o,
      .events_o
  );

  // RESULTS
  typedef enum int {
    SeenFullForward,
    SeenPartial,
    SeenDataMissing,
    SeenCrossThreadStore,
    SeenFenceDrain,
    SeenFenceAtOnce,
    SeenFaultCompletion,
    SeenTlbMiss,
    SeenDrainRelease,
    SeenFlushRelease,
    SeenDropped,
    SeenBackpressure,
    SeenTwoCompletions,
    SeenKilledReady,
    SeenSplitFirstHalf,
    SeenSplitSecondFault,
    SeenSplitForwardSecond,
    SeenSplitXfer,
    SeenForwardJustWritten,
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

  // MODEL OF THE ENTRIES
  typedef struct {
    bit         valid;
    bit         killed;
    longint     kill_cycle;
    bit         thread;
    rob_id_t    rob;
    va_t        pc;
    op_class_e  op;
    mem_size_e  size;
    bit         base_valid;
    va_t        va;
    bit         data_valid;
    xdata_t     data;
    bit         translated;
    bit         fault;
    exc_cause_e cause;
    pa_t        pa;
    bit         searched;
    bit         completed;
    bit         committed;
    bit         in_flight;
    bit         tlb_wait;
    walk_tag_t  walk_tag;
    bit         gen;
    bit         fence_wr;
    longint     s3_cycle;
    longint     write_cycle;  // last address write
    bit         first_done;  // first half of a crossing store translated
    bit         fault_high;
    pa_t        pa_high;
    bit         first_moved;
  } entry_t;

  entry_t      m                  [ SqEntries];
  bit          allocatable        [ SqEntries];
  bit          gen_of             [ SqEntries];
  longint      seq_of             [ SqEntries];  // allocation order
  longint      next_seq;
  bit          release_now        [ SqEntries];
  bit          release_next       [ SqEntries];
  bit          open_alloc         [ SqEntries];  // allocated and not yet released
  longint      release_cycle      [ SqEntries];
  longint      complete_cycle     [ SqEntries];

  // expected registered outputs
  bit          exp_complete_now   [NumThreads];
  completion_t exp_completion_now [NumThreads];
  bit          exp_store_now      [NumThreads];
  bit          exp_complete_next  [NumThreads];
  completion_t exp_completion_next[NumThreads];
  bit          exp_store_next     [NumThreads];

  // ROB MODEL
  typedef struct {
    rob_id_t rob;
    bit      sq;
    int      index;
    bit      done;
    longint  done_cycle;
    bit      fault;
  } rob_item_t;

  rob_item_t   rob_list         [NumThreads] [$];
  rob_id_t     next_rob         [NumThreads];
  int          commit_order     [NumThreads] [$];
  int unsigned stores_committed;
  int unsigned stores_moved;

  // STORE-ADDRESS PIPE MODEL
  typedef struct {
    bit           valid;
    int           index;
    bit           thread;
    rob_id_t      rob;
    sta_outcome_e outcome;
    pa_t          pa;
    exc_cause_e   cause;
    walk_tag_t    walk_tag;
    bit           wake_seen;
  } sta_op_t;

  sta_op_t stage1;
  sta_op_t stage2;
  sta_op_t stage3;
  sta_op_t directed_sta      [         $];

  // CSB MODEL
  int      csb_count         [NumThreads];

  // KNOBS (percent)
  bit      random_mode;
  int      p_dispatch;
  int      p_operand;
  int      p_pick;
  int      p_flush_permille;
  int      p_commit;
  int      p_xfer_ready;
  int      p_csb_drain;
  int      p_search;
  int      p_tlb_wake;
  bit      head_after_commit;
  bit      drain_mode;

  // DIRECTED REQUESTS
  typedef struct {
    int        index;
    bit        thread;
    op_class_e op;
    mem_size_e size;
    va_t       va;
    bit        base_valid;
    bit        data_valid;
    xdata_t    data;
    bit [3:0]  pred;
    bit [3:0]  succ;
  } dispatch_req_t;

  typedef struct {
    int            index;
    bit            sq;
    bit            thread;
    bit            gen;
    operand_kind_e kind;
    xdata_t        value;
  } operand_req_t;

  typedef struct {
    int         pipe;
    bit         thread;
    word_addr_t word;
    byte_mask_t mask;
    sq_vec_t    older;
  } search_req_t;

  dispatch_req_t            directed_dispatch[         $];
  operand_req_t             directed_operand [         $];
  search_req_t              directed_search  [         $];
  bit                       pending_valid    [ LoadPipes];  // probed, searched next cycle
  bit                       pending_random   [ LoadPipes];  // older stores drawn at the search
  search_req_t              pending_search   [ LoadPipes];
  bit                       directed_flush   [NumThreads];
  rob_id_t                  directed_flush_id[NumThreads];
  walk_mask_t               directed_wake    [NumThreads];

  // per-cycle decisions shared by check and update
  bit                       kill_now         [ SqEntries];
  bit                       commit_now       [ SqEntries];
  bit                       data_now         [ SqEntries];
  bit                       base_now         [ SqEntries];
  xdata_t                   operand_value    [ SqEntries];
  int                       dropped          [NumThreads];
  bit                       alloc_now        [ SqEntries];
  dispatch_req_t            alloc_req        [ SqEntries];
  bit                       moved            [NumThreads];
  int                       moved_index      [NumThreads];
  int                       first_moved_now  [NumThreads];  // entry whose first half moves, or -1
  sq_found_t                last_found       [ LoadPipes];
  bit                       last_search_valid[ LoadPipes];

  // dispatch payload kept for the model
  va_t                      m_pending_base   [ SqEntries];  // base the core delivers late
  rob_id_t                  m_pending_rob    [ SqEntries];
  va_t                      m_pending_pc     [ SqEntries];
  logic          [ImmW-1:0] m_pending_imm    [ SqEntries];
  va_t                      late_base        [ SqEntries];
  longint                   alloc_seq        [ SqEntries];  // lane order of this cycle

  // ADDRESS HELPERS
  localparam pa_t LineA = 48'h0000_1234_5600;
  localparam pa_t LineB = 48'h0000_0abc_de40;

  function automatic word_addr_t word_of(pa_t pa);
    return pa[PaW-1:WordOffW];
  endfunction

  function automatic pa_t random_word_pa();
    case ($urandom_range(
        3
    ))
      0: return LineA;
      1: return LineA + 48'd8;
      2: return LineB;
      default: return LineB + 48'd56;
    endcase
  endfunction

  function automatic byte_mask_t mask_of(mem_size_e size, logic [2:0] offset);
    byte_mask_t bytes;
    bytes = 8'((16'd1 << (16'd1 << size)) - 16'd1);
    return 8'(bytes << offset);
  endfunction

  function automatic bit live(int j);
    return m[j].valid && !m[j].killed;
  endfunction

  function automatic xdata_t lane_data(xdata_t value, logic [2:0] offset);
    return value << (8 * offset);
  endfunction

  // The second half of a crossing store: its bytes and data from byte 0 of the next word
  function automatic bit crossing(int j);
    return m[j].op == OpStore && int'(m[j].va[2:0]) + (1 << int'(m[j].size)) > 8;
  endfunction

  function automatic byte_mask_t mask_high_of(mem_size_e size, logic [2:0] offset);
    byte_mask_t bytes;
    bytes = '0;
    for (int b = 8; b < int'(offset) + (1 << int'(size)); b++) bytes[b-8] = 1'b1;
    return bytes;
  endfunction

  function automatic xdata_t lane_data_high(xdata_t value, logic [2:0] offset);
    return value >> (8 * (8 - int'(offset)));
  endfunction

  // EMPTY RECORDS
  function automatic entry_t empty_entry();
    entry_t entry;
    entry.valid = 1'b0;
    entry.killed = 1'b0;
    entry.kill_cycle = 0;
    entry.thread = 1'b0;
    entry.rob = '0;
    entry.op = OpStore;
    entry.size = SizeByte;
    entry.base_valid = 1'b0;
    entry.va = '0;
    entry.data_valid = 1'b0;
    entry.data = '0;
    entry.translated = 1'b0;
    entry.fault = 1'b0;
    entry.cause = ExcNone;
    entry.pa = '0;
    entry.searched = 1'b0;
    entry.completed = 1'b0;
    entry.committed = 1'b0;
    entry.in_flight = 1'b0;
    entry.tlb_wait = 1'b0;
    entry.walk_tag = '0;
    entry.gen = 1'b0;
    entry.fence_wr = 1'b0;
    entry.s3_cycle = -1;
    entry.write_cycle = -1;
    entry.first_done = 1'b0;
    entry.fault_high = 1'b0;
    entry.pa_high = '0;
    entry.first_moved = 1'b0;
    return entry;
  endfunction

  function automatic sta_op_t empty_sta();
    return
    '{
        valid: 1'b0,
        index: 0,
        thread: 1'b0,
        rob: '0,
        outcome: StaTranslated,
        pa: '0,
        cause: ExcNone,
        walk_tag: '0,
        wake_seen: 1'b0
    }
    ;
  endfunction

  function automatic operand_req_t no_operand();
    return '{index: -1, sq: 1'b0, thread: 1'b0, gen: 1'b0, kind: OperandBase, value: '0};
  endfunction

  // RESET AND INPUT DEFAULTS
  task automatic clear_inputs();
    config_i         = '0;
    dispatch_valid_i = '0;
    dispatch_op_i    = '0;
    lane_alloc_i     = '0;
    operand_valid_i  = '0;
    operand_i        = '0;
    flush_valid_i    = '0;
    flush_rob_id_i   = '0;
    commit_valid_i   = '0;
    commit_tag_i     = '0;
    rob_head_valid_i = '0;
    rob_head_i       = '0;
    sta_pick_i       = '0;
    sta_write_i      = '0;
    sta_done_i       = '0;
    tlb_wake_i       = '0;
    probe_i          = '0;
    search_i         = '0;
    xfer_ready_i     = '0;
    csb_empty_i      = '0;
    atomic_done_i    = '0;
  endtask

  task automatic reset_model();
    for (int pipe = 0; pipe < LoadPipes; pipe++) pending_valid[pipe] = 1'b0;
    for (int j = 0; j < SqEntries; j++) begin
      m[j]              = empty_entry();
      allocatable[j]    = 1'b1;
      gen_of[j]         = 1'b0;
      seq_of[j]         = longint'(j);
      release_now[j]    = 1'b0;
      release_next[j]   = 1'b0;
      open_alloc[j]     = 1'b0;
      release_cycle[j]  = -1;
      complete_cycle[j] = -1;
    end
    next_seq = longint'(SqEntries);
    for (int k = 0; k < SeenKinds; k++) seen[k] = 0;
    for (int t = 0; t < NumThreads; t++) begin
      exp_complete_now[t]    = 1'b0;
      exp_complete_next[t]   = 1'b0;
      exp_store_now[t]       = 1'b0;
      exp_store_next[t]      = 1'b0;
      exp_completion_now[t]  = '0;
      exp_completion_next[t] = '0;
      rob_list[t].delete();
      commit_order[t].delete();
      next_rob[t] = rob_id_t'(t * 40);
      csb_count[t] = 0;
      directed_flush[t] = 1'b0;
      directed_wake[t] = '0;
    end
    stage1 = empty_sta();
    stage2 = empty_sta();
    stage3 = empty_sta();
  endtask

  // ENVIRONMENT: ROB, COMMIT AND FLUSH
  function automatic bit rob_pop_ok(int t);
    rob_item_t item;
    if (rob_list[t].size() == 0) return 1'b0;
    item = rob_list[t][0];
    return item.done && item.done_cycle < cycle && !item.fault;
  endfunction

  task automatic drive_rob();
    for (int t = 0; t < NumThreads; t++) begin
      int lanes;
      rob_id_t flush_id;
      bit do_flush;

      // other ops of the ROB finish at random
      foreach (rob_list[t][k]) begin
        if (!rob_list[t][k].sq && !rob_list[t][k].done && $urandom_range(1) == 0) begin
          rob_list[t][k].done = 1'b1;
          rob_list[t][k].done_cycle = cycle;
        end
      end

      // head before this cycle's commits
      if (!head_after_commit && rob_list[t].size() != 0) begin
        rob_head_valid_i[t] = 1'b1;
        rob_head_i[t] = rob_list[t][0].rob;
      end

      // commits in order, at most two per thread
      lanes = 0;
      if ($urandom_range(99) < p_commit) begin
        while (lanes < CommitLanes && rob_pop_ok(
            t
        )) begin
          rob_item_t item;
          item = rob_list[t].pop_front();
          if (item.sq) begin
            commit_valid_i[t][lanes] = 1'b1;
            commit_tag_i[t][lanes] = '{
                sq: 1'b1,
                index: QueueIdxW'(item.index),
                gen: gen_of[item.index]
            };
            commit_now[item.index] = 1'b1;
            lanes++;
            if (m[item.index].op == OpStore) begin
              commit_order[t].push_back(item.index);
              stores_committed++;
            end
          end else if ($urandom_range(1) == 0) begin
            // a load of the same ROB, which the SQ must ignore
            commit_valid_i[t][lanes] = 1'b1;
            commit_tag_i[t][lanes] = '{
                sq: 1'b0,
                index: QueueIdxW'($urandom_range(63)),
                gen: 1'($urandom)
            };
            lanes++;
          end
        end
      end

      if (head_after_commit && rob_list[t].size() != 0) begin
        rob_head_valid_i[t] = 1'b1;
        rob_head_i[t] = rob_list[t][0].rob;
      end

      // exception at the head, directed flush or random flush
      do_flush = 1'b0;
      flush_id = '0;
      if (rob_list[t].size() != 0 && rob_list[t][0].done && rob_list[t][0].fault &&
          rob_list[t][0].done_cycle < cycle) begin
        do_flush = 1'b1;
        flush_id = rob_list[t][0].rob;
      end else if (directed_flush[t]) begin
        do_flush = 1'b1;
        flush_id = directed_flush_id[t];
      end else if (random_mode && !drain_mode && $urandom_range(999) < p_flush_permille) begin
        do_flush = 1'b1;
        if (rob_list[t].size() != 0 && $urandom_range(9) < 8) begin
          flush_id = rob_list[t][$urandom_range(rob_list[t].size()-1)].rob;
        end else begin
          flush_id = next_rob[t];
        end
      end
      directed_flush[t] = 1'b0;

      if (do_flush) begin
        int keep;
        flush_valid_i[t] = 1'b1;
        flush_rob_id_i[t] = flush_id;
        keep = 0;
        while (keep < rob_list[t].size() && !rob_killed(rob_list[t][keep].rob, flush_id)) keep++;
        if (keep < rob_list[t].size()) next_rob[t] = flush_id;
        while (rob_list[t].size() > keep) void'(rob_list[t].pop_back());
      end
    end

    for (int j = 0; j < SqEntries; j++) begin
      kill_now[j] = live(j) && !m[j].committed && flush_valid_i[m[j].thread] &&
          rob_killed(m[j].rob, flush_rob_id_i[m[j].thread]);
    end
  endtask

  // ENVIRONMENT: DISPATCH
  function automatic int held(int t);
    int count;
    count = 0;
    for (int j = 0; j < SqEntries; j++) begin
      if ((m[j].valid || !allocatable[j]) && m[j].thread == 1'(t)) count++;
    end
    return count;
  endfunction

  function automatic int pick_free();
    int candidates[$];
    for (int j = 0; j < SqEntries; j++) begin
      if (allocatable[j] && !alloc_now[j]) candidates.push_back(j);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic dispatch_req_t random_op(int index, int t);
    dispatch_req_t       request;
    int                  kind;
    logic          [2:0] offset;
    request.index = index;
    request.thread = 1'(t);
    kind = $urandom_range(99);
    request.pred = '0;
    request.succ = '0;
    if (kind < 85) begin
      request.op = OpStore;
    end else if (kind < 91) begin
      request.op   = OpFence;
      request.pred = 4'b0011;
      request.succ = 4'b0011;
    end else if (kind < 94) begin
      request.op   = OpFenceTso;
      request.pred = 4'b0011;
      request.succ = 4'b0011;
    end else begin
      request.op   = OpFence;
      request.pred = 4'($urandom);
      request.succ = 4'($urandom);
    end
    request.size = mem_size_e'($urandom_range(3));
    offset = 3'($urandom);
    if ($urandom_range(99) < 85) offset = offset & ~3'((1 << request.size) - 1);
    request.va = {$urandom, $urandom};
    request.va[2:0] = offset;
    request.base_valid = $urandom_range(99) < 60;
    request.data_valid = $urandom_range(99) < 50;
    request.data = {$urandom, $urandom};
    return request;
  endfunction

  task automatic issue_dispatch(int t, int lane, dispatch_req_t request);
    logic [ImmW-1:0] imm;
    va_t             base;
    int              phantoms;
    int              j;
    j = request.index;

    // other ops of the thread take ROB IDs in between
    phantoms = random_mode ? $urandom_range(2) : 0;
    for (int k = 0; k < phantoms; k++) begin
      rob_list[t].push_back('{rob: next_rob[t], sq: 1'b0, index: -1, done: 1'b0, done_cycle: 0,
                            fault: 1'b0});
      next_rob[t]++;
    end

    imm = ImmW'($urandom_range(40) - 20);
    base = request.va - {{(VaW - ImmW) {imm[ImmW-1]}}, imm};
    gen_of[j] = !gen_of[j];

    dispatch_valid_i[t][lane] = 1'b1;
    dispatch_op_i[t][lane] = '0;
    dispatch_op_i[t][lane].rob_id = next_rob[t];
    dispatch_op_i[t][lane].op = request.op;
    dispatch_op_i[t][lane].fence_pred = request.pred;
    dispatch_op_i[t][lane].fence_succ = request.succ;
    dispatch_op_i[t][lane].size = request.size;
    dispatch_op_i[t][lane].pc = {$urandom, $urandom};
    dispatch_op_i[t][lane].imm = imm;
    dispatch_op_i[t][lane].base_valid = request.base_valid;
    dispatch_op_i[t][lane].base = request.base_valid ? base : {$urandom, $urandom};
    dispatch_op_i[t][lane].data_valid = request.data_valid;
    dispatch_op_i[t][lane].data = request.data;
    lane_alloc_i[t][lane].valid = 1'b1;
    lane_alloc_i[t][lane].tag = '{sq: 1'b1, index: QueueIdxW'(j), gen: gen_of[j]};

    check(allocatable[j] && !alloc_now[j], $sformatf("entry %0d allocated while held", j));
    alloc_now[j] = 1'b1;
    alloc_req[j] = request;
    alloc_req[j].thread = 1'(t);
    alloc_seq[j] = next_seq++;
    m_pending_base[j] = base;
    m_pending_rob[j] = next_rob[t];
    m_pending_pc[j] = dispatch_op_i[t][lane].pc;
    m_pending_imm[j] = imm;

    rob_list[t].push_back('{rob: next_rob[t], sq: 1'b1, index: j, done: 1'b0, done_cycle: 0,
                          fault: 1'b0});
    next_rob[t]++;
  endtask

  task automatic drive_dispatch();
    for (int t = 0; t < NumThreads; t++) begin
      int lane;
      lane = 0;
      if (flush_valid_i[t]) continue;
      if (random_mode) begin
        // Other ops of an empty ROB window commit without the LSU, so a committed store can fall
        // more than half the ROB ID space behind.
        if (rob_list[t].size() == 0 && $urandom_range(99) < 10) begin
          next_rob[t] += rob_id_t'($urandom_range(120));
        end
        if (drain_mode || $urandom_range(99) >= p_dispatch) continue;
        for (int k = 0; k < 1 + $urandom_range(1); k++) begin
          int j;
          if (held(t) >= HeldLimit || rob_list[t].size() >= RobListLimit) break;
          j = pick_free();
          if (j < 0) break;
          issue_dispatch(t, lane, random_op(j, t));
          lane++;
        end
      end else begin
        for (int k = 0; k < directed_dispatch.size(); k++) begin
          if (directed_dispatch[k].thread == 1'(t) && lane < LanesPerThread) begin
            issue_dispatch(t, lane, directed_dispatch[k]);
            directed_dispatch.delete(k);
            k--;
            lane++;
          end
        end
      end
    end
  endtask

  // ENVIRONMENT: LATE OPERANDS
  function automatic bit operand_accepted(operand_req_t request);
    int j;
    j = request.index;
    if (!request.sq) return 1'b0;
    if (!live(j) || kill_now[j]) return 1'b0;
    if (m[j].gen != request.gen || m[j].thread != request.thread) return 1'b0;
    return request.kind == OperandBase ? !m[j].base_valid : !m[j].data_valid;
  endfunction

  task automatic send_operand(int port, operand_req_t request);
    operand_valid_i[port] = 1'b1;
    operand_i[port].tag = '{sq: request.sq, index: QueueIdxW'(request.index), gen: request.gen};
    operand_i[port].thread = request.thread;
    operand_i[port].kind = request.kind;
    operand_i[port].value = request.value;
    if (operand_accepted(request)) begin
      if (request.kind == OperandBase) begin
        base_now[request.index]  = 1'b1;
        late_base[request.index] = request.value;
      end else begin
        data_now[request.index] = 1'b1;
        operand_value[request.index] = request.value;
      end
    end else if (request.sq) begin
      dropped[request.thread]++;
      seen[SeenDropped]++;
    end
  endtask

  function automatic operand_req_t random_operand(int other_index);
    operand_req_t request;
    int           pool    [$];
    int           kind;
    request = '{index: 0, sq: 1'b1, thread: 1'b0, gen: 1'b0, kind: OperandBase, value: '0};
    kind = drain_mode ? 0 : $urandom_range(99);

    if (kind < 72) begin
      // missing operand of a live entry
      for (int j = 0; j < SqEntries; j++) begin
        if (live(j) && j != other_index && (!m[j].base_valid || !m[j].data_valid))
          pool.push_back(j);
      end
      if (pool.size() == 0) return no_operand();
      request.index = pool[$urandom_range(pool.size()-1)];
      request.thread = m[request.index].thread;
      request.gen = m[request.index].gen;
      if (!m[request.index].base_valid && (m[request.index].data_valid || $urandom_range(
              1
          ) == 1)) begin
        request.kind  = OperandBase;
        request.value = m_pending_base[request.index];
      end else begin
        request.kind  = OperandData;
        request.value = {$urandom, $urandom};
      end
    end else if (kind < 84) begin
      // stale operand for an entry in its drain hold
      for (int j = 0; j < SqEntries; j++) begin
        if (m[j].valid && m[j].killed && j != other_index) pool.push_back(j);
      end
      if (pool.size() == 0) return no_operand();
      request.index = pool[$urandom_range(pool.size()-1)];
      request.thread = m[request.index].thread;
      request.gen = m[request.index].gen;
      request.kind = m[request.index].base_valid ? OperandData : OperandBase;
      request.value = {$urandom, $urandom};
    end else if (kind < 92) begin
      // duplicate, wrong thread or wrong generation for a live entry
      for (int j = 0; j < SqEntries; j++) begin
        if (live(j) && j != other_index) pool.push_back(j);
      end
      if (pool.size() == 0) return no_operand();
      request.index = pool[$urandom_range(pool.size()-1)];
      request.thread = m[request.index].thread;
      request.gen = m[request.index].gen;
      request.kind = operand_kind_e'($urandom_range(1));
      request.value = {$urandom, $urandom};
      case ($urandom_range(
          2
      ))
        0: request.thread = !request.thread;
        1: request.gen = !request.gen;
        default: ;
      endcase
    end else begin
      // a base for the load queue
      request.sq = 1'b0;
      request.index = $urandom_range(63);
      request.thread = 1'($urandom);
      request.gen = 1'($urandom);
      request.kind = OperandBase;
      request.value = {$urandom, $urandom};
    end
    return request;
  endfunction

  task automatic drive_operands();
    int taken;
    taken = -1;
    if (random_mode) begin
      for (int port = 0; port < OperandPorts; port++) begin
        operand_req_t request;
        if ($urandom_range(99) >= p_operand) continue;
        request = random_operand(taken);
        if (request.index < 0) continue;
        if (request.sq) taken = request.index;
        send_operand(port, request);
      end
    end else begin
      for (int port = 0; port < OperandPorts && directed_operand.size() != 0; port++) begin
        send_operand(port, directed_operand.pop_front());
      end
    end
  endtask

  // ENVIRONMENT: STORE-ADDRESS PIPE
  function automatic bit sta_ready_model(int j);
    return live(j) && m[j].op == OpStore && m[j].base_valid && !m[j].translated &&
        !m[j].in_flight && !m[j].tlb_wait;
  endfunction

  function automatic bit sta_killed(sta_op_t op);
    return op.valid && flush_valid_i[op.thread] && rob_killed(op.rob, flush_rob_id_i[op.thread]);
  endfunction

  sta_op_t stage0;

  task automatic drive_sta();
    // S3
    if (stage3.valid && !sta_killed(stage3)) begin
      sta_done_i = '{valid: 1'b1, index: sq_idx_t'(stage3.index)};
    end

    // S2
    if (stage2.valid && !sta_killed(stage2)) begin
      sta_write_i.valid = 1'b1;
      sta_write_i.index = sq_idx_t'(stage2.index);
      sta_write_i.outcome = stage2.outcome;
      sta_write_i.pa = stage2.pa;
      sta_write_i.cause = stage2.cause;
      sta_write_i.walk_tag = stage2.walk_tag;
      sta_write_i.wake_seen = stage2.wake_seen;
    end

    // S0
    stage0 = empty_sta();
    if (random_mode) begin
      int pool[$];
      for (int j = 0; j < SqEntries; j++) if (sta_ready_model(j)) pool.push_back(j);
      if (pool.size() != 0 && $urandom_range(99) < p_pick) begin
        int roll;
        stage0.valid = 1'b1;
        stage0.index = pool[$urandom_range(pool.size()-1)];
        roll = $urandom_range(99);
        if (roll < 72 || drain_mode && roll < 90) begin
          stage0.outcome = StaTranslated;
          stage0.pa = random_word_pa();
        end else if (roll < 84) begin
          stage0.outcome   = StaTlbMiss;
          stage0.walk_tag  = walk_tag_t'($urandom);
          stage0.wake_seen = $urandom_range(3) == 0;
        end else begin
          stage0.outcome = StaFault;
          stage0.cause   = $urandom_range(1) == 1 ? ExcStorePage : ExcStoreAccess;
        end
      end
    end else begin
      // a request for a flushed store is dropped
      while (directed_sta.size() != 0 && !live(
          directed_sta[0].index
      )) begin
        void'(directed_sta.pop_front());
      end
    end
    if (!random_mode && directed_sta.size() != 0 && sta_ready_model(directed_sta[0].index)) begin
      stage0 = directed_sta.pop_front();
      stage0.valid = 1'b1;
    end

    if (stage0.valid) begin
      int j;
      j = stage0.index;
      stage0.thread = m[j].thread;
      stage0.rob = m[j].rob;
      stage0.pa[2:0] = m[j].va[2:0];
      // a crossing store takes a first pass for its own word and a second for the next one
      if (crossing(j)) begin
        if (!m[j].first_done) begin
          if (stage0.outcome == StaTranslated) stage0.outcome = StaFirstHalf;
        end else begin
          if (random_mode && ($urandom_range(99) < 70 || word_of(stage0.pa) == word_of(m[j].pa))) begin
            stage0.pa = m[j].pa + 48'd8;
          end
          stage0.pa[2:0] = '0;
        end
      end
      sta_pick_i = '{valid: 1'b1, index: sq_idx_t'(j)};
    end
  endtask

  task automatic advance_sta();
    if (stage2.valid && !sta_killed(stage2) && !(stage2.outcome inside {StaTlbMiss, StaFirstHalf})) begin
      stage3 = stage2;
    end else begin
      stage3 = empty_sta();
    end
    stage2 = sta_killed(stage1) ? empty_sta() : stage1;
    stage1 = sta_killed(stage0) ? empty_sta() : stage0;
  endtask

  // ENVIRONMENT: SEARCHES
  // The SQ compares the address one cycle ahead of the search, so each search is probed in
  // the cycle before with its word and mask.
  task automatic drive_searches();
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (!pending_valid[pipe]) continue;
      search_i[pipe].valid = 1'b1;
      search_i[pipe].thread = pending_search[pipe].thread;
      search_i[pipe].word = pending_search[pipe].word;
      search_i[pipe].mask = pending_search[pipe].mask;
      search_i[pipe].older_stores = pending_search[pipe].older;
      if (pending_random[pipe]) begin
        int order[$];
        int cut;
        for (int j = 0; j < SqEntries; j++) begin
          if (live(j) && m[j].thread == pending_search[pipe].thread) order.push_back(j);
        end
        order.sort() with (seq_of[item]);
        cut = $urandom_range(order.size());
        search_i[pipe].older_stores = '0;
        for (int k = 0; k < cut; k++) search_i[pipe].older_stores[order[k]] = 1'b1;
      end
      pending_valid[pipe] = 1'b0;
    end

    if (random_mode) begin
      for (int pipe = 0; pipe < LoadPipes; pipe++) begin
        int              order  [$];
        bit              t;
        mem_size_e       size;
        logic      [2:0] offset;
        pa_t             pa;
        if ($urandom_range(99) >= p_search) continue;
        t = 1'($urandom);
        for (int j = 0; j < SqEntries; j++) if (live(j) && m[j].thread == t) order.push_back(j);
        pa = random_word_pa();
        if (order.size() != 0 && $urandom_range(99) < 70) begin
          int source;
          source = order[$urandom_range(order.size() - 1)];
          if (m[source].translated && !m[source].fault) pa = m[source].pa;
        end
        size = mem_size_e'($urandom_range(3));
        offset = 3'($urandom) & ~3'((1 << size) - 1);
        pending_valid[pipe] = 1'b1;
        pending_random[pipe] = 1'b1;
        pending_search[pipe] = '{pipe: pipe, thread: t, word: word_of(pa),
                                 mask: mask_of(size, offset), older: '0};
      end
    end else begin
      while (directed_search.size() != 0) begin
        search_req_t request;
        request = directed_search.pop_front();
        pending_valid[request.pipe] = 1'b1;
        pending_random[request.pipe] = 1'b0;
        pending_search[request.pipe] = request;
      end
    end

    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      if (pending_valid[pipe]) begin
        probe_i[pipe].word = pending_search[pipe].word;
        probe_i[pipe].mask = pending_search[pipe].mask;
      end
    end
  endtask

  // AGE MATRIX FROM ALLOCATION ORDER
  task automatic drive_older();
    for (int i = 0; i < SqEntries; i++) begin
      for (int j = 0; j < SqEntries; j++) begin
        sq_older_i[i][j] = i != j && seq_of[i] < seq_of[j];
      end
    end
  endtask

  // ONE CYCLE OF INPUTS
  task automatic build_inputs();
    for (int j = 0; j < SqEntries; j++) begin
      kill_now[j]   = 1'b0;
      commit_now[j] = 1'b0;
      data_now[j]   = 1'b0;
      base_now[j]   = 1'b0;
      alloc_now[j]  = 1'b0;
    end
    for (int t = 0; t < NumThreads; t++) begin
      dropped[t] = 0;
      moved[t]   = 1'b0;
      first_moved_now[t] = -1;
    end

    drive_older();

    for (int t = 0; t < NumThreads; t++) begin
      if (random_mode) begin
        if ($urandom_range(99) < p_tlb_wake) tlb_wake_i[t] = walk_mask_t'($urandom);
      end else begin
        tlb_wake_i[t] = directed_wake[t];
        directed_wake[t] = '0;
      end
    end

    drive_rob();
    drive_dispatch();
    drive_operands();
    drive_sta();
    drive_searches();

    for (int t = 0; t < NumThreads; t++) begin
      xfer_ready_i[t] = $urandom_range(99) < p_xfer_ready;
      csb_empty_i[t]  = csb_count[t] == 0;
    end
  endtask

  // OUTPUT CHECKS
  function automatic sq_found_t expected_found(int pipe);
    sq_found_t expected;
    int        source;
    expected = '0;
    source   = -1;
    for (int j = 0; j < SqEntries; j++) begin
      bit first;
      bit second;
      first = word_of(m[j].pa) == search_i[pipe].word
          && (mask_of(m[j].size, m[j].pa[2:0]) & search_i[pipe].mask) != 0;
      second = crossing(j) && word_of(m[j].pa_high) == search_i[pipe].word
          && (mask_high_of(m[j].size, m[j].va[2:0]) & search_i[pipe].mask) != 0;
      if (live(j) && search_i[pipe].older_stores[j] && m[j].thread == search_i[pipe].thread &&
          m[j].translated && !m[j].fault && (first || second)) begin
        if (source < 0 || seq_of[j] > seq_of[source]) source = j;
      end
    end
    if (source >= 0) begin
      byte_mask_t store_mask;
      bit         on_second;
      on_second = crossing(source) && word_of(m[source].pa_high) == search_i[pipe].word;
      store_mask = on_second ? mask_high_of(m[source].size, m[source].va[2:0])
          : mask_of(m[source].size, m[source].pa[2:0]);
      expected.hit = 1'b1;
      expected.covers = (store_mask & search_i[pipe].mask) == search_i[pipe].mask;
      expected.data_valid = m[source].data_valid;
      expected.index = sq_idx_t'(source);
      expected.data = on_second ? lane_data_high(m[source].data, m[source].pa[2:0])
          : lane_data(m[source].data, m[source].pa[2:0]);
      if (on_second) seen[SeenSplitForwardSecond]++;
      // the store's address was written in the probe cycle
      if (m[source].write_cycle == cycle - 1) seen[SeenForwardJustWritten]++;
    end
    return expected;
  endfunction

  task automatic check_outputs();
    // entry vectors
    for (int j = 0; j < SqEntries; j++) begin
      check(sta_ready_o[j] == sta_ready_model(j), $sformatf("sta_ready[%0d]", j));
      check(sq_valid_o[j] == live(j), $sformatf("sq_valid[%0d]", j));
      if (m[j].valid) check(sq_thread_o[j] == m[j].thread, $sformatf("sq_thread[%0d]", j));
      if (live(j)) begin
        check(sq_addr_ready_o[j] == (m[j].translated || m[j].op != OpStore), $sformatf(
              "sq_addr_ready[%0d]", j));
      end
      check(sq_data_arrive_o[j] == data_now[j], $sformatf("sq_data_arrive[%0d]", j));
      check(sq_release_o[j] == release_now[j], $sformatf(
            "sq_release[%0d] expected %0d", j, release_now[j]));
      if (sq_release_o[j]) begin
        check(open_alloc[j], $sformatf("entry %0d released twice", j));
        open_alloc[j] = 1'b0;
        release_cycle[j] = cycle;
      end
    end

    // store-address read
    if (sta_pick_i.valid) begin
      int j;
      j = int'(sta_pick_i.index);
      check(
          sta_read_o.thread == m[j].thread && sta_read_o.rob_id == m[j].rob &&
            sta_read_o.op == m[j].op && sta_read_o.va == m[j].va && sta_read_o.size == m[j].size
            && sta_read_o.pc_hash == fold_pc(m[j].pc),
          $sformatf("sta_read of entry %0d", j));
      check(sta_split_read_o.second == m[j].first_done && (!m[j].first_done
            || sta_split_read_o.first_word == word_of(m[j].pa)), $sformatf(
            "split read of entry %0d", j));
    end

    // forwarding searches
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      last_search_valid[pipe] = search_i[pipe].valid;
      last_found[pipe] = found_o[pipe];
      if (search_i[pipe].valid) begin
        sq_found_t expected;
        expected = expected_found(pipe);
        if (expected.hit && expected.covers && expected.data_valid) seen[SeenFullForward]++;
        if (expected.hit && !expected.covers) seen[SeenPartial]++;
        if (expected.hit && expected.covers && !expected.data_valid) seen[SeenDataMissing]++;
        for (int j = 0; j < SqEntries; j++) begin
          if (live(
                  j
              ) && m[j].translated && !m[j].fault && m[j].thread != search_i[pipe].thread &&
                  word_of(
                  m[j].pa
              ) == search_i[pipe].word) begin
            seen[SeenCrossThreadStore]++;
            break;
          end
        end
        check(found_o[pipe].hit == expected.hit, $sformatf(
              "search %0d hit %0d expected %0d", pipe, found_o[pipe].hit, expected.hit));
        if (expected.hit && found_o[pipe].hit) begin
          check(found_o[pipe].index == expected.index, $sformatf(
                "search %0d source %0d expected %0d", pipe, found_o[pipe].index, expected.index));
          check(found_o[pipe].covers == expected.covers, $sformatf("search %0d covers", pipe));
          check(found_o[pipe].data_valid == expected.data_valid, $sformatf(
                "search %0d data_valid", pipe));
          check(!found_o[pipe].atomic, $sformatf("search %0d atomic", pipe));
          check(found_o[pipe].data_arrive == data_now[expected.index], $sformatf(
                "search %0d source data arriving", pipe));
          check(found_o[pipe].freed == release_now[expected.index], $sformatf(
                "search %0d source freed", pipe));
          check(found_o[pipe].rob_id == m[expected.index].rob, $sformatf(
                "search %0d source ROB ID %0d expected %0d",
                pipe,
                found_o[pipe].rob_id,
                m[expected.index].rob
                ));
          check(found_o[pipe].committed == m[expected.index].committed, $sformatf(
                "search %0d source committed %0d expected %0d",
                pipe,
                found_o[pipe].committed,
                m[expected.index].committed
                ));
          if (expected.data_valid) begin
            check(found_o[pipe].data == expected.data, $sformatf("search %0d data", pipe));
          end
        end
      end
    end

    // transfer
    for (int t = 0; t < NumThreads; t++) begin
      int oldest;
      oldest = -1;
      for (int j = 0; j < SqEntries; j++) begin
        if (m[j].valid && m[j].committed && m[j].thread == 1'(t) &&
            (oldest < 0 || seq_of[j] < seq_of[oldest])) begin
          oldest = j;
        end
      end
      check(xfer_o[t].valid == (oldest >= 0), $sformatf("xfer[%0d] valid", t));
      if (oldest >= 0 && xfer_o[t].valid) begin
        check(xfer_o[t].first_half == (crossing(oldest) && !m[oldest].first_moved), $sformatf(
              "xfer[%0d] first-half flag of entry %0d", t, oldest));
      end
      if (oldest >= 0 && xfer_o[t].valid && crossing(oldest) && m[oldest].first_moved) begin
        check(xfer_o[t].line == m[oldest].pa_high[PaW-1:LineOffW] && xfer_o[t].word == word_of(
              m[oldest].pa_high) && xfer_o[t].mask == mask_high_of(
              m[oldest].size, m[oldest].va[2:0]) && xfer_o[t].data == lane_data_high(
              m[oldest].data, m[oldest].pa[2:0]), $sformatf(
              "xfer[%0d] second half of entry %0d", t, oldest));
        if (xfer_ready_i[t]) seen[SeenSplitXfer]++;
      end else if (oldest >= 0 && xfer_o[t].valid) begin
        check(xfer_o[t].line == m[oldest].pa[PaW-1:LineOffW] && xfer_o[t].word == word_of(
              m[oldest].pa) && xfer_o[t].mask == mask_of(m[oldest].size, m[oldest].pa[2:0]
              ) && xfer_o[t].data == lane_data(m[oldest].data, m[oldest].pa[2:0]), $sformatf(
              "xfer[%0d] payload of entry %0d", t, oldest));
      end
      // the first half of a crossing store moves alone and the entry stays
      if (oldest >= 0 && xfer_o[t].valid && crossing(oldest) && !m[oldest].first_moved) begin
        if (xfer_ready_i[t]) first_moved_now[t] = oldest;
      end else if (oldest >= 0 && xfer_o[t].valid) begin
        if (!xfer_ready_i[t]) seen[SeenBackpressure]++;
        if (xfer_ready_i[t]) begin
          moved[t] = 1'b1;
          moved_index[t] = oldest;
          check(commit_order[t].size() != 0 && commit_order[t][0] == oldest, $sformatf(
                "xfer[%0d] out of commit order", t));
          if (commit_order[t].size() != 0) void'(commit_order[t].pop_front());
          stores_moved++;
        end
      end
    end

    // completion
    for (int t = 0; t < NumThreads; t++) begin
      check(complete_valid_o[t] == exp_complete_now[t], $sformatf(
            "complete_valid[%0d] %0d expected %0d", t, complete_valid_o[t], exp_complete_now[t]));
      if (complete_valid_o[t] && exp_complete_now[t]) begin
        check(complete_o[t] == exp_completion_now[t], $sformatf(
              "completion[%0d] rob %0d index %0d cause %0d, expected rob %0d index %0d",
              t,
              complete_o[t].rob_id,
              complete_o[t].sq_index,
              complete_o[t].cause,
              exp_completion_now[t].rob_id,
              exp_completion_now[t].sq_index
              ));
      end
      if (complete_valid_o[t]) begin
        int j;
        j = int'(complete_o[t].sq_index);
        complete_cycle[j] = cycle;
        if (complete_o[t].cause != ExcNone) seen[SeenFaultCompletion]++;
        if (m[j].op != OpStore) seen[m[j].fence_wr?SeenFenceDrain : SeenFenceAtOnce]++;
        if (t == 1 && complete_valid_o[0]) seen[SeenTwoCompletions]++;
        if (m[j].op == OpStore) begin
          check(m[j].s3_cycle >= 0 && cycle > m[j].s3_cycle, $sformatf(
                "store %0d completed before the cycle after S3", j));
        end
        foreach (rob_list[t][k]) begin
          if (rob_list[t][k].sq && rob_list[t][k].index == j &&
              rob_list[t][k].rob == complete_o[t].rob_id) begin
            rob_list[t][k].done = 1'b1;
            rob_list[t][k].done_cycle = cycle;
            rob_list[t][k].fault = complete_o[t].cause != ExcNone;
          end
        end
      end
    end

    // counts and events
    for (int t = 0; t < NumThreads; t++) begin
      int count;
      events_t expected;
      count = 0;
      for (int j = 0; j < SqEntries; j++) begin
        if ((m[j].valid || release_now[j]) && m[j].thread == 1'(t)) count++;
      end
      check(int'(sq_count_o[t]) == count, $sformatf(
            "sq_count[%0d] %0d expected %0d", t, sq_count_o[t], count));
      expected = '0;
      expected.stores = exp_store_now[t];
      expected.dropped_operand = 2'(dropped[t]);
      check(events_o[t] == expected, $sformatf("events[%0d]", t));
    end
    // stores and fences only, so no atomic asks to start
    check(!atomic_req_o[0].valid && !atomic_req_o[1].valid, "atomic request");
  endtask

  // MODEL UPDATE
  function automatic bit complete_candidate(int j, bit done_now);
    bit t;
    if (!live(j) || m[j].completed) return 1'b0;
    t = m[j].thread;
    if (m[j].op == OpStore) begin
      return m[j].translated && (m[j].searched || done_now) &&
          (m[j].fault || m[j].data_valid || data_now[j]);
    end
    if (!(rob_head_valid_i[t] && rob_head_i[t] == m[j].rob)) return 1'b0;
    if (m[j].fence_wr) begin
      if (!csb_empty_i[t]) return 1'b0;
      for (int k = 0; k < SqEntries; k++) begin
        if (k != j && live(k) && m[k].thread == t && seq_of[k] < seq_of[j]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // An op killed in the cycle it would be picked is never presented
  function automatic bit complete_ready(int j, bit done_now);
    return !kill_now[j] && complete_candidate(j, done_now);
  endfunction

  // The next-cycle release vector feeds the allocator's own copy
  task automatic check_release_next();
    for (int j = 0; j < SqEntries; j++) begin
      check(sq_release_next_o[j] == release_next[j], $sformatf(
            "sq_release_next[%0d] expected %0d", j, release_next[j]));
    end
  endtask

  task automatic update_model();
    int chosen   [NumThreads];
    bit done_now [ SqEntries];
    bit write_now[ SqEntries];

    for (int j = 0; j < SqEntries; j++) begin
      done_now[j]  = sta_done_i.valid && sta_done_i.index == sq_idx_t'(j) && live(j);
      write_now[j] = sta_write_i.valid && sta_write_i.index == sq_idx_t'(j) && live(j);
      if (done_now[j]) m[j].s3_cycle = cycle;
    end

    // completion choice, presented next cycle
    for (int j = 0; j < SqEntries; j++) begin
      if (kill_now[j] && complete_candidate(j, done_now[j])) begin
        seen[SeenKilledReady]++;
        break;
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      chosen[t] = -1;
      for (int j = 0; j < SqEntries; j++) begin
        if (m[j].thread == 1'(t) && complete_ready(
                j, done_now[j]
            ) && (chosen[t] < 0 || seq_of[j] < seq_of[chosen[t]])) begin
          chosen[t] = j;
        end
      end
      exp_complete_next[t] = chosen[t] >= 0;
      exp_completion_next[t] = '0;
      exp_store_next[t] = 1'b0;
      if (chosen[t] >= 0) begin
        int j;
        j = chosen[t];
        exp_completion_next[t].rob_id = m[j].rob;
        exp_completion_next[t].sq_index = sq_idx_t'(j);
        exp_completion_next[t].cause = m[j].fault ? m[j].cause : ExcNone;
        exp_completion_next[t].tval = !m[j].fault ? '0 : m[j].fault_high ? (m[j].va | 64'h7) + 1
            : m[j].va;
        exp_store_next[t] = m[j].op == OpStore;
      end
    end

    // entries
    for (int j = 0; j < SqEntries; j++) begin
      release_next[j] = 1'b0;
      if (release_now[j]) allocatable[j] = 1'b1;

      if (alloc_now[j]) begin
        dispatch_req_t request;
        request = alloc_req[j];
        m[j] = empty_entry();
        m[j].valid = 1'b1;
        m[j].thread = request.thread;
        m[j].rob = m_pending_rob[j];
        m[j].pc = m_pending_pc[j];
        m[j].op = request.op;
        m[j].size = request.size;
        m[j].base_valid = request.base_valid || request.op != OpStore;
        m[j].va = request.va;
        m[j].data_valid = request.data_valid || request.op != OpStore;
        m[j].data = request.data;
        m[j].gen = gen_of[j];
        m[j].fence_wr = request.op == OpFence && request.pred[FenceW] && request.succ[FenceR];
        m[j].s3_cycle = -1;
        seq_of[j] = alloc_seq[j];
        allocatable[j] = 1'b0;
        open_alloc[j] = 1'b1;
      end else if (m[j].valid && m[j].killed) begin
        if (cycle == m[j].kill_cycle + longint'(OperandDrainCycles) - 1) begin
          seen[SeenDrainRelease]++;
          m[j].valid = 1'b0;
          m[j].killed = 1'b0;
          release_next[j] = 1'b1;
        end
      end else if (kill_now[j]) begin
        if (m[j].base_valid && m[j].data_valid) begin
          seen[SeenFlushRelease]++;
          m[j].valid = 1'b0;
          release_next[j] = 1'b1;
        end else begin
          m[j].killed = 1'b1;
          m[j].kill_cycle = cycle;
        end
      end else if (m[j].valid) begin
        if (base_now[j]) begin
          m[j].base_valid = 1'b1;
          m[j].va = late_base[j] + {{(VaW - ImmW) {m_pending_imm[j][ImmW-1]}}, m_pending_imm[j]};
        end
        if (data_now[j]) begin
          m[j].data_valid = 1'b1;
          m[j].data = operand_value[j];
        end
        if (sta_pick_i.valid && sta_pick_i.index == sq_idx_t'(j)) m[j].in_flight = 1'b1;
        if (write_now[j]) begin
          m[j].in_flight = 1'b0;
          case (sta_write_i.outcome)
            StaTranslated: begin
              m[j].translated = 1'b1;
              m[j].write_cycle = cycle;
              if (m[j].first_done) m[j].pa_high = sta_write_i.pa;
              else m[j].pa = sta_write_i.pa;
            end
            StaFirstHalf: begin
              check(crossing(j) && !m[j].first_done, $sformatf("first half of entry %0d", j));
              seen[SeenSplitFirstHalf]++;
              m[j].first_done = 1'b1;
              m[j].pa = sta_write_i.pa;
            end
            StaFault: begin
              m[j].translated = 1'b1;
              m[j].fault = 1'b1;
              m[j].cause = sta_write_i.cause;
              m[j].fault_high = m[j].first_done;
              if (m[j].first_done) seen[SeenSplitSecondFault]++;
            end
            default: begin
              seen[SeenTlbMiss]++;
              m[j].tlb_wait = !(sta_write_i.wake_seen ||
                                tlb_wake_i[m[j].thread][sta_write_i.walk_tag]);
              m[j].walk_tag = sta_write_i.walk_tag;
            end
          endcase
        end else if (m[j].tlb_wait && tlb_wake_i[m[j].thread][m[j].walk_tag]) begin
          m[j].tlb_wait = 1'b0;
        end
        if (done_now[j]) m[j].searched = 1'b1;
        if (chosen[m[j].thread] == j) m[j].completed = 1'b1;
        if (commit_now[j]) begin
          if (m[j].op == OpStore) begin
            m[j].committed = 1'b1;
          end else begin
            m[j].valid = 1'b0;
            release_next[j] = 1'b1;
          end
        end
        if (first_moved_now[m[j].thread] == j) m[j].first_moved = 1'b1;
        if (moved[m[j].thread] && moved_index[m[j].thread] == j) begin
          m[j].valid = 1'b0;
          release_next[j] = 1'b1;
        end
      end
    end

    // CSB occupancy as the SQ sees it
    for (int t = 0; t < NumThreads; t++) begin
      if (csb_count[t] != 0 && $urandom_range(99) < p_csb_drain) csb_count[t]--;
      if (moved[t]) csb_count[t]++;
    end

    advance_sta();
  endtask

  task automatic rotate_expectations();
    for (int t = 0; t < NumThreads; t++) begin
      exp_complete_now[t] = exp_complete_next[t];
      exp_completion_now[t] = exp_completion_next[t];
      exp_store_now[t] = exp_store_next[t];
    end
    for (int j = 0; j < SqEntries; j++) release_now[j] = release_next[j];
  endtask

  // CYCLE LOOP
  // Inputs change at the falling edge and outputs are checked 1 ns later. The directed cases only
  // queue requests and wait for rising edges.
  bit   running = 1'b0;
  event stepped;

  always @(negedge clk_i) begin
    if (running) begin
      rotate_expectations();
      clear_inputs();
      build_inputs();
      #1;
      check_outputs();
      update_model();
      check_release_next();
    end
  end

  always @(posedge clk_i) begin
    if (running) begin
      cycle++;
      ->stepped;
    end
  end

  task automatic step(int cycles = 1);
    repeat (cycles) @(stepped);
    #1;
  endtask

  // DIRECTED HELPERS
  function automatic void knobs_directed();
    random_mode = 1'b0;
    drain_mode = 1'b0;
    p_commit = 100;
    p_xfer_ready = 100;
    p_csb_drain = 100;
    head_after_commit = 1'b0;
  endfunction

  function automatic void store(int index, bit t, mem_size_e size, pa_t pa, bit base_valid,
                                bit data_valid, xdata_t data);
    dispatch_req_t request;
    request = '{
        index: index,
        thread: t,
        op: OpStore,
        size: size,
        va: {16'h7fff, pa},
        base_valid: base_valid,
        data_valid: data_valid,
        data: data,
        pred: '0,
        succ: '0
    };
    directed_dispatch.push_back(request);
  endfunction

  function automatic void fence(int index, bit t, op_class_e op, bit [3:0] pred, bit [3:0] succ);
    dispatch_req_t request;
    request = '{
        index: index,
        thread: t,
        op: op,
        size: SizeDouble,
        va: '0,
        base_valid: 1'b0,
        data_valid: 1'b0,
        data: '0,
        pred: pred,
        succ: succ
    };
    directed_dispatch.push_back(request);
  endfunction

  function automatic void translate(int index, pa_t pa);
    directed_sta.push_back('{valid: 1'b1, index: index, thread: 1'b0, rob: '0,
                           outcome: StaTranslated, pa: pa, cause: ExcNone, walk_tag: '0,
                           wake_seen: 1'b0});
  endfunction

  function automatic void sta_fault(int index, exc_cause_e cause);
    directed_sta.push_back('{valid: 1'b1, index: index, thread: 1'b0, rob: '0,
                           outcome: StaFault, pa: '0, cause: cause, walk_tag: '0,
                           wake_seen: 1'b0});
  endfunction

  function automatic void sta_miss(int index, walk_tag_t walk_tag);
    directed_sta.push_back('{valid: 1'b1, index: index, thread: 1'b0, rob: '0,
                           outcome: StaTlbMiss, pa: '0, cause: ExcNone, walk_tag: walk_tag,
                           wake_seen: 1'b0});
  endfunction

  function automatic void operand(int index, operand_kind_e kind, xdata_t value);
    directed_operand.push_back('{index: index, sq: 1'b1, thread: m[index].thread,
                               gen: gen_of[index], kind: kind, value: value});
  endfunction

  function automatic void search(int pipe, bit t, pa_t pa, byte_mask_t mask, sq_vec_t older);
    directed_search.push_back('{pipe: pipe, thread: t, word: word_of(pa), mask: mask,
                              older: older});
  endfunction

  function automatic sq_vec_t bits(int a, int b = -1, int c = -1, int d = -1, int e = -1);
    sq_vec_t vector;
    vector = '0;
    if (a >= 0) vector[a] = 1'b1;
    if (b >= 0) vector[b] = 1'b1;
    if (c >= 0) vector[c] = 1'b1;
    if (d >= 0) vector[d] = 1'b1;
    if (e >= 0) vector[e] = 1'b1;
    return vector;
  endfunction

  task automatic expect_found(int pipe, bit hit, int index, bit covers, bit data_valid,
                              xdata_t data, string what);
    check(last_search_valid[pipe], {what, ": search not driven"});
    check(last_found[pipe].hit == hit, $sformatf("%s: hit %0d", what, last_found[pipe].hit));
    if (hit) begin
      check(last_found[pipe].index == sq_idx_t'(index), $sformatf(
            "%s: source %0d expected %0d", what, last_found[pipe].index, index));
      check(last_found[pipe].covers == covers, $sformatf("%s: covers", what));
      check(last_found[pipe].data_valid == data_valid, $sformatf("%s: data_valid", what));
      if (data_valid) check(last_found[pipe].data == data, $sformatf("%s: data", what));
    end
  endtask

  task automatic wait_idle(int limit = 200);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit busy;
      busy = directed_dispatch.size() != 0 || directed_operand.size() != 0 ||
          directed_sta.size() != 0 || stage1.valid || stage2.valid || stage3.valid;
      for (int t = 0; t < NumThreads; t++) busy |= rob_list[t].size() != 0;
      for (int j = 0; j < SqEntries; j++) busy |= m[j].valid || release_now[j] || release_next[j];
      if (!busy) break;
      step();
      waited++;
    end
    check(waited < limit, "directed case did not drain");
    if (waited >= limit) begin
      $display("  left: dispatch %0d, operands %0d, address %0d, pipe %b%b%b, ROB %0d %0d",
               directed_dispatch.size(), directed_operand.size(), directed_sta.size(),
               stage1.valid, stage2.valid, stage3.valid, rob_list[0].size(), rob_list[1].size());
      for (int j = 0; j < SqEntries; j++) begin
        if (m[j].valid) begin
          $display("  entry %0d: translated %0d first %0d fault %0d completed %0d committed %0d",
                   j, m[j].translated, m[j].first_done, m[j].fault, m[j].completed,
                   m[j].committed);
        end
      end
    end
  endtask

  // DIRECTED: FORWARDING SOURCE CHOICE
  task automatic case_forwarding();
    localparam pa_t Word = LineA + 48'd16;
    xdata_t data_a, data_b, data_c, data_d;
    data_a = 64'h1111_2222_3333_4444;
    data_b = 64'haaaa_bbbb_cccc_dddd;
    data_c = 64'h5555_6666_7777_8888;
    data_d = 64'h0123_4567_89ab_cdef;
    knobs_directed();
    p_commit = 0;

    store(0, 1'b0, SizeDouble, Word, 1'b1, 1'b1, data_a);  // A: bytes 0 to 7
    store(1, 1'b0, SizeWord, Word + 3, 1'b1, 1'b1, data_b);  // B: bytes 3 to 6
    store(2, 1'b1, SizeDouble, Word, 1'b1, 1'b1, data_c);  // C: other thread
    step();
    store(3, 1'b0, SizeHalf, Word + 6, 1'b1, 1'b0, '0);  // D: bytes 6 and 7, no data
    store(4, 1'b0, SizeDouble, Word, 1'b1, 1'b1, data_d);  // E: faults
    step();
    store(5, 1'b0, SizeByte, Word, 1'b0, 1'b1, data_d);  // F: no address
    translate(0, Word);
    translate(1, Word + 3);
    translate(2, Word);
    translate(3, Word + 6);
    sta_fault(4, ExcStorePage);
    step(10);

    // a store covering bytes 3 to 6 of a younger 8-byte load is a partial source
    search(0, 1'b0, Word, 8'hff, bits(0, 1));
    search(1, 1'b0, Word, 8'h30, bits(0, 1));
    step(2);
    expect_found(0, 1'b1, 1, 1'b0, 1'b1, data_b << 24, "partial bytes 3 to 6");
    expect_found(1, 1'b1, 1, 1'b1, 1'b1, data_b << 24, "half inside bytes 3 to 6");

    search(0, 1'b0, Word, 8'hff, bits(0));
    search(1, 1'b0, Word, 8'h80, bits(0, 1));
    step(2);
    expect_found(0, 1'b1, 0, 1'b1, 1'b1, data_a, "older mask excludes the younger store");
    expect_found(1, 1'b1, 0, 1'b1, 1'b1, data_a, "byte 7 skips the non-overlapping store");

    search(0, 1'b0, Word, 8'hff, bits(0, 1, 3, 4, 5));
    search(1, 1'b0, Word, 8'hc0, bits(0, 1, 3));
    step(2);
    expect_found(0, 1'b1, 3, 1'b0, 1'b0, '0, "fault and unresolved stores are skipped");
    expect_found(1, 1'b1, 3, 1'b1, 1'b0, '0, "covering source without data");

    search(0, 1'b1, Word, 8'hff, bits(2));
    search(1, 1'b1, Word, 8'hff, bits(0, 1));
    step(2);
    expect_found(0, 1'b1, 2, 1'b1, 1'b1, data_c, "thread 1 source");
    expect_found(1, 1'b0, 0, 1'b0, 1'b0, '0, "no source from the other thread");

    search(0, 1'b0, Word + 8, 8'hff, bits(0, 1));
    search(1, 1'b0, Word, 8'h04, bits(0, 1));
    step(2);
    expect_found(0, 1'b0, 0, 1'b0, 1'b0, '0, "other word");
    expect_found(1, 1'b1, 0, 1'b1, 1'b1, data_a, "byte 2 below the partial store");

    search(0, 1'b0, Word, 8'hc0, bits(0, 1, 3));
    step();
    operand(3, OperandData, 64'h0000_0000_0000_beef);
    step();
    expect_found(0, 1'b1, 3, 1'b1, 1'b0, '0, "data arriving this cycle is not yet forwarded");
    search(0, 1'b0, Word, 8'hc0, bits(0, 1, 3));
    step(2);
    expect_found(0, 1'b1, 3, 1'b1, 1'b1, 64'hbeef << 48, "data forwarded after arrival");

    // drain everything
    operand(5, OperandBase, {16'h7fff, Word} + 64'd20);
    step();
    translate(5, Word);
    p_commit = 100;
    wait_idle();
  endtask

  // DIRECTED: COMPLETION TIMING
  // DIRECTED: CROSSING STORES
  // An 8-byte store at offset 5 has bytes 5 to 7 in its own word and bytes 0 to 4 in the
  // first word of another page. It takes two address passes and moves to the CSB in two steps.
  task automatic case_split();
    localparam pa_t Word = LineA + 48'd32;
    xdata_t data_a;
    data_a = 64'h0102_0304_0506_0708;
    knobs_directed();
    p_commit = 0;

    store(6, 1'b0, SizeDouble, Word + 5, 1'b1, 1'b1, data_a);
    store(7, 1'b0, SizeWord, Word + 6, 1'b1, 1'b1, data_a);
    step();
    translate(6, Word + 5);
    step(6);
    search(0, 1'b0, Word, 8'he0, bits(6));
    step(2);
    expect_found(0, 1'b0, 0, 1'b0, 1'b0, '0, "first half alone is no source");
    translate(6, LineB);
    translate(7, Word + 6);
    sta_fault(7, ExcStorePage);
    step(10);

    search(0, 1'b0, LineB, 8'h1f, bits(6));
    search(1, 1'b0, Word, 8'he0, bits(6));
    step(2);
    expect_found(0, 1'b1, 6, 1'b1, 1'b1, data_a >> 24, "second half forwards from byte 0");
    expect_found(1, 1'b1, 6, 1'b1, 1'b1, data_a << 40, "first half forwards from byte 5");
    search(0, 1'b0, LineB, 8'h30, bits(6));
    search(1, 1'b0, LineB, 8'h20, bits(6));
    step(2);
    expect_found(0, 1'b1, 6, 1'b0, 1'b1, data_a >> 24, "load past the second half is partial");
    expect_found(1, 1'b0, 0, 1'b0, 1'b0, '0, "byte 5 of the next word is not written");
    search(0, 1'b0, Word, 8'hff, bits(6, 7));
    step(2);
    expect_found(0, 1'b1, 6, 1'b0, 1'b1, data_a << 40, "store faulting on its second half is skipped");

    p_commit = 100;
    wait_idle();
  endtask

  task automatic case_completion();
    localparam pa_t Word = LineB;
    longint s3;
    knobs_directed();
    p_commit = 0;

    // data present: completion in the cycle after S3
    store(6, 1'b0, SizeDouble, Word, 1'b1, 1'b1, 64'd1);
    step();
    translate(6, Word);
    for (int k = 0; k < 8; k++) begin
      step();
      if (sta_done_i.valid && sta_done_i.index == 6) s3 = cycle - 1;
    end
    check(complete_cycle[6] == s3 + 1, $sformatf(
          "store with data completes at S3+1 (S3 %0d, completion %0d)", s3, complete_cycle[6]));

    // data after S3: completion in the cycle after the data
    store(7, 1'b0, SizeWord, Word, 1'b1, 1'b0, '0);
    store(8, 1'b0, SizeWord, Word + 4, 1'b1, 1'b0, '0);
    step();
    translate(7, Word);
    translate(8, Word + 4);
    step(10);
    check(complete_cycle[7] < 0 && complete_cycle[8] < 0, "no completion without data");
    operand(8, OperandData, 64'd8);
    step();
    s3 = cycle - 1;
    step(2);
    check(complete_cycle[8] == s3 + 1, "younger store completes past an older one without data");
    operand(7, OperandData, 64'd7);
    step(3);
    check(complete_cycle[7] == cycle - 2, "completion in the cycle after the data");

    // two stores ready in one cycle leave oldest first
    store(9, 1'b0, SizeByte, Word, 1'b1, 1'b0, '0);
    store(10, 1'b0, SizeByte, Word + 1, 1'b1, 1'b0, '0);
    step();
    translate(10, Word + 1);
    translate(9, Word);
    step(10);
    operand(10, OperandData, 64'd10);
    operand(9, OperandData, 64'd9);
    step();
    s3 = cycle - 1;
    step(3);
    check(complete_cycle[9] == s3 + 1 && complete_cycle[10] == s3 + 2,
          "oldest ready store completes first");

    // fault without data completes after S3 with its cause and VA
    store(11, 1'b0, SizeDouble, Word, 1'b1, 1'b0, '0);
    step();
    sta_fault(11, ExcStoreAccess);
    step(8);
    check(complete_cycle[11] > 0, "faulting store completes without data");

    // TLB miss, wake, second pass
    store(12, 1'b0, SizeDouble, Word, 1'b1, 1'b1, 64'd12);
    step();
    sta_miss(12, 2'd1);
    step(6);
    check(!sta_ready_o[12], "store waits for its walk");
    directed_wake[0] = 4'b0010;
    step();
    check(sta_ready_o[12], "walk wake makes the store ready");
    translate(12, Word);
    step(8);
    check(complete_cycle[12] > 0, "store completes after the second pass");

    p_commit = 100;
    wait_idle();
  endtask

  // DIRECTED: FENCES
  task automatic case_fence();
    localparam pa_t Word = LineA + 48'd8;
    int waited;
    knobs_directed();

    // FENCE RW,RW behind a committed store held by the CSB
    p_xfer_ready = 0;
    p_csb_drain  = 0;
    store(13, 1'b1, SizeDouble, Word, 1'b1, 1'b1, 64'd13);
    fence(14, 1'b1, OpFence, 4'b0011, 4'b0011);
    step();
    translate(13, Word);
    step(12);
    check(m[13].committed && complete_cycle[14] < 0, "fence waits for the older store");
    p_xfer_ready = 100;
    step();
    check(!m[13].valid, "store moved to the CSB");
    step(6);
    check(complete_cycle[14] < 0, "fence waits for the CSB to drain");
    p_csb_drain = 100;
    step(3);
    check(complete_cycle[14] == cycle - 1, "fence completes the cycle after the CSB drains");
    step(3);
    check(!m[14].valid && release_cycle[14] == complete_cycle[14] + 2,
          "fence freed in the cycle after its commit");

    // FENCE.TSO and FENCE R,R complete at the head at once
    p_xfer_ready = 0;
    p_csb_drain  = 0;
    store(15, 1'b1, SizeDouble, Word, 1'b1, 1'b1, 64'd15);
    fence(16, 1'b1, OpFenceTso, 4'b0011, 4'b0011);
    fence(17, 1'b1, OpFence, 4'b0010, 4'b0010);
    step();
    translate(15, Word);
    waited = 0;
    while (complete_cycle[17] < 0 && waited < 20) begin
      step();
      waited++;
    end
    check(complete_cycle[16] > complete_cycle[15] && complete_cycle[17] > complete_cycle[16],
          "FENCE.TSO and FENCE R,R complete with a store still in the SQ");
    check(m[15].valid, "store still held");
    p_xfer_ready = 100;
    p_csb_drain  = 100;
    wait_idle();
  endtask

  // DIRECTED: IN-ORDER TRANSFER WITH BACKPRESSURE
  task automatic case_transfer();
    knobs_directed();
    p_xfer_ready = 30;
    for (int k = 0; k < 6; k++) begin
      store(20 + k, 1'b0, SizeByte, LineA + pa_t'(k), 1'b1, 1'b1, 64'(k));
      store(30 + k, 1'b1, SizeByte, LineB + pa_t'(k), 1'b1, 1'b1, 64'(k));
      step();
    end
    for (int k = 5; k >= 0; k--) begin
      translate(20 + k, LineA + pa_t'(k));
      translate(30 + k, LineB + pa_t'(k));
    end
    wait_idle(400);
    check(commit_order[0].size() == 0 && commit_order[1].size() == 0, "every store moved");
  endtask

  // DIRECTED: FLUSH AND DRAIN HOLD
  task automatic case_flush();
    longint flush_cycle;
    knobs_directed();
    p_commit = 100;
    p_xfer_ready = 0;

    store(40, 1'b1, SizeDouble, LineA, 1'b1, 1'b1, 64'd40);  // committed before the flush
    step();
    translate(40, LineA);
    step(8);
    check(m[40].committed, "older store committed");
    p_commit = 0;
    store(41, 1'b1, SizeDouble, LineA, 1'b0, 1'b1, 64'd41);  // base missing
    store(42, 1'b1, SizeDouble, LineA, 1'b1, 1'b1, 64'd42);  // complete operands
    step();
    store(43, 1'b1, SizeDouble, LineA, 1'b1, 1'b0, '0);  // data missing
    fence(44, 1'b1, OpFence, 4'b0011, 4'b0011);
    store(45, 1'b0, SizeDouble, LineB, 1'b0, 1'b0, '0);  // other thread
    step(3);

    directed_flush[1] = 1'b1;
    directed_flush_id[1] = m[41].rob;
    step();
    flush_cycle = cycle - 1;
    step();
    check(release_cycle[42] == flush_cycle + 1 && release_cycle[44] == flush_cycle + 1,
          "entries with every operand are released the cycle after the flush");
    check(m[41].valid && m[43].valid && m[45].valid && m[40].valid, "drain hold and survivors");
    check(!sq_valid_o[41] && !sq_valid_o[43] && sq_valid_o[40] && sq_valid_o[45],
          "held entries are not live");
    directed_operand.push_back('{index: 41, sq: 1'b1, thread: 1'b1, gen: gen_of[41],
                               kind: OperandBase, value: 64'h100});
    directed_operand.push_back('{index: 43, sq: 1'b1, thread: 1'b1, gen: gen_of[43],
                               kind: OperandData, value: 64'h200});
    step();
    check(events_o[1].dropped_operand == 2'd2, "stale operands dropped and counted");
    step(int'(flush_cycle + longint'(OperandDrainCycles) - cycle));
    check(release_cycle[41] < 0 && release_cycle[43] < 0, "no release before the drain ends");
    step();
    check(
        release_cycle[41] == flush_cycle + longint'(OperandDrainCycles) &&
          release_cycle[43] == flush_cycle + longint'(OperandDrainCycles),
        $sformatf(
        "drain hold ends %0d cycles after the flush (released at %0d)",
        OperandDrainCycles,
        release_cycle[41] - flush_cycle
        ));

    // the entry is reused with a new generation and a stale tag is dropped
    store(41, 1'b1, SizeDouble, LineB, 1'b0, 1'b0, '0);
    step(2);
    directed_operand.push_back('{index: 41, sq: 1'b1, thread: 1'b1, gen: !gen_of[41],
                               kind: OperandBase, value: 64'h300});
    step();
    check(events_o[1].dropped_operand == 2'd1 && !m[41].base_valid, "old generation dropped");
    operand(41, OperandBase, {16'h7fff, LineB} + 64'd20);
    operand(45, OperandBase, {16'h7fff, LineB} + 64'd20);
    step();
    check(m[41].base_valid && m[45].base_valid, "current generation accepted");
    operand(41, OperandData, 64'd1);
    operand(45, OperandData, 64'd2);
    step();
    // the late base puts both stores across a word, so each takes a second pass
    translate(41, LineB);
    translate(45, LineB);
    translate(41, LineB + 48'd8);
    translate(45, LineB + 48'd8);
    p_commit = 100;
    p_xfer_ready = 100;
    wait_idle();
  endtask

  // DIRECTED: FLUSH OF A STORE READY TO COMPLETE
  task automatic case_flush_ready();
    longint flush_cycle;
    knobs_directed();
    p_commit = 0;

    // flush in the S3 cycle of a store with its data
    store(36, 1'b0, SizeDouble, LineA, 1'b1, 1'b1, 64'd36);
    step();
    translate(36, LineA);
    for (int k = 0; k < 8 && !(sta_write_i.valid && sta_write_i.index == 36); k++) step();
    check(sta_write_i.valid && sta_write_i.index == 36, "S2 write of the flushed store");
    directed_flush[0] = 1'b1;
    directed_flush_id[0] = m[36].rob;
    step();
    flush_cycle = cycle - 1;
    step(3);
    check(complete_cycle[36] < 0, "store killed at S3 is not presented");
    check(release_cycle[36] == flush_cycle + 1, "store killed at S3 is released after the flush");

    // flush in the cycle its last data arrives
    store(37, 1'b0, SizeDouble, LineA, 1'b1, 1'b0, '0);
    step();
    translate(37, LineA);
    step(8);
    check(m[37].searched && complete_cycle[37] < 0, "store waits for its data");
    operand(37, OperandData, 64'd37);
    directed_flush[0] = 1'b1;
    directed_flush_id[0] = m[37].rob;
    step();
    flush_cycle = cycle - 1;
    check(events_o[0].dropped_operand == 2'd1, "data of the killed store dropped");
    step(3);
    check(complete_cycle[37] < 0, "store killed with its data arriving is not presented");
    step(int'(flush_cycle + longint'(OperandDrainCycles) - cycle) + 1);
    check(release_cycle[37] == flush_cycle + longint'(OperandDrainCycles),
          "store killed without data is held for the drain");
    p_commit = 100;
    wait_idle();
  endtask

  // DIRECTED: COMMITTED STORE FAR BEHIND THE FLUSH ID
  task automatic case_rob_distance();
    knobs_directed();
    p_xfer_ready = 0;
    store(46, 1'b0, SizeDouble, LineB, 1'b1, 1'b1, 64'd46);
    step();
    translate(46, LineB);
    step(8);
    check(m[46].committed, "store committed");
    next_rob[0] += rob_id_t'(200);
    store(47, 1'b0, SizeDouble, LineB, 1'b0, 1'b0, '0);
    step(2);
    check(!rob_older(m[46].rob, m[47].rob), "ROB IDs of the two stores compare reversed");
    directed_flush[0] = 1'b1;
    directed_flush_id[0] = m[47].rob;
    step(2);
    check(m[46].valid && sq_valid_o[46] && xfer_o[0].valid, "committed store survives the flush");
    p_xfer_ready = 100;
    wait_idle(100);
    check(release_cycle[46] > 0 && commit_order[0].size() == 0, "committed store transferred");
  endtask

  // RANDOM PHASE
  task automatic run_random(int cycles);
    random_mode = 1'b1;
    drain_mode = 1'b0;
    p_dispatch = 45;
    p_operand = 60;
    p_pick = 80;
    p_flush_permille = 15;
    p_commit = 70;
    p_xfer_ready = 60;
    p_csb_drain = 50;
    p_search = 90;
    p_tlb_wake = 25;
    for (int k = 0; k < cycles; k++) begin
      if (k % 2000 == 0) head_after_commit = $urandom_range(1) == 1;
      if (k % 5000 == 2500) p_xfer_ready = 10;
      if (k % 5000 == 0) p_xfer_ready = 60;
      step();
    end

    drain_mode = 1'b1;
    p_operand = 100;
    p_pick = 100;
    p_commit = 100;
    p_xfer_ready = 100;
    p_csb_drain = 100;
    p_tlb_wake = 60;
    wait_idle(DrainLimit);
  endtask

  // FINAL CHECKS
  task automatic final_checks();
    for (int j = 0; j < SqEntries; j++) begin
      check(!open_alloc[j], $sformatf("entry %0d never released", j));
      check(!m[j].valid, $sformatf("entry %0d still held", j));
    end
    for (int t = 0; t < NumThreads; t++) begin
      check(commit_order[t].size() == 0, $sformatf("thread %0d has untransferred stores", t));
      check(sq_count_o[t] == '0, $sformatf("thread %0d count not zero", t));
    end
    check(stores_committed == stores_moved, $sformatf(
          "%0d stores committed, %0d moved", stores_committed, stores_moved));
    check(stores_moved > 100, "random phase moved too few stores");
    for (int k = 0; k < SeenKinds; k++) begin
      seen_e kind;
      kind = seen_e'(k);
      $display("  %-22s %0d", kind.name(), seen[k]);
      check(seen[k] >= 10, $sformatf("too few cases of %s", kind.name()));
    end
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    stores_committed = 0;
    stores_moved = 0;
    clear_inputs();
    reset_model();
    knobs_directed();
    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    @(posedge clk_i);
    #1;
    running = 1'b1;

    case_forwarding();
    case_completion();
    case_fence();
    case_transfer();
    case_flush();
    case_flush_ready();
    case_rob_distance();
    case_split();
    run_random(RandomCycles);
    final_checks();

    $display("seed %0d, %0d cycles, %0d stores moved", seed, cycle, stores_moved);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "store queue testbench failed");
    $finish;
  end

endmodule
