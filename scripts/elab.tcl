# Elaboration checks: no latch outside the clock-gate wrapper, no combinational
# loop, no multiply driven and no undriven net.
#
# KN_ELAB_FILES lists the .f files, KN_ELAB_TOP names the top module,
# KN_ELAB_PARAMS its parameters and KN_ELAB_BLACKBOX the modules left as black
# boxes. With no top, every module that nothing instantiates is elaborated with
# its default parameters, which is how the primitives are checked.
yosys -import

set top $::env(KN_ELAB_TOP)
set read_args {}
foreach file_list $::env(KN_ELAB_FILES) {
  lappend read_args -f $file_list
}
if {$top ne ""} {
  lappend read_args --top $top
}
# Top parameters as NAME=VALUE words
if {[info exists ::env(KN_ELAB_PARAMS)]} {
  foreach param $::env(KN_ELAB_PARAMS) {
    lappend read_args -G $param
  }
}
# Modules read by a build of their own are kept as black boxes here
if {[info exists ::env(KN_ELAB_BLACKBOX)]} {
  foreach module $::env(KN_ELAB_BLACKBOX) {
    lappend read_args --blackboxed-module $module
  }
}
read_slang --ignore-assertions {*}$read_args

if {$top ne ""} {
  hierarchy -check -top $top
} else {
  setattr -mod -unset top *
  hierarchy -check
}
yosys proc

# The latch of the clock-gate model is intended
select -assert-none {t:$dlatch} {t:$adlatch} %u {t:$dlatchsr} %u {t:$sr} %u kn_clk_gate %d

# Loops and conflicting drivers
check -assert

# The frontend ties an undriven net to x, which becomes a module-level connection
# to x once the buffers are cleaned away.
opt_clean
set dump_file [file join $::env(KN_ELAB_DIR) elab.il]
tee -q -o $dump_file dump
set module ""
set undriven {}
set dump [open $dump_file r]
while {[gets $dump line] >= 0} {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^  connect (\S+) (.*)$} $line -> wire value] && [regexp {[0-9]+'[01]*x} $value]} {
    lappend undriven "$module $wire"
  }
}
close $dump
if {[llength $undriven] > 0} {
  foreach entry $undriven {
    log -stderr "undriven: $entry"
  }
  error "[llength $undriven] undriven nets"
}
log "elaboration checks passed"
