// Chip reset and soft link reset of one port in mid-traffic, included in the tile testbench module

task automatic run_resets_test(string name);
  case (name)
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
