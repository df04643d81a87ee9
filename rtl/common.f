+incdir+rtl/include
rtl/common/nbk_sync_2ff.v
rtl/common/nbk_reset_sync.v
rtl/common/nbk_fifo.v
rtl/common/nbk_sram_sp_1024x64.v
rtl/common/nbk_crc8.v
