module blsu_csb
  import blsu_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  config_t                               config_i,
  input  thread_t                               slot_thread_i,
  input  csb_xfer_t      [NumThreads-1:0]       xfer_i,
  output logic           [NumThreads-1:0]       xfer_ready_o,
  input  csb_search_t    [LoadPipes-1:0]        search_i,
  output csb_found_t     [LoadPipes-1:0]        found_o,
  output logic                                  cache_wr_valid_o,
  output cache_wr_req_t                         cache_wr_o,
  input  write_status_e                         cache_wr_resp_i,
  output mshr_req_t                             mshr_req_o,
  input  mshr_resp_t                            mshr_resp_i,
  input  logic                                  fill_valid_i,
  input  mshr_idx_t                             fill_mshr_i,
  input  logic                                  inval_valid_i,
  output logic                                  inval_ready_o,
  output logic           [NumThreads-1:0]       write_done_o,
  output logic           [NumThreads-1:0]       empty_o,
  output logic           [NumThreads-1:0][CsbCountW-1:0] csb_count_o
);
endmodule
