+incdir+rtl/include
rtl/link/nbk_8b10b_enc.v
rtl/link/nbk_8b10b_dec.v
rtl/link/nbk_prbs7.v
rtl/link/nbk_phase_picker.v
rtl/link/nbk_word_align.v
rtl/link/nbk_link_lock.v
rtl/link/nbk_kgroup_extract.v
rtl/link/nbk_deframer.v
rtl/link/nbk_prbs_check.v
rtl/link/nbk_link_rx.v
rtl/link/nbk_link_tx.v
