// =============================================================================
// sst_walk_cache_checker.sv : walk cache invariant assertions
// =============================================================================

// The reset is sampled by assertions as well as used as a flop reset, which is
// harmless in a checker.
/* verilator lint_off SYNCASYNCNET */
module sst_walk_cache_checker #(
    parameter string       KIND    = "VS",
    parameter int unsigned ENTRIES = 64
) (
    input logic               clk,
    input logic               rst_n,
    input logic               cfg_enable,
    /* verilator lint_off UNUSEDSIGNAL */
    // read only by the table kinds
    input logic               pool_cache_insert_valid,
    input logic [        1:0] pool_cache_insert_level,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               ring_cache_inval_valid,
    input logic [ENTRIES-1:0] valid_q,
    input logic [ENTRIES-1:0] lookup_select,
    input logic               lookup_hit,
    input logic               insert_fire,
    input logic [ENTRIES-1:0] insert_match,
    input logic [ENTRIES-1:0] insert_target,
    input logic [ENTRIES-1:0] inval_clear
);

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  a_one_entry_selected :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_select));

  a_miss_while_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_enable |-> !lookup_hit);

  // ---------------------------------------------------------------------------
  // Insert
  // ---------------------------------------------------------------------------
  if (KIND != "PTP") begin : g_table_level
    a_table_level :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      pool_cache_insert_valid |-> pool_cache_insert_level != 2'd3
    );
  end

  a_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) insert_fire |-> $onehot(insert_target));

  a_target_free_or_matched :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    insert_fire && (|insert_match) |-> (insert_target & ~insert_match) == '0
  );

  a_no_write_while_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_enable |-> !insert_fire);

  // ---------------------------------------------------------------------------
  // Flush and invalidation
  // ---------------------------------------------------------------------------
  a_empty_after_disable :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_enable |=> valid_q == '0);

  a_empty_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> valid_q == '0);

  a_invalidated_entries_gone :
  assert property (@(posedge clk) disable iff (!rst_n) ring_cache_inval_valid |=> (valid_q & $past(
      inval_clear & ~(insert_fire ? insert_target : '0)
  )) == '0);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sst_walk_cache sst_walk_cache_checker #(
    .KIND   (KIND),
    .ENTRIES(ENTRIES)
) u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg_enable             (cfg_enable),
    .pool_cache_insert_valid(pool_cache_insert_valid),
    .pool_cache_insert_level(pool_cache_insert_level),
    .ring_cache_inval_valid (ring_cache_inval_valid),
    .valid_q                (valid_q),
    .lookup_select          (lookup_select),
    .lookup_hit             (lookup_hit),
    .insert_fire            (insert_fire),
    .insert_match           (insert_match),
    .insert_target          (insert_target),
    .inval_clear            (inval_clear)
);
