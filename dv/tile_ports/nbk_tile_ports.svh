// Port test modes and error counters under injected bit flips, included in the tile testbench module

task automatic run_ports_test(string name);
  case (name)
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
