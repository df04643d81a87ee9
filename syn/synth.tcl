# The flow's synthesis script, mapped with syn/abc.script

# The flow picks its ABC script from ABC_AREA alone and has no setting for
# another one, so we replace the path as soon as its preamble sets the ABC
# arguments.
proc nbk_abc_script {variable element operation} {
  upvar #0 abc_args arguments
  set index [lsearch -exact $arguments -script]
  if {$index >= 0} {
    lset arguments [expr {$index + 1}] $::env(NBK_ABC_SCRIPT)
    puts "ABC script $::env(NBK_ABC_SCRIPT)"
  }
}
trace add variable ::abc_args write nbk_abc_script

source $::env(SCRIPTS_DIR)/synth.tcl
