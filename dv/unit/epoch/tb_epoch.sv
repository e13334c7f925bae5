// =============================================================================
// tb_epoch.sv : fence table and watch sets with reference model
// =============================================================================

module tb_epoch
  import sst_pkg::*;
#(
    parameter int unsigned N_HOLDERS = 4
);

  localparam int unsigned HOLDER_W = (N_HOLDERS > 1) ? $clog2(N_HOLDERS) : 1;
  localparam longint RANDOM_RUN = 200000;
  localparam longint RESET_AT = 120000;

  // one table serves the watch sets of the two L1s of a core
  localparam int unsigned N_SETS = 2;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                                           arrive_valid;
  sst_inval_msg_t                                 arrive_msg;
  logic           [MAX_CORES-1:0]                 retire;
  logic           [MAX_CORES-1:0]                 desc_active;
  sst_fence_t     [MAX_CORES-1:0]                 desc_fence;
  logic           [MAX_CORES-1:0]                 desc_arrive;
  logic           [MAX_CORES-1:0]                 desc_overwrite;
  sst_fence_t                                     desc_evict_fence;
  sst_cover_key_t [   N_SETS-1:0][N_HOLDERS-1:0]  holder_key;
  logic           [   N_SETS-1:0][N_HOLDERS-1:0]  holder_send;
  logic           [   N_SETS-1:0]                 check_valid;
  logic           [   N_SETS-1:0][ HOLDER_W-1:0]  check_holder;
  logic           [   N_SETS-1:0][MAX_CORES-1:0]  check_cover;
  logic           [   N_SETS-1:0]                 check_cover_arriving;
  logic           [   N_SETS-1:0]                 check_drop;
  logic           [   N_SETS-1:0][N_HOLDERS-1:0]  holder_wait;

  sst_fence_table u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .arrive_valid    (arrive_valid),
      .arrive_msg      (arrive_msg),
      .retire          (retire),
      .desc_active     (desc_active),
      .desc_fence      (desc_fence),
      .desc_arrive     (desc_arrive),
      .desc_overwrite  (desc_overwrite),
      .desc_evict_fence(desc_evict_fence)
  );

  for (genvar set = 0; set < N_SETS; set++) begin : g_set
    sst_walk_watch #(
        .N_HOLDERS(N_HOLDERS)
    ) u_watch (
        .clk                 (clk),
        .rst_n               (rst_n),
        .desc_active         (desc_active),
        .desc_arrive         (desc_arrive),
        .desc_overwrite      (desc_overwrite),
        .desc_evict_fence    (desc_evict_fence),
        .retire              (retire),
        .holder_send         (holder_send[set]),
        .holder_key          (holder_key[set]),
        .check_valid         (check_valid[set]),
        .check_holder        (check_holder[set]),
        .check_cover         (check_cover[set]),
        .check_cover_arriving(check_cover_arriving[set]),
        .check_drop          (check_drop[set]),
        .holder_wait         (holder_wait[set])
    );
  end

  // ===========================================================================
  // Stimulus of one cycle
  // ===========================================================================
  typedef struct {
    bit                                          arrive;
    int                                          issuer;
    sst_fence_t                                  fence;
    logic           [MAX_CORES-1:0]              retire;
    logic           [   N_SETS-1:0][N_HOLDERS-1:0] send;
    sst_cover_key_t [   N_SETS-1:0][N_HOLDERS-1:0] request;
    logic           [   N_SETS-1:0]              check;
    logic           [   N_SETS-1:0][ HOLDER_W-1:0] holder;
    sst_cover_key_t [   N_SETS-1:0]              key;
  } stimulus_t;

  typedef enum {
    HOLDER_IDLE,
    HOLDER_SENT,
    HOLDER_DROPPED
  } holder_state_e;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Every arrival of an issuer starts a new generation of its descriptor. A
  // holder watches, per issuer, every generation from the first one it saw
  // onwards, because later arrivals are always added. Only the newest
  // generation is stored. When a watched generation is overwritten, the
  // holder is lost if that generation covers the key of its request, which
  // is known from the send.
  // Each set is modelled as the walk epoch of one L1 with a table of its own,
  // and the two tables would hold the same descriptors because both L1s of a
  // core record the same messages. The model keeps them once.
  bit            model_active             [MAX_CORES];
  bit            model_written            [MAX_CORES];
  int            model_generation         [MAX_CORES];
  sst_fence_t    model_fence              [MAX_CORES];
  int            first_watched            [N_SETS] [N_HOLDERS] [MAX_CORES];
  int            waits_for                [N_SETS] [N_HOLDERS] [MAX_CORES];
  sst_cover_key_t request_key             [N_SETS] [N_HOLDERS];
  bit            model_lost               [N_SETS] [N_HOLDERS];

  // random stimulus state
  holder_state_e holder_state             [N_SETS] [N_HOLDERS];
  longint        check_due                [N_SETS] [N_HOLDERS];

  longint        cycle;
  string         test_name;
  int            directed_set;
  logic [N_SETS-1:0] drop_unused;

  // coverage counters, per set
  int            cover_drop_later_arrival [N_SETS];
  int            cover_drop_arriving      [N_SETS];
  int            cover_drop_lost          [N_SETS];
  int            cover_keep_unwatched     [N_SETS];
  int            cover_keep               [N_SETS];
  int            cover_wait_cycles        [N_SETS];
  int            cover_resend_after_wait  [N_SETS];
  int            cover_retire_in_check    [N_SETS];
  int            cover_evict_may_cover    [N_SETS];
  int            cover_evict_cannot_cover [N_SETS];

  // coverage counters of the pair
  int            cover_both_checks;
  int            cover_split_outcome;
  int            cover_same_key_split;
  int            cover_lost_in_one_set;

  task automatic fail(string message);
    $fatal(1, "cycle %0d (%s): %s", cycle, test_name, message);
  endtask

  task automatic model_reset();
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      model_active[issuer]  = 1'b0;
      model_written[issuer] = 1'b0;
    end
    for (int set = 0; set < N_SETS; set++) begin
      for (int holder = 0; holder < N_HOLDERS; holder++) begin
        holder_state[set][holder] = HOLDER_IDLE;
        model_lost[set][holder]   = 1'b0;
        request_key[set][holder]  = '0;
        for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
          first_watched[set][holder][issuer] = -1;
          waits_for[set][holder][issuer]     = -1;
        end
      end
    end
  endtask

  function automatic bit model_wait(int set, int holder);
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (model_active[issuer] && waits_for[set][holder][issuer] == model_generation[issuer])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit watches(int set, int holder, int issuer);
    return first_watched[set][holder][issuer] >= 0;
  endfunction

  // Written from the kind encodings of the interface specification, not
  // with the package function that the design uses.
  function automatic bit is_reserved(sst_fence_t fence);
    return 3'(fence.kind) == 3'd7;
  endfunction

  function automatic bit recorded(stimulus_t stimulus);
    return stimulus.arrive && !is_reserved(stimulus.fence);
  endfunction

  function automatic logic [MAX_CORES-1:0] model_arrive(stimulus_t stimulus);
    logic [MAX_CORES-1:0] arrive;
    arrive = '0;
    if (recorded(stimulus)) arrive[stimulus.issuer] = 1'b1;
    return arrive;
  endfunction

  function automatic logic [MAX_CORES-1:0] model_written_vector();
    logic [MAX_CORES-1:0] written;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) written[issuer] = model_written[issuer];
    return written;
  endfunction

  // the check of one set, taken on the state before the edge
  function automatic bit model_drop(stimulus_t stimulus, int set);
    bit drop;
    int holder;
    drop   = 1'b0;
    holder = int'(stimulus.holder[set]);
    if (!stimulus.check[set]) return 1'b0;
    if (model_lost[set][holder]) drop = 1'b1;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (watches(set, holder, issuer) && sst_fence_covers(model_fence[issuer], stimulus.key[set])) drop = 1'b1;
    end
    if (stimulus.arrive && sst_fence_covers(stimulus.fence, stimulus.key[set])) drop = 1'b1;
    return drop;
  endfunction

  // the clock edge
  task automatic model_edge(stimulus_t stimulus, logic [N_SETS-1:0] drop);
    int holder;

    // a message of the reserved kind is neither a generation nor watched
    for (int set = 0; set < N_SETS; set++) begin
      if (!drop[set]) continue;
      holder = int'(stimulus.holder[set]);
      for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
        if (watches(set, holder, issuer) && model_active[issuer]
            && sst_fence_covers(model_fence[issuer], stimulus.key[set])) begin
          waits_for[set][holder][issuer] = model_generation[issuer];
        end
      end
      if (stimulus.arrive && sst_fence_covers(stimulus.fence, stimulus.key[set])) begin
        waits_for[set][holder][stimulus.issuer] = model_generation[stimulus.issuer] + 1;
      end
    end

    // the overwritten generation against the request key
    if (recorded(stimulus) && model_written[stimulus.issuer]) begin
      for (int set = 0; set < N_SETS; set++) begin
        for (int other = 0; other < N_HOLDERS; other++) begin
          if (stimulus.send[set][other] || !watches(set, other, stimulus.issuer)) continue;
          if (sst_fence_covers(model_fence[stimulus.issuer], request_key[set][other])) begin
            model_lost[set][other] = 1'b1;
            cover_evict_may_cover[set]++;
          end else begin
            cover_evict_cannot_cover[set]++;
          end
        end
      end
    end

    for (int set = 0; set < N_SETS; set++) begin
      for (int other = 0; other < N_HOLDERS; other++) begin
        if (stimulus.send[set][other]) begin
          model_lost[set][other]  = 1'b0;
          request_key[set][other] = stimulus.request[set][other];
          for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
            first_watched[set][other][issuer] = model_active[issuer] ? model_generation[issuer] : -1;
            waits_for[set][other][issuer]     = -1;
          end
        end
        if (recorded(stimulus) && first_watched[set][other][stimulus.issuer] < 0) begin
          first_watched[set][other][stimulus.issuer] = model_generation[stimulus.issuer] + 1;
        end
      end
    end

    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (stimulus.retire[issuer]) model_active[issuer] = 1'b0;
    end
    if (recorded(stimulus)) begin
      model_generation[stimulus.issuer]++;
      model_active[stimulus.issuer]  = 1'b1;
      model_written[stimulus.issuer] = 1'b1;
      model_fence[stimulus.issuer]   = stimulus.fence;
    end
  endtask

  // ===========================================================================
  // One cycle: drive, compare, advance the model
  // ===========================================================================
  // The cycle runs in its own process, so that the model is compiled once
  // rather than once for every directed step.
  stimulus_t         step_stimulus;
  logic [N_SETS-1:0] step_drop;
  bit                step_pending = 1'b0;

  task automatic step(stimulus_t stimulus, output logic [N_SETS-1:0] drop);
    step_stimulus = stimulus;
    step_pending  = 1'b1;
    wait (!step_pending);
    drop = step_drop;
  endtask

  always begin
    wait (step_pending);
    run_cycle(step_stimulus, step_drop);
    step_pending = 1'b0;
  end

  task automatic run_cycle(stimulus_t stimulus, output logic [N_SETS-1:0] drop);
    logic [N_SETS-1:0]    expected_drop;
    logic [MAX_CORES-1:0] expected_arrive;

    @(negedge clk);
    cycle++;
    arrive_valid      = stimulus.arrive;
    arrive_msg        = '0;
    arrive_msg.issuer = CORE_ID_W'(stimulus.issuer);
    arrive_msg.dest   = MAX_CORES'($urandom());
    arrive_msg.fence  = stimulus.fence;
    retire            = stimulus.retire;
    holder_send       = stimulus.send;
    check_valid       = stimulus.check;
    check_holder      = stimulus.holder;
    for (int set = 0; set < N_SETS; set++) begin
      for (int holder = 0; holder < N_HOLDERS; holder++) holder_key[set][holder] = request_key[set][holder];
    end
    for (int set = 0; set < N_SETS; set++) begin
      check_cover_arriving[set] = stimulus.arrive && sst_fence_covers(stimulus.fence, stimulus.key[set]);

      // a descriptor never written has no fence, so its cover bit is noise
      for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
        if (model_written[issuer])
          check_cover[set][issuer] = sst_fence_covers(model_fence[issuer], stimulus.key[set]);
        else check_cover[set][issuer] = 1'($urandom());
      end
    end
    #1;

    // table outputs of this cycle
    expected_arrive = model_arrive(stimulus);
    if (desc_arrive !== expected_arrive)
      fail($sformatf("desc_arrive %h, model %h", desc_arrive, expected_arrive));
    if (desc_overwrite !== (expected_arrive & model_written_vector()))
      fail($sformatf("desc_overwrite %h, model %h", desc_overwrite, expected_arrive & model_written_vector()));
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (desc_active[issuer] !== model_active[issuer]) begin
        fail($sformatf(
             "desc_active[%0d] %b, model %b", issuer, desc_active[issuer], model_active[issuer]));
      end
      if (model_written[issuer] && desc_fence[issuer] !== model_fence[issuer]) begin
        fail($sformatf("desc_fence[%0d] differs from the last message of its issuer", issuer));
      end
    end

    // watch set outputs of this cycle
    for (int set = 0; set < N_SETS; set++) begin
      expected_drop[set] = model_drop(stimulus, set);
      if (check_drop[set] !== expected_drop[set]) begin
        fail($sformatf("set %0d check_drop %b for holder %0d, model %b", set, check_drop[set],
                       stimulus.holder[set], expected_drop[set]));
      end
      for (int holder = 0; holder < N_HOLDERS; holder++) begin
        if (holder_wait[set][holder] !== model_wait(set, holder)) begin
          fail($sformatf("set %0d holder_wait[%0d] %b, model %b", set, holder, holder_wait[set][holder],
                         model_wait(set, holder)));
        end
        if (holder_wait[set][holder]) cover_wait_cycles[set]++;
      end
    end

    count_reasons(stimulus, expected_drop);
    model_edge(stimulus, expected_drop);
    drop = expected_drop;
  endtask

  function automatic bit lost_watch(int set, int holder);
    return model_lost[set][holder];
  endfunction

  task automatic count_reasons(stimulus_t stimulus, logic [N_SETS-1:0] drop);
    bit lost;
    bit unwatched_cover;
    int holder;

    for (int set = 0; set < N_SETS; set++) begin
      if (!stimulus.check[set]) continue;
      holder          = int'(stimulus.holder[set]);
      lost            = lost_watch(set, holder);
      unwatched_cover = 1'b0;
      for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
        if (!watches(set, holder, issuer) && model_written[issuer]
            && sst_fence_covers(model_fence[issuer], stimulus.key[set])) begin
          unwatched_cover = 1'b1;
        end
        if (stimulus.retire[issuer] && watches(set, holder, issuer)) cover_retire_in_check[set]++;
      end
      if (!drop[set]) begin
        cover_keep[set]++;
        if (unwatched_cover) cover_keep_unwatched[set]++;
      end else if (stimulus.arrive && sst_fence_covers(stimulus.fence, stimulus.key[set])) begin
        cover_drop_arriving[set]++;
      end else if (lost) begin
        cover_drop_lost[set]++;
      end else begin
        cover_drop_later_arrival[set]++;
      end
    end

    // both sets checking in one cycle
    if (stimulus.check == '1) begin
      cover_both_checks++;
      if (drop[0] != drop[1]) begin
        cover_split_outcome++;
        if (stimulus.key[0] == stimulus.key[1]) cover_same_key_split++;
        if (lost_watch(0, int'(stimulus.holder[0])) != lost_watch(1, int'(stimulus.holder[1])))
          cover_lost_in_one_set++;
      end
    end
  endtask

  function automatic stimulus_t quiet();
    stimulus_t stimulus;
    stimulus.arrive = 1'b0;
    stimulus.issuer = 0;
    stimulus.fence  = '0;
    stimulus.retire = '0;
    stimulus.send    = '0;
    stimulus.request = '0;
    stimulus.check   = '0;
    stimulus.holder = '0;
    stimulus.key    = '0;
    return stimulus;
  endfunction

  // ===========================================================================
  // Fences and keys
  // ===========================================================================
  // A small space of contexts and pages, so that about half of the pairs
  // cover each other.
  function automatic sst_fence_t random_fence();
    sst_fence_t fence;
    fence = '0;
    fence.kind = sst_fence_kind_e'($urandom_range(0, 7));
    fence.virt = 1'($urandom());
    fence.vmid = VMID_W'($urandom_range(1, 2));
    fence.all_vmids = ($urandom_range(0, 3) == 0);
    fence.asid = ASID_W'($urandom_range(1, 2));
    fence.addr = {14'b0, 20'b0, 9'($urandom_range(0, 1)), 7'b0, 2'($urandom_range(0, 3)), 12'b0};
    return fence;
  endfunction

  function automatic sst_cover_key_t random_key();
    sst_cover_key_t key;
    key.virt      = 1'($urandom());
    key.vmid      = VMID_W'($urandom_range(1, 2));
    key.asid      = ASID_W'($urandom_range(1, 2));
    key.is_global = ($urandom_range(0, 4) == 0);
    key.vpn       = {20'b0, 9'($urandom_range(0, 1)), 7'b0, 2'($urandom_range(0, 3))};
    key.s1_level  = sst_level_e'($urandom_range(0, 1));
    key.s1_napot  = (key.s1_level == LEVEL_4K) && ($urandom_range(0, 3) == 0);
    return key;
  endfunction

  // request key of a holder, before its result is known
  function automatic sst_cover_key_t random_request_key();
    sst_cover_key_t key;
    key           = random_key();
    key.is_global = 1'b0;
    key.s1_level  = ($urandom_range(0, 1) == 0) ? LEVEL_1G : LEVEL_512G;
    key.s1_napot  = 1'b0;
    return key;
  endfunction

  // key of a 4 KiB host page and fences that do or do not cover it
  localparam logic [VPN_W-1:0] DIRECTED_VPN = VPN_W'('h100);

  function automatic sst_cover_key_t directed_key();
    sst_cover_key_t key;
    key          = '0;
    key.asid     = ASID_W'(5);
    key.vpn      = DIRECTED_VPN;
    key.s1_level = LEVEL_4K;
    return key;
  endfunction

  // the request that the directed result answers, of the widest leaf
  function automatic sst_cover_key_t directed_request_key();
    sst_cover_key_t key;
    key          = directed_key();
    key.s1_level = LEVEL_512G;
    return key;
  endfunction

  // the same page in another address space, which no directed fence covers
  function automatic sst_cover_key_t other_key();
    sst_cover_key_t key;
    key      = directed_key();
    key.asid = ASID_W'(7);
    return key;
  endfunction

  function automatic sst_fence_t directed_fence(bit covering);
    sst_fence_t fence;
    fence      = '0;
    fence.kind = FENCE_VS_VA_ASID;
    fence.asid = ASID_W'(covering ? 5 : 6);
    fence.addr = {14'b0, DIRECTED_VPN, 12'h0};
    return fence;
  endfunction

  // Same address space, another 1 GiB range of the same 512 GiB range. It may
  // cover the directed request but never the directed result.
  function automatic sst_fence_t far_fence();
    sst_fence_t fence;
    fence      = directed_fence(1'b1);
    fence.addr = {14'b0, DIRECTED_VPN | VPN_W'(1 << 18), 12'h0};
    return fence;
  endfunction

  // ===========================================================================
  // Directed helpers
  // ===========================================================================
  // The plain helpers act on directed_set, the _in forms on a named set.
  function automatic stimulus_t with_arrival(stimulus_t base, int issuer, bit covering);
    stimulus_t stimulus;
    stimulus        = base;
    stimulus.arrive = 1'b1;
    stimulus.issuer = issuer;
    stimulus.fence  = directed_fence(covering);
    return stimulus;
  endfunction

  function automatic stimulus_t with_reserved(stimulus_t base, int issuer);
    stimulus_t stimulus;
    stimulus            = with_arrival(base, issuer, 1'b1);
    stimulus.fence.kind = sst_fence_kind_e'(3'd7);
    return stimulus;
  endfunction

  function automatic stimulus_t with_send_in(stimulus_t base, int set, int holder);
    stimulus_t stimulus;
    stimulus                      = base;
    stimulus.send[set][holder]    = 1'b1;
    stimulus.request[set][holder] = directed_request_key();
    return stimulus;
  endfunction

  function automatic stimulus_t with_send(stimulus_t base, int holder);
    return with_send_in(base, directed_set, holder);
  endfunction

  function automatic stimulus_t with_far_arrival(stimulus_t base, int issuer);
    stimulus_t stimulus;
    stimulus       = with_arrival(base, issuer, 1'b1);
    stimulus.fence = far_fence();
    return stimulus;
  endfunction

  function automatic stimulus_t with_retire(stimulus_t base, int issuer);
    stimulus_t stimulus;
    stimulus                = base;
    stimulus.retire[issuer] = 1'b1;
    return stimulus;
  endfunction

  function automatic stimulus_t with_check_in(stimulus_t base, int set, int holder, sst_cover_key_t key);
    stimulus_t stimulus;
    stimulus             = base;
    stimulus.check[set]  = 1'b1;
    stimulus.holder[set] = HOLDER_W'(holder);
    stimulus.key[set]    = key;
    return stimulus;
  endfunction

  function automatic stimulus_t with_check(stimulus_t base, int holder);
    return with_check_in(base, directed_set, holder, directed_key());
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) step(quiet(), drop_unused);
  endtask

  function automatic string outcome(bit drop);
    return drop ? "dropped" : "kept";
  endfunction

  task automatic expect_drop(stimulus_t stimulus, bit expected);
    logic [N_SETS-1:0] drop;
    step(stimulus, drop);
    if (drop[directed_set] != expected)
      fail($sformatf("result %s, expected %s", outcome(drop[directed_set]), outcome(expected)));
  endtask

  // checks in both sets in one cycle
  task automatic expect_pair(stimulus_t stimulus, bit expected_first, bit expected_second);
    logic [N_SETS-1:0] drop;
    step(stimulus, drop);
    if (drop[0] != expected_first || drop[1] != expected_second)
      fail($sformatf("results %s and %s, expected %s and %s", outcome(drop[0]), outcome(drop[1]),
                     outcome(expected_first), outcome(expected_second)));
  endtask

  task automatic expect_wait_in(int set, int holder, bit expected);
    step(quiet(), drop_unused);
    if (holder_wait[set][holder] !== expected) begin
      fail($sformatf("set %0d holder_wait[%0d] %b, expected %b", set, holder, holder_wait[set][holder],
                     expected));
    end
  endtask

  task automatic expect_wait(int holder, bit expected);
    expect_wait_in(directed_set, holder, expected);
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n        = 1'b0;
    arrive_valid = 1'b0;
    retire       = '0;
    holder_send  = '0;
    check_valid  = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic pass(string name);
    $display("DIRECTED %s: ok", name);
  endtask

  // ===========================================================================
  // Directed cases of one watch set
  // ===========================================================================
  task automatic directed_cases(int set);
    string suffix;
    directed_set = set;
    suffix       = $sformatf(" (set %0d)", set);

    // arrival in the send cycle counts, and the holder waits for its retire
    test_name = {"arrival_in_send_cycle", suffix};
    idle(2);
    step(with_send(with_arrival(quiet(), 2, 1'b1), 0), drop_unused);
    idle(2);
    expect_drop(with_check(quiet(), 0), 1'b1);
    expect_wait(0, 1'b1);
    idle(2);
    step(with_retire(quiet(), 2), drop_unused);
    expect_wait(0, 1'b0);
    pass(test_name);

    // descriptor active at the send counts
    test_name = {"active_at_send", suffix};
    step(with_arrival(quiet(), 3, 1'b1), drop_unused);
    idle(2);
    step(with_send(quiet(), 1), drop_unused);
    idle(3);
    expect_drop(with_check(quiet(), 1), 1'b1);
    step(with_retire(quiet(), 3), drop_unused);
    expect_wait(1, 1'b0);
    pass(test_name);

    // descriptor retired before the send does not count, though it covers
    test_name = {"retired_before_send", suffix};
    step(with_arrival(quiet(), 4, 1'b1), drop_unused);
    step(with_retire(quiet(), 4), drop_unused);
    idle(2);
    step(with_send(quiet(), 2), drop_unused);
    idle(2);
    if (!sst_fence_covers(model_fence[4], directed_key())) fail("directed fence does not cover");
    expect_drop(with_check(quiet(), 2), 1'b0);
    expect_wait(2, 1'b0);
    pass(test_name);

    // arrival in the check cycle counts, and the holder waits for its retire
    test_name = {"arrival_in_check_cycle", suffix};
    step(with_send(quiet(), 3), drop_unused);
    idle(3);
    expect_drop(with_check(with_arrival(quiet(), 5, 1'b1), 3), 1'b1);
    expect_wait(3, 1'b1);
    idle(4);
    expect_wait(3, 1'b1);
    step(with_retire(quiet(), 5), drop_unused);
    expect_wait(3, 1'b0);
    pass(test_name);

    // a watched descriptor that does not cover keeps the result
    test_name = {"non_covering_watched", suffix};
    step(with_arrival(quiet(), 7, 1'b0), drop_unused);
    step(with_send(quiet(), 0), drop_unused);
    idle(2);
    expect_drop(with_check(quiet(), 0), 1'b0);
    step(with_retire(quiet(), 7), drop_unused);
    pass(test_name);

    // overwrite of a watched retired descriptor that covers the request drops,
    // with nothing to wait for
    test_name = {"overwrite_of_watched_retired", suffix};
    step(with_arrival(quiet(), 6, 1'b1), drop_unused);
    step(with_send(quiet(), 1), drop_unused);
    step(with_retire(quiet(), 6), drop_unused);
    idle(1);
    step(with_arrival(quiet(), 6, 1'b0), drop_unused);
    idle(1);
    expect_drop(with_check(quiet(), 1), 1'b1);
    expect_wait(1, 1'b0);
    step(with_retire(quiet(), 6), drop_unused);
    pass(test_name);

    // Neither the overwritten descriptor nor its successor covers the
    // request, so the result is kept after the overwrite.
    test_name = {"overwrite_neither_covers", suffix};
    step(with_arrival(quiet(), 6, 1'b0), drop_unused);
    step(with_send(quiet(), 1), drop_unused);
    step(with_retire(quiet(), 6), drop_unused);
    idle(1);
    step(with_arrival(quiet(), 6, 1'b0), drop_unused);
    expect_drop(with_check(quiet(), 1), 1'b0);
    idle(1);
    expect_drop(with_check(quiet(), 1), 1'b0);
    expect_wait(1, 1'b0);
    step(with_retire(quiet(), 6), drop_unused);
    pass(test_name);

    // In the overwrite cycle the table still holds the replaced descriptor,
    // which misses the result. From the next cycle it is tested against the
    // request, which it may cover.
    test_name = {"overwrite_far_check_windows", suffix};
    step(with_far_arrival(quiet(), 4), drop_unused);
    step(with_send(with_send(quiet(), 2), 3), drop_unused);
    step(with_retire(quiet(), 4), drop_unused);
    idle(1);
    expect_drop(with_check(with_arrival(quiet(), 4, 1'b0), 2), 1'b0);
    expect_drop(with_check(quiet(), 3), 1'b1);
    expect_wait(3, 1'b0);
    step(with_retire(quiet(), 4), drop_unused);
    pass(test_name);

    // the replaced descriptor is tested in the cycle after the overwrite
    test_name = {"overwrite_check_next_cycle", suffix};
    step(with_arrival(quiet(), 4, 1'b1), drop_unused);
    step(with_send(with_send(quiet(), 0), 1), drop_unused);
    step(with_retire(quiet(), 4), drop_unused);
    step(with_arrival(quiet(), 4, 1'b0), drop_unused);
    expect_drop(with_check(quiet(), 0), 1'b1);
    idle(1);
    expect_drop(with_check(quiet(), 1), 1'b1);
    step(with_retire(quiet(), 4), drop_unused);
    pass(test_name);

    // a send in the cycle after the overwrite starts a fresh watch
    test_name = {"send_after_overwrite", suffix};
    step(with_arrival(quiet(), 3, 1'b1), drop_unused);
    step(with_send(quiet(), 0), drop_unused);
    step(with_retire(quiet(), 3), drop_unused);
    step(with_arrival(quiet(), 3, 1'b0), drop_unused);
    step(with_send(quiet(), 0), drop_unused);
    idle(1);
    expect_drop(with_check(quiet(), 0), 1'b0);
    step(with_retire(quiet(), 3), drop_unused);
    pass(test_name);

    // retire in the drop cycle leaves nothing to wait for
    test_name = {"retire_in_check_cycle", suffix};
    step(with_arrival(quiet(), 8, 1'b1), drop_unused);
    step(with_send(quiet(), 2), drop_unused);
    idle(1);
    expect_drop(with_check(with_retire(quiet(), 8), 2), 1'b1);
    expect_wait(2, 1'b0);
    pass(test_name);

    // A reserved-kind message from the issuer of a watched retired
    // descriptor is not recorded, so the descriptor is not lost and the
    // result is kept.
    test_name = {"reserved_kind_not_recorded", suffix};
    step(with_arrival(quiet(), 10, 1'b0), drop_unused);
    step(with_send(quiet(), 0), drop_unused);
    step(with_retire(quiet(), 10), drop_unused);
    idle(1);
    step(with_reserved(quiet(), 10), drop_unused);
    idle(1);
    expect_drop(with_check(quiet(), 0), 1'b0);
    step(with_retire(quiet(), 10), drop_unused);
    pass(test_name);

    // a re-send clears the watch set
    test_name = {"resend_clears_watch", suffix};
    step(with_arrival(quiet(), 9, 1'b1), drop_unused);
    step(with_send(quiet(), 3), drop_unused);
    step(with_retire(quiet(), 9), drop_unused);
    step(with_send(quiet(), 3), drop_unused);
    idle(1);
    expect_drop(with_check(quiet(), 3), 1'b0);
    pass(test_name);
  endtask

  // ===========================================================================
  // Directed cases of the pair
  // ===========================================================================
  // The same holder index of the two sets sees one table and must keep its
  // own watch, loss and wait state.
  task automatic pair_cases();

    // a send before the covering arrival drops, a send after its retire keeps
    test_name = "pair_send_before_and_after";
    step(with_send_in(quiet(), 0, 0), drop_unused);
    step(with_arrival(quiet(), 11, 1'b1), drop_unused);
    idle(1);
    step(with_retire(quiet(), 11), drop_unused);
    step(with_send_in(quiet(), 1, 0), drop_unused);
    idle(1);
    expect_pair(with_check_in(with_check_in(quiet(), 0, 0, directed_key()), 1, 0, directed_key()), 1'b1, 1'b0);
    expect_wait_in(0, 0, 1'b0);
    expect_wait_in(1, 0, 1'b0);
    pass(test_name);

    // one drop waits for the retire, the other set's keep does not
    test_name = "pair_wait_of_one_set";
    step(with_send_in(with_send_in(quiet(), 0, 1), 1, 1), drop_unused);
    step(with_arrival(quiet(), 12, 1'b1), drop_unused);
    idle(1);
    expect_pair(with_check_in(with_check_in(quiet(), 0, 1, directed_key()), 1, 1, other_key()), 1'b1, 1'b0);
    expect_wait_in(0, 1, 1'b1);
    expect_wait_in(1, 1, 1'b0);
    idle(3);
    expect_wait_in(0, 1, 1'b1);
    step(with_retire(quiet(), 12), drop_unused);
    expect_wait_in(0, 1, 1'b0);
    pass(test_name);

    // an overwrite loses the descriptor only for the set that watched it
    test_name = "pair_overwrite_in_one_set";
    step(with_arrival(quiet(), 13, 1'b1), drop_unused);
    step(with_send_in(quiet(), 1, 2), drop_unused);
    step(with_retire(quiet(), 13), drop_unused);
    step(with_send_in(quiet(), 0, 2), drop_unused);
    step(with_arrival(quiet(), 13, 1'b0), drop_unused);
    idle(1);
    expect_pair(with_check_in(with_check_in(quiet(), 0, 2, directed_key()), 1, 2, directed_key()), 1'b0, 1'b1);
    expect_wait_in(0, 2, 1'b0);
    expect_wait_in(1, 2, 1'b0);
    step(with_retire(quiet(), 13), drop_unused);
    pass(test_name);

    // an arrival in the check cycle of both sets drops both, and both wait
    test_name = "pair_arrival_in_both_checks";
    step(with_send_in(with_send_in(quiet(), 0, 3), 1, 3), drop_unused);
    idle(2);
    expect_pair(with_check_in(with_check_in(with_arrival(quiet(), 14, 1'b1), 0, 3, directed_key()), 1, 3,
                              directed_key()), 1'b1, 1'b1);
    expect_wait_in(0, 3, 1'b1);
    expect_wait_in(1, 3, 1'b1);
    step(with_retire(quiet(), 14), drop_unused);
    expect_wait_in(0, 3, 1'b0);
    expect_wait_in(1, 3, 1'b0);
    pass(test_name);

    // an arrival in one set's send cycle and the other set's check cycle
    test_name = "pair_send_and_check_in_arrival_cycle";
    step(with_send_in(quiet(), 1, 0), drop_unused);
    idle(1);
    expect_pair(with_check_in(with_send_in(with_arrival(quiet(), 15, 1'b1), 0, 0), 1, 0, directed_key()), 1'b0,
                1'b1);
    idle(1);
    expect_pair(with_check_in(quiet(), 0, 0, directed_key()), 1'b1, 1'b0);
    expect_wait_in(0, 0, 1'b1);
    expect_wait_in(1, 0, 1'b1);
    step(with_retire(quiet(), 15), drop_unused);
    expect_wait_in(0, 0, 1'b0);
    expect_wait_in(1, 0, 1'b0);
    pass(test_name);

    // a re-send in one set leaves the other set's watch in place
    test_name = "pair_resend_in_one_set";
    step(with_arrival(quiet(), 1, 1'b1), drop_unused);
    step(with_send_in(with_send_in(quiet(), 0, 1), 1, 1), drop_unused);
    step(with_retire(quiet(), 1), drop_unused);
    step(with_send_in(quiet(), 0, 1), drop_unused);
    idle(1);
    expect_pair(with_check_in(with_check_in(quiet(), 0, 1, directed_key()), 1, 1, directed_key()), 1'b0, 1'b1);
    pass(test_name);
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  function automatic int pick_issuer();
    int candidates[$];
    int narrow[$];
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (!model_active[issuer]) begin
        candidates.push_back(issuer);
        if (issuer < 4) narrow.push_back(issuer);
      end
    end
    if (narrow.size() > 0 && $urandom_range(0, 9) < 7)
      return narrow[$urandom_range(0, narrow.size()-1)];
    if (candidates.size() > 0) return candidates[$urandom_range(0, candidates.size()-1)];
    return -1;
  endfunction

  task automatic random_cycle();
    stimulus_t         stimulus;
    int                due      [$];
    logic [N_SETS-1:0] drop;
    stimulus = quiet();

    // ring
    if ($urandom_range(0, 99) < 15) begin
      stimulus.issuer = pick_issuer();
      if (stimulus.issuer >= 0) begin
        stimulus.arrive = 1'b1;
        stimulus.fence  = random_fence();
      end else begin
        stimulus.issuer = 0;
      end
    end
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (model_active[issuer] && $urandom_range(0, 99) < 6) stimulus.retire[issuer] = 1'b1;
    end

    for (int set = 0; set < N_SETS; set++) begin
      // one result check per set, from a holder whose response is due
      due.delete();
      for (int holder = 0; holder < N_HOLDERS; holder++) begin
        if (holder_state[set][holder] == HOLDER_SENT && check_due[set][holder] <= cycle + 1)
          due.push_back(holder);
      end
      if (due.size() > 0) begin
        stimulus.check[set]  = 1'b1;
        stimulus.holder[set] = HOLDER_W'(due[$urandom_range(0, due.size() - 1)]);
        stimulus.key[set]    = random_key();
      end

      // sends, and the slice retry that needs a new send
      for (int holder = 0; holder < N_HOLDERS; holder++) begin
        if (stimulus.check[set] && int'(stimulus.holder[set]) == holder) continue;
        case (holder_state[set][holder])
          HOLDER_IDLE: stimulus.send[set][holder] = ($urandom_range(0, 99) < 20);
          HOLDER_DROPPED:
          stimulus.send[set][holder] = !model_wait(set, holder) && ($urandom_range(0, 99) < 40);
          default: begin
            if ($urandom_range(0, 99) < 2) holder_state[set][holder] = HOLDER_IDLE;
          end
        endcase
        if (stimulus.send[set][holder]) stimulus.request[set][holder] = random_request_key();
      end
    end

    // both L1s of a pair often miss the same page
    if (stimulus.check == '1 && $urandom_range(0, 99) < 40) stimulus.key[1] = stimulus.key[0];

    step(stimulus, drop);

    for (int set = 0; set < N_SETS; set++) begin
      for (int holder = 0; holder < N_HOLDERS; holder++) begin
        if (stimulus.send[set][holder]) begin
          if (holder_state[set][holder] == HOLDER_DROPPED) cover_resend_after_wait[set]++;
          holder_state[set][holder] = HOLDER_SENT;
          check_due[set][holder]    = cycle + longint'($urandom_range(1, 40));
        end
      end
      if (stimulus.check[set]) begin
        holder_state[set][int'(stimulus.holder[set])] = drop[set] ? HOLDER_DROPPED : HOLDER_IDLE;
      end
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    cycle                = 0;
    test_name            = "reset";
    directed_set         = 0;
    rst_n                = 1'b1;
    arrive_valid         = 1'b0;
    arrive_msg           = '0;
    retire               = '0;
    holder_send          = '0;
    check_valid          = '0;
    check_holder         = '0;
    check_cover          = '0;
    check_cover_arriving = '0;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) model_generation[issuer] = 0;
    for (int set = 0; set < N_SETS; set++) begin
      cover_drop_later_arrival[set] = 0;
      cover_drop_arriving[set]      = 0;
      cover_drop_lost[set]          = 0;
      cover_keep_unwatched[set]     = 0;
      cover_keep[set]               = 0;
      cover_wait_cycles[set]        = 0;
      cover_resend_after_wait[set]  = 0;
      cover_retire_in_check[set]    = 0;
      cover_evict_may_cover[set]    = 0;
      cover_evict_cannot_cover[set] = 0;
    end
    cover_both_checks     = 0;
    cover_split_outcome   = 0;
    cover_same_key_split  = 0;
    cover_lost_in_one_set = 0;

    // The reset falls after time zero so that the asynchronous reset sees an
    // edge whatever the random initial value of rst_n.
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();

    for (int set = 0; set < N_SETS; set++) directed_cases(set);
    pair_cases();

    test_name = "random";
    for (longint count = 0; count < RANDOM_RUN; count++) begin
      if (count == RESET_AT) reset_dut(2);
      random_cycle();
    end

    for (int set = 0; set < N_SETS; set++) begin
      $display(
          "set %0d drops: watched %0d, arriving %0d, lost %0d; kept %0d, kept with an unwatched cover %0d",
          set, cover_drop_later_arrival[set], cover_drop_arriving[set], cover_drop_lost[set], cover_keep[set],
          cover_keep_unwatched[set]);
      $display("set %0d wait cycles %0d, re-sends after a drop %0d, retires in a check cycle %0d", set,
               cover_wait_cycles[set], cover_resend_after_wait[set], cover_retire_in_check[set]);
      if (cover_drop_later_arrival[set] < 100 || cover_drop_arriving[set] < 20 || cover_drop_lost[set] < 20) begin
        fail("a drop reason was not reached often enough");
      end
      if (cover_keep[set] < 100 || cover_keep_unwatched[set] < 20)
        fail("kept results not reached often enough");
      if (cover_wait_cycles[set] < 100 || cover_resend_after_wait[set] < 20)
        fail("waits not reached often enough");
      $display("set %0d overwritten watched descriptors: may cover %0d, cannot cover %0d", set,
               cover_evict_may_cover[set], cover_evict_cannot_cover[set]);
      if (cover_evict_may_cover[set] < 20 || cover_evict_cannot_cover[set] < 20)
        fail("overwritten watched descriptors not reached often enough");
    end
    $display("pair: both sets checked %0d, outcomes split %0d, split on the same key %0d, loss in one set %0d",
             cover_both_checks, cover_split_outcome, cover_same_key_split, cover_lost_in_one_set);
    if (cover_both_checks < 100 || cover_split_outcome < 50 || cover_same_key_split < 20
        || cover_lost_in_one_set < 10)
      fail("checks of both sets in one cycle not reached often enough");
    $display("RESULT: PASS epoch");
    $finish;
  end

endmodule
