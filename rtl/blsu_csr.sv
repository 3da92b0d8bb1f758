// Register map, event counters, mode switch, strict-mode slot and status.
module blsu_csr
  import blsu_pkg::*;
#(
    parameter int unsigned EventSources = 5
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       csr_valid_i,
    input  logic                                       csr_write_i,
    input  logic    [    CsrAddrW-1:0]                 csr_addr_i,
    input  xdata_t                                     csr_wdata_i,
    output logic                                       csr_rvalid_o,
    output xdata_t                                     csr_rdata_o,
    input  events_t [EventSources-1:0][NumThreads-1:0] events_i,
    input  logic    [  NumThreads-1:0][  LqCountW-1:0] lq_count_i,
    input  logic    [  NumThreads-1:0][  LqCountW-1:0] rq_count_i,
    input  logic    [  NumThreads-1:0][  SqCountW-1:0] sq_count_i,
    input  logic    [  NumThreads-1:0][ CsbCountW-1:0] csb_count_i,
    input  logic    [  NumThreads-1:0][MshrCountW-1:0] mshr_count_i,
    output config_t                                    config_o,
    output thread_t                                    slot_thread_o,
    output thread_t                                    slot_next_thread_o,
    output status_t [  NumThreads-1:0]                 status_o
);

  `include "blsu_assert.svh"

  localparam int unsigned Counters = 14;
  localparam int unsigned CounterIdxW = $clog2(Counters);
  localparam int unsigned EventW = 2;  // widest field of events_t
  localparam int unsigned IncrementW = $clog2(EventSources * ((1 << EventW) - 1) + 1);

  // ADDRESS MAP
  localparam logic [CsrAddrW-1:0] AddrMode = 12'h000;
  localparam logic [CsrAddrW-1:0] AddrMshrQuota = 12'h008;
  localparam logic [CsrAddrW-1:0] AddrReplayCap = 12'h010;
  localparam logic [CsrAddrW-1:0] AddrPredictor = 12'h018;
  localparam logic [3:0] CounterPage = 4'h1;  // 0x100 to 0x1ff, thread in bit 7

  // FIELDS
  localparam int unsigned ModeStrictBit = 0;
  localparam int unsigned ModePendingBit = 1;
  localparam int unsigned QuotaThread1Lsb = 8;
  localparam int unsigned CapThread1Lsb = 8;
  localparam int unsigned PredictorEnableBit = 0;
  localparam int unsigned PredictorClearBit = 1;
  localparam int unsigned IntervalLsb = 32;

  typedef logic [CounterW-1:0] counter_t;
  typedef logic [Counters-1:0][EventW-1:0] event_fields_t;

  // REGISTERS
  logic                                                       strict_q;
  logic                                                       strict_d;
  logic                                                       requested_q;  // mode last written
  logic                                                       requested_d;
  thread_t                                                    slot_q;
  thread_t                                                    slot_d;
  logic     [ NumThreads-1:0][MshrCountW-1:0]                 quota_q;
  logic     [ NumThreads-1:0][MshrCountW-1:0]                 quota_d;
  logic     [ NumThreads-1:0][ReplayCapW-1:0]                 cap_q;
  logic     [ NumThreads-1:0][ReplayCapW-1:0]                 cap_d;
  logic                                                       predictor_enable_q;
  logic                                                       predictor_enable_d;
  logic                                                       predictor_clear_q;
  logic                                                       predictor_clear_d;
  logic     [   CounterW-1:0]                                 interval_q;
  logic     [   CounterW-1:0]                                 interval_d;
  counter_t [ NumThreads-1:0][  Counters-1:0]                 counter_q;
  counter_t [ NumThreads-1:0][  Counters-1:0]                 counter_d;
  logic                                                       rvalid_q;
  xdata_t                                                     rdata_q;
  xdata_t                                                     rdata_d;
  status_t  [ NumThreads-1:0]                                 status_q;
  status_t  [ NumThreads-1:0]                                 status_d;

  // ACCESS DECODE
  logic                                                       write;
  logic                                                       read;
  logic                                                       counter_hit;
  thread_t                                                    counter_thread;
  logic     [CounterIdxW-1:0]                                 counter_index;
  logic                                                       pending;
  logic                                                       all_quiet;
  logic                                                       switch_mode;
  logic     [ NumThreads-1:0][  Counters-1:0][IncrementW-1:0] increment;

  function automatic logic [MshrCountW-1:0] clamp_quota(logic [MshrCountW-1:0] value);
    if (value == '0) begin
      return MshrCountW'(1);
    end
    return (value > MshrCountW'(MshrQuotaMax)) ? MshrCountW'(MshrQuotaMax) : value;
  endfunction

  function automatic logic [ReplayCapW-1:0] clamp_cap(logic [ReplayCapW-1:0] value);
    if (value == '0) begin
      return ReplayCapW'(1);
    end
    return (value > ReplayCapW'(LqEntries)) ? ReplayCapW'(LqEntries) : value;
  endfunction

  // Counter order of the register map
  function automatic event_fields_t event_fields(events_t events);
    event_fields_t fields;
    fields[0]  = events.loads;
    fields[1]  = EventW'(events.stores);
    fields[2]  = events.forwards;
    fields[3]  = events.replay_tlb;
    fields[4]  = events.replay_miss;
    fields[5]  = events.replay_no_mshr;
    fields[6]  = events.replay_fwd_data;
    fields[7]  = events.replay_partial;
    fields[8]  = events.replay_busy;
    fields[9]  = EventW'(events.violation);
    fields[10] = EventW'(events.snoop_replay);
    fields[11] = EventW'(events.quota_stall);
    fields[12] = events.dropped_operand;
    fields[13] = events.storeset_wait;
    return fields;
  endfunction

  // ACCESS DECODE
  always_comb begin
    write = csr_valid_i && csr_write_i;
    read = csr_valid_i && !csr_write_i;
    counter_thread = thread_t'(csr_addr_i[7]);
    counter_index = csr_addr_i[6:3];
    counter_hit    = (csr_addr_i[11:8] == CounterPage) && (csr_addr_i[2:0] == 3'b000)
        && (counter_index < CounterIdxW'(Counters));
  end

  // MODE SWITCH
  // Credits fall in the first cycle of pending, so the counts of that cycle already hold
  // every op that can still be allocated under the old mode.
  always_comb begin
    all_quiet = 1'b1;
    for (int t = 0; t < NumThreads; t++) begin
      if ((lq_count_i[t] != '0) || (rq_count_i[t] != '0) || (sq_count_i[t] != '0)
          || (csb_count_i[t] != '0) || (mshr_count_i[t] != '0)) begin
        all_quiet = 1'b0;
      end
    end

    pending     = requested_q != strict_q;
    switch_mode = pending && all_quiet;
    strict_d    = switch_mode ? requested_q : strict_q;
    slot_d      = switch_mode ? thread_t'(0) : ~slot_q;

    requested_d = requested_q;
    if (write && (csr_addr_i == AddrMode)) begin
      requested_d = csr_wdata_i[ModeStrictBit];
    end
  end

  // CONFIGURATION WRITES
  always_comb begin
    quota_d            = quota_q;
    cap_d              = cap_q;
    predictor_enable_d = predictor_enable_q;
    interval_d         = interval_q;
    predictor_clear_d  = 1'b0;

    if (write) begin
      case (csr_addr_i)
        AddrMshrQuota: begin
          quota_d[0] = clamp_quota(csr_wdata_i[MshrCountW-1:0]);
          quota_d[1] = clamp_quota(csr_wdata_i[QuotaThread1Lsb+:MshrCountW]);
        end
        AddrReplayCap: begin
          cap_d[0] = clamp_cap(csr_wdata_i[ReplayCapW-1:0]);
          cap_d[1] = clamp_cap(csr_wdata_i[CapThread1Lsb+:ReplayCapW]);
        end
        AddrPredictor: begin
          predictor_enable_d = csr_wdata_i[PredictorEnableBit];
          predictor_clear_d  = csr_wdata_i[PredictorClearBit];
          interval_d         = csr_wdata_i[IntervalLsb+:CounterW];
        end
        default: begin
        end
      endcase
    end
  end

  // EVENT COUNTERS
  // A write clears the counter and drops that cycle's events for it.
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      increment[t] = '0;
      for (int s = 0; s < EventSources; s++) begin
        event_fields_t fields;
        fields = event_fields(events_i[s][t]);
        for (int n = 0; n < Counters; n++) begin
          increment[t][n] += IncrementW'(fields[n]);
        end
      end
      for (int n = 0; n < Counters; n++) begin
        if (write && counter_hit && (counter_thread == thread_t'(t))
            && (counter_index == CounterIdxW'(n))) begin
          counter_d[t][n] = '0;
        end else begin
          counter_d[t][n] = counter_q[t][n] + CounterW'(increment[t][n]);
        end
      end
    end
  end

  // READ DATA
  always_comb begin
    rdata_d = '0;
    if (read) begin
      if (counter_hit) begin
        rdata_d[CounterW-1:0] = counter_q[counter_thread][counter_index];
      end else begin
        case (csr_addr_i)
          AddrMode: begin
            rdata_d[ModeStrictBit]  = strict_q;
            rdata_d[ModePendingBit] = pending;
          end
          AddrMshrQuota: begin
            rdata_d[MshrCountW-1:0]              = quota_q[0];
            rdata_d[QuotaThread1Lsb+:MshrCountW] = quota_q[1];
          end
          AddrReplayCap: begin
            rdata_d[ReplayCapW-1:0]            = cap_q[0];
            rdata_d[CapThread1Lsb+:ReplayCapW] = cap_q[1];
          end
          AddrPredictor: begin
            rdata_d[PredictorEnableBit]    = predictor_enable_q;
            rdata_d[IntervalLsb+:CounterW] = interval_q;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strict_q           <= 1'b0;
      requested_q        <= 1'b0;
      slot_q             <= '0;
      quota_q            <= {NumThreads{MshrCountW'(MshrQuotaShared)}};
      cap_q              <= {NumThreads{ReplayCapW'(ReplayCapDefault)}};
      predictor_enable_q <= 1'b1;
      predictor_clear_q  <= 1'b0;
      interval_q         <= '0;
      counter_q          <= '0;
      rvalid_q           <= 1'b0;
      rdata_q            <= '0;
    end else begin
      strict_q           <= strict_d;
      requested_q        <= requested_d;
      slot_q             <= slot_d;
      quota_q            <= quota_d;
      cap_q              <= cap_d;
      predictor_enable_q <= predictor_enable_d;
      predictor_clear_q  <= predictor_clear_d;
      interval_q         <= interval_d;
      counter_q          <= counter_d;
      rvalid_q           <= read;
      rdata_q            <= rdata_d;
    end
  end

  // OUTPUTS
  assign csr_rvalid_o  = rvalid_q;
  assign csr_rdata_o   = rdata_q;
  assign slot_thread_o = slot_q;

  // The pickers work one cycle ahead of the slot, so that P1 and S1 land in the owner's cycle.
  // A switch only happens with both threads quiet, so no pick sees the restart.
  assign slot_next_thread_o = ~slot_q;

  always_comb begin
    config_o.strict             = strict_q;
    config_o.mode_pending       = pending;
    config_o.mshr_quota_0       = quota_q[0];
    config_o.mshr_quota_1       = quota_q[1];
    config_o.replay_cap_0       = cap_q[0];
    config_o.replay_cap_1       = cap_q[1];
    config_o.predictor_enable   = predictor_enable_q;
    config_o.predictor_clear    = predictor_clear_q;
    config_o.predictor_interval = interval_q;
  end

  // STATUS
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      status_d[t].lq = lq_count_i[t];
      status_d[t].sq = sq_count_i[t];
      status_d[t].csb = csb_count_i[t];
      status_d[t].mshr = mshr_count_i[t];
      status_d[t].rq = rq_count_i[t];
      status_d[t].quiet = (lq_count_i[t] == '0) && (sq_count_i[t] == '0)
          && (csb_count_i[t] == '0) && (mshr_count_i[t] == '0) && (rq_count_i[t] == '0);
    end
  end

  // The block is empty in reset, so the reset status is quiet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumThreads; t++) begin
        status_q[t]       <= '0;
        status_q[t].quiet <= 1'b1;
      end
    end else begin
      status_q <= status_d;
    end
  end

  assign status_o = status_q;

  // ASSERTIONS
  // The assertions are disabled by the asynchronous reset, which Verilator reports as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  logic strict_past_q;
  logic quiet_past_q;
  logic clear_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strict_past_q <= 1'b0;
      quiet_past_q  <= 1'b0;
      clear_write_q <= 1'b0;
    end else begin
      strict_past_q <= strict_q;
      quiet_past_q  <= all_quiet;
      clear_write_q <= write && (csr_addr_i == AddrPredictor) && csr_wdata_i[PredictorClearBit];
    end
  end

  // the mode changes only after a quiet cycle, and the slot restarts with it
  `BLSU_ASSERT(a_mode_change_quiet, (strict_q != strict_past_q) |-> quiet_past_q)
  `BLSU_ASSERT(a_status_quiet_at_switch,
               (strict_q != strict_past_q) |-> (status_o[0].quiet && status_o[1].quiet))
  `BLSU_ASSERT(a_slot_restart, (strict_q != strict_past_q) |-> (slot_q == thread_t'(0)))
  `BLSU_ASSERT(a_slot_toggles, !switch_mode |-> (slot_d != slot_q))
  `BLSU_ASSERT(a_slot_next, !switch_mode |-> (slot_next_thread_o == slot_d))

  // clamped fields
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_assert
    `BLSU_ASSERT(a_quota_range, (quota_q[t] != '0) && (quota_q[t] <= MshrCountW'(MshrQuotaMax)))
    `BLSU_ASSERT(a_cap_range, (cap_q[t] != '0) && (cap_q[t] <= ReplayCapW'(LqEntries)))
  end

  // the predictor clear is one pulse per write
  `BLSU_ASSERT(a_clear_pulse, predictor_clear_q == clear_write_q)

  `BLSU_ASSERT_KNOWN(a_access_known, csr_valid_i)
  `BLSU_ASSERT_KNOWN(a_counts_known, {lq_count_i, rq_count_i, sq_count_i, csb_count_i, mshr_count_i
                     })

  `BLSU_COVER(c_mode_switch, switch_mode)
  `BLSU_COVER(c_pending_blocked, pending && !all_quiet)
  `BLSU_COVER(c_counter_clear_with_event,
              write && counter_hit && (increment[counter_thread][counter_index] != '0))
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
