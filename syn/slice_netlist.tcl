# =============================================================================
# slice_netlist.tcl : Slice glue and unit wrappers for the hold check
# =============================================================================

yosys -import

set root   $::env(CRW_ROOT)
set out    $::env(SLICE_NETLIST_DIR)
set units  $::env(SLICE_UNITS)
set libs   $::env(SLICE_LIBS)
set dfflib $::env(SLICE_DFF_LIB)

# =============================================================================
# Sources
# =============================================================================

proc file_list { root name } {
  set files {}
  set handle [open $root/$name r]
  foreach line [split [read $handle] \n] {
    set line [string trim $line]
    if {$line eq "" || [string match //* $line]} {
      continue
    }
    if {[regexp {^-f\s+(\S+)} $line -> nested]} {
      lappend files {*}[file_list $root $nested]
    } else {
      lappend files $root/$line
    }
  }
  close $handle
  return $files
}

# The RTL modules inside each wrapper, in the order they are instantiated
proc wrapped_modules { root unit } {
  set handle [open $root/syn/crw_${unit}_layout.sv r]
  set text [read $handle]
  close $handle
  set modules [regexp -all -inline -line {^\s+(crw_\w+)\s*(?:#|u_\w+\s*\()} $text]
  set names {}
  foreach {match name} $modules {
    lappend names $name
  }
  if {[llength $names] == 0} {
    error "slice_netlist.tcl: syn/crw_${unit}_layout.sv instantiates no RTL module"
  }
  return $names
}

set sources [file_list $root rtl/crw_hn.f]
lappend sources $root/syn/asap7_macros_bb.v $root/syn/crw_slice_layout.sv

set tops [list --top crw_slice_layout]
set inner {}
foreach unit $units {
  lappend sources $root/syn/crw_${unit}_layout.sv
  lappend tops --top crw_${unit}_layout
  lappend inner {*}[wrapped_modules $root $unit]
}
set inner [lsort -unique $inner]

# The reader is the flow's, with hierarchy kept, so ports are flattened as in
# the unit netlists
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions {*}$tops {*}$sources

# =============================================================================
# Units as black boxes
# =============================================================================

# Elaborated modules are named after their instance path, for example
# crw_tag$crw_slice_layout.u_slice.u_tag
foreach module $inner {
  blackbox "${module}\$*"
}
yosys proc
opt_clean -purge

set handle [open $out/inner_modules.txt w]
puts $handle [join $inner \n]
close $handle

select -none
foreach unit $units {
  select -add crw_${unit}_layout
}
write_json -selected $out/wrappers.json
select -clear

# =============================================================================
# Slice glue
# =============================================================================

# Logic that belongs to no unit (crw_slice, crw_trk and crw_dat around their
# parts) is mapped to WC cells, so its paths can be timed between the units
hierarchy -top crw_slice_layout
synth -top crw_slice_layout -flatten
chformal -remove
opt -purge

set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}

dfflibmap -liberty $dfflib {*}$dont_use
opt
setundef -zero
abc -D 2500 {*}$lib_args {*}$dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

tee -o $out/glue_stat.txt stat {*}$lib_args

# The cell libraries give the glue cells their pin directions in the JSON
foreach lib $libs {
  read_liberty -lib $lib
}
write_json $out/slice_glue.json
