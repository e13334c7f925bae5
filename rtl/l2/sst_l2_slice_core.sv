// =============================================================================
// sst_l2_slice_core.sv : L2 slice logic outside the array banks
// =============================================================================

module sst_l2_slice_core
  import sst_pkg::*;
  import sst_l2_pkg::*;
#(
    parameter  int unsigned SLICE_ID     = 0,
    // context-table entries, MSHRs and fence issuers, reduced only for the
    // core's own layout
    parameter  int unsigned CONTEXTS     = VM_TABLE_SIZE,
    parameter  int unsigned MSHRS        = N_MSHR,
    parameter  int unsigned ISSUERS      = MAX_CORES,
    localparam int unsigned CTX_TAG_W    = $clog2(CONTEXTS),
    localparam int unsigned MSHR_INDEX_W = (MSHRS > 1) ? $clog2(MSHRS) : 1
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
    input  sst_walk_rsp_t pool_slice_rsp,

    // shootdown ring node
    input  logic                           ring_slice_msg_valid,
    input  sst_inval_msg_t                 ring_slice_msg,
    input  logic           [MAX_CORES-1:0] ring_retire,
    output logic           [MAX_CORES-1:0] slice_ring_done,

    // array banks: read and compare
    output logic                                        slice_bank_read_valid,
    output logic          [    VPN_W-1:0]               slice_bank_read_vpn,
    output logic          [    VPN_W-1:0]               slice_bank_compare_vpn,
    output logic          [   ASID_W-1:0]               slice_bank_compare_asid,
    output logic          [CTX_TAG_W-1:0]               slice_bank_compare_ctx_tag,
    output sst_ctx_t                                    slice_bank_compare_ctx,
    output logic                                        slice_bank_compare_g_pbmte,
    output logic          [          1:0][N_RANGES-1:0] slice_bank_compare_cover,
    input  logic          [  N_BANKS-1:0]               bank_slice_hit,
    input  logic          [  N_BANKS-1:0]               bank_slice_hit_covered,
    input  logic          [  N_BANKS-1:0]               bank_slice_hit_dirty,
    input  logic          [  N_BANKS-1:0][WAY_ID_W-1:0] bank_slice_hit_way,
    input  sst_l2_entry_t [  N_BANKS-1:0]               bank_slice_hit_entry,

    // array banks: fill
    output logic          [N_BANKS-1:0]                slice_bank_fill_valid,
    output logic                                       slice_bank_fill_cancel,
    output sst_l2_entry_t [N_BANKS-1:0]                slice_bank_fill_entry,
    output logic          [N_BANKS-1:0][CTX_TAG_W-1:0] slice_bank_fill_ctx_tag,
    output logic          [N_BANKS-1:0]                slice_bank_fill_way_forced,
    output logic          [N_BANKS-1:0][ WAY_ID_W-1:0] slice_bank_fill_way,
    input  logic          [N_BANKS-1:0][ WAY_ID_W-1:0] bank_slice_fill_way_used,

    // array banks: context clear
    output logic                 slice_bank_clear_valid,
    output logic [CTX_TAG_W-1:0] slice_bank_clear_ctx_tag,

    // array banks: invalidation scan, clear and flash
    output logic [ N_BANKS-1:0][  DUP_ROW_W-1:0]                slice_bank_scan_row,
    input  logic [ N_BANKS-1:0][ROW_ENTRIES-1:0]                bank_slice_scan_valid,
    input  logic [ N_BANKS-1:0][ROW_ENTRIES-1:0][CTX_TAG_W-1:0] bank_slice_scan_ctx_tag,
    output logic                                                slice_bank_inval_clear_valid,
    output logic [ N_BANKS-1:0][  DUP_ROW_W-1:0]                slice_bank_inval_clear_row,
    output logic [ N_BANKS-1:0][ROW_ENTRIES-1:0]                slice_bank_inval_clear_hits,
    output logic                                                slice_bank_flash_valid,
    output logic [CONTEXTS-1:0]                                 slice_bank_flash_scope,

    // array banks: NAPOT piece clear
    output logic                     slice_bank_inval_clear_napot_valid,
    output logic [NAPOT_GROUP_W-1:0] slice_bank_inval_clear_napot_group,
    output logic [     CONTEXTS-1:0] slice_bank_inval_clear_napot_scope
);

  // ---------------------------------------------------------------------------
  // Invalidation descriptors and MSHR epochs
  // ---------------------------------------------------------------------------
  logic           [     ISSUERS-1:0] desc_active;
  sst_fence_t     [     ISSUERS-1:0] desc_fence;
  logic           [       MSHRS-1:0] walk_sent;
  sst_cover_key_t [       MSHRS-1:0] holder_key;
  logic                              check_valid;
  logic           [MSHR_INDEX_W-1:0] check_mshr;
  logic                              check_marked;
  sst_cover_key_t                    check_key;
  logic           [     ISSUERS-1:0] check_cover;
  logic                              check_cover_arriving;
  logic                              check_drop;
  logic           [       MSHRS-1:0] holder_wait;

  // A result the pool marked counts as covered by every watched descriptor,
  // so the MSHR waits for their retire before it walks again.
  always_comb begin
    for (int unsigned issuer = 0; issuer < ISSUERS; issuer++) begin
      check_cover[issuer] = check_marked || sst_fence_covers(desc_fence[issuer], check_key);
    end
  end

  assign check_cover_arriving = check_marked || sst_fence_covers(ring_slice_msg.fence, check_key);

  // The epoch table keeps one entry per core. Messages of issuers the core
  // does not serve never reach it, so synthesis removes their entries.
  logic                       issuer_served;
  logic       [MAX_CORES-1:0] epoch_cover;
  logic       [MAX_CORES-1:0] epoch_active;
  sst_fence_t [MAX_CORES-1:0] epoch_fence;

  assign issuer_served = 32'(ring_slice_msg.issuer) < ISSUERS;
  assign desc_active   = epoch_active[ISSUERS-1:0];
  assign desc_fence    = epoch_fence[ISSUERS-1:0];

  always_comb begin
    epoch_cover              = '0;
    epoch_cover[ISSUERS-1:0] = check_cover;
  end

  logic       [MAX_CORES-1:0] desc_arrive;
  logic       [MAX_CORES-1:0] desc_overwrite;
  sst_fence_t                 desc_evict_fence;

  sst_fence_table u_fence_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .arrive_valid    (ring_slice_msg_valid && issuer_served),
      .arrive_msg      (ring_slice_msg),
      .retire          (ring_retire),
      .desc_active     (epoch_active),
      .desc_fence      (epoch_fence),
      .desc_arrive     (desc_arrive),
      .desc_overwrite  (desc_overwrite),
      .desc_evict_fence(desc_evict_fence)
  );

  sst_walk_watch #(
      .N_HOLDERS(MSHRS)
  ) u_walk_watch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .desc_active         (epoch_active),
      .desc_arrive         (desc_arrive),
      .desc_overwrite      (desc_overwrite),
      .desc_evict_fence    (desc_evict_fence),
      .retire              (ring_retire),
      .holder_send         (walk_sent),
      .holder_key          (holder_key),
      .check_valid         (check_valid),
      .check_holder        (check_mshr),
      .check_cover         (epoch_cover),
      .check_cover_arriving(check_cover_arriving),
      .check_drop          (check_drop),
      .holder_wait         (holder_wait)
  );

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  logic        read_valid_q;
  sst_l2_req_t read_req_q;

  // kept apart from the banks' read-enable copies, which share its input
  (* keep *)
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
  logic                        compare_valid_q;
  sst_l2_req_t                 compare_req_q;
  logic        [CTX_TAG_W-1:0] compare_ctx_tag_q;
  logic        [CTX_TAG_W-1:0] read_ctx_tag;
  logic        [ CONTEXTS-1:0] mshr_pinned;
  logic        [ CONTEXTS-1:0] ctx_pinned;

  // The compare-stage tag is pinned along with every tag a live MSHR holds,
  // because that request may still allocate an MSHR under it.
  assign ctx_pinned = mshr_pinned | (compare_valid_q ? (CONTEXTS'(1'b1) << compare_ctx_tag_q) : '0);

  logic            [CONTEXTS-1:0] ctx_valid;
  sst_l2_ctx_key_t                ctx_key   [CONTEXTS];

  sst_l2_ctx_table #(
      .CONTEXTS(CONTEXTS)
  ) u_ctx_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_valid  (read_valid_q),
      .lookup_ctx    (read_req_q.ctx),
      .lookup_ctx_tag(read_ctx_tag),
      .pinned        (ctx_pinned),
      .alloc_valid   (slice_bank_clear_valid),
      .alloc_ctx_tag (slice_bank_clear_ctx_tag),
      .table_valid   (ctx_valid),
      .table_key     (ctx_key)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) compare_valid_q <= 1'b0;
    else compare_valid_q <= read_valid_q;
  end

  // ---------------------------------------------------------------------------
  // Read stage: coverage by active invalidations
  // ---------------------------------------------------------------------------
  // A hit entry matches the request above its combined page size, so its
  // coverage depends only on its first-stage range and global bit. Both are
  // unknown until the compare, so every pair is tested here and the compare
  // selects one. A message arriving now is taken from the ring directly.
  logic [ISSUERS-1:0][1:0][N_RANGES-1:0] read_cover;
  logic [ISSUERS-1:0][1:0][N_RANGES-1:0] compare_cover_q;

  always_comb begin
    sst_fence_t     fence;
    sst_cover_key_t key;
    for (int unsigned issuer = 0; issuer < ISSUERS; issuer++) begin
      fence = desc_fence[issuer];
      if (ring_slice_msg_valid && ring_slice_msg.issuer == CORE_ID_W'(issuer)) begin
        fence = ring_slice_msg.fence;
      end
      for (int unsigned is_global = 0; is_global < 2; is_global++) begin
        key.virt      = read_req_q.ctx.virt;
        key.vmid      = read_req_q.ctx.vmid;
        key.asid      = read_req_q.ctx.asid;
        key.is_global = is_global[0];
        key.vpn       = read_req_q.vpn;
        for (int unsigned level = 0; level < N_BANKS; level++) begin
          key.s1_level                         = sst_level_e'(level);
          key.s1_napot                         = 1'b0;
          read_cover[issuer][is_global][level] = sst_fence_covers(fence, key);
        end
        key.s1_level                               = LEVEL_4K;
        key.s1_napot                               = 1'b1;
        read_cover[issuer][is_global][RANGE_NAPOT] = sst_fence_covers(fence, key);
      end
    end
  end

  // G-stage PBMTE of the request, for the flag test and the MSHR key
  logic compare_g_pbmte_q;

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      compare_req_q     <= read_req_q;
      compare_ctx_tag_q <= read_ctx_tag;
      compare_cover_q   <= read_cover;
      compare_g_pbmte_q <= sst_g_pbmte(read_req_q.attr, read_req_q.ctx);
    end
  end

  // ---------------------------------------------------------------------------
  // Array banks
  // ---------------------------------------------------------------------------
  logic            [N_BANKS-1:0] fill_valid;
  sst_l2_way_ref_t [N_BANKS-1:0] fill_way_ref;
  sst_l2_dup_tag_t               fill_dup_tag;
  logic                          fill_write;

  assign slice_bank_read_valid      = read_valid_q;
  assign slice_bank_read_vpn        = read_req_q.vpn;
  assign slice_bank_compare_vpn     = compare_req_q.vpn;
  assign slice_bank_compare_asid    = compare_req_q.ctx.asid;
  assign slice_bank_compare_ctx_tag = compare_ctx_tag_q;
  assign slice_bank_compare_ctx     = compare_req_q.ctx;
  assign slice_bank_compare_g_pbmte = compare_g_pbmte_q;

  // The fill gate takes the enable a cycle late, which keeps the register
  // block's flop off the bank's fill path. A CTRL write holds the enable for
  // at least the two cycles of an APB transfer, so a fill written in the
  // first disabled cycle is cleared by the banks' own enable in the second.
  logic fill_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_enable_q <= 1'b0;
    else fill_enable_q <= cfg.l2_enable;
  end

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_fill
    assign slice_bank_fill_valid[bank] = fill_valid[bank] && fill_enable_q;
    assign slice_bank_fill_way_forced[bank] = fill_way_ref[bank].valid
        && (fill_way_ref[bank].bank == BANK_ID_W'(unsigned'(bank)));
    assign slice_bank_fill_way[bank] = fill_way_ref[bank].way;
  end

  assign fill_write = |slice_bank_fill_valid;

  // ---------------------------------------------------------------------------
  // Invalidation engine
  // ---------------------------------------------------------------------------
  sst_inval_engine #(
      .CONTEXTS(CONTEXTS),
      .ISSUERS (ISSUERS)
  ) u_inval_engine (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ring_slice_msg_valid   (ring_slice_msg_valid),
      .ring_slice_msg         (ring_slice_msg),
      .slice_ring_done        (slice_ring_done),
      .desc_fence             (desc_fence),
      .ctx_valid              (ctx_valid),
      .ctx_key                (ctx_key),
      .fill_bank              (slice_bank_fill_valid),
      .fill_cancel            (slice_bank_fill_cancel),
      .fill_dup_tag           (fill_dup_tag),
      .fill_way               (bank_slice_fill_way_used),
      .scan_row               (slice_bank_scan_row),
      .scan_valid             (bank_slice_scan_valid),
      .scan_ctx_tag           (bank_slice_scan_ctx_tag),
      .inval_clear_valid      (slice_bank_inval_clear_valid),
      .inval_clear_row        (slice_bank_inval_clear_row),
      .inval_clear_hits       (slice_bank_inval_clear_hits),
      .flash_valid            (slice_bank_flash_valid),
      .flash_scope            (slice_bank_flash_scope),
      .inval_clear_napot_valid(slice_bank_inval_clear_napot_valid),
      .inval_clear_napot_group(slice_bank_inval_clear_napot_group),
      .inval_clear_napot_scope(slice_bank_inval_clear_napot_scope)
  );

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
  logic                          hit_covered;
  logic                          hit_given;
  logic                          miss;

  assign bank_candidates = (|(bank_slice_hit & bank_slice_hit_dirty))
      ? (bank_slice_hit & bank_slice_hit_dirty) : bank_slice_hit;
  assign bank_select = bank_candidates & ~(bank_candidates - 1'b1);

  always_comb begin
    hit_entry   = '0;
    hit_bank    = '0;
    hit_way     = '0;
    hit_covered = 1'b0;
    for (int unsigned bank = 0; bank < N_BANKS; bank++) begin
      if (bank_select[bank]) begin
        hit_entry   = hit_entry | bank_slice_hit_entry[bank];
        hit_bank    = hit_bank | BANK_ID_W'(bank);
        hit_way     = hit_way | bank_slice_hit_way[bank];
        hit_covered = hit_covered | bank_slice_hit_covered[bank];
      end
    end
  end

  // A hit that an active invalidation covers is answered as a miss, because
  // the engine may not have reached its entry yet. The covered pairs are
  // merged over the issuers ahead of the compare, and every way looks up its
  // own pair, so the selected entry is not on the path.
  always_comb begin
    slice_bank_compare_cover = '0;
    for (int unsigned issuer = 0; issuer < ISSUERS; issuer++) begin
      if (desc_active[issuer]) begin
        slice_bank_compare_cover = slice_bank_compare_cover | compare_cover_q[issuer];
      end
    end
  end

  assign hit_any   = cfg.l2_enable && (|bank_slice_hit);
  assign hit_dirty = |(bank_slice_hit & bank_slice_hit_dirty);
  assign is_store  = (compare_req_q.attr.access == ACCESS_STORE);
  assign hit_use   = hit_any && (hit_dirty || !is_store);
  assign hit_given = hit_use && !hit_covered;
  assign miss      = compare_valid_q && !hit_given;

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
      .SLICE_ID(SLICE_ID),
      .CONTEXTS(CONTEXTS),
      .MSHRS   (MSHRS)
  ) u_mshr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lookup_vpn           (compare_req_q.vpn),
      .lookup_asid          (compare_req_q.ctx.asid),
      .lookup_ctx_tag       (compare_ctx_tag_q),
      .lookup_g_pbmte       (compare_g_pbmte_q),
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
      .walk_sent            (walk_sent),
      .holder_key           (holder_key),
      .check_valid          (check_valid),
      .check_mshr           (check_mshr),
      .check_marked         (check_marked),
      .check_key            (check_key),
      .check_drop           (check_drop),
      .holder_wait          (holder_wait),
      .slice_xbar_cpl_valid (slice_xbar_cpl_valid),
      .slice_xbar_cpl       (slice_xbar_cpl),
      .fill_valid           (fill_valid),
      .fill_cancel          (slice_bank_fill_cancel),
      .fill_entry           (slice_bank_fill_entry),
      .fill_ctx_tag         (slice_bank_fill_ctx_tag),
      .fill_way_ref         (fill_way_ref),
      .fill_dup_tag         (fill_dup_tag)
  );

  // ---------------------------------------------------------------------------
  // Lookup lane
  // ---------------------------------------------------------------------------
  // A hit on the 4 KiB piece of a 64 KiB translation answers its own page
  // only. A 64 KiB answer built from it could outlive the fence of a
  // neighbouring page, whose PTE it was never checked against.
  sst_leaf_t hit_leaf;

  always_comb begin
    hit_leaf = hit_entry.leaf;
    hit_leaf.napot = 1'b0;
    hit_leaf.ppn =
        sst_page_in_leaf(hit_entry.leaf.ppn, PPN_W'(compare_req_q.vpn), hit_entry.leaf.level, 1'b0);
    hit_leaf.gppn = sst_page_in_leaf(hit_entry.leaf.gppn, PPN_W'(compare_req_q.vpn),
                                     hit_entry.leaf.level, 1'b0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slice_xbar_lookup_valid <= 1'b0;
    else slice_xbar_lookup_valid <= compare_valid_q && (hit_given || retry);
  end

  always_ff @(posedge clk) begin
    if (compare_valid_q) begin
      slice_xbar_lookup.l1                          <= compare_req_q.l1;
      slice_xbar_lookup.entry                       <= compare_req_q.entry;
      slice_xbar_lookup.rsp.retry                   <= retry;
      slice_xbar_lookup.rsp.result.fault            <= FAULT_NONE;
      slice_xbar_lookup.rsp.result.fault_gpa        <= '0;
      slice_xbar_lookup.rsp.result.fault_implicit   <= 1'b0;
      slice_xbar_lookup.rsp.result.ad_write_checked <= 1'b0;
      slice_xbar_lookup.rsp.result.leaf             <= retry ? '0 : hit_leaf;
    end
  end

endmodule
