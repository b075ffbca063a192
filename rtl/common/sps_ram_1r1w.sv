// =============================================================================
// sps_ram_1r1w.sv : one read, one write port memory wrapper
// =============================================================================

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

`include "sps_assert.svh"

  // Read data follows the address by one cycle. A read of the address
  // written in the same cycle returns the old contents, so callers that
  // need the new value forward it themselves.

  // ===========================================================================
  // Register file choice
  // ===========================================================================

  // Arrays over this size become register file macros in synthesis
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Candidates: 0 fakeregfile_128x64, 1 fakeregfile_64x64, 2 fakeregfile_32x46.
  // Area is the footprint with a 2 um halo on every side, in 0.01 um^2.
  localparam int unsigned NUM_KINDS = 3;

  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      0:       return 128;
      1:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      0:       return 64;
      1:       return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned kind_area(input int unsigned kind);
    case (kind)
      0:       return 46474;
      1:       return 39552;
      default: return 20966;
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
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros

    // =========================================================================
    // Register file tiles
    // =========================================================================

    // The tiles rely on two properties of the register file: a read and a
    // write of one word on the same edge return the old word, and the read
    // port holds its data while ren_in is low. The models in syn/macros
    // behave so.
    localparam int unsigned KIND        = best_kind();
    localparam int unsigned TILE_DEPTH  = kind_depth(KIND);
    localparam int unsigned TILE_WIDTH  = kind_width(KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS        = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS        = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WORD_W      = COLS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] rd_index;
    logic [TILE_ADDR_W-1:0] wr_index;
    logic [ROW_W-1:0]       rd_row;
    logic [ROW_W-1:0]       wr_row;
    logic [ROW_W-1:0]       rd_row_q;
    logic [WORD_W-1:0]      wr_word;
    // The pad bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WORD_W-1:0]      rd_word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [WORD_W-1:0]      row_word [ROWS];

    // Address split
    if (ROWS > 1) begin : g_rows
      assign rd_index = rd_addr_i[TILE_ADDR_W-1:0];
      assign wr_index = wr_addr_i[TILE_ADDR_W-1:0];
      assign rd_row   = rd_addr_i[ADDR_W-1:TILE_ADDR_W];
      assign wr_row   = wr_addr_i[ADDR_W-1:TILE_ADDR_W];

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end
    end else begin : g_one_row
      assign rd_index = TILE_ADDR_W'(rd_addr_i);
      assign wr_index = TILE_ADDR_W'(wr_addr_i);
      assign rd_row   = '0;
      assign wr_row   = '0;
      assign rd_row_q = '0;
    end

    assign wr_word = WORD_W'(wr_data_i);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = rd_en_i && (rd_row == ROW_W'(row));
      assign row_wr_en = wr_en_i && (wr_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (KIND == 0) begin : g_rf_128x64
          fakeregfile_128x64 u_macro (
            .rclk      (clk_i),
            .ren_in    (row_rd_en),
            .raddr_in  (rd_index),
            .rdata_out (row_word[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wclk      (clk_i),
            .wen_in    (row_wr_en),
            .waddr_in  (wr_index),
            .wdata_in  (wr_word[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in  ({TILE_WIDTH{1'b1}})
          );
        end else if (KIND == 1) begin : g_rf_64x64
          fakeregfile_64x64 u_macro (
            .rclk      (clk_i),
            .ren_in    (row_rd_en),
            .raddr_in  (rd_index),
            .rdata_out (row_word[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wclk      (clk_i),
            .wen_in    (row_wr_en),
            .waddr_in  (wr_index),
            .wdata_in  (wr_word[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in  ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_rf_32x46
          fakeregfile_32x46 u_macro (
            .rclk      (clk_i),
            .ren_in    (row_rd_en),
            .raddr_in  (rd_index),
            .rdata_out (row_word[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wclk      (clk_i),
            .wen_in    (row_wr_en),
            .waddr_in  (wr_index),
            .wdata_in  (wr_word[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in  ({TILE_WIDTH{1'b1}})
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
      if (wr_en_i) begin
        shadow_q[wr_addr_i]  <= wr_data_i;
        written_q[wr_addr_i] <= 1'b1;
      end
      if (rd_en_i) begin
        expect_q       <= shadow_q[rd_addr_i];
        expect_valid_q <= written_q[rd_addr_i];
      end
    end
`endif

    // The tiles must return the old word on a collision and hold their data
    `SPS_ASSERT(a_ram_read_data, expect_valid_q |-> rd_data_o == expect_q, clk_i, 1'b1)

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (DEPTH != (1 << ADDR_W)) begin : g_range
    `SPS_ASSERT(a_ram_rd_addr_range, rd_en_i |-> 32'(rd_addr_i) < DEPTH, clk_i, 1'b1)
    `SPS_ASSERT(a_ram_wr_addr_range, wr_en_i |-> 32'(wr_addr_i) < DEPTH, clk_i, 1'b1)
  end

  // A read of the word written in the same cycle returns the old word, so a
  // caller that reads it must not use the data unless it forwards the new one
  `SPS_ASSERT(a_ram_rd_hold, !rd_en_i |=> $stable(rd_data_o), clk_i, 1'b1)
  `SPS_COVER(c_ram_same_address, rd_en_i && wr_en_i && (rd_addr_i == wr_addr_i), clk_i, 1'b1)

endmodule
