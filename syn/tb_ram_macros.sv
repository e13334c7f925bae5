// =============================================================================
// tb_ram_macros.sv : RAM wrapper macro path against the flop model
// =============================================================================

module tb_ram_macros;

  // ---------------------------------------------------------------------------
  // Configurations
  // ---------------------------------------------------------------------------
  // Expected kind: 0 is 128x64, 1 is 64x64, 2 is 32x46, 3 stays in flops.
  // The last six are the row-wide payload and duplicate-tag arrays of the L2
  // slice. A mask bit writes MASK_WS bits.
  localparam int unsigned CONFIGS = 13;
  localparam int unsigned CYCLES  = 20000;

  localparam int unsigned DEPTHS        [CONFIGS] = '{128, 32, 256, 48, 200, 16, 64,
                                                      128, 32, 16, 64, 32, 16};
  localparam int unsigned WIDTHS        [CONFIGS] = '{162, 162, 70, 100, 30, 57, 57,
                                                      1296, 648, 648, 912, 228, 228};
  localparam int unsigned MASK_WS       [CONFIGS] = '{162, 162, 35, 100, 10, 57, 19,
                                                      162, 162, 162, 57, 57, 57};
  localparam int unsigned MIN_BITS      [CONFIGS] = '{4096, 4096, 4096, 4096, 4096, 4096, 4096,
                                                      4096, 4096, 4096, 0, 0, 0};
  localparam int unsigned EXPECTED_KINDS[CONFIGS] = '{0, 2, 0, 1, 0, 3, 3,
                                                      0, 2, 2, 1, 2, 2};

  logic clk;
  int   errors     [CONFIGS];
  int   compares   [CONFIGS];
  int   collisions [CONFIGS];
  int   partials   [CONFIGS];
  bit   done       [CONFIGS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar config_index = 0; config_index < CONFIGS; config_index++) begin : g_config
    localparam int unsigned DEPTH  = DEPTHS[config_index];
    localparam int unsigned WIDTH  = WIDTHS[config_index];
    localparam int unsigned MASK_W = MASK_WS[config_index];
    localparam int unsigned UNITS  = WIDTH / MASK_W;
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic              read_enable;
    logic [ADDR_W-1:0] read_addr;
    logic              write_enable;
    logic [ADDR_W-1:0] write_addr;
    logic [WIDTH-1:0]  write_data;
    logic [UNITS-1:0]  write_mask;
    logic [WIDTH-1:0]  bit_mask;
    logic [WIDTH-1:0]  dut_read_data;
    logic [WIDTH-1:0]  reference_read_data;

    sst_ram_1r1w #(
      .DEPTH          (DEPTH),
      .WIDTH          (WIDTH),
      .MASK_W         (MASK_W),
      .MACRO_MIN_BITS (MIN_BITS[config_index])
    ) u_dut (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_addr    (read_addr),
      .read_data    (dut_read_data),
      .write_enable (write_enable),
      .write_addr   (write_addr),
      .write_data   (write_data),
      .write_mask   (write_mask)
    );

    sst_ram_1r1w_model #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH)
    ) u_reference (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_addr    (read_addr),
      .read_data    (reference_read_data),
      .write_enable (write_enable),
      .write_addr   (write_addr),
      .write_data   (write_data),
      .write_mask   (bit_mask)
    );

    // -------------------------------------------------------------------------
    // Mapping
    // -------------------------------------------------------------------------
    if (DEPTH * WIDTH > MIN_BITS[config_index]) begin : g_kind
      initial begin
        if (u_dut.g_macro.KIND != EXPECTED_KINDS[config_index]) begin
          $display("ERROR %0dx%0d: macro kind %0d, expected %0d", DEPTH, WIDTH,
                   u_dut.g_macro.KIND, EXPECTED_KINDS[config_index]);
          errors[config_index]++;
        end
        $display("%0dx%0d: kind %0d, %0d x %0d tiles", DEPTH, WIDTH, u_dut.g_macro.KIND,
                 u_dut.g_macro.ROWS, u_dut.g_macro.COLUMNS);
      end
    end else begin : g_kind
      initial begin
        if (EXPECTED_KINDS[config_index] != 3) begin
          $display("ERROR %0dx%0d: kept in flops", DEPTH, WIDTH);
          errors[config_index]++;
        end
      end
    end

    // -------------------------------------------------------------------------
    // Stimulus and check
    // -------------------------------------------------------------------------
    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      word = '0;
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        word = (word << 32) | WIDTH'($urandom());
      end
      return word;
    endfunction

    // All units, none, one unit, or random units, each a quarter of the time.
    function automatic logic [UNITS-1:0] random_mask();
      case ($urandom_range(3))
        0:       return '1;
        1:       return '0;
        2:       return UNITS'(1) << $urandom_range(UNITS - 1);
        default: return UNITS'($urandom());
      endcase
    endfunction

    // the reference model takes one mask bit per data bit
    always_comb begin
      for (int unsigned unit = 0; unit < UNITS; unit++) begin
        bit_mask[unit*MASK_W+:MASK_W] = {MASK_W{write_mask[unit]}};
      end
    end

    function automatic logic [ADDR_W-1:0] random_addr();
      return ADDR_W'($urandom_range(DEPTH - 1));
    endfunction

    initial begin
      read_enable  = 1'b0;
      write_enable = 1'b0;
      read_addr    = '0;
      write_addr   = '0;
      write_data   = '0;
      write_mask   = '1;

      // Every word is written first, because the two arrays start with
      // different random contents.
      for (int unsigned address = 0; address < DEPTH; address++) begin
        @(negedge clk);
        write_enable = 1'b1;
        write_addr   = ADDR_W'(address);
        write_data   = random_word();
      end

      for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        if (cycle > 0 && dut_read_data !== reference_read_data) begin
          if (errors[config_index] < 10) begin
            $display("ERROR %0dx%0d cycle %0d: read %h, expected %h", DEPTH, WIDTH, cycle,
                     dut_read_data, reference_read_data);
          end
          errors[config_index]++;
        end
        compares[config_index]++;

        read_enable  = ($urandom_range(3) != 0);
        write_enable = ($urandom_range(1) != 0);
        read_addr    = random_addr();
        write_addr   = ($urandom_range(3) == 0) ? read_addr : random_addr();
        write_data   = random_word();
        write_mask   = random_mask();
        if (cycle == 0) read_enable = 1'b1;
        if (read_enable && write_enable && read_addr == write_addr && write_mask != '0) begin
          collisions[config_index]++;
          if (write_mask != '1) partials[config_index]++;
        end
      end

      done[config_index] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  initial begin
    int total_errors;
    int total_compares;
    int fewest_collisions;
    for (int config_index = 0; config_index < CONFIGS; config_index++) begin
      wait (done[config_index]);
    end
    total_errors      = 0;
    total_compares    = 0;
    fewest_collisions = CYCLES;
    for (int config_index = 0; config_index < CONFIGS; config_index++) begin
      total_errors   += errors[config_index];
      total_compares += compares[config_index];
      if (collisions[config_index] < fewest_collisions) fewest_collisions = collisions[config_index];
    end
    // Same-row reads must have been compared in every configuration, with
    // partial masks wherever a row has more than one unit, or the old-row
    // contract went untested there.
    if (fewest_collisions < 100) begin
      $display("ERROR: only %0d same-row writes and reads in one configuration", fewest_collisions);
      total_errors++;
    end
    for (int config_index = 0; config_index < CONFIGS; config_index++) begin
      if (WIDTHS[config_index] > MASK_WS[config_index] && partials[config_index] < 50) begin
        $display("ERROR %0dx%0d: only %0d same-row reads with a partial mask",
                 DEPTHS[config_index], WIDTHS[config_index], partials[config_index]);
        total_errors++;
      end
    end
    if (total_errors == 0 && total_compares == CONFIGS * CYCLES) begin
      $display("RESULT: PASS ram_macros (%0d compares, at least %0d same-row writes each)",
               total_compares, fewest_collisions);
      $finish;
    end else begin
      $display("RESULT: FAIL ram_macros (%0d errors)", total_errors);
      $fatal(1);
    end
  end

endmodule
