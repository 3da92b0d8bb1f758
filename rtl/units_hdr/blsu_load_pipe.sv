module blsu_load_pipe
  import blsu_pkg::*;
#(
  parameter int unsigned PipeIndex = 0
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  lq_pick_t                              pick_i,
  input  lq_read_t                              read_i,
  input  logic           [NumThreads-1:0]       flush_valid_i,
  input  rob_id_t        [NumThreads-1:0]       flush_rob_id_i,
  input  sq_vec_t                               sq_release_i,
  output logic                                  tlb_req_valid_o,
  output tlb_req_t                              tlb_req_o,
  input  tlb_resp_t                             tlb_resp_i,
  input  walk_mask_t     [NumThreads-1:0]       tlb_wake_i,
  output logic                                  cache_rd_valid_o,
  output cache_rd_req_t                         cache_rd_o,
  input  cache_rd_resp_t                        cache_rd_resp_i,
  output sq_search_t                            sq_search_o,
  input  sq_found_t                             sq_found_i,
  output csb_search_t                           csb_search_o,
  input  csb_found_t                            csb_found_i,
  output mshr_req_t                             mshr_req_o,
  input  mshr_resp_t                            mshr_resp_i,
  output logic                                  load_wb_valid_o,
  output load_wb_t                              load_wb_o,
  output load_result_t                          result_o,
  output events_t        [NumThreads-1:0]       events_o
);
endmodule
