// =============================================================================
// sst_walk_pkg.sv : walker pool context types and PTE helpers
// =============================================================================

package sst_walk_pkg;

  import sst_pkg::*;

  // ---------------------------------------------------------------------------
  // PTE layout
  // ---------------------------------------------------------------------------
  localparam int unsigned PTE_BIT_V = 0;
  localparam int unsigned PTE_BIT_R = 1;
  localparam int unsigned PTE_BIT_W = 2;
  localparam int unsigned PTE_BIT_X = 3;
  localparam int unsigned PTE_BIT_U = 4;
  localparam int unsigned PTE_BIT_G = 5;
  localparam int unsigned PTE_BIT_A = 6;
  localparam int unsigned PTE_BIT_D = 7;
  localparam int unsigned PTE_PPN_LSB = 10;
  localparam int unsigned PTE_RSVD_LSB = 54;
  localparam int unsigned PTE_RSVD_MSB = 60;
  localparam int unsigned PTE_PBMT_LSB = 61;
  localparam int unsigned PTE_BIT_N = 63;

  // PPN bits 3:0 of a 64 KiB NAPOT leaf
  localparam logic [NAPOT_BITS-1:0] NAPOT_64K_PPN = 4'b1000;

  localparam logic [PTE_W-1:0] PTE_AD_MASK = PTE_W'((1 << PTE_BIT_A) | (1 << PTE_BIT_D));

  localparam int unsigned INDEX_W = LEVEL_BITS;
  localparam int unsigned ROOT_INDEX_W = LEVEL_BITS + 2;
  localparam int unsigned GPA_SV39X4_W = 41;
  localparam int unsigned GPA_SV48X4_W = 50;

  // ---------------------------------------------------------------------------
  // Context states and step kinds
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CTX_FREE  = 3'd0,
    CTX_READY = 3'd1,
    CTX_STEP  = 3'd2,
    CTX_ISSUE = 3'd3,
    CTX_WAIT  = 3'd4
  } sst_ctx_state_e;

  typedef enum logic [2:0] {
    STEP_START      = 3'd0,
    STEP_S1_PTE     = 3'd1,
    STEP_G_PTE      = 3'd2,
    STEP_FINISH     = 3'd3,
    STEP_EXCL_READ  = 3'd4,
    STEP_EXCL_WRITE = 3'd5,
    STEP_G_START    = 3'd6
  } sst_step_kind_e;

  // what the G stage is translating
  typedef enum logic {
    GOAL_S1_TABLE = 1'b0,
    GOAL_LEAF     = 1'b1
  } sst_g_goal_e;

  // PTG is the G-stage leaf that maps the VS-stage table page being read
  typedef enum logic [1:0] {
    AD_PTG_READ  = 2'd0,
    AD_PTG_WRITE = 2'd1,
    AD_S1        = 2'd2,
    AD_G         = 2'd3
  } sst_ad_target_e;

  // walk caches, as named in insert checks
  typedef enum logic [1:0] {
    CACHE_VS  = 2'd0,
    CACHE_G   = 2'd1,
    CACHE_PTP = 2'd2
  } sst_walk_cache_e;

  // Probe result of one cache. level is that of the table an entry names, or
  // of the G-stage leaf for the guest page-table page cache.
  // table_pbmt is kept by the VS-stage cache and pbmt by the guest
  // page-table page cache.
  typedef struct packed {
    logic             hit;
    logic [1:0]       level;
    logic [PPN_W-1:0] ppn;
    logic             is_global;
    sst_perm_t        perm;
    logic             table_pbmt;
    sst_pbmt_e        pbmt;
  } sst_walk_probe_t;

  typedef struct packed {
    sst_walk_cache_e  cache;
    sst_ctx_t         ctx;
    logic [VPN_W-1:0] page;
    logic [1:0]       level;
    logic             is_global;
    logic [PPN_W-1:0] ppn;
    sst_perm_t        perm;
    logic             table_pbmt;
    sst_pbmt_e        pbmt;
  } sst_walk_insert_t;

  // ---------------------------------------------------------------------------
  // Walk context
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sst_walk_req_t  req;
    sst_step_kind_e step;

    // first stage position
    logic [1:0]       s1_level;
    logic [PPN_W-1:0] s1_table;
    logic             s1_global;

    // a VS-stage table page so far had a G-stage leaf with nonzero PBMT
    logic             table_pbmt;

    // G stage position
    sst_g_goal_e     g_goal;
    logic [1:0]      g_level;
    logic [PA_W-1:0] gpa;

    // leaves found so far
    logic [PTE_W-1:0] s1_pte;
    logic [1:0]       s1_pte_level;
    logic [PA_W-1:0]  s1_pte_addr;
    logic [PTE_W-1:0] ptg_pte;
    logic [1:0]       ptg_level;
    logic [PA_W-1:0]  ptg_addr;
    logic [PTE_W-1:0] g_pte;
    logic [1:0]       g_pte_level;
    logic [PA_W-1:0]  g_pte_addr;

    // A/D update
    sst_ad_target_e        ad_target;
    logic [AD_RETRY_W-1:0] ad_failures;

    // next memory access
    sst_mem_op_e      mem_op;
    sst_pbmt_e        mem_type;
    logic [PA_W-1:0]  mem_addr;
    logic [PTE_W-1:0] mem_wdata;
  } sst_walk_ctx_t;

  // memory response landing register
  typedef struct packed {
    logic [PTE_W-1:0]   rd_data;
    logic               rd_error;
    sst_mem_wr_status_e wr_status;
  } sst_walk_land_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Helpers take whole PTEs and addresses and each reads only some bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PPN_W-1:0] sst_pte_ppn(logic [PTE_W-1:0] pte);
    return pte[PTE_PPN_LSB+:PPN_W];
  endfunction

  function automatic logic sst_pte_leaf(logic [PTE_W-1:0] pte);
    return pte[PTE_BIT_R] || pte[PTE_BIT_X];
  endfunction

  function automatic sst_pbmt_e sst_pte_pbmt(logic [PTE_W-1:0] pte);
    return sst_pbmt_e'(pte[PTE_PBMT_LSB+:2]);
  endfunction

  // V clear, W without R, any of bits 60:54 set, or the reserved PBMT
  function automatic logic sst_pte_bad(logic [PTE_W-1:0] pte);
    return !pte[PTE_BIT_V] || (!pte[PTE_BIT_R] && pte[PTE_BIT_W]) || (|pte[PTE_RSVD_MSB:PTE_RSVD_LSB])
        || (sst_pte_pbmt(pte) == PBMT_RSVD);
  endfunction

  // N and PBMT are reserved in a non-leaf PTE
  function automatic logic sst_pte_bad_table(logic [PTE_W-1:0] pte, logic [1:0] level);
    return (level == 2'd0) || pte[PTE_BIT_D] || pte[PTE_BIT_A] || pte[PTE_BIT_U] || pte[PTE_BIT_N]
        || (sst_pte_pbmt(pte) != PBMT_PMA);
  endfunction

  // Only the 64 KiB encoding of N is defined, and only at level 0.
  function automatic logic sst_pte_napot_bad(logic [PTE_W-1:0] pte, logic [1:0] level);
    return pte[PTE_BIT_N] && ((level != 2'd0) || (pte[PTE_PPN_LSB+:NAPOT_BITS] != NAPOT_64K_PPN));
  endfunction

  function automatic logic sst_ppn_misaligned(logic [PPN_W-1:0] ppn, logic [1:0] level);
    case (level)
      2'd0:    return 1'b0;
      2'd1:    return |ppn[LEVEL_BITS-1:0];
      2'd2:    return |ppn[2*LEVEL_BITS-1:0];
      default: return |ppn[3*LEVEL_BITS-1:0];
    endcase
  endfunction

  function automatic logic [1:0] sst_top_level(sst_mode_e mode);
    return (mode == MODE_SV48) ? 2'd3 : 2'd2;
  endfunction

  // Index into a table. The G-stage root is 16 KiB, so its index keeps two
  // more page-number bits.
  function automatic logic [ROOT_INDEX_W-1:0] sst_table_index(logic [PPN_W-1:0] page,
                                                              logic [1:0] level, logic wide_root);
    logic [ROOT_INDEX_W-1:0] index;
    index = ROOT_INDEX_W'(page >> (LEVEL_BITS * 32'(level)));
    if (!wide_root) index[ROOT_INDEX_W-1:INDEX_W] = '0;
    return index;
  endfunction

  // Table base is page aligned (16 KiB for a wide root), so no adder is needed.
  function automatic logic [PA_W-1:0] sst_table_addr(
      logic [PPN_W-1:0] table_ppn, logic [ROOT_INDEX_W-1:0] index, logic wide_root);
    logic [PA_W-1:0] addr;
    addr = {table_ppn, OFFSET_W'(0)};
    if (wide_root) addr[OFFSET_W+1:3] = index;
    else addr[OFFSET_W-1:3] = index[INDEX_W-1:0];
    return addr;
  endfunction

  function automatic logic sst_gpa_in_range(logic [PA_W-1:0] gpa, sst_mode_e g_mode);
    if (g_mode == MODE_SV48) return ~|gpa[PA_W-1:GPA_SV48X4_W];
    else return ~|gpa[PA_W-1:GPA_SV39X4_W];
  endfunction

  function automatic sst_perm_t sst_pte_perm(logic [PTE_W-1:0] pte);
    sst_perm_t perm;
    perm.r = pte[PTE_BIT_R];
    perm.w = pte[PTE_BIT_W];
    perm.x = pte[PTE_BIT_X];
    perm.u = pte[PTE_BIT_U];
    perm.g = pte[PTE_BIT_G];
    perm.a = pte[PTE_BIT_A];
    perm.d = pte[PTE_BIT_D];
    return perm;
  endfunction

  // ---------------------------------------------------------------------------
  // Invalidation scope
  // ---------------------------------------------------------------------------
  function automatic logic sst_fence_scope(sst_fence_t fence, sst_ctx_t ctx);
    return fence.virt ? (ctx.virt && ctx.vmid == fence.vmid) : !ctx.virt;
  endfunction

  function automatic logic sst_fence_vm(sst_fence_t fence, sst_ctx_t ctx);
    return ctx.virt && (fence.all_vmids || ctx.vmid == fence.vmid);
  endfunction

  // The leaf of a walk is unknown until it is read, so a walk is marked by
  // every message that covers its request key: the ASID or VMID scope, and
  // for the address types the range of the widest leaf the walk can return.
  // The reserved kind covers nothing and marks no walk.
  function automatic logic sst_walk_marked_by(sst_fence_t fence, sst_ctx_t ctx, logic [VPN_W-1:0] vpn);
    return sst_fence_covers(fence, sst_request_key(ctx, vpn));
  endfunction

  // Walk-cache entries follow the cache's own rule. Non-leaf entries go only
  // with the types without an address, and virtualized VS-stage entries also
  // with every G-stage type. A GPA message takes every guest page-table page
  // entry of its VMID, which is wider than the cache clear.
  function automatic logic sst_insert_covered(sst_fence_t fence, sst_walk_cache_e cache, sst_ctx_t ctx,
                                              logic is_global);
    logic g_hit;
    g_hit = ((fence.kind == FENCE_G_VMID) && ctx.virt && ctx.vmid == fence.vmid)
         || ((fence.kind == FENCE_G_ALL) && ctx.virt);
    case (cache)
      CACHE_VS: begin
        case (fence.kind)
          FENCE_VS_VA_ASID: return 1'b0;
          FENCE_VS_ASID:    return sst_fence_scope(fence, ctx) && ctx.asid == fence.asid && !is_global;
          FENCE_VS_VA:      return 1'b0;
          FENCE_VS_ALL:     return sst_fence_scope(fence, ctx);
          FENCE_G_GPA:      return sst_fence_vm(fence, ctx);
          FENCE_G_VMID:     return g_hit;
          FENCE_G_ALL:      return g_hit;
          default:          return 1'b0;
        endcase
      end
      CACHE_G:   return g_hit;
      CACHE_PTP: return g_hit || ((fence.kind == FENCE_G_GPA) && sst_fence_vm(fence, ctx));
      default:   return 1'b1;
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
