// =============================================================================
// sps_ram_1rw.sv : single port memory wrapper
// =============================================================================

module sps_ram_1rw #(
  parameter int unsigned DEPTH = 512,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              en_i,
  input  logic              wr_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wr_data_i,
  output logic [WIDTH-1:0]  rd_data_o
);

`include "sps_assert.svh"

  // ===========================================================================
  // Memory macro choice
  // ===========================================================================

  // Arrays over this size become single port macros in synthesis
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Candidates: 0 fakeram7_256x32, 1 fakeram7_128x64, 2 fakeram7_256x256,
  // 3 fakeram7_2048x39. Area is the footprint with a 2 um halo on every
  // side, in 0.01 um^2.
  localparam int unsigned NUM_KINDS = 4;

  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      0:       return 256;
      1:       return 128;
      2:       return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      0:       return 32;
      1:       return 64;
      2:       return 256;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned kind_area(input int unsigned kind);
    case (kind)
      0:       return 56856;
      1:       return 53043;
      2:       return 327800;
      default: return 415070;
    endcase
  endfunction

  function automatic int unsigned tiling_area(input int unsigned kind);
    int unsigned rows;
    int unsigned cols;
    rows = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
    cols = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
    return rows * cols * kind_area(kind);
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < NUM_KINDS; kind++) begin
      if (tiling_area(kind) < tiling_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  // Synthesis defines SPS_MACROS, and so does a simulation of the mapped
  // build, which then reads the models in syn/macros.
`ifdef SPS_MACROS
  localparam bit MAP_MACROS = 1'b1;
`else
  localparam bit MAP_MACROS = 1'b0;
`endif
  localparam bit USE_MACROS = MAP_MACROS && (DEPTH * WIDTH > FLOP_LIMIT_BITS);

  if (!USE_MACROS) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================

    logic [WIDTH-1:0] mem_q [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (wr_i) begin
          mem_q[addr_i] <= wr_data_i;
        end else begin
          rd_data_q <= mem_q[addr_i];
        end
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros

    // =========================================================================
    // Macro tiles
    // =========================================================================

    // The read data of the macro must hold through writes and idle cycles,
    // as the flop array does. The models in syn/macros behave so.
    localparam int unsigned KIND        = best_kind();
    localparam int unsigned TILE_DEPTH  = kind_depth(KIND);
    localparam int unsigned TILE_WIDTH  = kind_width(KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS        = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS        = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WORD_W      = COLS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] index;
    logic [ROW_W-1:0]       row_sel;
    logic [ROW_W-1:0]       rd_row_q;
    logic [WORD_W-1:0]      wr_word;
    // The pad bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WORD_W-1:0]      rd_word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [WORD_W-1:0]      row_word [ROWS];

    // Address split
    if (ROWS > 1) begin : g_rows
      assign index   = addr_i[TILE_ADDR_W-1:0];
      assign row_sel = addr_i[ADDR_W-1:TILE_ADDR_W];

      always_ff @(posedge clk_i) begin
        if (en_i && !wr_i) begin
          rd_row_q <= row_sel;
        end
      end
    end else begin : g_one_row
      assign index    = TILE_ADDR_W'(addr_i);
      assign row_sel  = '0;
      assign rd_row_q = '0;
    end

    assign wr_word = WORD_W'(wr_data_i);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = en_i && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (KIND == 0) begin : g_ram_256x32
          fakeram7_256x32 u_macro (
            .clk     (clk_i),
            .ce_in   (row_en),
            .we_in   (wr_i),
            .addr_in (index),
            .wd_in   (wr_word[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out  (row_word[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 1) begin : g_ram_128x64
          fakeram7_128x64 u_macro (
            .clk     (clk_i),
            .ce_in   (row_en),
            .we_in   (wr_i),
            .addr_in (index),
            .wd_in   (wr_word[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out  (row_word[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 2) begin : g_ram_256x256
          fakeram7_256x256 u_macro (
            .clk     (clk_i),
            .ce_in   (row_en),
            .we_in   (wr_i),
            .addr_in (index),
            .wd_in   (wr_word[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out  (row_word[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_ram_2048x39
          fakeram7_2048x39 u_macro (
            .clk     (clk_i),
            .ce_in   (row_en),
            .we_in   (wr_i),
            .addr_in (index),
            .wd_in   (wr_word[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out  (row_word[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Read row select
    assign rd_word   = row_word[rd_row_q];
    assign rd_data_o = rd_word[WIDTH-1:0];

    // Reference array
`ifdef SPS_ASSERTIONS_ON
    logic [WIDTH-1:0] shadow_q       [DEPTH];
    bit               written_q      [DEPTH];
    logic [WIDTH-1:0] expect_q;
    bit               expect_valid_q;

    always @(posedge clk_i) begin
      if (en_i && wr_i) begin
        shadow_q[addr_i]  <= wr_data_i;
        written_q[addr_i] <= 1'b1;
      end
      if (en_i && !wr_i) begin
        expect_q       <= shadow_q[addr_i];
        expect_valid_q <= written_q[addr_i];
      end
    end
`endif

    // The tiles must hold their read data through writes and idle cycles
    `SPS_ASSERT(a_ram_read_data, expect_valid_q |-> rd_data_o == expect_q, clk_i, 1'b1)

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (DEPTH != (1 << ADDR_W)) begin : g_range
    `SPS_ASSERT(a_ram_addr_range, en_i |-> 32'(addr_i) < DEPTH, clk_i, 1'b1)
  end

  `SPS_ASSERT(a_ram_rd_hold, !(en_i && !wr_i) |=> $stable(rd_data_o), clk_i, 1'b1)

endmodule
