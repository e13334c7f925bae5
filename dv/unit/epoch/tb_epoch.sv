// =============================================================================
// tb_epoch.sv : walk epoch unit testbench with reference model
// =============================================================================

module tb_epoch
  import sst_pkg::*;
#(
    parameter int unsigned N_HOLDERS = 4
);

  localparam int unsigned HOLDER_W = (N_HOLDERS > 1) ? $clog2(N_HOLDERS) : 1;
  localparam longint RANDOM_RUN = 200000;
  localparam longint RESET_AT = 120000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                           arrive_valid;
  sst_inval_msg_t                 arrive_msg;
  logic           [MAX_CORES-1:0] retire;
  logic           [N_HOLDERS-1:0] holder_send;
  logic                           check_valid;
  logic           [ HOLDER_W-1:0] check_holder;
  logic           [MAX_CORES-1:0] check_cover;
  logic                           check_cover_arriving;
  logic                           check_drop;
  logic           [N_HOLDERS-1:0] holder_wait;
  logic           [MAX_CORES-1:0] desc_active;
  sst_fence_t     [MAX_CORES-1:0] desc_fence;

  sst_walk_epoch #(
      .N_HOLDERS(N_HOLDERS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .arrive_valid        (arrive_valid),
      .arrive_msg          (arrive_msg),
      .retire              (retire),
      .holder_send         (holder_send),
      .check_valid         (check_valid),
      .check_holder        (check_holder),
      .check_cover         (check_cover),
      .check_cover_arriving(check_cover_arriving),
      .check_drop          (check_drop),
      .holder_wait         (holder_wait),
      .desc_active         (desc_active),
      .desc_fence          (desc_fence)
  );

  // ===========================================================================
  // Stimulus of one cycle
  // ===========================================================================
  typedef struct {
    bit                   arrive;
    int                   issuer;
    sst_fence_t           fence;
    logic [MAX_CORES-1:0] retire;
    logic [N_HOLDERS-1:0] send;
    bit                   check;
    int                   holder;
    sst_cover_key_t       key;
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
  // generation is stored, so a watched older one means the storage was lost.
  bit            model_active             [MAX_CORES];
  bit            model_written            [MAX_CORES];
  int            model_generation         [MAX_CORES];
  sst_fence_t    model_fence              [MAX_CORES];
  int            first_watched            [N_HOLDERS] [MAX_CORES];
  int            waits_for                [N_HOLDERS] [MAX_CORES];

  // random stimulus state
  holder_state_e holder_state             [N_HOLDERS];
  longint        check_due                [N_HOLDERS];

  longint        cycle;
  string         test_name;
  bit            drop_unused;

  // coverage counters
  int            cover_drop_later_arrival;
  int            cover_drop_arriving;
  int            cover_drop_lost;
  int            cover_keep_unwatched;
  int            cover_keep;
  int            cover_wait_cycles;
  int            cover_resend_after_wait;
  int            cover_retire_in_check;

  task automatic fail(string message);
    $fatal(1, "cycle %0d (%s): %s", cycle, test_name, message);
  endtask

  task automatic model_reset();
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      model_active[issuer]  = 1'b0;
      model_written[issuer] = 1'b0;
    end
    for (int holder = 0; holder < N_HOLDERS; holder++) begin
      holder_state[holder] = HOLDER_IDLE;
      for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
        first_watched[holder][issuer] = -1;
        waits_for[holder][issuer]     = -1;
      end
    end
  endtask

  function automatic bit model_wait(int holder);
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (model_active[issuer] && waits_for[holder][issuer] == model_generation[issuer])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit watches(int holder, int issuer);
    return first_watched[holder][issuer] >= 0;
  endfunction

  // Written from the kind encodings of the interface specification, not
  // with the package function that the design uses.
  function automatic bit is_reserved(sst_fence_t fence);
    return 3'(fence.kind) == 3'd7;
  endfunction

  // the check, taken on the state before the edge
  function automatic bit model_drop(stimulus_t stimulus);
    bit drop;
    drop = 1'b0;
    if (!stimulus.check) return 1'b0;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (watches(stimulus.holder, issuer)) begin
        if (first_watched[stimulus.holder][issuer] < model_generation[issuer]) drop = 1'b1;
        else if (sst_fence_covers(model_fence[issuer], stimulus.key)) drop = 1'b1;
      end
    end
    if (stimulus.arrive && sst_fence_covers(stimulus.fence, stimulus.key)) drop = 1'b1;
    return drop;
  endfunction

  // the clock edge
  task automatic model_edge(stimulus_t stimulus, bit drop);
    // a message of the reserved kind is neither a generation nor watched
    bit recorded;
    recorded = stimulus.arrive && !is_reserved(stimulus.fence);
    if (drop) begin
      for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
        if (watches(
                stimulus.holder, issuer
            ) && model_active[issuer] && sst_fence_covers(
                model_fence[issuer], stimulus.key
            )) begin
          waits_for[stimulus.holder][issuer] = model_generation[issuer];
        end
      end
      if (stimulus.arrive && sst_fence_covers(stimulus.fence, stimulus.key)) begin
        waits_for[stimulus.holder][stimulus.issuer] = model_generation[stimulus.issuer] + 1;
      end
    end

    for (int holder = 0; holder < N_HOLDERS; holder++) begin
      if (stimulus.send[holder]) begin
        for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
          first_watched[holder][issuer] = model_active[issuer] ? model_generation[issuer] : -1;
          waits_for[holder][issuer]     = -1;
        end
      end
      if (recorded && first_watched[holder][stimulus.issuer] < 0) begin
        first_watched[holder][stimulus.issuer] = model_generation[stimulus.issuer] + 1;
      end
    end

    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (stimulus.retire[issuer]) model_active[issuer] = 1'b0;
    end
    if (recorded) begin
      model_generation[stimulus.issuer]++;
      model_active[stimulus.issuer]  = 1'b1;
      model_written[stimulus.issuer] = 1'b1;
      model_fence[stimulus.issuer]   = stimulus.fence;
    end
  endtask

  // ===========================================================================
  // One cycle: drive, compare, advance the model
  // ===========================================================================
  task automatic step(stimulus_t stimulus, output bit drop);
    bit expected_drop;

    @(negedge clk);
    cycle++;
    arrive_valid         = stimulus.arrive;
    arrive_msg           = '0;
    arrive_msg.issuer    = CORE_ID_W'(stimulus.issuer);
    arrive_msg.dest      = MAX_CORES'($urandom());
    arrive_msg.fence     = stimulus.fence;
    retire               = stimulus.retire;
    holder_send          = stimulus.send;
    check_valid          = stimulus.check;
    check_holder         = HOLDER_W'(stimulus.holder);
    check_cover_arriving = stimulus.arrive && sst_fence_covers(stimulus.fence, stimulus.key);

    // a descriptor never written has no fence, so its cover bit is noise
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (model_written[issuer])
        check_cover[issuer] = sst_fence_covers(model_fence[issuer], stimulus.key);
      else check_cover[issuer] = 1'($urandom());
    end
    #1;

    // outputs of this cycle
    expected_drop = model_drop(stimulus);
    if (check_drop !== expected_drop) begin
      fail($sformatf(
           "check_drop %b for holder %0d, model %b", check_drop, stimulus.holder, expected_drop));
    end
    for (int holder = 0; holder < N_HOLDERS; holder++) begin
      if (holder_wait[holder] !== model_wait(holder)) begin
        fail($sformatf(
             "holder_wait[%0d] %b, model %b", holder, holder_wait[holder], model_wait(holder)));
      end
      if (holder_wait[holder]) cover_wait_cycles++;
    end
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (desc_active[issuer] !== model_active[issuer]) begin
        fail($sformatf(
             "desc_active[%0d] %b, model %b", issuer, desc_active[issuer], model_active[issuer]));
      end
      if (model_written[issuer] && desc_fence[issuer] !== model_fence[issuer]) begin
        fail($sformatf("desc_fence[%0d] differs from the last message of its issuer", issuer));
      end
    end

    count_reasons(stimulus, expected_drop);
    model_edge(stimulus, expected_drop);
    drop = expected_drop;
  endtask

  task automatic count_reasons(stimulus_t stimulus, bit drop);
    bit lost;
    bit unwatched_cover;
    if (!stimulus.check) return;
    lost            = 1'b0;
    unwatched_cover = 1'b0;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (watches(
              stimulus.holder, issuer
          ) && first_watched[stimulus.holder][issuer] < model_generation[issuer]) begin
        lost = 1'b1;
      end
      if (!watches(
              stimulus.holder, issuer
          ) && model_written[issuer] && sst_fence_covers(
              model_fence[issuer], stimulus.key
          )) begin
        unwatched_cover = 1'b1;
      end
      if (stimulus.retire[issuer] && watches(stimulus.holder, issuer)) cover_retire_in_check++;
    end
    if (!drop) begin
      cover_keep++;
      if (unwatched_cover) cover_keep_unwatched++;
    end else if (stimulus.arrive && sst_fence_covers(stimulus.fence, stimulus.key)) begin
      cover_drop_arriving++;
    end else if (lost) begin
      cover_drop_lost++;
    end else begin
      cover_drop_later_arrival++;
    end
  endtask

  function automatic stimulus_t quiet();
    stimulus_t stimulus;
    stimulus.arrive = 1'b0;
    stimulus.issuer = 0;
    stimulus.fence  = '0;
    stimulus.retire = '0;
    stimulus.send   = '0;
    stimulus.check  = 1'b0;
    stimulus.holder = 0;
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

  function automatic sst_fence_t directed_fence(bit covering);
    sst_fence_t fence;
    fence      = '0;
    fence.kind = FENCE_VS_VA_ASID;
    fence.asid = ASID_W'(covering ? 5 : 6);
    fence.addr = {14'b0, DIRECTED_VPN, 12'h0};
    return fence;
  endfunction

  // ===========================================================================
  // Directed helpers
  // ===========================================================================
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

  function automatic stimulus_t with_send(stimulus_t base, int holder);
    stimulus_t stimulus;
    stimulus              = base;
    stimulus.send[holder] = 1'b1;
    return stimulus;
  endfunction

  function automatic stimulus_t with_retire(stimulus_t base, int issuer);
    stimulus_t stimulus;
    stimulus                = base;
    stimulus.retire[issuer] = 1'b1;
    return stimulus;
  endfunction

  function automatic stimulus_t with_check(stimulus_t base, int holder);
    stimulus_t stimulus;
    stimulus        = base;
    stimulus.check  = 1'b1;
    stimulus.holder = holder;
    stimulus.key    = directed_key();
    return stimulus;
  endfunction

  task automatic idle(int cycles);
    bit unused_drop;
    repeat (cycles) step(quiet(), unused_drop);
  endtask

  task automatic expect_drop(stimulus_t stimulus, bit expected);
    bit drop;
    step(stimulus, drop);
    if (drop != expected)
      fail($sformatf(
           "result %s, expected %s", drop ? "dropped" : "kept", expected ? "dropped" : "kept"));
  endtask

  task automatic expect_wait(int holder, bit expected);
    step(quiet(), drop_unused);
    if (holder_wait[holder] !== expected) begin
      fail($sformatf("holder_wait[%0d] %b, expected %b", holder, holder_wait[holder], expected));
    end
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n        = 1'b0;
    arrive_valid = 1'b0;
    retire       = '0;
    holder_send  = '0;
    check_valid  = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic pass(string name);
    $display("DIRECTED %s: ok", name);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================
  task automatic directed_cases();

    // arrival in the send cycle counts, and the holder waits for its retire
    test_name = "arrival_in_send_cycle";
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
    test_name = "active_at_send";
    step(with_arrival(quiet(), 3, 1'b1), drop_unused);
    idle(2);
    step(with_send(quiet(), 1), drop_unused);
    idle(3);
    expect_drop(with_check(quiet(), 1), 1'b1);
    step(with_retire(quiet(), 3), drop_unused);
    expect_wait(1, 1'b0);
    pass(test_name);

    // descriptor retired before the send does not count, though it covers
    test_name = "retired_before_send";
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
    test_name = "arrival_in_check_cycle";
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
    test_name = "non_covering_watched";
    step(with_arrival(quiet(), 7, 1'b0), drop_unused);
    step(with_send(quiet(), 0), drop_unused);
    idle(2);
    expect_drop(with_check(quiet(), 0), 1'b0);
    step(with_retire(quiet(), 7), drop_unused);
    pass(test_name);

    // overwrite of a watched retired descriptor drops, with nothing to wait for
    test_name = "overwrite_of_watched_retired";
    step(with_arrival(quiet(), 6, 1'b0), drop_unused);
    step(with_send(quiet(), 1), drop_unused);
    step(with_retire(quiet(), 6), drop_unused);
    idle(1);
    step(with_arrival(quiet(), 6, 1'b0), drop_unused);
    idle(1);
    expect_drop(with_check(quiet(), 1), 1'b1);
    expect_wait(1, 1'b0);
    step(with_retire(quiet(), 6), drop_unused);
    pass(test_name);

    // retire in the drop cycle leaves nothing to wait for
    test_name = "retire_in_check_cycle";
    step(with_arrival(quiet(), 8, 1'b1), drop_unused);
    step(with_send(quiet(), 2), drop_unused);
    idle(1);
    expect_drop(with_check(with_retire(quiet(), 8), 2), 1'b1);
    expect_wait(2, 1'b0);
    pass(test_name);

    // A reserved-kind message from the issuer of a watched retired
    // descriptor is not recorded, so the descriptor is not lost and the
    // result is kept.
    test_name = "reserved_kind_not_recorded";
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
    test_name = "resend_clears_watch";
    step(with_arrival(quiet(), 9, 1'b1), drop_unused);
    step(with_send(quiet(), 3), drop_unused);
    step(with_retire(quiet(), 9), drop_unused);
    step(with_send(quiet(), 3), drop_unused);
    idle(1);
    expect_drop(with_check(quiet(), 3), 1'b0);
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
    stimulus_t stimulus;
    int        due      [$];
    bit        drop;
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

    // one result check, from a holder whose response is due
    for (int holder = 0; holder < N_HOLDERS; holder++) begin
      if (holder_state[holder] == HOLDER_SENT && check_due[holder] <= cycle + 1)
        due.push_back(holder);
    end
    if (due.size() > 0) begin
      stimulus.check  = 1'b1;
      stimulus.holder = due[$urandom_range(0, due.size() - 1)];
      stimulus.key    = random_key();
    end

    // sends, and the slice retry that needs a new send
    for (int holder = 0; holder < N_HOLDERS; holder++) begin
      if (stimulus.check && stimulus.holder == holder) continue;
      case (holder_state[holder])
        HOLDER_IDLE: stimulus.send[holder] = ($urandom_range(0, 99) < 20);
        HOLDER_DROPPED: stimulus.send[holder] = !model_wait(holder) && ($urandom_range(0, 99) < 40);
        default: begin
          if ($urandom_range(0, 99) < 2) holder_state[holder] = HOLDER_IDLE;
        end
      endcase
    end

    step(stimulus, drop);

    for (int holder = 0; holder < N_HOLDERS; holder++) begin
      if (stimulus.send[holder]) begin
        if (holder_state[holder] == HOLDER_DROPPED) cover_resend_after_wait++;
        holder_state[holder] = HOLDER_SENT;
        check_due[holder]    = cycle + longint'($urandom_range(1, 40));
      end
    end
    if (stimulus.check) holder_state[stimulus.holder] = drop ? HOLDER_DROPPED : HOLDER_IDLE;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    cycle                = 0;
    test_name            = "reset";
    rst_n                = 1'b1;
    arrive_valid         = 1'b0;
    arrive_msg           = '0;
    retire               = '0;
    holder_send          = '0;
    check_valid          = 1'b0;
    check_holder         = '0;
    check_cover          = '0;
    check_cover_arriving = 1'b0;
    for (int issuer = 0; issuer < MAX_CORES; issuer++) model_generation[issuer] = 0;

    // The reset falls after time zero so that the asynchronous reset sees an
    // edge whatever the random initial value of rst_n.
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();

    directed_cases();

    test_name = "random";
    for (longint count = 0; count < RANDOM_RUN; count++) begin
      if (count == RESET_AT) reset_dut(2);
      random_cycle();
    end

    $display(
        "drops: watched %0d, arriving %0d, lost %0d; kept %0d, kept with an unwatched cover %0d",
        cover_drop_later_arrival, cover_drop_arriving, cover_drop_lost, cover_keep,
        cover_keep_unwatched);
    $display("wait cycles %0d, re-sends after a drop %0d, retires in a check cycle %0d",
             cover_wait_cycles, cover_resend_after_wait, cover_retire_in_check);
    if (cover_drop_later_arrival < 100 || cover_drop_arriving < 20 || cover_drop_lost < 20) begin
      fail("a drop reason was not reached often enough");
    end
    if (cover_keep < 100 || cover_keep_unwatched < 20)
      fail("kept results not reached often enough");
    if (cover_wait_cycles < 100 || cover_resend_after_wait < 20)
      fail("waits not reached often enough");
    $display("RESULT: PASS epoch");
    $finish;
  end

endmodule
