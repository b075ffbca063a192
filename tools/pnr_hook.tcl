# =============================================================================
# pnr_hook.tcl : laypnr settings after the netlist is read
# =============================================================================

# The virtual clock of the port delays takes the insertion delay of the
# clock tree at every step, because the flow variable alone left it at zero.
align_virtual_clocks -follow
