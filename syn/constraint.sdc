# DSP clock 332.03 MHz; ASAP7 time unit is the picosecond
set clk_period 3012
# The product runs pclk at 200 MHz, but it may run as fast as clk_dsp, so it is timed there
set pclk_period $clk_period

# CLOCKS
set clock_port [get_ports -quiet clk_dsp]
if {[llength $clock_port] > 0} {
  create_clock -name clk_dsp -period $clk_period $clock_port
} else {
  # Combinational units are timed between virtual registers
  create_clock -name clk_dsp -period $clk_period
}
set pclk_port [get_ports -quiet pclk]
if {[llength $pclk_port] > 0} {
  create_clock -name pclk -period $pclk_period $pclk_port
}

# PORT DELAYS
# The APB ports and irq belong to pclk, every other port to clk_dsp. The ports of a variant
# top and the APB ports meet registers outside, so their setup delay is 10 percent of the
# period. A port of a unit laid out on its own can meet logic of the neighbouring unit on
# both sides, so the two units split the DSP period evenly between them, except on the
# ports of the budget table below. Hold delays are 20 ps, from the clock given below.
set dsp_share 0.5
set variant_top [string match stg_pam4rx_* [current_design]]
if {$variant_top} {
  set dsp_share 0.1
}
set apb_names {presetn paddr* psel penable pwrite pwdata* pstrb* pprot* prdata* pready pslverr irq}
set apb_inputs {}
set apb_outputs {}
if {[llength $pclk_port] > 0} {
  foreach name $apb_names {
    foreach port [get_ports -quiet $name] {
      if {[get_property $port direction] eq "input"} {
        lappend apb_inputs $port
      } else {
        lappend apb_outputs $port
      }
    }
  }
}
set dsp_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact {clk_dsp pclk} [get_full_name $port]] < 0 && [lsearch $apb_inputs $port] < 0} {
    lappend dsp_inputs $port
  }
}
set dsp_outputs {}
foreach port [all_outputs] {
  if {[lsearch $apb_outputs $port] < 0} {
    lappend dsp_outputs $port
  }
}

# CLOCK TREE LATENCY AT UNIT PORTS
# A unit laid out on its own sees the clock after its own tree, and once the trees are
# balanced at the top its neighbour's flops see it after the same latency. The port delays
# of a unit are therefore taken from the clock at one of its own flops (the first by name).
# That is the ideal edge before clock tree synthesis and the propagated latency of each
# corner after it (49 ps at the fast and up to 119 ps at the slow corner on the 140 flops of
# the loop filter). From the ideal edge every hold path from an input needed the whole
# latency in buffers, and the hold repair of the register file ran out of them. The repair
# still covers the skew between the reference flop and the others. Variant tops keep the
# ideal edge.
proc reference_pin {clock} {
  set pins {}
  foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
    lappend pins [list [get_full_name $pin] $pin]
  }
  if {[llength $pins] == 0} {
    return {}
  }
  return [list -reference_pin [lindex [lsort -index 0 $pins] 0 1]]
}
set dsp_reference {}
set apb_reference {}
if {!$variant_top && [llength $clock_port] > 0} {
  set dsp_reference [reference_pin clk_dsp]
}
if {!$variant_top && [llength $pclk_port] > 0} {
  set apb_reference [reference_pin pclk]
}

set_input_delay -clock clk_dsp -max [expr {$clk_period * $dsp_share}] {*}$dsp_reference $dsp_inputs
set_input_delay -clock clk_dsp -min 20 {*}$dsp_reference $dsp_inputs
set_output_delay -clock clk_dsp -max [expr {$clk_period * $dsp_share}] {*}$dsp_reference $dsp_outputs
set_output_delay -clock clk_dsp -min 20 {*}$dsp_reference $dsp_outputs

