module blsu_miss
  import blsu_pkg::*;
#(
  parameter int unsigned Requesters = 3
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  config_t                               config_i,
  input  thread_t                               slot_thread_i,
  input  mshr_req_t      [Requesters-1:0]       req_i,
  output mshr_resp_t     [Requesters-1:0]       resp_o,
  output logic                                  miss_valid_o,
  output miss_req_t                             miss_o,
  input  logic                                  miss_ready_i,
  input  logic                                  fill_valid_i,
  input  mshr_idx_t                             fill_mshr_i,
  output logic           [NumThreads-1:0][MshrCountW-1:0] mshr_count_o
);
endmodule
