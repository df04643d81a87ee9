# Elaboration check for one build: yosys -c syn/elab.tcl, with ELAB_F (file
# list) and ELAB_TOP (top module) in the environment
yosys -import

set file_list $::env(ELAB_F)
set top $::env(ELAB_TOP)

# SRAM macros as black boxes
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
foreach macro {RM_IHPSG13_1P_1024x64_c2_bm_bist} {
  read_liberty -lib $sram_dir/${macro}_typ_1p20V_25C.lib
}

read_slang -D SYNTHESIS -f $file_list --top $top
hierarchy -check -top $top
yosys proc
flatten

# Latches
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Combinational loops, undriven and multiply driven nets
check -assert
