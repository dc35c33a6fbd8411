# M4 obstruction of the register file macros, widened to the whole macro

# The register file macros leave M4 open for 0.1 um along either side, and
# their M4 power rails start 0.048 um in, level with some of the pins. The
# router then lands those pins from inside that strip and ends wires too close
# to the rails (some 3,400 M4 spacing faults in the first layout of the
# stateful stage, and more with a route blockage over the strip). We widen
# the macros' own M4 obstruction to the whole macro, as the SRAM macros'
# already is, so that the router reaches the pins from outside, as it does on
# those.
set layer [[ord::get_db_tech] findLayer M4]
set widened 0
foreach library [[ord::get_db] getLibs] {
  foreach master [$library getMasters] {
    if {![string match fakeregfile_* [$master getName]]} {
      continue
    }
    odb::dbBox_create $master $layer 0 0 [$master getWidth] [$master getHeight]
    incr widened
  }
}
puts "regfile_access: M4 obstruction widened on $widened register file macro kinds"
