// =============================================================================
// tb_walk_cache.sv : walk cache unit testbench
// =============================================================================

module tb_walk_cache;

  localparam int unsigned N_ENVS = 4;
  localparam int unsigned MIN_CHECKS = 20000;

  logic clk;
  int   errors[N_ENVS];
  int   checks[N_ENVS];
  bit   done  [N_ENVS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // One environment per cache kind, and one with a registered probe
  // ---------------------------------------------------------------------------
  tb_walk_cache_env #(
      .KIND      ("VS"),
      .REGISTERED(1'b0),
      .CYCLES    (40000)
  ) u_vs (
      .clk   (clk),
      .errors(errors[0]),
      .checks(checks[0]),
      .done  (done[0])
  );

  tb_walk_cache_env #(
      .KIND      ("G"),
      .REGISTERED(1'b0),
      .CYCLES    (40000)
  ) u_g (
      .clk   (clk),
      .errors(errors[1]),
      .checks(checks[1]),
      .done  (done[1])
  );

  tb_walk_cache_env #(
      .KIND      ("PTP"),
      .REGISTERED(1'b0),
      .CYCLES    (40000)
  ) u_ptp (
      .clk   (clk),
      .errors(errors[2]),
      .checks(checks[2]),
      .done  (done[2])
  );

  tb_walk_cache_env #(
      .KIND      ("VS"),
      .REGISTERED(1'b1),
      .CYCLES    (20000)
  ) u_vs_registered (
      .clk   (clk),
      .errors(errors[3]),
      .checks(checks[3]),
      .done  (done[3])
  );

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  initial begin
    int total_errors;
    int total_checks;
    bit all_done;
    all_done = 1'b0;
    fork
      begin
        while (!all_done) begin
          @(posedge clk);
          all_done = 1'b1;
          for (int i = 0; i < N_ENVS; i++) all_done &= done[i];
        end
      end
      begin
        #10ms;
      end
    join_any
    disable fork;

    total_errors = 0;
    total_checks = 0;
    for (int i = 0; i < N_ENVS; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
      if (checks[i] < int'(MIN_CHECKS)) begin
        $display("ERROR environment %0d made only %0d checks", i, checks[i]);
        total_errors++;
      end
    end
    if (!all_done) begin
      $display("ERROR timeout");
      total_errors++;
    end
    if (total_errors == 0) $display("RESULT: PASS walk_cache (%0d checks)", total_checks);
    else $display("RESULT: FAIL walk_cache (%0d errors)", total_errors);
    $finish;
  end

endmodule
