// Wake-up test of one load wait reason against the events of this cycle.
module blsu_lq_wake
  import blsu_pkg::*;
(
    input  wait_reason_e                  reason_i,
    input  logic         [ QueueIdxW-1:0] tag_i,
    input  thread_t                       thread_i,
    input  walk_mask_t   [NumThreads-1:0] tlb_wake_i,
    input  logic                          fill_valid_i,
    input  mshr_idx_t                     fill_mshr_i,
    input  logic         [NumThreads-1:0] mshr_freed_i,
    input  logic         [NumThreads-1:0] csb_write_done_i,
    input  sq_vec_t                       sq_data_arrive_i,
    input  sq_vec_t                       sq_release_i,
    output logic                          wake_o
);

  logic sq_tag_in_range;
  logic sq_data_arrive;
  logic sq_release;

  assign sq_tag_in_range = tag_i < QueueIdxW'(SqEntries);
  assign sq_data_arrive = sq_tag_in_range && sq_data_arrive_i[tag_i[SqIdxW-1:0]];
  assign sq_release = sq_tag_in_range && sq_release_i[tag_i[SqIdxW-1:0]];

  // Reasons this build never produces end the wait at once, so a load cannot hang on them.
  always_comb begin
    case (reason_i)
      WaitTlb: wake_o = tlb_wake_i[thread_i][tag_i[WalkTagW-1:0]];
      WaitMiss: wake_o = fill_valid_i && (fill_mshr_i == tag_i[MshrIdxW-1:0]);
      WaitNoMshr: wake_o = mshr_freed_i[thread_i];
      WaitFwdData: wake_o = sq_data_arrive || sq_release;
      WaitPartial: wake_o = csb_write_done_i[thread_i];
      WaitAtomic: wake_o = sq_release;
      WaitBusy, WaitSnoop, WaitNone, WaitStoreAddr, WaitStoreSet: wake_o = 1'b1;
      default: wake_o = 1'b1;
    endcase
  end

endmodule
