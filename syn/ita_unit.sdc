# Timing constraints of one unit synthesized alone (make synth UNIT=<module>); times in
# picoseconds, ASAP7. Every input port named like a clock gets its domain's clock: names with
# "ctrl" the control clock (200 MHz), names with "port", "cpu", "wr" or "rd" other than the core
# the port clock (390.625 MHz), every other clock port the core clock (625 MHz). Data ports get
# 30 percent of the core period as maximum input and output delay against the unit's first
# core clock (or its first clock when it has none), as at the top level; ports of a unit's
# other domains are thereby held to the core period, stricter than they need.

set core_period 1600
set port_period 2560
set ctrl_period 5000
set io_fraction 0.3

set clock_ports {}
set io_clock ""
foreach clk_port [get_ports -quiet *clk*] {
  set name [get_name $clk_port]
  set clock_name [string map {[ _ ] {}} $name]
  if {[string match *ctrl* $name]} {
    set period $ctrl_period
  } elseif {[regexp {port|cpu|wr_clk|rd_clk} $name]} {
    set period $port_period
  } else {
    set period $core_period
    if {$io_clock eq ""} {
      set io_clock $clock_name
    }
  }
  create_clock -name $clock_name -period $period $clk_port
  lappend clock_ports $clk_port
}
if {[llength $clock_ports] == 0} {
  error "ita_unit.sdc: the unit has no clock port"
}
if {$io_clock eq ""} {
  set io_clock [get_name [lindex [all_clocks] 0]]
}

# Crossings between the unit's clocks go through the common cells, as at the top level: a max
# delay of the smaller period on the data path alone (clock latency ignored), no hold check
# between asynchronous clocks.
foreach from_clock [all_clocks] {
  foreach to_clock [all_clocks] {
    if {$from_clock eq $to_clock} {
      continue
    }
    set limit [expr {min([get_property $from_clock period], [get_property $to_clock period])}]
    set_max_delay $limit -ignore_clock_latency -from $from_clock -to $to_clock
    set_false_path -hold -from $from_clock -to $to_clock
  }
}

# Resets enter the unit already synchronized. Before placement (make synth) they are unbuffered
# and not timed; after placement (make pnr, which sets ITA_PNR) they get the input delay of the
# data ports.
set reset_ports [get_ports -quiet *rst_n*]
set time_resets [info exists ::env(ITA_PNR)]
if {[llength $reset_ports] > 0 && !$time_resets} {
  set_false_path -from $reset_ports
}

# Interface delays. A unit's ports connect, at the top level, to registers of other units on the
# same clock tree, so every input and output delay is taken from the clock's arrival at a
# register of this unit (the reference pin; after clock-tree synthesis its propagated latency,
# before it zero) rather than from the ideal edge at the clock port: against the ideal edge, a
# minimum input delay of 0 meets the unit's whole clock insertion delay (about 100 ps at BC,
# 300 to 400 ps at WC) at every input register, and hold repair buries every input under a
# chain of delay buffers that the top level never needs. Minimum delays: inputs 0 (a launching
# register with no clock-to-output credit), outputs 0 (a receiving register with zero hold
# time). The clock skew between this unit's registers and those of its neighbours is not
# modelled here; it belongs to the top level's clock tree.
set delay [expr {$core_period * $io_fraction}]
set min_input_delay 0
set min_output_delay 0
set data_inputs {}
foreach in_port [all_inputs] {
  if {[lsearch -exact $clock_ports $in_port] < 0
      && ($time_resets || [lsearch -exact $reset_ports $in_port] < 0)} {
    lappend data_inputs $in_port
  }
}
set ref_pins [all_registers -clock_pins -clock [get_clocks $io_clock]]
if {[llength $ref_pins] == 0} {
  error "ita_unit.sdc: no register of clock $io_clock to reference the interface delays to"
}
set ref_pin [lindex $ref_pins 0]
if {[llength $data_inputs] > 0} {
  set_input_delay -max $delay -clock [get_clocks $io_clock] -reference_pin $ref_pin $data_inputs
  set_input_delay -min $min_input_delay -clock [get_clocks $io_clock] -reference_pin $ref_pin \
      $data_inputs
}
if {[llength [all_outputs]] > 0} {
  set_output_delay -max $delay -clock [get_clocks $io_clock] -reference_pin $ref_pin \
      [all_outputs]
  set_output_delay -min $min_output_delay -clock [get_clocks $io_clock] -reference_pin $ref_pin \
      [all_outputs]
}
