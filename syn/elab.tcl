# Elaboration check of one build of tkv_top (yosys -c syn/elab.tcl)
#
# Environment: FLOW_HOME, ELAB_PARAMS (NAME=VALUE pairs) and ELAB_RTLIL, the
# file that receives the elaborated design.
set root [file dirname [file dirname [file normalize [info script]]]]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set rtlil $::env(ELAB_RTLIL)

# Every macro with a simulation model is read as a black box from its Liberty file
set macros [lsort [glob -directory $root/rtl/models -tails *.sv]]
if {[llength $macros] == 0} {
  error "no macro models in rtl/models"
}
foreach model $macros {
  yosys read_liberty -lib $lib_dir/[file rootname $model].lib
}

set overrides {}
foreach param $::env(ELAB_PARAMS) {
  lappend overrides -G $param
}
yosys read_slang -D SYNTHESIS -F $root/rtl/tkv_rtl.f --top tkv_top {*}$overrides
yosys hierarchy -check -top tkv_top
yosys proc

yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_*
yosys stat

# read_slang drives a variable that nothing assigns with a constant x through
# a $buf cell, so check cannot see it as undriven. We look for those cells in
# the RTLIL instead.
yosys write_rtlil $rtlil
set undriven {}
set in_buf 0
set fh [open $rtlil r]
while {[gets $fh line] >= 0} {
  if {[regexp {^\s*cell \$buf } $line]} {
    set in_buf 1
  } elseif {[regexp {^\s*end$} $line]} {
    set in_buf 0
  } elseif {$in_buf && [regexp {^\s*connect \\A .*[0-9]+'[01]*x} $line]} {
    set in_buf 2
  } elseif {$in_buf == 2 && [regexp {^\s*connect \\Y (.*)$} $line -> net]} {
    lappend undriven $net
  }
}
close $fh
if {[llength $undriven] > 0} {
  error "undriven variables: [join $undriven {, }]"
}
