# TIMING MODE FOR EACH CORNER
# Each corner is timed in a mode of its own, so that the ports' virtual clock takes the tree's arrival
# at that corner. In one mode for both it has one latency: input paths are then checked for hold at
# WC against a launch at the BC tree's arrival, and output paths at BC against a capture at WC's.
# The flow sources this file before it reads the libraries, so the libraries are read here and the
# flow's own corner setup is turned off until its read_sdc, which then loads the file into each mode
# and restores the setting for the reports that loop over the corners.
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

if {![info exists ::timing_corners]} {
  set ::timing_corners $::env(CORNERS)
  set ::flow_lib_files $::env(LIB_FILES)
  set ::env(CORNERS) {}
  set ::env(LIB_FILES) {}

  foreach corner $::timing_corners {
    foreach file $::env(${corner}_LIB_FILES) {
      read_liberty $file
    }
  }
  foreach corner $::timing_corners {
    set_mode $corner
    define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
  }

  rename read_sdc flow_read_sdc
  proc read_sdc {args} {
    set ::env(CORNERS) $::timing_corners
    set ::env(LIB_FILES) $::flow_lib_files
    foreach corner $::timing_corners {
      set_mode $corner
      flow_read_sdc {*}$args
      if {[info exists ::env(MODE_SETUP_TCL)] && $::env(MODE_SETUP_TCL) ne ""} {
        source $::env(MODE_SETUP_TCL)
      }
    }
  }
}
