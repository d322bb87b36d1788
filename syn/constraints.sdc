# =============================================================================
# constraints.sdc : clock and port timing for pbr_top
# =============================================================================

# Clock, 360 MHz, times in picoseconds
set clk_period 2777
create_clock -name clk -period $clk_period [get_ports clk]

# Ports, with separate minimum and maximum delays
set data_inputs [get_ports {s_order_tvalid* s_order_tdata* s_order_tkeep* s_order_tlast* \
                              m_resp_tready* m_sess_tready* s_ref_tvalid s_ref_tdata* \
                              s_rpt_tvalid s_rpt_tdata* m_audit_tready tod* \
                              s_axil_awvalid s_axil_awaddr* s_axil_wvalid s_axil_wdata* \
                              s_axil_wstrb* s_axil_bready s_axil_arvalid s_axil_araddr* \
                              s_axil_rready}]
set_input_delay  -max [expr {0.25 * $clk_period}] -clock clk $data_inputs
set_input_delay  -min 20                          -clock clk $data_inputs
set_output_delay -max [expr {0.25 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 20                          -clock clk [all_outputs]

# The kill pin is asynchronous and enters through the synchronizer wrapper
set_false_path -from [get_ports kill_in]

# Reset is unbuffered until placement, so it is timed after the reset tree
# is built there
set_false_path -from [get_ports rst_n]
