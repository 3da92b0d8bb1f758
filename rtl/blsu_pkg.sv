// Sizes, shared types and the ROB-ID age compare of the load-store unit.
package blsu_pkg;

  // SIZES
  localparam int unsigned NumThreads = 2;
  localparam int unsigned ThreadW = 1;
  localparam int unsigned LanesPerThread = 2;
  localparam int unsigned LoadPipes = 2;
  localparam int unsigned OperandPorts = 2;
  localparam int unsigned CommitLanes = 2;
  localparam int unsigned TlbPorts = 3;  // load pipe 0, load pipe 1, store-address pipe
  localparam int unsigned TlbStaPort = 2;

  // Queue and table sizes. BLSU_REDUCED selects the smaller set that the place-and-route runs use.
`ifdef BLSU_REDUCED
  localparam int unsigned LqEntries = 8;
  localparam int unsigned LqReserve = 2;
  localparam int unsigned SqEntries = 5;
  localparam int unsigned SqReserve = 1;
  localparam int unsigned CsbEntries = 2;  // line entries per thread
  localparam int unsigned MshrEntries = 4;
  localparam int unsigned MshrQuotaShared = 3;
  localparam int unsigned SsitEntries = 16;
  localparam int unsigned StoreSets = 8;
`else
  localparam int unsigned LqEntries = 64;
  localparam int unsigned LqReserve = 16;
  localparam int unsigned SqEntries = 48;
  localparam int unsigned SqReserve = 12;
  localparam int unsigned CsbEntries = 8;  // line entries per thread
  localparam int unsigned MshrEntries = 16;
  localparam int unsigned MshrQuotaShared = 12;
  localparam int unsigned SsitEntries = 256;
  localparam int unsigned StoreSets = 64;
