// Two-thread load-store unit: unit instances and their wiring.
module blsu_top
  import blsu_pkg::*;
(
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,

  // DISPATCH
  input  logic         [NumThreads-1:0][LanesPerThread-1:0]    dispatch_valid_i,
  input  dispatch_op_t [NumThreads-1:0][LanesPerThread-1:0]    dispatch_op_i,
  output credit_t      [NumThreads-1:0]                        credit_o,
  output alloc_tag_t   [NumThreads-1:0][LanesPerThread-1:0]    dispatch_tag_o,

  // LATE OPERANDS
  input  logic         [OperandPorts-1:0]                      operand_valid_i,
  input  operand_t     [OperandPorts-1:0]                      operand_i,

  // LOAD WRITEBACK
  output logic         [LoadPipes-1:0]                         load_wb_valid_o,
  output load_wb_t     [LoadPipes-1:0]                         load_wb_o,

  // STORE AND ATOMIC COMPLETION
  output logic         [NumThreads-1:0]                        complete_valid_o,
  output completion_t  [NumThreads-1:0]                        complete_o,

  // REPLAY REQUEST
  output logic         [NumThreads-1:0]                        replay_valid_o,
  output replay_req_t  [NumThreads-1:0]                        replay_o,

  // COMMIT, ROB HEAD AND FLUSH
  input  logic         [NumThreads-1:0][CommitLanes-1:0]       commit_valid_i,
  input  alloc_tag_t   [NumThreads-1:0][CommitLanes-1:0]       commit_tag_i,
  input  logic         [NumThreads-1:0]                        rob_head_valid_i,
  input  rob_id_t      [NumThreads-1:0]                        rob_head_i,
  input  logic         [NumThreads-1:0]                        flush_valid_i,
  input  rob_id_t      [NumThreads-1:0]                        flush_rob_id_i,
  output logic         [NumThreads-1:0]                        atomic_busy_o,

  // TLB
  output logic         [TlbPorts-1:0]                          tlb_req_valid_o,
  output tlb_req_t     [TlbPorts-1:0]                          tlb_req_o,
  input  tlb_resp_t    [TlbPorts-1:0]                          tlb_resp_i,
  input  walk_mask_t   [NumThreads-1:0]                        tlb_wake_i,

  // CACHE READ
  output logic         [LoadPipes-1:0]                         cache_rd_valid_o,
  output cache_rd_req_t [LoadPipes-1:0]                        cache_rd_o,
  input  cache_rd_resp_t [LoadPipes-1:0]                       cache_rd_resp_i,

  // CACHE WRITE
  output logic                                                 cache_wr_valid_o,
  output cache_wr_req_t                                        cache_wr_o,
  input  write_status_e                                        cache_wr_resp_i,

  // MISS REQUEST AND FILL
  output logic                                                 miss_valid_o,
  output miss_req_t                                            miss_o,
  input  logic                                                 miss_ready_i,
  input  logic                                                 fill_valid_i,
  input  mshr_idx_t                                            fill_mshr_i,

  // INVALIDATION
  input  logic                                                 inval_valid_i,
  output logic                                                 inval_ready_o,
  input  inval_t                                               inval_i,

  // REGISTERS
  input  logic                                                 csr_valid_i,
  input  logic                                                 csr_write_i,
  input  logic         [CsrAddrW-1:0]                          csr_addr_i,
  input  xdata_t                                               csr_wdata_i,
  output logic                                                 csr_rvalid_o,
  output xdata_t                                               csr_rdata_o,

  // STATUS AND SLOT
  output status_t      [NumThreads-1:0]                        status_o,
  output slot_t                                                slot_o
);

  `include "blsu_assert.svh"

  localparam int unsigned MshrRequesters = LoadPipes + 2;
  localparam int unsigned MshrCsbPort = LoadPipes;
  localparam int unsigned MshrAtomicPort = LoadPipes + 1;
  localparam int unsigned AtomicReadPort = 0;

  // EVENT SOURCES
  localparam int unsigned EventAlloc = 0;
  localparam int unsigned EventLq = 1;
  localparam int unsigned EventSq = 2;
  localparam int unsigned EventPipe0 = 3;
  localparam int unsigned EventSources = EventPipe0 + LoadPipes;

  // CONFIGURATION
  config_t                                              config_q;
  thread_t                                              slot_thread;
  thread_t                                              slot_next_thread;  // for the pickers
  events_t [EventSources-1:0][NumThreads-1:0]           events;

  // ALLOCATION
  lane_alloc_t [NumThreads-1:0][LanesPerThread-1:0]     lane_alloc;
  lq_vec_t                                              lq_release;
  sq_vec_t                                              sq_release;
  sq_vec_t                                              sq_release_next;

  // LOAD QUEUE TO ISSUE
  lq_vec_t                                              lq_ready;
  lq_vec_t                                              lq_replay;
  lq_vec_t                                              lq_thread;
  logic [LqEntries-1:0][BankW-1:0]                      lq_bank;
  lq_vec_t                                              lq_split;
  lq_vec_t                                              lq_pending;
  lq_vec_t                                              lq_capped;
  lq_vec_t                                              lq_head_retry;
  lq_vec_t                                              lq_store_wait;
  logic [NumThreads-1:0]                                miss_waiting;
  logic [NumThreads-1:0]                                fair_yield;
  logic [LqEntries-1:0][LqEntries-1:0]                  lq_older;

  // STORE QUEUE STATE
  sq_vec_t                                              sta_ready;
  sq_vec_t                                              sq_thread;
  sq_vec_t                                              sq_valid;
  sq_vec_t                                              sq_addr_ready;
  sq_vec_t                                              sq_data_arrive;
  logic [SqEntries-1:0][SqEntries-1:0]                  sq_older;

  // PIPES
  lq_pick_t     [LoadPipes-1:0]                         load_pick;
  lq_read_t     [LoadPipes-1:0]                         load_read;
  load_result_t [LoadPipes-1:0]                         load_result;
  load_result_high_t [LoadPipes-1:0]                    load_result_high;
  logic                                                 load_split;
  lq_idx_t      [LoadPipes-1:0]                         p1_index;
  lq_read_t     [LoadPipes-1:0]                         p1_op;
  load_half_t   [LoadPipes-1:0]                         load_half;
  logic         [LoadPipes-1:0]                         load_kept_high;
  /* verilator lint_off UNUSEDSIGNAL */  // only pipe 0 keeps a word
  logic         [LoadPipes-1:0][NumThreads-1:0]         head_kept_low;
  logic         [LoadPipes-1:0][NumThreads-1:0]         head_kept_high;
  /* verilator lint_on UNUSEDSIGNAL */
  sq_probe_t    [LoadPipes-1:0]                         sq_probe;
  sq_search_t   [LoadPipes-1:0]                         sq_search;
  sq_found_t    [LoadPipes-1:0]                         sq_found;
  csb_search_t  [LoadPipes-1:0]                         csb_search;
  csb_found_t   [LoadPipes-1:0]                         csb_found;
  sq_pick_t                                             sta_pick;
  sq_read_t                                             sta_read;
  sta_split_read_t                                      sta_split_read;
  sta_write_t                                           sta_write;
  sq_pick_t                                             sta_done;
  store_resolve_t                                       sta_resolve;
  store_resolve_high_t                                  sta_resolve_high;

  // STORE-SET PREDICTION
  logic         [NumThreads-1:0][LanesPerThread-1:0]    ssit_hit;
  ss_pred_t     [NumThreads-1:0][LanesPerThread-1:0]    ss_pred;
  ss_train_t                                            ss_train;

  // MISS TRACKING
  mshr_req_t    [MshrRequesters-1:0]                    mshr_req;
  mshr_resp_t   [MshrRequesters-1:0]                    mshr_resp;
  /* verilator lint_off UNUSEDSIGNAL */  // the load pipes take a fill in P3 by their wake tag
  logic         [MshrRequesters-1:0]                    mshr_fill_join;
  /* verilator lint_on UNUSEDSIGNAL */

  // COMMITTED-STORE BUFFER
  csb_xfer_t    [NumThreads-1:0]                        csb_xfer;
  logic         [NumThreads-1:0]                        csb_xfer_ready;
  logic         [NumThreads-1:0]                        csb_write_done;
  line_addr_t                                           csb_write_line;
  logic         [NumThreads-1:0]                        csb_empty;

  // OCCUPANCY
  logic [NumThreads-1:0][LqCountW-1:0]                  lq_count;
  logic [NumThreads-1:0][LqCountW-1:0]                  rq_count;
  logic [NumThreads-1:0][SqCountW-1:0]                  sq_count;
  logic [NumThreads-1:0][CsbCountW-1:0]                 csb_count;
  logic [NumThreads-1:0][MshrCountW-1:0]                mshr_count;
  logic [NumThreads-1:0]                                mshr_freed;

  // ATOMICS
  atomic_req_t  [NumThreads-1:0]                        atomic_req;
  atomic_done_t                                         atomic_done;
  logic                                                 pick_block;
  logic [NumThreads-1:0][BankW-1:0]                     atomic_request_bank;
  logic [NumThreads-1:0]                                atomic_arm_ok;
  logic                                                 atomic_rd_valid;
  cache_rd_req_t                                        atomic_rd;
  atomic_write_t                                        atomic_write;
  logic                                                 atomic_grant;
  atomic_window_t                                       atomic_window;
  logic                                                 atomic_inval_hold;
  logic         [NumThreads-1:0]                        atomic_claim_valid;
  line_addr_t   [NumThreads-1:0]                        atomic_claim_line;
  logic         [NumThreads-1:0]                        atomic_claim_paused;

  // CACHE READ PORTS OF THE PIPES
  logic         [LoadPipes-1:0]                         pipe_rd_valid;
  cache_rd_req_t [LoadPipes-1:0]                        pipe_rd;

  // SNOOP SOURCES
  logic                                                 csb_inval_ready;
  logic                                                 head_inval_hold;
  logic                                                 mshr_filled;
  line_addr_t                                           mshr_filled_line;
  logic                                                 fill_inval_hold;
  logic                                                 inval_take;

  // A notice of a line in the cycle of its fill done is held, so that a load that learns of
  // the fill in that cycle still finds the line at its retry.
  assign fill_inval_hold = mshr_filled && (inval_i.line == mshr_filled_line);
  assign inval_ready_o = csb_inval_ready && !atomic_inval_hold && !head_inval_hold
      && !fill_inval_hold;
  assign inval_take = inval_valid_i && inval_ready_o;

  // REGISTERS
  blsu_csr #(
    .EventSources (EventSources)
  ) u_csr (
    .clk_i,
    .rst_ni,
    .csr_valid_i,
    .csr_write_i,
    .csr_addr_i,
    .csr_wdata_i,
    .csr_rvalid_o,
    .csr_rdata_o,
    .events_i      (events),
    .lq_count_i    (lq_count),
    .rq_count_i    (rq_count),
    .sq_count_i    (sq_count),
    .csb_count_i   (csb_count),
    .mshr_count_i  (mshr_count),
    .config_o      (config_q),
    .slot_thread_o (slot_thread),
    .slot_next_thread_o (slot_next_thread),
    .status_o
  );

  assign slot_o.strict = config_q.strict;
  assign slot_o.owner  = slot_thread;

  // ALLOCATION
  blsu_alloc u_alloc (
    .clk_i,
    .rst_ni,
    .config_i       (config_q),
    .dispatch_valid_i,
    .dispatch_op_i,
    .flush_valid_i,
    .lq_release_i   (lq_release),
    .sq_release_next_i (sq_release_next),
    .fair_yield_i   (fair_yield),
    .credit_o,
    .dispatch_tag_o,
    .lane_alloc_o   (lane_alloc),
    .events_o       (events[EventAlloc])
  );

  // ISSUE
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_atomic_bank
    assign atomic_request_bank[thread] = atomic_req[thread].pa[LineOffW-1:WordOffW];
  end

  blsu_issue u_issue (
    .clk_i,
    .rst_ni,
    .config_i       (config_q),
    .slot_thread_i  (slot_next_thread),
    .lane_alloc_i   (lane_alloc),
    .lq_ready_i     (lq_ready),
    .lq_replay_i    (lq_replay),
    .lq_thread_i    (lq_thread),
    .lq_bank_i      (lq_bank),
    .lq_split_i     (lq_split),
    .lq_pending_i   (lq_pending),
    .lq_capped_i    (lq_capped),
    .lq_head_retry_i (lq_head_retry),
    .miss_waiting_i (miss_waiting),
    .fill_valid_i,
    .fill_mshr_i,
    .atomic_hold_i  (pick_block),
    .atomic_thread_i (atomic_rd.thread),
    .atomic_bank_i  (atomic_rd.pa[LineOffW-1:WordOffW]),
    .atomic_request_bank_i (atomic_request_bank),
    .atomic_arm_ok_o (atomic_arm_ok),
    .sta_ready_i    (sta_ready),
    .sq_thread_i    (sq_thread),
    .load_result_i  (load_result),
    .load_pick_o    (load_pick),
    .load_split_o   (load_split),
    .fair_yield_o   (fair_yield),
    .sta_pick_o     (sta_pick),
    .lq_older_o     (lq_older),
    .sq_older_o     (sq_older)
  );

  // LOAD QUEUE
  blsu_lq u_lq (
    .clk_i,
    .rst_ni,
    .config_i         (config_q),
    .dispatch_valid_i,
    .dispatch_op_i,
    .lane_alloc_i     (lane_alloc),
    .ssit_hit_i       (ssit_hit),
    .pred_i           (ss_pred),
    .operand_valid_i,
    .operand_i,
    .flush_valid_i,
    .flush_rob_id_i,
    .commit_valid_i,
    .commit_tag_i,
    .sq_valid_i       (sq_valid),
    .sq_thread_i      (sq_thread),
    .sq_addr_ready_i  (sq_addr_ready),
    .sq_release_i     (sq_release),
    .sq_data_arrive_i (sq_data_arrive),
    .lq_older_i       (lq_older),
    .lq_ready_o       (lq_ready),
    .lq_replay_o      (lq_replay),
    .lq_thread_o      (lq_thread),
    .lq_bank_o        (lq_bank),
    .lq_split_o       (lq_split),
    .lq_pending_o     (lq_pending),
    .lq_capped_o      (lq_capped),
    .lq_store_wait_o  (lq_store_wait),
    .miss_waiting_o   (miss_waiting),
    .pick_i           (load_pick),
    .read_o           (load_read),
    .result_i         (load_result),
    .result_high_i    (load_result_high),
    .load_wb_i        (load_wb_o),
    .resolve_i        (sta_resolve),
    .resolve_high_i   (sta_resolve_high),
    .tlb_wake_i,
    .fill_valid_i,
    .fill_mshr_i,
    .mshr_freed_i     (mshr_freed),
    .fill_line_i      (mshr_filled_line),
    .csb_write_done_i (csb_write_done),
    .csb_write_line_i (csb_write_line),
    .inval_valid_i    (inval_take),
    .inval_i,
    .rob_head_valid_i,
    .rob_head_i,
    .slot_thread_i    (slot_thread),
    .head_kept_low_i  (head_kept_low[0]),
    .head_kept_high_i (head_kept_high[0]),
    .head_hold_o      (head_inval_hold),
    .head_retry_o     (lq_head_retry),
    .replay_valid_o,
    .replay_o,
    .train_o          (ss_train),
    .lq_release_o     (lq_release),
    .lq_count_o       (lq_count),
    .rq_count_o       (rq_count),
    .events_o         (events[EventLq])
  );

  // STORE QUEUE
  blsu_sq u_sq (
    .clk_i,
    .rst_ni,
    .config_i         (config_q),
    .dispatch_valid_i,
    .dispatch_op_i,
    .lane_alloc_i     (lane_alloc),
    .operand_valid_i,
    .operand_i,
    .flush_valid_i,
    .flush_rob_id_i,
    .commit_valid_i,
    .commit_tag_i,
    .rob_head_valid_i,
    .rob_head_i,
    .sq_older_i       (sq_older),
    .sta_ready_o      (sta_ready),
    .sq_thread_o      (sq_thread),
    .sta_pick_i       (sta_pick),
    .sta_read_o       (sta_read),
    .sta_split_read_o (sta_split_read),
    .sta_write_i      (sta_write),
    .sta_done_i       (sta_done),
    .tlb_wake_i,
    .probe_i          (sq_probe),
    .search_i         (sq_search),
    .found_o          (sq_found),
    .xfer_o           (csb_xfer),
    .xfer_ready_i     (csb_xfer_ready),
    .csb_empty_i      (csb_empty),
    .complete_valid_o,
    .complete_o,
    .atomic_req_o     (atomic_req),
    .atomic_done_i    (atomic_done),
    .sq_valid_o       (sq_valid),
    .sq_addr_ready_o  (sq_addr_ready),
    .sq_release_o     (sq_release),
    .sq_release_next_o (sq_release_next),
    .sq_data_arrive_o (sq_data_arrive),
    .sq_count_o       (sq_count),
    .events_o         (events[EventSq])
  );

  // LOAD PIPES
  // A crossing load runs its first half on pipe 0 and its second half on pipe 1
  for (genvar pipe = 0; pipe < LoadPipes; pipe++) begin : g_load_pipe
    localparam int unsigned Partner = LoadPipes - 1 - pipe;

    blsu_load_pipe #(
      .PipeIndex (pipe)
    ) u_load_pipe (
      .clk_i,
      .rst_ni,
      .strict_i        (config_q.strict),
      .pick_i          (load_pick[pipe]),
      .read_i          (load_read[pipe]),
      .store_wait_i    (lq_store_wait),
      .high_i          (pipe == 1 && load_split),
      .p1_index_o      (p1_index[pipe]),
      .p1_op_o         (p1_op[pipe]),
      .partner_index_i (p1_index[Partner]),
      .partner_op_i    (p1_op[Partner]),
      .partner_tlb_hit_i (tlb_resp_i[Partner].status == TlbHit),
      .half_o          (load_half[pipe]),
      .partner_i       (load_half[Partner]),
      .kept_high_o     (load_kept_high[pipe]),
      .kept_i          (load_kept_high[Partner]),
      .head_kept_low_o (head_kept_low[pipe]),
      .head_kept_high_o (head_kept_high[pipe]),
      .flush_valid_i,
      .flush_rob_id_i,
      .sq_release_i    (sq_release),
      .inval_valid_i   (inval_take),
      .inval_line_i    (inval_i.line),
      .write_done_i    (csb_write_done),
      .write_line_i    (csb_write_line),
      .rob_head_valid_i,
      .rob_head_i,
      .tlb_req_valid_o (tlb_req_valid_o[pipe]),
      .tlb_req_o       (tlb_req_o[pipe]),
      .tlb_resp_i      (tlb_resp_i[pipe]),
      .tlb_wake_i,
      .cache_rd_valid_o (pipe_rd_valid[pipe]),
      .cache_rd_o      (pipe_rd[pipe]),
      .cache_rd_resp_i (cache_rd_resp_i[pipe]),
      .sq_probe_o      (sq_probe[pipe]),
      .sq_search_o     (sq_search[pipe]),
      .sq_found_i      (sq_found[pipe]),
      .csb_search_o    (csb_search[pipe]),
      .csb_found_i     (csb_found[pipe]),
      .mshr_req_o      (mshr_req[pipe]),
      .mshr_resp_i     (mshr_resp[pipe]),
      .load_wb_valid_o (load_wb_valid_o[pipe]),
      .load_wb_o       (load_wb_o[pipe]),
      .result_o        (load_result[pipe]),
      .result_high_o   (load_result_high[pipe]),
      .events_o        (events[EventPipe0+pipe])
    );
  end

  // CACHE READ PORTS
  // The atomic reads on port 0 in a cycle that its held pick has kept free of pipe 0 loads.
  always_comb begin
    cache_rd_valid_o = pipe_rd_valid;
    cache_rd_o       = pipe_rd;
    if (atomic_rd_valid) begin
      cache_rd_valid_o[AtomicReadPort] = 1'b1;
      cache_rd_o[AtomicReadPort]       = atomic_rd;
    end
  end

  // STORE-ADDRESS PIPE
  blsu_sta_pipe u_sta_pipe (
    .clk_i,
    .rst_ni,
    .pick_i          (sta_pick),
    .read_i          (sta_read),
    .split_i         (sta_split_read),
    .flush_valid_i,
    .flush_rob_id_i,
    .tlb_req_valid_o (tlb_req_valid_o[TlbStaPort]),
    .tlb_req_o       (tlb_req_o[TlbStaPort]),
    .tlb_resp_i      (tlb_resp_i[TlbStaPort]),
    .tlb_wake_i,
    .write_o         (sta_write),
    .done_o          (sta_done),
    .resolve_o       (sta_resolve),
    .resolve_high_o  (sta_resolve_high)
  );

  // STORE-SET PREDICTOR
  blsu_storeset u_storeset (
    .clk_i,
    .rst_ni,
    .config_i         (config_q),
    .dispatch_valid_i,
    .dispatch_op_i,
    .lane_alloc_i     (lane_alloc),
    .flush_valid_i,
    .flush_rob_id_i,
    .sq_thread_i      (sq_thread),
    .sq_release_i     (sq_release),
    .train_i          (ss_train),
    .ssit_hit_o       (ssit_hit),
    .pred_o           (ss_pred)
  );

  // COMMITTED-STORE BUFFER
  blsu_csb u_csb (
    .clk_i,
    .rst_ni,
    .config_i         (config_q),
    .slot_thread_i    (slot_thread),
    .xfer_i           (csb_xfer),
    .xfer_ready_o     (csb_xfer_ready),
    .search_i         (csb_search),
    .found_o          (csb_found),
    .cache_wr_valid_o,
    .cache_wr_o,
    .cache_wr_resp_i,
    .mshr_req_o       (mshr_req[MshrCsbPort]),
    .mshr_resp_i      (mshr_resp[MshrCsbPort]),
    .mshr_fill_i      (mshr_fill_join[MshrCsbPort]),
    .fill_valid_i,
    .fill_mshr_i,
    .inval_valid_i,
    .inval_line_i     (inval_i.line),
    .inval_ready_o    (csb_inval_ready),
    .atomic_write_i   (atomic_write),
    .atomic_grant_o   (atomic_grant),
    .atomic_window_i  (atomic_window),
    .write_done_o     (csb_write_done),
    .write_line_o     (csb_write_line),
    .empty_o          (csb_empty),
    .csb_count_o      (csb_count)
  );

  // ATOMICS
  blsu_atomic u_atomic (
    .clk_i,
    .rst_ni,
    .config_i         (config_q),
    .slot_thread_i    (slot_thread),
    .request_i        (atomic_req),
    .flush_valid_i,
    .flush_rob_id_i,
    .rob_head_valid_i,
    .rob_head_i,
    .commit_valid_i,
    .commit_tag_i,
    .arm_ok_i         (atomic_arm_ok),
    .pick_block_o     (pick_block),
    .cache_rd_valid_o (atomic_rd_valid),
    .cache_rd_o       (atomic_rd),
    .cache_rd_resp_i  (cache_rd_resp_i[AtomicReadPort]),
    .write_o          (atomic_write),
    .write_grant_i    (atomic_grant),
    .write_resp_i     (cache_wr_resp_i),
    .window_o         (atomic_window),
    .mshr_req_o       (mshr_req[MshrAtomicPort]),
    .mshr_resp_i      (mshr_resp[MshrAtomicPort]),
    .mshr_fill_i      (mshr_fill_join[MshrAtomicPort]),
    .fill_valid_i,
    .fill_mshr_i,
    .inval_valid_i    (inval_take),
    .inval_line_i     (inval_i.line),
    .write_done_i     (csb_write_done),
    .write_line_i     (csb_write_line),
    .inval_hold_o     (atomic_inval_hold),
    .claim_valid_o    (atomic_claim_valid),
    .claim_line_o     (atomic_claim_line),
    .claim_paused_o   (atomic_claim_paused),
    .done_o           (atomic_done),
    .atomic_busy_o
  );

  // MISS TRACKING
  blsu_miss #(
    .Requesters (MshrRequesters)
  ) u_miss (
    .clk_i,
    .rst_ni,
    .config_i      (config_q),
    .slot_thread_i (slot_thread),
    .req_i         (mshr_req),
    .resp_o        (mshr_resp),
    .fill_join_o   (mshr_fill_join),
    .claim_valid_i (atomic_claim_valid),
    .claim_line_i  (atomic_claim_line),
    .claim_paused_i (atomic_claim_paused),
    .filled_o      (mshr_filled),
    .filled_line_o (mshr_filled_line),
    .miss_valid_o,
    .miss_o,
    .miss_ready_i,
    .fill_valid_i,
    .fill_mshr_i,
    .mshr_freed_o  (mshr_freed),
    .mshr_count_o  (mshr_count)
  );

  // ASSERTIONS
  // In strict mode every TLB request, cache access and miss request of a cycle is the owner's
  /* verilator lint_off SYNCASYNCNET */
  for (genvar port = 0; port < TlbPorts; port++) begin : g_assert_tlb
    `BLSU_ASSERT(a_strict_tlb_owner,
                 config_q.strict && tlb_req_valid_o[port] |-> tlb_req_o[port].thread == slot_thread)
  end

  for (genvar pipe = 0; pipe < LoadPipes; pipe++) begin : g_assert_read
    `BLSU_ASSERT(
        a_strict_read_owner,
        config_q.strict && cache_rd_valid_o[pipe] |-> cache_rd_o[pipe].thread == slot_thread)
  end

  `BLSU_ASSERT(a_strict_write_owner,
               config_q.strict && cache_wr_valid_o |-> cache_wr_o.thread == slot_thread)
  `BLSU_ASSERT(a_strict_miss_owner,
               config_q.strict && miss_valid_o |-> miss_o.thread == slot_thread)

  // The held pick two (strict three) cycles earlier keeps pipe 0 off the cache and pipe 1
  // off the atomic's bank
  `BLSU_ASSERT(a_atomic_read_alone,
               atomic_rd_valid |-> !pipe_rd_valid[AtomicReadPort] && (!pipe_rd_valid[1]
               || pipe_rd[1].pa[LineOffW-1:WordOffW] != atomic_rd.pa[LineOffW-1:WordOffW]))
  `BLSU_ASSERT(a_atomic_window_no_inval,
               (atomic_window.valid && (inval_i.line == atomic_window.line)) |-> !inval_ready_o)
  `BLSU_COVER(c_inval_head_held, inval_valid_i && head_inval_hold)
  /* verilator lint_on SYNCASYNCNET */

endmodule
