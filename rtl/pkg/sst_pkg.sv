// =============================================================================
// sst_pkg.sv : shared types, widths and helper functions
// =============================================================================

package sst_pkg;

  // ---------------------------------------------------------------------------
  // Build limits
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_CORES      = 16;
  localparam int unsigned MAX_SLICES     = 4;
  localparam int unsigned MAX_WALKERS    = 8;
  localparam int unsigned MAX_L1         = 2 * MAX_CORES;
  localparam int unsigned L1_ID_W        = $clog2(MAX_L1);
  localparam int unsigned SLICE_ID_W     = $clog2(MAX_SLICES);
  localparam int unsigned WALKER_ID_W    = $clog2(MAX_WALKERS);
  localparam int unsigned CORE_ID_W      = $clog2(MAX_CORES);

  // ---------------------------------------------------------------------------
  // Address widths
  // ---------------------------------------------------------------------------
  localparam int unsigned VA_W           = 64;
  localparam int unsigned PA_W           = 56;
  localparam int unsigned PPN_W          = 44;
  localparam int unsigned OFFSET_W       = 12;
  localparam int unsigned VPN_W          = 38;  // covers Sv48 VA and Sv48x4 GPA
  localparam int unsigned LEVEL_BITS     = 9;
  localparam int unsigned ASID_W         = 16;
  localparam int unsigned VMID_W         = 14;

  // ---------------------------------------------------------------------------
  // Lookup port
  // ---------------------------------------------------------------------------
  localparam int unsigned TAG_W          = 4;
  localparam int unsigned N_TAGS         = 1 << TAG_W;

  // ---------------------------------------------------------------------------
  // L1 TLB
  // ---------------------------------------------------------------------------
  localparam int unsigned L1_ENTRIES     = 48;
  localparam int unsigned L1_MISS        = 4;
  localparam int unsigned MISS_ID_W      = 2;
  localparam int unsigned DEST_W         = MAX_L1 * L1_MISS;

  // ---------------------------------------------------------------------------
  // L2 slice
  // ---------------------------------------------------------------------------
  localparam int unsigned L2_4K_SETS     = 128;
  localparam int unsigned L2_4K_WAYS     = 8;
  localparam int unsigned L2_2M_SETS     = 32;
  localparam int unsigned L2_1G_SETS     = 16;
  localparam int unsigned L2_512G_SETS   = 16;
  localparam int unsigned L2_SP_WAYS     = 4;
  localparam int unsigned N_MSHR         = 16;
  localparam int unsigned MSHR_ID_W      = 4;
  localparam int unsigned VM_TABLE_SIZE  = 32;
  localparam int unsigned VM_TAG_W       = 5;

  // done latency of each message class at a slice node, from its arrival
  localparam int unsigned SLICE_LOOKUP_DONE_LATENCY = 3;
  localparam int unsigned SLICE_FLASH_DONE_LATENCY  = 2;
  localparam int unsigned SLICE_SWEEP_DONE_LATENCY  = 130;

  // ---------------------------------------------------------------------------
  // Shootdown ring
  // ---------------------------------------------------------------------------
  localparam int unsigned RING_SLOTS     = 4;

  // ---------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------
  localparam int unsigned AXI_ID_W       = 4;
  localparam int unsigned AXI_DATA_W     = 64;
  localparam int unsigned AXI_ADDR_W     = PA_W;
  localparam int unsigned PTE_W          = 64;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam int unsigned AD_RETRY_W     = 8;
  localparam int unsigned AD_RETRY_RESET = 16;
  localparam logic [3:0]  PMA_CACHE_RESET = 4'b1111;  // write-back, read and write allocate

  // ---------------------------------------------------------------------------
  // Svnapot and Svpbmt
  // ---------------------------------------------------------------------------
  // a 64 KiB NAPOT page spans 16 pages of 4 KiB
  localparam int unsigned NAPOT_BITS       = 4;

  // AxCACHE of the non-PMA memory types
  localparam logic [3:0]  AXI_CACHE_NC     = 4'b0011;
  localparam logic [3:0]  AXI_CACHE_IO     = 4'b0000;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ACCESS_LOAD  = 2'd0,
    ACCESS_STORE = 2'd1,
    ACCESS_FETCH = 2'd2
  } sst_access_e;

  typedef enum logic {
    PRIV_U = 1'b0,
    PRIV_S = 1'b1
  } sst_priv_e;

  // satp, vsatp and hgatp MODE, recoded; 3 is never sent
  typedef enum logic [1:0] {
    MODE_BARE = 2'd0,
    MODE_SV39 = 2'd1,
    MODE_SV48 = 2'd2
  } sst_mode_e;

  typedef enum logic [1:0] {
    LEVEL_4K   = 2'd0,
    LEVEL_2M   = 2'd1,
    LEVEL_1G   = 2'd2,
    LEVEL_512G = 2'd3
  } sst_level_e;

  // PTE PBMT field and effective memory type
  typedef enum logic [1:0] {
    PBMT_PMA  = 2'd0,
    PBMT_NC   = 2'd1,
    PBMT_IO   = 2'd2,
    PBMT_RSVD = 2'd3
  } sst_pbmt_e;

  typedef enum logic [1:0] {
    FAULT_NONE       = 2'd0,
    FAULT_PAGE       = 2'd1,
    FAULT_GUEST_PAGE = 2'd2,
    FAULT_ACCESS     = 2'd3
  } sst_fault_e;

  typedef enum logic [1:0] {
    LOOKUP_HIT   = 2'd0,
    LOOKUP_MISS  = 2'd1,
    LOOKUP_RETRY = 2'd2,
    LOOKUP_FAULT = 2'd3
  } sst_lookup_status_e;

  typedef enum logic [2:0] {
    FENCE_VS_VA_ASID = 3'd0,
    FENCE_VS_ASID    = 3'd1,
    FENCE_VS_VA      = 3'd2,
    FENCE_VS_ALL     = 3'd3,
    FENCE_G_GPA      = 3'd4,
    FENCE_G_VMID     = 3'd5,
    FENCE_G_ALL      = 3'd6
  } sst_fence_kind_e;

  typedef enum logic [1:0] {
    MEM_READ       = 2'd0,
    MEM_READ_EXCL  = 2'd1,
    MEM_WRITE_EXCL = 2'd2
  } sst_mem_op_e;

  typedef enum logic [1:0] {
    MEM_WR_DONE      = 2'd0,
    MEM_WR_EXCL_FAIL = 2'd1,
    MEM_WR_ERROR     = 2'd2
  } sst_mem_wr_status_e;

  localparam logic [1:0] AXI_RESP_OKAY   = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Translation context and access attributes
  // ---------------------------------------------------------------------------
  // virt clear: s1 fields come from satp and the g fields are ignored
  typedef struct packed {
    logic              virt;
    sst_mode_e         s1_mode;
    logic [ASID_W-1:0] asid;
    logic [PPN_W-1:0]  s1_root;
    sst_mode_e         g_mode;
    logic [VMID_W-1:0] vmid;
    logic [PPN_W-1:0]  g_root;
  } sst_ctx_t;

  // s1_pbmte: menvcfg.PBMTE for single stage, henvcfg.PBMTE for the VS stage
  // g_pbmte: menvcfg.PBMTE for the G stage, ignored without a G stage
  typedef struct packed {
    sst_access_e access;
    sst_priv_e   priv;
    logic        s1_sum;
    logic        s1_mxr;
    logic        g_mxr;
    logic        s1_pbmte;
    logic        g_pbmte;
  } sst_attr_t;

  // ---------------------------------------------------------------------------
  // Core lookup port
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [VA_W-1:0]  va;
    sst_attr_t        attr;
    sst_ctx_t         ctx;
  } sst_lookup_req_t;

  // napot: a 64 KiB page, with level LEVEL_4K
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    sst_lookup_status_e status;
    sst_fault_e         fault;
    logic [PPN_W-1:0]   ppn;
    sst_level_e         level;
    logic               napot;
    sst_pbmt_e          mem_type;
    logic [PA_W-1:0]    fault_gpa;
    logic               fault_implicit;
  } sst_lookup_rsp_t;

  typedef struct packed {
    logic [N_TAGS-1:0]             tags;
    sst_fault_e [N_TAGS-1:0]       fault;
    logic [PPN_W-1:0]              ppn;
    sst_level_e                    level;
    logic                          napot;
    sst_pbmt_e                     mem_type;
    logic [PA_W-1:0]               fault_gpa;
    logic                          fault_implicit;
  } sst_completion_t;

  // ---------------------------------------------------------------------------
  // Fence port and invalidation message
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sst_fence_kind_e   kind;
    logic              virt;
    logic [VMID_W-1:0] vmid;
    logic              all_vmids;
    logic [ASID_W-1:0] asid;
    logic [VA_W-1:0]   addr;
  } sst_fence_t;

  // dest holds the issuer's domain, taken when the message is admitted
  typedef struct packed {
    logic [CORE_ID_W-1:0] issuer;
    logic [MAX_CORES-1:0] dest;
    sst_fence_t           fence;
  } sst_inval_msg_t;

  // identity of a cached translation for the coverage test
  typedef struct packed {
    logic              virt;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    logic              is_global;
    logic [VPN_W-1:0]  vpn;
    sst_level_e        s1_level;
    logic              s1_napot;
  } sst_cover_key_t;

  // ---------------------------------------------------------------------------
  // Leaf translation and walk result
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic g;
    logic a;
    logic d;
  } sst_perm_t;

  // ppn and gppn are those of the 4 KiB page that holds the request's VPN.
  // A napot bit marks a 64 KiB page and is set only beside LEVEL_4K. level
  // and napot give the combined size, the smaller of the two stages'. A stage
  // that is Bare keeps PBMT_PMA. table_pbmt: a VS-stage page-table page of
  // the walk has a G-stage leaf with nonzero PBMT.
  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    sst_level_e       level;
    logic             napot;
    sst_level_e       s1_level;
    logic             s1_napot;
    sst_level_e       g_level;
    logic             g_napot;
    sst_perm_t        s1_perm;
    sst_perm_t        g_perm;
    sst_pbmt_e        s1_pbmt;
    sst_pbmt_e        g_pbmt;
    logic             table_pbmt;
    logic [PPN_W-1:0] gppn;
  } sst_leaf_t;

  // ad_write_checked: the G stage was checked for the A/D write of the
  // VS-stage leaf PTE. The write was denied when the result is an implicit
  // guest-page fault, and would be permitted otherwise.
  typedef struct packed {
    sst_fault_e      fault;
    logic [PA_W-1:0] fault_gpa;
    logic            fault_implicit;
    logic            ad_write_checked;
    sst_leaf_t       leaf;
  } sst_result_t;

  // ---------------------------------------------------------------------------
  // L1 to slice request and slice responses
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [L1_ID_W-1:0]   l1;
    logic [MISS_ID_W-1:0] entry;
    logic [VPN_W-1:0]     vpn;
    sst_attr_t            attr;
    sst_ctx_t             ctx;
  } sst_l2_req_t;

  typedef struct packed {
    logic        retry;
    sst_result_t result;
  } sst_l2_rsp_t;

  typedef struct packed {
    logic [L1_ID_W-1:0]   l1;
    logic [MISS_ID_W-1:0] entry;
    sst_l2_rsp_t          rsp;
  } sst_lookup_lane_t;

  typedef struct packed {
    logic [DEST_W-1:0] dest;
    sst_l2_rsp_t       rsp;
  } sst_cpl_lane_t;

  // ---------------------------------------------------------------------------
  // Slice to walker pool
  // ---------------------------------------------------------------------------
  // requester is the L1 of the waiter whose access the walk is made for
  typedef struct packed {
    logic [SLICE_ID_W-1:0] slice;
    logic [MSHR_ID_W-1:0]  mshr;
    logic [L1_ID_W-1:0]    requester;
    logic [VPN_W-1:0]      vpn;
    sst_attr_t             attr;
    sst_ctx_t              ctx;
  } sst_walk_req_t;

  // rewalk: the A/D exclusive hit the retry limit, so the MSHR walks again
  // dropped: an invalidation marked the walk, so the result must not be used
  typedef struct packed {
    logic [SLICE_ID_W-1:0] slice;
    logic [MSHR_ID_W-1:0]  mshr;
    logic                  rewalk;
    logic                  dropped;
    sst_result_t           result;
  } sst_walk_rsp_t;

  // ---------------------------------------------------------------------------
  // Walker pool to memory port
  // ---------------------------------------------------------------------------
  // The AXI ID of an access is {bank, walker}. A walk makes all its
  // accesses on one bank of its walker.
  // mem_type: memory type of the page the access touches
  typedef struct packed {
    logic [WALKER_ID_W-1:0] walker;
    logic                   bank;
    sst_mem_op_e            op;
    sst_pbmt_e              mem_type;
    logic [PA_W-1:0]        addr;
    logic [PTE_W-1:0]       wdata;
  } sst_mem_req_t;

  typedef struct packed {
    logic [WALKER_ID_W-1:0] walker;
    logic                   bank;
    logic                   excl;
    logic [PTE_W-1:0]       rdata;
    logic                   error;
  } sst_mem_rd_rsp_t;

  typedef struct packed {
    logic [WALKER_ID_W-1:0] walker;
    logic                   bank;
    sst_mem_wr_status_e     status;
  } sst_mem_wr_rsp_t;

  // ---------------------------------------------------------------------------
  // Configuration from the register block
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  l2_enable;
    logic                  vs_cache_enable;
    logic                  g_cache_enable;
    logic                  ptp_cache_enable;
    logic                  hw_ad_enable;
    logic                  fault_log_enable;
    logic [AD_RETRY_W-1:0] ad_retry_limit;
    logic [3:0]            pma_cache;
  } sst_cfg_t;

  typedef enum logic [1:0] {
    LOG_PAGE       = 2'd0,
    LOG_GUEST_PAGE = 2'd1,
    LOG_ACCESS     = 2'd2,
    LOG_AD_RETRY   = 2'd3
  } sst_log_cause_e;

  // one fault-log record, written by the walker pool
  typedef struct packed {
    sst_log_cause_e     cause;
    logic               implicit;
    sst_access_e        access;
    logic [L1_ID_W-1:0] requester;
    logic               virt;
    logic [VMID_W-1:0]  vmid;
    logic [ASID_W-1:0]  asid;
    logic [VPN_W-1:0]   vpn;
    logic [PA_W-1:0]    gpa;
  } sst_log_record_t;

  localparam sst_cfg_t CFG_RESET = '{
    l2_enable:        1'b1,
    vs_cache_enable:  1'b1,
    g_cache_enable:   1'b1,
    ptp_cache_enable: 1'b1,
    hw_ad_enable:     1'b1,
    fault_log_enable: 1'b1,
    ad_retry_limit:   AD_RETRY_W'(AD_RETRY_RESET),
    pma_cache:        PMA_CACHE_RESET
  };

  // ---------------------------------------------------------------------------
  // Context normalization
  // ---------------------------------------------------------------------------
  // Host requests carry don't-care G-stage fields. Zeroing them keeps every
  // tag compare, merge and hash exact.
  function automatic sst_ctx_t sst_ctx_normalize(sst_ctx_t ctx);
    sst_ctx_t normalized;
    normalized = ctx;
    if (!ctx.virt) begin
      normalized.g_mode = MODE_BARE;
      normalized.vmid   = '0;
      normalized.g_root = '0;
    end
    if (normalized.s1_mode == MODE_BARE) begin
      normalized.asid    = '0;
      normalized.s1_root = '0;
    end
    if (normalized.g_mode == MODE_BARE) normalized.g_root = '0;
    return normalized;
  endfunction

  // The G-stage PBMTE as merges, keys and walk requests use it: clear
  // wherever the request has no G stage.
  function automatic logic sst_g_pbmte(sst_attr_t attr, sst_ctx_t ctx);
    return attr.g_pbmte && ctx.virt && (ctx.g_mode != MODE_BARE);
  endfunction

  // ---------------------------------------------------------------------------
  // Invalidation coverage
  // ---------------------------------------------------------------------------
  function automatic logic [VPN_W-1:0] sst_page_mask(sst_level_e level);
    return {VPN_W{1'b1}} << (LEVEL_BITS * {30'b0, level});
  endfunction

  // page-number mask of a leaf range, 64 KiB when napot is set
  function automatic logic [VPN_W-1:0] sst_range_mask(sst_level_e level, logic napot);
    return napot ? ({VPN_W{1'b1}} << NAPOT_BITS) : sst_page_mask(level);
  endfunction

  // A VA type matches when the address lies in the first-stage leaf range,
  // with its NAPOT form and never the combined size. A
  // GPA type covers the whole VMID, because any table page of the walk may
  // depend on the G-stage mapping of that address.
  function automatic logic sst_fence_covers(sst_fence_t fence, sst_cover_key_t key);
    logic scope;
    logic asid_hit;
    logic va_hit;
    scope    = fence.virt ? (key.virt && key.vmid == fence.vmid) : !key.virt;
    asid_hit = (key.asid == fence.asid) && !key.is_global;
    va_hit   = ((key.vpn ^ fence.addr[VPN_W+OFFSET_W-1:OFFSET_W]) & sst_range_mask(key.s1_level, key.s1_napot))
               == '0;
    case (fence.kind)
      FENCE_VS_VA_ASID: return scope && asid_hit && va_hit;
      FENCE_VS_ASID:    return scope && asid_hit;
      FENCE_VS_VA:      return scope && va_hit;
      FENCE_VS_ALL:     return scope;
      FENCE_G_GPA:      return key.virt && (fence.all_vmids || key.vmid == fence.vmid);
      FENCE_G_VMID:     return key.virt && key.vmid == fence.vmid;
      FENCE_G_ALL:      return key.virt;
      default:          return 1'b0;
    endcase
  endfunction

  // Key of a request whose result is not yet known. It is non-global and
  // takes the widest first-stage leaf its modes allow, so every fence that
  // covers a leaf the request can return covers it too.
  function automatic sst_cover_key_t sst_request_key(sst_ctx_t ctx, logic [VPN_W-1:0] vpn);
    sst_cover_key_t key;
    logic           narrow;
    narrow        = (ctx.s1_mode == MODE_SV39)
                 || (ctx.virt && ctx.s1_mode == MODE_BARE && ctx.g_mode == MODE_SV39);
    key.virt      = ctx.virt;
    key.vmid      = ctx.vmid;
    key.asid      = ctx.asid;
    key.is_global = 1'b0;
    key.vpn       = vpn;
    key.s1_level  = narrow ? LEVEL_1G : LEVEL_512G;
    key.s1_napot  = 1'b0;
    return key;
  endfunction

  // The reserved kind (encoding 7) fences nothing, so no walk epoch records it.
  function automatic logic sst_fence_reserved(sst_fence_t fence);
    return !(fence.kind inside {FENCE_VS_VA_ASID, FENCE_VS_ASID, FENCE_VS_VA, FENCE_VS_ALL, FENCE_G_GPA,
                                FENCE_G_VMID, FENCE_G_ALL});
  endfunction

  // ---------------------------------------------------------------------------
  // 4 KiB page inside a leaf
  // ---------------------------------------------------------------------------
  // Bits below the leaf size come from the page number, the rest from the leaf.
  function automatic logic [PPN_W-1:0] sst_page_in_leaf(logic [PPN_W-1:0] leaf_page, logic [PPN_W-1:0] page,
                                                         sst_level_e level, logic napot);
    case (level)
      LEVEL_4K:   return napot ? {leaf_page[PPN_W-1:NAPOT_BITS], page[NAPOT_BITS-1:0]} : leaf_page;
      LEVEL_2M:   return {leaf_page[PPN_W-1:LEVEL_BITS], page[LEVEL_BITS-1:0]};
      LEVEL_1G:   return {leaf_page[PPN_W-1:2*LEVEL_BITS], page[2*LEVEL_BITS-1:0]};
      LEVEL_512G: return {leaf_page[PPN_W-1:3*LEVEL_BITS], page[3*LEVEL_BITS-1:0]};
      default:    return leaf_page;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Slice hash
  // ---------------------------------------------------------------------------
  // Folds VPN[17:14], VPN[29:26] and the VMID into four bits. No array set
  // index uses these VPN bits, so every set of every slice stays in use.
  function automatic logic [3:0] sst_slice_fold(logic [VPN_W-1:0] vpn, logic [VMID_W-1:0] vmid);
    return vpn[17:14] ^ vpn[29:26] ^ vmid[3:0] ^ vmid[7:4] ^ vmid[11:8] ^ {2'b00, vmid[13:12]};
  endfunction

  // three-slice table, 6/5/5 split
  localparam logic [31:0] SLICE3_TABLE = {
    2'd0, 2'd2, 2'd1, 2'd0, 2'd2, 2'd1, 2'd0, 2'd2,
    2'd1, 2'd0, 2'd2, 2'd1, 2'd0, 2'd2, 2'd1, 2'd0
  };

  function automatic logic [SLICE_ID_W-1:0] sst_slice_of(logic [VPN_W-1:0] vpn, logic [VMID_W-1:0] vmid,
                                                        int unsigned n_slices);
    logic [3:0] fold;
    fold = sst_slice_fold(vpn, vmid);
    case (n_slices)
      1:       return '0;
      2:       return {1'b0, ^fold};
      3:       return SLICE3_TABLE[2*fold+:2];
      default: return fold[1:0] ^ fold[3:2];
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Permission check of one access against a leaf
  // ---------------------------------------------------------------------------
  // A Bare stage passes. A and D are not checked here because a clear bit
  // sends the access back to a walk rather than raising a fault. A nonzero
  // leaf PBMT with its stage's enable clear fails that stage. table_pbmt is
  // not checked here, because with the G-stage enable clear it sends the
  // request to a walk that reports the implicit fault.
  function automatic sst_fault_e sst_check_access(sst_attr_t attr, sst_ctx_t ctx, sst_leaf_t leaf);
    logic s1_ok;
    logic g_ok;
    logic s1_user_ok;

    // first stage
    if (leaf.s1_perm.u) s1_user_ok = (attr.priv == PRIV_U) || (attr.s1_sum && attr.access != ACCESS_FETCH);
    else                s1_user_ok = (attr.priv == PRIV_S);
    case (attr.access)
      ACCESS_LOAD:  s1_ok = leaf.s1_perm.r || (attr.s1_mxr && leaf.s1_perm.x);
      ACCESS_STORE: s1_ok = leaf.s1_perm.w;
      ACCESS_FETCH: s1_ok = leaf.s1_perm.x;
      default:      s1_ok = 1'b0;
    endcase
    s1_ok = (s1_ok && s1_user_ok && (attr.s1_pbmte || leaf.s1_pbmt == PBMT_PMA)) || (ctx.s1_mode == MODE_BARE);

    // G stage, where every guest access counts as a user access
    case (attr.access)
      ACCESS_LOAD:  g_ok = leaf.g_perm.r || (attr.g_mxr && leaf.g_perm.x);
      ACCESS_STORE: g_ok = leaf.g_perm.w;
      ACCESS_FETCH: g_ok = leaf.g_perm.x;
      default:      g_ok = 1'b0;
    endcase
    g_ok = (g_ok && leaf.g_perm.u && (attr.g_pbmte || leaf.g_pbmt == PBMT_PMA)) || !ctx.virt
           || (ctx.g_mode == MODE_BARE);

    if (!s1_ok)     return FAULT_PAGE;
    else if (!g_ok) return FAULT_GUEST_PAGE;
    else            return FAULT_NONE;
  endfunction

  // Effective memory type: a nonzero G-stage PBMT overrides the PMA, and a
  // nonzero first-stage PBMT overrides that.
  function automatic sst_pbmt_e sst_mem_type(sst_leaf_t leaf);
    return (leaf.s1_pbmt != PBMT_PMA) ? leaf.s1_pbmt : leaf.g_pbmt;
  endfunction

  function automatic logic [3:0] sst_axi_cache(sst_pbmt_e mem_type, logic [3:0] pma_cache);
    case (mem_type)
      PBMT_NC:   return AXI_CACHE_NC;
      PBMT_IO:   return AXI_CACHE_IO;
      PBMT_PMA:  return pma_cache;
      PBMT_RSVD: return pma_cache;
      default:   return pma_cache;
    endcase
  endfunction

  // A set in every active stage, and D too for a store
  function automatic logic sst_ad_ok(sst_access_e access, sst_ctx_t ctx, sst_leaf_t leaf);
    logic s1_bare;
    logic g_bare;
    s1_bare = (ctx.s1_mode == MODE_BARE);
    g_bare  = !ctx.virt || (ctx.g_mode == MODE_BARE);
    return (s1_bare || (leaf.s1_perm.a && (access != ACCESS_STORE || leaf.s1_perm.d)))
        && (g_bare  || (leaf.g_perm.a  && (access != ACCESS_STORE || leaf.g_perm.d)));
  endfunction

endpackage
