# Hit buffer banks side by side under the top edge, pins facing the logic
set sram_master RM_IHPSG13_1P_1024x64_c2_bm_bist
set sram_x {40.0 900.0}
set sram_y $::env(NBK_SRAM_Y)

set sram_names {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] eq $sram_master} {
    lappend sram_names [$inst getName]
  }
}
set sram_names [lsort $sram_names]
if {[llength $sram_names] != [llength $sram_x]} {
  error "expected [llength $sram_x] instances of $sram_master, found [llength $sram_names]"
}

foreach name $sram_names x $sram_x {
  place_macro -macro_name $name -location [list $x $sram_y] -orientation R0
}
