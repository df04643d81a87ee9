// Tile time tests: counter wrap, time markers and SYNC_BASE, included in the tile testbench module

task automatic run_time_test(string name);
  case (name)
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
