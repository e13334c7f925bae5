// =============================================================================
// sst_shootdown_ring_formal.sv : acknowledgment bound proof harness
// =============================================================================

module sst_shootdown_ring_formal
  import sst_pkg::*;
#(
    parameter  int unsigned N_CORES            = 2,
    parameter  int unsigned N_SLICES           = 2,
    parameter  int unsigned SLICE_DONE_LATENCY = 3,
    parameter  int unsigned POOL_DONE_LATENCY  = 3,
    localparam int unsigned N_DONE             = N_SLICES + 1,
    localparam int unsigned N_STAGES           = (N_CORES + N_SLICES + 2) / 2,
    localparam int unsigned SLICE_STAGE        = (N_CORES + N_SLICES - 1) / 2,
    localparam int unsigned POOL_STAGE         = (N_CORES + N_SLICES) / 2,
    localparam int unsigned LAST_DONE          =
        (SLICE_STAGE + SLICE_DONE_LATENCY > POOL_STAGE + POOL_DONE_LATENCY)
        ? SLICE_STAGE + SLICE_DONE_LATENCY : POOL_STAGE + POOL_DONE_LATENCY,
    // Two issuers only: acceptance to grant, grant to the home stage behind
    // the sibling, home stage 0 to the last done, and the ack register.
    localparam int unsigned ACK_BOUND          = 1 + 2 + LAST_DONE + 1,
    localparam int unsigned AGE_W              = $clog2(ACK_BOUND + 2),
    localparam int unsigned OWED_W             = $clog2(LAST_DONE + 2)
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
  // Node done model
  // ---------------------------------------------------------------------------
  // Slices come first, the walker pool last, as in the ring order.
  logic           [N_DONE-1:0]                   node_valid;
  sst_inval_msg_t [N_DONE-1:0]                   node_msg;
  logic           [N_DONE-1:0][N_CORES-1:0]      node_done;
  logic           [N_DONE-1:0][N_CORES-1:0]      owed_q;
  logic           [N_DONE-1:0][N_CORES-1:0][OWED_W-1:0] owed_age_q;

  for (genvar node = 0; node < N_DONE; node++) begin : g_node
    localparam int unsigned LATENCY = (node < N_SLICES) ? SLICE_DONE_LATENCY : POOL_DONE_LATENCY;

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
        if (!rst_n) begin
          owed_q[node][core]     <= 1'b0;
          owed_age_q[node][core] <= '0;
        end else if (arrive) begin
          owed_q[node][core]     <= 1'b1;
          owed_age_q[node][core] <= OWED_W'(1);
        end else if (node_done[node][core]) begin
          owed_q[node][core]     <= 1'b0;
          owed_age_q[node][core] <= '0;
        end else if (owed_q[node][core] && owed_age_q[node][core] != '1) begin
          owed_age_q[node][core] <= owed_age_q[node][core] + 1'b1;
        end
      end

      // one done per visit, after it and within the stated latency
      always_comb begin
        if (node_done[node][core]) assume (owed_q[node][core]);
        if (owed_q[node][core] && owed_age_q[node][core] >= OWED_W'(LATENCY)) begin
          assume (node_done[node][core]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched issuer
  // ---------------------------------------------------------------------------
  logic                 started_q = 1'b0;
  logic [CORE_ID_W-1:0] watched_q;
  logic                 accepted;
  logic                 acked;
  logic                 pending_q;
  logic [    AGE_W-1:0] age_q;
  logic                 done_all_q;
  logic                 removed_q;
  logic [   N_DONE-1:0] done_seen_q;
  logic [   N_DONE-1:0] done_seen;
  logic                 removed_now;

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
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // acknowledged within the bound of this size
      a_ack_bound : assert (!pending_q || age_q < AGE_W'(ACK_BOUND) || acked);

      // acknowledged in the cycle after the last done and the lap end
      a_ack_on_time : assert (!pending_q || acked == (done_all_q && removed_q));

      // acknowledged only with a fence outstanding
      a_ack_pending : assert (pending_q || !acked);
    end
  end

endmodule
