// =============================================================================
// sps_pqueue_ref.sv : reference model of the priority queue minimum
// =============================================================================

module sps_pqueue_ref #(
    parameter  int unsigned LEAVES         = 64,
    parameter  int unsigned KEY_W          = 4,
    parameter  int unsigned ENTRIES        = LEAVES,
    parameter  int unsigned UPDATE_LATENCY = 9,
    parameter  int unsigned POP_LATENCY    = 4,
    localparam int unsigned ID_W           = $clog2(LEAVES),
    localparam int unsigned ENTRY_W        = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Leaf of each entry, all different; other leaves are never set
    input logic [ENTRIES-1:0][ID_W-1:0] entry_id_i,

    // Requests taken by the queue
    input logic             accept_i,
    input logic [ ID_W-1:0] upd_id_i,
    input logic             upd_set_i,
    input logic             upd_class_i,
    input logic [KEY_W-1:0] upd_key_i,
    input logic             pop_i,
    input logic [ ID_W-1:0] pop_id_i,

    // Minimum due on the outputs in this cycle
    output logic             show_valid_o,
    output logic [ ID_W-1:0] show_id_o,
    output logic             show_class_o,
    output logic [KEY_W-1:0] show_key_o,

    // Minimum of the leaves set now
    output logic             settled_o,
    output logic             live_any_o,
    output logic [ ID_W-1:0] live_id_o,
    output logic             live_class_o,
    output logic [KEY_W-1:0] live_key_o,

    // Best leaf left unchanged for the update latency
    output logic             aged_any_o,
    output logic [ ID_W-1:0] aged_id_o,
    output logic             aged_class_o,
    output logic [KEY_W-1:0] aged_key_o,
    output logic             pop_recent_o,

    // Leaf popped and not set again since
    output logic            popped_o,
    input  logic [ID_W-1:0] popped_id_i,

    // The key of this update lies within a quarter range of every key held
    output logic upd_key_near_o
);

  // ===========================================================================
  // Types and order
  // ===========================================================================

  localparam int unsigned FLIGHT = UPDATE_LATENCY - 1;
  localparam int unsigned AGE_W = $clog2(UPDATE_LATENCY + 1);
  localparam int unsigned HIDE_W = $clog2(POP_LATENCY + 1);

  typedef struct packed {
    logic             valid;
    logic             cls;
    logic [KEY_W-1:0] key;
  } leaf_t;

  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    logic               set;
    logic               cls;
    logic [KEY_W-1:0]   key;
  } request_t;

  typedef leaf_t [ENTRIES-1:0] table_t;

  // Class first, then the key serially, then the lower leaf
  function automatic logic ahead_of(input logic cls_a, input logic [KEY_W-1:0] key_a,
                                    input logic [ID_W-1:0] id_a, input logic cls_b,
                                    input logic [KEY_W-1:0] key_b, input logic [ID_W-1:0] id_b);
    logic [KEY_W-1:0] diff;
    diff = key_a - key_b;
    if (cls_a != cls_b) begin
      ahead_of = !cls_a;
    end else if (key_a != key_b) begin
      ahead_of = diff[KEY_W-1];
    end else begin
      ahead_of = (id_a < id_b);
    end
  endfunction

  function automatic logic [ENTRY_W-1:0] best_of(input table_t leaves,
                                                 input logic [ENTRIES-1:0][ID_W-1:0] ids);
    logic [ENTRY_W-1:0] best;
    best = '0;
    for (int unsigned i = 1; i < ENTRIES; i++) begin
      if (leaves[i].valid && (!leaves[best].valid || ahead_of(
              leaves[i].cls, leaves[i].key, ids[i], leaves[best].cls, leaves[best].key, ids[best]
          ))) begin
        best = ENTRY_W'(i);
      end
    end
    best_of = best;
  endfunction

  function automatic logic any_of(input table_t leaves);
    logic any;
    any = 1'b0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      any = any | leaves[i].valid;
    end
    any_of = any;
  endfunction

  function automatic logic near(input logic [KEY_W-1:0] key_a, input logic [KEY_W-1:0] key_b);
    logic [KEY_W-1:0] diff;
    diff = key_a - key_b;
    near = (diff < KEY_W'(1 << (KEY_W - 2))) || (diff > KEY_W'(-(1 << (KEY_W - 2))));
  endfunction

  // ===========================================================================
  // Entry of each request
  // ===========================================================================

  logic [ENTRIES-1:0] upd_hit;
  logic [ENTRIES-1:0] pop_hit;
  logic [ENTRIES-1:0] popped_hit;
  logic [ENTRY_W-1:0] upd_entry;

  always_comb begin
    upd_entry = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      upd_hit[i]    = accept_i && (entry_id_i[i] == upd_id_i);
      pop_hit[i]    = pop_i && (entry_id_i[i] == pop_id_i);
      popped_hit[i] = (entry_id_i[i] == popped_id_i);
      if (entry_id_i[i] == upd_id_i) begin
        upd_entry = ENTRY_W'(i);
      end
    end
  end

  // ===========================================================================
  // Present leaves
  // ===========================================================================

  // A pop empties its leaf before an update of the same cycle is applied
  table_t                          live_q;
  logic   [ENTRIES-1:0]            popped_q;
  logic   [ENTRIES-1:0][AGE_W-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        live_q[i] <= '0;
      end
      popped_q <= '0;
      age_q    <= '0;
    end else begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (upd_hit[i]) begin
          live_q[i]   <= '{valid: upd_set_i, cls: upd_class_i, key: upd_key_i};
          popped_q[i] <= (popped_q[i] || pop_hit[i]) && !upd_set_i;
        end else if (pop_hit[i]) begin
          live_q[i].valid <= 1'b0;
          popped_q[i]     <= 1'b1;
        end

        if (upd_hit[i] || pop_hit[i]) begin
          age_q[i] <= '0;
        end else if (age_q[i] != AGE_W'(UPDATE_LATENCY)) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
      end
    end
  end

  assign popped_o = |(popped_q & popped_hit);

  // ===========================================================================
  // Shown leaves
  // ===========================================================================

  // An update shows UPDATE_LATENCY cycles after it is taken. A pop removes its
  // leaf at once and cancels the updates of that leaf still in flight.
  request_t [FLIGHT-1:0] flight_q;
  request_t [FLIGHT-1:0] flight_live;
  request_t              landing;
  table_t                shown_q;
  logic     [HIDE_W-1:0] hide_q;

  always_comb begin
    for (int unsigned i = 0; i < FLIGHT; i++) begin
      flight_live[i] = flight_q[i];
      if (pop_hit[flight_q[i].entry]) begin
        flight_live[i].valid = 1'b0;
      end
    end
  end

  assign landing = flight_live[FLIGHT-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        shown_q[i] <= '0;
      end
      hide_q <= '0;
    end else begin
      flight_q <= {
        flight_live[FLIGHT-2:0],
        request_t'({accept_i, upd_entry, upd_set_i, upd_class_i, upd_key_i})
      };
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (landing.valid && (landing.entry == ENTRY_W'(i))) begin
          shown_q[i] <= '{valid: landing.set, cls: landing.cls, key: landing.key};
        end else if (pop_hit[i]) begin
          shown_q[i].valid <= 1'b0;
        end
      end
      if (pop_i) begin
        hide_q <= HIDE_W'(POP_LATENCY - 1);
      end else if (hide_q != '0) begin
        hide_q <= hide_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Settling
  // ===========================================================================

  logic [AGE_W-1:0] quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (accept_i || pop_i) begin
      quiet_q <= '0;
    end else if (quiet_q != AGE_W'(UPDATE_LATENCY)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  table_t               aged;
  logic   [ENTRY_W-1:0] show_entry;
  logic   [ENTRY_W-1:0] live_entry;
  logic   [ENTRY_W-1:0] aged_entry;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      aged[i]       = live_q[i];
      aged[i].valid = live_q[i].valid && (age_q[i] == AGE_W'(UPDATE_LATENCY));
    end
  end

  assign pop_recent_o = (hide_q != '0);

  assign show_entry   = best_of(shown_q, entry_id_i);
  assign show_valid_o = init_done_i && any_of(shown_q) && !pop_recent_o;
  assign show_id_o    = entry_id_i[show_entry];
  assign show_class_o = shown_q[show_entry].cls;
  assign show_key_o   = shown_q[show_entry].key;

  assign settled_o    = init_done_i && (quiet_q == AGE_W'(UPDATE_LATENCY));
  assign live_entry   = best_of(live_q, entry_id_i);
  assign live_any_o   = any_of(live_q);
  assign live_id_o    = entry_id_i[live_entry];
  assign live_class_o = live_q[live_entry].cls;
  assign live_key_o   = live_q[live_entry].key;

  assign aged_entry   = best_of(aged, entry_id_i);
  assign aged_any_o   = init_done_i && any_of(aged);
  assign aged_id_o    = entry_id_i[aged_entry];
  assign aged_class_o = aged[aged_entry].cls;
  assign aged_key_o   = aged[aged_entry].key;

  always_comb begin
    upd_key_near_o = 1'b1;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (live_q[i].valid && !near(upd_key_i, live_q[i].key)) begin
        upd_key_near_o = 1'b0;
      end
      if (shown_q[i].valid && !near(upd_key_i, shown_q[i].key)) begin
        upd_key_near_o = 1'b0;
      end
    end
  end

endmodule
