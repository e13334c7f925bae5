// =============================================================================
// sst_shootdown_ring_formal.sv : acknowledgment bound proof harness
// =============================================================================

module sst_shootdown_ring_formal
  import sst_pkg::*;
#(
    parameter  int unsigned N_CORES            = 2,
    parameter  int unsigned N_SLICES           = 2,
    // Every message type is held to an address lookup that does not wait,
    // and the by-ASID bound is left to the bound harness.
    parameter  int unsigned SLICE_DONE_LATENCY = SLICE_LOOKUP_DONE_LATENCY,
    // pool row of the worst-case table, which has no package constant
    parameter  int unsigned POOL_DONE_LATENCY  = 3,
    localparam int unsigned N_DONE             = N_SLICES + 1,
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
  // Ring and environment
  // ---------------------------------------------------------------------------
  logic           [N_DONE-1:0]              node_valid;
  sst_inval_msg_t [N_DONE-1:0]              node_msg;
  logic           [N_DONE-1:0][N_CORES-1:0] node_done;
  logic           [N_DONE-1:0][N_CORES-1:0] owed_q;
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
      .started_q           (),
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
  // Done latency of every issuer
  // ---------------------------------------------------------------------------
  logic [N_DONE-1:0][N_CORES-1:0][OWED_W-1:0] owed_age_q;

  for (genvar node = 0; node < N_DONE; node++) begin : g_node
    localparam int unsigned LATENCY = (node < N_SLICES) ? SLICE_DONE_LATENCY : POOL_DONE_LATENCY;

    for (genvar core = 0; core < N_CORES; core++) begin : g_issuer
      logic arrive;

      assign arrive = node_valid[node] && int'(node_msg[node].issuer) == core;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) owed_age_q[node][core] <= '0;
        else if (arrive) owed_age_q[node][core] <= OWED_W'(1);
        else if (node_done[node][core]) owed_age_q[node][core] <= '0;
        else if (owed_q[node][core] && owed_age_q[node][core] != '1) begin
          owed_age_q[node][core] <= owed_age_q[node][core] + 1'b1;
        end
      end

      always_comb begin
        if (owed_q[node][core] && owed_age_q[node][core] >= OWED_W'(LATENCY)) begin
          assume (node_done[node][core]);
        end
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
    end
  end

endmodule
