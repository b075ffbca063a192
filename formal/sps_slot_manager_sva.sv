// =============================================================================
// sps_slot_manager_sva.sv : slot manager properties for simulation
// =============================================================================

module sps_slot_manager_sva
  import sps_pkg::*;
  import sps_merge_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              init_i,
    input logic         [        FLOW_W-1:0] init_addr_i,
    input slot_op_e                          op_i,
    input logic         [        FLOW_W-1:0] flow_i,
    input logic         [         EXT_W-1:0] ext_i,
    input ring_t                             ring_i,
    input logic         [        SLOT_W-1:0] free_slot_i,
    input logic         [SLOT_WORD_BITS-1:0] free_mask_i,
    input slot_result_t                      result_o,
    input logic         [     NUM_FLOWS-1:0] claimed_o,
    input logic                              m12_write_q,
    input logic         [        FLOW_W-1:0] m12_flow_q,
    input logic         [       CLAIM_W-1:0] m12_count_q
);

  // ===========================================================================
  // Reference plane and counts
  // ===========================================================================

  localparam int unsigned BIT_W = SLOT_W - SLOT_WORD_W;
  localparam int unsigned RESULT_LAG = 4;
  localparam int unsigned COUNT_LAG = 6;

  logic         [NUM_SLOTS-1:0] claimed_q;
  logic         [NUM_SLOTS-1:0] lap_q;
  logic         [  CLAIM_W-1:0] count_q       [NUM_FLOWS];
  logic         [   SLOT_W-1:0] claim_slot;
  logic                         claim_lap;
  logic         [   SLOT_W-1:0] word_base;
  logic         [  CLAIM_W-1:0] freed;
  logic         [  CLAIM_W-1:0] count_next;
  slot_result_t                 expect_result;

  assign claim_slot = ring_i.ring_base + (ext_i[SLOT_W-1:0] & SLOT_W'(ring_size(
      ring_i.ring_log
  ) - 1'b1));
  assign claim_lap = ext_i[{1'b0, ring_i.ring_log}];
  assign word_base = {free_slot_i[SLOT_W-1:BIT_W], BIT_W'(0)};

  always_comb begin
    expect_result = '0;
    freed         = '0;
    unique case (op_i)
      SLOT_CLAIM: begin
        expect_result.slot      = claim_slot;
        expect_result.accepted  = !claimed_q[claim_slot];
        expect_result.duplicate = claimed_q[claim_slot] && (lap_q[claim_slot] == claim_lap);
        expect_result.overrun   = claimed_q[claim_slot] && (lap_q[claim_slot] != claim_lap);
      end
      SLOT_FREE_ONE: begin
        freed = CLAIM_W'(claimed_q[free_slot_i]);
      end
      SLOT_FREE_WORD: begin
        for (int unsigned b = 0; b < SLOT_WORD_BITS; b++) begin
          freed = freed + CLAIM_W'(free_mask_i[b] && claimed_q[word_base+SLOT_W'(b)]);
        end
      end
      default: begin
      end
    endcase
    count_next = count_q[flow_i] + CLAIM_W'(expect_result.accepted) - freed;
  end

  slot_result_t [RESULT_LAG-1:0]              result_pipe_q;
  logic         [ COUNT_LAG-1:0]              op_pipe_q;
  logic         [ COUNT_LAG-1:0][ FLOW_W-1:0] flow_pipe_q;
  logic         [ COUNT_LAG-1:0][CLAIM_W-1:0] count_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_pipe_q <= '0;
      op_pipe_q     <= '0;
    end else begin
      result_pipe_q <= {result_pipe_q[RESULT_LAG-2:0], expect_result};
      op_pipe_q     <= {op_pipe_q[COUNT_LAG-2:0], op_i != SLOT_NONE};
    end
  end

  always_ff @(posedge clk_i) begin
    flow_pipe_q  <= {flow_pipe_q[COUNT_LAG-2:0], flow_i};
    count_pipe_q <= {count_pipe_q[COUNT_LAG-2:0], count_next};

    if (init_i) begin
      count_q[init_addr_i]                                                 <= '0;
      claimed_q[{init_addr_i[SLOT_WORD_W-1:0], BIT_W'(0)}+:SLOT_WORD_BITS] <= '0;
      lap_q[{init_addr_i[SLOT_WORD_W-1:0], BIT_W'(0)}+:SLOT_WORD_BITS]     <= '0;
    end else begin
      unique case (op_i)
        SLOT_CLAIM: begin
          if (!claimed_q[claim_slot]) begin
            claimed_q[claim_slot] <= 1'b1;
            lap_q[claim_slot]     <= claim_lap;
          end
        end
        SLOT_FREE_ONE: begin
          claimed_q[free_slot_i] <= 1'b0;
        end
        SLOT_FREE_WORD: begin
          claimed_q[word_base+:SLOT_WORD_BITS] <= claimed_q[word_base+:SLOT_WORD_BITS]
                                                & ~free_mask_i;
        end
        default: begin
        end
      endcase
      if (op_i != SLOT_NONE) begin
        count_q[flow_i] <= count_next;
      end
    end
  end

  // Counts as claimed_o must show them, COUNT_LAG cycles late
  logic [FLOW_W-1:0]    shown_flow;
  logic [CLAIM_W-1:0]   shown_count;
  logic [NUM_FLOWS-1:0] expect_claimed_q;
  logic [NUM_FLOWS-1:0] expect_claimed;

  assign shown_flow  = flow_pipe_q[COUNT_LAG-1];
  assign shown_count = count_pipe_q[COUNT_LAG-1];

  always_comb begin
    expect_claimed = expect_claimed_q;
    if (op_pipe_q[COUNT_LAG-1]) begin
      expect_claimed[shown_flow] = (shown_count != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_claimed_q <= '0;
    end else begin
      expect_claimed_q <= expect_claimed;
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  a_slot_accept : assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_o.accepted == result_pipe_q[RESULT_LAG-1].accepted);
  a_slot_duplicate : assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_o.duplicate == result_pipe_q[RESULT_LAG-1].duplicate);
  a_slot_overrun : assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_o.overrun == result_pipe_q[RESULT_LAG-1].overrun);
  a_slot_index : assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_pipe_q[RESULT_LAG-1].accepted |-> result_o.slot == result_pipe_q[RESULT_LAG-1].slot);
  a_slot_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_pipe_q[COUNT_LAG-1] |-> m12_write_q && m12_flow_q == shown_flow
                               && m12_count_q == shown_count);
  a_slot_claimed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    claimed_o == expect_claimed);

  // verilog_format: on

endmodule

bind sps_slot_manager sps_slot_manager_sva u_slot_manager_sva (.*);
