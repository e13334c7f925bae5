// =============================================================================
// sst_l2_ctx_table.sv : translation context table of the L2 slice
// =============================================================================

module sst_l2_ctx_table
  import sst_pkg::*;
  import sst_l2_pkg::*;
#(
    // entries, reduced only for the slice core's own layout
    parameter  int unsigned CONTEXTS  = VM_TABLE_SIZE,
    localparam int unsigned CTX_TAG_W = $clog2(CONTEXTS)
) (
    input logic clk,
    input logic rst_n,

    // lookup
    input  logic                     lookup_valid,
    input  sst_ctx_t                 lookup_ctx,
    output logic     [CTX_TAG_W-1:0] lookup_ctx_tag,

    // allocation
    input  logic [ CONTEXTS-1:0] pinned,
    output logic                 alloc_valid,
    output logic [CTX_TAG_W-1:0] alloc_ctx_tag,

    // entries, read by the invalidation engine
    output logic            [CONTEXTS-1:0] table_valid,
    output sst_l2_ctx_key_t                table_key  [CONTEXTS]
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic            [ CONTEXTS-1:0] valid_q;
  sst_l2_ctx_key_t                 key_q      [CONTEXTS];

  // ---------------------------------------------------------------------------
  // Match
  // ---------------------------------------------------------------------------
  sst_l2_ctx_key_t                 lookup_key;
  logic            [ CONTEXTS-1:0] match;
  logic            [CTX_TAG_W-1:0] match_tag;

  assign lookup_key = sst_l2_key_of(lookup_ctx);

  always_comb begin
    match_tag = '0;
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      match[index] = valid_q[index] && (key_q[index] == lookup_key);
      if (match[index]) match_tag = match_tag | CTX_TAG_W'(index);
    end
  end

  // ---------------------------------------------------------------------------
  // Victim, free entries first
  // ---------------------------------------------------------------------------
  // An unpinned victim always exists, because at most 17 of the 32 tags are
  // pinned (16 MSHRs and the compare stage). A table reduced for layout must
  // keep more entries than its MSHRs plus one, as the core's layout does.
  logic [ CONTEXTS-1:0] victim_request;
  logic [ CONTEXTS-1:0] victim_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  // never low while entries are unpinned, asserted in the checker
  logic                 victim_grant_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CTX_TAG_W-1:0] victim_tag;

  assign victim_request = (~&valid_q) ? ~valid_q : ~pinned;

  sst_rr_arbiter #(
      .N(CONTEXTS)
  ) u_victim_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (victim_request),
      .advance    (alloc_valid),
      .grant      (victim_grant),
      .grant_valid(victim_grant_valid)
  );

  always_comb begin
    victim_tag = '0;
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      if (victim_grant[index]) victim_tag = victim_tag | CTX_TAG_W'(index);
    end
  end

  assign alloc_valid    = lookup_valid && !(|match);
  assign alloc_ctx_tag  = victim_tag;
  assign lookup_ctx_tag = (|match) ? match_tag : victim_tag;

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (alloc_valid) begin
      valid_q[victim_tag] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) key_q[victim_tag] <= lookup_key;
  end

  assign table_valid = valid_q;
  assign table_key   = key_q;

endmodule
