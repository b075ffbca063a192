// =============================================================================
// sps_pqueue_sva.sv : priority queue properties for simulation
// =============================================================================

module sps_pqueue_sva #(
    parameter  int unsigned LEAVES = 512,
    parameter  int unsigned KEY_W  = 48,
    localparam int unsigned ID_W   = $clog2(LEAVES)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             upd_valid_i,
    input logic             upd_ready_o,
    input logic [ ID_W-1:0] upd_id_i,
    input logic             upd_set_i,
    input logic             upd_class_i,
    input logic [KEY_W-1:0] upd_key_i,
    input logic             pop_i,
    input logic             min_valid_o,
    input logic [ ID_W-1:0] min_id_o,
    input logic             min_class_o,
    input logic [KEY_W-1:0] min_key_o,
    input logic             init_done_o
);

  localparam int unsigned INIT_CYCLES = LEAVES / 8;

  // ===========================================================================
  // Reference
  // ===========================================================================

  logic                        accept;
  logic                        pop_fire;
  logic [LEAVES-1:0][ID_W-1:0] entry_id;
  logic                        show_valid;
  logic [  ID_W-1:0]           show_id;
  logic                        show_class;
  logic [ KEY_W-1:0]           show_key;
  logic                        settled;
  logic                        live_any;
  logic [  ID_W-1:0]           live_id;
  logic                        live_class;
  logic [ KEY_W-1:0]           live_key;
  logic                        aged_any;
  logic [  ID_W-1:0]           aged_id;
  logic                        aged_class;
  logic [ KEY_W-1:0]           aged_key;
  logic                        pop_recent;
  logic                        popped;
  logic                        upd_key_near;

  assign accept   = upd_valid_i && upd_ready_o;
  assign pop_fire = pop_i && min_valid_o;

  always_comb begin
    for (int unsigned i = 0; i < LEAVES; i++) begin
      entry_id[i] = ID_W'(i);
    end
  end

  sps_pqueue_ref #(
      .LEAVES (LEAVES),
      .KEY_W  (KEY_W),
      .ENTRIES(LEAVES)
  ) u_ref (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_o),
      .entry_id_i    (entry_id),
      .accept_i      (accept),
      .upd_id_i      (upd_id_i),
      .upd_set_i     (upd_set_i),
      .upd_class_i   (upd_class_i),
      .upd_key_i     (upd_key_i),
      .pop_i         (pop_fire),
      .pop_id_i      (min_id_o),
      .show_valid_o  (show_valid),
      .show_id_o     (show_id),
      .show_class_o  (show_class),
      .show_key_o    (show_key),
      .settled_o     (settled),
      .live_any_o    (live_any),
      .live_id_o     (live_id),
      .live_class_o  (live_class),
      .live_key_o    (live_key),
      .aged_any_o    (aged_any),
      .aged_id_o     (aged_id),
      .aged_class_o  (aged_class),
      .aged_key_o    (aged_key),
      .pop_recent_o  (pop_recent),
      .popped_o      (popped),
      .popped_id_i   (min_id_o),
      .upd_key_near_o(upd_key_near)
  );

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

  logic [ID_W:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // ===========================================================================
  // Requirement on the user
  // ===========================================================================

  // Keys held at one time must be serially comparable. A key set lies within
  // a quarter of the key range of every key held, which keeps them all inside
  // half the range.
  m_pq_key_near :
  assume property (@(posedge clk_i) disable iff (!rst_ni) accept && upd_set_i |-> upd_key_near);

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  a_pq_min_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    min_valid_o == show_valid);
  a_pq_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_ready_o == init_done_o);
  a_pq_init_time : assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_done_o == (32'(since_reset_q) >= INIT_CYCLES));
  a_pq_min_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    min_valid_o |-> {min_id_o, min_class_o, min_key_o} == {show_id, show_class, show_key});
  a_pq_popped_hidden : assert property (@(posedge clk_i) disable iff (!rst_ni)
    min_valid_o |-> !popped);
  a_pq_settled_min : assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled |-> (min_valid_o == live_any)
                && (!min_valid_o || {min_id_o, min_class_o, min_key_o}
                                    == {live_id, live_class, live_key}));
  a_pq_aged_shown : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aged_any && !pop_recent |-> min_valid_o
                                && !ahead_of(aged_class, aged_key, aged_id,
                                             min_class_o, min_key_o, min_id_o));

  // verilog_format: on

endmodule

bind sps_pqueue sps_pqueue_sva #(
    .LEAVES(LEAVES),
    .KEY_W (KEY_W)
) u_pqueue_sva (.*);
