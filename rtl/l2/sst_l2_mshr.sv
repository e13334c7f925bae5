// =============================================================================
// sst_l2_mshr.sv : miss status holding registers of the L2 slice
// =============================================================================

module sst_l2_mshr
  import sst_pkg::*;
  import sst_l2_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // lookup match, compare stage
    input  logic [   VPN_W-1:0] lookup_vpn,
    input  logic [  ASID_W-1:0] lookup_asid,
    input  logic [VM_TAG_W-1:0] lookup_ctx_tag,
    output logic                lookup_match,
    output logic                free_valid,

    // join or allocate
    input logic                            join_valid,
    input logic                            alloc_valid,
    input logic            [  L1_ID_W-1:0] waiter_l1,
    input logic            [MISS_ID_W-1:0] waiter_entry,
    input sst_attr_t                       alloc_attr,
    input sst_ctx_t                        alloc_ctx,
    input sst_l2_way_ref_t                 alloc_way_ref,

    // context tags in use
    output logic [VM_TABLE_SIZE-1:0] pinned,

    // walk dispatch
    output logic          slice_pool_walk_valid,
    output sst_walk_req_t slice_pool_walk,
    input  logic          pool_slice_walk_ready,

    // walk result
    input logic          pool_slice_rsp_valid,
    input sst_walk_rsp_t pool_slice_rsp,

    // epoch checking: sends, the result check and the re-send hold
    output logic           [   N_MSHR-1:0] walk_sent,
    output logic                           check_valid,
    output logic           [MSHR_ID_W-1:0] check_mshr,
    output logic                           check_marked,
    output sst_cover_key_t                 check_key,
    input  logic                           check_drop,
    input  logic           [   N_MSHR-1:0] holder_wait,

    // completion lane
    output logic          slice_xbar_cpl_valid,
    output sst_cpl_lane_t slice_xbar_cpl,

    // fill
    output logic                           fill_valid,
    output sst_l2_entry_t                  fill_entry,
    output logic            [VM_TAG_W-1:0] fill_ctx_tag,
    output sst_l2_way_ref_t                fill_way_ref
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  sst_l2_mshr_state_e                 state_q   [N_MSHR];
  logic               [   DEST_W-1:0] waiters_q [N_MSHR];
  logic               [BACKOFF_W-1:0] backoff_q [N_MSHR];
  logic               [    VPN_W-1:0] vpn_q     [N_MSHR];
  logic               [   ASID_W-1:0] asid_q    [N_MSHR];
  logic               [ VM_TAG_W-1:0] ctx_tag_q [N_MSHR];
  sst_ctx_t                           ctx_q     [N_MSHR];
  sst_attr_t                          attr_q    [N_MSHR];
  sst_l2_way_ref_t                    way_ref_q [N_MSHR];
  logic               [  L1_ID_W-1:0] first_l1_q[N_MSHR];

  logic               [   N_MSHR-1:0] busy;
  logic               [   N_MSHR-1:0] pending;

  always_comb begin
    pinned = '0;
    for (int unsigned id = 0; id < N_MSHR; id++) begin
      busy[id]    = (state_q[id] != MSHR_FREE);
      pending[id] = (state_q[id] == MSHR_PENDING);
      if (busy[id]) pinned[ctx_tag_q[id]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup match and free slot
  // ---------------------------------------------------------------------------
  logic [N_MSHR-1:0]    match;
  logic [MSHR_ID_W-1:0] lookup_match_id;
  logic [N_MSHR-1:0]    free_select;
  logic [MSHR_ID_W-1:0] free_id;

  always_comb begin
    lookup_match_id = '0;
    for (int unsigned id = 0; id < N_MSHR; id++) begin
      match[id] = busy[id] && (vpn_q[id] == lookup_vpn) && (ctx_tag_q[id] == lookup_ctx_tag)
          && (asid_q[id] == lookup_asid);
      if (match[id]) lookup_match_id = lookup_match_id | MSHR_ID_W'(id);
    end
  end

  assign lookup_match = |match;
  assign free_select  = ~busy & (busy + 1'b1);
  assign free_valid   = ~&busy;

  always_comb begin
    free_id = '0;
    for (int unsigned id = 0; id < N_MSHR; id++) begin
      if (free_select[id]) free_id = free_id | MSHR_ID_W'(id);
    end
  end

  // ---------------------------------------------------------------------------
  // Result stage
  // ---------------------------------------------------------------------------
  logic          result_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the slice field is decoded by the top level
  sst_walk_rsp_t result_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          complete;
  logic          rewalk;
  logic          drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) result_valid_q <= 1'b0;
    else result_valid_q <= pool_slice_rsp_valid;
  end

  always_ff @(posedge clk) begin
    if (pool_slice_rsp_valid) result_q <= pool_slice_rsp;
  end

  // A result the pool marked, or one that a watched invalidation covers, is
  // neither filled nor answered. The MSHR keeps its waiters and walks again.
  assign drop     = result_valid_q && (result_q.dropped || check_drop);
  assign complete = result_valid_q && !result_q.rewalk && !drop;
  assign rewalk   = result_valid_q && result_q.rewalk && !drop;

  // ---------------------------------------------------------------------------
  // Result coverage key
  // ---------------------------------------------------------------------------
  // A fault or rewalk carries no usable leaf, so it is tested as a non-global
  // 512 GiB translation, the widest key its context can have.
  logic leaf_usable;

  assign leaf_usable         = !result_q.rewalk && (result_q.result.fault == FAULT_NONE);
  assign check_valid         = result_valid_q;
  assign check_mshr          = result_q.mshr;
  assign check_marked        = result_q.dropped;
  assign check_key.virt      = ctx_q[result_q.mshr].virt;
  assign check_key.vmid      = ctx_q[result_q.mshr].vmid;
  assign check_key.asid      = ctx_q[result_q.mshr].asid;
  assign check_key.vpn       = vpn_q[result_q.mshr];
  assign check_key.is_global = leaf_usable && result_q.result.leaf.s1_perm.g;
  assign check_key.s1_level  = leaf_usable ? result_q.result.leaf.s1_level : LEVEL_512G;

  // ---------------------------------------------------------------------------
  // Walk dispatch
  // ---------------------------------------------------------------------------
  // The walk request is held in an output register to keep it stable until
  // the pool takes it, even when other MSHRs become pending.
  logic [   N_MSHR-1:0] dispatch_grant;
  logic                 dispatch_grant_valid;
  logic [MSHR_ID_W-1:0] dispatch_id;
  logic                 dispatch_load;

  sst_rr_arbiter #(
      .N(N_MSHR)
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
    for (int unsigned id = 0; id < N_MSHR; id++) begin
      if (dispatch_grant[id]) dispatch_id = dispatch_id | MSHR_ID_W'(id);
    end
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
      slice_pool_walk.mshr      <= dispatch_id;
      slice_pool_walk.requester <= first_l1_q[dispatch_id];
      slice_pool_walk.vpn       <= vpn_q[dispatch_id];
      slice_pool_walk.attr      <= attr_q[dispatch_id];
      slice_pool_walk.ctx       <= ctx_q[dispatch_id];
    end
  end

  always_comb begin
    walk_sent = '0;
    if (slice_pool_walk_valid && pool_slice_walk_ready) walk_sent[slice_pool_walk.mshr] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  logic [DEST_W-1:0] waiter_bit;

  assign waiter_bit = DEST_W'(1'b1) << {waiter_l1, waiter_entry};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned id = 0; id < N_MSHR; id++) begin
        state_q[id]   <= MSHR_FREE;
        waiters_q[id] <= '0;
        backoff_q[id] <= '0;
      end
    end else begin
      for (int unsigned id = 0; id < N_MSHR; id++) begin
        if (state_q[id] == MSHR_BACKOFF) begin
          if (backoff_q[id] == '0) state_q[id] <= MSHR_PENDING;
          else backoff_q[id] <= backoff_q[id] - 1'b1;
        end
        if (state_q[id] == MSHR_DROPPED && !holder_wait[id]) state_q[id] <= MSHR_PENDING;
      end

      if (dispatch_load) state_q[dispatch_id] <= MSHR_WALKING;

      if (rewalk) begin
        state_q[result_q.mshr]   <= MSHR_BACKOFF;
        backoff_q[result_q.mshr] <= BACKOFF_W'(BACKOFF_CYCLES - 1);
      end

      if (drop) state_q[result_q.mshr] <= MSHR_DROPPED;

      if (join_valid) waiters_q[lookup_match_id] <= waiters_q[lookup_match_id] | waiter_bit;

      if (alloc_valid) begin
        state_q[free_id]   <= MSHR_PENDING;
        waiters_q[free_id] <= waiter_bit;
      end

      // A join to the entry being completed is carried by this completion.
      if (complete) begin
        state_q[result_q.mshr]   <= MSHR_FREE;
        waiters_q[result_q.mshr] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      vpn_q[free_id]      <= lookup_vpn;
      asid_q[free_id]     <= lookup_asid;
      ctx_tag_q[free_id]  <= lookup_ctx_tag;
      ctx_q[free_id]      <= alloc_ctx;
      attr_q[free_id]     <= alloc_attr;
      way_ref_q[free_id]  <= alloc_way_ref;
      first_l1_q[free_id] <= waiter_l1;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion lane
  // ---------------------------------------------------------------------------
  logic [DEST_W-1:0] complete_dest;

  assign complete_dest = waiters_q[result_q.mshr]
      | ((join_valid && lookup_match_id == result_q.mshr) ? waiter_bit : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slice_xbar_cpl_valid <= 1'b0;
    else slice_xbar_cpl_valid <= complete;
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      slice_xbar_cpl.dest       <= complete_dest;
      slice_xbar_cpl.rsp.retry  <= 1'b0;
      slice_xbar_cpl.rsp.result <= result_q.result;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill
  // ---------------------------------------------------------------------------
  // Faults and leaves without A in an active stage are not cached.
  sst_leaf_t fill_leaf;

  assign fill_leaf = result_q.result.leaf;
  assign fill_valid = complete && (result_q.result.fault == FAULT_NONE) && sst_ad_ok(
      ACCESS_LOAD, ctx_q[result_q.mshr], fill_leaf
  );

  assign fill_entry.vpn = vpn_q[result_q.mshr] & ~sst_l2_offset_mask(fill_leaf.level);
  assign fill_entry.asid = asid_q[result_q.mshr];
  assign fill_entry.leaf = fill_leaf;
  assign fill_ctx_tag = ctx_tag_q[result_q.mshr];
  assign fill_way_ref = way_ref_q[result_q.mshr];

endmodule
