// =============================================================================
// sps_shaper_release.sv : shaper parameters and released packet products
// =============================================================================

module sps_shaper_release
  import sps_pkg::*;
  import sps_shaper_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input logic              init_busy_i,
  input logic [FLOW_W-1:0] init_addr_i,

  // Parameter writes
  input  logic                      param_valid_i,
  input  logic         [FLOW_W-1:0] param_flow_i,
  input  flow_params_t              param_i,
  output logic                      sched_param_valid_o,
  output logic         [FLOW_W-1:0] sched_param_flow_o,
  output sched_param_t              sched_param_o,

  // Releases
  input  logic                     release_valid_i,
  input  release_t                 release_i,
  output logic                     buffer_valid_o,
  output logic        [FLOW_W-1:0] buffer_flow_o,
  output buffer_t                  buffer_o,
  output logic                     event_valid_o,
  output flow_event_t              event_o
);

  `include "sps_assert.svh"

  localparam int unsigned PLAIN_HEADER = 14;
  localparam int unsigned VLAN_HEADER  = 18;

  // ===========================================================================
  // Rate memory
  // ===========================================================================

  rate_param_t rate_wr_data;
  rate_param_t rate_rd_data;

  assign rate_wr_data = init_busy_i ? '0 : '{
          vlan_en: param_i.vlan_en,
          rate_x: param_i.rate_x,
          rate_t: param_i.rate_t
      };

  sps_ram_1r1w #(
    .DEPTH(NUM_FLOWS),
    .WIDTH($bits(rate_param_t))
  ) u_rate_ram (
    .clk_i    (clk_i),
    .rd_en_i  (release_valid_i),
    .rd_addr_i(release_i.flow),
    .rd_data_o(rate_rd_data),
    .wr_en_i  (init_busy_i || param_valid_i),
    .wr_addr_i(init_busy_i ? init_addr_i : param_flow_i),
    .wr_data_i(rate_wr_data)
  );

  // ===========================================================================
  // Minimal initial due date
  // ===========================================================================

  // delta = max{0, min{floor(Lnom x rate_t) - ceil(Lnom x rate_x) + 1, tau}}
  typedef struct packed {
    logic                    valid;
    logic [FLOW_W-1:0] flow;
    logic                    class_two;
    logic [TAU_W-1:0]        tau;
  } param_stage_t;

  param_stage_t                  param_q        [4];
  logic         [     LEN_W-1:0] nominal_q;
  logic         [    RATE_W-1:0] param_rate_x_q;
  logic         [    RATE_W-1:0] param_rate_t_q;
  logic         [    PROD_W-1:0] nominal_period;
  logic         [    PROD_W-1:0] nominal_peak;
  logic signed  [PROD_INT_W+1:0] gap;
  logic signed  [PROD_INT_W+1:0] gap_q;
  logic         [     TAU_W-1:0] delta;

  logic                          nominal_valid;
  logic                          unused_nominal_valid;

  sps_shaper_mul u_nominal_period (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (param_q[0].valid),
    .length_i (nominal_q),
    .rate_i   (param_rate_t_q),
    .valid_o  (nominal_valid),
    .product_o(nominal_period)
  );

  sps_shaper_mul u_nominal_peak (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (param_q[0].valid),
    .length_i (nominal_q),
    .rate_i   (param_rate_x_q),
    .valid_o  (unused_nominal_valid),
    .product_o(nominal_peak)
  );

  assign gap = $signed(
      {2'b00, nominal_period[PROD_W-1:FRAC_W]}
  ) - $signed(
      {2'b00, nominal_peak[PROD_W-1:FRAC_W]}
  ) - $signed(
      (PROD_INT_W + 2)'(nominal_peak[FRAC_W-1:0] != '0)
  ) + $signed(
      (PROD_INT_W + 2)'(1)
  );

  always_comb begin
    if (gap_q < 0) begin
      delta = '0;
    end else if (IDD_W'(gap_q) > IDD_W'(param_q[3].tau)) begin
      delta = param_q[3].tau;
    end else begin
      delta = TAU_W'(gap_q);
    end
  end

  always_ff @(posedge clk_i) begin
    nominal_q      <= param_i.nominal_len;
    param_rate_x_q <= param_i.rate_x;
    param_rate_t_q <= param_i.rate_t;
    gap_q          <= gap;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < 4; i++) begin
        param_q[i] <= '0;
      end
      sched_param_valid_o <= 1'b0;
      sched_param_flow_o  <= '0;
      sched_param_o       <= '0;
    end else begin
      param_q[0] <= '{
          valid: param_valid_i,
          flow : param_flow_i,
          class_two: param_i.class_two,
          tau: param_i.tau
      };
      param_q[1] <= param_q[0];
      param_q[2] <= param_q[1];
      param_q[3] <= param_q[2];

      sched_param_valid_o <= param_q[3].valid;
      sched_param_flow_o <= param_q[3].flow;
      sched_param_o <= '{
          class_two: param_q[3].class_two,
          delta: delta,
          tau_lambda: IDD_W'(param_q[3].tau) + IDD_W'(LAMBDA_NS)
      };
    end
  end

  // ===========================================================================
  // Products of a released packet
  // ===========================================================================

  // Frame length, then L x rate_t and L x rate_x, so the departure feedback
  // needs no multiplier
  typedef struct packed {
    logic     valid;
    release_t rel;
  } release_stage_t;

  release_stage_t              rel_q        [5];
  logic           [ LEN_W-1:0] frame_len_q  [3];
  logic           [RATE_W-1:0] rate_x_q;
  logic           [RATE_W-1:0] rate_t_q;
  logic                        product_in;
  logic                        product_valid;
  logic                        unused_peak_valid;
  logic           [PROD_W-1:0] period;
  logic           [PROD_W-1:0] peak_product;
  logic           [PEAK_W-1:0] peak;
  logic           [ LEN_W-1:0] frame_len;

  assign frame_len = rel_q[0].rel.length
                   + LEN_W'(rate_rd_data.vlan_en ? VLAN_HEADER : PLAIN_HEADER);

  always_ff @(posedge clk_i) begin
    frame_len_q[0] <= frame_len;
    frame_len_q[1] <= frame_len_q[0];
    frame_len_q[2] <= frame_len_q[1];
    rate_x_q       <= rate_rd_data.rate_x;
    rate_t_q       <= rate_rd_data.rate_t;
  end

  assign product_in = rel_q[1].valid && !rel_q[1].rel.is_cmd;

  sps_shaper_mul u_period (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (product_in),
    .length_i (frame_len_q[0]),
    .rate_i   (rate_t_q),
    .valid_o  (product_valid),
    .product_o(period)
  );

  sps_shaper_mul u_peak (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (product_in),
    .length_i (frame_len_q[0]),
    .rate_i   (rate_x_q),
    .valid_o  (unused_peak_valid),
    .product_o(peak_product)
  );

  // ceil(L x rate_x) - LAMBDA_NS, kept signed
  assign peak = PEAK_W'(peak_product[PROD_W-1:FRAC_W])
              + PEAK_W'(peak_product[FRAC_W-1:0] != '0)
              - PEAK_W'(LAMBDA_NS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < 5; i++) begin
        rel_q[i] <= '0;
      end
      buffer_valid_o <= 1'b0;
      buffer_flow_o  <= '0;
      buffer_o       <= '0;
      event_valid_o  <= 1'b0;
      event_o        <= '{kind: EV_RELEASE, flow : '0};
    end else begin
      rel_q[0] <= '{valid: release_valid_i, rel: release_i};
      for (int unsigned i = 1; i < 5; i++) begin
        rel_q[i] <= rel_q[i-1];
      end

      buffer_valid_o <= rel_q[3].valid && !rel_q[3].rel.is_cmd;
      buffer_flow_o <= rel_q[3].rel.flow;
      buffer_o <= '{
          ext_seq: rel_q[3].rel.ext_seq,
          slot: rel_q[3].rel.slot,
          length: rel_q[3].rel.length,
          release_time: rel_q[3].rel.release_time,
          period: period,
          peak: peak,
          frame_len: frame_len_q[2]
      };

      event_valid_o <= rel_q[3].valid && (!rel_q[3].rel.is_cmd
                                          || (rel_q[3].rel.cmd != FLOW_CMD_NONE));
      event_o.flow <= rel_q[3].rel.flow;
      if (!rel_q[3].rel.is_cmd) begin
        event_o.kind <= EV_RELEASE;
      end else if (rel_q[3].rel.cmd == FLOW_CMD_ENABLE) begin
        event_o.kind <= EV_ENABLE;
      end else begin
        event_o.kind <= EV_DISABLE;
      end
    end
  end

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused_inputs;

  assign unused_inputs = ^{param_i.ring_base, param_i.ring_log, param_i.tick, param_i.delay,
                           param_i.dst_mac, param_i.src_mac, param_i.vlan_pcp,
                           param_i.vlan_vid, param_i.src_ip, param_i.dst_ip, param_i.dscp,
                           param_i.src_port, param_i.dst_port, param_i.ssrc,
                           nominal_period[FRAC_W-1:0], unused_nominal_valid,
                           unused_peak_valid};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SPS_ASSERT(
      a_release_length,
      release_valid_i && !release_i.is_cmd |-> (release_i.length >= LEN_W'(MIN_DGRAM_BYTES)) && (release_i.length <= LEN_W'(MAX_DGRAM_BYTES)))
  `SPS_ASSERT(a_release_no_param_clash,
              release_valid_i && param_valid_i |-> release_i.flow != param_flow_i)
  `SPS_ASSERT(a_release_products_aligned, product_valid == (rel_q[3].valid && !rel_q[3].rel.is_cmd))
  `SPS_ASSERT(a_release_nominal_aligned, nominal_valid == param_q[2].valid)
  `SPS_ASSERT_KNOWN(a_release_valid_known, release_valid_i)
  `SPS_ASSERT_KNOWN(a_param_valid_known, param_valid_i)

endmodule
