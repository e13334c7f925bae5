// =============================================================================
// sst_l1_miss_queue.sv : L1 miss entries, placement and merging
// =============================================================================

module sst_l1_miss_queue
  import sst_pkg::*;
#(
    parameter  int unsigned L1_ID      = 0,
    parameter  int unsigned N_SLICES   = 4,
    parameter  int unsigned N_ENTRIES  = L1_ENTRIES,
    localparam int unsigned L1_INDEX_W = $clog2(N_ENTRIES)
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
    input  logic      [L1_INDEX_W-1:0] stage1_hit_index,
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
    output logic                       fill_valid,
    output logic                       fill_replace,
    output logic      [L1_INDEX_W-1:0] fill_index,
    output logic      [     VPN_W-1:0] fill_vpn,
    output sst_ctx_t                   fill_ctx,
    output sst_leaf_t                  fill_leaf,

    // shootdown ring and the core's fence descriptors
    input logic                           ring_msg_valid,
    input sst_inval_msg_t                 ring_msg,
    input logic           [MAX_CORES-1:0] ring_retire,
    input logic           [MAX_CORES-1:0] desc_active,
    input sst_fence_t     [MAX_CORES-1:0] desc_fence,
    input logic           [MAX_CORES-1:0] desc_arrive,
    input logic           [MAX_CORES-1:0] desc_overwrite,
    input sst_fence_t                     desc_evict_fence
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
  miss_state_e                               state_q     [L1_MISS];
  logic        [L1_MISS-1:0][    N_TAGS-1:0] waiters_q;
  logic        [L1_MISS-1:0][   L1_MISS-1:0] older_q;
  logic        [L1_MISS-1:0][     VPN_W-1:0] vpn_q;
  sst_ctx_t    [L1_MISS-1:0]                 ctx_q;
  logic        [L1_MISS-1:0][SLICE_ID_W-1:0] slice_q;
  sst_attr_t   [L1_MISS-1:0]                 send_attr_q;
  sst_result_t [L1_MISS-1:0]                 land_q;
  logic        [L1_MISS-1:0]                 replace_q;
  logic        [L1_MISS-1:0][L1_INDEX_W-1:0] hit_index_q;
  sst_attr_t   [ N_TAGS-1:0]                 tag_attr_q;

  logic        [L1_MISS-1:0]                 live;
  logic        [L1_MISS-1:0]                 live_next;
  logic        [L1_MISS-1:0]                 queued;
  logic        [L1_MISS-1:0]                 queued_q;
  logic        [L1_MISS-1:0]                 queued_next;
  logic        [L1_MISS-1:0]                 landed;
  logic        [L1_MISS-1:0]                 present;

  always_comb begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      live[entry]    = (state_q[entry] != MISS_IDLE);
      queued[entry]  = (state_q[entry] == MISS_QUEUED);
      landed[entry]  = (state_q[entry] == MISS_LANDED);
      present[entry] = (state_q[entry] == MISS_PRESENT);
    end
  end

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
  // Besides the live entries, the new request is compared with the request
  // ahead of it, because that one is placed only after this cycle.
  logic [L1_MISS-1:0] match0;
  logic               same_stage1;

  always_comb begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      match0[entry] = live[entry] && vpn_q[entry] == lookup_vpn && ctx_q[entry] == lookup_ctx;
    end
  end

  assign same_stage1 = (stage1_vpn == lookup_vpn) && (stage1_ctx == lookup_ctx);

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------
  logic [  L1_MISS-1:0] stage1_match;
  logic [  L1_MISS-1:0] stage1_match_q;
  logic [  L1_MISS-1:0] next_match;
  logic [  L1_MISS-1:0] next_free;
  logic                 stage1_matched_q;
  logic                 stage1_has_free_q;
  logic [MISS_ID_W-1:0] stage1_next_index_q;
  logic [  L1_MISS-1:0] stage1_next_free;
  logic                 stage1_allocates;
  logic [  L1_MISS-1:0] stage1_join;
  logic [  L1_MISS-1:0] stage1_alloc;
  logic [  L1_MISS-1:0] stage1_dest;

  // The match of the request in the response cycle is taken from the entry
  // states after the edge in its request cycle, so that the fast request and
  // the drain of a joining miss depend on flops and a few gates.
  assign next_match = live_next & (match0 | (same_stage1 ? stage1_dest : '0));
  assign next_free  = ~live_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_matched_q    <= 1'b0;
      stage1_match_q      <= '0;
      stage1_has_free_q   <= 1'b1;
      stage1_next_index_q <= '0;
    end else begin
      if (lookup_valid) begin
        stage1_matched_q <= |next_match;
        stage1_match_q   <= next_match;
      end
      stage1_has_free_q   <= |next_free;
      stage1_next_index_q <= index_of(highest_of(next_free));
    end
  end

  assign stage1_match     = stage1_match_q;

  // The new miss takes the highest free entry, so that its entry depends on
  // the entry states alone.
  assign stage1_next_free = highest_of(~live);
  assign stage1_can_queue = stage1_matched_q || stage1_has_free_q;
  assign stage1_allocates = stage1_miss && !stage1_matched_q && stage1_has_free_q;
  assign stage1_join      = stage1_miss ? stage1_match : '0;
  assign stage1_alloc     = stage1_allocates ? stage1_next_free : '0;
  assign stage1_dest      = stage1_join | stage1_alloc;

  logic [N_TAGS-1:0] stage1_tag_bit;

  assign stage1_tag_bit = {{(N_TAGS - 1) {1'b0}}, 1'b1} << stage1_tag;

  // ---------------------------------------------------------------------------
  // Slice request ports
  // ---------------------------------------------------------------------------
  logic                port_fast_any;
  logic [N_SLICES-1:0] port_valid;
  logic [ L1_MISS-1:0] entry_oldest;
  logic [ L1_MISS-1:0] entry_presented;
  logic [ L1_MISS-1:0] entry_ready;
  logic [ L1_MISS-1:0] entry_granted;
  logic [ L1_MISS-1:0] entry_load_now;

  sst_l1_miss_ports #(
      .L1_ID   (L1_ID),
      .N_SLICES(N_SLICES)
  ) u_ports (
      .clk              (clk),
      .rst_n            (rst_n),
      .entry_live       (live),
      .entry_queued     (queued_q),
      .entry_present    (present),
      .entry_older      (older_q),
      .entry_slice_id   (slice_q),
      .entry_vpn        (vpn_q),
      .entry_ctx        (ctx_q),
      .entry_attr       (send_attr_q),
      .stage1_allocates (stage1_allocates),
      .stage1_next_free (stage1_next_free),
      .stage1_next_index(stage1_next_index_q),
      .stage1_vpn       (stage1_vpn),
      .stage1_ctx       (stage1_ctx),
      .stage1_attr      (stage1_attr),
      .stage1_slice     (stage1_slice),
      .l1_xbar_req_valid(l1_xbar_req_valid),
      .l1_xbar_req      (l1_xbar_req),
      .xbar_l1_req_ready(xbar_l1_req_ready),
      .port_fast_any    (port_fast_any),
      .port_valid       (port_valid),
      .entry_oldest     (entry_oldest),
      .entry_presented  (entry_presented),
      .entry_ready      (entry_ready),
      .entry_granted    (entry_granted),
      .entry_load_now   (entry_load_now)
  );

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------
  logic      [L1_MISS-1:0] drain_grant;
  logic                    drain_valid;
  logic                    drain_drop;
  logic      [ N_TAGS-1:0] drain_remaining;
  sst_attr_t               drain_resend_attr;
  logic                    drain_cpl_valid;
  logic      [L1_MISS-1:0] holder_send;
  logic      [L1_MISS-1:0] holder_wait;

  // an entry sends when its request is granted, on the fast path included
  assign holder_send = entry_granted;

  sst_l1_miss_drain #(
      .N_ENTRIES(N_ENTRIES)
  ) u_drain (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ad_enable             (cfg.hw_ad_enable),
      .entry_landed          (landed),
      .entry_result          (land_q),
      .entry_vpn             (vpn_q),
      .entry_ctx             (ctx_q),
      .entry_send_attr       (send_attr_q),
      .entry_waiters         (waiters_q),
      .entry_replace         (replace_q),
      .entry_hit_index       (hit_index_q),
      .tag_attr              (tag_attr_q),
      .stage1_miss           (stage1_miss),
      .stage1_match_predicted(stage1_match_q),
      .stage1_tag_bit        (stage1_tag_bit),
      .drain_grant           (drain_grant),
      .drain_valid           (drain_valid),
      .drain_drop            (drain_drop),
      .drain_remaining       (drain_remaining),
      .drain_resend_attr     (drain_resend_attr),
      .drain_cpl_valid       (drain_cpl_valid),
      .l1_core_cpl_valid     (l1_core_cpl_valid),
      .l1_core_cpl           (l1_core_cpl),
      .fill_valid            (fill_valid),
      .fill_replace          (fill_replace),
      .fill_index            (fill_index),
      .fill_vpn              (fill_vpn),
      .fill_ctx              (fill_ctx),
      .fill_leaf             (fill_leaf),
      .ring_msg_valid        (ring_msg_valid),
      .ring_msg              (ring_msg),
      .ring_retire           (ring_retire),
      .desc_active           (desc_active),
      .desc_fence            (desc_fence),
      .desc_arrive           (desc_arrive),
      .desc_overwrite        (desc_overwrite),
      .desc_evict_fence      (desc_evict_fence),
      .holder_send           (holder_send),
      .holder_wait           (holder_wait)
  );

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  logic [L1_MISS-1:0][L1_MISS-1:0] older_next;

  // a new entry is the youngest
  always_comb begin
    older_next = older_q;
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      if (stage1_alloc[entry]) begin
        for (int unsigned other = 0; other < L1_MISS; other++) begin
          older_next[other][entry] = 1'b0;
          older_next[entry][other] = (other != entry);
        end
      end
    end
  end

  // The state without a grant is prepared first, and the ready of the
  // entry's slice picks between it and the state after a grant.
  miss_state_e state_stall  [L1_MISS];
  miss_state_e state_granted[L1_MISS];
  miss_state_e state_next   [L1_MISS];

  always_comb begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      state_stall[entry] = state_q[entry];
      case (state_q[entry])
        MISS_IDLE: begin
          if (stage1_alloc[entry]) state_stall[entry] = port_fast_any ? MISS_PRESENT : MISS_QUEUED;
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
            state_stall[entry] = (drain_remaining == '0) ? MISS_IDLE : MISS_QUEUED;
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
      live_next[entry] = (state_stall[entry] != MISS_IDLE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
        state_q[entry] <= MISS_IDLE;
      end
      waiters_q <= '0;
      older_q   <= '0;
      queued_q  <= '0;
      replace_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin

        // waiters
        if (stage1_alloc[entry]) begin
          waiters_q[entry] <= stage1_tag_bit;
        end else if (drain_grant[entry]) begin
          waiters_q[entry] <= drain_remaining;
        end else if (stage1_join[entry]) begin
          waiters_q[entry] <= waiters_q[entry] | stage1_tag_bit;
        end

        // A slow miss records the array entry it hit, so that its fill
        // rewrites that entry rather than adding a copy of the page.
        if (stage1_alloc[entry] || (stage1_join[entry] && stage1_slow)) begin
          replace_q[entry] <= stage1_slow;
        end

        state_q[entry]  <= state_next[entry];
        queued_q[entry] <= queued_next[entry];
      end
      older_q <= older_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry payload and tag table
  // ---------------------------------------------------------------------------
  // A new miss writes its fields into the entry it would take before that
  // entry is known to be allocated, which is harmless because an idle entry's
  // fields are never read.
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      if (stage1_miss && stage1_next_free[entry]) begin
        vpn_q[entry]       <= stage1_vpn;
        ctx_q[entry]       <= stage1_ctx;
        slice_q[entry]     <= stage1_slice;
        send_attr_q[entry] <= stage1_attr;
      end else if (drain_grant[entry] && !drain_drop) begin
        send_attr_q[entry] <= drain_resend_attr;
      end
      if (stage1_slow && (stage1_next_free[entry] || stage1_join[entry])) begin
        hit_index_q[entry] <= stage1_hit_index;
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
