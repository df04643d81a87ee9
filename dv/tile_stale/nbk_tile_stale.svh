// A fourth pending sync while the full hit buffer drops sync markers, included in the tile testbench module

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string stale_request = "";
bit stale_finished = 0;

task automatic run_stale_test(string name);
  /*verilator no_inline_task*/
  stale_request = name;
  while (!stale_finished) @(posedge clk);
endtask

initial begin
  while (stale_request == "") @(posedge clk);
  bring_up();
  case (stale_request)
    default: fail($sformatf("unknown test %s", stale_request));
  endcase
  stale_finished = 1;
end
