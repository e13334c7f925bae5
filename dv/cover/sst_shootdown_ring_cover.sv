// =============================================================================
// sst_shootdown_ring_cover.sv : shootdown ring cover points
// =============================================================================

module sst_shootdown_ring_cover
  import sst_pkg::*;
#(
    parameter int unsigned N_STAGES = 11
) (
    input logic                clk,
    input logic                rst_n,
    input logic [N_STAGES-1:0] stage_valid_q
);

  c_ring_full : cover property (@(posedge clk) disable iff (!rst_n)
    $countones(stage_valid_q) == RING_SLOTS);

endmodule

bind sst_shootdown_ring sst_shootdown_ring_cover #(
    .N_STAGES(N_STAGES)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .stage_valid_q(stage_valid_q)
);
