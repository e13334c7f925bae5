// =============================================================================
// sst_l2_slice.sv : L2 TLB slice
// =============================================================================

module sst_l2_slice
  import sst_pkg::*;
  import sst_l2_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic     clk,
    input logic     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only l2_enable is used here
    input sst_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // request from the crossbar
    input logic        xbar_slice_req_valid,
    input sst_l2_req_t xbar_slice_req,

    // lookup and completion lanes
    output logic             slice_xbar_lookup_valid,
    output sst_lookup_lane_t slice_xbar_lookup,
    output logic             slice_xbar_cpl_valid,
    output sst_cpl_lane_t    slice_xbar_cpl,

    // walker pool
    output logic          slice_pool_walk_valid,
    output sst_walk_req_t slice_pool_walk,
    input  logic          pool_slice_walk_ready,
    input  logic          pool_slice_rsp_valid,
    input  sst_walk_rsp_t pool_slice_rsp
);

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  logic        read_valid_q;
  sst_l2_req_t read_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_valid_q <= 1'b0;
    else read_valid_q <= xbar_slice_req_valid;
  end

  always_ff @(posedge clk) begin
    if (xbar_slice_req_valid) read_req_q <= xbar_slice_req;
  end

  // ---------------------------------------------------------------------------
  // Read stage: context match
  // ---------------------------------------------------------------------------
  logic                            compare_valid_q;
  sst_l2_req_t                     compare_req_q;
  logic        [     VM_TAG_W-1:0] compare_ctx_tag_q;
  logic        [     VM_TAG_W-1:0] read_ctx_tag;
  logic                            ctx_alloc;
  logic        [VM_TABLE_SIZE-1:0] mshr_pinned;
  logic        [VM_TABLE_SIZE-1:0] ctx_pinned;

  // The compare-stage tag is pinned along with every tag a live MSHR holds,
  // because that request may still allocate an MSHR under it.
  assign ctx_pinned = mshr_pinned
      | (compare_valid_q ? (VM_TABLE_SIZE'(1'b1) << compare_ctx_tag_q) : '0);

  sst_l2_ctx_table u_ctx_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_valid  (read_valid_q),
      .lookup_ctx    (read_req_q.ctx),
      .lookup_ctx_tag(read_ctx_tag),
      .pinned        (ctx_pinned),
      .alloc_valid   (ctx_alloc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) compare_valid_q <= 1'b0;
    else compare_valid_q <= read_valid_q;
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      compare_req_q     <= read_req_q;
      compare_ctx_tag_q <= read_ctx_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------
  localparam int unsigned BANK_SETS[N_BANKS] = '{L2_4K_SETS, L2_2M_SETS, L2_1G_SETS, L2_512G_SETS};
  localparam int unsigned BANK_WAYS[N_BANKS] = '{L2_4K_WAYS, L2_SP_WAYS, L2_SP_WAYS, L2_SP_WAYS};
  localparam int unsigned BANK_LSB[N_BANKS] = '{0, 9, 18, 30};

  logic            [ N_BANKS-1:0] bank_hit;
  logic            [ N_BANKS-1:0] bank_hit_dirty;
  logic            [WAY_ID_W-1:0] bank_hit_way   [N_BANKS];
  sst_l2_entry_t                  bank_hit_entry [N_BANKS];
  logic            [ N_BANKS-1:0] bank_fill;

  logic                           fill_valid;
  sst_l2_entry_t                  fill_entry;
  logic            [VM_TAG_W-1:0] fill_ctx_tag;
  sst_l2_way_ref_t                fill_way_ref;
  logic                           fill_write;

  assign fill_write = fill_valid && cfg.l2_enable;

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_bank
    assign bank_fill[bank] = fill_write && (fill_entry.leaf.s1_level == sst_level_e'(unsigned'(bank)));

    sst_l2_array #(
        .SETS     (BANK_SETS[bank]),
        .WAYS     (BANK_WAYS[bank]),
        .INDEX_LSB(BANK_LSB[bank])
    ) u_array (
        .clk            (clk),
        .rst_n          (rst_n),
        .enable         (cfg.l2_enable),
        .read_valid     (read_valid_q),
        .read_vpn       (read_req_q.vpn),
        .compare_vpn    (compare_req_q.vpn),
        .compare_asid   (compare_req_q.ctx.asid),
        .compare_ctx_tag(compare_ctx_tag_q),
        .compare_ctx    (compare_req_q.ctx),
        .hit            (bank_hit[bank]),
        .hit_dirty      (bank_hit_dirty[bank]),
        .hit_way        (bank_hit_way[bank]),
        .hit_entry      (bank_hit_entry[bank]),
        .fill_valid     (bank_fill[bank]),
        .fill_entry     (fill_entry),
        .fill_ctx_tag   (fill_ctx_tag),
        .fill_way_forced(fill_way_ref.valid && (fill_way_ref.bank == BANK_ID_W'(unsigned'(bank)))),
        .fill_way       (fill_way_ref.way),
        .clear_valid    (ctx_alloc),
        .clear_ctx_tag  (read_ctx_tag)
    );
  end

  // ---------------------------------------------------------------------------
  // Compare stage: bank select, D set preferred
  // ---------------------------------------------------------------------------
  logic          [  N_BANKS-1:0] bank_candidates;
  logic          [  N_BANKS-1:0] bank_select;
  sst_l2_entry_t                 hit_entry;
  logic          [BANK_ID_W-1:0] hit_bank;
  logic          [ WAY_ID_W-1:0] hit_way;
  logic                          hit_any;
  logic                          hit_dirty;
  logic                          is_store;
  logic                          hit_use;
  logic                          miss;

  assign bank_candidates = (|(bank_hit & bank_hit_dirty)) ? (bank_hit & bank_hit_dirty) : bank_hit;
  assign bank_select     = bank_candidates & ~(bank_candidates - 1'b1);

  always_comb begin
    hit_entry = '0;
    hit_bank  = '0;
    hit_way   = '0;
    for (int unsigned bank = 0; bank < N_BANKS; bank++) begin
      if (bank_select[bank]) begin
        hit_entry = hit_entry | bank_hit_entry[bank];
        hit_bank  = hit_bank | BANK_ID_W'(bank);
        hit_way   = hit_way | bank_hit_way[bank];
      end
    end
  end

  assign hit_any   = cfg.l2_enable && (|bank_hit);
  assign hit_dirty = |(bank_hit & bank_hit_dirty);
  assign is_store  = (compare_req_q.attr.access == ACCESS_STORE);
  assign hit_use   = hit_any && (hit_dirty || !is_store);
  assign miss      = compare_valid_q && !hit_use;

  // ---------------------------------------------------------------------------
  // MSHRs
  // ---------------------------------------------------------------------------
  logic            mshr_match;
  logic            mshr_free;
  logic            mshr_join;
  logic            mshr_alloc;
  logic            retry;
  sst_l2_way_ref_t alloc_way_ref;

  assign mshr_join           = miss && mshr_match;
  assign mshr_alloc          = miss && !mshr_match && mshr_free;
  assign retry               = miss && !mshr_match && !mshr_free;

  // a store that found only D-clear entries overwrites the chosen one
  assign alloc_way_ref.valid = hit_any && is_store && !hit_dirty;
  assign alloc_way_ref.bank  = hit_bank;
  assign alloc_way_ref.way   = hit_way;

  sst_l2_mshr #(
      .SLICE_ID(SLICE_ID)
  ) u_mshr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lookup_vpn           (compare_req_q.vpn),
      .lookup_asid          (compare_req_q.ctx.asid),
      .lookup_ctx_tag       (compare_ctx_tag_q),
      .lookup_match         (mshr_match),
      .free_valid           (mshr_free),
      .join_valid           (mshr_join),
      .alloc_valid          (mshr_alloc),
      .waiter_l1            (compare_req_q.l1),
      .waiter_entry         (compare_req_q.entry),
      .alloc_attr           (compare_req_q.attr),
      .alloc_ctx            (compare_req_q.ctx),
      .alloc_way_ref        (alloc_way_ref),
      .pinned               (mshr_pinned),
      .slice_pool_walk_valid(slice_pool_walk_valid),
      .slice_pool_walk      (slice_pool_walk),
      .pool_slice_walk_ready(pool_slice_walk_ready),
      .pool_slice_rsp_valid (pool_slice_rsp_valid),
      .pool_slice_rsp       (pool_slice_rsp),
      .slice_xbar_cpl_valid (slice_xbar_cpl_valid),
      .slice_xbar_cpl       (slice_xbar_cpl),
      .fill_valid           (fill_valid),
      .fill_entry           (fill_entry),
      .fill_ctx_tag         (fill_ctx_tag),
      .fill_way_ref         (fill_way_ref)
  );

  // ---------------------------------------------------------------------------
  // Lookup lane
  // ---------------------------------------------------------------------------
  sst_leaf_t hit_leaf;

  always_comb begin
    hit_leaf      = hit_entry.leaf;
    hit_leaf.ppn  = sst_page_in_leaf(hit_entry.leaf.ppn, PPN_W'(compare_req_q.vpn), hit_entry.leaf.level);
    hit_leaf.gppn = sst_page_in_leaf(hit_entry.leaf.gppn, PPN_W'(compare_req_q.vpn), hit_entry.leaf.level);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slice_xbar_lookup_valid <= 1'b0;
    else slice_xbar_lookup_valid <= compare_valid_q && (hit_use || retry);
  end

  always_ff @(posedge clk) begin
    if (compare_valid_q) begin
      slice_xbar_lookup.l1                        <= compare_req_q.l1;
      slice_xbar_lookup.entry                     <= compare_req_q.entry;
      slice_xbar_lookup.rsp.retry                 <= retry;
      slice_xbar_lookup.rsp.result.fault          <= FAULT_NONE;
      slice_xbar_lookup.rsp.result.fault_gpa      <= '0;
      slice_xbar_lookup.rsp.result.fault_implicit <= 1'b0;
      slice_xbar_lookup.rsp.result.leaf           <= retry ? '0 : hit_leaf;
    end
  end

endmodule
