// =============================================================================
// sst_l1_miss_queue.sv : L1 miss entries, slice ports and drain
// =============================================================================

module sst_l1_miss_queue
  import sst_pkg::*;
#(
    parameter int unsigned L1_ID    = 0,
    parameter int unsigned N_SLICES = 4
) (
    input logic     clk,
    input logic     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the A/D update enable matters here
    input sst_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // request cycle compare
    input logic                  lookup_valid,
    input logic      [TAG_W-1:0] lookup_tag,
    input logic      [VPN_W-1:0] lookup_vpn,
    input sst_ctx_t              lookup_ctx,
    input sst_attr_t             lookup_attr,

    // response cycle request
    input  logic                       stage1_miss,
    input  logic                       stage1_slow,
    input  logic      [     TAG_W-1:0] stage1_tag,
    input  logic      [     VPN_W-1:0] stage1_vpn,
    input  sst_ctx_t                   stage1_ctx,
    input  sst_attr_t                  stage1_attr,
    input  logic      [SLICE_ID_W-1:0] stage1_slice,
    output logic                       stage1_can_queue,

    // slice request ports
    output logic        [N_SLICES-1:0] l1_xbar_req_valid,
    output sst_l2_req_t [N_SLICES-1:0] l1_xbar_req,
    input  logic        [N_SLICES-1:0] xbar_l1_req_ready,

    // landing registers
    input logic        [L1_MISS-1:0] xbar_l1_land_valid,
    input sst_l2_rsp_t [L1_MISS-1:0] xbar_l1_land,

    // completion
    output logic            l1_core_cpl_valid,
    output sst_completion_t l1_core_cpl,

    // array fill
    output logic                  fill_valid,
    output logic      [VPN_W-1:0] fill_vpn,
    output sst_ctx_t              fill_ctx,
    output sst_leaf_t             fill_leaf,

    // shootdown ring
    input logic                           ring_msg_valid,
    input sst_inval_msg_t                 ring_msg,
    input logic           [MAX_CORES-1:0] ring_retire
);

  typedef enum logic [2:0] {
    MISS_IDLE    = 3'd0,
    MISS_QUEUED  = 3'd1,
    MISS_PRESENT = 3'd2,
    MISS_WAIT    = 3'd3,
    MISS_LANDED  = 3'd4,
    MISS_HELD    = 3'd5
  } miss_state_e;

  // ---------------------------------------------------------------------------
  // Miss entries and tag table
  // ---------------------------------------------------------------------------
  miss_state_e                  state_q    [L1_MISS];
  logic        [    N_TAGS-1:0] waiters_q  [L1_MISS];
  logic        [   L1_MISS-1:0] older_q    [L1_MISS];
  logic        [     VPN_W-1:0] vpn_q      [L1_MISS];
  sst_ctx_t                     ctx_q      [L1_MISS];
  logic        [SLICE_ID_W-1:0] slice_q    [L1_MISS];
  sst_attr_t                    send_attr_q[L1_MISS];
  sst_result_t                  land_q     [L1_MISS];
  sst_attr_t                    tag_attr_q [ N_TAGS];

  logic        [   L1_MISS-1:0] live;
  logic        [   L1_MISS-1:0] live_next;
  logic        [   L1_MISS-1:0] queued;
  logic        [   L1_MISS-1:0] queued_q;
  logic        [   L1_MISS-1:0] queued_next;
  logic        [   L1_MISS-1:0] landed;

  always_comb begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      live[entry]   = (state_q[entry] != MISS_IDLE);
      queued[entry] = (state_q[entry] == MISS_QUEUED);
      landed[entry] = (state_q[entry] == MISS_LANDED);
    end
  end

  function automatic logic [L1_MISS-1:0] lowest_of(logic [L1_MISS-1:0] vector);
    logic [L1_MISS-1:0] lowest;
    logic               seen;
    lowest = '0;
    seen   = 1'b0;
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      lowest[entry] = vector[entry] && !seen;
      seen          = seen || vector[entry];
    end
    return lowest;
  endfunction

  function automatic logic [L1_MISS-1:0] highest_of(logic [L1_MISS-1:0] vector);
    logic [L1_MISS-1:0] highest;
    logic               seen;
    highest = '0;
    seen    = 1'b0;
    for (int unsigned entry = L1_MISS; entry > 0; entry--) begin
      highest[entry-1] = vector[entry-1] && !seen;
      seen             = seen || vector[entry-1];
    end
    return highest;
  endfunction

  function automatic logic [MISS_ID_W-1:0] index_of(logic [L1_MISS-1:0] onehot);
    logic [MISS_ID_W-1:0] index;
    index = '0;
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      if (onehot[entry]) index = index | MISS_ID_W'(entry);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Request cycle compare
  // ---------------------------------------------------------------------------
  // Besides the live entries, the new request is compared with the two
  // requests ahead of it, because their placement is only known after this
  // cycle.
  logic                       stage2_valid_q;
  logic      [     TAG_W-1:0] stage2_tag_q;
  logic      [     VPN_W-1:0] stage2_vpn_q;
  sst_ctx_t                   stage2_ctx_q;
  sst_attr_t                  stage2_attr_q;
  logic      [SLICE_ID_W-1:0] stage2_slice_q;
  logic      [   L1_MISS-1:0] stage2_match_q;

  logic      [   L1_MISS-1:0] match0;
  logic      [   L1_MISS-1:0] match0_q;
  logic                       same_stage1;
  logic                       same_stage1_q;
  logic                       same_stage2;
  logic                       same_stage2_q;

  always_comb begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      match0[entry] = live[entry] && vpn_q[entry] == lookup_vpn && ctx_q[entry] == lookup_ctx;
    end
  end

  assign same_stage1 = (stage1_vpn == lookup_vpn) && (stage1_ctx == lookup_ctx);
  assign same_stage2 = (stage2_vpn_q == lookup_vpn) && (stage2_ctx_q == lookup_ctx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match0_q      <= '0;
      same_stage1_q <= 1'b0;
      same_stage2_q <= 1'b0;
    end else if (lookup_valid) begin
      match0_q      <= match0;
      same_stage1_q <= same_stage1;
      same_stage2_q <= same_stage2;
    end
  end

  // ---------------------------------------------------------------------------
  // Placement of the slow miss
  // ---------------------------------------------------------------------------
  // The slow miss was answered MISS a cycle ago only because its page or a
  // free entry was there, so it always finds one here, ahead of the plain miss.
  logic [L1_MISS-1:0] stage2_join;
  logic [L1_MISS-1:0] stage2_alloc;
  logic [L1_MISS-1:0] stage2_dest;
  logic [L1_MISS-1:0] stage2_dest_q;

  assign stage2_join  = stage2_valid_q ? (live & stage2_match_q) : '0;
  assign stage2_alloc = (stage2_valid_q && !(|stage2_join)) ? lowest_of(~live) : '0;
  assign stage2_dest  = stage2_join | stage2_alloc;

  // ---------------------------------------------------------------------------
  // Placement of the plain miss
  // ---------------------------------------------------------------------------
  logic [  L1_MISS-1:0] stage1_match;
  logic [  L1_MISS-1:0] stage1_match_q;
  logic [  L1_MISS-1:0] next_match;
  logic [  L1_MISS-1:0] next_stage2_join;
  logic [  L1_MISS-1:0] next_stage2_dest;
  logic                 next_matched;
  logic                 next_stage2_allocates;
  logic [  L1_MISS-1:0] next_free;
  logic [  L1_MISS-1:0] next_free_spare;
  logic                 next_has_free;
  logic                 stage1_matched_q;
  logic                 stage1_has_free_q;
  logic                 stage2_allocates_q;
  logic [MISS_ID_W-1:0] stage1_next_index_q;
  logic [MISS_ID_W-1:0] stage2_alloc_index_q;
  logic [  L1_MISS-1:0] stage1_next_free;
  logic [MISS_ID_W-1:0] stage1_next_index;
  logic                 stage1_allocates;
  logic [  L1_MISS-1:0] stage1_join;
  logic [  L1_MISS-1:0] stage1_alloc;
  logic [  L1_MISS-1:0] stage1_dest;
  logic [  L1_MISS-1:0] stage1_dest_q;

  assign stage1_match = (live & (match0_q
                                 | (same_stage1_q ? stage1_dest_q : '0)
                                 | (same_stage2_q ? stage2_dest_q : '0)))
                      | ((same_stage1_q && stage2_valid_q) ? stage2_dest : '0);

  // Whether the request has a match and whether a free entry is left for it
  // are registered in the request cycle from the entry states after the edge,
  // so that the fast request depends on flops and a few gates. The slow miss
  // is always placed, so a match with it needs only its valid bit.
  assign next_matched = (|(live_next & (match0
                                        | (same_stage1 ? stage1_dest : '0)
                                        | (same_stage2 ? stage2_dest : '0))))
                      || (same_stage1 && stage1_slow);
  assign next_stage2_allocates = stage1_slow && !(|(live_next & stage1_match));
  assign next_free = ~live_next;
  assign next_free_spare = next_free & ~lowest_of(next_free);
  assign next_has_free = next_stage2_allocates ? (|next_free_spare) : (|next_free);

  // The match vector itself is registered too, because a drain in the
  // response cycle completes a plain miss that joins the drained entry.
  assign next_stage2_join = live_next & stage1_match;
  assign next_stage2_dest = (|next_stage2_join) ? next_stage2_join : lowest_of(next_free);
  assign next_match = (live_next & (match0
                                    | (same_stage1 ? stage1_dest : '0)
                                    | (same_stage2 ? stage2_dest : '0)))
                    | ((same_stage1 && stage1_slow) ? next_stage2_dest : '0);

  // The entry numbers that the new misses present are taken from the same
  // free entries a cycle ahead, so that the request payload leaves flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_matched_q     <= 1'b0;
      stage1_match_q       <= '0;
      stage1_has_free_q    <= 1'b1;
      stage2_allocates_q   <= 1'b0;
      stage1_next_index_q  <= '0;
      stage2_alloc_index_q <= '0;
    end else begin
      if (lookup_valid) begin
        stage1_matched_q <= next_matched;
        stage1_match_q   <= next_match;
      end
      stage1_has_free_q    <= next_has_free;
      stage2_allocates_q   <= next_stage2_allocates;
      stage1_next_index_q  <= index_of(highest_of(next_free));
      stage2_alloc_index_q <= index_of(lowest_of(next_free));
    end
  end

  // The slow miss takes the lowest free entry and the plain miss the highest,
  // so the entry of a new request depends on the entry states alone.
  assign stage1_next_free = highest_of(~live);
  assign stage1_next_index = stage1_next_index_q;
  assign stage1_can_queue = stage1_matched_q || stage1_has_free_q;
  assign stage1_allocates = stage1_miss && !stage1_matched_q && stage1_has_free_q;
  assign stage1_join = stage1_miss ? stage1_match : '0;
  assign stage1_alloc = stage1_allocates ? stage1_next_free : '0;
  assign stage1_dest = stage1_join | stage1_alloc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_dest_q  <= '0;
      stage2_dest_q  <= '0;
      stage2_valid_q <= 1'b0;
      stage2_match_q <= '0;
    end else begin
      stage1_dest_q  <= stage1_dest;
      stage2_dest_q  <= stage2_dest;
      stage2_valid_q <= stage1_slow;
      if (stage1_slow) stage2_match_q <= stage1_match;
    end
  end

  logic [N_TAGS-1:0] stage1_tag_bit;
  logic [N_TAGS-1:0] stage2_tag_bit;

  assign stage1_tag_bit = {{(N_TAGS - 1) {1'b0}}, 1'b1} << stage1_tag;
  assign stage2_tag_bit = {{(N_TAGS - 1) {1'b0}}, 1'b1} << stage2_tag_q;

  always_ff @(posedge clk) begin
    if (stage1_slow) begin
      stage2_tag_q   <= stage1_tag;
      stage2_vpn_q   <= stage1_vpn;
      stage2_ctx_q   <= stage1_ctx;
      stage2_attr_q  <= stage1_attr;
      stage2_slice_q <= stage1_slice;
    end
  end

  // ---------------------------------------------------------------------------
  // Slice request ports
  // ---------------------------------------------------------------------------
  logic [ N_SLICES-1:0]               port_valid_q;
  logic [MISS_ID_W-1:0]               port_entry_q       [N_SLICES];
  logic [ N_SLICES-1:0]               port_slow_here;
  logic [ N_SLICES-1:0]               port_slow;
  logic [ N_SLICES-1:0]               port_fast;
  logic [MISS_ID_W-1:0]               stage2_alloc_index;
  logic [ N_SLICES-1:0]               port_waiting;
  logic [  L1_MISS-1:0]               port_candidates    [N_SLICES];
  logic [  L1_MISS-1:0]               port_oldest        [N_SLICES];
  logic [MISS_ID_W-1:0]               port_oldest_index  [N_SLICES];
  logic [  L1_MISS-1:0][N_SLICES-1:0] entry_slice;
  logic [  L1_MISS-1:0][N_SLICES-1:0] entry_send_slice;
  logic [  L1_MISS-1:0]               entry_oldest;
  logic [  L1_MISS-1:0]               entry_present;
  logic [  L1_MISS-1:0]               entry_presented;
  logic [  L1_MISS-1:0]               entry_ready;
  logic [  L1_MISS-1:0]               entry_granted;
  logic [  L1_MISS-1:0]               entry_load_now;

  // Valid and payload never depend on ready, so the grant loop through the
  // crossbar arbiter stays open. A new miss is presented in its placement
  // cycle from the stage flops, so only valid and the entry index are decided
  // in that cycle. A retry landing or a drain in the same cycle comes too
  // late to hold the new miss back, so the miss sent again goes after it.
  assign stage2_alloc_index = stage2_alloc_index_q;

  always_comb begin
    for (int unsigned slice = 0; slice < N_SLICES; slice++) begin

      // oldest queued entry of this slice
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
        port_candidates[slice][entry] = queued_q[entry] && slice_q[entry] == SLICE_ID_W'(slice);
      end
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
        port_oldest[slice][entry] = port_candidates[slice][entry]
                                 && !(|(port_candidates[slice] & older_q[entry]));
      end
      port_waiting[slice] = |port_candidates[slice];
      port_oldest_index[slice] = index_of(port_oldest[slice]);

      // new entry straight out, the older slow miss first
      port_slow_here[slice] = stage2_allocates_q && stage2_slice_q == SLICE_ID_W'(slice);
      port_slow[slice] = port_slow_here[slice] && !port_valid_q[slice] && !port_waiting[slice];
      port_fast[slice] = stage1_allocates && stage1_slice == SLICE_ID_W'(slice)
                      && !port_valid_q[slice] && !port_waiting[slice] && !port_slow_here[slice];

      l1_xbar_req_valid[slice] = port_valid_q[slice] || port_slow[slice] || port_fast[slice];
      if (port_valid_q[slice]) begin
        l1_xbar_req[slice].l1    = L1_ID_W'(L1_ID);
        l1_xbar_req[slice].entry = port_entry_q[slice];
        l1_xbar_req[slice].vpn   = vpn_q[port_entry_q[slice]];
        l1_xbar_req[slice].attr  = send_attr_q[port_entry_q[slice]];
        l1_xbar_req[slice].ctx   = ctx_q[port_entry_q[slice]];
      end else if (port_slow_here[slice]) begin
        l1_xbar_req[slice].l1    = L1_ID_W'(L1_ID);
        l1_xbar_req[slice].entry = stage2_alloc_index;
        l1_xbar_req[slice].vpn   = stage2_vpn_q;
        l1_xbar_req[slice].attr  = stage2_attr_q;
        l1_xbar_req[slice].ctx   = stage2_ctx_q;
      end else begin
        l1_xbar_req[slice].l1    = L1_ID_W'(L1_ID);
        l1_xbar_req[slice].entry = stage1_next_index;
        l1_xbar_req[slice].vpn   = stage1_vpn;
        l1_xbar_req[slice].attr  = stage1_attr;
        l1_xbar_req[slice].ctx   = stage1_ctx;
      end
    end
  end

  // Ready arrives late in the cycle, so every update it steers is prepared
  // per entry and selected by the ready of the entry's own slice. An entry
  // being allocated uses the slice of the new miss.
  always_comb begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
        entry_slice[entry][slice] = live[entry] ? slice_q[entry] == SLICE_ID_W'(slice)
                                  : stage2_alloc[entry] ? stage2_slice_q == SLICE_ID_W'(slice)
                                  : stage1_slice == SLICE_ID_W'(slice);
      end
      entry_oldest[entry] = 1'b0;
      for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
        entry_oldest[entry] = entry_oldest[entry] || port_oldest[slice][entry];
      end
      entry_present[entry] = (state_q[entry] == MISS_PRESENT);
      entry_presented[entry] = entry_present[entry] || (stage2_alloc[entry] && (|port_slow))
                            || (stage1_next_free[entry] && (|port_fast));
      entry_ready[entry] = |(entry_slice[entry] & xbar_l1_req_ready);

      // ready comes last, because the walk epoch fans the grant out widely
      entry_send_slice[entry] = entry_presented[entry] ? entry_slice[entry] : '0;
      entry_granted[entry] = |(entry_send_slice[entry] & xbar_l1_req_ready);
      entry_load_now[entry] = entry_oldest[entry] && !(|(entry_slice[entry] & port_valid_q));
    end
  end

  // a granted or empty port takes the oldest waiting entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= '0;
      for (int unsigned slice = 0; slice < N_SLICES; slice++) port_entry_q[slice] <= '0;
    end else begin
      for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
        if (xbar_l1_req_ready[slice] || !port_valid_q[slice]) begin
          port_valid_q[slice] <= port_waiting[slice] || ((port_slow[slice] || port_fast[slice])
                                                         && !xbar_l1_req_ready[slice]);
          if (port_waiting[slice]) port_entry_q[slice] <= port_oldest_index[slice];
          else if (port_slow[slice]) port_entry_q[slice] <= stage2_alloc_index;
          else if (port_fast[slice]) port_entry_q[slice] <= stage1_next_index;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------
  logic            [  L1_MISS-1:0] drain_grant;
  logic                            drain_valid;
  logic            [MISS_ID_W-1:0] drain_index;
  sst_result_t                     drain_result;
  sst_ctx_t                        drain_ctx;
  sst_ctx_t                        drain_host_ctx;
  logic            [   N_TAGS-1:0] drain_waiters;
  logic            [   N_TAGS-1:0] drain_complete;
  logic                            drain_final_guest_fault;
  logic                            drain_cpl_valid;
  sst_completion_t                 drain_cpl;
  logic            [   N_TAGS-1:0] drain_stay;
  logic            [   N_TAGS-1:0] drain_resend_tag;
  sst_attr_t                       drain_resend_attr;
  logic                            drain_drop;

  sst_rr_arbiter #(
      .N(L1_MISS)
  ) u_drain_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (landed),
      .advance    (1'b1),
      .grant      (drain_grant),
      .grant_valid(drain_valid)
  );

  assign drain_index   = index_of(drain_grant);
  assign drain_result  = land_q[drain_index];
  assign drain_ctx     = ctx_q[drain_index];
  // A slow miss placed in the drain cycle and a plain miss joining in it are
  // drained with the others, so that neither is sent to the slice again.
  assign drain_waiters = waiters_q[drain_index]
                       | (stage2_join[drain_index] ? stage2_tag_bit : '0)
                       | ((stage1_miss && stage1_match_q[drain_index]) ? stage1_tag_bit : '0);

  // same context with the G stage taken out, for the VS-only verdict
  always_comb begin
    drain_host_ctx      = drain_ctx;
    drain_host_ctx.virt = 1'b0;
  end

  assign drain_final_guest_fault = drain_result.fault == FAULT_GUEST_PAGE
                                && !drain_result.fault_implicit
                                && drain_ctx.s1_mode != MODE_BARE;

  // each waiter checked with its own access
  always_comb begin
    drain_cpl       = '0;
    drain_cpl.ppn   = drain_result.leaf.ppn;
    drain_cpl.level = drain_result.leaf.level;
    drain_complete  = '0;
    drain_stay      = '0;
    if (drain_result.fault != FAULT_NONE) begin
      drain_cpl.fault_gpa      = drain_result.fault_gpa;
      drain_cpl.fault_implicit = drain_result.fault_implicit;
    end else begin
      drain_cpl.fault_gpa      = {drain_result.leaf.gppn, OFFSET_W'(0)};
      drain_cpl.fault_implicit = 1'b0;
    end
    for (int unsigned tag = 0; tag < N_TAGS; tag++) begin
      sst_fault_e verdict;
      logic       s1_ad_missing;
      verdict = FAULT_NONE;
      s1_ad_missing = 1'b0;
      if (drain_result.fault != FAULT_NONE) begin
        verdict = drain_result.fault;

        // The first stage is checked before the final GPA is translated, so a
        // waiter that its own VS-stage leaf denies takes the page fault.
        if (drain_final_guest_fault && (sst_check_access(
                tag_attr_q[tag], drain_host_ctx, drain_result.leaf
            ) != FAULT_NONE || (!cfg.hw_ad_enable && !sst_ad_ok(
                tag_attr_q[tag].access, drain_host_ctx, drain_result.leaf
            )))) begin
          verdict = FAULT_PAGE;
        end
      end else begin
        verdict = sst_check_access(tag_attr_q[tag], drain_ctx, drain_result.leaf);

        // Without hardware updates a missing VS-stage A or D bit faults before
        // the final GPA is translated, so it wins over a G-stage denial.
        if (verdict == FAULT_GUEST_PAGE && !cfg.hw_ad_enable && !sst_ad_ok(
                tag_attr_q[tag].access, drain_host_ctx, drain_result.leaf
            )) begin
          verdict = FAULT_PAGE;
        end else if (verdict == FAULT_NONE && !sst_ad_ok(
                tag_attr_q[tag].access, drain_ctx, drain_result.leaf
            )) begin
          if (cfg.hw_ad_enable) begin
            drain_stay[tag] = drain_waiters[tag];
          end else begin
            s1_ad_missing = !sst_ad_ok(tag_attr_q[tag].access, drain_host_ctx, drain_result.leaf);
            verdict = s1_ad_missing ? FAULT_PAGE : FAULT_GUEST_PAGE;
          end
        end
      end
      drain_complete[tag] = drain_waiters[tag] && !drain_stay[tag] && !drain_drop;
      if (drain_complete[tag]) drain_cpl.fault[tag] = verdict;
    end
    drain_cpl.tags = drain_complete;
  end

  assign drain_cpl_valid = drain_valid && (|drain_complete);

  // The completion leaves from flops, one cycle after the drain, to meet the
  // output delay budget of the completion port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_core_cpl_valid <= 1'b0;
      l1_core_cpl       <= '0;
    end else begin
      l1_core_cpl_valid <= drain_cpl_valid;
      if (drain_cpl_valid) l1_core_cpl <= drain_cpl;
    end
  end

  // A waiter that still needs A or D is sent again with its own attributes.
  // Otherwise only a slow miss answered in the drain cycle keeps the entry,
  // and it goes out with its own.
  always_comb begin
    drain_resend_tag  = drain_stay & ~(drain_stay - 1'b1);
    drain_resend_attr = '0;
    for (int unsigned tag = 0; tag < N_TAGS; tag++) begin
      if (drain_resend_tag[tag]) drain_resend_attr = drain_resend_attr | tag_attr_q[tag];
    end
    if (!(|drain_stay)) drain_resend_attr = stage1_attr;
  end

  assign fill_valid = drain_valid && !drain_drop && drain_result.fault == FAULT_NONE && sst_ad_ok(
      ACCESS_LOAD, drain_ctx, drain_result.leaf
  );
  assign fill_vpn = vpn_q[drain_index];
  assign fill_ctx = drain_ctx;
  assign fill_leaf = drain_result.leaf;

  // ---------------------------------------------------------------------------
  // Walk epochs
  // ---------------------------------------------------------------------------
  logic           [  L1_MISS-1:0] holder_send;
  logic           [  L1_MISS-1:0] holder_wait;
  sst_cover_key_t                 drain_key;
  logic           [MAX_CORES-1:0] drain_cover;
  logic                           drain_cover_arriving;
  /* verilator lint_off UNUSEDSIGNAL */
  // the L1 tests coverage only on its own results
  logic           [MAX_CORES-1:0] desc_active;
  /* verilator lint_on UNUSEDSIGNAL */
  sst_fence_t     [MAX_CORES-1:0] desc_fence;

  // an entry sends when its request is granted, on the fast path included
  assign holder_send = entry_granted;

  // a fault result is checked with the VS-stage fields it carries
  always_comb begin
    drain_key.virt      = drain_ctx.virt;
    drain_key.vmid      = drain_ctx.vmid;
    drain_key.asid      = drain_ctx.asid;
    drain_key.is_global = drain_result.leaf.s1_perm.g;
    drain_key.vpn       = vpn_q[drain_index];
    drain_key.s1_level  = drain_result.leaf.s1_level;
  end

  always_comb begin
    for (int unsigned issuer = 0; issuer < MAX_CORES; issuer++) begin
      drain_cover[issuer] = sst_fence_covers(desc_fence[issuer], drain_key);
    end
  end

  assign drain_cover_arriving = ring_msg_valid && sst_fence_covers(ring_msg.fence, drain_key);

  sst_walk_epoch #(
      .N_HOLDERS(L1_MISS)
  ) u_epoch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .arrive_valid        (ring_msg_valid),
      .arrive_msg          (ring_msg),
      .retire              (ring_retire),
      .holder_send         (holder_send),
      .check_valid         (drain_valid),
      .check_holder        (drain_index),
      .check_cover         (drain_cover),
      .check_cover_arriving(drain_cover_arriving),
      .check_drop          (drain_drop),
      .holder_wait         (holder_wait),
      .desc_active         (desc_active),
      .desc_fence          (desc_fence)
  );

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  logic [L1_MISS-1:0] older_next[L1_MISS];

  // a new entry is the youngest, the slow miss older than a plain miss of the same cycle
  always_comb begin
    logic [L1_MISS-1:0] alloc_order[2];
    alloc_order = '{stage2_alloc, stage1_alloc};
    older_next  = older_q;
    for (int unsigned step = 0; step < 2; step++) begin
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
        if (alloc_order[step][entry]) begin
          for (int unsigned other = 0; other < L1_MISS; other++) begin
            older_next[other][entry] = 1'b0;
            older_next[entry][other] = (other != entry);
          end
        end
      end
    end
  end

  logic [N_TAGS-1:0] joined   [L1_MISS];
  logic [N_TAGS-1:0] remaining[L1_MISS];

  // A slow miss answered in this cycle joins next cycle. It already keeps a
  // draining entry alive, so that it does not have to allocate a new one.
  always_comb begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      joined[entry] = (stage1_dest[entry] ? stage1_tag_bit : '0)
                    | (stage2_dest[entry] ? stage2_tag_bit : '0);
      remaining[entry] = (drain_waiters & ~drain_complete)
                       | ((stage1_slow && stage1_match[entry]) ? stage1_tag_bit : '0);
    end
  end

  // The state without a grant is prepared first, and the ready of the
  // entry's slice picks between it and the state after a grant.
  miss_state_e state_stall[L1_MISS];
  miss_state_e state_granted[L1_MISS];
  miss_state_e state_next[L1_MISS];

  always_comb begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      state_stall[entry] = state_q[entry];
      case (state_q[entry])
        MISS_IDLE: begin
          if (stage1_alloc[entry]) begin
            state_stall[entry] = (|port_fast) ? MISS_PRESENT : MISS_QUEUED;
          end else if (stage2_alloc[entry]) begin
            state_stall[entry] = (|port_slow) ? MISS_PRESENT : MISS_QUEUED;
          end
        end
        MISS_QUEUED: begin
          if (entry_load_now[entry]) state_stall[entry] = MISS_PRESENT;
        end
        MISS_PRESENT: state_stall[entry] = MISS_PRESENT;
        MISS_WAIT: begin
          if (xbar_l1_land_valid[entry]) begin
            state_stall[entry] = xbar_l1_land[entry].retry ? MISS_QUEUED : MISS_LANDED;
          end
        end
        MISS_LANDED: begin
          if (drain_grant[entry] && drain_drop) begin
            state_stall[entry] = MISS_HELD;
          end else if (drain_grant[entry]) begin
            state_stall[entry] = (remaining[entry] == '0) ? MISS_IDLE : MISS_QUEUED;
          end
        end
        MISS_HELD: begin
          if (!holder_wait[entry]) state_stall[entry] = MISS_QUEUED;
        end
        default: state_stall[entry] = MISS_IDLE;
      endcase

      if (entry_presented[entry]) state_granted[entry] = MISS_WAIT;
      else if (entry_oldest[entry]) state_granted[entry] = MISS_PRESENT;
      else state_granted[entry] = state_stall[entry];

      state_next[entry] = entry_ready[entry] ? state_granted[entry] : state_stall[entry];

      // The queued state is also held one-hot, because the slice ports decode
      // it on the way to the request valid.
      queued_next[entry] = entry_ready[entry] ? (state_granted[entry] == MISS_QUEUED)
                                              : (state_stall[entry] == MISS_QUEUED);
      live_next[entry]  = (state_stall[entry] != MISS_IDLE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
        state_q[entry]   <= MISS_IDLE;
        waiters_q[entry] <= '0;
        older_q[entry]   <= '0;
      end
      queued_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin

        // waiters
        if (stage1_alloc[entry] || stage2_alloc[entry]) begin
          waiters_q[entry] <= joined[entry];
        end else if (drain_grant[entry]) begin
          waiters_q[entry] <= remaining[entry];
        end else if (|joined[entry]) begin
          waiters_q[entry] <= waiters_q[entry] | joined[entry];
        end

        state_q[entry]  <= state_next[entry];
        queued_q[entry] <= queued_next[entry];
        older_q[entry]  <= older_next[entry];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry payload and tag table
  // ---------------------------------------------------------------------------
  // A plain miss writes its fields into the entry it would take before that
  // entry is known to be allocated, which is harmless because an idle entry's
  // fields are never read.
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      if (stage2_alloc[entry]) begin
        vpn_q[entry]       <= stage2_vpn_q;
        ctx_q[entry]       <= stage2_ctx_q;
        slice_q[entry]     <= stage2_slice_q;
        send_attr_q[entry] <= stage2_attr_q;
      end else if (stage1_miss && stage1_next_free[entry]) begin
        vpn_q[entry]       <= stage1_vpn;
        ctx_q[entry]       <= stage1_ctx;
        slice_q[entry]     <= stage1_slice;
        send_attr_q[entry] <= stage1_attr;
      end else if (drain_grant[entry] && !drain_drop) begin
        send_attr_q[entry] <= drain_resend_attr;
      end
      if (xbar_l1_land_valid[entry] && !xbar_l1_land[entry].retry) begin
        land_q[entry] <= xbar_l1_land[entry].result;
      end
    end

    // Every request writes its attributes in its lookup cycle, because a drain
    // in the cycle in which it joins already checks it. Its tag is free then.
    if (lookup_valid) tag_attr_q[lookup_tag] <= lookup_attr;
  end

endmodule
