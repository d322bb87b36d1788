# =============================================================================
# layout.sdc : clock and port timing for place and route
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 2777
create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
set timed_inputs [get_ports {rst_n s_order_tvalid* s_order_tdata* s_order_tkeep* \
                               s_order_tlast* m_resp_tready* m_sess_tready* \
                               s_ref_tvalid s_ref_tdata* s_rpt_tvalid s_rpt_tdata* \
                               m_audit_tready tod* s_axil_awvalid s_axil_awaddr* \
                               s_axil_wvalid s_axil_wdata* s_axil_wstrb* s_axil_bready \
                               s_axil_arvalid s_axil_araddr* s_axil_rready}]

set_input_delay  -max [expr {0.25 * $clk_period}] -clock clk $timed_inputs
set_input_delay  -min 20                          -clock clk $timed_inputs
set_output_delay -max [expr {0.25 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 20                          -clock clk [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# The kill pin is asynchronous and is sampled by the synchronizer wrapper, so
# no path from it is timed.
set_false_path -from [get_ports kill_in]
