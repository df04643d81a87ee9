// Full hit buffer, buffer runs and stale epochs, included in the tile testbench module

task automatic run_buffer_test(string name);
  case (name)
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
