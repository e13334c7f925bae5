// =============================================================================
// tb_l2.sv : L2 slice unit testbench
// =============================================================================

module tb_l2;

  import sst_pkg::*;

  localparam int unsigned SLICE = 2;
  localparam int unsigned N_IDS = DEST_W;
  localparam int unsigned LOOKUP_LATENCY = 3;
  localparam int unsigned REWALK_WAIT = 16;
  localparam int unsigned CPL_LATENCY = 3;
  localparam int unsigned N_CTX = 44;
  localparam int unsigned N_PAGES = 96;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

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
    logic [N_IDS-1:0] waiters;
    sst_attr_t        first_attr;
    sst_ctx_t         ctx;
    logic [VPN_W-1:0] vpn;
    bit               walking;
    int               mshr;
    longint           rewalk_cycle;
  } model_mshr_t;

  typedef struct packed {
    logic [ASID_W-1:0] asid;
    sst_leaf_t         leaf;
  } installed_t;

  typedef struct packed {
    int               mshr;
    logic [VPN_W-1:0] vpn;
    sst_ctx_t         ctx;
    sst_attr_t        attr;
    longint           due;
  } walk_t;

  typedef struct packed {
    longint unsigned mkey;
    sst_l2_rsp_t     rsp;
    longint          cycle;
  } expected_cpl_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic             clk;
  logic             rst_n = 1'b0;
  sst_cfg_t         cfg;
  logic             req_valid = 1'b0;
  sst_l2_req_t      req;
  logic             lookup_valid;
  sst_lookup_lane_t lookup;
  logic             cpl_valid;
  sst_cpl_lane_t    cpl;
  logic             walk_valid;
  sst_walk_req_t    walk;
  logic             walk_ready = 1'b0;
  logic             rsp_valid = 1'b0;
  sst_walk_rsp_t    rsp;

  sst_l2_slice #(
      .SLICE_ID(SLICE)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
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
      .pool_slice_rsp         (rsp)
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

  function automatic longint unsigned miss_key(sst_ctx_t ctx, logic [VPN_W-1:0] vpn);
    return mix(mix(context_hash(ctx) ^ longint'(ctx.asid)) ^ longint'(vpn));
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

  function automatic sst_leaf_t page_table_leaf(sst_ctx_t ctx, logic [VPN_W-1:0] vpn);
    sst_leaf_t                   leaf;
    bit                          s1_on;
    bit                          g_on;
    longint unsigned             s1_hash;
    longint unsigned             g_hash;
    longint unsigned             base;
    int                          s1_level;
    int                          g_level;
    logic            [VPN_W-1:0] gpage;

    s1_on = (ctx.s1_mode != MODE_BARE);
    g_on = ctx.virt && (ctx.g_mode != MODE_BARE);
    s1_hash = mix(
        64'h51 ^ longint'(ctx.s1_root) ^ (longint'(ctx.vmid) << 44) ^ (longint'(ctx.virt) << 60));
    g_hash = mix(64'h97 ^ longint'(ctx.g_root) ^ (longint'(ctx.vmid) << 44));

    // first stage
    if (s1_on) begin
      s1_level = pick_level(mix(s1_hash ^ longint'(vpn >> 27)), ctx.s1_mode, force_s1_level);
      base = mix(s1_hash ^ longint'(vpn >> (9 * s1_level)) ^ (longint'(s1_level) << 56));
      gpage = (VPN_W'(base) & VPN_W'(36'hf_ffff_ffff) & ~low_mask(s1_level)) |
          (vpn & low_mask(s1_level));
      leaf.s1_perm = pick_perm(mix(base), !ctx.virt ? base[20] : 1'b0, 1'b1);
    end else begin
      s1_level = 3;
      gpage = vpn;
      leaf.s1_perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b1, g: 1'b0, a: 1'b1, d: 1'b1};
    end

    // G stage
    if (g_on) begin
      g_level = pick_level(mix(g_hash ^ longint'(gpage >> 27)), ctx.g_mode, force_g_level);
      base = mix(g_hash ^ longint'(gpage >> (9 * g_level)) ^ (longint'(g_level) << 56));
      leaf.ppn = with_low_bits(PPN_W'(base) & PPN_W'(40'hff_ffff_ffff), gpage, g_level);
      leaf.g_perm = pick_perm(mix(base ^ 64'h77), 1'b1, 1'b0);
      leaf.g_perm.u = 1'b1;
      leaf.g_perm.g = 1'b0;
    end else begin
      g_level = 3;
      leaf.ppn = PPN_W'(gpage);
      leaf.g_perm = '1;
    end

    // single-stage G translation is placed by its only stage
    if (!s1_on) s1_level = g_level;

    leaf.gppn     = PPN_W'(gpage);
    leaf.s1_level = sst_level_e'(s1_level);
    leaf.g_level  = sst_level_e'(g_level);
    leaf.level    = sst_level_e'((s1_level < g_level) ? s1_level : g_level);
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
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  longint                    cycle = 0;
  int                        errors = 0;
  bit            [N_IDS-1:0] outstanding;
  request_t                  request_of              [  N_IDS];
  outcome_e                  outcome                 [  N_IDS];
  sst_l2_rsp_t               outcome_rsp             [  N_IDS];
  int                        issued_id               [      8];
  send_t                     send_queue              [      $];
  model_mshr_t               mshrs                   [longint unsigned];
  walk_t                     walks                   [      $];
  expected_cpl_t             expected                [      $];
  installed_t                installed               [longint unsigned] [$];
  int                        walk_count              [longint unsigned];
  int                        reset_cycles = 0;
  bit                        random_traffic = 0;
  bit                        thrash = 0;
  int                        random_percent = 70;
  int                        walk_ready_percent = 80;
  int                        latency_max = 40;
  bit                        hold_walks = 0;
  int                        hits = 0;
  int                        retries = 0;
  int                        completions = 0;
  int                        walks_seen = 0;
  int                        rewalks_seen = 0;
  int                        resets_seen = 0;

  longint                    reset_release_cycle = 0;
  logic                      rst_n_last = 1'b0;
  sst_ctx_t                  ctx_pool                [  N_CTX];
  logic          [VPN_W-1:0] page_pool               [N_PAGES];

  // next-cycle inputs, applied on the rising edge
  logic                      rst_n_next = 1'b0;
  logic                      req_valid_next;
  sst_l2_req_t               req_next;
  logic                      walk_ready_next;
  logic                      rsp_valid_next;
  sst_walk_rsp_t             rsp_next;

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
  endfunction

  // ---------------------------------------------------------------------------
  // Installed translations
  // ---------------------------------------------------------------------------
  function automatic void install(sst_ctx_t ctx, logic [VPN_W-1:0] vpn, sst_leaf_t leaf);
    installed_t entry;
    entry.asid = ctx.asid;
    entry.leaf = leaf;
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
      // retry only when all 16 MSHRs are busy and none holds this page
      retries++;
      if (mshrs.num() != N_MSHR || mshrs.exists(miss_key(request.ctx, request.vpn))) begin
        fail($sformatf("retry with %0d MSHRs busy", mshrs.num()));
      end
      outcome[id] = OUT_RETRY;
    end else begin
      hits++;
      if (lookup.rsp.result.fault != FAULT_NONE) fail("hit with a fault");
      if (!cfg.l2_enable) fail("hit while the L2 is disabled");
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
    key = miss_key(request_of[id].ctx, request_of[id].vpn);
    if (mshrs.exists(key)) begin
      mshrs[key].waiters[id] = 1'b1;
    end else begin
      if (mshrs.num() >= N_MSHR) fail($sformatf("id %0d missed although all MSHRs were busy", id));
      entry              = '0;
      entry.waiters[id]  = 1'b1;
      entry.first_attr   = request_of[id].attr;
      entry.ctx          = request_of[id].ctx;
      entry.vpn          = request_of[id].vpn;
      entry.mshr         = -1;
      entry.rewalk_cycle = -NEVER;
      mshrs[key]         = entry;
    end
  endfunction

  function automatic void check_walk_request();
    longint unsigned key;
    walk_t           pending;
    if (!(walk_valid && walk_ready)) return;
    walks_seen++;
    key = miss_key(walk.ctx, walk.vpn);
    if (walk.slice != SLICE_ID_W'(SLICE)) fail("walk request with a wrong slice number");
    if (!mshrs.exists(key)) begin
      fail($sformatf("walk for vpn %h that no request missed", walk.vpn));
      return;
    end
    if (mshrs[key].walking) fail($sformatf("second walk for vpn %h", walk.vpn));
    if (walk.attr != mshrs[key].first_attr) fail("walk not made for the first waiter's access");
    if (walk.ctx != mshrs[key].ctx) fail("walk context differs from the request");
    if (cycle - mshrs[key].rewalk_cycle < REWALK_WAIT)
      fail("walk repeated too early after a rewalk");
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
    walks.push_back(pending);
  endfunction

  function automatic void check_walk_result();
    longint unsigned key;
    bit              found;
    expected_cpl_t   next;
    if (!rsp_valid) return;
    found = 1'b0;
    foreach (mshrs[entry]) begin
      if (mshrs[entry].walking && mshrs[entry].mshr == int'(rsp.mshr)) begin
        key   = entry;
        found = 1'b1;
      end
    end
    if (!found) begin
      fail("walk result without a walk");
      return;
    end
    mshrs[key].walking = 1'b0;
    if (rsp.rewalk) begin
      rewalks_seen++;
      mshrs[key].rewalk_cycle = cycle;
      return;
    end
    next.mkey       = key;
    next.rsp.retry  = 1'b0;
    next.rsp.result = rsp.result;
    next.cycle      = cycle;
    expected.push_back(next);
    if (rsp.result.fault == FAULT_NONE && cfg.l2_enable && sst_ad_ok(
            ACCESS_LOAD, mshrs[key].ctx, rsp.result.leaf
        )) begin
      install(mshrs[key].ctx, mshrs[key].vpn, rsp.result.leaf);
    end
  endfunction

  function automatic void check_completion();
    expected_cpl_t next;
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
    for (int id = 0; id < N_IDS; id++) begin
      if (!cpl.dest[id]) continue;
      if (!outstanding[id]) fail($sformatf("completion for idle id %0d", id));
      outstanding[id] = 1'b0;
      outcome[id]     = OUT_DONE;
      outcome_rsp[id] = cpl.rsp;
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
    return sst_ctx_normalize(ctx);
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

  function automatic void plan_next_cycle();
    send_t next;
    int    id;
    int    pick;

    req_valid_next  = 1'b0;
    req_next        = '0;
    rsp_valid_next  = 1'b0;
    rsp_next        = '0;
    walk_ready_next = ($urandom_range(99) < walk_ready_percent);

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
      end
    end else if (random_traffic && $urandom_range(99) < random_percent) begin
      id = $urandom_range(N_IDS - 1);
      if (!outstanding[id]) begin
        pick = (thrash || $urandom_range(3) == 0) ? $urandom_range(N_CTX - 1) : $urandom_range(7);
        next.id = id;
        next.ctx = ctx_pool[pick];
        next.vpn =
            fit_vpn(next.ctx, page_pool[thrash?$urandom_range(3) : $urandom_range(N_PAGES-1)]);
        next.attr = random_attr();
        next.at = 0;
        issue(next);
      end
    end

    // walk result, at most one a cycle
    foreach (walks[index]) begin
      if (walks[index].due <= cycle + 1) begin
        rsp_valid_next = 1'b1;
        rsp_next       = walk_result(walks[index]);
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
      check_lookup_lane(answered_id);
      track_miss(answered_id);
      check_walk_request();
      check_walk_result();
      check_completion();
      issued_id[cycle%8] = req_valid ? id_of(req.l1, req.entry) : -1;
    end
    plan_next_cycle();
  end

  always @(posedge clk) begin
    rst_n      <= rst_n_next;
    req_valid  <= req_valid_next;
    req        <= req_next;
    walk_ready <= walk_ready_next;
    rsp_valid  <= rsp_valid_next;
    rsp        <= rsp_next;
  end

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
    end while (send_queue.size() > 0 || outstanding != '0 || walks.size() > 0 ||
               expected.size() > 0 || mshrs.num() > 0);
    repeat (4) @(posedge clk);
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

  function automatic int walks_for(sst_ctx_t ctx, logic [VPN_W-1:0] vpn);
    longint unsigned key;
    key = miss_key(ctx, vpn);
    return walk_count.exists(key) ? walk_count[key] : 0;
  endfunction

  function automatic void set_quiet_walker();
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
    ctx        = make_ctx(0, MODE_SV48, MODE_BARE, 6, 0, 1003, 0);
    hold_walks = 1;
    for (int page = 0; page < N_MSHR; page++)
      send(page, 38'h0_1000 + page * 38'h20, ctx, ACCESS_LOAD);
    repeat (24) @(posedge clk);
    if (walks.size() != N_MSHR) fail($sformatf("full: %0d walks, expected 16", walks.size()));
    send(64, 38'h0_7000, ctx, ACCESS_LOAD);
    send(65, 38'h0_1000 + 3 * 38'h20, ctx, ACCESS_STORE);
    repeat (10) @(posedge clk);
    expect_outcome(64, OUT_RETRY, "17th page");
    release_walks();
    wait_quiet();
    expect_outcome(65, OUT_DONE, "join while full");
    for (int page = 0; page < N_MSHR; page++) expect_outcome(page, OUT_DONE, "full");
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
    for (int index = 0; index < 40; index++) begin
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
    send(0, 38'h0_1234, ctx, ACCESS_STORE);
    send(1, 38'h0_1234, ctx, ACCESS_LOAD);
    wait_quiet();
    expect_outcome(0, OUT_DONE, "rewalk");
    expect_outcome(1, OUT_DONE, "rewalk");
    if (walks_for(ctx, 38'h0_1234) != 3) fail("rewalk: expected three walks");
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
  // Random traffic with resets
  // ---------------------------------------------------------------------------
  task automatic test_random(int length, int reset_every, bit thrash_contexts);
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
    $display("directed tests done at cycle %0d, %0d errors", cycle, errors);

    test_random(100000, 12000, 0);

    // every request of a few pages under more contexts than the table holds
    test_random(50000, 0, 1);
    $display("random: %0d hits, %0d retries, %0d completions, %0d walks, %0d rewalks, %0d resets",
             hits, retries, completions, walks_seen, rewalks_seen, resets_seen);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("RESULT: PASS l2");
    $finish;
  end

endmodule
