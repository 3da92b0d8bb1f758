module blsu_csr
  import blsu_pkg::*;
#(
  parameter int unsigned EventSources = 5
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  logic                                          csr_valid_i,
  input  logic                                          csr_write_i,
  input  logic    [CsrAddrW-1:0]                        csr_addr_i,
  input  xdata_t                                        csr_wdata_i,
  output logic                                          csr_rvalid_o,
  output xdata_t                                        csr_rdata_o,
  input  events_t [EventSources-1:0][NumThreads-1:0]    events_i,
  input  logic    [NumThreads-1:0][LqCountW-1:0]        lq_count_i,
  input  logic    [NumThreads-1:0][LqCountW-1:0]        rq_count_i,
  input  logic    [NumThreads-1:0][SqCountW-1:0]        sq_count_i,
  input  logic    [NumThreads-1:0][CsbCountW-1:0]       csb_count_i,
  input  logic    [NumThreads-1:0][MshrCountW-1:0]      mshr_count_i,
  output config_t                                       config_o,
  output thread_t                                       slot_thread_o,
  output status_t [NumThreads-1:0]                      status_o
);
endmodule
