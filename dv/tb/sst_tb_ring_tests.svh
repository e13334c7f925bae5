// =============================================================================
// sst_tb_ring_tests.svh : shootdown fabric tests and OS model
// =============================================================================

// ---------------------------------------------------------------------------
// Fence helpers
// ---------------------------------------------------------------------------
localparam int unsigned ADDRESS_BOUND = 64;
localparam int unsigned CONTEXT_BOUND = 300;

function automatic sst_fence_t make_fence(sst_fence_kind_e kind, sst_pt_space space, sst_word_t addr = '0);
  sst_fence_t fence;
  fence      = '0;
  fence.kind = kind;
  fence.addr = addr;
  if (space != null) begin
    fence.asid = space.asid;
    if (space.kind != SPACE_HOST) begin
      fence.virt = 1'b1;
      fence.vmid = space.vm.vmid;
    end
  end
  return fence;
endfunction

function automatic int unsigned bound_of(sst_fence_kind_e kind);
  return kind == FENCE_VS_ASID ? CONTEXT_BOUND : ADDRESS_BOUND;
endfunction

// Wakes just after a falling edge, once the cycle count has moved
task automatic settle(int unsigned cycles = 1);
  repeat (cycles) @(negedge clk);
  #1;
endtask

task automatic wait_fences(int unsigned limit = 3000);
  int unsigned waited;
  waited = 0;
  while (!env.fences_idle() && waited < limit) begin
    tick();
    waited++;
  end
  if (!env.fences_idle()) env.error($sformatf("fences still in flight after %0d cycles", limit));
endtask

// Acknowledgment latency of every logged fence from a given index on
function automatic int worst_fence_latency(int unsigned first, output int count);
  int worst;
  worst = 0;
  count = 0;
  for (int i = first; i < env.fence_log.size(); i++) begin
    if (env.fence_log[i].ack_cycle < 0) continue;
    count++;
    if (env.fence_log[i].ack_cycle - env.fence_log[i].request_cycle > worst)
      worst = int'(env.fence_log[i].ack_cycle - env.fence_log[i].request_cycle);
  end
  return worst;
endfunction

function automatic void check_fence_bound(string label, int unsigned first, int unsigned limit);
  int worst;
  int count;
  worst = worst_fence_latency(first, count);
  $display("MEASURE make test: %s, worst acknowledgment %0d cycles from the request over %0d fences (limit %0d)",
           label, worst, count, limit);
  if (count == 0) env.error($sformatf("%s: no fence was acknowledged", label));
  if (worst > int'(limit)) env.error($sformatf("%s: acknowledgment after %0d cycles, limit %0d", label, worst, limit));
endfunction

// ---------------------------------------------------------------------------
// Stimulus helpers
// ---------------------------------------------------------------------------
function automatic sst_lookup_req_t load_of(sst_pt_space space, sst_word_t va);
  return make_req(va, make_attr(ACCESS_LOAD, PRIV_S), space.ctx());
endfunction

// Every data port loads the page, and the instruction ports fetch it
function automatic void touch_all(sst_pt_space space, sst_word_t va, longint not_before = 0, bit fetch = 1'b0,
                                  int unsigned first_core = 0);
  for (int core = first_core; core < N_CORES; core++) begin
    env.push(core, PORT_DATA, load_of(space, va + sst_word_t'(8 * core)), not_before);
    if (fetch) env.push(core, PORT_INST, make_req(va + sst_word_t'(4 * core), make_attr(ACCESS_FETCH, PRIV_S),
                                                  space.ctx()), not_before);
  end
endfunction

function automatic sst_ppn_t leaf_table_page(sst_pt_space space, sst_word_t va, sst_level_e level);
  return sst_ppn_t'(builder.pte_addr(space, va, level, 1'b0) >> PAGE_SHIFT);
endfunction

// Remaps a first-stage leaf to a fresh page and queues the covering fence
function automatic void remap_and_fence(int unsigned core, sst_pt_space space, sst_pt_mapping mapping,
                                        sst_fence_kind_e kind = FENCE_VS_VA_ASID);
  env.os_begin();
  builder.remap(space, mapping.va, mapping.level, builder.random_ppn(mapping.level));
  void'(env.os_fence(core, make_fence(kind, space, mapping.va)));
endfunction

// ---------------------------------------------------------------------------
// OS and hypervisor model
// ---------------------------------------------------------------------------
// Edits a page of a traffic space under traffic and fences it the way a
// RISC-V OS must: the edit first, then a fence that covers it, and the old
// PTE is dead only after the acknowledgment.
int unsigned os_edits_by_kind[string];
int unsigned os_fences_by_kind[sst_fence_kind_e];

function automatic sst_fence_kind_e pick_kind(sst_fence_kind_e choices[$]);
  return choices[$urandom_range(choices.size() - 1)];
endfunction

function automatic void os_count(string what, sst_fence_t fence);
  if (!os_edits_by_kind.exists(what)) os_edits_by_kind[what] = 0;
  os_edits_by_kind[what]++;
  if (!os_fences_by_kind.exists(fence.kind)) os_fences_by_kind[fence.kind] = 0;
  os_fences_by_kind[fence.kind]++;
endfunction

// First-stage leaf edit: remap, unmap, permission change or A/D clear
function automatic bit os_edit_leaf(int unsigned core, sst_pt_space space);
  sst_pt_mapping   mapping;
  sst_fence_kind_e kind;
  sst_fence_t      fence;
  string           what;
  bit [7:0]        flags;
  if (space.mappings.size() == 0) return 1'b0;
  mapping = space.mappings[$urandom_range(space.mappings.size() - 1)];
  flags   = mapping.flags;

  env.os_begin();
  case ($urandom_range(3))
    0: begin
      what = "remap";
      if (space.kind == SPACE_HOST) builder.remap(space, mapping.va, mapping.level, builder.random_ppn(mapping.level));
      else builder.set_flags(space, mapping.va, mapping.level, flags ^ FLAG_X);
    end
    1: begin
      what = "unmap";
      builder.unmap(space, mapping.va, mapping.level);
    end
    2: begin
      what = "permission";
      builder.set_flags(space, mapping.va, mapping.level, random_flags(1'b0) | (flags & FLAG_G));
    end
    default: begin
      what = "ad_clear";
      builder.set_flags(space, mapping.va, mapping.level, flags & ~(FLAG_A | FLAG_D));
    end
  endcase

  // A fresh page keeps the space from running dry
  if ($urandom_range(1) == 0) void'(builder.map_random(space, $urandom_range(3) == 0 ? LEVEL_2M : LEVEL_4K,
                                                      random_flags(1'b1)));

  if (flags & FLAG_G) kind = pick_kind('{FENCE_VS_VA, FENCE_VS_VA, FENCE_VS_VA, FENCE_VS_ALL});
  else kind = pick_kind('{FENCE_VS_VA_ASID, FENCE_VS_VA_ASID, FENCE_VS_VA_ASID, FENCE_VS_VA, FENCE_VS_VA,
                          FENCE_VS_ASID, FENCE_VS_ALL});
  if (mapping.napot && kind inside {FENCE_VS_VA_ASID, FENCE_VS_VA}) begin
    fence_napot_region(core, space, mapping.va, kind);
    os_count({"napot_", what}, make_fence(kind, space, mapping.va));
    return 1'b1;
  end
  fence = make_fence(kind, space, mapping.va + offset_in(mapping));
  void'(env.os_fence(core, fence));
  os_count(what, fence);
  return 1'b1;
endfunction

// The OS model must have changed NAPOT regions the architecture's way
function automatic void os_napot_edits_seen();
  int unsigned edits;
  edits = 0;
  foreach (os_edits_by_kind[what]) if (what.substr(0, 5) == "napot_") edits += os_edits_by_kind[what];
  if (edits == 0) env.error($sformatf("%s: no NAPOT region was edited and fenced page by page", test_name));
endfunction

// A NAPOT region is fenced page by page, and its old PTEs stay valid answers
// until the last of the sixteen fences is acknowledged.
function automatic void fence_napot_region(int unsigned core, sst_pt_space space, sst_word_t va,
                                           sst_fence_kind_e kind);
  sst_word_t pages[$];
  builder.napot_pages(va, pages);
  for (int p = 0; p + 1 < pages.size(); p++) env.fence_queue[core].push_back(make_fence(kind, space, pages[p]));
  void'(env.os_fence(core, make_fence(kind, space, pages[$])));
endfunction

// A leaf table page is cut out, fenced without an address because non-leaf
// entries may be cached, and reused as data after the acknowledgment.
function automatic bit os_free_table(int unsigned core, sst_pt_space space);
  sst_pt_mapping   mapping;
  sst_ppn_t        page;
  sst_fence_t      fence;
  bit              global;
  sst_word_t       region;
  mapping = null;
  foreach (space.mappings[m]) if (space.mappings[m].level == LEVEL_4K && $urandom_range(3) == 0) mapping = space.mappings[m];
  if (mapping == null) return 1'b0;
  region = mapping.va & ~(sst_page_bytes(LEVEL_2M) - 1);
  global = 1'b0;
  foreach (space.mappings[m]) if (space.mappings[m].overlaps(region, LEVEL_2M) && (space.mappings[m].flags & FLAG_G))
    global = 1'b1;

  env.os_begin();
  page = builder.unlink_table(space, mapping.va, LEVEL_4K);
  if (page == '0) begin
    env.os_end();
    return 1'b0;
  end
  if (space.kind == SPACE_HOST) env.os_free(page);
  fence = make_fence(global ? FENCE_VS_ALL : pick_kind('{FENCE_VS_ASID, FENCE_VS_ALL}), space);
  void'(env.os_fence(core, fence));
  os_count("free_table", fence);
  return 1'b1;
endfunction

// G-stage edit of a guest data page: remap or permission change
function automatic bit os_edit_g_leaf(int unsigned core, sst_pt_vm vm);
  sst_pt_mapping candidates[$];
  sst_pt_mapping mapping;
  sst_fence_t    fence;
  string         what;
  foreach (vm.g_space.mappings[m]) if (!vm.g_space.mappings[m].table_page) candidates.push_back(vm.g_space.mappings[m]);
  if (candidates.size() == 0) return 1'b0;
  mapping = candidates[$urandom_range(candidates.size() - 1)];

  env.os_begin();
  if ($urandom_range(1) == 0) begin
    what = "g_remap";
    builder.remap(vm.g_space, mapping.va, mapping.level, builder.random_ppn(mapping.level));
  end else begin
    what = "g_permission";
    builder.set_flags(vm.g_space, mapping.va, mapping.level, $urandom_range(1) ? FLAGS_URW_AD : FLAGS_URWX_AD);
  end
  fence = make_fence(pick_kind('{FENCE_G_GPA, FENCE_G_GPA, FENCE_G_VMID, FENCE_G_ALL}), vm.g_space,
                     mapping.va + offset_in(mapping));
  if (mapping.napot && fence.kind == FENCE_G_GPA) begin
    fence_napot_region(core, vm.g_space, mapping.va, FENCE_G_GPA);
    os_count({"napot_", what}, fence);
    return 1'b1;
  end
  fence.all_vmids = ($urandom_range(4) == 0);
  void'(env.os_fence(core, fence));
  os_count(what, fence);
  return 1'b1;
endfunction

// The hypervisor moves a guest page-table page to another host page and
// frees the old one.
function automatic bit os_move_guest_table(int unsigned core, sst_pt_space space);
  sst_pt_mapping mapping;
  sst_ppn_t      gppn;
  sst_ppn_t      old_page;
  sst_fence_t    fence;
  if (space.kind != SPACE_GUEST || space.mode == MODE_BARE || space.vm.g_space.mode == MODE_BARE) return 1'b0;
  if (space.mappings.size() == 0) return 1'b0;
  mapping = space.mappings[$urandom_range(space.mappings.size() - 1)];
  gppn    = builder.table_of(space, mapping.va, mapping.level);
  if (gppn == '0) return 1'b0;

  env.os_begin();
  old_page = builder.move_guest_table(space.vm, gppn);
  if ($urandom_range(1) == 0) builder.set_flags(space, mapping.va, mapping.level, mapping.flags ^ FLAG_W ^ FLAG_R);
  env.os_free(old_page);
  fence = make_fence(pick_kind('{FENCE_G_GPA, FENCE_G_GPA, FENCE_G_VMID, FENCE_G_ALL}), space.vm.g_space,
                     sst_word_t'(gppn) << PAGE_SHIFT);
  void'(env.os_fence(core, fence));
  os_count("guest_table_move", fence);
  return 1'b1;
endfunction

function automatic bit os_edit(int unsigned core);
  sst_pt_space space;
  int unsigned choice;
  space  = traffic_spaces[$urandom_range(traffic_spaces.size() - 1)];
  choice = $urandom_range(9);
  if (space.kind == SPACE_GUEST && space.vm.g_space.mode != MODE_BARE) begin
    if (space.mode == MODE_BARE || choice < 3) return os_edit_g_leaf(core, space.vm);
    if (choice < 5) return os_move_guest_table(core, space);
  end
  if (choice == 9) return os_free_table(core, builder.leaf_space(space));
  return os_edit_leaf(core, builder.leaf_space(space));
endfunction

// Several cores edit and fence at once, with a random gap between bursts
task automatic os_run(int unsigned cycles, int unsigned gap_min = 60, int unsigned gap_max = 240);
  longint stop;
  stop = env.cycle + cycles;
  while (env.cycle < stop) begin
    int unsigned idle[$];
    tick($urandom_range(gap_max, gap_min));
    for (int core = 0; core < N_CORES; core++) if (env.fence_idle(core)) idle.push_back(core);
    idle.shuffle();
    for (int k = 0; k < $urandom_range(3, 1) && k < idle.size(); k++) void'(os_edit(idle[k]));
  end
endtask

function automatic void os_report();
  string line;
  line = "";
  foreach (os_edits_by_kind[what]) line = {line, $sformatf(" %s %0d", what, os_edits_by_kind[what])};
  $display("STATS %s: os edits%s", test_name, line);
  line = "";
  foreach (os_fences_by_kind[kind]) line = {line, $sformatf(" %s %0d", kind.name(), os_fences_by_kind[kind])};
  $display("STATS %s: fences%s, stale answers before the acknowledgment %0d, freed-page reads %0d", test_name,
           line, env.stale_before_ack, env.axi.freed_reads);
  report_fence_latency(0);
endfunction

// Worst acknowledgment latency of each fence type, checked against its bound
function automatic void report_fence_latency(int unsigned first);
  int    worst[sst_fence_kind_e];
  int    count[sst_fence_kind_e];
  string line;
  for (int i = first; i < env.fence_log.size(); i++) begin
    sst_fence_kind_e kind;
    int              latency;
    if (env.fence_log[i].ack_cycle < 0) continue;
    kind    = env.fence_log[i].fence.kind;
    latency = int'(env.fence_log[i].ack_cycle - env.fence_log[i].request_cycle);
    if (!worst.exists(kind)) begin
      worst[kind] = 0;
      count[kind] = 0;
    end
    count[kind]++;
    if (latency > worst[kind]) worst[kind] = latency;
  end
  line = "";
  foreach (worst[kind]) begin
    line = {line, $sformatf(" %s %0d/%0d", kind.name(), worst[kind], count[kind])};
    if (worst[kind] > int'(bound_of(kind)))
      env.error($sformatf("%s acknowledged after %0d cycles, limit %0d", kind.name(), worst[kind], bound_of(kind)));
  end
  $display("MEASURE make test: %s worst fence acknowledgment in cycles/fences:%s", test_name, line);
endfunction

// ---------------------------------------------------------------------------
// Random traffic with page-table edits
// ---------------------------------------------------------------------------
task automatic test_os_host();
  traffic_napot_pct = 20;
  traffic_pbmt_pct  = 15;
  build_host_spaces(6, 24);
  traffic_spaces        = host_spaces;
  env.axi.latency_min   = 1;
  env.axi.latency_max   = 16;
  env.axi.ready_percent = 80;
  fork
    feed_random(6000);
    os_run(5800);
  join
  drain();
  wait_fences();
  os_report();
  if (env.fence_acks < 20) env.error($sformatf("os_host: only %0d fences acknowledged", env.fence_acks));
  traffic_reached_features(1'b0);
  os_napot_edits_seen();
endtask

task automatic test_os_nested();
  traffic_napot_pct = 20;
  traffic_pbmt_pct  = 15;
  build_guest_spaces(3, 12);
  traffic_spaces        = guest_spaces;
  env.axi.latency_min   = 1;
  env.axi.latency_max   = 12;
  env.axi.ready_percent = 80;
  fork
    feed_random(6000);
    os_run(5800);
  join
  drain();
  wait_fences();
  os_report();
  if (env.fence_acks < 20) env.error($sformatf("os_nested: only %0d fences acknowledged", env.fence_acks));
  traffic_reached_features(1'b1);
  os_napot_edits_seen();
endtask

// The scoreboard must flag a stale answer. A core keeps hitting a page in
// its L1 after the page was remapped and before the fence is queued, which
// is legal, but the testbench here declares the old PTE dead at the write.
// The errors are counted apart and must appear, one per hit.
task automatic test_ring_checker_self_test();
  sst_pt_space space;
  longint      hits_before;
  space = builder.new_host_space(MODE_SV39, ASID_W'(16'h02f1));
  for (int round = 0; round < 4; round++) begin
    sst_pt_mapping mapping;
    mapping = builder.map_random(space, round % 2 ? LEVEL_2M : LEVEL_4K, FLAGS_RWX_AD);
    env.push(0, PORT_DATA, load_of(space, mapping.va));
    drain(2000);

    env.edits_dead_at_once = 1'b1;
    env.errors_expected    = 1'b1;
    env.os_begin();
    builder.remap(space, mapping.va, mapping.level, builder.random_ppn(mapping.level));
    void'(env.os_link(0));
    hits_before = env.hits;
    for (int k = 0; k < 8; k++) env.push(0, PORT_DATA, load_of(space, mapping.va + sst_word_t'(8 * k)));
    drain(2000);
    env.errors_expected = 1'b0;
    if (env.hits - hits_before != 8)
      env.error($sformatf("ring_checker_self_test: %0d of 8 loads hit the warm L1", env.hits - hits_before));

    env.edits_dead_at_once = 1'b0;
    env.fence_queue[0].push_back(make_fence(FENCE_VS_VA_ASID, space, mapping.va));
    wait_fences();
    touch_all(space, mapping.va, 0, 1'b0);
    drain(2000);
  end
  $display("MEASURE make test: ring_checker_self_test, %0d of 32 stale hits flagged with the PTE declared dead",
           env.expected_errors);
  if (env.expected_errors != 32)
    env.error($sformatf("ring_checker_self_test: the scoreboard flagged %0d of 32 stale hits", env.expected_errors));
endtask

// ---------------------------------------------------------------------------
// Counterexamples of the message and pipeline models
// ---------------------------------------------------------------------------
// The fence passes the L1 nodes of the probing cores at different cycles, so
// sweeping the probe time over the window puts a miss behind the fence at
// its L1 node while the slice still holds the stale entry. The edit comes
// eight cycles before the fence, and probes sent in between may legally get
// the stale answer.
task automatic test_ring_miss_sent_behind_fence();
  sst_pt_space space;
  space = builder.new_host_space(MODE_SV39, ASID_W'(16'h0301));
  env.axi.latency_min = 2;
  env.axi.latency_max = 4;
  for (int offset = 0; offset <= 36; offset++) begin
    sst_pt_mapping mapping;
    longint        start;
    mapping = builder.map_random(space, LEVEL_4K, FLAGS_RWX_AD);
    env.push(0, PORT_DATA, load_of(space, mapping.va));
    drain(2000);

    settle();
    start = env.cycle;
    env.os_begin();
    builder.remap(space, mapping.va, LEVEL_4K, builder.random_ppn(LEVEL_4K));
    void'(env.os_link(0));
    touch_all(space, mapping.va, start + offset, 1'b0, 1);
    settle(8);
    env.fence_queue[0].push_back(make_fence(FENCE_VS_VA_ASID, space, mapping.va));
    drain(2000);
    wait_fences();
    touch_all(space, mapping.va, 0, 1'b0);
    drain(2000);
  end
endtask

// A walk that hit the guest page-table cache reads its leaf slowly. The fence
// is acknowledged and retired before the stale leaf comes back.
task automatic test_ring_walk_result_after_retire();
  sst_pt_vm    vm;
  sst_pt_space space;
  int          late;
  vm    = builder.new_vm(MODE_SV39, VMID_W'(14'h0311));
  space = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h0312));
  env.axi.latency_min = 2;
  env.axi.latency_max = 3;
  late = 0;
  for (int offset = 0; offset <= 24; offset += 2) begin
    sst_pt_mapping mapping;
    sst_pt_mapping sibling;
    sst_pa_t       leaf_pte;
    sst_ppn_t      slow;
    longint        start;
    mapping = builder.map_guest(space, builder.random_va(space, LEVEL_2M), LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K,
                                FLAGS_URWX_AD, 1);
    sibling = builder.map_guest(space, mapping.va ^ 64'h1000, LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K, FLAGS_URWX_AD, 1);

    // warm the walk caches through the sibling
    env.push(1, PORT_DATA, load_of(space, sibling.va));
    drain(2000);

    leaf_pte = builder.pte_addr(space, mapping.va, LEVEL_4K, 1'b0);
    slow     = sst_ppn_t'(leaf_pte >> PAGE_SHIFT);
    env.axi.slow_pages[slow] = 150;
    settle();
    start = env.cycle;
    env.push(0, PORT_DATA, load_of(space, mapping.va), start);
    settle(offset + 1);
    env.os_begin();
    builder.remap(space, mapping.va, LEVEL_4K, sibling.ppn);
    void'(env.os_fence(2 % N_CORES, make_fence(FENCE_VS_VA_ASID, space, mapping.va)));
    wait_fences();
    drain(3000);
    if (env.axi.read_return_cycle.exists(leaf_pte) && env.axi.read_return_cycle[leaf_pte] > env.fence_log[$].ack_cycle)
      late++;
    env.axi.slow_pages.delete(slow);
    env.axi.read_return_cycle.delete();
    touch_all(space, mapping.va, 0, 1'b0);
    drain(2000);
  end
  $display("MEASURE make test: ring_walk_result_after_retire, %0d rounds with the leaf read returning after the acknowledgment",
           late);
  if (late == 0) env.error("ring_walk_result_after_retire: no leaf read returned after the acknowledgment");
endtask

// Waits for the exclusive read of a PTE to be accepted, and returns 0 if it
// never comes
task automatic wait_exclusive_read(sst_pa_t addr, output bit seen, input int unsigned limit = 2000);
  int unsigned waited;
  waited = 0;
  while (!env.axi.exclusive_accept.exists(addr) && waited < limit) begin
    tick();
    waited++;
  end
  seen = env.axi.exclusive_accept.exists(addr);
endtask

// A walk setting A on a page is overtaken by an unmap and its fence. The
// leaf table page answers 24 cycles late, so the fence is swept from the
// exclusive read of the leaf to past its return. Every write the pool
// issues to the PTE after the acknowledgment is an error, since no request
// for the page follows until the check is over.
task automatic test_ring_ad_write_after_ack();
  sst_pt_space space;
  int          marked;
  space = builder.new_host_space(MODE_SV48, ASID_W'(16'h0321));
  env.axi.latency_min = 3;
  env.axi.latency_max = 6;
  marked = 0;
  for (int offset = 0; offset <= 32; offset += 2) begin
    sst_pt_mapping mapping;
    sst_pa_t       leaf_pte;
    sst_ppn_t      slow;
    bit            seen;
    mapping  = builder.map_random(space, LEVEL_4K, FLAGS_AD_CLEAR);
    leaf_pte = builder.pte_addr(space, mapping.va, LEVEL_4K, 1'b0);
    slow     = sst_ppn_t'(leaf_pte >> PAGE_SHIFT);
    env.axi.slow_pages[slow] = 24;
    env.axi.exclusive_accept.delete();
    env.axi.read_return_cycle.delete();
    env.push(offset % N_CORES, PORT_DATA, make_req(mapping.va, make_attr(offset % 4 == 2 ? ACCESS_STORE : ACCESS_LOAD,
                                                   PRIV_S), space.ctx()));
    wait_exclusive_read(leaf_pte, seen);
    if (!seen) env.error($sformatf("ring_ad_write_after_ack: no exclusive read of the PTE at %h", leaf_pte));
    env.axi.read_return_cycle.delete(leaf_pte);

    settle(offset + 1);
    env.watch_edits = 1'b1;
    env.os_begin();
    builder.unmap(space, mapping.va, LEVEL_4K);
    void'(env.os_fence((offset + 1) % N_CORES, make_fence(offset % 3 == 0 ? FENCE_VS_VA : FENCE_VS_VA_ASID, space,
                                                        mapping.va)));
    wait_fences();
    if (!env.axi.read_return_cycle.exists(leaf_pte) || env.axi.read_return_cycle[leaf_pte] > env.fence_log[$].ack_cycle)
      marked++;
    drain(3000);
    tick(100);
    env.unwatch_edits();
    env.axi.slow_pages.delete(slow);
  end
  $display("MEASURE make test: ring_ad_write_after_ack, %0d rounds acknowledged with the exclusive read still out",
           marked);
  if (marked == 0) env.error("ring_ad_write_after_ack: no fence was acknowledged during an exclusive read");
endtask

// Every page of a first-stage superpage is fenced by one address of it. The
// guest case has 4 KiB G-stage pages under a 2 MiB VS leaf.
task automatic test_ring_superpage_va_fence_other_page();
  sst_pt_space host;
  sst_pt_vm    vm;
  sst_pt_space guest;
  host  = builder.new_host_space(MODE_SV39, ASID_W'(16'h0331));
  vm    = builder.new_vm(MODE_SV39, VMID_W'(14'h0332));
  guest = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h0333));
  for (int round = 0; round < 8; round++) begin
    sst_pt_space   space;
    sst_pt_mapping mapping;
    sst_word_t     first;
    sst_word_t     second;
    space = round % 2 ? guest : host;
    if (space == guest) mapping = builder.map_guest(guest, builder.random_va(guest, LEVEL_2M), LEVEL_2M, FLAGS_RWX_AD,
                                                    LEVEL_4K, FLAGS_URWX_AD, 4);
    else mapping = builder.map_random(host, LEVEL_2M, FLAGS_RWX_AD);
    if (mapping.backed_offset.size() >= 2) begin
      first  = mapping.va + mapping.backed_offset[0];
      second = mapping.va + mapping.backed_offset[1];
    end else begin
      first  = mapping.va + 64'h3000;
      second = mapping.va + 64'h1_5000;
    end
    touch_all(space, first, 0, 1'b1);
    touch_all(space, second, 0, 1'b1);
    drain(3000);

    env.os_begin();
    if (round % 4 < 2) builder.unmap(space, mapping.va, LEVEL_2M);
    else builder.set_flags(space, mapping.va, LEVEL_2M, FLAGS_X_ONLY);
    void'(env.os_fence(round % N_CORES, make_fence(round % 3 == 2 ? FENCE_VS_VA : FENCE_VS_VA_ASID, space, first)));
    wait_fences();
    touch_all(space, second, 0, 1'b1);
    touch_all(space, first, 0, 1'b0);
    drain(3000);
  end
endtask

// The G-stage read of a guest table page is slow, and the hypervisor moves
// that table page and fences its GPA while the read is in flight.
task automatic test_ring_walk_cache_insert_race();
  sst_pt_vm    vm;
  sst_pt_space space;
  vm    = builder.new_vm(MODE_SV39, VMID_W'(14'h0341));
  space = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h0342));
  env.axi.latency_min = 2;
  env.axi.latency_max = 3;
  for (int offset = 0; offset <= 40; offset += 2) begin
    sst_pt_mapping mapping;
    sst_pt_mapping other;
    sst_ppn_t      gppn;
    sst_ppn_t      old_page;
    sst_pa_t       g_pte;
    sst_ppn_t      slow;
    longint        start;

    // fresh 2 MiB region, so its leaf table page is cold everywhere
    mapping = builder.map_guest(space, builder.random_va(space, LEVEL_2M), LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K,
                                FLAGS_URWX_AD, 1);
    other   = builder.map_guest(space, mapping.va ^ 64'h2000, LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K, FLAGS_URWX_AD, 1);
    gppn    = builder.table_of(space, mapping.va, LEVEL_4K);
    g_pte   = builder.pte_addr(vm.g_space, sst_word_t'(gppn) << PAGE_SHIFT, LEVEL_4K, 1'b0);
    slow    = sst_ppn_t'(g_pte >> PAGE_SHIFT);
    env.axi.slow_pages[slow] = 60;

    settle();
    start = env.cycle;
    env.push(0, PORT_DATA, load_of(space, mapping.va), start);
    settle(offset + 1);
    env.os_begin();
    old_page = builder.move_guest_table(vm, gppn);
    builder.remap(space, mapping.va, LEVEL_4K, other.ppn);
    env.os_free(old_page);
    void'(env.os_fence(1 % N_CORES, make_fence(FENCE_G_GPA, vm.g_space, sst_word_t'(gppn) << PAGE_SHIFT)));
    wait_fences();
    drain(3000);
    env.axi.slow_pages.delete(slow);
    touch_all(space, mapping.va, 0, 1'b0);
    touch_all(space, other.va, 0, 1'b0, N_CORES / 2);
    drain(3000);
  end
endtask

// Every core keeps loading the page while the fence runs, so some lookup
// meets each slice in the cycles around its clear.
task automatic test_ring_slice_done_after_clear();
  sst_pt_space space;
  space = builder.new_host_space(MODE_SV39, ASID_W'(16'h0351));
  env.axi.latency_min = 2;
  env.axi.latency_max = 4;
  for (int round = 0; round < 12; round++) begin
    sst_pt_mapping mapping;
    int unsigned   issuer;
    mapping = builder.map_random(space, round % 3 == 0 ? LEVEL_2M : LEVEL_4K, FLAGS_RWX_AD);
    issuer  = round % N_CORES;
    env.push(issuer, PORT_DATA, load_of(space, mapping.va));
    drain(2000);

    remap_and_fence(issuer, space, mapping, round % 2 ? FENCE_VS_VA : FENCE_VS_VA_ASID);
    while (!env.fences_idle()) begin
      for (int core = 0; core < N_CORES; core++) begin
        if (core != int'(issuer) && env.stimulus[env.port_index(core, PORT_DATA)].size() < 2)
          env.push(core, PORT_DATA, load_of(space, mapping.va + offset_in(mapping)));
      end
      tick();
    end
    for (int c = 0; c < 20; c++) begin
      touch_all(space, mapping.va + offset_in(mapping), 0, 1'b0);
      tick();
    end
    drain(3000);
  end
endtask

// The probing cores present their misses at staggered offsets around the
// fence request, two cores to an offset like the ring's two nodes a stage.
// The edit is made six cycles before the fence.
task automatic test_l1_miss_sent_in_arrival_cycle();
  sst_pt_space space;
  space = builder.new_host_space(MODE_SV48, ASID_W'(16'h0361));
  env.axi.latency_min = 2;
  env.axi.latency_max = 4;
  for (int offset = 0; offset < 24; offset++) begin
    sst_pt_mapping mapping;
    longint        start;
    mapping = builder.map_random(space, LEVEL_4K, FLAGS_RWX_AD);
    env.push(0, PORT_DATA, load_of(space, mapping.va));
    drain(2000);

    settle();
    start = env.cycle;
    env.os_begin();
    builder.remap(space, mapping.va, LEVEL_4K, builder.random_ppn(LEVEL_4K));
    void'(env.os_link(0));
    for (int core = 1; core < N_CORES; core++) begin
      env.push(core, PORT_DATA, load_of(space, mapping.va + 8), start + (offset + core / 2) % 24);
      env.push(core, PORT_INST, make_req(mapping.va, make_attr(ACCESS_FETCH, PRIV_S), space.ctx()),
               start + (offset + core / 2 + 12) % 24);
    end
    settle(6);
    env.fence_queue[0].push_back(make_fence(FENCE_VS_VA_ASID, space, mapping.va));
    drain(2000);
    wait_fences();
    touch_all(space, mapping.va, 0, 1'b1);
    drain(2000);
  end
endtask

// The leaf read of a cold walk is sampled when it is accepted and returns
// at a fixed latency. The fence request is swept from before the miss to
// after the leaf returns, so it reaches the slice in the cycle the walk
// result does for some offset.
task automatic test_slice_walk_result_in_arrival_cycle();
  sst_pt_space space;
  int          window_low;
  int          window_high;
  space = builder.new_host_space(MODE_SV39, ASID_W'(16'h0371));
  env.axi.latency_min = 3;
  env.axi.latency_max = 3;
  window_low  = 1000;
  window_high = -1000;
  for (int offset = 0; offset <= 40; offset++) begin
    sst_pt_mapping mapping;
    sst_pa_t       leaf_pte;
    sst_ppn_t      slow;
    longint        start;
    longint        fence_cycle;
    mapping  = builder.map_random(space, LEVEL_4K, FLAGS_RWX_AD);
    leaf_pte = builder.pte_addr(space, mapping.va, LEVEL_4K, 1'b0);
    slow     = sst_ppn_t'(leaf_pte >> PAGE_SHIFT);
    env.axi.slow_pages[slow] = 0;
    env.axi.read_return_cycle.delete();

    settle();
    start = env.cycle;
    env.push(offset % N_CORES, PORT_DATA, load_of(space, mapping.va), start);
    settle(offset + 1);
    fence_cycle = env.cycle;
    remap_and_fence((offset + 3) % N_CORES, space, mapping);
    wait_fences();
    drain(2000);
    if (env.axi.read_return_cycle.exists(leaf_pte)) begin
      int relative;
      relative = int'(env.axi.read_return_cycle[leaf_pte] - fence_cycle);
      if (relative < window_low) window_low = relative;
      if (relative > window_high) window_high = relative;
    end
    env.axi.slow_pages.delete(slow);
    touch_all(space, mapping.va, 0, 1'b0);
    drain(2000);
  end
  $display("MEASURE make test: slice_walk_result_in_arrival_cycle, leaf return from %0d to %0d cycles after the fence request",
           window_low, window_high);
  if (window_low > 0 || window_high < 8) env.error("slice_walk_result_in_arrival_cycle: sweep missed the window");
endtask

// An L2 hit lands in the L1 six cycles after the miss. The fence request is
// swept over the cycles around that landing, with the edit made first so the
// slice answers with the stale translation.
task automatic test_l1_drain_in_arrival_cycle();
  sst_pt_space space;
  space = builder.new_host_space(MODE_SV39, ASID_W'(16'h0381));
  for (int offset = 0; offset <= 24; offset++) begin
    sst_pt_mapping mapping;
    longint        start;
    mapping = builder.map_random(space, LEVEL_4K, FLAGS_RWX_AD);
    env.push(0, PORT_DATA, load_of(space, mapping.va));
    drain(2000);

    settle();
    start = env.cycle;
    env.os_begin();
    builder.remap(space, mapping.va, LEVEL_4K, builder.random_ppn(LEVEL_4K));
    void'(env.os_link(0));
    touch_all(space, mapping.va, start, 1'b0, 1);
    settle(offset + 1);
    env.fence_queue[0].push_back(make_fence(FENCE_VS_VA_ASID, space, mapping.va));
    wait_fences();
    drain(2000);
    touch_all(space, mapping.va, 0, 1'b0);
    drain(2000);
  end
endtask

// ---------------------------------------------------------------------------
// Design review rows
// ---------------------------------------------------------------------------
// R3: the same page misses again from every core while the squashed walk is
// still held, and every request still gets exactly one answer.
task automatic test_ring_resend_same_page();
  sst_pt_space space;
  space = builder.new_host_space(MODE_SV39, ASID_W'(16'h0391));
  env.axi.latency_min = 2;
  env.axi.latency_max = 4;
  for (int offset = 0; offset <= 30; offset += 3) begin
    sst_pt_mapping mapping;
    sst_ppn_t      slow;
    longint        start;
    mapping = builder.map_random(space, LEVEL_4K, FLAGS_RWX_AD);
    slow    = leaf_table_page(space, mapping.va, LEVEL_4K);
    env.axi.slow_pages[slow] = 40;
    settle();
    start = env.cycle;
    env.push(0, PORT_DATA, load_of(space, mapping.va), start);
    settle(offset + 1);
    remap_and_fence(1 % N_CORES, space, mapping);
    for (int again = 0; again < 4; again++) touch_all(space, mapping.va, env.cycle + 8 * again, 1'b0);
    wait_fences();
    drain(3000);
    env.axi.slow_pages.delete(slow);
  end
endtask

localparam int unsigned WALKER_FILL_CYCLES = 400;

function automatic bit fences_all_presented(int at_request[N_CORES]);
  foreach (at_request[core]) if (at_request[core] < 0) return 1'b0;
  return 1'b1;
endfunction

// R6: every core fences in the same cycle while all cores miss on cold pages
// and the walkers are busy. Each round walks a fresh address space.
task automatic test_ring_bound_all_cores();
  sst_fence_kind_e kinds[$];
  sst_pt_vm        vm;
  sst_pt_space     guest;
  vm    = builder.new_vm(MODE_SV39, VMID_W'(14'h03a1));
  guest = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h03a2));
  env.axi.latency_min   = 20;
  env.axi.latency_max   = 40;
  env.axi.ready_percent = 100;
  hot_percent_calm      = 0;
  hot_percent_storm     = 0;
  kinds = '{FENCE_VS_VA_ASID, FENCE_VS_VA, FENCE_G_GPA, FENCE_VS_ALL, FENCE_G_VMID, FENCE_G_ALL, FENCE_VS_ASID};
  foreach (kinds[k]) begin
    for (int round = 0; round < 2; round++) begin
      int unsigned first;
      int          busiest;
      int          quietest;
      int          walkers;
      int          at_request[N_CORES];
      int          fewest;
      int unsigned waited;

      // The fresh tables reuse the two ASIDs, and the L1s compare no roots,
      // so the OS fences every host translation first.
      if (host_spaces.size() != 0) begin
        env.fence_queue[0].push_back(make_fence(FENCE_VS_ALL, null));
        wait_fences();
      end
      host_spaces.delete();
      build_host_spaces(2, 64);
      traffic_spaces = host_spaces;
      busiest  = 0;
      quietest = 1000;
      fork
        feed_random(300);
        begin
          tick(200);

          // Reads are held until every walker has a held one outstanding and
          // every fence has been presented, so that each fence meets
          // N_WALKERS walks in flight. Random latency alone leaves a walker
          // between reads at some requests, and a read accepted before the
          // hold can still return.
          foreach (env.axi.walkers_seen[w]) env.axi.walkers_seen[w] = 1'b0;
          env.axi.hold_reads = 1'b1;
          waited = 0;
          while (env.axi.walkers_reading(1'b1) < N_WALKERS && waited < WALKER_FILL_CYCLES) begin
            tick();
            waited++;
          end
          if (env.axi.walkers_reading(1'b1) < N_WALKERS) begin
            string ids;
            ids = "";
            foreach (env.axi.id_reads[id]) if (env.axi.id_reads[id] != 0) ids = {ids, $sformatf(" %0d", id)};
            $display("INFO ring_bound_all_cores: %0d of %0d walkers with a held read after %0d cycles, reads on IDs%s, %0d held, %0d requests live",
                     env.axi.walkers_reading(1'b1), N_WALKERS, waited, ids, env.axi.held_count(), env.live_count());
            env.dump_outstanding();
          end

          first = env.fence_log.size();
          foreach (at_request[core]) at_request[core] = -1;
          for (int core = 0; core < N_CORES; core++) begin
            sst_pt_space space;
            space = (kinds[k] >= FENCE_G_GPA) ? guest : host_spaces[core % host_spaces.size()];
            env.fence_queue[core].push_back(make_fence(kinds[k], space, builder.random_va(space, LEVEL_4K)));
          end
          while (!env.fences_idle()) begin
            if (int'(env.axi.reads_in_flight) > busiest) busiest = int'(env.axi.reads_in_flight);
            if (int'(env.axi.reads_in_flight) < quietest) quietest = int'(env.axi.reads_in_flight);
            settle();

            // walks in flight in the cycle each fence is first presented
            foreach (at_request[core])
              if (at_request[core] < 0 && env.fence_presented[core] && env.fence_request[core] == env.cycle)
                at_request[core] = int'(env.axi.walkers_reading());
            if (env.axi.hold_reads && fences_all_presented(at_request)) env.axi.release_all(env.cycle);
          end
          if (env.axi.hold_reads) env.axi.release_all(env.cycle);
        end
      join
      // Reads are counted from the start of the hold, because a walker whose
      // held read is dropped by a fence may issue no further read before the
      // last acknowledgment.
      walkers = 0;
      foreach (env.axi.walkers_seen[w]) if (env.axi.walkers_seen[w]) walkers++;
      $display("MEASURE make test: walker reads in flight while the fences ran, %0d to %0d, %0d of %0d walkers reading since the hold",
               quietest, busiest, walkers, N_WALKERS);
      if (walkers < int'(N_WALKERS))
        env.error($sformatf("ring_bound_all_cores: only %0d of %0d walkers read from the hold to the last fence", walkers,
                            N_WALKERS));
      fewest = int'(N_WALKERS);
      foreach (at_request[core]) if (at_request[core] < fewest) fewest = at_request[core];
      $display("MEASURE make test: walks in flight at the memory port when each fence was requested, fewest %0d of %0d",
               fewest, N_WALKERS);
      foreach (at_request[core])
        if (at_request[core] < 0)
          env.error($sformatf("ring_bound_all_cores: the fence request of core %0d was not seen", core));
        else if (at_request[core] < int'(N_WALKERS))
          env.error($sformatf("ring_bound_all_cores: core %0d requested its fence with %0d of %0d walkers reading",
                              core, at_request[core], N_WALKERS));
      check_fence_bound($sformatf("all %0d cores fence %s with all cores missing", N_CORES, kinds[k].name()), first,
                        bound_of(kinds[k]));
      drain(20000);
    end
  end
endtask

// An ASID handed to a new page table after a fence. The L1s compare no roots,
// so an entry of the old table that survived the fence would answer for the
// new one. Round 0 fences by ASID over local pages, round 1 fences every host
// translation over global ones.
task automatic test_ring_asid_reuse();
  sst_level_e levels[$];
  env.axi.latency_min = 2;
  env.axi.latency_max = 6;
  levels = '{LEVEL_512G, LEVEL_1G, LEVEL_2M, LEVEL_4K, LEVEL_4K, LEVEL_2M};
  for (int round = 0; round < 2; round++) begin
    sst_pt_space   old_space;
    sst_pt_space   new_space;
    sst_pt_mapping pages[$];
    sst_word_t     probes[$];
    bit [7:0]      flags;
    longint        hits_before;
    flags     = (round == 1) ? (FLAGS_RWX_AD | FLAG_G) : FLAGS_RWX_AD;
    old_space = builder.new_host_space(MODE_SV48, ASID_W'(16'h0c31 + round));
    foreach (levels[l]) pages.push_back(builder.map_random(old_space, levels[l], flags));
    foreach (pages[p]) begin
      probes.push_back(pages[p].va + (offset_in(pages[p]) & ~sst_word_t'(12'hfff)) + 64'h100);
      probes.push_back(pages[p].va + (offset_in(pages[p]) & ~sst_word_t'(12'hfff)) + 64'h800);
    end
    foreach (probes[p]) touch_all(old_space, probes[p], 0, 1'b1);
    drain(6000);

    // every L1 holds the old table's pages before the fence
    hits_before = env.hits;
    foreach (probes[p]) touch_all(old_space, probes[p] + 64'h200, 0, 1'b1);
    drain(6000);
    if (env.hits - hits_before != longint'(2 * N_CORES * probes.size()))
      env.error($sformatf("ring_asid_reuse: %0d of %0d lookups hit the old table before the fence",
                          env.hits - hits_before, 2 * N_CORES * probes.size()));

    void'(env.os_fence(round % N_CORES, make_fence(round == 1 ? FENCE_VS_ALL : FENCE_VS_ASID, old_space)));
    wait_fences();

    // same VAs: unmapped, remapped at the same size, or a read-only 4 KiB page
    new_space = builder.new_host_space(MODE_SV48, ASID_W'(16'h0c31 + round));
    foreach (pages[p]) begin
      case (p % 3)
        1: void'(builder.map(new_space, pages[p].va, builder.random_ppn(pages[p].level), pages[p].level, flags));
        2: void'(builder.map(new_space, probes[2 * p], builder.random_ppn(LEVEL_4K), LEVEL_4K, FLAGS_RO));
        default: ;
      endcase
    end
    foreach (probes[p]) touch_all(new_space, probes[p], 0, 1'b1);
    drain(6000);
  end
endtask

// R7: GPA fence latency alone and from every core, then a G-stage move of a
// guest page-table page fenced by its GPA.
task automatic test_ring_gpa_fence();
  sst_pt_vm    vm;
  sst_pt_space space;
  int unsigned first;
  build_guest_spaces(2, 12);
  vm    = builder.vms[0];
  space = guest_spaces[0];
  traffic_spaces      = guest_spaces;
  env.axi.latency_min = 2;
  env.axi.latency_max = 10;

  first = env.fence_log.size();
  for (int round = 0; round < 8; round++) begin
    env.fence_queue[round % N_CORES].push_back(make_fence(FENCE_G_GPA, vm.g_space, builder.random_va(vm.g_space,
                                                                                                     LEVEL_4K)));
    wait_fences();
  end
  check_fence_bound("GPA fence, one at a time", first, ADDRESS_BOUND);

  first = env.fence_log.size();
  fork
    feed_random(300);
    begin
      tick(100);
      for (int core = 0; core < N_CORES; core++)
        env.fence_queue[core].push_back(make_fence(FENCE_G_GPA, builder.vms[core % 2].g_space,
                                                   builder.random_va(vm.g_space, LEVEL_4K)));
      wait_fences();
    end
  join
  drain();
  check_fence_bound("GPA fence from every core under traffic", first, ADDRESS_BOUND);

  // guest table page moved in the G stage
  for (int round = 0; round < 6; round++) begin
    sst_pt_mapping mapping;
    sst_ppn_t      gppn;
    sst_ppn_t      old_page;
    mapping = space.mappings[$urandom_range(space.mappings.size() - 1)];
    gppn    = builder.table_of(space, mapping.va, mapping.level);
    touch_all(space, mapping.va + offset_in(mapping), 0, 1'b0);
    drain(3000);
    first = env.fence_log.size();
    env.os_begin();
    old_page = builder.move_guest_table(vm, gppn);
    builder.set_flags(space, mapping.va, mapping.level, (mapping.flags & ~FLAG_W) | FLAG_R);
    env.os_free(old_page);
    void'(env.os_fence(round % N_CORES, make_fence(FENCE_G_GPA, vm.g_space, sst_word_t'(gppn) << PAGE_SHIFT)));
    wait_fences();
    check_fence_bound("GPA fence after a guest table move", first, ADDRESS_BOUND);
    for (int core = 0; core < N_CORES; core++) begin
      env.push(core, PORT_DATA, make_req(mapping.va + offset_in(mapping), make_attr(core % 2 ? ACCESS_STORE :
                                         ACCESS_LOAD, PRIV_S), space.ctx()));
    end
    drain(3000);
  end
endtask

// R9: L2 hits of one address space keep their 40-cycle bound while other
// cores fence pages and ASIDs that cover none of them.
task automatic test_ring_l2_hit_during_fences();
  sst_pt_space   space;
  sst_pt_space   fenced;
  sst_pt_mapping pool[$];
  longint        reads_before;
  longint        stop;
  int            worst;
  int            over;
  space  = builder.new_host_space(MODE_SV39, ASID_W'(16'h03b1));
  fenced = builder.new_host_space(MODE_SV39, ASID_W'(16'h03b2));
  env.axi.latency_min = 1;
  env.axi.latency_max = 4;
  for (int p = 0; p < 256; p++) begin
    pool.push_back(builder.map_random(space, LEVEL_4K, FLAGS_RWX_AD));
    env.push(0, PORT_DATA, load_of(space, pool[p].va));
  end
  for (int p = 0; p < 16; p++) void'(builder.map_random(fenced, LEVEL_4K, FLAGS_RWX_AD));
  drain(20000);

  env.latency_clear();
  reads_before = env.axi.reads;
  stop         = env.cycle + 3000;
  while (env.cycle < stop) begin
    for (int core = 0; core < N_CORES; core++) begin
      if (env.fence_idle(core) && core < 4) begin
        sst_fence_kind_e kind;
        kind = pick_kind('{FENCE_VS_VA_ASID, FENCE_VS_VA, FENCE_VS_ASID});
        env.fence_queue[core].push_back(make_fence(kind, fenced, fenced.mappings[$urandom_range(15)].va));
      end
      for (int port = 0; port < 2; port++) begin
        if ($urandom_range(99) < 10 && env.stimulus[env.port_index(core, port)].size() == 0) begin
          sst_pt_mapping mapping;
          mapping = pool[$urandom_range(pool.size() - 1)];
          env.push(core, port, make_req(mapping.va + 64'h10, make_attr(port == PORT_INST ? ACCESS_FETCH : ACCESS_LOAD,
                                                                      PRIV_S), space.ctx()));
        end
      end
    end
    tick();
  end
  drain();
  wait_fences();
  worst = max_of(env.latency_holding);
  over  = 0;
  foreach (env.latency_general[i]) if (env.latency_general[i] > 40 * (env.latency_general_ahead[i] + 1)) over++;
  histogram("l2 hit latency during uncovered fences, miss holding its credit", env.latency_holding);
  $display("MEASURE make test: l2 hit worst case during address and ASID fences %0d cycles (%0d samples, %0d fences, limit %0d)",
           worst, env.latency_holding.size(), env.fence_acks, l2_hit_bound());
  $display("MEASURE make test: l2 hit during fences, general case %0d of %0d samples above 40 x (earlier misses + 1)",
           over, env.latency_general.size());
  if (env.latency_holding.size() + env.latency_general.size() < 200)
    env.error("ring_l2_hit_during_fences: too few L2 hit samples");
  if (env.axi.reads != reads_before) env.error("ring_l2_hit_during_fences: the L2 hits read memory");
  if (worst > l2_hit_bound())
    env.error($sformatf("ring_l2_hit_during_fences: L2 hit took %0d cycles, limit %0d", worst, l2_hit_bound()));
  if (over != 0) env.error("ring_l2_hit_during_fences: an L2 hit exceeded the general bound");
endtask

// S1: a leaf table page is cut out while a walk that sets A in it has its
// exclusive read out, fenced by ASID and refilled with junk after the
// acknowledgment. The fence is swept from the exclusive read to past its
// return, and a second page in the same table is walked alongside.
task automatic test_ring_freed_table_page();
  sst_pt_space space;
  space = builder.new_host_space(MODE_SV39, ASID_W'(16'h03c1));
  env.axi.latency_min = 3;
  env.axi.latency_max = 6;
  for (int offset = 0; offset <= 32; offset += 2) begin
    sst_pt_mapping mapping;
    sst_pa_t       leaf_pte;
    sst_ppn_t      page;
    bit            seen;
    mapping  = builder.map_random(space, LEVEL_4K, FLAGS_AD_CLEAR);
    void'(builder.map(space, mapping.va ^ 64'h1000, builder.random_ppn(LEVEL_4K), LEVEL_4K, FLAGS_AD_CLEAR));
    leaf_pte = builder.pte_addr(space, mapping.va, LEVEL_4K, 1'b0);
    page     = sst_ppn_t'(leaf_pte >> PAGE_SHIFT);
    env.axi.slow_pages[page] = 24;
    env.axi.exclusive_accept.delete();
    env.push(offset % N_CORES, PORT_DATA, make_req(mapping.va, make_attr(offset % 4 == 2 ? ACCESS_STORE : ACCESS_LOAD,
                                                   PRIV_S), space.ctx()));
    env.push((offset + 2) % N_CORES, PORT_DATA, load_of(space, mapping.va ^ 64'h1000));
    wait_exclusive_read(leaf_pte, seen);
    if (!seen) env.error($sformatf("ring_freed_table_page: no exclusive read of the PTE at %h", leaf_pte));

    settle(offset + 1);
    env.os_begin();
    void'(builder.unlink_table(space, mapping.va, LEVEL_4K));
    env.os_free(page);
    void'(env.os_fence(offset % N_CORES, make_fence(offset % 4 == 0 ? FENCE_VS_ALL : FENCE_VS_ASID, space)));
    wait_fences();
    drain(3000);
    env.axi.slow_pages.delete(page);
    touch_all(space, mapping.va, 0, 1'b0);
    drain(3000);
  end
  $display("MEASURE make test: ring_freed_table_page, %0d reads of freed pages after the acknowledgment",
           env.axi.freed_reads);
endtask

// S6: every core fences again as soon as its fence is acknowledged. A fence
// requested later must never be admitted a wave ahead of a waiting one.
task automatic test_ring_admission_order();
  sst_pt_space space;
  int unsigned first;
  int          overtakes;
  longint      stop;
  space = builder.new_host_space(MODE_SV39, ASID_W'(16'h03d1));
  first = env.fence_log.size();
  for (int core = 0; core < N_CORES; core++)
    env.fence_queue[core].push_back(make_fence(FENCE_VS_VA_ASID, space, builder.random_va(space, LEVEL_4K)));
  stop = env.cycle + 1500;
  while (env.cycle < stop) begin
    for (int core = 0; core < N_CORES; core++) begin
      if (env.fence_idle(core))
        env.fence_queue[core].push_back(make_fence(core % 2 ? FENCE_VS_VA : FENCE_VS_VA_ASID, space,
                                                   builder.random_va(space, LEVEL_4K)));
    end
    tick();
  end
  wait_fences();
  check_fence_bound("every core fencing back to back", first, ADDRESS_BOUND);

  overtakes = 0;
  for (int a = first; a < env.fence_log.size(); a++) begin
    for (int b = first; b < env.fence_log.size(); b++) begin
      if (env.fence_log[b].request_cycle > env.fence_log[a].request_cycle &&
          env.fence_log[b].ack_cycle + 6 < env.fence_log[a].ack_cycle) overtakes++;
    end
  end
  $display("MEASURE make test: ring_admission_order, %0d fences, %0d acknowledged half a wave ahead of an earlier request",
           env.fence_log.size() - first, overtakes);
  if (overtakes != 0) env.error($sformatf("ring_admission_order: %0d later fences overtook a waiting one", overtakes));
endtask

// ---------------------------------------------------------------------------
// Corner cases
// ---------------------------------------------------------------------------
// A G-stage leaf remap is fenced by GPA while a nested walk reads that leaf
// as its last PTE. The fence request is swept over 180 cycles from the miss,
// longer than a cold nested walk, and the AXI model reports where the last
// read landed against it.
task automatic test_ring_fence_at_last_pte();
  sst_pt_vm    vm;
  sst_pt_space space;
  int          window_low;
  int          window_high;
  vm    = builder.new_vm(MODE_SV48, VMID_W'(14'h03e1));
  space = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h03e2));
  env.axi.latency_min = 2;
  env.axi.latency_max = 2;
  window_low  = 1000;
  window_high = -1000;
  for (int offset = 0; offset < 180; offset += 3) begin
    sst_pt_mapping mapping;
    sst_pt_mapping g_leaf;
    sst_ref_result walk;
    sst_pa_t       last_read;
    sst_ppn_t      slow;
    sst_word_t     gpa;
    longint        fence_cycle;
    mapping = builder.map_guest(space, builder.random_va(space, LEVEL_4K), LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K,
                                FLAGS_URWX_AD, 1);
    gpa     = sst_word_t'(mapping.ppn) << PAGE_SHIFT;
    g_leaf  = builder.find_mapping(vm.g_space, gpa);
    walk    = expect_now(load_of(space, mapping.va));
    last_read = walk.reads[$];
    slow      = sst_ppn_t'(last_read >> PAGE_SHIFT);
    env.axi.slow_pages[slow] = 0;
    env.axi.read_return_cycle.delete();

    settle();
    env.push(offset % N_CORES, PORT_DATA, load_of(space, mapping.va), env.cycle);
    settle(offset + 1);
    fence_cycle = env.cycle;
    env.os_begin();
    builder.remap(vm.g_space, g_leaf.va, g_leaf.level, builder.random_ppn(g_leaf.level));
    void'(env.os_fence((offset + 5) % N_CORES, make_fence(FENCE_G_GPA, vm.g_space, gpa)));
    wait_fences();
    drain(3000);
    if (env.axi.read_return_cycle.exists(last_read)) begin
      int relative;
      relative = int'(env.axi.read_return_cycle[last_read] - fence_cycle);
      if (relative < window_low) window_low = relative;
      if (relative > window_high) window_high = relative;
    end
    env.axi.slow_pages.delete(slow);
    touch_all(space, mapping.va, 0, 1'b0);
    drain(3000);
  end
  $display("MEASURE make test: ring_fence_at_last_pte, last PTE returned from %0d to %0d cycles after the fence request",
           window_low, window_high);
  if (window_low > 0 || window_high < 20) env.error("ring_fence_at_last_pte: sweep missed the window");
endtask

// Global pages survive an ASID fence in the L1s and the slices, while the
// non-global pages of the ASID are remapped and must be walked again.
task automatic test_ring_global_asid_fence();
  sst_pt_space   space;
  sst_pt_mapping global_pages[$];
  sst_pt_mapping local_pages[$];
  longint        reads_before;
  longint        hits_before [N_PORTS];
  int unsigned   warm_cores;
  space      = builder.new_host_space(MODE_SV39, ASID_W'(16'h03f1));
  warm_cores = N_CORES / 2;
  env.axi.latency_min = 2;
  env.axi.latency_max = 5;
  for (int p = 0; p < 6; p++) begin
    global_pages.push_back(builder.map_random(space, p % 3 == 2 ? LEVEL_2M : LEVEL_4K, FLAGS_RWX_AD | FLAG_G));
    local_pages.push_back(builder.map_random(space, LEVEL_4K, FLAGS_RWX_AD));
  end
  for (int core = 0; core < int'(warm_cores); core++) begin
    foreach (global_pages[p]) env.push(core, PORT_DATA, load_of(space, global_pages[p].va));
    foreach (local_pages[p]) env.push(core, PORT_DATA, load_of(space, local_pages[p].va));
  end
  drain(4000);

  env.os_begin();
  foreach (local_pages[p]) builder.remap(space, local_pages[p].va, LEVEL_4K, builder.random_ppn(LEVEL_4K));
  void'(env.os_fence(N_CORES - 1, make_fence(FENCE_VS_ASID, space)));
  wait_fences();

  // L1: the warm cores still hit every global page
  reads_before = env.axi.reads;
  hits_before  = env.hits_by_port;
  for (int core = 0; core < int'(warm_cores); core++)
    foreach (global_pages[p]) env.push(core, PORT_DATA, load_of(space, global_pages[p].va + 64'h20));
  drain(2000);
  for (int core = 0; core < int'(warm_cores); core++) begin
    int index;
    index = env.port_index(core, PORT_DATA);
    if (env.hits_by_port[index] - hits_before[index] != global_pages.size())
      env.error($sformatf("ring_global_asid_fence: core %0d hit %0d of %0d global pages in its L1 after the ASID fence",
                          core, env.hits_by_port[index] - hits_before[index], global_pages.size()));
  end

  // L2: cold cores find the global pages in the slices
  env.latency_clear();
  for (int core = warm_cores; core < N_CORES; core++) begin
    foreach (global_pages[p]) begin
      env.push(core, PORT_DATA, load_of(space, global_pages[p].va + 64'h40));
      drain(400);
    end
  end
  $display("MEASURE make test: ring_global_asid_fence, L2 hits of global pages after the ASID fence, worst %0d cycles over %0d",
           max_of(env.latency_holding), env.latency_holding.size());
  if (env.axi.reads != reads_before) env.error("ring_global_asid_fence: a global page was walked after the ASID fence");
  if (max_of(env.latency_holding) > l2_hit_bound())
    env.error($sformatf("ring_global_asid_fence: a global L2 hit took over %0d cycles", l2_hit_bound()));

  // the remapped pages are walked again everywhere
  foreach (local_pages[p]) touch_all(space, local_pages[p].va, 0, 1'b0);
  drain(4000);
endtask

// Walks stall at a memory port that takes nothing and returns nothing, and
// an address fence must still be acknowledged within the bound.
task automatic test_ring_axi_stall_fence();
  sst_pt_space   space;
  sst_pt_mapping pages[$];
  int unsigned   first;
  space = builder.new_host_space(MODE_SV48, ASID_W'(16'h0401));
  env.axi.latency_min = 2;
  env.axi.latency_max = 6;
  for (int round = 0; round < 3; round++) begin
    pages.delete();
    for (int p = 0; p < 2 * N_WALKERS; p++) pages.push_back(builder.map_random(space, LEVEL_4K, FLAGS_AD_CLEAR));
    env.axi.stall = 1'b1;
    foreach (pages[p]) env.push(p % N_CORES, PORT_DATA, make_req(pages[p].va, make_attr(p % 4 == 1 ? ACCESS_STORE :
                                                                                      ACCESS_LOAD, PRIV_S), space.ctx()));
    tick(100);
    first = env.fence_log.size();
    env.os_begin();
    builder.remap(space, pages[0].va, LEVEL_4K, builder.random_ppn(LEVEL_4K));
    builder.unmap(space, pages[1].va, LEVEL_4K);
    void'(env.os_fence(round % N_CORES, make_fence(round == 1 ? FENCE_VS_VA : FENCE_VS_VA_ASID, space, pages[0].va)));
    void'(env.os_fence((round + 1) % N_CORES, make_fence(FENCE_VS_VA_ASID, space, pages[1].va)));
    repeat (ADDRESS_BOUND + 8) tick();
    if (!env.fences_idle()) env.error("ring_axi_stall_fence: fence not acknowledged while memory is stalled");
    check_fence_bound("address fence with every memory channel stalled", first, ADDRESS_BOUND);
    env.axi.stall = 1'b0;
    wait_fences();
    drain(4000);
    touch_all(space, pages[0].va, 0, 1'b0);
    touch_all(space, pages[1].va, 0, 1'b0);
    drain(4000);
  end
endtask

// Every port hits its warm pages every cycle while other pages, another
// ASID and a VM are fenced around them.
task automatic test_ring_hit_every_cycle_fences();
  sst_pt_space   space;
  sst_pt_space   fenced;
  sst_pt_vm      vm;
  sst_pt_mapping hot[$];
  longint        accepted_at_start [N_PORTS];
  longint        hits_at_start [N_PORTS];
  int            fewest;
  int unsigned   cycles;
  space  = builder.new_host_space(MODE_SV39, ASID_W'(16'h0411));
  fenced = builder.new_host_space(MODE_SV39, ASID_W'(16'h0412));
  vm     = builder.new_vm(MODE_SV39, VMID_W'(14'h0413));
  for (int p = 0; p < 12; p++) hot.push_back(builder.map_random(space, LEVEL_4K, FLAGS_RWX_AD));
  for (int p = 0; p < 8; p++) void'(builder.map_random(fenced, LEVEL_4K, FLAGS_RWX_AD));
  for (int core = 0; core < N_CORES; core++) begin
    foreach (hot[h]) begin
      env.push(core, PORT_DATA, load_of(space, hot[h].va));
      env.push(core, PORT_INST, make_req(hot[h].va, make_attr(ACCESS_FETCH, PRIV_S), space.ctx()));
    end
  end
  drain(6000);

  accepted_at_start = env.accepted_by_port;
  hits_at_start     = env.hits_by_port;
  cycles            = 2000;
  for (int c = 0; c < int'(cycles); c++) begin
    for (int core = 0; core < N_CORES; core++) begin
      if (env.fence_idle(core) && $urandom_range(3) == 0) begin
        case ($urandom_range(4))
          0: env.fence_queue[core].push_back(make_fence(FENCE_VS_VA_ASID, fenced, fenced.mappings[$urandom_range(7)].va));
          1: env.fence_queue[core].push_back(make_fence(FENCE_VS_ASID, fenced));
          2: env.fence_queue[core].push_back(make_fence(FENCE_VS_VA, fenced, fenced.mappings[$urandom_range(7)].va));
          3: env.fence_queue[core].push_back(make_fence(FENCE_G_GPA, vm.g_space, builder.random_va(vm.g_space, LEVEL_4K)));
          default: env.fence_queue[core].push_back(make_fence(FENCE_G_VMID, vm.g_space));
        endcase
      end
      for (int port = 0; port < 2; port++) begin
        while (env.stimulus[env.port_index(core, port)].size() < 2) begin
          sst_pt_mapping mapping;
          mapping = hot[$urandom_range(hot.size() - 1)];
          env.push(core, port, make_req(mapping.va + offset_in(mapping), make_attr(port == PORT_INST ? ACCESS_FETCH :
                                                                                 ACCESS_LOAD, PRIV_S), space.ctx()));
        end
      end
    end
    tick();
  end

  fewest = int'(cycles);
  for (int p = 0; p < 2 * N_CORES; p++) begin
    int accepted;
    int hit_count;
    accepted  = int'(env.accepted_by_port[p] - accepted_at_start[p]);
    hit_count = int'(env.hits_by_port[p] - hits_at_start[p]);
    if (hit_count < fewest) fewest = hit_count;
    if (hit_count + 1 < accepted) env.error($sformatf("ring_hit_every_cycle_fences: port %0d hit %0d of %0d lookups", p,
                                                      hit_count, accepted));
  end
  $display("MEASURE make test: l1 hits during shootdowns, fewest %0d hits on a port in %0d cycles, %0d fences acknowledged",
           fewest, cycles, env.fence_acks);
  if (fewest < int'(cycles) - 4) env.error("ring_hit_every_cycle_fences: a port missed a cycle of hits");
  if (env.fence_acks < 50) env.error("ring_hit_every_cycle_fences: too few fences ran");
  wait_fences();
  drain();
endtask

// ---------------------------------------------------------------------------
// fence_type_precision
// ---------------------------------------------------------------------------
// Each fence type meets warm translations that it does not match. Pages k of
// every first-stage space sit at X + k x 4 KiB in one leaf table: 0 and 1
// are warm, 2 is the walk before the fence and 3 the walk after it, and 8 is
// a global page. A guest space backs its pages with consecutive guest pages,
// and a G-stage-only space uses the same layout in guest-physical space.
localparam int unsigned PRECISION_WARM_CORES = 2;
localparam int unsigned PRECISION_COLD_CORE  = 2;
localparam int unsigned PRECISION_CONTROL    = 2;
localparam int unsigned PRECISION_PROBE      = 3;
localparam int unsigned PRECISION_GLOBAL     = 8;

sst_pt_space precision_spaces  [$];
sst_word_t   precision_base    [$];
sst_word_t   precision_pages   [$];
sst_pt_space precision_owner   [$];
bit          precision_global  [$];
int unsigned precision_checks;

function automatic sst_word_t precision_free_gpa(sst_pt_vm vm);
  sst_word_t gpa;
  repeat (64) begin
    gpa = builder.random_va(vm.g_space, LEVEL_2M);
    if (builder.range_free(vm.g_space, gpa, LEVEL_2M)) return gpa;
  end
  $fatal(1, "fence_type_precision: no free 2 MiB guest-physical range");
  return '0;
endfunction

function automatic void precision_space(sst_pt_space space, sst_word_t base, bit with_global);
  sst_word_t gpa;
  int unsigned pages[$];
  pages = '{0, 1, PRECISION_CONTROL, PRECISION_PROBE};
  if (with_global) pages.push_back(PRECISION_GLOBAL);
  if (space.kind == SPACE_GUEST && space.mode == MODE_BARE) base = precision_free_gpa(space.vm);
  gpa = (space.kind == SPACE_GUEST && space.mode != MODE_BARE) ? precision_free_gpa(space.vm) : '0;
  foreach (pages[p]) begin
    sst_word_t offset;
    bit [7:0]  flags;
    offset = sst_word_t'(pages[p]) << PAGE_SHIFT;
    flags  = (pages[p] == PRECISION_GLOBAL) ? (FLAGS_RWX_AD | FLAG_G) : FLAGS_RWX_AD;
    case (space.kind)
      SPACE_HOST: void'(builder.map(space, base + offset, builder.random_ppn(LEVEL_4K), LEVEL_4K, flags));
      default: begin
        if (space.mode == MODE_BARE) begin
          void'(builder.map(space.vm.g_space, base + offset, builder.random_ppn(LEVEL_4K), LEVEL_4K, FLAGS_URWX_AD));
        end else begin
          void'(builder.map(space, base + offset, sst_ppn_t'((gpa + offset) >> PAGE_SHIFT), LEVEL_4K, flags));
          void'(builder.map(space.vm.g_space, gpa + offset, builder.random_ppn(LEVEL_4K), LEVEL_4K, FLAGS_URWX_AD));
        end
      end
    endcase
    if (pages[p] != PRECISION_CONTROL && pages[p] != PRECISION_PROBE) begin
      precision_pages.push_back(base + offset);
      precision_owner.push_back(space);
      precision_global.push_back(pages[p] == PRECISION_GLOBAL);
    end
  end
  precision_spaces.push_back(space);
  precision_base.push_back(base);
endfunction

function automatic bit precision_same_page(sst_word_t va, sst_word_t addr);
  return va[VA_W-1:PAGE_SHIFT] == addr[VA_W-1:PAGE_SHIFT];
endfunction

// Interface specification, fence request and messages and node actions: the
// L1s and slices must keep every translation outside the type's match. The
// GPA type may clear all of its VMID there, and a G-stage-only translation
// has no first-stage leaf, so no promise is taken for either.
function automatic bit precision_keeps_entry(sst_fence_t fence, sst_pt_space space, sst_word_t va, bit global);
  bit              virt;
  bit [VMID_W-1:0] vmid;
  bit              scope;
  virt  = space.kind != SPACE_HOST;
  vmid  = virt ? space.vm.vmid : '0;
  scope = fence.virt ? (virt && vmid == fence.vmid) : !virt;
  case (fence.kind)
    FENCE_G_GPA:  return !virt || (!fence.all_vmids && vmid != fence.vmid);
    FENCE_G_VMID: return !virt || vmid != fence.vmid;
    FENCE_G_ALL:  return !virt;
    default: ;
  endcase
  if (!scope) return 1'b1;
  if (space.mode == MODE_BARE) return 1'b0;
  case (fence.kind)
    FENCE_VS_VA_ASID: return global || space.asid != fence.asid || !precision_same_page(va, fence.addr);
    FENCE_VS_ASID:    return global || space.asid != fence.asid;
    FENCE_VS_VA:      return !precision_same_page(va, fence.addr);
    default:          return 1'b0;
  endcase
endfunction

// The translations that the fence must remove: those it matches exactly,
// and for the GPA type the guest page whose data page is at the address
function automatic bit precision_covers_entry(sst_fence_t fence, sst_pt_space space, sst_word_t va, bit global);
  bit              virt;
  bit [VMID_W-1:0] vmid;
  bit              scope;
  virt  = space.kind != SPACE_HOST;
  vmid  = virt ? space.vm.vmid : '0;
  scope = fence.virt ? (virt && vmid == fence.vmid) : !virt;
  case (fence.kind)
    FENCE_G_GPA: begin
      if (!virt || space.mode == MODE_BARE || !(fence.all_vmids || vmid == fence.vmid)) return 1'b0;
      return (sst_word_t'(sst_pte_ppn(builder.read_pte(space, va, LEVEL_4K))) << PAGE_SHIFT) == fence.addr;
    end
    FENCE_G_VMID: return virt && vmid == fence.vmid;
    FENCE_G_ALL:  return virt;
    default: ;
  endcase
  if (!scope || space.mode == MODE_BARE) return 1'b0;
  case (fence.kind)
    FENCE_VS_VA_ASID: return !global && space.asid == fence.asid && precision_same_page(va, fence.addr);
    FENCE_VS_ASID:    return !global && space.asid == fence.asid;
    FENCE_VS_VA:      return precision_same_page(va, fence.addr);
    default:          return 1'b1;
  endcase
endfunction

// Walk caches, by the invalidation table of the walk caches. The table
// pointers of the test are never global. The GPA fence names a data page,
// so no guest page-table page entry holds it.
function automatic bit precision_keeps_vs_cache(sst_fence_t fence, sst_pt_space space);
  bit              virt;
  bit [VMID_W-1:0] vmid;
  bit              scope;
  virt  = space.kind != SPACE_HOST;
  vmid  = virt ? space.vm.vmid : '0;
  scope = fence.virt ? (virt && vmid == fence.vmid) : !virt;
  case (fence.kind)
    FENCE_VS_ASID: return !scope || space.asid != fence.asid;
    FENCE_VS_ALL:  return !scope;
    FENCE_G_GPA:   return !virt || (!fence.all_vmids && vmid != fence.vmid);
    FENCE_G_VMID:  return !virt || vmid != fence.vmid;
    FENCE_G_ALL:   return !virt;
    default:       return 1'b1;
  endcase
endfunction

function automatic bit precision_keeps_g_caches(sst_fence_t fence, sst_pt_space space);
  if (space.kind == SPACE_HOST) return 1'b1;
  case (fence.kind)
    FENCE_G_VMID: return space.vm.vmid != fence.vmid;
    FENCE_G_ALL:  return 1'b0;
    default:      return 1'b1;
  endcase
endfunction

// One load on one port, answered alone, with its status and its AXI reads
task automatic precision_probe(input int unsigned core, input sst_pt_space space, input sst_word_t va,
                               output sst_lookup_status_e status, output longint reads);
  longint      reads_before;
  int unsigned finished_before;
  reads_before    = env.axi.reads;
  finished_before = env.finished.size();
  env.push(core, PORT_DATA, load_of(space, va));
  drain(3000);
  reads  = env.axi.reads - reads_before;
  status = (env.finished.size() > finished_before) ? env.finished[$].status : LOOKUP_RETRY;
endtask

function automatic string precision_where(sst_fence_t fence, sst_pt_space space, sst_word_t va);
  return $sformatf("%s virt %0b vmid %h asid %h addr %h all_vmids %0b, page %h of %s", fence.kind.name(), fence.virt,
                   fence.vmid, fence.asid, fence.addr, fence.all_vmids, va,
                   space.kind == SPACE_HOST ? $sformatf("host asid %h", space.asid) :
                   $sformatf("vmid %h asid %h s1 %s", space.vm.vmid, space.asid, space.mode.name()));
endfunction

task automatic precision_phase(sst_fence_t fence, sst_pt_vm vm);
  longint             control_reads [$];
  longint             acks_before;
  longint             reads;
  sst_lookup_status_e status;
  int unsigned        first;
  int unsigned        checks_before;
  int unsigned        kept;
  int unsigned        removed;
  sst_word_t          offset;
  string              walk_reads;

  // Empty every structure, then warm the L1s of cores 0 and 1
  env.fence_queue[N_CORES-1].push_back(make_fence(FENCE_VS_ALL, null));
  env.fence_queue[N_CORES-1].push_back(make_fence(FENCE_G_ALL, vm.g_space));
  wait_fences();
  for (int core = 0; core < int'(PRECISION_WARM_CORES); core++)
    foreach (precision_pages[p]) env.push(core, PORT_DATA, load_of(precision_owner[p], precision_pages[p]));
  drain(6000);

  // Controls: the warm copies hit, and a sibling page walks from warm caches
  first = env.finished.size();
  for (int core = 0; core < int'(PRECISION_WARM_CORES); core++)
    foreach (precision_pages[p]) env.push(core, PORT_DATA, load_of(precision_owner[p], precision_pages[p] + 64'h10));
  drain(3000);
  for (int i = first; i < env.finished.size(); i++) begin
    if (env.finished[i].status != LOOKUP_HIT)
      env.error($sformatf("fence_type_precision: before the fence, core %0d missed warm page %h in its L1",
                          env.finished[i].core, env.finished[i].req.va));
  end
  foreach (precision_spaces[s]) begin
    offset = sst_word_t'(PRECISION_CONTROL) << PAGE_SHIFT;
    precision_probe(PRECISION_COLD_CORE, precision_spaces[s], precision_base[s] + offset + 64'h20, status, reads);
    control_reads.push_back(reads);
  end

  acks_before = env.fence_acks;
  env.fence_queue[N_CORES-1].push_back(fence);
  wait_fences();
  if (env.fence_acks != acks_before + 1) env.error($sformatf("fence_type_precision: %s not acknowledged",
                                                             fence.kind.name()));
  checks_before = precision_checks;

  // L1: every kept page still hits on cores 0 and 1
  first = env.finished.size();
  kept  = 0;
  for (int core = 0; core < int'(PRECISION_WARM_CORES); core++) begin
    foreach (precision_pages[p]) begin
      if (!precision_keeps_entry(fence, precision_owner[p], precision_pages[p], precision_global[p])) continue;
      env.push(core, PORT_DATA, load_of(precision_owner[p], precision_pages[p] + 64'h30));
      kept++;
    end
  end
  drain(3000);
  for (int i = first; i < env.finished.size(); i++) begin
    sst_tb_request record;
    record = env.finished[i];
    precision_checks++;
    if (record.status != LOOKUP_HIT)
      env.error($sformatf("fence_type_precision: after %s virt %0b vmid %h asid %h addr %h all_vmids %0b, the L1 of core %0d lost a page the fence must keep, status %s: %s",
                          fence.kind.name(), fence.virt, fence.vmid, fence.asid, fence.addr, fence.all_vmids,
                          record.core, record.status.name(), env.req_string(record.req)));
  end
  if (env.finished.size() - first != kept)
    env.error($sformatf("fence_type_precision: %0d of %0d L1 probes answered", env.finished.size() - first, kept));

  // Walk caches: the page after the fence walks like its sibling before it,
  // and a guest whose VS-stage entries went still translates its table
  // pages and its final page from kept entries
  foreach (precision_spaces[s]) begin
    sst_pt_space space;
    bit          vs_kept;
    bit          g_kept;
    longint      bound;
    string       label;
    space   = precision_spaces[s];
    vs_kept = precision_keeps_vs_cache(fence, space);
    g_kept  = precision_keeps_g_caches(fence, space);
    if (space.kind == SPACE_HOST && vs_kept) begin
      bound = control_reads[s];
      label = "VS-stage cache";
    end else if (space.kind == SPACE_GUEST && space.mode == MODE_BARE && g_kept) begin
      bound = control_reads[s];
      label = "G-stage cache";
    end else if (space.kind == SPACE_GUEST && space.mode != MODE_BARE && vs_kept && g_kept) begin
      bound = control_reads[s];
      label = "VS-stage, G-stage and guest page-table caches";
    end else if (space.kind == SPACE_GUEST && space.mode != MODE_BARE && g_kept) begin
      bound = longint'(sst_mode_levels(space.mode)) + 1;
      label = "guest page-table and G-stage caches, VS-stage walk from the root";
    end else begin
      continue;
    end
    offset = sst_word_t'(PRECISION_PROBE) << PAGE_SHIFT;
    precision_probe(PRECISION_COLD_CORE, space, precision_base[s] + offset + 64'h20, status, reads);
    precision_checks++;
    walk_reads = {walk_reads, $sformatf(" %0d/%0d", reads, control_reads[s])};
    if (reads > bound)
      env.error($sformatf("fence_type_precision: %s lost entries the fence must keep (%s): %0d reads after the fence, at most %0d (%0d before it)",
                          label, precision_where(fence, space, precision_base[s] + offset), reads, bound,
                          control_reads[s]));
  end

  // Slices: core 2 never held a kept page, and finds it without a walk
  foreach (precision_pages[p]) begin
    if (!precision_keeps_entry(fence, precision_owner[p], precision_pages[p], precision_global[p])) continue;
    precision_probe(PRECISION_COLD_CORE, precision_owner[p], precision_pages[p] + 64'h40, status, reads);
    precision_checks++;
    if (status == LOOKUP_HIT)
      env.error($sformatf("fence_type_precision: core %0d hit page %h in its L1 after the cleanup fences",
                          PRECISION_COLD_CORE, precision_pages[p]));
    else if (reads != 0)
      env.error($sformatf("fence_type_precision: slice lost a page the fence must keep (%s), %0d walk reads",
                          precision_where(fence, precision_owner[p], precision_pages[p]), reads));
  end

  // The pages the fence matches are gone from the slice and from every L1.
  // The cold core goes first, because a warm core's miss would fill the
  // slice again.
  removed = 0;
  foreach (precision_pages[p]) begin
    if (!precision_covers_entry(fence, precision_owner[p], precision_pages[p], precision_global[p])) continue;
    precision_probe(PRECISION_COLD_CORE, precision_owner[p], precision_pages[p] + 64'h50, status, reads);
    precision_checks++;
    removed++;
    if (status == LOOKUP_HIT || reads == 0)
      env.error($sformatf("fence_type_precision: a page the fence matches was answered without a walk on core %0d (%s), status %s",
                          PRECISION_COLD_CORE, precision_where(fence, precision_owner[p], precision_pages[p]),
                          status.name()));
  end
  for (int core = 0; core < int'(PRECISION_WARM_CORES); core++) begin
    foreach (precision_pages[p]) begin
      if (!precision_covers_entry(fence, precision_owner[p], precision_pages[p], precision_global[p])) continue;
      precision_probe(core, precision_owner[p], precision_pages[p] + 64'h60, status, reads);
      precision_checks++;
      if (status == LOOKUP_HIT)
        env.error($sformatf("fence_type_precision: the L1 of core %0d still hits a page the fence matches (%s)", core,
                            precision_where(fence, precision_owner[p], precision_pages[p])));
    end
  end

  $display("INFO fence_type_precision: %s virt %0b all_vmids %0b, %0d checks, %0d of %0d warm pages kept, %0d removed, walk reads after/before the fence:%s",
           fence.kind.name(), fence.virt, fence.all_vmids, precision_checks - checks_before, kept / PRECISION_WARM_CORES,
           precision_pages.size(), removed, walk_reads);
  if (precision_checks == checks_before) env.error($sformatf("fence_type_precision: %s checked nothing",
                                                             fence.kind.name()));
endtask

task automatic test_fence_type_precision();
  sst_pt_vm    vm_one;
  sst_pt_vm    vm_two;
  sst_pt_space host_one;
  sst_pt_space host_two;
  sst_pt_space guest_one;
  sst_pt_space guest_other;
  sst_pt_space guest_two;
  sst_pt_space scopes [2];
  sst_word_t   base;
  sst_word_t   gpa;
  sst_fence_t  fence;
  bit [ASID_W-1:0] asid;

  if (N_CORES < PRECISION_WARM_CORES + 2) $fatal(1, "fence_type_precision: needs %0d cores", PRECISION_WARM_CORES + 2);
  env.keep_finished   = 1'b1;
  env.axi.latency_min = 1;
  env.axi.latency_max = 4;
  asid   = ASID_W'(16'h0a11);
  vm_one = builder.new_vm(MODE_SV39, VMID_W'(14'h0a21));
  vm_two = builder.new_vm(MODE_SV48, VMID_W'(14'h0a22));

  // Same ASID and VA in the host, in two VMs and in another ASID
  host_one    = builder.new_host_space(MODE_SV39, asid);
  host_two    = builder.new_host_space(MODE_SV48, asid + 1);
  guest_one   = builder.new_guest_space(vm_one, MODE_SV39, asid);
  guest_other = builder.new_guest_space(vm_one, MODE_SV48, asid + 1);
  guest_two   = builder.new_guest_space(vm_two, MODE_SV39, asid);
  base        = builder.random_va(host_one, LEVEL_2M);
  precision_space(host_one, base, 1'b1);
  precision_space(host_two, base, 1'b0);
  precision_space(guest_one, base, 1'b1);
  precision_space(guest_other, base, 1'b0);
  precision_space(guest_two, base, 1'b0);
  precision_space(builder.new_guest_space(vm_one, MODE_BARE, asid + 2), '0, 1'b0);
  precision_space(builder.new_guest_space(vm_two, MODE_BARE, asid + 2), '0, 1'b0);

  // Stage-1 types in the host and in the first VM
  scopes = '{host_one, guest_one};
  foreach (scopes[s]) begin
    precision_phase(make_fence(FENCE_VS_VA_ASID, scopes[s], base), vm_one);
    precision_phase(make_fence(FENCE_VS_VA_ASID, scopes[s], base + (sst_word_t'(PRECISION_GLOBAL) << PAGE_SHIFT)),
                    vm_one);
    precision_phase(make_fence(FENCE_VS_ASID, scopes[s]), vm_one);
    precision_phase(make_fence(FENCE_VS_VA, scopes[s], base), vm_one);
    precision_phase(make_fence(FENCE_VS_ALL, scopes[s]), vm_one);
  end

  // G-stage types on the first VM, the GPA one at a data page of the guest
  gpa   = sst_word_t'(sst_pte_ppn(builder.read_pte(guest_one, base, LEVEL_4K))) << PAGE_SHIFT;
  fence = make_fence(FENCE_G_GPA, vm_one.g_space, gpa);
  precision_phase(fence, vm_one);
  fence.all_vmids = 1'b1;
  precision_phase(fence, vm_one);
  precision_phase(make_fence(FENCE_G_VMID, vm_one.g_space), vm_one);
  precision_phase(make_fence(FENCE_G_ALL, vm_one.g_space), vm_one);
  $display("INFO fence_type_precision: %0d checks in all", precision_checks);
endtask

// ---------------------------------------------------------------------------
// ring_reserved_kind
// ---------------------------------------------------------------------------
// Kind code 7 meets warm translations in the host, in two VMs, in G-stage-only
// contexts and on global pages, which reuse the layout of fence_type_precision.
// Cores 0 and 1 hold the pages in both L1s, core 2 is the cold core that
// checks the slices after the fences, core 3 checks them before, and cores 3
// and up carry the traffic. The expected residents come from the reference
// model, which applies every other fence of the round and none of kind 7.
localparam sst_fence_kind_e RESERVED_KIND        = sst_fence_kind_e'(3'd7);
localparam int unsigned     RESERVED_WARM_CORES  = 2;
localparam int unsigned     RESERVED_COLD_CORE   = 2;
localparam int unsigned     RESERVED_WITNESS     = 3;
localparam int unsigned     RESERVED_TRAFFIC     = 3;

sst_ref_residency reserved_warm;
sst_pt_space      reserved_traffic [$];
int unsigned      reserved_checks;
int unsigned      reserved_fences;
int               reserved_worst;
int               reserved_l2_latency [$];

function automatic string reserved_where(sst_fence_t fence);
  return $sformatf("kind %0d virt %0b vmid %h asid %h addr %h all_vmids %0b", fence.kind, fence.virt, fence.vmid,
                   fence.asid, fence.addr, fence.all_vmids);
endfunction

// Operands that would match warm pages under another kind, or random bits
function automatic sst_fence_t reserved_fence(int unsigned variant);
  sst_fence_t    fence;
  sst_ref_cached entry;
  entry = reserved_warm.entries[$urandom_range(reserved_warm.entries.size() - 1)];
  fence = '0;
  case (variant % 5)
    0: ;
    1: begin
      fence.asid = entry.ctx.asid;
      fence.addr = entry.va;
    end
    2: begin
      fence.virt = 1'b1;
      fence.vmid = entry.ctx.virt ? entry.ctx.vmid : precision_spaces[2].vm.vmid;
      fence.asid = entry.ctx.asid;
      fence.addr = entry.va;
    end
    3: begin
      fence.virt      = 1'b1;
      fence.vmid      = entry.ctx.vmid;
      fence.all_vmids = 1'b1;
      fence.addr      = entry.gpa;
    end
    default: begin
      {fence.virt, fence.vmid, fence.all_vmids, fence.asid} = $urandom;
      fence.addr = {$urandom, $urandom};
    end
  endcase
  fence.kind = RESERVED_KIND;
  return fence;
endfunction

// The warm pages as model entries, in the order precision_space listed them
function automatic void reserved_model();
  reserved_warm = new();
  foreach (precision_pages[p]) begin
    sst_pt_space space;
    sst_word_t   gpa;
    space = precision_owner[p];
    gpa   = '0;
    if (space.kind == SPACE_GUEST && space.mode == MODE_BARE) gpa = precision_pages[p];
    else if (space.kind == SPACE_GUEST)
      gpa = sst_word_t'(sst_pte_ppn(builder.read_pte(space, precision_pages[p], LEVEL_4K))) << PAGE_SHIFT;
    void'(reserved_warm.add(space.ctx(), precision_pages[p], LEVEL_4K, precision_global[p], gpa, LEVEL_4K));
  end
endfunction

function automatic sst_lookup_req_t reserved_req(sst_ref_cached entry, int unsigned port, sst_word_t offset);
  return make_req(entry.va + offset, make_attr(port == PORT_INST ? ACCESS_FETCH : ACCESS_LOAD, PRIV_S), entry.ctx);
endfunction

// One lookup answered alone. A retry is not an answer, so the answer is the
// last final response other than retry, or null.
task automatic reserved_probe(input int unsigned core, input int unsigned port, input sst_lookup_req_t req,
                              output sst_tb_request answer, output longint reads);
  longint      reads_before;
  int unsigned first;
  reads_before = env.axi.reads;
  first        = env.finished.size();
  env.push(core, port, req);
  drain(3000);
  reads  = env.axi.reads - reads_before;
  answer = null;
  for (int i = first; i < env.finished.size(); i++) if (env.finished[i].status != LOOKUP_RETRY) answer = env.finished[i];
endtask

// Every page the model holds hits in both L1s of the warm cores
task automatic reserved_check_l1(string phase, sst_ref_residency expected, sst_word_t offset);
  sst_tb_request answer;
  longint        reads;
  for (int core = 0; core < int'(RESERVED_WARM_CORES); core++) begin
    for (int port = 0; port < 2; port++) begin
      foreach (expected.entries[e]) begin
        reserved_probe(core, port, reserved_req(expected.entries[e], port, offset), answer, reads);
        reserved_checks++;
        if (answer == null)
          env.error($sformatf("ring_reserved_kind: %s, core %0d %s lookup of %s got no final answer", phase, core,
                              port == PORT_INST ? "inst" : "data", expected.entries[e].sprint()));
        else if (answer.status != LOOKUP_HIT)
          env.error($sformatf("ring_reserved_kind: %s, core %0d %s L1 answered %s for %s, which the model holds",
                              phase, core, port == PORT_INST ? "inst" : "data", answer.status.name(),
                              expected.entries[e].sprint()));
      end
    end
  end
endtask

// A core whose L1 never held the pages finds each one in the slices: a miss
// completed with no memory read and within the L2 hit bound
task automatic reserved_check_l2(string phase, int unsigned core, sst_ref_residency expected, sst_word_t offset);
  sst_tb_request answer;
  longint        reads;
  int            latency;
  foreach (expected.entries[e]) begin
    reserved_probe(core, PORT_DATA, reserved_req(expected.entries[e], PORT_DATA, offset), answer, reads);
    reserved_checks++;
    if (answer == null) begin
      env.error($sformatf("ring_reserved_kind: %s, core %0d got no final answer for %s", phase, core,
                          expected.entries[e].sprint()));
      continue;
    end
    latency = int'(answer.finish_cycle - answer.accept_cycle);
    if (answer.status != LOOKUP_MISS)
      env.error($sformatf("ring_reserved_kind: %s, core %0d answered %s on the hit channel for %s, which its L1 never held",
                          phase, core, answer.status.name(), expected.entries[e].sprint()));
    else if (reads != 0)
      env.error($sformatf("ring_reserved_kind: %s, slice lost %s, which the model holds: %0d walk reads", phase,
                          expected.entries[e].sprint(), reads));
    else if (latency > l2_hit_bound())
      env.error($sformatf("ring_reserved_kind: %s, L2 hit of %s took %0d cycles, limit %0d", phase,
                          expected.entries[e].sprint(), latency, l2_hit_bound()));
    else reserved_l2_latency.push_back(latency);
  end
endtask

// Pages a fence of the round matches are gone from the warm L1s
task automatic reserved_check_removed(sst_fence_t fences[$]);
  sst_tb_request answer;
  longint        reads;
  foreach (reserved_warm.entries[e]) begin
    sst_fence_t matched[$];
    foreach (fences[f]) if (reserved_warm.must_remove(fences[f], reserved_warm.entries[e])) matched.push_back(fences[f]);
    if (matched.size() == 0) continue;
    for (int core = 0; core < int'(RESERVED_WARM_CORES); core++) begin
      reserved_probe(core, PORT_DATA, reserved_req(reserved_warm.entries[e], PORT_DATA, 64'h70), answer, reads);
      reserved_checks++;
      if (answer != null && answer.status == LOOKUP_HIT)
        env.error($sformatf("ring_reserved_kind: the L1 of core %0d still hits %s after %s", core,
                            reserved_warm.entries[e].sprint(), reserved_where(matched[0])));
    end
  end
endtask

// Every kind-7 fence since first was acknowledged within the address bound
function automatic void reserved_check_bound(string phase, int unsigned first, int unsigned expected_count);
  int worst;
  int count;
  worst = 0;
  count = 0;
  for (int i = first; i < env.fence_log.size(); i++) begin
    int latency;
    if (env.fence_log[i].fence.kind != RESERVED_KIND) continue;
    if (env.fence_log[i].ack_cycle < 0) begin
      env.error($sformatf("ring_reserved_kind: %s, fence of core %0d (%s) not acknowledged", phase,
                          env.fence_log[i].core, reserved_where(env.fence_log[i].fence)));
      continue;
    end
    count++;
    latency = int'(env.fence_log[i].ack_cycle - env.fence_log[i].request_cycle);
    if (latency > worst) worst = latency;
    if (latency > int'(ADDRESS_BOUND))
      env.error($sformatf("ring_reserved_kind: %s, fence of core %0d (%s) acknowledged %0d cycles after its request, limit %0d",
                          phase, env.fence_log[i].core, reserved_where(env.fence_log[i].fence), latency,
                          ADDRESS_BOUND));
  end
  if (count != int'(expected_count))
    env.error($sformatf("ring_reserved_kind: %s, %0d of %0d kind-7 fences acknowledged", phase, count, expected_count));
  reserved_fences += count;
  if (worst > reserved_worst) reserved_worst = worst;
  $display("INFO ring_reserved_kind: %s, %0d kind-7 fences, worst acknowledgment %0d cycles from the request", phase,
           count, worst);
endfunction

// Empties every structure, fills the warm L1s and the slices, and checks the
// warm state: L1 hits on the warm cores and slice hits on the witness core.
// The control pages then walk from warm caches on the cold core.
task automatic reserved_warm_up(string phase, output longint control_reads[$]);
  sst_tb_request answer;
  longint        reads;
  env.fence_queue[N_CORES-1].push_back(make_fence(FENCE_VS_ALL, null));
  env.fence_queue[N_CORES-1].push_back(make_fence(FENCE_G_ALL, precision_spaces[2].vm.g_space));
  wait_fences();
  for (int core = 0; core < int'(RESERVED_WARM_CORES); core++) begin
    foreach (reserved_warm.entries[e]) begin
      env.push(core, PORT_DATA, reserved_req(reserved_warm.entries[e], PORT_DATA, '0));
      env.push(core, PORT_INST, reserved_req(reserved_warm.entries[e], PORT_INST, '0));
    end
  end
  drain(6000);
  reserved_check_l1({phase, ", before the fences"}, reserved_warm, 64'h10);
  reserved_check_l2({phase, ", before the fences"}, RESERVED_WITNESS, reserved_warm, 64'h20);

  control_reads.delete();
  foreach (precision_spaces[s]) begin
    reserved_probe(RESERVED_COLD_CORE, PORT_DATA,
                   load_of(precision_spaces[s], precision_base[s] + (sst_word_t'(PRECISION_CONTROL) << PAGE_SHIFT) +
                           64'h20), answer, reads);
    control_reads.push_back(reads);
  end
endtask

// Walk caches: a sibling page walks no more than the control page did
task automatic reserved_check_walk_caches(string phase, longint control_reads[$]);
  sst_tb_request answer;
  longint        reads;
  string         line;
  line = "";
  foreach (precision_spaces[s]) begin
    reserved_probe(RESERVED_COLD_CORE, PORT_DATA,
                   load_of(precision_spaces[s], precision_base[s] + (sst_word_t'(PRECISION_PROBE) << PAGE_SHIFT) +
                           64'h20), answer, reads);
    reserved_checks++;
    line = {line, $sformatf(" %0d/%0d", reads, control_reads[s])};
    if (answer == null)
      env.error($sformatf("ring_reserved_kind: %s, walk-cache probe of space %0d got no final answer", phase, s));
    else if (reads > control_reads[s])
      env.error($sformatf("ring_reserved_kind: %s, walk caches lost entries of space %0d: %0d reads after the fences, %0d before",
                          phase, s, reads, control_reads[s]));
  end
  $display("INFO ring_reserved_kind: %s, walk reads after/before:%s", phase, line);
endtask

// Kind-7 fences alone, from one core and then from every core at once
task automatic reserved_round_quiet(int unsigned round);
  longint      control_reads[$];
  int unsigned first;
  int unsigned count;
  string       phase;
  phase = round < 5 ? $sformatf("round %0d, one issuer", round) : $sformatf("round %0d, every core", round);
  reserved_warm_up(phase, control_reads);

  first = env.fence_log.size();
  count = 0;
  if (round < 5) begin
    env.fence_queue[round % N_CORES].push_back(reserved_fence(round));
    count = 1;
  end else begin
    for (int core = 0; core < N_CORES; core++) begin
      for (int k = 0; k < 2; k++) env.fence_queue[core].push_back(reserved_fence($urandom_range(4)));
      count += 2;
    end
  end
  wait_fences();
  reserved_check_bound(phase, first, count);

  reserved_check_l1({phase, ", after the fences"}, reserved_warm, 64'h30);
  reserved_check_walk_caches(phase, control_reads);
  reserved_check_l2({phase, ", after the fences"}, RESERVED_COLD_CORE, reserved_warm, 64'h40);
endtask

// Kind-7 fences from every core under traffic, while other cores send fences
// of the other kinds that cover part of the warm pages
task automatic reserved_round_mixed(int unsigned round);
  sst_fence_kind_e  kinds[$];
  sst_fence_t       others[$];
  sst_ref_residency expected;
  longint           control_reads[$];
  longint           stop;
  longint           completed_start;
  longint           reads_start;
  int unsigned      first;
  int unsigned      count;
  string            phase;
  phase = $sformatf("round %0d, with traffic and other kinds", round);
  reserved_warm_up(phase, control_reads);

  // Three fences of other kinds, each aimed at a warm page, the first round
  // opening with a GPA fence. A draw that would leave the model under a
  // third of the warm pages is drawn again.
  kinds = '{FENCE_VS_VA_ASID, FENCE_VS_ASID, FENCE_VS_VA, FENCE_G_VMID, FENCE_VS_ALL, FENCE_G_ALL};
  kinds.shuffle();
  kinds.push_front(FENCE_G_GPA);
  if (round % 2 == 0) kinds.shuffle();
  expected = reserved_warm.copy();
  for (int k = 0; k < kinds.size() && others.size() < 3; k++) begin
    for (int attempt = 0; attempt < 8; attempt++) begin
      sst_ref_cached    target;
      sst_fence_t       fence;
      sst_ref_residency trial;
      target     = reserved_warm.entries[$urandom_range(reserved_warm.entries.size() - 1)];
      fence      = '0;
      fence.kind = kinds[k];
      if (kinds[k] inside {FENCE_G_GPA, FENCE_G_VMID, FENCE_G_ALL} && !target.ctx.virt) continue;
      fence.virt = target.ctx.virt;
      fence.vmid = target.ctx.vmid;
      fence.asid = target.ctx.asid;
      fence.addr = fence.kind == FENCE_G_GPA ? target.gpa + 64'h18 : target.va + 64'h18;
      trial = expected.copy();
      trial.apply(fence);
      if (3 * trial.entries.size() < reserved_warm.entries.size()) continue;
      others.push_back(fence);
      expected = trial;
      break;
    end
  end
  if (others.size() == 0 || expected.entries.size() == 0)
    env.error($sformatf("ring_reserved_kind: %s drew %0d other fences and keeps %0d pages", phase, others.size(),
                        expected.entries.size()));

  first           = env.fence_log.size();
  count           = 0;
  stop            = env.cycle + 1500;
  completed_start = env.completions;
  reads_start     = env.axi.reads;
  fork
    while (env.cycle < stop) begin
      for (int core = RESERVED_TRAFFIC; core < N_CORES; core++) begin
        for (int port = 0; port < 2; port++) begin
          while (env.stimulus[env.port_index(core, port)].size() < 2) begin
            sst_ref_request pick;
            if ($urandom_range(3) == 0) begin
              sst_ref_cached entry;
              entry = reserved_warm.entries[$urandom_range(reserved_warm.entries.size() - 1)];
              env.push(core, port, reserved_req(entry, port, sst_word_t'($urandom_range(255)) << 4));
            end else begin
              pick = picker.pick_in(reserved_traffic[$urandom_range(reserved_traffic.size() - 1)], port == PORT_INST);
              env.push(core, port, make_req(pick.va, pick.attr, pick.ctx));
            end
          end
        end
      end
      tick();
    end
    // About one kind-7 fence every 12 cycles, and two bursts from every core
    begin
      longint other_at[$];
      longint burst_at[2];
      foreach (others[f]) other_at.push_back(env.cycle + $urandom_range(900, 100));
      burst_at = '{env.cycle + $urandom_range(500, 100), env.cycle + $urandom_range(1100, 700)};
      while (env.cycle < stop - 200) begin
        bit burst;
        burst = env.cycle == burst_at[0] || env.cycle == burst_at[1];
        for (int core = 0; core < N_CORES; core++) begin
          if (env.fence_idle(core) && (burst || $urandom_range(12 * N_CORES - 1) == 0)) begin
            env.fence_queue[core].push_back(reserved_fence($urandom_range(4)));
            count++;
          end
        end
        foreach (others[f]) begin
          if (other_at[f] >= 0 && env.cycle >= other_at[f]) begin
            env.fence_queue[(RESERVED_TRAFFIC + f) % N_CORES].push_back(others[f]);
            other_at[f] = -1;
          end
        end
        tick();
      end
    end
  join
  $display("INFO ring_reserved_kind: %s, %0d completions and %0d memory reads in the traffic window", phase,
           env.completions - completed_start, env.axi.reads - reads_start);
  drain();
  wait_fences();
  reserved_check_bound(phase, first, count);
  foreach (others[f]) $display("INFO ring_reserved_kind: %s, other fence %s", phase, reserved_where(others[f]));
  $display("INFO ring_reserved_kind: %s, the model keeps %0d of %0d warm pages", phase, expected.entries.size(),
           reserved_warm.entries.size());

  reserved_check_l1({phase, ", after the fences"}, expected, 64'h30);
  reserved_check_l2({phase, ", after the fences"}, RESERVED_COLD_CORE, expected, 64'h40);
  reserved_check_removed(others);
endtask

task automatic test_ring_reserved_kind();
  sst_pt_vm    vm_one;
  sst_pt_vm    vm_two;
  sst_pt_vm    vm_traffic;
  sst_pt_space host_one;
  sst_pt_space guest_one;
  sst_pt_space traffic_host;
  sst_pt_space traffic_guest;
  sst_word_t   base;
  bit [ASID_W-1:0] asid;

  if (N_CORES < RESERVED_TRAFFIC + 1) $fatal(1, "ring_reserved_kind: needs %0d cores", RESERVED_TRAFFIC + 1);
  env.keep_finished   = 1'b1;
  env.axi.latency_min = 1;
  env.axi.latency_max = 4;
  asid   = ASID_W'(16'h0c11);
  vm_one = builder.new_vm(MODE_SV39, VMID_W'(14'h0c21));
  vm_two = builder.new_vm(MODE_SV48, VMID_W'(14'h0c22));

  // Same ASID and VA in the host, in two VMs and in another ASID
  host_one  = builder.new_host_space(MODE_SV39, asid);
  guest_one = builder.new_guest_space(vm_one, MODE_SV39, asid);
  base      = builder.random_va(host_one, LEVEL_2M);
  precision_space(host_one, base, 1'b1);
  precision_space(builder.new_host_space(MODE_SV48, asid + 1), base, 1'b0);
  precision_space(guest_one, base, 1'b1);
  precision_space(builder.new_guest_space(vm_one, MODE_SV48, asid + 1), base, 1'b0);
  precision_space(builder.new_guest_space(vm_two, MODE_SV39, asid), base, 1'b0);
  precision_space(builder.new_guest_space(vm_one, MODE_BARE, asid + 2), '0, 1'b0);
  precision_space(builder.new_guest_space(vm_two, MODE_BARE, asid + 2), '0, 1'b0);
  reserved_model();

  // Traffic has superpage first-stage leaves only, which the slices keep
  // apart from the 4 KiB warm pages, and no global pages
  traffic_host  = builder.new_host_space(MODE_SV48, ASID_W'(16'h0c31));
  vm_traffic    = builder.new_vm(MODE_SV39, VMID_W'(14'h0c32));
  traffic_guest = builder.new_guest_space(vm_traffic, MODE_SV39, ASID_W'(16'h0c33));
  for (int p = 0; p < 6; p++) begin
    void'(builder.map_random(traffic_host, p % 3 == 2 ? LEVEL_1G : LEVEL_2M, random_flags(1'b0)));
    void'(builder.map_guest(traffic_guest, builder.random_va(traffic_guest, LEVEL_2M), LEVEL_2M, random_flags(1'b0),
                            LEVEL_2M, FLAGS_URWX_AD, 1));
  end
  reserved_traffic = '{traffic_host, traffic_guest};

  for (int round = 0; round < 7; round++) reserved_round_quiet(round);
  for (int round = 7; round < 9; round++) reserved_round_mixed(round);

  $display("MEASURE make test: ring_reserved_kind, worst kind-7 acknowledgment %0d cycles from the request over %0d fences (limit %0d)",
           reserved_worst, reserved_fences, ADDRESS_BOUND);
  $display("MEASURE make test: ring_reserved_kind, L2 hits of kept pages worst %0d cycles over %0d (limit %0d)",
           max_of(reserved_l2_latency), reserved_l2_latency.size(), l2_hit_bound());
  $display("INFO ring_reserved_kind: %0d checks in all", reserved_checks);
  if (reserved_checks == 0) env.error("ring_reserved_kind: checked nothing");
endtask

// ---------------------------------------------------------------------------
// ring_uncovered_fence_stream
// ---------------------------------------------------------------------------
// The last core sits alone in shootdown domain 1 and loads one fresh guest
// page at a time with the walk caches off, so every load is a full nested
// walk. Core 0 fences back to back from domain 0 with kinds that cannot cover
// those walks, one of them of the loads' own ASID at a far address, and the
// loads must keep completing as they do with no fences.
// A last stream covers the walks, and there the loads need only come back
// once it stops.
localparam int unsigned STREAM_BASELINE_LOADS = 4;
localparam int unsigned STREAM_CYCLES         = 3000;
localparam int unsigned STREAM_COVERED_CYCLES = 1000;
localparam int unsigned STREAM_READ_LATENCY   = 8;
localparam int unsigned STREAM_PAGES          = 128;

sst_pt_space stream_space;
sst_word_t   stream_pages [$];
int          stream_reads [$];
int unsigned stream_next;
int          stream_baseline;
int          stream_walk;

function automatic int unsigned stream_index();
  return env.port_index(N_CORES - 1, PORT_DATA);
endfunction

function automatic bit stream_port_idle();
  int unsigned index;
  index = stream_index();
  if (env.stimulus[index].size() != 0 || env.retry_queue[index].size() != 0 || env.presented[index]) return 1'b0;
  for (int t = 0; t < N_TAGS; t++) if (env.outstanding[index][t] != null) return 1'b0;
  return 1'b1;
endfunction

function automatic void stream_push();
  sst_lookup_req_t req;
  if (stream_next >= stream_pages.size()) begin
    env.error("ring_uncovered_fence_stream: ran out of mapped pages");
    return;
  end
  req = load_of(stream_space, stream_pages[stream_next] + sst_word_t'(8 * (stream_next % 512)));
  stream_reads.push_back(expect_now(req).reads.size());
  env.push(N_CORES - 1, PORT_DATA, req);
  stream_next++;
endfunction

// Fences of one kind from core 0, each presented in the cycle after the
// previous acknowledgment, beside the loads of the last core
task automatic stream_phase(input string label, input bit covering, input sst_fence_t fence,
                            input int unsigned cycles);
  int unsigned first_finished;
  int unsigned first_fence;
  int unsigned index;
  longint      stop;
  int          loads;
  int          worst;
  int          fences;
  int          fence_worst;
  longint      reads_sum;
  int          required;

  index          = stream_index();
  first_finished = env.finished.size();
  first_fence    = env.fence_log.size();
  stop           = env.cycle + cycles;
  while (env.cycle < stop) begin
    if (env.fence_queue[0].size() == 0) env.fence_queue[0].push_back(fence);
    if (stream_port_idle()) stream_push();
    tick();
  end

  // A covered load may be dropped and walked again after the retire of the
  // fence in flight and of one more that may already be queued
  drain(covering ? 2 * ADDRESS_BOUND + stream_walk : DRAIN_CYCLES);
  wait_fences();

  loads     = 0;
  worst     = 0;
  reads_sum = 0;
  for (int i = first_finished; i < env.finished.size(); i++) begin
    sst_tb_request record;
    int            latency;
    record = env.finished[i];
    if (env.port_index(record.core, record.port) != index || record.status == LOOKUP_RETRY) continue;
    latency = int'(record.finish_cycle - record.accept_cycle);
    if (latency > worst) worst = latency;
    if (record.finish_cycle < stop) begin
      loads++;
      reads_sum += record.reads_at_answer - record.reads_at_accept;
    end
    if (!covering && latency > stream_walk)
      env.error($sformatf("ring_uncovered_fence_stream: %s, load of %h accepted at %0d completed after %0d cycles, bound %0d",
                          label, record.req.va, record.accept_cycle, latency, stream_walk));
  end
  fence_worst = worst_fence_latency(first_fence, fences);

  $display("MEASURE make test: ring_uncovered_fence_stream, %s: %0d loads completed in %0d cycles, worst load %0d cycles (bound %0d), %0d reads per completed load, %0d fences, worst acknowledgment %0d cycles (limit %0d)",
           label, loads, cycles, worst, stream_walk, loads ? int'(reads_sum / loads) : 0, fences, fence_worst,
           ADDRESS_BOUND);

  if (fences == 0) env.error($sformatf("ring_uncovered_fence_stream: %s, no fence was acknowledged", label));
  if (fence_worst > int'(ADDRESS_BOUND))
    env.error($sformatf("ring_uncovered_fence_stream: %s, acknowledgment after %0d cycles, limit %0d", label,
                        fence_worst, ADDRESS_BOUND));

  // Back to back within the bound gives at least one fence per bound
  if (fences < int'(cycles / (ADDRESS_BOUND + 1)))
    env.error($sformatf("ring_uncovered_fence_stream: %s, only %0d fences in %0d cycles", label, fences, cycles));
  if (covering) return;

  // A fence that covers none of the walks leaves them as fast as with no
  // fences. The floor allows a quarter more per load than the baseline for
  // slice lookups that the fences take.
  required = int'(cycles) / (stream_baseline + stream_baseline / 4);
  if (loads < required)
    env.error($sformatf("ring_uncovered_fence_stream: %s, %0d loads completed in %0d cycles, at least %0d required",
                        label, loads, cycles, required));
endtask

task automatic test_ring_uncovered_fence_stream();
  sst_pt_vm    vm;
  sst_word_t   base;
  int unsigned numbers[];
  bit [31:0]   ctrl;
  int          walk_reads;
  sst_fence_t  fence;

  header_load();
  env.keep_finished     = 1'b1;
  env.axi.latency_min   = STREAM_READ_LATENCY;
  env.axi.latency_max   = STREAM_READ_LATENCY;
  env.axi.ready_percent = 100;

  // L2, hardware A/D and logging on, the three walk caches off
  ctrl = '0;
  ctrl = field_put("CTRL", "L2_EN", ctrl, 1);
  ctrl = field_put("CTRL", "HW_AD_EN", ctrl, 1);
  ctrl = field_put("CTRL", "LOG_EN", ctrl, 1);
  reg_write("CTRL", ctrl);
  numbers = new[N_CORES];
  for (int core = 0; core < N_CORES; core++) numbers[core] = (core == N_CORES - 1) ? 1 : 0;
  domain_write(numbers);

  vm           = builder.new_vm(MODE_SV48, VMID_W'(14'h0031));
  stream_space = builder.new_guest_space(vm, MODE_SV48, ASID_W'(16'h0032));
  base         = builder.random_va(stream_space, LEVEL_2M);
  for (int p = 0; p < STREAM_PAGES; p++) begin
    sst_pt_mapping mapping;
    mapping = builder.map_guest(stream_space, base + (sst_word_t'(p) << PAGE_SHIFT), LEVEL_4K, FLAGS_RW_AD,
                                LEVEL_4K, FLAGS_URW_AD, 1);
    if (mapping == null) $fatal(1, "ring_uncovered_fence_stream: no guest-physical page for page %0d", p);
    stream_pages.push_back(mapping.va);
  end

  // Every VS-stage level reads its PTE after a G-stage walk of its table
  // page, and the guest-physical page is walked last
  walk_reads = (sst_mode_levels(MODE_SV48) + 1) * sst_mode_levels(MODE_SV48) + sst_mode_levels(MODE_SV48);

  // No fences: the walk time that bounds every later load
  stream_baseline = 0;
  for (int k = 0; k < STREAM_BASELINE_LOADS; k++) begin
    sst_tb_request record;
    int            latency;
    stream_push();
    drain(4000);
    record  = env.finished[$];
    latency = int'(record.finish_cycle - record.accept_cycle);
    if (latency > stream_baseline) stream_baseline = latency;
    if (stream_reads[k] != walk_reads)
      env.error($sformatf("ring_uncovered_fence_stream: the model walks page %0d with %0d reads, expected %0d", k,
                          stream_reads[k], walk_reads));
    if (record.reads_at_answer - record.reads_at_accept != stream_reads[k])
      env.error($sformatf("ring_uncovered_fence_stream: load %0d made %0d memory reads, the model %0d", k,
                          record.reads_at_answer - record.reads_at_accept, stream_reads[k]));
  end

  // Each read waits for the one before it
  if (stream_baseline < walk_reads * int'(STREAM_READ_LATENCY))
    env.error($sformatf("ring_uncovered_fence_stream: a walk of %0d reads at %0d cycles took only %0d cycles",
                        walk_reads, STREAM_READ_LATENCY, stream_baseline));
  stream_walk = 2 * stream_baseline;
  $display("MEASURE make test: ring_uncovered_fence_stream, no fences: %0d loads, worst %0d cycles, %0d reads each, bound per load %0d cycles",
           STREAM_BASELINE_LOADS, stream_baseline, walk_reads, stream_walk);

  fence      = make_fence(FENCE_G_VMID, null);
  fence.virt = 1'b1;
  fence.vmid = VMID_W'(14'h03ff);
  stream_phase("FENCE_G_VMID of VMID 0x3ff", 1'b0, fence, STREAM_CYCLES);

  fence      = make_fence(FENCE_VS_VA_ASID, null, base);
  fence.asid = ASID_W'(16'h0099);
  stream_phase("host FENCE_VS_VA_ASID of ASID 0x99", 1'b0, fence, STREAM_CYCLES);

  fence = make_fence(FENCE_VS_ALL, null);
  stream_phase("host FENCE_VS_ALL", 1'b0, fence, STREAM_CYCLES);

  // The loads' own ASID, at an address in another 512 GiB range, which no
  // leaf of theirs can hold
  fence = make_fence(FENCE_VS_VA_ASID, stream_space, base ^ (sst_word_t'(1) << 39));
  stream_phase("FENCE_VS_VA_ASID of the loads' ASID 0x32 in another 512 GiB range", 1'b0, fence, STREAM_CYCLES);

  fence = make_fence(FENCE_G_VMID, vm.g_space);
  stream_phase("FENCE_G_VMID of the loads' VMID 0x31", 1'b1, fence, STREAM_COVERED_CYCLES);
endtask
