// =============================================================================
// sst_ram_1r1w.sv : one-read one-write register-file wrapper
// =============================================================================

// Read data appears the cycle after the read address and is held until the
// next read. A set write_mask bit writes its data bit. A read of the row
// written in the same cycle returns the old contents of the whole row, masked
// bits and unmasked bits alike, so callers must forward a same-cycle fill
// themselves. sst_ram_1r1w_checker asserts this.
//
// Under SYNTHESIS an array of more than MACRO_MIN_BITS bits is built from
// fakeregfile macros, tiled in width and depth, and smaller arrays stay in
// flops. Simulation uses the flop model unless SYNTHESIS is defined.
module sst_ram_1r1w #(
  parameter int unsigned  DEPTH          = 128,
  parameter int unsigned  WIDTH          = 64,
  /* verilator lint_off UNUSEDPARAM */
  // read only when SYNTHESIS is defined
  parameter int unsigned  MACRO_MIN_BITS = 4096,
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned ADDR_W         = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              read_enable,
  input  logic [ADDR_W-1:0] read_addr,
  output logic [WIDTH-1:0]  read_data,
  input  logic              write_enable,
  input  logic [ADDR_W-1:0] write_addr,
  input  logic [WIDTH-1:0]  write_data,
  input  logic [WIDTH-1:0]  write_mask
);

`ifdef SYNTHESIS

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Kinds: 0 is 128x64, 1 is 64x64, 2 is 32x46. Areas are the Liberty cell
  // areas in 0.001 um2.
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
        * ((WIDTH + kind_width(kind) - 1) / kind_width(kind));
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
    localparam int unsigned COLUMNS      = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W     = COLUMNS * MACRO_WIDTH;

    // -------------------------------------------------------------------------
    // Address split
    // -------------------------------------------------------------------------
    logic [MACRO_ADDR_W-1:0] macro_read_addr;
    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [       ROW_W-1:0] read_row;
    logic [       ROW_W-1:0] write_row;
    logic [       ROW_W-1:0] read_row_q;
    logic [    PADDED_W-1:0] padded_write_data;
    logic [    PADDED_W-1:0] padded_write_mask;

    always_comb begin
      logic [31:0] read_addr_wide;
      logic [31:0] write_addr_wide;
      read_addr_wide    = 32'(read_addr);
      write_addr_wide   = 32'(write_addr);
      macro_read_addr   = read_addr_wide[MACRO_ADDR_W-1:0];
      macro_write_addr  = write_addr_wide[MACRO_ADDR_W-1:0];
      read_row          = ROW_W'(read_addr_wide >> MACRO_ADDR_W);
      write_row         = ROW_W'(write_addr_wide >> MACRO_ADDR_W);
      padded_write_data = PADDED_W'(write_data);
      padded_write_mask = PADDED_W'(write_mask);
    end

    // The row of the last read selects the output, as the macros hold their
    // data between reads.
    always_ff @(posedge clk) begin
      if (read_enable) read_row_q <= read_row;
    end

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    logic [ROWS-1:0][PADDED_W-1:0] row_read_data;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_read_enable;
      logic tile_write_enable;

      assign tile_read_enable  = read_enable && (read_row == ROW_W'(unsigned'(row)));
      assign tile_write_enable = write_enable && (write_row == ROW_W'(unsigned'(row)));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_write_data;
        logic [MACRO_WIDTH-1:0] tile_write_mask;
        logic [MACRO_WIDTH-1:0] tile_read_data;

        assign tile_write_data = padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_write_mask = padded_write_mask[column*MACRO_WIDTH+:MACRO_WIDTH];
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
            .wmask_in  (tile_write_mask),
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
            .wmask_in  (tile_write_mask),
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
            .wmask_in  (tile_write_mask),
            .rdata_out (tile_read_data)
          );
        end
      end
    end

    assign read_data = row_read_data[read_row_q][WIDTH-1:0];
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
      .write_mask   (write_mask)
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
    .write_mask   (write_mask)
  );

`endif

endmodule
