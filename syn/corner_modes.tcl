# One timing mode per corner

# Copy the constraints just read, because the first new mode takes the place of the default one and
# starts empty
set corner_constraints [file join $::env(OBJECTS_DIR) corner_modes.sdc]
write_sdc -no_timestamp $corner_constraints

# Read the libraries of the other corners beside those of the first
set first_corner [lindex $::env(PNR_CORNERS) 0]
foreach corner [lrange $::env(PNR_CORNERS) 1 end] {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty $lib
  }
}

# Give each corner its own mode and scene
foreach corner $::env(PNR_CORNERS) {
  set mode [string tolower $corner]
  set_mode $mode
  read_sdc $corner_constraints
}
foreach corner $::env(PNR_CORNERS) {
  define_scene $corner -mode [string tolower $corner] -liberty $::env(${corner}_LIB_FILES)
}

# Set the wire values again, so that they hold for the new scenes too
source $::env(PLATFORM_DIR)/setRC.tcl

# Name the scenes as the flow's corners, which its reports of this step loop over
set ::env(CORNERS) $::env(PNR_CORNERS)

# Leave the first corner's mode current, because the flow writes the constraints of that mode
set_mode [string tolower $first_corner]
