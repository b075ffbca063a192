# =============================================================================
# m56.sby : mutant M56 against the matcher, unbounded
# =============================================================================
# Run through m56.sh, which writes the mutant copy into src/ after setup.
# Every register of both copies is exposed, so the miter compares the state
# as well as the outputs. Both copies power up in the same state, any one,
# and the reset may come at any cycle. The outputs and every register outside
# the flush chain must agree in every cycle. The flush chain (s2_flush_q to
# s5_flush_q) must agree from the fourth clock after the last reset, once the
# flush that the mutant starts has left it. Without a reset both copies have
# the same next-state function, so equal states stay equal, and a reset
# brings every reset register to a fixed value. k-induction at the depth
# below closes both properties for runs of any length.

[options]
mode prove
depth 8
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/common rtl/ptp/sps_ptp_pkg.sv rtl/ptp/sps_ptp_match.sv --top sps_ptp_match
hierarchy -top sps_ptp_match
proc
flatten
expose -dff w:* w:s2_flush_q w:s3_flush_q w:s4_flush_q w:s5_flush_q %u %u %u %d
rename sps_ptp_match gold
design -stash gold
read_slang -I rtl/common rtl/ptp/sps_ptp_pkg.sv m56/sps_ptp_match.sv --top sps_ptp_match
hierarchy -top sps_ptp_match
proc
flatten
expose -dff w:* w:s2_flush_q w:s3_flush_q w:s4_flush_q w:s5_flush_q %u %u %u %d
rename sps_ptp_match gate
design -copy-from gold -as gold gold
miter -equiv -flatten -make_outcmp gold gate m56_miter
# Flush chain of each copy out on its own ports, outside the trigger
cd m56_miter
rename gold.s2_flush_q gold_s2_flush_q
rename gold.s3_flush_q gold_s3_flush_q
rename gold.s4_flush_q gold_s4_flush_q
rename gold.s5_flush_q gold_s5_flush_q
rename gate.s2_flush_q gate_s2_flush_q
rename gate.s3_flush_q gate_s3_flush_q
rename gate.s4_flush_q gate_s4_flush_q
rename gate.s5_flush_q gate_s5_flush_q
expose w:gold_s*_flush_q w:gate_s*_flush_q
cd ..
design -stash miter
read_slang rtl/ptp/sps_ptp_pkg.sv m56_equiv.sv --top m56_equiv
design -copy-from miter -as m56_miter m56_miter
hierarchy -check -top m56_equiv
async2sync
prep -top m56_equiv

[files]
rtl/common/sps_assert.svh ../../rtl/common/sps_assert.svh
rtl/ptp/sps_ptp_pkg.sv ../../rtl/ptp/sps_ptp_pkg.sv
rtl/ptp/sps_ptp_match.sv ../../rtl/ptp/sps_ptp_match.sv

[file m56_equiv.sv]
module m56_equiv
  import sps_ptp_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input ptp_match_cfg_t               cfg_i,
    input logic                         clear_i,
    input logic           [EPOCH_W-1:0] epoch_i,
    input logic                         rx_valid_i,
    input ptp_msg_t                     rx_msg_i,
    input logic                         tx_valid_i,
    input ptp_msg_t                     tx_msg_i
);

  localparam int unsigned SETTLE = 4;

  logic       differ;
  logic [3:0] gold_flush;
  logic [3:0] gate_flush;
  logic       sample_valid_same;
  logic       sample_same;
  logic       events_same;

  m56_miter u_miter (
      .in_clk_i              (clk_i),
      .in_rst_ni             (rst_ni),
      .in_cfg_i              (cfg_i),
      .in_clear_i            (clear_i),
      .in_epoch_i            (epoch_i),
      .in_rx_valid_i         (rx_valid_i),
      .in_rx_msg_i           (rx_msg_i),
      .in_tx_valid_i         (tx_valid_i),
      .in_tx_msg_i           (tx_msg_i),
      .cmp_sample_valid_o    (sample_valid_same),
      .cmp_sample_o          (sample_same),
      .cmp_events_o          (events_same),
      .gold_s2_flush_q       (gold_flush[0]),
      .gold_s3_flush_q       (gold_flush[1]),
      .gold_s4_flush_q       (gold_flush[2]),
      .gold_s5_flush_q       (gold_flush[3]),
      .gate_s2_flush_q       (gate_flush[0]),
      .gate_s3_flush_q       (gate_flush[1]),
      .gate_s4_flush_q       (gate_flush[2]),
      .gate_s5_flush_q       (gate_flush[3]),
      .trigger               (differ)
  );

  // Clocks since the last reset, held at SETTLE
  logic       first_q = 1'b1;
  logic [2:0] since_reset_q = 3'(SETTLE);

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q < 3'(SETTLE)) begin
      since_reset_q <= since_reset_q + 3'd1;
    end
  end

  // Same power-up state, taken out of reset so that the exposed registers
  // show what they hold
  always_comb begin
    if (first_q) begin
      assume (rst_ni && !differ && (gold_flush == gate_flush));
    end
  end

  // Outputs and every register outside the flush chain
  always_comb begin
    assert (sample_valid_same && sample_same && events_same);
    assert (!differ);
  end

  // Flush chain once settled
  always_comb begin
    if (rst_ni && since_reset_q >= 3'(SETTLE)) begin
      assert (gold_flush == gate_flush);
    end
  end

endmodule

// Ports of the miter built in the script, which replaces this stub
(* blackbox *)
module m56_miter
  import sps_ptp_pkg::*;
(
    input  logic                         in_clk_i,
    input  logic                         in_rst_ni,
    input  ptp_match_cfg_t               in_cfg_i,
    input  logic                         in_clear_i,
    input  logic           [EPOCH_W-1:0] in_epoch_i,
    input  logic                         in_rx_valid_i,
    input  ptp_msg_t                     in_rx_msg_i,
    input  logic                         in_tx_valid_i,
    input  ptp_msg_t                     in_tx_msg_i,
    output logic                         cmp_sample_valid_o,
    output logic                         cmp_sample_o,
    output logic                         cmp_events_o,
    output logic                         gold_s2_flush_q,
    output logic                         gold_s3_flush_q,
    output logic                         gold_s4_flush_q,
    output logic                         gold_s5_flush_q,
    output logic                         gate_s2_flush_q,
    output logic                         gate_s3_flush_q,
    output logic                         gate_s4_flush_q,
    output logic                         gate_s5_flush_q,
    output logic                         trigger
);
endmodule
