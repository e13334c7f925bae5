// =============================================================================
// sst_tb_tests.sv : top-level test programs
// =============================================================================

module sst_tb_tests
  import sst_pkg::*;
  import sst_ref_pkg::*;
  import sst_tb_pkg::*;
#(
  parameter int unsigned N_CORES   = 16,
  parameter int unsigned N_SLICES  = 4,
  parameter int unsigned N_WALKERS = 8
) (
  input  logic clk,
  output logic rst_n
);

  // ---------------------------------------------------------------------------
  // World
  // ---------------------------------------------------------------------------
  localparam sst_pa_t     TABLE_BASE   = 56'h0000_4000_0000;
  localparam sst_pa_t     TABLE_BYTES  = 56'h0000_0400_0000;
  localparam int unsigned DRAIN_CYCLES = 20000;

  // L2 hit latency on an idle crossbar, also for a miss sent from an L1 hit
  // that failed G-stage permission or found D clear
  localparam int L2_HIT_IDLE = 6;

  localparam bit [7:0] FLAGS_RO        = FLAG_V | FLAG_R | FLAG_A;
  localparam bit [7:0] FLAGS_COW       = FLAG_V | FLAG_R | FLAG_X | FLAG_A;
  localparam bit [7:0] FLAGS_D_CLEAR   = FLAG_V | FLAG_R | FLAG_W | FLAG_A;
  localparam bit [7:0] FLAGS_AD_CLEAR  = FLAG_V | FLAG_R | FLAG_W | FLAG_X;
  localparam bit [7:0] FLAGS_X_ONLY    = FLAG_V | FLAG_X | FLAG_A;
  localparam bit [7:0] FLAGS_G_NO_READ = FLAG_V | FLAG_X | FLAG_U | FLAG_A | FLAG_D;

  string         test_name;
  int unsigned   seed;
  sst_pt_builder builder;
  sst_ref_picker picker;
  sst_pt_space   host_spaces[$];
  sst_pt_space   guest_spaces[$];
  sst_pt_space   traffic_spaces[$];

  // hang guard limit, raised by the tests that need more cycles
  longint        cycle_limit;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic tick(int unsigned cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic sst_attr_t make_attr(sst_access_e access, sst_priv_e priv, bit sum = 1'b0, bit mxr = 1'b0,
                                          bit s1_pbmte = 1'b1, bit g_pbmte = 1'b1);
    sst_attr_t attr;
    attr.access   = access;
    attr.priv     = priv;
    attr.s1_sum   = sum;
    attr.s1_mxr   = mxr;
    attr.g_mxr    = 1'b0;
    attr.s1_pbmte = s1_pbmte;
    attr.g_pbmte  = g_pbmte;
    return attr;
  endfunction

  function automatic sst_lookup_req_t make_req(sst_word_t va, sst_attr_t attr, sst_ctx_t ctx);
    sst_lookup_req_t req;
    req      = '0;
    req.va   = va;
    req.attr = attr;
    req.ctx  = ctx;
    return req;
  endfunction

  function automatic bit [7:0] random_flags(bit global_allowed);
    bit [7:0] choices[$];
    bit [7:0] flags;
    choices = '{FLAGS_RWX_AD, FLAGS_RW_AD, FLAGS_URWX_AD, FLAGS_URW_AD, FLAGS_RO, FLAGS_COW, FLAGS_D_CLEAR,
                FLAGS_AD_CLEAR, FLAGS_X_ONLY, FLAGS_RWX_AD, FLAGS_URWX_AD};
    flags   = choices[$urandom_range(choices.size() - 1)];
    if (global_allowed && $urandom_range(7) == 0) flags |= FLAG_G;
    return flags;
  endfunction

  // L2 hit under any traffic: idle path, slice arbiter wait and L1 drain
  function automatic int l2_hit_bound();
    return L2_HIT_IDLE + (2 * int'(N_CORES) - 1) + 3;
  endfunction

  function automatic sst_word_t offset_in(sst_pt_mapping mapping);
    return sst_word_t'($urandom) % sst_page_bytes(mapping.level);
  endfunction

  // Share of NAPOT 4 KiB draws, and of NC or IO leaves and guest table pages,
  // in the random traffic spaces
  int unsigned traffic_napot_pct = 0;
  int unsigned traffic_pbmt_pct  = 0;

  function automatic sst_pbmt_e random_pbmt(int unsigned percent);
    if (percent == 0 || $urandom_range(99) >= percent) return PBMT_PMA;
    return $urandom_range(1) ? PBMT_NC : PBMT_IO;
  endfunction

  // Many address spaces, every page size, global, copy-on-write and D-clear pages
  function automatic void build_host_spaces(int unsigned count, int unsigned pages, int unsigned asid_base = 'h100);
    builder.napot_pct = traffic_napot_pct;
    builder.pbmt_pct  = traffic_pbmt_pct;
    for (int s = 0; s < count; s++) begin
      sst_pt_space space;
      space = builder.new_host_space((s % 2) ? MODE_SV48 : MODE_SV39, ASID_W'(asid_base + s));
      for (int p = 0; p < pages; p++) begin
        sst_pt_mapping mapping;
        mapping = builder.map_random(space, LEVEL_4K, random_flags(1'b1));

        // some pages of every space are NC and IO whatever the draw
        if (mapping != null && traffic_pbmt_pct != 0 && p % 8 inside {1, 2})
          builder.set_pbmt(space, mapping.va, LEVEL_4K, p % 8 == 1 ? PBMT_NC : PBMT_IO);
      end
      for (int p = 0; p < 3; p++) void'(builder.map_random(space, LEVEL_2M, random_flags(1'b1)));
      void'(builder.map_random(space, LEVEL_1G, random_flags(1'b0)));
      if (space.mode == MODE_SV48) void'(builder.map_random(space, LEVEL_512G, random_flags(1'b0)));
      host_spaces.push_back(space);
    end
    builder.napot_pct = 0;
    builder.pbmt_pct  = 0;
  endfunction

  function automatic void build_guest_spaces(int unsigned vm_count, int unsigned pages);
    for (int v = 0; v < vm_count; v++) begin
      sst_pt_vm vm;
      vm = builder.new_vm((v % 2) ? MODE_SV48 : MODE_SV39, VMID_W'(14'h0040 + v));
      for (int s = 0; s < 3; s++) begin
        sst_pt_space space;
        sst_mode_e   mode;
        mode  = (s == 2) ? MODE_BARE : ((s + v) % 2) ? MODE_SV48 : MODE_SV39;
        space = builder.new_guest_space(vm, mode, ASID_W'(16'h0200 + s));
        for (int p = 0; p < pages; p++) begin
          sst_level_e s1_level;
          sst_level_e g_level;
          bit         s1_napot;
          bit         g_napot;
          sst_pbmt_e  s1_pbmt;
          sst_pbmt_e  g_pbmt;
          s1_level = ($urandom_range(5) == 0) ? LEVEL_2M : LEVEL_4K;
          g_level  = ($urandom_range(3) == 0) ? LEVEL_2M : LEVEL_4K;
          s1_napot = traffic_napot_pct != 0 && s1_level == LEVEL_4K && $urandom_range(99) < traffic_napot_pct;
          g_napot  = traffic_napot_pct != 0 && g_level == LEVEL_4K && $urandom_range(99) < traffic_napot_pct;

          // some pages of every space get NC and IO table pages, so that
          // walks meet both types whatever the draw
          if (traffic_pbmt_pct != 0 && p % 6 inside {1, 2}) builder.guest_table_g_pbmt = p % 6 == 1 ? PBMT_NC : PBMT_IO;
          else builder.guest_table_g_pbmt = random_pbmt(traffic_pbmt_pct / 2);
          s1_pbmt = random_pbmt(traffic_pbmt_pct);
          g_pbmt  = random_pbmt(traffic_pbmt_pct);
          if (traffic_pbmt_pct != 0 && p % 6 == 3) s1_pbmt = PBMT_NC;
          if (traffic_pbmt_pct != 0 && p % 6 == 4) g_pbmt = PBMT_IO;
          void'(builder.map_guest(space, builder.random_va(space, s1_level), s1_level, random_flags(1'b1),
                                  g_level, ($urandom_range(5) == 0) ? FLAGS_URW_AD : FLAGS_URWX_AD,
                                  (s1_level > g_level) ? 4 : 1, s1_napot, g_napot, s1_pbmt, g_pbmt));
        end
        builder.guest_table_g_pbmt = PBMT_PMA;
        guest_spaces.push_back(space);
      end
    end
  endfunction

  function automatic sst_lookup_req_t pick_request(bit instruction);
    sst_ref_request pick;
    sst_pt_space    space;
    space = traffic_spaces[$urandom_range(traffic_spaces.size() - 1)];
    pick  = picker.pick_in(space, instruction);
    return make_req(pick.va, pick.attr, pick.ctx);
  endfunction

  // ---------------------------------------------------------------------------
  // Locality
  // ---------------------------------------------------------------------------
  // Each port re-touches a small working set. Calm phases mostly hit it, and
  // short miss storms draw fresh pages.
  sst_lookup_req_t working_set [N_PORTS][$];
  bit              working_napot [N_PORTS][$];
  int unsigned     working_size      = 6;
  int unsigned     hot_percent_calm  = 96;
  int unsigned     hot_percent_storm = 15;
  int unsigned     calm_cycles_min   = 300;
  int unsigned     calm_cycles_max   = 700;
  int unsigned     storm_cycles_min  = 40;
  int unsigned     storm_cycles_max  = 140;
  int unsigned     hot_percent       = 96;
  longint          phase_end;
  bit              storm;

  function automatic void next_phase();
    storm       = !storm;
    hot_percent = storm ? hot_percent_storm : hot_percent_calm;
    phase_end   = env.cycle + (storm ? $urandom_range(storm_cycles_max, storm_cycles_min)
                                     : $urandom_range(calm_cycles_max, calm_cycles_min));
  endfunction

  function automatic sst_lookup_req_t pick_local(int unsigned core, int unsigned port);
    int unsigned     index;
    sst_lookup_req_t req;
    index = env.port_index(core, port);
    if (working_set[index].size() != 0 && $urandom_range(99) < hot_percent) begin
      int unsigned slot;
      slot                 = $urandom_range(working_set[index].size() - 1);
      req                  = working_set[index][slot];
      req.va[OFFSET_W-1:0] = OFFSET_W'($urandom) & (port == PORT_INST ? 12'hffc : 12'hff8);

      // another page of a 64 KiB region, and the enables drawn again
      if (working_napot[index][slot] && $urandom_range(1)) req.va[OFFSET_W+:NAPOT_BITS] = NAPOT_BITS'($urandom);
      if (traffic_pbmt_pct != 0 && $urandom_range(3) == 0) begin
        req.attr.s1_pbmte = $urandom_range(1);
        req.attr.g_pbmte  = $urandom_range(1);
      end
      return req;
    end
    req = pick_request(port == PORT_INST);
    if (working_set[index].size() < working_size) begin
      working_set[index].push_back(req);
      working_napot[index].push_back(traffic_napot_pct != 0 && expect_now(req).napot);
    end else begin
      int unsigned slot;
      slot                       = $urandom_range(working_size - 1);
      working_set[index][slot]   = req;
      working_napot[index][slot] = traffic_napot_pct != 0 && expect_now(req).napot;
    end
    return req;
  endfunction

  // Keeps every port's queue topped up for the given number of cycles
  task automatic feed_random(int unsigned cycles, int unsigned depth = 2);
    env.miss_limit = L1_MISS;
    repeat (cycles) begin
      if (env.cycle >= phase_end) next_phase();
      for (int core = 0; core < N_CORES; core++) begin
        for (int port = 0; port < 2; port++) begin
          while (env.stimulus[env.port_index(core, port)].size() < depth) env.push(core, port, pick_local(core, port));
        end
      end
      tick();
    end
  endtask

  task automatic drain(int unsigned limit = DRAIN_CYCLES);
    int unsigned waited;
    waited = 0;
    while (env.live_count() != 0 && waited < limit) begin
      tick();
      waited++;
    end
    if (env.live_count() != 0) begin
      env.error($sformatf("%0d requests still without a final response after %0d cycles", env.live_count(),
                          limit));
      env.dump_outstanding();
    end
  endtask

  task automatic reset_block(int unsigned cycles);
    rst_n = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  function automatic sst_ref_result expect_now(sst_lookup_req_t req);
    return env.expect_of(req);
  endfunction

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic int min_of(int values[$]);
    int result;
    result = values.size() ? values[0] : -1;
    foreach (values[i]) if (values[i] < result) result = values[i];
    return result;
  endfunction

  function automatic int max_of(int values[$]);
    int result;
    result = 0;
    foreach (values[i]) if (values[i] > result) result = values[i];
    return result;
  endfunction

  function automatic void histogram(string label, int values[$]);
    int counts[int];
    string line;
    foreach (values[i]) begin
      int bin;
      bin = (values[i] / 4) * 4;
      if (!counts.exists(bin)) counts[bin] = 0;
      counts[bin]++;
    end
    line = "";
    foreach (counts[bin]) line = {line, $sformatf(" %0d-%0d:%0d", bin, bin + 3, counts[bin])};
    $display("MEASURE make test: %s histogram (cycles:count)%s", label, line);
  endfunction

  task automatic finish();
    $display("STATS %s: accepted %0d hits %0d misses %0d completions %0d faults %0d retries %0d",
             test_name, env.accepted, env.hits, env.misses, env.completions, env.faults, env.retries);
    $display("STATS %s: axi reads %0d writes %0d exclusive reads %0d exclusive fails %0d errors injected %0d",
             test_name, env.axi.reads, env.axi.writes, env.axi.exclusive_reads, env.axi.exclusive_fails,
             env.axi.errors_injected);
    $display("STATS %s: access faults accepted %0d, translations checked for A/D %0d", test_name,
             env.access_faults, env.ad_checks);
    if (env.accepted != 0 && env.completions != 0) begin
      $display("STATS %s: l1 hit rate %0.1f%%, l2 hit share %0.1f%% (completions within %0d cycles), retry share %0.1f%%",
               test_name, 100.0 * real'(env.hits) / real'(env.accepted),
               100.0 * real'(env.fast_completions) / real'(env.completions), env.fast_limit,
               100.0 * real'(env.retries) / real'(env.accepted));
      $display("STATS %s: completion latency mean %0.1f worst %0d cycles, stale answers before their fence %0d",
               test_name, real'(env.completion_cycles) / real'(env.completions), env.completion_worst,
               env.stale_before_ack);
    end
    $display("STATS %s: channel rules on %0d hits, %0d entry faults, %0d address faults, %0d misses, %0d retries, %0d completions",
             test_name, env.channel_hits, env.channel_entry_faults, env.channel_address_faults, env.channel_misses,
             env.channel_retries, env.channel_completions);
    $display("STATS %s: first access after reset checked for %0d walkers, last reset %0d of %0d", test_name,
             env.axi.first_id_checks, env.axi.first_walkers, N_WALKERS);
    $display("STATS %s: answers 64 KiB %0d, 4 KiB piece of 64 KiB %0d, on the A/D of another NAPOT PTE %0d, type PMA %0d NC %0d IO %0d, requests to NC leaves %0d IO leaves %0d",
             test_name, env.napot_answers, env.napot_piece_answers, env.napot_region_ad_answers,
             env.type_answers[PBMT_PMA], env.type_answers[PBMT_NC], env.type_answers[PBMT_IO],
             env.typed_requests[PBMT_NC], env.typed_requests[PBMT_IO]);
    $display("STATS %s: AxCACHE checked on reads PMA %0d NC %0d IO %0d, writes PMA %0d NC %0d IO %0d, older page type %0d",
             test_name, env.cache_checks[0][PBMT_PMA], env.cache_checks[0][PBMT_NC], env.cache_checks[0][PBMT_IO],
             env.cache_checks[1][PBMT_PMA], env.cache_checks[1][PBMT_NC], env.cache_checks[1][PBMT_IO],
             env.cache_reverted);
    if (env.errors != 0) $fatal(1, "RESULT: FAIL %s with %0d errors", test_name, env.errors);
    $display("RESULT: PASS %s", test_name);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  // The random traffic must have reached 64 KiB pages and both non-PMA types
  function automatic void traffic_reached_features(bit typed_tables);
    if (env.napot_answers + env.napot_piece_answers == 0)
      env.error($sformatf("%s: no translation of a 64 KiB page was answered", test_name));
    if (env.type_answers[PBMT_NC] + env.type_answers[PBMT_IO] == 0)
      env.error($sformatf("%s: no answer of type NC or IO", test_name));
    if (env.typed_requests[PBMT_NC] == 0 || env.typed_requests[PBMT_IO] == 0)
      env.error($sformatf("%s: requests to leaves of type NC %0d and IO %0d, both needed", test_name,
                          env.typed_requests[PBMT_NC], env.typed_requests[PBMT_IO]));
    if (typed_tables && (env.cache_checks[0][PBMT_NC] == 0 || env.cache_checks[0][PBMT_IO] == 0))
      env.error($sformatf("%s: walk reads of NC %0d and IO %0d table pages, both needed", test_name,
                          env.cache_checks[0][PBMT_NC], env.cache_checks[0][PBMT_IO]));
  endfunction

  task automatic test_single_stage();
    traffic_napot_pct = 20;
    traffic_pbmt_pct  = 15;
    build_host_spaces(6, 24);
    traffic_spaces = host_spaces;
    env.axi.latency_min   = 1;
    env.axi.latency_max   = 12;
    env.axi.ready_percent = 80;
    feed_random(3000);
    drain();
    traffic_reached_features(1'b0);
  endtask

  task automatic test_backpressure();
    traffic_napot_pct = 20;
    traffic_pbmt_pct  = 15;
    build_host_spaces(4, 24);
    traffic_spaces = host_spaces;
    env.axi.latency_min   = 4;
    env.axi.latency_max   = 60;
    env.axi.ready_percent = 20;
    feed_random(3000);
    drain();
    traffic_reached_features(1'b0);
  endtask

  task automatic test_nested();
    traffic_napot_pct = 20;
    traffic_pbmt_pct  = 15;
    build_guest_spaces(3, 12);
    traffic_spaces = guest_spaces;
    env.axi.latency_min   = 1;
    env.axi.latency_max   = 10;
    env.axi.ready_percent = 80;
    feed_random(3000);
    drain();
    traffic_reached_features(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Ignored context fields
  // ---------------------------------------------------------------------------
  // A request with virt clear may carry any G-stage mode, VMID and root. Half
  // of the draws copy a live VM's fields, so that a compare that used them
  // would meet that VM's entries. Mode code 3 is never presented. A Bare
  // first stage draws the ASID and first-stage root, and a Bare G stage under
  // virt draws the G-stage root.
  sst_pt_vm ignored_vms[$];
  longint   ignored_scrambled;
  longint   ignored_s1_bare;
  longint   ignored_g_bare;

  function automatic sst_lookup_req_t scramble_ignored(sst_lookup_req_t req);
    if (req.ctx.s1_mode == MODE_BARE) begin
      req.ctx.asid    = ASID_W'($urandom);
      req.ctx.s1_root = PPN_W'({$urandom, $urandom});
      ignored_s1_bare++;
    end
    if (req.ctx.virt && req.ctx.g_mode == MODE_BARE) begin
      req.ctx.g_root = PPN_W'({$urandom, $urandom});
      ignored_g_bare++;
    end
    if (req.ctx.virt) return req;
    if (ignored_vms.size() != 0 && $urandom_range(1) == 0) begin
      sst_pt_vm vm;
      vm             = ignored_vms[$urandom_range(ignored_vms.size() - 1)];
      req.ctx.g_mode = vm.g_space.mode;
      req.ctx.vmid   = vm.vmid;
      req.ctx.g_root = vm.g_space.root;
    end else begin
      req.ctx.g_mode = sst_mode_e'($urandom_range(2));
      req.ctx.vmid   = VMID_W'($urandom);
      req.ctx.g_root = PPN_W'({$urandom, $urandom});
    end
    ignored_scrambled++;
    return req;
  endfunction

  // One request on a data port, answered alone, with its status and AXI reads
  task automatic ignored_probe(input int unsigned core, input sst_lookup_req_t req, output sst_lookup_status_e status,
                               output longint reads);
    longint      reads_before;
    int unsigned finished_before;
    reads_before    = env.axi.reads;
    finished_before = env.finished.size();
    env.push(core, PORT_DATA, req);
    drain(3000);
    reads  = env.axi.reads - reads_before;
    status = (env.finished.size() > finished_before) ? env.finished[$].status : LOOKUP_RETRY;
  endtask

  function automatic void ignored_expect(string label, sst_lookup_req_t req, sst_lookup_status_e status,
                                         longint reads, sst_lookup_status_e expected_status, bit no_reads);
    if (status != expected_status)
      env.error($sformatf("context_ignored_fields: %s answered %s, expected %s: %s", label, status.name(),
                          expected_status.name(), env.req_string(req)));
    else if (no_reads && reads != 0)
      env.error($sformatf("context_ignored_fields: %s made %0d walk reads, expected an L2 hit: %s", label, reads,
                          env.req_string(req)));
  endfunction

  task automatic test_context_ignored_fields();
    sst_pt_space        hosts[2];
    sst_pt_space        probe_spaces[4];
    sst_pt_space        host;
    sst_pt_space        vs_only;
    sst_pt_space        guest;
    sst_pt_vm           vm;
    sst_pt_mapping      mapping;
    sst_lookup_req_t    req;
    sst_lookup_req_t    alias_req[2];
    sst_lookup_status_e status;
    longint             reads;
    int unsigned        first_core;

    // Random single-stage and two-stage traffic, every request drawn afresh
    build_host_spaces(4, 16);
    build_guest_spaces(1, 8);
    ignored_vms = builder.vms;
    vs_only     = builder.new_guest_space(builder.new_vm(MODE_BARE, VMID_W'(14'h0b01)), MODE_SV39, ASID_W'(16'h0b02));
    for (int p = 0; p < 8; p++)
      void'(builder.map_random(vs_only, p % 4 == 3 ? LEVEL_2M : LEVEL_4K, random_flags(1'b1)));
    traffic_spaces = host_spaces;
    foreach (guest_spaces[s]) traffic_spaces.push_back(guest_spaces[s]);
    traffic_spaces.push_back(vs_only);
    env.axi.latency_min   = 1;
    env.axi.latency_max   = 10;
    env.axi.ready_percent = 80;
    env.miss_limit        = L1_MISS;
    repeat (6000) begin
      if (env.cycle >= phase_end) next_phase();
      for (int core = 0; core < N_CORES; core++) begin
        for (int port = 0; port < 2; port++) begin
          while (env.stimulus[env.port_index(core, port)].size() < 2)
            env.push(core, port, scramble_ignored(pick_local(core, port)));
        end
      end
      tick();
    end
    drain();

    // Same page with new values: an L1 hit on the same core, and an L2 hit on
    // another core. The slice is not visible at the ports, so the L2 hit
    // stands for the same slice and the same compare.
    env.keep_finished   = 1'b1;
    env.axi.latency_max = 4;
    hosts = '{builder.new_host_space(MODE_SV39, ASID_W'(16'h0b11)), builder.new_host_space(MODE_SV48,
                                                                                            ASID_W'(16'h0b12))};
    probe_spaces = '{hosts[0], hosts[1],
                     builder.new_guest_space(builder.new_vm(MODE_SV48, VMID_W'(14'h0b13)), MODE_BARE, '0),
                     builder.new_guest_space(builder.new_vm(MODE_BARE, VMID_W'(14'h0b14)), MODE_SV48,
                                             ASID_W'(16'h0b15))};
    foreach (probe_spaces[h]) begin
      for (int p = 0; p < 6; p++) begin
        mapping = builder.map_random(probe_spaces[h], p % 3 == 2 ? LEVEL_2M : LEVEL_4K, FLAGS_URWX_AD);
        req     = make_req(mapping.va + offset_in(mapping), make_attr(ACCESS_LOAD, PRIV_U), probe_spaces[h].ctx());
        ignored_probe(0, scramble_ignored(req), status, reads);
        ignored_expect("first touch", req, status, reads, LOOKUP_MISS, 1'b0);
        req.va = mapping.va + offset_in(mapping);
        req    = scramble_ignored(req);
        ignored_probe(0, req, status, reads);
        ignored_expect("second touch on the same core", req, status, reads, LOOKUP_HIT, 1'b0);
        req.va = mapping.va + offset_in(mapping);
        req    = scramble_ignored(req);
        ignored_probe(1, req, status, reads);
        ignored_expect("touch on another core", req, status, reads, LOOKUP_MISS, 1'b1);
      end
    end

    // A host page and a guest page at one VA and ASID, the host request
    // carrying the VM's own G-stage fields, in both orders
    host  = hosts[0];
    vm    = builder.new_vm(MODE_SV39, VMID_W'(14'h0b21));
    guest = builder.new_guest_space(vm, MODE_SV39, host.asid);
    for (int p = 0; p < 4; p++) begin
      mapping = builder.map_guest(guest, builder.random_va(host, LEVEL_4K), LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K,
                                  FLAGS_URWX_AD, 1);
      void'(builder.map(host, mapping.va, builder.random_ppn(LEVEL_4K), LEVEL_4K, FLAGS_RWX_AD));
      alias_req[0]            = make_req(mapping.va + 64'h28, make_attr(ACCESS_LOAD, PRIV_S), host.ctx());
      alias_req[0].ctx.g_mode = vm.g_space.mode;
      alias_req[0].ctx.vmid   = vm.vmid;
      alias_req[0].ctx.g_root = vm.g_space.root;
      alias_req[1]            = make_req(mapping.va + 64'h28, make_attr(ACCESS_LOAD, PRIV_S), guest.ctx());
      first_core              = 2 % N_CORES;
      for (int order = 0; order < 2; order++) begin
        for (int k = 0; k < 2; k++) begin
          ignored_probe(first_core + order, alias_req[k ^ order], status, reads);
          ignored_expect("first touch of an aliased page", alias_req[k ^ order], status, reads, LOOKUP_MISS, 1'b0);
        end
        for (int k = 0; k < 2; k++) begin
          ignored_probe(first_core + order, alias_req[k], status, reads);
          ignored_expect("second touch of an aliased page", alias_req[k], status, reads, LOOKUP_HIT, 1'b0);
        end
      end
      for (int k = 0; k < 2; k++) begin
        ignored_probe(0, alias_req[k], status, reads);
        ignored_expect("aliased page on another core", alias_req[k], status, reads, LOOKUP_MISS, 1'b1);
      end
    end
    $display("INFO context_ignored_fields: fields drawn in %0d single-stage, %0d Bare S1, %0d Bare G requests",
             ignored_scrambled, ignored_s1_bare, ignored_g_bare);
    if (ignored_scrambled < 500) env.error("context_ignored_fields: too few single-stage requests drew their fields");
    if (ignored_s1_bare < 400) env.error("context_ignored_fields: too few requests with a Bare first stage");
    if (ignored_g_bare < 400) env.error("context_ignored_fields: too few requests with a Bare G stage");
  endtask

  // ---------------------------------------------------------------------------
  // AXI errors in the middle of walks
  // ---------------------------------------------------------------------------
  task automatic test_axi_errors();
    int unsigned   targets;
    sst_pt_space   space;
    build_host_spaces(4, 24);
    traffic_spaces = host_spaces;
    env.axi.latency_min = 1;
    env.axi.latency_max = 16;

    // Error pages are non-root table pages, so the walk has made reads first
    targets = 0;
    foreach (host_spaces[s]) begin
      space = host_spaces[s];
      foreach (space.mappings[m]) begin
        sst_pt_mapping mapping;
        sst_pa_t       entry;
        mapping = space.mappings[m];
        if (mapping.level != LEVEL_4K || $urandom_range(3) != 0) continue;
        entry = builder.pte_addr(space, mapping.va, LEVEL_4K, 1'b0);
        if (entry == '0) continue;
        env.memory.set_error_page(entry[PA_W-1:PAGE_SHIFT], 1'b1);
        targets++;
        for (int core = 0; core < N_CORES; core += 3) begin
          env.push(core, PORT_DATA, make_req(mapping.va + offset_in(mapping), make_attr(ACCESS_LOAD, PRIV_S, 1'b1),
                                             space.ctx()));
        end
      end
    end
    if (targets == 0) env.error("axi_errors: no table page was made an error page");
    feed_random(2000);
    drain();
    if (env.access_faults == 0) env.error("axi_errors: no access fault was reported");
  endtask

  // ---------------------------------------------------------------------------
  // A/D exclusive against a competing writer
  // ---------------------------------------------------------------------------
  task automatic test_ad_competitor();
    sst_pt_space     space;
    sst_pt_mapping   short_fight;
    sst_pt_mapping   long_fight;
    sst_lookup_req_t req;
    longint          fails_before;

    build_host_spaces(1, 8);
    space       = host_spaces[0];
    short_fight = builder.map_random(space, LEVEL_4K, FLAGS_AD_CLEAR);
    long_fight  = builder.map_random(space, LEVEL_4K, FLAGS_AD_CLEAR);
    env.axi.latency_min = 1;
    env.axi.latency_max = 6;

    // Below the retry limit the update succeeds
    env.axi.competitor_addr  = builder.pte_addr(space, short_fight.va, LEVEL_4K, 1'b0);
    env.axi.competitor_count = 5;
    req = make_req(short_fight.va + 8, make_attr(ACCESS_LOAD, PRIV_S), space.ctx());
    env.push(0, PORT_DATA, req);
    drain(2000);
    if (env.axi.competitor_writes != 5) env.error($sformatf("ad_competitor: %0d competing writes, expected 5",
                                                            env.axi.competitor_writes));

    // Beyond it the walk is repeated, never faulted, until the writer stops
    fails_before             = env.axi.exclusive_fails;
    env.axi.competitor_addr  = builder.pte_addr(space, long_fight.va, LEVEL_4K, 1'b0);
    env.axi.competitor_count = -1;
    req = make_req(long_fight.va + 16, make_attr(ACCESS_STORE, PRIV_S), space.ctx());
    env.push(1 % N_CORES, PORT_DATA, req);
    tick(3000);
    if (env.live_count() != 1) env.error("ad_competitor: store against a competing writer did not stay pending");
    if (env.axi.exclusive_fails - fails_before <= AD_RETRY_RESET) begin
      env.error($sformatf("ad_competitor: only %0d failed exclusives, the retry limit was not crossed",
                          env.axi.exclusive_fails - fails_before));
    end
    env.axi.competitor_count = 0;
    drain(2000);
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic test_reset_traffic();
    build_host_spaces(6, 16);
    env.axi.latency_min   = 2;
    env.axi.latency_max   = 30;
    env.axi.ready_percent = 70;

    // Each phase uses its own spaces, so a leftover answer cannot pass as new
    for (int phase = 0; phase < 3; phase++) begin
      traffic_spaces.delete();
      traffic_spaces.push_back(host_spaces[2 * phase]);
      traffic_spaces.push_back(host_spaces[2 * phase + 1]);
      feed_random($urandom_range(700, 300));
      #3;
      rst_n = 1'b0;
      env.clear_stimulus();
      tick($urandom_range(4, 1));
      rst_n = 1'b1;
      if (env.live_count() != 0) env.error("reset_traffic: requests survived the reset in the core models");
    end
    feed_random(400);
    drain();
  endtask

  task automatic test_reset_first_cycle();
    longint accepted_before;
    build_host_spaces(2, 8);
    traffic_spaces = host_spaces;
    for (int round = 0; round < 3; round++) begin
      rst_n = 1'b0;
      tick(3);
      env.clear_stimulus();
      for (int core = 0; core < N_CORES; core++) begin
        env.push(core, PORT_DATA, pick_request(1'b0));
        env.push(core, PORT_INST, pick_request(1'b1));
      end
      accepted_before = env.accepted;

      // Release after a falling edge; ready is high from the third rising edge on
      rst_n = 1'b1;
      repeat (4) @(posedge clk);
      #1;
      if (env.accepted - accepted_before != 2 * N_CORES) begin
        env.error($sformatf("reset_first_cycle: %0d of %0d requests accepted in the first cycle after reset",
                            env.accepted - accepted_before, 2 * N_CORES));
      end
      drain(4000);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed corner cases
  // ---------------------------------------------------------------------------
  task automatic test_same_page_all_cores();
    sst_pt_space   space;
    sst_pt_mapping mapping;
    sst_ref_result walk;
    sst_ref_result store_walk;
    longint        reads_before;
    longint        exclusive_before;
    longint        start;
    int unsigned   store_reads;
    build_host_spaces(1, 4);
    space = host_spaces[0];
    env.axi.latency_min = 3;
    env.axi.latency_max = 3;

    // One walk for 2 x N_CORES requests presented in one cycle
    for (int k = 0; k < 2; k++) begin
      bit [7:0] flags;
      flags   = k == 0 ? FLAGS_RWX_AD : FLAGS_D_CLEAR | FLAG_X;
      mapping = builder.map_random(space, LEVEL_4K, flags);
      start   = env.cycle + 3;
      walk       = expect_now(make_req(mapping.va, make_attr(ACCESS_LOAD, PRIV_S), space.ctx()));
      store_walk = expect_now(make_req(mapping.va, make_attr(ACCESS_STORE, PRIV_S), space.ctx()));
      reads_before     = env.axi.reads;
      exclusive_before = env.axi.exclusive_reads;
      for (int core = 0; core < N_CORES; core++) begin
        env.push(core, PORT_DATA, make_req(mapping.va + 8 * core, make_attr(k == 0 ? ACCESS_LOAD : ACCESS_STORE,
                                           PRIV_S), space.ctx()), start);
        env.push(core, PORT_INST, make_req(mapping.va + 4 * core, make_attr(ACCESS_FETCH, PRIV_S), space.ctx()),
                 start);
      end
      drain(3000);
      if (k == 0 && env.axi.reads - reads_before > walk.reads.size()) begin
        env.error($sformatf("same_page_all_cores: %0d reads for one page, one walk needs %0d",
                            env.axi.reads - reads_before, walk.reads.size()));
      end

      // The walk is made for one waiter's access. When that is a fetch, the
      // stores still need D and are sent again, which makes one more walk.
      if (k == 1) begin
        if (store_walk.ad_updates.size() == 0)
          env.error("same_page_all_cores: the reference model sets no D bit for a store to a page with D clear");
        store_reads = walk.reads.size() + store_walk.reads.size() + store_walk.ad_updates.size();
        if (env.axi.reads - reads_before > store_reads)
          env.error($sformatf("same_page_all_cores: %0d reads for one page with D clear, %0d allowed",
                              env.axi.reads - reads_before, store_reads));
        if (env.axi.exclusive_reads - exclusive_before != store_walk.ad_updates.size())
          env.error($sformatf("same_page_all_cores: %0d exclusive reads for one page with D clear, expected %0d",
                              env.axi.exclusive_reads - exclusive_before, store_walk.ad_updates.size()));
      end
    end
  endtask

  task automatic test_superpage_misaligned();
    sst_pt_space   space;
    sst_pt_mapping mapping;
    build_host_spaces(2, 4);
    foreach (host_spaces[s]) begin
      space = host_spaces[s];
      for (int k = 0; k < 2; k++) begin
        sst_level_e level;
        level   = k == 0 ? LEVEL_2M : LEVEL_1G;
        mapping = builder.map_random(space, level, FLAGS_RWX_AD);
        builder.corrupt(space, mapping.va, level, CORRUPT_MISALIGNED);
        for (int core = 0; core < N_CORES; core += 5) begin
          env.push(core, PORT_DATA, make_req(mapping.va + offset_in(mapping), make_attr(ACCESS_LOAD, PRIV_S),
                                             space.ctx()));
          env.push(core, PORT_INST, make_req(mapping.va + offset_in(mapping), make_attr(ACCESS_FETCH, PRIV_S),
                                             space.ctx()));
        end
      end
    end
    drain(4000);
  endtask

  // Merged load and store on W-clear, D-clear and U pages, both orders
  task automatic test_merged_permissions();
    sst_pt_space space;
    build_host_spaces(1, 4);
    space = host_spaces[0];
    env.axi.latency_min = 8;
    env.axi.latency_max = 20;
    for (int kind = 0; kind < 3; kind++) begin
      for (int order = 0; order < 2; order++) begin
        for (int across = 0; across < 2; across++) begin
          sst_pt_mapping   mapping;
          sst_lookup_req_t load_req;
          sst_lookup_req_t store_req;
          int unsigned     load_core;
          int unsigned     store_core;
          longint          start;
          bit [7:0]        flags;
          flags      = kind == 0 ? FLAGS_COW : kind == 1 ? FLAGS_D_CLEAR : FLAGS_URW_AD;
          mapping    = builder.map_random(space, LEVEL_4K, flags);
          load_core  = (2 * kind) % N_CORES;
          store_core = across ? (load_core + 1) % N_CORES : load_core;
          load_req   = make_req(mapping.va + 16, make_attr(ACCESS_LOAD, kind == 2 ? PRIV_U : PRIV_S), space.ctx());
          store_req  = make_req(mapping.va + 24, make_attr(ACCESS_STORE, PRIV_S), space.ctx());
          start      = env.cycle + 3;
          env.push(load_core, PORT_DATA, order ? store_req : load_req, start);
          env.push(store_core, PORT_DATA, order ? load_req : store_req, across ? start : start + 1);
          drain(2000);
        end
      end
    end
  endtask

  task automatic test_eight_walkers_ad();
    sst_pt_space space;
    longint      start;
    build_host_spaces(2, 4);
    env.axi.latency_min = 2;
    env.axi.latency_max = 9;
    start = env.cycle + 3;
    for (int w = 0; w < N_WALKERS; w++) begin
      sst_pt_mapping mapping;
      space   = host_spaces[w % 2];
      mapping = builder.map_random(space, LEVEL_4K, FLAGS_AD_CLEAR);
      env.push(w % N_CORES, PORT_DATA, make_req(mapping.va + 32, make_attr((w % 2) ? ACCESS_STORE : ACCESS_LOAD,
                                                PRIV_S), space.ctx()), start);
    end
    drain(3000);
    if (env.axi.exclusive_reads < N_WALKERS) begin
      env.error($sformatf("eight_walkers_ad: %0d exclusive reads for %0d A updates", env.axi.exclusive_reads,
                          N_WALKERS));
    end
  endtask

  task automatic test_guest_implicit_fault();
    sst_pt_vm        vm;
    sst_pt_space     space;
    sst_pt_mapping   mapping;
    sst_lookup_req_t req;
    sst_ref_result   result;

    // Guest table pages mapped execute-only in the G stage fail the implicit read
    builder.guest_table_g_flags = FLAGS_G_NO_READ;
    vm      = builder.new_vm(MODE_SV39, VMID_W'(14'h0123));
    space   = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h0077));
    mapping = builder.map_guest(space, builder.random_va(space, LEVEL_4K), LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K,
                                FLAGS_URWX_AD, 1);
    req    = make_req(mapping.va + 40, make_attr(ACCESS_LOAD, PRIV_S), space.ctx());
    result = expect_now(req);
    if (result.fault != FAULT_GUEST_PAGE || !result.fault_implicit) begin
      $fatal(1, "guest_implicit_fault: setup gives %s, not an implicit guest-page fault", result.sprint());
    end
    for (int core = 0; core < N_CORES; core += 4) begin
      env.push(core, PORT_DATA, req);
      env.push(core, PORT_INST, make_req(mapping.va, make_attr(ACCESS_FETCH, PRIV_S), space.ctx()));
    end
    drain(3000);
  endtask

  task automatic test_asid_roots();
    sst_pt_space first;
    sst_pt_space second;
    sst_pt_space space_of[$];
    sst_word_t   va;
    first  = builder.new_host_space(MODE_SV39, ASID_W'(16'h0055));
    second = builder.new_host_space(MODE_SV39, ASID_W'(16'h0055));

    // Every core keeps one root, so no core reuses the ASID without a fence
    for (int core = 0; core < N_CORES; core++) space_of.push_back((core % 2) ? second : first);

    for (int p = 0; p < 6; p++) begin
      va = builder.random_va(first, LEVEL_4K);
      void'(builder.map(first, va, builder.random_ppn(LEVEL_4K), LEVEL_4K, FLAGS_RWX_AD));
      void'(builder.map(second, va, builder.random_ppn(LEVEL_4K), LEVEL_4K, FLAGS_RWX_AD));
      for (int round = 0; round < 2; round++) begin
        for (int core = 0; core < 4; core++) begin
          env.push(core, PORT_DATA, make_req(va + 8 * round, make_attr(ACCESS_LOAD, PRIV_S), space_of[core].ctx()));
          env.push(core, PORT_INST, make_req(va + 4 * round, make_attr(ACCESS_FETCH, PRIV_S), space_of[core].ctx()));
        end
      end
    end
    drain(4000);

    // Second pass from the other cores hits in the L2, first pass cores hit in the L1
    foreach (first.mappings[m]) begin
      va = first.mappings[m].va;
      for (int core = 0; core < N_CORES; core++) begin
        env.push(core, PORT_DATA, make_req(va + 16, make_attr(ACCESS_LOAD, PRIV_S), space_of[core].ctx()));
      end
    end
    drain(4000);
  endtask

  task automatic test_bare_to_sv39();
    sst_pt_vm      vm;
    sst_pt_space   bare;
    sst_pt_space   paged;
    sst_pt_mapping mapping;
    sst_word_t     va;
    vm    = builder.new_vm(MODE_SV39, VMID_W'(14'h0099));
    bare  = builder.new_guest_space(vm, MODE_BARE, ASID_W'(16'h0031));
    paged = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h0031));

    // The VA is both a canonical Sv39 address and a guest-physical address in range
    for (int p = 0; p < 4; p++) begin
      va      = 64'h0000_0030_0000_0000 + sst_word_t'(p) * 64'h0020_0000;
      mapping = builder.map_guest(paged, va, LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K, FLAGS_URWX_AD, 1);
      void'(builder.map(vm.g_space, va, builder.random_ppn(LEVEL_4K), LEVEL_4K, FLAGS_URWX_AD));
      for (int round = 0; round < 3; round++) begin
        env.push(0, PORT_DATA, make_req(va + 8, make_attr(ACCESS_LOAD, PRIV_S), bare.ctx()));
        env.push(0, PORT_DATA, make_req(va + 8, make_attr(ACCESS_LOAD, PRIV_S), paged.ctx()), env.cycle + 40);
      end
      drain(2000);
    end
    if (env.outcome_of(expect_now(make_req(va, make_attr(ACCESS_LOAD, PRIV_S), bare.ctx())), 1'b1).ppn ==
        env.outcome_of(expect_now(make_req(va, make_attr(ACCESS_LOAD, PRIV_S), paged.ctx())), 1'b1).ppn) begin
      $fatal(1, "bare_to_sv39: setup maps both views to one page");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------
  task automatic test_measure_l1_hit();
    sst_pt_space   space;
    sst_pt_mapping hot[$];
    longint        accepted_before;
    longint        hits_before;
    longint        accepted_at_start [N_PORTS];
    int            fewest;
    int unsigned   cycles;
    build_host_spaces(1, 40);
    space = host_spaces[0];
    foreach (space.mappings[m]) if (space.mappings[m].flags == FLAGS_RWX_AD || space.mappings[m].flags == FLAGS_URWX_AD)
      hot.push_back(space.mappings[m]);
    if (hot.size() == 0) hot.push_back(builder.map_random(space, LEVEL_4K, FLAGS_RWX_AD));
    while (hot.size() > 16) void'(hot.pop_back());

    // warm every L1
    for (int core = 0; core < N_CORES; core++) begin
      foreach (hot[h]) begin
        sst_priv_e priv;
        priv = hot[h].flags & FLAG_U ? PRIV_U : PRIV_S;
        env.push(core, PORT_DATA, make_req(hot[h].va, make_attr(ACCESS_LOAD, priv), space.ctx()));
        env.push(core, PORT_INST, make_req(hot[h].va, make_attr(ACCESS_FETCH, priv), space.ctx()));
      end
    end
    drain(6000);

    // hits on every port every cycle, while core 0 data keeps missing in
    // another ASID, because the L1s compare no roots
    build_host_spaces(1, 24, 'h180);
    accepted_before   = env.accepted;
    accepted_at_start = env.accepted_by_port;
    hits_before       = env.hits;
    cycles            = 2000;
    for (int c = 0; c < cycles; c++) begin
      for (int core = 0; core < N_CORES; core++) begin
        for (int port = 0; port < 2; port++) begin
          sst_pt_mapping mapping;
          sst_priv_e     priv;
          while (env.stimulus[env.port_index(core, port)].size() < 2) begin
            if (core == 0 && port == PORT_DATA) begin
              traffic_spaces = '{host_spaces[1]};
              env.push(core, port, pick_request(1'b0));
            end else begin
              mapping = hot[$urandom_range(hot.size() - 1)];
              priv    = mapping.flags & FLAG_U ? PRIV_U : PRIV_S;
              env.push(core, port, make_req(mapping.va + offset_in(mapping),
                                            make_attr(port == PORT_INST ? ACCESS_FETCH : ACCESS_LOAD, priv),
                                            space.ctx()));
            end
          end
        end
      end
      tick();
    end

    // core 0 data is the missing port and is left out
    fewest = cycles;
    for (int p = 0; p < 2 * N_CORES; p++) begin
      if (p == env.port_index(0, PORT_DATA)) continue;
      if (env.accepted_by_port[p] - accepted_at_start[p] < fewest)
        fewest = int'(env.accepted_by_port[p] - accepted_at_start[p]);
    end
    $display("MEASURE make test: l1 hit latency 1 cycle on every hit, %0d hits in %0d lookups on %0d ports in %0d cycles",
             env.hits - hits_before, env.accepted - accepted_before, 2 * N_CORES, cycles);
    $display("MEASURE make test: l1 lookups accepted per hitting port, fewest %0d of %0d cycles", fewest, cycles);
    if (fewest < cycles - 4) env.error("measure_l1_hit: a hitting port did not accept a lookup every cycle");
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // L2 hit samples
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned     core;
    int unsigned     port;
    sst_lookup_req_t req;
  } port_req_t;

  // Idle crossbar: each request is drained before the next is sent
  task automatic idle_samples(port_req_t probes[$], output int samples[$]);
    env.latency_clear();
    foreach (probes[p]) begin
      env.push(probes[p].core, probes[p].port, probes[p].req);
      drain(200);
      tick(4);
    end
    samples = env.latency_holding;
  endtask

  function automatic void idle_check(string test, string label, int samples[$], int count, int required);
    histogram({label, " latency, idle crossbar"}, samples);
    $display("MEASURE make test: %s latency idle crossbar %0d samples, min %0d max %0d (required exactly %0d)", label,
             samples.size(), min_of(samples), max_of(samples), required);
    if (samples.size() != count)
      env.error($sformatf("%s: %0d of %0d idle samples were L2 hits", test, samples.size(), count));
    foreach (samples[i]) if (samples[i] != required) begin
      env.error($sformatf("%s: idle L2 hit took %0d cycles, required %0d", test, samples[i], required));
      break;
    end
  endfunction

  function automatic void contention_check(string test, string label, int holding[$], int general[$],
                                           int general_ahead[$], longint excluded);
    int bound;
    int over;
    bound = l2_hit_bound();
    histogram({label, " latency under full contention, miss holding its credit"}, holding);
    histogram({label, " latency under full contention, general"}, general);
    $display("MEASURE make test: %s worst case under full contention, credit held %0d cycles (%0d samples, limit %0d)",
             label, max_of(holding), holding.size(), bound);
    $display("MEASURE make test: %s worst case under full contention, general %0d cycles (%0d samples, %0d excluded for memory reads)",
             label, max_of(general), general.size(), excluded);
    if (holding.size() == 0 || general.size() == 0)
      env.error($sformatf("%s: %0d samples with the credit held and %0d general ones, both bounds need samples", test,
                          holding.size(), general.size()));
    if (max_of(holding) > bound) env.error($sformatf("%s: a miss holding its credit exceeded %0d cycles", test, bound));

    // The earlier-miss count is seen from the core and can only exceed the
    // count at the slice, so a sample above this bound breaks the general one.
    over = 0;
    foreach (general[i]) if (general[i] > 40 * (general_ahead[i] + 1)) over++;
    $display("MEASURE make test: %s general case, %0d of %0d samples above 40 x (earlier misses + 1)", label, over,
             general.size());
    if (over != 0) env.error($sformatf("%s: an L2 hit exceeded the general bound", test));
  endfunction

  // Samples of chosen ports, kept apart from the others (side 0 and 1),
  // because the environment pools the latencies of every port
  int     split_holding  [2][$];
  int     split_general  [2][$];
  int     split_ahead    [2][$];
  longint split_excluded [2];

  // Drains like drain() while following every request record. The scan runs
  // after the cycle count has moved, so a record gone since the last rising
  // edge completed in the previous cycle.
  task automatic drain_split(bit chosen[N_PORTS], int unsigned limit);
    sst_tb_request followed[$];
    bit            seen[longint];
    int unsigned   waited;
    for (int side = 0; side < 2; side++) begin
      split_holding[side].delete();
      split_general[side].delete();
      split_ahead[side].delete();
      split_excluded[side] = 0;
    end

    waited = 0;
    while (env.live_count() != 0 && waited < limit) begin
      settle();
      waited++;

      // new records
      for (int p = 0; p < N_PORTS; p++) begin
        for (int t = 0; t < N_TAGS; t++) begin
          sst_tb_request record;
          record = env.outstanding[p][t];
          if (record == null || seen.exists(record.serial)) continue;
          seen[record.serial] = 1'b1;
          followed.push_back(record);
        end
      end

      // retired records, sorted as latency_sample() does
      for (int i = followed.size() - 1; i >= 0; i--) begin
        sst_tb_request record;
        int unsigned   index;
        int            side;
        int            latency;
        record = followed[i];
        index  = env.port_index(record.core, record.port);
        if (env.outstanding[index][record.req.tag] == record) continue;
        followed.delete(i);
        if (!record.missed) continue;
        side    = chosen[index] ? 0 : 1;
        latency = int'(env.cycle - 1 - record.accept_cycle);
        if (env.axi.reads != record.reads_at_accept) split_excluded[side]++;
        else if (record.ahead == 0) split_holding[side].push_back(latency);
        else begin
          split_general[side].push_back(latency);
          split_ahead[side].push_back(int'(record.ahead));
        end
      end
    end
    if (env.live_count() != 0) begin
      env.error($sformatf("%0d requests still without a final response after %0d cycles", env.live_count(), limit));
      env.dump_outstanding();
    end
  endtask

  function automatic bit same_samples(int pooled[$], int first[$], int second[$]);
    int joined[$];
    int sorted[$];
    joined = first;
    foreach (second[i]) joined.push_back(second[i]);
    sorted = pooled;
    joined.sort();
    sorted.sort();
    if (joined.size() != sorted.size()) return 1'b0;
    foreach (sorted[i]) if (sorted[i] != joined[i]) return 1'b0;
    return 1'b1;
  endfunction

  // The two sides together must give the environment's own samples. A
  // memory read can fall in the cycle of a completion, where the two count
  // it differently, so rounds with reads are not compared.
  function automatic void split_check(string test);
    if (env.latency_contaminated != 0 || split_excluded[0] != 0 || split_excluded[1] != 0) return;
    if (!same_samples(env.latency_holding, split_holding[0], split_holding[1]) ||
        !same_samples(env.latency_general, split_general[0], split_general[1]))
      env.error($sformatf("%s: the samples split by port differ from the pooled ones (%0d and %0d against %0d)", test,
                          split_holding[0].size() + split_general[0].size(),
                          split_holding[1].size() + split_general[1].size(),
                          env.latency_holding.size() + env.latency_general.size()));
  endfunction

  task automatic test_measure_l2_hit();
    sst_pt_space   space;
    sst_pt_mapping pool[$];
    port_req_t     probes[$];
    int            idle[$];
    int            pages;
    longint        reads_before;
    longint        hits_before;
    longint        lookups;
    longint        l1_hits;
    longint        sampled;

    build_host_spaces(1, 4);
    space = host_spaces[0];
    env.axi.latency_min = 1;
    env.axi.latency_max = 4;

    // L2 filled through core 0 data
    pages = 256;
    for (int p = 0; p < pages; p++) begin
      pool.push_back(builder.map_random(space, LEVEL_4K, FLAGS_RWX_AD));
      env.push(0, PORT_DATA, make_req(pool[p].va, make_attr(ACCESS_LOAD, PRIV_S), space.ctx()));
    end
    drain(20000);

    // Idle crossbar: one L2 hit at a time
    reads_before = env.axi.reads;
    for (int p = 0; p < 24; p++) begin
      port_req_t probe;
      probe.core = 1 + p % (N_CORES - 1);
      probe.port = p % 2 ? PORT_INST : PORT_DATA;
      probe.req  = make_req(pool[p].va + 8, make_attr(p % 2 ? ACCESS_FETCH : ACCESS_LOAD, PRIV_S), space.ctx());
      probes.push_back(probe);
    end
    idle_samples(probes, idle);
    idle_check("measure_l2_hit", "l2 hit", idle, 24, L2_HIT_IDLE);
    if (env.axi.reads != reads_before) env.error("measure_l2_hit: idle L2 hits read memory");

    // Full contention: every port walks the pool in its own order
    env.latency_clear();
    hits_before = env.hits;
    lookups     = 0;
    for (int core = 0; core < N_CORES; core++) begin
      for (int port = 0; port < 2; port++) begin
        sst_pt_mapping order[$];
        if (core == 0 && port == PORT_DATA) continue;
        order = pool;
        order.shuffle();
        foreach (order[p]) begin
          env.push(core, port, make_req(order[p].va + 16, make_attr(port == PORT_INST ? ACCESS_FETCH : ACCESS_LOAD,
                                                                    PRIV_S), space.ctx()));
          lookups++;
        end
      end
    end
    drain(60000);
    contention_check("measure_l2_hit", "l2 hit", env.latency_holding, env.latency_general, env.latency_general_ahead,
                     env.latency_contaminated);

    // Only the pages of the idle probes can hit in these L1s, so every other
    // lookup must give one sample.
    l1_hits = env.hits - hits_before;
    sampled = env.latency_holding.size() + env.latency_general.size() + env.latency_contaminated;
    if (l1_hits > probes.size())
      env.error($sformatf("measure_l2_hit: %0d contention lookups hit in the L1, the idle probes filled %0d entries",
                          l1_hits, probes.size()));
    if (sampled + l1_hits != lookups)
      env.error($sformatf("measure_l2_hit: %0d of %0d contention lookups sampled, %0d hit in the L1", sampled, lookups,
                          l1_hits));
  endtask

  // ---------------------------------------------------------------------------
  // Slow L2 hits
  // ---------------------------------------------------------------------------
  // A store that finds its L1 entry with D clear, or that fails only the
  // G-stage permission of its entry, is sent to the L2 as a miss. Here the L2
  // holds a translation that permits the store, so the store completes
  // translated after one cycle more than a plain miss.
  typedef enum int {
    SLOW_D_CLEAR,
    SLOW_G_STAGE
  } slow_kind_e;

  localparam bit [7:0]    FLAGS_RWX_D_CLEAR = FLAG_V | FLAG_R | FLAG_W | FLAG_X | FLAG_A;
  localparam bit [7:0]    FLAGS_G_NO_WRITE  = FLAG_V | FLAG_R | FLAG_X | FLAG_U | FLAG_A | FLAG_D;
  localparam int unsigned SLOW_IDLE_PAGES   = 24;
  localparam int unsigned SLOW_ROUND_PAGES  = 16;
  localparam int unsigned SLOW_ROUNDS       = 4;

  sst_pt_space slow_host;
  sst_pt_space slow_guest;

  function automatic sst_pt_space slow_space(slow_kind_e kind);
    return kind == SLOW_D_CLEAR ? slow_host : slow_guest;
  endfunction

  function automatic int unsigned slow_holder(int unsigned page);
    return 1 + page % (N_CORES - 1);
  endfunction

  function automatic sst_lookup_req_t slow_store(slow_kind_e kind, sst_pt_mapping page, int unsigned core);
    return make_req(page.va + sst_word_t'(8 * core), make_attr(ACCESS_STORE, PRIV_S), slow_space(kind).ctx());
  endfunction

  function automatic sst_word_t slow_free_va(sst_pt_space space);
    sst_word_t va;
    repeat (64) begin
      va = builder.random_va(space, LEVEL_4K);
      if (builder.range_free(space, va, LEVEL_4K)) return va;
    end
    $fatal(1, "measure_l2_hit_slow: no free guest page found");
    return va;
  endfunction

  // New pages whose entries in the holding L1s pass a load and send a store
  // to the L2, which holds a translation that permits the store. Core 0
  // data holds none of them. With spread set every other core holds every
  // page, otherwise page p is held by slow_holder(p) alone.
  task automatic slow_pages(slow_kind_e kind, int unsigned count, bit spread, output sst_pt_mapping pages[$]);
    sst_pt_space space;
    space = slow_space(kind);
    pages.delete();
    for (int p = 0; p < int'(count); p++) begin
      sst_pt_mapping page;
      if (kind == SLOW_D_CLEAR) page = builder.map_random(space, LEVEL_4K, FLAGS_RWX_D_CLEAR);
      else page = builder.map_guest(space, slow_free_va(space), LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K, FLAGS_G_NO_WRITE, 1);
      if (page == null) $fatal(1, "measure_l2_hit_slow: page %0d could not be mapped", p);
      pages.push_back(page);
    end

    // The G-stage entries are filled with the L2 off, so that the L2 never
    // holds the leaf without W.
    if (kind == SLOW_G_STAGE) ctrl_set("L2_EN", 1'b0);
    foreach (pages[p]) begin
      for (int core = 1; core < int'(N_CORES); core++) begin
        if (spread || core == int'(slow_holder(p)))
          env.push(core, PORT_DATA, load_of(space, pages[p].va + sst_word_t'(8 * core)));
      end
    end
    drain(20000);

    // The hypervisor grants W with no fence, which leaves the L1 entries
    // stale, and core 0 refills the L2. For D-clear pages the store of core
    // 0 walks and sets D.
    if (kind == SLOW_G_STAGE) begin
      foreach (pages[p])
        builder.set_flags(space.vm.g_space, sst_word_t'(pages[p].ppn) << PAGE_SHIFT, LEVEL_4K, FLAGS_URWX_AD);
      ctrl_set("L2_EN", 1'b1);
    end
    foreach (pages[p])
      env.push(0, PORT_DATA, kind == SLOW_D_CLEAR ? slow_store(kind, pages[p], 0) : load_of(space, pages[p].va));
    drain(20000);
  endtask

  task automatic slow_measure(slow_kind_e kind);
    string         label;
    sst_pt_mapping pages[$];
    port_req_t     probes[$];
    int            idle[$];
    bit            chosen[N_PORTS];
    int            holding[$];
    int            general[$];
    int            general_ahead[$];
    longint        excluded;
    longint        reads_before;
    int unsigned   stores;
    label = kind == SLOW_D_CLEAR ? "l2 hit after an l1 hit with D clear"
                                 : "l2 hit after an l1 hit failing only G-stage permission";

    // Idle crossbar: one slow miss at a time
    slow_pages(kind, SLOW_IDLE_PAGES, 1'b0, pages);
    reads_before = env.axi.reads;
    foreach (pages[p]) begin
      port_req_t probe;
      probe.core = slow_holder(p);
      probe.port = PORT_DATA;
      probe.req  = slow_store(kind, pages[p], probe.core);
      probes.push_back(probe);
    end
    idle_samples(probes, idle);
    idle_check("measure_l2_hit_slow", label, idle, SLOW_IDLE_PAGES, L2_HIT_IDLE);
    if (env.axi.reads != reads_before) env.error($sformatf("measure_l2_hit_slow: idle %s read memory", label));

    // Full contention: the data ports store to every page of the round in
    // their own order, and the instruction ports fetch the same pages as
    // plain misses, whose samples are kept out.
    foreach (chosen[p]) chosen[p] = 1'b0;
    for (int core = 1; core < int'(N_CORES); core++) chosen[env.port_index(core, PORT_DATA)] = 1'b1;
    stores   = 0;
    excluded = 0;
    for (int round = 0; round < int'(SLOW_ROUNDS); round++) begin
      slow_pages(kind, SLOW_ROUND_PAGES, 1'b1, pages);
      env.latency_clear();
      for (int core = 0; core < int'(N_CORES); core++) begin
        for (int port = 0; port < 2; port++) begin
          sst_pt_mapping order[$];
          if (core == 0 && port == PORT_DATA) continue;
          order = pages;
          order.shuffle();
          foreach (order[p]) begin
            if (port == PORT_DATA) begin
              env.push(core, port, slow_store(kind, order[p], core));
              stores++;
            end else begin
              env.push(core, port, make_req(order[p].va + sst_word_t'(4 * core), make_attr(ACCESS_FETCH, PRIV_S),
                                            slow_space(kind).ctx()));
            end
          end
        end
      end
      drain_split(chosen, 60000);
      split_check("measure_l2_hit_slow");
      foreach (split_holding[0][i]) holding.push_back(split_holding[0][i]);
      foreach (split_general[0][i]) begin
        general.push_back(split_general[0][i]);
        general_ahead.push_back(split_ahead[0][i]);
      end
      excluded += split_excluded[0];
    end
    contention_check("measure_l2_hit_slow", label, holding, general, general_ahead, excluded);
    if (holding.size() + general.size() + excluded != stores)
      env.error($sformatf("measure_l2_hit_slow: %0d of %0d stores to stale entries completed after a miss",
                          holding.size() + general.size() + excluded, stores));
    if (excluded != 0)
      env.error($sformatf("measure_l2_hit_slow: %0d stores to stale entries read memory, the L2 did not answer them",
                          excluded));
  endtask

  // A second store to the page follows the first slow miss by a swept gap.
  // The drain is made one cycle before the completion is presented. A store
  // whose response cycle is the drain cycle must complete in that drain, one
  // whose request cycle is the drain cycle is a plain miss, and one accepted
  // once the fill is written must hit.
  localparam int unsigned JOIN_GAP_FIRST = 2;
  localparam int unsigned JOIN_GAP_LAST  = 9;
  localparam int unsigned JOIN_ROUNDS    = 2;

  // the completion leaves the L1 from flops, one cycle after its drain
  localparam longint DRAIN_TO_COMPLETION = 1;

  task automatic slow_drain_join(slow_kind_e kind);
    string         label;
    sst_pt_mapping pages[$];
    sst_tb_request first [$];
    sst_tb_request second [$];
    int            joined[$];
    int            met[$];
    int            after[$];
    int            late;
    int            met_wrong;
    int            missed_after;
    int unsigned   count;
    label = kind == SLOW_D_CLEAR ? "D clear" : "G-stage only";
    count = (JOIN_GAP_LAST - JOIN_GAP_FIRST + 1) * JOIN_ROUNDS;
    slow_pages(kind, count, 1'b0, pages);

    env.keep_finished = 1'b1;
    env.finished.delete();
    foreach (pages[p]) begin
      int unsigned core;
      longint      start;
      core  = slow_holder(p);
      settle();
      start = env.cycle + 2;
      env.push(core, PORT_DATA, slow_store(kind, pages[p], core), start);
      env.push(core, PORT_DATA, make_req(pages[p].va + 64'h800, make_attr(ACCESS_STORE, PRIV_S), slow_space(kind).ctx()),
               start + JOIN_GAP_FIRST + p % (JOIN_GAP_LAST - JOIN_GAP_FIRST + 1));
      drain(400);
      tick(4);
    end
    env.keep_finished = 1'b0;

    foreach (pages[p]) begin
      sst_tb_request one;
      sst_tb_request two;
      one = null;
      two = null;
      foreach (env.finished[f]) begin
        if (env.finished[f].req.va[VA_W-1:OFFSET_W] != pages[p].va[VA_W-1:OFFSET_W] ||
            env.finished[f].status == LOOKUP_RETRY) continue;
        if (env.finished[f].req.va[OFFSET_W-1:0] == 12'h800) two = env.finished[f];
        else one = env.finished[f];
      end
      if (one == null || two == null) begin
        env.error($sformatf("measure_l2_hit_slow: %s page %0d lost a store of the join sweep", label, p));
        continue;
      end
      first.push_back(one);
      second.push_back(two);
    end

    // gap measured from the second store to the completion of the first
    late         = 0;
    met_wrong    = 0;
    missed_after = 0;
    foreach (first[i]) begin
      longint gap;
      gap = first[i].finish_cycle - second[i].accept_cycle;
      if (gap == DRAIN_TO_COMPLETION + 1) begin
        joined.push_back(int'(second[i].finish_cycle - second[i].accept_cycle));
        if (!second[i].missed || second[i].finish_cycle != first[i].finish_cycle) late++;
      end else if (gap == DRAIN_TO_COMPLETION) begin
        met.push_back(int'(second[i].finish_cycle - second[i].accept_cycle));
        if (!second[i].missed || second[i].finish_cycle <= first[i].finish_cycle) met_wrong++;
      end else if (gap < DRAIN_TO_COMPLETION) begin
        after.push_back(int'(gap));
        if (second[i].status != LOOKUP_HIT) missed_after++;
      end
    end
    $display("MEASURE make test: slow hit (%s) joining a miss entry in its drain cycle, %0d samples, latency min %0d max %0d, %0d not completed in that drain (required: completed in that drain)",
             label, joined.size(), min_of(joined), max_of(joined), late);
    $display("MEASURE make test: slow hit (%s) looked up in the drain cycle of its page, %0d samples, latency min %0d max %0d, %0d not plain misses (required: a plain miss completed after that drain)",
             label, met.size(), min_of(met), max_of(met), met_wrong);
    $display("MEASURE make test: store after the slow fill of its page (%s) was written, %0d samples, %0d not hits",
             label, after.size(), missed_after);
    if (joined.size() == 0) env.error($sformatf("measure_l2_hit_slow: no %s store met the drain cycle", label));
    if (late != 0)
      env.error($sformatf("measure_l2_hit_slow: %0d %s stores joining in the drain cycle did not complete in that drain",
                          late, label));
    if (met.size() == 0) env.error($sformatf("measure_l2_hit_slow: no %s store looked up in the drain cycle", label));
    if (met_wrong != 0)
      env.error($sformatf("measure_l2_hit_slow: %0d %s stores looked up in the drain cycle were not plain misses",
                          met_wrong, label));
    if (after.size() == 0) env.error($sformatf("measure_l2_hit_slow: no %s store followed a written fill", label));
    if (missed_after != 0)
      env.error($sformatf("measure_l2_hit_slow: %0d %s stores missed after the fill of their page was written",
                          missed_after, label));
  endtask

  task automatic test_measure_l2_hit_slow();
    sst_pt_vm vm;
    header_load();
    slow_host  = builder.new_host_space(MODE_SV39, ASID_W'(16'h0a51));
    vm         = builder.new_vm(MODE_SV39, VMID_W'(14'h00a5));
    slow_guest = builder.new_guest_space(vm, MODE_SV48, ASID_W'(16'h0a52));
    env.axi.latency_min = 1;
    env.axi.latency_max = 4;
    slow_measure(SLOW_D_CLEAR);
    slow_measure(SLOW_G_STAGE);
    slow_drain_join(SLOW_D_CLEAR);
    slow_drain_join(SLOW_G_STAGE);
  endtask

  // ---------------------------------------------------------------------------
  // Shootdown
  // ---------------------------------------------------------------------------
  task automatic test_fence_shootdown();
    sst_pt_space     space;
    sst_pt_mapping   mapping;
    sst_lookup_req_t req;
    sst_tb_stale     record;
    sst_fence_t      fence;
    int unsigned     waited;

    env.fence_armed = 1'b1;
    build_host_spaces(1, 8);
    space   = host_spaces[0];
    mapping = builder.map_random(space, LEVEL_4K, FLAGS_RWX_AD);
    req     = make_req(mapping.va, make_attr(ACCESS_LOAD, PRIV_S), space.ctx());
    for (int core = 0; core < N_CORES; core++) env.push(core, PORT_DATA, req);
    drain(2000);

    // Remap, then fence from core 0
    record              = new();
    record.req          = req;
    record.outcome      = env.outcome_of(expect_now(req), 1'b1);
    record.fence_core   = 0;
    record.fence_serial = env.fence_serial[0] + 1;
    record.ack_cycle    = -1;
    env.stale.push_back(record);
    builder.remap(space, mapping.va, LEVEL_4K, builder.random_ppn(LEVEL_4K));

    fence       = '0;
    fence.kind  = FENCE_VS_VA_ASID;
    fence.asid  = space.asid;
    fence.addr  = mapping.va;
    env.fence_queue[0].push_back(fence);
    for (int round = 0; round < 20; round++) begin
      for (int core = 0; core < N_CORES; core++) env.push(core, PORT_DATA, req);
      tick(5);
    end
    waited = 0;
    while (env.fence_acks == 0 && waited < 300) begin
      tick();
      waited++;
    end
    if (env.fence_acks == 0) env.error("fence_shootdown: fence not acknowledged within 300 cycles");
    else if (env.fence_latency[0] > 64) env.error($sformatf("fence_shootdown: acknowledged after %0d cycles, limit 64",
                                                          env.fence_latency[0]));
    for (int core = 0; core < N_CORES; core++) env.push(core, PORT_DATA, req);
    drain(2000);
  endtask

  `include "sst_tb_ring_tests.svh"

  `include "sst_tb_reg_tests.svh"

  `include "sst_tb_spike_tests.svh"

  `include "sst_tb_axi_tests.svh"

  `include "sst_tb_l1_tests.svh"

  `include "sst_tb_napot_tests.svh"

  // ---------------------------------------------------------------------------
  // ring_uncovered_fence_stream_cached
  // ---------------------------------------------------------------------------
  // The last core loads fresh pages one at a time with the walk caches and the
  // L2 on. The pages of a world share their upper table levels, so every walk
  // after the first of a world hits entries that earlier walks of the world
  // inserted. Core 0 fences with one kind per world that covers none of the
  // loads, and each load must make the reads and take the cycles of the same
  // load in a world without fences.
  //
  // A walk-cache probe in the cycle a message reaches the walker pool turns
  // into a miss whatever the message covers. Core 0 therefore presents a fence
  // only when it will reach the pool on an idle ring during a read of the
  // walk, while no probe is made.
  //
  // The cycles up to the first read of a walk depend on arbitration state
  // left by earlier walks (the walker pool offers its walk ready to one slice
  // at a time), and vary by one cycle without fences. The first read is
  // therefore compared within one cycle, and the walk from that read to the
  // completion exactly. A dropped result costs a re-send after the retire or
  // a new walk, far more than that cycle.
  localparam int unsigned CACHED_READ_LATENCY = 56;
  localparam int unsigned CACHED_REGIONS      = 3;
  localparam int unsigned CACHED_REGION_PAGES = 3;
  localparam int unsigned CACHED_LOAD_LIMIT   = 4000;
  localparam int unsigned CACHED_GAP          = 8;
  localparam int unsigned CACHED_MARGIN       = 6;
  localparam int unsigned CACHED_POOL_STAGE   = (N_CORES + N_SLICES) / 2;
  localparam sst_word_t   CACHED_REGION_BYTES = 64'h20_0000;

  localparam bit [VMID_W-1:0] CACHED_OTHER_VMID = 14'h0c7f;
  localparam bit [ASID_W-1:0] CACHED_OTHER_ASID = 16'h0100;

  typedef struct {
    sst_lookup_req_t req;
    int              model_reads;
    bit              done;
    int              reads;
    int              latency;
    int              start;
    int              walk;
    longint          accept_cycle;
    longint          finish_cycle;
    int              fences;
  } cached_load_t;

  int cached_slice = -1;

  // A 1 GiB aligned VA whose pages go to the slice of the first world. The
  // walker pool offers its walk ready to one slice at a time, so walks from
  // another slice could start a cycle apart and the latencies would not
  // compare.
  function automatic sst_word_t cached_base(sst_pt_space space);
    sst_word_t       va;
    bit [VMID_W-1:0] vmid;
    int              slice;
    vmid = sst_ref_ctx_normalize(space.ctx()).vmid;
    repeat (256) begin
      va = builder.random_va(space, LEVEL_1G);
      if (!builder.range_free(space, va, LEVEL_1G)) continue;
      slice = int'(sst_ref_slice_of(va[OFFSET_W+:VPN_W], vmid, N_SLICES));
      if (cached_slice < 0) cached_slice = slice;
      if (slice == cached_slice) return va;
    end
    $fatal(1, "ring_uncovered_fence_stream_cached: no free 1 GiB region in slice %0d", cached_slice);
    return '0;
  endfunction

  // Regions of 4 KiB pages in one 1 GiB range, each over its own 2 MiB of
  // guest-physical pages, visited region by region
  function automatic void cached_world(input sst_pt_space space, output sst_lookup_req_t loads[$]);
    sst_word_t va;
    sst_word_t gpa;
    loads.delete();
    va = cached_base(space);
    if (space.kind == SPACE_GUEST) gpa = builder.random_va(space.vm.g_space, LEVEL_1G);
    for (int r = 0; r < int'(CACHED_REGIONS); r++) begin
      sst_word_t region;
      region = va + sst_word_t'(r) * CACHED_REGION_BYTES;
      if (space.kind == SPACE_GUEST)
        map_region(space, region, gpa + sst_word_t'(r) * CACHED_REGION_BYTES, LEVEL_4K, LEVEL_4K, CACHED_REGION_PAGES);
      else for (int p = 0; p < int'(CACHED_REGION_PAGES); p++)
        void'(builder.map(space, region + sst_word_t'(p) * 4096, builder.random_ppn(LEVEL_4K), LEVEL_4K, FLAGS_RW_AD));
      for (int p = 0; p < int'(CACHED_REGION_PAGES); p++)
        loads.push_back(load_of(space, region + sst_word_t'(p) * 4096 + sst_word_t'(8 * (loads.size() + 1))));
    end
    foreach (loads[k]) if (expect_now(loads[k]).fault != FAULT_NONE)
      $fatal(1, "ring_uncovered_fence_stream_cached: setup gives %s", expect_now(loads[k]).sprint());
  endfunction

  // Operands that keep each kind off the loads: another ASID of the loads' VM,
  // another VM or the host. The address is that of the load in flight.
  function automatic sst_fence_t cached_fence(sst_fence_kind_e kind, sst_pt_space space, sst_lookup_req_t load);
    sst_word_t gpa;
    gpa = sst_word_t'(expect_now(load).gppn) << PAGE_SHIFT;
    case (kind)
      FENCE_VS_VA_ASID: return fence_of(kind, 1'b1, space.vm.vmid, 1'b0, space.asid + CACHED_OTHER_ASID, load.va);
      FENCE_VS_ASID:    return fence_of(kind, 1'b1, space.vm.vmid, 1'b0, space.asid + CACHED_OTHER_ASID, '0);
      FENCE_VS_VA:      return fence_of(kind, 1'b1, CACHED_OTHER_VMID, 1'b0, '0, load.va);
      FENCE_G_GPA:      return fence_of(kind, 1'b1, CACHED_OTHER_VMID, 1'b0, '0, gpa);
      FENCE_G_VMID:     return fence_of(kind, 1'b1, CACHED_OTHER_VMID, 1'b0, '0, '0);
      default:          return fence_of(kind, 1'b0, '0, 1'b0, '0, '0);
    endcase
  endfunction

  // Arrival at the walker pool of a fence presented now, on an idle ring
  function automatic longint cached_arrival(longint accept_cycle);
    return accept_cycle + 2 + longint'(CACHED_POOL_STAGE);
  endfunction

  // One walk read outstanding, and a fence presented now reaches the pool
  // well before its data returns
  function automatic bit cached_window_open();
    longint issued;
    if (env.axi.reads_outstanding != 1) return 1'b0;
    issued = -1;
    foreach (env.axi.id_reads[id]) if (env.axi.id_reads[id] != 0) issued = env.axi.id_since[id];
    if (issued < 0) return 1'b0;
    return cached_arrival(env.cycle + 1) + CACHED_MARGIN <= issued + CACHED_READ_LATENCY;
  endfunction

  // Empty walk caches, so that every world starts cold
  task automatic cached_cold_caches();
    bit [31:0] ctrl;
    ctrl = '0;
    ctrl = field_put("CTRL", "L2_EN", ctrl, 1);
    ctrl = field_put("CTRL", "HW_AD_EN", ctrl, 1);
    ctrl = field_put("CTRL", "LOG_EN", ctrl, 1);
    reg_write("CTRL", ctrl);
    ctrl = field_put("CTRL", "VS_CACHE_EN", ctrl, 1);
    ctrl = field_put("CTRL", "G_CACHE_EN", ctrl, 1);
    ctrl = field_put("CTRL", "PTP_CACHE_EN", ctrl, 1);
    reg_write("CTRL", ctrl);
    settle(CACHED_GAP);
  endtask

  task automatic cached_run(input string label, input sst_pt_space space, input sst_lookup_req_t loads[$],
                            input bit fencing, input sst_fence_kind_e kind, output cached_load_t results[$]);
    int unsigned index;
    int unsigned first_fence;
    int unsigned first_read;
    int          fences;
    int          outside;
    int          worst_overlap;
    longint      reads;
    string       per_load;

    index       = stream_index();
    first_fence = env.fence_log.size();
    first_read  = env.axi.read_log.size();
    results.delete();
    cached_cold_caches();

    foreach (loads[k]) begin
      cached_load_t result;
      int unsigned  first;
      int unsigned  waited;
      result             = '{default: 0};
      result.req         = loads[k];
      result.model_reads = expect_now(loads[k]).reads.size();
      first              = env.finished.size();
      env.push(N_CORES - 1, PORT_DATA, loads[k]);
      waited = 0;
      do begin
        settle();
        waited++;
        if (fencing && env.fence_idle(0) && cached_window_open())
          env.fence_queue[0].push_back(cached_fence(kind, space, loads[k]));
      end while (!stream_port_idle() && waited < CACHED_LOAD_LIMIT);

      for (int i = first; i < env.finished.size(); i++) begin
        sst_tb_request record;
        record = env.finished[i];
        if (env.port_index(record.core, record.port) != index || record.status == LOOKUP_RETRY) continue;
        result.done         = 1'b1;
        result.reads        = int'(record.reads_at_answer - record.reads_at_accept);
        result.accept_cycle = record.accept_cycle;
        result.finish_cycle = record.finish_cycle;
        result.latency      = int'(record.finish_cycle - record.accept_cycle);
      end
      if (!result.done)
        env.error($sformatf("ring_uncovered_fence_stream_cached: %s, load %0d of %h got no final response in %0d cycles",
                            label, k, loads[k].va, CACHED_LOAD_LIMIT));
      results.push_back(result);
      settle(CACHED_GAP);
    end
    wait_fences();
    drain(CACHED_LOAD_LIMIT);

    // first read of each walk
    foreach (results[k]) begin
      longint first_cycle;
      first_cycle = results[k].finish_cycle;
      for (int r = first_read; r < env.axi.read_log.size(); r++)
        if (env.axi.read_log[r].accept > results[k].accept_cycle && env.axi.read_log[r].accept < first_cycle)
          first_cycle = env.axi.read_log[r].accept;
      results[k].start = int'(first_cycle - results[k].accept_cycle);
      results[k].walk  = int'(results[k].finish_cycle - first_cycle);
    end

    // Every fence must have reached the pool inside a read, else a probe may
    // have met it and the counts no longer compare
    outside = 0;
    fences  = 0;
    for (int i = first_fence; i < env.fence_log.size(); i++) begin
      longint arrival;
      bit     during_read;
      if (env.fence_log[i].core != 0) continue;
      fences++;
      arrival = cached_arrival(env.fence_log[i].accept_cycle);
      during_read = 1'b0;
      for (int r = first_read; r < env.axi.read_log.size(); r++)
        if (env.axi.read_log[r].accept < arrival && arrival + 2 <= env.axi.read_log[r].returned) during_read = 1'b1;
      if (!during_read) outside++;
      foreach (results[k])
        if (arrival > results[k].accept_cycle && arrival < results[k].finish_cycle) results[k].fences++;
    end

    reads         = 0;
    worst_overlap = 0;
    per_load      = "";
    foreach (results[k]) begin
      reads += results[k].reads;
      if (results[k].fences > worst_overlap) worst_overlap = results[k].fences;
      per_load = {per_load, $sformatf(" %0d/%0d/%0d", results[k].reads, results[k].start, results[k].latency)};
    end
    $display("MEASURE make test: ring_uncovered_fence_stream_cached, %s: %0d loads, %0d reads, %0d fences, at most %0d fences during one load, reads/first read/cycles per load%s",
             label, results.size(), reads, fences, worst_overlap, per_load);
    if (!fencing) return;

    check_fence_bound($sformatf("ring_uncovered_fence_stream_cached, %s", label), first_fence, bound_of(kind));
    if (outside != 0)
      env.error($sformatf("ring_uncovered_fence_stream_cached: %s, %0d of %0d fences reached the walker pool outside a walk read",
                          label, outside, fences));
    if (fences < loads.size())
      env.error($sformatf("ring_uncovered_fence_stream_cached: %s, only %0d fences during %0d loads", label, fences,
                          loads.size()));

    // Two arrivals during one walk overwrite a descriptor that its holders watch
    if (worst_overlap < 2)
      env.error($sformatf("ring_uncovered_fence_stream_cached: %s, no load saw two fences", label));
  endtask

  // The reads of a walk depend on the inserts of earlier walks, so an insert
  // dropped by a fence shows as more reads in a later load
  function automatic void cached_compare(string label, cached_load_t quiet[$], cached_load_t fenced[$]);
    foreach (fenced[k]) begin
      if (!fenced[k].done || !quiet[k].done) continue;
      if (fenced[k].reads != quiet[k].reads || fenced[k].walk != quiet[k].walk ||
          fenced[k].start > quiet[k].start + 1 || quiet[k].start > fenced[k].start + 1)
        env.error($sformatf("ring_uncovered_fence_stream_cached: %s, load %0d of %h made %0d reads in %0d cycles (first read at %0d) during %0d fences, %0d reads in %0d cycles (first read at %0d) without fences",
                            label, k, fenced[k].req.va, fenced[k].reads, fenced[k].latency, fenced[k].start,
                            fenced[k].fences, quiet[k].reads, quiet[k].latency, quiet[k].start));
    end
  endfunction

  // Every walk after the first of a world must gain from the walk caches
  function automatic void cached_savings(string label, cached_load_t quiet[$]);
    for (int k = 1; k < quiet.size(); k++) begin
      if (quiet[k].done && quiet[k].reads >= quiet[k].model_reads)
        env.error($sformatf("ring_uncovered_fence_stream_cached: %s, load %0d made %0d reads, the model walks it with %0d, so the walk caches were not used",
                            label, k, quiet[k].reads, quiet[k].model_reads));
    end
  endfunction

  task automatic test_ring_uncovered_fence_stream_cached();
    sst_fence_kind_e  nested_kinds[$];
    sst_pt_space      space;
    sst_lookup_req_t  loads[$];
    cached_load_t     quiet[$];
    cached_load_t     fenced[$];

    header_load();
    env.keep_finished     = 1'b1;
    env.axi.log_enable    = 1'b1;
    env.axi.latency_min   = CACHED_READ_LATENCY;
    env.axi.latency_max   = CACHED_READ_LATENCY;
    env.axi.ready_percent = 100;

    // Two-stage worlds, each its own VM: the baseline first, then one per kind.
    // Every virtualized translation is covered by FENCE_G_ALL, which gets a
    // single-stage world below.
    space = builder.new_guest_space(builder.new_vm(MODE_SV39, VMID_W'(14'h0c60)), MODE_SV48, ASID_W'(16'h0c60));
    cached_world(space, loads);
    cached_run("two-stage, no fences", space, loads, 1'b0, FENCE_VS_ALL, quiet);
    cached_savings("two-stage, no fences", quiet);

    nested_kinds = '{FENCE_VS_VA_ASID, FENCE_VS_ASID, FENCE_VS_VA, FENCE_VS_ALL, FENCE_G_GPA, FENCE_G_VMID};
    foreach (nested_kinds[n]) begin
      string label;
      space = builder.new_guest_space(builder.new_vm(MODE_SV39, VMID_W'(14'h0c61 + n)), MODE_SV48,
                                      ASID_W'(16'h0c61 + n));
      label = $sformatf("two-stage, %s", nested_kinds[n].name());
      cached_world(space, loads);
      cached_run(label, space, loads, 1'b1, nested_kinds[n], fenced);
      cached_compare(label, quiet, fenced);
    end

    // Single-stage worlds under FENCE_G_ALL
    space = builder.new_host_space(MODE_SV48, ASID_W'(16'h0c70));
    cached_world(space, loads);
    cached_run("single-stage, no fences", space, loads, 1'b0, FENCE_G_ALL, quiet);
    cached_savings("single-stage, no fences", quiet);

    space = builder.new_host_space(MODE_SV48, ASID_W'(16'h0c71));
    cached_world(space, loads);
    cached_run("single-stage, FENCE_G_ALL", space, loads, 1'b1, FENCE_G_ALL, fenced);
    cached_compare("single-stage, FENCE_G_ALL", quiet, fenced);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  initial begin
    // Drop reset after time zero so every asynchronous reset sees an edge.
    // A flop behind the reset synchronizer whose random start value already
    // equals its reset value sees no edge and is reset at the first clock, so
    // assertions sleep through that first edge.
    $assertoff;
    env   = new();
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    $asserton;
    env.n_cores   = N_CORES;
    env.n_slices  = N_SLICES;
    env.n_walkers = N_WALKERS;
    for (int p = 2 * N_CORES; p < N_PORTS; p++) env.port_enable[p] = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "single_stage";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    builder = new(env.memory, TABLE_BASE, TABLE_BYTES, 64'(seed));
    picker  = new(builder, 64'(seed) + 64'd17);
    env.builder = builder;
    $display("TEST %s seed %0d build %0d cores %0d slices %0d walkers", test_name, seed, N_CORES, N_SLICES, N_WALKERS);

    tick(4);
    rst_n = 1'b1;
    tick(4);

    case (test_name)
      "single_stage":         test_single_stage();
      "backpressure":         test_backpressure();
      "nested":               test_nested();
      "context_ignored_fields": test_context_ignored_fields();
      "axi_errors":           test_axi_errors();
      "ad_competitor":        test_ad_competitor();
      "reset_traffic":        test_reset_traffic();
      "reset_first_cycle":    test_reset_first_cycle();
      "same_page_all_cores":  test_same_page_all_cores();
      "superpage_misaligned": test_superpage_misaligned();
      "merged_permissions":   test_merged_permissions();
      "eight_walkers_ad":     test_eight_walkers_ad();
      "guest_implicit_fault": test_guest_implicit_fault();
      "asid_roots":           test_asid_roots();
      "bare_to_sv39":         test_bare_to_sv39();
      "measure_l1_hit":       test_measure_l1_hit();
      "measure_l2_hit":       test_measure_l2_hit();
      "measure_l2_hit_slow":  test_measure_l2_hit_slow();
      "fence_shootdown":      test_fence_shootdown();
      "regs_access":              test_regs_access();
      "regs_l2_disable":          test_regs_l2_disable();
      "regs_hw_ad_disable":       test_regs_hw_ad_disable();
      "regs_cache_enables":       test_regs_cache_enables();
      "regs_fault_log":           test_regs_fault_log();
      "regs_domains":             test_regs_domains();
      "guest_implicit_fault_ptp": test_guest_implicit_fault_ptp();
      "measure_walk_reads":       test_measure_walk_reads();
      "regs_log_saturation":      test_regs_log_saturation();
      "regs_hw_ad_switch":        test_regs_hw_ad_switch();
      "os_host":                            test_os_host();
      "os_nested":                          test_os_nested();
      "ring_checker_self_test":             test_ring_checker_self_test();
      "ring_miss_sent_behind_fence":        test_ring_miss_sent_behind_fence();
      "ring_walk_result_after_retire":      test_ring_walk_result_after_retire();
      "ring_ad_write_after_ack":            test_ring_ad_write_after_ack();
      "ring_superpage_va_fence_other_page": test_ring_superpage_va_fence_other_page();
      "ring_walk_cache_insert_race":        test_ring_walk_cache_insert_race();
      "ring_slice_done_after_clear":        test_ring_slice_done_after_clear();
      "l1_miss_sent_in_arrival_cycle":      test_l1_miss_sent_in_arrival_cycle();
      "slice_walk_result_in_arrival_cycle": test_slice_walk_result_in_arrival_cycle();
      "l1_drain_in_arrival_cycle":          test_l1_drain_in_arrival_cycle();
      "ring_resend_same_page":              test_ring_resend_same_page();
      "ring_bound_all_cores":               test_ring_bound_all_cores();
      "ring_asid_reuse":                    test_ring_asid_reuse();
      "ring_gpa_fence":                     test_ring_gpa_fence();
      "ring_l2_hit_during_fences":          test_ring_l2_hit_during_fences();
      "ring_freed_table_page":              test_ring_freed_table_page();
      "ring_admission_order":               test_ring_admission_order();
      "ring_fence_at_last_pte":             test_ring_fence_at_last_pte();
      "ring_global_asid_fence":             test_ring_global_asid_fence();
      "ring_axi_stall_fence":               test_ring_axi_stall_fence();
      "ring_hit_every_cycle_fences":        test_ring_hit_every_cycle_fences();
      "fence_type_precision":               test_fence_type_precision();
      "ring_reserved_kind":                 test_ring_reserved_kind();
      "ring_uncovered_fence_stream":        test_ring_uncovered_fence_stream();
      "ring_uncovered_fence_stream_cached": test_ring_uncovered_fence_stream_cached();
      "spike_walks":                        test_spike_walks();
      "axi_sixteen_outstanding":            test_axi_sixteen_outstanding();
      "ring_ad_write_slow_response":        test_ring_ad_write_slow_response();
      "axi_drain_same_cycle":               test_axi_drain_same_cycle();
      "axi_drain_errors":                   test_axi_drain_errors();
      "axi_exclusive_okay":                 test_axi_exclusive_okay();
      "axi_mark_between_exclusive":         test_axi_mark_between_exclusive();
      "axi_both_ids_draining":              test_axi_both_ids_draining();
      "reset_draining_reads":               test_reset_draining_reads();
      "l1_store_d_clear_then_set":          test_l1_store_d_clear_then_set();
      "l1_store_stream_one_copy":           test_l1_store_stream_one_copy();
      "l1_store_d_clear_hw_ad_off":         test_l1_store_d_clear_hw_ad_off();
      "merged_ad_write_denied":             test_merged_ad_write_denied();
      "merged_ad_denied_hw_ad_off":         test_merged_ad_denied_hw_ad_off();
      "slice_row_collision":                test_slice_row_collision();
      "axi_first_id_after_reset":           test_axi_first_id_after_reset();
      "ad_retry_limit":                     test_ad_retry_limit();
      "l1_resent_store_fill":               test_l1_resent_store_fill();
      "napot_sizes":                        test_napot_sizes();
      "napot_reserved":                     test_napot_reserved();
      "pbmte_per_request":                  test_pbmte_per_request();
      "napot_piece_after_fence":            test_napot_piece_after_fence();
      "pbmt_table_flag_merge":              test_pbmt_table_flag_merge();
      "napot_fence_outside_request":        test_napot_fence_outside_request();
      "pbmt_ad_write_bound":                test_pbmt_ad_write_bound();
      "pbmt_types":                         test_pbmt_types();
      "napot_ad_update":                    test_napot_ad_update();
      "napot_fence_each_page":              test_napot_fence_each_page();
      "napot_fence_at_last_pte":            test_napot_fence_at_last_pte();
      default:                $fatal(1, "unknown test %s", test_name);
    endcase
    finish();
  end

  // Hang guard
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", cycle_limit)) cycle_limit = 400000;
    tick(10);
    while (env.cycle <= cycle_limit) tick(1000);
    env.error($sformatf("test ran past %0d cycles", cycle_limit));
    env.dump_outstanding();
    $fatal(1, "RESULT: FAIL %s timed out", test_name);
  end

endmodule
