// =============================================================================
// sps_pqueue.sv : pipelined eight-way tournament priority queue
// =============================================================================

module sps_pqueue #(
  parameter  int unsigned LEAVES = 512,
  parameter  int unsigned KEY_W  = 48,
  localparam int unsigned ID_W = $clog2(LEAVES)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             upd_valid_i,
  output logic             upd_ready_o,
  input  logic [ ID_W-1:0] upd_id_i,
  input  logic             upd_set_i,
  input  logic             upd_class_i,
  input  logic [KEY_W-1:0] upd_key_i,
  input  logic             pop_i,
  output logic             min_valid_o,
  output logic [ ID_W-1:0] min_id_o,
  output logic             min_class_o,
  output logic [KEY_W-1:0] min_key_o,
  output logic             next_valid_o,
  output logic [ ID_W-1:0] next_id_o,
  output logic             next_class_o,
  output logic [KEY_W-1:0] next_key_o,
  output logic             init_done_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  // The tree always has the shape of the 512-leaf queue. A smaller queue
  // leaves the upper level-one and level-two nodes empty.
  localparam int unsigned WAYS     = 8;
  localparam int unsigned WAY_W    = 3;
  localparam int unsigned NODE_W   = 9;
  localparam int unsigned TWIGS    = 64;
  localparam int unsigned TWIG_W   = 6;
  localparam int unsigned BRANCHES = 8;
  localparam int unsigned BRANCH_W = 3;
  localparam int unsigned GROUPS   = LEAVES / WAYS;
  localparam int unsigned GROUP_W  = ID_W - WAY_W;
  localparam int unsigned ENTRY_W  = 1 + KEY_W;
  localparam int unsigned WORD_W   = WAYS * ENTRY_W;
  localparam int unsigned HIDE     = 3;  // cycles min_valid_o stays low after a pop

  if (LEAVES != 64 && LEAVES != 128 && LEAVES != 256 && LEAVES != 512) begin : g_leaves_check
    $error("sps_pqueue LEAVES must be 64, 128, 256 or 512");
  end

  typedef struct packed {
    logic             cls;
    logic [KEY_W-1:0] key;
  } entry_t;

  typedef entry_t [WAYS-1:0] word_t;

  // order[i][j] for i < j: entry i goes out ahead of entry j
  typedef logic [WAYS-1:0][WAYS-1:0] order_t;

  typedef struct packed {
    logic              valid;
    logic              cls;
    logic [KEY_W-1:0]  key;
    logic [NODE_W-1:0] id;
  } node_t;

  typedef node_t [WAYS-1:0] nodes_t;

  // Level-one node: the best two leaves of its group
  typedef struct packed {
    node_t best;
    node_t second;
  } pair_t;

  typedef pair_t [WAYS-1:0] pairs_t;

  // ===========================================================================
  // Comparison and selection
  // ===========================================================================

  // Class is compared plainly, the key serially. Equal entries go to a, the
  // lower index.
  function automatic logic goes_first(input logic cls_a, input logic [KEY_W-1:0] key_a,
                                      input logic cls_b, input logic [KEY_W-1:0] key_b);
    logic [KEY_W-1:0] diff;
    diff = key_b - key_a;
    if (cls_a != cls_b) begin
      return !cls_a;
    end
    return !diff[KEY_W-1];
  endfunction

  function automatic order_t order_word(input word_t word);
    order_t order;
    order = '0;
    for (int unsigned i = 0; i < WAYS; i++) begin
      for (int unsigned j = i + 1; j < WAYS; j++) begin
        order[i][j] = goes_first(word[i].cls, word[i].key, word[j].cls, word[j].key);
      end
    end
    return order;
  endfunction

  function automatic order_t order_nodes(input nodes_t nodes);
    order_t order;
    order = '0;
    for (int unsigned i = 0; i < WAYS; i++) begin
      for (int unsigned j = i + 1; j < WAYS; j++) begin
        order[i][j] = goes_first(nodes[i].cls, nodes[i].key, nodes[j].cls, nodes[j].key);
      end
    end
    return order;
  endfunction

  // beats[i][j]: entry i leaves before entry j; the diagonal is set
  function automatic order_t beats_of(input order_t order, input logic [WAYS-1:0] valid);
    order_t beats;
    for (int unsigned i = 0; i < WAYS; i++) begin
      for (int unsigned j = 0; j < WAYS; j++) begin
        if (i == j) begin
          beats[i][j] = 1'b1;
        end else if (i < j) begin
          beats[i][j] = valid[i] && (!valid[j] || order[i][j]);
        end else begin
          beats[i][j] = valid[i] && (!valid[j] || !order[j][i]);
        end
      end
    end
    return beats;
  endfunction

  function automatic logic [WAYS-1:0] pick_best(input order_t order, input logic [WAYS-1:0] valid);
    order_t            beats;
    logic   [WAYS-1:0] best;
    beats = beats_of(order, valid);
    for (int unsigned i = 0; i < WAYS; i++) begin
      best[i] = valid[i] && (&beats[i]);
    end
    return best;
  endfunction

  function automatic logic [WAYS-1:0] pick_second(input order_t order, input logic [WAYS-1:0] valid,
                                                  input logic [WAYS-1:0] best);
    order_t            beats;
    logic   [WAYS-1:0] second;
    beats = beats_of(order, valid);
    for (int unsigned i = 0; i < WAYS; i++) begin
      second[i] = valid[i] && !best[i] && (&(beats[i] | best));
    end
    return second;
  endfunction

  function automatic node_t node_of(input word_t word, input logic [WAYS-1:0] onehot,
                                    input logic [GROUP_W-1:0] group);
    node_t             node;
    logic  [WAY_W-1:0] way;
    node = '0;
    way  = '0;
    for (int unsigned i = 0; i < WAYS; i++) begin
      if (onehot[i]) begin
        node.cls = node.cls | word[i].cls;
        node.key = node.key | word[i].key;
        way      = way | WAY_W'(i);
      end
    end
    node.valid = |onehot;
    node.id    = NODE_W'({group, way});
    return node;
  endfunction

  function automatic node_t take_node(input nodes_t nodes, input logic [WAYS-1:0] onehot);
    node_t node;
    node = '0;
    for (int unsigned i = 0; i < WAYS; i++) begin
      node = node | (nodes[i] & {$bits(node_t) {onehot[i]}});
    end
    return node;
  endfunction

  function automatic logic [WAYS-1:0] valid_of(input nodes_t nodes);
    logic [WAYS-1:0] valid;
    for (int unsigned i = 0; i < WAYS; i++) begin
      valid[i] = nodes[i].valid;
    end
    return valid;
  endfunction

  function automatic pair_t remove_leaf(input pair_t pair, input logic [NODE_W-1:0] id);
    pair_t result;
    result = pair;
    if (pair.best.valid && (pair.best.id == id)) begin
      result.best   = pair.second;
      result.second = '0;
    end else if (pair.second.valid && (pair.second.id == id)) begin
      result.second = '0;
    end
    return result;
  endfunction

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic               init_busy_q;
  logic [GROUP_W-1:0] init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == GROUP_W'(GROUPS - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_busy_q;
  assign upd_ready_o = !init_busy_q;

  // ===========================================================================
  // State
  // ===========================================================================

  // The path register holds the level-one siblings of the next root with the
  // root's own leaf taken out, and the pair that leaf's node keeps after a pop
  typedef struct packed {
    nodes_t            cand;
    pair_t             promote;
    logic [TWIG_W-1:0] twig;
  } path_t;

  typedef struct packed {
    nodes_t              cand;
    order_t              order;
    logic [BRANCH_W-1:0] branch;
  } pick_t;

  logic  [  LEAVES-1:0] leaf_valid_q;
  pair_t                level1_q     [TWIGS];
  node_t [BRANCHES-1:0] level2_q;
  node_t                root_q;
  logic  [         1:0] hide_q;
  path_t                path_q;
  pick_t                pick_q;
  logic                 fire_q;

  // Level-one write of the removal lane
  logic                 cl_write;
  logic  [  TWIG_W-1:0] cl_twig;
  pair_t                cl_pair;

  logic                 pop_fire;
  logic  [  NODE_W-1:0] pop_leaf;
  logic  [ GROUP_W-1:0] pop_group;
  logic  [   WAY_W-1:0] pop_way;
  logic  [  TWIG_W-1:0] pop_twig;

  // The minimum shows every update accepted nine cycles earlier. After a pop
  // it hides for three cycles, until the removal has reached the root.
  assign min_valid_o = root_q.valid && (hide_q == '0) && !init_busy_q;
  assign min_id_o    = root_q.id[ID_W-1:0];
  assign min_class_o = root_q.cls;
  assign min_key_o   = root_q.key;

  assign pop_fire    = pop_i && min_valid_o;
  assign pop_leaf    = root_q.id;
  assign pop_group   = root_q.id[ID_W-1:WAY_W];
  assign pop_way     = root_q.id[WAY_W-1:0];
  assign pop_twig    = root_q.id[NODE_W-1:WAY_W];

  // ===========================================================================
  // Leaf memories
  // ===========================================================================

  // Two copies hold the same words. The update lane reads the first, the
  // removal lane of a pop reads the second, so an update and a pop can both
  // start in one cycle.
  logic                accept;
  logic                ram_wr_en;
  logic  [GROUP_W-1:0] ram_wr_addr;
  word_t               ram_wr_data;
  word_t               update_rd_data;
  word_t               removal_rd_data;

  assign accept = upd_valid_i && upd_ready_o;

  sps_ram_1r1w #(
    .DEPTH(GROUPS),
    .WIDTH(WORD_W)
  ) u_update_ram (
    .clk_i    (clk_i),
    .rd_en_i  (accept),
    .rd_addr_i(upd_id_i[ID_W-1:WAY_W]),
    .rd_data_o(update_rd_data),
    .wr_en_i  (ram_wr_en),
    .wr_addr_i(ram_wr_addr),
    .wr_data_i(ram_wr_data)
  );

  sps_ram_1r1w #(
    .DEPTH(GROUPS),
    .WIDTH(WORD_W)
  ) u_removal_ram (
    .clk_i    (clk_i),
    .rd_en_i  (pop_fire),
    .rd_addr_i(pop_group),
    .rd_data_o(removal_rd_data),
    .wr_en_i  (ram_wr_en),
    .wr_addr_i(ram_wr_addr),
    .wr_data_i(ram_wr_data)
  );

  // ===========================================================================
  // Update lane: leaf word, level one, level two
  // ===========================================================================

  // A pop is ordered after every update accepted before it. Updates still in
  // this lane lose the popped leaf on the way: the valid bits in stages B and
  // C, the selected pair in D2.

  typedef struct packed {
    logic             valid;
    logic [ID_W-1:0]  id;
    logic             set;
    logic             cls;
    logic [KEY_W-1:0] key;
  } stage_b_t;

  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    word_t              word;
    logic [WAYS-1:0]    leaf_valid;
  } stage_c_t;

  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    word_t              word;
    logic [WAYS-1:0]    leaf_valid;
    order_t             order;
  } stage_d_t;

  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    pair_t              pair;
    logic               kill;
    logic [NODE_W-1:0]  kill_leaf;
  } stage_d2_t;

  typedef struct packed {
    logic                valid;
    logic [BRANCH_W-1:0] branch;
    nodes_t              cand;
  } stage_e_t;

  typedef struct packed {
    logic                valid;
    logic [BRANCH_W-1:0] branch;
    nodes_t              cand;
    order_t              order;
  } stage_f_t;

  stage_b_t                b_q;
  stage_c_t                c_q;
  stage_d_t                d_q;
  stage_d2_t               d2_q;
  stage_e_t                e_q;
  stage_f_t                f_q;

  // Stage B: merge the update into its word
  logic      [GROUP_W-1:0] b_group;
  logic      [  WAY_W-1:0] b_way;
  word_t                   b_word;
  logic      [   WAYS-1:0] b_leaf_valid;

  assign b_group = b_q.id[ID_W-1:WAY_W];
  assign b_way   = b_q.id[WAY_W-1:0];

  always_comb begin
    // The word written one cycle earlier is not yet readable
    b_word = (c_q.valid && (c_q.group == b_group)) ? c_q.word : update_rd_data;
    if (b_q.set) begin
      b_word[b_way] = '{cls: b_q.cls, key: b_q.key};
    end
    b_leaf_valid        = leaf_valid_q[{b_group, WAY_W'(0)}+:WAYS];
    b_leaf_valid[b_way] = b_q.set;
    if (pop_fire && (pop_group == b_group)) begin
      b_leaf_valid[pop_way] = 1'b0;
    end
  end

  assign ram_wr_en   = init_busy_q || b_q.valid;
  assign ram_wr_addr = init_busy_q ? init_addr_q : b_group;
  assign ram_wr_data = init_busy_q ? '0 : b_word;

  // Stage C: compare
  logic [WAYS-1:0] c_leaf_valid;

  always_comb begin
    c_leaf_valid = c_q.leaf_valid;
    if (pop_fire && (pop_group == c_q.group)) begin
      c_leaf_valid[pop_way] = 1'b0;
    end
  end

  // Stage D: best two of the word
  logic  [WAYS-1:0] d_best;
  logic  [WAYS-1:0] d_second;
  pair_t            d_pair;

  assign d_best        = pick_best(d_q.order, d_q.leaf_valid);
  assign d_second      = pick_second(d_q.order, d_q.leaf_valid, d_best);
  assign d_pair.best   = node_of(d_q.word, d_best, d_q.group);
  assign d_pair.second = node_of(d_q.word, d_second, d_q.group);

  // Stage D2: write level one, gather the siblings
  logic   [  TWIG_W-1:0] d2_twig;
  logic   [BRANCH_W-1:0] d2_branch;
  pair_t                 d2_pair;
  nodes_t                d2_cand;

  assign d2_twig   = TWIG_W'(d2_q.group);
  assign d2_branch = d2_twig[TWIG_W-1:WAY_W];

  always_comb begin
    d2_pair = d2_q.pair;
    if (d2_q.kill) begin
      d2_pair = remove_leaf(d2_pair, d2_q.kill_leaf);
    end
    if (pop_fire && (pop_twig == d2_twig)) begin
      d2_pair = remove_leaf(d2_pair, pop_leaf);
    end
  end

  // A pop in this cycle promotes its level-one node; the gather sees that too
  always_comb begin
    for (int unsigned k = 0; k < WAYS; k++) begin
      if (WAY_W'(k) == d2_twig[WAY_W-1:0]) begin
        d2_cand[k] = d2_pair.best;
      end else if (pop_fire && (pop_twig == {d2_branch, WAY_W'(k)})) begin
        d2_cand[k] = path_q.promote.best;
      end else begin
        d2_cand[k] = level1_q[{d2_branch, WAY_W'(k)}].best;
      end
    end
  end

  // Stage F: best of the siblings
  logic  [WAYS-1:0] f_best;
  node_t            f_node;

  assign f_best = pick_best(f_q.order, valid_of(f_q.cand));
  assign f_node = take_node(f_q.cand, f_best);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_q  <= '0;
      c_q  <= '0;
      d_q  <= '0;
      d2_q <= '0;
      e_q  <= '0;
      f_q  <= '0;
    end else begin
      b_q <= '{valid: accept, id: upd_id_i, set: upd_set_i, cls: upd_class_i, key: upd_key_i};

      c_q <= '{valid: b_q.valid, group: b_group, word: b_word, leaf_valid: b_leaf_valid};

      d_q <= '{
          valid: c_q.valid,
          group: c_q.group,
          word: c_q.word,
          leaf_valid: c_leaf_valid,
          order: order_word(c_q.word)
      };

      d2_q <= '{
          valid: d_q.valid,
          group: d_q.group,
          pair: d_pair,
          kill: pop_fire && (pop_group == d_q.group),
          kill_leaf: pop_leaf
      };

      e_q <= '{valid: d2_q.valid, branch: d2_branch, cand: d2_cand};

      f_q <= '{
          valid: e_q.valid,
          branch: e_q.branch,
          cand: e_q.cand,
          order: order_nodes(e_q.cand)
      };
    end
  end

  // ===========================================================================
  // Root
  // ===========================================================================

  // The root is recomputed from level two in every cycle
  typedef struct packed {
    nodes_t nodes;
    order_t order;
  } stage_g_t;

  stage_g_t            g_q;
  logic     [WAYS-1:0] h_best;
  node_t               root_d;

  assign h_best = pick_best(g_q.order, valid_of(g_q.nodes));
  assign root_d = take_node(g_q.nodes, h_best);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_q    <= '0;
      root_q <= '0;
    end else begin
      g_q    <= '{nodes: level2_q, order: order_nodes(level2_q)};
      root_q <= root_d;
    end
  end

  // Minimum of the next cycle, hidden by a pop in this cycle. The timers
  // leave it unconnected.
  logic init_last;

  assign init_last    = (init_addr_q == GROUP_W'(GROUPS - 1));
  assign next_valid_o = root_d.valid && !pop_fire && (hide_q <= 2'd1)
                     && !(init_busy_q && !init_last);
  assign next_id_o    = root_d.id[ID_W-1:0];
  assign next_class_o = root_d.cls;
  assign next_key_o   = root_d.key;

  // ===========================================================================
  // Pop path
  // ===========================================================================

  // A pop compares the path at once and writes level two one cycle later;
  // the free-running root stages take it from there, so the next minimum
  // shows four cycles after the pop.
  pairs_t            path_raw;
  pairs_t            path_view;
  path_t             path_d;
  logic   [WAYS-1:0] p1_best;
  node_t             p1_node;

  always_comb begin
    logic [WAY_W-1:0] next_way;

    for (int unsigned k = 0; k < WAYS; k++) begin
      path_raw[k] = '0;
      for (int unsigned b = 0; b < BRANCHES; b++) begin
        path_raw[k] = path_raw[k] | (level1_q[b*WAYS+k] & {$bits(pair_t) {h_best[b]}});
      end
    end

    // Level-one writes of this cycle; the update lane has the last word
    for (int unsigned k = 0; k < WAYS; k++) begin
      path_view[k] = path_raw[k];
      if (cl_write && h_best[cl_twig[TWIG_W-1:WAY_W]] && (cl_twig[WAY_W-1:0] == WAY_W'(k))) begin
        path_view[k] = cl_pair;
      end
      if (d2_q.valid && h_best[d2_branch] && (d2_twig[WAY_W-1:0] == WAY_W'(k))) begin
        path_view[k] = d2_pair;
      end
    end

    next_way = root_d.id[2*WAY_W-1:WAY_W];
    for (int unsigned k = 0; k < WAYS; k++) begin
      path_d.cand[k] = path_view[k].best;
      if ((next_way == WAY_W'(k)) && path_view[k].best.valid
          && (path_view[k].best.id == root_d.id)) begin
        path_d.cand[k] = path_view[k].second;
      end
    end
    path_d.promote = remove_leaf(path_view[next_way], root_d.id);
    path_d.twig    = root_d.id[NODE_W-1:WAY_W];
  end

  assign p1_best = pick_best(pick_q.order, valid_of(pick_q.cand));
  assign p1_node = take_node(pick_q.cand, p1_best);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_q <= '0;
      pick_q <= '0;
      fire_q <= 1'b0;
      hide_q <= '0;
    end else begin
      path_q <= path_d;
      pick_q <= '{
          cand: path_q.cand,
          order: order_nodes(path_q.cand),
          branch: path_q.twig[TWIG_W-1:WAY_W]
      };
      fire_q <= pop_fire;
      if (pop_fire) begin
        hide_q <= 2'(HIDE);
      end else if (hide_q != '0) begin
        hide_q <= hide_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Removal lane
  // ===========================================================================

  // Recomputes the popped leaf's pair from the second memory copy, so the
  // pair has a valid second again before the next pop can come.
  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
  } stage_r1_t;

  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    word_t              word;
    logic [WAYS-1:0]    leaf_valid;
  } stage_r2_t;

  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    word_t              word;
    logic [WAYS-1:0]    leaf_valid;
    order_t             order;
  } stage_r3_t;

  stage_r1_t            r1_q;
  stage_r2_t            r2_q;
  stage_r3_t            r3_q;
  word_t                r1_word;
  logic      [WAYS-1:0] r3_best;
  logic      [WAYS-1:0] r3_second;

  assign r1_word        = (c_q.valid && (c_q.group == r1_q.group)) ? c_q.word : removal_rd_data;

  assign r3_best        = pick_best(r3_q.order, r3_q.leaf_valid);
  assign r3_second      = pick_second(r3_q.order, r3_q.leaf_valid, r3_best);
  assign cl_pair.best   = node_of(r3_q.word, r3_best, r3_q.group);
  assign cl_pair.second = node_of(r3_q.word, r3_second, r3_q.group);
  assign cl_write       = r3_q.valid;
  assign cl_twig        = TWIG_W'(r3_q.group);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_q <= '0;
      r2_q <= '0;
      r3_q <= '0;
    end else begin
      r1_q <= '{valid: pop_fire, group: pop_group};
      r2_q <= '{
          valid: r1_q.valid,
          group: r1_q.group,
          word: r1_word,
          leaf_valid: leaf_valid_q[{r1_q.group, WAY_W'(0)}+:WAYS]
      };
      r3_q <= '{
          valid: r2_q.valid,
          group: r2_q.group,
          word: r2_q.word,
          leaf_valid: r2_q.leaf_valid,
          order: order_word(r2_q.word)
      };
    end
  end

  // ===========================================================================
  // Tree writes
  // ===========================================================================

  // Level one: the update lane wins over a promotion or a removal in the same
  // cycle, because its pair already holds both. Level two: the pop path wins
  // over the update lane, because the pop path saw that lane's level-one
  // write and the lane's own gather did not see the pop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_valid_q <= '0;
      level1_q     <= '{default: '0};
      level2_q     <= '0;
    end else begin
      if (b_q.valid) begin
        leaf_valid_q[b_q.id] <= b_q.set;
      end
      if (pop_fire) begin
        leaf_valid_q[pop_leaf[ID_W-1:0]] <= 1'b0;
      end

      if (pop_fire) begin
        level1_q[pop_twig] <= path_q.promote;
      end
      if (cl_write) begin
        level1_q[cl_twig] <= cl_pair;
      end
      if (d2_q.valid) begin
        level1_q[d2_twig] <= d2_pair;
      end

      if (f_q.valid) begin
        level2_q[f_q.branch] <= f_node;
      end
      if (fire_q) begin
        level2_q[pick_q.branch] <= p1_node;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_pqueue_pop_shown, pop_i |-> min_valid_o)
  `SPS_ASSERT(a_pqueue_pop_spacing, pop_fire |-> !r1_q.valid && !r2_q.valid && !r3_q.valid)
  `SPS_ASSERT(a_pqueue_one_winner, (|valid_of(g_q.nodes)) |-> $onehot(h_best))
  `SPS_ASSERT(a_pqueue_leaf_winner, d_q.valid && (|d_q.leaf_valid) |-> $onehot(d_best))
  `SPS_ASSERT(
      a_pqueue_removal_best,
      cl_write && !(d2_q.valid && (d2_twig == cl_twig)) |-> (cl_pair.best == level1_q[cl_twig].best))
  `SPS_ASSERT(a_pqueue_next_valid, min_valid_o == $past(next_valid_o))
  `SPS_ASSERT(a_pqueue_next_root,
              min_valid_o |-> {min_id_o, min_class_o, min_key_o}
                              == $past({next_id_o, next_class_o, next_key_o}))
  `SPS_ASSERT_KNOWN(a_pqueue_min_valid_known, min_valid_o)
  `SPS_ASSERT_KNOWN(a_pqueue_ready_known, upd_ready_o)
  `SPS_ASSERT_KNOWN(a_pqueue_min_known,
                    {min_id_o, min_class_o, min_key_o} & {(ID_W + 1 + KEY_W) {min_valid_o}})

`ifdef SPS_ASSERTIONS_ON
  // Shadow state for the ordering and occupancy properties. An update shows
  // nine cycles after it is accepted; a pop removes every earlier update of
  // its leaf, shown or not.
  localparam int unsigned IN_FLIGHT = 8;

  logic [               LEAVES-1:0]           popped_q;
  logic [            IN_FLIGHT-1:0]           shadow_set_q;
  logic [            IN_FLIGHT-1:0]           shadow_any_q;
  logic [            IN_FLIGHT-1:0][ID_W-1:0] shadow_id_q;
  logic [            IN_FLIGHT-1:0]           shadow_live;
  logic [$clog2(IN_FLIGHT + 3)-1:0]           empty_run_q;

  always_comb begin
    for (int unsigned i = 0; i < IN_FLIGHT; i++) begin
      shadow_live[i] = shadow_set_q[i] && !(pop_fire && (shadow_id_q[i] == min_id_o));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q     <= '0;
      shadow_set_q <= '0;
      shadow_any_q <= '0;
      shadow_id_q  <= '0;
      empty_run_q  <= '0;
    end else begin
      shadow_set_q <= {shadow_live[IN_FLIGHT-2:0], accept && upd_set_i};
      shadow_any_q <= {shadow_any_q[IN_FLIGHT-2:0], accept};
      shadow_id_q  <= {shadow_id_q[IN_FLIGHT-2:0], upd_id_i};
      if (pop_fire) begin
        popped_q[min_id_o] <= 1'b1;
      end
      if (shadow_live[IN_FLIGHT-1]) begin
        popped_q[shadow_id_q[IN_FLIGHT-1]] <= 1'b0;
      end
      if (leaf_valid_q != '0) begin
        empty_run_q <= '0;
      end else if (empty_run_q != '1) begin
        empty_run_q <= empty_run_q + 1'b1;
      end
    end
  end

  `SPS_ASSERT(a_pqueue_popped_hidden, min_valid_o |-> !popped_q[min_id_o])
  `SPS_ASSERT(a_pqueue_empty_hidden, (32'(empty_run_q) > IN_FLIGHT) |-> !root_q.valid)
  `SPS_ASSERT(a_pqueue_shown_leaf_valid,
              min_valid_o && !(|shadow_any_q) && !b_q.valid |-> leaf_valid_q[min_id_o])
`endif

endmodule
