// =============================================================================
// sst_shootdown_ring_bound_formal.sv : acknowledgment bound by fence type
// =============================================================================

module sst_shootdown_ring_bound_formal
  import sst_pkg::*;
#(
    parameter  int unsigned N_CORES              = 2,
    parameter  int unsigned N_SLICES             = 2,
    // Every type but by-ASID takes the worst of the address and VM-scoped
    // rows, which is an address lookup that waits a cycle.
    parameter  int unsigned SLICE_DONE_LATENCY   =
        (SLICE_LOOKUP_DONE_LATENCY + 1 > SLICE_FLASH_DONE_LATENCY)
        ? SLICE_LOOKUP_DONE_LATENCY + 1 : SLICE_FLASH_DONE_LATENCY,
    parameter  int unsigned SWEEP_DONE_LATENCY   = SLICE_SWEEP_DONE_LATENCY,
    // pool row of the worst-case table, which has no package constant
    parameter  int unsigned POOL_DONE_LATENCY    = 3,
    // cycles from the grant to the first cycle in the home stage, worst case
    parameter  int unsigned HOME_WAIT            = 2,
    // no done latency assumed, so only the visit, lap and timing properties
    parameter  bit          ANY_LATENCY          = 1'b0,
    localparam int unsigned N_DONE               = N_SLICES + 1,
    localparam int unsigned N_STAGES             = (N_CORES + N_SLICES + 2) / 2,
    localparam int unsigned ADDRESS_LAST_DONE    = last_done(SLICE_DONE_LATENCY),
    localparam int unsigned SWEEP_LAST_DONE      = last_done(SWEEP_DONE_LATENCY),
    localparam int unsigned ADDRESS_ACK_BOUND    = 1 + HOME_WAIT + ADDRESS_LAST_DONE + 1,
    localparam int unsigned SWEEP_ACK_BOUND      = 1 + HOME_WAIT + SWEEP_LAST_DONE + 1,
    localparam int unsigned LAP_END              = HOME_WAIT + N_STAGES,
    localparam int unsigned AGE_W                = $clog2(SWEEP_ACK_BOUND + 2)
) (
    input logic clk,
    input logic rst_n,

    input logic       [ N_CORES-1:0]                core_fence_req_valid,
    input sst_fence_t [ N_CORES-1:0]                core_fence_req,
    input logic       [ N_CORES-1:0][MAX_CORES-1:0] regs_ring_dest,
    input logic       [N_SLICES-1:0][MAX_CORES-1:0] slice_ring_done,
    input logic       [MAX_CORES-1:0]               pool_ring_done,

    // the issuer the bound is followed for, held constant
    input logic [CORE_ID_W-1:0] watched
);

  // ---------------------------------------------------------------------------
  // Bound arithmetic
  // ---------------------------------------------------------------------------
  function automatic int unsigned node_stage(int unsigned node);
    return (N_CORES + node) / 2;
  endfunction

  // latest done after the home stage, over every home and node
  function automatic int unsigned last_done(int unsigned slice_latency);
    int unsigned worst;
    int unsigned offset;
    int unsigned latency;
    worst = 0;
    for (int unsigned home = 0; home < (N_CORES + 1) / 2; home++) begin
      for (int unsigned node = 0; node <= N_SLICES; node++) begin
        offset  = (node_stage(node) + N_STAGES - home) % N_STAGES;
        latency = (node < N_SLICES) ? slice_latency : POOL_DONE_LATENCY;
        if (offset + latency > worst) worst = offset + latency;
      end
      if (N_STAGES - 1 > worst) worst = N_STAGES - 1;
    end
    return worst;
  endfunction

  // ---------------------------------------------------------------------------
  // Ring and environment
  // ---------------------------------------------------------------------------
  logic           [N_DONE-1:0]              node_valid;
  sst_inval_msg_t [N_DONE-1:0]              node_msg;
  logic           [N_DONE-1:0][N_CORES-1:0] node_done;
  logic           [N_DONE-1:0][N_CORES-1:0] owed_q;
  logic                                     started_q;
  logic                                     accepted;
  logic                                     acked;
  logic                                     pending_q;
  logic           [ AGE_W-1:0]              age_q;
  logic                                     removed_now;
  logic                                     removed_q;
  logic           [N_DONE-1:0]              done_seen_q;
  logic                                     done_all_q;

  sst_shootdown_ring_formal_env #(
      .N_CORES (N_CORES),
      .N_SLICES(N_SLICES),
      .AGE_W   (AGE_W)
  ) u_env (
      .clk                 (clk),
      .rst_n               (rst_n),
      .core_fence_req_valid(core_fence_req_valid),
      .core_fence_req      (core_fence_req),
      .regs_ring_dest      (regs_ring_dest),
      .slice_ring_done     (slice_ring_done),
      .pool_ring_done      (pool_ring_done),
      .watched             (watched),
      .node_valid          (node_valid),
      .node_msg            (node_msg),
      .node_done           (node_done),
      .owed_q              (owed_q),
      .started_q           (started_q),
      .accepted            (accepted),
      .acked               (acked),
      .pending_q           (pending_q),
      .age_q               (age_q),
      .removed_now         (removed_now),
      .removed_q           (removed_q),
      .done_seen_q         (done_seen_q),
      .done_all_q          (done_all_q)
  );

  // ---------------------------------------------------------------------------
  // Fence type
  // ---------------------------------------------------------------------------
  logic sweep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_q <= 1'b0;
    else if (accepted) sweep_q <= core_fence_req[watched].kind == FENCE_VS_ASID;
    else if (acked) sweep_q <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Node done model
  // ---------------------------------------------------------------------------
  // Only the watched issuer's done pulses are held to a latency. The others
  // may come in any cycle after the visit, which covers every latency.
  logic [N_DONE-1:0][AGE_W-1:0] deadline_q;

  for (genvar node = 0; node < N_DONE; node++) begin : g_node
    logic watched_arrive;
    logic [AGE_W-1:0] latency;

    if (node < N_SLICES) begin : g_slice
      assign latency = (node_msg[node].fence.kind == FENCE_VS_ASID)
                     ? AGE_W'(SWEEP_DONE_LATENCY) : AGE_W'(SLICE_DONE_LATENCY);
    end else begin : g_pool
      assign latency = AGE_W'(POOL_DONE_LATENCY);
    end

    assign watched_arrive = node_valid[node] && node_msg[node].issuer == watched;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) deadline_q[node] <= '0;
      else if (watched_arrive) deadline_q[node] <= age_q + latency;
    end

    // the watched issuer's done within the latency of its type
    if (!ANY_LATENCY) begin : g_latency
      always_comb begin
        if (owed_q[node][watched] && age_q >= deadline_q[node]) assume (node_done[node][watched]);
      end
    end

    // visited by the age of the worst home wait plus the stage offset
    logic [AGE_W-1:0] visit_bound;
    logic             visited_q;

    always_comb begin
      visit_bound = '0;
      for (int unsigned home = 0; home < (N_CORES + 1) / 2; home++) begin
        if (int'(watched[CORE_ID_W-1:1]) == home) begin
          visit_bound = AGE_W'(1 + HOME_WAIT + (node_stage(node) + N_STAGES - home) % N_STAGES);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) visited_q <= 1'b0;
      else if (acked) visited_q <= 1'b0;
      else if (watched_arrive) visited_q <= 1'b1;
    end

    logic [AGE_W-1:0] latency_bound;

    if (node < N_SLICES) begin : g_slice_bound
      assign latency_bound = sweep_q ? AGE_W'(SWEEP_DONE_LATENCY) : AGE_W'(SLICE_DONE_LATENCY);
    end else begin : g_pool_bound
      assign latency_bound = AGE_W'(POOL_DONE_LATENCY);
    end

    always_comb begin
      if (rst_n) begin
        a_visit_bound : assert (!pending_q || visited_q || watched_arrive || age_q < visit_bound);
      end

      if (rst_n && started_q) begin
        a_inv_visited : assert (visited_q || !owed_q[node][watched]);

        a_inv_deadline : assert (!owed_q[node][watched]
            || deadline_q[node] <= visit_bound + latency_bound);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // Asserted only to make the induction step hold. They state how the ring
  // tracks each issuer and are not properties of the interface.
  localparam int unsigned SLOT_W = $clog2(RING_SLOTS + 1);

  logic [N_CORES-1:0]                   busy;
  logic [N_CORES-1:0][N_STAGES-1:0]     carried;
  logic [N_CORES-1:0][N_DONE-1:0]       passed;
  logic [SLOT_W-1:0]                    slots_held;

  always_comb begin
    slots_held = '0;
    for (int unsigned stage = 0; stage < N_STAGES; stage++) begin
      slots_held = slots_held + SLOT_W'(u_env.u_ring.stage_valid_q[stage]);
    end
    for (int unsigned core = 0; core < N_CORES; core++) begin
      slots_held = slots_held + SLOT_W'(u_env.u_ring.reserved_q[core]);
    end

    for (int unsigned core = 0; core < N_CORES; core++) begin
      busy[core] = u_env.u_ring.fence_busy_q[core];
      for (int unsigned stage = 0; stage < N_STAGES; stage++) begin
        carried[core][stage] = u_env.u_ring.stage_valid_q[stage]
                            && int'(u_env.u_ring.stage_msg_q[stage].issuer) == core;
      end

      // nodes that the message has already been presented to
      for (int unsigned node = 0; node < N_DONE; node++) begin
        passed[core][node] = u_env.u_ring.home_q[core];
        for (int unsigned stage = 0; stage < N_STAGES; stage++) begin
          if (carried[core][stage]
              && (node_stage(node) + N_STAGES - core / 2) % N_STAGES
               < (stage + N_STAGES - core / 2) % N_STAGES) begin
            passed[core][node] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      a_inv_slots : assert (u_env.u_ring.slot_count_q == slots_held);

      a_inv_pending : assert (pending_q == busy[watched]);

      a_inv_sweep : assert (!pending_q
          || sweep_q == (u_env.u_ring.fence_msg_q[watched].fence.kind == FENCE_VS_ASID));

      a_inv_seen : assert (acked || done_seen_q == u_env.u_ring.done_q[watched]);

      a_inv_removed : assert (acked || removed_q == u_env.u_ring.home_q[watched]);

      a_inv_all : assert (done_all_q == &done_seen_q);

      a_inv_waiting_age : assert (!u_env.u_ring.waiting_q[watched] || age_q == AGE_W'(1));
    end
  end

  for (genvar stage = 0; stage < N_STAGES; stage++) begin : g_inv_stage
    always_comb begin
      if (rst_n && started_q) begin
        a_inv_issuer : assert (!u_env.u_ring.stage_valid_q[stage]
            || int'(u_env.u_ring.stage_msg_q[stage].issuer) < N_CORES);
      end
    end
  end

  for (genvar core = 0; core < N_CORES; core++) begin : g_inv_issuer
    always_comb begin
      if (rst_n && started_q) begin
        a_inv_ready : assert (!(u_env.u_ring.fence_ready_q[core] && busy[core]));

        a_inv_phase : assert ($countones({u_env.u_ring.waiting_q[core],
            u_env.u_ring.reserved_q[core], u_env.u_ring.in_flight_q[core],
            u_env.u_ring.ack_q[core]}) == (busy[core] ? 1 : 0));

        a_inv_home : assert (!u_env.u_ring.home_q[core] || u_env.u_ring.in_flight_q[core]);

        a_inv_message : assert (!busy[core]
            || int'(u_env.u_ring.fence_msg_q[core].issuer) == core);

        a_inv_carried : assert ($countones(carried[core])
            == ((u_env.u_ring.in_flight_q[core] && !u_env.u_ring.home_q[core]) ? 1 : 0));
      end
    end

    for (genvar node = 0; node < N_DONE; node++) begin : g_node
      always_comb begin
        if (rst_n && started_q) begin
          a_inv_owed : assert ((owed_q[node][core] || u_env.u_ring.done_q[core][node])
              == (u_env.u_ring.in_flight_q[core] && passed[core][node]));

          a_inv_done_once : assert (!(owed_q[node][core] && u_env.u_ring.done_q[core][node]));
        end
      end
    end

    for (genvar other = 0; other < N_CORES; other++) begin : g_other
      if (other != core) begin : g_pair
        always_comb begin
          if (rst_n && started_q) begin
            a_inv_order : assert (!(u_env.u_ring.older_q[core][other]
                && u_env.u_ring.older_q[other][core]));

            a_inv_order_total : assert (!(busy[core] && busy[other])
                || u_env.u_ring.older_q[core][other] || u_env.u_ring.older_q[other][core]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      if (!ANY_LATENCY) begin
        a_ack_bound : assert (!pending_q || acked
            || age_q < (sweep_q ? AGE_W'(SWEEP_ACK_BOUND) : AGE_W'(ADDRESS_ACK_BOUND)));
      end

      a_lap_bound : assert (!pending_q || removed_q || removed_now || age_q < AGE_W'(LAP_END));
    end
  end

endmodule
