// =============================================================================
// sps_stats.sv : statistics counters and counter read
// =============================================================================

module sps_stats
  import sps_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,

  // Count events
  input  logic               rx0_cnt_valid_i,
  input  leg_count_t         rx0_cnt_i,
  input  logic               rx1_cnt_valid_i,
  input  leg_count_t         rx1_cnt_i,
  input  logic               lookup_cnt_valid_i,
  input  leg_count_t         lookup_cnt_i,
  input  logic               merge_cnt_valid_i,
  input  merge_count_t       merge_cnt_i,
  input  logic               playout_cnt_valid_i,
  input  playout_count_t     playout_cnt_i,
  input  logic               shaper_cnt_valid_i,
  input  shaper_count_t      shaper_cnt_i,
  input  logic               egress_cnt_valid_i,
  input  egress_count_t      egress_cnt_i,
  input  logic               write_error_i,
  input  logic               read_error_i,

  // Counter read
  input  logic               req_valid_i,
  input  cnt_request_t       req_i,
  output logic               req_ready_o,
  output logic               rsp_valid_o,
  output logic [CNT_W-1:0]   rsp_data_o,

  output logic [NUM_IRQ-1:0] irq_event_o,
  output logic               init_done_o
);

  `include "sps_assert.svh"

  // verilog_format: off
  localparam int unsigned LEG_INC_W      = 3;
  localparam int unsigned FLOW_LEG_ROWS  = NUM_FLOWS * NUM_LEGS;
  localparam int unsigned FLOW_LEG_ROW_W = FLOW_W + 1;
  localparam int unsigned BYTES_W        = LEN_W + 1;
  // verilog_format: on

  typedef enum logic [2:0] {
    BANK_LEG,
    BANK_FLOW_LEG,
    BANK_RESYNC,
    BANK_PLAYOUT,
    BANK_SHAPER,
    BANK_EGRESS,
    BANK_GLOBAL,
    BANK_NONE
  } bank_e;

  // Per-flow counters by source, one memory each
  // verilog_format: off
  localparam int unsigned PLAYOUT_TS_JUMP   = 0;
  localparam int unsigned PLAYOUT_SKIPPED   = 1;
  localparam int unsigned PLAYOUT_DISCARDED = 2;
  localparam int unsigned PLAYOUT_FLUSHED   = 3;
  localparam int unsigned PLAYOUT_COUNTERS  = 4;
  localparam int unsigned EGRESS_PACKETS    = 0;
  localparam int unsigned EGRESS_BYTES      = 1;
  localparam int unsigned EGRESS_LATE       = 2;
  localparam int unsigned EGRESS_COUNTERS   = 3;
  // verilog_format: on

  // ===========================================================================
  // Request decode
  // ===========================================================================

  bank_e                     req_bank;
  logic [3:0]                req_index;
  logic                      req_take;
  logic                      req_busy_q;
  logic                      req_issue_q;
  bank_e                     req_bank_q;
  logic [FLOW_LEG_ROW_W-1:0] req_row_q;
  logic [3:0]                req_index_q;
  logic                      req_leg_q;
  logic                      req_clear_q;
  logic                      init_done_q;
  logic                      issued;
  logic [7:0]                bank_ready;
  logic [7:0]                bank_done;
  logic [CNT_W-1:0]          bank_data [8];

  always_comb begin
    req_bank  = BANK_NONE;
    req_index = req_i.index;
    unique case (req_i.group)
      CNT_GROUP_LEG: begin
        if (req_i.index < 4'(NUM_LEG_COUNTERS)) begin
          req_bank = BANK_LEG;
        end
      end
      CNT_GROUP_FLOW_LEG: begin
        if (req_i.index < 4'(NUM_FLOW_LEG_COUNTERS)) begin
          req_bank = BANK_FLOW_LEG;
        end
      end
      CNT_GROUP_FLOW: begin
        unique case (req_i.index)
          FC_RESYNC: begin
            req_bank  = BANK_RESYNC;
            req_index = '0;
          end
          FC_TS_JUMP: begin
            req_bank  = BANK_PLAYOUT;
            req_index = 4'(PLAYOUT_TS_JUMP);
          end
          FC_SKIPPED: begin
            req_bank  = BANK_PLAYOUT;
            req_index = 4'(PLAYOUT_SKIPPED);
          end
          FC_DISCARDED: begin
            req_bank  = BANK_PLAYOUT;
            req_index = 4'(PLAYOUT_DISCARDED);
          end
          FC_FLUSHED: begin
            req_bank  = BANK_PLAYOUT;
            req_index = 4'(PLAYOUT_FLUSHED);
          end
          FC_TX_PACKETS: begin
            req_bank  = BANK_EGRESS;
            req_index = 4'(EGRESS_PACKETS);
          end
          FC_TX_BYTES: begin
            req_bank  = BANK_EGRESS;
            req_index = 4'(EGRESS_BYTES);
          end
          FC_OVERDUE: begin
            req_bank  = BANK_SHAPER;
            req_index = '0;
          end
          FC_LATE_LAUNCH: begin
            req_bank  = BANK_EGRESS;
            req_index = 4'(EGRESS_LATE);
          end
          default: ;
        endcase
      end
      CNT_GROUP_GLOBAL: begin
        if (req_i.index < 4'(NUM_GLOBAL_COUNTERS)) begin
          req_bank = BANK_GLOBAL;
        end
      end
    endcase
  end

  // One request at a time. It waits in the request register until its bank
  // takes it, and the bank answers a fixed number of cycles later.
  assign req_ready_o = init_done_q && !req_busy_q;
  assign req_take    = req_valid_i && req_ready_o;
  assign issued      = req_issue_q && bank_ready[req_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_busy_q  <= 1'b0;
      req_issue_q <= 1'b0;
      req_bank_q  <= BANK_NONE;
      req_row_q   <= '0;
      req_index_q <= '0;
      req_leg_q   <= 1'b0;
      req_clear_q <= 1'b0;
    end else begin
      if (issued) begin
        req_issue_q <= 1'b0;
      end
      if (rsp_valid_o) begin
        req_busy_q <= 1'b0;
      end
      if (req_take) begin
        req_busy_q  <= 1'b1;
        req_issue_q <= 1'b1;
        req_bank_q  <= req_bank;
        req_row_q   <= (req_i.group == CNT_GROUP_FLOW_LEG) ? {req_i.flow, req_i.leg}
                                                           : FLOW_LEG_ROW_W'(req_i.flow);
        req_index_q <= req_index;
        req_leg_q   <= req_i.leg;
        req_clear_q <= req_i.clear;
      end
    end
  end

  always_comb begin
    rsp_valid_o = |bank_done;
    rsp_data_o  = '0;
    for (int unsigned b = 0; b < 8; b++) begin
      if (bank_done[b]) begin
        rsp_data_o = bank_data[b];
      end
    end
  end

  // An unmapped counter reads as zero
  logic none_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      none_done_q <= 1'b0;
    end else begin
      none_done_q <= issued && req_bank_q == BANK_NONE;
    end
  end

  assign bank_ready[BANK_NONE] = 1'b1;
  assign bank_done[BANK_NONE]  = none_done_q;
  assign bank_data[BANK_NONE]  = '0;

  // ===========================================================================
  // Per-leg counters
  // ===========================================================================

  logic [NUM_LEGS-1:0][NUM_LEG_COUNTERS-1:0][LEG_INC_W-1:0] leg_inc_d;
  logic [NUM_LEGS-1:0][NUM_LEG_COUNTERS-1:0][LEG_INC_W-1:0] leg_inc_q;
  logic [NUM_LEGS-1:0][NUM_LEG_COUNTERS-1:0][CNT_W-1:0]     leg_count_q;
  logic                                                     leg_read;
  logic                                                     leg_done_q;
  logic [CNT_W-1:0]                                         leg_data_q;

  // Parsers, lookup misses and merge hits on disabled flows may all land
  // on one counter in the same cycle
  always_comb begin
    for (int unsigned leg = 0; leg < NUM_LEGS; leg++) begin
      for (int unsigned index = 0; index < NUM_LEG_COUNTERS; index++) begin
        leg_inc_d[leg][index] =
            LEG_INC_W'(rx0_cnt_valid_i && rx0_cnt_i.leg == 1'(leg)
                       && rx0_cnt_i.counter == rx_counter_e'(index))
          + LEG_INC_W'(rx1_cnt_valid_i && rx1_cnt_i.leg == 1'(leg)
                       && rx1_cnt_i.counter == rx_counter_e'(index))
          + LEG_INC_W'(lookup_cnt_valid_i && lookup_cnt_i.leg == 1'(leg)
                       && lookup_cnt_i.counter == rx_counter_e'(index))
          + LEG_INC_W'(merge_cnt_valid_i && merge_cnt_i.disabled && merge_cnt_i.leg == 1'(leg)
                       && rx_counter_e'(index) == RXC_DISABLED);
      end
    end
  end

  assign leg_read = issued && req_bank_q == BANK_LEG;

  // Increments of the read cycle land after the read, and after a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leg_inc_q   <= '0;
      leg_count_q <= '0;
      leg_done_q  <= 1'b0;
      leg_data_q  <= '0;
    end else begin
      leg_inc_q <= leg_inc_d;
      for (int unsigned leg = 0; leg < NUM_LEGS; leg++) begin
        for (int unsigned index = 0; index < NUM_LEG_COUNTERS; index++) begin
          if (leg_read && req_clear_q && req_leg_q == 1'(leg) && req_index_q == 4'(index)) begin
            leg_count_q[leg][index] <= CNT_W'(leg_inc_q[leg][index]);
          end else begin
            leg_count_q[leg][index] <= leg_count_q[leg][index] + CNT_W'(leg_inc_q[leg][index]);
          end
        end
      end
      leg_done_q <= leg_read;
      if (leg_read) begin
        leg_data_q <= (req_index_q < 4'(NUM_LEG_COUNTERS)) ? leg_count_q[req_leg_q][req_index_q] : '0;
      end
    end
  end

  assign bank_ready[BANK_LEG] = 1'b1;
  assign bank_done[BANK_LEG]  = leg_done_q;
  assign bank_data[BANK_LEG]  = leg_data_q;

  // ===========================================================================
  // Global counters
  // ===========================================================================

  logic [NUM_GLOBAL_COUNTERS-1:0]            global_inc_q;
  logic [NUM_GLOBAL_COUNTERS-1:0][CNT_W-1:0] global_count_q;
  logic                                      global_read;
  logic                                      global_done_q;
  logic [CNT_W-1:0]                          global_data_q;

  assign global_read = issued && req_bank_q == BANK_GLOBAL;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_inc_q   <= '0;
      global_count_q <= '0;
      global_done_q  <= 1'b0;
      global_data_q  <= '0;
    end else begin
      global_inc_q[1'(GC_WRITE_ERROR)] <= write_error_i;
      global_inc_q[1'(GC_READ_ERROR)]  <= read_error_i;
      for (int unsigned index = 0; index < NUM_GLOBAL_COUNTERS; index++) begin
        if (global_read && req_clear_q && req_index_q == 4'(index)) begin
          global_count_q[index] <= CNT_W'(global_inc_q[index]);
        end else begin
          global_count_q[index] <= global_count_q[index] + CNT_W'(global_inc_q[index]);
        end
      end
      global_done_q <= global_read;
      if (global_read) begin
        global_data_q <= global_count_q[req_index_q[0]];
      end
    end
  end

  assign bank_ready[BANK_GLOBAL] = 1'b1;
  assign bank_done[BANK_GLOBAL]  = global_done_q;
  assign bank_data[BANK_GLOBAL]  = global_data_q;

  // ===========================================================================
  // Per-flow-per-leg counters
  // ===========================================================================

  logic [NUM_FLOW_LEG_COUNTERS-1:0][LOST_W-1:0] flow_leg_inc;
  logic                                         flow_leg_init_done;

  always_comb begin
    flow_leg_inc                   = '0;
    flow_leg_inc[FLC_RECEIVED]     = LOST_W'(merge_cnt_i.received);
    flow_leg_inc[FLC_ACCEPTED]     = LOST_W'(merge_cnt_i.accepted);
    flow_leg_inc[FLC_DUPLICATE]    = LOST_W'(merge_cnt_i.duplicate);
    flow_leg_inc[FLC_LATE]         = LOST_W'(merge_cnt_i.late);
    flow_leg_inc[FLC_TOO_FAR]      = LOST_W'(merge_cnt_i.too_far);
    flow_leg_inc[FLC_OVERRUN]      = LOST_W'(merge_cnt_i.overrun);
    flow_leg_inc[FLC_STALE]        = LOST_W'(merge_cnt_i.stale);
    flow_leg_inc[FLC_LOST]         = merge_cnt_i.lost;
    flow_leg_inc[FLC_OUT_OF_ORDER] = LOST_W'(merge_cnt_i.out_of_order);
  end

  sps_counter_bank #(
    .ROWS     (FLOW_LEG_ROWS),
    .COUNTERS (NUM_FLOW_LEG_COUNTERS),
    .INC_W    (LOST_W)
  ) u_flow_leg (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .event_valid_i (merge_cnt_valid_i),
    .event_row_i   ({merge_cnt_i.flow, merge_cnt_i.leg}),
    .event_inc_i   (flow_leg_inc),
    .read_valid_i  (req_issue_q && req_bank_q == BANK_FLOW_LEG),
    .read_ready_o  (bank_ready[BANK_FLOW_LEG]),
    .read_row_i    (req_row_q),
    .read_index_i  (req_index_q),
    .read_clear_i  (req_clear_q),
    .read_done_o   (bank_done[BANK_FLOW_LEG]),
    .read_data_o   (bank_data[BANK_FLOW_LEG]),
    .init_done_o   (flow_leg_init_done)
  );

  // ===========================================================================
  // Per-flow counters
  // ===========================================================================

  logic [PLAYOUT_COUNTERS-1:0][LOST_W-1:0] playout_inc;
  logic [EGRESS_COUNTERS-1:0][BYTES_W-1:0] egress_inc;
  logic                                    resync_init_done;
  logic                                    playout_init_done;
  logic                                    shaper_init_done;
  logic                                    egress_init_done;

  always_comb begin
    playout_inc                    = '0;
    playout_inc[PLAYOUT_TS_JUMP]   = LOST_W'(playout_cnt_i.ts_jump);
    playout_inc[PLAYOUT_SKIPPED]   = playout_cnt_i.skipped;
    playout_inc[PLAYOUT_DISCARDED] = LOST_W'(playout_cnt_i.discarded);
    playout_inc[PLAYOUT_FLUSHED]   = LOST_W'(playout_cnt_i.flushed);
  end

  // Bytes count only with a transmitted packet
  always_comb begin
    egress_inc                 = '0;
    egress_inc[EGRESS_PACKETS] = BYTES_W'(egress_cnt_i.transmitted);
    egress_inc[EGRESS_BYTES]   = egress_cnt_i.transmitted ? egress_cnt_i.bytes : '0;
    egress_inc[EGRESS_LATE]    = BYTES_W'(egress_cnt_i.late_launch);
  end

  sps_counter_bank #(
    .ROWS     (NUM_FLOWS),
    .COUNTERS (1),
    .INC_W    (1)
  ) u_resync (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .event_valid_i (merge_cnt_valid_i),
    .event_row_i   (merge_cnt_i.flow),
    .event_inc_i   (merge_cnt_i.resync),
    .read_valid_i  (req_issue_q && req_bank_q == BANK_RESYNC),
    .read_ready_o  (bank_ready[BANK_RESYNC]),
    .read_row_i    (req_row_q[FLOW_W-1:0]),
    .read_index_i  (1'b0),
    .read_clear_i  (req_clear_q),
    .read_done_o   (bank_done[BANK_RESYNC]),
    .read_data_o   (bank_data[BANK_RESYNC]),
    .init_done_o   (resync_init_done)
  );

  sps_counter_bank #(
    .ROWS     (NUM_FLOWS),
    .COUNTERS (PLAYOUT_COUNTERS),
    .INC_W    (LOST_W)
  ) u_playout (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .event_valid_i (playout_cnt_valid_i),
    .event_row_i   (playout_cnt_i.flow),
    .event_inc_i   (playout_inc),
    .read_valid_i  (req_issue_q && req_bank_q == BANK_PLAYOUT),
    .read_ready_o  (bank_ready[BANK_PLAYOUT]),
    .read_row_i    (req_row_q[FLOW_W-1:0]),
    .read_index_i  (req_index_q[1:0]),
    .read_clear_i  (req_clear_q),
    .read_done_o   (bank_done[BANK_PLAYOUT]),
    .read_data_o   (bank_data[BANK_PLAYOUT]),
    .init_done_o   (playout_init_done)
  );

  sps_counter_bank #(
    .ROWS     (NUM_FLOWS),
    .COUNTERS (1),
    .INC_W    (1)
  ) u_shaper (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .event_valid_i (shaper_cnt_valid_i),
    .event_row_i   (shaper_cnt_i.flow),
    .event_inc_i   (1'b1),
    .read_valid_i  (req_issue_q && req_bank_q == BANK_SHAPER),
    .read_ready_o  (bank_ready[BANK_SHAPER]),
    .read_row_i    (req_row_q[FLOW_W-1:0]),
    .read_index_i  (1'b0),
    .read_clear_i  (req_clear_q),
    .read_done_o   (bank_done[BANK_SHAPER]),
    .read_data_o   (bank_data[BANK_SHAPER]),
    .init_done_o   (shaper_init_done)
  );

  sps_counter_bank #(
    .ROWS     (NUM_FLOWS),
    .COUNTERS (EGRESS_COUNTERS),
    .INC_W    (BYTES_W)
  ) u_egress (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .event_valid_i (egress_cnt_valid_i),
    .event_row_i   (egress_cnt_i.flow),
    .event_inc_i   (egress_inc),
    .read_valid_i  (req_issue_q && req_bank_q == BANK_EGRESS),
    .read_ready_o  (bank_ready[BANK_EGRESS]),
    .read_row_i    (req_row_q[FLOW_W-1:0]),
    .read_index_i  (req_index_q[1:0]),
    .read_clear_i  (req_clear_q),
    .read_done_o   (bank_done[BANK_EGRESS]),
    .read_data_o   (bank_data[BANK_EGRESS]),
    .init_done_o   (egress_init_done)
  );

  // ===========================================================================
  // Initialization and interrupt events
  // ===========================================================================

  logic [NUM_IRQ-1:0] irq_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      irq_event_q <= '0;
    end else begin
      init_done_q <= flow_leg_init_done && resync_init_done && playout_init_done
                   && shaper_init_done && egress_init_done;

      irq_event_q                   <= '0;
      irq_event_q[IRQ_WRITE_ERROR]  <= write_error_i;
      irq_event_q[IRQ_READ_ERROR]   <= read_error_i;
      irq_event_q[IRQ_RX_OVERFLOW]  <=
          (rx0_cnt_valid_i && (rx0_cnt_i.counter == RXC_BUF_OVERFLOW
                               || rx0_cnt_i.counter == RXC_DESC_OVERFLOW))
       || (rx1_cnt_valid_i && (rx1_cnt_i.counter == RXC_BUF_OVERFLOW
                               || rx1_cnt_i.counter == RXC_DESC_OVERFLOW));
      irq_event_q[IRQ_LATE_LAUNCH]  <= egress_cnt_valid_i && egress_cnt_i.late_launch;
      irq_event_q[IRQ_OVERDUE]      <= shaper_cnt_valid_i;
    end
  end

  assign irq_event_o = irq_event_q;
  assign init_done_o = init_done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  `SPS_ASSERT_HANDSHAKE(a_stats_req, req_valid_i, req_ready_o, req_i)
  `SPS_ASSERT_KNOWN(a_stats_known, {req_ready_o, rsp_valid_o, irq_event_o, init_done_o})
  `SPS_ASSERT(a_stats_one_rsp, $onehot0(bank_done))
  `SPS_ASSERT(a_stats_rsp_owned, rsp_valid_o |-> req_busy_q && !req_issue_q)
  `SPS_ASSERT(a_stats_ready_in_init, !init_done_q |-> !req_ready_o)

  `SPS_COVER(c_stats_read_wait, req_issue_q && !bank_ready[req_bank_q])
  `SPS_COVER(c_stats_leg_same_counter, leg_inc_d[0][RXC_FRAME] > LEG_INC_W'(1))

  // verilog_format: on

endmodule
