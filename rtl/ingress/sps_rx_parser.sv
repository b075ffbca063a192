// =============================================================================
// sps_rx_parser.sv : receive parser, leg buffer and descriptor queue
// =============================================================================

module sps_rx_parser
  import sps_pkg::*;
#(
    parameter int unsigned LEG = 0
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [TIME_W-1:0] now_i,
    input logic              ready_i,

    input logic [DATA_W-1:0] rx_tdata_i,
    input logic [KEEP_W-1:0] rx_tkeep_i,
    input logic              rx_tlast_i,
    input logic              rx_tuser_i,
    input logic              rx_tvalid_i,

    output logic     desc_valid_o,
    output rx_desc_t desc_o,
    input  logic     desc_ready_i,

    input  logic                 buf_rd_en_i,
    input  logic [LEGBUF_AW-1:0] buf_rd_addr_i,
    output logic [   DATA_W-1:0] buf_rd_data_o,
    input  logic                 buf_free_valid_i,
    input  logic [  BEATS_W-1:0] buf_free_beats_i,

    output logic       cnt_valid_o,
    output leg_count_t cnt_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned IDX_W       = 6;
  localparam int unsigned BYTES_W     = 7;
  localparam int unsigned NEED_W      = 7;
  localparam int unsigned FREE_W      = LEGBUF_AW + 1;
  localparam int unsigned DCOUNT_W    = $clog2(DESC_FIFO_DEPTH + 1);
  localparam int unsigned L2_BYTES    = 14;
  localparam int unsigned L2_TAGGED   = 18;
  localparam int unsigned IP_WORDS    = 10;
  localparam int unsigned MIN_FRAME   = 60;
  localparam int unsigned STAGES      = 3;

  localparam logic [15:0] TPID_VLAN   = 16'h8100;
  localparam logic [15:0] TYPE_IPV4   = 16'h0800;
  localparam logic [7:0]  PROTO_UDP   = 8'd17;
  localparam logic [1:0]  RTP_VERSION = 2'd2;
  // verilog_format: on

  // Beat control, valid down the whole pipeline
  typedef struct packed {
    logic               valid;
    logic               sof;
    logic               last;
    logic               user;
    logic               discard;
    logic [IDX_W-1:0]   idx;
    logic [BYTES_W-1:0] bytes;
  } beat_t;

  // Fields of the first beat that reach the descriptor
  typedef struct packed {
    logic              vlan;
    logic [31:0]       dst_ip;
    logic [15:0]       dst_port;
    logic [SEQ_W-1:0]  seq;
    logic [TS_W-1:0]   timestamp;
    logic [SSRC_W-1:0] ssrc;
    logic [15:0]       total_length;
    logic [TIME_W-1:0] arrival;
  } fields_t;

  // Check results, filled in stage by stage
  typedef struct packed {
    logic               etype_bad;
    logic               version_bad;
    logic               ihl_bad;
    logic               fragment;
    logic               not_udp;
    logic               csum_bad;
    logic               len_bad;
    logic               not_rtp;
    logic [NEED_W-1:0]  needed;
    logic [16:0]        exp_len;
    logic [IDX_W-1:0]   exp_idx;
    logic [BYTES_W-1:0] exp_bytes;
    logic               exp_small;
  } check_t;

  // Frame state at the write stage
  typedef struct packed {
    logic                 discard;
    logic                 vlan;
    check_t               check;
    logic                 no_space;
    logic                 write_ok;
    logic [LEGBUF_AW-1:0] base;
    fields_t              fields;
  } frame_t;

  // ===========================================================================
  // Input register
  // ===========================================================================

  beat_t              in_beat;
  logic  [DATA_W-1:0] in_data_q;
  logic  [KEEP_W-1:0] in_keep_q;
  logic               in_valid_q;
  logic               in_last_q;
  logic               in_user_q;
  logic               in_ready_q;
  logic               in_vlan_q;
  logic  [TIME_W-1:0] in_now_q;
  logic  [DATA_W-1:0] rx_data_masked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= rx_tvalid_i;
    end
  end

  // Bytes past the end of a frame read as zero for every check
  always_comb begin
    for (int lane = 0; lane < KEEP_W; lane++) begin
      rx_data_masked[8*lane+:8] = rx_tkeep_i[lane] ? rx_tdata_i[8*lane+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q  <= rx_data_masked;
    in_keep_q  <= rx_tkeep_i;
    in_last_q  <= rx_tlast_i;
    in_user_q  <= rx_tuser_i;
    in_ready_q <= ready_i;
    in_now_q   <= now_i;
  end

  // The tag is found ahead of the register, so the header select that it
  // drives starts from a flop.
  always_ff @(posedge clk_i) begin
    in_vlan_q <= ({rx_data_masked[8*12+:8], rx_data_masked[8*13+:8]} == TPID_VLAN);
  end

  // ===========================================================================
  // Stage 1: frame position and header select
  // ===========================================================================

  logic               in_frame_q;
  logic               cut_q;
  logic [  IDX_W-1:0] beat_idx_q;
  logic [BYTES_W-1:0] keep_count;
  logic [        7:0] a_ip        [MIN_DGRAM_BYTES];
  logic [       15:0] a_ethertype;

  // The first beat after reset may be the middle of a frame, so its frame is
  // marked cut and discarded like a frame that found the parser not ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      cut_q      <= 1'b1;
      beat_idx_q <= '0;
    end else if (in_valid_q) begin
      in_frame_q <= !in_last_q;
      beat_idx_q <= (in_beat.idx == '1) ? in_beat.idx : in_beat.idx + 1'b1;
      if (in_last_q) begin
        cut_q <= 1'b0;
      end
    end
  end

  always_comb begin
    keep_count = '0;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      keep_count += BYTES_W'(in_keep_q[lane]);
    end
  end

  always_comb begin
    in_beat.valid   = in_valid_q;
    in_beat.sof     = !in_frame_q;
    in_beat.last    = in_last_q;
    in_beat.user    = in_user_q;
    in_beat.discard = cut_q || !in_ready_q;
    in_beat.idx     = in_frame_q ? beat_idx_q : '0;
    in_beat.bytes   = keep_count;
  end

  always_comb begin
    for (int k = 0; k < MIN_DGRAM_BYTES; k++) begin
      a_ip[k] = in_vlan_q ? in_data_q[8*(L2_TAGGED+k)+:8] : in_data_q[8*(L2_BYTES+k)+:8];
    end
    a_ethertype = in_vlan_q ? {in_data_q[8*16+:8], in_data_q[8*17+:8]}
                            : {in_data_q[8*12+:8], in_data_q[8*13+:8]};
  end

  // ===========================================================================
  // Beat pipeline
  // ===========================================================================

  beat_t                beat_q   [1:STAGES];
  logic    [DATA_W-1:0] data_q   [1:STAGES];
  fields_t              fields_q [1:STAGES];
  fields_t              a_fields;

  always_comb begin
    a_fields.vlan         = in_vlan_q;
    a_fields.total_length = {a_ip[2], a_ip[3]};
    a_fields.dst_ip       = {a_ip[16], a_ip[17], a_ip[18], a_ip[19]};
    a_fields.dst_port     = {a_ip[22], a_ip[23]};
    a_fields.seq          = {a_ip[30], a_ip[31]};
    a_fields.timestamp    = {a_ip[32], a_ip[33], a_ip[34], a_ip[35]};
    a_fields.ssrc         = {a_ip[36], a_ip[37], a_ip[38], a_ip[39]};
    a_fields.arrival      = in_now_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= STAGES; stage++) begin
        beat_q[stage] <= '0;
      end
    end else begin
      beat_q[1] <= in_beat;
      for (int stage = 2; stage <= STAGES; stage++) begin
        beat_q[stage] <= beat_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    data_q[1]   <= in_data_q;
    fields_q[1] <= a_fields;
    for (int stage = 2; stage <= STAGES; stage++) begin
      data_q[stage]   <= data_q[stage-1];
      fields_q[stage] <= fields_q[stage-1];
    end
  end

  // ===========================================================================
  // Stage 2: field checks, lengths, header sum
  // ===========================================================================

  logic   [ 7:0] ip_q         [MIN_DGRAM_BYTES];
  logic   [15:0] ethertype_q;
  logic   [15:0] total_length;
  logic   [15:0] udp_length;
  logic          len_bad;
  logic   [16:0] l2_len;
  check_t        b_check;
  logic   [19:0] b_sum;

  always_ff @(posedge clk_i) begin
    ip_q        <= a_ip;
    ethertype_q <= a_ethertype;
  end

  assign total_length = fields_q[1].total_length;
  assign udp_length = {ip_q[24], ip_q[25]};

  assign len_bad = (total_length < 16'(MIN_DGRAM_BYTES)) || (total_length > 16'(MAX_DGRAM_BYTES))
                 || (udp_length != total_length - 16'd20);
  assign l2_len = fields_q[1].vlan ? 17'(L2_TAGGED) : 17'(L2_BYTES);

  always_comb begin
    b_check             = '0;
    b_check.etype_bad   = (ethertype_q != TYPE_IPV4);
    b_check.version_bad = (ip_q[0][7:4] != 4'd4);
    b_check.ihl_bad     = (ip_q[0][3:0] != 4'd5);
    b_check.fragment    = ip_q[6][5] || ({ip_q[6][4:0], ip_q[7]} != '0);
    b_check.not_udp     = (ip_q[9] != PROTO_UDP);
    b_check.len_bad     = len_bad;
    b_check.not_rtp     = (ip_q[28][7:6] != RTP_VERSION);
    b_check.needed      = NEED_W'(({1'b0, total_length[LEN_W-1:0]} + 13'd63) >> 6);
    b_check.exp_len     = {1'b0, total_length} + l2_len;

    b_sum               = '0;
    for (int k = 0; k < IP_WORDS; k++) begin
      b_sum += 20'({ip_q[2*k], ip_q[2*k+1]});
    end
  end

  // ===========================================================================
  // Stage 3: checksum fold, expected last beat
  // ===========================================================================

  check_t                        check2_q;
  logic   [                19:0] sum_q;
  check_t                        c_check;
  logic   [BEAT_SHIFT+IDX_W-1:0] exp_end;
  logic   [                16:0] folded;

  always_ff @(posedge clk_i) begin
    check2_q <= b_check;
    sum_q    <= b_sum;
  end

  // The header is good when its ones-complement sum folds to 0xFFFF. The
  // first fold cannot reach 0x1FFFE, so a second fold is not needed.
  always_comb begin
    c_check           = check2_q;
    exp_end           = (BEAT_SHIFT + IDX_W)'(check2_q.exp_len - 17'd1);
    c_check.exp_idx   = exp_end[BEAT_SHIFT+:IDX_W];
    c_check.exp_bytes = {1'b0, exp_end[BEAT_SHIFT-1:0]} + 1'b1;
    c_check.exp_small = (check2_q.exp_len < 17'(MIN_FRAME));
    folded            = {1'b0, sum_q[15:0]} + 17'(sum_q[19:16]);
    c_check.csum_bad  = (folded != 17'h0FFFF);
  end

  // ===========================================================================
  // Write stage: space, leg buffer writes, frame verdict
  // ===========================================================================

  check_t                      check_q;
  frame_t                      frame_q;
  frame_t                      fresh;
  frame_t                      cur;
  beat_t                       beat;
  logic        [   DATA_W-1:0] carry_q;
  logic        [   DATA_W-1:0] shifted;
  logic        [   DATA_W-1:0] joined;
  logic        [LEGBUF_AW-1:0] wr_base_q;
  logic        [   FREE_W-1:0] free_q;
  logic        [   FREE_W-1:0] free_now;
  logic        [LEGBUF_AW-1:0] base_now;
  logic        [  BEATS_W-1:0] commit_beats;
  logic                        header_bad;
  logic        [    IDX_W-1:0] beat_offset;
  logic                        beat_write;
  logic        [LEGBUF_AW-1:0] beat_addr;
  logic                        exact_len;
  logic                        padded_len;
  logic                        frame_len_ok;
  logic                        desc_full;
  logic        [ DCOUNT_W-1:0] desc_count;
  rx_counter_e                 reason;
  rx_desc_t                    desc_d;

  // Commit stage registers
  logic                        cm_valid_q;
  logic                        cm_good_q;
  rx_counter_e                 cm_reason_q;
  logic        [  BEATS_W-1:0] cm_beats_q;
  rx_desc_t                    cm_desc_q;
  logic                        cm_flush_q;
  logic        [LEGBUF_AW-1:0] cm_flush_addr_q;

  always_ff @(posedge clk_i) begin
    check_q <= c_check;
  end

  assign beat = beat_q[STAGES];

  // A frame committing this cycle has not yet left free_q and wr_base_q
  assign commit_beats = (cm_valid_q && cm_good_q) ? cm_beats_q : '0;
  assign free_now = free_q - FREE_W'(commit_beats);
  assign base_now = wr_base_q + LEGBUF_AW'(commit_beats);

  assign header_bad = check_q.etype_bad || check_q.version_bad || check_q.ihl_bad
                   || check_q.fragment || check_q.not_udp || check_q.csum_bad
                   || check_q.len_bad || check_q.not_rtp;

  always_comb begin
    fresh          = '0;
    fresh.discard  = beat.discard;
    fresh.vlan     = fields_q[STAGES].vlan;
    fresh.check    = check_q;
    fresh.no_space = (FREE_W'(check_q.needed) > free_now);
    fresh.write_ok = !beat.discard && !header_bad && !fresh.no_space;
    fresh.base     = base_now;
    fresh.fields   = fields_q[STAGES];
    cur            = beat.sof ? fresh : frame_q;
  end

  // The datagram starts 14 or 18 bytes into the first beat and is realigned
  // through the carry. The first beat writes nothing, so the write path takes
  // the frame state from frame_q and not through the first-beat select.
  assign shifted = cur.vlan ? (data_q[STAGES] >> (8 * L2_TAGGED))
                            : (data_q[STAGES] >> (8 * L2_BYTES));
  assign joined  = carry_q | (frame_q.vlan ? (data_q[STAGES] << (8 * (BEAT_BYTES - L2_TAGGED)))
                                           : (data_q[STAGES] << (8 * (BEAT_BYTES - L2_BYTES))));

  // Beat k of the frame completes datagram beat k - 1
  assign beat_offset = beat.idx - 1'b1;
  assign beat_write  = beat.valid && !beat.sof && frame_q.write_ok
                    && (NEED_W'(beat_offset) < frame_q.check.needed);
  assign beat_addr = frame_q.base + LEGBUF_AW'(beat_offset);

  // Verdict at the last beat. A datagram shorter than 46 or 42 bytes must be
  // padded to a 60-byte frame, and a longer one must fill the frame exactly.
  assign exact_len = (beat.idx == cur.check.exp_idx) && (beat.bytes == cur.check.exp_bytes);
  assign padded_len = (beat.idx == '0) && (beat.bytes == BYTES_W'(MIN_FRAME));
  assign frame_len_ok = cur.check.exp_small ? padded_len : exact_len;
  assign desc_full    = (desc_count + DCOUNT_W'(cm_valid_q && cm_good_q))
                     >= DCOUNT_W'(DESC_FIFO_DEPTH);

  always_comb begin
    if (cur.discard) begin
      reason = RXC_NOT_READY;
    end else if (beat.user) begin
      reason = RXC_MAC_ERROR;
    end else if (cur.check.etype_bad || cur.check.version_bad) begin
      reason = RXC_NOT_IPV4;
    end else if (cur.check.ihl_bad) begin
      reason = RXC_OPTIONS;
    end else if (cur.check.fragment) begin
      reason = RXC_FRAGMENT;
    end else if (cur.check.not_udp) begin
      reason = RXC_NOT_UDP;
    end else if (cur.check.csum_bad) begin
      reason = RXC_CHECKSUM;
    end else if (cur.check.len_bad || !frame_len_ok) begin
      reason = RXC_LENGTH;
    end else if (cur.check.not_rtp) begin
      reason = RXC_NOT_RTP;
    end else if (cur.no_space) begin
      reason = RXC_BUF_OVERFLOW;
    end else if (desc_full) begin
      reason = RXC_DESC_OVERFLOW;
    end else begin
      reason = RXC_FRAME;
    end
  end

  always_comb begin
    desc_d           = '0;
    desc_d.leg       = 1'(LEG);
    desc_d.dst_ip    = cur.fields.dst_ip;
    desc_d.dst_port  = cur.fields.dst_port;
    desc_d.seq       = cur.fields.seq;
    desc_d.timestamp = cur.fields.timestamp;
    desc_d.ssrc      = cur.fields.ssrc;
    desc_d.length    = cur.fields.total_length[LEN_W-1:0];
    desc_d.buf_ptr   = cur.base;
    desc_d.arrival   = cur.fields.arrival;
  end

  // Frame state and carry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
    end else if (beat.valid && beat.sof) begin
      frame_q <= fresh;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat.valid) begin
      carry_q <= shifted;
    end
  end

  // Commit stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cm_valid_q      <= 1'b0;
      cm_good_q       <= 1'b0;
      cm_reason_q     <= RXC_FRAME;
      cm_beats_q      <= '0;
      cm_flush_q      <= 1'b0;
      cm_flush_addr_q <= '0;
    end else begin
      cm_valid_q <= beat.valid && beat.last;
      cm_flush_q <= 1'b0;
      if (beat.valid && beat.last) begin
        cm_good_q       <= (reason == RXC_FRAME);
        cm_reason_q     <= reason;
        cm_beats_q      <= BEATS_W'(cur.check.needed);
        cm_flush_q      <= (reason == RXC_FRAME) && (NEED_W'(beat.idx) < cur.check.needed);
        cm_flush_addr_q <= cur.base + LEGBUF_AW'(beat.idx);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat.valid && beat.last) begin
      cm_desc_q <= desc_d;
    end
  end

  // Write pointer and free count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_base_q <= '0;
      free_q    <= FREE_W'(LEGBUF_BEATS);
    end else begin
      wr_base_q <= base_now;
      free_q    <= free_now + (buf_free_valid_i ? FREE_W'(buf_free_beats_i) : '0);
    end
  end

  assign cnt_valid_o   = cm_valid_q;
  assign cnt_o.leg     = 1'(LEG);
  assign cnt_o.counter = cm_reason_q;

  // ===========================================================================
  // Leg buffer
  // ===========================================================================

  logic                 ram_wr_en;
  logic [LEGBUF_AW-1:0] ram_wr_addr;
  logic [   DATA_W-1:0] ram_wr_data;

  // The last datagram beat is flushed from the carry in the cycle after the
  // last frame beat. That cycle holds at most a first beat, which writes
  // nothing, so the two never meet.
  always_comb begin
    ram_wr_en   = beat_write || cm_flush_q;
    ram_wr_addr = beat_write ? beat_addr : cm_flush_addr_q;
    ram_wr_data = beat_write ? joined : carry_q;
  end

  sps_ram_1r1w #(
      .DEPTH(LEGBUF_BEATS),
      .WIDTH(DATA_W)
  ) u_leg_buffer (
      .clk_i    (clk_i),
      .rd_en_i  (buf_rd_en_i),
      .rd_addr_i(buf_rd_addr_i),
      .rd_data_o(buf_rd_data_o),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data)
  );

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================

  logic desc_push;
  logic desc_push_ready;

  assign desc_push = cm_valid_q && cm_good_q;

  sps_ram_fifo #(
      .DEPTH(DESC_FIFO_DEPTH),
      .WIDTH($bits(rx_desc_t))
  ) u_desc_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(desc_push),
      .push_data_i (cm_desc_q),
      .push_ready_o(desc_push_ready),
      .pop_valid_o (desc_valid_o),
      .pop_data_o  (desc_o),
      .pop_ready_i (desc_ready_i),
      .count_o     (desc_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_keep_nonzero, rx_tvalid_i |-> (rx_tkeep_i != '0))
  `SPS_ASSERT(a_keep_contiguous, rx_tvalid_i |-> ((rx_tkeep_i & (rx_tkeep_i + 1'b1)) == '0))
  `SPS_ASSERT(a_keep_full, (rx_tvalid_i && !rx_tlast_i) |-> (rx_tkeep_i == '1))
  `SPS_ASSERT(a_free_bound, free_q <= FREE_W'(LEGBUF_BEATS))
  `SPS_ASSERT(a_free_return, buf_free_valid_i |-> (buf_free_beats_i != '0))
  `SPS_ASSERT(a_one_write, !(beat_write && cm_flush_q))
  `SPS_ASSERT(a_space_reserved,
              (beat.valid && beat.sof && fresh.write_ok) |-> (FREE_W'(check_q.needed) <= free_now))
  `SPS_ASSERT(a_write_in_frame, beat_write |-> (NEED_W'(beat_offset) < cur.check.needed))
  `SPS_ASSERT(a_write_frame_state, beat_write |-> (cur == frame_q))
  `SPS_ASSERT(a_desc_push_room, desc_push |-> desc_push_ready)
  `SPS_ASSERT(a_commit_beats, (cm_valid_q && cm_good_q) |-> (cm_beats_q != '0))
  `SPS_ASSERT(a_commit_max, (cm_valid_q && cm_good_q) |-> (cm_beats_q <= BEATS_W'(MAX_DGRAM_BEATS)))
  `SPS_ASSERT_KNOWN(a_cnt_valid_known, cnt_valid_o)
  `SPS_ASSERT_KNOWN(a_desc_valid_known, desc_valid_o)
  `SPS_ASSERT_HANDSHAKE(a_desc_out, desc_valid_o, desc_ready_i, desc_o)

  `SPS_COVER(c_back_to_back_first, beat.valid && beat.sof && beat.last && cm_valid_q)
  `SPS_COVER(c_buf_overflow, cm_valid_q && (cm_reason_q == RXC_BUF_OVERFLOW))
  `SPS_COVER(c_desc_overflow, cm_valid_q && (cm_reason_q == RXC_DESC_OVERFLOW))
  `SPS_COVER(c_flush_with_first, cm_flush_q && beat.valid && beat.sof)

`ifdef SPS_ASSERTIONS_ON
  // Read pointer implied by the returned space. Beats from it up to the write
  // base are unread and must never be written.
  logic [LEGBUF_AW-1:0] sva_rd_ptr_q;
  logic [   FREE_W-1:0] sva_used;
  logic [LEGBUF_AW-1:0] sva_wr_offset;
  logic [     FREE_W:0] sva_free_after;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_rd_ptr_q <= '0;
    end else if (buf_free_valid_i) begin
      sva_rd_ptr_q <= sva_rd_ptr_q + LEGBUF_AW'(buf_free_beats_i);
    end
  end

  assign sva_used       = FREE_W'(LEGBUF_BEATS) - free_q;
  assign sva_wr_offset  = ram_wr_addr - sva_rd_ptr_q;
  assign sva_free_after = {1'b0, free_now} + (FREE_W + 1)'(buf_free_beats_i);

  `SPS_ASSERT(a_free_return_fits,
              buf_free_valid_i |-> (sva_free_after <= (FREE_W + 1)'(LEGBUF_BEATS)))

  `SPS_ASSERT(a_pointers_agree, LEGBUF_AW'(sva_rd_ptr_q + LEGBUF_AW'(sva_used)) == wr_base_q)
  `SPS_ASSERT(a_no_overwrite, ram_wr_en |-> (FREE_W'(sva_wr_offset) >= sva_used))
`endif

endmodule
