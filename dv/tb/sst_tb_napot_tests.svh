// =============================================================================
// sst_tb_napot_tests.svh : Svnapot and Svpbmt top-level tests
// =============================================================================

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
localparam sst_word_t PAGE_BYTES  = 64'h1000;
localparam sst_word_t NAPOT_BYTES = 64'h1_0000;

function automatic sst_lookup_req_t access_of(sst_pt_space space, sst_word_t va, sst_access_e access = ACCESS_LOAD,
                                              bit s1_pbmte = 1'b1, bit g_pbmte = 1'b1);
  return make_req(va, make_attr(access, PRIV_S, 1'b0, 1'b0, s1_pbmte, g_pbmte), space.ctx());
endfunction

function automatic sst_pbmt_e any_pbmt();
  case ($urandom_range(2))
    0:       return PBMT_PMA;
    1:       return PBMT_NC;
    default: return PBMT_IO;
  endcase
endfunction

// Presents one request, waits for every answer and returns the record of
// the request's own final answer
task automatic answer_of(int unsigned core, int unsigned port, sst_lookup_req_t req, output sst_tb_request record,
                         input int unsigned limit = 3000);
  int unsigned first;
  first = env.finished.size();
  env.push(core, port, req);
  drain(limit);
  record = null;
  for (int i = env.finished.size() - 1; i >= int'(first) && record == null; i--) begin
    if (env.finished[i].core == core && env.finished[i].port == port && env.finished[i].answered &&
        env.finished[i].req.va == req.va && env.finished[i].req.attr == req.attr)
      record = env.finished[i];
  end
  if (record == null) env.error($sformatf("%s: no final answer for core %0d va %h", test_name, core, req.va));
endtask

function automatic string answer_string(sst_tb_request record);
  return $sformatf("%s %s, %0d reads while outstanding", record.from_completion ? "completion" : "hit channel",
                   env.outcome_string(record.seen), record.reads_at_answer - record.reads_at_accept);
endfunction

// A completion of a cold walk carries the combined size exactly
function automatic void expect_walk_size(string label, sst_tb_request record, sst_ref_result expected);
  if (record == null || expected.fault != FAULT_NONE || record.seen.fault != FAULT_NONE) return;
  if (record.reads_at_answer == record.reads_at_accept) begin
    env.error($sformatf("%s: %s: the first access made no walk read", test_name, label));
    return;
  end
  if (record.seen.level != expected.level || record.seen.napot != expected.napot)
    env.error($sformatf("%s: %s: walk answer level %0d napot %0b, model level %0d napot %0b (%s)", test_name, label,
                        record.seen.level, record.seen.napot, expected.level, expected.napot,
                        answer_string(record)));
endfunction

// An answer with no read while it was outstanding came from an L1 or L2
// entry, and an L2 entry of a 64 KiB translation is its 4 KiB piece.
function automatic void expect_piece(string label, sst_tb_request record, sst_ref_result expected);
  if (record == null || !record.from_completion || record.seen.fault != FAULT_NONE || !expected.napot) return;
  if (record.reads_at_answer != record.reads_at_accept) return;
  if (record.seen.napot || record.seen.level != LEVEL_4K)
    env.error($sformatf("%s: %s: an L2 hit on a 64 KiB translation answered level %0d napot %0b, specified the 4 KiB piece",
                        test_name, label, record.seen.level, record.seen.napot));
endfunction

function automatic void expect_status(string label, sst_tb_request record, bit hit);
  if (record == null) return;
  if (hit && (record.from_completion || record.status != LOOKUP_HIT))
    env.error($sformatf("%s: %s: specified an L1 hit, seen %s", test_name, label, answer_string(record)));
  if (!hit && !record.from_completion && record.status == LOOKUP_HIT)
    env.error($sformatf("%s: %s: specified an L1 miss, seen %s", test_name, label, answer_string(record)));
endfunction

// First 4 KiB page of the 64 KiB region that the G stage backs under a
// first-stage leaf, or the leaf itself
function automatic sst_word_t backed_base(sst_pt_mapping mapping);
  sst_word_t base;
  base = mapping.va;
  if (mapping.backed_offset.size() != 0) base += mapping.backed_offset[0];
  return base & ~(NAPOT_BYTES - 1);
endfunction

// ---------------------------------------------------------------------------
// napot_sizes
// ---------------------------------------------------------------------------
// A cold walk answers the combined size, 64 KiB where the smaller leaf is a
// NAPOT page. The 64 KiB L1 entry then hits on all sixteen pages. A fresh L1
// that hits the L2 piece gets that 4 KiB page only, and its next page misses.
task automatic napot_case(string label, int unsigned index, sst_pt_space space, sst_pt_mapping mapping);
  sst_word_t     base;
  sst_ref_result expected;
  sst_tb_request record;
  int unsigned   first_core;
  int unsigned   other_core;
  int unsigned   piece_core;
  int unsigned   first;
  int unsigned   next;
  int unsigned   cold;
  int unsigned   hits;

  if (mapping == null) begin
    env.error($sformatf("napot_sizes: %s: the builder found no room", label));
    return;
  end
  base       = mapping.va + (mapping.backed_offset.size() != 0 ? mapping.backed_offset[0] : 64'h0);
  first      = int'((base >> PAGE_SHIFT) % 16);
  next       = (first + 1) % 16;
  cold       = (first + 6) % 16;
  base       = base & ~(NAPOT_BYTES - 1);
  first_core = (3 * index) % N_CORES;
  other_core = (3 * index + 1) % N_CORES;
  piece_core = (3 * index + 2) % N_CORES;
  expected   = expect_now(access_of(space, base + sst_word_t'(first) * PAGE_BYTES + 8));
  if (expected.fault != FAULT_NONE) begin
    env.error($sformatf("napot_sizes: %s: the model faults the mapped page: %s", label, expected.sprint()));
    return;
  end

  answer_of(first_core, PORT_DATA, access_of(space, base + sst_word_t'(first) * PAGE_BYTES + 8), record);
  expect_walk_size({label, ", first walk"}, record, expected);

  hits = 0;
  for (int page = 0; page < 16; page++) begin
    sst_ref_result neighbour;
    if (page == int'(first)) continue;
    neighbour = expect_now(access_of(space, base + sst_word_t'(page) * PAGE_BYTES + 16));
    answer_of(first_core, PORT_DATA, access_of(space, base + sst_word_t'(page) * PAGE_BYTES + 16), record);
    if (expected.napot) expect_status($sformatf("%s, page %0d after the 64 KiB fill", label, page), record, 1'b1);
    if (record != null && !record.from_completion && record.status == LOOKUP_HIT) hits++;
    if (expected.napot && neighbour.napot != expected.napot)
      env.error($sformatf("napot_sizes: %s: model gives page %0d napot %0b and page %0d napot %0b", label, page,
                          neighbour.napot, first, expected.napot));
  end

  // another L1: the L2 holds the piece of the first page only
  answer_of(other_core, PORT_DATA, access_of(space, base + sst_word_t'(first) * PAGE_BYTES + 24), record);
  expect_piece({label, ", first page from the L2"}, record, expected);
  if (expected.napot && record != null && record.from_completion && record.reads_at_answer == record.reads_at_accept)
  begin
    answer_of(other_core, PORT_DATA, access_of(space, base + sst_word_t'(next) * PAGE_BYTES + 24), record);
    expect_status({label, ", next page after an L2 piece"}, record, 1'b0);
  end

  // a cold page on a third L1 walks and fills 64 KiB
  if (expected.napot) begin
    answer_of(piece_core, PORT_DATA, access_of(space, base + sst_word_t'(cold) * PAGE_BYTES), record);
    expect_walk_size({label, ", cold page walk"}, record, expect_now(access_of(space, base + sst_word_t'(cold) *
                                                                                 PAGE_BYTES)));
  end
  $display("TRACE napot_sizes: %s: level %0d napot %0b type %s, %0d of 15 neighbours hit", label, expected.level,
           expected.napot, expected.mem_type.name(), hits);
endtask

task automatic test_napot_sizes();
  sst_pt_space host;
  sst_pt_vm    vm;
  sst_pt_space guest;
  sst_pt_space g_only;
  sst_level_e  levels[3];
  int unsigned index;

  env.keep_finished   = 1'b1;
  env.axi.latency_min = 2;
  env.axi.latency_max = 6;
  host   = builder.new_host_space(MODE_SV48, ASID_W'(16'h0a01));
  vm     = builder.new_vm(MODE_SV48, VMID_W'(14'h0a02));
  guest  = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h0a03));
  g_only = builder.new_guest_space(vm, MODE_BARE, ASID_W'(16'h0000));
  levels = '{LEVEL_4K, LEVEL_2M, LEVEL_1G};
  index  = 0;

  napot_case("single stage 64 KiB", 0, host,
             builder.map_napot(host, builder.random_va(host, LEVEL_2M), builder.random_ppn(LEVEL_4K), FLAGS_RWX_AD,
                               any_pbmt()));
  napot_case("G stage only 64 KiB", 1, g_only,
             builder.map_napot(g_only, builder.random_va(g_only, LEVEL_2M), builder.random_ppn(LEVEL_4K),
                               FLAGS_URWX_AD, any_pbmt()));
  index = 2;

  // VS stage NAPOT over each G-stage leaf size
  foreach (levels[l]) begin
    napot_case($sformatf("VS 64 KiB over G level %0d", levels[l]), index, guest,
               builder.map_guest(guest, builder.random_va(guest, LEVEL_2M), LEVEL_4K, FLAGS_RWX_AD, levels[l],
                                 FLAGS_URWX_AD, 16, 1'b1, 1'b0, any_pbmt(), any_pbmt()));
    index++;
  end

  // G stage NAPOT under each VS-stage leaf size
  foreach (levels[l]) begin
    napot_case($sformatf("G 64 KiB under VS level %0d", levels[l]), index, guest,
               builder.map_guest(guest, builder.random_va(guest, levels[l] > LEVEL_2M ? levels[l] : LEVEL_2M),
                                 levels[l], FLAGS_RWX_AD, LEVEL_4K, FLAGS_URWX_AD, 1, 1'b0, 1'b1, any_pbmt(),
                                 any_pbmt()));
    index++;
  end

  napot_case("VS 64 KiB over G 64 KiB", index, guest,
             builder.map_guest(guest, builder.random_va(guest, LEVEL_2M), LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K,
                               FLAGS_URWX_AD, 1, 1'b1, 1'b1, any_pbmt(), any_pbmt()));
  if (env.napot_answers == 0) env.error("napot_sizes: no 64 KiB answer was seen");
endtask

// ---------------------------------------------------------------------------
// napot_reserved
// ---------------------------------------------------------------------------
// Every reserved N and PBMT encoding, in each stage and each place a walk
// meets it. A first-stage case is a page fault, a G-stage case a guest-page
// fault with the GPA, implicit where the G stage translates a VS-stage
// table page.
typedef enum int {
  RSVD_SINGLE,
  RSVD_VS,
  RSVD_G_LEAF,
  RSVD_G_TABLE,
  RSVD_G_ONLY
} rsvd_stage_e;

typedef struct {
  sst_corrupt_e kind;
  sst_level_e   level;
} rsvd_case_t;

task automatic reserved_case(rsvd_stage_e stage, rsvd_case_t item, int unsigned index, ref int unsigned checked);
  sst_pt_space   space;
  sst_pt_space   target;
  sst_pt_vm      vm;
  sst_pt_mapping mapping;
  sst_word_t     va;
  sst_word_t     where;
  sst_level_e    leaf_level;
  sst_ref_result expected;
  sst_tb_request record;
  sst_fault_e    stage_fault;
  bit            implicit;
  string         label;

  label = $sformatf("%s %s level %0d", stage.name(), item.kind.name(), item.level);

  // Guest table pages have 4 KiB G-stage leaves, so N at a superpage level
  // is met at the final GPA and in G-stage-only translation instead.
  if (stage == RSVD_G_TABLE && item.kind == CORRUPT_NAPOT_LEVEL) return;

  // The leaf sits at the corrupted level for the leaf kinds, and at 4 KiB
  // below a corrupted pointer.
  leaf_level = (item.kind inside {CORRUPT_NAPOT_LEVEL}) ? item.level : LEVEL_4K;
  if (stage == RSVD_SINGLE) begin
    space   = builder.new_host_space(MODE_SV39, ASID_W'(16'h0b00 + index));
    mapping = builder.map(space, builder.random_va(space, LEVEL_1G), builder.random_ppn(leaf_level), leaf_level,
                          FLAGS_RWX_AD);
    target  = space;
    where   = mapping.va;
  end else begin
    vm    = builder.new_vm(MODE_SV39, VMID_W'(14'h0b00 + index));
    space = builder.new_guest_space(vm, stage == RSVD_G_ONLY ? MODE_BARE : MODE_SV39,
                                    ASID_W'(16'h0b00 + index));
    case (stage)
      RSVD_VS: begin
        mapping = builder.map_guest(space, builder.random_va(space, LEVEL_1G), leaf_level, FLAGS_RWX_AD,
                                    LEVEL_1G, FLAGS_URWX_AD, 1);
        target  = space;
        where   = mapping.va;
      end
      RSVD_G_LEAF: begin
        mapping = builder.map_guest(space, builder.random_va(space, LEVEL_1G), LEVEL_4K, FLAGS_RWX_AD, leaf_level,
                                    FLAGS_URWX_AD, 1);
        target  = vm.g_space;
        where   = sst_word_t'(mapping.ppn) << PAGE_SHIFT;
      end
      RSVD_G_TABLE: begin
        mapping = builder.map_guest(space, builder.random_va(space, LEVEL_1G), LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K,
                                    FLAGS_URWX_AD, 1);
        target  = vm.g_space;
        where   = sst_word_t'(builder.table_of(space, mapping.va, LEVEL_4K)) << PAGE_SHIFT;
      end
      default: begin
        mapping = builder.map(space, builder.random_va(space, LEVEL_1G), builder.random_ppn(leaf_level), leaf_level,
                              FLAGS_URWX_AD);
        target  = space;
        where   = mapping.va;
      end
    endcase
  end
  if (mapping == null) begin
    env.error($sformatf("napot_reserved: %s: the builder found no room", label));
    return;
  end
  va = mapping.va + 64'h40;

  // a pointer kind damages the entry one level above the leaf
  builder.corrupt(target, where, item.kind inside {CORRUPT_NONLEAF_N, CORRUPT_NONLEAF_PBMT} ? LEVEL_2M : item.level,
                  item.kind);

  stage_fault = (stage inside {RSVD_SINGLE, RSVD_VS}) ? FAULT_PAGE : FAULT_GUEST_PAGE;
  implicit    = (stage == RSVD_G_TABLE);
  expected    = expect_now(access_of(space, va));
  if (expected.fault != stage_fault || expected.fault_implicit != implicit)
    env.error($sformatf("napot_reserved: %s: the model gives fault %s implicit %0b, the specification %s implicit %0b",
                        label, expected.fault.name(), expected.fault_implicit, stage_fault.name(), implicit));

  answer_of(index % N_CORES, PORT_DATA, access_of(space, va), record);
  if (record != null) begin
    checked++;
    if (record.seen.fault != stage_fault || record.seen.fault_implicit != implicit)
      env.error($sformatf("napot_reserved: %s: %s, specified fault %s implicit %0b", label, answer_string(record),
                          stage_fault.name(), implicit));
  end

  // a store as well, which must leave the PTE unwritten
  answer_of((index + 1) % N_CORES, PORT_DATA, access_of(space, va + 8, ACCESS_STORE), record);
  if (record != null) checked++;
endtask

task automatic test_napot_reserved();
  rsvd_case_t  cases[$];
  rsvd_stage_e stages[$];
  int unsigned index;
  int unsigned checked;
  longint      writes_before;

  env.keep_finished   = 1'b1;
  env.axi.latency_min = 1;
  env.axi.latency_max = 4;
  cases  = '{'{kind: CORRUPT_NAPOT_LEVEL, level: LEVEL_2M}, '{kind: CORRUPT_NAPOT_LEVEL, level: LEVEL_1G},
             '{kind: CORRUPT_NAPOT_PPN, level: LEVEL_4K}, '{kind: CORRUPT_NONLEAF_N, level: LEVEL_2M},
             '{kind: CORRUPT_NONLEAF_PBMT, level: LEVEL_2M}, '{kind: CORRUPT_PBMT_RSVD, level: LEVEL_4K}};
  stages = '{RSVD_SINGLE, RSVD_VS, RSVD_G_LEAF, RSVD_G_TABLE, RSVD_G_ONLY};
  index   = 0;
  checked = 0;
  writes_before = env.axi.writes;
  foreach (stages[s]) begin
    foreach (cases[c]) begin
      reserved_case(stages[s], cases[c], index, checked);
      index++;
    end
  end
  $display("MEASURE make test: napot_reserved, %0d reserved encodings answered, %0d A/D writes", checked,
           env.axi.writes - writes_before);
  if (env.axi.writes != writes_before)
    env.error($sformatf("napot_reserved: %0d A/D writes for walks that end in a reserved encoding",
                        env.axi.writes - writes_before));
endtask

// ---------------------------------------------------------------------------
// pbmte_per_request
// ---------------------------------------------------------------------------
// One page with NC or IO leaves in each stage, looked up with every pair of
// enables on an L1 hit, an L2 hit and merged misses, with the enables
// changed from one request to the next and no fence in between.
function automatic void pbmte_count(sst_tb_request record, ref int unsigned counts[string]);
  string key;
  string channel;
  if (record == null || !record.answered) return;
  if (record.from_completion) channel = "completion";
  else channel = "hit";
  key = $sformatf("%s/%s/s1 %0b g %0b", channel, record.seen.fault.name(), record.req.attr.s1_pbmte,
                  record.req.attr.g_pbmte);
  if (!counts.exists(key)) counts[key] = 0;
  counts[key]++;
endfunction

task automatic pbmte_page(string label, sst_pt_space space, sst_word_t va, int unsigned core, int unsigned other,
                          ref int unsigned counts[string]);
  sst_tb_request record;
  int unsigned   first;

  // merged misses on the cold page: four requests of one L1 in consecutive
  // cycles, then four L1s in one cycle, each with its own pair of enables
  first = env.finished.size();
  for (int round = 0; round < 4; round++)
    env.push((core + 2) % N_CORES, PORT_DATA, access_of(space, va + 64'h200 + sst_word_t'(8 * round), ACCESS_LOAD,
                                                        round[0], round[1]));
  for (int round = 0; round < 4; round++)
    env.push((core + 3 + round) % N_CORES, PORT_DATA, access_of(space, va + 64'h300, ACCESS_LOAD, round[1],
                                                                round[0]), env.cycle + 2);
  drain(3000);
  for (int i = first; i < env.finished.size(); i++) pbmte_count(env.finished[i], counts);

  // L1 hits after a fill with both enables set
  answer_of(core, PORT_DATA, access_of(space, va), record);
  pbmte_count(record, counts);
  for (int round = 0; round < 8; round++) begin
    bit s1_pbmte;
    bit g_pbmte;
    s1_pbmte = round[0];
    g_pbmte  = round[1];
    answer_of(core, PORT_DATA, access_of(space, va + sst_word_t'(8 * round), ACCESS_LOAD, s1_pbmte, g_pbmte),
              record);
    pbmte_count(record, counts);
  end

  // another L1, so the first answer comes from the L2
  for (int round = 0; round < 4; round++) begin
    answer_of(other, PORT_DATA, access_of(space, va + 64'h100, ACCESS_LOAD, round[0], round[1]), record);
    pbmte_count(record, counts);
  end

  $display("TRACE pbmte_per_request: %s done", label);
endtask

task automatic test_pbmte_per_request();
  sst_pt_space   host;
  sst_pt_vm      vm;
  sst_pt_space   guest;
  sst_pt_space   g_only;
  sst_pt_mapping mapping;
  int unsigned   counts[string];
  string         line;

  env.keep_finished   = 1'b1;
  env.axi.latency_min = 6;
  env.axi.latency_max = 14;
  host   = builder.new_host_space(MODE_SV39, ASID_W'(16'h0c01));
  vm     = builder.new_vm(MODE_SV39, VMID_W'(14'h0c02));
  guest  = builder.new_guest_space(vm, MODE_SV48, ASID_W'(16'h0c03));
  g_only = builder.new_guest_space(vm, MODE_BARE, ASID_W'(16'h0000));

  mapping = builder.map(host, builder.random_va(host, LEVEL_2M), builder.random_ppn(LEVEL_4K), LEVEL_4K,
                        FLAGS_RWX_AD, PBMT_NC);
  pbmte_page("single stage NC", host, mapping.va, 0, 1 % N_CORES, counts);
  mapping = builder.map_guest(guest, builder.random_va(guest, LEVEL_2M), LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K,
                              FLAGS_URWX_AD, 1, 1'b0, 1'b0, PBMT_IO, PBMT_NC);
  pbmte_page("VS IO over G NC", guest, mapping.va, 4 % N_CORES, 5 % N_CORES, counts);
  mapping = builder.map_guest(guest, builder.random_va(guest, LEVEL_2M), LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K,
                              FLAGS_URWX_AD, 1, 1'b0, 1'b0, PBMT_PMA, PBMT_IO);
  pbmte_page("VS PMA over G IO", guest, mapping.va, 8 % N_CORES, 9 % N_CORES, counts);

  // a leaf table page whose G-stage leaf is NC sets the table-page flag
  mapping = builder.map_guest(guest, builder.random_va(guest, LEVEL_2M), LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K,
                              FLAGS_URWX_AD, 1);
  void'(builder.set_table_pbmt(guest, mapping.va, LEVEL_4K, PBMT_NC));
  pbmte_page("VS table page NC", guest, mapping.va, 12 % N_CORES, 13 % N_CORES, counts);

  mapping = builder.map(g_only, builder.random_va(g_only, LEVEL_2M), builder.random_ppn(LEVEL_4K), LEVEL_4K,
                        FLAGS_URWX_AD, PBMT_NC);
  pbmte_page("G stage only NC", g_only, mapping.va, 1 % N_CORES, 2 % N_CORES, counts);

  line = "";
  foreach (counts[key]) line = {line, $sformatf(" [%s] %0d", key, counts[key])};
  $display("MEASURE make test: pbmte_per_request answers:%s", line);

  // every enable must have been seen to act on each channel
  if (!counts.exists("hit/FAULT_PAGE/s1 0 g 1") && !counts.exists("hit/FAULT_PAGE/s1 0 g 0"))
    env.error("pbmte_per_request: no page fault on the hit channel for a first-stage PBMT with its enable clear");
  if (!counts.exists("completion/FAULT_GUEST_PAGE/s1 1 g 0") && !counts.exists("completion/FAULT_GUEST_PAGE/s1 0 g 0"))
    env.error("pbmte_per_request: no guest-page fault on a completion for a G-stage PBMT with its enable clear");
  if (!counts.exists("hit/FAULT_NONE/s1 1 g 1"))
    env.error("pbmte_per_request: no L1 hit with both enables set");
endtask

// ---------------------------------------------------------------------------
// napot_piece_after_fence (review row N1)
// ---------------------------------------------------------------------------
// The L2 holds the piece of page 5 of a NAPOT region. The OS rewrites all
// sixteen PTEs and fences page 0 first. Page 5's old PTE stays a valid
// answer until its own fence, page 0's is dead at the first acknowledgment.
// A core then misses page 5 and loads page 0, which must not reach the old
// frame through a 64 KiB entry built from the piece.
task automatic test_napot_piece_after_fence();
  sst_pt_space   space;
  sst_pt_mapping mapping;
  sst_word_t     pages[$];
  sst_ref_result old_page0;
  sst_ref_result old_page5;
  sst_ref_result new_page0;
  sst_tb_request record;
  int unsigned   os_core;
  longint        serial;

  env.keep_finished   = 1'b1;
  env.axi.latency_min = 2;
  env.axi.latency_max = 6;
  os_core = N_CORES - 1;
  space   = builder.new_host_space(MODE_SV39, ASID_W'(16'h0d01));

  for (int round = 0; round < 4; round++) begin
    mapping = builder.map_napot(space, builder.random_va(space, LEVEL_2M), builder.random_ppn(LEVEL_4K),
                                FLAGS_RWX_AD, round % 2 ? PBMT_NC : PBMT_PMA);
    builder.napot_pages(mapping.va, pages);

    // the piece of page 5 in the L2, and 64 KiB entries in two L1s
    answer_of(0, PORT_DATA, access_of(space, pages[5] + 8), record);
    answer_of(1, PORT_DATA, access_of(space, pages[5] + 16), record);
    expect_piece("page 5 from the L2", record, expect_now(access_of(space, pages[5])));
    answer_of(2, PORT_DATA, access_of(space, pages[9]), record);
    old_page0 = expect_now(access_of(space, pages[0]));
    old_page5 = expect_now(access_of(space, pages[5] + 32));

    // all sixteen PTEs rewritten, each linked to the fence of its own page
    env.os_begin();
    void'(builder.rewrite_napot(space, mapping.va, builder.random_ppn(LEVEL_4K), FLAGS_RWX_AD,
                                round % 2 ? PBMT_IO : PBMT_NC));
    env.os_link_pages(os_core, pages, space);
    new_page0 = expect_now(access_of(space, pages[0]));
    if (new_page0.ppn == old_page0.ppn) env.error("napot_piece_after_fence: the rewrite kept page 0's frame");

    env.fence_queue[os_core].push_back(make_fence(FENCE_VS_VA_ASID, space, pages[0]));
    wait_fences();

    // a fresh L1 misses page 5 and then loads page 0. The old translation
    // of page 5 may still be given, but only as its own 4 KiB page.
    answer_of((3 + round) % N_CORES, PORT_DATA, access_of(space, pages[5] + 32), record);
    if (record != null && record.seen.fault == FAULT_NONE && record.seen.napot && record.seen.ppn == old_page5.ppn)
      env.error($sformatf("napot_piece_after_fence: round %0d page 5 after the fence of page 0 answered the old 64 KiB translation: %s",
                          round, answer_string(record)));
    answer_of((3 + round) % N_CORES, PORT_DATA, access_of(space, pages[0] + 32), record);
    if (record != null && record.seen.fault == FAULT_NONE && record.seen.ppn != new_page0.ppn)
      env.error($sformatf("napot_piece_after_fence: round %0d page 0 after its fence answered %s, new frame %h",
                          round, answer_string(record), new_page0.ppn));
    for (int core = 0; core < 3; core++) begin
      answer_of(core, PORT_DATA, access_of(space, pages[0] + 40), record);
      if (record != null && record.seen.fault == FAULT_NONE && record.seen.ppn != new_page0.ppn)
        env.error($sformatf("napot_piece_after_fence: round %0d core %0d page 0 after its fence answered %s", round,
                            core, answer_string(record)));
    end

    // the other fifteen pages, as the architecture requires
    for (int page = 1; page < 16; page++)
      env.fence_queue[os_core].push_back(make_fence(FENCE_VS_VA_ASID, space, pages[page]));
    wait_fences();
    for (int page = 0; page < 16; page++) env.push(page % 4, PORT_DATA, access_of(space, pages[page] + 48));
    drain(3000);
  end
endtask

// ---------------------------------------------------------------------------
// pbmt_table_flag_merge (review row N2)
// ---------------------------------------------------------------------------
// Two cores of one VM, one with the G-stage enable set and one with it
// clear, miss the same page in the same cycle. A VS-stage table page of the
// walk has a G-stage leaf of type NC. Both orders, their later hits, and a
// walk whose VS-stage walk-cache entry skips the flagged table page.
task automatic test_pbmt_table_flag_merge();
  sst_pt_vm      vm;
  sst_pt_space   guest;
  sst_pt_mapping mapping;
  sst_pt_mapping neighbour;
  sst_tb_request record;
  int unsigned   set_core;
  int unsigned   clear_core;
  int unsigned   implicit_faults;
  int unsigned   translations;

  env.keep_finished   = 1'b1;
  env.axi.latency_min = 8;
  env.axi.latency_max = 16;
  vm    = builder.new_vm(MODE_SV39, VMID_W'(14'h0e21));
  guest = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h0e22));
  implicit_faults = 0;
  translations    = 0;

  for (int round = 0; round < 4; round++) begin
    int unsigned first;
    set_core   = (2 * round) % N_CORES;
    clear_core = (2 * round + 1) % N_CORES;
    mapping = builder.map_guest(guest, free_region(guest), LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K, FLAGS_URWX_AD, 1);

    // the leaf table page in even rounds, the root's child in odd rounds
    void'(builder.set_table_pbmt(guest, mapping.va, round % 2 ? LEVEL_2M : LEVEL_4K, PBMT_NC));

    // one order, then the other, on fresh pages of the same table page
    first = env.finished.size();
    env.push(round < 2 ? set_core : clear_core, PORT_DATA,
             access_of(guest, mapping.va, ACCESS_LOAD, 1'b1, round < 2), env.cycle + 2);
    env.push(round < 2 ? clear_core : set_core, PORT_DATA,
             access_of(guest, mapping.va + 8, ACCESS_LOAD, 1'b1, round >= 2), env.cycle + 2);
    drain(3000);

    // later hits from each core
    for (int k = 0; k < 3; k++) begin
      env.push(set_core, PORT_DATA, access_of(guest, mapping.va + sst_word_t'(16 + 8 * k), ACCESS_LOAD, 1'b1, 1'b1));
      env.push(clear_core, PORT_DATA, access_of(guest, mapping.va + sst_word_t'(16 + 8 * k), ACCESS_LOAD, 1'b1,
                                                1'b0));
    end
    drain(3000);

    // the core with the enable set current clears it on its own warm entry
    env.push(set_core, PORT_DATA, access_of(guest, mapping.va + 64'h80, ACCESS_LOAD, 1'b1, 1'b0));
    drain(3000);

    // a neighbour page under the same table pages: the walk cache holds the
    // pointer past the flagged page from the walk with the enable set
    neighbour = builder.map_guest(guest, mapping.va + 64'h1000, LEVEL_4K, FLAGS_RWX_AD, LEVEL_4K, FLAGS_URWX_AD, 1);
    env.push(clear_core, PORT_DATA, access_of(guest, mapping.va + 64'h1000, ACCESS_LOAD, 1'b1, 1'b0));
    drain(3000);
    env.push(set_core, PORT_DATA, access_of(guest, mapping.va + 64'h1008, ACCESS_LOAD, 1'b1, 1'b1));
    drain(3000);

    for (int i = first; i < env.finished.size(); i++) begin
      sst_tb_request done;
      done = env.finished[i];
      if (!done.answered) continue;
      if (done.req.attr.g_pbmte && done.seen.fault == FAULT_NONE) translations++;
      if (!done.req.attr.g_pbmte) begin
        if (done.seen.fault == FAULT_GUEST_PAGE && done.seen.fault_implicit) implicit_faults++;
        else env.error($sformatf("pbmt_table_flag_merge: round %0d core %0d with the G-stage enable clear: %s, specified an implicit guest-page fault",
                                 round, done.core, answer_string(done)));
      end
    end
  end
  $display("MEASURE make test: pbmt_table_flag_merge, %0d translations with the enable set, %0d implicit faults with it clear",
           translations, implicit_faults);
  if (translations == 0 || implicit_faults == 0) env.error("pbmt_table_flag_merge: one of the outcomes never came");
endtask

// ---------------------------------------------------------------------------
// napot_fence_outside_request (review row N3)
// ---------------------------------------------------------------------------
// A VS-stage 2 MiB page over G-stage 64 KiB or 4 KiB leaves. The guest unmaps
// the 2 MiB page and fences an address inside it but outside the load's
// 64 KiB, swept against an L2 response landing in the L1 and against a walk
// result reaching its MSHR. A result that survives the fence would give the
// old translation after the acknowledgment.
task automatic test_napot_fence_outside_request();
  sst_pt_vm    vm;
  sst_pt_space guest;
  int unsigned rounds;
  int unsigned overlapped [2];

  env.keep_finished   = 1'b1;
  env.axi.latency_min = 2;
  env.axi.latency_max = 2;
  vm     = builder.new_vm(MODE_SV39, VMID_W'(14'h0e31));
  guest  = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h0e32));
  rounds = 0;
  overlapped = '{0, 0};

  for (int g_napot = 0; g_napot < 2; g_napot++) begin
    for (int warm = 0; warm < 2; warm++) begin
      for (int offset = 0; offset < 24; offset += 2) begin
        sst_pt_mapping mapping;
        sst_word_t     in_page;
        sst_word_t     fence_va;
        sst_ref_result walk;
        sst_tb_request record;
        sst_ppn_t      slow;
        int unsigned   core;
        int unsigned   first;
        longint        fence_cycle;

        mapping = builder.map_guest(guest, free_region(guest), LEVEL_2M, FLAGS_RWX_AD, LEVEL_4K, FLAGS_URWX_AD, 1,
                                    1'b0, g_napot[0]);
        if (mapping == null || mapping.backed_offset.size() == 0) begin
          env.error("napot_fence_outside_request: the builder found no room");
          return;
        end
        in_page   = mapping.va + mapping.backed_offset[0] + 64'h28;
        fence_va = mapping.va + ((mapping.backed_offset[0] + 64'h10_0000) & 64'h1f_f000);
        core     = (offset / 2) % N_CORES;

        // warm: the L2 holds the translation, so the response lands from a
        // lookup; cold: the walk's last read is slow
        if (warm) answer_of((core + 1) % N_CORES, PORT_DATA, access_of(guest, in_page), record);
        walk = expect_now(access_of(guest, in_page));
        slow = sst_ppn_t'(walk.reads[$] >> PAGE_SHIFT);
        if (!warm) env.axi.slow_pages[slow] = 4;

        settle();
        first = env.finished.size();
        env.push(core, PORT_DATA, access_of(guest, in_page), env.cycle);
        settle(offset + 1);
        env.os_begin();
        builder.unmap(guest, mapping.va, LEVEL_2M);
        fence_cycle = env.cycle;
        void'(env.os_fence((core + 5) % N_CORES, make_fence(FENCE_VS_VA_ASID, guest, fence_va)));
        wait_fences();
        drain(3000);
        env.axi.slow_pages.delete(slow);

        // the result was in flight when the fence was issued
        for (int i = first; i < env.finished.size(); i++) begin
          if (env.finished[i].core != core || env.finished[i].req.va != in_page || !env.finished[i].answered) continue;
          if (env.finished[i].answer_cycle > fence_cycle) overlapped[warm]++;
        end

        // the old translation must be gone from the requesting L1
        env.push(core, PORT_DATA, access_of(guest, in_page + 8));
        env.push(core, PORT_DATA, access_of(guest, in_page + 64'h1000));
        drain(3000);
        rounds++;
      end
    end
  end
  $display("MEASURE make test: napot_fence_outside_request, %0d rounds, answered after the fence was issued: %0d landing responses, %0d walk results",
           rounds, overlapped[1], overlapped[0]);
  if (overlapped[0] == 0 || overlapped[1] == 0)
    env.error("napot_fence_outside_request: the sweep never had a result in flight at the fence for both kinds");
endtask

task automatic wait_pte_write(sst_pa_t addr, output bit seen, input int unsigned limit = 400);
  int unsigned waited;
  seen   = 1'b0;
  waited = 0;
  while (!seen && waited < limit) begin
    foreach (env.axi.write_log[w]) if ({env.axi.write_log[w].addr[PA_W-1:3], 3'b000} == addr) seen = 1'b1;
    if (!seen) tick();
    waited++;
  end
endtask

// With sixteen fences in one cycle a message can wait for a ring slot, so
// its arrival at the pool is known only to lie between the earliest
// arrival and the acknowledgment. A write on the bus in that window may
// hold it.
function automatic bit write_in_window(sst_pa_t pte, longint earliest, longint ack);
  foreach (env.axi.write_log[w]) begin
    sst_tb_axi_write_t write;
    write = env.axi.write_log[w];
    if ({write.addr[PA_W-1:3], 3'b000} != pte) continue;
    if (write_presented(write) <= ack && (write.response < 0 || write.response >= earliest)) return 1'b1;
  end
  return 1'b0;
endfunction

// ---------------------------------------------------------------------------
// pbmt_ad_write_bound (review row N4)
// ---------------------------------------------------------------------------
// Address fences from every core in one cycle while a store's exclusive A/D
// write goes to a VS-stage leaf in an NC- or IO-typed table page. The pool
// marks a walk when the fence covers its request key, which for this Sv39
// guest is a same-ASID address in the store's 1 GiB range, so such a fence
// whose message found that write on the bus waits for its response and is
// excused from the bound. Other fences mark nothing and must meet it.
task automatic test_pbmt_ad_write_bound();
  sst_pt_vm    vm;
  sst_pt_space guest;
  sst_pt_space other;
  int unsigned excused;
  int unsigned fences;
  int          worst;
  int          worst_excused;
  int unsigned on_bus_by_type [4];

  env.keep_finished   = 1'b0;
  env.axi.latency_min = 2;
  env.axi.latency_max = 12;
  env.axi.log_enable  = 1'b1;
  vm    = builder.new_vm(MODE_SV39, VMID_W'(14'h0e41));
  guest = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h0e42));
  other = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h0e43));
  excused       = 0;
  fences        = 0;
  worst         = 0;
  worst_excused = 0;
  on_bus_by_type = '{default: 0};

  for (int round = 0; round < 16; round++) begin
    sst_pt_mapping      page;
    sst_pa_t            leaf_pte;
    sst_ppn_t           gppn;
    sst_pbmt_e          table_type;
    int unsigned        hold;
    longint             serials [MAX_CORES];
    sst_word_t          fence_va [MAX_CORES];
    longint             covering_serial;
    int unsigned        covering_core;
    bit                 seen;
    ad_stats_t          stats;

    stats      = '{default: 0};
    table_type = round % 2 ? PBMT_IO : PBMT_NC;

    // a device write response is the slow one
    hold = table_type == PBMT_IO ? 80 : 16;
    env.axi.hold_writes = 1'b1;
    page = builder.map_guest(guest, free_region(guest), LEVEL_4K, FLAGS_D_CLEAR | FLAG_X, LEVEL_4K, FLAGS_URWX_AD,
                             1);
    gppn = builder.set_table_pbmt(guest, page.va, LEVEL_4K, table_type);
    leaf_pte = builder.pte_addr(guest, page.va, LEVEL_4K, 1'b0);
    covering_core = round % N_CORES;

    env.axi.exclusive_accept.delete();
    env.push((round + 3) % N_CORES, PORT_DATA, access_of(guest, page.va + 8, ACCESS_STORE));
    wait_exclusive_read(leaf_pte, seen);
    if (!seen) env.error($sformatf("pbmt_ad_write_bound: no exclusive read of the PTE at %h", leaf_pte));

    // half the rounds fence once the write is on the bus, the others at a
    // swept offset from the exclusive read
    if (round % 4 < 2) begin
      wait_pte_write(leaf_pte, seen);
      if (!seen) env.error($sformatf("pbmt_ad_write_bound: round %0d no A/D write to the PTE at %h", round, leaf_pte));
      settle(round / 4);
    end else begin
      settle(round);
    end

    // the hypervisor write-protects the table page for dirty logging and
    // fences it, while every other core fences an unrelated page of another
    // ASID, or of the same ASID inside or outside the store's 1 GiB range
    for (int core = 0; core < N_CORES; core++) begin
      if (core == int'(covering_core)) continue;
      serials[core] = env.fence_serial[core] + env.fence_queue[core].size() + 1;
      if (core % 2) begin
        fence_va[core] = free_region(other);
        env.fence_queue[core].push_back(make_fence(FENCE_VS_VA_ASID, other, fence_va[core]));
      end else begin
        fence_va[core] = core % 4 ? free_region(guest) : page.va ^ (sst_word_t'(1) << 20);
        env.fence_queue[core].push_back(make_fence(FENCE_VS_VA_ASID, guest, fence_va[core]));
      end
    end
    env.os_begin();
    builder.set_flags(vm.g_space, sst_word_t'(gppn) << PAGE_SHIFT, LEVEL_4K, FLAG_V | FLAG_R | FLAG_U | FLAG_A |
                      FLAG_D);
    covering_serial = env.os_fence(covering_core, make_fence(FENCE_G_GPA, vm.g_space, sst_word_t'(gppn) << PAGE_SHIFT));
    serials[covering_core] = covering_serial;
    ticks_releasing(hold, 1'b1, 3000);
    env.axi.hold_writes = 1'b0;
    ticks_releasing(hold, 1'b0, 4000);

    for (int core = 0; core < N_CORES; core++) begin
      sst_tb_fence_record record;
      int                 latency;
      bit                 on_bus;
      bit                 marking;
      record = fence_of_serial(core, serials[core]);
      if (record == null || record.ack_cycle < 0) begin
        env.error($sformatf("pbmt_ad_write_bound: round %0d core %0d fence left no acknowledgment", round, core));
        continue;
      end
      fences++;
      latency = int'(record.ack_cycle - record.request_cycle);
      marking = core == int'(covering_core) || (core % 2 == 0 && (fence_va[core] >> 30) == (page.va >> 30));
      on_bus  = marking && check_writes_at_ack("pbmt_ad_write_bound", leaf_pte, record, stats);
      if (marking && !on_bus) on_bus = write_in_window(leaf_pte, pool_arrival(record), record.ack_cycle);
      if (on_bus && core == int'(covering_core)) on_bus_by_type[table_type]++;
      if (on_bus && latency > int'(ADDRESS_BOUND)) begin
        excused++;
        if (latency > worst_excused) worst_excused = latency;
        $display("TRACE pbmt_ad_write_bound: round %0d %s table page, fence of core %0d acknowledged after %0d cycles with the A/D write on the bus (%s)",
                 round, table_type.name(), core, latency, pte_writes_string(leaf_pte));
      end else begin
        if (latency > worst) worst = latency;
        if (latency > int'(ADDRESS_BOUND))
          env.error($sformatf("pbmt_ad_write_bound: round %0d core %0d %s fence acknowledged after %0d cycles, limit %0d (accepted at %0d, earliest at the pool %0d, acknowledged at %0d; writes to the PTE: %s)",
                              round, core, record.fence.kind.name(), latency, ADDRESS_BOUND, record.accept_cycle,
                              pool_arrival(record), record.ack_cycle, pte_writes_string(leaf_pte)));
      end
    end
    axi_log_clear();
  end
  $display("MEASURE make test: pbmt_ad_write_bound, %0d fences, worst %0d cycles (limit %0d); A/D write on the bus at the pool for NC %0d and IO %0d covering fences; excused past the limit: %0d, worst %0d cycles",
           fences, worst, ADDRESS_BOUND, on_bus_by_type[PBMT_NC], on_bus_by_type[PBMT_IO], excused, worst_excused);
  if (on_bus_by_type[PBMT_NC] == 0 || on_bus_by_type[PBMT_IO] == 0)
    env.error("pbmt_ad_write_bound: a covering fence must meet an A/D write on the bus for each of NC and IO");
  if (env.cache_checks[1][PBMT_NC] == 0 || env.cache_checks[1][PBMT_IO] == 0)
    env.error($sformatf("pbmt_ad_write_bound: A/D writes to NC %0d and IO %0d table pages, both needed",
                        env.cache_checks[1][PBMT_NC], env.cache_checks[1][PBMT_IO]));
endtask

// ---------------------------------------------------------------------------
// pbmt_types
// ---------------------------------------------------------------------------
// The effective type of every pair of VS-stage and G-stage leaf types, and
// of single-stage and G-stage-only leaves, and AxCACHE of every leaf, table
// and A/D access of each kind of walk, against the model walk by walk.
function automatic void walk_caches(string label, sst_ref_result expected, longint first_read, longint first_write);
  int unsigned matched;
  matched = 0;
  for (int r = int'(first_read); r < env.axi.read_log.size(); r++) begin
    sst_tb_axi_read_t read;
    read = env.axi.read_log[r];
    foreach (expected.reads[i]) begin
      if (expected.reads[i] != {read.addr[PA_W-1:3], 3'b000}) continue;
      matched++;
      if (read.cache != expected.axi_cache_of_read(i, env.pma_cache))
        env.error($sformatf("pbmt_types: %s: read of %h has cache %b, the model's walk %b", label, read.addr,
                            read.cache, expected.axi_cache_of_read(i, env.pma_cache)));
    end
  end
  for (int w = int'(first_write); w < env.axi.write_log.size(); w++) begin
    sst_tb_axi_write_t write;
    write = env.axi.write_log[w];
    foreach (expected.ad_updates[i]) begin
      if (expected.ad_updates[i].addr != {write.addr[PA_W-1:3], 3'b000}) continue;
      matched++;
      if (write.cache != expected.axi_cache_of_update(i, env.pma_cache))
        env.error($sformatf("pbmt_types: %s: A/D write of %h has cache %b, the model's walk %b", label, write.addr,
                            write.cache, expected.axi_cache_of_update(i, env.pma_cache)));
    end
  end
  if (matched == 0) env.error($sformatf("pbmt_types: %s: no access of the model's walk was seen", label));
endfunction

task automatic types_case(string label, int unsigned core, sst_pt_space space, sst_word_t va);
  sst_ref_result expected;
  sst_tb_request record;
  longint        first_read;
  longint        first_write;

  // a store to a page with A and D clear walks, reads and writes both stages
  expected    = expect_now(access_of(space, va, ACCESS_STORE));
  first_read  = env.axi.read_log.size();
  first_write = env.axi.write_log.size();
  answer_of(core, PORT_DATA, access_of(space, va, ACCESS_STORE), record);
  if (record != null && record.seen.fault == FAULT_NONE && record.seen.mem_type != expected.mem_type)
    env.error($sformatf("pbmt_types: %s: %s, model type %s", label, answer_string(record), expected.mem_type.name()));
  walk_caches(label, expected, first_read, first_write);

  // the L1 hit gives the same type
  answer_of(core, PORT_DATA, access_of(space, va + 8), record);
  $display("TRACE pbmt_types: %s: type %s, %0d reads and %0d A/D writes", label, expected.mem_type.name(),
           expected.reads.size(), expected.ad_updates.size());
endtask

task automatic test_pbmt_types();
  sst_pbmt_e   types[3];
  sst_pt_space host;
  sst_pt_vm    vm;
  sst_pt_space guest;
  sst_pt_space g_only;
  int unsigned index;

  env.keep_finished   = 1'b1;
  env.axi.log_enable  = 1'b1;
  env.axi.latency_min = 1;
  env.axi.latency_max = 5;
  types  = '{PBMT_PMA, PBMT_NC, PBMT_IO};
  host   = builder.new_host_space(MODE_SV48, ASID_W'(16'h0f01));
  vm     = builder.new_vm(MODE_SV48, VMID_W'(14'h0f02));
  guest  = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h0f03));
  g_only = builder.new_guest_space(vm, MODE_BARE, ASID_W'(16'h0000));
  index  = 0;

  foreach (types[t]) begin
    sst_pt_mapping mapping;
    mapping = builder.map(host, builder.random_va(host, LEVEL_2M), builder.random_ppn(LEVEL_4K), LEVEL_4K,
                          FLAG_V | FLAG_R | FLAG_W, types[t]);
    types_case($sformatf("single stage %s", types[t].name()), index++ % N_CORES, host, mapping.va);
    mapping = builder.map(g_only, builder.random_va(g_only, LEVEL_2M), builder.random_ppn(LEVEL_4K), LEVEL_4K,
                          FLAG_V | FLAG_R | FLAG_W | FLAG_U, types[t]);
    types_case($sformatf("G stage only %s", types[t].name()), index++ % N_CORES, g_only, mapping.va);
  end

  // every pair of leaf types, each over table pages of every type
  foreach (types[s]) begin
    foreach (types[g]) begin
      sst_pt_mapping mapping;
      mapping = builder.map_guest(guest, free_region(guest), LEVEL_4K, FLAG_V | FLAG_R | FLAG_W, LEVEL_4K,
                                  FLAG_V | FLAG_R | FLAG_W | FLAG_U, 1, 1'b0, 1'b0, types[s], types[g]);
      void'(builder.set_table_pbmt(guest, mapping.va, LEVEL_4K, types[(s + g) % 3]));
      void'(builder.set_table_pbmt(guest, mapping.va, LEVEL_2M, types[(s + 2 * g + 1) % 3]));
      types_case($sformatf("VS %s over G %s, leaf table %s", types[s].name(), types[g].name(),
                           types[(s + g) % 3].name()), index++ % N_CORES, guest, mapping.va);
    end
  end
  // the PMA type follows MEM_ATTR, here a value other than its reset
  header_load();
  reg_write("MEM_ATTR", 32'h0000_0002);
  env.pma_cache = 4'h2;
  begin
    sst_pt_mapping mapping;
    mapping = builder.map(host, builder.random_va(host, LEVEL_2M), builder.random_ppn(LEVEL_4K), LEVEL_4K,
                          FLAG_V | FLAG_R | FLAG_W, PBMT_PMA);
    types_case("single stage PMA, PMA_CACHE 0010", index++ % N_CORES, host, mapping.va);
    mapping = builder.map_guest(guest, free_region(guest), LEVEL_4K, FLAG_V | FLAG_R | FLAG_W, LEVEL_4K,
                                FLAG_V | FLAG_R | FLAG_W | FLAG_U, 1, 1'b0, 1'b0, PBMT_PMA, PBMT_NC);
    void'(builder.set_table_pbmt(guest, mapping.va, LEVEL_2M, PBMT_IO));
    types_case("VS PMA over G NC, PMA_CACHE 0010", index++ % N_CORES, guest, mapping.va);
  end
  reg_write("MEM_ATTR", 32'h0000_000f);
  env.pma_cache = 4'hf;

  foreach (types[t]) begin
    if (env.type_answers[types[t]] == 0) env.error($sformatf("pbmt_types: no answer of type %s", types[t].name()));
    if (env.cache_checks[0][types[t]] == 0 || env.cache_checks[1][types[t]] == 0)
      env.error($sformatf("pbmt_types: type %s seen on %0d reads and %0d writes, both needed", types[t].name(),
                          env.cache_checks[0][types[t]], env.cache_checks[1][types[t]]));
  end
endtask

// ---------------------------------------------------------------------------
// napot_ad_update
// ---------------------------------------------------------------------------
// A store to one page of a NAPOT region whose PTEs have A and D clear sets
// them in that page's PTE only, written back as read. A store through the
// 64 KiB L1 entry to another page then makes no write.
task automatic ad_napot_region(string label, int unsigned core, sst_pt_space space, sst_pt_space leaf_space,
                               sst_word_t region, sst_word_t leaf_region);
  sst_pa_t       ptes[16];
  sst_word_t     old_ptes[16];
  sst_ref_result expected;
  sst_tb_request record;
  longint        writes_before;

  for (int page = 0; page < 16; page++) begin
    ptes[page]   = builder.pte_addr(leaf_space, leaf_region + sst_word_t'(page) * PAGE_BYTES, LEVEL_4K, 1'b0);
    old_ptes[page] = env.memory_read(ptes[page]);
  end
  expected = expect_now(access_of(space, region + 7 * PAGE_BYTES, ACCESS_STORE));
  answer_of(core, PORT_DATA, access_of(space, region + 7 * PAGE_BYTES, ACCESS_STORE), record);
  for (int page = 0; page < 16; page++) begin
    sst_word_t current;
    sst_word_t allowed;
    current     = env.memory_read(ptes[page]);
    allowed = (page == 7) ? (old_ptes[page] | (64'd1 << PTE_A_BIT) | (64'd1 << PTE_D_BIT)) : old_ptes[page];
    if (page == 7 && current != allowed)
      env.error($sformatf("napot_ad_update: %s: PTE of page 7 at %h reads %h, specified %h (the PTE as read with A and D)",
                          label, ptes[page], current, allowed));
    if (page != 7 && current != old_ptes[page])
      env.error($sformatf("napot_ad_update: %s: PTE of page %0d at %h changed from %h to %h, only page 7's is written",
                          label, page, ptes[page], old_ptes[page], current));
  end

  // a store through the 64 KiB entry whose D is set
  writes_before = env.axi.writes;
  answer_of(core, PORT_DATA, access_of(space, region + 12 * PAGE_BYTES, ACCESS_STORE), record);
  if (expected.napot) begin
    expect_status({label, ", store to page 12 through the 64 KiB entry"}, record, 1'b1);
    if (env.axi.writes != writes_before)
      env.error($sformatf("napot_ad_update: %s: a store hit on the 64 KiB entry with D set made %0d writes", label,
                          env.axi.writes - writes_before));
  end
endtask

task automatic test_napot_ad_update();
  sst_pt_space   host;
  sst_pt_vm      vm;
  sst_pt_space   guest;
  sst_pt_mapping mapping;

  env.keep_finished   = 1'b1;
  env.axi.latency_min = 2;
  env.axi.latency_max = 6;
  host  = builder.new_host_space(MODE_SV39, ASID_W'(16'h0f11));
  vm    = builder.new_vm(MODE_SV39, VMID_W'(14'h0f12));
  guest = builder.new_guest_space(vm, MODE_SV48, ASID_W'(16'h0f13));

  for (int round = 0; round < 2; round++) begin
    sst_pbmt_e type_of_round;
    type_of_round = round ? PBMT_NC : PBMT_PMA;

    mapping = builder.map_napot(host, free_region(host), builder.random_ppn(LEVEL_4K), FLAGS_AD_CLEAR,
                                type_of_round);
    ad_napot_region($sformatf("single stage %s", type_of_round.name()), round % N_CORES, host, host, mapping.va, mapping.va);

    // VS stage NAPOT with A and D clear over a G-stage 2 MiB leaf
    mapping = builder.map_guest(guest, free_region(guest), LEVEL_4K, FLAGS_AD_CLEAR, LEVEL_2M, FLAGS_URWX_AD, 1,
                                1'b1, 1'b0, type_of_round, PBMT_PMA);
    ad_napot_region($sformatf("VS stage %s", type_of_round.name()), (2 + round) % N_CORES, guest, guest, mapping.va,
                    mapping.va);

    // G stage NAPOT with A and D clear under a VS-stage 2 MiB leaf
    mapping = builder.map_guest(guest, free_region(guest), LEVEL_2M, FLAGS_RWX_AD, LEVEL_4K,
                                FLAGS_AD_CLEAR | FLAG_U, 1, 1'b0, 1'b1, PBMT_PMA, type_of_round);
    ad_napot_region($sformatf("G stage %s", type_of_round.name()), (4 + round) % N_CORES, guest, vm.g_space,
                    backed_base(mapping), (sst_word_t'(mapping.ppn) << PAGE_SHIFT) +
                    (backed_base(mapping) - mapping.va));
  end
endtask

// ---------------------------------------------------------------------------
// napot_fence_each_page
// ---------------------------------------------------------------------------
// A 64 KiB L1 entry is filled, then a fence of one of its 4 KiB pages must
// remove it: the next load of another page of the region misses.
task automatic test_napot_fence_each_page();
  sst_pt_space   host;
  sst_pt_vm      vm;
  sst_pt_space   guest;
  sst_pt_space   spaces[2];
  sst_tb_request record;
  int unsigned   removed;

  env.keep_finished   = 1'b1;
  env.axi.latency_min = 1;
  env.axi.latency_max = 4;
  host   = builder.new_host_space(MODE_SV48, ASID_W'(16'h0f21));
  vm     = builder.new_vm(MODE_SV39, VMID_W'(14'h0f22));
  guest  = builder.new_guest_space(vm, MODE_SV39, ASID_W'(16'h0f23));
  spaces = '{host, guest};
  removed = 0;

  foreach (spaces[s]) begin
    sst_pt_mapping mapping;
    sst_word_t     pages[$];
    if (spaces[s] == host) mapping = builder.map_napot(host, free_region(host), builder.random_ppn(LEVEL_4K),
                                                       FLAGS_RWX_AD, PBMT_PMA);
    else mapping = builder.map_guest(guest, free_region(guest), LEVEL_4K, FLAGS_RWX_AD, LEVEL_2M, FLAGS_URWX_AD, 1,
                                     1'b1, 1'b0);
    builder.napot_pages(mapping.va, pages);
    for (int page = 0; page < 16; page++) begin
      int unsigned probe;
      int unsigned core;
      core  = page % N_CORES;
      probe = (page + 1 + page % 15) % 16;
      if (probe == page) probe = (page + 1) % 16;

      // fill the 64 KiB entry and see it hit
      answer_of(core, PORT_DATA, access_of(spaces[s], pages[probe] + 8), record);
      answer_of(core, PORT_DATA, access_of(spaces[s], pages[page] + 8), record);
      expect_status($sformatf("%s page %0d before its fence", s ? "VS" : "single stage", page), record, 1'b1);

      // fence the page and look up another page of the region
      env.fence_queue[(core + 1) % N_CORES].push_back(make_fence(FENCE_VS_VA_ASID, spaces[s], pages[page] + 64'h10));
      wait_fences();
      answer_of(core, PORT_DATA, access_of(spaces[s], pages[probe] + 16), record);
      expect_status($sformatf("%s page %0d after the fence of page %0d", s ? "VS" : "single stage", probe, page),
                    record, 1'b0);
      if (record != null && (record.from_completion || record.status != LOOKUP_HIT)) removed++;
    end
  end
  $display("MEASURE make test: napot_fence_each_page, %0d of 32 fences removed the 64 KiB L1 entry", removed);
endtask

// ---------------------------------------------------------------------------
// napot_fence_at_last_pte
// ---------------------------------------------------------------------------
// The OS rewrites a NAPOT region and fences one page of it, swept across
// the cycle in which the last PTE of a walk for another page of the region
// returns. Only the fenced page's old PTE is dead at the acknowledgment, so
// a load of that page on the requesting core afterwards must not hit a
// 64 KiB entry filled from the old region.
task automatic test_napot_fence_at_last_pte();
  sst_pt_space space;
  int          window_low;
  int          window_high;
  int unsigned os_core;

  env.keep_finished   = 1'b1;
  env.axi.latency_min = 2;
  env.axi.latency_max = 2;
  space       = builder.new_host_space(MODE_SV39, ASID_W'(16'h0f31));
  window_low  = 1000;
  window_high = -1000;
  os_core     = N_CORES - 1;

  for (int offset = 0; offset < 60; offset += 2) begin
    sst_pt_mapping mapping;
    sst_word_t     pages[$];
    sst_word_t     order[$];
    sst_ref_result walk;
    sst_pa_t       last_read;
    sst_ppn_t      slow;
    longint        fence_cycle;
    int unsigned   core;
    int unsigned   fenced;
    int unsigned   requested;

    mapping   = builder.map_napot(space, free_region(space), builder.random_ppn(LEVEL_4K), FLAGS_RWX_AD,
                                  offset % 4 ? PBMT_PMA : PBMT_NC);
    builder.napot_pages(mapping.va, pages);
    requested = (offset / 2) % 16;
    fenced    = (requested + 3) % 16;
    core      = (offset / 2) % (N_CORES - 1);
    walk      = expect_now(access_of(space, pages[requested]));
    last_read = walk.reads[$];
    slow      = sst_ppn_t'(last_read >> PAGE_SHIFT);
    env.axi.slow_pages[slow] = 0;
    env.axi.read_return_cycle.delete();

    settle();
    env.push(core, PORT_DATA, access_of(space, pages[requested] + 8), env.cycle);
    settle(offset / 2 + 1);
    fence_cycle = env.cycle;

    // the fenced page first, then the rest in order, each PTE dead at the
    // acknowledgment of its own fence
    order = '{pages[fenced]};
    foreach (pages[page]) if (page != int'(fenced)) order.push_back(pages[page]);
    env.os_begin();
    void'(builder.rewrite_napot(space, mapping.va, builder.random_ppn(LEVEL_4K), FLAGS_RWX_AD, PBMT_IO));
    env.os_link_pages(os_core, order, space);
    env.os_end();
    env.fence_queue[os_core].push_back(make_fence(FENCE_VS_VA_ASID, space, pages[fenced]));
    wait_fences();
    drain(3000);
    if (env.axi.read_return_cycle.exists(last_read)) begin
      int relative;
      relative = int'(env.axi.read_return_cycle[last_read] - fence_cycle);
      if (relative < window_low) window_low = relative;
      if (relative > window_high) window_high = relative;
    end
    env.axi.slow_pages.delete(slow);

    // the fenced page on the requesting core, then the rest of the region
    env.push(core, PORT_DATA, access_of(space, pages[fenced] + 16));
    drain(3000);
    for (int k = 1; k < order.size(); k++) env.fence_queue[os_core].push_back(make_fence(FENCE_VS_VA_ASID, space,
                                                                                         order[k]));
    wait_fences();
  end
  $display("MEASURE make test: napot_fence_at_last_pte, last PTE returned from %0d to %0d cycles after the rewrite",
           window_low, window_high);
  if (window_low > 0 || window_high < 0) env.error("napot_fence_at_last_pte: sweep missed the window");
endtask
