// =============================================================================
// sps_egress_pkg.sv : egress records and sizes
// =============================================================================

package sps_egress_pkg;

  import sps_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned BUF_BEATS       = EGRESS_FIFO_BEATS;
  localparam int unsigned BUF_PTR_W       = $clog2(BUF_BEATS) + 1;
  localparam int unsigned BUF_COUNT_W     = $clog2(BUF_BEATS + 1);
  localparam int unsigned BANK_DEPTH      = BUF_BEATS / 2;
  localparam int unsigned TRACK_COUNT_W   = $clog2(MAX_READS + 1);
  localparam int unsigned FREE_FIFO_DEPTH = 4;
  localparam int unsigned RELEASE_W       = BEATS_W;

  // Each packet reserves its datagram beats plus one, which covers the beat
  // the L2 header can add. Room for a maximum packet is MAX_FRAME_BEATS.
  localparam int unsigned RESERVE_LIMIT   = BUF_BEATS - MAX_FRAME_BEATS;

  // L2 header
  localparam int unsigned L2_BYTES        = 14;
  localparam int unsigned L2_VLAN_BYTES   = 18;
  localparam int unsigned L2_W            = 8 * L2_BYTES;
  localparam int unsigned L2_VLAN_W       = 8 * L2_VLAN_BYTES;
  localparam logic [15:0] ETHERTYPE_IPV4  = 16'h0800;
  localparam logic [15:0] ETHERTYPE_VLAN  = 16'h8100;

  // Datagram byte offsets in the first beat
  localparam int unsigned OFS_TOS         = 1;
  localparam int unsigned OFS_IP_CSUM     = 10;
  localparam int unsigned OFS_SRC_IP      = 12;
  localparam int unsigned OFS_DST_IP      = 16;
  localparam int unsigned OFS_SRC_PORT    = 20;
  localparam int unsigned OFS_DST_PORT    = 22;
  localparam int unsigned OFS_UDP_CSUM    = 26;
  localparam int unsigned OFS_SSRC        = 36;

  // ===========================================================================
  // Records
  // ===========================================================================

  // Egress fields of flow_params_t
  typedef struct packed {
    logic [47:0]       dst_mac;
    logic [47:0]       src_mac;
    logic              vlan_en;
    logic [2:0]        vlan_pcp;
    logic [11:0]       vlan_vid;
    logic [31:0]       src_ip;
    logic [31:0]       dst_ip;
    logic [5:0]        dscp;
    logic [15:0]       src_port;
    logic [15:0]       dst_port;
    logic [SSRC_W-1:0] ssrc;
  } egress_params_t;

  // Carried with the first beat of a frame to the transmit port
  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [TIME_W-1:0] launch_time;
    logic              hold;
    logic [LEN_W:0]    frame_bytes;
  } launch_info_t;

  // What the editor needs of a packet
  typedef struct packed {
    egress_params_t     params;
    launch_info_t       info;
    logic [BEATS_W-1:0] dram_beats;
    logic               flush;
  } edit_ctx_t;

  // One read in flight
  typedef struct packed {
    edit_ctx_t         ctx;
    logic [EXT_W-1:0]  ext_seq;
    logic [SLOT_W-1:0] slot;
  } track_t;

  // One entry of the data buffer
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              first;
    logic              last;
    logic [5:0]        last_byte;
    launch_info_t      info;
  } buf_beat_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Big-endian 16-bit word at a byte offset of a beat
  function automatic logic [15:0] beat_word(input logic [DATA_W-1:0] data,
                                            input int unsigned offset);
    return {data[8*offset+:8], data[8*(offset+1)+:8]};
  endfunction

endpackage
