// =============================================================================
// sst_shootdown_ring_checker.sv : shootdown ring protocol assertions
// =============================================================================

// The reset is both a flop reset and an assertion disable here, which is
// harmless in a checker.
/* verilator lint_off SYNCASYNCNET */
module sst_shootdown_ring_checker
  import sst_pkg::*;
#(
    parameter  int unsigned N_CORES             = 16,
    parameter  int unsigned N_SLICES            = 4,
    // done latencies by node and message type, and the bounds they give
    parameter  int unsigned LOOKUP_DONE_LATENCY = SLICE_LOOKUP_DONE_LATENCY,
    parameter  int unsigned FLASH_DONE_LATENCY  = SLICE_FLASH_DONE_LATENCY,
    parameter  int unsigned SWEEP_DONE_LATENCY  = SLICE_SWEEP_DONE_LATENCY,
    parameter  int unsigned POOL_DONE_LATENCY   = 3,
    parameter  int unsigned ACK_BOUND           = 64,
    parameter  int unsigned ASID_ACK_BOUND      = 300,
    localparam int unsigned N_STAGES            = (N_CORES + N_SLICES + 2) / 2,
    localparam int unsigned N_DONE              = N_SLICES + 1,
    localparam int unsigned N_NODES             = N_CORES + N_DONE
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic           [  N_CORES-1:0]                core_fence_req_valid,
    input sst_fence_t     [  N_CORES-1:0]                core_fence_req,
    input logic           [  N_CORES-1:0]                fence_core_req_ready,
    input logic           [  N_CORES-1:0]                fence_core_ack,
    input logic           [  N_CORES-1:0][MAX_CORES-1:0] regs_ring_dest,
    input logic           [  N_CORES-1:0]                ring_l1_msg_valid,
    input sst_inval_msg_t [  N_CORES-1:0]                ring_l1_msg,
    input logic           [ N_SLICES-1:0]                ring_slice_msg_valid,
    input sst_inval_msg_t [ N_SLICES-1:0]                ring_slice_msg,
    input logic           [ N_SLICES-1:0][MAX_CORES-1:0] slice_ring_done,
    input logic                                          ring_pool_msg_valid,
    input sst_inval_msg_t                                ring_pool_msg,
    input logic           [MAX_CORES-1:0]                pool_ring_done,
    input logic           [MAX_CORES-1:0]                ring_retire,
    input logic           [ N_STAGES-1:0]                stage_valid_q,
    input sst_inval_msg_t [ N_STAGES-1:0]                stage_msg_q,
    input logic           [ N_STAGES-1:0]                stage_remove,
    input logic           [  N_CORES-1:0]                reserved_q,
    input logic           [  N_CORES-1:0]                grant
);

  localparam int unsigned LAP_W = $clog2(N_STAGES + 1);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> fence_core_req_ready == '0);
  a_ready_low_on_release :
  assert property (@(posedge clk) $rose(rst_n) |-> fence_core_req_ready == '0);
  a_ring_empty_in_reset :
  assert property (@(posedge clk) !rst_n |-> stage_valid_q == '0 && fence_core_ack == '0);

  // ---------------------------------------------------------------------------
  // Stages and slots
  // ---------------------------------------------------------------------------
  for (genvar stage = 0; stage < N_STAGES; stage++) begin : g_advance
    localparam int unsigned NEXT = (stage + N_STAGES + 1) % N_STAGES;

    a_stage_advances :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      stage_valid_q[stage] && !stage_remove[stage]
      |=> stage_valid_q[NEXT] && stage_msg_q[NEXT] == $past(
        stage_msg_q[stage]
    ));
  end

  a_slot_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      stage_valid_q
  ) + $countones(
      reserved_q
  ) <= int'(RING_SLOTS));

  // one message per issuer, a full lap, entered at home
  logic [N_CORES-1:0]            issuer_present;
  logic [N_CORES-1:0][LAP_W-1:0] lap_age;

  for (genvar core = 0; core < N_CORES; core++) begin : g_lap
    logic [N_STAGES-1:0] holds;
    logic [   LAP_W-1:0] lap_q;
    logic                present;

    for (genvar stage = 0; stage < N_STAGES; stage++) begin : g_holds
      assign holds[stage] = stage_valid_q[stage] && int'(stage_msg_q[stage].issuer) == core;
    end
    assign present              = |holds;
    assign issuer_present[core] = present;
    assign lap_age[core]        = lap_q;

    a_one_message_per_issuer :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(holds));

    a_enters_at_home :
    assert property (@(posedge clk) disable iff (!rst_n) present && lap_q == '0 |-> holds[core/2]);

    a_lap_end :
    assert property (@(posedge clk) disable iff (!rst_n) present |-> lap_q < LAP_W'(N_STAGES))
    else $error("issuer %0d message still on the ring after %0d stages", core, N_STAGES);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lap_q <= '0;
      end else if (present) begin
        lap_q <= lap_q + 1'b1;
      end else begin
        if (lap_q != '0) begin
          a_full_lap :
          assert (lap_q == LAP_W'(N_STAGES))
          else $error("issuer %0d message left after %0d stages", core, lap_q);
        end
        lap_q <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fence port
  // ---------------------------------------------------------------------------
  logic [N_CORES-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= '0;
    else
      outstanding_q <= (outstanding_q | (core_fence_req_valid & fence_core_req_ready)) & ~fence_core_ack;
  end

  a_ready_low_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (outstanding_q & fence_core_req_ready) == '0);

  a_ack_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) (fence_core_ack & ~outstanding_q) == '0);

  a_retire_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ring_retire[N_CORES-1:0] == fence_core_ack);

  if (N_CORES < MAX_CORES) begin : g_retire_above
    a_retire_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) ring_retire[MAX_CORES-1:N_CORES] == '0);
  end

  // ---------------------------------------------------------------------------
  // Node visits and done pulses
  // ---------------------------------------------------------------------------
  // visited_q marks the slice and pool nodes a message has passed, done_q the
  // done pulses seen for it. Both clear with the acknowledgment.
  logic           [N_CORES-1:0][N_DONE-1:0] visited_q;
  logic           [N_CORES-1:0][N_DONE-1:0] done_q;
  logic           [ N_DONE-1:0]             node_valid;
  sst_inval_msg_t [ N_DONE-1:0]             node_msg;

  assign node_valid = {ring_pool_msg_valid, ring_slice_msg_valid};

  for (genvar slice = 0; slice < N_SLICES; slice++) begin : g_node_msg
    assign node_msg[slice] = ring_slice_msg[slice];
  end
  assign node_msg[N_SLICES] = ring_pool_msg;

  for (genvar core = 0; core < N_CORES; core++) begin : g_l1_dest
    a_l1_in_dest :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      ring_l1_msg_valid[core] |-> ring_l1_msg[core].dest[core]);
  end

  if (N_CORES < MAX_CORES) begin : g_no_done_above
    for (genvar slice = 0; slice < N_SLICES; slice++) begin : g_slice
      a_slice_done_in_range :
      assert property (
        @(posedge clk) disable iff (!rst_n) slice_ring_done[slice][MAX_CORES-1:N_CORES] == '0);
    end

    a_pool_done_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) pool_ring_done[MAX_CORES-1:N_CORES] == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visited_q <= '0;
      done_q    <= '0;
    end else begin
      logic [N_CORES-1:0][N_DONE-1:0] visited;
      logic [N_CORES-1:0][N_DONE-1:0] done;
      visited = visited_q;
      done    = done_q;

      for (int unsigned node = 0; node < N_DONE; node++) begin
        for (int unsigned core = 0; core < N_CORES; core++) begin
          logic pulse;
          pulse = (node < N_SLICES) ? slice_ring_done[node][core] : pool_ring_done[core];
          if (pulse) begin
            a_done_after_visit :
            assert (visited_q[core][node] && !done_q[core][node])
            else $error("node %0d done for issuer %0d before its visit or twice", node, core);
            done[core][node] = 1'b1;
          end
        end
        if (node_valid[node]) begin
          a_visit_once :
          assert (!visited_q[node_msg[node].issuer][node])
          else $error("node %0d saw issuer %0d twice", node, node_msg[node].issuer);
          visited[node_msg[node].issuer][node] = 1'b1;
        end
      end

      for (int unsigned core = 0; core < N_CORES; core++) begin
        if (fence_core_ack[core]) begin
          a_ack_after_done :
          assert (done_q[core] == '1 && visited_q[core] == '1 && !issuer_present[core])
          else $error("issuer %0d acknowledged before every node was done", core);
          visited[core] = '0;
          done[core]    = '0;
        end
      end

      visited_q <= visited;
      done_q    <= done;
    end
  end

  // ---------------------------------------------------------------------------
  // Visit schedule
  // ---------------------------------------------------------------------------
  // Node n is at stage n/2 and meets a message at lap age (n/2 - home) mod
  // N_STAGES, the same cycle for every build. The contents are those taken
  // when the fence was accepted.
  logic           [N_CORES-1:0][MAX_CORES-1:0] accepted_dest_q;
  sst_fence_t     [N_CORES-1:0]                accepted_fence_q;
  logic           [N_NODES-1:0][MAX_CORES-1:0] due;
  logic           [N_NODES-1:0]                presented;
  sst_inval_msg_t [N_NODES-1:0]                presented_msg;

  for (genvar core = 0; core < N_CORES; core++) begin : g_accepted
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        accepted_dest_q[core]  <= '0;
        accepted_fence_q[core] <= '0;
      end else if (core_fence_req_valid[core] && fence_core_req_ready[core]) begin
        accepted_dest_q[core]  <= regs_ring_dest[core];
        accepted_fence_q[core] <= core_fence_req[core];
      end
    end
  end

  for (genvar node = 0; node < N_NODES; node++) begin : g_visit
    logic [CORE_ID_W-1:0] due_issuer;
    logic [CORE_ID_W-1:0] issuer;

    if (node < N_CORES) begin : g_l1
      assign presented[node]     = ring_l1_msg_valid[node];
      assign presented_msg[node] = ring_l1_msg[node];
    end else begin : g_done_node
      assign presented[node]     = node_valid[node-N_CORES];
      assign presented_msg[node] = node_msg[node-N_CORES];
    end

    for (genvar core = 0; core < MAX_CORES; core++) begin : g_due
      if (core < N_CORES) begin : g_issuer
        localparam int unsigned NODE_STAGE = node / 2;
        localparam int unsigned HOME = core / 2;
        localparam int unsigned OFFSET = (NODE_STAGE + N_STAGES - HOME) % N_STAGES;

        assign due[node][core] = issuer_present[core] && lap_age[core] == LAP_W'(OFFSET);
      end else begin : g_none
        assign due[node][core] = 1'b0;
      end
    end

    always_comb begin
      due_issuer = '0;
      for (int unsigned core = 0; core < N_CORES; core++) begin
        if (due[node][core]) due_issuer = CORE_ID_W'(core);
      end
    end

    assign issuer = presented_msg[node].issuer;

    a_visit_on_schedule :
    assert property (@(posedge clk) disable iff (!rst_n) presented[node] |-> due[node][issuer])
    else $error("node %0d saw issuer %0d off its lap", node, issuer);

    a_visit_contents :
    assert property (@(posedge clk) disable iff (!rst_n)
        presented[node] && int'(issuer) < int'(N_CORES)
        |-> presented_msg[node].fence == accepted_fence_q[issuer]
            && presented_msg[node].dest == accepted_dest_q[issuer])
    else $error("node %0d saw issuer %0d with other contents than accepted", node, issuer);

    if (node < N_CORES) begin : g_l1_due
      a_visit_due :
      assert property (@(posedge clk) disable iff (!rst_n)
          due[node] != '0 |-> presented[node] == accepted_dest_q[due_issuer][node])
      else $error("L1 node %0d missed issuer %0d", node, due_issuer);
    end else begin : g_done_due
      a_visit_due :
      assert property (@(posedge clk) disable iff (!rst_n)
          due[node] != '0 |-> presented[node] && issuer == due_issuer)
      else $error("node %0d missed issuer %0d", node, due_issuer);
    end
  end

  // ---------------------------------------------------------------------------
  // Acknowledgment timing
  // ---------------------------------------------------------------------------
  // The acknowledgment follows the later of the last done pulse and the lap
  // end (the lap's last stage) by exactly one cycle.
  logic [N_CORES-1:0] lap_end_now;
  logic [N_CORES-1:0] lap_ended_q;

  for (genvar core = 0; core < N_CORES; core++) begin : g_on_time
    assign lap_end_now[core] = issuer_present[core] && lap_age[core] == LAP_W'(N_STAGES - 1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) lap_ended_q[core] <= 1'b0;
      else if (fence_core_ack[core]) lap_ended_q[core] <= 1'b0;
      else if (lap_end_now[core]) lap_ended_q[core] <= 1'b1;
    end

    a_ack_on_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding_q[core] |-> fence_core_ack[core] == (done_q[core] == '1 && lap_ended_q[core]))
    else $error("issuer %0d acknowledged early or late", core);
  end

  // ---------------------------------------------------------------------------
  // Done latency and acknowledgment bound by fence type
  // ---------------------------------------------------------------------------
  // The age runs from the first cycle a fence is presented with no earlier
  // fence of its core in flight. Every slice must report done within the
  // latency of the message type. A fence whose walker-pool done comes later
  // than its latency is excused from the bound. Only an A/D write already on
  // the bus, of a walk that this fence's message marked, may hold that done,
  // and neither the bus nor the marks are visible here. The pool checker
  // asserts that rule for each issuer.
  localparam int unsigned AGE_W = $clog2(ASID_ACK_BOUND + 2);

  function automatic bit address_type(sst_fence_kind_e kind);
    return kind == FENCE_VS_VA_ASID || kind == FENCE_VS_VA;
  endfunction

  logic        [ N_CORES-1:0]                        pending;
  logic        [ N_CORES-1:0]                        asid_type_q;
  logic        [ N_CORES-1:0]                        excused_q;
  logic        [ N_CORES-1:0]                        pool_late;
  logic        [ N_CORES-1:0][ AGE_W-1:0]            age_q;
  logic        [ N_CORES-1:0][N_DONE-1:0][AGE_W-1:0] visit_age_q;
  logic        [ N_CORES-1:0][N_DONE-1:0][AGE_W-1:0] latency_q;
  logic        [ N_CORES-1:0][N_DONE-1:0]            node_late;
  logic        [  N_DONE-1:0]                        address_arrive;
  logic        [N_SLICES-1:0]                        address_arrive_q;
  logic        [  N_DONE-1:0][ AGE_W-1:0]            arrive_latency;
  // The counts survive a reset, so they start from their declaration.
  /* verilator lint_off PROCASSINIT */
  int                                                fences_checked_q = 0;
  int                                                fences_excused_q = 0;
  /* verilator lint_on PROCASSINIT */

  assign pending = outstanding_q | core_fence_req_valid;

  // The ring cannot see whether an address lookup waited a cycle behind a
  // sweep read or a held lookup, so every address message is allowed the
  // longer of the two table latencies. The slice checker applies the exact one.
  for (genvar node = 0; node < N_DONE; node++) begin : g_arrive
    if (node < N_SLICES) begin : g_slice
      sst_fence_kind_e kind;

      assign kind = node_msg[node].fence.kind;

      assign address_arrive[node] = node_valid[node] && address_type(kind);

      always_comb begin
        if (kind == FENCE_VS_ASID) begin
          arrive_latency[node] = AGE_W'(SWEEP_DONE_LATENCY + 32'(address_arrive_q[node]));
        end else if (address_type(kind)) begin
          arrive_latency[node] = AGE_W'(LOOKUP_DONE_LATENCY + 1);
        end else begin
          arrive_latency[node] = AGE_W'(FLASH_DONE_LATENCY);
        end
      end
    end else begin : g_pool
      assign address_arrive[node] = 1'b0;
      assign arrive_latency[node] = AGE_W'(POOL_DONE_LATENCY);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) address_arrive_q <= '0;
    else address_arrive_q <= address_arrive[N_SLICES-1:0];
  end

  for (genvar core = 0; core < N_CORES; core++) begin : g_timing
    for (genvar node = 0; node < N_DONE; node++) begin : g_node
      assign node_late[core][node] = visited_q[core][node] && !done_q[core][node]
                                  && visit_age_q[core][node] > latency_q[core][node];

      if (node < N_SLICES) begin : g_slice
        a_slice_done_latency :
        assert property (@(posedge clk) disable iff (!rst_n) !node_late[core][node])
        else
          $error(
              "slice %0d done for issuer %0d later than %0d cycles after the visit",
              node,
              core,
              latency_q[core][node]
          );
      end
    end

    assign pool_late[core] = node_late[core][N_SLICES];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        excused_q[core]   <= 1'b0;
        asid_type_q[core] <= 1'b0;
        age_q[core]       <= '0;
        visit_age_q[core] <= '0;
        latency_q[core]   <= '0;
      end else if (fence_core_ack[core] || !pending[core]) begin
        excused_q[core]   <= 1'b0;
        age_q[core]       <= '0;
        visit_age_q[core] <= '0;
        latency_q[core]   <= '0;
      end else begin
        excused_q[core] <= excused_q[core] || pool_late[core];
        if (age_q[core] != '1) age_q[core] <= age_q[core] + 1'b1;
        if (!outstanding_q[core]) asid_type_q[core] <= core_fence_req[core].kind == FENCE_VS_ASID;

        // a sweep waits one cycle more for each address lookup that arrives
        // from the cycle before its visit until its done
        for (int unsigned node = 0; node < N_DONE; node++) begin
          if (node_valid[node] && int'(node_msg[node].issuer) == core) begin
            visit_age_q[core][node] <= AGE_W'(1);
            latency_q[core][node]   <= arrive_latency[node];
          end else if (visit_age_q[core][node] != '0) begin
            if (visit_age_q[core][node] != '1) begin
              visit_age_q[core][node] <= visit_age_q[core][node] + 1'b1;
            end
            if (address_arrive[node] && asid_type_q[core] && !done_q[core][node]
                && latency_q[core][node] != '1) begin
              latency_q[core][node] <= latency_q[core][node] + 1'b1;
            end
          end
        end
      end
    end

    a_ack_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending[core] && !excused_q[core] && !pool_late[core]
        && age_q[core] == (asid_type_q[core] ? AGE_W'(ASID_ACK_BOUND) : AGE_W'(ACK_BOUND))
        |-> fence_core_ack[core])
    else $error("issuer %0d not acknowledged within the bound of its type", core);
  end

  // checked and excused fences
  always @(posedge clk) begin
    if (rst_n) begin
      fences_checked_q <= fences_checked_q + $countones(fence_core_ack & ~excused_q);
      fences_excused_q <= fences_excused_q + $countones(fence_core_ack & excused_q);
    end
  end

  final
    $display(
        "STATS ring %0dx%0d: %0d fences held to the acknowledgment bound, %0d excused by a late walker-pool done",
        N_CORES,
        N_SLICES,
        fences_checked_q,
        fences_excused_q
    );

  // ---------------------------------------------------------------------------
  // Slot admission
  // ---------------------------------------------------------------------------
  // Free slots go to waiting issuers in order of acceptance. Issuers accepted
  // in one cycle are ordered from the round-robin pointer, which then moves
  // to one past the first of them. A slot is held from the grant to the end
  // of the lap.
  logic        [N_CORES-1:0]              accept;
  logic        [N_CORES-1:0]              admit_waiting_q;
  logic        [N_CORES-1:0]              admit_granted_q;
  logic        [N_CORES-1:0]              entering;
  logic        [N_CORES-1:0]              enter_now;
  logic        [N_CORES-1:0]              enter_q;
  logic        [N_CORES-1:0][N_CORES-1:0] admit_older_q;
  int unsigned                            pointer_q;
  int unsigned                            pointer_next;
  int                                     slots_free;

  assign accept   = core_fence_req_valid & fence_core_req_ready;
  assign entering = (admit_granted_q & ~issuer_present) | grant;

  always_comb begin
    pointer_next = pointer_q;
    for (int unsigned step = N_CORES; step > 0; step--) begin
      if (accept[(pointer_q+step-1)%N_CORES]) pointer_next = (pointer_q + step) % N_CORES;
    end

    slots_free = int'(RING_SLOTS) + $countones(lap_end_now) - $countones(issuer_present) -
        $countones(admit_granted_q & ~issuer_present);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q       <= 0;
      admit_waiting_q <= '0;
      admit_granted_q <= '0;
      enter_q         <= '0;
    end else begin
      pointer_q       <= pointer_next;
      admit_waiting_q <= (admit_waiting_q & ~grant) | accept;
      admit_granted_q <= (admit_granted_q & ~issuer_present) | grant;
      enter_q         <= enter_now;
    end
  end

  for (genvar core = 0; core < N_CORES; core++) begin : g_admit
    localparam int unsigned HOME = core / 2;
    localparam int unsigned SIBLING = core ^ 1;

    int                 ahead;
    logic [N_CORES-1:0] upstream;
    logic               sibling_first;

    // order against every other issuer, by acceptance and then by pointer
    for (genvar other = 0; other < N_CORES; other++) begin : g_order
      if (other == core) begin : g_self
        assign admit_older_q[other][core] = 1'b0;
        assign upstream[other]            = 1'b0;
      end else begin : g_pair
        localparam int unsigned OTHER_HOME = other / 2;
        localparam int unsigned UPSTREAM_AGE = (HOME + 2 * N_STAGES - 1 - OTHER_HOME) % N_STAGES;

        // a message passes from the stage upstream of home unless in its last cycle
        assign upstream[other] = issuer_present[other] && lap_age[other] == LAP_W'(UPSTREAM_AGE)
                              && UPSTREAM_AGE != N_STAGES - 1;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            admit_older_q[other][core] <= 1'b0;
          end else if (accept[core]) begin
            admit_older_q[other][core] <= !accept[other]
                || (other + N_CORES - pointer_q) % N_CORES < (core + N_CORES - pointer_q) % N_CORES;
          end else if (accept[other]) begin
            admit_older_q[other][core] <= 1'b0;
          end
        end
      end
    end

    always_comb begin
      ahead = 0;
      for (int unsigned other = 0; other < N_CORES; other++) begin
        if (admit_waiting_q[other] && admit_older_q[other][core]) ahead++;
      end
    end

    if (SIBLING < N_CORES) begin : g_sibling
      assign sibling_first = entering[SIBLING] && admit_older_q[SIBLING][core];
    end else begin : g_alone
      assign sibling_first = 1'b0;
    end

    assign enter_now[core] = entering[core] && upstream == '0 && !sibling_first;

    a_grant_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[core] == (admit_waiting_q[core] && ahead < slots_free))
    else $error("issuer %0d grant %b, %0d ahead, %0d free", core, grant[core], ahead, slots_free);

    a_home_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        entering[core] |=> issuer_present[core] == enter_q[core])
    else $error("issuer %0d entered its home stage out of turn", core);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sst_shootdown_ring sst_shootdown_ring_checker #(
    .N_CORES (N_CORES),
    .N_SLICES(N_SLICES)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .core_fence_req_valid(core_fence_req_valid),
    .fence_core_req_ready(fence_core_req_ready),
    .core_fence_req      (core_fence_req),
    .fence_core_ack      (fence_core_ack),
    .regs_ring_dest      (regs_ring_dest),
    .ring_l1_msg_valid   (ring_l1_msg_valid),
    .ring_l1_msg         (ring_l1_msg),
    .ring_slice_msg_valid(ring_slice_msg_valid),
    .ring_slice_msg      (ring_slice_msg),
    .slice_ring_done     (slice_ring_done),
    .ring_pool_msg_valid (ring_pool_msg_valid),
    .ring_pool_msg       (ring_pool_msg),
    .pool_ring_done      (pool_ring_done),
    .ring_retire         (ring_retire),
    .stage_valid_q       (stage_valid_q),
    .stage_msg_q         (stage_msg_q),
    .stage_remove        (stage_remove),
    .reserved_q          (reserved_q),
    .grant               (grant)
);
