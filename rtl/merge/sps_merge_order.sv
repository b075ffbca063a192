// =============================================================================
// sps_merge_order.sv : per-leg loss and out-of-order accounting
// =============================================================================

module sps_merge_order
  import sps_pkg::*;
  import sps_merge_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Initialization
    input logic              init_i,
    input logic [FLOW_W-1:0] init_addr_i,

    // Counted packet, resync or flow enable
    input logic              count_i,
    input logic              restart_i,
    input logic              clear_i,
    input logic [FLOW_W-1:0] flow_i,
    input logic              leg_i,
    input logic [ EXT_W-1:0] ext_i,

    // Result, three cycles later
    output logic [LOST_W-1:0] lost_o,
    output logic              out_of_order_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  logic                    o7_count_q;
  logic                    o7_restart_q;
  logic                    o7_clear_q;
  logic                    o7_writes;
  logic       [FLOW_W-1:0] o7_flow_q;
  logic                    o7_leg_q;
  logic       [ EXT_W-1:0] o7_ext_q;
  logic                    o7_near1_q;
  logic                    o7_near2_q;

  logic                    o8_write_q;
  logic       [FLOW_W-1:0] o8_flow_q;
  leg_order_t              o8_state_q;
  logic                    o8_jump_q;
  logic                    o8_out_of_order_q;
  logic       [ EXT_W-1:0] o8_gap_q;

  leg_order_t              o9_state_q;
  logic       [LOST_W-1:0] o9_lost_q;
  logic                    o9_out_of_order_q;

  // ===========================================================================
  // Memory
  // ===========================================================================

  logic                    writes;
  leg_order_t              order_rd;
  logic                    order_wr;
  logic       [FLOW_W-1:0] order_wr_addr;
  leg_order_t              order_wr_data;

  assign order_wr      = init_i || o8_write_q;
  assign order_wr_addr = init_i ? init_addr_i : o8_flow_q;
  assign order_wr_data = init_i ? '0 : o8_state_q;

  sps_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(LEG_ORDER_W)
  ) u_order_ram (
      .clk_i    (clk_i),
      .rd_en_i  (writes),
      .rd_addr_i(flow_i),
      .rd_data_o(order_rd),
      .wr_en_i  (order_wr),
      .wr_addr_i(order_wr_addr),
      .wr_data_i(order_wr_data)
  );

  // ===========================================================================
  // Stage 6: read
  // ===========================================================================

  assign writes    = count_i || restart_i || clear_i;
  assign o7_writes = o7_count_q || o7_restart_q || o7_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o7_count_q   <= 1'b0;
      o7_restart_q <= 1'b0;
      o7_clear_q   <= 1'b0;
      o7_flow_q    <= '0;
      o7_leg_q     <= 1'b0;
      o7_ext_q     <= '0;
      o7_near1_q   <= 1'b0;
      o7_near2_q   <= 1'b0;
    end else begin
      o7_count_q   <= count_i;
      o7_restart_q <= restart_i;
      o7_clear_q   <= clear_i;
      o7_flow_q    <= flow_i;
      o7_leg_q     <= leg_i;
      o7_ext_q     <= ext_i;
      o7_near1_q   <= writes && o7_writes && (o7_flow_q == flow_i);
      o7_near2_q   <= writes && o8_write_q && (o8_flow_q == flow_i);
    end
  end

  // ===========================================================================
  // Stage 7: highest per leg
  // ===========================================================================

  leg_order_t             current;
  leg_order_t             updated;
  logic       [EXT_W-1:0] gap;
  logic                   jump;
  logic                   out_of_order;

  always_comb begin
    if (o7_near1_q) begin
      current = o8_state_q;
    end else if (o7_near2_q) begin
      current = o9_state_q;
    end else begin
      current = order_rd;
    end
  end

  assign gap = o7_ext_q - current.high[o7_leg_q];

  // A resync empties both legs before its own packet is checked
  always_comb begin
    updated      = current;
    jump         = 1'b0;
    out_of_order = 1'b0;
    if (o7_clear_q || o7_restart_q) begin
      updated = '0;
    end
    if (o7_count_q) begin
      if (!updated.valid[o7_leg_q]) begin
        updated.valid[o7_leg_q] = 1'b1;
        updated.high[o7_leg_q]  = o7_ext_q;
      end else if (!gap[EXT_W-1] && (gap != '0)) begin
        updated.high[o7_leg_q] = o7_ext_q;
        jump                   = 1'b1;
      end else begin
        out_of_order = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o8_write_q        <= 1'b0;
      o8_flow_q         <= '0;
      o8_state_q        <= '0;
      o8_jump_q         <= 1'b0;
      o8_out_of_order_q <= 1'b0;
      o8_gap_q          <= '0;
    end else begin
      o8_write_q        <= o7_writes;
      o8_flow_q         <= o7_flow_q;
      o8_state_q        <= updated;
      o8_jump_q         <= jump;
      o8_out_of_order_q <= out_of_order;
      o8_gap_q          <= gap;
    end
  end

  // ===========================================================================
  // Stage 8: write back, loss count
  // ===========================================================================

  logic [ EXT_W-1:0] missing;
  logic [LOST_W-1:0] lost;

  assign missing = o8_gap_q - 1'b1;
  assign lost    = !o8_jump_q ? '0
                 : (missing[EXT_W-1:LOST_W] != '0) ? '1
                 : missing[LOST_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o9_state_q        <= '0;
      o9_lost_q         <= '0;
      o9_out_of_order_q <= 1'b0;
    end else begin
      o9_state_q        <= o8_state_q;
      o9_lost_q         <= lost;
      o9_out_of_order_q <= o8_out_of_order_q;
    end
  end

  assign lost_o         = o9_lost_q;
  assign out_of_order_o = o9_out_of_order_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_order_one_op, !(clear_i && (count_i || restart_i)))
  `SPS_ASSERT(a_order_no_op_in_init, init_i |-> !writes)
  `SPS_COVER(c_order_near1, o7_count_q && o7_near1_q)
  `SPS_COVER(c_order_near2, o7_count_q && !o7_near1_q && o7_near2_q)
  `SPS_COVER(c_order_lost, o8_jump_q && (o8_gap_q > 32'd1))
  `SPS_COVER(c_order_restart, o7_restart_q && o7_count_q)

`ifdef SPS_ASSERTIONS_ON
  leg_order_t shadow_q[NUM_FLOWS];

  always_ff @(posedge clk_i) begin
    if (order_wr) begin
      shadow_q[order_wr_addr] <= order_wr_data;
    end
  end

  leg_order_t last_written;

  assign last_written = (o8_write_q && (o8_flow_q == o7_flow_q)) ? o8_state_q : shadow_q[o7_flow_q];

  `SPS_ASSERT(a_order_forwarding, o7_writes |-> (current == last_written))
`endif

endmodule
