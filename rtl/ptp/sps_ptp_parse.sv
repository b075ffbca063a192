// =============================================================================
// sps_ptp_parse.sv : PTP frame parser on a stream tap
// =============================================================================

module sps_ptp_parse
  import sps_ptp_pkg::*;
#(
    parameter bit          CHECK_LENGTH     = 1'b1,
    parameter bit          CHECK_HEADER_SUM = 1'b1,
    parameter bit          SKIP_FIRST_FRAME = 1'b1,
    parameter int unsigned MARK_W           = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Beats, one per cycle, without backpressure
    input logic              valid_i,
    input logic [DATA_W-1:0] data_i,
    input logic [KEEP_W-1:0] keep_i,
    input logic              last_i,
    input logic              user_i,

    // Sampled at the first beat of a frame
    input ptp_ts_t               stamp_i,
    input logic    [EPOCH_W-1:0] epoch_i,
    input logic                  enable_i,
    input logic                  ethernet_i,
    input logic                  udp_ipv4_i,
    input logic    [ MARK_W-1:0] mark_i,

    // Frame results, three cycles after the last beat
    output logic                        accept_o,
    output logic                        ethernet_o,
    output ptp_rx_ignore_t              ignore_o,
    output logic           [MARK_W-1:0] mark_o,
    output ptp_msg_t                    msg_o
);

  `include "sps_assert.svh"

  // ===========================================================================
  // Frame layout
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned HEAD_FIRST   = 12;
  localparam int unsigned HEAD_BYTES   = BEAT_BYTES - HEAD_FIRST;
  localparam int unsigned TAIL_BYTES   = 36;
  localparam int unsigned WINDOW_BYTES = BEAT_BYTES + TAIL_BYTES;
  localparam int unsigned BEATS_W      = 11;
  localparam int unsigned BYTES_W      = $clog2(BEAT_BYTES + 1);
  localparam int unsigned LEN_W        = BEATS_W + $clog2(BEAT_BYTES) + 1;
  localparam int unsigned CMP_W        = LEN_W + 1;
  localparam int unsigned SUM_W        = 20;

  localparam int unsigned L2_BYTES     = 14;
  localparam int unsigned L2_TAGGED    = 18;
  localparam int unsigned IP_BYTES     = 20;
  localparam int unsigned UDP_BYTES    = 8;
  localparam int unsigned PTP_BYTES    = 54;
  localparam int unsigned IP_WORDS     = IP_BYTES / 2;
  localparam int unsigned SAVES        = 2;
  localparam int unsigned SUM_SLOTS    = 3 * IP_WORDS - 2 * SAVES;

  localparam logic [7:0]  PROTO_UDP    = 8'd17;
  localparam logic [3:0]  IP_VERSION   = 4'd4;
  localparam logic [3:0]  IP_IHL       = 4'd5;

  // Shortest messageLength that holds the fields read
  localparam logic [15:0] LEN_HEADER   = 16'd34;
  localparam logic [15:0] LEN_STAMP    = 16'd44;
  localparam logic [15:0] LEN_PORT     = 16'd54;
  // verilog_format: on

  // Header and body fields, at their offsets in the message
  typedef struct packed {
    logic [3:0]           msg_type;
    logic [3:0]           version;
    logic [15:0]          length;
    logic [7:0]           domain;
    logic                 two_step;
    logic [CF_W-1:0]      correction;
    logic [PORT_ID_W-1:0] source_port;
    logic [15:0]          seq_id;
    logic [SEC_W-1:0]     body_sec;
    logic [31:0]          body_ns;
    logic [PORT_ID_W-1:0] requesting_port;
  } header_t;

  // Frame state sampled at the first beat
  typedef struct packed {
    ptp_ts_t            stamp;
    logic [EPOCH_W-1:0] epoch;
    logic               enable;
    logic               ethernet;
    logic               udp_ipv4;
    logic [MARK_W-1:0]  mark;
  } start_t;

  // ===========================================================================
  // Beat position
  // ===========================================================================

  logic               first;
  logic               second;
  logic               in_frame_q;
  logic               second_q;
  logic               skip_q;
  logic [BEATS_W-1:0] beats_q;

  assign first  = valid_i && !in_frame_q;
  assign second = valid_i && second_q;

  // The first beat after reset may be the middle of a frame, so the frame
  // that ends at the first last beat is skipped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      second_q   <= 1'b0;
      skip_q     <= SKIP_FIRST_FRAME;
      beats_q    <= '0;
    end else if (valid_i) begin
      in_frame_q <= !last_i;
      second_q   <= first && !last_i;
      if (last_i) begin
        skip_q  <= 1'b0;
        beats_q <= '0;
      end else if (beats_q != '1) begin
        beats_q <= beats_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Capture of the first two beats
  // ===========================================================================

  logic   [        7:0] in_byte     [BEAT_BYTES];
  logic   [BYTES_W-1:0] keep_count;
  logic   [        7:0] head_q      [HEAD_BYTES];
  logic   [        7:0] tail_q      [TAIL_BYTES];
  start_t               start_q;
  logic                 end_q;
  logic                 end_user_q;
  logic                 end_skip_q;
  logic   [BEATS_W-1:0] end_beats_q;
  logic   [BYTES_W-1:0] end_bytes_q;

  // Bytes past the end of the frame read as zero
  always_comb begin
    keep_count = '0;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      in_byte[lane] = keep_i[lane] ? data_i[8*lane+:8] : 8'h00;
      keep_count += BYTES_W'(keep_i[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (first) begin
      for (int index = 0; index < HEAD_BYTES; index++) begin
        head_q[index] <= in_byte[HEAD_FIRST+index];
      end
      start_q <= '{
          stamp: stamp_i,
          epoch: epoch_i,
          enable: enable_i,
          ethernet: ethernet_i,
          udp_ipv4: udp_ipv4_i,
          mark: mark_i
      };
    end
    if (first || second) begin
      for (int index = 0; index < TAIL_BYTES; index++) begin
        tail_q[index] <= first ? 8'h00 : in_byte[index];
      end
    end
    if (valid_i && last_i) begin
      end_user_q  <= user_i;
      end_skip_q  <= skip_q;
      end_beats_q <= beats_q;
      end_bytes_q <= keep_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q <= 1'b0;
    end else begin
      end_q <= valid_i && last_i;
    end
  end

  // ===========================================================================
  // Stage E: header select
  // ===========================================================================

  // Each capture register holds the ended frame for the cycle after its last
  // beat only, because a first beat in that cycle overwrites it.
  logic    [      7:0] window    [WINDOW_BYTES];
  logic                vlan;
  logic    [     15:0] ethertype;
  logic                is_ipv4;
  logic    [      7:0] ip        [    IP_BYTES];
  logic    [      7:0] udp       [   UDP_BYTES];
  logic    [      7:0] ptp       [   PTP_BYTES];
  logic    [SUM_W-1:0] sum_plain [       SAVES];
  logic    [SUM_W-1:0] sum_tagged[       SAVES];
  header_t             header;

  always_comb begin
    for (int index = 0; index < WINDOW_BYTES; index++) begin
      if (index < HEAD_FIRST) begin
        window[index] = 8'h00;
      end else if (index < BEAT_BYTES) begin
        window[index] = head_q[index-HEAD_FIRST];
      end else begin
        window[index] = tail_q[index-BEAT_BYTES];
      end
    end
  end

  assign vlan      = ({window[12], window[13]} == ETHERTYPE_VLAN);
  assign ethertype = vlan ? {window[16], window[17]} : {window[12], window[13]};
  assign is_ipv4   = (ethertype == ETHERTYPE_IPV4);

  always_comb begin
    for (int index = 0; index < IP_BYTES; index++) begin
      ip[index] = vlan ? window[L2_TAGGED+index] : window[L2_BYTES+index];
    end
    for (int index = 0; index < UDP_BYTES; index++) begin
      udp[index] = vlan ? window[L2_TAGGED+IP_BYTES+index] : window[L2_BYTES+IP_BYTES+index];
    end
    for (int index = 0; index < PTP_BYTES; index++) begin
      unique case ({
        is_ipv4, vlan
      })
        2'b00:   ptp[index] = window[L2_BYTES+index];
        2'b01:   ptp[index] = window[L2_TAGGED+index];
        2'b10:   ptp[index] = window[L2_BYTES+IP_BYTES+UDP_BYTES+index];
        default: ptp[index] = window[L2_TAGGED+IP_BYTES+UDP_BYTES+index];
      endcase
    end
  end

  // Header sums at both positions, so the tag test is not in series. They
  // are kept in carry-save form, and the next stage adds the two words.
  function automatic logic [SAVES-1:0][SUM_W-1:0] carry_save(input logic [7:0] bytes[IP_BYTES]);
    logic [SUM_W-1:0] slot[SUM_SLOTS];
    for (int word = 0; word < IP_WORDS; word++) begin
      slot[word] = SUM_W'({bytes[2*word], bytes[2*word+1]});
    end
    for (int step = 0; step < IP_WORDS - SAVES; step++) begin
      slot[IP_WORDS+2*step] = slot[3*step] ^ slot[3*step+1] ^ slot[3*step+2];
      slot[IP_WORDS+2*step+1] = ((slot[3*step] & slot[3*step+1]) | (slot[3*step] & slot[3*step+2])
                                | (slot[3*step+1] & slot[3*step+2])) << 1;
    end
    return {slot[SUM_SLOTS-1], slot[SUM_SLOTS-2]};
  endfunction

  logic [7:0] ip_plain [IP_BYTES];
  logic [7:0] ip_tagged[IP_BYTES];

  always_comb begin
    for (int index = 0; index < IP_BYTES; index++) begin
      ip_plain[index]  = window[L2_BYTES+index];
      ip_tagged[index] = window[L2_TAGGED+index];
    end
    {sum_plain[1], sum_plain[0]}   = carry_save(ip_plain);
    {sum_tagged[1], sum_tagged[0]} = carry_save(ip_tagged);
  end

  // verilog_format: off
  always_comb begin
    header.msg_type        = ptp[0][3:0];
    header.version         = ptp[1][3:0];
    header.length          = {ptp[2], ptp[3]};
    header.domain          = ptp[4];
    header.two_step        = ptp[6][1];
    header.correction      = {ptp[8], ptp[9], ptp[10], ptp[11], ptp[12], ptp[13], ptp[14], ptp[15]};
    header.source_port     = {ptp[20], ptp[21], ptp[22], ptp[23], ptp[24],
                              ptp[25], ptp[26], ptp[27], ptp[28], ptp[29]};
    header.seq_id          = {ptp[30], ptp[31]};
    header.body_sec        = {ptp[34], ptp[35], ptp[36], ptp[37], ptp[38], ptp[39]};
    header.body_ns         = {ptp[40], ptp[41], ptp[42], ptp[43]};
    header.requesting_port = {ptp[44], ptp[45], ptp[46], ptp[47], ptp[48],
                              ptp[49], ptp[50], ptp[51], ptp[52], ptp[53]};
  end
  // verilog_format: on

  logic                e_valid_q;
  logic                e_vlan_q;
  logic                e_ipv4_q;
  logic                e_ethernet_q;
  logic    [      7:0] e_version_ihl_q;
  logic    [     15:0] e_total_length_q;
  logic    [     13:0] e_fragment_q;
  logic    [      7:0] e_protocol_q;
  logic    [     15:0] e_udp_port_q;
  logic    [     15:0] e_udp_length_q;
  logic    [SUM_W-1:0] e_sum_q          [SAVES];
  logic    [LEN_W-1:0] e_frame_length_q;
  logic                e_user_q;
  logic                e_skip_q;
  start_t              e_start_q;
  header_t             e_header_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= end_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_q) begin
      e_vlan_q         <= vlan;
      e_ipv4_q         <= is_ipv4;
      e_ethernet_q     <= (ethertype == ETHERTYPE_PTP);
      e_version_ihl_q  <= ip[0];
      e_total_length_q <= {ip[2], ip[3]};
      e_fragment_q     <= {ip[6][5:0], ip[7]};
      e_protocol_q     <= ip[9];
      e_udp_port_q     <= {udp[2], udp[3]};
      e_udp_length_q   <= {udp[4], udp[5]};
      e_sum_q          <= vlan ? sum_tagged : sum_plain;
      e_frame_length_q <= {end_beats_q, $clog2(BEAT_BYTES)'(0)} + LEN_W'(end_bytes_q);
      e_user_q         <= end_user_q;
      e_skip_q         <= end_skip_q;
      e_start_q        <= start_q;
      e_header_q       <= header;
    end
  end

  // ===========================================================================
  // Stage F: checks and verdict
  // ===========================================================================

  logic                       udp_candidate;
  logic                       candidate;
  logic                       sum_good;
  logic           [SUM_W-1:0] sum;
  logic                       header_bad;
  logic           [CMP_W-1:0] l2_length;
  logic           [CMP_W-1:0] frame_length;
  logic           [CMP_W-1:0] total_length;
  logic           [CMP_W-1:0] udp_length;
  logic           [CMP_W-1:0] msg_length;
  logic           [     15:0] least_length;
  logic                       short_udp;
  logic                       short_ethernet;
  logic                       short_frame;
  logic                       transport_off;
  ptp_rx_ignore_t             ignore;
  logic                       counted;

  assign udp_candidate = e_ipv4_q && (e_version_ihl_q[7:4] == IP_VERSION)
                      && (e_protocol_q == PROTO_UDP)
                      && ((e_udp_port_q == UDP_PORT_EVENT) || (e_udp_port_q == UDP_PORT_GENERAL));
  assign candidate = e_ethernet_q || udp_candidate;

  // The ones-complement sum is good when it folds to 0xFFFF. The sum of ten
  // words is below 2^20, so that is its low word plus its top four bits
  // equal to 0xFFFF, which needs no adder.
  assign sum = e_sum_q[0] + e_sum_q[1];
  assign sum_good = (sum[15:4] == 12'hFFF) && (sum[3:0] == ~sum[SUM_W-1:16]);

  assign header_bad = (e_version_ihl_q[3:0] != IP_IHL) || e_fragment_q[13]
                   || (e_fragment_q[12:0] != '0) || (CHECK_HEADER_SUM && !sum_good);

  always_comb begin
    unique case (e_header_q.msg_type)
      MSG_SYNC, MSG_DELAY_REQ, MSG_FOLLOW_UP: least_length = LEN_STAMP;
      MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_DELAY_RESP, MSG_PDELAY_RESP_FOLLOW_UP:
      least_length = LEN_PORT;
      default: least_length = LEN_HEADER;
    endcase
  end

  assign l2_length = e_vlan_q ? CMP_W'(L2_TAGGED) : CMP_W'(L2_BYTES);
  assign frame_length = CMP_W'(e_frame_length_q);
  assign total_length = CMP_W'(e_total_length_q);
  assign udp_length = CMP_W'(e_udp_length_q);
  assign msg_length = CMP_W'(e_header_q.length);

  assign short_udp = (frame_length < l2_length + total_length)
                  || (total_length < CMP_W'(IP_BYTES) + udp_length)
                  || (udp_length < CMP_W'(UDP_BYTES) + msg_length);
  assign short_ethernet = (frame_length < l2_length + msg_length);
  assign short_frame = CHECK_LENGTH && ((e_ethernet_q ? short_ethernet : short_udp)
                                     || (e_header_q.length < least_length));

  assign transport_off = e_ethernet_q ? !e_start_q.ethernet : !e_start_q.udp_ipv4;

  // One reason per ignored frame, in this order
  always_comb begin
    ignore = '0;
    if (e_user_q) begin
      ignore.mac_error = 1'b1;
    end else if (transport_off) begin
      ignore.transport_off = 1'b1;
    end else if (!e_ethernet_q && header_bad) begin
      ignore.bad_header = 1'b1;
    end else if (short_frame) begin
      ignore.short_frame = 1'b1;
    end else if (e_header_q.version != PTP_VERSION) begin
      ignore.bad_version = 1'b1;
    end
  end

  assign counted = e_valid_q && !e_skip_q && e_start_q.enable && candidate;

  // ===========================================================================
  // Results
  // ===========================================================================

  logic                        accept_q;
  logic                        ethernet_q;
  ptp_rx_ignore_t              ignore_q;
  logic           [MARK_W-1:0] mark_q;
  ptp_msg_t                    msg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
      ignore_q <= '0;
    end else begin
      accept_q <= counted && (ignore == '0);
      ignore_q <= counted ? ignore : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_valid_q) begin
      ethernet_q            <= e_ethernet_q;
      mark_q                <= e_start_q.mark;
      msg_q.msg_type        <= e_header_q.msg_type;
      msg_q.domain          <= e_header_q.domain;
      msg_q.two_step        <= e_header_q.two_step;
      msg_q.correction      <= e_header_q.correction;
      msg_q.source_port     <= e_header_q.source_port;
      msg_q.seq_id          <= e_header_q.seq_id;
      msg_q.body_sec        <= e_header_q.body_sec;
      msg_q.body_ns         <= e_header_q.body_ns;
      msg_q.requesting_port <= e_header_q.requesting_port;
      msg_q.stamp           <= e_start_q.stamp;
      msg_q.epoch           <= e_start_q.epoch;
    end
  end

  assign accept_o   = accept_q;
  assign ethernet_o = ethernet_q;
  assign ignore_o   = ignore_q;
  assign mark_o     = mark_q;
  assign msg_o      = msg_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_keep_nonzero, valid_i |-> (keep_i != '0))
  `SPS_ASSERT(a_keep_contiguous, valid_i |-> ((keep_i & (keep_i + 1'b1)) == '0))
  `SPS_ASSERT(a_keep_full, (valid_i && !last_i) |-> (keep_i == '1))
  `SPS_ASSERT(a_one_reason, $onehot0(ignore_q))
  `SPS_ASSERT(a_accept_or_ignore, !(accept_q && (ignore_q != '0)))
  `SPS_ASSERT_KNOWN(a_accept_known, accept_o)
  `SPS_ASSERT_KNOWN(a_ignore_known, ignore_o)

  `SPS_COVER(c_back_to_back_ends, end_q && valid_i && last_i)
  `SPS_COVER(c_accept_back_to_back, accept_q && e_valid_q && counted && (ignore == '0))

endmodule
