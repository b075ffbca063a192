// =============================================================================
// sps_pqueue_props.sv : formal harness of the priority queue
// =============================================================================

module sps_pqueue_props #(
    parameter  int unsigned LEAVES    = 64,
    parameter  int unsigned KEY_W     = 2,
    parameter  int unsigned PLACEMENT = 0,
    localparam int unsigned ENTRIES   = 4,
    localparam int unsigned ID_W      = $clog2(LEAVES)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             upd_valid_i,
    input logic [ ID_W-1:0] upd_id_i,
    input logic             upd_set_i,
    input logic             upd_class_i,
    input logic [KEY_W-1:0] upd_key_i,
    input logic             pop_i
);

  // ===========================================================================
  // Queue under test
  // ===========================================================================

  localparam int unsigned INIT_CYCLES = LEAVES / 8;

  logic             upd_ready;
  logic             min_valid;
  logic [ ID_W-1:0] min_id;
  logic             min_class;
  logic [KEY_W-1:0] min_key;
  logic             next_valid;
  logic [ ID_W-1:0] next_id;
  logic             next_class;
  logic [KEY_W-1:0] next_key;
  logic             init_done;

  sps_pqueue #(
      .LEAVES(LEAVES),
      .KEY_W (KEY_W)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .upd_valid_i (upd_valid_i),
      .upd_ready_o (upd_ready),
      .upd_id_i    (upd_id_i),
      .upd_set_i   (upd_set_i),
      .upd_class_i (upd_class_i),
      .upd_key_i   (upd_key_i),
      .pop_i       (pop_i),
      .min_valid_o (min_valid),
      .min_id_o    (min_id),
      .min_class_o (min_class),
      .min_key_o   (min_key),
      .next_valid_o(next_valid),
      .next_id_o   (next_id),
      .next_class_o(next_class),
      .next_key_o  (next_key),
      .init_done_o (init_done)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Leaves in use, all other leaves stay empty. Placement 0 puts three
  // leaves into one group, so a pop promotes the group's second leaf while
  // the removal lane finds its third. Placement 1 spreads the leaves over
  // four groups, and placement 2 over both branches of a 128-leaf queue.
  function automatic logic [ENTRIES-1:0][ID_W-1:0] placement_ids(input int unsigned placement);
    unique case (placement)
      0:       placement_ids = {ID_W'(9), ID_W'(2), ID_W'(1), ID_W'(0)};
      1:       placement_ids = {ID_W'(62), ID_W'(21), ID_W'(13), ID_W'(5)};
      default: placement_ids = {ID_W'(LEAVES - 1), ID_W'(LEAVES / 2 + 1), ID_W'(8), ID_W'(1)};
    endcase
  endfunction

  localparam logic [ENTRIES-1:0][ID_W-1:0] ENTRY_IDS = placement_ids(PLACEMENT);

  // The start of the key window is a register without reset or initial value
  // that keeps its value, which the solver treats as an unknown constant
  logic [ENTRIES-1:0][ID_W-1:0] entry_id;
  logic [  KEY_W-1:0]           key_start_q;

  assign entry_id = ENTRY_IDS;

  always_ff @(posedge clk_i) begin
    key_start_q <= key_start_q;
  end

  // Keys set lie within half the key range from the window start, so the
  // serial order is total and the window can straddle the wrap
  logic               accept;
  logic               pop_fire;
  logic               key_in_window;
  logic [ENTRIES-1:0] entry_used;

  assign accept        = upd_valid_i && upd_ready;
  assign pop_fire      = pop_i && min_valid;
  assign key_in_window = (KEY_W'(upd_key_i - key_start_q) < KEY_W'(1 << (KEY_W - 1)));

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      entry_used[i] = (entry_id[i] == upd_id_i);
    end
  end

  always_comb begin
    assume (rst_ni == !first_q);
    assume (!upd_valid_i || (|entry_used));
    assume (!(accept && upd_set_i) || key_in_window);
  end

  // ===========================================================================
  // Reference
  // ===========================================================================

  logic             show_valid;
  logic [ ID_W-1:0] show_id;
  logic             show_class;
  logic [KEY_W-1:0] show_key;
  logic             settled;
  logic             live_any;
  logic [ ID_W-1:0] live_id;
  logic             live_class;
  logic [KEY_W-1:0] live_key;
  logic             aged_any;
  logic [ ID_W-1:0] aged_id;
  logic             aged_class;
  logic [KEY_W-1:0] aged_key;
  logic             pop_recent;
  logic             popped;
  logic             upd_key_near;

  sps_pqueue_ref #(
      .LEAVES (LEAVES),
      .KEY_W  (KEY_W),
      .ENTRIES(ENTRIES)
  ) u_ref (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done),
      .entry_id_i    (entry_id),
      .accept_i      (accept),
      .upd_id_i      (upd_id_i),
      .upd_set_i     (upd_set_i),
      .upd_class_i   (upd_class_i),
      .upd_key_i     (upd_key_i),
      .pop_i         (pop_fire),
      .pop_id_i      (min_id),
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
      .popped_id_i   (min_id),
      .upd_key_near_o(upd_key_near)
  );

  // The window above is the stricter form of this requirement
  logic unused_near;
  assign unused_near = upd_key_near;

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

  // ===========================================================================
  // Initialization time
  // ===========================================================================

  logic [ID_W:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // Progress: the minimum shows exactly when the model holds a leaf that has
  // reached the root, and updates are taken once initialization is done
  a_pq_min_valid : assert property (@(posedge clk_i)
    !rst_ni || (min_valid == show_valid));
  a_pq_ready : assert property (@(posedge clk_i)
    !rst_ni || (upd_ready == init_done));
  a_pq_init_time : assert property (@(posedge clk_i)
    !rst_ni || (init_done == (32'(since_reset_q) >= INIT_CYCLES)));

  // Order: the leaf shown is the least of the leaves updated at least nine
  // cycles earlier, with its own class and key
  a_pq_min_entry : assert property (@(posedge clk_i)
    !rst_ni || !min_valid || ({min_id, min_class, min_key} == {show_id, show_class, show_key}));

  // Next cycle: the minimum announced one cycle ahead, after that cycle's pop
  a_pq_next_valid : assert property (@(posedge clk_i)
    !rst_ni || (min_valid == $past(next_valid)));
  a_pq_next_entry : assert property (@(posedge clk_i)
    !rst_ni || !min_valid
    || ({min_id, min_class, min_key} == $past({next_id, next_class, next_key})));

  // Exclusion: a popped leaf is not shown again before an update sets it
  a_pq_popped_hidden : assert property (@(posedge clk_i)
    !rst_ni || !min_valid || !popped);

  // Once updates have settled, the shown entry is the least leaf set now
  a_pq_settled_min : assert property (@(posedge clk_i)
    !rst_ni || !settled || ((min_valid == live_any)
    && (!min_valid || ({min_id, min_class, min_key} == {live_id, live_class, live_key}))));

  // A leaf left alone for the update latency is shown, or a leaf ahead of it
  a_pq_aged_shown : assert property (@(posedge clk_i)
    !rst_ni || !aged_any || pop_recent
    || min_valid && !ahead_of(aged_class, aged_key, aged_id, min_class, min_key, min_id));

  // ===========================================================================
  // Reachability
  // ===========================================================================

  logic same_group;
  logic same_branch;

  assign same_group  = ((32'(upd_id_i) >> 3) == (32'(min_id) >> 3));
  assign same_branch = ((32'(upd_id_i) >> 6) == (32'(min_id) >> 6));

  c_pq_pop_and_update : cover property (@(posedge clk_i)
    rst_ni && pop_fire && accept && upd_set_i && same_group && (upd_id_i != min_id));
  c_pq_pop_and_set_again : cover property (@(posedge clk_i)
    rst_ni && pop_fire && accept && upd_set_i && (upd_id_i == min_id));
  c_pq_other_branch : cover property (@(posedge clk_i)
    rst_ni && pop_fire && accept && upd_set_i && !same_branch);
  c_pq_second_pop : cover property (@(posedge clk_i)
    rst_ni && pop_fire && $past(pop_fire, 4));

  // verilog_format: on

endmodule
