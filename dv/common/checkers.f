rtl/common/nbk_fifo_checker.sv
dv/common/nbk_sram_checker.sv