`endif

  localparam int unsigned LqIdxW = $clog2(LqEntries);
  localparam int unsigned SqIdxW = $clog2(SqEntries);
  localparam int unsigned QueueIdxW = (LqIdxW > SqIdxW) ? LqIdxW : SqIdxW;
  localparam int unsigned CsbIdxW = $clog2(CsbEntries);
  localparam int unsigned MshrIdxW = $clog2(MshrEntries);
  localparam int unsigned MshrQuotaStrict = MshrEntries / NumThreads;
  localparam int unsigned MshrQuotaMax = MshrEntries - 1;
  localparam int unsigned MshrCountW = $clog2(MshrEntries + 1);
  localparam int unsigned ReplayCapDefault = 8;
  localparam int unsigned ReplayCapW = $clog2(LqEntries + 1);
  localparam int unsigned WalkTags = 4;  // per thread
  localparam int unsigned WalkTagW = $clog2(WalkTags);
  localparam int unsigned SsitIdxW = $clog2(SsitEntries);
  localparam int unsigned StoreSetW = $clog2(StoreSets);
  localparam int unsigned OperandDrainCycles = 32;
  localparam int unsigned DrainCountW = $clog2(OperandDrainCycles + 1);
  localparam int unsigned OwnershipHoldCycles = 4;
  localparam int unsigned LrScHoldCycles = 32;  // notices on a reserved line held after an LR
  localparam int unsigned HeadHoldCycles = 32;  // notices on a head load's line held after its fill
  localparam int unsigned LineClaimCycles = 32;  // strict mode, the other thread's misses held for an atomic

  localparam int unsigned RobIdW = 8;  // wrap bit and 7-bit index
  localparam int unsigned XlenW = 64;
  localparam int unsigned VaW = 64;
  localparam int unsigned PaW = 48;
  localparam int unsigned ImmW = 12;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffW = $clog2(LineBytes);
  localparam int unsigned LineAddrW = PaW - LineOffW;
  localparam int unsigned WordBytes = 8;
  localparam int unsigned WordOffW = $clog2(WordBytes);
  localparam int unsigned WordAddrW = PaW - WordOffW;
  localparam int unsigned Banks = LineBytes / WordBytes;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned LineW = 8 * LineBytes;

  localparam int unsigned CsrAddrW = 12;
  localparam int unsigned CounterW = 32;
  localparam int unsigned LqCountW = $clog2(LqEntries + 1);
  localparam int unsigned SqCountW = $clog2(SqEntries + 1);
  localparam int unsigned CsbCountW = $clog2(CsbEntries + 1);

  typedef logic [ThreadW-1:0] thread_t;
  typedef logic [RobIdW-1:0] rob_id_t;
  typedef logic [LqIdxW-1:0] lq_idx_t;
  typedef logic [SqIdxW-1:0] sq_idx_t;
  typedef logic [SsitIdxW-1:0] pc_hash_t;  // folded PC, the SSIT index before the thread bit
  typedef logic [CsbIdxW-1:0] csb_idx_t;
  typedef logic [MshrIdxW-1:0] mshr_idx_t;
  typedef logic [WalkTagW-1:0] walk_tag_t;
  typedef logic [VaW-1:0] va_t;
  typedef logic [PaW-1:0] pa_t;
  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [WordAddrW-1:0] word_addr_t;
  typedef logic [XlenW-1:0] xdata_t;
  typedef logic [WordBytes-1:0] byte_mask_t;
  typedef logic [LqEntries-1:0] lq_vec_t;
  typedef logic [SqEntries-1:0] sq_vec_t;
  typedef logic [MshrEntries-1:0] mshr_vec_t;
  typedef logic [WalkTags-1:0] walk_mask_t;
  typedef logic [StoreSetW-1:0] store_set_t;

  // OPERATIONS
  typedef enum logic [2:0] {
    OpLoad     = 3'd0,
    OpStore    = 3'd1,
    OpLr       = 3'd2,
    OpSc       = 3'd3,
    OpAmo      = 3'd4,
    OpFence    = 3'd5,
    OpFenceTso = 3'd6
  } op_class_e;

  typedef enum logic [1:0] {
    SizeByte   = 2'd0,
    SizeHalf   = 2'd1,
    SizeWord   = 2'd2,
    SizeDouble = 2'd3
  } mem_size_e;

  typedef enum logic [4:0] {
    AmoAdd  = 5'b00000,
    AmoSwap = 5'b00001,
    AmoXor  = 5'b00100,
    AmoOr   = 5'b01000,
    AmoAnd  = 5'b01100,
    AmoMin  = 5'b10000,
    AmoMax  = 5'b10100,
    AmoMinu = 5'b11000,
    AmoMaxu = 5'b11100
  } amo_func_e;

  // FENCE predecessor and successor sets, RISC-V bit order
  localparam int unsigned FenceW = 0;
  localparam int unsigned FenceR = 1;
  localparam int unsigned FenceO = 2;
  localparam int unsigned FenceI = 3;

  typedef enum logic [4:0] {
    ExcNone            = 5'd0,
    ExcLoadMisaligned  = 5'd4,
    ExcLoadAccess      = 5'd5,
    ExcStoreMisaligned = 5'd6,
    ExcStoreAccess     = 5'd7,
    ExcLoadPage        = 5'd13,
    ExcStorePage       = 5'd15
  } exc_cause_e;

  typedef enum logic [3:0] {
    WaitNone      = 4'd0,
    WaitTlb       = 4'd1,  // walk tag
    WaitMiss      = 4'd2,  // MSHR fill done
    WaitNoMshr    = 4'd3,  // any MSHR freed
    WaitFwdData   = 4'd4,  // store data arrival
    WaitPartial   = 4'd5,  // own thread's next cache write done
    WaitAtomic    = 4'd6,  // older AMO or SC completes
    WaitBusy      = 4'd7,  // ready at once
    WaitStoreAddr = 4'd8,  // older store addresses
    WaitStoreSet  = 4'd9,  // predicted store
    WaitSnoop     = 4'd10  // cancelled by a snoop in P2 or P3, ready at once
  } wait_reason_e;

  typedef enum logic [0:0] {
    ReplayViolation = 1'b0,
    ReplaySnoop     = 1'b1
  } replay_reason_e;

  typedef enum logic [0:0] {
    AccessLoad  = 1'b0,
    AccessStore = 1'b1
  } access_e;

  typedef enum logic [1:0] {
    TlbHit         = 2'd0,
    TlbMiss        = 2'd1,
    TlbPageFault   = 2'd2,
    TlbAccessFault = 2'd3
  } tlb_status_e;

  typedef enum logic [1:0] {
    CacheHit  = 2'd0,
    CacheMiss = 2'd1,
    CacheBusy = 2'd2
  } cache_status_e;

  typedef enum logic [0:0] {
    WriteDone        = 1'b0,
    WriteNotWritable = 1'b1
  } write_status_e;

  typedef enum logic [0:0] {
    MissRead = 1'b0,
    MissOwn  = 1'b1
  } miss_kind_e;

  typedef enum logic [0:0] {
    InvalL2    = 1'b0,
    InvalEvict = 1'b1
  } inval_kind_e;

  typedef enum logic [0:0] {
    OperandBase = 1'b0,
    OperandData = 1'b1
  } operand_kind_e;

  // TOP-LEVEL TRANSFERS
  typedef struct packed {
    rob_id_t               rob_id;
    op_class_e             op;
    amo_func_e             amo_func;
    logic [3:0]            fence_pred;
    logic [3:0]            fence_succ;
    mem_size_e             size;
    logic                  sign;  // sign-extend a load
    logic                  aq;
    logic                  rl;
    va_t                   pc;
    logic [ImmW-1:0]       imm;
    logic                  base_valid;
    xdata_t                base;
    logic                  data_valid;
    xdata_t                data;
  } dispatch_op_t;

  typedef struct packed {
    logic                 lq_one;
    logic                 lq_two;
    logic                 sq_one;
    logic                 sq_two;
  } credit_t;

  typedef struct packed {
    logic                 sq;  // 0 load queue, 1 store queue
    logic [QueueIdxW-1:0] index;
    logic                 gen;
  } alloc_tag_t;

  typedef struct packed {
    alloc_tag_t           tag;
    thread_t              thread;
    operand_kind_e        kind;
    xdata_t               value;
  } operand_t;

  typedef struct packed {
    thread_t              thread;
    rob_id_t              rob_id;
    lq_idx_t              lq_index;
    xdata_t               data;
    exc_cause_e           cause;  // ExcNone without an exception
    va_t                  tval;
  } load_wb_t;

  typedef struct packed {
    rob_id_t              rob_id;
    sq_idx_t              sq_index;
    xdata_t               data;
    exc_cause_e           cause;
    va_t                  tval;
  } completion_t;

  typedef struct packed {
    rob_id_t              rob_id;
    replay_reason_e       reason;
  } replay_req_t;

  typedef struct packed {
    thread_t              thread;
    va_t                  va;
    access_e              access;
  } tlb_req_t;

  typedef struct packed {
    tlb_status_e          status;
    pa_t                  pa;
    walk_tag_t            walk_tag;
  } tlb_resp_t;

  typedef struct packed {
    thread_t              thread;
    pa_t                  pa;
    logic                 need_writable;
  } cache_rd_req_t;

  typedef struct packed {
    cache_status_e        status;
    logic                 writable;
    xdata_t               data;
  } cache_rd_resp_t;

  typedef struct packed {
    thread_t              thread;
    line_addr_t           line;
    logic [LineW-1:0]     data;
    logic [LineBytes-1:0] mask;
  } cache_wr_req_t;

  typedef struct packed {
    mshr_idx_t            mshr;
    line_addr_t           line;
    thread_t              thread;
    miss_kind_e           kind;
  } miss_req_t;

  typedef struct packed {
    line_addr_t           line;
    inval_kind_e          kind;
  } inval_t;

  // Strict-mode owner of the cycle, for the cache
  typedef struct packed {
    logic                 strict;
    thread_t              owner;
  } slot_t;

  typedef struct packed {
    logic [LqCountW-1:0]  lq;
    logic [SqCountW-1:0]  sq;
    logic [CsbCountW-1:0] csb;
    logic [MshrCountW-1:0] mshr;
    logic [LqCountW-1:0]  rq;
    logic                 quiet;
  } status_t;

  // INTERNAL TRANSFERS
  typedef struct packed {
    logic                 valid;
    alloc_tag_t           tag;
  } lane_alloc_t;

  typedef struct packed {
    logic                 valid;
    lq_idx_t              index;
  } lq_pick_t;

  typedef struct packed {
    logic                 valid;
    sq_idx_t              index;
  } sq_pick_t;

  typedef struct packed {
    thread_t              thread;
    rob_id_t              rob_id;
    va_t                  va;
    mem_size_e            size;
    logic                 sign;
    sq_vec_t              older_stores;
  } lq_read_t;

  typedef struct packed {
    thread_t              thread;
    rob_id_t              rob_id;
    op_class_e            op;
    va_t                  va;
    mem_size_e            size;
    pc_hash_t             pc_hash;  // for predictor training
  } sq_read_t;

  typedef enum logic [1:0] {
    LoadDone = 2'd0,  // written back, with or without an exception
    LoadWait = 2'd1
  } load_outcome_e;

  typedef struct packed {
    logic                 valid;
    lq_idx_t              index;
    load_outcome_e        outcome;
    wait_reason_e         reason;
    logic [QueueIdxW-1:0] wake_tag;  // walk tag, MSHR or SQ index
    logic                 wake_seen;  // wake event already seen in flight
    pa_t                  pa;
    logic                 forwarded;  // data from an uncommitted SQ store
    rob_id_t              source_rob_id;  // that store's ROB ID
  } load_result_t;

  typedef struct packed {
    logic                 valid;
    thread_t              thread;
    word_addr_t           word;
    byte_mask_t           mask;
    sq_vec_t              older_stores;
  } sq_search_t;

  // Address of the forwarding search, one cycle ahead of it
  typedef struct packed {
    word_addr_t           word;
    byte_mask_t           mask;
  } sq_probe_t;

  typedef struct packed {
    logic                 hit;  // an older store overlaps
    logic                 covers;  // it holds every byte of the load
    logic                 data_valid;
    logic                 atomic;  // it is an AMO or SC
    sq_idx_t              index;
    rob_id_t              rob_id;
    logic                 committed;  // its ROB ID may be stale against live ops
    logic                 data_arrive;  // its data is written in this cycle
    logic                 freed;  // it is freed in this cycle
    xdata_t               data;  // in byte-lane position
  } sq_found_t;

  typedef struct packed {
    logic                 valid;
    thread_t              thread;
    word_addr_t           word;
    byte_mask_t           mask;
  } csb_search_t;

  typedef struct packed {
    logic                 hit;
    logic                 covers;
    xdata_t               data;  // in byte-lane position
  } csb_found_t;

  typedef enum logic [1:0] {
    StaTranslated = 2'd0,
    StaFault      = 2'd1,
    StaTlbMiss    = 2'd2,
    StaFirstHalf  = 2'd3   // first half of a crossing store translated
  } sta_outcome_e;

  typedef struct packed {
    logic                 valid;
    sq_idx_t              index;
    sta_outcome_e         outcome;
    pa_t                  pa;
    exc_cause_e           cause;
    walk_tag_t            walk_tag;
    logic                 wake_seen;
  } sta_write_t;

  // Store address written at S2, searched against executed loads at S3
  typedef struct packed {
    logic                 valid;
    thread_t              thread;
    sq_idx_t              index;
    rob_id_t              rob_id;
    word_addr_t           word;
    byte_mask_t           mask;
    pc_hash_t             pc_hash;
  } store_resolve_t;

  // SPLIT ACCESSES

  // One half of a crossing load in P3, from the high-half pipe to the low-half pipe
  typedef struct packed {
    exc_cause_e           cause;
    va_t                  va;  // first byte of the half
    logic                 tlb_miss;
    logic                 done;
    wait_reason_e         reason;
    logic [QueueIdxW-1:0] wake_tag;
    logic                 wake_seen;
    logic                 cancel;  // snoop
    logic                 from_sq;
    logic                 from_csb;
    logic                 forwarded;
    rob_id_t              source_rob_id;
    word_addr_t           word;
    xdata_t               data;  // source word in byte-lane position
  } load_half_t;

  // Second half of a split load's result, for the violation search, the snoop marks and the
  // head-load hold
  typedef struct packed {
    logic                 split;
    word_addr_t           word;
    logic                 forwarded;
    rob_id_t              source_rob_id;
    logic                 busy;  // the cache answered the second half busy
  } load_result_high_t;

  // Second half of a split store's address at S3
  typedef struct packed {
    logic                 valid;
    word_addr_t           word;
    byte_mask_t           mask;
  } store_resolve_high_t;

  // Split-store state of the store-address pick
  typedef struct packed {
    logic                 second;  // first half already translated
    word_addr_t           first_word;
  } sta_split_read_t;

  // Predictor training by one violation
  typedef struct packed {
    logic                 valid;
    thread_t              thread;
    pc_hash_t             load_pc_hash;
    pc_hash_t             store_pc_hash;
  } ss_train_t;

  // Predicted store of a load allocated in the previous cycle
  typedef struct packed {
    logic                 valid;  // the load's PC hit the SSIT
    lq_idx_t              lq_index;
    logic                 wait_store;  // its set names a store still in the SQ
    sq_idx_t              sq_index;
  } ss_pred_t;

  typedef struct packed {
    logic                 valid;
    logic                 first_half;  // a split store's first half, its second half is next
    line_addr_t           line;
    word_addr_t           word;
    byte_mask_t           mask;
    xdata_t               data;  // in byte-lane position
  } csb_xfer_t;

  typedef struct packed {
    logic                 valid;
    thread_t              thread;
    line_addr_t           line;
    miss_kind_e           kind;
  } mshr_req_t;

  typedef struct packed {
    logic                 granted;  // joined or allocated
    mshr_idx_t            index;
  } mshr_resp_t;

  typedef struct packed {
    logic                 strict;
    logic                 mode_pending;
    logic [MshrCountW-1:0] mshr_quota_0;
    logic [MshrCountW-1:0] mshr_quota_1;
    logic [ReplayCapW-1:0] replay_cap_0;
    logic [ReplayCapW-1:0] replay_cap_1;
    logic                 predictor_enable;
    logic                 predictor_clear;
    logic [CounterW-1:0]  predictor_interval;
  } config_t;

  // per-thread counter increments of one cycle
  typedef struct packed {
    logic [1:0]           loads;
    logic                 stores;
    logic [1:0]           forwards;
    logic [1:0]           replay_tlb;
    logic [1:0]           replay_miss;
    logic [1:0]           replay_no_mshr;
    logic [1:0]           replay_fwd_data;
    logic [1:0]           replay_partial;
    logic [1:0]           replay_busy;
    logic                 violation;
    logic [1:0]           storeset_wait;
    logic                 snoop_replay;
    logic                 quota_stall;
    logic [1:0]           dropped_operand;
  } events_t;

  // Atomic at its thread's ROB head with every older store drained
  typedef struct packed {
    logic                 valid;
    sq_idx_t              index;
    rob_id_t              rob_id;
    op_class_e            op;
    amo_func_e            amo_func;
    mem_size_e            size;
    pa_t                  pa;
    xdata_t               data;  // SC or AMO operand, not shifted
  } atomic_req_t;

  // Atomic result for the completion port
  typedef struct packed {
    logic                 valid;
    sq_idx_t              index;
    xdata_t               data;
  } atomic_done_t;

  // Atomic write through the CSB's write port
  typedef struct packed {
    logic                 valid;
    thread_t              thread;
    word_addr_t           word;
    byte_mask_t           mask;
    xdata_t               data;  // in byte-lane position
  } atomic_write_t;

  // Line held between an atomic's cache read and its write
  typedef struct packed {
    logic                 valid;
    thread_t              thread;
    line_addr_t           line;
  } atomic_window_t;

  // AGE AND ADDRESS HELPERS

  // Wrap-bit compare, valid while both IDs are less than half the ID space apart
  // PCs are 2-byte aligned, so bit 0 is dropped and the rest is folded with XOR. The queues
  // keep this fold of an op's PC for training, not the PC.
  localparam int unsigned PcHashChunks = (VaW - 1 + SsitIdxW - 1) / SsitIdxW;

  function automatic pc_hash_t fold_pc(va_t pc);
    pc_hash_t folded;
    folded = '0;
    for (int unsigned chunk = 0; chunk < PcHashChunks; chunk++) begin
      folded ^= SsitIdxW'(pc >> (1 + chunk * SsitIdxW));
    end
    return folded;
  endfunction

  function automatic logic rob_older(rob_id_t a, rob_id_t b);
    logic [RobIdW-2:0] index_a;
    logic [RobIdW-2:0] index_b;
    index_a = a[RobIdW-2:0];
    index_b = b[RobIdW-2:0];
    return (a[RobIdW-1] == b[RobIdW-1]) ? (index_a < index_b) : (index_a > index_b);
  endfunction

  // An op dies in a flush when it is the named op or younger
  function automatic logic rob_killed(rob_id_t op_id, rob_id_t flush_id);
    return !rob_older(op_id, flush_id);
  endfunction

  function automatic byte_mask_t size_mask(mem_size_e size, logic [WordOffW-1:0] offset);
    byte_mask_t base_mask;
    unique case (size)
      SizeByte: base_mask = 8'b0000_0001;
      SizeHalf: base_mask = 8'b0000_0011;
      SizeWord: base_mask = 8'b0000_1111;
      SizeDouble: base_mask = 8'b1111_1111;
    endcase
    return base_mask << offset;
  endfunction

  // An access that leaves its 8-byte word is split in the full design
  function automatic logic crosses_word(mem_size_e size, logic [WordOffW-1:0] offset);
    logic [WordOffW:0] last_byte;
    last_byte = {1'b0, offset} + ((WordOffW + 1)'(1) << size) - (WordOffW + 1)'(1);
    return last_byte[WordOffW];
  endfunction

  // AMO, LR and SC must be aligned to their size
  function automatic logic unaligned(mem_size_e size, logic [WordOffW-1:0] offset);
    logic [WordOffW-1:0] low_bits;
    low_bits = WordOffW'((1 << size) - 1);
    return (offset & low_bits) != '0;
  endfunction

  // Bytes of a crossing access that fall in the next 8-byte word
  function automatic byte_mask_t split_high_mask(mem_size_e size, logic [WordOffW-1:0] offset);
    return byte_mask_t'(({{WordBytes{1'b0}}, size_mask(size, '0)} << offset) >> WordBytes);
  endfunction

  // First byte of the next 8-byte word
  function automatic va_t next_word_va(va_t va);
    return (va | {{(VaW - WordOffW) {1'b0}}, {WordOffW{1'b1}}}) + va_t'(1);
  endfunction

  // Port shared by the threads: the slot owner in strict mode, otherwise alternating
  function automatic logic [NumThreads-1:0] thread_grant(
      logic strict, thread_t slot, logic [NumThreads-1:0] request, thread_t last);
    logic [NumThreads-1:0] grant;
    grant = '0;
    if (strict) begin
      grant[slot] = request[slot];
    end else if (&request) begin
      grant[~last] = 1'b1;
    end else begin
      grant = request;
    end
    return grant;
  endfunction

  function automatic logic is_sq_op(op_class_e op);
    return op != OpLoad;
  endfunction

  function automatic logic is_atomic_op(op_class_e op);
    return op inside {OpLr, OpSc, OpAmo};
  endfunction

  function automatic logic is_fence_op(op_class_e op);
    return op inside {OpFence, OpFenceTso};
  endfunction

endpackage
