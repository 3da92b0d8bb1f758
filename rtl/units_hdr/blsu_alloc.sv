module blsu_alloc
  import blsu_pkg::*;
(
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  config_t                                              config_i,
  input  logic         [NumThreads-1:0][LanesPerThread-1:0]    dispatch_valid_i,
  input  dispatch_op_t [NumThreads-1:0][LanesPerThread-1:0]    dispatch_op_i,
  input  logic         [NumThreads-1:0]                        flush_valid_i,
  input  lq_vec_t                                              lq_release_i,
  input  sq_vec_t                                              sq_release_i,
  output credit_t      [NumThreads-1:0]                        credit_o,
  output alloc_tag_t   [NumThreads-1:0][LanesPerThread-1:0]    dispatch_tag_o,
  output lane_alloc_t  [NumThreads-1:0][LanesPerThread-1:0]    lane_alloc_o,
  output events_t      [NumThreads-1:0]                        events_o
);
endmodule
