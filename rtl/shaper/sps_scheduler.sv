// =============================================================================
// sps_scheduler.sv : two-class EDD queue, extraction and port pacer
// =============================================================================

module sps_scheduler
  import sps_pkg::*;
  import sps_shaper_pkg::*;
#(
  parameter int unsigned FLOWS = NUM_FLOWS
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [TIME_W-1:0] now_i,
  input  logic              init_busy_i,
  input  logic [FLOW_W-1:0] init_addr_i,
  output logic              edd_init_done_o,

  // Port pacer configuration
  input logic [RATE_W-1:0] port_rate_i,
  input logic [       7:0] port_overhead_i,

  // Entries from the regulator: admit in the cycle of its decision, entry
  // one cycle later
  input logic   admit_valid_i,
  input entry_t admit_i,
  input logic   entry_valid_i,
  input entry_t entry_i,

  // Departure feedback; period and peak follow one cycle after the issue
  output logic              depart_issue_o,
  output logic [FLOW_W-1:0] depart_flow_o,
  output logic [TIME_W-1:0] depart_adt_o,
  output logic [PROD_W-1:0] depart_period_o,
  output logic [PEAK_W-1:0] depart_peak_o,

  // Egress
  output logic    depart_valid_o,
  output depart_t depart_o,
  input  logic    depart_ready_i,

  output logic          cnt_valid_o,
  output shaper_count_t cnt_o
);

  `include "sps_assert.svh"

  localparam int unsigned ID_W        = $clog2(FLOWS);
  localparam int unsigned SHOW_CYCLES = 9;
  localparam int unsigned HISTORY     = 10;
  localparam int unsigned WINDOW_W    = 16;

  if (FLOWS > NUM_FLOWS) begin : g_flows
    $error("sps_scheduler FLOWS must not exceed NUM_FLOWS");
  end

  // A unit with fewer flows than the block reads the low bits of each index.
  // The initialization sweep still covers every flow of the block, so it
  // writes the low addresses more than once and its index is not checked.
  logic [ID_W-1:0] init_addr;
  logic [ID_W-1:0] admit_flow;
  logic [ID_W-1:0] entry_flow;

  assign init_addr  = init_addr_i[ID_W-1:0];
  assign admit_flow = admit_i.flow[ID_W-1:0];
  assign entry_flow = entry_i.flow[ID_W-1:0];

  // ===========================================================================
  // EDD queue and packet records
  // ===========================================================================

  // An admitted packet enters the queue when both bypass registers hold a
  // packet. A queued packet's record is written from the entry of the next
  // cycle.
  logic                   edd_write;
  logic                   record_write_q;
  logic                   edd_ready;
  logic                   edd_pop;
  logic                   edd_min_valid;
  logic   [     ID_W-1:0] edd_min_id;
  logic                   edd_min_class;
  logic   [EDD_KEY_W-1:0] edd_min_key;
  logic                   edd_next_valid;
  logic   [     ID_W-1:0] edd_next_id;
  logic                   edd_next_class;
  logic   [EDD_KEY_W-1:0] edd_next_key;
  sched_t                 record_rd;
  sched_t                 record;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_write_q <= 1'b0;
    end else begin
      record_write_q <= edd_write;
    end
  end

  sps_pqueue #(
    .LEAVES(FLOWS),
    .KEY_W (EDD_KEY_W)
  ) u_edd (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .upd_valid_i (edd_write),
    .upd_ready_o (edd_ready),
    .upd_id_i    (admit_flow),
    .upd_set_i   (1'b1),
    .upd_class_i (admit_i.class_two),
    .upd_key_i   (admit_i.key),
    .pop_i       (edd_pop),
    .min_valid_o (edd_min_valid),
    .min_id_o    (edd_min_id),
    .min_class_o (edd_min_class),
    .min_key_o   (edd_min_key),
    .next_valid_o(edd_next_valid),
    .next_id_o   (edd_next_id),
    .next_class_o(edd_next_class),
    .next_key_o  (edd_next_key),
    .init_done_o (edd_init_done_o)
  );

  sps_ram_1r1w #(
    .DEPTH(FLOWS),
    .WIDTH($bits(sched_t))
  ) u_record_ram (
    .clk_i    (clk_i),
    .rd_en_i  (edd_pop),
    .rd_addr_i(edd_min_id),
    .rd_data_o(record_rd),
    .wr_en_i  (init_busy_i || record_write_q),
    .wr_addr_i(init_busy_i ? init_addr : entry_flow),
    .wr_data_i(init_busy_i ? '0 : entry_i.packet)
  );

  // ===========================================================================
  // Bypass registers
  // ===========================================================================

  logic   [BYPASS_REGS-1:0] bypass_first;
  logic   [BYPASS_REGS-1:0] bypass_take;
  logic                     bypass_guard;
  logic   [       ID_W-1:0] bypass_flow;
  logic   [      DUE_W-1:0] bypass_due;
  sched_t                   bypass_record;
  logic   [     STEP_W-1:0] step;
  logic   [     STEP_W-1:0] now_low_q;

  assign step = now_i[STEP_W-1:0] - now_low_q;

  sps_scheduler_bypass #(
    .FLOWS(FLOWS)
  ) u_bypass (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .now_i        (now_i[HOLD_W-1:0]),
    .now_step_i   (step),
    .admit_valid_i(admit_valid_i),
    .admit_i      (admit_i),
    .queue_o      (edd_write),
    .root_valid_i (edd_min_valid),
    .root_id_i    (edd_min_id),
    .root_class_i (edd_min_class),
    .root_key_i   (edd_min_key),
    .next_valid_i (edd_next_valid),
    .next_id_i    (edd_next_id),
    .next_class_i (edd_next_class),
    .next_key_i   (edd_next_key),
    .pop_i        (edd_pop),
    .first_o      (bypass_first),
    .guard_o      (bypass_guard),
    .first_flow_o (bypass_flow),
    .first_due_o  (bypass_due),
    .take_i       (bypass_take),
    .record_o     (bypass_record)
  );

  // ===========================================================================
  // Extraction
  // ===========================================================================

  // The conditions are registered one cycle ahead. A head that may leave in
  // cycle c entered the scheduler in cycle c - 11 or earlier, so when time
  // advanced LAMBDA_NS over the last ten cycles no head needs its own check;
  // else the head's entry time is checked against the key, one cycle late.
  logic [   DUE_W-1:0]               head_due;
  logic [   IDD_W-1:0]               head_idd;
  logic [   DUE_W-1:0]               head_sojourn;
  logic [ HISTORY-1:0][WINDOW_W-1:0] history_q;
  logic [WINDOW_W-1:0]               window;
  logic                              window_ok_q;
  logic                              exact_ok_q;
  logic [    ID_W-1:0]               exact_flow_q;
  logic                              lambda_ok;
  logic [         2:0]               gap_q;
  logic                              pace_ok;
  logic [         2:0]               reach_q;
  logic                              pending_q;

  assign head_due = edd_min_key[EDD_KEY_W-1:IDD_W];
  assign head_idd = ~edd_min_key[IDD_W-1:0];
  assign head_sojourn = now_i[DUE_W-1:0] - (head_due - DUE_W'(head_idd));
  assign window = now_i[WINDOW_W-1:0] - history_q[HISTORY-1];
  assign lambda_ok = window_ok_q || (exact_ok_q && (edd_min_id == exact_flow_q));

  // Pacer compares were made against the previous cycle's time plus 0, 2 and
  // 3 ns; the step to this cycle's time picks the one that holds.
  assign pace_ok = reach_q[0] || ((step >= STEP_W'(2)) && reach_q[1])
                || ((step >= STEP_W'(3)) && reach_q[2]);

  // First candidate among the root and the bypass registers. A root shown
  // for the first time entered ten cycles before and is held.
  logic            extract_ready;
  logic            root_first;
  logic            extract;
  logic [ID_W-1:0] extract_flow;

  assign extract_ready = !init_busy_i && depart_ready_i && !pending_q
                      && (32'(gap_q) >= EXTRACT_CYCLES) && pace_ok && !bypass_guard;

  logic [SHOW_CYCLES-1:0]           update_valid_q;
  logic [SHOW_CYCLES-1:0][ID_W-1:0] update_id_q;
  logic                             root_fresh;

  assign root_fresh = update_valid_q[SHOW_CYCLES-1] && (update_id_q[SHOW_CYCLES-1] == edd_min_id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= '0;
      update_id_q    <= '0;
    end else begin
      update_valid_q <= {update_valid_q[SHOW_CYCLES-2:0], edd_write};
      update_id_q    <= {update_id_q[SHOW_CYCLES-2:0], admit_flow};
    end
  end

  assign root_first   = edd_min_valid && !(|bypass_first);
  assign edd_pop      = extract_ready && root_first && !root_fresh && lambda_ok;
  assign bypass_take  = extract_ready ? bypass_first : '0;
  assign extract      = edd_pop || (|bypass_take);
  assign extract_flow = (|bypass_first) ? bypass_flow : edd_min_id;

  assign depart_issue_o  = extract;
  assign depart_flow_o   = FLOW_W'(extract_flow);
  assign depart_adt_o    = now_i;
  assign depart_period_o = record.period;
  assign depart_peak_o   = record.peak;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q    <= '0;
      window_ok_q  <= 1'b0;
      exact_ok_q   <= 1'b0;
      exact_flow_q <= '0;
      gap_q        <= 3'(EXTRACT_CYCLES);
      now_low_q    <= '0;
    end else begin
      history_q    <= {history_q[HISTORY-2:0], now_i[WINDOW_W-1:0]};
      window_ok_q  <= (32'(window) >= LAMBDA_NS);
      exact_ok_q   <= edd_min_valid && !head_sojourn[DUE_W-1] && (32'(head_sojourn) >= LAMBDA_NS);
      exact_flow_q <= edd_min_id;
      now_low_q    <= now_i[STEP_W-1:0];
      if (extract) begin
        gap_q <= 3'd1;
      end else if (32'(gap_q) < EXTRACT_CYCLES) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Departure
  // ===========================================================================

  logic              popped_q;
  logic [  ID_W-1:0] popped_flow_q;
  logic              popped_bypass_q;
  logic [TIME_W-1:0] adt_q;
  logic [ DUE_W-1:0] first_due;
  logic              overdue;

  assign first_due = (|bypass_first) ? bypass_due : head_due;
  assign overdue   = ($signed(now_i[DUE_W-1:0] - first_due) > 0);
  assign record    = popped_bypass_q ? bypass_record : record_rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q        <= 1'b0;
      popped_flow_q   <= '0;
      popped_bypass_q <= 1'b0;
      adt_q           <= '0;
      depart_valid_o  <= 1'b0;
      depart_o        <= '0;
      pending_q       <= 1'b0;
      cnt_valid_o     <= 1'b0;
      cnt_o           <= '0;
    end else begin
      popped_q        <= extract;
      popped_flow_q   <= extract_flow;
      popped_bypass_q <= |bypass_take;
      adt_q           <= now_i;
      cnt_valid_o     <= extract && overdue;
      cnt_o.flow      <= FLOW_W'(extract_flow);

      if (popped_q) begin
        depart_valid_o <= 1'b1;
        depart_o <= '{
            flow : FLOW_W'(popped_flow_q),
            ext_seq: record.ext_seq,
            slot: record.slot,
            length: record.length,
            adt: adt_q
        };
      end else if (depart_ready_i) begin
        depart_valid_o <= 1'b0;
      end
      pending_q <= extract || popped_q || (depart_valid_o && !depart_ready_i);
    end
  end

  // ===========================================================================
  // Port pacer
  // ===========================================================================

  // next_start = max{next_start, ADT - slack} + (L + overhead) x port rate.
  // The new value is ready three cycles after the pop, in time for the next.
  // The port fields are registered first, because they arrive late in the
  // cycle, so the fields of the extraction cycle meet the record in the next.
  // The sum of the partial products is left to the start adders.
  logic [ RATE_W-1:0] port_rate_q;
  logic [        7:0] overhead_q;
  logic [  LEN_W-1:0] wire_len;
  logic               port_time_valid;
  logic [ PROD_W-1:0] port_time;
  logic [FIXED_W-1:0] next_start_q;
  logic [ TIME_W-1:0] adt2_q;
  logic               pace2_q;
  logic               pace_sel_q;
  logic [FIXED_W-1:0] keep_start_q;
  logic [FIXED_W-1:0] reset_start_q;
  logic [FIXED_W-1:0] start_view;
  logic [ TIME_W:0]   adt_slack;

  assign adt_slack = {1'b0, adt_q} - (TIME_W + 1)'(PACER_SLACK_NS);
  assign wire_len  = record.frame_len + LEN_W'(overhead_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_rate_q <= '0;
      overhead_q  <= '0;
    end else begin
      port_rate_q <= port_rate_i;
      overhead_q  <= port_overhead_i;
    end
  end

  sps_shaper_mul #(
    .OUTPUT_REG(1'b0)
  ) u_port_time (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (popped_q),
    .length_i (wire_len),
    .rate_i   (port_rate_q),
    .valid_o  (port_time_valid),
    .product_o(port_time)
  );

  function automatic logic reaches(input logic [TIME_W-1:0] now, input int unsigned ahead,
                                   input logic [FIXED_W-1:0] start);
    stime_t margin;
    margin = stime_t'(now) + stime_t'(ahead) - stime_t'(start[FIXED_W-1:FRAC_W])
           - stime_t'(start[FRAC_W-1:0] != '0);
    return margin >= 0;
  endfunction

  assign start_view = !pace2_q ? next_start_q : (pace_sel_q ? reset_start_q : keep_start_q);

  // The compares run on all three candidates and the result is selected, to
  // keep the selection out of the 66-bit compare path
  logic [2:0] reach_hold;
  logic [2:0] reach_keep;
  logic [2:0] reach_reset;

  assign reach_hold = {
    reaches(now_i, 3, next_start_q),
    reaches(now_i, 2, next_start_q),
    reaches(now_i, 0, next_start_q)
  };
  assign reach_keep = {
    reaches(now_i, 3, keep_start_q),
    reaches(now_i, 2, keep_start_q),
    reaches(now_i, 0, keep_start_q)
  };
  assign reach_reset = {
    reaches(now_i, 3, reset_start_q),
    reaches(now_i, 2, reset_start_q),
    reaches(now_i, 0, reset_start_q)
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_start_q  <= '0;
      adt2_q        <= '0;
      pace2_q       <= 1'b0;
      pace_sel_q    <= 1'b0;
      keep_start_q  <= '0;
      reset_start_q <= '0;
      reach_q       <= '0;
    end else begin
      adt2_q        <= adt_slack[TIME_W] ? '0 : adt_slack[TIME_W-1:0];

      pace2_q       <= port_time_valid;
      pace_sel_q    <= adt2_q > next_start_q[FIXED_W-1:FRAC_W];
      keep_start_q  <= next_start_q + FIXED_W'(port_time);
      reset_start_q <= {adt2_q, FRAC_W'(0)} + FIXED_W'(port_time);

      next_start_q  <= start_view;
      reach_q       <= !pace2_q ? reach_hold : (pace_sel_q ? reach_reset : reach_keep);
    end
  end

  // Only the record is taken from the later copy of the entry
  logic unused_entry;

  assign unused_entry = ^{entry_valid_i, entry_i.first, entry_i.g, entry_i.class_two, entry_i.key};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef SPS_ASSERTIONS_ON
  // Time of the last extraction and the flows in the queue
  logic [      3:0] since_q;
  logic [FLOWS-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q  <= '1;
      queued_q <= '0;
    end else begin
      if (extract) begin
        since_q <= 4'd1;
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
      if (edd_write) begin
        queued_q[admit_flow] <= 1'b1;
      end
      if (edd_pop) begin
        queued_q[edd_min_id] <= 1'b0;
      end
    end
  end

  `SPS_ASSERT(a_sched_spacing, extract |-> (32'(since_q) >= EXTRACT_CYCLES))
  `SPS_ASSERT(a_sched_lambda,
              edd_pop |-> !head_sojourn[DUE_W-1] && (32'(head_sojourn) >= LAMBDA_NS))
  `SPS_ASSERT(a_sched_pacer, extract |-> reaches(now_i, 0, next_start_q))
  `SPS_ASSERT(a_sched_fresh, edd_pop |-> !root_fresh)
  `SPS_ASSERT(a_sched_admit_entry, entry_valid_i == $past(admit_valid_i))
  `SPS_ASSERT(a_sched_admit_flow, entry_valid_i |-> entry_i.flow == $past(admit_i.flow))
  `SPS_ASSERT(a_sched_record_write, record_write_q |-> entry_valid_i)
  `SPS_ASSERT(a_sched_admit_alone, admit_valid_i |-> !queued_q[admit_flow])
`endif

  `SPS_ASSERT(a_sched_port_time, port_time_valid == $past(extract, 2))
  `SPS_ASSERT(a_sched_entry_ready, edd_write |-> edd_ready)
  `SPS_ASSERT(a_sched_entry_range, entry_valid_i |-> 32'(entry_i.flow) < FLOWS)
  `SPS_ASSERT(a_sched_admit_range, admit_valid_i |-> 32'(admit_i.flow) < FLOWS)
  `SPS_ASSERT(a_sched_ready_held, depart_valid_o |-> depart_ready_i)
  `SPS_ASSERT_HANDSHAKE(a_sched_depart, depart_valid_o, depart_ready_i, depart_o)
  `SPS_ASSERT_KNOWN(a_sched_depart_known, depart_valid_o)
  `SPS_ASSERT_KNOWN(a_sched_cnt_known, cnt_valid_o)

  // Register over the root, the guard and a root shown for the first time
  `SPS_COVER(c_sched_bypass_over_root, (|bypass_take) && edd_min_valid)
  `SPS_COVER(c_sched_guard, bypass_guard && depart_ready_i && !pending_q
                            && (32'(gap_q) >= EXTRACT_CYCLES) && pace_ok)
  `SPS_COVER(c_sched_root_fresh, extract_ready && root_first && root_fresh)

endmodule
