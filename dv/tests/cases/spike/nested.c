/* =============================================================================
 * nested.c : VS-stage over G-stage walks, built as Sv39 or Sv48
 * ============================================================================= */

#include "walk.h"

#ifndef WIDE
#define WIDE 0
#endif

#if WIDE
#define STAGE_MODE MODE_SV48
#define VMID       0x123
#define ASID       0x44
#else
#define STAGE_MODE MODE_SV39
#define VMID       0x0a5
#define ASID       0x33
#endif

/* Guest page-table pages sit at the same guest-physical address */
static u64 same(u64 pa)
{
  return pa;
}

/* Table page at guest-physical gpa, mapped in the G stage with flags */
static u64 guest_table(struct space *g, u64 gpa, u64 flags)
{
  u64 page = page_alloc(1);
  map(g, gpa, page, L4K, flags);
  return page;
}

static u64 index_at(u64 va, int level)
{
  return (va >> (12 + 9 * level)) & 0x1ff;
}

int main(void)
{
  struct space vs;
  struct space g;
  struct mode  vs_user = { PRIV_U, 1, 0, 0, 0 };
  struct mode  vs_super = { PRIV_S, 1, 0, 0, 0 };
  struct mode  vs_mxr = { PRIV_S, 1, 0, 1, 0 };
  u64          pa;
  u64          table;
  u64          entry;

  space_init(&g, STAGE_MODE, 1, VMID);
  space_init(&vs, STAGE_MODE, 0, ASID);

  /* Table pool seen by the guest at its own address, A and D left to hardware */
  map(&g, 0x80400000UL, 0x80400000UL, L2M, PTE_U | PTE_R | PTE_W | (SVADE ? PTE_AD : 0));
  map(&g, 0x80600000UL, 0x80600000UL, L2M, PTE_U | PTE_R | PTE_W | (SVADE ? PTE_AD : 0));

  /* 4 KiB in both stages, one G-stage permission set each */
  static const u64 g_flags[] = {
    PTE_U | PTE_R | PTE_W | PTE_X | PTE_AD,
    PTE_U | PTE_R | PTE_A,
    PTE_U | PTE_X | PTE_A,
    PTE_R | PTE_W | PTE_X | PTE_AD,
    PTE_U | PTE_R | PTE_W | PTE_X,
  };
  for (unsigned f = 0; f < sizeof g_flags / sizeof g_flags[0]; f++) {
    pa = data_alloc();
    map(&g, 0x40000000UL + (f << 12), pa, L4K, g_flags[f]);
    write_slot(pa + 0x100);
    pte_addr(&vs, 0x10000000UL + (f << 12), L4K, same);
    map(&vs, 0x10000000UL + (f << 12), 0x40000000UL + (f << 12), L4K, PTE_U | PTE_R | PTE_W | PTE_X | PTE_A);
  }
  pte_addr(&vs, 0x10006000UL, L4K, same);
  map(&vs, 0x10006000UL, 0x40006000UL, L4K, PTE_R | PTE_W | PTE_X | PTE_AD);

  /* VS 2 MiB over G 4 KiB, VS 4 KiB over G 2 MiB, 1 GiB in both */
  pa = data_alloc();
  map(&g, 0x40245000UL, pa, L4K, PTE_U | PTE_R | PTE_W | PTE_X | PTE_AD);
  write_slot(pa + 0x100);
  pte_addr(&vs, 0x40000000UL, L2M, same);
  map(&vs, 0x40000000UL, 0x40200000UL, L2M, PTE_U | PTE_R | PTE_W | PTE_X | PTE_AD);
  map(&g, 0x40600000UL, 0x82a00000UL, L2M, PTE_U | PTE_R | PTE_W | PTE_X | PTE_AD);
  write_slot(0x82a05100UL);
  pte_addr(&vs, 0x10007000UL, L4K, same);
  map(&vs, 0x10007000UL, 0x40605000UL, L4K, PTE_R | PTE_W | PTE_X | PTE_AD);
  map(&g, 0xc0000000UL, 0xc0000000UL, L1G, PTE_U | PTE_R | PTE_W | PTE_X | PTE_A);
  write_slot(0xc1234100UL);
  pte_addr(&vs, 0x80000000UL, L1G, same);
  map(&vs, 0x80000000UL, 0xc0000000UL, L1G, PTE_U | PTE_R | PTE_W | PTE_X | PTE_A);

#if WIDE
  /* 512 GiB in both stages */
  map(&g, 0x8000000000UL, 0, L512G, PTE_U | PTE_R | PTE_W | PTE_X | PTE_AD);
  write_slot(0x90003100UL);
  pte_addr(&vs, 0x10008000UL, L4K, same);
  map(&vs, 0x10008000UL, 0x8090003000UL, L4K, PTE_U | PTE_R | PTE_W | PTE_AD);
  map(&vs, 0x0000018000000000UL, 0, L512G, PTE_U | PTE_R | PTE_W | PTE_X | PTE_AD);
#endif

  /* Faults of the access: misaligned leaves in either stage, GPA out of range */
  pte_addr(&vs, 0x40400000UL, L2M, same);
  map(&vs, 0x40400000UL, 0x40201000UL, L2M, PTE_U | PTE_R | PTE_W | PTE_AD);
  map_pte(&g, 0x40800000UL, L2M, leaf(0x82a01000UL, PTE_V | PTE_U | PTE_R | PTE_W | PTE_AD));
  pte_addr(&vs, 0x10009000UL, L4K, same);
  map(&vs, 0x10009000UL, 0x40803000UL, L4K, PTE_U | PTE_R | PTE_W | PTE_AD);
  pte_addr(&vs, 0x1000a000UL, L4K, same);
  map(&vs, 0x1000a000UL, WIDE ? 0x4000000000000UL : 0x20000000000UL, L4K, PTE_U | PTE_R | PTE_W | PTE_AD);

  /* Implicit accesses: a VS table page unmapped, one without G-stage read, one without write */
  entry = pte_addr(&vs, 0xc0000000UL, L1G, same);
  *(u64 *)entry = leaf(0x123456000UL, PTE_V);
  entry = pte_addr(&vs, 0x100000000UL, L1G, same);
  *(u64 *)entry = leaf(0x123457000UL, PTE_V);
  guest_table(&g, 0x123457000UL, PTE_U | PTE_X | PTE_AD);
  entry = pte_addr(&vs, 0x140000000UL, L1G, same);
  *(u64 *)entry = leaf(0x123458000UL, PTE_V);
  table = guest_table(&g, 0x123458000UL, PTE_U | PTE_R | PTE_W | PTE_AD);
  *(u64 *)(table + 8 * index_at(0x140000000UL, 1)) = leaf(0x123459000UL, PTE_V);
  table = guest_table(&g, 0x123459000UL, PTE_U | PTE_R | PTE_A);
  *(u64 *)(table + 8 * index_at(0x140001000UL, 0)) = leaf(0x40000000UL, PTE_V | PTE_U | PTE_R | PTE_W);
  *(u64 *)(table + 8 * index_at(0x140002000UL, 0)) = leaf(0x40000000UL, PTE_V | PTE_U | PTE_R | PTE_W | PTE_AD);

  guest_context(&vs, &g, 0);

  for (unsigned f = 0; f < 5; f++) sweep(0x10000100UL + (f << 12), 1);
  sweep(0x10006100UL, 1);
  sweep(0x40045100UL, 1);
  sweep(0x10007100UL, 1);
  sweep(0x81234100UL, 1);
#if WIDE
  sweep(0x10008100UL, 1);
  sweep(0x0000018040000100UL, 1);
#endif

  touch(LOAD, &vs_user, 0x40400100UL);
  touch(STORE, &vs_user, 0x10009100UL);
  touch(LOAD, &vs_user, 0x1000a100UL);
  touch(LOAD, &vs_super, 0xc0001100UL);
  touch(FETCH, &vs_super, 0xc0001100UL);
  touch(LOAD, &vs_super, 0x100003100UL);
  touch(LOAD, &vs_mxr, 0x100003100UL);
  touch(LOAD, &vs_user, 0x140001180UL);
  touch(STORE, &vs_user, 0x140001180UL);
  touch(LOAD, &vs_user, 0x140002180UL);
  touch(STORE, &vs_user, 0x140002180UL);

  /* G stage alone, with vsatp Bare */
  guest_context(0, &g, 0);
  sweep(0x40000100UL, 1);
  sweep(0x40001100UL, 1);
  touch(LOAD, &vs_super, 0x40003100UL);
  touch(LOAD, &vs_user, 0x40800100UL);
  touch(LOAD, &vs_user, 0x40005100UL);
  touch(STORE, &vs_super, WIDE ? 0x4000000000100UL : 0x20000000100UL);
  touch(FETCH, &vs_user, WIDE ? 0x4000000000100UL : 0x20000000100UL);

  /* A and D in both stages */
  for (unsigned f = 0; f < 5; f++) {
    observe(pte_addr(&g, 0x40000000UL + (f << 12), L4K, 0));
    if (f >= 1 && f <= 3)
      observe_kept(pte_addr(&vs, 0x10000000UL + (f << 12), L4K, 0));
    else
      observe(pte_addr(&vs, 0x10000000UL + (f << 12), L4K, 0));
  }
  observe(pte_addr(&g, 0x80400000UL, L2M, 0));
  observe(pte_addr(&g, 0xc0000000UL, L1G, 0));
  observe(pte_addr(&vs, 0x80000000UL, L1G, 0));
  observe(table + 8 * index_at(0x140001000UL, 0));
  observe(table + 8 * index_at(0x140002000UL, 0));
  return 0;
}
