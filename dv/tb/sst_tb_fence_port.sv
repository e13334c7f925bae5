// =============================================================================
// sst_tb_fence_port.sv : core model driving one fence port
// =============================================================================

module sst_tb_fence_port
  import sst_pkg::*;
#(
  parameter int unsigned CORE = 0
) (
  input  logic       clk,
  input  logic       rst_n,
  output logic       fence_valid,
  output sst_fence_t fence,
  input  logic       fence_ready,
  input  logic       fence_ack
);

  import sst_tb_pkg::*;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (env != null) env.fence_reset(CORE);
      fence_valid <= 1'b0;
      fence       <= '0;
    end else if (env != null) begin
      automatic sst_fence_t next_fence;

      if (fence_ack) env.fence_acked(CORE);
      if (fence_valid && fence_ready) env.fence_accepted(CORE, fence);

      if (!(fence_valid && !fence_ready)) begin
        if (env.fence_next(CORE, next_fence)) begin
          fence_valid <= 1'b1;
          fence       <= next_fence;
        end else begin
          fence_valid <= 1'b0;
        end
      end
    end
  end

endmodule
