// =============================================================================
// sst_shootdown_ring_formal_env.sv : shared ring proof environment
// =============================================================================

module sst_shootdown_ring_formal_env
  import sst_pkg::*;
#(
    parameter  int unsigned N_CORES  = 2,
    parameter  int unsigned N_SLICES = 2,
    parameter  int unsigned AGE_W    = 4,
    localparam int unsigned N_DONE   = N_SLICES + 1,
    localparam int unsigned N_STAGES = (N_CORES + N_SLICES + 2) / 2
) (
    input logic clk,
    input logic rst_n,

    input logic       [ N_CORES-1:0]                core_fence_req_valid,
    input sst_fence_t [ N_CORES-1:0]                core_fence_req,
    input logic       [ N_CORES-1:0][MAX_CORES-1:0] regs_ring_dest,
    input logic       [N_SLICES-1:0][MAX_CORES-1:0] slice_ring_done,
    input logic       [MAX_CORES-1:0]               pool_ring_done,
    input logic       [CORE_ID_W-1:0]               watched,

    // done pulses by node, slices first and the walker pool last
    output logic           [N_DONE-1:0]              node_valid,
    output sst_inval_msg_t [N_DONE-1:0]              node_msg,
    output logic           [N_DONE-1:0][N_CORES-1:0] node_done,
    output logic           [N_DONE-1:0][N_CORES-1:0] owed_q,

    // watched issuer
    output logic              started_q = 1'b0,
    output logic              accepted,
    output logic              acked,
    output logic              pending_q,
    output logic [ AGE_W-1:0] age_q,
    output logic              removed_now,
    output logic              removed_q,
    output logic [N_DONE-1:0] done_seen_q,
    output logic              done_all_q
);

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic           [  N_CORES-1:0] fence_core_req_ready;
  logic           [  N_CORES-1:0] fence_core_ack;
  logic           [  N_CORES-1:0] ring_l1_msg_valid;
  sst_inval_msg_t [  N_CORES-1:0] ring_l1_msg;
  logic           [ N_SLICES-1:0] ring_slice_msg_valid;
  sst_inval_msg_t [ N_SLICES-1:0] ring_slice_msg;
  logic                           ring_pool_msg_valid;
  sst_inval_msg_t                 ring_pool_msg;
  logic           [MAX_CORES-1:0] ring_retire;

  sst_shootdown_ring #(
      .N_CORES (N_CORES),
      .N_SLICES(N_SLICES)
  ) u_ring (
      .clk                 (clk),
      .rst_n               (rst_n),
      .core_fence_req_valid(core_fence_req_valid),
      .core_fence_req      (core_fence_req),
      .fence_core_req_ready(fence_core_req_ready),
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
      .ring_retire         (ring_retire)
  );

  // ---------------------------------------------------------------------------
  // Done pulses
  // ---------------------------------------------------------------------------
  for (genvar node = 0; node < N_DONE; node++) begin : g_node
    if (node < N_SLICES) begin : g_slice
      assign node_valid[node] = ring_slice_msg_valid[node];
      assign node_msg[node]   = ring_slice_msg[node];
      assign node_done[node]  = slice_ring_done[node][N_CORES-1:0];
    end else begin : g_pool
      assign node_valid[node] = ring_pool_msg_valid;
      assign node_msg[node]   = ring_pool_msg;
      assign node_done[node]  = pool_ring_done[N_CORES-1:0];
    end

    for (genvar core = 0; core < N_CORES; core++) begin : g_issuer
      logic arrive;

      assign arrive = node_valid[node] && int'(node_msg[node].issuer) == core;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) owed_q[node][core] <= 1'b0;
        else if (arrive) owed_q[node][core] <= 1'b1;
        else if (node_done[node][core]) owed_q[node][core] <= 1'b0;
      end

      // one done per visit, in a cycle after it
      always_comb begin
        if (node_done[node][core]) assume (owed_q[node][core]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched issuer
  // ---------------------------------------------------------------------------
  logic [CORE_ID_W-1:0] watched_q;
  logic [   N_DONE-1:0] done_seen;

  assign accepted = core_fence_req_valid[watched] && fence_core_req_ready[watched];
  assign acked    = fence_core_ack[watched];

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    watched_q <= watched;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      age_q     <= '0;
    end else if (accepted) begin
      pending_q <= 1'b1;
      age_q     <= AGE_W'(1);
    end else if (acked) begin
      pending_q <= 1'b0;
      age_q     <= '0;
    end else if (pending_q && age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  // The message leaves from the stage before its home.
  always_comb begin
    removed_now = 1'b0;
    for (int unsigned stage = 0; stage < N_STAGES; stage++) begin
      if (u_ring.stage_remove[stage] && u_ring.stage_msg_q[stage].issuer == watched) begin
        removed_now = 1'b1;
      end
    end
    for (int unsigned node = 0; node < N_DONE; node++) begin
      done_seen[node] = done_seen_q[node] || node_done[node][watched];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q <= '0;
      removed_q   <= 1'b0;
      done_all_q  <= 1'b0;
    end else if (acked) begin
      done_seen_q <= '0;
      removed_q   <= 1'b0;
      done_all_q  <= 1'b0;
    end else begin
      done_seen_q <= done_seen;
      removed_q   <= removed_q || removed_now;
      done_all_q  <= &done_seen;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (watched == watched_q);
    assume (int'(watched) < N_CORES);

    for (int unsigned core = N_CORES; core < MAX_CORES; core++) begin
      assume (!pool_ring_done[core]);
      for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
        assume (!slice_ring_done[slice][core]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties of every ring proof
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // acknowledged in the cycle after the last done and the lap end
      a_ack_on_time : assert (!pending_q || acked == (done_all_q && removed_q));

      // acknowledged only with a fence outstanding
      a_ack_pending : assert (pending_q || !acked);
    end
  end

endmodule
