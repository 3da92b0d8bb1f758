// The fair-share tests read the issue unit's internal state, which the netlist does not keep
task automatic run_fair_test(string name, output bit found);
  found = 1'b0;
  if (name.substr(0, 4) == "fair_") begin
    found = 1'b1;
    fail($sformatf("%0s reads the issue unit's internal state, which the netlist does not keep", name));
  end
endtask
