// =============================================================================
// tb_common.sv : common cell unit test
// =============================================================================

module tb_common;

  logic clk;
  logic [6:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Cells under test
  // ---------------------------------------------------------------------------
  tb_common_arbiter #(
      .N(1)
  ) u_arbiter_1 (
      .clk (clk),
      .done(done[0])
  );
  tb_common_arbiter #(
      .N(5)
  ) u_arbiter_5 (
      .clk (clk),
      .done(done[1])
  );
  tb_common_arbiter #(
      .N(32)
  ) u_arbiter_32 (
      .clk (clk),
      .done(done[2])
  );
  tb_common_fifo #(
      .DEPTH(1)
  ) u_fifo_1 (
      .clk (clk),
      .done(done[3])
  );
  tb_common_fifo #(
      .DEPTH(2)
  ) u_fifo_2 (
      .clk (clk),
      .done(done[4])
  );
  tb_common_fifo #(
      .DEPTH(3)
  ) u_fifo_3 (
      .clk (clk),
      .done(done[5])
  );
  tb_common_fifo #(
      .DEPTH(4)
  ) u_fifo_4 (
      .clk (clk),
      .done(done[6])
  );

  initial begin
    fork
      wait (&done);
      begin
        #1ms;
        $fatal(1, "timeout");
      end
    join_any
    $display("RESULT: PASS common");
    $finish;
  end

endmodule
