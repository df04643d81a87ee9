// Check macros: a failing check prints its source line
`ifndef NBK_TB_SVH
`define NBK_TB_SVH

`define NBK_CHECK(condition, message) \
  nbk_tb_pkg::tb_check((condition), $sformatf("%s:%0d: %s", `__FILE__, `__LINE__, message))

`define NBK_CHECK_EQ(actual, expected, what) \
  nbk_tb_pkg::tb_check((actual) === (expected), $sformatf("%s:%0d: %s is 'h%0h, expected 'h%0h", \
      `__FILE__, `__LINE__, what, actual, expected))

`define NBK_ERROR(message) \
  nbk_tb_pkg::tb_error($sformatf("%s:%0d: %s", `__FILE__, `__LINE__, message))

`define NBK_FINISH nbk_tb_pkg::tb_finish()

`endif
