// =============================================================================
// sps_flow_lookup.sv : leg join and cuckoo flow table
// =============================================================================

module sps_flow_lookup
  import sps_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     desc0_valid_i,
    input  rx_desc_t desc0_i,
    output logic     desc0_ready_o,
    input  logic     desc1_valid_i,
    input  rx_desc_t desc1_i,
    output logic     desc1_ready_o,

    input  logic      cmd_valid_i,
    input  flow_cmd_t cmd_i,
    output logic      cmd_ready_o,

    input  logic            stage_valid_i,
    input  lk_stage_t       stage_i,
    input  logic            stage_clear_i,
    output logic      [3:0] stage_count_o,
    input  logic            commit_i,
    output logic            commit_busy_o,
    output logic            commit_done_o,

    input  logic                       read_valid_i,
    input  logic      [           1:0] read_way_i,
    input  logic      [LK_INDEX_W-1:0] read_index_i,
    output logic                       read_done_o,
    output lk_entry_t                  read_entry_o,

    output logic      event_valid_o,
    output lk_event_t event_o,
    input  logic      event_ready_i,

    output logic       cnt_valid_o,
    output leg_count_t cnt_o,
    output logic       init_done_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned OUT_DEPTH   = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ENTRY_W     = $bits(lk_entry_t);
  localparam int unsigned STAGE_PTR_W = $clog2(LK_STAGE_DEPTH);
  localparam int unsigned STAGE_CNT_W = $clog2(LK_STAGE_DEPTH + 1);
  // verilog_format: on

  typedef enum logic [1:0] {
    ITEM_PACKET  = 2'd0,
    ITEM_COMMAND = 2'd1,
    ITEM_READ    = 2'd2
  } item_kind_e;

  // One slot of the lookup pipeline
  typedef struct packed {
    logic                  valid;
    item_kind_e            kind;
    flow_cmd_t             cmd;
    logic [1:0]            way;
    logic [LK_INDEX_W-1:0] index;
    rx_desc_t              desc;
  } item_t;

  // The same slot after the table read
  typedef struct packed {
    logic       valid;
    item_kind_e kind;
    flow_cmd_t  cmd;
    logic [1:0] way;
    rx_desc_t   desc;
  } read_item_t;

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic                  init_done_q;
  logic [LK_INDEX_W-1:0] init_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q  <= 1'b0;
      init_index_q <= '0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == '1) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Staging and commit
  // ===========================================================================

  lk_stage_t                   stage_q       [LK_STAGE_DEPTH];
  logic      [STAGE_CNT_W-1:0] stage_count_q;
  logic      [STAGE_PTR_W-1:0] commit_ptr_q;
  logic                        commit_pend_q;
  logic                        busy_q;
  logic                        commit_done_q;
  logic                        commit_start;
  logic                        commit_last;
  lk_stage_t                   commit_entry;

  assign commit_start = (commit_i || commit_pend_q) && init_done_q && !busy_q;
  assign commit_last  = busy_q && (STAGE_CNT_W'(commit_ptr_q) == stage_count_q - 1'b1);
  assign commit_entry = stage_q[commit_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_count_q <= '0;
      commit_ptr_q  <= '0;
      commit_pend_q <= 1'b0;
      busy_q        <= 1'b0;
      commit_done_q <= 1'b0;
    end else begin
      commit_done_q <= 1'b0;

      if (commit_start) begin
        commit_pend_q <= 1'b0;
        commit_ptr_q  <= '0;
        if (stage_count_q == '0) begin
          commit_done_q <= 1'b1;
        end else begin
          busy_q <= 1'b1;
        end
      end else if (commit_i) begin
        commit_pend_q <= 1'b1;
      end

      if (busy_q) begin
        commit_ptr_q <= commit_ptr_q + 1'b1;
        if (commit_last) begin
          busy_q        <= 1'b0;
          commit_done_q <= 1'b1;
          stage_count_q <= '0;
        end
      end else if (stage_clear_i) begin
        stage_count_q <= '0;
      end else if (stage_valid_i && (stage_count_q != STAGE_CNT_W'(LK_STAGE_DEPTH))) begin
        stage_count_q <= stage_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!busy_q && !stage_clear_i && stage_valid_i
        && (stage_count_q != STAGE_CNT_W'(LK_STAGE_DEPTH))) begin
      stage_q[stage_count_q[STAGE_PTR_W-1:0]] <= stage_i;
    end
  end

  assign stage_count_o = 4'(stage_count_q);
  assign commit_busy_o = busy_q;
  assign commit_done_o = commit_done_q;

  // ===========================================================================
  // Join
  // ===========================================================================

  item_t                        r1_q;
  read_item_t                   r2_q;
  item_t                        join_item;
  logic                         read_pend_q;
  logic       [            1:0] read_way_q;
  logic       [ LK_INDEX_W-1:0] read_index_q;
  logic                         rr_leg_q;
  logic       [OUT_COUNT_W-1:0] out_count;
  logic                         blocked;
  logic                         out_credit;
  logic                         take_read;
  logic                         take_cmd;
  logic                         desc_slot;
  logic                         grant0;
  logic                         grant1;

  // The table write of the last commit entry lands before the read of a
  // lookup admitted in the same cycle, so only the earlier entries hold
  // lookups off.
  assign blocked = !init_done_q || (busy_q && !commit_last);
  assign out_credit = (out_count + OUT_COUNT_W'(r1_q.valid && (r1_q.kind != ITEM_READ))
                     + OUT_COUNT_W'(r2_q.valid && (r2_q.kind != ITEM_READ)))
                    < OUT_COUNT_W'(OUT_DEPTH);
  assign take_read = !blocked && read_pend_q;
  assign take_cmd = !blocked && !read_pend_q && out_credit && cmd_valid_i;
  assign desc_slot = !blocked && !read_pend_q && out_credit && !cmd_valid_i;
  assign grant0 = desc_slot && desc0_valid_i && (!desc1_valid_i || !rr_leg_q);
  assign grant1 = desc_slot && desc1_valid_i && (!desc0_valid_i || rr_leg_q);

  assign desc0_ready_o = grant0;
  assign desc1_ready_o = grant1;
  assign cmd_ready_o = take_cmd;

  always_comb begin
    join_item       = '0;
    join_item.valid = take_read || take_cmd || grant0 || grant1;
    join_item.way   = read_way_q;
    join_item.index = read_index_q;
    if (take_read) begin
      join_item.kind = ITEM_READ;
    end else if (take_cmd) begin
      join_item.kind = ITEM_COMMAND;
      join_item.cmd  = cmd_i;
    end else begin
      join_item.kind = ITEM_PACKET;
      join_item.desc = grant1 ? desc1_i : desc0_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pend_q  <= 1'b0;
      read_way_q   <= '0;
      read_index_q <= '0;
      rr_leg_q     <= 1'b0;
    end else begin
      if (read_valid_i) begin
        read_pend_q  <= 1'b1;
        read_way_q   <= read_way_i;
        read_index_q <= read_index_i;
      end else if (take_read) begin
        read_pend_q <= 1'b0;
      end
      if (grant0) begin
        rr_leg_q <= 1'b1;
      end else if (grant1) begin
        rr_leg_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Table ways
  // ===========================================================================

  logic [LK_WAYS-1:0][LK_INDEX_W-1:0] r1_index;
  logic [LK_WAYS-1:0]                 way_wr_en;
  logic [LK_WAYS-1:0][LK_INDEX_W-1:0] way_wr_addr;
  logic [LK_WAYS-1:0][   ENTRY_W-1:0] way_wr_data;
  logic                               way_rd_en;
  logic [LK_WAYS-1:0][LK_INDEX_W-1:0] way_rd_addr;
  logic [LK_WAYS-1:0][   ENTRY_W-1:0] way_rd_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_q <= '0;
    end else begin
      r1_q <= join_item;
    end
  end

  assign r1_index  = sps_h3_pkg::h3_indexes({r1_q.desc.leg, r1_q.desc.dst_ip, r1_q.desc.dst_port});
  assign way_rd_en = r1_q.valid && (r1_q.kind != ITEM_COMMAND);

  always_comb begin
    for (int way = 0; way < LK_WAYS; way++) begin
      way_rd_addr[way] = (r1_q.kind == ITEM_READ) ? r1_q.index : r1_index[way];

      if (!init_done_q) begin
        way_wr_en[way]   = 1'b1;
        way_wr_addr[way] = init_index_q;
        way_wr_data[way] = '0;
      end else begin
        way_wr_en[way]   = busy_q && (commit_entry.way == 2'(way));
        way_wr_addr[way] = commit_entry.index;
        way_wr_data[way] = commit_entry.entry;
      end
    end
  end

  for (genvar way = 0; way < LK_WAYS; way++) begin : g_way
    sps_ram_1r1w #(
        .DEPTH(LK_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_way (
        .clk_i    (clk_i),
        .rd_en_i  (way_rd_en),
        .rd_addr_i(way_rd_addr[way]),
        .rd_data_o(way_rd_data[way]),
        .wr_en_i  (way_wr_en[way]),
        .wr_addr_i(way_wr_addr[way]),
        .wr_data_i(way_wr_data[way])
    );
  end

  // ===========================================================================
  // Compare
  // ===========================================================================

  lk_entry_t [LK_WAYS-1:0] entry;
  logic      [LK_WAYS-1:0] match;
  logic                    hit;
  logic      [ FLOW_W-1:0] hit_flow;
  lk_event_t               event_d;
  logic                    out_push;
  logic                    out_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_q <= '0;
    end else begin
      r2_q.valid <= r1_q.valid;
      r2_q.kind  <= r1_q.kind;
      r2_q.cmd   <= r1_q.cmd;
      r2_q.way   <= r1_q.way;
      r2_q.desc  <= r1_q.desc;
    end
  end

  // The lowest matching way wins
  always_comb begin
    hit      = 1'b0;
    hit_flow = '0;
    for (int way = 0; way < LK_WAYS; way++) begin
      entry[way] = lk_entry_t'(way_rd_data[way]);
      match[way] = entry[way].valid
                && (entry[way].key == {r2_q.desc.leg, r2_q.desc.dst_ip, r2_q.desc.dst_port});
    end
    for (int way = LK_WAYS - 1; way >= 0; way--) begin
      if (match[way]) begin
        hit      = 1'b1;
        hit_flow = entry[way].flow;
      end
    end
  end

  always_comb begin
    event_d = '0;
    if (r2_q.kind == ITEM_COMMAND) begin
      event_d.kind = LK_COMMAND;
      event_d.flow = r2_q.cmd.flow;
      event_d.cmd  = r2_q.cmd.cmd;
    end else begin
      event_d.kind = LK_PACKET;
      event_d.hit  = hit;
      event_d.flow = hit_flow;
      event_d.cmd  = FLOW_CMD_NONE;
      event_d.desc = r2_q.desc;
    end
  end

  assign out_push = r2_q.valid && (r2_q.kind != ITEM_READ);

  sps_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(lk_event_t))
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(out_push),
      .push_data_i (event_d),
      .push_ready_o(out_push_ready),
      .pop_valid_o (event_valid_o),
      .pop_data_o  (event_o),
      .pop_ready_i (event_ready_i),
      .count_o     (out_count)
  );

  // ===========================================================================
  // Miss count and readback
  // ===========================================================================

  logic      cnt_valid_q;
  logic      cnt_leg_q;
  logic      read_done_q;
  lk_entry_t read_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_valid_q  <= 1'b0;
      cnt_leg_q    <= 1'b0;
      read_done_q  <= 1'b0;
      read_entry_q <= '0;
    end else begin
      cnt_valid_q <= r2_q.valid && (r2_q.kind == ITEM_PACKET) && !hit;
      cnt_leg_q   <= r2_q.desc.leg;
      read_done_q <= r2_q.valid && (r2_q.kind == ITEM_READ);
      if (r2_q.valid && (r2_q.kind == ITEM_READ)) begin
        read_entry_q <= entry[r2_q.way];
      end
    end
  end

  assign cnt_valid_o   = cnt_valid_q;
  assign cnt_o.leg     = cnt_leg_q;
  assign cnt_o.counter = RXC_LOOKUP_MISS;
  assign read_done_o   = read_done_q;
  assign read_entry_o  = read_entry_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT_HANDSHAKE(a_desc0_in, desc0_valid_i, desc0_ready_o, desc0_i)
  `SPS_ASSERT_HANDSHAKE(a_desc1_in, desc1_valid_i, desc1_ready_o, desc1_i)
  `SPS_ASSERT_HANDSHAKE(a_cmd_in, cmd_valid_i, cmd_ready_o, cmd_i)
  `SPS_ASSERT_HANDSHAKE(a_event_out, event_valid_o, event_ready_i, event_o)
  `SPS_ASSERT(a_out_room, out_push |-> out_push_ready)
  `SPS_ASSERT(a_one_grant, $onehot0({take_read, take_cmd, grant0, grant1}))
  `SPS_ASSERT(a_quiet_in_init, !init_done_q |-> !join_item.valid)
  `SPS_ASSERT(a_stage_room, stage_valid_i |-> (stage_count_q != STAGE_CNT_W'(LK_STAGE_DEPTH)))
  `SPS_ASSERT(a_stage_idle, (stage_valid_i || stage_clear_i) |-> (!busy_q && !commit_start))
  `SPS_ASSERT(a_stage_count, stage_count_q <= STAGE_CNT_W'(LK_STAGE_DEPTH))
  `SPS_ASSERT(a_commit_idle, commit_i |-> (!busy_q && !commit_pend_q))
  `SPS_ASSERT(a_read_idle, read_valid_i |-> !read_pend_q)
  `SPS_ASSERT(a_miss_known, !$isunknown(r2_q.valid && (r2_q.kind == ITEM_PACKET) && !hit))
  `SPS_ASSERT_KNOWN(a_event_valid_known, event_valid_o)
  `SPS_ASSERT_KNOWN(a_cnt_valid_known, cnt_valid_o)
  `SPS_ASSERT_KNOWN(a_read_done_known, read_done_o)

  `SPS_COVER(c_both_legs, desc0_valid_i && desc1_valid_i && desc_slot)
  `SPS_COVER(c_commit_in_traffic, busy_q && r1_q.valid && (r1_q.kind == ITEM_PACKET))
  `SPS_COVER(c_read_in_traffic, take_read && (desc0_valid_i || desc1_valid_i))
  `SPS_COVER(c_out_full, event_valid_o && !event_ready_i && !out_credit)

`ifdef SPS_ASSERTIONS_ON
  // Lookups wait at most LK_STAGE_DEPTH - 1 cycles for a commit
  logic [STAGE_CNT_W-1:0] sva_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_hold_q <= '0;
    end else if (init_done_q && blocked) begin
      sva_hold_q <= sva_hold_q + 1'b1;
    end else begin
      sva_hold_q <= '0;
    end
  end

  `SPS_ASSERT(a_commit_hold, sva_hold_q < STAGE_CNT_W'(LK_STAGE_DEPTH))
`endif

endmodule
