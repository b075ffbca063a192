// =============================================================================
// sps_playout.sv : time map, play pointer, gap skipping and release
// =============================================================================

module sps_playout
  import sps_pkg::*;
  import sps_playout_pkg::*;
#(
    // Places per flow in the shaper's regulator buffer
    parameter int unsigned CREDITS = 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic        [TIME_W-1:0] now_i,
    input global_cfg_t              cfg_i,

    // Flow parameters
    input logic                      param_valid_i,
    input logic         [FLOW_W-1:0] param_flow_i,
    input flow_params_t              param_i,

    // Completed writes and flow commands
    input  logic     written_valid_i,
    input  written_t written_i,
    output logic     written_ready_o,

    // Release to the shaper and its credit
    output logic                  release_valid_o,
    output release_t              release_o,
    input  logic                  credit_valid_i,
    input  logic     [FLOW_W-1:0] credit_flow_i,

    // Slot release to the merge
    output logic  free_valid_o,
    output free_t free_o,
    input  logic  free_ready_i,

    output logic           cnt_valid_o,
    output playout_count_t cnt_o,
    output logic           init_done_o
);

  `include "sps_assert.svh"

  if ((CREDITS == 0) || (CREDITS >= (1 << CREDIT_W))) begin : g_credits_check
    $error("CREDITS must lie between 1 and %0d", (1 << CREDIT_W) - 1);
  end

  // ===========================================================================
  // Types
  // ===========================================================================

  stage_t                           stage_q       [2:7];
  stage_t                           cur           [1:7];

  // ===========================================================================
  // Time map
  // ===========================================================================

  stream_payload_t                  in_payload;
  logic                             head_valid;
  logic                             head_take;
  logic            [    FLOW_W-1:0] head_flow;
  logic            [    TIME_W-1:0] head_deadline;
  logic                             head_jump;
  stream_payload_t                  head;
  logic                             map_init_done;
  logic                             map_ready;
  logic            [DEADLINE_W-1:0] head_stamp;

  assign head_stamp = head_deadline[DEADLINE_W-1:0];

  always_comb begin
    in_payload         = '0;
    in_payload.is_cmd  = written_i.is_cmd;
    in_payload.cmd     = written_i.cmd;
    in_payload.ext_seq = written_i.ext_seq;
    in_payload.slot    = written_i.slot;
    in_payload.length  = written_i.length;
    in_payload.start   = written_i.start;
    in_payload.error   = written_i.error;
  end

  sps_time_map #(
      .PAYLOAD_W(STREAM_PAYLOAD_W),
      .DEPTH    (STREAM_DEPTH)
  ) u_time_map (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .map_limit_i   (cfg_i.map_limit),
      .param_valid_i (param_valid_i),
      .param_flow_i  (param_flow_i),
      .param_tick_i  (param_i.tick),
      .param_delay_i (param_i.delay),
      .in_valid_i    (written_valid_i && init_done_o),
      .in_ready_o    (map_ready),
      .in_flow_i     (written_i.flow),
      .in_map_i      (!written_i.is_cmd && !written_i.error),
      .in_anchor_i   (written_i.start || written_i.resync),
      .in_clear_i    (written_i.is_cmd && (written_i.cmd == FLOW_CMD_ENABLE)),
      .in_timestamp_i(written_i.timestamp),
      .in_arrival_i  (written_i.arrival),
      .in_payload_i  (in_payload),
      .out_valid_o   (head_valid),
      .out_ready_i   (head_take),
      .out_flow_o    (head_flow),
      .out_deadline_o(head_deadline),
      .out_jump_o    (head_jump),
      .out_payload_o (head),
      .init_done_o   (map_init_done)
  );

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic              init_q;
  logic [FLOW_W-1:0] init_flow_q;
  logic              plane_init_done;
  logic              timer_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b0;
      init_flow_q <= '0;
    end else if (!init_q) begin
      init_flow_q <= init_flow_q + 1'b1;
      if (init_flow_q == FLOW_W'(NUM_FLOWS - 1)) begin
        init_q <= 1'b1;
      end
    end
  end

  assign init_done_o     = init_q && map_init_done && plane_init_done && timer_init_done;
  assign written_ready_o = map_ready && init_done_o;

  // Deadlines are compared with the time of the previous cycle, so that the
  // compares start from a register. A packet can leave one cycle later for
  // it, never earlier.
  logic [DEADLINE_W-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_i[DEADLINE_W-1:0];
    end
  end

  // Only the map limit and the ring, tick and delay of a flow are used here
  logic unused_config;

  assign unused_config = ^{cfg_i.rx_enable, cfg_i.buf_base, cfg_i.port_rate, cfg_i.port_overhead,
                           cfg_i.egress_latency, cfg_i.resync_k, cfg_i.stale_window,
                           cfg_i.leg_holdoff, param_i.class_two, param_i.rate_x, param_i.rate_t,
                           param_i.tau, param_i.nominal_len, param_i.dst_mac, param_i.src_mac,
                           param_i.vlan_en, param_i.vlan_pcp, param_i.vlan_vid, param_i.src_ip,
                           param_i.dst_ip, param_i.dscp, param_i.src_port, param_i.dst_port,
                           param_i.ssrc, head_deadline[TIME_W-1:DEADLINE_W]};

  // ===========================================================================
  // Evaluation requests, timer and flush walk
  // ===========================================================================

  logic [FREE_COUNT_W-1:0] free_count;
  logic                    issue;
  op_t                     issue_op;
  logic                    drop;
  logic                    pick_valid;
  logic [      FLOW_W-1:0] pick_flow;
  logic [    CREDIT_W-1:0] pick_credits;
  logic                    pick_take;
  logic                    head_busy;
  logic                    lock;
  logic                    fire_valid;
  logic [      FLOW_W-1:0] fire_flow;
  logic                    timer_req;
  logic                    timer_set;
  logic [       KEY_W-1:0] timer_key;
  logic                    wake;
  logic                    unlock;
  logic                    flush_start;
  logic                    flush_valid;
  logic                    flush_end;
  logic [      FLOW_W-1:0] flush_flow;
  logic [ SLOT_WORD_W-1:0] flush_word;
  logic                    flush_take;
  logic [  SLOT_WORDS-1:0] summary;
  logic                    commit_store;
  logic                    free_done;

  sps_play_arbiter #(
      .CREDITS(CREDITS)
  ) u_arbiter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .credit_valid_i(credit_valid_i),
      .credit_flow_i (credit_flow_i),
      .fire_valid_i  (fire_valid),
      .fire_flow_i   (fire_flow),
      .wake_valid_i  (wake),
      .wake_flow_i   (cur[7].op.flow),
      .drop_valid_i  (drop),
      .drop_flow_i   (head_flow),
      .lock_valid_i  (lock),
      .lock_flow_i   (head_flow),
      .unlock_valid_i(unlock),
      .unlock_flow_i (cur[7].op.flow),
      .query_flow_i  (head_flow),
      .query_busy_o  (head_busy),
      .pick_valid_o  (pick_valid),
      .pick_flow_o   (pick_flow),
      .pick_credits_o(pick_credits),
      .pick_take_i   (pick_take)
  );

  sps_play_timer u_timer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .now_key_i   (now_q[KEY_W-1:0]),
      .req_valid_i (timer_req),
      .req_flow_i  (cur[7].op.flow),
      .req_set_i   (timer_set),
      .req_key_i   (timer_key),
      .fire_valid_o(fire_valid),
      .fire_flow_o (fire_flow),
      .init_done_o (timer_init_done)
  );

  sps_play_flush u_flush (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(flush_start),
      .start_flow_i (cur[7].op.flow),
      .start_ring_i (cur[7].ring),
      .summary_i    (summary),
      .op_valid_o   (flush_valid),
      .op_end_o     (flush_end),
      .op_flow_o    (flush_flow),
      .op_word_o    (flush_word),
      .op_take_i    (flush_take)
  );

  // ===========================================================================
  // Stage 0: issue
  // ===========================================================================

  sps_play_issue u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_q),
      .head_valid_i   (head_valid),
      .head_i         (head),
      .head_flow_i    (head_flow),
      .head_deadline_i(head_stamp),
      .head_jump_i    (head_jump),
      .head_busy_i    (head_busy),
      .head_take_o    (head_take),
      .pick_valid_i   (pick_valid),
      .pick_flow_i    (pick_flow),
      .pick_credits_i (pick_credits),
      .pick_take_o    (pick_take),
      .flush_valid_i  (flush_valid),
      .flush_end_i    (flush_end),
      .flush_flow_i   (flush_flow),
      .flush_word_i   (flush_word),
      .flush_take_o   (flush_take),
      .free_count_i   (free_count),
      .free_done_i    (free_done),
      .issue_o        (issue),
      .issue_op_o     (issue_op),
      .lock_o         (lock),
      .drop_o         (drop)
  );

  // ===========================================================================
  // Memories
  // ===========================================================================

  play_state_t              state_rd;
  ring_t                    ring_rd;
  slot_meta_t               meta_rd;
  logic                     found;
  logic        [SLOT_W-1:0] found_slot;
  logic                     state_wr;
  play_state_t              state_wr_data;
  logic                     ring_wr;

  assign ring_wr = !init_q || param_valid_i;

  sps_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(PLAY_STATE_W)
  ) u_state_ram (
      .clk_i    (clk_i),
      .rd_en_i  (issue),
      .rd_addr_i(issue_op.flow),
      .rd_data_o(state_rd),
      .wr_en_i  (!init_q || state_wr),
      .wr_addr_i(init_q ? cur[7].op.flow : init_flow_q),
      .wr_data_i(init_q ? state_wr_data : '0)
  );

  sps_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(RING_W)
  ) u_ring_ram (
      .clk_i    (clk_i),
      .rd_en_i  (issue),
      .rd_addr_i(issue_op.flow),
      .rd_data_o(ring_rd),
      .wr_en_i  (ring_wr),
      .wr_addr_i(init_q ? param_flow_i : init_flow_q),
      .wr_data_i(init_q ? ring_t'{ring_base: param_i.ring_base, ring_log: param_i.ring_log} : '0)
  );

  // The metadata of the first present slot is read in stage 4
  sps_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(SLOT_META_W)
  ) u_meta_ram (
      .clk_i    (clk_i),
      .rd_en_i  (found),
      .rd_addr_i(found_slot),
      .rd_data_o(meta_rd),
      .wr_en_i  (commit_store),
      .wr_addr_i(cur[7].op.slot),
      .wr_data_i(slot_meta_t'{deadline: cur[7].op.deadline, length: cur[7].op.length})
  );

  // ===========================================================================
  // Stage 1: play state, slot of P, search start
  // ===========================================================================

  commit_t last_q;
  logic    m1_valid_q;
  op_t     m1_op_q;
  logic    stage_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
      m1_op_q    <= '0;
    end else begin
      m1_valid_q <= issue;
      m1_op_q    <= issue_op;
    end
  end

  always_comb begin
    stage_t first;
    first = '0;
    first.valid = m1_valid_q;
    first.op = m1_op_q;
    first.state = state_rd;
    first.ring = ring_rd;
    first.seq_next = m1_op_q.seq + 1'b1;
    first = follow(first, last_q);
    first.searched = m1_valid_q && (m1_op_q.kind == OP_EVAL) && first.state.enabled
                  && first.state.started;
    first.slot_p = first.ring.ring_base |
        (first.state.pointer[SLOT_W-1:0] & ring_mask(first.ring.ring_log));
    cur[1] = first;
    for (int unsigned k = 2; k <= 7; k++) begin
      cur[k] = follow(stage_q[k], last_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 2; k <= 7; k++) begin
        stage_q[k] <= '0;
      end
    end else begin
      for (int unsigned k = 2; k <= 7; k++) begin
        stage_q[k] <= cur[k-1];
      end
      stage_q[7].due <= cur[6].due || stage_due;
    end
  end

  // ===========================================================================
  // Stages 4 to 6: candidate of the search, deadline compare, word fetch
  // ===========================================================================

  logic                         fetch;
  logic       [SLOT_WORD_W-1:0] fetch_word;
  candidate_t                   s7_search_q;
  logic       [SLOT_WORD_W-1:0] s7_fetch_word_q;

  sps_play_search u_search (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .now_i           (now_q),
      .searched4_i     (stage_q[4].searched),
      .kind5_i         (stage_q[5].op.kind),
      .deadline5_i     (stage_q[5].op.deadline),
      .pointer5_i      (stage_q[5].state.pointer),
      .slot_p5_i       (stage_q[5].slot_p),
      .ring_log5_i     (stage_q[5].ring.ring_log),
      .valid6_i        (stage_q[6].valid),
      .kind6_i         (stage_q[6].op.kind),
      .word6_i         (stage_q[6].op.slot[SLOT_W-1:BIT_W]),
      .searched6_i     (stage_q[6].searched),
      .other6_valid_i  (cur[6].other.valid),
      .other6_offset_i (cur[6].other.offset),
      .other6_word_i   (cur[6].other.slot[SLOT_W-1:BIT_W]),
      .found_i         (found),
      .found_slot_i    (found_slot),
      .meta_rd_i       (meta_rd),
      .stage_due_o     (stage_due),
      .fetch_o         (fetch),
      .fetch_word_o    (fetch_word),
      .search_o        (s7_search_q),
      .fetch_word_q_o  (s7_fetch_word_q)
  );

  // ===========================================================================
  // Present plane
  // ===========================================================================

  logic [   SLOT_WORD_W-1:0] base_word;
  logic [SLOT_WORD_BITS-1:0] base;
  logic                      plane_wr;
  logic [SLOT_WORD_BITS-1:0] plane_bits;

  sps_present_plane u_plane (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .search_valid_i(cur[1].searched),
      .search_ring_i (cur[1].ring),
      .search_slot_i (cur[1].slot_p),
      .found_o       (found),
      .found_slot_o  (found_slot),
      .fetch_valid_i (fetch),
      .fetch_word_i  (fetch_word),
      .base_word_i   (base_word),
      .base_o        (base),
      .wr_valid_i    (plane_wr),
      .wr_word_i     (base_word),
      .wr_bits_i     (plane_bits),
      .summary_o     (summary),
      .init_done_o   (plane_init_done)
  );

  // ===========================================================================
  // Stage 7: commit
  // ===========================================================================

  candidate_t                       first7;
  play_state_t                      old_state;
  play_state_t                      new_state;
  logic        [        CREDIT_W:0] credits_now;
  logic                             credit_now;
  logic                             live;
  logic                             released;
  logic                             below;
  logic                             discard;
  logic        [        SLOT_W-1:0] target;
  logic        [SLOT_WORD_BITS-1:0] target_bit;
  logic        [SLOT_WORD_BITS-1:0] flushed;
  commit_t                          commit;

  // An evaluation acts only on a flow that was enabled and started when it
  // read the play state, because the search started from that P.
  assign first7      = first_of(s7_search_q, cur[7].other);
  assign live        = cur[7].searched && old_state.enabled && first7.valid;
  assign old_state   = cur[7].state;
  assign credits_now = (CREDIT_W + 1)'(old_state.credits) + (CREDIT_W + 1)'(cur[7].op.credits);
  assign credit_now  = (credits_now != '0);
  assign below       = old_state.started && !cur[7].op.start
                    && seq_lt(cur[7].op.seq, old_state.pointer);
  assign target      = (cur[7].op.kind == OP_EVAL) ? first7.slot : cur[7].op.slot;
  assign target_bit  = SLOT_WORD_BITS'(1) << target[BIT_W-1:0];
  assign base_word   = target[SLOT_W-1:BIT_W];
  assign flushed     = base & ring_bits(cur[7].ring);

  always_comb begin
    new_state    = old_state;
    released     = 1'b0;
    discard      = 1'b0;
    commit_store = 1'b0;
    state_wr     = 1'b0;
    plane_wr     = 1'b0;
    plane_bits   = base;
    if (cur[7].valid) begin
      case (cur[7].op.kind)
        OP_STORE: begin
          // The first packet after enable and the packet of a restart set
          // P, even when the write failed
          discard      = !old_state.enabled || cur[7].op.error || below;
          commit_store = !discard;
          state_wr     = 1'b1;
          if (old_state.enabled && (!old_state.started || cur[7].op.start)) begin
            new_state.started = 1'b1;
            new_state.pointer = cur[7].op.seq;
          end
          plane_wr   = commit_store;
          plane_bits = base | target_bit;
        end
        OP_EVAL: begin
          released          = live && first7.due && credit_now;
          state_wr          = 1'b1;
          new_state.credits = CREDIT_W'(credits_now - (CREDIT_W + 1)'(released));
          if (released) begin
            new_state.pointer = first7.seq_next;
          end
          plane_wr   = released;
          plane_bits = base & ~target_bit;
        end
        OP_ENABLE: begin
          state_wr  = 1'b1;
          new_state = '{enabled: 1'b1, started: 1'b0, credits: CREDIT_W'(CREDITS), pointer: '0};
        end
        OP_DISABLE: begin
          state_wr          = 1'b1;
          new_state.enabled = 1'b0;
        end
        OP_FLUSH: begin
          plane_wr   = 1'b1;
          plane_bits = base & ~ring_bits(cur[7].ring);
        end
        default: begin
          state_wr = 1'b0;
        end
      endcase
    end
  end

  assign state_wr_data = new_state;

  always_comb begin
    commit          = '0;
    commit.valid    = state_wr;
    commit.flow     = cur[7].op.flow;
    commit.state    = new_state;
    commit.restart  = cur[7].valid && (cur[7].op.kind == OP_STORE) && cur[7].op.start
                   && old_state.started;
    commit.stored   = commit_store;
    commit.seq      = cur[7].op.seq;
    commit.seq_next = cur[7].seq_next;
    commit.slot     = cur[7].op.slot;
    commit.length   = cur[7].op.length;
    commit.deadline = cur[7].op.deadline;
    commit.due      = cur[7].due;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else begin
      last_q <= commit;
    end
  end

  // Requests raised by the commit. A release that leaves the flow a credit
  // wakes the flow again, so that its next due packet follows at once.
  logic enable7;
  logic evaluate7;
  logic store7;
  logic flush7;

  assign enable7     = cur[7].valid && (cur[7].op.kind == OP_ENABLE);
  assign evaluate7   = cur[7].valid && (cur[7].op.kind == OP_EVAL);
  assign store7      = cur[7].valid && (cur[7].op.kind == OP_STORE);
  assign flush7      = cur[7].valid && (cur[7].op.kind == OP_FLUSH);
  assign flush_start = cur[7].valid && (cur[7].op.kind == OP_DISABLE);
  assign free_done   = store7 || flush7;
  assign wake        = commit_store || (released && (new_state.credits != '0));
  assign unlock      = evaluate7 || enable7 || flush_start;
  assign timer_req   = (evaluate7 && live && !first7.due && credit_now) || enable7;
  assign timer_set   = evaluate7;
  assign timer_key   = first7.deadline[KEY_W-1:0];

  // ===========================================================================
  // Release, slot release and counters
  // ===========================================================================

  logic count_jump;
  logic command7;

  assign count_jump = store7 && cur[7].op.jump && old_state.enabled;
  assign command7   = enable7 || (cur[7].valid && (cur[7].op.kind == OP_FLUSH_END));

  sps_play_output u_output (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .now_i            (now_i),
      .flow_i           (cur[7].op.flow),
      .seq_i            (cur[7].op.seq),
      .slot_i           (cur[7].op.slot),
      .jump_i           (count_jump),
      .discard_i        (discard),
      .flush_i          (flush7),
      .flushed_i        (flushed),
      .command_i        (command7),
      .enable_i         (enable7),
      .released_i       (released),
      .release_seq_i    (first7.seq),
      .release_slot_i   (first7.slot),
      .release_length_i (first7.length),
      .release_offset_i (first7.offset),
      .release_valid_o  (release_valid_o),
      .release_o        (release_o),
      .free_valid_o     (free_valid_o),
      .free_o           (free_o),
      .free_ready_i     (free_ready_i),
      .free_count_o     (free_count),
      .cnt_valid_o      (cnt_valid_o),
      .cnt_o            (cnt_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [ EXT_W-1:0] store_offset;
  logic [ EXT_W-1:0] ring_size;
  logic              ring_member;
  logic              forward;
  logic [SLOT_W-1:0] ring_top;

  assign store_offset = cur[7].op.seq - new_state.pointer;
  assign ring_size    = EXT_W'(1) << cur[7].ring.ring_log;
  assign ring_top     = ~ring_mask(cur[7].ring.ring_log);
  assign ring_member  = (cur[7].op.slot & ring_top) == cur[7].ring.ring_base;
  assign forward      = !seq_lt(new_state.pointer, old_state.pointer);

  `SPS_ASSERT_KNOWN(a_play_ready_known, written_ready_o)
  `SPS_ASSERT_KNOWN(a_play_release_known, release_valid_o)
  `SPS_ASSERT_KNOWN(a_play_free_known, free_valid_o)
  `SPS_ASSERT_KNOWN(a_play_cnt_known, cnt_valid_o)
  `SPS_ASSERT_HANDSHAKE(a_play_written, written_valid_i, written_ready_o, written_i)
  `SPS_ASSERT_HANDSHAKE(a_play_free, free_valid_o, free_ready_i, free_o)

  // Credit and release
  `SPS_ASSERT(a_play_release_credit, released |-> credit_now)
  `SPS_ASSERT(a_play_credit_bound, evaluate7 && old_state.enabled |-> 32'(credits_now) <= CREDITS)
  `SPS_ASSERT(a_play_release_present, released |-> (base & target_bit) != '0)
  `SPS_ASSERT(
      a_play_release_fetched,
      released |-> (base_word == s7_fetch_word_q) || (base_word == last_q.slot[SLOT_W-1:BIT_W]))
  `SPS_ASSERT(a_play_release_window, released |-> EXT_W'(first7.offset) < ring_size)

  // Play pointer and stored slots
  `SPS_ASSERT(a_play_pointer_forward,
              state_wr && old_state.started && new_state.started |-> forward)
  `SPS_ASSERT(a_play_store_new, commit_store |-> (base & target_bit) == '0)
  `SPS_ASSERT(a_play_store_window, commit_store && new_state.started |-> store_offset < ring_size)
  `SPS_ASSERT(a_play_store_in_ring, commit_store |-> ring_member)

  `SPS_COVER(c_play_release, released)
  `SPS_COVER(c_play_skip, released && (first7.offset != '0))
  `SPS_COVER(c_play_late_copy,
             released && cur[7].other.valid && (cur[7].other.offset < s7_search_q.offset))
  `SPS_COVER(c_play_restart, commit.restart && commit_store)

endmodule
