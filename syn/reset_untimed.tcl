# =============================================================================
# reset_untimed.tcl : leave the unbuffered reset out of floorplan repair
# =============================================================================

# The reset net has no buffer tree before placement, so its slew would make
# floorplan repair chase every reset endpoint. reset_timed.tcl removes this
# exception before the floorplan constraints are written.
set_false_path -from [get_ports rst_n]
