package tb_pkg;
  import blsu_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void blsu_ref_reset(input int split_crossing);
  import "DPI-C" function void blsu_ref_bind(input int hart, input int space);
  import "DPI-C" function void blsu_ref_split_mode(input int split_crossing);
  import "DPI-C" function longint unsigned blsu_ref_pa_high();
  import "DPI-C" function void blsu_ref_map(input int hart, input longint unsigned va,
                                            input longint unsigned pa, input int status);
  import "DPI-C" function void blsu_ref_mem_set(input int space, input longint unsigned pa,
                                                input longint unsigned value);
  import "DPI-C" function longint unsigned blsu_ref_mem_get(input int space,
                                                            input longint unsigned pa);
  import "DPI-C" function int blsu_ref_execute(
    input int hart, input int op, input int func, input longint unsigned va, input int size,
    input int sign, input longint unsigned store_data, input int fence_pred,
    input int fence_succ, input longint unsigned observed, output longint unsigned value,
    output longint unsigned tval, output longint unsigned pa);
  import "DPI-C" function void blsu_ref_cache_write(input int hart, input longint unsigned line,
                                                    input longint unsigned mask,
                                                    input bit [511:0] data);
  import "DPI-C" function void blsu_ref_set_cycle(input longint cycle);
  import "DPI-C" function longint unsigned blsu_ref_amo_result(input int func,
                                                               input longint unsigned old,
                                                               input longint unsigned operand,
                                                               input int bytes);
  import "DPI-C" function void blsu_ref_sc_rule(input int hart, input int rule);
  import "DPI-C" function int blsu_rvwmo_check();

  // PROGRAM TRACES
  import "DPI-C" function int blsu_iss_open(input string path);
  import "DPI-C" function int blsu_iss_init_count();
  import "DPI-C" function void blsu_iss_init_get(input int index, output longint addr,
                                                 output longint value);
  import "DPI-C" function int blsu_iss_op_count();
  import "DPI-C" function void blsu_iss_op_get(input int index, output int is_store,
                                               output longint pc, output longint addr,
                                               output int size, output int is_signed,
                                               output longint value);

  localparam int unsigned PageBits = 12;
  localparam int unsigned PageBytes = 1 << PageBits;
  localparam int unsigned LinesPerPage = PageBytes / LineBytes;

  typedef enum int {
    PageOk          = 0,
    PagePageFault   = 1,
    PageAccessFault = 2
  } page_status_e;

  typedef enum int {
    HoldNone      = 0,
    HoldOlderDone = 1,  // every older op of the thread written back or completed
    HoldOlderIdle = 2   // every older op committed
  } hold_e;

  localparam int RemoteHart = 6;  // the other core, which writes memory behind the block
  localparam int OperandWithDispatch = -1;
  localparam int OperandRandom = -2;

  // one op of a thread program
  typedef struct {
    op_class_e       op;
    amo_func_e       func;
    mem_size_e       size;
    bit              sign;
    bit              aq;
    bit              rl;
    bit [3:0]        pred;
    bit [3:0]        succ;
    longint unsigned va;
    longint unsigned data;
    longint unsigned pc;
    bit [ImmW-1:0]   imm;
    int              base_delay;  // OperandWithDispatch, OperandRandom or cycles after dispatch
    int              data_delay;
    hold_e           hold;
    int              gap;  // idle cycles after the hold is met
    bit              trace_check;
    longint unsigned trace_value;
    int              data_after;  // program position whose writeback releases the store data, -1 none
    bit              data_add;  // the store data is the released op's value plus data
  } tb_op_t;

  // RUN STATE
  longint cycle;
  string test_name = "unnamed";
  bit failed;
  int verbose;

  function automatic void fail(string message);
    if (!failed) begin
      failed = 1;
      $display("[%0d] ERROR %0s", cycle, message);
      $display("TEST FAILED %0s: %0s", test_name, message);
      $fatal(1, "test failed");
    end
  endfunction

  function automatic void note(string message);
    $display("[%0d] %0s", cycle, message);
  endfunction

  // Seeded xorshift, so runs repeat exactly whatever the simulator does with $urandom.
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    // uniform in low..high, both included
    function int range(int low, int high);
      longint unsigned span;
      if (high <= low) return low;
      span = longint'(high) - longint'(low) + 1;
      return low + int'(next() % span);
    endfunction

    function bit chance(int per_mille);
      return range(0, 999) < per_mille;
    endfunction
  endclass

  tb_rng rng = new(1);

  // Rates are per mille, latencies in cycles.
  class tb_knobs;
    // dispatch and ROB
    int dispatch_stall = 100;
    int lane1_skip = 150;
    int base_late = 250;
    int data_late = 300;
    int late_min = 1;
    int late_max = 12;
    int commit_stall = 150;
    int commit_single = 250;
    int commit_delay = 1;  // cycles from writeback or completion to the earliest commit
    int flush_mispredict = 3;  // per thread and cycle
    int flush_interrupt = 1;
    int stale_keep = 600;  // killed ops whose late operand is still sent
  int stale_delay = -1;  // cycles from the kill to a stale operand, -1 random within the drain limit
    int flush_dispatch = 300;  // flush cycles that also present dispatch lanes
    int rob_gap = 2;
    int rob_window = 120;

    // TLB
    int tlb_entries = 6;
    int walk_min = 0;
    int walk_max = 20;

    // cache and L2
    int read_busy = 30;
    int miss_ready = 700;
    int fill_min = 3;
    int fill_max = 30;
    int evict_rate = 6;
    int l2_inval_rate = 4;
    int inval_after_own = 0;  // L2 invalidation of a line in the cycle of its ownership fill
    int notice_any_slot = 0;  // 1: strict-mode notices are not withdrawn at the end of their slot
    int bank_conflict = 0;  // 1: a read meets the write or fill of its cycle on its bank and answers busy
    int line_absent = 300;
    int line_readable = 300;

    // Command-line overrides such as +knob_fill_max=80, for reducing a failing run.
    function void read_plusargs();
      void'($value$plusargs("knob_dispatch_stall=%d", dispatch_stall));
      void'($value$plusargs("knob_lane1_skip=%d", lane1_skip));
      void'($value$plusargs("knob_base_late=%d", base_late));
      void'($value$plusargs("knob_data_late=%d", data_late));
      void'($value$plusargs("knob_late_min=%d", late_min));
      void'($value$plusargs("knob_late_max=%d", late_max));
      void'($value$plusargs("knob_commit_stall=%d", commit_stall));
      void'($value$plusargs("knob_commit_single=%d", commit_single));
      void'($value$plusargs("knob_commit_delay=%d", commit_delay));
      void'($value$plusargs("knob_flush_mispredict=%d", flush_mispredict));
      void'($value$plusargs("knob_flush_interrupt=%d", flush_interrupt));
      void'($value$plusargs("knob_stale_keep=%d", stale_keep));
      void'($value$plusargs("knob_stale_delay=%d", stale_delay));
      void'($value$plusargs("knob_flush_dispatch=%d", flush_dispatch));
      void'($value$plusargs("knob_rob_gap=%d", rob_gap));
      void'($value$plusargs("knob_rob_window=%d", rob_window));
      void'($value$plusargs("knob_tlb_entries=%d", tlb_entries));
      void'($value$plusargs("knob_walk_min=%d", walk_min));
      void'($value$plusargs("knob_walk_max=%d", walk_max));
      void'($value$plusargs("knob_read_busy=%d", read_busy));
      void'($value$plusargs("knob_miss_ready=%d", miss_ready));
      void'($value$plusargs("knob_fill_min=%d", fill_min));
      void'($value$plusargs("knob_fill_max=%d", fill_max));
      void'($value$plusargs("knob_evict_rate=%d", evict_rate));
      void'($value$plusargs("knob_l2_inval_rate=%d", l2_inval_rate));
      void'($value$plusargs("knob_inval_after_own=%d", inval_after_own));
      void'($value$plusargs("knob_notice_any_slot=%d", notice_any_slot));
      void'($value$plusargs("knob_bank_conflict=%d", bank_conflict));
      void'($value$plusargs("knob_line_absent=%d", line_absent));
      void'($value$plusargs("knob_line_readable=%d", line_readable));
    endfunction

    function void quiet_core();
      dispatch_stall = 0;
      lane1_skip = 0;
      base_late = 0;
      data_late = 0;
      commit_stall = 0;
      commit_single = 0;
      flush_mispredict = 0;
      flush_interrupt = 0;
      rob_gap = 0;
    endfunction

    function void quiet_memory();
      read_busy = 0;
      miss_ready = 1000;
      evict_rate = 0;
      l2_inval_rate = 0;
      walk_min = 0;
      walk_max = 0;
    endfunction
  endclass

  tb_knobs knobs = new();

  function automatic int size_bytes(mem_size_e size);
    return 1 << int'(size);
  endfunction

  function automatic longint unsigned sext_imm(bit [ImmW-1:0] imm);
    return longint'({{(64 - ImmW) {imm[ImmW-1]}}, imm});
  endfunction

  function automatic bit is_load(op_class_e op);
    return op == OpLoad;
  endfunction

  function automatic bit is_atomic_op(op_class_e op);
    return op inside {OpLr, OpSc, OpAmo};
  endfunction

  function automatic bit uses_data(op_class_e op);
    return op inside {OpStore, OpSc, OpAmo};
  endfunction

  function automatic bit uses_base(op_class_e op);
    return !is_fence_op(op);
  endfunction

  function automatic bit fence_orders_stores(tb_op_t op);
    return op.op == OpFence && op.pred[FenceW] && op.succ[FenceR];
  endfunction

  function automatic string order_text(tb_op_t op);
    return {op.aq ? ".aq" : "", op.rl ? ".rl" : ""};
  endfunction

  function automatic string op_text(tb_op_t op);
    case (op.op)
      OpLoad: return $sformatf("load%0d%0s va=%h", size_bytes(op.size), op.sign ? "s" : "u", op.va);
      OpStore: return $sformatf("store%0d va=%h data=%h", size_bytes(op.size), op.va, op.data);
      OpFence: return $sformatf("fence %b,%b", op.pred, op.succ);
      OpFenceTso: return "fence.tso";
      OpLr: return $sformatf("lr%0d%0s va=%h", size_bytes(op.size), order_text(op), op.va);
      OpSc: return $sformatf("sc%0d%0s va=%h data=%h", size_bytes(op.size), order_text(op), op.va, op.data);
      OpAmo: return $sformatf("amo%0s%0d%0s va=%h data=%h", op.func.name(), size_bytes(op.size), order_text(op), op.va,
                              op.data);
      default: return $sformatf("op%0d va=%h", op.op, op.va);
    endcase
  endfunction

  typedef class tb_l1;
  typedef class tb_core;
  typedef class tb_flight;

  `include "tb_memory.svh"
  `include "tb_tlb.svh"
  `include "tb_l1.svh"
  `include "tb_core.svh"
  `include "tb_env.svh"

endpackage
