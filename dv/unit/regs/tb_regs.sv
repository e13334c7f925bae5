// =============================================================================
// tb_regs.sv : register block unit testbench, default and small builds
// =============================================================================

module tb_regs;

  logic default_done;
  logic small_done;
  logic odd_done;
  int   default_errors;
  int   small_errors;
  int   odd_errors;

  tb_regs_env #(
      .N_CORES  (16),
      .N_SLICES (4),
      .N_WALKERS(8)
  ) u_default (
      .done       (default_done),
      .error_count(default_errors)
  );

  tb_regs_env #(
      .N_CORES  (4),
      .N_SLICES (1),
      .N_WALKERS(2)
  ) u_small (
      .done       (small_done),
      .error_count(small_errors)
  );

  // the domain fields of this build end inside DOMAIN1
  tb_regs_env #(
      .N_CORES  (10),
      .N_SLICES (2),
      .N_WALKERS(5)
  ) u_odd (
      .done       (odd_done),
      .error_count(odd_errors)
  );

  initial begin
    wait (default_done && small_done && odd_done);
    if (default_errors + small_errors + odd_errors != 0) begin
      $display("RESULT: FAIL regs (%0d errors)", default_errors + small_errors + odd_errors);
      $fatal(1, "register block checks failed");
    end
    $display("RESULT: PASS regs");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "RESULT: FAIL regs (timeout)");
  end

endmodule
