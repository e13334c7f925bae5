// =============================================================================
// tb_ring.sv : shootdown ring unit test
// =============================================================================

module tb_ring;

  localparam int unsigned N_BUILDS = 4;

  logic                       clk;
  logic        [N_BUILDS-1:0] done;
  int unsigned                errors[N_BUILDS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_ring_env #(
      .N_CORES (16),
      .N_SLICES(4)
  ) u_env_16x4 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );
  tb_ring_env #(
      .N_CORES (4),
      .N_SLICES(1)
  ) u_env_4x1 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );
  tb_ring_env #(
      .N_CORES (5),
      .N_SLICES(3)
  ) u_env_5x3 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );
  tb_ring_env #(
      .N_CORES (11),
      .N_SLICES(2)
  ) u_env_11x2 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int unsigned total;
    fork
      wait (&done);
      begin
        #20ms;
        $fatal(1, "timeout");
      end
    join_any
    total = 0;
    foreach (errors[build]) total += errors[build];
    if (total != 0) $fatal(1, "RESULT: FAIL ring, %0d errors", total);
    $display("RESULT: PASS ring");
    $finish;
  end

endmodule
