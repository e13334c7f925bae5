/* =============================================================================
 * order.c : VS-stage A update against a G-stage denial of the access
 * ============================================================================= */

#include "walk.h"

static u64 same(u64 pa)
{
  return pa;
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
  u64          table;
  u64          entry;
  u64          pa;

  space_init(&g, MODE_SV39, 1, 0x0b6);
  space_init(&vs, MODE_SV39, 0, 0x55);
  map(&g, 0x80400000UL, 0x80400000UL, L2M, PTE_U | PTE_R | PTE_W | PTE_AD);
  map(&g, 0x80600000UL, 0x80600000UL, L2M, PTE_U | PTE_R | PTE_W | PTE_AD);

  /* Data pages: one the G stage denies to guests, one it permits */
  pa = data_alloc();
  map(&g, 0x40000000UL, pa, L4K, PTE_R | PTE_W | PTE_AD);
  pa = data_alloc();
  map(&g, 0x40001000UL, pa, L4K, PTE_U | PTE_R | PTE_W | PTE_AD);

  /* Leaf table read-only in the G stage, so an A update is an implicit write it denies */
  entry = pte_addr(&vs, 0x140000000UL, L1G, same);
  *(u64 *)entry = leaf(0x123458000UL, PTE_V);
  table = page_alloc(1);
  map(&g, 0x123458000UL, table, L4K, PTE_U | PTE_R | PTE_W | PTE_AD);
  *(u64 *)(table + 8 * index_at(0x140000000UL, 1)) = leaf(0x123459000UL, PTE_V);
  table = page_alloc(1);
  map(&g, 0x123459000UL, table, L4K, PTE_U | PTE_R | PTE_A);
  *(u64 *)(table + 8 * index_at(0x140001000UL, 0)) = leaf(0x40000000UL, PTE_V | PTE_U | PTE_R | PTE_W);
  *(u64 *)(table + 8 * index_at(0x140002000UL, 0)) = leaf(0x40000000UL, PTE_V | PTE_U | PTE_R | PTE_W | PTE_AD);
  *(u64 *)(table + 8 * index_at(0x140003000UL, 0)) = leaf(0x40001000UL, PTE_V | PTE_U | PTE_R | PTE_W);

  /* Leaf table writable in the G stage, access denied */
  entry = pte_addr(&vs, 0x10000000UL, L4K, same);
  *(u64 *)entry = leaf(0x40000000UL, PTE_V | PTE_U | PTE_R | PTE_W);

  guest_context(&vs, &g, 0);

  touch(LOAD, &vs_user, 0x140001100UL);
  touch(STORE, &vs_user, 0x140001108UL);
  touch(LOAD, &vs_user, 0x140002100UL);
  touch(LOAD, &vs_user, 0x140003100UL);
  touch(LOAD, &vs_user, 0x10000100UL);
  touch(STORE, &vs_user, 0x10000108UL);

  observe(table + 8 * index_at(0x140001000UL, 0));
  observe_kept(pte_addr(&vs, 0x10000000UL, L4K, 0));
  return 0;
}
