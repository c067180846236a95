# Barrage-NC top constraints

# Core clock
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk]

# Port groups
set socket_inputs [get_ports {sl_rx_valid sl_rx_flit*}]
set fabric_inputs [get_ports {fab0_rx_valid fab0_rx_flit* fab1_rx_valid fab1_rx_flit*}]
set apb_inputs [get_ports {psel penable pwrite paddr* pwdata* pstrb*}]
set socket_outputs [get_ports {sl_tx_valid sl_tx_flit*}]
set fabric_outputs [get_ports {fab0_tx_valid fab0_tx_flit* fab1_tx_valid fab1_tx_flit*}]
set apb_outputs [get_ports {prdata* pready pslverr}]
set irq_outputs [get_ports {irq_err}]

# Socket link and fabric inputs
# The link agent and the packet layer capture these in a flop at the port,
# behind at most a load enable or one AND gate. The partner can therefore
# have 60% of the cycle for its own flop and the route to the block.
set_input_delay -max [expr {0.60 * $clock_period}] -clock clk $socket_inputs
set_input_delay -max [expr {0.60 * $clock_period}] -clock clk $fabric_inputs

# APB inputs
# The register decode starts at these pins, so the bridge keeps to 30% of
# the cycle, as in the unit runs.
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk $apb_inputs

# Reset input
# The reset comes from a synchronizer flop in the same clock domain and is
# timed like a data input. It gets the APB budget, since it passes gates to
# the control flops and to pready in the cycle it arrives.
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk [get_ports rst_n]

# Socket link and fabric outputs
# Every flit and valid bit leaves straight from a flop, so the partner has
# 60% of the cycle for the route and its own input flop.
set_output_delay -max [expr {0.60 * $clock_period}] -clock clk $socket_outputs
set_output_delay -max [expr {0.60 * $clock_period}] -clock clk $fabric_outputs

# APB and interrupt outputs
# The read data and the interrupt leave from flops (pready through one AND
# with the reset), and the bridge needs half the cycle for its read mux.
set_output_delay -max [expr {0.50 * $clock_period}] -clock clk $apb_outputs
set_output_delay -max [expr {0.50 * $clock_period}] -clock clk $irq_outputs

# Minimum delays
# An input can change at the clock edge itself, and an output must keep its
# value until the edge, as if the partner flop had no clock to output delay,
# hold time or route. The timing script checks hold against these at both
# corners.
set all_data_inputs [concat $socket_inputs $fabric_inputs $apb_inputs [get_ports rst_n]]
set_input_delay -min 0 -clock clk $all_data_inputs
set_output_delay -min 0 -clock clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $all_data_inputs
set_load 3.898 [all_outputs]
