# Elaboration check of one build of a top level (yosys -c syn/elab.tcl)
#
# Environment: FLOW_HOME, ELAB_PARAMS (NAME=VALUE pairs), ELAB_RTLIL, the
# file that receives the elaborated design, and optionally ELAB_TOP and
# ELAB_LIST (tkv_top and rtl/tkv_rtl.f unless set).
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
set top tkv_top
set file_list rtl/tkv_rtl.f
if {[info exists ::env(ELAB_TOP)]} {
  set top $::env(ELAB_TOP)
}
if {[info exists ::env(ELAB_LIST)]} {
  set file_list $::env(ELAB_LIST)
}
yosys read_slang -D SYNTHESIS -F $root/$file_list --top $top {*}$overrides
yosys hierarchy -check -top $top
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
