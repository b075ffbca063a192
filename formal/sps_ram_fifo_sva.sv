// =============================================================================
// sps_ram_fifo_sva.sv : RAM FIFO properties for simulation
// =============================================================================

// The RAM FIFO uses the FIFO checker of sps_fifo_sva.sv. A stored entry may
// wait two cycles for the RAM read before it shows at the output.
bind sps_ram_fifo sps_fifo_sva #(
    .DEPTH      (DEPTH),
    .WIDTH      (WIDTH),
    .SHOW_CYCLES(2)
) u_ram_fifo_sva (.*);
