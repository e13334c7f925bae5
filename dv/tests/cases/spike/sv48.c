/* =============================================================================
 * sv48.c : Sv48 single-stage walks
 * ============================================================================= */

#include "walk.h"

int main(void)
{
  struct space space;
  struct mode  user = { PRIV_U, 0, 0, 0, 0 };
  struct mode  super = { PRIV_S, 0, 0, 0, 0 };
  u64          pa;

  space_init(&space, MODE_SV48, 0, 0x22);

  /* 4 KiB pages above the Sv39 range */
  pa = data_alloc();
  map(&space, 0x0000500000001000UL, pa, L4K, PTE_U | PTE_R | PTE_W | PTE_X | PTE_AD);
  write_slot(pa + 0x100);
  pa = data_alloc();
  map(&space, 0x0000500000002000UL, pa, L4K, PTE_R | PTE_W | PTE_X);
  write_slot(pa + 0x100);
  pa = data_alloc();
  map(&space, 0xffff800000003000UL, pa, L4K, PTE_R | PTE_W | PTE_G | PTE_AD);
  write_slot(pa + 0x100);

  /* 2 MiB, 1 GiB and 512 GiB superpages */
  map(&space, 0x0000600000200000UL, 0x82600000UL, L2M, PTE_U | PTE_R | PTE_X | PTE_A);
  write_slot(0x82600000UL + 0x45100);
  map(&space, 0x00007000c0000000UL, 0xc0000000UL, L1G, PTE_R | PTE_W | PTE_X);
  write_slot(0xc0000000UL + 0x3456100);
  map(&space, 0x0000008000000000UL, 0, L512G, PTE_U | PTE_R | PTE_W | PTE_X | PTE_AD);
  write_slot(0x90001100UL);
  map(&space, 0x0000010000000000UL, 0, L512G, PTE_R | PTE_W | PTE_X | PTE_A);
  write_slot(0x88002100UL);

  /* Misaligned superpages and bad encodings */
  map_pte(&space, 0x0000020000000000UL, L512G, leaf(0x80000000UL, PTE_V | PTE_R | PTE_W | PTE_X | PTE_AD));
  map_pte(&space, 0x0000030040000000UL, L1G, leaf(0x80200000UL, PTE_V | PTE_R | PTE_W | PTE_X | PTE_AD));
  map_pte(&space, 0x0000030000200000UL, L2M, leaf(0x82601000UL, PTE_V | PTE_U | PTE_R | PTE_AD));
  map_pte(&space, 0x0000030000400000UL, L2M, leaf(0x82800000UL, PTE_V | PTE_W | PTE_X | PTE_AD));
  map_pte(&space, 0x0000030000601000UL, L4K, leaf(data_alloc(), PTE_R | PTE_X | PTE_AD));
  map_pte(&space, 0x0000040000000000UL, L1G, leaf(0xc0000000UL, PTE_V | PTE_R | PTE_D));

  host_context(&space);

  sweep(0x0000500000001100UL, 0);
  sweep(0x0000500000002100UL, 0);
  sweep(0xffff800000003100UL, 0);
  sweep(0x0000600000245100UL, 0);
  sweep(0x00007000c3456100UL, 0);
  sweep(0x0000008090001100UL, 0);
  sweep(0x0000010088002100UL, 0);

  touch(LOAD, &super, 0x0000020000000100UL);
  touch(STORE, &super, 0x0000030040000100UL);
  touch(LOAD, &user, 0x0000030000200100UL);
  touch(FETCH, &super, 0x0000030000400100UL);
  touch(LOAD, &super, 0x0000030000601100UL);
  touch(LOAD, &super, 0x0000040000000100UL);
  touch(STORE, &super, 0x0000040000000108UL);

  /* Non-canonical for Sv48 */
  touch(LOAD, &super, 0x0000800000000100UL);
  touch(STORE, &user, 0xfff0000000000100UL);

  observe_pte(&space, 0x0000500000002000UL, L4K);
  observe_pte(&space, 0x0000600000200000UL, L2M);
  observe_pte(&space, 0x00007000c0000000UL, L1G);
  observe_pte(&space, 0x0000010000000000UL, L512G);
  observe_pte(&space, 0x0000040000000000UL, L1G);
  return 0;
}
