// =============================================================================
// tb_l1.sv : L1 TLB unit testbench with reference model
// =============================================================================

module tb_l1
  import sst_pkg::*;
#(
    parameter int unsigned N_SLICES  = 4,
    parameter int unsigned L1_ID     = 1,
    parameter int unsigned N_ENTRIES = L1_ENTRIES
);

  import sst_ref_pkg::sst_ref_slice_of;

  // even L1 ids serve instruction fetch
  localparam bit INSTRUCTION = (L1_ID % 2 == 0);
  localparam int unsigned N_CONTEXTS = 7;
  localparam int unsigned BULK_PAGES = N_ENTRIES + 32;
  localparam longint RANDOM_RUN = 200000;

  // the slice answers a hit in the third cycle after its grant
  localparam int unsigned SLICE_HIT_DELAY = 3;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  sst_cfg_t                        cfg;
  logic                            core_l1_req_valid;
  sst_lookup_req_t                 core_l1_req;
  logic                            l1_core_req_ready;
  logic                            l1_core_rsp_valid;
  sst_lookup_rsp_t                 l1_core_rsp;
  logic                            l1_core_cpl_valid;
  sst_completion_t                 l1_core_cpl;
  logic            [ N_SLICES-1:0] l1_xbar_req_valid;
  sst_l2_req_t     [ N_SLICES-1:0] l1_xbar_req;
  logic            [ N_SLICES-1:0] xbar_l1_req_ready;
  logic            [  L1_MISS-1:0] xbar_l1_land_valid;
  sst_l2_rsp_t     [  L1_MISS-1:0] xbar_l1_land;
  logic                            ring_l1_msg_valid;
  sst_inval_msg_t                  ring_l1_msg;
  logic            [MAX_CORES-1:0] ring_retire;
  logic            [MAX_CORES-1:0] table_desc_active;
  sst_fence_t      [MAX_CORES-1:0] table_desc_fence;
  logic            [MAX_CORES-1:0] table_desc_arrive;
  logic            [MAX_CORES-1:0] table_desc_overwrite;
  sst_fence_t                      table_desc_evict;

  // the node's descriptor table, which sst_top places beside each L1 pair
  sst_fence_table u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .arrive_valid    (ring_l1_msg_valid),
      .arrive_msg      (ring_l1_msg),
      .retire          (ring_retire),
      .desc_active     (table_desc_active),
      .desc_fence      (table_desc_fence),
      .desc_arrive     (table_desc_arrive),
      .desc_overwrite  (table_desc_overwrite),
      .desc_evict_fence(table_desc_evict)
  );

  sst_l1_tlb #(
      .L1_ID    (L1_ID),
      .N_SLICES (N_SLICES),
      .N_ENTRIES(N_ENTRIES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .core_l1_req_valid (core_l1_req_valid),
      .core_l1_req       (core_l1_req),
      .l1_core_req_ready (l1_core_req_ready),
      .l1_core_rsp_valid (l1_core_rsp_valid),
      .l1_core_rsp       (l1_core_rsp),
      .l1_core_cpl_valid (l1_core_cpl_valid),
      .l1_core_cpl       (l1_core_cpl),
      .l1_xbar_req_valid (l1_xbar_req_valid),
      .l1_xbar_req       (l1_xbar_req),
      .xbar_l1_req_ready (xbar_l1_req_ready),
      .xbar_l1_land_valid(xbar_l1_land_valid),
      .xbar_l1_land      (xbar_l1_land),
      .ring_l1_msg_valid (ring_l1_msg_valid),
      .ring_l1_msg       (ring_l1_msg),
      .ring_retire       (ring_retire),
      .table_l1_desc_active   (table_desc_active),
      .table_l1_desc_fence    (table_desc_fence),
      .table_l1_desc_arrive   (table_desc_arrive),
      .table_l1_desc_overwrite(table_desc_overwrite),
      .table_l1_desc_evict    (table_desc_evict)
  );

  // ===========================================================================
  // Types
  // ===========================================================================
  // An entry is marked evictable once a fill may have replaced it, because
  // the specification does not fix which entry a fill into a full array takes.
  typedef struct {
    logic [VPN_W-1:0] vpn;
    sst_ctx_t         ctx;
    sst_leaf_t        leaf;
    bit               evictable;
  } model_entry_t;

  typedef struct {
    int               context_index;
    logic [VPN_W-1:0] base;
    sst_level_e       level;
    sst_level_e       s1_level;
    logic [PPN_W-1:0] ppn;
    logic [PPN_W-1:0] gppn;
    sst_perm_t        s1_perm;
    sst_perm_t        g_perm;
    logic [VPN_W-1:0] offsets[2];
    int               offset_count;
    bit               bulk;
    bit               g_fault;
    bit               pte_read_only;
    bit               napot;
    bit               s1_napot;
    bit               g_napot;
    sst_pbmt_e        s1_pbmt;
    sst_pbmt_e        g_pbmt;
    bit               table_pbmt;
  } mapping_t;

  typedef struct {
    logic [VPN_W-1:0]      vpn;
    sst_ctx_t              ctx;
    logic [SLICE_ID_W-1:0] slice;
    logic [N_TAGS-1:0]     waiters;
    int                    entry;
    bit                    awaiting;
    longint                eligible_min;
    longint                eligible_max;
    longint                seq;
    longint                first_eligible;
    bit                    shown;
    bit                    sent;
    bit                    landed;
    sst_result_t           result;
    longint                land_cycle;
    bit                    land_ad_enable;
    longint                send_cycle;
    model_entry_t          identity;
    logic [MAX_CORES-1:0]  watched;
    bit                    covered;
    bit                    lost;
    longint                hold_until;
    bit                    targeted;
    sst_attr_t             sent_attr;
    bit                    table_flag;
  } group_t;

  typedef struct {
    bit               valid;
    logic [TAG_W-1:0] tag;
    logic [VA_W-1:0]  va;
    logic [VPN_W-1:0] vpn;
    sst_attr_t        attr;
    sst_ctx_t         ctx;
    sst_fault_e       address_fault;
    bit               hit;
    model_entry_t     hit_entry;
    bit               hit_may_drop;
    bit               ad_enable;
    longint           cycle;
  } pending_t;

  typedef struct {
    bit               idle;
    logic [VA_W-1:0]  va;
    sst_attr_t        attr;
    sst_ctx_t         ctx;
    bit               pin;
    logic [TAG_W-1:0] tag;
  } directed_t;

  typedef struct {
    int          entry;
    longint      due;
    sst_l2_rsp_t rsp;
  } landing_t;

  typedef struct {
    longint     due;
    sst_fence_t fence;
  } timed_fence_t;

  // ===========================================================================
  // Test state
  // ===========================================================================
  sst_ctx_t contexts[N_CONTEXTS];
  mapping_t maps[$];
  model_entry_t model_array[$];
  group_t groups[$];
  landing_t landings[$];
  directed_t directed_q[$];
  sst_fence_t fence_q[$];
  timed_fence_t timed_fence_q[$];

  // shootdown issuers as seen by this node
  longint issuer_arrive[MAX_CORES];
  longint issuer_retire[MAX_CORES];
  sst_fence_t issuer_fence[MAX_CORES];
  int retire_min;
  int retire_max;
  sst_lookup_status_e last_status[logic [$bits(sst_ctx_t)+VPN_W-1:0]];
  bit last_sure[logic [$bits(sst_ctx_t)+VPN_W-1:0]];

  bit tag_busy[N_TAGS];
  sst_attr_t tag_attr[N_TAGS];
  longint tag_join_min[N_TAGS];
  longint tag_join_max[N_TAGS];
  longint tag_cycle[N_TAGS];
  bit tag_slow[N_TAGS];

  pending_t pending_q;
  pending_t pending_now;
  longint cycle;
  bit loose;

  // stimulus knobs
  bit random_enable;
  int request_pct;
  int ready_pct;
  int retry_pct;
  int fault_pct;
  int fence_pct;
  int target_fence_pct;
  int delay_min;
  int delay_max;
  int bad_address_pct;
  bit bulk_enable;
  longint budget_tag_cycle;
  int budget_tag;
  int budget_cycles;
  int budget_seen;
  bit retry_once;
  logic [VPN_W-1:0] retry_once_vpn;
  longint retry_land_cycle;
  logic [VPN_W-1:0] watch_place_vpn;
  longint watch_place_cycle;
  int case_failures;

  // next-cycle inputs, applied on the falling edge
  logic next_req_valid;
  sst_lookup_req_t next_req;
  logic [N_SLICES-1:0] next_ready;
  logic [L1_MISS-1:0] next_land_valid;
  sst_l2_rsp_t [L1_MISS-1:0] next_land;
  logic next_inval_valid;
  sst_inval_msg_t next_inval;
  logic [MAX_CORES-1:0] next_retire;

  // coverage counters
  int cover_hit;
  int cover_hit_run;
  int cover_hit_run_max;
  int cover_miss;
  int cover_join;
  int cover_retry;
  int cover_fault_hit;
  int cover_slow;
  int cover_stay;
  int cover_ad_denied_page;
  int cover_ad_denied_guest;
  int cover_ad_denied_stay;
  int cover_ad_unchecked_stay;
  int cover_ad_denied_off;
  int cover_ad_denied_cleared;
  int cover_ad_denied_restored;
  int cover_resend;
  int cover_fast;
  int cover_budget;
  int cover_guest_cpl;
  int cover_page_cpl;
  int cover_result_fault;
  int cover_land_retry;
  int cover_fence_kind[7];
  int cover_fence_fill;
  int cover_fence_removed;
  int cover_address_fault;
  int cover_reset_first;
  int cover_loose_hit;
  int cover_evict;
  int room_flushes;
  int cover_full;
  int cover_drain_join;
  int cover_guest_ad;
  int cover_slow_drain_join;
  int cover_slow_fast;
  int cover_request_drain_store;
  int cover_in_place;
  int cover_slow_ad_disabled;
  int cover_dirty_fault_hit;
  int cover_switch_outstanding;
  int copies_max;
  bit copy_watch;
  bit stream_watch;
  longint stream_fill_cycle;
  int stream_late;
  int dirty_pages[2];
  int cover_plain_drain_join;
  sst_fault_e plain_join_verdict;
  sst_fault_e slow_join_verdict;
  int cover_fast_blocked;
  int cover_presented;
  int cover_requeue_slow;
  longint group_seq;
  int cover_vs_denied;
  int cover_vs_permitted;
  int cover_send_in_arrival;
  int cover_drop_later;
  int cover_drop_fault;
  int cover_keep_watched;
  int cover_resend_after_retire;
  int cover_arrivals;
  int cover_hit_in_arrival;
  int cover_napot_other_page;
  int cover_hit_typed;
  int cover_pbmt_hit_fault;
  int cover_table_slow;
  int cover_g_pbmt_slow;
  int cover_g_pbmt_cpl;
  int cover_cpl_typed;
  int cover_enable_stay;
  int cover_enable_keep;
  int cover_piece_fill;
  int cover_napot_fill;
  int cover_napot_fence;
  int cover_napot_drop;
  int cover_piece_answer;
  int piece_pct;

  // landing of a denied A/D walk whose enable window is swept
  bit ad_switch_watch;
  logic [VPN_W-1:0] ad_switch_vpn;
  longint ad_switch_due;

  // grant order of the slice requests
  bit order_watch;
  logic [VPN_W-1:0] order_granted[$];

  task automatic fail(string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  // ===========================================================================
  // Reference rules
  // ===========================================================================
  function automatic sst_ctx_t model_normalize(sst_ctx_t raw);
    sst_ctx_t result;
    result = raw;
    if (!raw.virt) begin
      result.g_mode = MODE_BARE;
      result.vmid   = '0;
      result.g_root = '0;
    end
    if (result.s1_mode == MODE_BARE) begin
      result.asid    = '0;
      result.s1_root = '0;
    end
    if (result.g_mode == MODE_BARE) result.g_root = '0;
    return result;
  endfunction

  function automatic logic [VPN_W-1:0] page_of(logic [VPN_W-1:0] vpn, sst_level_e level);
    return vpn >> (9 * int'(level));
  endfunction

  // page-number bits below a page of the given size, a NAPOT page being 64 KiB
  function automatic int span_bits(sst_level_e level, bit napot);
    return napot ? 4 : 9 * int'(level);
  endfunction

  function automatic logic [VPN_W-1:0] range_of(logic [VPN_W-1:0] vpn, sst_level_e level, bit napot);
    return vpn >> span_bits(level, napot);
  endfunction

  // effective type: the VS-stage PBMT over the G-stage PBMT over the PMA
  function automatic sst_pbmt_e model_mem_type(sst_leaf_t leaf);
    if (leaf.s1_pbmt != PBMT_PMA) return leaf.s1_pbmt;
    return leaf.g_pbmt;
  endfunction

  function automatic bit g_enable(sst_attr_t attr, sst_ctx_t ctx);
    return attr.g_pbmte && g_active(ctx);
  endfunction

  function automatic bit g_active(sst_ctx_t ctx);
    return ctx.virt && ctx.g_mode != MODE_BARE;
  endfunction

  function automatic bit kind_ok(sst_access_e access, sst_perm_t perm, bit mxr);
    case (access)
      ACCESS_STORE: return perm.w;
      ACCESS_FETCH: return perm.x;
      default:      return perm.r || (mxr && perm.x);
    endcase
  endfunction

  function automatic sst_fault_e model_verdict(sst_attr_t attr, sst_ctx_t ctx, sst_leaf_t leaf);
    bit s1_pass;
    bit g_pass;
    bit priv_pass;
    s1_pass = 1'b1;
    g_pass  = 1'b1;
    if (ctx.s1_mode != MODE_BARE) begin
      if (attr.priv == PRIV_U) priv_pass = leaf.s1_perm.u;
      else priv_pass = !leaf.s1_perm.u || (attr.s1_sum && attr.access != ACCESS_FETCH);
      s1_pass = priv_pass && kind_ok(attr.access, leaf.s1_perm, attr.s1_mxr);
      if (leaf.s1_pbmt != PBMT_PMA && !attr.s1_pbmte) s1_pass = 1'b0;
    end
    if (g_active(ctx)) begin
      g_pass = leaf.g_perm.u && kind_ok(attr.access, leaf.g_perm, attr.g_mxr);
      if (leaf.g_pbmt != PBMT_PMA && !attr.g_pbmte) g_pass = 1'b0;
    end
    if (!s1_pass) return FAULT_PAGE;
    if (!g_pass) return FAULT_GUEST_PAGE;
    return FAULT_NONE;
  endfunction

  function automatic sst_leaf_t s1_leaf(sst_perm_t s1_perm);
    sst_leaf_t leaf;
    leaf         = '0;
    leaf.s1_perm = s1_perm;
    return leaf;
  endfunction

  // The first-stage leaf PBMT is checked with the permissions, ahead of the
  // A/D write and the final G stage.
  function automatic bit first_stage_denied(sst_attr_t attr, sst_ctx_t ctx, sst_perm_t s1_perm,
                                            sst_pbmt_e s1_pbmt);
    sst_ctx_t  first_stage;
    sst_leaf_t leaf;
    first_stage      = ctx;
    first_stage.virt = 1'b0;
    leaf             = s1_leaf(s1_perm);
    leaf.s1_pbmt     = s1_pbmt;
    return model_verdict(attr, first_stage, leaf) == FAULT_PAGE;
  endfunction

  // Answer of one waiter to a walk made for another access, in the order of
  // the privileged architecture: first stage, the VS-stage A/D write, then
  // the final G stage. stays is set when the walk did not decide the
  // waiter's answer, so the waiter must be sent again.
  function automatic sst_fault_e waiter_verdict(sst_attr_t attr, sst_ctx_t ctx, sst_result_t result,
                                                output bit stays);
    sst_fault_e verdict;
    bit         s1_denied;
    bit         s1_needs_ad;
    stays       = 1'b0;
    s1_denied   = ctx.s1_mode != MODE_BARE && first_stage_denied(attr, ctx, result.leaf.s1_perm,
                                                                     result.leaf.s1_pbmt);
    s1_needs_ad = !s1_ad_pass(attr.access, ctx, result.leaf);

    // A/D write denied by the G stage
    if (result.fault == FAULT_GUEST_PAGE && result.fault_implicit && result.ad_write_checked) begin
      if (s1_denied || (!cfg.hw_ad_enable && s1_needs_ad)) return FAULT_PAGE;
      stays = !s1_needs_ad;
      return FAULT_GUEST_PAGE;
    end

    // final G-stage fault
    if (result.fault == FAULT_GUEST_PAGE && !result.fault_implicit && ctx.s1_mode != MODE_BARE) begin
      if (s1_denied || (!cfg.hw_ad_enable && s1_needs_ad)) return FAULT_PAGE;
      stays = cfg.hw_ad_enable && s1_needs_ad && !result.ad_write_checked;
      return FAULT_GUEST_PAGE;
    end
    if (result.fault != FAULT_NONE) return result.fault;

    // leaf
    verdict = model_verdict(attr, ctx, result.leaf);
    if (verdict == FAULT_GUEST_PAGE && s1_needs_ad) begin
      if (!cfg.hw_ad_enable) return FAULT_PAGE;
      stays = !result.ad_write_checked;
    end else if (verdict == FAULT_NONE && (s1_needs_ad || !g_ad_pass(attr.access, ctx, result.leaf))) begin
      if (cfg.hw_ad_enable) stays = 1'b1;
      else verdict = s1_needs_ad ? FAULT_PAGE : FAULT_GUEST_PAGE;
    end
    return verdict;
  endfunction

  function automatic bit s1_ad_pass(sst_access_e access, sst_ctx_t ctx, sst_leaf_t leaf);
    if (ctx.s1_mode == MODE_BARE) return 1'b1;
    return leaf.s1_perm.a && (access != ACCESS_STORE || leaf.s1_perm.d);
  endfunction

  function automatic bit g_ad_pass(sst_access_e access, sst_ctx_t ctx, sst_leaf_t leaf);
    if (!g_active(ctx)) return 1'b1;
    return leaf.g_perm.a && (access != ACCESS_STORE || leaf.g_perm.d);
  endfunction

  function automatic sst_fault_e address_check(logic [VA_W-1:0] va, sst_ctx_t ctx);
    case (ctx.s1_mode)
      MODE_SV39: if ($signed(va) != $signed({{25{va[38]}}, va[38:0]})) return FAULT_PAGE;
      MODE_SV48: if ($signed(va) != $signed({{16{va[47]}}, va[47:0]})) return FAULT_PAGE;
      default: begin
        if (ctx.virt && ctx.g_mode == MODE_SV39 && (va >> 41) != 0) return FAULT_GUEST_PAGE;
        if (ctx.virt && ctx.g_mode == MODE_SV48 && (va >> 50) != 0) return FAULT_GUEST_PAGE;
      end
    endcase
    return FAULT_NONE;
  endfunction

  function automatic bit same_space(sst_ctx_t a, sst_ctx_t b);
    return a.virt == b.virt && a.s1_mode == b.s1_mode && a.g_mode == b.g_mode && a.vmid == b.vmid;
  endfunction

  function automatic bit entry_matches(model_entry_t entry, logic [VPN_W-1:0] vpn, sst_ctx_t ctx);
    return same_space(entry.ctx, ctx) && (entry.ctx.asid == ctx.asid || entry.leaf.s1_perm.g) &&
        range_of(entry.vpn, entry.leaf.level, entry.leaf.napot)
        == range_of(vpn, entry.leaf.level, entry.leaf.napot);
  endfunction

  function automatic bit entries_overlap(model_entry_t a, model_entry_t b);
    int wide;
    wide = span_bits(a.leaf.level, a.leaf.napot);
    if (span_bits(b.leaf.level, b.leaf.napot) > wide) wide = span_bits(b.leaf.level, b.leaf.napot);
    return same_space(a.ctx, b.ctx) && (a.ctx.asid == b.ctx.asid || a.leaf.s1_perm.g || b.leaf.s1_perm.g)
        && (a.vpn >> wide) == (b.vpn >> wide);
  endfunction

  function automatic bit fence_covers(sst_fence_t fence, model_entry_t entry);
    bit scope;
    bit asid_match;
    bit va_match;
    scope = fence.virt ? (entry.ctx.virt && entry.ctx.vmid == fence.vmid) : !entry.ctx.virt;
    asid_match = entry.ctx.asid == fence.asid && !entry.leaf.s1_perm.g;
    va_match = range_of(entry.vpn, entry.leaf.s1_level, entry.leaf.s1_napot) ==
        range_of(fence.addr[VPN_W+11:12], entry.leaf.s1_level, entry.leaf.s1_napot);
    case (fence.kind)
      FENCE_VS_VA_ASID: return scope && asid_match && va_match;
      FENCE_VS_ASID:    return scope && asid_match;
      FENCE_VS_VA:      return scope && va_match;
      FENCE_VS_ALL:     return scope;
      FENCE_G_GPA:      return entry.ctx.virt && (fence.all_vmids || entry.ctx.vmid == fence.vmid);
      FENCE_G_VMID:     return entry.ctx.virt && entry.ctx.vmid == fence.vmid;
      FENCE_G_ALL:      return entry.ctx.virt;
      default:          return 1'b0;
    endcase
  endfunction

  // The request of a miss entry before its result: non-global, not NAPOT and
  // of the widest first-stage leaf of its modes (1 GiB for Sv39, and for a
  // G stage alone over Sv39x4).
  function automatic model_entry_t request_identity(logic [VPN_W-1:0] vpn, sst_ctx_t ctx);
    model_entry_t entry;
    bit           sv39;
    entry     = '{default: '0};
    entry.vpn = vpn;
    entry.ctx = ctx;
    sv39 = ctx.s1_mode == MODE_SV39 || (ctx.virt && ctx.s1_mode == MODE_BARE && ctx.g_mode == MODE_SV39);
    entry.leaf.s1_level  = sv39 ? LEVEL_1G : LEVEL_512G;
    entry.leaf.s1_napot  = 1'b0;
    entry.leaf.s1_perm.g = 1'b0;
    return entry;
  endfunction

  function automatic logic [PPN_W-1:0] ppn_for(logic [PPN_W-1:0] ppn, logic [VPN_W-1:0] vpn,
                                               sst_level_e level, bit napot);
    logic [PPN_W-1:0] low;
    low = (PPN_W'(1) << span_bits(level, napot)) - 1;
    return (ppn & ~low) | (PPN_W'(vpn) & low);
  endfunction

  // ===========================================================================
  // Page-table world
  // ===========================================================================
  function automatic sst_ctx_t make_ctx(bit virt, sst_mode_e s1_mode, int asid, sst_mode_e g_mode,
                                        int vmid, int root);
    sst_ctx_t ctx;
    ctx.virt    = virt;
    ctx.s1_mode = s1_mode;
    ctx.asid    = ASID_W'(asid);
    ctx.s1_root = PPN_W'(root);
    ctx.g_mode  = g_mode;
    ctx.vmid    = VMID_W'(vmid);
    ctx.g_root  = PPN_W'(root + 1000);
    return ctx;
  endfunction

  // canonical 38-bit VPN for a raw page number in a context
  function automatic logic [VPN_W-1:0] vpn_in(int context_index, longint raw);
    logic [VPN_W-1:0] vpn;
    vpn = VPN_W'(raw);
    case (contexts[context_index].s1_mode)
      MODE_SV39: vpn = {{11{vpn[26]}}, vpn[26:0]};
      MODE_SV48: vpn = {{2{vpn[35]}}, vpn[35:0]};
      default:   vpn = vpn;
    endcase
    return vpn;
  endfunction

  function automatic logic [VA_W-1:0] va_of(sst_ctx_t ctx, logic [VPN_W-1:0] vpn, int offset);
    logic [VA_W-1:0] va;
    va = {14'b0, vpn, 12'(offset)};
    if (ctx.s1_mode == MODE_SV39) va[63:39] = {25{va[38]}};
    if (ctx.s1_mode == MODE_SV48) va[63:48] = {16{va[47]}};
    return va;
  endfunction

  function automatic sst_perm_t random_s1_perm();
    sst_perm_t perm;
    perm.r = ($urandom_range(0, 9) != 0);
    perm.w = perm.r && ($urandom_range(0, 1) != 0);
    perm.x = ($urandom_range(0, 2) == 0) || !perm.r;
    perm.u = ($urandom_range(0, 3) == 0);
    perm.g = 1'b0;
    perm.a = ($urandom_range(0, 6) != 0);
    perm.d = perm.a && ($urandom_range(0, 1) != 0);
    return perm;
  endfunction

  function automatic sst_perm_t random_g_perm();
    sst_perm_t perm;
    perm.r = ($urandom_range(0, 19) != 0);
    perm.w = perm.r && ($urandom_range(0, 3) != 0);
    perm.x = ($urandom_range(0, 1) != 0);
    perm.u = ($urandom_range(0, 14) != 0);
    perm.g = 1'b0;
    perm.a = ($urandom_range(0, 9) != 0);
    perm.d = perm.a && ($urandom_range(0, 2) != 0);
    return perm;
  endfunction

  function automatic void add_mapping(int context_index, longint raw, sst_level_e s1_level,
                                      longint offset_a, longint offset_b, int offset_count,
                                      bit bulk);
    mapping_t map;
    int       combined;
    map.context_index = context_index;
    map.base          = vpn_in(context_index, raw);
    map.s1_level      = s1_level;
    combined          = int'(s1_level);
    if (g_active(contexts[context_index])) combined = $urandom_range(0, int'(s1_level));
    map.level        = sst_level_e'(combined);
    map.ppn          = PPN_W'({$urandom_range(1, 32'hffff), 20'h0}) << (9 * combined);
    map.ppn          = map.ppn & {{8{1'b0}}, {36{1'b1}}};
    map.gppn         = PPN_W'({$urandom_range(1, 32'hfff), 24'h0});
    map.s1_perm      = random_s1_perm();
    map.g_perm       = random_g_perm();
    map.offsets[0]   = VPN_W'(offset_a);
    map.offsets[1]   = VPN_W'(offset_b);
    map.offset_count = offset_count;
    map.bulk         = bulk;
    map.g_fault      = 1'b0;
    map.pte_read_only = g_active(contexts[context_index]) && contexts[context_index].s1_mode != MODE_BARE
        && ($urandom_range(0, 3) == 0);
    map.napot      = 1'b0;
    map.s1_napot   = 1'b0;
    map.g_napot    = 1'b0;
    map.s1_pbmt    = PBMT_PMA;
    map.g_pbmt     = PBMT_PMA;
    map.table_pbmt = 1'b0;
    if (contexts[context_index].s1_mode != MODE_BARE && $urandom_range(0, 3) == 0)
      map.s1_pbmt = sst_pbmt_e'($urandom_range(1, 2));
    if (g_active(contexts[context_index]) && $urandom_range(0, 3) == 0)
      map.g_pbmt = sst_pbmt_e'($urandom_range(1, 2));
    maps.push_back(map);
  endfunction

  // A mapping with a NAPOT form in either stage. level and napot give the
  // combined size, and the G-stage leaf is the NAPOT page when only the
  // combined size is 64 KiB.
  function automatic int add_napot(int context_index, longint raw, sst_level_e s1_level, bit s1_napot,
                                   sst_level_e level, bit napot, longint offset_b);
    add_mapping(context_index, raw, s1_level, 0, offset_b, 2, 1'b0);
    maps[maps.size()-1].level    = level;
    maps[maps.size()-1].napot    = napot;
    maps[maps.size()-1].s1_napot = s1_napot;
    maps[maps.size()-1].g_napot  = napot && !s1_napot;
    maps[maps.size()-1].ppn      = PPN_W'({$urandom_range(1, 32'hffff), 20'h0});
    maps[maps.size()-1].s1_perm  = '{r: 1, w: 1, x: 1, u: 0, g: 0, a: 1, d: 1};
    maps[maps.size()-1].g_perm   = '{r: 1, w: 1, x: 1, u: 1, g: 0, a: 1, d: 1};
    maps[maps.size()-1].pte_read_only = 1'b0;
    return maps.size() - 1;
  endfunction

  function automatic int context_of(sst_ctx_t normalized);
    for (int index = 0; index < N_CONTEXTS; index++) begin
      if (model_normalize(contexts[index]) == normalized) return index;
    end
    return -1;
  endfunction

  function automatic int world_find(logic [VPN_W-1:0] vpn, sst_ctx_t normalized);
    int context_index;
    context_index = context_of(normalized);
    foreach (maps[index]) begin
      sst_ctx_t owner;
      int       span;
      owner = model_normalize(contexts[maps[index].context_index]);
      span  = span_bits(maps[index].s1_level, maps[index].s1_napot);
      if (span_bits(maps[index].level, maps[index].napot) > span)
        span = span_bits(maps[index].level, maps[index].napot);
      if ((maps[index].context_index == context_index
           || (maps[index].s1_perm.g && same_space(owner, normalized)))
          && (maps[index].base >> span) == (vpn >> span)) begin
        return index;
      end
    end
    return -1;
  endfunction

  // a walk by the slice side: hardware A/D only when its own access is allowed
  function automatic sst_l2_rsp_t respond(sst_l2_req_t request);
    sst_l2_rsp_t             rsp;
    int                      index;
    logic        [VPN_W-1:0] offset;
    bit                      nested;
    rsp = '0;
    if (retry_once && request.vpn == retry_once_vpn) begin
      retry_once = 1'b0;
      rsp.retry  = 1'b1;
      return rsp;
    end
    if ($urandom_range(0, 99) < retry_pct) begin
      rsp.retry = 1'b1;
      return rsp;
    end
    index = world_find(request.vpn, request.ctx);
    if (index < 0) begin
      rsp.result.fault = FAULT_PAGE;
      return rsp;
    end
    offset = request.vpn - maps[index].base;
    nested = g_active(request.ctx) && request.ctx.s1_mode != MODE_BARE;

    // A VS-stage table page with a G-stage PBMT faults on its implicit read
    // under a clear G-stage enable, and flags the result under a set one.
    if (maps[index].table_pbmt && nested && !g_enable(request.attr, request.ctx)) begin
      rsp.result.fault          = FAULT_GUEST_PAGE;
      rsp.result.fault_gpa      = {maps[index].gppn + PPN_W'('h200), 12'h010};
      rsp.result.fault_implicit = 1'b1;
      return rsp;
    end

    // The G stage checks the VS-stage A/D write after the first stage and
    // before the final address, for the walk's own access only.
    if (maps[index].pte_read_only && cfg.hw_ad_enable && !first_stage_denied(
            request.attr, request.ctx, maps[index].s1_perm, maps[index].s1_pbmt
        ) && !s1_ad_pass(
            request.attr.access, request.ctx, s1_leaf(maps[index].s1_perm)
        )) begin
      rsp.result.fault            = FAULT_GUEST_PAGE;
      rsp.result.fault_gpa        = {maps[index].gppn + PPN_W'('h100), 12'h3f8};
      rsp.result.fault_implicit   = 1'b1;
      rsp.result.ad_write_checked = 1'b1;
      rsp.result.leaf.s1_perm     = maps[index].s1_perm;
      rsp.result.leaf.s1_level    = maps[index].s1_level;
      rsp.result.leaf.s1_napot    = maps[index].s1_napot;
      rsp.result.leaf.s1_pbmt     = maps[index].s1_pbmt;
      return rsp;
    end
    rsp.result.ad_write_checked = g_active(request.ctx) && request.ctx.s1_mode != MODE_BARE
        && !maps[index].pte_read_only;

    // a fault of the final G-stage translation carries the VS-stage leaf
    if (maps[index].g_fault) begin
      rsp.result.fault         = FAULT_GUEST_PAGE;
      rsp.result.fault_gpa     = {maps[index].gppn + PPN_W'(offset), 12'b0};
      rsp.result.leaf.s1_perm  = maps[index].s1_perm;
      rsp.result.leaf.s1_level = maps[index].s1_level;
      rsp.result.leaf.s1_napot = maps[index].s1_napot;
      rsp.result.leaf.s1_pbmt  = maps[index].s1_pbmt;
      return rsp;
    end
    if ($urandom_range(0, 99) < fault_pct) begin
      rsp.result.fault            = sst_fault_e'($urandom_range(1, 3));
      rsp.result.fault_gpa        = PA_W'({$urandom(), $urandom()});
      rsp.result.fault_implicit   = $urandom_range(0, 1);
      rsp.result.ad_write_checked = 1'b0;
      if (rsp.result.fault == FAULT_GUEST_PAGE && !rsp.result.fault_implicit) begin
        rsp.result.leaf.s1_perm  = maps[index].s1_perm;
        rsp.result.leaf.s1_level = maps[index].s1_level;
        rsp.result.leaf.s1_napot = maps[index].s1_napot;
        rsp.result.leaf.s1_pbmt  = maps[index].s1_pbmt;
      end
      return rsp;
    end
    rsp.result.leaf.ppn      = maps[index].ppn + PPN_W'(offset);
    rsp.result.leaf.gppn     = maps[index].gppn + PPN_W'(offset);
    rsp.result.leaf.level      = maps[index].level;
    rsp.result.leaf.napot      = maps[index].napot;
    rsp.result.leaf.s1_level   = maps[index].s1_level;
    rsp.result.leaf.s1_napot   = maps[index].s1_napot;
    rsp.result.leaf.g_level    = maps[index].level;
    rsp.result.leaf.g_napot    = maps[index].g_napot;
    rsp.result.leaf.s1_perm    = maps[index].s1_perm;
    rsp.result.leaf.g_perm     = maps[index].g_perm;
    rsp.result.leaf.s1_pbmt    = maps[index].s1_pbmt;
    rsp.result.leaf.g_pbmt     = maps[index].g_pbmt;
    rsp.result.leaf.table_pbmt = maps[index].table_pbmt && nested;

    // An L2 hit on a NAPOT piece answers its own 4 KiB page only.
    if (maps[index].napot && $urandom_range(0, 99) < piece_pct) begin
      rsp.result.leaf.napot       = 1'b0;
      rsp.result.ad_write_checked = 1'b0;
      cover_piece_answer++;
    end
    if (cfg.hw_ad_enable && model_verdict(
            request.attr, request.ctx, rsp.result.leaf
        ) == FAULT_NONE) begin
      if (request.ctx.s1_mode != MODE_BARE) begin
        maps[index].s1_perm.a = 1'b1;
        if (request.attr.access == ACCESS_STORE) maps[index].s1_perm.d = 1'b1;
      end
      if (g_active(request.ctx)) begin
        maps[index].g_perm.a = 1'b1;
        if (request.attr.access == ACCESS_STORE) maps[index].g_perm.d = 1'b1;
      end
      rsp.result.leaf.s1_perm = maps[index].s1_perm;
      rsp.result.leaf.g_perm  = maps[index].g_perm;
    end
    return rsp;
  endfunction

  // ===========================================================================
  // Model state helpers
  // ===========================================================================
  function automatic int group_find(logic [VPN_W-1:0] vpn, sst_ctx_t ctx);
    foreach (groups[index]) begin
      if (groups[index].vpn == vpn && groups[index].ctx == ctx) return index;
    end
    return -1;
  endfunction

  function automatic int group_of_entry(int entry);
    foreach (groups[index]) begin
      if (groups[index].entry == entry) return index;
    end
    return -1;
  endfunction

  // The model holds at least every entry of the array. A fill can only evict
  // when the model holds N_ENTRIES entries after the overlaps are removed, and
  // then any older entry may be the one that left.
  function automatic model_entry_t model_install(logic [VPN_W-1:0] vpn, sst_ctx_t ctx,
                                                 sst_leaf_t leaf, output bit may_evict);
    model_entry_t entry;
    entry.vpn       = vpn;
    entry.ctx       = ctx;
    entry.leaf      = leaf;
    entry.evictable = 1'b0;
    for (int index = model_array.size() - 1; index >= 0; index--) begin
      if (entries_overlap(model_array[index], entry)) model_array.delete(index);
    end
    may_evict = model_array.size() >= N_ENTRIES;
    if (may_evict) begin
      loose = 1'b1;
      cover_evict++;
      foreach (model_array[index]) model_array[index].evictable = 1'b1;
    end
    model_array.push_back(entry);
    return entry;
  endfunction

  task automatic clear_model();
    model_array.delete();
    groups.delete();
    landings.delete();
    for (int tag = 0; tag < N_TAGS; tag++) tag_busy[tag] = 1'b0;
    pending_q.valid   = 1'b0;
    pending_now.valid = 1'b0;
    loose             = 1'b0;
    budget_tag        = -1;
    cpl_due           = 1'b0;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      issuer_arrive[issuer] = -1;
      issuer_retire[issuer] = -1;
    end
    timed_fence_q.delete();
  endtask

  // ===========================================================================
  // Response check
  // ===========================================================================
  task automatic check_response();
    pending_t           p;
    int                 kind;
    bit                 plain_possible;
    bit                 slow_possible;
    int                 group_index;
    sst_lookup_status_e expected;
    p = pending_q;
    if (!p.valid) begin
      if (l1_core_rsp_valid) fail("response without a request");
      return;
    end
    if (!l1_core_rsp_valid) fail("no response one cycle after the request");
    if (l1_core_rsp.tag != p.tag)
      fail($sformatf("response tag %0d, expected %0d", l1_core_rsp.tag, p.tag));
    last_status[{p.ctx, p.vpn}] = l1_core_rsp.status;
    last_sure[{
      p.ctx, p.vpn
    }] = p.address_fault == FAULT_NONE && p.hit && !p.hit_may_drop && !p.hit_entry.evictable;

    // address check first
    if (p.address_fault != FAULT_NONE) begin
      if (l1_core_rsp.status != LOOKUP_FAULT || l1_core_rsp.fault != p.address_fault) begin
        fail($sformatf(
             "address fault expected %s, got %s/%s",
             p.address_fault.name(),
             l1_core_rsp.status.name(),
             l1_core_rsp.fault.name()
             ));
      end
      if (p.address_fault == FAULT_GUEST_PAGE
          && (l1_core_rsp.fault_gpa != p.va[PA_W-1:0] || l1_core_rsp.fault_implicit)) begin
        fail("address guest-page fault GPA");
      end
      tag_busy[p.tag] = 1'b0;
      cover_address_fault++;
      cover_hit_run = 0;
      return;
    end

    // 0 plain miss, 1 hit, 2 page fault, 3 miss path from a hit. The A/D
    // enable counts as sampled in the request cycle, and without hardware
    // updates a missing VS-stage D faults ahead of a G-stage denial.
    // A flagged table page under a clear G-stage enable is met by the walk
    // before the leaf, so it goes to the miss path ahead of every leaf check.
    kind = 0;
    if (p.hit) begin
      sst_fault_e verdict;
      verdict = model_verdict(p.attr, p.ctx, p.hit_entry.leaf);
      if (p.hit_entry.leaf.table_pbmt && !g_enable(p.attr, p.ctx)) kind = 3;
      else if (verdict == FAULT_PAGE) kind = 2;
      else if (!p.ad_enable && !s1_ad_pass(p.attr.access, p.ctx, p.hit_entry.leaf)) kind = 2;
      else if (verdict == FAULT_GUEST_PAGE) kind = 3;
      else if (!s1_ad_pass(p.attr.access, p.ctx, p.hit_entry.leaf)) kind = 3;
      else if (!g_ad_pass(p.attr.access, p.ctx, p.hit_entry.leaf)) kind = 3;
      else kind = 1;
    end
    plain_possible = (kind == 0) || p.hit_may_drop || p.hit_entry.evictable;
    slow_possible  = (kind == 3);

    case (l1_core_rsp.status)
      LOOKUP_HIT: begin
        if (kind != 1) fail($sformatf("unexpected hit (model kind %0d) va %h", kind, p.va));
        if (l1_core_rsp.ppn != ppn_for(
                p.hit_entry.leaf.ppn, p.vpn, p.hit_entry.leaf.level, p.hit_entry.leaf.napot
            ) || l1_core_rsp.level != p.hit_entry.leaf.level
            || l1_core_rsp.napot != p.hit_entry.leaf.napot) begin
          fail($sformatf(
               "hit ppn %h level %0d napot %b, expected %h level %0d napot %b",
               l1_core_rsp.ppn,
               l1_core_rsp.level,
               l1_core_rsp.napot,
               ppn_for(
                   p.hit_entry.leaf.ppn, p.vpn, p.hit_entry.leaf.level, p.hit_entry.leaf.napot
               ),
               p.hit_entry.leaf.level,
               p.hit_entry.leaf.napot
               ));
        end
        if (l1_core_rsp.mem_type != model_mem_type(p.hit_entry.leaf)) begin
          fail($sformatf("hit memory type %s, expected %s", l1_core_rsp.mem_type.name(),
                         model_mem_type(p.hit_entry.leaf).name()));
        end
        if (p.hit_entry.leaf.napot && p.vpn[3:0] != p.hit_entry.vpn[3:0]) cover_napot_other_page++;
        if (model_mem_type(p.hit_entry.leaf) != PBMT_PMA) cover_hit_typed++;
        tag_busy[p.tag] = 1'b0;
        if (ring_l1_msg_valid) cover_hit_in_arrival++;
        cover_hit++;
        cover_hit_run++;
        if (loose) cover_loose_hit++;
        if (cover_hit_run > cover_hit_run_max) cover_hit_run_max = cover_hit_run;
        return;
      end
      LOOKUP_FAULT: begin
        if (kind != 2 || l1_core_rsp.fault != FAULT_PAGE) begin
          fail($sformatf("unexpected fault %s (model kind %0d)", l1_core_rsp.fault.name(), kind));
        end
        tag_busy[p.tag] = 1'b0;
        cover_fault_hit++;
        if (p.hit_entry.leaf.s1_pbmt != PBMT_PMA && !p.attr.s1_pbmte) cover_pbmt_hit_fault++;
        if (p.attr.access == ACCESS_STORE && !p.ad_enable && model_verdict(
                p.attr, p.ctx, p.hit_entry.leaf
            ) == FAULT_NONE) begin
          cover_dirty_fault_hit++;
        end
        cover_hit_run++;
        return;
      end
      default: begin
        if (!plain_possible && !slow_possible) begin
          fail($sformatf("%s where the model expects kind %0d", l1_core_rsp.status.name(), kind));
        end
      end
    endcase
    cover_hit_run = 0;

    // miss queue decision
    group_index = group_find(p.vpn, p.ctx);
    expected = (group_index >= 0 || groups.size() < L1_MISS) ? LOOKUP_MISS : LOOKUP_RETRY;
    if (l1_core_rsp.status != expected) begin
      fail($sformatf(
           "status %s, expected %s (%0d groups)",
           l1_core_rsp.status.name(),
           expected.name(),
           groups.size()
           ));
    end
    if (expected == LOOKUP_RETRY) begin
      tag_busy[p.tag] = 1'b0;
      cover_retry++;
      return;
    end

    cover_miss++;
    if (slow_possible) cover_slow++;
    if (slow_possible && p.hit_entry.leaf.table_pbmt && !g_enable(p.attr, p.ctx)) cover_table_slow++;
    if (slow_possible && g_active(p.ctx) && p.hit_entry.leaf.g_pbmt != PBMT_PMA && !p.attr.g_pbmte)
      cover_g_pbmt_slow++;
    if (slow_possible && !p.ad_enable) cover_slow_ad_disabled++;
    tag_attr[p.tag]     = p.attr;
    tag_cycle[p.tag]    = p.cycle;
    tag_slow[p.tag]     = slow_possible;

    // Plain and slow misses join in their response cycle and are drained
    // with the others from then on.
    tag_join_min[p.tag] = cycle;
    tag_join_max[p.tag] = cycle;
    if (group_index >= 0) begin
      groups[group_index].waiters[p.tag] = 1'b1;
      cover_join++;
    end else begin
      group_t group;
      group.vpn            = p.vpn;
      group.ctx            = p.ctx;
      group.slice          = sst_ref_slice_of(p.vpn, p.ctx.vmid, N_SLICES);
      group.waiters        = '0;
      group.waiters[p.tag] = 1'b1;
      group.entry          = -1;
      group.awaiting       = 1'b1;
      group.eligible_min   = cycle;
      group.eligible_max   = cycle;
      group.seq            = group_seq++;
      group.first_eligible = group.eligible_min;
      group.shown          = 1'b0;
      group.sent           = 1'b0;
      group.landed         = 1'b0;
      group.result         = '0;
      group.land_cycle     = 0;
      group.land_ad_enable = 1'b0;
      group.send_cycle     = -1;
      group.watched        = '0;
      group.covered        = 1'b0;
      group.lost           = 1'b0;
      group.hold_until     = -1;
      group.targeted       = 1'b0;
      group.sent_attr      = '0;
      group.table_flag     = 1'b0;
      if (groups.size() == L1_MISS - 1) cover_full++;
      if (order_watch && p.vpn == watch_place_vpn) watch_place_cycle = cycle;

      // a new miss with nothing queued for its slice is presented at once
      begin
        bit blocked;
        bit unsure;
        blocked = 1'b0;
        unsure  = 1'b0;
        foreach (groups[index]) begin
          if (groups[index].awaiting && groups[index].slice == group.slice) begin
            if (groups[index].eligible_max <= cycle) blocked = 1'b1;
            else if (groups[index].eligible_min <= cycle) unsure = 1'b1;
          end
        end
        if (!blocked && !unsure) begin
          if (!l1_xbar_req_valid[group.slice] || l1_xbar_req[group.slice].vpn != p.vpn
              || l1_xbar_req[group.slice].ctx != p.ctx
              || l1_xbar_req[group.slice].attr != p.attr) begin
            fail($sformatf("new miss not presented on slice %0d in the response cycle", group.slice
                 ));
          end
          cover_fast++;
          if (slow_possible) cover_slow_fast++;
        end

        // an older miss already queued for the slice goes first
        if (blocked && l1_xbar_req_valid[group.slice] && l1_xbar_req[group.slice].vpn == p.vpn
            && l1_xbar_req[group.slice].ctx == p.ctx) begin
          fail($sformatf("new miss presented ahead of a queued miss on slice %0d", group.slice));
        end
        if (blocked) cover_fast_blocked++;
      end
      groups.push_back(group);
    end
  endtask

  // ===========================================================================
  // Request evaluation at the compare cycle
  // ===========================================================================
  task automatic evaluate_request();
    pending_now.address_fault = FAULT_NONE;
    pending_now.valid = 1'b0;
    if (!(core_l1_req_valid && l1_core_req_ready)) return;
    if (tag_busy[core_l1_req.tag]) fail("driver reused a busy tag");
    tag_busy[core_l1_req.tag] = 1'b1;
    pending_now.valid         = 1'b1;
    pending_now.tag           = core_l1_req.tag;
    pending_now.va            = core_l1_req.va;
    pending_now.vpn           = core_l1_req.va[VPN_W+11:12];
    pending_now.attr          = core_l1_req.attr;
    pending_now.ctx           = model_normalize(core_l1_req.ctx);
    pending_now.address_fault = address_check(core_l1_req.va, pending_now.ctx);
    pending_now.cycle         = cycle;
    pending_now.hit           = 1'b0;
    pending_now.hit_may_drop  = 1'b0;
    pending_now.ad_enable     = cfg.hw_ad_enable;
    if (budget_arm) begin
      budget_tag       = int'(core_l1_req.tag);
      budget_tag_cycle = cycle;
      budget_arm       = 1'b0;
    end
    foreach (model_array[index]) begin
      if (entry_matches(model_array[index], pending_now.vpn, pending_now.ctx)) begin
        if (pending_now.hit) fail("model holds two matching entries");
        pending_now.hit       = 1'b1;
        pending_now.hit_entry = model_array[index];
      end
    end
  endtask

  // ===========================================================================
  // Requests to the slices and the responder
  // ===========================================================================
  // A miss is presented for the first time either in its placement cycle or
  // from the port register, which took the oldest queued miss of the slice a
  // cycle earlier. No older miss of the slice may be queued by then. The
  // check runs after the landings and drains of the cycle are known.
  typedef struct {
    longint                seq;
    logic [SLICE_ID_W-1:0] slice;
    longint                bound;
  } shown_t;
  shown_t shown_q[$];

  task automatic observe_presentations();
    shown_q.delete();
    for (int slice = 0; slice < N_SLICES; slice++) begin
      int index;
      if (!l1_xbar_req_valid[slice]) continue;
      index = group_find(l1_xbar_req[slice].vpn, l1_xbar_req[slice].ctx);
      if (index < 0 || !groups[index].awaiting || groups[index].shown) continue;
      groups[index].shown = 1'b1;
      shown_q.push_back('{seq: groups[index].seq, slice: SLICE_ID_W'(slice),
                        bound: (cycle == groups[index].first_eligible) ? cycle : cycle - 1});
    end
  endtask

  task automatic check_presentations();
    foreach (shown_q[item]) begin
      foreach (groups[index]) begin
        if (groups[index].awaiting && groups[index].slice == shown_q[item].slice
            && groups[index].seq < shown_q[item].seq
            && groups[index].eligible_max <= shown_q[item].bound) begin
          fail($sformatf(
               "miss %0d presented on slice %0d ahead of the older miss %0d (vpn %h, queued %0d)",
               shown_q[item].seq,
               shown_q[item].slice,
               groups[index].seq,
               groups[index].vpn,
               groups[index].eligible_max
               ));
        end
      end
      cover_presented++;
    end
  endtask

  task automatic observe_grants();
    for (int slice = 0; slice < N_SLICES; slice++) begin
      if (l1_xbar_req_valid[slice] && xbar_l1_req_ready[slice]) begin
        sst_l2_req_t request;
        int          index;
        bit          attr_seen;
        landing_t    landing;
        request = l1_xbar_req[slice];
        if (request.l1 != L1_ID_W'(L1_ID)) fail("request carries the wrong L1 id");
        index = group_find(request.vpn, request.ctx);
        if (index < 0) fail($sformatf("request for vpn %h with no pending miss", request.vpn));
        if (!groups[index].awaiting) fail("request for a miss that is not waiting to be sent");
        if (groups[index].slice != SLICE_ID_W'(slice)) begin
          fail("request on the wrong slice port");
        end
        if (groups[index].entry < 0) begin
          if (group_of_entry(int'(request.entry)) >= 0) fail("miss entry used twice");
          groups[index].entry = int'(request.entry);
        end else if (groups[index].entry != int'(request.entry)) begin
          fail("miss changed its entry");
        end
        attr_seen = 1'b0;
        for (int tag = 0; tag < N_TAGS; tag++) begin
          if (groups[index].waiters[tag] && tag_attr[tag] == request.attr) attr_seen = 1'b1;
        end
        if (!attr_seen) fail("request attributes of no waiter");
        groups[index].awaiting  = 1'b0;
        groups[index].sent      = 1'b1;
        groups[index].sent_attr = request.attr;
        begin
          int map_index;
          map_index = world_find(request.vpn, request.ctx);
          groups[index].table_flag = map_index >= 0 && maps[map_index].table_pbmt
              && g_active(request.ctx) && request.ctx.s1_mode != MODE_BARE;
        end
        landing.entry          = int'(request.entry);
        landing.due            = cycle + $urandom_range(delay_min, delay_max);
        if (landing.due < cycle + SLICE_HIT_DELAY) landing.due = cycle + SLICE_HIT_DELAY;
        landing.rsp = respond(request);
        landings.push_back(landing);
        take_epoch(index, landing.rsp.result);
        if (order_watch) order_granted.push_back(request.vpn);
        if (ad_switch_watch && ad_switch_due < 0 && request.vpn == ad_switch_vpn) begin
          ad_switch_due = landing.due;
        end
      end
    end
  endtask

  // The watch set of a send holds every active descriptor and the one
  // arriving in the send cycle.
  task automatic take_epoch(int index, sst_result_t result);
    if (groups[index].hold_until >= cycle) begin
      fail($sformatf(
           "re-send in cycle %0d before the covering retire in cycle %0d",
           cycle,
           groups[index].hold_until
           ));
    end
    if (groups[index].hold_until >= 0) cover_resend_after_retire++;
    groups[index].hold_until    = -1;
    groups[index].send_cycle    = cycle;
    groups[index].identity.vpn  = groups[index].vpn;
    groups[index].identity.ctx  = groups[index].ctx;
    groups[index].identity.leaf = result.leaf;

    // a fault has no leaf to bound it and is tested as the request
    if (result.fault != FAULT_NONE) groups[index].identity = request_identity(groups[index].vpn, groups[index].ctx);
    groups[index].watched       = '0;
    groups[index].covered       = 1'b0;
    groups[index].lost          = 1'b0;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (issuer_arrive[issuer] >= 0 && issuer_arrive[issuer] < cycle
          && issuer_retire[issuer] >= cycle) begin
        groups[index].watched[issuer] = 1'b1;
        if (fence_covers(issuer_fence[issuer], groups[index].identity))
          groups[index].covered = 1'b1;
      end
    end
    if (ring_l1_msg_valid) begin
      groups[index].watched[ring_l1_msg.issuer] = 1'b1;
      if (fence_covers(ring_l1_msg.fence, groups[index].identity)) begin
        groups[index].covered = 1'b1;
        cover_send_in_arrival++;
      end
    end
  endtask

  task automatic observe_landings();
    for (int entry = 0; entry < L1_MISS; entry++) begin
      if (xbar_l1_land_valid[entry]) begin
        int index;
        index = group_of_entry(entry);
        if (index < 0 || !groups[index].sent) fail("landing for an entry with no request");
        groups[index].sent = 1'b0;
        if (xbar_l1_land[entry].retry) begin
          if (order_watch) retry_land_cycle = cycle;
          groups[index].awaiting       = 1'b1;
          groups[index].eligible_min   = cycle + 1;
          groups[index].eligible_max   = cycle + 1;
          groups[index].shown          = 1'b0;
          groups[index].first_eligible = cycle + 1;
          cover_land_retry++;
        end else begin
          groups[index].landed         = 1'b1;
          groups[index].result         = xbar_l1_land[entry].result;
          groups[index].land_cycle     = cycle;
          groups[index].land_ad_enable = cfg.hw_ad_enable;
          // one targeted message per miss, or its re-sends would be dropped forever
          if (target_fence_pct > 0 && $urandom_range(
                  0, 99
              ) < target_fence_pct && fence_q.size() == 0 && !groups[index].targeted) begin
            sst_fence_t fence;
            groups[index].targeted = 1'b1;
            fence                  = '0;
            fence.kind             = ($urandom_range(0, 1) != 0) ? FENCE_VS_VA : FENCE_VS_ALL;
            fence.virt             = groups[index].ctx.virt;
            fence.vmid             = groups[index].ctx.vmid;
            fence.asid             = groups[index].ctx.asid;
            fence.addr             = {14'b0, groups[index].vpn, 12'b0};
            fence_q.push_back(fence);
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Drain and completion check
  // ===========================================================================
  model_entry_t              drained_entry;
  bit                        drained_install;
  bit                        drained_evicts;

  // drain decision awaiting its registered completion
  bit                        cpl_due;
  logic         [N_TAGS-1:0] cpl_due_tags;
  sst_fault_e                cpl_due_verdicts[N_TAGS];
  sst_result_t               cpl_due_result;
  sst_ctx_t                  cpl_due_ctx;

  task automatic observe_drain();
    int                       entry;
    int                       index;
    sst_result_t              result;
    logic        [N_TAGS-1:0] must;
    logic        [N_TAGS-1:0] may;
    logic        [N_TAGS-1:0] actual;
    sst_fault_e               verdicts[N_TAGS];
    bit                       dropped;
    drained_install = 1'b0;
    cpl_due         = 1'b0;
    if (!dut.u_miss_queue.u_drain.drain_valid) return;
    entry = int'(dut.u_miss_queue.u_drain.drain_index);
    index = group_of_entry(entry);
    if (index < 0 || !groups[index].landed) fail($sformatf("drain of entry %0d not landed", entry));
    result = groups[index].result;
    observe_drop(index, dropped);
    if (dropped) return;
    must = '0;
    may  = '0;
    for (int tag = 0; tag < N_TAGS; tag++) begin
      verdicts[tag] = FAULT_NONE;
      if (groups[index].waiters[tag] && tag_join_min[tag] >= cycle) cover_drain_join++;

      // Where the model cannot tell the plain path from the slow one, the
      // drain of the plain join cycle may complete the request or keep it.
      if (groups[index].waiters[tag] && tag_join_min[tag] <= cycle) begin
        bit stays;
        verdicts[tag] = waiter_verdict(tag_attr[tag], groups[index].ctx, result, stays);
        if (result.ad_write_checked && result.fault_implicit) begin
          if (stays) cover_ad_denied_stay++;
          else if (verdicts[tag] == FAULT_PAGE) cover_ad_denied_page++;
          else cover_ad_denied_guest++;

          // permitted waiters that need the update, whose answer follows the
          // enable of this cycle
          if (!stays && tag_join_max[tag] <= cycle
              && !first_stage_denied(tag_attr[tag], groups[index].ctx, result.leaf.s1_perm,
                                  result.leaf.s1_pbmt)
              && !s1_ad_pass(tag_attr[tag].access, groups[index].ctx, result.leaf)) begin
            if (!cfg.hw_ad_enable) cover_ad_denied_off++;
            if (groups[index].land_ad_enable && !cfg.hw_ad_enable) cover_ad_denied_cleared++;
            if (!groups[index].land_ad_enable && cfg.hw_ad_enable) cover_ad_denied_restored++;
          end
        end else if (stays && result.fault != FAULT_NONE) begin
          cover_ad_unchecked_stay++;
        end else if (stays && model_verdict(tag_attr[tag], groups[index].ctx, result.leaf) != FAULT_NONE) begin
          cover_ad_unchecked_stay++;
        end
        // A waiter whose G-stage enable differs from the walk's must be
        // walked again where a VS-stage table page has a G-stage PBMT,
        // because its answer differs there. After a walk fault the L1 may
        // walk it again, since the fault may come from such a page.
        if (!stays && g_enable(tag_attr[tag], groups[index].ctx)
                      != g_enable(groups[index].sent_attr, groups[index].ctx)) begin
          if (groups[index].table_flag) begin
            stays = 1'b1;
            cover_enable_stay++;
          end else if (result.fault != FAULT_NONE) begin
            may[tag] = 1'b1;
            continue;
          end else begin
            cover_enable_keep++;
          end
        end
        if (stays) begin
          cover_stay++;
        end else begin
          must[tag] = (tag_join_max[tag] <= cycle);
          may[tag]  = 1'b1;
        end
      end
    end
    // The drain picks among the tags that may complete, and the completion
    // port must then present exactly that choice in the next cycle.
    actual = dut.u_miss_queue.u_drain.drain_cpl_valid ? dut.u_miss_queue.u_drain.drain_cpl.tags : '0;
    for (int tag = 0; tag < N_TAGS; tag++) begin
      if (must[tag] && tag_join_max[tag] == cycle && tag_join_max[tag] == tag_cycle[tag] + 1) begin
        if (!actual[tag]) begin
          fail($sformatf(
               "%s miss of tag %0d joined in the drain cycle and was not completed",
               tag_slow[tag] ? "slow" : "plain",
               tag
               ));
        end
        if (tag_slow[tag]) begin
          slow_join_verdict = verdicts[tag];
          cover_slow_drain_join++;
        end else begin
          plain_join_verdict = verdicts[tag];
          cover_plain_drain_join++;
        end
      end
    end
    if ((actual & ~may) != '0 || (must & ~actual) != '0) begin
      fail($sformatf("completion tags %h, expected %h (may %h)", actual, must, may));
    end
    cpl_due          = (actual != '0);
    cpl_due_tags     = actual;
    cpl_due_verdicts = verdicts;
    cpl_due_result   = result;
    cpl_due_ctx      = groups[index].ctx;

    // install and entry update
    if (result.fault == FAULT_NONE && s1_ad_pass(
            ACCESS_LOAD, groups[index].ctx, result.leaf
        ) && g_ad_pass(
            ACCESS_LOAD, groups[index].ctx, result.leaf
        )) begin
      drained_entry =
          model_install(groups[index].vpn, groups[index].ctx, result.leaf, drained_evicts);
      drained_install = 1'b1;
      if (result.leaf.napot) cover_napot_fill++;
      else if (result.leaf.s1_napot || result.leaf.g_napot) cover_piece_fill++;
      if (pending_now.valid && pending_now.hit && (entries_overlap(
              pending_now.hit_entry, drained_entry
          ) || drained_evicts)) begin
        pending_now.hit_may_drop = 1'b1;
        if (pending_now.attr.access == ACCESS_STORE && pending_now.vpn == groups[index].vpn) begin
          cover_request_drain_store++;
        end
      end
    end
    groups[index].waiters = groups[index].waiters & ~actual;
    groups[index].landed  = 1'b0;
    if (groups[index].waiters == '0) begin
      groups.delete(index);
    end else begin
      // A new miss placed in the drain cycle goes ahead of the entry sent
      // again, and the order check counts it.
      groups[index].awaiting       = 1'b1;
      groups[index].eligible_min   = cycle + 1;
      groups[index].eligible_max   = cycle + 1;
      groups[index].shown          = 1'b0;
      groups[index].first_eligible = cycle + 1;
      foreach (groups[other]) begin
        if (groups[other].slice == groups[index].slice && groups[other].first_eligible == cycle
            && groups[other].seq > groups[index].seq) begin
          cover_requeue_slow++;
        end
      end
      cover_resend++;
    end
  endtask

  // A result is dropped when a descriptor watched since its send covers it,
  // when an overwritten watched descriptor covers its request, or when the
  // arriving message covers it. The entry then waits for the retire of every covering
  // descriptor still active and sends again.
  task automatic observe_drop(int index, output bit dropped);
    bit     arriving;
    bit     drop;
    longint hold;
    longint release_cycle;
    arriving = ring_l1_msg_valid && fence_covers(ring_l1_msg.fence, groups[index].identity);
    drop     = groups[index].covered || groups[index].lost || arriving;
    if (dut.u_miss_queue.u_drain.drain_drop !== drop) begin
      fail($sformatf(
           "drain of vpn %h %s, the model %s it",
           groups[index].vpn,
           drop ? "kept" : "dropped",
           drop ? "drops" : "keeps"
           ));
    end
    dropped = drop;
    if (!drop) begin
      if (groups[index].watched != '0) cover_keep_watched++;
      return;
    end
    if (dut.u_miss_queue.u_drain.drain_cpl_valid) fail("completion from a dropped result");

    hold = -1;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (groups[index].watched[issuer] && issuer_arrive[issuer] < cycle
          && issuer_retire[issuer] > cycle
          && fence_covers(
              issuer_fence[issuer], groups[index].identity
          )) begin
        if (issuer_retire[issuer] > hold) hold = issuer_retire[issuer];
      end
    end
    if (arriving && issuer_retire[ring_l1_msg.issuer] > hold)
      hold = issuer_retire[ring_l1_msg.issuer];
    release_cycle = (hold + 1 > cycle + 1) ? hold + 1 : cycle + 1;

    if (arriving) cover_fence_fill++;
    else if (groups[index].result.fault != FAULT_NONE) cover_drop_fault++;
    else cover_drop_later++;
    if (groups[index].result.leaf.s1_napot) cover_napot_drop++;

    groups[index].landed         = 1'b0;
    groups[index].awaiting       = 1'b1;
    groups[index].eligible_min   = release_cycle + 1;
    groups[index].eligible_max   = release_cycle + 1;
    groups[index].shown          = 1'b0;
    groups[index].first_eligible = release_cycle + 1;
    groups[index].hold_until     = hold;
  endtask

  // registered completion, one cycle after its drain
  task automatic check_completion();
    bit guest_seen;
    if (!cpl_due) begin
      if (l1_core_cpl_valid) fail("completion without a drain in the previous cycle");
      return;
    end
    if (!l1_core_cpl_valid || l1_core_cpl.tags != cpl_due_tags) begin
      fail($sformatf(
           "completion tags %h, drained %h", l1_core_cpl_valid ? l1_core_cpl.tags : '0, cpl_due_tags
           ));
    end
    guest_seen = 1'b0;
    for (int tag = 0; tag < N_TAGS; tag++) begin
      if (cpl_due_tags[tag]) begin
        if (l1_core_cpl.fault[tag] != cpl_due_verdicts[tag]) begin
          fail($sformatf(
               "tag %0d completed with %s, expected %s",
               tag,
               l1_core_cpl.fault[tag].name(),
               cpl_due_verdicts[tag].name()
               ));
        end
        if (cpl_due_verdicts[tag] == FAULT_GUEST_PAGE) guest_seen = 1'b1;
        if (cpl_due_verdicts[tag] == FAULT_GUEST_PAGE && cpl_due_result.fault == FAULT_NONE) begin
          cover_guest_cpl++;
          if (cpl_due_result.leaf.g_pbmt != PBMT_PMA && !tag_attr[tag].g_pbmte) cover_g_pbmt_cpl++;
        end
        if (cpl_due_verdicts[tag] == FAULT_PAGE && cpl_due_result.fault == FAULT_NONE) begin
          cover_page_cpl++;
        end
        if (cpl_due_verdicts[tag] == FAULT_GUEST_PAGE && cpl_due_result.fault == FAULT_NONE
            && model_verdict(
                tag_attr[tag], cpl_due_ctx, cpl_due_result.leaf
            ) == FAULT_NONE) begin
          cover_guest_ad++;
        end
        if (cpl_due_result.fault == FAULT_GUEST_PAGE && !cpl_due_result.fault_implicit) begin
          if (cpl_due_verdicts[tag] == FAULT_PAGE) cover_vs_denied++;
          else cover_vs_permitted++;
        end
        tag_busy[tag] = 1'b0;
        if (budget_tag == tag) begin
          budget_seen = int'(cycle - budget_tag_cycle);
          if (budget_cycles > 0 && budget_seen != budget_cycles) begin
            fail($sformatf("idle L2 hit completed after %0d cycles", budget_seen));
          end
          cover_budget++;
          budget_tag = -1;
        end
      end
    end
    if (cpl_due_result.fault != FAULT_NONE) begin
      cover_result_fault++;
      if (l1_core_cpl.fault_gpa != cpl_due_result.fault_gpa
          || l1_core_cpl.fault_implicit != cpl_due_result.fault_implicit) begin
        fail("fault GPA of a walk fault");
      end
    end else begin
      if (l1_core_cpl.ppn != cpl_due_result.leaf.ppn || l1_core_cpl.level != cpl_due_result.leaf.level
          || l1_core_cpl.napot != cpl_due_result.leaf.napot) begin
        fail("completion ppn, level or NAPOT form");
      end
      if (l1_core_cpl.mem_type != model_mem_type(cpl_due_result.leaf)) begin
        fail($sformatf("completion memory type %s, expected %s", l1_core_cpl.mem_type.name(),
                       model_mem_type(cpl_due_result.leaf).name()));
      end
      if (model_mem_type(cpl_due_result.leaf) != PBMT_PMA) cover_cpl_typed++;
      if (guest_seen && (l1_core_cpl.fault_gpa != {cpl_due_result.leaf.gppn, 12'b0}
                         || l1_core_cpl.fault_implicit)) begin
        fail("guest-page fault GPA of a completion");
      end
    end
    cpl_due = 1'b0;
  endtask

  task automatic observe_fence();
    sst_fence_t fence;
    int         issuer;
    if (!ring_l1_msg_valid) return;
    fence  = ring_l1_msg.fence;
    issuer = int'(ring_l1_msg.issuer);
    cover_arrivals++;
    cover_fence_kind[int'(fence.kind)]++;
    if (drained_install && fence_covers(fence, drained_entry)) begin
      fail("fill installed in the cycle of a message that covers it");
    end
    for (int index = model_array.size() - 1; index >= 0; index--) begin
      if (fence_covers(fence, model_array[index])) begin
        if (fence.kind inside {FENCE_VS_VA, FENCE_VS_VA_ASID} && model_array[index].vpn != fence.addr[VPN_W+11:12]
            && (model_array[index].leaf.s1_napot || model_array[index].leaf.napot)) begin
          cover_napot_fence++;
        end
        model_array.delete(index);
        cover_fence_removed++;
      end
    end

    // a lookup compared in this cycle must not hit an entry the flash removes
    if (pending_now.valid && pending_now.hit && fence_covers(fence, pending_now.hit_entry)) begin
      pending_now.hit = 1'b0;
    end

    // requests in flight add the descriptor to their watch sets
    foreach (groups[index]) begin
      if ((groups[index].sent || groups[index].landed) && groups[index].send_cycle < cycle) begin
        if (groups[index].watched[issuer]
            && fence_covers(issuer_fence[issuer], request_identity(groups[index].vpn, groups[index].ctx))) begin
          groups[index].lost = 1'b1;
        end
        groups[index].watched[issuer] = 1'b1;
        if (fence_covers(fence, groups[index].identity)) groups[index].covered = 1'b1;
      end
    end
    issuer_fence[issuer] = fence;
  endtask

  task automatic check_bounds();
    foreach (groups[index]) begin
      if (groups[index].landed && cycle - groups[index].land_cycle > 4) begin
        fail("landed miss not drained within four cycles");
      end
    end
  endtask

  // ===========================================================================
  // Stimulus for the next cycle
  // ===========================================================================
  function automatic int free_tag();
    int start;
    start = $urandom_range(0, N_TAGS - 1);
    for (int step = 0; step < N_TAGS; step++) begin
      int tag;
      tag = (start + step) % N_TAGS;
      if (!tag_busy[tag]) return tag;
    end
    return -1;
  endfunction

  function automatic sst_attr_t random_attr();
    sst_attr_t attr;
    int        pick;
    pick = $urandom_range(0, 99);
    attr.access = (pick < 55) ? ACCESS_LOAD : (pick < 90) ? ACCESS_STORE : ACCESS_FETCH;
    if (INSTRUCTION) attr.access = ACCESS_FETCH;
    attr.priv   = ($urandom_range(0, 9) < 6) ? PRIV_S : PRIV_U;
    attr.s1_sum = $urandom_range(0, 1);
    attr.s1_mxr = ($urandom_range(0, 2) == 0);
    attr.g_mxr  = ($urandom_range(0, 2) == 0);
    attr.s1_pbmte = ($urandom_range(0, 6) != 0);
    attr.g_pbmte  = ($urandom_range(0, 6) != 0);
    return attr;
  endfunction

  function automatic sst_ctx_t junk_fields(sst_ctx_t ctx);
    sst_ctx_t result;
    result = ctx;
    if (!ctx.virt) begin
      result.vmid   = VMID_W'($urandom());
      result.g_root = PPN_W'($urandom());
      result.g_mode = sst_mode_e'($urandom_range(0, 2));
    end
    if (ctx.s1_mode == MODE_BARE) begin
      result.asid    = ASID_W'($urandom());
      result.s1_root = PPN_W'($urandom());
    end
    return result;
  endfunction

  function automatic directed_t random_request();
    directed_t item;
    int        index;
    mapping_t  map;
    int        context_index;
    do begin
      index = $urandom_range(0, maps.size() - 1);
    end while (maps[index].bulk != bulk_enable);
    map           = maps[index];
    context_index = map.context_index;
    if (map.s1_perm.g && $urandom_range(0, 1) != 0) context_index = 1;
    item.idle = 1'b0;
    item.ctx = contexts[context_index];
    item.attr = random_attr();
    item.va = va_of(
        item.ctx,
        map.base + map.offsets[$urandom_range(
            0, map.offset_count-1
        )],
        $urandom_range(
            0, 4095)
    );
    if ($urandom_range(0, 99) < bad_address_pct) begin
      if (item.ctx.s1_mode == MODE_BARE) item.va[45] = 1'b1;
      else item.va[60] = ~item.va[60];
    end
    return item;
  endfunction

  function automatic sst_fence_t random_fence();
    sst_fence_t fence;
    directed_t  target;
    target          = random_request();
    fence           = '0;
    fence.kind      = sst_fence_kind_e'($urandom_range(0, 6));
    fence.virt      = target.ctx.virt;
    fence.vmid      = target.ctx.vmid;
    fence.all_vmids = ($urandom_range(0, 3) == 0);
    fence.asid      = target.ctx.asid;
    fence.addr      = target.va;
    return fence;
  endfunction

  task automatic plan_next();
    directed_t item;
    int        tag;
    bit        have;

    // core request
    next_req_valid = 1'b0;
    next_req       = '0;
    have           = 1'b0;
    if (directed_q.size() > 0) begin
      item = directed_q[0];
      if (item.idle) begin
        void'(directed_q.pop_front());
      end else if (item.pin ? !tag_busy[item.tag] : free_tag() >= 0) begin
        void'(directed_q.pop_front());
        have = 1'b1;
      end
    end else if (random_enable && $urandom_range(0, 99) < request_pct) begin
      item = random_request();
      have = 1'b1;
    end
    tag = (have && item.pin) ? int'(item.tag) : free_tag();
    if (have && tag >= 0) begin
      next_req_valid = 1'b1;
      next_req.tag   = TAG_W'(tag);
      next_req.va    = item.va;
      next_req.attr  = item.attr;
      next_req.ctx   = junk_fields(item.ctx);
    end

    // slice side
    for (int slice = 0; slice < N_SLICES; slice++) begin
      next_ready[slice] = ($urandom_range(0, 99) < ready_pct);
    end
    next_land_valid = '0;
    next_land       = '0;
    for (int index = landings.size() - 1; index >= 0; index--) begin
      if (landings[index].due <= cycle + 1) begin
        next_land_valid[landings[index].entry] = 1'b1;
        next_land[landings[index].entry]       = landings[index].rsp;
        landings.delete(index);
      end
    end

    // shootdown ring
    plan_ring();
  endtask

  function automatic int free_issuer();
    int start;
    start = $urandom_range(0, MAX_CORES - 1);
    for (int step = 0; step < MAX_CORES; step++) begin
      int issuer;
      issuer = (start + step) % MAX_CORES;
      if (issuer_retire[issuer] < cycle + 1) return issuer;
    end
    return -1;
  endfunction

  // An issuer has one shootdown in flight, so it is given a new message only
  // after its retire.
  task automatic plan_ring();
    sst_fence_t fence;
    bit         have;
    bit         queued;
    bit         timed;
    int         issuer;
    next_inval_valid = 1'b0;
    next_inval       = '0;
    next_retire      = '0;
    for (int index = 0; index < MAX_CORES; index++) begin
      if (issuer_retire[index] == cycle + 1) next_retire[index] = 1'b1;
    end

    have   = 1'b0;
    queued = 1'b0;
    timed  = 1'b0;
    fence  = '0;
    for (int index = timed_fence_q.size() - 1; index >= 0; index--) begin
      if (timed_fence_q[index].due <= cycle) fail("timed fence missed its cycle");
      if (timed_fence_q[index].due == cycle + 1) begin
        fence = timed_fence_q[index].fence;
        have  = 1'b1;
        timed = 1'b1;
        timed_fence_q.delete(index);
      end
    end
    if (!have && fence_q.size() > 0) begin
      fence  = fence_q[0];
      have   = 1'b1;
      queued = 1'b1;
    end else if (!have && random_enable && $urandom_range(0, 999) < fence_pct) begin
      fence = random_fence();
      have  = 1'b1;
    end
    if (!have) return;

    issuer = free_issuer();
    if (issuer < 0) begin
      if (timed) fail("no free issuer for a timed fence");
      return;
    end
    if (queued) void'(fence_q.pop_front());
    next_inval_valid      = 1'b1;
    next_inval.issuer     = CORE_ID_W'(issuer);
    next_inval.dest       = MAX_CORES'($urandom());
    next_inval.fence      = fence;
    issuer_arrive[issuer] = cycle + 1;
    issuer_retire[issuer] = cycle + 1 + longint'($urandom_range(retire_min, retire_max));
  endtask

  // ===========================================================================
  // Retry order case
  // ===========================================================================
  // Two pages of one slice: the first is answered retry once, and the second
  // is placed after the given number of idle cycles. The landing cycle and
  // the placement cycle are measured, so that the case checks the order that
  // the specification gives for exactly that distance.
  task automatic retry_order_case(int page, int gap, bit retried_first);
    directed_t             first;
    directed_t             second;
    logic      [VPN_W-1:0] first_vpn;
    logic      [VPN_W-1:0] second_vpn;
    int                    first_bulk;
    longint                distance;
    bit                    order_ok;
    first_bulk = -1;
    foreach (maps[index]) begin
      if (maps[index].bulk && first_bulk < 0) first_bulk = index;
    end
    first      = request_to(first_bulk + page, 0, ACCESS_LOAD, PRIV_S);
    second     = request_to(first_bulk + page + 1, 0, ACCESS_LOAD, PRIV_S);
    first_vpn  = first.va[VPN_W+11:12];
    second_vpn = second.va[VPN_W+11:12];
    if (sst_ref_slice_of(
            first_vpn, model_normalize(first.ctx).vmid, N_SLICES
        ) != sst_ref_slice_of(
            second_vpn, model_normalize(second.ctx).vmid, N_SLICES
        )) begin
      fail("retry order pages map to different slices");
    end
    set_quiet_slices();
    retry_once        = 1'b1;
    retry_once_vpn    = first_vpn;
    retry_land_cycle  = -1;
    watch_place_vpn   = second_vpn;
    watch_place_cycle = -1;
    order_watch       = 1'b1;
    order_granted.delete();
    directed_q.push_back(first);
    repeat (gap) directed_q.push_back(idle_cycle());
    directed_q.push_back(second);
    wait_idle(200);
    order_watch = 1'b0;
    distance    = watch_place_cycle - retry_land_cycle;
    if (retry_once || retry_land_cycle < 0 || watch_place_cycle < 0 || order_granted.size() != 3
        || distance != (retried_first ? 1 : 0)) begin
      fail($sformatf("retry order case %0d not reached (placed %0d after landing)", gap, distance));
    end
    if (retried_first) order_ok = order_granted[1] == first_vpn && order_granted[2] == second_vpn;
    else order_ok = order_granted[1] == second_vpn && order_granted[2] == first_vpn;
    if (!order_ok) begin
      $display("DIRECTED l1_retry_keeps_place: FAIL, placed %0d after the landing, grants %h %h %h",
               distance, order_granted[0], order_granted[1], order_granted[2]);
      case_failures++;
    end else begin
      $display("DIRECTED l1_retry_keeps_place: ok, placed %0d after the landing", distance);
    end
  endtask

  // ===========================================================================
  // Array copies
  // ===========================================================================
  // page-number bits an entry's size groups leave out of its compare
  function automatic int size_span(logic [3:0] size);
    if (size[3]) return 27;
    if (size[2]) return 18;
    if (size[1]) return 9;
    if (size[0]) return 4;
    return 0;
  endfunction

  // Valid DUT entries that a lookup of the page would hit, read from the
  // array flops.
  function automatic int dut_copies(int map_index);
    logic     [VPN_W-1:0] vpn;
    sst_ctx_t             ctx;
    int                   count;
    vpn   = maps[map_index].base + maps[map_index].offsets[0];
    ctx   = model_normalize(contexts[maps[map_index].context_index]);
    count = 0;
    for (int entry = 0; entry < N_ENTRIES; entry++) begin
      if (dut.u_array.valid_q[entry] && dut.u_array.virt_q[entry] == ctx.virt
          && dut.u_array.s1_mode_q[entry] == ctx.s1_mode
          && dut.u_array.g_mode_q[entry] == ctx.g_mode && dut.u_array.vmid_q[entry] == ctx.vmid
          && (dut.u_array.asid_q[entry] == ctx.asid || dut.u_array.s1_perm_q[entry].g)
          && (dut.u_array.vpn_q[entry] >> size_span(dut.u_array.size_q[entry]))
             == (vpn >> size_span(dut.u_array.size_q[entry]))) begin
        count++;
      end
    end
    return count;
  endfunction

  // Stores of a stream whose request cycle follows the first completion
  // must hit, because the page is filled with D set by then.
  task automatic watch_stream();
    if (!stream_watch) return;
    if (l1_core_cpl_valid && stream_fill_cycle < 0) stream_fill_cycle = cycle;
    if (l1_core_rsp_valid && l1_core_rsp.status != LOOKUP_HIT && stream_fill_cycle >= 0
        && cycle - 1 > stream_fill_cycle) begin
      stream_late++;
    end
  endtask

  task automatic check_copies();
    if (dut.u_array.fill_valid && dut.u_array.fill_in_place) cover_in_place++;
    if (!copy_watch) return;
    foreach (dirty_pages[index]) begin
      int copies;
      copies = dut_copies(dirty_pages[index]);
      if (copies > copies_max) copies_max = copies;
      if (copies > 1) fail($sformatf("array holds %0d copies of page %0d", copies, index));
    end
  endtask

  // ===========================================================================
  // Walk fault under a fence of its request key
  // ===========================================================================
  bit                     key_watch;
  logic       [VPN_W-1:0] key_vpn;
  sst_ctx_t               key_ctx;
  int                     key_tag;
  sst_fence_t             key_fence;
  bit                     key_covers;
  int                     key_entry;
  longint                 key_sends        [$];
  longint                 key_arrive;
  longint                 key_retire;
  int                     key_drops;
  bit                     key_drain_arrival;
  int                     key_completions;
  longint                 key_completed;
  sst_fault_e             key_fault;

  // Runs ahead of the model's drain check, so that a wrong drop decision on
  // the watched fault is reported by this case.
  task automatic watch_fault_key();
    bit drop;
    bit completes;
    bit expect_drop;
    if (!key_watch) return;

    if (ring_l1_msg_valid && ring_l1_msg.fence == key_fence) begin
      key_arrive = cycle;
      key_retire = issuer_retire[ring_l1_msg.issuer];
    end

    for (int slice = 0; slice < N_SLICES; slice++) begin
      if (l1_xbar_req_valid[slice] && xbar_l1_req_ready[slice] && l1_xbar_req[slice].vpn == key_vpn
          && l1_xbar_req[slice].ctx == key_ctx) begin
        key_sends.push_back(cycle);
        key_entry = int'(l1_xbar_req[slice].entry);
      end
    end

    // covered when the fence was active at the send or arrived since
    if (key_sends.size() > 0 && dut.u_miss_queue.u_drain.drain_valid
        && int'(dut.u_miss_queue.u_drain.drain_index) == key_entry) begin
      drop        = dut.u_miss_queue.u_drain.drain_drop;
      completes   = dut.u_miss_queue.u_drain.drain_cpl_valid
                 && dut.u_miss_queue.u_drain.drain_cpl.tags[key_tag];
      expect_drop = key_covers && key_arrive >= 0 && key_arrive <= cycle
                 && key_retire >= key_sends[$];
      if (ring_l1_msg_valid && ring_l1_msg.fence == key_fence) key_drain_arrival = 1'b1;
      if (drop) key_drops++;
      if (expect_drop && (!drop || completes)) begin
        fail($sformatf(
             "l1_fault_request_key: fault of vpn %h completed under a fence of its request key at va %h",
             key_vpn, key_fence.addr));
      end
      if (!expect_drop && drop) begin
        fail($sformatf("l1_fault_request_key: fault of vpn %h dropped by a fence at va %h",
                       key_vpn, key_fence.addr));
      end
    end

    if (l1_core_cpl_valid && l1_core_cpl.tags[key_tag]) begin
      key_completions++;
      key_completed = cycle;
      key_fault     = l1_core_cpl.fault[key_tag];
    end
  endtask

  // ===========================================================================
  // Per-cycle model
  // ===========================================================================
  bit ready_before;
  bit budget_arm;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      clear_model();
      next_req_valid   = 1'b0;
      next_ready       = '0;
      next_land_valid  = '0;
      next_inval_valid = 1'b0;
      next_retire      = '0;
    end else begin
      if (core_l1_req_valid && l1_core_req_ready && !ready_before) cover_reset_first++;
      check_response();
      evaluate_request();
      observe_presentations();
      observe_grants();
      check_completion();
      watch_fault_key();
      observe_drain();
      observe_fence();
      observe_landings();
      check_presentations();
      check_bounds();
      check_copies();
      watch_stream();
      pending_q = pending_now;
      plan_next();
    end
    ready_before = l1_core_req_ready;
  end

  always @(negedge clk) begin
    core_l1_req_valid  <= next_req_valid;
    core_l1_req        <= next_req;
    xbar_l1_req_ready  <= next_ready;
    xbar_l1_land_valid <= next_land_valid;
    xbar_l1_land       <= next_land;
    ring_l1_msg_valid  <= next_inval_valid;
    ring_l1_msg        <= next_inval;
    ring_retire        <= next_retire;
  end

  // ===========================================================================
  // Directed sequences
  // ===========================================================================
  function automatic directed_t request_to(int map_index, int offset_index, sst_access_e access,
                                           sst_priv_e priv);
    directed_t item;
    mapping_t  map;
    map              = maps[map_index];
    item.idle        = 1'b0;
    item.ctx         = contexts[map.context_index];
    item.attr        = '0;
    item.attr.access = INSTRUCTION ? ACCESS_FETCH : access;
    item.attr.priv   = priv;
    item.attr.s1_pbmte = 1'b1;
    item.attr.g_pbmte  = 1'b1;
    item.va          = va_of(item.ctx, map.base + map.offsets[offset_index], 'h123);
    return item;
  endfunction

  function automatic directed_t with_tag(directed_t item, int tag);
    directed_t pinned;
    pinned     = item;
    pinned.pin = 1'b1;
    pinned.tag = TAG_W'(tag);
    return pinned;
  endfunction

  function automatic directed_t idle_cycle();
    directed_t item;
    item      = '{default: '0};
    item.idle = 1'b1;
    return item;
  endfunction

  function automatic bit any_tag_busy();
    for (int tag = 0; tag < N_TAGS; tag++) begin
      if (tag_busy[tag]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while ((directed_q.size() > 0 || groups.size() > 0 || landings.size() > 0
            || fence_q.size() > 0 || timed_fence_q.size() > 0 || next_req_valid || pending_q.valid || any_tag_busy())
           && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    foreach (groups[index]) begin
      $display("pending vpn %h entry %0d awaiting %b sent %b landed %b eligible %0d hold %0d",
               groups[index].vpn, groups[index].entry, groups[index].awaiting, groups[index].sent,
               groups[index].landed, groups[index].eligible_min, groups[index].hold_until);
    end
    if (groups.size() > 0) fail("misses still pending after the wait");
    for (int tag = 0; tag < N_TAGS; tag++) begin
      if (tag_busy[tag]) fail($sformatf("tag %0d never got its final response", tag));
    end
  endtask

  task automatic set_quiet_slices();
    ready_pct = 100;
    retry_pct = 0;
    fault_pct = 0;
    delay_min = SLICE_HIT_DELAY;
    delay_max = SLICE_HIT_DELAY;
  endtask

  function automatic sst_fence_t fence_by_va(directed_t target);
    sst_fence_t fence;
    fence      = '0;
    fence.kind = FENCE_VS_VA;
    fence.virt = target.ctx.virt;
    fence.vmid = target.ctx.vmid;
    fence.asid = target.ctx.asid;
    fence.addr = target.va;
    return fence;
  endfunction

  task automatic wait_retired(int limit);
    int waited;
    waited = 0;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      while ((issuer_retire[issuer] >= cycle || fence_q.size() > 0) && waited < limit) begin
        @(negedge clk);
        waited++;
      end
    end
    if (waited >= limit) fail("messages still active after the wait");
  endtask

  // clears the host entries and lets the message retire
  task automatic flush_host();
    sst_fence_t fence;
    fence      = '0;
    fence.kind = FENCE_VS_ALL;
    fence_q.push_back(fence);
    repeat (2) @(negedge clk);
    wait_retired(200);
  endtask

  // clears every host and guest entry
  task automatic flush_all();
    sst_fence_t fence;
    fence      = '0;
    fence.kind = FENCE_VS_ALL;
    fence_q.push_back(fence);
    fence.kind = FENCE_G_ALL;
    fence_q.push_back(fence);
    repeat (2) @(negedge clk);
    wait_retired(200);
    if (model_array.size() != 0) fail("model entries left after flushing the array");
  endtask

  // offset-0 pages of the listed mappings that the model does not hold
  function automatic int missing_entries(int list[$]);
    int count;
    count = 0;
    foreach (list[item]) begin
      bit                   held;
      logic     [VPN_W-1:0] vpn;
      sst_ctx_t             ctx;
      vpn  = maps[list[item]].base + maps[list[item]].offsets[0];
      ctx  = model_normalize(contexts[maps[list[item]].context_index]);
      held = 1'b0;
      foreach (model_array[index]) begin
        if (entry_matches(model_array[index], vpn, ctx)) held = 1'b1;
      end
      if (!held) count++;
    end
    return count;
  endfunction

  // Empties the array when the given number of new entries would not fit
  // beside what it holds, so that no fill of the case can evict.
  task automatic make_room(int entries);
    if (model_array.size() + entries <= N_ENTRIES) return;
    flush_all();
    room_flushes++;
  endtask

  // The non-bulk mappings in order, cut to the array size. The target is
  // always kept.
  function automatic void array_list(int target, output int list[$]);
    list.delete();
    foreach (maps[index]) begin
      if (maps[index].bulk) continue;
      if (index == target || list.size() < N_ENTRIES - 1) list.push_back(index);
    end
  endfunction

  // Clears D of a dirty-test page in its own stage and removes the page from
  // the L1, so that a load installs it again with D clear.
  task automatic reset_dirty(int map_index);
    sst_fence_t fence;
    sst_ctx_t   ctx;
    ctx   = model_normalize(contexts[maps[map_index].context_index]);
    fence = '0;
    if (map_index == special_keeper) begin
      maps[map_index].s1_perm.d = 1'b0;
      fence.kind = FENCE_VS_ALL;
    end else begin
      maps[map_index].g_perm.d = 1'b0;
      fence.kind = FENCE_G_VMID;
    end
    fence.virt = ctx.virt;
    fence.vmid = ctx.vmid;
    fence_q.push_back(fence);
    repeat (2) @(negedge clk);
    wait_retired(200);
    directed_q.push_back(request_to(map_index, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(300);
  endtask

  // runs the queued requests to the end, toggling the A/D enable at random
  task automatic run_switching(int toggle_pct, int limit);
    int waited;
    waited = 0;
    while ((directed_q.size() > 0 || groups.size() > 0) && waited < limit) begin
      @(negedge clk);
      waited++;
      if ($urandom_range(0, 99) < toggle_pct) begin
        cfg.hw_ad_enable = !cfg.hw_ad_enable;
        if (groups.size() > 0) cover_switch_outstanding++;
      end
    end
    cfg.hw_ad_enable = 1'b1;
    wait_idle(limit);
  endtask

  task automatic expect_status(directed_t item, bit present, string name);
    logic               [$bits(sst_ctx_t)+VPN_W-1:0] key;
    sst_lookup_status_e                              status;
    key = {model_normalize(item.ctx), item.va[VPN_W+11:12]};
    if (!last_status.exists(key)) fail($sformatf("%s: no response recorded", name));
    status = last_status[key];

    // a hit is expected only where the model knew the entry was kept
    if (present && !last_sure[key]) begin
      fail($sformatf("%s: va %h may have been replaced, the case needs more room", name, item.va));
    end
    if (present && status != LOOKUP_HIT) begin
      fail($sformatf("%s: va %h answered %s, expected a hit", name, item.va, status.name()));
    end
    if (!present && (status == LOOKUP_HIT || status == LOOKUP_FAULT)) begin
      fail($sformatf("%s: va %h answered %s from a removed entry", name, item.va, status.name()));
    end
  endtask

  int special_dirty[2];
  int special_wclear[2];
  int special_user;
  int special_guest;
  int special_aclear;
  int special_g_dirty;
  int special_g_access;
  int special_keeper;
  int special_final_guest;
  int special_split;
  int special_global;
  int special_join;
  int special_stay;
  int special_ad_dirty;
  int special_ad_access;
  int special_ad_guest;
  int special_napot;
  int special_napot_guest;
  int special_g_napot;
  int special_s1_napot;
  int special_s1_pbmt;
  int special_g_pbmt;
  int special_table;
  int special_g_only_pbmt;

  task automatic build_world();
    int count;
    contexts[0] = make_ctx(1'b0, MODE_SV39, 1, MODE_SV48, 33, 10);
    contexts[1] = make_ctx(1'b0, MODE_SV39, 2, MODE_BARE, 0, 11);
    contexts[2] = make_ctx(1'b0, MODE_SV48, 1, MODE_BARE, 0, 12);
    contexts[3] = make_ctx(1'b1, MODE_SV39, 1, MODE_SV39, 5, 13);
    contexts[4] = make_ctx(1'b1, MODE_SV48, 3, MODE_SV48, 6, 14);
    contexts[5] = make_ctx(1'b1, MODE_BARE, 1, MODE_SV39, 5, 15);
    contexts[6] = make_ctx(1'b1, MODE_SV39, 1, MODE_BARE, 5, 13);

    // the same VAs in every context, so a context mix-up shows as a wrong PPN
    for (int index = 0; index < N_CONTEXTS; index++) begin
      add_mapping(index, 'h10, LEVEL_4K, 0, 0, 1, 1'b0);
      add_mapping(index, 'h11, LEVEL_4K, 0, 0, 1, 1'b0);
      add_mapping(index, 'h200, LEVEL_2M, 0, 300, 2, 1'b0);
    end
    add_mapping(0, 'h40000, LEVEL_1G, 0, 'h1234, 2, 1'b0);
    add_mapping(3, 'h40000, LEVEL_1G, 0, 'h1234, 2, 1'b0);
    add_mapping(4, 'h8000000, LEVEL_512G, 0, 'h12345, 2, 1'b0);
    add_mapping(2, 'h8000000, LEVEL_512G, 0, 'h12345, 2, 1'b0);
    add_mapping(0, 'h7fffff0, LEVEL_4K, 0, 0, 1, 1'b0);

    // global page shared by ASIDs 1 and 2
    add_mapping(0, 'h20, LEVEL_4K, 0, 0, 1, 1'b0);
    maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 1, u: 0, g: 1, a: 1, d: 1};
    special_global = maps.size() - 1;

    // pages for the merge and A/D cases
    for (int index = 0; index < 2; index++) begin
      add_mapping(2, 'h30 + index, LEVEL_4K, 0, 0, 1, 1'b0);
      maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 0, u: 0, g: 0, a: 1, d: 0};
      special_dirty[index] = maps.size() - 1;
      add_mapping(2, 'h32 + index, LEVEL_4K, 0, 0, 1, 1'b0);
      maps[maps.size()-1].s1_perm = '{r: 1, w: 0, x: 0, u: 0, g: 0, a: 1, d: 0};
      special_wclear[index] = maps.size() - 1;
    end
    add_mapping(2, 'h34, LEVEL_4K, 0, 0, 1, 1'b0);
    maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 0, u: 1, g: 0, a: 1, d: 1};
    special_user = maps.size() - 1;
    add_mapping(3, 'h34, LEVEL_4K, 0, 0, 1, 1'b0);
    maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 1, u: 0, g: 0, a: 1, d: 1};
    maps[maps.size()-1].g_perm = '{r: 1, w: 0, x: 0, u: 1, g: 0, a: 1, d: 1};
    special_guest = maps.size() - 1;
    add_mapping(2, 'h35, LEVEL_4K, 0, 0, 1, 1'b0);
    maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 0, u: 0, g: 0, a: 0, d: 0};
    special_aclear = maps.size() - 1;
    add_mapping(2, 'h38, LEVEL_4K, 0, 0, 1, 1'b0);
    maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 1, u: 0, g: 0, a: 1, d: 0};
    special_keeper = maps.size() - 1;
    add_mapping(3, 'h36, LEVEL_4K, 0, 0, 1, 1'b0);
    maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 0, u: 0, g: 0, a: 1, d: 1};
    maps[maps.size()-1].g_perm = '{r: 1, w: 1, x: 0, u: 1, g: 0, a: 1, d: 0};
    special_g_dirty = maps.size() - 1;
    add_mapping(3, 'h37, LEVEL_4K, 0, 0, 1, 1'b0);
    maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 0, u: 0, g: 0, a: 1, d: 1};
    maps[maps.size()-1].g_perm = '{r: 1, w: 1, x: 0, u: 1, g: 0, a: 0, d: 0};
    special_g_access = maps.size() - 1;
    add_mapping(3, 'h39, LEVEL_4K, 0, 0, 1, 1'b0);
    maps[maps.size()-1].s1_perm = '{r: 1, w: 0, x: 1, u: 0, g: 0, a: 1, d: 0};
    maps[maps.size()-1].g_fault = 1'b1;
    special_final_guest = maps.size() - 1;
    // VS-stage leaves whose PTE page the G stage keeps read-only
    add_mapping(3, 'h3b, LEVEL_4K, 0, 0, 1, 1'b0);
    maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 0, u: 0, g: 0, a: 1, d: 0};
    maps[maps.size()-1].g_perm = '{r: 1, w: 1, x: 1, u: 1, g: 0, a: 1, d: 1};
    maps[maps.size()-1].pte_read_only = 1'b1;
    special_ad_dirty = maps.size() - 1;
    add_mapping(3, 'h3c, LEVEL_4K, 0, 0, 1, 1'b0);
    maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 1, u: 0, g: 0, a: 0, d: 0};
    maps[maps.size()-1].g_perm = '{r: 1, w: 1, x: 1, u: 1, g: 0, a: 1, d: 1};
    maps[maps.size()-1].pte_read_only = 1'b1;
    special_ad_access = maps.size() - 1;
    add_mapping(3, 'h3d, LEVEL_4K, 0, 0, 1, 1'b0);
    maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 0, u: 0, g: 0, a: 1, d: 0};
    maps[maps.size()-1].g_perm = '{r: 1, w: 0, x: 0, u: 1, g: 0, a: 1, d: 1};
    maps[maps.size()-1].pte_read_only = 1'b1;
    special_ad_guest = maps.size() - 1;

    add_mapping(3, 'h600, LEVEL_2M, 0, 7, 2, 1'b0);
    maps[maps.size()-1].level = LEVEL_4K;
    maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 0, u: 0, g: 0, a: 1, d: 1};
    maps[maps.size()-1].g_perm = '{r: 1, w: 1, x: 0, u: 1, g: 0, a: 1, d: 1};
    special_split = maps.size() - 1;

    // a supervisor page for the drain-cycle join, and one with A clear on the
    // slice of the G-stage fault page, so that a drain there sends again
    add_mapping(2, 'h3a, LEVEL_4K, 0, 0, 1, 1'b0);
    maps[maps.size()-1].s1_perm = '{r: 1, w: 1, x: 1, u: 0, g: 0, a: 1, d: 1};
    special_join = maps.size() - 1;
    special_stay = -1;
    for (longint raw = 'h50; raw < 'h60; raw++) begin
      if (special_stay < 0 && sst_ref_slice_of(
              vpn_in(2, raw), model_normalize(contexts[2]).vmid, N_SLICES
          ) == sst_ref_slice_of(
              maps[special_guest].base, model_normalize(contexts[3]).vmid, N_SLICES
          )) begin
        add_mapping(2, raw, LEVEL_4K, 0, 0, 1, 1'b0);
        special_stay = maps.size() - 1;
      end
    end
    if (special_stay < 0) fail("no page on the slice of the G-stage fault page");
    dirty_pages = '{special_keeper, special_g_dirty};
    maps[special_stay].s1_perm = '{r: 1, w: 1, x: 1, u: 0, g: 0, a: 0, d: 0};

    // NAPOT pages: a first-stage NAPOT leaf alone, over a larger G-stage
    // leaf and over a 4 KiB one, and a G-stage NAPOT leaf under a 2 MiB
    // first-stage leaf
    special_napot       = add_napot(0, 'h4a0, LEVEL_4K, 1'b1, LEVEL_4K, 1'b1, 5);
    special_napot_guest = add_napot(3, 'h4a0, LEVEL_4K, 1'b1, LEVEL_4K, 1'b1, 9);
    special_s1_napot    = add_napot(3, 'h4c0, LEVEL_4K, 1'b1, LEVEL_4K, 1'b0, 3);
    special_g_napot     = add_napot(3, 'hc00, LEVEL_2M, 1'b0, LEVEL_4K, 1'b1, 7);
    void'(add_napot(5, 'h4e0, LEVEL_4K, 1'b0, LEVEL_4K, 1'b1, 2));
    void'(add_napot(4, 'h4e0, LEVEL_4K, 1'b1, LEVEL_4K, 1'b1, 12));

    // PBMT in each stage, and a VS-stage table page with a G-stage PBMT
    special_s1_pbmt = add_napot(2, 'h3e, LEVEL_4K, 1'b0, LEVEL_4K, 1'b0, 0);
    maps[special_s1_pbmt].s1_pbmt = PBMT_NC;
    special_g_pbmt = add_napot(3, 'h3e, LEVEL_4K, 1'b0, LEVEL_4K, 1'b0, 0);
    maps[special_g_pbmt].s1_pbmt = PBMT_PMA;
    maps[special_g_pbmt].g_pbmt  = PBMT_IO;
    special_table = add_napot(3, 'h3f, LEVEL_4K, 1'b0, LEVEL_4K, 1'b0, 0);
    maps[special_table].s1_pbmt    = PBMT_PMA;
    maps[special_table].g_pbmt     = PBMT_PMA;
    maps[special_table].table_pbmt = 1'b1;
    special_g_only_pbmt = add_napot(5, 'h3f, LEVEL_4K, 1'b0, LEVEL_4K, 1'b0, 0);
    maps[special_g_only_pbmt].g_pbmt = PBMT_NC;

    // random flagged table pages among the guest pages
    foreach (maps[index]) begin
      if (maps[index].context_index inside {3, 4} && !maps[index].bulk && $urandom_range(0, 5) == 0)
        maps[index].table_pbmt = 1'b1;
    end
    maps[special_guest].table_pbmt = 1'b0;
    maps[special_g_dirty].table_pbmt = 1'b0;
    maps[special_ad_dirty].table_pbmt = 1'b0;
    maps[special_ad_access].table_pbmt = 1'b0;
    maps[special_ad_guest].table_pbmt = 1'b0;
    maps[special_final_guest].table_pbmt = 1'b0;
    maps[special_split].table_pbmt = 1'b0;
    maps[special_table].table_pbmt = 1'b1;

    // bulk pages to force replacement
    for (int index = 0; index < BULK_PAGES; index++) begin
      add_mapping(1, 'h1000 + index, LEVEL_4K, 0, 0, 1, 1'b1);
    end

    // Where this exceeds the array, the random traffic runs with replacement
    // and the directed cases that expect hits make room first.
    count = 0;
    foreach (maps[index]) begin
      if (!maps[index].bulk) begin
        count += (maps[index].offset_count > 1 && page_of(maps[index].offsets[0], maps[index].level)
                  != page_of(maps[index].offsets[1], maps[index].level)) ? 2 : 1;
      end
    end
    $display("working set: %0d entries, %0d mappings, %0d-entry array", count, maps.size(),
             N_ENTRIES);
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Capacity
  // ===========================================================================
  // N_ENTRIES host pages fill the empty array and must all hit. One more page
  // evicts exactly one of them, which a pass of lookups with the slice held
  // off then shows as exactly one miss.
  task automatic capacity_case();
    int        pages  [$];
    int        held;
    int        evicts;
    directed_t probe;
    foreach (maps[index]) begin
      if (maps[index].bulk && maps[index].s1_perm.a && pages.size() <= N_ENTRIES)
        pages.push_back(index);
    end
    if (pages.size() <= N_ENTRIES)
      fail($sformatf(
           "%0d bulk pages with A set, capacity case needs %0d", pages.size(), N_ENTRIES + 1));
    set_quiet_slices();
    flush_all();

    // fill to capacity
    evicts = cover_evict;
    for (int page = 0; page < N_ENTRIES; page++) begin
      directed_q.push_back(request_to(pages[page], 0, ACCESS_LOAD, PRIV_S));
      wait_idle(100);
    end
    for (int page = 0; page < N_ENTRIES; page++) begin
      logic [$bits(sst_ctx_t)+VPN_W-1:0] key;
      probe = request_to(pages[page], 0, ACCESS_LOAD, PRIV_S);
      directed_q.push_back(probe);
      wait_idle(100);
      key = {model_normalize(probe.ctx), probe.va[VPN_W+11:12]};
      if (!last_sure[key]) fail($sformatf("capacity page %0d not held by the model", page));
    end

    // one page more, then every page once with the slice held off
    directed_q.push_back(request_to(pages[N_ENTRIES], 0, ACCESS_LOAD, PRIV_S));
    wait_idle(100);
    if (cover_evict != evicts + 1) fail("the fill past capacity was not taken as an eviction");
    delay_min = 4 * N_ENTRIES + 40;
    delay_max = delay_min;
    for (int page = 0; page <= N_ENTRIES; page++) begin
      directed_q.push_back(request_to(pages[page], 0, ACCESS_LOAD, PRIV_S));
    end
    wait_idle(delay_min + 300);
    set_quiet_slices();
    held = 0;
    for (int page = 0; page <= N_ENTRIES; page++) begin
      logic [$bits(sst_ctx_t)+VPN_W-1:0] key;
      probe = request_to(pages[page], 0, ACCESS_LOAD, PRIV_S);
      key   = {model_normalize(probe.ctx), probe.va[VPN_W+11:12]};
      if (last_status[key] == LOOKUP_HIT || last_status[key] == LOOKUP_FAULT) held++;
    end
    if (held != N_ENTRIES) begin
      $display("DIRECTED l1_capacity: FAIL, %0d of %0d pages held, expected %0d", held,
               N_ENTRIES + 1, N_ENTRIES);
      case_failures++;
    end else begin
      $display("DIRECTED l1_capacity: ok, %0d of %0d pages held", held, N_ENTRIES + 1);
    end
  endtask

  // ===========================================================================
  // A/D enable switched across a denied A/D drain
  // ===========================================================================
  // A walk whose VS-stage A/D write the G stage denies gets a store and a
  // fetch as waiters (and a load on the A-clear leaf), and a last store that
  // joins up to the drain cycle. The enable is set for the walk and then
  // follows every 4-bit pattern over the cycle before the landing, the
  // landing, the drain and the cycle after.
  task automatic ad_denied_switch_case();
    int        pages [3];
    int        reached_off;
    int        reached_cleared;
    int        reached_restored;
    directed_t first;
    pages            = '{special_ad_dirty, special_ad_access, special_ad_guest};
    reached_off      = cover_ad_denied_off;
    reached_cleared  = cover_ad_denied_cleared;
    reached_restored = cover_ad_denied_restored;
    set_quiet_slices();
    delay_min        = 6;
    delay_max        = 6;
    cfg.hw_ad_enable = 1'b1;

    foreach (pages[page]) begin
      for (int pattern = 0; pattern < 16; pattern++) begin
        for (int late = 4; late < 8; late++) begin
          int waited;
          first = request_to(pages[page], 0, (page == 1) ? ACCESS_LOAD : ACCESS_STORE, PRIV_S);
          ad_switch_vpn   = first.va[VPN_W+11:12];
          ad_switch_due   = -1;
          ad_switch_watch = 1'b1;

          // one request per cycle from the first, the late store at its offset
          directed_q.push_back(first);
          directed_q.push_back(request_to(pages[page], 0, ACCESS_STORE, PRIV_S));
          directed_q.push_back(request_to(pages[page], 0, ACCESS_FETCH, PRIV_S));
          if (page == 1) directed_q.push_back(request_to(pages[page], 0, ACCESS_LOAD, PRIV_S));
          else directed_q.push_back(idle_cycle());
          repeat (late - 4) directed_q.push_back(idle_cycle());
          directed_q.push_back(request_to(pages[page], 0, ACCESS_STORE, PRIV_S));

          // enable of the next cycle, from the landing planned at the grant
          waited = 0;
          while ((directed_q.size() > 0 || groups.size() > 0 || landings.size() > 0)
                 && waited < 300) begin
            @(negedge clk);
            waited++;
            if (ad_switch_due >= 0) begin
              longint offset;
              offset           = cycle + 2 - ad_switch_due;
              cfg.hw_ad_enable = (offset < 0 || offset > 3) ? 1'b1 : pattern[offset];
            end
          end
          cfg.hw_ad_enable = 1'b1;
          ad_switch_watch  = 1'b0;
          if (ad_switch_due < 0) fail("denied A/D walk of the switch case never granted");
          wait_idle(300);
        end
      end
    end

    set_quiet_slices();
    if (cover_ad_denied_off == reached_off || cover_ad_denied_cleared == reached_cleared
        || cover_ad_denied_restored == reached_restored) begin
      $display("DIRECTED l1_ad_denied_drain_ad_off: FAIL, off %0d, cleared %0d, set again %0d",
               cover_ad_denied_off - reached_off, cover_ad_denied_cleared - reached_cleared,
               cover_ad_denied_restored - reached_restored);
      case_failures++;
    end else begin
      $display("DIRECTED l1_ad_denied_drain_ad_off: ok, off %0d, cleared %0d, set again %0d",
               cover_ad_denied_off - reached_off, cover_ad_denied_cleared - reached_cleared,
               cover_ad_denied_restored - reached_restored);
    end
  endtask

  // ===========================================================================
  // Directed epoch and flash cases
  // ===========================================================================
  task automatic directed_epoch_cases();
    directed_t  target;
    sst_fence_t fence;
    int         before_send;
    int         before_drop;
    int         before_resend;
    int         before_keep;
    int         before_hits;
    int         before_arrivals;
    int         present;
    int         sure;
    int         vmid_list       [$];

    set_quiet_slices();
    delay_min  = 6;
    delay_max  = 6;
    retire_min = 30;
    retire_max = 30;

    // l1_miss_sent_in_arrival_cycle: the miss is granted three cycles after it
    // is queued here, and the message is timed to arrive in that cycle
    flush_host();
    target        = request_to(1, 0, ACCESS_LOAD, PRIV_S);
    before_send   = cover_send_in_arrival;
    before_drop   = cover_drop_later;
    before_resend = cover_resend_after_retire;
    directed_q.push_back(target);
    timed_fence_q.push_back('{due: cycle + 3, fence: fence_by_va(target)});
    wait_idle(300);
    if (cover_send_in_arrival == before_send) fail("miss not sent in the arrival cycle");
    if (cover_drop_later == before_drop) fail("result of a miss sent in the arrival cycle kept");
    if (cover_resend_after_retire == before_resend) fail("no re-send after the retire");
    $display("DIRECTED l1_miss_sent_in_arrival_cycle: ok");

    // a covering message passes while the response is on its way
    flush_host();
    target        = request_to(1, 0, ACCESS_LOAD, PRIV_S);
    before_drop   = cover_drop_later;
    before_resend = cover_resend_after_retire;
    directed_q.push_back(target);
    timed_fence_q.push_back('{due: cycle + 6, fence: fence_by_va(target)});
    wait_idle(300);
    if (cover_drop_later == before_drop) fail("result covered in flight was kept");
    if (cover_resend_after_retire == before_resend) fail("no re-send after the retire");
    $display("DIRECTED l1_drop_until_retire: ok");

    // a message of another ASID passes the same way and changes nothing
    flush_host();
    target      = request_to(1, 0, ACCESS_LOAD, PRIV_S);
    before_drop = cover_drop_later;
    before_keep = cover_keep_watched;
    fence       = fence_by_va(target);
    fence.kind  = FENCE_VS_VA_ASID;
    fence.asid  = target.ctx.asid + 1'b1;
    directed_q.push_back(target);
    timed_fence_q.push_back('{due: cycle + 6, fence: fence});
    wait_idle(300);
    if (cover_drop_later != before_drop) fail("result dropped by a message that does not cover it");
    if (cover_keep_watched == before_keep) fail("non-covering message not watched");
    $display("DIRECTED l1_non_covering_kept: ok");

    // global entries survive a fence by ASID
    target = request_to(special_global, 0, ACCESS_LOAD, PRIV_S);
    directed_q.push_back(target);
    wait_idle(300);
    directed_q.push_back(target);
    wait_idle(300);
    expect_status(target, 1'b1, "global before the fence");
    fence      = '0;
    fence.kind = FENCE_VS_ASID;
    fence.asid = target.ctx.asid;
    fence_q.push_back(fence);
    repeat (2) @(negedge clk);
    directed_q.push_back(target);
    wait_idle(300);
    expect_status(target, 1'b1, "global after the ASID fence");
    $display("DIRECTED l1_global_survives_asid_fence: ok");

    // a fence by VA inside a first-stage superpage removes its 4 KiB combined entries
    wait_retired(200);
    make_room(2);
    for (int round = 0; round < 2; round++) begin
      directed_q.push_back(request_to(special_split, 0, ACCESS_LOAD, PRIV_S));
      directed_q.push_back(request_to(special_split, 1, ACCESS_LOAD, PRIV_S));
      wait_idle(300);
    end
    expect_status(request_to(special_split, 0, ACCESS_LOAD, PRIV_S), 1'b1, "split page 0");
    expect_status(request_to(special_split, 1, ACCESS_LOAD, PRIV_S), 1'b1, "split page 7");
    target    = request_to(special_split, 0, ACCESS_LOAD, PRIV_S);
    target.va = va_of(target.ctx, maps[special_split].base + 300, 0);
    fence_q.push_back(fence_by_va(target));
    repeat (2) @(negedge clk);
    directed_q.push_back(request_to(special_split, 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(special_split, 1, ACCESS_LOAD, PRIV_S));
    wait_idle(300);
    expect_status(request_to(special_split, 0, ACCESS_LOAD, PRIV_S), 1'b0, "split page 0");
    expect_status(request_to(special_split, 1, ACCESS_LOAD, PRIV_S), 1'b0, "split page 7");
    $display("DIRECTED l1_superpage_va_fence: ok");

    // one hit per cycle while a message of another VM arrives every cycle
    retire_min = 1;
    retire_max = 4;
    wait_retired(200);
    target = request_to(special_global, 0, ACCESS_LOAD, PRIV_S);
    directed_q.push_back(target);
    wait_idle(300);
    before_hits     = cover_hit_in_arrival;
    before_arrivals = cover_arrivals;
    for (int count = 0; count < 40; count++) begin
      fence      = '0;
      fence.kind = sst_fence_kind_e'(count % 7);
      fence.virt = 1'b1;
      fence.vmid = VMID_W'(6);
      fence.asid = target.ctx.asid;
      fence.addr = target.va;
      fence_q.push_back(fence);
      directed_q.push_back(target);
    end
    wait_idle(300);
    if (cover_arrivals - before_arrivals != 40) fail("messages not delivered");
    if (cover_hit_in_arrival - before_hits < 38) begin
      fail($sformatf(
           "%0d hits in arrival cycles, expected 38 or more", cover_hit_in_arrival - before_hits));
    end
    $display("DIRECTED l1_hits_during_messages: ok");

    // the GPA type removes every entry of its VMID
    retire_min = 2;
    retire_max = 40;
    wait_retired(200);
    foreach (maps[index]) begin
      if (!maps[index].bulk) directed_q.push_back(request_to(index, 0, ACCESS_LOAD, PRIV_S));
    end
    wait_idle(2000);
    wait_retired(200);

    // as many pages of the VMID as the array holds, each looked up twice
    foreach (maps[index]) begin
      if (!maps[index].bulk && contexts[maps[index].context_index].virt
          && contexts[maps[index].context_index].vmid == VMID_W'(5)
          && vmid_list.size() < N_ENTRIES) begin
        vmid_list.push_back(index);
      end
    end
    make_room(missing_entries(vmid_list));
    repeat (2) begin
      foreach (vmid_list[item]) begin
        directed_q.push_back(request_to(vmid_list[item], 0, ACCESS_LOAD, PRIV_S));
      end
      wait_idle(2000);
    end
    present = 0;
    sure    = 0;
    foreach (vmid_list[item]) begin
      logic     [$bits(sst_ctx_t)+VPN_W-1:0] key;
      mapping_t                              map;
      map = maps[vmid_list[item]];
      key = {model_normalize(contexts[map.context_index]), VPN_W'(map.base + map.offsets[0])};
      if (last_status.exists(
              key
          ) && (last_status[key] == LOOKUP_HIT || last_status[key] == LOOKUP_FAULT)) begin
        present++;
      end
      if (last_sure.exists(key) && last_sure[key]) sure++;
    end
    if (sure < 3) fail($sformatf("only %0d entries of the VMID before the GPA fence", sure));
    wait_retired(200);
    fence      = '0;
    fence.kind = FENCE_G_GPA;
    fence.virt = 1'b1;
    fence.vmid = VMID_W'(5);
    fence.addr = 64'h1234_5000;
    fence_q.push_back(fence);
    repeat (2) @(negedge clk);
    foreach (vmid_list[item]) begin
      directed_q.push_back(request_to(vmid_list[item], 0, ACCESS_LOAD, PRIV_S));
    end
    wait_idle(2000);
    foreach (vmid_list[item]) begin
      expect_status(request_to(vmid_list[item], 0, ACCESS_LOAD, PRIV_S), 1'b0, "GPA fence");
    end
    $display("DIRECTED l1_gpa_removes_vmid: ok, %0d entries removed, %0d answered from the array",
             sure, present);
  endtask


  // ===========================================================================
  // Walk fault and its request key
  // ===========================================================================
  // A fault carries no leaf, so a fence is tested against the request key
  // (Sv39, so 1 GiB) and not against the faulting page. The request faults
  // on page 1 of an unmapped ASID. The fence is active at the send, or is
  // timed for the drain cycle, one cycle after the landing.
  task automatic fault_key_run(sst_fence_t fence, bit at_drain, bit covers, output string problem);
    directed_t item;
    item     = request_to(0, 0, ACCESS_LOAD, PRIV_S);
    item.ctx = make_ctx(1'b0, MODE_SV39, 5, MODE_BARE, 0, 20);
    item.va  = va_of(item.ctx, VPN_W'(1), 'h123);
    item     = with_tag(item, 3);

    key_vpn           = VPN_W'(1);
    key_ctx           = model_normalize(item.ctx);
    key_tag           = 3;
    key_fence         = fence;
    key_covers        = covers;
    key_entry         = -1;
    key_arrive        = -1;
    key_retire        = -1;
    key_drops         = 0;
    key_drain_arrival = 1'b0;
    key_completions   = 0;
    key_completed     = -1;
    key_fault         = FAULT_NONE;
    key_sends.delete();
    key_watch = 1'b1;

    if (at_drain) begin
      timed_fence_q.push_back('{due: cycle + 4 + delay_min, fence: fence});
    end else begin
      fence_q.push_back(fence);
      repeat (2) @(negedge clk);
    end
    directed_q.push_back(item);
    wait_idle(300);
    wait_retired(200);
    key_watch = 1'b0;

    problem = "";
    if (key_sends.size() == 0 || key_arrive < 0) problem = "request or fence not seen";
    else if (at_drain && !key_drain_arrival) problem = "fence did not arrive in the drain cycle";
    else if (!at_drain && !(key_arrive < key_sends[0] && key_retire >= key_sends[0]))
      problem = "fence not active at the send";
    else if (key_sends.size() != (covers ? 2 : 1) || key_drops != (covers ? 1 : 0))
      problem = $sformatf("%0d sends, %0d drops", key_sends.size(), key_drops);
    else if (covers && key_sends[1] <= key_retire)
      problem = $sformatf("sent again in cycle %0d, retire in cycle %0d", key_sends[1], key_retire);
    else if (key_completions != 1 || key_fault != FAULT_PAGE || key_completed <= key_sends[$])
      problem = $sformatf("%0d completions, last %s", key_completions, key_fault.name());
  endtask

  task automatic fault_key_case();
    sst_fence_t fence;
    sst_fence_t outside;
    string      problem;
    string      failures;
    set_quiet_slices();
    delay_min  = 6;
    delay_max  = 6;
    retire_min = 30;
    retire_max = 30;
    wait_retired(200);

    // same 1 GiB region as page 1, and the next region
    fence         = '0;
    fence.kind    = FENCE_VS_VA_ASID;
    fence.asid    = ASID_W'(5);
    fence.addr    = 64'h2000;
    outside       = fence;
    outside.addr  = 64'h4000_2000;

    failures = "";
    fault_key_run(fence, 1'b0, 1'b1, problem);
    if (problem != "") failures = {failures, " active at the send: ", problem, ";"};
    fault_key_run(fence, 1'b1, 1'b1, problem);
    if (problem != "") failures = {failures, " arriving in the drain: ", problem, ";"};
    fault_key_run(outside, 1'b0, 1'b0, problem);
    if (problem != "") failures = {failures, " other region, active: ", problem, ";"};
    fault_key_run(outside, 1'b1, 1'b0, problem);
    if (problem != "") failures = {failures, " other region, arriving: ", problem, ";"};
    if (failures != "") begin
      $display("DIRECTED l1_fault_request_key: FAIL,%s", failures);
      case_failures++;
    end else begin
      $display("DIRECTED l1_fault_request_key: ok");
    end
    retire_min = 2;
    retire_max = 40;
  endtask

  // ===========================================================================
  // NAPOT pages, memory types and the table-page flag
  // ===========================================================================
  function automatic directed_t with_enables(directed_t item, bit s1_pbmte, bit g_pbmte);
    directed_t result;
    result               = item;
    result.attr.s1_pbmte = s1_pbmte;
    result.attr.g_pbmte  = g_pbmte;
    return result;
  endfunction

  // a load of the page at the given distance from the mapping's base
  function automatic directed_t request_at(int map_index, int distance);
    directed_t item;
    item    = request_to(map_index, 0, ACCESS_LOAD, PRIV_S);
    item.va = va_of(item.ctx, maps[map_index].base + VPN_W'(distance), 'h40);
    return item;
  endfunction

  task automatic expect_counted(int reached, int after, string name);
    if (after == reached) fail($sformatf("%s: case not reached", name));
    $display("DIRECTED %s: ok", name);
  endtask

  // fills the page at distance 0, fences the page at fence_distance and
  // looks the first page up again
  task automatic napot_fence_case(int map_index, int fence_distance, bit kept, string name);
    flush_all();
    directed_q.push_back(request_at(map_index, 0));
    wait_idle(300);
    directed_q.push_back(request_at(map_index, 0));
    wait_idle(300);
    expect_status(request_at(map_index, 0), 1'b1, {name, " before the fence"});
    fence_q.push_back(fence_by_va(request_at(map_index, fence_distance)));
    repeat (2) @(negedge clk);
    wait_retired(200);
    directed_q.push_back(request_at(map_index, 0));
    wait_idle(300);
    expect_status(request_at(map_index, 0), kept, {name, " after the fence"});
  endtask

  task automatic napot_pbmt_cases();
    int reached;
    int reached_other;
    int napot_maps[3];
    int g_maps[2];
    set_quiet_slices();
    piece_pct  = 0;
    retire_min = 20;
    retire_max = 20;

    // a 64 KiB entry filled from a walk serves every page of its range
    napot_maps = '{special_napot, special_napot_guest, special_g_napot};
    flush_all();
    reached = cover_napot_other_page;
    foreach (napot_maps[item]) begin
      directed_q.push_back(request_to(napot_maps[item], 0, ACCESS_LOAD, PRIV_S));
      wait_idle(300);
      directed_q.push_back(request_to(napot_maps[item], 1, ACCESS_LOAD, PRIV_S));
      wait_idle(300);
      expect_status(request_to(napot_maps[item], 1, ACCESS_LOAD, PRIV_S), 1'b1, "64 KiB entry");
    end
    if (cover_napot_other_page - reached < 3) fail("64 KiB hits on other pages not reached");
    $display("DIRECTED l1_napot_entry_hits_range: ok");

    // an L2 answer on a NAPOT piece fills its own 4 KiB page
    flush_all();
    piece_pct = 100;
    reached    = cover_piece_fill;
    foreach (napot_maps[item]) begin
      directed_q.push_back(request_to(napot_maps[item], 0, ACCESS_LOAD, PRIV_S));
      wait_idle(300);
      directed_q.push_back(request_to(napot_maps[item], 1, ACCESS_LOAD, PRIV_S));
      wait_idle(300);
      expect_status(request_to(napot_maps[item], 1, ACCESS_LOAD, PRIV_S), 1'b0, "4 KiB piece");
    end
    piece_pct = 0;
    expect_counted(reached, cover_piece_fill, "l1_napot_piece_fills_4k");

    // The address fence tests the first-stage leaf range with its NAPOT
    // form. A page of the same first-stage leaf removes the entry, whatever
    // the combined size, and a page outside it leaves the entry.
    reached = cover_napot_fence;
    napot_fence_case(special_napot, 9, 1'b0, "NAPOT leaf, other page");
    napot_fence_case(special_napot, 16, 1'b1, "NAPOT leaf, next range");
    napot_fence_case(special_s1_napot, 3, 1'b0, "NAPOT leaf over 4 KiB");
    napot_fence_case(special_g_napot, 300, 1'b0, "2 MiB leaf over NAPOT");
    napot_fence_case(special_g_napot, 512, 1'b1, "2 MiB leaf over NAPOT, next leaf");
    expect_counted(reached, cover_napot_fence, "l1_napot_fence_range");

    // A result in flight is dropped by a fence of another page of its
    // first-stage leaf.
    reached       = cover_napot_drop;
    reached_other = cover_drop_later;
    flush_all();
    directed_q.push_back(request_at(special_s1_napot, 0));
    timed_fence_q.push_back('{due: cycle + 6, fence: fence_by_va(request_at(special_s1_napot, 3))});
    wait_idle(300);
    wait_retired(200);
    directed_q.push_back(request_at(special_g_napot, 0));
    timed_fence_q.push_back('{due: cycle + 6, fence: fence_by_va(request_at(special_g_napot, 300))});
    wait_idle(300);
    wait_retired(200);
    directed_q.push_back(request_at(special_split, 0));
    timed_fence_q.push_back('{due: cycle + 6, fence: fence_by_va(request_at(special_split, 300))});
    wait_idle(300);
    wait_retired(200);
    if (cover_drop_later - reached_other < 3) fail("results in flight kept");
    expect_counted(reached, cover_napot_drop, "l1_napot_drop_in_flight");

    // first-stage PBMT with its enable clear faults on the hit channel
    flush_all();
    reached       = cover_pbmt_hit_fault;
    reached_other = cover_hit_typed;
    directed_q.push_back(request_to(special_s1_pbmt, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(300);
    directed_q.push_back(request_to(special_s1_pbmt, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(300);
    directed_q.push_back(with_enables(request_to(special_s1_pbmt, 0, ACCESS_LOAD, PRIV_S), 1'b0, 1'b1));
    wait_idle(300);
    if (last_status[{model_normalize(contexts[maps[special_s1_pbmt].context_index]),
                     VPN_W'(maps[special_s1_pbmt].base)}] != LOOKUP_FAULT) begin
      fail("first-stage PBMT under a clear enable not a hit-channel fault");
    end
    if (cover_hit_typed == reached_other) fail("NC hit not reached");
    expect_counted(reached, cover_pbmt_hit_fault, "l1_s1_pbmt_hit_fault");

    // G-stage PBMT with its enable clear takes the miss path and completes
    // with the guest-page fault and its GPA, also for G-stage-only pages
    reached       = cover_g_pbmt_cpl;
    reached_other = cover_g_pbmt_slow;
    g_maps = '{special_g_pbmt, special_g_only_pbmt};
    foreach (g_maps[item]) begin
      int map_index;
      map_index = g_maps[item];
      directed_q.push_back(request_to(map_index, 0, ACCESS_LOAD, PRIV_S));
      wait_idle(300);
      directed_q.push_back(with_enables(request_to(map_index, 0, ACCESS_LOAD, PRIV_S), 1'b1, 1'b0));
      wait_idle(300);
    end
    if (cover_g_pbmt_slow - reached_other < 2) fail("G-stage PBMT slow misses not reached");
    expect_counted(reached, cover_g_pbmt_cpl, "l1_g_pbmt_guest_fault");

    // a flagged entry is a miss under a clear G-stage enable
    reached = cover_table_slow;
    directed_q.push_back(request_to(special_table, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(300);
    directed_q.push_back(with_enables(request_to(special_table, 0, ACCESS_LOAD, PRIV_S), 1'b1, 1'b0));
    wait_idle(300);
    directed_q.push_back(request_to(special_table, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(300);
    expect_status(request_to(special_table, 0, ACCESS_LOAD, PRIV_S), 1'b1, "flagged entry kept");
    expect_counted(reached, cover_table_slow, "l1_table_flag_slow_miss");

    // merged requests with both G-stage enables, in both orders, on a
    // flagged page and on a page with a G-stage PBMT leaf only
    reached       = cover_enable_stay;
    reached_other = cover_enable_keep;
    for (int order = 0; order < 4; order++) begin
      int map_index;
      map_index = (order < 2) ? special_table : special_g_pbmt;
      flush_all();
      directed_q.push_back(with_enables(request_to(map_index, 0, ACCESS_LOAD, PRIV_S), 1'b1, order % 2 == 0));
      directed_q.push_back(with_enables(request_to(map_index, 0, ACCESS_LOAD, PRIV_S), 1'b1, order % 2 != 0));
      wait_idle(300);
    end
    if (cover_enable_keep == reached_other) fail("merged enables on an unflagged page not reached");
    expect_counted(reached, cover_enable_stay, "l1_merge_other_g_enable");
    retire_min = 2;
    retire_max = 40;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    cycle              = 0;
    rst_n              = 1'b1;
    cfg                = CFG_RESET;
    random_enable      = 1'b0;
    request_pct        = 70;
    fence_pct          = 0;
    target_fence_pct   = 0;
    bad_address_pct    = 0;
    bulk_enable        = 1'b0;
    budget_tag         = -1;
    budget_arm         = 1'b0;
    budget_cycles      = 6;
    budget_seen        = -1;
    retry_once         = 1'b0;
    piece_pct          = 0;
    case_failures      = 0;
    order_watch        = 1'b0;
    ad_switch_watch    = 1'b0;
    ad_switch_due      = -1;
    ready_before       = 1'b0;
    core_l1_req_valid  = 1'b0;
    core_l1_req        = '0;
    xbar_l1_req_ready  = '0;
    xbar_l1_land_valid = '0;
    xbar_l1_land       = '0;
    ring_l1_msg_valid  = 1'b0;
    ring_l1_msg        = '0;
    ring_retire        = '0;
    retire_min         = 2;
    retire_max         = 40;
    next_retire        = '0;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      issuer_arrive[issuer] = -1;
      issuer_retire[issuer] = -1;
    end
    set_quiet_slices();
    build_world();

    // The reset falls after time zero so that the asynchronous reset sees an
    // edge whatever the random initial value of rst_n.
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // idle L2 hit budget
    budget_arm = 1'b1;
    directed_q.push_back(request_to(0, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(100);
    if (cover_budget == 0) fail("idle L2 hit budget not measured");

    // A plain miss that joins an entry in its drain cycle completes in that
    // drain with its own verdict. The first request is permitted and the
    // joiner, from user mode on a supervisor page, takes a page fault. The
    // joiner's tag last served a permitted miss, so that a verdict taken from
    // the tag table shows. The gap is swept so that the joiner's response
    // meets the drain.
    begin
      int reached;
      reached = cover_plain_drain_join;
      for (int gap = 0; gap < 7; gap++) begin
        flush_host();
        directed_q.push_back(with_tag(request_to(special_join, 0, ACCESS_LOAD, PRIV_S), 5));
        wait_idle(300);
        flush_host();
        directed_q.push_back(with_tag(request_to(special_join, 0, ACCESS_LOAD, PRIV_S), 6));
        repeat (gap) directed_q.push_back(idle_cycle());
        directed_q.push_back(with_tag(request_to(special_join, 0, ACCESS_LOAD, PRIV_U), 5));
        wait_idle(300);
      end
      if (cover_plain_drain_join == reached) begin
        $display("DIRECTED l1_plain_join_in_drain: FAIL, no join in a drain cycle");
        case_failures++;
      end else if (plain_join_verdict != FAULT_PAGE) begin
        $display("DIRECTED l1_plain_join_in_drain: FAIL, joiner completed with %s",
                 plain_join_verdict.name());
        case_failures++;
      end else begin
        $display("DIRECTED l1_plain_join_in_drain: ok");
      end
    end

    // hit every cycle
    for (int count = 0; count < 30; count++)
    directed_q.push_back(request_to(0, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(200);

    // four outstanding misses, then a fifth page is retried and a known page joins
    delay_min = 30;
    delay_max = 40;
    for (int index = 1; index < 5; index++)
    directed_q.push_back(request_to(index * 3, 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(16, 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(3, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(300);
    if (cover_retry == 0 || cover_join == 0) fail("full miss queue not reached");

    // misses waiting for one slice are sent oldest first
    begin
      directed_t                  order_items[L1_MISS];
      logic      [     VPN_W-1:0] order_vpn  [L1_MISS];
      logic      [SLICE_ID_W-1:0] order_slice[L1_MISS];
      int                         first_bulk;
      first_bulk = -1;
      foreach (maps[index]) begin
        if (maps[index].bulk && first_bulk < 0) first_bulk = index;
      end
      for (int index = 0; index < L1_MISS; index++) begin
        order_items[index] = request_to(first_bulk + index, 0, ACCESS_LOAD, PRIV_S);
        order_vpn[index] = order_items[index].va[VPN_W+11:12];
        order_slice[index] =
            sst_ref_slice_of(order_vpn[index], model_normalize(order_items[index].ctx).vmid, N_SLICES);
        if (order_slice[index] != order_slice[0]) fail("order check pages map to different slices");
      end

      set_quiet_slices();
      ready_pct   = 0;
      order_watch = 1'b1;
      order_granted.delete();
      for (int index = 0; index < L1_MISS; index++) directed_q.push_back(order_items[index]);
      repeat (12) @(negedge clk);
      ready_pct = 100;
      wait_idle(200);
      order_watch = 1'b0;

      if (order_granted.size() != L1_MISS) fail("order check missed a grant");
      for (int index = 0; index < L1_MISS; index++) begin
        if (order_granted[index] != order_vpn[index]) begin
          fail($sformatf(
               "slice grant %0d to vpn %h ahead of the older miss to vpn %h",
               index,
               order_granted[index],
               order_vpn[index]
               ));
        end
      end
    end

    // merged load and store, both orders
    delay_min = 8;
    delay_max = 10;
    directed_q.push_back(request_to(special_dirty[0], 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(special_dirty[0], 0, ACCESS_STORE, PRIV_S));
    directed_q.push_back(request_to(special_dirty[1], 0, ACCESS_STORE, PRIV_S));
    directed_q.push_back(request_to(special_dirty[1], 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(special_wclear[0], 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(special_wclear[0], 0, ACCESS_STORE, PRIV_S));
    wait_idle(300);
    directed_q.push_back(request_to(special_wclear[1], 0, ACCESS_STORE, PRIV_S));
    directed_q.push_back(request_to(special_wclear[1], 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(special_user, 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(special_user, 0, ACCESS_LOAD, PRIV_U));
    wait_idle(300);
    directed_q.push_back(request_to(special_user, 0, ACCESS_STORE, PRIV_U));
    directed_q.push_back(request_to(special_user, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(300);
    if (!INSTRUCTION && (cover_stay == 0 || cover_page_cpl == 0)) fail("merge cases not reached");

    // G-stage fault on a hit goes down the miss path
    directed_q.push_back(request_to(special_guest, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(300);
    directed_q.push_back(request_to(special_guest, 0, ACCESS_STORE, PRIV_S));
    wait_idle(300);
    if (cover_guest_cpl == 0 || cover_slow == 0) fail("G-stage fault path not reached");

    // final G-stage fault, merged load and store in both orders, W clear in the VS leaf
    delay_min = 8;
    delay_max = 10;
    directed_q.push_back(request_to(special_final_guest, 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(special_final_guest, 0, ACCESS_STORE, PRIV_S));
    wait_idle(300);
    directed_q.push_back(request_to(special_final_guest, 0, ACCESS_STORE, PRIV_S));
    directed_q.push_back(request_to(special_final_guest, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(300);
    if (cover_vs_permitted < 2 || (!INSTRUCTION && cover_vs_denied < 2)) begin
      fail("first-stage check on a final G-stage fault not reached");
    end

    // VS-stage A/D write that the G stage denies, with merged waiters of
    // other access types: a store's walk on a D-clear leaf with a load and a
    // fetch merged, an A-clear leaf, and a load's walk that leaves a merged
    // store to find the denial on its own walk
    directed_q.push_back(request_to(special_ad_dirty, 0, ACCESS_STORE, PRIV_S));
    directed_q.push_back(request_to(special_ad_dirty, 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(special_ad_dirty, 0, ACCESS_FETCH, PRIV_S));
    wait_idle(300);
    directed_q.push_back(request_to(special_ad_access, 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(special_ad_access, 0, ACCESS_STORE, PRIV_S));
    directed_q.push_back(request_to(special_ad_access, 0, ACCESS_FETCH, PRIV_U));
    wait_idle(300);
    directed_q.push_back(request_to(special_ad_guest, 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(special_ad_guest, 0, ACCESS_STORE, PRIV_S));
    wait_idle(300);
    if (cover_ad_denied_guest == 0 || cover_ad_denied_page == 0
        || (!INSTRUCTION && (cover_ad_denied_stay == 0 || cover_ad_unchecked_stay == 0))) begin
      fail("merged waiters of a denied VS-stage A/D write not reached");
    end

    ad_denied_switch_case();

    // A store that hits a D-clear entry and whose response cycle is the drain
    // cycle of the miss entry it joins completes in that drain. Stores keep
    // hitting the entry every cycle while the miss that sets D drains.
    begin
      int reached;
      reached = cover_slow_drain_join;
      directed_q.push_back(request_to(special_keeper, 0, ACCESS_LOAD, PRIV_S));
      wait_idle(300);
      delay_min = 6;
      delay_max = 6;
      for (int count = 0; count < 12; count++) begin
        directed_q.push_back(request_to(special_keeper, 0, ACCESS_STORE, PRIV_S));
      end
      wait_idle(300);
      if (!INSTRUCTION && cover_slow_drain_join == reached) begin
        $display("DIRECTED l1_slow_join_in_drain: FAIL, no slow miss joined in a drain cycle");
        case_failures++;
      end else if (!INSTRUCTION && slow_join_verdict != FAULT_NONE) begin
        $display("DIRECTED l1_slow_join_in_drain: FAIL, joiner completed with %s",
                 slow_join_verdict.name());
        case_failures++;
      end else begin
        $display("DIRECTED l1_slow_join_in_drain: ok");
      end
    end

    // Stores to a page held with D clear and then with D set, in each stage.
    // The gap is swept so that the drain of the page falls in the request
    // cycle of one of the stores, and the array must hold one copy of it.
    if (!INSTRUCTION) begin
      int reached_drain;
      int reached_place;
      reached_drain = cover_request_drain_store;
      reached_place = cover_in_place;
      copy_watch    = 1'b1;
      set_quiet_slices();
      foreach (dirty_pages[page]) begin
        for (int gap = 0; gap < 8; gap++) begin
          directed_t store;
          store = request_to(dirty_pages[page], 0, ACCESS_STORE, PRIV_S);
          reset_dirty(dirty_pages[page]);
          directed_q.push_back(store);
          repeat (gap) directed_q.push_back(idle_cycle());
          repeat (6) directed_q.push_back(store);
          wait_idle(300);
          directed_q.push_back(store);
          wait_idle(300);
          expect_status(store, 1'b1, "store after D was set");
        end
      end
      if (cover_request_drain_store == reached_drain || cover_in_place == reached_place) begin
        $display("DIRECTED l1_store_dirty_drain_in_request: FAIL, drains %0d, in-place fills %0d",
                 cover_request_drain_store - reached_drain, cover_in_place - reached_place);
        case_failures++;
      end else begin
        $display("DIRECTED l1_store_dirty_drain_in_request: ok, %0d drains, %0d in-place fills",
                 cover_request_drain_store - reached_drain, cover_in_place - reached_place);
      end

      // a long store stream to each page, D cleared again every round
      reached_place = cover_in_place;
      delay_min     = SLICE_HIT_DELAY;
      delay_max     = 12;
      for (int round = 0; round < 12; round++) begin
        foreach (dirty_pages[page]) reset_dirty(dirty_pages[page]);
        for (int count = 0; count < 60; count++) begin
          directed_q.push_back(request_to(dirty_pages[count%2], 0, ACCESS_STORE, PRIV_S));
          repeat ($urandom_range(0, 2)) directed_q.push_back(idle_cycle());
        end
        wait_idle(2000);
      end
      set_quiet_slices();
      if (cover_in_place - reached_place < 24 || copies_max > 1) begin
        $display("DIRECTED l1_store_stream_one_copy: FAIL, %0d in-place fills, at most %0d copies",
                 cover_in_place - reached_place, copies_max);
        case_failures++;
      end else begin
        $display("DIRECTED l1_store_stream_one_copy: ok, %0d in-place fills, at most %0d copy",
                 cover_in_place - reached_place, copies_max);
      end
      copy_watch = 1'b0;

      // One store per cycle to a page held with D clear. The first fill sets
      // D, and a refill of the page that writes the same entry again must not
      // turn a later store of the stream into a miss.
      set_quiet_slices();
      stream_late = 0;
      foreach (dirty_pages[page]) begin
        reset_dirty(dirty_pages[page]);
        stream_fill_cycle = -1;
        stream_watch      = 1'b1;
        repeat (60) directed_q.push_back(request_to(dirty_pages[page], 0, ACCESS_STORE, PRIV_S));
        wait_idle(600);
        stream_watch = 1'b0;
        if (stream_fill_cycle < 0) fail("store stream never completed a miss");
      end
      if (stream_late != 0) begin
        $display("DIRECTED l1_store_stream_hits_after_fill: FAIL, %0d stores after the fill not hits",
                 stream_late);
        case_failures++;
      end else begin
        $display("DIRECTED l1_store_stream_hits_after_fill: ok");
      end
    end

    // A/D clear with hardware update disabled
    cfg.hw_ad_enable = 1'b0;
    directed_q.push_back(request_to(special_aclear, 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(special_g_access, 0, ACCESS_LOAD, PRIV_S));
    directed_q.push_back(request_to(special_g_dirty, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(300);
    directed_q.push_back(request_to(special_g_dirty, 0, ACCESS_STORE, PRIV_S));
    wait_idle(300);
    if (!INSTRUCTION && cover_guest_ad == 0) begin
      fail("G-stage A/D fault with hardware update disabled not reached");
    end
    cfg.hw_ad_enable = 1'b1;

    // Stores to pages held with D clear in each stage while hardware A/D
    // updates are disabled. A VS-stage D clear is a page fault on the hit
    // channel, and a G-stage D clear takes the miss path and completes with
    // the guest-page fault. Then the enable is switched under store traffic.
    if (!INSTRUCTION) begin
      int reached_fault;
      int reached_guest;
      int reached_slow;
      directed_t keeper_store;
      keeper_store  = request_to(special_keeper, 0, ACCESS_STORE, PRIV_S);
      reached_fault = cover_dirty_fault_hit;
      reached_guest = cover_guest_ad;
      reached_slow  = cover_slow_ad_disabled;
      set_quiet_slices();
      foreach (dirty_pages[page]) reset_dirty(dirty_pages[page]);
      cfg.hw_ad_enable = 1'b0;
      repeat (2) @(negedge clk);
      directed_q.push_back(keeper_store);
      directed_q.push_back(request_to(special_g_dirty, 0, ACCESS_STORE, PRIV_S));
      wait_idle(300);
      cfg.hw_ad_enable = 1'b1;
      if (cover_dirty_fault_hit == reached_fault || cover_guest_ad == reached_guest
          || cover_slow_ad_disabled == reached_slow) begin
        $display("DIRECTED l1_store_dirty_ad_disabled: FAIL, hit faults %0d, guest faults %0d",
                 cover_dirty_fault_hit - reached_fault, cover_guest_ad - reached_guest);
        case_failures++;
      end else begin
        $display("DIRECTED l1_store_dirty_ad_disabled: ok");
      end

      reached_slow = cover_switch_outstanding;
      delay_min    = SLICE_HIT_DELAY;
      delay_max    = 10;
      for (int round = 0; round < 20; round++) begin
        foreach (dirty_pages[page]) reset_dirty(dirty_pages[page]);
        for (int count = 0; count < 40; count++) begin
          directed_q.push_back(request_to(
                               dirty_pages[$urandom_range(
                                   0, 1
                               )],
                               0,
                               ($urandom_range(
                                   0, 3
                               ) == 0) ? ACCESS_LOAD : ACCESS_STORE,
                               PRIV_S
                               ));
          repeat ($urandom_range(0, 1)) directed_q.push_back(idle_cycle());
        end
        run_switching(15, 3000);
      end
      set_quiet_slices();
      if (cover_switch_outstanding == reached_slow) begin
        $display("DIRECTED l1_ad_enable_switch_under_stores: FAIL, no switch with a miss pending");
        case_failures++;
      end else begin
        $display("DIRECTED l1_ad_enable_switch_under_stores: ok, %0d switches with misses pending",
                 cover_switch_outstanding - reached_slow);
      end
    end

    // every invalidation type against a warm array
    for (int kind = 0; kind < 7; kind++) begin
      sst_fence_t fence;
      directed_t  target;
      int         warm   [$];
      int         evicts;
      array_list(kind == 0 ? 0 : (kind * 5) % 21, warm);
      make_room(missing_entries(warm));
      evicts = cover_evict;
      foreach (warm[item]) directed_q.push_back(request_to(warm[item], 0, ACCESS_LOAD, PRIV_S));
      wait_idle(2000);
      target          = request_to(kind == 0 ? 0 : (kind * 5) % 21, 0, ACCESS_LOAD, PRIV_S);
      fence           = '0;
      fence.kind      = sst_fence_kind_e'(kind);
      fence.virt      = target.ctx.virt;
      fence.vmid      = target.ctx.vmid;
      fence.asid      = target.ctx.asid;
      fence.all_vmids = (kind == 4);
      fence.addr      = target.va;
      fence_q.push_back(fence);
      repeat (2) @(negedge clk);
      foreach (warm[item]) directed_q.push_back(request_to(warm[item], 0, ACCESS_LOAD, PRIV_S));
      wait_idle(2000);
      if (cover_evict != evicts)
        fail($sformatf("fence kind %0d: a fill of the warm array evicted", kind));
    end

    // l1_drain_in_arrival_cycle: a covering message arrives as the landing drains
    target_fence_pct = 100;
    for (int index = 0; index < 6; index++) begin
      sst_fence_t fence;
      directed_t  target;
      target     = request_to(index, 0, ACCESS_LOAD, PRIV_S);
      fence      = '0;
      fence.kind = FENCE_VS_ALL;
      fence.virt = target.ctx.virt;
      fence.vmid = target.ctx.vmid;
      fence_q.push_back(fence);
      repeat (2) @(negedge clk);
      directed_q.push_back(target);
      wait_idle(200);
      directed_q.push_back(request_to(index, 0, ACCESS_LOAD, PRIV_S));
      wait_idle(200);
    end
    target_fence_pct = 0;
    if (cover_fence_fill == 0) fail("invalidation in the cycle of a fill not reached");
    $display("DIRECTED l1_drain_in_arrival_cycle: ok, %0d drops", cover_fence_fill);

    capacity_case();

    directed_epoch_cases();

    fault_key_case();

    napot_pbmt_cases();

    // random traffic with backpressure, retries, faults and fences
    random_enable    = 1'b1;
    ready_pct        = 70;
    retry_pct        = 10;
    fault_pct        = 5;
    delay_min        = SLICE_HIT_DELAY;
    delay_max        = 25;
    fence_pct        = 8;
    target_fence_pct = 3;
    bad_address_pct  = 3;
    piece_pct        = 30;
    for (longint step = 0; step < RANDOM_RUN; step++) begin
      @(negedge clk);
      if (step == RANDOM_RUN / 4) cfg.hw_ad_enable = 1'b0;
      if (step == RANDOM_RUN / 2) cfg.hw_ad_enable = 1'b1;
      if (step % 10000 == 5000) begin
        reset_dut(2);
      end
    end

    // replacement with more pages than entries
    bulk_enable = 1'b1;
    fence_pct   = 2;
    repeat (30000) @(negedge clk);

    // quiesce
    random_enable    = 1'b0;
    target_fence_pct = 0;
    set_quiet_slices();
    wait_idle(2000);

    // reset again, then a request in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    directed_q.push_back(request_to(0, 0, ACCESS_LOAD, PRIV_S));
    rst_n = 1'b1;
    wait_idle(100);

    // An L2 hit after an L1 hit that fails only its G-stage permission leaves
    // with the plain misses, so it takes 6 cycles with an idle slice.
    set_quiet_slices();
    directed_q.push_back(request_to(special_guest, 0, ACCESS_LOAD, PRIV_S));
    wait_idle(300);
    budget_cycles = 0;
    budget_seen   = -1;
    budget_arm    = 1'b1;
    directed_q.push_back(request_to(special_guest, 0, ACCESS_STORE, PRIV_S));
    wait_idle(300);
    budget_cycles = 6;
    if (budget_seen != 6) begin
      $display("DIRECTED l1_slow_miss_idle_budget: FAIL, completed after %0d cycles, expected 6",
               budget_seen);
      case_failures++;
    end else begin
      $display("DIRECTED l1_slow_miss_idle_budget: ok");
    end

    // A miss answered retry keeps its place ahead of a later miss to its
    // slice, except a new miss placed in the landing cycle, which goes first.
    retry_order_case(0, 2, 1'b0);
    retry_order_case(2, 3, 1'b1);

    // An entry sent again after its drain goes after a slow miss to the same
    // slice placed in that cycle. The first request is denied, so its walk
    // leaves A clear, and the joiner is permitted and needs A. The slow miss
    // follows the joiner, and the gap before them is swept so that the drain
    // meets its placement. The order check above covers the rest.
    begin
      directed_t slow;
      int        reached;
      slow = request_to(special_guest, 0, ACCESS_STORE, PRIV_S);
      set_quiet_slices();
      cfg.hw_ad_enable = 1'b1;
      reached          = cover_requeue_slow;
      for (int gap = 0; gap < 6; gap++) begin
        maps[special_stay].s1_perm.a = 1'b0;
        flush_host();
        directed_q.push_back(request_to(special_guest, 0, ACCESS_LOAD, PRIV_S));
        wait_idle(300);
        directed_q.push_back(request_to(special_stay, 0, ACCESS_LOAD, PRIV_U));
        repeat (gap) directed_q.push_back(idle_cycle());
        directed_q.push_back(request_to(special_stay, 0, ACCESS_LOAD, PRIV_S));
        directed_q.push_back(slow);
        wait_idle(300);
      end
      if (cover_requeue_slow == reached) begin
        $display("DIRECTED l1_drain_resend_meets_slow_miss: FAIL, drain never met the placement");
        case_failures++;
      end else begin
        $display("DIRECTED l1_drain_resend_meets_slow_miss: ok");
      end
    end

    $display("hits %0d (longest run %0d), misses %0d, joins %0d, retries %0d, page faults %0d",
             cover_hit, cover_hit_run_max, cover_miss, cover_join, cover_retry, cover_fault_hit);
    $display(
        "guest A/D faults %0d, slow misses with updates disabled %0d, D-clear store faults %0d",
        cover_guest_ad, cover_slow_ad_disabled, cover_dirty_fault_hit);
    $display("slow misses presented at once %0d, in-place fills %0d", cover_slow_fast,
             cover_in_place);
    $display(
        "slow misses %0d, waiters kept %0d, re-sends %0d, drain joins %0d (slow %0d, plain %0d)",
        cover_slow, cover_stay, cover_resend, cover_drain_join, cover_slow_drain_join,
        cover_plain_drain_join);
    $display("fast path %0d, held back %0d", cover_fast, cover_fast_blocked);
    $display("first presentations checked for order %0d", cover_presented);
    $display("guest faults %0d, page faults %0d, walk faults %0d, slice retries %0d",
             cover_guest_cpl, cover_page_cpl, cover_result_fault, cover_land_retry);
    $display("fences %0d %0d %0d %0d %0d %0d %0d, removed %0d, fence on fill %0d",
             cover_fence_kind[0], cover_fence_kind[1], cover_fence_kind[2], cover_fence_kind[3],
             cover_fence_kind[4], cover_fence_kind[5], cover_fence_kind[6], cover_fence_removed,
             cover_fence_fill);
    $display("final G-stage faults given as page faults %0d, as guest-page faults %0d",
             cover_vs_denied, cover_vs_permitted);
    $display("denied VS-stage A/D writes: page faults %0d, guest-page faults %0d, sent again %0d",
             cover_ad_denied_page, cover_ad_denied_guest, cover_ad_denied_stay);
    $display("sent again for an unchecked VS-stage A/D write %0d", cover_ad_unchecked_stay);
    $display("A/D denials drained with updates off %0d, cleared after landing %0d, set again %0d",
             cover_ad_denied_off, cover_ad_denied_cleared, cover_ad_denied_restored);
    $display("address faults %0d, full queue %0d, hits after replacement %0d, first-cycle %0d",
             cover_address_fault, cover_full, cover_loose_hit, cover_reset_first);
    $display("sends in an arrival cycle %0d, drops %0d (walk faults %0d), kept while watched %0d",
             cover_send_in_arrival, cover_drop_later + cover_fence_fill, cover_drop_fault,
             cover_keep_watched);
    $display("re-sends after a retire %0d, hits in an arrival cycle %0d",
             cover_resend_after_retire, cover_hit_in_arrival);
    $display("fills that may evict %0d, arrays emptied to make room %0d", cover_evict,
             room_flushes);
    $display("64 KiB fills %0d, piece fills %0d, hits on other pages %0d, fences of other pages %0d",
             cover_napot_fill, cover_piece_fill, cover_napot_other_page, cover_napot_fence);
    $display("typed hits %0d, typed completions %0d, PBMT hit faults %0d, G-stage PBMT slow %0d",
             cover_hit_typed, cover_cpl_typed, cover_pbmt_hit_fault, cover_g_pbmt_slow);
    $display("flagged slow %0d, waiters walked again for their enable %0d, kept %0d, NAPOT drops %0d",
             cover_table_slow, cover_enable_stay, cover_enable_keep, cover_napot_drop);

    if (cover_hit_run_max < 20) fail("no run of hits in consecutive cycles");
    if (cover_fast == 0) fail("plain-miss presentation not checked");
    if (cover_resend == 0 || cover_land_retry == 0 || cover_result_fault == 0) begin
      fail("re-send cases not reached");
    end
    for (int kind = 0; kind < 7; kind++) begin
      if (cover_fence_kind[kind] == 0) fail($sformatf("fence kind %0d not issued", kind));
    end
    if (cover_fence_removed == 0 || cover_address_fault == 0 || cover_loose_hit == 0) begin
      fail("fence, address or replacement case not reached");
    end
    if (cover_drain_join == 0) fail("join in the drain cycle not reached");
    if (cover_ad_denied_off == 0 || cover_ad_denied_cleared == 0
        || cover_ad_denied_restored == 0) begin
      fail("denied VS-stage A/D write drained across an enable switch not reached");
    end
    if (cover_reset_first < 2) fail("request in the first cycle after reset not reached");
    if (cover_send_in_arrival == 0 || cover_drop_later == 0 || cover_drop_fault == 0
        || cover_keep_watched == 0 || cover_resend_after_retire == 0) begin
      fail("walk epoch cases not reached");
    end
    if (cover_napot_fill == 0 || cover_piece_fill == 0 || cover_hit_typed == 0 || cover_cpl_typed == 0
        || cover_g_pbmt_cpl == 0 || cover_table_slow == 0 || cover_enable_stay == 0) begin
      fail("NAPOT or PBMT case not reached");
    end
    if (case_failures > 0) fail($sformatf("%0d directed cases failed", case_failures));
    $display("RESULT: PASS l1");
    $finish;
  end

endmodule
