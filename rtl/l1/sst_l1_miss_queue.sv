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
    input logic                 lookup_valid,
    input logic     [VPN_W-1:0] lookup_vpn,
    input sst_ctx_t             lookup_ctx,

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
  logic        [   L1_MISS-1:0] queued;
  logic        [   L1_MISS-1:0] landed;

  always_comb begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      live[entry]   = (state_q[entry] != MISS_IDLE);
      queued[entry] = (state_q[entry] == MISS_QUEUED);
      landed[entry] = (state_q[entry] == MISS_LANDED);
    end
  end

  function automatic logic [L1_MISS-1:0] lowest_of(logic [L1_MISS-1:0] vector);
    return vector & ~(vector - 1'b1);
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
  logic                       same_stage1_q;
  logic                       same_stage2_q;

  always_comb begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      match0[entry] = live[entry] && vpn_q[entry] == lookup_vpn && ctx_q[entry] == lookup_ctx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match0_q      <= '0;
      same_stage1_q <= 1'b0;
      same_stage2_q <= 1'b0;
    end else if (lookup_valid) begin
      match0_q      <= match0;
      same_stage1_q <= (stage1_vpn == lookup_vpn) && (stage1_ctx == lookup_ctx);
      same_stage2_q <= (stage2_vpn_q == lookup_vpn) && (stage2_ctx_q == lookup_ctx);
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
  logic [L1_MISS-1:0] stage1_match;
  logic [L1_MISS-1:0] stage1_free;
  logic [L1_MISS-1:0] stage1_join;
  logic [L1_MISS-1:0] stage1_alloc;
  logic [L1_MISS-1:0] stage1_dest;
  logic [L1_MISS-1:0] stage1_dest_q;

  assign stage1_match = (live & (match0_q
                                 | (same_stage1_q ? stage1_dest_q : '0)
                                 | (same_stage2_q ? stage2_dest_q : '0)))
                      | ((same_stage1_q && stage2_valid_q) ? stage2_dest : '0);
  assign stage1_free = ~live & ~stage2_alloc;
  assign stage1_can_queue = (|stage1_match) || (|stage1_free);
  assign stage1_join = stage1_miss ? stage1_match : '0;
  assign stage1_alloc = (stage1_miss && !(|stage1_match)) ? lowest_of(stage1_free) : '0;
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
  logic [ N_SLICES-1:0] port_valid_q;
  logic [MISS_ID_W-1:0] port_entry_q       [N_SLICES];
  logic [ N_SLICES-1:0] port_fast;
  logic [ N_SLICES-1:0] port_granted;
  logic [ N_SLICES-1:0] port_load;
  logic [  L1_MISS-1:0] port_candidates    [N_SLICES];
  logic [  L1_MISS-1:0] port_oldest        [N_SLICES];
  logic [  L1_MISS-1:0] entry_granted;
  logic [  L1_MISS-1:0] entry_loaded;
  logic                 fast_granted;
  logic [MISS_ID_W-1:0] stage1_alloc_index;

  assign stage1_alloc_index = index_of(stage1_alloc);

  // Valid and payload never depend on ready, so the grant loop through the
  // crossbar arbiter stays open.
  always_comb begin
    for (int unsigned slice = 0; slice < N_SLICES; slice++) begin

      // oldest queued entry of this slice
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
        port_candidates[slice][entry] = queued[entry] && slice_q[entry] == SLICE_ID_W'(slice);
      end
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
        port_oldest[slice][entry] = port_candidates[slice][entry]
                                 && !(|(port_candidates[slice] & older_q[entry]));
      end

      // a plain miss goes straight out when nothing waits for its slice
      port_fast[slice] = (|stage1_alloc) && stage1_slice == SLICE_ID_W'(slice)
                      && !port_valid_q[slice] && !(|port_candidates[slice]);

      l1_xbar_req_valid[slice] = port_valid_q[slice] || port_fast[slice];
      if (port_valid_q[slice]) begin
        l1_xbar_req[slice].l1    = L1_ID_W'(L1_ID);
        l1_xbar_req[slice].entry = port_entry_q[slice];
        l1_xbar_req[slice].vpn   = vpn_q[port_entry_q[slice]];
        l1_xbar_req[slice].attr  = send_attr_q[port_entry_q[slice]];
        l1_xbar_req[slice].ctx   = ctx_q[port_entry_q[slice]];
      end else begin
        l1_xbar_req[slice].l1    = L1_ID_W'(L1_ID);
        l1_xbar_req[slice].entry = stage1_alloc_index;
        l1_xbar_req[slice].vpn   = stage1_vpn;
        l1_xbar_req[slice].attr  = stage1_attr;
        l1_xbar_req[slice].ctx   = stage1_ctx;
      end
    end
  end

  // grants and port reloads
  always_comb begin
    entry_granted = '0;
    entry_loaded  = '0;
    fast_granted  = 1'b0;
    for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
      port_granted[slice] = l1_xbar_req_valid[slice] && xbar_l1_req_ready[slice];
      port_load[slice] = (|port_candidates[slice]) && (!port_valid_q[slice] || port_granted[slice]);
      if (port_granted[slice]) begin
        if (port_valid_q[slice]) entry_granted[port_entry_q[slice]] = 1'b1;
        else fast_granted = 1'b1;
      end
      if (port_load[slice]) entry_loaded = entry_loaded | port_oldest[slice];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= '0;
      for (int unsigned slice = 0; slice < N_SLICES; slice++) port_entry_q[slice] <= '0;
    end else begin
      for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
        if (port_load[slice]) begin
          port_valid_q[slice] <= 1'b1;
          port_entry_q[slice] <= index_of(port_oldest[slice]);
        end else if (port_fast[slice] && !port_granted[slice]) begin
          port_valid_q[slice] <= 1'b1;
          port_entry_q[slice] <= stage1_alloc_index;
        end else if (port_granted[slice]) begin
          port_valid_q[slice] <= 1'b0;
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
  assign drain_waiters = waiters_q[drain_index];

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
  // Otherwise a request that joined during the drain goes out with its own.
  always_comb begin
    drain_resend_tag  = drain_stay & ~(drain_stay - 1'b1);
    drain_resend_attr = '0;
    for (int unsigned tag = 0; tag < N_TAGS; tag++) begin
      if (drain_resend_tag[tag]) drain_resend_attr = drain_resend_attr | tag_attr_q[tag];
    end
    if (!(|drain_stay)) begin
      drain_resend_attr = stage2_join[drain_index] ? stage2_attr_q : stage1_attr;
    end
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
  assign holder_send = entry_granted | (fast_granted ? stage1_alloc : '0);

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
  logic [N_TAGS-1:0] stage1_tag_bit;
  logic [N_TAGS-1:0] stage2_tag_bit;

  assign stage1_tag_bit = {{(N_TAGS - 1) {1'b0}}, 1'b1} << stage1_tag;
  assign stage2_tag_bit = {{(N_TAGS - 1) {1'b0}}, 1'b1} << stage2_tag_q;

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
      remaining[entry] = (drain_waiters & ~drain_complete) | joined[entry]
                       | ((stage1_slow && stage1_match[entry]) ? stage1_tag_bit : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
        state_q[entry]   <= MISS_IDLE;
        waiters_q[entry] <= '0;
        older_q[entry]   <= '0;
      end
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

        // state
        case (state_q[entry])
          MISS_IDLE: begin
            if (stage1_alloc[entry]) begin
              if (fast_granted) state_q[entry] <= MISS_WAIT;
              else if (|port_fast) state_q[entry] <= MISS_PRESENT;
              else state_q[entry] <= MISS_QUEUED;
            end else if (stage2_alloc[entry]) begin
              state_q[entry] <= MISS_QUEUED;
            end
          end
          MISS_QUEUED: begin
            if (entry_loaded[entry]) state_q[entry] <= MISS_PRESENT;
          end
          MISS_PRESENT: begin
            if (entry_granted[entry]) state_q[entry] <= MISS_WAIT;
          end
          MISS_WAIT: begin
            if (xbar_l1_land_valid[entry]) begin
              state_q[entry] <= xbar_l1_land[entry].retry ? MISS_QUEUED : MISS_LANDED;
            end
          end
          MISS_LANDED: begin
            if (drain_grant[entry] && drain_drop) begin
              state_q[entry] <= MISS_HELD;
            end else if (drain_grant[entry]) begin
              state_q[entry] <= (remaining[entry] == '0) ? MISS_IDLE : MISS_QUEUED;
            end
          end
          MISS_HELD: begin
            if (!holder_wait[entry]) state_q[entry] <= MISS_QUEUED;
          end
          default: state_q[entry] <= MISS_IDLE;
        endcase

        older_q[entry] <= older_next[entry];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry payload and tag table
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      if (stage2_alloc[entry]) begin
        vpn_q[entry]       <= stage2_vpn_q;
        ctx_q[entry]       <= stage2_ctx_q;
        slice_q[entry]     <= stage2_slice_q;
        send_attr_q[entry] <= stage2_attr_q;
      end else if (stage1_alloc[entry]) begin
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
    if (|stage1_dest) tag_attr_q[stage1_tag] <= stage1_attr;
    if (|stage2_dest) tag_attr_q[stage2_tag_q] <= stage2_attr_q;
  end

endmodule
