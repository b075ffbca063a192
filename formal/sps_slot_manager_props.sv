// =============================================================================
// sps_slot_manager_props.sv : formal harness of the slot manager
// =============================================================================

module sps_slot_manager_props
  import sps_pkg::*;
  import sps_merge_pkg::*;
#(
    parameter int unsigned FLOW0 = 3,
    parameter int unsigned FLOW1 = 258,
    parameter int unsigned BASE0 = 8,
    parameter int unsigned BASE1 = 20,
    parameter int unsigned LOG0  = 3,
    parameter int unsigned LOG1  = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input slot_op_e                      op_i,
    input logic                          flow_sel_i,
    input logic                          probe_sel_i,
    input logic     [         EXT_W-1:0] ext_i,
    input logic     [        SLOT_W-1:0] free_slot_i,
    input logic     [SLOT_WORD_BITS-1:0] free_mask_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Two flows with rings of 4 or 8 slots are modelled. Every other flow and
  // slot stays untouched.
  localparam int unsigned MODEL_FLOWS = 2;
  localparam int unsigned MODEL_SLOTS = 8;
  localparam int unsigned OFFSET_W = 3;
  localparam int unsigned BIT_W = SLOT_W - SLOT_WORD_W;
  localparam int unsigned INIT_STEPS = 2 * MODEL_FLOWS;
  localparam int unsigned RESULT_LAG = 4;
  localparam int unsigned COUNT_LAG = 6;

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // The two flows and their rings, 4 or 8 slots each, aligned and apart
  if ((FLOW0 == FLOW1) || !(LOG0 inside {2, 3}) || !(LOG1 inside {2, 3})
      || (BASE0 % (1 << LOG0) != 0) || (BASE1 % (1 << LOG1) != 0)
      || (BASE0 < BASE1 + (1 << LOG1)) && (BASE1 < BASE0 + (1 << LOG0))) begin : g_ring_check
    $error("sps_slot_manager_props needs two flows with separate rings");
  end

  localparam logic [MODEL_FLOWS-1:0][FLOW_W-1:0] FLOWS = {FLOW_W'(FLOW1), FLOW_W'(FLOW0)};
  localparam logic [MODEL_FLOWS-1:0][SLOT_W-1:0] RING_BASE = {SLOT_W'(BASE1), SLOT_W'(BASE0)};
  localparam logic [MODEL_FLOWS-1:0][RING_LOG_W-1:0] RING_LOG = {
    RING_LOG_W'(LOG1), RING_LOG_W'(LOG0)
  };

  logic [MODEL_FLOWS-1:0][     FLOW_W-1:0] flow_of;
  logic [MODEL_FLOWS-1:0][     SLOT_W-1:0] base_of;
  logic [MODEL_FLOWS-1:0][ RING_LOG_W-1:0] log_of;
  logic [MODEL_FLOWS-1:0][     SLOT_W-1:0] ring_mask;
  logic [MODEL_FLOWS-1:0][SLOT_WORD_W-1:0] ring_word;

  assign flow_of = FLOWS;
  assign base_of = RING_BASE;
  assign log_of  = RING_LOG;

  always_comb begin
    for (int unsigned f = 0; f < MODEL_FLOWS; f++) begin
      ring_mask[f] = SLOT_W'(ring_size(log_of[f]) - 1'b1);
      ring_word[f] = base_of[f][SLOT_W-1:BIT_W];
    end
  end

  // Initialization clears the count and plane word of each modelled flow
  logic [$clog2(INIT_STEPS + 2)-1:0] init_step_q;
  logic                              init;
  logic [                FLOW_W-1:0] init_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_step_q <= '0;
    end else if (init) begin
      init_step_q <= init_step_q + 1'b1;
    end
  end

  assign init = (32'(init_step_q) < INIT_STEPS);

  always_comb begin
    unique case (init_step_q)
      0:       init_addr = flow_of[0];
      1:       init_addr = flow_of[1];
      2:       init_addr = FLOW_W'(ring_word[0]);
      default: init_addr = FLOW_W'(ring_word[1]);
    endcase
  end

  // Operations name one of the two flows and stay inside its ring
  logic                       sel;
  logic  [        FLOW_W-1:0] flow;
  ring_t                      ring;
  logic  [        SLOT_W-1:0] free_offset;
  logic  [         BIT_W-1:0] ring_bit;
  logic  [SLOT_WORD_BITS-1:0] ring_bits;

  assign sel            = flow_sel_i;
  assign flow           = flow_of[sel];
  assign ring.ring_base = base_of[sel];
  assign ring.ring_log  = log_of[sel];
  assign free_offset    = free_slot_i - base_of[sel];
  assign ring_bit       = base_of[sel][BIT_W-1:0];
  assign ring_bits      = SLOT_WORD_BITS'(ring_size(log_of[sel]) - 1'b1) << ring_bit;

  always_comb begin
    assume (rst_ni == !first_q);
    assume (!init || (op_i == SLOT_NONE));
    assume ((op_i != SLOT_FREE_ONE) || ((free_offset & ~ring_mask[sel]) == '0));
    assume ((op_i != SLOT_FREE_WORD) || (free_slot_i[SLOT_W-1:BIT_W] == ring_word[sel])
                                        && ((free_mask_i & ~ring_bits) == '0));
  end

  // ===========================================================================
  // Slot manager under test
  // ===========================================================================

  slot_result_t                 result;
  logic         [NUM_FLOWS-1:0] claimed;
  logic                         probe_held;

  sps_slot_manager u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (init),
      .init_addr_i (init_addr),
      .op_i        (op_i),
      .flow_i      (flow),
      .ext_i       (ext_i),
      .ring_i      (ring),
      .free_slot_i (free_slot_i),
      .free_mask_i (free_mask_i),
      .result_o    (result),
      .probe_flow_i(flow_of[probe_sel_i]),
      .probe_held_o(probe_held),
      .claimed_o   (claimed)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  typedef logic [OFFSET_W:0] count_t;

  logic         [MODEL_FLOWS-1:0][MODEL_SLOTS-1:0] claimed_q;
  logic         [MODEL_FLOWS-1:0][MODEL_SLOTS-1:0] lap_q;
  logic         [   OFFSET_W-1:0]                  offset;
  logic                                            lap;
  logic         [     SLOT_W-1:0]                  claim_slot;
  slot_result_t                                    expect_result;
  logic         [MODEL_SLOTS-1:0]                  freed;

  assign offset     = (op_i == SLOT_CLAIM) ? OFFSET_W'(ext_i & EXT_W'(ring_mask[sel]))
                                           : OFFSET_W'(free_offset);
  assign lap = ext_i[log_of[sel]];
  assign claim_slot = base_of[sel] + SLOT_W'(offset);

  always_comb begin
    expect_result = '0;
    freed         = '0;
    unique case (op_i)
      SLOT_CLAIM: begin
        expect_result.slot      = claim_slot;
        expect_result.accepted  = !claimed_q[sel][offset];
        expect_result.duplicate = claimed_q[sel][offset] && (lap_q[sel][offset] == lap);
        expect_result.overrun   = claimed_q[sel][offset] && (lap_q[sel][offset] != lap);
      end
      SLOT_FREE_ONE: begin
        freed[offset] = 1'b1;
      end
      SLOT_FREE_WORD: begin
        freed = MODEL_SLOTS'(free_mask_i >> ring_bit);
      end
      default: begin
      end
    endcase
  end

  function automatic count_t count_of(input logic [MODEL_SLOTS-1:0] bits);
    count_t count;
    count = '0;
    for (int unsigned i = 0; i < MODEL_SLOTS; i++) begin
      count = count + count_t'(bits[i]);
    end
    count_of = count;
  endfunction

  slot_result_t [ RESULT_LAG-1:0]                  result_pipe_q;
  count_t       [  COUNT_LAG-1:0][MODEL_FLOWS-1:0] count_pipe_q;
  logic         [  COUNT_LAG-1:0]                  op_pipe_q;
  logic         [  COUNT_LAG-1:0]                  sel_pipe_q;
  logic         [MODEL_FLOWS-1:0][MODEL_SLOTS-1:0] claimed_d;

  always_comb begin
    claimed_d = claimed_q;
    if (op_i == SLOT_CLAIM) begin
      claimed_d[sel][offset] = 1'b1;
    end else begin
      claimed_d[sel] = claimed_q[sel] & ~freed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q     <= '0;
      lap_q         <= '0;
      result_pipe_q <= '0;
      count_pipe_q  <= '0;
      op_pipe_q     <= '0;
      sel_pipe_q    <= '0;
    end else begin
      claimed_q <= claimed_d;
      if ((op_i == SLOT_CLAIM) && !claimed_q[sel][offset]) begin
        lap_q[sel][offset] <= lap;
      end
      result_pipe_q <= {result_pipe_q[RESULT_LAG-2:0], expect_result};
      count_pipe_q <= {
        count_pipe_q[COUNT_LAG-2:0], {count_of(claimed_d[1]), count_of(claimed_d[0])}
      };
      op_pipe_q <= {op_pipe_q[COUNT_LAG-2:0], op_i != SLOT_NONE};
      sel_pipe_q <= {sel_pipe_q[COUNT_LAG-2:0], sel};
    end
  end

  // The count written back by the event now leaving the slot manager
  logic                 count_write;
  logic   [ FLOW_W-1:0] count_flow;
  logic   [CLAIM_W-1:0] count_value;
  count_t               model_count;

  assign count_write = u_dut.m12_write_q;
  assign count_flow  = u_dut.m12_flow_q;
  assign count_value = u_dut.m12_count_q;
  assign model_count = count_pipe_q[COUNT_LAG-1][sel_pipe_q[COUNT_LAG-1]];

  logic [NUM_FLOWS-1:0] expect_claimed;

  always_comb begin
    expect_claimed = '0;
    for (int unsigned f = 0; f < MODEL_FLOWS; f++) begin
      expect_claimed[flow_of[f]] = (count_pipe_q[COUNT_LAG-1][f] != '0);
    end
  end

  // A probed flow is held by a count that the slot manager shows in the
  // next cycle, or by an op issued in the last PROBE_SPAN cycles
  localparam int unsigned PROBE_SPAN = 4;

  logic expect_held;

  always_comb begin
    expect_held = (count_pipe_q[PROBE_SPAN][probe_sel_i] != '0)
                || ((op_i != SLOT_NONE) && (sel == probe_sel_i));
    for (int unsigned k = 0; k < PROBE_SPAN; k++) begin
      if (op_pipe_q[k] && (sel_pipe_q[k] == probe_sel_i)) begin
        expect_held = 1'b1;
      end
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // Exclusive ownership: a claim is accepted exactly when its slot is free,
  // so no slot is claimed twice, and a taken slot is told duplicate or
  // overrun by its lap
  a_slot_accept : assert property (@(posedge clk_i)
    !rst_ni || (result.accepted == result_pipe_q[RESULT_LAG-1].accepted));
  a_slot_duplicate : assert property (@(posedge clk_i)
    !rst_ni || (result.duplicate == result_pipe_q[RESULT_LAG-1].duplicate));
  a_slot_overrun : assert property (@(posedge clk_i)
    !rst_ni || (result.overrun == result_pipe_q[RESULT_LAG-1].overrun));
  a_slot_index : assert property (@(posedge clk_i)
    !rst_ni || !result_pipe_q[RESULT_LAG-1].accepted
    || (result.slot == result_pipe_q[RESULT_LAG-1].slot));

  // The claimed count of a flow equals its claimed slots, so a FREE takes off
  // only the slots that were claimed
  a_slot_count : assert property (@(posedge clk_i)
    !rst_ni || !op_pipe_q[COUNT_LAG-1]
    || count_write && (count_flow == flow_of[sel_pipe_q[COUNT_LAG-1]])
       && (count_value == CLAIM_W'(model_count)));

  // claimed_o shows a non-zero count of the modelled flows and nothing else
  a_slot_claimed : assert property (@(posedge clk_i)
    !rst_ni || (claimed == expect_claimed));

  // The probe shows a counted slot of the flow or an op of it on the way
  a_slot_probe : assert property (@(posedge clk_i)
    !rst_ni || (probe_held == expect_held));

  // ===========================================================================
  // Reachability
  // ===========================================================================

  logic same_word;
  assign same_word = (ring_word[0] == ring_word[1]);

  c_slot_overrun : cover property (@(posedge clk_i)
    rst_ni && result.overrun);
  c_slot_reclaim : cover property (@(posedge clk_i)
    rst_ni && result.accepted && $past(op_i == SLOT_FREE_WORD, RESULT_LAG + 1));
  c_slot_shared_word : cover property (@(posedge clk_i)
    rst_ni && same_word && result.duplicate && $past(result.accepted));
  c_slot_drained : cover property (@(posedge clk_i)
    rst_ni && $past(claimed[flow_of[0]]) && !claimed[flow_of[0]]);
  c_slot_probe_released : cover property (@(posedge clk_i)
    rst_ni && $past(probe_held) && !probe_held && $past(op_i == SLOT_FREE_ONE, PROBE_SPAN + 1));

  // verilog_format: on

endmodule
