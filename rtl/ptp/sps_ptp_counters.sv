// =============================================================================
// sps_ptp_counters.sv : saturating port and core counters
// =============================================================================

module sps_ptp_counters
  import sps_ptp_pkg::*;
  import sps_ptp_reg_pkg::*;
#(
  parameter  int unsigned PORTS   = 4,
  localparam int unsigned COUNT_W = 32
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // Events of the cycle, one per port counter and up to two per core counter
  input  logic [PORTS-1:0][PORT_COUNTERS-1:0]  port_event_i,
  input  logic [CORE_COUNTERS-1:0][1:0]        core_event_i,

  // Software clear, one-hot over the counters
  input  logic [PORTS-1:0][PORT_COUNTERS-1:0]  port_clear_i,
  input  logic [CORE_COUNTERS-1:0]             core_clear_i,

  // Software read
  input  logic                                 read_core_i,
  input  logic [PORT_W-1:0]                    read_port_i,
  input  logic [4:0]                           read_index_i,
  output logic [COUNT_W-1:0]                   read_data_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Counters
  // ===========================================================================

  // A clear and events in one cycle leave the count at the events, so no
  // event is lost to a clear.
  function automatic logic [COUNT_W-1:0] next_count(input logic [COUNT_W-1:0] count,
                                                    input logic [1:0]         events,
                                                    input logic               clear);
    logic [COUNT_W:0] sum;

    sum = {1'b0, count} + (COUNT_W + 1)'(events);
    if (clear) begin
      return COUNT_W'(events);
    end else if (sum[COUNT_W]) begin
      return '1;
    end
    return sum[COUNT_W-1:0];
  endfunction

  logic [PORTS-1:0][PORT_COUNTERS-1:0][COUNT_W-1:0] port_count_q;
  logic [CORE_COUNTERS-1:0][COUNT_W-1:0]            core_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_count_q <= '0;
      core_count_q <= '0;
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned index = 0; index < PORT_COUNTERS; index++) begin
          port_count_q[port][index] <= next_count(port_count_q[port][index],
                                                  {1'b0, port_event_i[port][index]},
                                                  port_clear_i[port][index]);
        end
      end
      for (int unsigned index = 0; index < CORE_COUNTERS; index++) begin
        core_count_q[index] <= next_count(core_count_q[index], core_event_i[index],
                                          core_clear_i[index]);
      end
    end
  end

  // ===========================================================================
  // Read
  // ===========================================================================

  logic [COUNT_W-1:0] port_data;
  logic [COUNT_W-1:0] core_data;

  // Selected by comparison, so an index past the counters reads zero
  always_comb begin
    port_data = '0;
    core_data = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned index = 0; index < PORT_COUNTERS; index++) begin
        if (read_port_i == PORT_W'(port) && read_index_i == 5'(index)) begin
          port_data = port_count_q[port][index];
        end
      end
    end
    for (int unsigned index = 0; index < CORE_COUNTERS; index++) begin
      if (read_index_i == 5'(index)) begin
        core_data = core_count_q[index];
      end
    end
  end

  assign read_data_o = read_core_i ? core_data : port_data;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef SPS_ASSERTIONS_ON
  logic [CORE_COUNTERS-1:0] core_full;
  logic [CORE_COUNTERS-1:0] core_counted;

  always_comb begin
    for (int unsigned index = 0; index < CORE_COUNTERS; index++) begin
      core_full[index]    = (core_count_q[index] == '1);
      core_counted[index] = (core_event_i[index] != '0);
    end
  end
`endif

  // verilog_format: off
  `SPS_ASSERT(a_counters_one_clear, $onehot0({port_clear_i, core_clear_i}))
  `SPS_ASSERT(a_counters_saturate, (core_full & ~core_clear_i) != '0
                                   |=> (core_full & $past(core_full & ~core_clear_i))
                                       == $past(core_full & ~core_clear_i))

  `SPS_COVER(c_counters_clear_event, (core_clear_i & core_counted) != '0)
  `SPS_COVER(c_counters_saturated, (core_full & core_counted) != '0)
  `SPS_COVER(c_counters_two_events, core_event_i[CCNT_STALE_EPOCH] == 2'd2)
  `SPS_COVER(c_counters_two_carry, core_event_i[CCNT_STALE_EPOCH] == 2'd2
                                   && core_count_q[CCNT_STALE_EPOCH] == ~COUNT_W'(1))

  // verilog_format: on

endmodule
