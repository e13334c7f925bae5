// =============================================================================
// tb_l2.sv : L2 slice unit testbench
// =============================================================================

module tb_l2
  import sst_pkg::*;
#(
    // context-table entries, MSHRs and fence issuers of the slice
    parameter int unsigned CONTEXTS = VM_TABLE_SIZE,
    parameter int unsigned MSHRS    = N_MSHR,
    parameter int unsigned ISSUERS  = MAX_CORES
);

  localparam int unsigned SLICE = 2;
  localparam int unsigned N_IDS = DEST_W;
  localparam int unsigned LOOKUP_LATENCY = 3;
  // cycles from a rewalk result to the new walk request of its MSHR (interface
  // specification, A and D updates), exact when no other MSHR dispatches
  localparam int unsigned REWALK_REQUEST = 19;
  localparam int unsigned CPL_LATENCY = 3;
  localparam int unsigned N_CTX = 44;
  localparam int unsigned N_PAGES = 96;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  // limits derived from the slice parameters
  localparam int unsigned HOT_CONTEXTS    = (CONTEXTS >= 16) ? 8 : (CONTEXTS >= 2) ? CONTEXTS / 2 : 1;
  localparam int unsigned REUSE_CONTEXTS  = CONTEXTS + 8;
  localparam int unsigned SWEEP_VA_FENCES = (ISSUERS > 4) ? 4 : ISSUERS - 1;

  // ---------------------------------------------------------------------------
  // Model types
  // ---------------------------------------------------------------------------
  typedef enum int {
    OUT_NONE,
    OUT_HIT,
    OUT_RETRY,
    OUT_DONE
  } outcome_e;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    sst_ctx_t         ctx;
    sst_attr_t        attr;
    longint           issue;
  } request_t;

  typedef struct packed {
    int               id;
    logic [VPN_W-1:0] vpn;
    sst_ctx_t         ctx;
    sst_attr_t        attr;
    longint           at;
  } send_t;

  typedef struct packed {
    logic [N_IDS-1:0]     waiters;
    sst_attr_t            first_attr;
    sst_ctx_t             ctx;
    logic [VPN_W-1:0]     vpn;
    bit                   walking;
    int                   mshr;
    longint               rewalk_cycle;
    logic [MAX_CORES-1:0] wait_on;
    int                   first_l1;
  } model_mshr_t;

  typedef struct packed {
    logic [ASID_W-1:0] asid;
    sst_leaf_t         leaf;
    logic              virt;
    logic [VMID_W-1:0] vmid;
    logic [VPN_W-1:0]  vpn;
    longint            revoked_until;
  } installed_t;

  // watch: invalidations active at the send or arrived since; lost: one of
  // them that covers the request was overwritten by its issuer's next message
  typedef struct packed {
    int                   mshr;
    logic [VPN_W-1:0]     vpn;
    sst_ctx_t             ctx;
    sst_attr_t            attr;
    longint               due;
    logic [MAX_CORES-1:0] watch;
    bit                   lost;
  } walk_t;

  typedef struct packed {
    walk_t           walk;
    sst_walk_rsp_t   rsp;
    longint unsigned mkey;
    bit              found;
    longint          check_at;
  } answer_t;

  typedef struct packed {
    int         issuer;
    sst_fence_t fence;
    longint     at;
  } fence_send_t;

  typedef struct packed {
    longint unsigned mkey;
    sst_l2_rsp_t     rsp;
    longint          cycle;
  } expected_cpl_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                             clk;
  logic                             rst_n = 1'b0;
  sst_cfg_t                         cfg;
  logic                             req_valid = 1'b0;
  sst_l2_req_t                      req;
  logic                             lookup_valid;
  sst_lookup_lane_t                 lookup;
  logic                             cpl_valid;
  sst_cpl_lane_t                    cpl;
  logic                             walk_valid;
  sst_walk_req_t                    walk;
  logic                             walk_ready = 1'b0;
  logic                             rsp_valid = 1'b0;
  sst_walk_rsp_t                    rsp;
  logic                             msg_valid = 1'b0;
  sst_inval_msg_t                   msg;
  logic             [MAX_CORES-1:0] retire;
  logic             [MAX_CORES-1:0] done;

  // The L2 enable can be forced low for a window of cycles. It changes on the
  // clock edge like the other inputs, so its first cycle is exact.
  sst_cfg_t                         cfg_dut;
  logic                             l2_off_q = 1'b0;

  always_comb begin
    cfg_dut = cfg;
    if (l2_off_q) cfg_dut.l2_enable = 1'b0;
  end

  sst_l2_slice #(
      .SLICE_ID(SLICE),
      .CONTEXTS(CONTEXTS),
      .MSHRS   (MSHRS),
      .ISSUERS (ISSUERS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg_dut),
      .xbar_slice_req_valid   (req_valid),
      .xbar_slice_req         (req),
      .slice_xbar_lookup_valid(lookup_valid),
      .slice_xbar_lookup      (lookup),
      .slice_xbar_cpl_valid   (cpl_valid),
      .slice_xbar_cpl         (cpl),
      .slice_pool_walk_valid  (walk_valid),
      .slice_pool_walk        (walk),
      .pool_slice_walk_ready  (walk_ready),
      .pool_slice_rsp_valid   (rsp_valid),
      .pool_slice_rsp         (rsp),
      .ring_slice_msg_valid   (msg_valid),
      .ring_slice_msg         (msg),
      .ring_retire            (retire),
      .slice_ring_done        (done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Hashing
  // ---------------------------------------------------------------------------
  function automatic longint unsigned mix(longint unsigned value);
    value = value ^ (value >> 33);
    value = value * 64'hff51_afd7_ed55_8ccd;
    value = value ^ (value >> 33);
    value = value * 64'hc4ce_b9fe_1a85_ec53;
    value = value ^ (value >> 33);
    return value;
  endfunction

  // context key without the ASID, as the slice tags its entries
  function automatic longint unsigned context_hash(sst_ctx_t ctx);
    longint unsigned hash;
    hash = mix(64'h1234 ^ longint'(ctx.virt));
    hash = mix(hash ^ longint'(ctx.vmid));
    hash = mix(hash ^ longint'(ctx.g_mode));
    hash = mix(hash ^ longint'(ctx.g_root));
    hash = mix(hash ^ longint'(ctx.s1_mode));
    hash = mix(hash ^ longint'(ctx.s1_root));
    return hash;
  endfunction

  // An MSHR is keyed by page, context and the G-stage PBMTE as the slice
  // uses it, which is clear for a request without a G stage.
  function automatic bit model_g_pbmte(sst_attr_t attr, sst_ctx_t ctx);
    if (!ctx.virt || ctx.g_mode == MODE_BARE) return 1'b0;
    return attr.g_pbmte;
  endfunction

  function automatic longint unsigned miss_key(sst_ctx_t ctx, logic [VPN_W-1:0] vpn, bit g_pbmte = 0);
    return mix(mix(mix(context_hash(ctx) ^ longint'(ctx.asid)) ^ longint'(vpn)) ^ longint'(g_pbmte));
  endfunction

  // size order with 64 KiB between 4 KiB and 2 MiB
  function automatic int size_rank(int level, bit napot);
    if (level == 0) return napot ? 1 : 0;
    return level + 1;
  endfunction

  function automatic logic [VPN_W-1:0] low_mask(int level);
    return (VPN_W'(1) << (9 * level)) - 1'b1;
  endfunction

  function automatic longint unsigned install_key(longint unsigned hash, logic [VPN_W-1:0] vpn,
                                                  int level);
    return mix(mix(hash ^ longint'(level)) ^ longint'(vpn & ~low_mask(level)));
  endfunction

  function automatic logic [PPN_W-1:0] with_low_bits(logic [PPN_W-1:0] page, logic [VPN_W-1:0] vpn,
                                                     int level);
    logic [PPN_W-1:0] mask;
    mask = PPN_W'(low_mask(level));
    return (page & ~mask) | (PPN_W'(vpn) & mask);
  endfunction

  // ---------------------------------------------------------------------------
  // Page-table model
  // ---------------------------------------------------------------------------
  // Mappings are a fixed function of the context and the page. Each walk
  // picks its own A and D bits, so one page can be cached with different
  // A/D states over time.
  int force_s1_level = -1;
  int force_g_level = -1;
  int force_dirty = -1;
  int access_clear_percent = 10;
  int fault_percent = 5;
  int rewalk_percent = 3;
  int force_rewalk_count = 0;
  int force_global = -1;
  int force_s1_napot = -1;
  int force_g_napot = -1;
  int force_s1_pbmt = -1;
  int force_g_pbmt = -1;
  int force_table_pbmt = -1;
  int napot_percent = 30;
  int pbmt_percent = 30;
  int table_pbmt_percent = 15;

  // a new value stands for page tables rewritten in place
  longint unsigned remap_salt = 0;

  function automatic bit pick_chance(longint unsigned hash, int forced, int percent);
    if (forced >= 0) return forced[0];
    return int'(hash % 100) < percent;
  endfunction

  function automatic sst_pbmt_e pick_pbmt(longint unsigned hash, int forced);
    int draw;
    if (forced >= 0) return sst_pbmt_e'(forced);
    draw = int'(hash % 100);
    if (draw >= pbmt_percent) return PBMT_PMA;
    return (draw < pbmt_percent / 2) ? PBMT_NC : PBMT_IO;
  endfunction

  function automatic int pick_level(longint unsigned hash, sst_mode_e mode, int forced);
    int draw;
    if (forced >= 0) return forced;
    draw = int'(hash % 100);
    if (draw < 50) return 0;
    if (draw < 75) return 1;
    if (draw < 90 || mode != MODE_SV48) return 2;
    return 3;
  endfunction

  function automatic sst_perm_t pick_perm(longint unsigned hash, bit user, bit global_allowed);
    sst_perm_t perm;
    perm.r = hash[0] | hash[1];
    perm.w = perm.r & hash[2];
    perm.x = hash[3] | ~perm.r;
    perm.u = user | hash[4];
    perm.g = global_allowed && (hash[12:8] == 5'd3);
    perm.a = 1'b1;
    perm.d = 1'b1;
    return perm;
  endfunction

  // NAPOT regions and PBMT types are functions of the leaf, so the sixteen
  // pages of a region see one PTE. The table-page flag is a function of the
  // VS-stage path down to the level-1 table.
  function automatic sst_leaf_t page_table_leaf(sst_ctx_t ctx, logic [VPN_W-1:0] vpn);
    sst_leaf_t                   leaf;
    bit                          s1_on;
    bit                          g_on;
    bit                          s1_napot;
    bit                          g_napot;
    longint unsigned             s1_hash;
    longint unsigned             g_hash;
    longint unsigned             base;
    int                          s1_level;
    int                          g_level;
    int                          rank;
    logic            [VPN_W-1:0] gpage;

    leaf = '0;
    s1_on = (ctx.s1_mode != MODE_BARE);
    g_on = ctx.virt && (ctx.g_mode != MODE_BARE);
    s1_hash = mix(
        64'h51 ^ longint'(ctx.s1_root) ^ (longint'(ctx.vmid) << 44) ^ (longint'(ctx.virt) << 60)
        ^ remap_salt);
    g_hash = mix(64'h97 ^ longint'(ctx.g_root) ^ (longint'(ctx.vmid) << 44) ^ remap_salt);

    // first stage
    s1_napot = 1'b0;
    if (s1_on) begin
      s1_level = pick_level(mix(s1_hash ^ longint'(vpn >> 27)), ctx.s1_mode, force_s1_level);
      if (s1_level == 0) begin
        s1_napot = pick_chance(mix(s1_hash ^ longint'(vpn >> NAPOT_BITS) ^ 64'h4e41), force_s1_napot,
                               napot_percent);
      end
      if (s1_napot) begin
        base  = mix(s1_hash ^ longint'(vpn >> NAPOT_BITS) ^ 64'h4e41_0000_0000);
        gpage = (VPN_W'(base) & VPN_W'(36'hf_ffff_ffff) & ~VPN_W'(4'hf)) | (vpn & VPN_W'(4'hf));
      end else begin
        base = mix(s1_hash ^ longint'(vpn >> (9 * s1_level)) ^ (longint'(s1_level) << 56));
        gpage = (VPN_W'(base) & VPN_W'(36'hf_ffff_ffff) & ~low_mask(s1_level)) |
            (vpn & low_mask(s1_level));
      end
      leaf.s1_perm = pick_perm(mix(base), !ctx.virt ? base[20] : 1'b0, 1'b1);
      if (force_global >= 0) leaf.s1_perm.g = force_global[0];
      leaf.s1_pbmt = pick_pbmt(mix(base ^ 64'h9b), force_s1_pbmt);
    end else begin
      s1_level = 3;
      gpage = vpn;
      leaf.s1_perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b1, g: 1'b0, a: 1'b1, d: 1'b1};
      leaf.s1_pbmt = PBMT_PMA;
    end

    // G stage
    g_napot = 1'b0;
    if (g_on) begin
      g_level = pick_level(mix(g_hash ^ longint'(gpage >> 27)), ctx.g_mode, force_g_level);
      if (g_level == 0) begin
        g_napot = pick_chance(mix(g_hash ^ longint'(gpage >> NAPOT_BITS) ^ 64'h4e47), force_g_napot,
                              napot_percent);
      end
      if (g_napot) begin
        base = mix(g_hash ^ longint'(gpage >> NAPOT_BITS) ^ 64'h4e47_0000_0000);
        leaf.ppn = (PPN_W'(base) & PPN_W'(40'hff_ffff_ffff) & ~PPN_W'(4'hf)) | (PPN_W'(gpage) & PPN_W'(4'hf));
      end else begin
        base = mix(g_hash ^ longint'(gpage >> (9 * g_level)) ^ (longint'(g_level) << 56));
        leaf.ppn = with_low_bits(PPN_W'(base) & PPN_W'(40'hff_ffff_ffff), gpage, g_level);
      end
      leaf.g_perm = pick_perm(mix(base ^ 64'h77), 1'b1, 1'b0);
      leaf.g_perm.u = 1'b1;
      leaf.g_perm.g = 1'b0;
      leaf.g_pbmt = pick_pbmt(mix(base ^ 64'h3c), force_g_pbmt);
    end else begin
      g_level = 3;
      leaf.ppn = PPN_W'(gpage);
      leaf.g_perm = '1;
      leaf.g_pbmt = PBMT_PMA;
    end

    // single-stage G translation is placed and fenced by its only stage
    if (!s1_on) begin
      s1_level = g_level;
      s1_napot = g_napot;
    end

    // a VS-stage table page with a G-stage leaf of nonzero PBMT
    leaf.table_pbmt = s1_on && g_on && pick_chance(
        mix(s1_hash ^ g_hash ^ longint'(vpn >> 18) ^ 64'h7462), force_table_pbmt, table_pbmt_percent);

    // combined size, the smaller of the two
    rank = size_rank(s1_level, s1_napot);
    if (size_rank(g_level, g_napot) < rank) rank = size_rank(g_level, g_napot);

    leaf.gppn     = PPN_W'(gpage);
    leaf.s1_level = sst_level_e'(s1_level);
    leaf.s1_napot = s1_napot;
    leaf.g_level  = sst_level_e'(g_level);
    leaf.g_napot  = g_napot;
    leaf.level    = sst_level_e'((rank <= 1) ? 0 : rank - 1);
    leaf.napot    = (rank == 1);
    return leaf;
  endfunction

  function automatic sst_walk_rsp_t walk_result(walk_t pending);
    sst_walk_rsp_t result;
    bit            store;
    bit            s1_on;
    bit            g_on;

    store                        = (pending.attr.access == ACCESS_STORE);
    s1_on                        = (pending.ctx.s1_mode != MODE_BARE);
    g_on                         = pending.ctx.virt && (pending.ctx.g_mode != MODE_BARE);

    result.slice                 = SLICE_ID_W'(SLICE);
    result.mshr                  = MSHR_ID_W'(pending.mshr);
    result.rewalk                = 1'b0;
    result.dropped               = 1'b0;
    result.result.fault          = FAULT_NONE;
    result.result.fault_gpa      = '0;
    result.result.fault_implicit = 1'b0;
    result.result.leaf           = page_table_leaf(pending.ctx, pending.vpn);

    // A and D as the walk leaves them
    if (s1_on) begin
      result.result.leaf.s1_perm.a = ($urandom_range(99) >= access_clear_percent);
      result.result.leaf.s1_perm.d = result.result.leaf.s1_perm.a
          && ((force_dirty >= 0) ? force_dirty[0] : (store || $urandom_range(1) == 1));
    end
    if (g_on) begin
      result.result.leaf.g_perm.a = ($urandom_range(99) >= access_clear_percent);
      result.result.leaf.g_perm.d = result.result.leaf.g_perm.a
          && ((force_dirty >= 0) ? force_dirty[0] : (store || $urandom_range(1) == 1));
    end

    // faults and A/D retry exhaustion
    if (force_rewalk_count > 0) begin
      force_rewalk_count--;
      result.rewalk = 1'b1;
    end else if ($urandom_range(99) < rewalk_percent) begin
      result.rewalk = 1'b1;
    end else if ($urandom_range(99) < fault_percent) begin
      result.result.fault          = sst_fault_e'($urandom_range(3, 1));
      result.result.fault_gpa      = {$urandom, $urandom};
      result.result.fault_implicit = $urandom_range(1);
    end else if (result.result.leaf.table_pbmt && !model_g_pbmte(pending.attr, pending.ctx)) begin
      // the implicit read of a flagged table page under the enable clear
      result.result.fault          = FAULT_GUEST_PAGE;
      result.result.fault_gpa      = {8'h0, result.result.leaf.gppn ^ PPN_W'(16'h5a5a), 12'h0};
      result.result.fault_implicit = 1'b1;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  longint                         cycle = 0;
  int                             errors = 0;
  bit             [    N_IDS-1:0] outstanding;
  request_t                       request_of              [    N_IDS];
  outcome_e                       outcome                 [    N_IDS];
  sst_l2_rsp_t                    outcome_rsp             [    N_IDS];
  int                             issued_id               [        8];
  send_t                          send_queue              [        $];
  model_mshr_t                    mshrs                   [longint unsigned];
  walk_t                          walks                   [        $];
  expected_cpl_t                  expected                [        $];
  installed_t                     installed               [longint unsigned] [$];
  int                             walk_count              [longint unsigned];
  int                             reset_cycles = 0;
  bit                             random_traffic = 0;
  bit                             thrash = 0;
  int                             random_percent = 70;
  int                             walk_ready_percent = 80;
  int                             latency_max = 40;
  bit                             hold_walks = 0;
  int                             hits = 0;
  int                             retries = 0;
  int                             completions = 0;
  int                             walks_seen = 0;
  int                             rewalks_seen = 0;
  int                             rewalk_gaps[$];
  int                             resets_seen = 0;

  // A directed request answered retry is presented again, as an L1 does.
  bit                             directed                [    N_IDS];
  bit                             resend_retries = 1;
  int                             resent_retries = 0;

  // messages of issuers at or above ISSUERS, which the slice ignores
  int                             ignored_seen = 0;

  longint                         reset_release_cycle = 0;
  logic                           rst_n_last = 1'b0;
  sst_ctx_t                       ctx_pool                [    N_CTX];
  logic           [    VPN_W-1:0] page_pool               [  N_PAGES];

  // invalidations: one descriptor per issuer as the ring delivers them
  answer_t                        answering               [        $];
  fence_send_t                    fence_queue             [        $];
  sst_fence_t                     applied_fences          [        $];
  sst_fence_t                     fence_of                [MAX_CORES];
  longint                         fence_arrive            [MAX_CORES];
  longint                         fence_retire            [MAX_CORES];
  longint                         fence_done              [MAX_CORES];
  longint                         retire_at               [MAX_CORES];
  bit             [MAX_CORES-1:0] fence_owed;
  bit                             auto_retire = 1;
  int                             retire_delay = 0;
  int                             force_marked_count = 0;
  int                             drops_seen = 0;
  int                             cancels_seen = 0;
  int                             fences_seen = 0;
  bit                             random_fences = 0;
  int                             latency_max_of          [        3];
  int                             va_arrivals_since       [MAX_CORES];
  int                             latency_count_of        [        3];
  logic           [MAX_CORES-1:0] retire_next = '0;
  logic           [MAX_CORES-1:0] retire_q = '0;
  logic                           msg_valid_next = 1'b0;
  sst_inval_msg_t                 msg_next;
  logic                           enable_before = 1'b1;
  longint                         l2_off_from = NEVER;
  longint                         l2_off_until = NEVER;
  logic                           l2_off_next = 1'b0;

  // next-cycle inputs, applied on the rising edge
  logic                           rst_n_next = 1'b0;
  logic                           req_valid_next;
  sst_l2_req_t                    req_next;
  logic                           walk_ready_next;
  logic                           rsp_valid_next;
  sst_walk_rsp_t                  rsp_next;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  function automatic int id_of(logic [L1_ID_W-1:0] l1, logic [MISS_ID_W-1:0] entry);
    return int'({l1, entry});
  endfunction

  function automatic void model_clear();
    outstanding = '0;
    for (int index = 0; index < 8; index++) issued_id[index] = -1;
    mshrs.delete();
    walks.delete();
    expected.delete();
    installed.delete();
    answering.delete();
    fence_queue.delete();
    fence_owed = '0;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      fence_arrive[issuer] = NEVER;
      fence_retire[issuer] = NEVER;
      fence_done[issuer]   = -NEVER;
      retire_at[issuer]    = NEVER;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Invalidation coverage, from the fence type table
  // ---------------------------------------------------------------------------
  function automatic bit model_covers(sst_fence_t fence, bit virt, logic [VMID_W-1:0] vmid,
                                      logic [ASID_W-1:0] asid, bit is_global, logic [VPN_W-1:0] vpn,
                                      int s1_level, bit s1_napot = 0);
    bit               in_scope;
    bit               same_asid;
    bit               in_leaf;
    logic [VPN_W-1:0] fence_vpn;
    fence_vpn = VPN_W'(fence.addr >> 12);
    in_scope  = fence.virt ? (virt && vmid == fence.vmid) : !virt;
    same_asid = !is_global && asid == fence.asid;
    in_leaf   = (vpn >> (9 * s1_level)) == (fence_vpn >> (9 * s1_level));
    if (s1_napot) in_leaf = (vpn >> NAPOT_BITS) == (fence_vpn >> NAPOT_BITS);
    case (fence.kind)
      FENCE_VS_VA_ASID: return in_scope && same_asid && in_leaf;
      FENCE_VS_ASID:    return in_scope && same_asid;
      FENCE_VS_VA:      return in_scope && in_leaf;
      FENCE_VS_ALL:     return in_scope;
      FENCE_G_GPA:      return virt && (fence.all_vmids || vmid == fence.vmid);
      FENCE_G_VMID:     return virt && vmid == fence.vmid;
      FENCE_G_ALL:      return virt;
      default:          return 0;
    endcase
  endfunction

  // A fault or rewalk has no leaf and is tested as the walk request itself.
  function automatic bit result_covered(sst_fence_t fence, sst_ctx_t ctx, logic [VPN_W-1:0] vpn,
                                        sst_walk_rsp_t result);
    if (result.rewalk || result.result.fault != FAULT_NONE) return request_covered(fence, ctx, vpn);
    return model_covers(
        fence,
        ctx.virt,
        ctx.vmid,
        ctx.asid,
        result.result.leaf.s1_perm.g,
        vpn,
        int'(result.result.leaf.s1_level),
        result.result.leaf.s1_napot
    );
  endfunction

  // A walk request before its result: non-global, not NAPOT and of the widest
  // first-stage leaf of its modes (1 GiB for Sv39, and for a G stage alone
  // over Sv39x4).
  function automatic bit request_covered(sst_fence_t fence, sst_ctx_t ctx, logic [VPN_W-1:0] vpn);
    bit sv39;
    sv39 = ctx.s1_mode == MODE_SV39 || (ctx.virt && ctx.s1_mode == MODE_BARE && ctx.g_mode == MODE_SV39);
    return model_covers(fence, ctx.virt, ctx.vmid, ctx.asid, 1'b0, vpn, sv39 ? 2 : 3, 1'b0);
  endfunction

  function automatic bit fence_active(int issuer, longint at);
    return fence_arrive[issuer] <= at && fence_retire[issuer] >= at;
  endfunction

  function automatic int kind_class(sst_fence_kind_e kind);
    if (kind == FENCE_VS_VA_ASID || kind == FENCE_VS_VA) return 0;
    if (kind == FENCE_VS_ASID) return 1;
    return 2;
  endfunction

  // ---------------------------------------------------------------------------
  // Installed translations
  // ---------------------------------------------------------------------------
  function automatic void install(sst_ctx_t ctx, logic [VPN_W-1:0] vpn, sst_leaf_t leaf);
    installed_t entry;
    entry.asid          = ctx.asid;
    entry.leaf          = leaf;
    entry.leaf.napot    = 1'b0;
    entry.virt          = ctx.virt;
    entry.vmid          = ctx.vmid;
    entry.vpn           = vpn;
    entry.revoked_until = NEVER;
    installed[install_key(context_hash(ctx), vpn, int'(leaf.level))].push_back(entry);
  endfunction

  // true when some installed translation of the request's context gives this leaf
  function automatic bit hit_allowed(request_t request, sst_leaf_t leaf);
    longint unsigned key;
    sst_leaf_t       expected_leaf;
    for (int level = 0; level < 4; level++) begin
      key = install_key(context_hash(request.ctx), request.vpn, level);
      if (!installed.exists(key)) continue;
      foreach (installed[key][index]) begin
        if (installed[key][index].asid != request.ctx.asid && !installed[key][index].leaf.s1_perm.g)
          continue;
        if (cycle > installed[key][index].revoked_until) continue;
        if (installed[key][index].leaf.table_pbmt && !model_g_pbmte(request.attr, request.ctx)) continue;
        expected_leaf      = installed[key][index].leaf;
        expected_leaf.ppn  = with_low_bits(expected_leaf.ppn, request.vpn, level);
        expected_leaf.gppn = with_low_bits(expected_leaf.gppn, request.vpn, level);
        if (expected_leaf == leaf) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor and model, one pass per cycle
  // ---------------------------------------------------------------------------
  function automatic void check_lookup_lane(output int answered_id);
    int       id;
    int       issued;
    request_t request;
    answered_id = -1;
    issued = issued_id[(cycle-LOOKUP_LATENCY)%8];
    if (!lookup_valid) return;
    id = id_of(lookup.l1, lookup.entry);
    answered_id = id;
    if (id != issued) begin
      fail($sformatf(
           "lookup lane answers id %0d, expected the request of 3 cycles ago (%0d)", id, issued));
      return;
    end
    if (!outstanding[id]) fail($sformatf("lookup lane answers idle id %0d", id));
    request = request_of[id];
    if (lookup.rsp.retry) begin
      // retry only when all MSHRs are busy and none holds this page
      retries++;
      if (mshrs.num() != MSHRS
          || mshrs.exists(miss_key(request.ctx, request.vpn, model_g_pbmte(request.attr, request.ctx)))) begin
        fail($sformatf("retry with %0d MSHRs busy", mshrs.num()));
      end
      outcome[id] = OUT_RETRY;
      if (resend_retries && directed[id]) begin
        send_t again;
        again.id   = id;
        again.vpn  = request.vpn;
        again.ctx  = request.ctx;
        again.attr = request.attr;
        again.at   = 0;
        send_queue.push_back(again);
        resent_retries++;
      end
    end else begin
      hits++;
      if (lookup.rsp.result.fault != FAULT_NONE) fail("hit with a fault");
      if (!cfg_dut.l2_enable) fail("hit while the L2 is disabled");
      if (!hit_allowed(request, lookup.rsp.result.leaf)) begin
        fail($sformatf(
             "hit id %0d vpn %h returns a leaf that was never installed: %p",
             id,
             request.vpn,
             lookup.rsp.result.leaf
             ));
      end
      if (!sst_ad_ok(ACCESS_LOAD, request.ctx, lookup.rsp.result.leaf))
        fail("hit on an entry with A clear");
      if (request.attr.access == ACCESS_STORE && !sst_ad_ok(
              ACCESS_STORE, request.ctx, lookup.rsp.result.leaf
          )) begin
        fail("store hit on an entry with D clear");
      end
      outcome[id] = OUT_HIT;
      check_waiter(id, lookup.rsp);
    end
    outcome_rsp[id] = lookup.rsp;
    outstanding[id] = 1'b0;
  endfunction

  function automatic void track_miss(int answered_id);
    int              id;
    longint unsigned key;
    model_mshr_t     entry;
    id = issued_id[(cycle-LOOKUP_LATENCY)%8];
    if (id < 0 || id == answered_id) return;
    key = miss_key(request_of[id].ctx, request_of[id].vpn,
                   model_g_pbmte(request_of[id].attr, request_of[id].ctx));
    if (mshrs.exists(key)) begin
      mshrs[key].waiters[id] = 1'b1;
    end else begin
      if (mshrs.num() >= MSHRS) fail($sformatf("id %0d missed although all MSHRs were busy", id));
      entry              = '0;
      entry.waiters[id]  = 1'b1;
      entry.first_attr   = request_of[id].attr;
      entry.first_attr.g_pbmte = model_g_pbmte(request_of[id].attr, request_of[id].ctx);
      entry.ctx          = request_of[id].ctx;
      entry.vpn          = request_of[id].vpn;
      entry.mshr         = -1;
      entry.rewalk_cycle = -NEVER;
      entry.first_l1     = id >> MISS_ID_W;
      mshrs[key]         = entry;
    end
  endfunction

  function automatic void check_walk_request();
    longint unsigned key;
    walk_t           pending;
    if (!(walk_valid && walk_ready)) return;
    walks_seen++;
    key = miss_key(walk.ctx, walk.vpn, walk.attr.g_pbmte);
    if (walk.slice != SLICE_ID_W'(SLICE)) fail("walk request with a wrong slice number");
    if (int'(walk.mshr) >= MSHRS)
      fail($sformatf("walk request from MSHR %0d of %0d", walk.mshr, MSHRS));
    if (!mshrs.exists(key)) begin
      fail($sformatf("walk for vpn %h that no request missed", walk.vpn));
      return;
    end
    if (mshrs[key].walking) fail($sformatf("second walk for vpn %h", walk.vpn));
    if (walk.attr != mshrs[key].first_attr) fail("walk not made for the first waiter's access");
    if (int'(walk.requester) != mshrs[key].first_l1)
      fail("walk requester is not the first waiter's L1");
    if (walk.ctx != mshrs[key].ctx) fail("walk context differs from the request");
    if (mshrs[key].rewalk_cycle != -NEVER) begin
      if (cycle - mshrs[key].rewalk_cycle < REWALK_REQUEST)
        fail($sformatf("walk for vpn %h requested %0d cycles after its rewalk result, specified %0d", walk.vpn,
                       cycle - mshrs[key].rewalk_cycle, REWALK_REQUEST));
      rewalk_gaps.push_back(int'(cycle - mshrs[key].rewalk_cycle));
      mshrs[key].rewalk_cycle = -NEVER;
    end
    if (mshrs[key].wait_on != '0)
      fail($sformatf(
           "dropped walk for vpn %h sent again before issuers %h retired",
           walk.vpn,
           mshrs[key].wait_on
           ));
    foreach (mshrs[other]) begin
      if (mshrs[other].walking && mshrs[other].mshr == int'(walk.mshr))
        fail("MSHR number in use twice");
    end
    mshrs[key].walking = 1'b1;
    mshrs[key].mshr    = int'(walk.mshr);
    if (walk_count.exists(key)) walk_count[key]++;
    else walk_count[key] = 1;
    pending.mshr = int'(walk.mshr);
    pending.vpn  = walk.vpn;
    pending.ctx  = walk.ctx;
    pending.attr = walk.attr;
    pending.due  = hold_walks ? NEVER : cycle + $urandom_range(latency_max, 2);
    pending.lost = 0;
    for (int issuer = 0; issuer < MAX_CORES; issuer++)
    pending.watch[issuer] = fence_active(issuer, cycle);
    walks.push_back(pending);
  endfunction

  // The result is checked by the MSHR in the cycle after it is presented.
  function automatic void check_walk_result();
    bit found;
    if (!rsp_valid) return;
    if (answering.size() == 0 || answering[0].check_at != cycle + 1) begin
      fail("walk result the testbench did not send");
      return;
    end
    found = 1'b0;
    foreach (mshrs[entry]) begin
      if (mshrs[entry].walking && mshrs[entry].mshr == int'(rsp.mshr)) begin
        answering[0].mkey = entry;
        found = 1'b1;
      end
    end
    answering[0].found = found;
    if (!found) begin
      fail("walk result without a walk");
      return;
    end
    mshrs[answering[0].mkey].walking = 1'b0;
  endfunction

  function automatic void evaluate_result();
    answer_t                         answer;
    expected_cpl_t                   next;
    longint unsigned                 key;
    logic            [MAX_CORES-1:0] covering;
    logic            [MAX_CORES-1:0] waiting;
    bit                              marked;
    if (answering.size() == 0 || answering[0].check_at != cycle) return;
    answer = answering.pop_front();
    if (!answer.found) return;
    key    = answer.mkey;
    marked = answer.rsp.dropped;

    // runs before this cycle's arrival is recorded, which is tested on its own
    // The re-send waits for covering descriptors that are still active and
    // for the arriving one, never for a retired one it overwrites.
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      covering[issuer] = answer.walk.watch[issuer] &&
          (marked || result_covered(fence_of[issuer], mshrs[key].ctx, mshrs[key].vpn, answer.rsp));
      waiting[issuer] = covering[issuer] && !retire[issuer] && fence_arrive[issuer] != NEVER
          && fence_retire[issuer] == NEVER;
    end
    if (msg_valid && int'(msg.issuer) < ISSUERS && (marked || result_covered(
            msg.fence, mshrs[key].ctx, mshrs[key].vpn, answer.rsp
        ))) begin
      covering[msg.issuer] = 1'b1;
      waiting[msg.issuer]  = 1'b1;
    end
    if (marked || answer.walk.lost || covering != '0) begin
      drops_seen++;
      mshrs[key].wait_on = waiting;
      return;
    end
    if (answer.rsp.rewalk) begin
      rewalks_seen++;
      mshrs[key].rewalk_cycle = cycle - 1;
      return;
    end
    next.mkey       = key;
    next.rsp.retry  = 1'b0;
    next.rsp.result = answer.rsp.result;
    next.cycle      = cycle - 1;
    expected.push_back(next);

    // the fill gate takes the enable of the cycle before the fill
    if (answer.rsp.result.fault == FAULT_NONE && cfg_dut.l2_enable && enable_before && sst_ad_ok(
            ACCESS_LOAD, mshrs[key].ctx, answer.rsp.result.leaf
        )) begin
      install(mshrs[key].ctx, mshrs[key].vpn, answer.rsp.result.leaf);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Ring node: arrivals, done pulses and retires
  // ---------------------------------------------------------------------------
  function automatic void check_arrival();
    int issuer;
    if (!msg_valid) return;
    issuer = int'(msg.issuer);
    if (issuer >= ISSUERS) begin
      ignored_seen++;
      return;
    end
    fences_seen++;
    foreach (walks[index]) begin
      if (walks[index].watch[issuer] && request_covered(fence_of[issuer], walks[index].ctx, walks[index].vpn))
        walks[index].lost = 1;
    end
    foreach (answering[index]) begin
      if (answering[index].walk.watch[issuer]
          && request_covered(fence_of[issuer], answering[index].walk.ctx, answering[index].walk.vpn))
        answering[index].walk.lost = 1;
    end
    foreach (walks[index]) walks[index].watch[issuer] = 1'b1;
    foreach (answering[index]) answering[index].walk.watch[issuer] = 1'b1;
    fence_of[issuer]     = msg.fence;
    fence_arrive[issuer] = cycle;
    fence_retire[issuer] = NEVER;
    fence_owed[issuer]   = 1'b1;
    retire_at[issuer]    = NEVER;
    if (kind_class(msg.fence.kind) == 0) begin
      for (int other = 0; other < MAX_CORES; other++) va_arrivals_since[other]++;
    end
    va_arrivals_since[issuer] = 0;

    // a covered entry may be returned only from a compare before the arrival
    foreach (installed[key]) begin
      foreach (installed[key][index]) begin
        if (model_covers(
                msg.fence,
                installed[key][index].virt,
                installed[key][index].vmid,
                installed[key][index].asid,
                installed[key][index].leaf.s1_perm.g,
                installed[key][index].vpn,
                int'(installed[key][index].leaf.s1_level),
                installed[key][index].leaf.s1_napot
            ) && installed[key][index].revoked_until > cycle + 1) begin
          installed[key][index].revoked_until = cycle + 1;
        end
      end
    end
  endfunction

  function automatic void check_done();
    int latency;
    int kind;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (!done[issuer]) continue;
      if (!fence_owed[issuer]) begin
        fail($sformatf("done for issuer %0d with no message in progress", issuer));
        continue;
      end
      fence_owed[issuer] = 1'b0;
      fence_done[issuer] = cycle;
      latency = int'(cycle - fence_arrive[issuer]);
      kind    = kind_class(fence_of[issuer].kind);
      if (latency < 2) fail($sformatf("issuer %0d done %0d cycles after arrival", issuer, latency));
      if (kind == 0 && latency > 4) fail($sformatf("address fence done after %0d cycles", latency));
      if (kind == 2 && latency != 2)
        fail($sformatf("VM-scoped fence done after %0d cycles", latency));
      if (kind == 1 && latency > 130 + va_arrivals_since[issuer])
        fail($sformatf("ASID fence done after %0d cycles", latency));
      if (latency > latency_max_of[kind]) latency_max_of[kind] = latency;
      latency_count_of[kind]++;
      if (auto_retire && retire_delay > 0) retire_at[issuer] = cycle + retire_delay;
    end
  endfunction

  function automatic void check_retire();
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (!retire[issuer]) continue;
      if (fence_owed[issuer]) fail($sformatf("testbench retired issuer %0d before done", issuer));
      fence_retire[issuer] = cycle;
      retire_at[issuer]    = NEVER;
      foreach (mshrs[key]) mshrs[key].wait_on[issuer] = 1'b0;
    end
  endfunction

  // One access checked against a leaf, from the privileged architecture's
  // rules. A completion serves merged waiters with one leaf, and each is
  // checked on its own, the PBMTE of each stage included.
  function automatic sst_fault_e model_access_fault(sst_attr_t attr, sst_ctx_t ctx, sst_leaf_t leaf);
    bit allowed;
    if (ctx.s1_mode != MODE_BARE) begin
      case (attr.access)
        ACCESS_LOAD:  allowed = leaf.s1_perm.r || (attr.s1_mxr && leaf.s1_perm.x);
        ACCESS_STORE: allowed = leaf.s1_perm.w;
        default:      allowed = leaf.s1_perm.x;
      endcase
      if (attr.priv == PRIV_U && !leaf.s1_perm.u) allowed = 0;
      if (attr.priv == PRIV_S && leaf.s1_perm.u && !(attr.s1_sum && attr.access != ACCESS_FETCH)) allowed = 0;
      if (leaf.s1_pbmt != PBMT_PMA && !attr.s1_pbmte) allowed = 0;
      if (!allowed) return FAULT_PAGE;
    end
    if (ctx.virt && ctx.g_mode != MODE_BARE) begin
      case (attr.access)
        ACCESS_LOAD:  allowed = leaf.g_perm.r || (attr.g_mxr && leaf.g_perm.x);
        ACCESS_STORE: allowed = leaf.g_perm.w;
        default:      allowed = leaf.g_perm.x;
      endcase
      if (!leaf.g_perm.u) allowed = 0;
      if (leaf.g_pbmt != PBMT_PMA && !attr.g_pbmte) allowed = 0;
      if (!allowed) return FAULT_GUEST_PAGE;
    end
    return FAULT_NONE;
  endfunction

  // the per-waiter check the L1 makes with the package function
  int waiter_checks = 0;
  int pbmte_mixed_completions = 0;
  int pbmte_split_outcomes = 0;

  function automatic void check_waiter(int id, sst_l2_rsp_t rsp);
    sst_fault_e wanted;
    sst_fault_e seen;
    if (rsp.retry || rsp.result.fault != FAULT_NONE) return;
    wanted = model_access_fault(request_of[id].attr, request_of[id].ctx, rsp.result.leaf);
    seen   = sst_check_access(request_of[id].attr, request_of[id].ctx, rsp.result.leaf);
    waiter_checks++;
    if (seen != wanted)
      fail($sformatf("id %0d: per-waiter check gives %s, model %s", id, seen.name(), wanted.name()));
  endfunction

  function automatic void check_completion();
    expected_cpl_t next;
    bit            pbmte_seen[2];
    bit            fault_seen[2];
    if (!cpl_valid) return;
    completions++;
    if (expected.size() == 0) begin
      fail("completion without a walk result");
      return;
    end
    next = expected.pop_front();
    if (cycle - next.cycle > CPL_LATENCY) fail("completion late");
    if (cpl.rsp != next.rsp) fail("completion carries a different result than the walk");
    if (!mshrs.exists(next.mkey)) begin
      fail("completion for an MSHR the model does not hold");
      return;
    end
    if (cpl.dest != mshrs[next.mkey].waiters) begin
      fail($sformatf("completion dest %h, model waiters %h", cpl.dest, mshrs[next.mkey].waiters));
    end
    pbmte_seen = '{0, 0};
    fault_seen = '{0, 0};
    for (int id = 0; id < N_IDS; id++) begin
      if (!cpl.dest[id]) continue;
      if (!outstanding[id]) fail($sformatf("completion for idle id %0d", id));
      outstanding[id] = 1'b0;
      outcome[id]     = OUT_DONE;
      outcome_rsp[id] = cpl.rsp;
      check_waiter(id, cpl.rsp);
      pbmte_seen[request_of[id].attr.s1_pbmte] = 1;
      fault_seen[model_access_fault(request_of[id].attr, request_of[id].ctx, cpl.rsp.result.leaf) != FAULT_NONE] = 1;
    end
    if (pbmte_seen[0] && pbmte_seen[1]) begin
      pbmte_mixed_completions++;
      if (fault_seen[0] && fault_seen[1]) pbmte_split_outcomes++;
    end
    mshrs.delete(next.mkey);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic sst_attr_t random_attr();
    sst_attr_t attr;
    int        draw;
    draw        = $urandom_range(99);
    attr.access = (draw < 50) ? ACCESS_LOAD : (draw < 80) ? ACCESS_STORE : ACCESS_FETCH;
    attr.priv   = sst_priv_e'($urandom_range(1));
    attr.s1_sum = $urandom_range(1);
    attr.s1_mxr = $urandom_range(1);
    attr.g_mxr  = $urandom_range(1);
    attr.s1_pbmte = $urandom_range(1);
    attr.g_pbmte  = $urandom_range(1);
    return attr;
  endfunction

  function automatic sst_attr_t attr_of(sst_access_e access);
    sst_attr_t attr;
    attr        = '0;
    attr.access = access;
    attr.priv   = PRIV_S;
    return attr;
  endfunction

  function automatic sst_ctx_t make_ctx(bit virt, sst_mode_e s1_mode, sst_mode_e g_mode, int asid,
                                        int vmid, longint s1_root, longint g_root);
    sst_ctx_t ctx;
    ctx.virt    = virt;
    ctx.s1_mode = s1_mode;
    ctx.asid    = ASID_W'(asid);
    ctx.s1_root = PPN_W'(s1_root);
    ctx.g_mode  = g_mode;
    ctx.vmid    = VMID_W'(vmid);
    ctx.g_root  = PPN_W'(g_root);
    return sst_ref_pkg::sst_ref_ctx_normalize(ctx);
  endfunction

  function automatic logic [VPN_W-1:0] fit_vpn(sst_ctx_t ctx, logic [VPN_W-1:0] vpn);
    bit wide;
    wide = (ctx.s1_mode == MODE_SV48) || (ctx.s1_mode == MODE_BARE && ctx.virt && ctx.g_mode == MODE_SV48);
    return wide ? (vpn & VPN_W'(36'hf_ffff_ffff)) : (vpn & VPN_W'(27'h7ff_ffff));
  endfunction

  function automatic void build_pools();
    // contexts: host and guest, Sv39 and Sv48, Bare stages, shared ASIDs
    for (int index = 0; index < N_CTX; index++) begin
      case (index % 6)
        0: ctx_pool[index] = make_ctx(0, MODE_SV39, MODE_BARE, index % 4, 0, 100 + index, 0);
        1: ctx_pool[index] = make_ctx(0, MODE_SV48, MODE_BARE, index % 4, 0, 200 + index, 0);
        2:
        ctx_pool[index] =
            make_ctx(1, MODE_SV39, MODE_SV39, index % 4, index % 5, 300 + index, 900 + index % 5);
        3: ctx_pool[index] = make_ctx(1, MODE_SV48, MODE_SV48, index % 4, 7, 400 + index, 907);
        4: ctx_pool[index] = make_ctx(1, MODE_BARE, MODE_SV48, 0, index % 9, 0, 950 + index % 9);
        default:
        ctx_pool[index] = make_ctx(0, MODE_SV39, MODE_BARE, index % 4, 0, 500 + index % 3, 0);
      endcase
    end
    ctx_pool[N_CTX-1] = make_ctx(0, MODE_BARE, MODE_BARE, 0, 0, 0, 0);

    // pages: a few 4 KiB set conflicts, neighbours inside superpages, spread
    for (int index = 0; index < N_PAGES; index++) begin
      case (index % 4)
        0: page_pool[index] = VPN_W'({$urandom, $urandom}) & ~VPN_W'(7'h7f) | VPN_W'(7'h15);
        1: page_pool[index] = VPN_W'(38'h12_3450_0000 | (index << 9));
        2: page_pool[index] = VPN_W'(38'h00_0fc0_0000 | index);
        default: page_pool[index] = VPN_W'({$urandom, $urandom});
      endcase
    end
  endfunction

  function automatic void issue(send_t next);
    request_t request;
    req_valid_next = 1'b1;
    req_next.l1    = L1_ID_W'(next.id >> MISS_ID_W);
    req_next.entry = MISS_ID_W'(next.id);
    req_next.vpn   = next.vpn;
    req_next.attr  = next.attr;
    req_next.ctx   = next.ctx;
    request.vpn    = next.vpn;
    request.ctx    = next.ctx;
    request.attr   = next.attr;
    request.issue  = cycle + 1;
    request_of[next.id] = request;
    outcome[next.id]    = OUT_NONE;
    outstanding[next.id] = 1'b1;
  endfunction

  function automatic void plan_fence(fence_send_t next);
    msg_valid_next  = 1'b1;
    msg_next.issuer = CORE_ID_W'(next.issuer);
    msg_next.dest   = '1;
    msg_next.fence  = next.fence;
  endfunction

  // any type, operands drawn from the context and page pools
  function automatic void plan_random_fence();
    int          issuer;
    sst_ctx_t    ctx;
    fence_send_t next;
    issuer = $urandom_range(ISSUERS - 1);
    if (fence_owed[issuer] || (fence_arrive[issuer] != NEVER && fence_retire[issuer] == NEVER))
      return;
    ctx                  = ctx_pool[$urandom_range(N_CTX-1)];
    next.issuer          = issuer;
    next.at              = 0;
    next.fence.kind      = sst_fence_kind_e'($urandom_range(6));
    next.fence.virt      = ctx.virt;
    next.fence.vmid      = ctx.vmid;
    next.fence.all_vmids = ($urandom_range(3) == 0);
    next.fence.asid      = ctx.asid;
    next.fence.addr      = {14'b0, fit_vpn(ctx, page_pool[$urandom_range(N_PAGES-1)]), 12'h0};
    next.fence.addr      = next.fence.addr | VA_W'($urandom_range(4095));
    plan_fence(next);
  endfunction

  function automatic void plan_next_cycle();
    send_t next;
    int    id;
    int    pick;

    req_valid_next = 1'b0;
    req_next       = '0;
    rsp_valid_next = 1'b0;
    rsp_next       = '0;
    msg_valid_next = 1'b0;
    msg_next       = '0;
    for (int issuer = 0; issuer < MAX_CORES; issuer++)
    retire_next[issuer] = (retire_at[issuer] == cycle + 1);
    walk_ready_next = ($urandom_range(99) < walk_ready_percent);
    l2_off_next = (cycle + 1 >= l2_off_from) && (cycle + 1 < l2_off_until);

    if (reset_cycles > 0) begin
      reset_cycles--;
      rst_n_next = 1'b0;
      return;
    end
    rst_n_next = 1'b1;

    // request
    if (send_queue.size() > 0) begin
      next = send_queue[0];
      if (next.at <= cycle + 1 && !outstanding[next.id]) begin
        void'(send_queue.pop_front());
        issue(next);
        directed[next.id] = 1'b1;
      end
    end else if (random_traffic && $urandom_range(99) < random_percent) begin
      id = $urandom_range(N_IDS - 1);
      if (!outstanding[id]) begin
        pick = (thrash || $urandom_range(3) == 0) ? $urandom_range(N_CTX - 1)
            : $urandom_range(HOT_CONTEXTS - 1);
        next.id = id;
        next.ctx = ctx_pool[pick];
        next.vpn =
            fit_vpn(next.ctx, page_pool[thrash?$urandom_range(3) : $urandom_range(N_PAGES-1)]);
        next.attr = random_attr();
        next.at = 0;
        issue(next);
        directed[id] = 1'b0;
      end
    end

    // invalidation message, at most one a cycle
    if (fence_queue.size() > 0) begin
      if (fence_queue[0].at <= cycle + 1) plan_fence(fence_queue.pop_front());
    end else if (random_fences && $urandom_range(999) < 15) begin
      plan_random_fence();
    end

    // walk result, at most one a cycle
    foreach (walks[index]) begin
      if (walks[index].due <= cycle + 1) begin
        answer_t answer;
        rsp_valid_next = 1'b1;
        rsp_next       = walk_result(walks[index]);
        if (force_marked_count > 0) begin
          force_marked_count--;
          rsp_next.dropped = 1'b1;
        end
        answer.walk     = walks[index];
        answer.rsp      = rsp_next;
        answer.mkey     = 0;
        answer.found    = 0;
        answer.check_at = cycle + 2;
        answering.push_back(answer);
        walks.delete(index);
        break;
      end
    end
  endfunction

  always @(negedge clk) begin
    int answered_id;
    cycle++;
    if (rst_n && !rst_n_last) reset_release_cycle = cycle;
    rst_n_last = rst_n;
    if (!rst_n) begin
      model_clear();
    end else begin
      evaluate_result();
      check_arrival();
      check_done();
      check_retire();
      check_lookup_lane(answered_id);
      track_miss(answered_id);
      check_walk_request();
      check_walk_result();
      check_completion();
      issued_id[cycle%8] = req_valid ? id_of(req.l1, req.entry) : -1;
      if (u_dut.u_core.fill_write && u_dut.u_core.slice_bank_fill_cancel) cancels_seen++;
    end
    enable_before = cfg_dut.l2_enable;
    plan_next_cycle();
  end

  always @(posedge clk) begin
    rst_n      <= rst_n_next;
    req_valid  <= req_valid_next;
    req        <= req_next;
    walk_ready <= walk_ready_next;
    rsp_valid  <= rsp_valid_next;
    rsp        <= rsp_next;
    msg_valid  <= msg_valid_next;
    msg        <= msg_next;
    retire_q   <= retire_next;
    l2_off_q   <= l2_off_next;
  end

  // A retire in the done cycle itself leaves only the valid clear between a
  // covered entry and the next lookup.
  assign retire = retire_q | ((auto_retire && retire_delay == 0) ? done : '0);

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  task automatic send(int id, logic [VPN_W-1:0] vpn, sst_ctx_t ctx, sst_access_e access,
                      longint at = 0);
    send_t next;
    next.id = id;
    next.vpn = vpn;
    next.ctx = ctx;
    next.attr = attr_of(access);
    next.at = at;
    outcome[id] = OUT_NONE;
    send_queue.push_back(next);
  endtask

  task automatic wait_quiet(int limit = 4000);
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > limit)
        $fatal(
            1,
            "traffic did not drain: %0d outstanding, %0d walks",
            $countones(
                outstanding
            ),
            walks.size()
        );
    end while (send_queue.size() > 0 || outstanding != '0 || walks.size() > 0 || expected.size() >
               0 || mshrs.num() > 0 || answering.size() > 0 || fence_queue.size() > 0 ||
               msg_valid_next || msg_valid || fence_owed != '0 || pending_retire());
    repeat (4) @(posedge clk);
  endtask

  function automatic bit pending_retire();
    for (int issuer = 0; issuer < MAX_CORES; issuer++) if (retire_at[issuer] != NEVER) return 1;
    return 0;
  endfunction

  task automatic send_fence(int issuer, sst_fence_kind_e kind, sst_ctx_t ctx, logic [VPN_W-1:0] vpn,
                            longint at = 0, bit all_vmids = 0);
    fence_send_t next;
    next.issuer          = issuer;
    next.at              = at;
    next.fence.kind      = kind;
    next.fence.virt      = ctx.virt;
    next.fence.vmid      = ctx.vmid;
    next.fence.all_vmids = all_vmids;
    next.fence.asid      = ctx.asid;
    next.fence.addr      = {14'b0, vpn, 12'h9a8};
    fence_queue.push_back(next);
    applied_fences.push_back(next.fence);
  endtask

  // issuer numbers of the directed tests, folded into the issuers served
  function automatic int fence_issuer(int wanted);
    return wanted % ISSUERS;
  endfunction

  task automatic retire_issuer(int issuer);
    retire_at[issuer] = cycle + 2;
    repeat (3) @(posedge clk);
  endtask

  task automatic release_walks();
    hold_walks = 0;
    foreach (walks[index]) walks[index].due = cycle + 2 + index;
  endtask

  task automatic release_walk(logic [VPN_W-1:0] vpn);
    foreach (walks[index]) if (walks[index].vpn == vpn) walks[index].due = cycle + 2;
  endtask

  task automatic do_reset(int length = 3);
    reset_cycles = length;
    repeat (length + 2) @(posedge clk);
  endtask

  task automatic expect_outcome(int id, outcome_e wanted, string what);
    if (outcome[id] != wanted)
      fail($sformatf(
           "%s: id %0d outcome %s, expected %s", what, id, outcome[id].name(), wanted.name()));
  endtask

  function automatic int walks_for(sst_ctx_t ctx, logic [VPN_W-1:0] vpn, bit g_pbmte = 0);
    longint unsigned key;
    key = miss_key(ctx, vpn, g_pbmte);
    return walk_count.exists(key) ? walk_count[key] : 0;
  endfunction

  function automatic void set_quiet_walker();
    napot_percent        = 0;
    table_pbmt_percent   = 0;
    force_s1_napot       = -1;
    force_g_napot        = -1;
    force_s1_pbmt        = -1;
    force_g_pbmt         = -1;
    force_table_pbmt     = -1;
    fault_percent        = 0;
    rewalk_percent       = 0;
    access_clear_percent = 0;
    force_dirty          = -1;
    force_s1_level       = -1;
    force_g_level        = -1;
    walk_ready_percent   = 100;
    latency_max          = 6;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------
  task automatic test_hit_latency();
    sst_ctx_t ctx;
    ctx = make_ctx(0, MODE_SV39, MODE_BARE, 3, 0, 1001, 0);
    send(0, 38'h0_0123, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(0, OUT_DONE, "cold miss");
    send(5, 38'h0_0123, ctx, ACCESS_LOAD);
    send(9, 38'h0_0123, ctx, ACCESS_FETCH);
    wait_quiet();
    expect_outcome(5, OUT_HIT, "warm hit");
    expect_outcome(9, OUT_HIT, "warm hit");
    if (walks_for(ctx, 38'h0_0123) != 1) fail("warm hit walked again");
  endtask

  task automatic test_merge();
    sst_ctx_t ctx;
    ctx        = make_ctx(1, MODE_SV39, MODE_SV39, 4, 3, 1002, 2002);
    hold_walks = 1;
    for (int l1 = 2; l1 < 8; l1++) begin
      send(l1 * L1_MISS + 1, 38'h0_4444, ctx, (l1 % 2) ? ACCESS_STORE : ACCESS_LOAD);
    end
    repeat (20) @(posedge clk);
    if (walks.size() != 1) fail($sformatf("merge: %0d walks for one page", walks.size()));
    release_walks();
    wait_quiet();
    for (int l1 = 2; l1 < 8; l1++) expect_outcome(l1 * L1_MISS + 1, OUT_DONE, "merge");
  endtask

  task automatic test_mshr_full();
    sst_ctx_t ctx;
    int       joined;
    ctx            = make_ctx(0, MODE_SV48, MODE_BARE, 6, 0, 1003, 0);
    joined         = (MSHRS > 3) ? 3 : MSHRS - 1;
    resend_retries = 0;
    hold_walks     = 1;
    for (int page = 0; page < MSHRS; page++)
      send(page, 38'h0_1000 + page * 38'h20, ctx, ACCESS_LOAD);
    repeat (24) @(posedge clk);
    if (walks.size() != MSHRS)
      fail($sformatf("full: %0d walks, expected %0d", walks.size(), MSHRS));
    send(64, 38'h0_7000, ctx, ACCESS_LOAD);
    send(65, 38'h0_1000 + joined * 38'h20, ctx, ACCESS_STORE);
    repeat (10) @(posedge clk);
    expect_outcome(64, OUT_RETRY, $sformatf("page %0d of %0d MSHRs", MSHRS + 1, MSHRS));
    release_walks();
    wait_quiet();
    expect_outcome(65, OUT_DONE, "join while full");
    for (int page = 0; page < MSHRS; page++) expect_outcome(page, OUT_DONE, "full");
    resend_retries = 1;
  endtask

  task automatic test_dirty();
    sst_ctx_t ctx;
    ctx = make_ctx(1, MODE_SV48, MODE_SV48, 2, 11, 1004, 2004);

    // overwrite a D-clear entry
    force_s1_level = 0;
    force_g_level  = 0;
    force_dirty    = 0;
    send(10, 38'h0_2222, ctx, ACCESS_LOAD);
    wait_quiet();
    send(11, 38'h0_2222, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(11, OUT_HIT, "load on D-clear entry");
    force_dirty = 1;
    send(12, 38'h0_2222, ctx, ACCESS_STORE);
    wait_quiet();
    expect_outcome(12, OUT_DONE, "store on D-clear entry");
    send(13, 38'h0_2222, ctx, ACCESS_STORE);
    send(14, 38'h0_2222, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(13, OUT_HIT, "store after D set");
    expect_outcome(14, OUT_HIT, "load after D set");
    if (!outcome_rsp[14].result.leaf.s1_perm.d) fail("load did not get the D-set entry");

    // store overwrites a D-clear 2 MiB entry
    force_s1_level = 1;
    force_g_level  = 1;
    force_dirty    = 0;
    send(20, 38'h0_8e00, ctx, ACCESS_LOAD);
    wait_quiet();
    force_dirty = 1;
    send(21, 38'h0_8e01, ctx, ACCESS_STORE);
    wait_quiet();
    expect_outcome(21, OUT_DONE, "store in a 2 MiB D-clear leaf");
    send(22, 38'h0_8e07, ctx, ACCESS_LOAD);
    send(23, 38'h0_8e09, ctx, ACCESS_STORE);
    wait_quiet();
    expect_outcome(22, OUT_HIT, "load in the 2 MiB leaf");
    expect_outcome(23, OUT_HIT, "store in the 2 MiB leaf");
    if (!outcome_rsp[22].result.leaf.s1_perm.d) fail("load got the overwritten D-clear entry");

    // two concurrent misses in one 1 GiB leaf leave two entries, D set preferred
    force_s1_level = 2;
    force_g_level  = 2;
    hold_walks     = 1;
    send(30, 38'h2_0000, ctx, ACCESS_LOAD);
    send(31, 38'h2_0001, ctx, ACCESS_STORE);
    repeat (10) @(posedge clk);
    if (walks.size() != 2) fail("two pages of one leaf did not make two walks");
    force_dirty = 0;
    release_walk(38'h2_0000);
    repeat (6) @(posedge clk);
    force_dirty = 1;
    release_walk(38'h2_0001);
    hold_walks = 0;
    wait_quiet();
    expect_outcome(30, OUT_DONE, "first page of the 1 GiB leaf");
    expect_outcome(31, OUT_DONE, "second page of the 1 GiB leaf");
    send(32, 38'h2_0fff, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(32, OUT_HIT, "load in the 1 GiB leaf");
    if (!outcome_rsp[32].result.leaf.s1_perm.d) fail("load did not prefer the D-set duplicate");
    set_quiet_walker();
  endtask

  task automatic test_page_sizes();
    sst_ctx_t             ctx;
    logic     [VPN_W-1:0] base;
    logic     [VPN_W-1:0] within_page;
    logic     [VPN_W-1:0] beyond_page;
    int                   combined;
    int                   id;
    for (int s1_level = 0; s1_level < 4; s1_level++) begin
      for (int g_level = 0; g_level < 4; g_level++) begin
        ctx = make_ctx(
            1,
            MODE_SV48,
            MODE_SV48,
            9,
            20 + s1_level * 4 + g_level,
            3000 + s1_level * 4 + g_level,
            4000 + s1_level * 4 + g_level
        );
        force_s1_level = s1_level;
        force_g_level = g_level;
        combined = (s1_level < g_level) ? s1_level : g_level;
        base = VPN_W'(36'h5_1234_5678) ^ (VPN_W'(s1_level * 4 + g_level) * VPN_W'(38'h0_4004_0200));
        within_page = base ^ (low_mask(combined) & VPN_W'(38'h15));
        beyond_page = base ^ VPN_W'(1 << (9 * combined));
        id = (s1_level * 4 + g_level) * 4;
        send(id, base, ctx, ACCESS_LOAD);
        wait_quiet();
        send(id + 1, within_page, ctx, ACCESS_LOAD);
        wait_quiet();
        if (combined > 0) expect_outcome(id + 1, OUT_HIT, "page inside the combined page");
        if (s1_level > combined) begin
          send(id + 2, beyond_page, ctx, ACCESS_LOAD);
          wait_quiet();
          expect_outcome(id + 2, OUT_DONE, "page outside the combined page");
          send(id + 3, beyond_page, ctx, ACCESS_FETCH);
          send(id + 2, base, ctx, ACCESS_FETCH);
          wait_quiet();
          expect_outcome(id + 3, OUT_HIT, "second entry of one first-stage leaf");
          expect_outcome(id + 2, OUT_HIT, "first entry of one first-stage leaf");
        end
      end
    end
    set_quiet_walker();
  endtask

  task automatic test_back_to_back_context();
    sst_ctx_t ctx;
    ctx = make_ctx(1, MODE_SV39, MODE_SV39, 8, 77, 5500, 5600);
    for (int page = 0; page < 4; page++)
      send(40 + page, 38'h0_0a00 + VPN_W'(page), ctx, ACCESS_LOAD);
    wait_quiet();
    for (int page = 0; page < 4; page++) begin
      expect_outcome(40 + page, OUT_DONE, "new context, back to back");
      send(44 + page, 38'h0_0a00 + VPN_W'(page), ctx, ACCESS_FETCH);
    end
    wait_quiet();
    for (int page = 0; page < 4; page++)
      expect_outcome(44 + page, OUT_HIT, "one table entry for the new context");
  endtask

  task automatic test_context_reuse();
    sst_ctx_t first;
    sst_ctx_t other;
    first          = make_ctx(0, MODE_SV39, MODE_BARE, 7, 0, 5000, 0);
    force_s1_level = 0;
    force_g_level  = 0;
    send(0, 38'h0_0777, first, ACCESS_LOAD);
    wait_quiet();
    send(1, 38'h0_0777, first, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(1, OUT_HIT, "before reuse");
    for (int index = 0; index < REUSE_CONTEXTS; index++) begin
      other = make_ctx(
          index % 2,
          MODE_SV39,
          (index % 2) ? MODE_SV39 : MODE_BARE,
          7,
          index,
          5001 + index,
          6000 + index
      );
      send(4 + (index % 30) * 4, 38'h0_0778 + VPN_W'(index), other, ACCESS_LOAD);
      if (index % 30 == 29) wait_quiet();
    end
    wait_quiet();
    send(2, 38'h0_0777, first, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(2, OUT_DONE, "context entry was reused");
    if (walks_for(first, 38'h0_0777) != 2) fail("context reuse did not walk again");
    set_quiet_walker();
  endtask

  task automatic test_same_asid();
    sst_ctx_t first;
    sst_ctx_t second;
    first  = make_ctx(0, MODE_SV39, MODE_BARE, 42, 0, 7001, 0);
    second = make_ctx(0, MODE_SV39, MODE_BARE, 42, 0, 7002, 0);
    send(0, 38'h0_3333, first, ACCESS_LOAD);
    wait_quiet();
    send(1, 38'h0_3333, second, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(1, OUT_DONE, "same ASID, other root");
    send(2, 38'h0_3333, first, ACCESS_LOAD);
    send(3, 38'h0_3333, second, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(2, OUT_HIT, "first root");
    expect_outcome(3, OUT_HIT, "second root");

    // one root under another ASID
    second = make_ctx(0, MODE_SV39, MODE_BARE, 43, 0, 7001, 0);
    send(5, 38'h0_3333, second, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(5, OUT_DONE, "same root, other ASID");

    // a mode change alone needs no fence
    second = make_ctx(0, MODE_BARE, MODE_BARE, 0, 0, 0, 0);
    send(4, 38'h0_3333, second, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(4, OUT_DONE, "Bare after Sv39");
  endtask

  task automatic test_fill_forward();
    sst_ctx_t             ctx;
    logic     [VPN_W-1:0] vpn;
    longint               release_cycle;
    for (int offset = -3; offset <= 3; offset++) begin
      ctx        = make_ctx(0, MODE_SV48, MODE_BARE, 12, 0, 8000 + offset, 0);
      vpn        = 38'h0_6600 + offset + 3;
      hold_walks = 1;
      send(0, vpn, ctx, ACCESS_LOAD);
      repeat (8) @(posedge clk);
      if (walks.size() != 1) fail("forward: walk missing");
      release_cycle = cycle + 6;
      walks[0].due  = release_cycle;
      send(1, vpn, ctx, ACCESS_FETCH, release_cycle + offset);
      hold_walks = 0;
      wait_quiet();
      if (request_of[1].issue != release_cycle + offset)
        fail("forward: request not issued on time");
      if (walks_for(ctx, vpn) != 1) fail($sformatf("forward: offset %0d walked again", offset));
      expect_outcome(1, (offset >= 0) ? OUT_HIT : OUT_DONE, $sformatf("forward offset %0d", offset
                     ));
    end
  endtask

  task automatic test_disable();
    sst_ctx_t ctx;
    ctx = make_ctx(0, MODE_SV39, MODE_BARE, 1, 0, 9001, 0);
    send(0, 38'h0_5555, ctx, ACCESS_LOAD);
    wait_quiet();
    cfg.l2_enable = 1'b0;
    installed.delete();
    repeat (2) @(posedge clk);
    send(1, 38'h0_5555, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(1, OUT_DONE, "disabled lookup");
    cfg.l2_enable = 1'b1;
    repeat (2) @(posedge clk);
    send(2, 38'h0_5555, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(2, OUT_DONE, "valid bits cleared while disabled");
    send(3, 38'h0_5555, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(3, OUT_HIT, "enabled again");
  endtask

  task automatic test_rewalk();
    sst_ctx_t ctx;
    ctx                = make_ctx(1, MODE_BARE, MODE_SV39, 0, 5, 0, 9100);
    force_rewalk_count = 2;
    rewalk_gaps.delete();
    send(0, 38'h0_1234, ctx, ACCESS_STORE);
    send(1, 38'h0_1234, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(0, OUT_DONE, "rewalk");
    expect_outcome(1, OUT_DONE, "rewalk");
    if (walks_for(ctx, 38'h0_1234) != 3) fail("rewalk: expected three walks");

    // nothing else dispatches and the pool is always ready
    if (rewalk_gaps.size() != 2) fail($sformatf("rewalk: %0d walks after a rewalk, expected 2", rewalk_gaps.size()));
    foreach (rewalk_gaps[i])
      if (rewalk_gaps[i] != REWALK_REQUEST)
        fail($sformatf("rewalk: walk requested %0d cycles after the rewalk result, specified %0d", rewalk_gaps[i],
                       REWALK_REQUEST));
  endtask

  task automatic test_reset_first_cycle();
    sst_ctx_t ctx;
    ctx = make_ctx(0, MODE_SV39, MODE_BARE, 2, 0, 9200, 0);
    send(0, 38'h0_0042, ctx, ACCESS_LOAD);
    wait_quiet();
    hold_walks = 1;
    send(1, 38'h0_0043, ctx, ACCESS_LOAD);
    repeat (8) @(posedge clk);

    // a reset with a walk outstanding, then a request in its first cycle
    reset_cycles = 3;
    repeat (2) @(posedge clk);
    hold_walks = 0;
    send(2, 38'h0_0042, ctx, ACCESS_LOAD, cycle + 3);
    wait_quiet();
    if (request_of[2].issue != reset_release_cycle)
      fail("request not issued in the first cycle after reset");
    expect_outcome(2, OUT_DONE, "first request after reset");
  endtask


  // ---------------------------------------------------------------------------
  // Invalidation tests
  // ---------------------------------------------------------------------------
  // Looks a page up and expects a hit unless a fence sent since the test
  // started covers the entry, by the testbench's own coverage model.
  task automatic expect_survivor(int id, sst_ctx_t ctx, logic [VPN_W-1:0] vpn, bit is_global,
                                 int s1_level, string what, bit s1_napot = 0);
    bit alive;
    alive = 1'b1;
    foreach (applied_fences[index]) begin
      if (model_covers(
              applied_fences[index], ctx.virt, ctx.vmid, ctx.asid, is_global, vpn, s1_level, s1_napot
          )) begin
        alive = 1'b0;
      end
    end
    send(id, vpn, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(id, alive ? OUT_HIT : OUT_DONE, what);
  endtask

  task automatic measure(string name, int issuer);
    $display("MEASURE slice_done_latency type=%s cycles=%0d", name,
             fence_done[issuer] - fence_arrive[issuer]);
  endtask

  // ring_slice_done_after_clear: the issuer retires in the done cycle, so a
  // lookup after done meets only the valid bits.
  task automatic test_ring_slice_done_after_clear();
    sst_ctx_t ctx;
    longint   arrival;
    int       after_done;
    int       issuer;
    issuer         = fence_issuer(3);
    ctx            = make_ctx(0, MODE_SV39, MODE_BARE, 5, 0, 11001, 0);
    force_s1_level = 0;
    force_g_level  = 0;
    force_global   = 0;
    send(0, 38'h0_0331, ctx, ACCESS_LOAD);
    wait_quiet();
    auto_retire  = 1;
    retire_delay = 0;
    arrival      = cycle + 10;
    hold_walks   = 1;
    send_fence(issuer, FENCE_VS_VA_ASID, ctx, 38'h0_0331, arrival);
    for (int step = -4; step < 10; step++)
      send(16 + step + 4, 38'h0_0331, ctx, ACCESS_LOAD, arrival + step);
    repeat (20) @(posedge clk);
    release_walks();
    wait_quiet();
    if (fence_done[issuer] - fence_arrive[issuer] != 3) fail("address fence done latency");
    measure("VA_ASID", issuer);
    after_done = -1;
    for (int id = 16; id < 30; id++)
      if (request_of[id].issue == fence_done[issuer] + 1) after_done = id;
    if (after_done < 0) fail("no lookup in the cycle after done");
    else expect_outcome(after_done, OUT_DONE, "lookup in the cycle after done");
    for (int id = 16; id < 30; id++) begin
      if (request_of[id].issue + LOOKUP_LATENCY > arrival + 1 && outcome[id] == OUT_HIT)
        fail($sformatf("id %0d hit a covered entry after the arrival", id));
    end
    set_quiet_walker();
    force_global = -1;
  endtask

  // slice_walk_result_in_arrival_cycle: the result is checked against a fence
  // arriving in the check cycle; one cycle later the fill escapes the check but
  // the duplicate-tag read finds it.
  task automatic test_slice_walk_result_in_arrival_cycle();
    sst_ctx_t             ctx;
    logic     [VPN_W-1:0] vpn;
    longint               due;
    int                   issuer;
    issuer = fence_issuer(4);
    for (int offset = -1; offset <= 1; offset++) begin
      ctx            = make_ctx(1, MODE_SV39, MODE_SV39, 6, 9, 11100 + offset, 11200);
      vpn            = 38'h0_0440 + offset + 1;
      force_s1_level = 0;
      force_g_level  = 0;
      auto_retire    = 0;
      hold_walks     = 1;
      send(offset + 1, vpn, ctx, ACCESS_LOAD);
      repeat (8) @(posedge clk);
      if (walks.size() != 1) fail("arrival cycle: walk missing");
      due          = cycle + 6;
      walks[0].due = due;
      hold_walks   = 0;

      // the MSHR checks the result in cycle due + 1
      send_fence(issuer, FENCE_VS_VA, ctx, vpn, due + 1 + offset);
      repeat (30) @(posedge clk);
      if (offset <= 0) begin
        if (outcome[offset+1] != OUT_NONE) fail("arrival cycle: covered result was answered");
        if (walks_for(ctx, vpn) != 1) fail("arrival cycle: walked again before the retire");
      end else begin
        expect_outcome(offset + 1, OUT_DONE, "arrival cycle: result before the arrival");
      end
      retire_issuer(issuer);
      wait_quiet();
      expect_outcome(offset + 1, OUT_DONE, "arrival cycle: answered after the retire");
      if (walks_for(ctx, vpn) != ((offset <= 0) ? 2 : 1))
        fail($sformatf("arrival cycle offset %0d: %0d walks", offset, walks_for(ctx, vpn)));

      // the entry left behind must be the re-walked one, or none
      send(8, vpn, ctx, ACCESS_FETCH);
      wait_quiet();
      expect_outcome(8, (offset <= 0) ? OUT_HIT : OUT_DONE, "arrival cycle: entry after the fence");
    end
    auto_retire = 1;
    set_quiet_walker();
  endtask

  // the slice half of ring_superpage_va_fence_other_page
  task automatic test_ring_superpage_va_fence_other_page();
    sst_ctx_t ctx;
    ctx = make_ctx(1, MODE_SV48, MODE_SV48, 7, 12, 11300, 11400);
    applied_fences.delete();
    force_s1_level = 1;
    force_g_level  = 0;
    force_global   = 0;
    send(0, 38'h1_2340_0200, ctx, ACCESS_LOAD);
    send(1, 38'h1_2340_0317, ctx, ACCESS_LOAD);
    send(2, 38'h1_2340_0517, ctx, ACCESS_LOAD);
    wait_quiet();
    send(3, 38'h1_2340_0317, ctx, ACCESS_FETCH);
    send(4, 38'h1_2340_0517, ctx, ACCESS_FETCH);
    wait_quiet();
    expect_outcome(3, OUT_HIT, "superpage: second page cached");
    expect_outcome(4, OUT_HIT, "superpage: other leaf cached");
    send_fence(fence_issuer(1), FENCE_VS_VA_ASID, ctx, 38'h1_2340_0200);
    wait_quiet();
    measure("VA_ASID", fence_issuer(1));
    expect_survivor(5, ctx, 38'h1_2340_0317, 0, 1, "superpage: other page of the fenced leaf");
    expect_survivor(6, ctx, 38'h1_2340_0517, 0, 1, "superpage: page of another leaf");
    force_global = -1;
    set_quiet_walker();
  endtask

  // global-bit entries survive an ASID fence, other ASIDs too
  task automatic test_global_survives();
    sst_ctx_t fenced;
    sst_ctx_t other;
    fenced = make_ctx(0, MODE_SV39, MODE_BARE, 21, 0, 11500, 0);
    other  = make_ctx(0, MODE_SV39, MODE_BARE, 22, 0, 11500, 0);
    applied_fences.delete();
    force_s1_level = 0;
    force_g_level  = 0;
    force_global   = 1;
    send(0, 38'h0_1101, fenced, ACCESS_LOAD);
    send(1, 38'h0_1202, fenced, ACCESS_LOAD);
    wait_quiet();
    force_global = 0;
    send(2, 38'h0_1303, fenced, ACCESS_LOAD);
    send(3, 38'h0_1404, other, ACCESS_LOAD);
    wait_quiet();
    send_fence(fence_issuer(6), FENCE_VS_ASID, fenced, '0);
    wait_quiet();
    measure("ASID", fence_issuer(6));
    expect_survivor(4, fenced, 38'h0_1101, 1, 0, "global entry after an ASID fence");
    expect_survivor(5, fenced, 38'h0_1202, 1, 0, "global entry after an ASID fence");
    expect_survivor(6, other, 38'h0_1202, 1, 0, "global entry seen from another ASID");
    expect_survivor(7, fenced, 38'h0_1303, 0, 0, "non-global entry of the fenced ASID");
    expect_survivor(8, other, 38'h0_1404, 0, 0, "entry of another ASID");
    force_global = -1;
    set_quiet_walker();
  endtask

  // rule 2: the sweep reaches row 63 last, so a covered entry there is still
  // valid long after the arrival and must be answered as a miss
  task automatic test_covered_hit_is_miss();
    sst_ctx_t ctx;
    longint   arrival;
    ctx            = make_ctx(0, MODE_SV48, MODE_BARE, 31, 0, 11600, 0);
    force_s1_level = 0;
    force_g_level  = 0;
    force_global   = 0;
    send(0, 38'h0_557e, ctx, ACCESS_LOAD);
    wait_quiet();
    arrival = cycle + 5;
    send_fence(fence_issuer(7), FENCE_VS_ASID, ctx, '0, arrival);
    send(1, 38'h0_557e, ctx, ACCESS_LOAD, arrival + 20);
    repeat (30) @(posedge clk);
    if (!fence_owed[fence_issuer(7)]) fail("rule 2: sweep finished before the lookup");
    if (u_dut.g_bank[0].u_array.valid_q[7'h7e] == '0)
      fail("rule 2: entry already cleared, the case is not exercised");
    wait_quiet();
    expect_outcome(1, OUT_DONE, "rule 2: hit on a covered entry");
    force_global = -1;
    set_quiet_walker();
  endtask

  // a lookup every cycle through a sweep, with address fences mid-sweep
  task automatic test_sweep_lookups();
    sst_ctx_t                    fenced;
    sst_ctx_t                    other;
    longint                      arrival;
    int                          id;
    int                          issuer;
    sst_fence_kind_e             va_kind[4];
    logic            [VPN_W-1:0] va_page[4];
    string                       va_name[4];
    va_kind = '{FENCE_VS_VA, FENCE_VS_VA, FENCE_VS_VA_ASID, FENCE_VS_VA_ASID};
    va_page = '{38'h0_2004, 38'h0_2008, 38'h0_200c, 38'h0_2010};
    va_name = '{"VA", "VA", "VA_ASID", "VA_ASID"};
    if (SWEEP_VA_FENCES < 4)
      $display("REDUCED sweep_lookups: %0d of 4 address fences beside the sweep, %0d issuers",
               SWEEP_VA_FENCES, ISSUERS);
    fenced = make_ctx(1, MODE_SV39, MODE_SV39, 41, 5, 11700, 11800);
    other  = make_ctx(1, MODE_SV39, MODE_SV39, 42, 5, 11700, 11800);
    applied_fences.delete();
    force_s1_level = 0;
    force_g_level  = 0;
    force_global   = 0;
    for (int page = 0; page < 32; page++) send(page, 38'h0_2000 + page * 4, other, ACCESS_LOAD);
    for (int page = 0; page < 32; page++)
      send(32 + page, 38'h0_3000 + page * 4, fenced, ACCESS_LOAD);
    wait_quiet();
    arrival = cycle + 6;
    send_fence(fence_issuer(8), FENCE_VS_ASID, fenced, '0, arrival);
    for (int index = 0; index < SWEEP_VA_FENCES; index++) begin
      send_fence(fence_issuer(9 + index), va_kind[index], other, va_page[index],
                 arrival + 37 + index);
    end
    for (int step = 0; step < 136; step++) begin
      id = 64 + step % 64;
      send(id, 38'h0_2000 + ((step % 32) * 4), other, ACCESS_LOAD, arrival + step);
      if (step % 64 == 63) begin
        repeat (58) @(posedge clk);
      end
    end
    wait_quiet();
    measure("ASID", fence_issuer(8));
    for (int index = 0; index < SWEEP_VA_FENCES; index++) begin
      issuer = fence_issuer(9 + index);
      measure(va_name[index], issuer);
      if (fence_done[issuer] - fence_arrive[issuer] > 4)
        fail($sformatf("address fence of issuer %0d waited more than one cycle", issuer));
    end
    for (int page = 0; page < 32; page += 5) begin
      expect_survivor(page, fenced, 38'h0_3000 + page * 4, 0, 0, "sweep: entry of the fenced ASID");
    end
    expect_survivor(5, other, 38'h0_2014, 0, 0, "sweep: entry of another ASID");
    force_global = -1;
    set_quiet_walker();
  endtask

  // two ASID fences join the sweep at different rows
  task automatic test_two_sweeps();
    sst_ctx_t first;
    sst_ctx_t second;
    sst_ctx_t other;
    longint   arrival;
    int       first_issuer;
    int       second_issuer;
    if (ISSUERS < 2) begin
      $display("SKIP two_sweeps: two ASID fences in flight need two issuers, the slice serves %0d",
               ISSUERS);
      return;
    end
    first_issuer  = fence_issuer(13);
    second_issuer = fence_issuer(14);
    first  = make_ctx(0, MODE_SV39, MODE_BARE, 51, 0, 11900, 0);
    second = make_ctx(0, MODE_SV39, MODE_BARE, 52, 0, 11900, 0);
    other  = make_ctx(0, MODE_SV39, MODE_BARE, 53, 0, 11900, 0);
    applied_fences.delete();
    force_s1_level = 0;
    force_g_level  = 0;
    force_global   = 0;
    for (int page = 0; page < 20; page++) begin
      send(page, 38'h0_4000 + page * 6, first, ACCESS_LOAD);
      send(20 + page, 38'h0_4001 + page * 6, second, ACCESS_LOAD);
      send(40 + page, 38'h0_4002 + page * 6, other, ACCESS_LOAD);
    end
    wait_quiet();
    arrival = cycle + 4;
    send_fence(first_issuer, FENCE_VS_ASID, first, '0, arrival);
    send_fence(second_issuer, FENCE_VS_ASID, second, '0, arrival + 41);
    repeat (60) @(posedge clk);
    if (u_dut.u_core.u_inval_engine.sweep_end_row_q[first_issuer]
        == u_dut.u_core.u_inval_engine.sweep_end_row_q[second_issuer])
      fail("two sweeps: both fences joined at one row");
    wait_quiet();
    measure("ASID", first_issuer);
    measure("ASID", second_issuer);
    if (fence_done[second_issuer] - fence_done[first_issuer] < 30)
      fail("two sweeps: second fence finished with the first");
    for (int page = 0; page < 20; page += 3) begin
      expect_survivor(page, first, 38'h0_4000 + page * 6, 0, 0, "two sweeps: first ASID");
      expect_survivor(20 + page, second, 38'h0_4001 + page * 6, 0, 0, "two sweeps: second ASID");
      expect_survivor(40 + page, other, 38'h0_4002 + page * 6, 0, 0, "two sweeps: other ASID");
    end
    force_global = -1;
    set_quiet_walker();
  endtask

  // every VM-scoped type clears exactly its scope
  task automatic test_vm_scopes();
    sst_ctx_t                    ctx      [6];
    logic            [VPN_W-1:0] vpn      [6];
    sst_fence_kind_e             kind     [6];
    int                          fence_ctx[6];
    bit                          all      [6];
    string                       name     [6];
    int                          used;

    // contexts 1 and 2 share a table entry, so all six take five
    used = (CONTEXTS < 5) ? 5 : 6;
    if (used < 6)
      $display("REDUCED vm_scopes: second host context left out, %s",
               $sformatf("the six take 5 table entries of %0d", CONTEXTS));
    ctx[0] = make_ctx(0, MODE_SV39, MODE_BARE, 61, 0, 12000, 0);
    ctx[1] = make_ctx(1, MODE_SV39, MODE_SV39, 61, 3, 12001, 12100);
    ctx[2] = make_ctx(1, MODE_SV39, MODE_SV39, 62, 3, 12001, 12100);
    ctx[3] = make_ctx(1, MODE_BARE, MODE_SV39, 0, 3, 0, 12100);
    ctx[4] = make_ctx(1, MODE_SV48, MODE_SV48, 61, 4, 12002, 12101);
    ctx[5] = make_ctx(0, MODE_SV48, MODE_BARE, 63, 0, 12003, 0);
    for (int index = 0; index < 6; index++) vpn[index] = 38'h0_5000 + index * 3;
    kind = '{FENCE_VS_ALL, FENCE_VS_ALL, FENCE_G_GPA, FENCE_G_GPA, FENCE_G_VMID, FENCE_G_ALL};
    fence_ctx = '{0, 1, 2, 0, 4, 0};
    all = '{0, 0, 0, 1, 0, 0};
    name = '{"VS_ALL_host", "VS_ALL_guest", "G_GPA", "G_GPA_all", "G_VMID", "G_ALL"};
    force_s1_level = 0;
    force_g_level = 0;
    force_global = 0;
    for (int round = 0; round < 6; round++) begin
      for (int index = 0; index < used; index++) send(index, vpn[index], ctx[index], ACCESS_LOAD);
      wait_quiet();
      applied_fences.delete();
      send_fence(fence_issuer(round), kind[round], ctx[fence_ctx[round]], vpn[0], 0, all[round]);
      wait_quiet();
      measure(name[round], fence_issuer(round));
      for (int index = 0; index < used; index++) begin
        expect_survivor(8 + index, ctx[index], vpn[index], 0, 0, $sformatf(
                        "%s, context %0d", name[round], index));
      end
    end
    force_global = -1;
    set_quiet_walker();
  endtask

  // a result the pool marked waits for the retire of the watched fences
  task automatic test_marked_result();
    sst_ctx_t ctx;
    ctx         = make_ctx(1, MODE_SV39, MODE_SV39, 71, 6, 12200, 12300);
    auto_retire = 0;
    hold_walks  = 1;
    send(0, 38'h0_6606, ctx, ACCESS_STORE);
    repeat (8) @(posedge clk);
    send_fence(fence_issuer(15), FENCE_VS_VA, ctx, 38'h0_7707);
    repeat (8) @(posedge clk);
    force_marked_count = 1;
    release_walks();
    repeat (40) @(posedge clk);
    if (walks_for(ctx, 38'h0_6606) != 1) fail("marked result: walked again before the retire");
    if (outcome[0] != OUT_NONE) fail("marked result: answered");
    retire_issuer(fence_issuer(15));
    wait_quiet();
    expect_outcome(0, OUT_DONE, "marked result: answered after the retire");
    if (walks_for(ctx, 38'h0_6606) != 2) fail("marked result: expected two walks");

    // with nothing watched the walk is sent again at once
    force_marked_count = 1;
    send(1, 38'h0_6607, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(1, OUT_DONE, "marked result, no fence");
    if (walks_for(ctx, 38'h0_6607) != 2) fail("marked result, no fence: expected two walks");
    auto_retire = 1;
  endtask

  // A message of an issuer at or above ISSUERS is ignored: nothing is cleared
  // and no done follows, which check_done catches as a done without a message.
  task automatic test_ignored_issuer();
    sst_ctx_t    ctx;
    fence_send_t ignored;
    if (ISSUERS >= MAX_CORES) begin
      $display("SKIP ignored_issuer: the slice serves all %0d issuers", MAX_CORES);
      return;
    end
    ctx            = make_ctx(0, MODE_SV39, MODE_BARE, 33, 0, 12400, 0);
    force_s1_level = 0;
    force_g_level  = 0;
    force_global   = 0;
    send(0, 38'h0_0991, ctx, ACCESS_LOAD);
    wait_quiet();

    // one message of every class from each issuer the slice does not serve
    for (int issuer = ISSUERS; issuer < MAX_CORES; issuer++) begin
      ignored.issuer          = issuer;
      ignored.at              = 0;
      ignored.fence.virt      = ctx.virt;
      ignored.fence.vmid      = ctx.vmid;
      ignored.fence.all_vmids = 1'b0;
      ignored.fence.asid      = ctx.asid;
      ignored.fence.addr      = {14'b0, 38'h0_0991, 12'h0};
      ignored.fence.kind      = (issuer % 3 == 0) ? FENCE_VS_VA_ASID
          : (issuer % 3 == 1) ? FENCE_VS_ASID : FENCE_VS_ALL;
      fence_queue.push_back(ignored);
    end
    repeat (MAX_CORES + 200) @(posedge clk);
    send(1, 38'h0_0991, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(1, OUT_HIT, "entry after messages of issuers the slice does not serve");
    $display("ignored issuers: %0d messages of issuers %0d to %0d, no done expected", ignored_seen,
             ISSUERS, MAX_CORES - 1);
    if (ignored_seen != MAX_CORES - ISSUERS)
      fail($sformatf("ignored issuers: %0d messages seen, %0d sent", ignored_seen,
                     MAX_CORES - ISSUERS));

    // a served issuer still clears it
    applied_fences.delete();
    send_fence(ISSUERS - 1, FENCE_VS_VA_ASID, ctx, 38'h0_0991);
    wait_quiet();
    expect_survivor(2, ctx, 38'h0_0991, 0, 0, "entry after a message of a served issuer");
    force_global = -1;
    set_quiet_walker();
  endtask

  // ---------------------------------------------------------------------------
  // Duplicate tags against the arrays
  // ---------------------------------------------------------------------------
  // Every valid entry's duplicate tag must hold its VPN, ASID, global bit and
  // first-stage size, except in the cycle after its fill, when the duplicate
  // write is still to come. The row of each fill is checked two cycles after
  // it, and every entry once every 512 cycles.
  int dup_checks = 0;

  for (genvar bank = 0; bank < sst_l2_pkg::N_BANKS; bank++) begin : g_dup_check
    localparam int unsigned SETS     = sst_l2_pkg::BANK_SETS[bank];
    localparam int unsigned WAYS     = sst_l2_pkg::BANK_WAYS[bank];
    localparam int unsigned ROW_SETS = sst_l2_pkg::BANK_ROW_SETS[bank];
    localparam int unsigned ENTRY_W  = $bits(sst_l2_pkg::sst_l2_entry_t);
    localparam int unsigned DUP_W    = $bits(sst_l2_pkg::sst_l2_dup_tag_t);

    int fill_set_q[2];
    int fill_way_q[2];
    bit fill_q[2];

    function automatic void check_entry(int set, int way, bit skip_pending);
      sst_l2_pkg::sst_l2_entry_t   entry;
      sst_l2_pkg::sst_l2_dup_tag_t dup;
      int                          slot;
      if (!u_dut.g_bank[bank].u_array.valid_q[set][way]) return;
      if (skip_pending && fill_q[0] && fill_set_q[0] == set && fill_way_q[0] == way) return;
      slot  = (set % ROW_SETS) * WAYS + way;
      entry = u_dut.g_bank[bank].u_array.u_ram.u_model.memory_q[set][way*ENTRY_W+:ENTRY_W];
      dup   = u_dut.u_core.u_inval_engine.g_dup_bank[bank].u_ram.u_model.memory_q[set/ROW_SETS]
          [slot*DUP_W+:DUP_W];
      dup_checks++;
      if (dup.vpn != entry.vpn || dup.asid != entry.asid || dup.is_global != entry.leaf.s1_perm.g
          || dup.s1_level != entry.leaf.s1_level || dup.s1_napot != entry.leaf.s1_napot)
        fail($sformatf("bank %0d set %0d way %0d: duplicate tag %h, entry vpn %h asid %h", bank, set,
                       way, dup, entry.vpn, entry.asid));
    endfunction

    always @(negedge clk) begin
      #2;
      if (!rst_n) begin
        fill_q = '{0, 0};
      end else begin
        if (fill_q[1]) begin
          for (int row_set = 0; row_set < ROW_SETS; row_set++) begin
            for (int way = 0; way < WAYS; way++) begin
              check_entry((fill_set_q[1] / ROW_SETS) * ROW_SETS + row_set, way, 1);
            end
          end
        end
        if (cycle % 512 == 0) begin
          for (int set = 0; set < SETS; set++) begin
            for (int way = 0; way < WAYS; way++) check_entry(set, way, 1);
          end
        end
        fill_q[1]     = fill_q[0];
        fill_set_q[1] = fill_set_q[0];
        fill_way_q[1] = fill_way_q[0];
        fill_q[0]     = u_dut.g_bank[bank].u_array.fill_write;
        fill_set_q[0] = int'(u_dut.g_bank[bank].u_array.fill_set);
        fill_way_q[0] = int'(u_dut.g_bank[bank].u_array.fill_victim);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Same-row reads and fills in the row-wide RAMs
  // ---------------------------------------------------------------------------
  // Cycles in which a read and a fill meet on one row, so that each test below
  // can show it reached the case it is written for.
  int sweep_collisions [sst_l2_pkg::N_BANKS];
  int va_collisions    [sst_l2_pkg::N_BANKS];
  int lookup_collisions[sst_l2_pkg::N_BANKS];

  for (genvar bank = 0; bank < sst_l2_pkg::N_BANKS; bank++) begin : g_collision
    always @(posedge clk) begin
      if (rst_n && u_dut.u_core.u_inval_engine.g_dup_bank[bank].u_ram.read_enable
          && u_dut.u_core.u_inval_engine.g_dup_bank[bank].u_ram.write_enable
          && u_dut.u_core.u_inval_engine.g_dup_bank[bank].u_ram.read_addr
          == u_dut.u_core.u_inval_engine.g_dup_bank[bank].u_ram.write_addr) begin
        if (u_dut.u_core.u_inval_engine.read_sweep_q) sweep_collisions[bank]++;
        else va_collisions[bank]++;
      end
      if (rst_n && u_dut.g_bank[bank].u_array.u_ram.read_enable
          && u_dut.g_bank[bank].u_array.u_ram.write_enable
          && u_dut.g_bank[bank].u_array.u_ram.read_addr
          == u_dut.g_bank[bank].u_array.u_ram.write_addr) begin
        lookup_collisions[bank]++;
      end
    end
  end

  // A page of the bank of the given first-stage size whose set lies in the
  // given row of that bank's RAMs. Page bits sit above the set index, or
  // below it for 512 GiB pages, whose index reaches the top of an Sv48 VPN.
  function automatic logic [VPN_W-1:0] page_in_row(int level, int row, int row_set, int page);
    int set;
    int page_lsb;
    set      = row * sst_l2_pkg::BANK_ROW_SETS[level] + row_set;
    page_lsb = (level == 3) ? 3 * LEVEL_BITS
        : sst_l2_pkg::BANK_LSB[level] + $clog2(sst_l2_pkg::BANK_SETS[level]);
    return (VPN_W'(page) << page_lsb) | (VPN_W'(set) << sst_l2_pkg::BANK_LSB[level]);
  endfunction

  function automatic int dup_rows(int level);
    return sst_l2_pkg::BANK_SETS[level] / sst_l2_pkg::BANK_ROW_SETS[level];
  endfunction

  // sweep_fill_same_row: an ASID sweep reads a duplicate-tag row in the cycle
  // a fill of another ASID writes one entry of that row. Every covered entry
  // of the row must still be cleared and the new entry must stay. Only the
  // 4 KiB bank is read once per sweep, so only there is a lost row a stale
  // entry; the superpage rows are read again later in the sweep.
  task automatic test_sweep_fill_same_row();
    sst_ctx_t             fenced;
    sst_ctx_t             other;
    logic     [VPN_W-1:0] fill_vpn;
    longint               arrival;
    int                   row;
    int                   seen_before;
    for (int level = 0; level < 4; level++) begin
      seen_before = sweep_collisions[level];
      for (int offset = -2; offset <= 2; offset++) begin
        do_reset();
        applied_fences.delete();
        fenced         = make_ctx(0, MODE_SV48, MODE_BARE, 80 + level, 0, 12000 + level, 0);
        other          = make_ctx(0, MODE_SV48, MODE_BARE, 90 + level, 0, 12000 + level, 0);
        force_s1_level = level;
        force_g_level  = 0;
        force_global   = 0;

        // the sweep chooses row pointer p + 10 twenty cycles after the arrival
        // and reads it in the next cycle
        row = (int'(u_dut.u_core.u_inval_engine.sweep_row_q) + 10) % dup_rows(level);
        for (int row_set = 0; row_set < sst_l2_pkg::BANK_ROW_SETS[level]; row_set++) begin
          for (int page = 0; page < 3; page++) begin
            send(row_set * 3 + page, page_in_row(level, row, row_set, page), fenced, ACCESS_LOAD);
          end
        end
        wait_quiet();

        fill_vpn   = page_in_row(level, row, 0, 3);
        hold_walks = 1;
        send(8, fill_vpn, other, ACCESS_LOAD);
        repeat (8) @(posedge clk);
        if (walks.size() != 1) fail("sweep and fill: walk missing");

        // the MSHR fills in the cycle after the walk result is due
        arrival      = cycle + 6;
        walks[0].due = arrival + 20 + offset;
        hold_walks   = 0;
        send_fence(fence_issuer(6), FENCE_VS_ASID, fenced, '0, arrival);
        wait_quiet();
        expect_outcome(8, OUT_DONE, "sweep and fill: fill of the other ASID");

        if (level == 0) begin
          for (int row_set = 0; row_set < 2; row_set++) begin
            for (int page = 0; page < 3; page++) begin
              expect_survivor(10 + row_set * 3 + page, fenced, page_in_row(level, row, row_set, page),
                              0, level, $sformatf("sweep and fill offset %0d: fenced entry", offset));
            end
          end
        end
        expect_survivor(20, other, fill_vpn, 0, level,
                        $sformatf("sweep and fill level %0d offset %0d: new entry", level, offset));
      end
      if (sweep_collisions[level] == seen_before)
        fail($sformatf("sweep and fill: no same-row collision in bank %0d", level));
    end
    force_global = -1;
    set_quiet_walker();
  endtask

  // va_fence_fill_same_row: an address fence reads a duplicate-tag row in the
  // cycle a fill of another page writes one entry of that row. The fenced
  // page must go, and the new entry and the rest of the row must stay.
  task automatic test_va_fence_fill_same_row();
    sst_ctx_t             ctx;
    logic     [VPN_W-1:0] fenced_vpn;
    logic     [VPN_W-1:0] kept_vpn;
    logic     [VPN_W-1:0] fill_vpn;
    longint               arrival;
    int                   row;
    int                   seen_before;
    for (int level = 0; level < 4; level++) begin
      seen_before = va_collisions[level];
      for (int offset = -1; offset <= 1; offset++) begin
        do_reset();
        applied_fences.delete();
        ctx            = make_ctx(0, MODE_SV48, MODE_BARE, 100 + level, 0, 12100 + level, 0);
        force_s1_level = level;
        force_g_level  = 0;
        force_global   = 0;

        row        = 5 % dup_rows(level);
        fenced_vpn = page_in_row(level, row, 0, 0);
        kept_vpn   = page_in_row(level, row, 0, 1);
        fill_vpn   = page_in_row(level, row, 0, 2);
        send(0, fenced_vpn, ctx, ACCESS_LOAD);
        send(1, kept_vpn, ctx, ACCESS_LOAD);
        wait_quiet();

        hold_walks = 1;
        send(2, fill_vpn, ctx, ACCESS_LOAD);
        repeat (8) @(posedge clk);
        if (walks.size() != 1) fail("address fence and fill: walk missing");

        // an address fence reads the duplicate tags in the cycle after arrival
        arrival      = cycle + 6;
        walks[0].due = arrival + offset;
        hold_walks   = 0;
        send_fence(fence_issuer(7), FENCE_VS_VA_ASID, ctx, fenced_vpn, arrival);
        wait_quiet();
        expect_outcome(2, OUT_DONE, "address fence and fill: fill");

        expect_survivor(10, ctx, fenced_vpn, 0, level,
                        $sformatf("address fence and fill level %0d offset %0d: fenced page", level,
                                  offset));
        expect_survivor(11, ctx, kept_vpn, 0, level,
                        $sformatf("address fence and fill level %0d offset %0d: rest of the row",
                                  level, offset));
        expect_survivor(12, ctx, fill_vpn, 0, level,
                        $sformatf("address fence and fill level %0d offset %0d: new entry", level,
                                  offset));
      end
      if (va_collisions[level] == seen_before)
        fail($sformatf("address fence and fill: no same-row collision in bank %0d", level));
    end
    force_global = -1;
    set_quiet_walker();
  endtask

  // lookup_fill_same_row: lookups read a set in the cycles around a fill of
  // another way of that set. Entries of the other ways must hit from the old
  // row, and the filled page from the forwarding register.
  task automatic test_lookup_fill_same_row();
    sst_ctx_t             ctx;
    logic     [VPN_W-1:0] fill_vpn;
    longint               due;
    int                   seen_before;
    for (int level = 0; level < 4; level++) begin
      seen_before = lookup_collisions[level];
      do_reset();
      ctx            = make_ctx(0, MODE_SV48, MODE_BARE, 110 + level, 0, 12200 + level, 0);
      force_s1_level = level;
      force_g_level  = 0;
      force_global   = 0;
      for (int page = 0; page < 3; page++) send(page, page_in_row(level, 3, 0, page), ctx, ACCESS_LOAD);
      wait_quiet();

      fill_vpn   = page_in_row(level, 3, 0, 3);
      hold_walks = 1;
      send(3, fill_vpn, ctx, ACCESS_LOAD);
      repeat (8) @(posedge clk);
      if (walks.size() != 1) fail("lookup and fill: walk missing");

      // a request presented in the cycle the result is due reads in the fill cycle
      due          = cycle + 6;
      walks[0].due = due;
      hold_walks   = 0;
      for (int offset = -2; offset <= 2; offset++) begin
        send(10 + offset + 2, page_in_row(level, 3, 0, (offset + 2) % 3), ctx, ACCESS_LOAD,
             due + offset);
      end
      send(20, fill_vpn, ctx, ACCESS_FETCH, due + 3);
      wait_quiet();
      for (int offset = -2; offset <= 2; offset++) begin
        expect_outcome(10 + offset + 2, OUT_HIT,
                       $sformatf("lookup and fill level %0d offset %0d: other way", level, offset));
      end
      expect_outcome(20, OUT_HIT, $sformatf("lookup and fill level %0d: filled way", level));
      if (walks_for(ctx, fill_vpn) != 1) fail("lookup and fill: filled page walked again");
      if (lookup_collisions[level] == seen_before)
        fail($sformatf("lookup and fill: no same-row collision in bank %0d", level));
    end
    force_global = -1;
    set_quiet_walker();
  endtask

  // same_way_fill_around_fence: a fill replaces a covered entry in its own
  // way in the cycles around a duplicate-tag read of that row. The covered
  // pages must go in every case. The new page is not covered, so it must stay
  // unless the fill falls in the compare cycle, where rule 4 lets the clear
  // of the old entry remove it. Mode 0 is an address fence, mode 1 an address
  // fence that meets a sweep read in its arrival cycle and reads one cycle
  // later, and mode 2 an ASID fence whose sweep reads the row.
  int same_way_fill_at;

  // sampled after the monitor has counted the cycle
  always @(negedge clk) begin
    #1;
    if (rst_n && u_dut.g_bank[0].u_array.fill_write) same_way_fill_at = int'(cycle);
  end

  task automatic test_same_way_fill_around_fence(int mode);
    sst_ctx_t             ctx;
    sst_ctx_t             other;
    logic     [VPN_W-1:0] page      [9];
    longint               arrival;
    int                   row;
    int                   set;
    int                   read_at;
    int                   offset;
    string                what;
    for (int fill_offset = -2; fill_offset <= 2; fill_offset++) begin
      do_reset();
      applied_fences.delete();
      ctx            = make_ctx(0, MODE_SV48, MODE_BARE, 120, 0, 12300, 0);
      other          = make_ctx(0, MODE_SV48, MODE_BARE, 121, 0, 12300, 0);
      force_s1_level = 0;
      force_g_level  = 0;
      force_global   = 0;

      // the sweep starts at row 0 after reset and reads row 10 in the 21st
      // cycle after its arrival
      row            = (mode == 2) ? 10 : 9;
      set            = 2 * row;
      for (int index = 0; index < 9; index++) page[index] = page_in_row(0, row, 0, index);

      // page 0 takes way 0, and after eight fills the set is full with the
      // replacement pointer back on way 0
      send(0, page[0], ctx, ACCESS_LOAD);
      wait_quiet();
      for (int index = 1; index < 8; index++) send(index, page[index], ctx, ACCESS_LOAD);
      wait_quiet();
      if (u_dut.g_bank[0].u_array.valid_q[set] != '1 || u_dut.g_bank[0].u_array.pointer_q[set] != 0)
        fail("same way: set not full with the pointer on way 0");

      hold_walks = 1;
      send(8, page[8], (mode == 2) ? other : ctx, ACCESS_LOAD);
      repeat (8) @(posedge clk);
      if (walks.size() != 1) fail("same way: walk missing");

      // The fill is written in the cycle after its walk result. An address
      // fence reads the duplicate tags one cycle after its arrival, or two
      // when the sweep that started eight cycles earlier reads in it.
      arrival = cycle + 16;
      case (mode)
        0:       read_at = int'(arrival) + 1;
        1:       read_at = int'(arrival) + 2;
        default: read_at = int'(arrival) + 21;
      endcase
      walks[0].due = read_at + fill_offset - 1;
      hold_walks   = 0;
      if (mode == 1) send_fence(fence_issuer(5), FENCE_VS_ASID, other, '0, arrival - 8);
      send_fence(fence_issuer(7), (mode == 2) ? FENCE_VS_ASID : FENCE_VS_VA_ASID, ctx, page[0],
                 arrival);
      wait_quiet(2000);
      offset = same_way_fill_at - read_at;
      what   = $sformatf("same way mode %0d, fill %0d cycles from the read", mode, offset);
      if (offset != fill_offset) fail($sformatf("%s: fill planned at %0d", what, fill_offset));
      if (mode == 1 && fence_done[fence_issuer(7)] - fence_arrive[fence_issuer(7)] != 4)
        fail($sformatf("%s: address lookup not held", what));
      expect_outcome(8, OUT_DONE, $sformatf("%s: fill", what));

      // pages of the other ways, which a lookup that hits does not refill
      for (int index = 2; index < 8; index += 3) begin
        send(20 + index, page[index], ctx, ACCESS_FETCH);
        wait_quiet();
        expect_outcome(20 + index, (mode == 2) ? OUT_DONE : OUT_HIT,
                       $sformatf("%s: page %0d", what, index));
      end

      // the new page is not covered by the fence
      send(30, page[8], (mode == 2) ? other : ctx, ACCESS_FETCH);
      wait_quiet();
      if (fill_offset != 1) expect_outcome(30, OUT_HIT, $sformatf("%s: new page", what));

      // the page that the fill replaced is covered
      send(31, page[0], ctx, ACCESS_FETCH);
      wait_quiet();
      expect_outcome(31, OUT_DONE, $sformatf("%s: replaced page", what));
    end
    force_global = -1;
    set_quiet_walker();
  endtask

  // reserved_fence_kind: the ring carries a fence whose kind has no listed
  // type. Every node sends exactly one done pulse per message, so the slice
  // must report done although it has nothing to clear, and the retire that
  // follows must release a walk result that the pool marked meanwhile.
  task automatic test_reserved_fence_kind();
    sst_ctx_t ctx;
    ctx = make_ctx(0, MODE_SV39, MODE_BARE, 3, 0, 12400, 0);
    send(0, 38'h0_7001, ctx, ACCESS_LOAD);
    wait_quiet();
    applied_fences.delete();
    send_fence(fence_issuer(9), sst_fence_kind_e'(3'd7), ctx, 38'h0_7001);
    repeat (20) @(posedge clk);
    if (fence_arrive[fence_issuer(9)] == NEVER) fail("reserved kind: message not presented");
    else if (fence_owed[fence_issuer(9)])
      fail($sformatf("reserved kind: no done %0d cycles after the arrival",
                     cycle - fence_arrive[fence_issuer(9)]));

    // A walk result that the pool marks waits for every watched descriptor
    // that is still active, so it needs the retire that follows the done.
    force_marked_count = 1;
    send(1, 38'h0_7002, ctx, ACCESS_LOAD);
    repeat (200) @(posedge clk);
    if (outcome[1] != OUT_DONE) fail("reserved kind: request behind a marked walk not answered");
    force_marked_count = 0;
    do_reset();
  endtask

  // ---------------------------------------------------------------------------
  // Fills around a fence arrival
  // ---------------------------------------------------------------------------
  typedef enum int {
    ARRAY_WRITE,
    DUP_WRITE,
    DUP_READ,
    SWEEP_READ
  } ram_op_e;

  typedef struct packed {
    longint  cycle;
    int      bank;
    int      row;
    ram_op_e op;
  } ram_event_t;

  typedef enum int {
    FILL_COVERED,
    FILL_OVER_STALE,
    FILL_OTHER_ROW,
    FILL_FULL_SET
  } fill_case_e;

  // Row-wide RAM accesses, logged so that each offset case can show the
  // cycle relation between its fill and the duplicate-tag read.
  ram_event_t ram_events[$];
  bit         ram_logging = 0;

  function automatic void log_ram(ram_op_e op, int bank, int row);
    ram_event_t entry;
    entry.cycle = cycle;
    entry.bank  = bank;
    entry.row   = row;
    entry.op    = op;
    ram_events.push_back(entry);
  endfunction

  for (genvar bank = 0; bank < sst_l2_pkg::N_BANKS; bank++) begin : g_ram_log
    always @(posedge clk) begin
      if (ram_logging && rst_n && u_dut.g_bank[bank].u_array.u_ram.write_enable)
        log_ram(ARRAY_WRITE, bank, int'(u_dut.g_bank[bank].u_array.u_ram.write_addr));
      if (ram_logging && rst_n && u_dut.u_core.u_inval_engine.g_dup_bank[bank].u_ram.write_enable)
        log_ram(DUP_WRITE, bank, int'(u_dut.u_core.u_inval_engine.g_dup_bank[bank].u_ram.write_addr));
      if (ram_logging && rst_n && u_dut.u_core.u_inval_engine.g_dup_bank[bank].u_ram.read_enable)
        log_ram(u_dut.u_core.u_inval_engine.read_sweep_q ? SWEEP_READ : DUP_READ, bank,
                int'(u_dut.u_core.u_inval_engine.g_dup_bank[bank].u_ram.read_addr));
    end
  end

  function automatic longint ram_event_cycle(ram_op_e op, int bank, int row, longint first,
                                             longint last);
    foreach (ram_events[index]) begin
      if (ram_events[index].op == op && ram_events[index].bank == bank
          && ram_events[index].row == row && ram_events[index].cycle >= first
          && ram_events[index].cycle <= last) begin
        return ram_events[index].cycle;
      end
    end
    return NEVER;
  endfunction

  function automatic int bank_ways(int level);
    return (level == 0) ? 8 : 4;
  endfunction

  // A kept fill writes its array row in the fill cycle and its duplicate-tag
  // row in the next one. A dropped or gated fill writes neither.
  function automatic void check_fill_writes(int level, int row, int row_set, longint fill,
                                            bit written, string what);
    longint array_cycle;
    longint dup_cycle;
    array_cycle = ram_event_cycle(
        ARRAY_WRITE, level, row * sst_l2_pkg::BANK_ROW_SETS[level] + row_set, fill - 1, fill + 2);
    dup_cycle = ram_event_cycle(DUP_WRITE, level, row, fill - 1, fill + 3);
    if (written) begin
      if (array_cycle != fill)
        fail($sformatf("%s: array row written in cycle %0d, fill in cycle %0d", what, array_cycle,
                       fill));
      if (dup_cycle != fill + 1)
        fail($sformatf("%s: duplicate tags written in cycle %0d, fill in cycle %0d", what,
                       dup_cycle, fill));
    end else if (array_cycle != NEVER || dup_cycle != NEVER) begin
      fail($sformatf("%s: fill that must be dropped wrote the array (%0d) or tags (%0d)", what,
                     array_cycle, dup_cycle));
    end
  endfunction

  task automatic wait_done(int issuer, longint arrival, int limit);
    int waited;
    waited = 0;
    while (fence_owed[issuer] || fence_done[issuer] < arrival) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("no done for issuer %0d", issuer));
        return;
      end
    end
  endtask

  // va_fence_fill_offsets: a fill lands k = -3..3 cycles from the arrival of
  // an address fence, in the duplicate-tag row that the fence reads or in the
  // next row. A covered fill before the arrival must be gone at the done, and
  // a covered fill from the arrival on is never installed. An uncovered fill
  // stays, also when its way still holds the tag of a cleared covered entry,
  // and every covered entry of the read row goes whatever row the fill writes.
  // A dropped fill into a full set leaves the victim way and its tag as they
  // were, so a later fence of the victims still finds every one.
  task automatic test_va_fence_fill_offsets();
    sst_ctx_t                   ctx                [8];
    sst_ctx_t                   peer               [8];
    sst_ctx_t                   fill_ctx;
    logic           [VPN_W-1:0] fenced_vpn;
    logic           [VPN_W-1:0] fill_vpn;
    longint                     arrival;
    longint                     fill;
    longint                     read_cycle;
    string                      what;
    fill_case_e                 variant;
    int                         ways;
    int                         row;
    int                         fill_row;
    int                         fenced_ways;
    bit                         covered;
    bit                         written;
    int                         cases;
    int                         same_row_meets     [sst_l2_pkg::N_BANKS];
    int                         other_row_meets    [sst_l2_pkg::N_BANKS];
    int                         covered_before     [sst_l2_pkg::N_BANKS];
    int                         victims_kept       [sst_l2_pkg::N_BANKS];
    // every way of a 4 KiB set holds the fenced page under its own context
    if (CONTEXTS < 8) begin
      $display("SKIP va_fence_fill_offsets: eight contexts at once, the table holds %0d", CONTEXTS);
      return;
    end
    cases = 0;
    for (int level = 0; level < 4; level++) begin
      same_row_meets[level]  = 0;
      other_row_meets[level] = 0;
      covered_before[level]  = 0;
      victims_kept[level]    = 0;
      ways                   = bank_ways(level);
      row                    = 5 % dup_rows(level);
      fenced_vpn             = page_in_row(level, row, 0, 0);
      for (int kind = 0; kind < 4; kind++) begin
        variant = fill_case_e'(kind);
        covered = (variant == FILL_COVERED || variant == FILL_FULL_SET);
        for (int offset = -3; offset <= 3; offset++) begin
          what = $sformatf("address fence fill %s level %0d offset %0d", variant.name(), level,
                           offset);
          do_reset();
          applied_fences.delete();
          walk_count.delete();
          force_s1_level = level;
          force_g_level  = 0;
          force_global   = 0;

          // the fenced page under one root per way, in the fenced ASID and in
          // another one
          for (int way = 0; way < ways; way++) begin
            ctx[way]  = make_ctx(0, MODE_SV48, MODE_BARE, 120 + level, 0, 13000 + 10 * level + way, 0);
            peer[way] = make_ctx(0, MODE_SV48, MODE_BARE, 125 + level, 0, 13000 + 10 * level + way, 0);
          end
          if (variant == FILL_FULL_SET) begin
            for (int way = 0; way < ways; way++) send(30 + way, fenced_vpn, peer[way], ACCESS_LOAD);
          end else begin
            for (int way = covered ? 1 : 0; way < ways; way++)
              send(way, fenced_vpn, ctx[way], ACCESS_LOAD);
          end
          wait_quiet();

          // cleared entries leave their tags in every way of the set, and one
          // covered entry is installed again beside the fill
          if (variant == FILL_OVER_STALE) begin
            send_fence(fence_issuer(6), FENCE_VS_VA_ASID, ctx[0], fenced_vpn);
            wait_quiet();
            send(1, fenced_vpn, ctx[1], ACCESS_LOAD);
            wait_quiet();
          end

          fill_ctx = ctx[0];
          fill_row = (variant == FILL_OTHER_ROW) ? (row + 1) % dup_rows(level) : row;
          case (variant)
            FILL_OVER_STALE: fill_vpn = page_in_row(level, row, 0, 1);
            FILL_OTHER_ROW:  fill_vpn = page_in_row(level, fill_row, 0, 0);
            default:         fill_vpn = fenced_vpn;
          endcase
          hold_walks = 1;
          send(8, fill_vpn, fill_ctx, ACCESS_LOAD);
          repeat (8) @(posedge clk);
          if (walks.size() != 1) fail($sformatf("%s: walk missing", what));

          // walks stay held, so a re-walk cannot refill the page before the lookups
          arrival      = cycle + 8;
          fill         = arrival + offset;
          walks[0].due = fill - 1;
          ram_events.delete();
          send_fence(fence_issuer(7), FENCE_VS_VA_ASID, ctx[0], fenced_vpn, arrival);
          fenced_ways = (variant == FILL_FULL_SET) ? 1 : ways;
          for (int way = 0; way < fenced_ways; way++)
            send(10 + way, fenced_vpn, ctx[way], ACCESS_LOAD, arrival + 4 + way);
          if (!covered) send(20, fill_vpn, fill_ctx, ACCESS_FETCH, arrival + 4 + ways);

          // a fill that was dropped took no way from the other ASID
          if (variant == FILL_FULL_SET && offset >= 0) begin
            for (int way = 0; way < ways; way++)
              send(30 + way, fenced_vpn, peer[way], ACCESS_FETCH, arrival + 5 + way);
          end
          repeat (ways + 14) @(posedge clk);
          if (fence_done[fence_issuer(7)] - arrival != 3)
            fail($sformatf("%s: done %0d cycles after the arrival", what, fence_done[fence_issuer(7)] - arrival));
          if (request_of[10].issue != fence_done[fence_issuer(7)] + 1)
            fail($sformatf("%s: first lookup not in the cycle after done", what));
          release_walks();
          wait_quiet();

          expect_outcome(8, OUT_DONE, what);
          for (int way = 0; way < fenced_ways; way++)
            expect_outcome(10 + way, OUT_DONE, $sformatf("%s: covered entry of way %0d", what, way));
          if (!covered) begin
            expect_outcome(20, OUT_HIT, $sformatf("%s: uncovered fill", what));
            if (walks_for(fill_ctx, fill_vpn) != 1)
              fail($sformatf("%s: uncovered fill walked again", what));
          end else if (walks_for(fill_ctx, fill_vpn) != 2) begin
            fail($sformatf("%s: %0d walks for the covered page", what, walks_for(fill_ctx, fill_vpn)));
          end

          // the other ASID's entries, then a fence of all of them
          if (variant == FILL_FULL_SET) begin
            if (offset >= 0) begin
              for (int way = 0; way < ways; way++)
                expect_outcome(30 + way, OUT_HIT, $sformatf("%s: entry of way %0d kept", what, way));
              victims_kept[level]++;
            end
            send_fence(fence_issuer(6), FENCE_VS_VA_ASID, peer[0], fenced_vpn);
            wait_quiet();
            for (int way = 0; way < ways; way++) send(30 + way, fenced_vpn, peer[way], ACCESS_LOAD);
            wait_quiet();
            for (int way = 0; way < ways; way++)
              expect_outcome(30 + way, OUT_DONE, $sformatf("%s: fenced entry of way %0d", what, way));
          end

          // the cycles the case was built for
          written    = !covered || offset < 0;
          read_cycle = ram_event_cycle(DUP_READ, level, row, arrival, arrival + 3);
          if (read_cycle != arrival + 1)
            fail($sformatf("%s: duplicate tags read in cycle %0d, arrival %0d", what, read_cycle,
                           arrival));
          check_fill_writes(level, fill_row, 0, fill, written, what);
          if (written && fill + 1 == read_cycle) begin
            if (fill_row == row) same_row_meets[level]++;
            else other_row_meets[level]++;
          end
          if (covered && written) covered_before[level]++;
          cases++;
        end
      end
      if (same_row_meets[level] == 0 || other_row_meets[level] == 0 || covered_before[level] == 0)
        fail($sformatf("address fence fill offsets: bank %0d missed a timing case", level));
    end
    $display("address fence fill offsets: %0d cases, duplicate-tag write in the read cycle per bank: same row %p, other row %p, covered fills before the arrival %p, dropped fills into a full set %p",
             cases, same_row_meets, other_row_meets, covered_before, victims_kept);
    force_global = -1;
    set_quiet_walker();
  endtask

  // sweep_fill_offsets: a fill lands k = -3..3 cycles from the arrival of an
  // ASID fence, in the row the sweep reads next on an idle sweep, or in a row
  // that a running sweep of another ASID reads from one cycle before to two
  // cycles after the arrival. A covered fill before the arrival must be gone
  // at the member's done, also when its duplicate tags are written in the
  // cycle the sweep reads its row. A covered fill from the arrival on is never
  // installed. An uncovered fill stays, also over the tags of cleared entries
  // of the fenced ASID, and the covered entries of the read row go.
  task automatic test_sweep_fill_offsets();
    sst_ctx_t                   fenced;
    sst_ctx_t                   other;
    sst_ctx_t                   unrelated;
    sst_ctx_t                   fill_ctx;
    logic           [VPN_W-1:0] fill_vpn;
    longint                     arrival;
    longint                     fill;
    longint                     read_cycle;
    string                      what;
    fill_case_e                 variant;
    int                         ways;
    int                         row;
    int                         fill_row;
    int                         lead;
    bit                         running;
    bit                         covered;
    bit                         written;
    int                         cases;
    int                         same_row_meets     [sst_l2_pkg::N_BANKS];
    int                         other_row_meets    [sst_l2_pkg::N_BANKS];
    int                         hidden_before      [sst_l2_pkg::N_BANKS];
    cases = 0;
    for (int level = 0; level < 4; level++) begin
      same_row_meets[level]  = 0;
      other_row_meets[level] = 0;
      hidden_before[level]   = 0;
      ways                   = bank_ways(level);
      fenced    = make_ctx(0, MODE_SV48, MODE_BARE, 130 + level, 0, 13100 + level, 0);
      other     = make_ctx(0, MODE_SV48, MODE_BARE, 140 + level, 0, 13100 + level, 0);
      unrelated = make_ctx(0, MODE_SV48, MODE_BARE, 150 + level, 0, 13100 + level, 0);
      for (int kind = 0; kind < 3; kind++) begin
        variant = fill_case_e'(kind);
        covered = (variant == FILL_COVERED);

        // Shape 0 is an idle sweep, which reads the row in the cycle after the
        // arrival. In shapes 1 to 4 a running sweep reads it from one cycle
        // before the arrival to two cycles after.
        for (int shape = 0; shape < 5; shape++) begin
          running = (shape != 0);
          lead    = running ? shape - 2 : 1;
          for (int offset = -3; offset <= 3; offset++) begin
            what = $sformatf("sweep fill %s level %0d read %0d offset %0d%s", variant.name(), level,
                             lead, offset, running ? " running" : "");
            do_reset();
            applied_fences.delete();
            walk_count.delete();
            force_s1_level = level;
            force_g_level  = 0;
            force_global   = 0;

            // An idle sweep reads row p first, and a running one reads row p + 10
            // twenty-one cycles after its own arrival.
            row = (int'(u_dut.u_core.u_inval_engine.sweep_row_q) + (running ? 10 : 0))
                % dup_rows(level);
            for (int way = covered ? 1 : 0; way < ways; way++)
              send(way, page_in_row(level, row, 0, way), fenced, ACCESS_LOAD);
            wait_quiet();
            if (variant == FILL_OVER_STALE) begin
              for (int way = 0; way < ways; way++) begin
                send_fence(fence_issuer(6), FENCE_VS_VA_ASID, fenced, page_in_row(level, row, 0, way));
                wait_quiet();
              end
              send(1, page_in_row(level, row, 0, 1), fenced, ACCESS_LOAD);
              wait_quiet();
            end

            fill_ctx = covered ? fenced : other;
            fill_row = (variant == FILL_OTHER_ROW) ? (row + 1) % dup_rows(level) : row;
            case (variant)
              FILL_COVERED:    fill_vpn = page_in_row(level, row, 0, 0);
              FILL_OVER_STALE: fill_vpn = page_in_row(level, row, 0, ways);
              default:         fill_vpn = page_in_row(level, fill_row, 0, 0);
            endcase
            hold_walks = 1;
            send(8, fill_vpn, fill_ctx, ACCESS_LOAD);
            repeat (8) @(posedge clk);
            if (walks.size() != 1) fail($sformatf("%s: walk missing", what));

            ram_events.delete();
            if (running) begin
              send_fence(fence_issuer(4), FENCE_VS_ASID, unrelated, '0, cycle + 8);
              read_cycle = cycle + 8 + 21;
            end else begin
              read_cycle = cycle + 9;
            end
            arrival      = read_cycle - lead;
            fill         = arrival + offset;
            walks[0].due = fill - 1;
            send_fence(fence_issuer(5), FENCE_VS_ASID, fenced, '0, arrival);
            wait_done(fence_issuer(5), arrival, 300);
            for (int way = 0; way < ways; way++)
              send(10 + way, page_in_row(level, row, 0, way), fenced, ACCESS_LOAD);
            if (!covered) send(20, fill_vpn, fill_ctx, ACCESS_FETCH);
            repeat (ways + 10) @(posedge clk);
            release_walks();
            wait_quiet();

            expect_outcome(8, OUT_DONE, what);
            for (int way = 0; way < ways; way++)
              expect_outcome(10 + way, OUT_DONE, $sformatf("%s: covered entry of way %0d", what, way));
            if (!covered) begin
              expect_outcome(20, OUT_HIT, $sformatf("%s: uncovered fill", what));
              if (walks_for(fill_ctx, fill_vpn) != 1)
                fail($sformatf("%s: uncovered fill walked again", what));
            end else if (walks_for(fill_ctx, fill_vpn) != 2) begin
              fail($sformatf("%s: %0d walks for the covered page", what, walks_for(fill_ctx, fill_vpn)));
            end

            // the cycles the case was built for
            written = !covered || offset < 0;
            if (ram_event_cycle(SWEEP_READ, level, row, read_cycle, read_cycle) != read_cycle)
              fail($sformatf("%s: no sweep read of row %0d in cycle %0d", what, row, read_cycle));
            check_fill_writes(level, fill_row, 0, fill, written, what);
            if (written && fill + 1 == read_cycle) begin
              if (fill_row == row) same_row_meets[level]++;
              else other_row_meets[level]++;
              if (covered) hidden_before[level]++;
            end
            cases++;
          end
        end
      end
      if (same_row_meets[level] == 0 || other_row_meets[level] == 0 || hidden_before[level] == 0)
        fail($sformatf("sweep fill offsets: bank %0d missed a timing case", level));
    end
    $display("sweep fill offsets: %0d cases, duplicate-tag write in the sweep read cycle per bank: same row %p, other row %p, of them covered fills before the arrival %p",
             cases, same_row_meets, other_row_meets, hidden_before);
    force_global = -1;
    set_quiet_walker();
  endtask

  // fill_enable_edge: a fill lands k = -3..3 cycles from the first cycle of a
  // new L2 enable value. The gate takes the enable of the cycle before the
  // fill, so after a rise only fills from the second enabled cycle on stay,
  // and after a fall no fill stays.
  task automatic test_fill_enable_edge();
    sst_ctx_t             ctx;
    logic     [VPN_W-1:0] vpn;
    longint               edge_cycle;
    longint               fill;
    string                what;
    bit                   kept;
    bit                   written;
    int                   kept_count;
    int                   gated_count;
    kept_count  = 0;
    gated_count = 0;
    for (int rising = 0; rising < 2; rising++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        what = $sformatf("enable %s offset %0d", rising ? "rise" : "fall", offset);
        do_reset();
        walk_count.delete();
        ctx            = make_ctx(0, MODE_SV39, MODE_BARE, 9, 0, 13200 + rising, 0);
        vpn            = page_in_row(0, 9, 1, offset + 3);
        force_s1_level = 0;
        force_g_level  = 0;
        hold_walks     = 1;
        send(0, vpn, ctx, ACCESS_LOAD);
        repeat (8) @(posedge clk);
        if (walks.size() != 1) fail($sformatf("%s: walk missing", what));

        // the enable stays low for at least two cycles, as a CTRL write holds it
        edge_cycle = cycle + 10;
        if (rising) begin
          l2_off_from  = cycle + 2;
          l2_off_until = edge_cycle;
        end else begin
          l2_off_from  = edge_cycle;
          l2_off_until = edge_cycle + 4;
        end
        fill = edge_cycle + offset;
        walks[0].due = fill - 1;
        ram_events.delete();
        hold_walks = 0;
        repeat (20) @(posedge clk);
        l2_off_from  = NEVER;
        l2_off_until = NEVER;
        send(1, vpn, ctx, ACCESS_FETCH);
        wait_quiet();

        kept    = rising && offset >= 1;
        written = rising ? offset >= 1 : offset <= 0;
        expect_outcome(0, OUT_DONE, what);
        expect_outcome(1, kept ? OUT_HIT : OUT_DONE, what);
        if (walks_for(ctx, vpn) != (kept ? 1 : 2))
          fail($sformatf("%s: %0d walks", what, walks_for(ctx, vpn)));
        check_fill_writes(0, 9, 1, fill, written, what);
        if (kept) kept_count++;
        else if (!written) gated_count++;
      end
    end
    $display("enable edge fills: %0d kept, %0d not written, of 14", kept_count, gated_count);

    // The shortest disable a CTRL write allows is two cycles. A fill in the
    // first low cycle is written and must be gone when the enable rises.
    kept_count  = 0;
    gated_count = 0;
    for (int low = 2; low <= 3; low++) begin
      for (int offset = -1; offset <= low + 1; offset++) begin
        what = $sformatf("enable low %0d cycles, fill offset %0d", low, offset);
        do_reset();
        walk_count.delete();
        ctx            = make_ctx(0, MODE_SV39, MODE_BARE, 9, 0, 13300 + low, 0);
        vpn            = page_in_row(0, 10, 1, offset + 1);
        force_s1_level = 0;
        force_g_level  = 0;
        hold_walks     = 1;
        send(0, vpn, ctx, ACCESS_LOAD);
        repeat (8) @(posedge clk);
        if (walks.size() != 1) fail($sformatf("%s: walk missing", what));

        edge_cycle   = cycle + 10;
        l2_off_from  = edge_cycle;
        l2_off_until = edge_cycle + low;
        fill         = edge_cycle + offset;
        walks[0].due = fill - 1;
        ram_events.delete();
        hold_walks = 0;
        repeat (20) @(posedge clk);
        l2_off_from  = NEVER;
        l2_off_until = NEVER;
        send(1, vpn, ctx, ACCESS_FETCH);
        wait_quiet();

        kept    = offset >= low + 1;
        written = offset <= 0 || kept;
        expect_outcome(0, OUT_DONE, what);
        expect_outcome(1, kept ? OUT_HIT : OUT_DONE, what);
        if (walks_for(ctx, vpn) != (kept ? 1 : 2))
          fail($sformatf("%s: %0d walks", what, walks_for(ctx, vpn)));
        check_fill_writes(0, 10, 1, fill, written, what);
        if (kept) kept_count++;
        else if (!written) gated_count++;
      end
    end
    $display("short disable fills: %0d kept, %0d not written, of 9", kept_count, gated_count);
    set_quiet_walker();
  endtask

  // ---------------------------------------------------------------------------
  // Svnapot and Svpbmt
  // ---------------------------------------------------------------------------
  int fills_of_bank[sst_l2_pkg::N_BANKS];

  always @(negedge clk) begin
    for (int bank = 0; bank < sst_l2_pkg::N_BANKS; bank++) begin
      if (rst_n && u_dut.u_core.slice_bank_fill_valid[bank] && !u_dut.u_core.slice_bank_fill_cancel)
        fills_of_bank[bank]++;
    end
  end

  task automatic send_attr(int id, logic [VPN_W-1:0] vpn, sst_ctx_t ctx, sst_attr_t attr,
                           longint at = 0);
    send_t next;
    next.id     = id;
    next.vpn    = vpn;
    next.ctx    = ctx;
    next.attr   = attr;
    next.at     = at;
    outcome[id] = OUT_NONE;
    send_queue.push_back(next);
  endtask

  function automatic sst_attr_t attr_pbmte(sst_access_e access, bit s1_pbmte, bit g_pbmte);
    sst_attr_t attr;
    attr          = attr_of(access);
    attr.s1_pbmte = s1_pbmte;
    attr.g_pbmte  = g_pbmte;
    return attr;
  endfunction

  task automatic force_napot(int s1_level, int s1_napot, int g_level, int g_napot);
    force_s1_level   = s1_level;
    force_s1_napot   = s1_napot;
    force_g_level    = g_level;
    force_g_napot    = g_napot;
    force_table_pbmt = 0;
    force_global     = 0;
  endtask

  // A 64 KiB translation is kept as the 4 KiB piece that was requested. The
  // walk completion keeps napot, and a hit on the piece answers its own page.
  task automatic test_napot_pieces();
    sst_ctx_t             ctx;
    sst_leaf_t            model;
    logic     [VPN_W-1:0] region;
    logic     [VPN_W-1:0] page;
    logic     [VPN_W-1:0] other;
    string                what;
    for (int index = 0; index < 5; index++) begin
      case (index)
        0: begin
          ctx = make_ctx(0, MODE_SV39, MODE_BARE, 3, 0, 14000, 0);
          force_napot(0, 1, -1, 0);
        end
        1: begin
          ctx = make_ctx(1, MODE_SV39, MODE_SV39, 3, 21, 14001, 14101);
          force_napot(0, 1, 1, 0);
        end
        2: begin
          ctx = make_ctx(1, MODE_SV48, MODE_SV48, 3, 22, 14002, 14102);
          force_napot(0, 1, 0, 1);
        end
        3: begin
          ctx = make_ctx(1, MODE_BARE, MODE_SV39, 0, 23, 0, 14103);
          force_napot(-1, 0, 0, 1);
        end
        default: begin
          ctx = make_ctx(1, MODE_SV39, MODE_SV39, 3, 24, 14004, 14104);
          force_napot(0, 0, 0, 1);
        end
      endcase
      what   = $sformatf("NAPOT case %0d", index);
      region = VPN_W'(38'h0_3450) + VPN_W'(index * 38'h100);
      page   = region | VPN_W'(5);
      other  = region | VPN_W'(6);
      model  = page_table_leaf(ctx, page);

      send(0, page, ctx, ACCESS_LOAD);
      wait_quiet();
      expect_outcome(0, OUT_DONE, what);
      if (outcome_rsp[0].result.leaf.napot != model.napot || outcome_rsp[0].result.leaf.level != model.level)
        fail($sformatf("%s: completion size %0d napot %0d, model %0d napot %0d", what,
                       outcome_rsp[0].result.leaf.level, outcome_rsp[0].result.leaf.napot, model.level,
                       model.napot));

      send(1, page, ctx, ACCESS_FETCH);
      wait_quiet();
      expect_outcome(1, OUT_HIT, what);
      if (outcome_rsp[1].result.leaf.napot || outcome_rsp[1].result.leaf.level != LEVEL_4K
          || outcome_rsp[1].result.leaf.ppn != model.ppn
          || outcome_rsp[1].result.leaf.s1_napot != model.s1_napot
          || outcome_rsp[1].result.leaf.g_napot != model.g_napot)
        fail($sformatf("%s: hit on the piece answers %p", what, outcome_rsp[1].result.leaf));

      // the piece of page 5 does not answer page 6
      send(2, other, ctx, ACCESS_LOAD);
      wait_quiet();
      expect_outcome(2, OUT_DONE, $sformatf("%s, neighbouring page", what));
      send(3, other, ctx, ACCESS_LOAD);
      wait_quiet();
      expect_outcome(3, OUT_HIT, $sformatf("%s, neighbouring page after its walk", what));
      if (walks_for(ctx, page) != 1 || walks_for(ctx, other) != 1)
        fail($sformatf("%s: %0d and %0d walks", what, walks_for(ctx, page), walks_for(ctx, other)));
    end
    set_quiet_walker();
    force_global = -1;
  endtask

  // A first-stage 2 MiB leaf over a G-stage NAPOT leaf stays in the 2 MiB bank
  // with a 4 KiB tag.
  task automatic test_superpage_over_g_napot();
    sst_ctx_t             ctx;
    sst_leaf_t            model;
    logic     [VPN_W-1:0] page;
    int                   earlier [sst_l2_pkg::N_BANKS];
    ctx   = make_ctx(1, MODE_SV48, MODE_SV48, 5, 25, 14200, 14300);
    force_napot(1, 0, 0, 1);
    page  = VPN_W'(38'h2_3456_7a25);
    model = page_table_leaf(ctx, page);
    if (!model.napot || model.s1_level != LEVEL_2M)
      fail("superpage over G NAPOT: model leaf is not a 64 KiB page under a 2 MiB first stage");
    earlier = fills_of_bank;
    send(0, page, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(0, OUT_DONE, "superpage over G NAPOT");
    if (fills_of_bank[LEVEL_2M] != earlier[LEVEL_2M] + 1 || fills_of_bank[LEVEL_4K] != earlier[LEVEL_4K])
      fail("superpage over G NAPOT: not placed in the 2 MiB bank");
    send(1, page, ctx, ACCESS_FETCH);
    send(2, page ^ VPN_W'(1), ctx, ACCESS_LOAD);
    send(3, page ^ VPN_W'(9'h40), ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(1, OUT_HIT, "superpage over G NAPOT, same page");
    if (outcome_rsp[1].result.leaf.napot || outcome_rsp[1].result.leaf.s1_level != LEVEL_2M
        || !outcome_rsp[1].result.leaf.g_napot)
      fail($sformatf("superpage over G NAPOT: hit answers %p", outcome_rsp[1].result.leaf));
    expect_outcome(2, OUT_DONE, "superpage over G NAPOT, page of the same 64 KiB");
    expect_outcome(3, OUT_DONE, "superpage over G NAPOT, page of the same 2 MiB");
    set_quiet_walker();
    force_global = -1;
  endtask

  // Requests with different G-stage PBMTE never share a walk. The table page
  // of the walk has a G-stage leaf with nonzero PBMT, so the walk with the
  // enable clear faults and the one with it set returns a flagged leaf.
  task automatic test_g_pbmte_key();
    sst_ctx_t             ctx;
    sst_ctx_t             host;
    sst_leaf_t            model;
    logic     [VPN_W-1:0] vpn;
    int                   first;
    int                   second;
    bit                   enables    [2];
    ctx  = make_ctx(1, MODE_SV39, MODE_SV39, 7, 26, 14400, 14500);
    host = make_ctx(0, MODE_SV39, MODE_BARE, 7, 0, 14401, 0);
    force_napot(0, 0, 0, 0);
    force_table_pbmt = 1;
    for (int order = 0; order < 2; order++) begin
      vpn        = VPN_W'(38'h0_7100) + VPN_W'(order);
      model      = page_table_leaf(ctx, vpn);
      enables    = '{order == 0, order != 0};
      hold_walks = 1;
      send_attr(0, vpn, ctx, attr_pbmte(ACCESS_LOAD, 1, enables[0]));
      send_attr(4, vpn, ctx, attr_pbmte(ACCESS_LOAD, 1, enables[1]));
      repeat (20) @(posedge clk);
      if (walks.size() != 2) fail($sformatf("G PBMTE order %0d: %0d walks, expected 2", order, walks.size()));
      else if (walks[0].attr.g_pbmte == walks[1].attr.g_pbmte)
        fail($sformatf("G PBMTE order %0d: both walks made under one enable", order));
      release_walks();
      wait_quiet();
      for (int index = 0; index < 2; index++) begin
        first = index * 4;
        expect_outcome(first, OUT_DONE, $sformatf("G PBMTE order %0d", order));
        if (model.table_pbmt && !enables[index]) begin
          if (outcome_rsp[first].result.fault != FAULT_GUEST_PAGE || !outcome_rsp[first].result.fault_implicit)
            fail($sformatf("G PBMTE order %0d: enable clear got %s", order,
                           outcome_rsp[first].result.fault.name()));
        end else if (outcome_rsp[first].result.fault != FAULT_NONE
                     || outcome_rsp[first].result.leaf.table_pbmt != model.table_pbmt) begin
          fail($sformatf("G PBMTE order %0d: enable set got %s, flag %0d", order,
                         outcome_rsp[first].result.fault.name(), outcome_rsp[first].result.leaf.table_pbmt));
        end
      end

      // later lookups: the flagged entry is a miss with the enable clear
      send_attr(1, vpn, ctx, attr_pbmte(ACCESS_FETCH, 1, 1));
      send_attr(5, vpn, ctx, attr_pbmte(ACCESS_FETCH, 1, 0));
      wait_quiet();
      expect_outcome(1, OUT_HIT, $sformatf("G PBMTE order %0d, later lookup with the enable set", order));
      expect_outcome(5, OUT_DONE, $sformatf("G PBMTE order %0d, later lookup with the enable clear", order));
      if (walks_for(ctx, vpn, 0) != 2 || walks_for(ctx, vpn, 1) != 1)
        fail($sformatf("G PBMTE order %0d: %0d walks with the enable clear, %0d set", order,
                       walks_for(ctx, vpn, 0), walks_for(ctx, vpn, 1)));
    end

    // without a G stage the enable is ignored, so the two merge
    vpn        = VPN_W'(38'h0_7180);
    hold_walks = 1;
    send_attr(0, vpn, host, attr_pbmte(ACCESS_LOAD, 1, 0));
    send_attr(4, vpn, host, attr_pbmte(ACCESS_LOAD, 1, 1));
    repeat (20) @(posedge clk);
    if (walks.size() != 1) fail($sformatf("G PBMTE host: %0d walks, expected 1", walks.size()));
    release_walks();
    wait_quiet();
    expect_outcome(0, OUT_DONE, "G PBMTE host");
    expect_outcome(4, OUT_DONE, "G PBMTE host");
    set_quiet_walker();
    force_global = -1;
  endtask

  // Requests with different first-stage PBMTE share one walk and are checked
  // on their own, on the completion and on later hits.
  task automatic test_s1_pbmte_merge();
    sst_ctx_t             ctx;
    logic     [VPN_W-1:0] vpn;
    int                   earlier;
    for (int index = 0; index < 2; index++) begin
      if (index == 0) begin
        ctx = make_ctx(0, MODE_SV48, MODE_BARE, 9, 0, 14600, 0);
        force_napot(0, 1, -1, 0);
        force_s1_pbmt = PBMT_NC;
      end else begin
        ctx = make_ctx(1, MODE_SV39, MODE_SV39, 9, 27, 14601, 14701);
        force_napot(1, 0, 0, 1);
        force_s1_pbmt = PBMT_PMA;
        force_g_pbmt  = PBMT_IO;
      end
      vpn        = VPN_W'(38'h0_9a43) + VPN_W'(index * 38'h1000);
      earlier     = pbmte_mixed_completions;
      hold_walks = 1;
      send_attr(8, vpn, ctx, attr_pbmte(ACCESS_LOAD, 1, 1));
      send_attr(12, vpn, ctx, attr_pbmte(ACCESS_LOAD, 0, 1));
      send_attr(16, vpn, ctx, attr_pbmte(ACCESS_LOAD, 1, 1));
      repeat (20) @(posedge clk);
      if (walks.size() != 1) fail($sformatf("s1 PBMTE merge %0d: %0d walks, expected 1", index, walks.size()));
      release_walks();
      wait_quiet();
      for (int id = 8; id <= 16; id += 4) expect_outcome(id, OUT_DONE, $sformatf("s1 PBMTE merge %0d", index));
      if (pbmte_mixed_completions != earlier + 1)
        fail($sformatf("s1 PBMTE merge %0d: waiters were not answered by one completion", index));

      // hits under both enables
      send_attr(9, vpn, ctx, attr_pbmte(ACCESS_LOAD, 0, 0));
      send_attr(13, vpn, ctx, attr_pbmte(ACCESS_LOAD, 1, 1));
      wait_quiet();
      expect_outcome(9, OUT_HIT, $sformatf("s1 PBMTE merge %0d, hit with the enables clear", index));
      expect_outcome(13, OUT_HIT, $sformatf("s1 PBMTE merge %0d, hit with the enables set", index));
    end
    set_quiet_walker();
    force_global = -1;
  endtask

  // Fences inside the first-stage leaf but outside the request's page, for
  // an entry in the array and for a walk result at its MSHR.
  task automatic test_napot_fence_range();
    sst_ctx_t             ctx;
    sst_leaf_t            model;
    logic     [VPN_W-1:0] page;
    logic     [VPN_W-1:0] fenced;
    sst_fence_t           probe;
    int                   issuer;
    bit                   covered;
    string                what;
    issuer = fence_issuer(11);
    for (int index = 0; index < 6; index++) begin
      // cases 0 to 2: 2 MiB over G 64 KiB, over G 4 KiB, 64 KiB first stage,
      // each for an entry (even) and a walk result (odd runs of the loop below)
      do_reset();
      applied_fences.delete();
      walk_count.delete();
      case (index / 2)
        0: begin
          ctx = make_ctx(1, MODE_SV39, MODE_SV39, 10, 28, 14800 + index, 14900);
          force_napot(1, 0, 0, 1);
        end
        1: begin
          ctx = make_ctx(1, MODE_SV39, MODE_SV39, 10, 28, 14800 + index, 14900);
          force_napot(1, 0, 0, 0);
        end
        default: begin
          ctx = make_ctx(0, MODE_SV39, MODE_BARE, 10, 0, 14800 + index, 0);
          force_napot(0, 1, -1, 0);
        end
      endcase
      page   = VPN_W'(38'h0_5a35);
      fenced = (index / 2 == 2) ? (page & ~VPN_W'(4'hf)) : (page ^ VPN_W'(9'h40));
      model  = page_table_leaf(ctx, page);
      probe.kind = FENCE_VS_VA_ASID;
      probe.virt = ctx.virt;
      probe.vmid = ctx.vmid;
      probe.all_vmids = 1'b0;
      probe.asid = ctx.asid;
      probe.addr = {14'b0, fenced, 12'h0};
      covered = model_covers(probe, ctx.virt, ctx.vmid, ctx.asid, 0, page, int'(model.s1_level),
                             model.s1_napot);
      what = $sformatf("fence range case %0d (%s)", index / 2, (index % 2) ? "walk result" : "entry");
      if (!covered) fail($sformatf("%s: the model does not cover the page", what));

      if (index % 2 == 0) begin
        send(0, page, ctx, ACCESS_LOAD);
        wait_quiet();
        send_fence(issuer, FENCE_VS_VA_ASID, ctx, fenced);
        wait_quiet();
        expect_survivor(1, ctx, page, 0, int'(model.s1_level), what, model.s1_napot);
      end else begin
        auto_retire = 0;
        hold_walks  = 1;
        send(0, page, ctx, ACCESS_LOAD);
        repeat (8) @(posedge clk);
        send_fence(issuer, FENCE_VS_VA_ASID, ctx, fenced);
        repeat (8) @(posedge clk);
        release_walks();
        repeat (30) @(posedge clk);
        if (outcome[0] != OUT_NONE) fail($sformatf("%s: covered result was answered", what));
        retire_issuer(issuer);
        wait_quiet();
        expect_outcome(0, OUT_DONE, $sformatf("%s, after the retire", what));
        if (walks_for(ctx, page) != 2) fail($sformatf("%s: %0d walks", what, walks_for(ctx, page)));
        auto_retire = 1;
      end
    end
    set_quiet_walker();
    force_global = -1;
  endtask

  // The review's N1 sequence at the slice: the piece of page 5 is cached, the
  // region is rewritten and page 0 fenced, then page 5 and page 0 are looked
  // up. No answer may carry the old translation once the fence is done.
  task automatic test_napot_rewrite();
    sst_ctx_t             ctx;
    sst_leaf_t            old_leaf;
    sst_leaf_t            new_leaf;
    logic     [VPN_W-1:0] region;
    bit                   kept;
    int                   issuer;
    string                what;
    issuer = fence_issuer(12);
    for (int index = 0; index < 2; index++) begin
      do_reset();
      applied_fences.delete();
      walk_count.delete();
      if (index == 0) begin
        ctx = make_ctx(0, MODE_SV39, MODE_BARE, 12, 0, 15000, 0);
        force_napot(0, 1, -1, 0);
      end else begin
        ctx = make_ctx(1, MODE_SV48, MODE_SV48, 12, 29, 15001, 15101);
        force_napot(0, 1, 1, 0);
      end
      what     = $sformatf("rewrite case %0d", index);
      region   = VPN_W'(38'h0_6b20);
      old_leaf = page_table_leaf(ctx, region | VPN_W'(5));
      send(0, region | VPN_W'(5), ctx, ACCESS_LOAD);
      wait_quiet();
      send(1, region | VPN_W'(5), ctx, ACCESS_LOAD);
      wait_quiet();
      expect_outcome(1, OUT_HIT, $sformatf("%s, piece of page 5", what));

      // all sixteen PTEs rewritten, then page 0 fenced
      remap_salt = remap_salt + 64'h1_0001;
      new_leaf   = page_table_leaf(ctx, region | VPN_W'(5));
      send_fence(issuer, FENCE_VS_VA_ASID, ctx, region);
      wait_quiet();
      kept = 1'b1;
      foreach (applied_fences[fence])
        if (model_covers(applied_fences[fence], ctx.virt, ctx.vmid, ctx.asid, 0, region | VPN_W'(5),
                         int'(old_leaf.s1_level), old_leaf.s1_napot))
          kept = 1'b0;

      send(2, region | VPN_W'(5), ctx, ACCESS_LOAD);
      send(3, region, ctx, ACCESS_LOAD);
      wait_quiet();
      expect_outcome(2, kept ? OUT_HIT : OUT_DONE, $sformatf("%s, page 5 after the fence", what));
      expect_outcome(3, OUT_DONE, $sformatf("%s, page 0 after the fence", what));
      if (outcome_rsp[2].result.leaf.napot && outcome[2] == OUT_HIT)
        fail($sformatf("%s: a 64 KiB answer from the piece", what));
      if (!kept && outcome_rsp[2].result.leaf.ppn != new_leaf.ppn)
        fail($sformatf("%s: page 5 answered %h after the fence, rewritten tables give %h", what,
                       outcome_rsp[2].result.leaf.ppn, new_leaf.ppn));
    end
    remap_salt = 0;
    set_quiet_walker();
    force_global = -1;
  endtask

  // Lookups of the piece of page 5 in every cycle around the arrival of a
  // fence of page 0, so that hits before the engine's clear meet the
  // read-stage coverage at the 64 KiB range.
  task automatic test_napot_covered_window();
    sst_ctx_t             ctx;
    logic     [VPN_W-1:0] region;
    longint               arrival;
    int                   issuer;
    issuer = fence_issuer(13);
    ctx    = make_ctx(0, MODE_SV48, MODE_BARE, 14, 0, 15200, 0);
    force_napot(0, 1, -1, 0);
    region = VPN_W'(38'h0_1c70);
    send(0, region | VPN_W'(5), ctx, ACCESS_LOAD);
    wait_quiet();
    auto_retire  = 1;
    retire_delay = 6;
    arrival      = cycle + 10;
    hold_walks   = 1;
    send_fence(issuer, FENCE_VS_VA_ASID, ctx, region, arrival);
    for (int step = -4; step < 10; step++)
      send(16 + step + 4, region | VPN_W'(5), ctx, ACCESS_LOAD, arrival + step);
    repeat (20) @(posedge clk);
    release_walks();
    wait_quiet();
    for (int id = 16; id < 30; id++) begin
      if (request_of[id].issue + LOOKUP_LATENCY > arrival + 1 && outcome[id] == OUT_HIT)
        fail($sformatf("NAPOT window: id %0d hit the piece after the fence of page 0 arrived", id));
    end
    retire_delay = 0;
    set_quiet_walker();
    force_global = -1;
  endtask

  // An address fence of one page of a 64 KiB first-stage page clears the
  // pieces of the other fifteen pages, which lie in other duplicate-tag rows.
  // Pieces of another VM, of another 64 KiB page and plain 4 KiB entries in
  // the same sets stay.
  task automatic test_napot_group_clear();
    sst_ctx_t             host;
    sst_ctx_t             guest;
    logic     [VPN_W-1:0] region;
    sst_ctx_t             probe_ctx   [$];
    logic     [VPN_W-1:0] probe_vpn   [$];
    bit                   probe_napot [$];
    logic     [      3:0] pages       [4];
    int                   issuer;
    pages  = '{4'd1, 4'd6, 4'd11, 4'd15};
    issuer = fence_issuer(14);
    do_reset();
    applied_fences.delete();
    walk_count.delete();
    host   = make_ctx(0, MODE_SV39, MODE_BARE, 3, 0, 15300, 0);
    guest  = make_ctx(1, MODE_SV39, MODE_SV39, 3, 30, 15301, 15401);
    region = VPN_W'(38'h0_4d30);

    // pieces of the fenced 64 KiB page, of a guest page in the same sets and
    // of a neighbouring 64 KiB page
    foreach (pages[index]) begin
      probe_ctx.push_back(host);
      probe_vpn.push_back(region | VPN_W'(pages[index]));
    end
    probe_ctx.push_back(guest);
    probe_vpn.push_back(VPN_W'(38'h1_2336));
    probe_ctx.push_back(host);
    probe_vpn.push_back(region + VPN_W'(38'h12));
    force_napot(0, 1, 0, 0);
    foreach (probe_vpn[index]) begin
      probe_napot.push_back(1'b1);
      send(index, probe_vpn[index], probe_ctx[index], ACCESS_LOAD);
    end
    wait_quiet();

    // a plain 4 KiB entry in one of those sets
    probe_ctx.push_back(host);
    probe_vpn.push_back(VPN_W'(38'h0_7735));
    probe_napot.push_back(1'b0);
    force_napot(0, 0, 0, 0);
    send(probe_vpn.size() - 1, probe_vpn[probe_vpn.size()-1], host, ACCESS_LOAD);
    wait_quiet();
    foreach (probe_vpn[index])
      expect_outcome(index, OUT_DONE, $sformatf("NAPOT group clear, fill %0d", index));

    send_fence(issuer, FENCE_VS_VA_ASID, host, region);
    wait_quiet();
    foreach (probe_vpn[index]) begin
      expect_survivor(16 + index, probe_ctx[index], probe_vpn[index], 0, 0,
                      $sformatf("NAPOT group clear, entry %0d", index), probe_napot[index]);
    end

    // The guest piece is a 64 KiB first-stage page over a 4 KiB G-stage leaf,
    // a 4 KiB translation that must still be cleared with its 64 KiB page.
    send_fence(issuer, FENCE_VS_VA_ASID, guest, VPN_W'(38'h1_2330));
    wait_quiet();
    expect_survivor(40, guest, VPN_W'(38'h1_2336), 0, 0, "NAPOT group clear, guest entry", 1'b1);
    set_quiet_walker();
    force_global = -1;
  endtask

  // Both stages' PBMT reach every answer unchanged, so the L1 forms the
  // effective type from them: a nonzero G-stage PBMT overrides the PMA and a
  // nonzero first-stage PBMT overrides that.
  function automatic sst_pbmt_e model_mem_type(sst_pbmt_e s1_pbmt, sst_pbmt_e g_pbmt);
    if (s1_pbmt != PBMT_PMA) return s1_pbmt;
    return g_pbmt;
  endfunction

  task automatic test_memory_types();
    sst_ctx_t             ctx;
    sst_pbmt_e            s1_pbmt;
    sst_pbmt_e            g_pbmt;
    sst_pbmt_e            wanted;
    logic     [VPN_W-1:0] vpn;
    string                what;
    sst_ctx_t             contexts [3];
    contexts[0] = make_ctx(1, MODE_SV39, MODE_SV39, 4, 31, 15500, 15600);
    contexts[1] = make_ctx(0, MODE_SV48, MODE_BARE, 4, 0, 15501, 0);
    contexts[2] = make_ctx(1, MODE_BARE, MODE_SV48, 0, 31, 0, 15601);
    for (int kind = 0; kind < 3; kind++) begin
      for (int first = 0; first < 3; first++) begin
        for (int second = 0; second < 3; second++) begin
          ctx = contexts[kind];
          if (kind == 1 && second != 0) continue;
          if (kind == 2 && first != 0) continue;
          force_napot(first % 2, 0, second % 2, 0);
          force_s1_pbmt = first;
          force_g_pbmt  = second;
          vpn     = VPN_W'(38'h0_0300_0000) + VPN_W'((kind * 9 + first * 3 + second) * 38'h400);
          s1_pbmt = (ctx.s1_mode == MODE_BARE) ? PBMT_PMA : sst_pbmt_e'(first);
          g_pbmt  = (ctx.virt && ctx.g_mode != MODE_BARE) ? sst_pbmt_e'(second) : PBMT_PMA;
          wanted  = model_mem_type(s1_pbmt, g_pbmt);
          what    = $sformatf("memory type %0d/%0d/%0d", kind, first, second);
          send_attr(0, vpn, ctx, attr_pbmte(ACCESS_LOAD, 1, 1));
          wait_quiet();
          send_attr(1, vpn, ctx, attr_pbmte(ACCESS_LOAD, 1, 1));
          wait_quiet();
          expect_outcome(0, OUT_DONE, what);
          expect_outcome(1, OUT_HIT, what);
          for (int id = 0; id < 2; id++) begin
            if (outcome_rsp[id].result.leaf.s1_pbmt != s1_pbmt
                || outcome_rsp[id].result.leaf.g_pbmt != g_pbmt
                || sst_mem_type(outcome_rsp[id].result.leaf) != wanted)
              fail($sformatf("%s: %s answer PBMT %s/%s, type %s, expected %s/%s, type %s", what,
                             id ? "hit" : "completion", outcome_rsp[id].result.leaf.s1_pbmt.name(),
                             outcome_rsp[id].result.leaf.g_pbmt.name(),
                             sst_mem_type(outcome_rsp[id].result.leaf).name(), s1_pbmt.name(),
                             g_pbmt.name(), wanted.name()));
          end
        end
      end
    end
    set_quiet_walker();
    force_global = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic with resets
  // ---------------------------------------------------------------------------
  task automatic test_random(int length, int reset_every, bit thrash_contexts);
    napot_percent        = 30;
    table_pbmt_percent   = 15;
    fault_percent        = 5;
    rewalk_percent       = 3;
    access_clear_percent = 10;
    walk_ready_percent   = 80;
    latency_max          = 40;
    random_traffic       = 1;
    thrash               = thrash_contexts;
    random_percent       = thrash_contexts ? 100 : 70;
    for (int step = 0; step < length; step++) begin
      @(posedge clk);
      if (reset_every > 0 && step % reset_every == reset_every / 2) begin
        reset_cycles = $urandom_range(4, 1);
        resets_seen++;
      end
    end
    random_traffic = 0;
    wait_quiet(20000);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cfg = CFG_RESET;
    for (int kind = 0; kind < 3; kind++) begin
      latency_max_of[kind]   = 0;
      latency_count_of[kind] = 0;
    end
    for (int id = 0; id < N_IDS; id++) outcome[id] = OUT_NONE;
    model_clear();
    build_pools();
    set_quiet_walker();

    do_reset(4);
    test_hit_latency();
    do_reset();
    test_merge();
    test_mshr_full();
    do_reset();
    test_dirty();
    do_reset();
    test_page_sizes();
    do_reset();
    test_back_to_back_context();
    test_context_reuse();
    test_same_asid();
    do_reset();
    test_fill_forward();
    test_disable();
    test_rewalk();
    test_reset_first_cycle();
    do_reset();
    test_ring_slice_done_after_clear();
    test_slice_walk_result_in_arrival_cycle();
    test_ring_superpage_va_fence_other_page();
    test_global_survives();
    do_reset();
    test_covered_hit_is_miss();
    test_sweep_lookups();
    test_two_sweeps();
    test_vm_scopes();
    test_marked_result();
    test_ignored_issuer();
    test_sweep_fill_same_row();
    test_va_fence_fill_same_row();
    test_lookup_fill_same_row();
    ram_logging = 1;
    test_va_fence_fill_offsets();
    test_sweep_fill_offsets();
    test_fill_enable_edge();
    ram_logging = 0;
    ram_events.delete();
    do_reset();
    test_same_way_fill_around_fence(0);
    test_same_way_fill_around_fence(1);
    test_same_way_fill_around_fence(2);
    test_reserved_fence_kind();
    do_reset();
    test_napot_pieces();
    test_superpage_over_g_napot();
    do_reset();
    test_g_pbmte_key();
    test_s1_pbmte_merge();
    test_napot_fence_range();
    test_napot_rewrite();
    do_reset();
    test_napot_covered_window();
    test_napot_group_clear();
    do_reset();
    test_memory_types();
    do_reset();
    $display("directed tests done at cycle %0d, %0d errors", cycle, errors);
    $display("slice: %0d contexts, %0d MSHRs, %0d issuers; directed: %0d retries presented again",
             CONTEXTS, MSHRS, ISSUERS, resent_retries);
    $display("same-row reads and fills per bank: sweep %p, address lookup %p, lookup %p",
             sweep_collisions, va_collisions, lookup_collisions);

    test_random(100000, 12000, 0);

    // fences of every type among the lookups, retired after a random delay
    random_fences = 1;
    retire_delay  = 3;
    test_random(60000, 0, 0);
    random_fences = 0;
    retire_delay  = 0;

    // every request of a few pages under more contexts than the table holds
    test_random(50000, 0, 1);
    $display("random: %0d hits, %0d retries, %0d completions, %0d walks, %0d rewalks, %0d resets",
             hits, retries, completions, walks_seen, rewalks_seen, resets_seen);
    rewalk_gaps.sort();
    if (rewalk_gaps.size() != 0)
      $display("rewalk: %0d walks requested again, %0d to %0d cycles after the rewalk result", rewalk_gaps.size(),
               rewalk_gaps[0], rewalk_gaps[$]);
    $display("fences: %0d arrivals, %0d dropped walk results, %0d cancelled fills", fences_seen,
             drops_seen, cancels_seen);
    $display("duplicate tags: %0d valid entries checked against the arrays", dup_checks);
    $display("per-waiter checks: %0d, completions with both first-stage PBMTE values: %0d, of them with split outcomes: %0d",
             waiter_checks, pbmte_mixed_completions, pbmte_split_outcomes);
    if (pbmte_split_outcomes == 0) fail("no merged completion split its waiters by first-stage PBMTE");
    if (dup_checks == 0) fail("no duplicate tag was checked");

    // the array checker's cancelled-fill assertion must have been exercised
    if (cancels_seen == 0) fail("no fill was cancelled");
    $display(
        "MEASURE slice_done_latency_max address=%0d asid=%0d vm=%0d (over %0d, %0d, %0d fences)",
        latency_max_of[0], latency_max_of[1], latency_max_of[2], latency_count_of[0],
        latency_count_of[1], latency_count_of[2]);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("RESULT: PASS l2");
    $finish;
  end

endmodule
