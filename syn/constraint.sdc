current_design ag_top

set clk_name   core_clock
set clk_period 3125

create_clock -name $clk_name -period $clk_period [get_ports clk_i]

# PORT DELAYS
# The lane ports face the PHY's own launch and capture flops, which sit beside the adapter with only wire
# between, so the PHY is given 20% of the period. Every other port (APB, sideband, AXI, stream, coherence,
# time) faces fabric logic in the neighbouring block, which is given 40% for its own gates and wire.
# The lane figures are set last and replace the general ones on those ports.
set lane_share  0.20
set other_share 0.40

# The shortest external path is taken as a neighbouring flop's clock-to-output with little wire (5%), and
# outputs assume capture flops with no hold requirement.
set min_share 0.05

set data_inputs [all_inputs -no_clocks]
set lane_inputs [get_ports lane_rx_i*]
set lane_outputs [get_ports lane_tx_o*]

set_input_delay -max [expr {$clk_period * $other_share}] -clock $clk_name $data_inputs
set_input_delay -min [expr {$clk_period * $min_share}] -clock $clk_name $data_inputs
set_output_delay -max [expr {$clk_period * $other_share}] -clock $clk_name [all_outputs]
set_output_delay -min 0 -clock $clk_name [all_outputs]

set_input_delay -max [expr {$clk_period * $lane_share}] -clock $clk_name $lane_inputs
set_input_delay -min [expr {$clk_period * $min_share}] -clock $clk_name $lane_inputs
set_output_delay -max [expr {$clk_period * $lane_share}] -clock $clk_name $lane_outputs
set_output_delay -min 0 -clock $clk_name $lane_outputs

# PORT LOADS
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# RESET EXCEPTIONS
# The reset input is asynchronous and only reaches the synchronizer's asynchronous pins.
# The synchronized reset fans out to every flop with no buffer tree before placement, so recovery and
# removal checks are left out here to time data pins only. They must be restored once the reset tree
# is built.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]
