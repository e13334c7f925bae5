// =============================================================================
// sst_walk_cache_cover.sv : walk cache insert levels
// =============================================================================

module sst_walk_cache_cover #(
    parameter string KIND = "VS"
) (
    input logic       clk,
    input logic       rst_n,
    input logic       cfg_enable,
    input logic       pool_cache_insert_valid,
    input logic [1:0] pool_cache_insert_level
);

  logic insert;

  assign insert = pool_cache_insert_valid && cfg_enable;

  // The non-leaf caches hold the level of the table an entry names, and the
  // guest page-table page cache the size of the G-stage leaf.
  if (KIND == "VS") begin : g_vs
    c_vs_level_0 : cover property (@(posedge clk) disable iff (!rst_n)
      insert && pool_cache_insert_level == 2'd0);
    c_vs_level_1 : cover property (@(posedge clk) disable iff (!rst_n)
      insert && pool_cache_insert_level == 2'd1);
    c_vs_level_2 : cover property (@(posedge clk) disable iff (!rst_n)
      insert && pool_cache_insert_level == 2'd2);
  end else if (KIND == "G") begin : g_g
    c_g_level_0 : cover property (@(posedge clk) disable iff (!rst_n)
      insert && pool_cache_insert_level == 2'd0);
    c_g_level_1 : cover property (@(posedge clk) disable iff (!rst_n)
      insert && pool_cache_insert_level == 2'd1);
    c_g_level_2 : cover property (@(posedge clk) disable iff (!rst_n)
      insert && pool_cache_insert_level == 2'd2);
  end else begin : g_ptp
    c_ptp_4k : cover property (@(posedge clk) disable iff (!rst_n)
      insert && pool_cache_insert_level == 2'd0);
    c_ptp_2m : cover property (@(posedge clk) disable iff (!rst_n)
      insert && pool_cache_insert_level == 2'd1);
    c_ptp_1g : cover property (@(posedge clk) disable iff (!rst_n)
      insert && pool_cache_insert_level == 2'd2);
    c_ptp_512g : cover property (@(posedge clk) disable iff (!rst_n)
      insert && pool_cache_insert_level == 2'd3);
  end

endmodule

bind sst_walk_cache sst_walk_cache_cover #(
    .KIND(KIND)
) u_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg_enable             (cfg_enable),
    .pool_cache_insert_valid(pool_cache_insert_valid),
    .pool_cache_insert_level(pool_cache_insert_level)
);
