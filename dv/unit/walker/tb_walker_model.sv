// =============================================================================
// tb_walker_model.sv : memory, page-table builder and reference walk
// =============================================================================

package tb_walker_model_pkg;

  import sst_pkg::*;

  typedef longint unsigned addr_t;
  typedef logic [63:0]     pte_t;

  localparam pte_t V = 64'h01;
  localparam pte_t R = 64'h02;
  localparam pte_t W = 64'h04;
  localparam pte_t X = 64'h08;
  localparam pte_t U = 64'h10;
  localparam pte_t G = 64'h20;
  localparam pte_t A = 64'h40;
  localparam pte_t D = 64'h80;

  // Svpbmt types in bits 62:61 and the Svnapot bit
  localparam pte_t PBMT_NC_BITS = 64'h1 << 61;
  localparam pte_t PBMT_IO_BITS = 64'h2 << 61;
  localparam pte_t PBMT_BAD     = 64'h3 << 61;
  localparam pte_t N            = 64'h1 << 63;

  function automatic pte_t make_pte(addr_t ppn, pte_t flags);
    return (pte_t'(ppn) << 10) | flags;
  endfunction

  function automatic addr_t pte_ppn(pte_t pte);
    return addr_t'(pte[53:10]);
  endfunction

  function automatic int pte_pbmt(pte_t pte);
    return int'(pte >> 61) & 3;
  endfunction

  // A NAPOT PTE of a 64 KiB region names PPN bits 3:0 as 1000.
  function automatic pte_t make_napot_pte(addr_t ppn, pte_t flags);
    return make_pte((ppn & ~addr_t'('hf)) | 'h8, flags | N);
  endfunction

  function automatic int levels_of(sst_mode_e mode);
    return (mode == MODE_SV48) ? 4 : 3;
  endfunction

  // ---------------------------------------------------------------------------
  // Walks a message may cover
  // ---------------------------------------------------------------------------
  // The leaf of a walk in progress is not known yet, so the walk is tested
  // by its request: its own context and page, never global, within the
  // widest first-stage leaf its modes allow (1 GiB for an Sv39 first stage
  // and for an Sv39x4 G stage alone, else 512 GiB). A stage-1 type of a VM
  // may or may not take that VM's walks with the first stage Bare, and those
  // count as covered.
  function automatic bit walk_may_cover(sst_fence_t fence, sst_ctx_t ctx, logic [VPN_W-1:0] vpn);
    bit               g_only;
    bit               in_scope;
    bit               same_asid;
    bit               in_range;
    int               level;
    logic [VPN_W-1:0] fence_vpn;
    g_only    = ctx.virt && ctx.s1_mode == MODE_BARE;
    level     = (ctx.s1_mode == MODE_SV39 || (g_only && ctx.g_mode == MODE_SV39)) ? 2 : 3;
    fence_vpn = VPN_W'(fence.addr >> 12);
    in_scope  = fence.virt ? (ctx.virt && ctx.vmid == fence.vmid) : !ctx.virt;
    same_asid = g_only || ctx.asid == fence.asid;
    in_range  = g_only || (vpn >> (9 * level)) == (fence_vpn >> (9 * level));
    case (fence.kind)
      FENCE_VS_VA_ASID: return in_scope && same_asid && in_range;
      FENCE_VS_ASID:    return in_scope && same_asid;
      FENCE_VS_VA:      return in_scope && in_range;
      FENCE_VS_ALL:     return in_scope;
      FENCE_G_GPA:      return ctx.virt && (fence.all_vmids || ctx.vmid == fence.vmid);
      FENCE_G_VMID:     return ctx.virt && ctx.vmid == fence.vmid;
      FENCE_G_ALL:      return ctx.virt;
      default:          return 0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Sparse memory with error and competing-writer controls
  // ---------------------------------------------------------------------------
  class tb_memory;
    pte_t words[addr_t];
    bit   read_error[addr_t];
    bit   excl_error[addr_t];
    bit   write_error[addr_t];
    int   competing[addr_t];

    function pte_t read(addr_t addr);
      return words.exists(addr >> 3) ? words[addr >> 3] : '0;
    endfunction

    function void write(addr_t addr, pte_t data);
      words[addr >> 3] = data;
    endfunction

    function bit has_read_error(addr_t addr);
      return read_error.exists(addr >> 3);
    endfunction

    function bit has_excl_error(addr_t addr);
      return excl_error.exists(addr >> 3);
    endfunction

    function bit has_write_error(addr_t addr);
      return write_error.exists(addr >> 3);
    endfunction

    function int competing_fails(addr_t addr);
      return competing.exists(addr >> 3) ? competing[addr >> 3] : 0;
    endfunction

    function void clear_controls();
      read_error.delete();
      excl_error.delete();
      write_error.delete();
      competing.delete();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Page-table builder
  // ---------------------------------------------------------------------------
  // Host pages come from one bump allocator and guest table pages from another
  // in guest-physical space. A guest table is written through the G-stage
  // tables already in memory, so its page must be mapped first.
  class pt_builder;
    tb_memory  mem;
    addr_t     host_next;
    addr_t     guest_next;
    addr_t     g_root_ppn;
    sst_mode_e g_mode;

    function new(tb_memory mem, addr_t host_base, addr_t guest_base);
      this.mem   = mem;
      host_next  = host_base;
      guest_next = guest_base;
    endfunction

    function addr_t host_pages(int count, int align_pages = 1);
      addr_t base;
      base      = (host_next + addr_t'(align_pages) * 4096 - 1) / (addr_t'(align_pages) * 4096)
                  * (addr_t'(align_pages) * 4096);
      host_next = base + addr_t'(count) * 4096;
      return base;
    endfunction

    function addr_t guest_page();
      addr_t base;
      base       = guest_next;
      guest_next = guest_next + 4096;
      return base;
    endfunction

    // raw G-stage lookup of a guest table page, no checks
    function addr_t guest_to_host(addr_t gpa);
      addr_t table_addr;
      int    top;
      top        = levels_of(g_mode) - 1;
      table_addr = (g_root_ppn & ~addr_t'(3)) << 12;
      for (int level = top; level >= 0; level--) begin
        addr_t index;
        pte_t  pte;
        index = (gpa >> (12 + 9 * level)) & ((level == top) ? 'h7ff : 'h1ff);
        pte   = mem.read(table_addr + index * 8);
        if (pte[0] == 1'b0) $fatal(1, "guest table page %0h is not mapped", gpa);
        if (pte[1] || pte[3]) begin
          addr_t mask;
          mask = (addr_t'(1) << (pte[63] ? 16 : 12 + 9 * level)) - 1;
          return ((pte_ppn(pte) << 12) & ~mask) | (gpa & mask);
        end
        table_addr = pte_ppn(pte) << 12;
      end
      $fatal(1, "guest table page %0h has no leaf", gpa);
      return 0;
    endfunction

    function void table_write(bit guest, addr_t addr, pte_t pte);
      mem.write(guest ? guest_to_host(addr) : addr, pte);
    endfunction

    function pte_t table_read(bit guest, addr_t addr);
      return mem.read(guest ? guest_to_host(addr) : addr);
    endfunction

    // Maps one page of the given level and returns the leaf PTE address
    // (guest-physical for guest tables), or 0 when a mapping is in the way.
    function addr_t map(bit guest, bit g_stage, addr_t root_ppn, sst_mode_e mode, addr_t page,
                        int level, pte_t leaf);
      addr_t table_addr;
      int    top;
      top        = levels_of(mode) - 1;
      table_addr = (g_stage ? (root_ppn & ~addr_t'(3)) : root_ppn) << 12;
      for (int index_level = top; index_level >= level; index_level--) begin
        addr_t index;
        addr_t slot;
        pte_t  pte;
        index = (page >> (9 * index_level)) & ((g_stage && index_level == top) ? 'h7ff : 'h1ff);
        slot  = table_addr + index * 8;
        pte   = table_read(guest, slot);
        if (index_level == level) begin
          if (pte[0]) return 0;
          table_write(guest, slot, leaf);
          return slot;
        end
        if (pte[0] && (pte[1] || pte[2] || pte[3])) return 0;
        if (!pte[0]) begin
          addr_t next;
          next = guest ? guest_page() : host_pages(1);
          pte  = make_pte(next >> 12, V);
          table_write(guest, slot, pte);
        end
        table_addr = pte_ppn(pte) << 12;
      end
      return 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference walk
  // ---------------------------------------------------------------------------
  typedef struct {
    addr_t addr;
    pte_t  mask;
  } ad_update_t;

  // page size as a power of two, 64 KiB for a NAPOT leaf
  function automatic int size_log2(int level, bit napot);
    return napot ? 16 : 12 + 9 * level;
  endfunction

  typedef struct {
    bit         rewalk;
    sst_fault_e fault;
    addr_t      fault_gpa;
    bit         fault_implicit;
    bit         ad_write_checked;
    sst_leaf_t  leaf;
  } model_out_t;

  // Written from the privileged architecture's translation algorithm, with
  // the fault split and A/D rules of the walker pool specification.
  class walk_model;
    tb_memory     mem;
    pte_t         overlay[addr_t];
    ad_update_t   updates[$];
    int           failures;
    bit           hw_ad;
    int           retry_limit;
    model_out_t   out;

    // last G-stage walk
    pte_t         g_leaf;
    int           g_leaf_level;
    addr_t        g_leaf_addr;
    addr_t        g_hpa;

    // memory type expected on each address the walk may access
    int           types[addr_t];

    function new(tb_memory mem);
      this.mem = mem;
    endfunction

    function pte_t rd(addr_t addr);
      return overlay.exists(addr >> 3) ? overlay[addr >> 3] : mem.read(addr);
    endfunction

    function bit stop(sst_fault_e fault, addr_t gpa, bit implicit);
      out.fault          = fault;
      out.fault_gpa      = gpa;
      out.fault_implicit = implicit;
      return 0;
    endfunction

    // exclusive read-modify-write of one PTE, as the memory will answer it
    function bit update(addr_t addr, pte_t mask);
      int fails;
      if (mem.has_read_error(addr) || mem.has_excl_error(addr)) return stop(FAULT_ACCESS, 0, 0);
      if (mem.has_write_error(addr)) return stop(FAULT_ACCESS, 0, 0);
      fails = mem.competing_fails(addr);
      if (fails > 0 && failures + fails >= retry_limit) begin
        out.rewalk = 1;
        return 0;
      end
      failures += fails;
      if (!types.exists(addr >> 3)) types[addr >> 3] = int'(PBMT_PMA);
      overlay[addr >> 3] = rd(addr) | mask;
      updates.push_back('{addr: addr, mask: mask});
      return 1;
    endfunction

    // Bits 60:54 stay reserved, and PBMT 3 is reserved in every PTE.
    function bit bad_pte(pte_t pte);
      return !pte[0] || (!pte[1] && pte[2]) || (pte[60:54] != 0) || pte_pbmt(pte) == 3;
    endfunction

    // N only names a 64 KiB page, at level 0
    function bit bad_leaf_n(pte_t pte, int level);
      if (!pte[63]) return 0;
      return level != 0 || (pte_ppn(pte) % 16) != 8;
    endfunction

    function bit bad_table(pte_t pte, int level);
      return level == 0 || pte[7] || pte[6] || pte[4] || pte[63] || pte_pbmt(pte) != 0;
    endfunction

    // host address of a leaf: page bits below the leaf size come from the
    // address being translated
    function addr_t leaf_address(pte_t pte, int level, addr_t addr);
      addr_t mask;
      mask = (addr_t'(1) << size_log2(level, pte[63])) - 1;
      return ((pte_ppn(pte) << 12) & ~mask) | (addr & mask);
    endfunction

    function bit misaligned(pte_t pte, int level);
      return level > 0 && ((pte_ppn(pte) & ((addr_t'(1) << (9 * level)) - 1)) != 0);
    endfunction

    // G-stage translation of one guest-physical address
    function bit g_walk(sst_ctx_t ctx, addr_t gpa, bit implicit);
      int    top;
      int    width;
      addr_t table_addr;
      addr_t fault_gpa;
      top       = levels_of(ctx.g_mode) - 1;
      width     = (top == 3) ? 50 : 41;
      fault_gpa = implicit ? gpa : (gpa & ~addr_t'('hfff));
      if ((gpa >> width) != 0) return stop(FAULT_GUEST_PAGE, fault_gpa, implicit);
      table_addr = (addr_t'(ctx.g_root) & ~addr_t'(3)) << 12;
      for (int level = top; level >= 0; level--) begin
        addr_t index;
        addr_t pte_addr;
        pte_t  pte;
        index    = (gpa >> (12 + 9 * level)) & ((level == top) ? 'h7ff : 'h1ff);
        pte_addr = table_addr + index * 8;
        types[pte_addr >> 3] = int'(PBMT_PMA);
        if (mem.has_read_error(pte_addr)) return stop(FAULT_ACCESS, 0, 0);
        pte = rd(pte_addr);
        if (bad_pte(pte)) return stop(FAULT_GUEST_PAGE, fault_gpa, implicit);
        if (pte[1] || pte[3]) begin
          if (misaligned(pte, level) || bad_leaf_n(pte, level) || !pte[4]) begin
            return stop(FAULT_GUEST_PAGE, fault_gpa, implicit);
          end
          g_leaf       = pte;
          g_leaf_level = level;
          g_leaf_addr  = pte_addr;
          g_hpa        = leaf_address(pte, level, gpa);
          return 1;
        end
        if (bad_table(pte, level)) return stop(FAULT_GUEST_PAGE, fault_gpa, implicit);
        table_addr = pte_ppn(pte) << 12;
      end
      return 0;
    endfunction

    function sst_perm_t perm_of(pte_t pte);
      sst_perm_t perm;
      perm.r = pte[1];
      perm.w = pte[2];
      perm.x = pte[3];
      perm.u = pte[4];
      perm.g = pte[5];
      perm.a = pte[6];
      perm.d = pte[7];
      return perm;
    endfunction

    // A typed leaf whose stage has its PBMTE clear fails that stage.
    function bit permitted(sst_attr_t attr, bit s1_active, bit g_active, sst_perm_t s1, sst_perm_t g,
                           int s1_type = 0, int g_type = 0, bit g_pbmte = 0);
      bit ok;
      if (s1_active) begin
        if (s1_type != 0 && !attr.s1_pbmte) return 0;
        if (s1.u) ok = (attr.priv == PRIV_U) || (attr.s1_sum && attr.access != ACCESS_FETCH);
        else      ok = (attr.priv == PRIV_S);
        case (attr.access)
          ACCESS_LOAD:  ok &= s1.r || (attr.s1_mxr && s1.x);
          ACCESS_STORE: ok &= s1.w;
          default:      ok &= s1.x;
        endcase
        if (!ok) return 0;
      end
      if (g_active) begin
        if (g_type != 0 && !g_pbmte) return 0;
        case (attr.access)
          ACCESS_LOAD:  ok = g.r || (attr.g_mxr && g.x);
          ACCESS_STORE: ok = g.w;
          default:      ok = g.x;
        endcase
        if (!ok || !g.u) return 0;
      end
      return 1;
    endfunction

    function model_out_t walk(sst_walk_req_t req, bit hw_ad, int retry_limit);
      sst_ctx_t  ctx;
      bit        s1_active;
      bit        g_active;
      bit        store;
      addr_t     vpn;
      addr_t     s1_page;
      addr_t     gpa_page;
      addr_t     s1_leaf_addr;
      addr_t     s1_leaf_gpa;
      addr_t     ptg_addr;
      pte_t      s1_leaf;
      int        s1_level;
      bit        global_bit;
      addr_t     g_final_addr;
      int        g_final_level;
      pte_t      g_final;
      bit        g_pbmte;
      bit        table_typed;
      int        ptg_type;
      int        combined_log2;

      this.hw_ad       = hw_ad;
      this.retry_limit = retry_limit;
      overlay.delete();
      updates.delete();
      types.delete();
      failures  = 0;
      out       = '{rewalk: 0, fault: FAULT_NONE, fault_gpa: 0, fault_implicit: 0, ad_write_checked: 0, leaf: '0};
      ctx       = req.ctx;
      s1_active = ctx.s1_mode != MODE_BARE;
      g_active  = ctx.virt && ctx.g_mode != MODE_BARE;
      store     = req.attr.access == ACCESS_STORE;
      vpn       = addr_t'(req.vpn);
      s1_leaf   = '0;
      s1_level  = 0;
      ptg_addr  = 0;
      global_bit = 0;
      g_final    = '0;
      g_final_level = 0;
      g_pbmte     = req.attr.g_pbmte && g_active;
      table_typed = 0;
      ptg_type    = 0;

      // first stage
      if (s1_active) begin
        addr_t table_addr;
        table_addr = addr_t'(ctx.s1_root) << 12;
        for (int level = levels_of(ctx.s1_mode) - 1; level >= 0; level--) begin
          addr_t pte_gpa;
          addr_t pte_addr;
          pte_t  pte;
          pte_gpa = table_addr + ((vpn >> (9 * level)) & 'h1ff) * 8;
          pte_addr = pte_gpa;
          if (g_active) begin
            if (!g_walk(ctx, pte_gpa, 1)) return out;
            ptg_type = pte_pbmt(g_leaf);
            if (ptg_type != 0 && !g_pbmte) begin
              void'(stop(FAULT_GUEST_PAGE, pte_gpa, 1));
              return out;
            end
            table_typed |= ptg_type != 0;
            if (!g_leaf[1]) begin
              void'(stop(FAULT_GUEST_PAGE, pte_gpa, 1));
              return out;
            end
            if (!g_leaf[6]) begin
              if (!hw_ad) begin
                void'(stop(FAULT_GUEST_PAGE, pte_gpa, 1));
                return out;
              end
              if (!update(g_leaf_addr, A)) return out;
            end
            ptg_addr = g_leaf_addr;
            pte_addr = g_hpa;
          end
          types[pte_addr >> 3] = g_active ? ptg_type : int'(PBMT_PMA);
          if (mem.has_read_error(pte_addr)) begin
            void'(stop(FAULT_ACCESS, 0, 0));
            return out;
          end
          pte = rd(pte_addr);
          if (bad_pte(pte)) begin
            void'(stop(FAULT_PAGE, 0, 0));
            return out;
          end
          if (pte[1] || pte[3]) begin
            if (misaligned(pte, level) || bad_leaf_n(pte, level)) begin
              void'(stop(FAULT_PAGE, 0, 0));
              return out;
            end
            s1_leaf      = pte;
            s1_level     = level;
            s1_leaf_addr = pte_addr;
            s1_leaf_gpa  = pte_gpa;
            break;
          end
          if (bad_table(pte, level)) begin
            void'(stop(FAULT_PAGE, 0, 0));
            return out;
          end
          global_bit |= pte[5];
          table_addr = pte_ppn(pte) << 12;
        end
        s1_page  = leaf_address(s1_leaf, s1_level, vpn << 12) >> 12;
        gpa_page = s1_page;
      end else begin
        gpa_page = vpn;
      end

      // The VS leaf's A/D write is an implicit G-stage write that comes before
      // the final address is translated.
      if (s1_active && g_active && hw_ad
          && permitted(req.attr, 1, 0, perm_of(s1_leaf), '0, pte_pbmt(s1_leaf))
          && (!s1_leaf[6] || (store && !s1_leaf[7])) && !rd(ptg_addr)[2]) begin
        void'(stop(FAULT_GUEST_PAGE, s1_leaf_gpa, 1));
        out.ad_write_checked = 1;
        s1_leaf_fields(s1_leaf, s1_level, global_bit, table_typed);
        return out;
      end

      // G stage of the final address. Its guest-page fault carries the VS-stage
      // leaf, because each request's first-stage check comes before it.
      if (g_active) begin
        if (!g_walk(ctx, gpa_page << 12, 0)) begin
          if (s1_active && out.fault == FAULT_GUEST_PAGE) begin
            out.ad_write_checked = rd(ptg_addr)[2];
            s1_leaf_fields(s1_leaf, s1_level, global_bit, table_typed);
          end
          return out;
        end
        g_final       = g_leaf;
        g_final_level = g_leaf_level;
        g_final_addr  = g_leaf_addr;
      end

      // own access, then A and D
      begin
        sst_perm_t s1_perm;
        sst_perm_t g_perm;
        bit        need_s1;
        bit        need_g;
        s1_perm = perm_of(s1_leaf);
        g_perm  = perm_of(g_final);
        if (permitted(req.attr, s1_active, g_active, s1_perm, g_perm, pte_pbmt(s1_leaf), pte_pbmt(g_final),
                      g_pbmte) && hw_ad) begin
          need_s1 = s1_active && (!s1_leaf[6] || (store && !s1_leaf[7]));
          need_g  = g_active && (!g_final[6] || (store && !g_final[7]));
          if (need_s1) begin
            if (g_active) begin
              pte_t ptg;
              ptg = rd(ptg_addr);
              if (!(ptg[6] && ptg[7]) && !update(ptg_addr, A | D)) return out;
            end
            // the exclusive pair on the VS leaf goes to memory of its table page's type
            if (!update(s1_leaf_addr, store ? (A | D) : A)) return out;
          end
          if (g_active) begin
            g_final = rd(g_final_addr);
            need_g  = !g_final[6] || (store && !g_final[7]);
          end
          if (need_g && !update(g_final_addr, store ? (A | D) : A)) return out;
          if (s1_active) s1_leaf = rd(s1_leaf_addr);
          if (g_active)  g_final = rd(g_final_addr);
        end
      end

      // leaf as returned, with the G-stage verdict on a VS-stage A/D write
      out.ad_write_checked = s1_active && g_active && rd(ptg_addr)[2];
      if (s1_active) begin
        s1_leaf_fields(s1_leaf, s1_level, global_bit, table_typed);
        out.leaf.gppn      = PPN_W'(s1_page);
      end else begin
        // a G-stage-only leaf is placed by its G-stage size
        out.leaf.s1_perm   = '{r: 1, w: 1, x: 1, u: 1, g: 0, a: 1, d: 1};
        out.leaf.s1_level  = sst_level_e'(g_final_level);
        out.leaf.s1_napot  = g_active && g_final[63];
        out.leaf.gppn      = PPN_W'(vpn);
      end
      if (g_active) begin
        out.leaf.g_perm  = perm_of(g_final);
        out.leaf.g_level = sst_level_e'(g_final_level);
        out.leaf.g_napot = g_final[63];
        out.leaf.g_pbmt  = sst_pbmt_e'(pte_pbmt(g_final));
        out.leaf.ppn     = PPN_W'(leaf_address(g_final, g_final_level, gpa_page << 12) >> 12);
      end else begin
        out.leaf.g_perm  = '1;
        out.leaf.g_level = LEVEL_512G;
        out.leaf.ppn     = PPN_W'(s1_page);
      end

      // combined size, the smaller of the two
      combined_log2 = size_log2(out.leaf.s1_level, out.leaf.s1_napot);
      if (g_active && size_log2(out.leaf.g_level, out.leaf.g_napot) < combined_log2) begin
        combined_log2 = size_log2(out.leaf.g_level, out.leaf.g_napot);
      end
      out.leaf.napot = combined_log2 == 16;
      out.leaf.level = sst_level_e'((combined_log2 == 16) ? 0 : (combined_log2 - 12) / 9);
      return out;
    endfunction

    // first-stage part of a returned leaf
    function void s1_leaf_fields(pte_t s1_leaf, int s1_level, bit global_bit, bit table_typed);
      out.leaf.s1_perm    = perm_of(s1_leaf);
      out.leaf.s1_perm.g  = s1_leaf[5] | global_bit;
      out.leaf.s1_level   = sst_level_e'(s1_level);
      out.leaf.s1_napot   = s1_leaf[63];
      out.leaf.s1_pbmt    = sst_pbmt_e'(pte_pbmt(s1_leaf));
      out.leaf.table_pbmt = table_typed;
    endfunction
  endclass

endpackage
