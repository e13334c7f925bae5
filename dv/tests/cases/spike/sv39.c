/* =============================================================================
 * sv39.c : Sv39 single-stage walks
 * ============================================================================= */

#include "walk.h"

static const u64 flag_sets[] = {
  PTE_U | PTE_R | PTE_W | PTE_X | PTE_AD,
  PTE_R | PTE_W | PTE_X | PTE_AD,
  PTE_U | PTE_R | PTE_AD,
  PTE_U | PTE_X | PTE_A,
  PTE_R | PTE_X | PTE_A,
  PTE_U | PTE_R | PTE_W,
  PTE_R | PTE_W | PTE_A,
};

#define FLAG_SETS (sizeof flag_sets / sizeof flag_sets[0])

int main(void)
{
  struct space space;
  struct mode  user = { PRIV_U, 0, 0, 0, 0 };
  struct mode  super = { PRIV_S, 0, 0, 0, 0 };
  u64          va;
  u64          pa;

  space_init(&space, MODE_SV39, 0, 0x11);

  /* 4 KiB pages, one per flag set */
  for (unsigned f = 0; f < FLAG_SETS; f++) {
    va = 0x10000000UL + (f << 12);
    pa = data_alloc();
    map(&space, va, pa, L4K, flag_sets[f]);
    write_slot(pa + 0x100);
  }

  /* 2 MiB and 1 GiB superpages */
  map(&space, 0x40000000UL, 0x82000000UL, L2M, PTE_U | PTE_R | PTE_W | PTE_X);
  write_slot(0x82000000UL + 0x123100);
  map(&space, 0x40200000UL, 0x82200000UL, L2M, PTE_R | PTE_X | PTE_A);
  write_slot(0x82200000UL + 0x1f0100);
  map(&space, 0x80000000UL, 0xc0000000UL, L1G, PTE_U | PTE_R | PTE_W | PTE_X | PTE_A);
  write_slot(0xc0000000UL + 0x2345100);

  /* Faulting encodings */
  map_pte(&space, 0x20000000UL, L4K, leaf(data_alloc(), PTE_R | PTE_W | PTE_AD));
  map_pte(&space, 0x20001000UL, L4K, leaf(data_alloc(), PTE_V | PTE_W | PTE_AD));
  map_pte(&space, 0x20002000UL, L4K, leaf(data_alloc(), PTE_V | PTE_R | PTE_W | PTE_AD | PTE_RSV));
  map_pte(&space, 0x20003000UL, L4K, leaf(data_alloc(), PTE_V | PTE_R | PTE_W | PTE_AD | PTE_N));
  map_pte(&space, 0x20400000UL, L2M, leaf(0x82401000UL, PTE_V | PTE_R | PTE_W | PTE_X | PTE_AD));
  map_pte(&space, 0xc0000000UL, L1G, leaf(0xc0200000UL, PTE_V | PTE_R | PTE_W | PTE_X | PTE_AD));
  map_pte(&space, 0x20600000UL, L4K, leaf(0, PTE_V | PTE_A));

  host_context(&space);

  for (unsigned f = 0; f < FLAG_SETS; f++) sweep(0x10000100UL + (f << 12), 0);
  sweep(0x40123100UL, 0);
  sweep(0x403f0100UL, 0);
  sweep(0x82345100UL, 0);

  for (va = 0x20000100UL; va < 0x20004000UL; va += 0x1000) {
    touch(LOAD, &super, va);
    touch(STORE, &user, va);
  }
  touch(LOAD, &super, 0x20400100UL);
  touch(FETCH, &super, 0x20400100UL);
  touch(STORE, &super, 0xc0000100UL);
  touch(LOAD, &user, 0x20600100UL);

  /* Non-canonical addresses */
  touch(LOAD, &super, 0x0000004000000100UL);
  touch(FETCH, &user, 0xffffff0000000100UL);

  /* A and D written by the walks above */
  for (unsigned f = 0; f < FLAG_SETS; f++) observe_pte(&space, 0x10000000UL + (f << 12), L4K);
  observe_pte(&space, 0x40000000UL, L2M);
  observe_pte(&space, 0x40200000UL, L2M);
  observe_pte(&space, 0x80000000UL, L1G);
  return 0;
}
