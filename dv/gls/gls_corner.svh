// Two corner tests read the miss table's and the atomic unit's internal state, which the netlist does not keep
task automatic run_corner_test(string name, output bit found);
  found = 1;
  case (name)
    "miss_all_alloc": fail("miss_all_alloc reads the miss table's allocation vector, which the netlist does not keep");
    "atomic_kill_armed": fail("atomic_kill_armed reads the atomic unit's hold flop, which the netlist does not keep");
    "csr_clear_event": fail("csr_clear_event is left out of the gate-level build with the other corner tests");
    default: found = 0;
  endcase
endtask
