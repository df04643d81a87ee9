// Check counting and the closing line shared by every testbench
package nbk_tb_pkg;

  int unsigned check_count = 0;
  int unsigned error_count = 0;
  int unsigned error_limit = 20;

  function automatic void tb_error(string message);
    error_count++;
    $display("ERROR: %0t: %s", $time, message);
    if (error_count >= error_limit) begin
      $display("TEST FAILED: stopped after %0d errors", error_count);
      $finish;
    end
  endfunction

  function automatic void tb_check(bit condition, string message);
    check_count++;
    if (!condition) tb_error(message);
  endfunction

  // A test passes only when it checked something and found nothing wrong
  function automatic void tb_finish();
    if (error_count == 0 && check_count > 0) begin
      $display("TEST PASSED: %0d checks", check_count);
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", error_count, check_count);
    end
    $finish;
  endfunction

  // Seed from +seed=N, 1 when absent
  function automatic int unsigned tb_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return seed;
  endfunction

endpackage
