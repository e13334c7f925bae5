// =============================================================================
// tb_axi.sv : memory port unit test
// =============================================================================

module tb_axi;

  logic       clk;
  logic [1:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_axi_env #(
      .N_WALKERS(8)
  ) u_env_8 (
      .clk (clk),
      .done(done[0])
  );
  tb_axi_env #(
      .N_WALKERS(2)
  ) u_env_2 (
      .clk (clk),
      .done(done[1])
  );

  initial begin
    fork
      wait (&done);
      begin
        #10ms;
        $fatal(1, "timeout");
      end
    join_any
    $display("RESULT: PASS axi");
    $finish;
  end

endmodule
