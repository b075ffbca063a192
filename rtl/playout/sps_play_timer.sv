// =============================================================================
// sps_play_timer.sv : per-flow playout timer on the priority queue
// =============================================================================

module sps_play_timer
  import sps_pkg::*;
  import sps_playout_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [KEY_W-1:0] now_key_i,

    // Arm (set) or clear one flow's timer
    input logic              req_valid_i,
    input logic [FLOW_W-1:0] req_flow_i,
    input logic              req_set_i,
    input logic [ KEY_W-1:0] req_key_i,

    // Expired timer, removed from the queue
    output logic              fire_valid_o,
    output logic [FLOW_W-1:0] fire_flow_o,

    output logic init_done_o
);

  `include "sps_assert.svh"

  typedef struct packed {
    logic             set;
    logic [KEY_W-1:0] key;
  } request_t;

  // ===========================================================================
  // Latest request per flow
  // ===========================================================================

  // The queue takes one update every few cycles, so each flow keeps only its
  // newest request and a pending bit. A request that arrives while its flow
  // is being read sets the bit again and is sent after.
  logic     [NUM_FLOWS-1:0] pending_q;
  logic                     pick_valid;
  logic     [   FLOW_W-1:0] pick_flow;
  logic                     take;
  logic                     upd_valid_q;
  logic     [   FLOW_W-1:0] upd_flow_q;
  logic                     upd_ready;
  request_t                 upd_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FLOWS; f++) begin
        pending_q[f] <= (pending_q[f] && !(take && (pick_flow == FLOW_W'(f))))
                     || (req_valid_i && (req_flow_i == FLOW_W'(f)));
      end
    end
  end

  sps_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH($bits(request_t))
  ) u_request_ram (
      .clk_i    (clk_i),
      .rd_en_i  (take),
      .rd_addr_i(pick_flow),
      .rd_data_o(upd_data),
      .wr_en_i  (req_valid_i),
      .wr_addr_i(req_flow_i),
      .wr_data_i(request_t'{set: req_set_i, key: req_key_i})
  );

  sps_play_pick u_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (pending_q),
      .pick_valid_o(pick_valid),
      .pick_flow_o (pick_flow),
      .pick_take_i (take)
  );

  // The read data stays on the memory output until the next read
  assign take = pick_valid && (!upd_valid_q || upd_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
      upd_flow_q  <= '0;
    end else if (take) begin
      upd_valid_q <= 1'b1;
      upd_flow_q  <= pick_flow;
    end else if (upd_ready) begin
      upd_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic              min_valid;
  logic [FLOW_W-1:0] min_id;
  logic              min_class;
  logic [ KEY_W-1:0] min_key;
  logic              pop;
  logic              pop_q;
  logic              due_q;
  logic [ KEY_W-1:0] wait_time;

  sps_pqueue #(
      .LEAVES(NUM_FLOWS),
      .KEY_W (KEY_W)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .upd_valid_i(upd_valid_q),
      .upd_ready_o(upd_ready),
      .upd_id_i   (upd_flow_q),
      .upd_set_i  (upd_data.set),
      .upd_class_i(1'b0),
      .upd_key_i  (upd_data.key),
      .pop_i      (pop),
      .min_valid_o(min_valid),
      .min_id_o   (min_id),
      .min_class_o(min_class),
      .min_key_o  (min_key),
      /* verilator lint_off PINCONNECTEMPTY */
      .next_valid_o(),
      .next_id_o   (),
      .next_class_o(),
      .next_key_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .init_done_o(init_done_o)
  );

  // ===========================================================================
  // Expiry
  // ===========================================================================

  // The compare is registered, so the leaf popped one cycle later may be a
  // different one. Whatever leaf is popped, its flow is evaluated, and the
  // evaluation arms the timer again if its packet is not yet due.
  assign wait_time = min_key - now_key_i;
  assign pop       = due_q && min_valid && !pop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= 1'b0;
      pop_q <= 1'b0;
    end else begin
      due_q <= min_valid && (wait_time[KEY_W-1] || (wait_time == '0)) && !pop;
      pop_q <= pop;
    end
  end

  assign fire_valid_o = pop;
  assign fire_flow_o  = min_id;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_timer_class, min_valid |-> !min_class)
  `SPS_ASSERT_KNOWN(a_timer_fire_known, fire_valid_o)
  `SPS_ASSERT_HANDSHAKE(a_timer_update, upd_valid_q, upd_ready, {upd_flow_q, upd_data})

endmodule
