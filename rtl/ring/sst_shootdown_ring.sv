// =============================================================================
// sst_shootdown_ring.sv : shootdown ring, slot admission and done collection
// =============================================================================

module sst_shootdown_ring
  import sst_pkg::*;
#(
    parameter int unsigned N_CORES  = 16,
    parameter int unsigned N_SLICES = 4
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // fence ports
    input  logic           [  N_CORES-1:0]                core_fence_req_valid,
    input  sst_fence_t     [  N_CORES-1:0]                core_fence_req,
    output logic           [  N_CORES-1:0]                fence_core_req_ready,
    output logic           [  N_CORES-1:0]                fence_core_ack,
    // domains
    input  logic           [  N_CORES-1:0][MAX_CORES-1:0] regs_ring_dest,
    // L1-pair nodes
    output logic           [  N_CORES-1:0]                ring_l1_msg_valid,
    output sst_inval_msg_t [  N_CORES-1:0]                ring_l1_msg,
    // slice nodes
    output logic           [ N_SLICES-1:0]                ring_slice_msg_valid,
    output sst_inval_msg_t [ N_SLICES-1:0]                ring_slice_msg,
    /* verilator lint_off UNUSEDSIGNAL */
    // issuers above N_CORES never have a message
    input  logic           [ N_SLICES-1:0][MAX_CORES-1:0] slice_ring_done,
    // walker-pool node
    output logic                                          ring_pool_msg_valid,
    output sst_inval_msg_t                                ring_pool_msg,
    input  logic           [MAX_CORES-1:0]                pool_ring_done,
    /* verilator lint_on UNUSEDSIGNAL */
    // retire broadcast
    output logic           [MAX_CORES-1:0]                ring_retire
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned N_NODES = N_CORES + N_SLICES + 1;
  localparam int unsigned N_STAGES = (N_NODES + 1) / 2;
  localparam int unsigned N_DONE = N_SLICES + 1;
  localparam int unsigned POOL_NODE = N_CORES + N_SLICES;
  localparam int unsigned SLOT_W = $clog2(RING_SLOTS + 1);
  localparam int unsigned RANK_W = $clog2(N_CORES + 1);
  localparam int unsigned HOME_W = CORE_ID_W - 1;

  // ---------------------------------------------------------------------------
  // Fence intake
  // ---------------------------------------------------------------------------
  logic           [N_CORES-1:0] fence_accept;
  logic           [N_CORES-1:0] fence_ready_q;
  logic           [N_CORES-1:0] fence_busy_q;
  logic           [N_CORES-1:0] fence_busy_d;
  logic           [N_CORES-1:0] ack_q;
  sst_inval_msg_t [N_CORES-1:0] fence_msg_q;

  assign fence_accept = core_fence_req_valid & fence_ready_q;

  // busy from acceptance to the retire pulse
  assign fence_busy_d = (fence_busy_q | fence_accept) & ~ack_q;

  // ready stays low through reset and its release cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_busy_q  <= '0;
      fence_ready_q <= '0;
    end else begin
      fence_busy_q  <= fence_busy_d;
      fence_ready_q <= ~fence_busy_d;
    end
  end

  // the domain is taken when the fence is accepted
  for (genvar core = 0; core < N_CORES; core++) begin : g_intake
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fence_msg_q[core] <= '0;
      end else if (fence_accept[core]) begin
        fence_msg_q[core].issuer <= CORE_ID_W'(core);
        fence_msg_q[core].dest   <= regs_ring_dest[core];
        fence_msg_q[core].fence  <= core_fence_req[core];
      end
    end
  end

  assign fence_core_req_ready = fence_ready_q;

  // ---------------------------------------------------------------------------
  // Arrival order
  // ---------------------------------------------------------------------------
  // older_q[a][b] is set when issuer a arrived before issuer b. Issuers that
  // arrive in the same cycle are ordered from the round-robin mask, which
  // sends the first of each group to the back.
  logic [N_CORES-1:0][N_CORES-1:0] older_q;
  logic [N_CORES-1:0]              rr_mask_q;
  logic [N_CORES-1:0]              accept_masked;
  logic [N_CORES-1:0]              accept_first;

  for (genvar first = 0; first < N_CORES; first++) begin : g_age_row
    for (genvar second = 0; second < N_CORES; second++) begin : g_age_col
      if (first == second) begin : g_diagonal
        assign older_q[first][second] = 1'b0;
      end else begin : g_pair
        logic same_group_before;

        assign same_group_before = (rr_mask_q[first] && !rr_mask_q[second])
                                || ((rr_mask_q[first] == rr_mask_q[second]) && (first < second));

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            older_q[first][second] <= 1'b0;
          end else if (fence_accept[first] || fence_accept[second]) begin
            if (fence_accept[first] && fence_accept[second])
              older_q[first][second] <= same_group_before;
            else older_q[first][second] <= fence_accept[second];
          end
        end
      end
    end
  end

  assign accept_masked = fence_accept & rr_mask_q;
  assign accept_first  = (|accept_masked) ? (accept_masked & ~(accept_masked - 1'b1))
                                          : (fence_accept & ~(fence_accept - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_mask_q <= '1;
    else if (|fence_accept) rr_mask_q <= ~(accept_first | (accept_first - 1'b1));
  end

  // ---------------------------------------------------------------------------
  // Ring stages
  // ---------------------------------------------------------------------------
  logic           [     N_STAGES-1:0] stage_valid_q;
  sst_inval_msg_t [     N_STAGES-1:0] stage_msg_q;
  logic           [     N_STAGES-1:0] stage_last;
  logic           [     N_STAGES-1:0] stage_pass;
  logic           [     N_STAGES-1:0] stage_remove;
  logic           [(N_CORES+1)/2-1:0] stage_open;
  logic           [      N_CORES-1:0] inject;

  // A message leaves the ring from the stage before its home, so it occupies
  // every stage exactly once.
  for (genvar stage = 0; stage < N_STAGES; stage++) begin : g_stage_state
    localparam int unsigned NEXT = (stage + N_STAGES + 1) % N_STAGES;

    if (2 * NEXT < N_CORES) begin : g_home_next
      assign stage_last[stage] = stage_msg_q[stage].issuer[CORE_ID_W-1:1] == HOME_W'(NEXT);
    end else begin : g_no_home_next
      assign stage_last[stage] = 1'b0;
    end

    assign stage_remove[stage] = stage_valid_q[stage] && stage_last[stage];
    assign stage_pass[stage]   = stage_valid_q[stage] && !stage_last[stage];
  end

  // a stage takes a new message when nothing moves into it from upstream
  for (genvar home = 0; home < (N_CORES + 1) / 2; home++) begin : g_stage_open
    localparam int unsigned UPSTREAM = (home + N_STAGES - 1) % N_STAGES;

    assign stage_open[home] = !stage_pass[UPSTREAM];
  end

  for (genvar stage = 0; stage < N_STAGES; stage++) begin : g_stage
    localparam int unsigned UPSTREAM = (stage + N_STAGES - 1) % N_STAGES;
    localparam int unsigned LOW = 2 * stage;
    localparam int unsigned HIGH = 2 * stage + 1;

    logic           inject_low;
    logic           inject_high;
    logic           stage_valid_d;
    sst_inval_msg_t stage_msg_d;

    if (LOW < N_CORES) begin : g_low
      assign inject_low = inject[LOW];
    end else begin : g_no_low
      assign inject_low = 1'b0;
    end

    if (HIGH < N_CORES) begin : g_high
      assign inject_high = inject[HIGH];
    end else begin : g_no_high
      assign inject_high = 1'b0;
    end

    assign stage_valid_d = stage_pass[UPSTREAM] || inject_low || inject_high;

    always_comb begin
      stage_msg_d = stage_msg_q[UPSTREAM];
      if (inject_low) stage_msg_d = fence_msg_q[LOW%N_CORES];
      if (inject_high) stage_msg_d = fence_msg_q[HIGH%N_CORES];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) stage_valid_q[stage] <= 1'b0;
      else stage_valid_q[stage] <= stage_valid_d;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) stage_msg_q[stage] <= '0;
      else if (stage_valid_d) stage_msg_q[stage] <= stage_msg_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Node outputs
  // ---------------------------------------------------------------------------
  for (genvar core = 0; core < N_CORES; core++) begin : g_l1_node
    assign ring_l1_msg_valid[core] = stage_valid_q[core/2] && stage_msg_q[core/2].dest[core];
    assign ring_l1_msg[core]       = stage_msg_q[core/2];
  end

  for (genvar slice = 0; slice < N_SLICES; slice++) begin : g_slice_node
    assign ring_slice_msg_valid[slice] = stage_valid_q[(N_CORES+slice)/2];
    assign ring_slice_msg[slice]       = stage_msg_q[(N_CORES+slice)/2];
  end

  assign ring_pool_msg_valid = stage_valid_q[POOL_NODE/2];
  assign ring_pool_msg       = stage_msg_q[POOL_NODE/2];

  // ---------------------------------------------------------------------------
  // Slot admission
  // ---------------------------------------------------------------------------
  // A slot is taken at the grant and freed when the message leaves the ring.
  // A slot freed in a cycle is granted again in that same cycle.
  logic [N_CORES-1:0] waiting_q;
  logic [N_CORES-1:0] reserved_q;
  logic [N_CORES-1:0] grant;
  logic [N_CORES-1:0] want_inject;
  logic [ SLOT_W-1:0] slot_count_q;
  logic [ SLOT_W-1:0] slot_count_d;
  logic [ SLOT_W-1:0] slots_free;
  logic [ SLOT_W-1:0] remove_count;
  logic [ SLOT_W-1:0] grant_count;

  always_comb begin
    remove_count = '0;
    for (int unsigned stage = 0; stage < N_STAGES; stage++) begin
      remove_count = remove_count + SLOT_W'(stage_remove[stage]);
    end
  end

  assign slots_free = SLOT_W'(RING_SLOTS) - slot_count_q + remove_count;

  for (genvar core = 0; core < N_CORES; core++) begin : g_grant
    logic [N_CORES-1:0] ahead;
    logic [ RANK_W-1:0] ahead_count;

    for (genvar other = 0; other < N_CORES; other++) begin : g_ahead
      assign ahead[other] = waiting_q[other] && older_q[other][core];
    end

    always_comb begin
      ahead_count = '0;
      for (int unsigned other = 0; other < N_CORES; other++) begin
        ahead_count = ahead_count + RANK_W'(ahead[other]);
      end
    end

    assign grant[core] = waiting_q[core] && (int'(ahead_count) < int'(slots_free));
  end

  always_comb begin
    grant_count = '0;
    for (int unsigned core = 0; core < N_CORES; core++) begin
      grant_count = grant_count + SLOT_W'(grant[core]);
    end
  end

  assign slot_count_d = slot_count_q + grant_count - remove_count;
  assign want_inject  = reserved_q | grant;

  // two issuers share a stage, and the one that arrived first goes first
  for (genvar core = 0; core < N_CORES; core++) begin : g_inject
    localparam int unsigned SIBLING = core ^ 1;

    if (SIBLING < N_CORES) begin : g_pair
      logic sibling_first;

      assign sibling_first = want_inject[SIBLING] && older_q[SIBLING][core];
      assign inject[core]  = want_inject[core] && stage_open[core/2] && !sibling_first;
    end else begin : g_single
      assign inject[core] = want_inject[core] && stage_open[core/2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q    <= '0;
      reserved_q   <= '0;
      slot_count_q <= '0;
    end else begin
      waiting_q    <= (waiting_q & ~grant) | fence_accept;
      reserved_q   <= want_inject & ~inject;
      slot_count_q <= slot_count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Done collection
  // ---------------------------------------------------------------------------
  // The L1-pair nodes finish in the cycle the message passes, so the return
  // home stands for all of them.
  logic [N_CORES-1:0]             in_flight_q;
  logic [N_CORES-1:0][N_DONE-1:0] done_q;
  logic [N_CORES-1:0][N_DONE-1:0] done_now;
  logic [N_CORES-1:0]             home_q;
  logic [N_CORES-1:0]             home_now;
  logic [N_CORES-1:0]             ack_d;

  for (genvar core = 0; core < N_CORES; core++) begin : g_collect
    localparam int unsigned HOME = core / 2;
    localparam int unsigned LAST = (HOME + N_STAGES - 1) % N_STAGES;

    for (genvar slice = 0; slice < N_SLICES; slice++) begin : g_slice_done
      assign done_now[core][slice] = slice_ring_done[slice][core];
    end
    assign done_now[core][N_SLICES] = pool_ring_done[core];

    assign home_now[core] = stage_remove[LAST] && (int'(stage_msg_q[LAST].issuer) == core);
    assign ack_d[core]    = in_flight_q[core] && (&(done_q[core] | done_now[core]))
                         && (home_q[core] || home_now[core]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_flight_q[core] <= 1'b0;
        done_q[core]      <= '0;
        home_q[core]      <= 1'b0;
      end else if (ack_d[core]) begin
        in_flight_q[core] <= 1'b0;
        done_q[core]      <= '0;
        home_q[core]      <= 1'b0;
      end else if (in_flight_q[core]) begin
        done_q[core] <= done_q[core] | done_now[core];
        home_q[core] <= home_q[core] | home_now[core];
      end else if (inject[core]) begin
        in_flight_q[core] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_q <= '0;
    else ack_q <= ack_d;
  end

  // ---------------------------------------------------------------------------
  // Acknowledgment and retire
  // ---------------------------------------------------------------------------
  assign fence_core_ack = ack_q;
  if (N_CORES < MAX_CORES) begin : g_retire_pad
    assign ring_retire = {{(MAX_CORES - N_CORES) {1'b0}}, ack_q};
  end else begin : g_retire
    assign ring_retire = ack_q;
  end

endmodule
