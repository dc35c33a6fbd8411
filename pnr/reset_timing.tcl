# Time the synchronized reset from clock tree synthesis on

# Placement has buffered the synchronized reset by now, so the exception that
# the constraints hold until then is taken back, and the clock tree's repair
# and every later report see recovery, removal and its data paths.
set reset_register {}
foreach cell [all_registers -cells] {
  if {[string match {u_reset_sync[./]sync_second*} [get_full_name $cell]]} {
    lappend reset_register $cell
  }
}
if {[llength $reset_register] != 1} {
  error "reset_timing: expected one reset synchronizer output register, found [llength $reset_register]"
}
unset_path_exceptions -from $reset_register
puts "reset_timing: paths from [get_full_name $reset_register] are timed"
