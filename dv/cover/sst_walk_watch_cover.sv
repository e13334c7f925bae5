// =============================================================================
// sst_walk_watch_cover.sv : walk-epoch watch cover points
// =============================================================================

module sst_walk_watch_cover #(
    parameter int unsigned N_HOLDERS = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [N_HOLDERS-1:0] evicted_q,
    input logic [N_HOLDERS-1:0] evict_cover
);

  // ---------------------------------------------------------------------------
  // Evicted watched descriptor against the request key
  // ---------------------------------------------------------------------------
  c_evict_may_cover : cover property (@(posedge clk) disable iff (!rst_n)
    |(evicted_q & evict_cover));
  c_evict_cannot_cover : cover property (@(posedge clk) disable iff (!rst_n)
    |(evicted_q & ~evict_cover));

endmodule

bind sst_walk_watch sst_walk_watch_cover #(
    .N_HOLDERS(N_HOLDERS)
) u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .evicted_q  (evicted_q),
    .evict_cover(evict_cover)
);
