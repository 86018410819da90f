# =============================================================================
# share_slices.tcl : one slice module for every slice instance
# =============================================================================

# The reader names a module after each instance path, so the eight slices
# arrive as eight copies. Each copy is checked against slice 0 after the
# instance index and the reader's serial numbers are taken out of every name,
# then its instance is retyped to slice 0 and the copies drop out.

proc slice_text { index } {
  set file $::env(OBJECTS_DIR)/slice_$index.rtlil
  yosys select -none
  yosys select "=*.g_slice?$index?.*"
  yosys write_rtlil -selected $file
  yosys select -clear
  set handle [open $file r]
  set text [read $handle]
  close $handle
  file delete $file
  regsub -all "g_slice\\\[$index\\\]" $text {g_slice[0]} text
  regsub -all {\$[0-9]+} $text {$#} text
  return $text
}

set slice_types [lsort [tee -q -s result.string select -list-mod {=crw_slice$*}]]
set num_slices [llength $slice_types]
if { $num_slices < 2 } {
  error "share_slices.tcl: expected several slice modules, found $num_slices"
}

set shared_type [lindex $slice_types 0]
if { ![string match {*.g_slice\[0\].u_slice} $shared_type] } {
  error "share_slices.tcl: unexpected slice module $shared_type"
}

set reference [slice_text 0]
puts "share_slices.tcl: slice 0 text is [string length $reference] characters"

for { set index 1 } { $index < $num_slices } { incr index } {
  if { [slice_text $index] ne $reference } {
    error "share_slices.tcl: slice $index differs from slice 0"
  }
}

# Retype every slice instance to the slice 0 module
foreach type [lrange $slice_types 1 end] {
  chtype -map $type $shared_type
}

hierarchy -top $::env(DESIGN_NAME)
puts "share_slices.tcl: $num_slices slice instances share $shared_type"
