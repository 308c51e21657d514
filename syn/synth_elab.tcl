# Elaborates a top with its repeated units as separate modules and writes one netlist for the flow
yosys -import
set top $::env(SYN_TOP)
set files $::env(SYN_FILES)
set keep $::env(SYN_KEEP)
set params {}
dict for {key value} $::env(SYN_PARAMS) {
  lappend params -G $key=$value
}
set slang_args [list -D SYNTHESIS --ignore-assertions {*}$files]

# Header parameters of a module as {name type} pairs, read from its source
proc header_params {module files} {
  foreach file $files {
    set source [open $file r]
    set text [read $source]
    close $source
    if {![regexp -indices "\\mmodule\\s+$module\\M" $text start]} {
      continue
    }
    set header [string range $text [lindex $start 0] [string first ");" $text [lindex $start 0]]]
    set result {}
    foreach {-> type name} [regexp -all -inline {(?n)^\s*parameter\s+([\w\s\[\]:+-]+)\s(\w+)\s*=} $header] {
      lappend result $name [string trim $type]
    }
    return $result
  }
  error "module $module not found"
}

# A cell parameter as a -G value of its declared type
proc param_value {type module cell name} {
  if {[regexp {^int} $type]} {
    return [rtlil::get_param -int \\$module \\$cell \\$name]
  }
  set bits [rtlil::get_param \\$module \\$cell \\$name]
  set width [string length $bits]
  if {[regexp {^(bit|logic)} $type]} {
    return "$width'b$bits"
  }
  return "$type'($width'b$bits)"
}

# MACROS
foreach lib $::env(SYN_MACRO_LIBS) {
  yosys read_liberty -lib $lib
}

# TOP WITH THE KEPT UNITS AS BLACK BOXES
set blackboxes {}
foreach module $keep {
  lappend blackboxes --blackboxed-module $module
}
yosys read_slang {*}$slang_args --top $top {*}$params {*}$blackboxes

# ONE MODULE PER PARAMETER SET OF EACH KEPT UNIT
set kept {}
foreach module $keep {
  if {![llength [tee -q -s result.string select -list t:$module]]} {
    continue
  }
  set header [header_params $module $files]
  set groups [dict create]
  foreach path [tee -q -s result.string select -list t:$module] {
    lassign [split $path /] parent cell
    set overrides {}
    dict for {name type} $header {
      lappend overrides -G "$name=[param_value $type $parent $cell $name]"
    }
    dict lappend groups $overrides [string map {[ \\[ ] \\] * \\* ? \\?} $path]
  }
  set index 0
  dict for {overrides paths} $groups {
    set name $module
    if {[dict size $groups] > 1} {
      set name ${module}_$index
    }
    yosys log "$name: $overrides, [llength $paths] instances"
    if {[llength [tee -q -s result.string select -list =A:blackbox =$module %i]]} {
      yosys delete =$module
    }
    yosys read_slang {*}$slang_args --top $module {*}$overrides
    if {$name ne $module} {
      yosys rename $module $name
    }
    # Drop what the black-box import copied, localparams included
    set unset {}
    foreach {-> param} [regexp -all -inline {parameter \\(\S+)} [tee -q -s result.string dump [lindex $paths 0]]] {
      lappend unset -unset $param
    }
    yosys setparam -type $name {*}$unset {*}$paths
    incr index
    lappend kept $name
  }
}

yosys setattr -mod -set keep_hierarchy 1 {*}$kept
yosys hierarchy -check -top $top

# Wires of the top named in SYN_OBSERVE keep their names through synthesis, so that a
# gate-level testbench can still reach them
if {[info exists ::env(SYN_OBSERVE)]} {
  foreach wire $::env(SYN_OBSERVE) {
    yosys select -assert-count 1 $top/w:$wire
    yosys setattr -set keep 1 $top/w:$wire
  }
}
# The Verilog writer has no form for a bitwise mux
yosys simplemap t:\$bwmux

# Of the attributes only keep is written, so that register copies survive opt_merge in the flow
set unset {}
foreach name {src hdlname top full_case parallel_case keep_hierarchy} {
  lappend unset -unset $name
}
yosys setattr -mod {*}$unset
yosys setattr {*}$unset
yosys write_verilog $::env(SYN_OUT)
puts "kept [join $kept { }]"
