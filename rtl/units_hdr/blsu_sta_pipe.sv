module blsu_sta_pipe
  import blsu_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  sq_pick_t                              pick_i,
  input  sq_read_t                              read_i,
  input  logic           [NumThreads-1:0]       flush_valid_i,
  input  rob_id_t        [NumThreads-1:0]       flush_rob_id_i,
  output logic                                  tlb_req_valid_o,
  output tlb_req_t                              tlb_req_o,
  input  tlb_resp_t                             tlb_resp_i,
  input  walk_mask_t     [NumThreads-1:0]       tlb_wake_i,
  output sta_write_t                            write_o,
  output sq_pick_t                              done_o
);
endmodule
