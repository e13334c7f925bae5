// =============================================================================
// sst_ram_1r1w.sv : one-read one-write register-file wrapper
// =============================================================================

// Read data appears the cycle after the read address and is held until the
// next read. The row is written in units of MASK_W bits, and a set write_mask
// bit writes its unit. A read of the row written in the same cycle returns the
// old contents of the whole row, written units and others alike, so callers
// must forward a same-cycle fill themselves. sst_ram_1r1w_checker asserts this.
//
// Under SYNTHESIS an array of more than MACRO_MIN_BITS bits is built from
// fakeregfile macros, tiled in width and depth, and smaller arrays stay in
// flops. Simulation uses the flop model unless SYNTHESIS is defined.
module sst_ram_1r1w #(
  parameter int unsigned  DEPTH          = 128,
  parameter int unsigned  WIDTH          = 64,
  parameter int unsigned  MASK_W         = WIDTH,
  /* verilator lint_off UNUSEDPARAM */
  // read only when SYNTHESIS is defined
  parameter int unsigned  MACRO_MIN_BITS = 4096,
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned ADDR_W         = $clog2(DEPTH),
  localparam int unsigned UNITS          = WIDTH / MASK_W
) (
  input  logic              clk,
  input  logic              read_enable,
  input  logic [ADDR_W-1:0] read_addr,
  output logic [WIDTH-1:0]  read_data,
  input  logic              write_enable,
  input  logic [ADDR_W-1:0] write_addr,
  input  logic [WIDTH-1:0]  write_data,
  input  logic [UNITS-1:0]  write_mask
);

  logic [WIDTH-1:0] bit_mask;

  always_comb begin
    for (int unsigned unit = 0; unit < UNITS; unit++) begin
      bit_mask[unit*MASK_W+:MASK_W] = {MASK_W{write_mask[unit]}};
    end
  end

`ifdef SYNTHESIS

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Kinds: 0 is 128x64, 1 is 64x64, 2 is 32x46. Areas are the Liberty cell
  // areas in 0.001 um2. Every unit starts a new column, so a tile holds bits
  // of one unit only.
  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0:       return 128;
      1:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      0, 1:    return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned kind_area(int unsigned kind);
    case (kind)
      0:       return 275188;
      1:       return 229324;
      default: return 82413;
    endcase
  endfunction

  function automatic int unsigned kind_tiles(int unsigned kind);
    return ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind))
        * UNITS * ((MASK_W + kind_width(kind) - 1) / kind_width(kind));
  endfunction

  function automatic int unsigned smallest_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < 3; kind++) begin
      if (kind_tiles(kind) * kind_area(kind) < kind_tiles(best) * kind_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH > MACRO_MIN_BITS) begin : g_macro
    localparam int unsigned KIND         = smallest_kind();
    localparam int unsigned MACRO_DEPTH  = kind_depth(KIND);
    localparam int unsigned MACRO_WIDTH  = kind_width(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS         = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned UNIT_COLUMNS = (MASK_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned COLUMNS      = UNITS * UNIT_COLUMNS;
    localparam int unsigned ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned UNIT_PADDED  = UNIT_COLUMNS * MACRO_WIDTH;
    localparam int unsigned PADDED_W     = COLUMNS * MACRO_WIDTH;

    // -------------------------------------------------------------------------
    // Address split and unit placement
    // -------------------------------------------------------------------------
    logic [MACRO_ADDR_W-1:0] macro_read_addr;
    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [       ROW_W-1:0] read_row;
    logic [       ROW_W-1:0] write_row;
    logic [       ROW_W-1:0] read_row_q;
    logic [    PADDED_W-1:0] padded_write_data;

    always_comb begin
      logic [31:0] read_addr_wide;
      logic [31:0] write_addr_wide;
      read_addr_wide    = 32'(read_addr);
      write_addr_wide   = 32'(write_addr);
      macro_read_addr   = read_addr_wide[MACRO_ADDR_W-1:0];
      macro_write_addr  = write_addr_wide[MACRO_ADDR_W-1:0];
      read_row          = ROW_W'(read_addr_wide >> MACRO_ADDR_W);
      write_row         = ROW_W'(write_addr_wide >> MACRO_ADDR_W);
      padded_write_data = '0;
      for (int unsigned unit = 0; unit < UNITS; unit++) begin
        padded_write_data[unit*UNIT_PADDED+:MASK_W] = write_data[unit*MASK_W+:MASK_W];
      end
    end

    // The row of the last read selects the output, as the macros hold their
    // data between reads.
    always_ff @(posedge clk) begin
      if (read_enable) read_row_q <= read_row;
    end

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    // A unit's mask bit drives the write enables of its own tiles, and the
    // macros' wmask_in pins are tied high. Driving wmask_in instead would put
    // one mask bit on every pin of its unit (57 to 162 pins), a net that
    // synthesis does not buffer because the macro pins are hidden from ABC.
    logic [ROWS-1:0][PADDED_W-1:0] row_read_data;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_read_enable;

      assign tile_read_enable = read_enable && (read_row == ROW_W'(unsigned'(row)));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic                   tile_write_enable;
        logic [MACRO_WIDTH-1:0] tile_write_data;
        logic [MACRO_WIDTH-1:0] tile_read_data;

        assign tile_write_enable = write_enable && (write_row == ROW_W'(unsigned'(row)))
            && write_mask[column/UNIT_COLUMNS];
        assign tile_write_data = padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_read_data;

        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk      (clk),
            .wclk      (clk),
            .ren_in    (tile_read_enable),
            .wen_in    (tile_write_enable),
            .raddr_in  (macro_read_addr),
            .waddr_in  (macro_write_addr),
            .wdata_in  (tile_write_data),
            .wmask_in  ({MACRO_WIDTH{1'b1}}),
            .rdata_out (tile_read_data)
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk      (clk),
            .wclk      (clk),
            .ren_in    (tile_read_enable),
            .wen_in    (tile_write_enable),
            .raddr_in  (macro_read_addr),
            .waddr_in  (macro_write_addr),
            .wdata_in  (tile_write_data),
            .wmask_in  ({MACRO_WIDTH{1'b1}}),
            .rdata_out (tile_read_data)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk      (clk),
            .wclk      (clk),
            .ren_in    (tile_read_enable),
            .wen_in    (tile_write_enable),
            .raddr_in  (macro_read_addr),
            .waddr_in  (macro_write_addr),
            .wdata_in  (tile_write_data),
            .wmask_in  ({MACRO_WIDTH{1'b1}}),
            .rdata_out (tile_read_data)
          );
        end
      end
    end

    always_comb begin
      for (int unsigned unit = 0; unit < UNITS; unit++) begin
        read_data[unit*MASK_W+:MASK_W] = row_read_data[read_row_q][unit*UNIT_PADDED+:MASK_W];
      end
    end
  end else begin : g_flops
    sst_ram_1r1w_model #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH)
    ) u_model (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_addr    (read_addr),
      .read_data    (read_data),
      .write_enable (write_enable),
      .write_addr   (write_addr),
      .write_data   (write_data),
      .write_mask   (bit_mask)
    );
  end

`else

  sst_ram_1r1w_model #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
  ) u_model (
    .clk          (clk),
    .read_enable  (read_enable),
    .read_addr    (read_addr),
    .read_data    (read_data),
    .write_enable (write_enable),
    .write_addr   (write_addr),
    .write_data   (write_data),
    .write_mask   (bit_mask)
  );

`endif

endmodule
