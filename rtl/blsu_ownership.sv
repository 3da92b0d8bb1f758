// Ownership sequence of one writer per thread, for the CSB heads and the atomics unit.
module blsu_ownership
  import blsu_pkg::*;
#(
    parameter int unsigned HoldCycles = 0  // bound of the hold after the fill, 0 for none
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        strict_i,
    input  thread_t                     slot_thread_i,
    input  logic       [NumThreads-1:0] refused_i,  // not writable, ownership needed
    input  line_addr_t [NumThreads-1:0] line_i,
    output mshr_req_t                   mshr_req_o,
    input  mshr_resp_t                  mshr_resp_i,
    input  logic                        mshr_fill_i,  // granted entry filled now
    input  logic                        fill_valid_i,
    input  mshr_idx_t                   fill_mshr_i,
    input  logic       [NumThreads-1:0] retry_i,  // the retried access, which ends the hold
    input  logic       [NumThreads-1:0] restart_i,  // the hold starts again
    output logic       [NumThreads-1:0] pending_o,  // asking or waiting for the fill
    output logic       [NumThreads-1:0] wait_fill_o,  // granted, waiting for the fill
    output logic       [NumThreads-1:0] fill_o,  // the awaited fill, now
    output logic       [NumThreads-1:0] hold_o
);

  `include "blsu_assert.svh"

  typedef enum logic [1:0] {
    OwnNone     = 2'd0,
    OwnNeed     = 2'd1,  // asking the miss table
    OwnWaitFill = 2'd2
  } own_state_e;

  own_state_e [NumThreads-1:0] own_q;
  own_state_e [NumThreads-1:0] own_d;
  mshr_idx_t  [NumThreads-1:0] mshr_q;
  mshr_idx_t  [NumThreads-1:0] mshr_d;
  thread_t                     last_own_q;
  logic       [NumThreads-1:0] hold_q;
  logic       [NumThreads-1:0] hold_d;

  // REQUEST PORT
  // Strict mode asks in the owner's slot, shared mode alternates when both threads ask
  logic    [NumThreads-1:0] own_req;
  logic    [NumThreads-1:0] own_sel;
  thread_t                  own_thread;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      own_req[t] = own_q[t] == OwnNeed;
    end
    own_sel    = thread_grant(strict_i, slot_thread_i, own_req, last_own_q);
    own_thread = thread_t'(own_sel[1]);
  end

  assign mshr_req_o.valid  = |own_sel;
  assign mshr_req_o.thread = own_thread;
  assign mshr_req_o.line   = line_i[own_thread];
  assign mshr_req_o.kind   = MissOwn;

  // SEQUENCE
  // A joined MSHR can be filled in the cycle of the grant, so that fill is caught here.
  logic [NumThreads-1:0] own_grant;
  logic [NumThreads-1:0] fill_now;
  logic [NumThreads-1:0] fill_later;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      own_grant[t]  = own_sel[t] && mshr_resp_i.granted;
      fill_now[t]   = own_sel[t] && mshr_fill_i;
      fill_later[t] = (own_q[t] == OwnWaitFill) && fill_valid_i && (fill_mshr_i == mshr_q[t]);
      fill_o[t]     = fill_now[t] || fill_later[t];
      pending_o[t]  = own_q[t] != OwnNone;
      wait_fill_o[t] = own_q[t] == OwnWaitFill;

      own_d[t]  = own_q[t];
      mshr_d[t] = mshr_q[t];
      case (own_q[t])
        OwnNone: begin
          if (refused_i[t]) begin
            own_d[t] = OwnNeed;
          end
        end
        OwnNeed: begin
          if (own_grant[t]) begin
            mshr_d[t] = mshr_resp_i.index;
            own_d[t]  = fill_now[t] ? OwnNone : OwnWaitFill;
          end
        end
        default: begin
          if (fill_later[t]) begin
            own_d[t] = OwnNone;
          end
        end
      endcase
    end
  end

  // HOLD AFTER THE FILL
  // From the awaited fill until the retry, so the fresh line is not taken away first. A
  // restart begins the hold again with a new bound.
  logic [NumThreads-1:0] hold_expired;

  if (HoldCycles != 0) begin : g_hold_age
    localparam int unsigned HoldW = $clog2(HoldCycles + 1);

    logic [NumThreads-1:0][HoldW-1:0] hold_age_q;
    logic [NumThreads-1:0][HoldW-1:0] hold_age_d;

    always_comb begin
      for (int t = 0; t < NumThreads; t++) begin
        hold_expired[t] = hold_age_q[t] == HoldW'(HoldCycles);
        hold_age_d[t]   = hold_age_q[t];
        if (fill_o[t] || (hold_q[t] && restart_i[t])) begin
          hold_age_d[t] = HoldW'(1);
        end else if (hold_q[t] && !retry_i[t] && !hold_expired[t]) begin
          hold_age_d[t] = hold_age_q[t] + HoldW'(1);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_age_q <= '0;
      end else begin
        hold_age_q <= hold_age_d;
      end
    end

    // the retry goes out inside the bound
    /* verilator lint_off SYNCASYNCNET */
    for (genvar t = 0; t < NumThreads; t++) begin : g_hold_assert
      `BLSU_ASSERT(a_hold_bound, hold_q[t] |-> (hold_age_q[t] <= HoldW'(HoldCycles)))
      `BLSU_ASSERT(a_hold_retry_in_time,
                   (hold_q[t] && !restart_i[t] && hold_expired[t]) |-> retry_i[t])
    end
    /* verilator lint_on SYNCASYNCNET */
  end else begin : g_hold_open
    assign hold_expired = '0;
  end

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      hold_d[t] = hold_q[t];
      if (fill_o[t] || (hold_q[t] && restart_i[t])) begin
        hold_d[t] = 1'b1;
      end else if (hold_q[t] && (retry_i[t] || hold_expired[t])) begin
        hold_d[t] = 1'b0;
      end
    end
  end

  assign hold_o = hold_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumThreads; t++) begin
        own_q[t] <= OwnNone;
      end
      mshr_q     <= '0;
      last_own_q <= '0;
      hold_q     <= '0;
    end else begin
      own_q  <= own_d;
      mshr_q <= mshr_d;
      if (mshr_req_o.valid) begin
        last_own_q <= own_thread;
      end
      hold_q <= hold_d;
    end
  end

  // ASSERTIONS
  // The assertions are disabled by the asynchronous reset, which Verilator reports as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  logic [NumThreads-1:0] own_waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_waited_q <= '0;
    end else begin
      own_waited_q <= own_req & ~own_sel;
    end
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_assert
    // a request waits at most one cycle for the port, in strict mode for the own slot
    `BLSU_ASSERT(a_own_wait_bound, !(own_waited_q[t] && own_req[t] && !own_sel[t]))
    `BLSU_ASSERT(a_strict_own_slot, (strict_i && own_sel[t]) |-> (slot_thread_i == thread_t'(t)))
  end
`endif
  `BLSU_ASSERT_ONEHOT0(a_one_own_request, own_sel)
  `BLSU_ASSERT_KNOWN(a_own_known, mshr_req_o.valid)
  `BLSU_COVER(c_fill_in_grant_cycle, |fill_now)
  /* verilator lint_on SYNCASYNCNET */

endmodule
