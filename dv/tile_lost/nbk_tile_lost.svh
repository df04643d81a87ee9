// Sync markers dropped by a full hit buffer, and the summaries after them, included in the tile testbench module

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string lost_request = "";
bit lost_finished = 0;

task automatic run_lost_test(string name);
  /*verilator no_inline_task*/
  lost_request = name;
  while (!lost_finished) @(posedge clk);
endtask

initial begin
  while (lost_request == "") @(posedge clk);
  bring_up();
  case (lost_request)
    default: fail($sformatf("unknown test %s", lost_request));
  endcase
  lost_finished = 1;
end