# PORT BUDGETS
# A port whose far end is a register, or close to one, leaves the rest of the period to the
# logic that passes through the unit on the other side. Each line gives the design, its
# port pattern, the share of the DSP period outside the design on that port, and the reason.
# The two ends of a budgeted port add up to one period.
set port_budgets {
  stg_regs_flat sw_abort 0.1 {launched by abort_q of the sequencer}
  stg_seq_flat sw_abort 0.9 {passes the commit controller to flip}
  stg_regs_flat rst_dsp_n 0.25 {10 percent at the variant top from the reset synchronizer outside, and 15 percent for the buffer tree of the reset across the receiver}
  stg_trim_lanes offset* 0.1 {launched by stage_offset of the trim tracking}
  stg_trim_lanes gain* 0.1 {launched by stage_gain of the trim tracking}
  stg_trim_track_flat stage_offset* 0.9 {passes the offset subtraction and the gain of the lane group to trimmed}
  stg_trim_track_flat stage_gain* 0.9 {passes the gain of the lane group to trimmed}
  stg_trim_lanes trimmed* 0.4 {feeds the block statistics of the trim tracking}
  stg_trim_track_flat trimmed* 0.6 {comes from offset and gain through the trim of the lane group}
  stg_regs_flat set0* 0.75 {launched by the set registers of the commit controller}
  stg_regs_flat set1* 0.75 {launched by the set registers of the commit controller}
  stg_regs_flat work_tag 0.75 {launched by the work tag register of the commit controller}
  stg_core_glue set0* 0.25 {launched by the set registers of the register file}
  stg_core_glue set1* 0.25 {launched by the set registers of the register file}
  stg_core_glue work_tag 0.25 {launched by the work tag register of the register file}
  stg_core_glue status* 0.25 {captured by the snapshot register of the register file behind its enable}
  stg_regs_flat status* 0.75 {passes the work tag multiplexer of the core glue}
  stg_core_glue event_pulse* 0.25 {captured by the sticky register of an event source of the register file}
  stg_regs_flat event_pulse* 0.75 {passes the edge logic of the core glue}
  stg_cdr_flat dec_sym* 0.1 {launched by the output register of the slicer}
  stg_cdr_flat dec_err* 0.1 {launched by the output register of the slicer}
  stg_slicer_flat out_sym* 0.9 {read by the detector sums of the clock recovery}
  stg_slicer_flat out_err* 0.9 {read by the detector sums of the clock recovery}
  stg_mlse_metrics metric* 0.9 {launched by the stage 2 register, read by the trees and the delay line}
  stg_mlse_tree metric* 0.1 {launched by the stage 2 register of the metric chunk}
  stg_mlse_line metric* 0.1 {launched by the stage 2 register of the metric chunk}
  stg_mlse_line forward_metric* 0.8 {feeds the forward recursion; the stage 2 reads pass the line as wires}
  stg_mlse_line backward_metric* 0.8 {feeds the backward recursion; the stage 2 reads pass the line as wires}
  stg_mlse_tree octet* 0.9 {launched by the stage 4 register, read by the forward and backward units}
  stg_mlse_tree edge_vector* 0.9 {launched by the stage 4 register, read by the forward and backward units}
  stg_mlse_forward metric* 0.2 {launched by a register of the metric chunk or the delay line, through the line's wires}
  stg_mlse_forward core_octet* 0.1 {launched by the stage 4 register of a tree}
  stg_mlse_forward warm_octet* 0.1 {launched by the stage 4 register of a tree}
  stg_mlse_forward warm_vector* 0.1 {launched by the stage 4 register of a tree}
  stg_mlse_backward metric* 0.2 {launched by a register of the metric chunk or the delay line, through the line's wires}
  stg_mlse_backward core_octet* 0.1 {launched by the stage 4 register of a tree}
  stg_mlse_backward ahead_octet* 0.1 {launched by the stage 4 register of a tree}
  stg_mlse_backward ahead_vector* 0.1 {launched by the stage 4 register of a tree}
}
foreach {design pattern share reason} $port_budgets {
  if {[current_design] ne $design} {
    continue
  }
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] == 0} {
    error "port budget of $design matches no port: $pattern"
  }
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -clock clk_dsp -max [expr {$clk_period * $share}] {*}$dsp_reference $port
    } else {
      set_output_delay -clock clk_dsp -max [expr {$clk_period * $share}] {*}$dsp_reference $port
    }
  }
}

if {[llength $apb_inputs] > 0} {
  set_input_delay -clock pclk -max [expr {$pclk_period / 10}] {*}$apb_reference $apb_inputs
  set_input_delay -clock pclk -min 20 {*}$apb_reference $apb_inputs
  set_output_delay -clock pclk -max [expr {$pclk_period / 10}] {*}$apb_reference $apb_outputs
  set_output_delay -clock pclk -min 20 {*}$apb_reference $apb_outputs
}

# CLOCK DOMAIN CROSSINGS
# Only synchronizer flops and handshake data meet the other domain. The data is held
# stable from the request until the acknowledge, which takes at least two destination
# cycles, so a crossing path is bounded to one DSP period instead of the clock
# relation, and it has no hold check.
if {[llength $pclk_port] > 0} {
  set_max_delay $clk_period -from [get_clocks pclk] -to [get_clocks clk_dsp]
  set_max_delay $clk_period -from [get_clocks clk_dsp] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk_dsp]
  set_false_path -hold -from [get_clocks clk_dsp] -to [get_clocks pclk]
}
