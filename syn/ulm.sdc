# CLOCK
set period 2083
create_clock -name clk -period $period [get_ports clk]

# DIGITIZER PORTS
# The digitizers launch from their own flip-flops and the wires cross the macro area, so a quarter of
# the period goes to the route. The minimum is the fast-corner clock-to-output of such a flip-flop.
set_input_delay -clock clk -max 520 [get_ports {port_hits port_tag port_parity}]
set_input_delay -clock clk -min 20 [get_ports {port_hits port_tag port_parity}]

# The strobe comes from the same timing distribution as the digitizer ports and gets the same budget.
set_input_delay -clock clk -max 520 [get_ports bx_strobe]
set_input_delay -clock clk -min 20 [get_ports bx_strobe]

# COMMAND AND CONTROL INPUTS
# The command line is retimed by a pad flip-flop placed next to the block.
set_input_delay -clock clk -max 400 [get_ports cmd_in]
set_input_delay -clock clk -min 20 [get_ports cmd_in]

# The chip id straps are static in operation. They are still timed, as if launched from the pad ring.
set_input_delay -clock clk -max 400 [get_ports chip_id]
set_input_delay -clock clk -min 20 [get_ports chip_id]

# The reset leaves a synchronizer outside the block. A short budget leaves room for its buffer tree.
set_input_delay -clock clk -max 300 [get_ports rst_n]
set_input_delay -clock clk -min 20 [get_ports rst_n]

# The sink derives its ready from a FIFO level through a few gates, so it arrives late.
set_input_delay -clock clk -max 700 [get_ports m_axis_tready]
set_input_delay -clock clk -min 30 [get_ports m_axis_tready]

# READOUT OUTPUTS
# The stream sink registers every signal after a short route and its FIFO write decode. The negative
# minimum asks for 10 ps of hold margin at the sink's flip-flops.
set_output_delay -clock clk -max 600 [get_ports {m_axis_tdata m_axis_tvalid m_axis_tlast}]
set_output_delay -clock clk -min -10 [get_ports {m_axis_tdata m_axis_tvalid m_axis_tlast}]

# The read-back pair drives the shared line through the output pad, whose delay dominates.
set_output_delay -clock clk -max 800 [get_ports {rdbk_out rdbk_oe}]
set_output_delay -clock clk -min -10 [get_ports {rdbk_out rdbk_oe}]
