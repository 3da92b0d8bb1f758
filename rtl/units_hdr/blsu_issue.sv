module blsu_issue
  import blsu_pkg::*;
(
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  config_t                                              config_i,
  input  thread_t                                              slot_thread_i,
  input  lane_alloc_t  [NumThreads-1:0][LanesPerThread-1:0]    lane_alloc_i,
  input  lq_vec_t                                              lq_ready_i,
  input  lq_vec_t                                              lq_replay_i,
  input  lq_vec_t                                              lq_thread_i,
  input  logic         [LqEntries-1:0][BankW-1:0]              lq_bank_i,
  input  lq_vec_t                                              lq_pending_i,
  input  lq_vec_t                                              lq_capped_i,
  input  logic         [NumThreads-1:0]                        miss_waiting_i,
  input  sq_vec_t                                              sta_ready_i,
  input  sq_vec_t                                              sq_thread_i,
  output lq_pick_t     [LoadPipes-1:0]                         load_pick_o,
  output sq_pick_t                                             sta_pick_o,
  output logic         [LqEntries-1:0][LqEntries-1:0]          lq_older_o,
  output logic         [SqEntries-1:0][SqEntries-1:0]          sq_older_o
);
endmodule
