# Bracketed instance names before read_spef
#
# CTS names the phase trees' buffers after their clock bits, such as
# clkbuf_0_clk_phase[0], and the database keeps those brackets bare.
# write_spef escapes them, and read_spef then finds neither these buffers nor
# the parasitics of their nets, so we escape such names in memory first.
proc nbk_escape_instance_brackets {} {
  foreach inst [[ord::get_db_block] getInsts] {
    set name [$inst getName]
    if {[regexp {(^|[^\\])[][]} $name]} {
      if {![$inst rename [regsub -all {([][])} $name {\\\1}]]} {
        error "instance $name could not be renamed to match the SPEF"
      }
    }
  }
}
