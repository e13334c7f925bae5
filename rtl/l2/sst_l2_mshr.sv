// =============================================================================
// sst_l2_mshr.sv : miss status holding registers of the L2 slice
// =============================================================================

module sst_l2_mshr
  import sst_pkg::*;
  import sst_l2_pkg::*;
#(
    parameter  int unsigned SLICE_ID     = 0,
    // context-table entries and MSHRs, reduced only for the slice core's own
    // layout
    parameter  int unsigned CONTEXTS     = VM_TABLE_SIZE,
    parameter  int unsigned MSHRS        = N_MSHR,
    localparam int unsigned CTX_TAG_W    = $clog2(CONTEXTS),
    localparam int unsigned MSHR_INDEX_W = (MSHRS > 1) ? $clog2(MSHRS) : 1
) (
    input logic clk,
    input logic rst_n,

    // lookup match, compare stage
    input  logic [    VPN_W-1:0] lookup_vpn,
    input  logic [   ASID_W-1:0] lookup_asid,
    input  logic [CTX_TAG_W-1:0] lookup_ctx_tag,
    input  logic                 lookup_g_pbmte,
    output logic                 lookup_match,
    output logic                 free_valid,

    // join or allocate
    input logic                            join_valid,
    input logic                            alloc_valid,
    input logic            [  L1_ID_W-1:0] waiter_l1,
    input logic            [MISS_ID_W-1:0] waiter_entry,
    input sst_attr_t                       alloc_attr,
    input sst_ctx_t                        alloc_ctx,
    input sst_l2_way_ref_t                 alloc_way_ref,

    // context tags in use
    output logic [CONTEXTS-1:0] pinned,

    // walk dispatch
    output logic          slice_pool_walk_valid,
    output sst_walk_req_t slice_pool_walk,
    input  logic          pool_slice_walk_ready,

    // walk result
    input logic          pool_slice_rsp_valid,
    input sst_walk_rsp_t pool_slice_rsp,

    // epoch checking: sends, the result check and the re-send hold
    output logic           [       MSHRS-1:0] walk_sent,
    output sst_cover_key_t [       MSHRS-1:0] holder_key,
    output logic                              check_valid,
    output logic           [MSHR_INDEX_W-1:0] check_mshr,
    output logic                              check_marked,
    output sst_cover_key_t                    check_key,
    input  logic                              check_drop,
    input  logic           [       MSHRS-1:0] holder_wait,

    // completion lane
    output logic          slice_xbar_cpl_valid,
    output sst_cpl_lane_t slice_xbar_cpl,

    // fill, one copy per bank and one for the duplicate tags
    output logic            [N_BANKS-1:0]                fill_valid,
    output logic                                         fill_cancel,
    output sst_l2_entry_t   [N_BANKS-1:0]                fill_entry,
    output logic            [N_BANKS-1:0][CTX_TAG_W-1:0] fill_ctx_tag,
    output sst_l2_way_ref_t [N_BANKS-1:0]                fill_way_ref,
    output sst_l2_dup_tag_t                              fill_dup_tag
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  sst_l2_mshr_state_e                 state_q   [MSHRS];
  logic               [   DEST_W-1:0] waiters_q [MSHRS];
  logic               [BACKOFF_W-1:0] backoff_q [MSHRS];
  logic               [    VPN_W-1:0] vpn_q     [MSHRS];
  logic               [   ASID_W-1:0] asid_q    [MSHRS];
  logic               [CTX_TAG_W-1:0] ctx_tag_q [MSHRS];
  sst_ctx_t                           ctx_q     [MSHRS];
  sst_attr_t                          attr_q    [MSHRS];
  sst_l2_way_ref_t                    way_ref_q [MSHRS];
  logic               [  L1_ID_W-1:0] first_l1_q[MSHRS];

  logic               [    MSHRS-1:0] busy;
  logic               [    MSHRS-1:0] pending;

  always_comb begin
    pinned = '0;
    for (int unsigned id = 0; id < MSHRS; id++) begin
      busy[id]    = (state_q[id] != MSHR_FREE);
      pending[id] = (state_q[id] == MSHR_PENDING);
      if (busy[id]) pinned[ctx_tag_q[id]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup match and free slot
  // ---------------------------------------------------------------------------
  logic [       MSHRS-1:0] match;
  logic [MSHR_INDEX_W-1:0] lookup_match_id;
  logic [       MSHRS-1:0] free_select;

  // The G-stage PBMTE is part of the key, because the walk reports the
  // implicit fault of a table page with nonzero G-stage PBMT under its own
  // enable only. The first-stage PBMTE is left out and checked per waiter.
  always_comb begin
    lookup_match_id = '0;
    for (int unsigned id = 0; id < MSHRS; id++) begin
      match[id] = busy[id] && (vpn_q[id] == lookup_vpn) && (ctx_tag_q[id] == lookup_ctx_tag)
          && (asid_q[id] == lookup_asid) && (attr_q[id].g_pbmte == lookup_g_pbmte);
      if (match[id]) lookup_match_id = lookup_match_id | MSHR_INDEX_W'(id);
    end
  end

  assign lookup_match = |match;
  assign free_select  = ~busy & (busy + 1'b1);
  assign free_valid   = ~&busy;

  // ---------------------------------------------------------------------------
  // Result stage
  // ---------------------------------------------------------------------------
  logic                             result_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the slice field is decoded by the top level
  sst_walk_rsp_t                    result_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             complete;
  logic                             rewalk;
  logic                             drop;

  // The walk's MSHR field keeps its package width, and a reduced build uses
  // only its low bits.
  logic          [MSHR_INDEX_W-1:0] response_id;
  logic          [MSHR_INDEX_W-1:0] result_id;

  assign response_id = pool_slice_rsp.mshr[MSHR_INDEX_W-1:0];
  assign result_id   = result_q.mshr[MSHR_INDEX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) result_valid_q <= 1'b0;
    else result_valid_q <= pool_slice_rsp_valid;
  end

  // Kept apart from the fill copies, which load the same bits on the same
  // enable. Merged, one bank's copy would also drive the result check.
  (* keep *)
  always_ff @(posedge clk) begin
    if (pool_slice_rsp_valid) result_q <= pool_slice_rsp;
  end

  // ---------------------------------------------------------------------------
  // Result coverage key
  // ---------------------------------------------------------------------------
  // The MSHR's own fields are read in the response cycle and held with the
  // result, so the check and the fill start from flops. They cannot change in
  // between, because an MSHR with a walk out is busy. A fault or rewalk
  // carries no usable leaf, so it is tested with the request key, the same
  // key that an overwritten descriptor is tested against.
  sst_ctx_t       response_ctx;
  sst_leaf_t      response_leaf;
  logic           response_usable;
  sst_cover_key_t response_request_key;
  sst_cover_key_t response_key;
  sst_cover_key_t result_key_q;

  assign response_ctx = ctx_q[response_id];
  assign response_leaf = pool_slice_rsp.result.leaf;
  assign response_usable = !pool_slice_rsp.rewalk && (pool_slice_rsp.result.fault == FAULT_NONE);
  assign response_request_key = holder_key[response_id];

  always_comb begin
    response_key = response_request_key;
    if (response_usable) begin
      response_key.is_global = response_leaf.s1_perm.g;
      response_key.s1_level  = response_leaf.s1_level;
      response_key.s1_napot  = response_leaf.s1_napot;
    end
  end

  // kept apart from the duplicate-tag fill copy
  (* keep *)
  always_ff @(posedge clk) begin
    if (pool_slice_rsp_valid) result_key_q <= response_key;
  end

  // A result the pool marked, or one that a watched invalidation covers, is
  // neither installed nor answered. The MSHR keeps its waiters and walks again.
  assign drop         = result_valid_q && (result_q.dropped || check_drop);
  assign complete     = result_valid_q && !result_q.rewalk && !drop;
  assign rewalk       = result_valid_q && result_q.rewalk && !drop;

  // ---------------------------------------------------------------------------
  // Result check
  // ---------------------------------------------------------------------------
  assign check_valid  = result_valid_q;
  assign check_mshr   = result_id;
  assign check_marked = result_q.dropped;
  assign check_key    = result_key_q;

  // ---------------------------------------------------------------------------
  // Walk dispatch
  // ---------------------------------------------------------------------------
  // The walk request is held in an output register to keep it stable until
  // the pool takes it, even when other MSHRs become pending.
  logic [       MSHRS-1:0] dispatch_grant;
  logic                    dispatch_grant_valid;
  logic [MSHR_INDEX_W-1:0] dispatch_id;
  logic [   MSHR_ID_W-1:0] dispatch_mshr;
  logic [MSHR_INDEX_W-1:0] walk_id;
  logic                    dispatch_load;

  sst_rr_arbiter #(
      .N(MSHRS)
  ) u_dispatch_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pending),
      .advance    (dispatch_load),
      .grant      (dispatch_grant),
      .grant_valid(dispatch_grant_valid)
  );

  always_comb begin
    dispatch_id = '0;
    for (int unsigned id = 0; id < MSHRS; id++) begin
      if (dispatch_grant[id]) dispatch_id = dispatch_id | MSHR_INDEX_W'(id);
    end
    dispatch_mshr                   = '0;
    dispatch_mshr[MSHR_INDEX_W-1:0] = dispatch_id;
  end

  assign dispatch_load = dispatch_grant_valid && (!slice_pool_walk_valid || pool_slice_walk_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_pool_walk_valid <= 1'b0;
    end else if (!slice_pool_walk_valid || pool_slice_walk_ready) begin
      slice_pool_walk_valid <= dispatch_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_load) begin
      slice_pool_walk.slice     <= SLICE_ID_W'(SLICE_ID);
      slice_pool_walk.mshr      <= dispatch_mshr;
      slice_pool_walk.requester <= first_l1_q[dispatch_id];
      slice_pool_walk.vpn       <= vpn_q[dispatch_id];
      slice_pool_walk.attr      <= attr_q[dispatch_id];
      slice_pool_walk.ctx       <= ctx_q[dispatch_id];
    end
  end

  assign walk_id = slice_pool_walk.mshr[MSHR_INDEX_W-1:0];

  for (genvar id = 0; id < MSHRS; id++) begin : g_holder_key
    assign holder_key[id] = sst_request_key(ctx_q[id], vpn_q[id]);
  end

  always_comb begin
    walk_sent = '0;
    if (slice_pool_walk_valid && pool_slice_walk_ready) walk_sent[walk_id] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  logic [DEST_W-1:0] waiter_bit;

  assign waiter_bit = DEST_W'(1'b1) << {waiter_l1, waiter_entry};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned id = 0; id < MSHRS; id++) begin
        state_q[id]   <= MSHR_FREE;
        waiters_q[id] <= '0;
        backoff_q[id] <= '0;
      end
    end else begin
      for (int unsigned id = 0; id < MSHRS; id++) begin
        if (state_q[id] == MSHR_BACKOFF) begin
          if (backoff_q[id] == '0) state_q[id] <= MSHR_PENDING;
          else backoff_q[id] <= backoff_q[id] - 1'b1;
        end
        if (state_q[id] == MSHR_DROPPED && !holder_wait[id]) state_q[id] <= MSHR_PENDING;
      end

      if (dispatch_load) state_q[dispatch_id] <= MSHR_WALKING;

      if (rewalk) begin
        state_q[result_id]   <= MSHR_BACKOFF;
        backoff_q[result_id] <= BACKOFF_W'(BACKOFF_CYCLES - 1);
      end

      if (drop) state_q[result_id] <= MSHR_DROPPED;

      // match and free_select are one-hot and enable their entries directly
      for (int unsigned id = 0; id < MSHRS; id++) begin
        if (join_valid && match[id]) waiters_q[id] <= waiters_q[id] | waiter_bit;
        if (alloc_valid && free_select[id]) begin
          state_q[id]   <= MSHR_PENDING;
          waiters_q[id] <= waiter_bit;
        end
      end

      // A join to the entry being completed is carried by this completion.
      if (complete) begin
        state_q[result_id]   <= MSHR_FREE;
        waiters_q[result_id] <= '0;
      end
    end
  end

  // The walk is made under the key's G-stage PBMTE.
  sst_attr_t entry_attr;

  always_comb begin
    entry_attr         = alloc_attr;
    entry_attr.g_pbmte = lookup_g_pbmte;
  end

  // The first free entry takes the compare-stage request in every cycle, so
  // the late miss decision enables only the state and waiter flops. A free
  // entry's fields are never read.
  always_ff @(posedge clk) begin
    for (int unsigned id = 0; id < MSHRS; id++) begin
      if (free_select[id]) begin
        vpn_q[id]      <= lookup_vpn;
        asid_q[id]     <= lookup_asid;
        ctx_tag_q[id]  <= lookup_ctx_tag;
        ctx_q[id]      <= alloc_ctx;
        attr_q[id]     <= entry_attr;
        way_ref_q[id]  <= alloc_way_ref;
        first_l1_q[id] <= waiter_l1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion lane
  // ---------------------------------------------------------------------------
  logic [DEST_W-1:0] complete_dest;

  assign complete_dest = waiters_q[result_id] | ((join_valid && match[result_id]) ? waiter_bit : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slice_xbar_cpl_valid <= 1'b0;
    else slice_xbar_cpl_valid <= complete;
  end

  // The lane is loaded on every result, so the late drop decision reaches
  // only the valid flop.
  always_ff @(posedge clk) begin
    if (result_valid_q) begin
      slice_xbar_cpl.dest       <= complete_dest;
      slice_xbar_cpl.rsp.retry  <= 1'b0;
      slice_xbar_cpl.rsp.result <= result_q.result;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill registers, one copy per bank
  // ---------------------------------------------------------------------------
  // Each array bank loads its own copy, so no fill flop drives two array
  // banks. The duplicate tags of every bank share one more copy, whose bits
  // reach up to 44 macro pins. Its paths have ample slack, so it is not split
  // per bank. The copies are kept, or synthesis merges them back into one set.
  logic                          response_cacheable;
  logic                          response_fill;
  logic            [N_BANKS-1:0] fill_bank;
  sst_l2_entry_t                 response_entry;
  sst_l2_dup_tag_t               response_dup_tag;

  // Faults and leaves without A in an active stage are not cached.
  assign response_cacheable = sst_ad_ok(ACCESS_LOAD, response_ctx, response_leaf);
  assign response_fill = pool_slice_rsp_valid && response_usable && !pool_slice_rsp.dropped
      && response_cacheable;

  always_comb begin
    for (int unsigned bank = 0; bank < N_BANKS; bank++) begin
      fill_bank[bank] = response_fill && (response_leaf.s1_level == sst_level_e'(bank));
    end
  end

  assign response_entry.vpn = vpn_q[response_id] & ~sst_l2_offset_mask(response_leaf.level);
  assign response_entry.asid = asid_q[response_id];
  assign response_entry.leaf = response_leaf;

  assign response_dup_tag.vpn = response_entry.vpn;
  assign response_dup_tag.asid = response_entry.asid;
  assign response_dup_tag.is_global = response_leaf.s1_perm.g;
  assign response_dup_tag.s1_level = response_leaf.s1_level;
  assign response_dup_tag.s1_napot = response_leaf.s1_napot;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_valid <= '0;
    else fill_valid <= fill_bank;
  end

  (* keep *)
  always_ff @(posedge clk) begin
    if (pool_slice_rsp_valid) begin
      for (int unsigned bank = 0; bank < N_BANKS; bank++) begin
        fill_entry[bank]   <= response_entry;
        fill_ctx_tag[bank] <= ctx_tag_q[response_id];
        fill_way_ref[bank] <= way_ref_q[response_id];
      end
      fill_dup_tag <= response_dup_tag;
    end
  end

  // The write does not wait for the coverage check, which ends late in the
  // cycle. A fill that the check drops is cancelled instead, and the array
  // leaves its way invalid.
  assign fill_cancel = check_drop;

endmodule
