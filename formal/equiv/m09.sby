# =============================================================================
# m09.sby : mutant M09 against the slot manager, unbounded
# =============================================================================
# Run through m09.sh, which writes the mutant copy into src/ after setup.
# Both copies start in reset, and the reset may return at any cycle. The
# memories are cut into shared ports: the copies must drive them alike
# whenever the memory acts, and read back the same data.

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I rtl/common rtl/pkg/sps_pkg.sv rtl/merge/sps_merge_pkg.sv ram_cut.sv rtl/merge/sps_slot_manager.sv --top sps_slot_manager
hierarchy -top sps_slot_manager
proc
flatten
expose -evert -sep __ t:sps_ram_cut
rename sps_slot_manager gold
design -stash gold
read_slang -I rtl/common rtl/pkg/sps_pkg.sv rtl/merge/sps_merge_pkg.sv ram_cut.sv m09/sps_slot_manager.sv --top sps_slot_manager
hierarchy -top sps_slot_manager
proc
flatten
expose -evert -sep __ t:sps_ram_cut
rename sps_slot_manager gate
design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
async2sync
# Reset held throughout, so the state written back is the reset state. The
# inputs are undefined here, so sim warns of a failed assertion.
sim -clock in_clk_i -resetn in_rst_ni -rstlen 2 -n 1 -w
prep -top miter

[files]
rtl/common/sps_assert.svh ../../rtl/common/sps_assert.svh
rtl/pkg/sps_pkg.sv ../../rtl/pkg/sps_pkg.sv
rtl/merge/sps_merge_pkg.sv ../../rtl/merge/sps_merge_pkg.sv
rtl/merge/sps_slot_manager.sv ../../rtl/merge/sps_slot_manager.sv

[file ram_cut.sv]
// The memory wrapper as a cut: what the memory acts on leaves as ports,
// with the address and data it ignores forced to zero.
module sps_ram_1r1w #(
  parameter int unsigned DEPTH = 512,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [WIDTH-1:0]  rd_data_o,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [WIDTH-1:0]  wr_data_i
);
  if (ADDR_W > 16 || WIDTH > 128) begin : g_wide
    $error("sps_ram_cut is too narrow");
  end
  logic [127:0] rd_data;
  sps_ram_cut u_cut (
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_en_i ? 16'(rd_addr_i) : '0),
    .rd_data_o(rd_data),
    .wr_en_i  (wr_en_i),
    .wr_addr_i(wr_en_i ? 16'(wr_addr_i) : '0),
    .wr_data_i(wr_en_i ? 128'(wr_data_i) : '0)
  );
  assign rd_data_o = rd_data[WIDTH-1:0];
endmodule

(* blackbox *)
module sps_ram_cut (
  input  logic         rd_en_i,
  input  logic [ 15:0] rd_addr_i,
  output logic [127:0] rd_data_o,
  input  logic         wr_en_i,
  input  logic [ 15:0] wr_addr_i,
  input  logic [127:0] wr_data_i
);
endmodule
