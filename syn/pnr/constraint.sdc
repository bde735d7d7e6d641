current_design $::env(DESIGN_NAME)

set clk_name   core_clock
set clk_period 3125

create_clock -name $clk_name -period $clk_period [get_ports clk_i]

proc env_list { name } {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return {}
}

# PORT DELAYS
# A port between units faces a register or a few gates in the neighbouring unit, so each side is given 40%
# of the period, as the whole-design constraints give the fabric. Ports on the PHY side (PNR_PHY_PORTS) face
# the PHY's own flops with only wire between and are given 20%.
set other_share 0.40
set phy_share   0.20

# The earliest arrival is a neighbouring flop's clock-to-output with little wire, and outputs are taken to
# face capture flops with no hold requirement.
set min_share 0.05

set data_inputs [all_inputs -no_clocks]

set_input_delay -max [expr {$clk_period * $other_share}] -clock $clk_name $data_inputs
set_input_delay -min [expr {$clk_period * $min_share}] -clock $clk_name $data_inputs
set_output_delay -max [expr {$clk_period * $other_share}] -clock $clk_name [all_outputs]
set_output_delay -min 0 -clock $clk_name [all_outputs]

foreach pattern [env_list PNR_PHY_PORTS] {
  foreach port [get_ports $pattern] {
    if {[get_property $port direction] == "input"} {
      set_input_delay -max [expr {$clk_period * $phy_share}] -clock $clk_name $port
    } else {
      set_output_delay -max [expr {$clk_period * $phy_share}] -clock $clk_name $port
    }
  }
}

# PICK HANDSHAKE
# The stream valid and message leave ag_proto, pass ag_arb to ag_flit, and the ready returns the same way
# within one cycle. A port of PNR_CHAIN_PORTS is given as PATTERN:TIME, the time in ps after the clock edge
# at which the handshake crosses that boundary. An input arrives then, and an output must be there by then.
# The same form gives an earlier arrival to an input that comes straight from a neighbour's flop.
foreach entry [env_list PNR_CHAIN_PORTS] {
  lassign [split $entry :] pattern time
  foreach port [get_ports $pattern] {
    if {[get_property $port direction] == "input"} {
      set_input_delay -max $time -clock $clk_name $port
    } else {
      set_output_delay -max [expr {$clk_period - $time}] -clock $clk_name $port
    }
  }
}

# PORT LOADS
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# RESET
# A unit's rst_ni comes from the synchronizer flop in ag_top, so it is timed as an input like any other and
# recovery and removal are checked at every asynchronous pin of the built reset tree. Only the synchronizer
# itself takes the external reset (PNR_ASYNC_PORTS), which is asserted at any time and released through its
# two flops, so paths from that port are not timed.
foreach pattern [env_list PNR_ASYNC_PORTS] {
  set_false_path -from [get_ports $pattern]
}
