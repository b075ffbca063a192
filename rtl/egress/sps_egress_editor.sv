// =============================================================================
// sps_egress_editor.sv : header rewrite, checksums and L2 prepend
// =============================================================================

module sps_egress_editor
  import sps_pkg::*;
  import sps_egress_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // Read beats
  input  logic                 beat_valid_i,
  input  logic [DATA_W-1:0]    beat_data_i,
  input  logic                 beat_first_i,
  input  logic                 beat_last_i,
  input  logic                 beat_error_i,
  input  edit_ctx_t            beat_ctx_i,

  // Frame beats to the buffer
  output logic                 wr_valid_o,
  output buf_beat_t            wr_beat_o,
  output logic                 wr_flush_o,
  output logic [L2_VLAN_W-1:0] wr_flush_data_o,
  output logic                 end_valid_o,
  output logic                 end_error_o,
  output logic [RELEASE_W-1:0] end_release_o
);

`include "sps_assert.svh"

  // Every beat takes the same path, so the first beat of a packet can wait
  // for its checksums without stalling the read data.
  typedef struct packed {
    logic      first;
    logic      last;
    logic      error;
    edit_ctx_t ctx;
  } lane_t;

  // ===========================================================================
  // Stage 1: field extraction and partial sums
  // ===========================================================================

  logic              valid1_q;
  lane_t             lane1_q;
  logic [DATA_W-1:0] data1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      lane1_q <= '{first: beat_first_i, last: beat_last_i, error: beat_error_i, ctx: beat_ctx_i};
      data1_q <= beat_data_i;
    end
  end

  logic [31:0] src_ip1;
  logic [31:0] dst_ip1;
  logic [15:0] tos_word;
  logic [18:0] ip_old_sum;
  logic [17:0] ip_new_sum;
  logic [18:0] udp_old_addr_sum;
  logic [17:0] udp_old_rest_sum;
  logic [17:0] udp_new_rest_sum;
  logic        udp_zero;

  assign src_ip1  = lane1_q.ctx.params.src_ip;
  assign dst_ip1  = lane1_q.ctx.params.dst_ip;
  assign tos_word = {data1_q[7:0], lane1_q.ctx.params.dscp, data1_q[9:8]};

  // IPv4 header sum without the checksum word
  assign ip_old_sum = 19'(tos_word)
                    + 19'(beat_word(data1_q, 2))
                    + 19'(beat_word(data1_q, 4))
                    + 19'(beat_word(data1_q, 6))
                    + 19'(beat_word(data1_q, 8));

  // The new addresses count in both checksums
  assign ip_new_sum = 18'(src_ip1[31:16])
                    + 18'(src_ip1[15:0])
                    + 18'(dst_ip1[31:16])
                    + 18'(dst_ip1[15:0]);

  // UDP checksum update, ~HC plus the sum of ~m and m' over changed words
  logic [15:0] removed [9];

  assign removed[0] = ~beat_word(data1_q, OFS_UDP_CSUM);
  assign removed[1] = ~beat_word(data1_q, OFS_SRC_IP);
  assign removed[2] = ~beat_word(data1_q, OFS_SRC_IP + 2);
  assign removed[3] = ~beat_word(data1_q, OFS_DST_IP);
  assign removed[4] = ~beat_word(data1_q, OFS_DST_IP + 2);
  assign removed[5] = ~beat_word(data1_q, OFS_SRC_PORT);
  assign removed[6] = ~beat_word(data1_q, OFS_DST_PORT);
  assign removed[7] = ~beat_word(data1_q, OFS_SSRC);
  assign removed[8] = ~beat_word(data1_q, OFS_SSRC + 2);

  assign udp_old_addr_sum = 19'(removed[0]) + 19'(removed[1]) + 19'(removed[2])
                          + 19'(removed[3]) + 19'(removed[4]);
  assign udp_old_rest_sum = 18'(removed[5]) + 18'(removed[6]) + 18'(removed[7])
                          + 18'(removed[8]);
  assign udp_new_rest_sum = 18'(lane1_q.ctx.params.src_port)
                          + 18'(lane1_q.ctx.params.dst_port)
                          + 18'(lane1_q.ctx.params.ssrc[31:16])
                          + 18'(lane1_q.ctx.params.ssrc[15:0]);
  assign udp_zero         = (beat_word(data1_q, OFS_UDP_CSUM) == 16'h0000);

  // ===========================================================================
  // Stage 2: sums
  // ===========================================================================

  logic              valid2_q;
  lane_t             lane2_q;
  logic [DATA_W-1:0] data2_q;
  logic [18:0]       ip_old_sum2_q;
  logic [17:0]       ip_new_sum2_q;
  logic [18:0]       udp_old_addr_sum2_q;
  logic [17:0]       udp_old_rest_sum2_q;
  logic [17:0]       udp_new_rest_sum2_q;
  logic              udp_zero2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      lane2_q             <= lane1_q;
      data2_q             <= data1_q;
      ip_old_sum2_q       <= ip_old_sum;
      ip_new_sum2_q       <= ip_new_sum;
      udp_old_addr_sum2_q <= udp_old_addr_sum;
      udp_old_rest_sum2_q <= udp_old_rest_sum;
      udp_new_rest_sum2_q <= udp_new_rest_sum;
      udp_zero2_q         <= udp_zero;
    end
  end

  logic [19:0] ip_sum;
  logic [20:0] udp_sum;

  assign ip_sum  = 20'(ip_old_sum2_q) + 20'(ip_new_sum2_q);
  assign udp_sum = 21'(udp_old_addr_sum2_q) + 21'(udp_old_rest_sum2_q)
                 + 21'(ip_new_sum2_q) + 21'(udp_new_rest_sum2_q);

  // ===========================================================================
  // Stage 3: folding
  // ===========================================================================

  logic              valid3_q;
  lane_t             lane3_q;
  logic [DATA_W-1:0] data3_q;
  logic [19:0]       ip_sum3_q;
  logic [20:0]       udp_sum3_q;
  logic              udp_zero3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      lane3_q       <= lane2_q;
      data3_q       <= data2_q;
      ip_sum3_q     <= ip_sum;
      udp_sum3_q    <= udp_sum;
      udp_zero3_q   <= udp_zero2_q;
    end
  end

  logic [16:0] ip_fold;
  logic [15:0] ip_folded;
  logic [16:0] udp_fold;
  logic [15:0] udp_folded;
  logic [15:0] ip_csum;
  logic [15:0] udp_csum;

  // End-around carry, twice
  assign ip_fold    = 17'(ip_sum3_q[15:0]) + 17'(ip_sum3_q[19:16]);
  assign ip_folded  = ip_fold[15:0] + 16'(ip_fold[16]);
  assign udp_fold   = 17'(udp_sum3_q[15:0]) + 17'(udp_sum3_q[20:16]);
  assign udp_folded = udp_fold[15:0] + 16'(udp_fold[16]);
  assign ip_csum    = ~ip_folded;

  // A datagram sent without a checksum keeps none, and a computed zero is
  // sent as all ones.
  always_comb begin
    if (udp_zero3_q) begin
      udp_csum = 16'h0000;
    end else if (udp_folded == 16'hFFFF) begin
      udp_csum = 16'hFFFF;
    end else begin
      udp_csum = ~udp_folded;
    end
  end

  // ===========================================================================
  // Stage 4: rewrite and shift
  // ===========================================================================

  logic              valid4_q;
  lane_t             lane4_q;
  logic [DATA_W-1:0] data4_q;
  logic [15:0]       ip_csum4_q;
  logic [15:0]       udp_csum4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      lane4_q       <= lane3_q;
      data4_q       <= data3_q;
      ip_csum4_q    <= ip_csum;
      udp_csum4_q   <= udp_csum;
    end
  end

  egress_params_t       params4;
  logic [DATA_W-1:0]    edited;
  logic [L2_VLAN_W-1:0] header;
  logic [L2_VLAN_W-1:0] carry_q;
  logic [L2_VLAN_W-1:0] carry_d;
  logic [L2_VLAN_W-1:0] prefix;
  logic [DATA_W-1:0]    shifted;
  logic                 vlan;
  logic [5:0]           frame_last_byte;
  logic                 flush;

  assign params4 = lane4_q.ctx.params;
  assign vlan    = params4.vlan_en;

  // Datagram fields, first beat only
  always_comb begin
    edited = data4_q;
    if (lane4_q.first) begin
      edited[8*OFS_TOS+2+:6]       = params4.dscp;
      edited[8*OFS_IP_CSUM+:8]     = ip_csum4_q[15:8];
      edited[8*OFS_IP_CSUM+8+:8]   = ip_csum4_q[7:0];
      for (int unsigned i = 0; i < 4; i++) begin
        edited[8*(OFS_SRC_IP+i)+:8] = params4.src_ip[8*(3-i)+:8];
        edited[8*(OFS_DST_IP+i)+:8] = params4.dst_ip[8*(3-i)+:8];
        edited[8*(OFS_SSRC+i)+:8]   = params4.ssrc[8*(3-i)+:8];
      end
      edited[8*OFS_SRC_PORT+:8]    = params4.src_port[15:8];
      edited[8*OFS_SRC_PORT+8+:8]  = params4.src_port[7:0];
      edited[8*OFS_DST_PORT+:8]    = params4.dst_port[15:8];
      edited[8*OFS_DST_PORT+8+:8]  = params4.dst_port[7:0];
      edited[8*OFS_UDP_CSUM+:8]    = udp_csum4_q[15:8];
      edited[8*OFS_UDP_CSUM+8+:8]  = udp_csum4_q[7:0];
    end
  end

  // L2 header, byte 0 in the low bits
  always_comb begin
    header = '0;
    for (int unsigned i = 0; i < 6; i++) begin
      header[8*i+:8]     = params4.dst_mac[8*(5-i)+:8];
      header[8*(6+i)+:8] = params4.src_mac[8*(5-i)+:8];
    end
    if (vlan) begin
      header[8*12+:8] = ETHERTYPE_VLAN[15:8];
      header[8*13+:8] = ETHERTYPE_VLAN[7:0];
      header[8*14+:8] = {params4.vlan_pcp, 1'b0, params4.vlan_vid[11:8]};
      header[8*15+:8] = params4.vlan_vid[7:0];
      header[8*16+:8] = ETHERTYPE_IPV4[15:8];
      header[8*17+:8] = ETHERTYPE_IPV4[7:0];
    end else begin
      header[8*12+:8] = ETHERTYPE_IPV4[15:8];
      header[8*13+:8] = ETHERTYPE_IPV4[7:0];
    end
  end

  // Each frame beat is the tail of the previous datagram beat followed by
  // the head of this one.
  assign prefix  = lane4_q.first ? header : carry_q;
  assign shifted = vlan ? {edited[DATA_W-L2_VLAN_W-1:0], prefix}
                        : {edited[DATA_W-L2_W-1:0], prefix[L2_W-1:0]};
  assign carry_d = vlan ? edited[DATA_W-1-:L2_VLAN_W]
                        : L2_VLAN_W'(edited[DATA_W-1-:L2_W]);

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      carry_q <= carry_d;
    end
  end

  assign flush           = lane4_q.last && lane4_q.ctx.flush;
  assign frame_last_byte = 6'(lane4_q.ctx.info.frame_bytes - 1'b1);

  // ===========================================================================
  // Output
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_o    <= 1'b0;
      wr_flush_o    <= 1'b0;
      end_valid_o   <= 1'b0;
      end_release_o <= '0;
    end else begin
      wr_valid_o    <= valid4_q;
      wr_flush_o    <= valid4_q && flush;
      end_valid_o   <= valid4_q && lane4_q.last;
      end_release_o <= '0;
      if (valid4_q && lane4_q.last) begin
        end_release_o <= lane4_q.error ? RELEASE_W'(lane4_q.ctx.dram_beats) + 1'b1
                                       : RELEASE_W'(!lane4_q.ctx.flush);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      wr_beat_o.data      <= shifted;
      wr_beat_o.first     <= lane4_q.first;
      wr_beat_o.last      <= lane4_q.last && !flush;
      wr_beat_o.last_byte <= (lane4_q.last && !flush) ? frame_last_byte : 6'd63;
      wr_beat_o.info      <= lane4_q.ctx.info;
      wr_flush_data_o     <= carry_d;
      end_error_o         <= lane4_q.error;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(a_edit_flush_last, wr_flush_o |-> wr_valid_o && end_valid_o)
  `SPS_ASSERT(a_edit_end_last, end_valid_o |-> wr_valid_o)
  `SPS_ASSERT_KNOWN(a_edit_valid_known, wr_valid_o)

endmodule
