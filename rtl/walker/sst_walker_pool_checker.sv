// =============================================================================
// sst_walker_pool_checker.sv : walker pool assertions
// =============================================================================

// The reset is both a flop reset and an assertion disable here, which is
// harmless in a checker.
/* verilator lint_off SYNCASYNCNET */
module sst_walker_pool_checker
  import sst_pkg::*;
  import sst_walk_pkg::*;
#(
    parameter  int unsigned N_SLICES  = 4,
    parameter  int unsigned N_WALKERS = 8,
    localparam int unsigned WALKER_W  = (N_WALKERS > 1) ? $clog2(N_WALKERS) : 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic            [ N_SLICES-1:0] slice_pool_walk_valid,
    input sst_walk_req_t   [ N_SLICES-1:0] slice_pool_walk,
    input logic            [ N_SLICES-1:0] pool_slice_walk_ready,
    input logic            [ N_SLICES-1:0] pool_slice_rsp_valid,
    input sst_walk_rsp_t                   pool_slice_rsp,
    input logic                            pool_axi_req_valid,
    input sst_mem_req_t                    pool_axi_req,
    input logic                            axi_pool_req_ready,
    input logic                            axi_pool_rd_valid,
    // only the walker and kind of each response are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_mem_rd_rsp_t                 axi_pool_rd,
    input logic                            axi_pool_wr_valid,
    input sst_mem_wr_rsp_t                 axi_pool_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input sst_ctx_state_e  [N_WALKERS-1:0] ctx_state,
    input logic            [N_WALKERS-1:0] ctx_ready,
    input logic            [N_WALKERS-1:0] ctx_free,
    input logic            [N_WALKERS-1:0] sched_select,
    input logic            [N_WALKERS-1:0] issue_grant,
    input logic                            wb_valid,
    input logic            [ WALKER_W-1:0] wb_walker,
    input logic                            active_q,
    input logic                            ring_pool_msg_valid,
    // the destination set is the ring's concern
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_inval_msg_t                  ring_pool_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [MAX_CORES-1:0] pool_ring_done,
    input logic            [N_WALKERS-1:0] ctx_marked,
    input logic            [N_WALKERS-1:0] issue_request,
    input sst_walk_ctx_t   [N_WALKERS-1:0] ctx_walk,
    input logic                            pool_regs_log_valid
);

  // ---------------------------------------------------------------------------
  // Walk bookkeeping per MSHR
  // ---------------------------------------------------------------------------
  logic [N_SLICES-1:0][N_MSHR-1:0] walk_pending_q;
  logic [N_SLICES-1:0]             walk_accept;
  logic                            rsp_any;

  assign walk_accept = slice_pool_walk_valid & pool_slice_walk_ready;
  assign rsp_any     = |pool_slice_rsp_valid;

  logic [N_SLICES-1:0] rsp_slice;

  always_comb begin
    for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
      rsp_slice[slice] = (pool_slice_rsp.slice == SLICE_ID_W'(slice));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_pending_q <= '0;
    end else begin
      for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
        if (walk_accept[slice]) walk_pending_q[slice][slice_pool_walk[slice].mshr] <= 1'b1;
      end
      if (rsp_any) walk_pending_q[pool_slice_rsp.slice][pool_slice_rsp.mshr] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outstanding memory accesses per context
  // ---------------------------------------------------------------------------
  logic [MAX_WALKERS-1:0] read_pending_q;
  logic [MAX_WALKERS-1:0] excl_pending_q;
  logic [MAX_WALKERS-1:0] ctx_waiting;

  for (genvar walker = 0; walker < MAX_WALKERS; walker++) begin : g_waiting
    if (walker < N_WALKERS) begin : g_used
      assign ctx_waiting[walker] = (ctx_state[walker] == CTX_WAIT);
    end else begin : g_unused
      assign ctx_waiting[walker] = 1'b0;
    end
  end
  logic req_fire;
  logic req_excl;

  assign req_fire = pool_axi_req_valid && axi_pool_req_ready;
  assign req_excl = (pool_axi_req.op != MEM_READ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= '0;
      excl_pending_q <= '0;
    end else begin
      if (axi_pool_rd_valid && !axi_pool_rd.excl) read_pending_q[axi_pool_rd.walker] <= 1'b0;
      if (axi_pool_rd_valid && axi_pool_rd.excl) excl_pending_q[axi_pool_rd.walker] <= 1'b0;
      if (axi_pool_wr_valid) excl_pending_q[axi_pool_wr.walker] <= 1'b0;
      if (req_fire && !req_excl) read_pending_q[pool_axi_req.walker] <= 1'b1;
      if (req_fire && req_excl) excl_pending_q[pool_axi_req.walker] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk handshake and results
  // ---------------------------------------------------------------------------
  // Round robin: a waiting slice sees at most one grant to each other slice.
  logic [N_SLICES-1:0][SLICE_ID_W:0] walk_skipped_q;

  for (genvar slice = 0; slice < N_SLICES; slice++) begin : g_slice
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_skipped_q[slice] <= '0;
      end else if (!slice_pool_walk_valid[slice] || walk_accept[slice]) begin
        walk_skipped_q[slice] <= '0;
      end else if (|walk_accept) begin
        walk_skipped_q[slice] <= walk_skipped_q[slice] + 1'b1;
      end
    end

    a_walk_mshr_unique :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_accept[slice] |-> !walk_pending_q[slice][slice_pool_walk[slice].mshr]);

    a_walk_fair :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(walk_skipped_q[slice]) < N_SLICES);
  end

  a_ready_needs_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|pool_slice_walk_ready) |-> ((|ctx_free) && active_q));

  a_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pool_slice_walk_ready));

  // A slice left waiting at the end of a cycle in which a context stayed free
  // is the one offered, or another waiting slice is.
  logic [N_SLICES-1:0] walk_waiting_q;
  logic                walk_room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_waiting_q <= '0;
      walk_room_q    <= 1'b0;
    end else begin
      walk_waiting_q <= slice_pool_walk_valid & ~walk_accept;
      walk_room_q    <= active_q && ($countones(ctx_free) > int'(|walk_accept));
    end
  end

  a_offer_to_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((|walk_waiting_q) && walk_room_q) |-> ((pool_slice_walk_ready & walk_waiting_q) != '0));

  a_result_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_any |-> walk_pending_q[pool_slice_rsp.slice][pool_slice_rsp.mshr]);

  a_result_slice_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_any |-> (32'(pool_slice_rsp.slice) < N_SLICES));

  a_result_valid_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_any |-> (pool_slice_rsp_valid == rsp_slice));

  a_dropped_bare :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_any && pool_slice_rsp.dropped)
      |-> (!pool_slice_rsp.rewalk && pool_slice_rsp.result.fault == FAULT_NONE));

  a_log_with_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_regs_log_valid |-> (rsp_any && !pool_slice_rsp.dropped
      && (pool_slice_rsp.rewalk || pool_slice_rsp.result.fault != FAULT_NONE)));

  a_rewalk_no_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_any && pool_slice_rsp.rewalk) |-> (pool_slice_rsp.result.fault == FAULT_NONE));

  // ---------------------------------------------------------------------------
  // Step pipeline
  // ---------------------------------------------------------------------------
  a_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sched_select));

  a_select_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (sched_select & ~ctx_ready) == '0);

  a_writeback_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid |-> (ctx_state[wb_walker] == CTX_STEP));

  a_issue_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_grant));

  // ---------------------------------------------------------------------------
  // Ring node
  // ---------------------------------------------------------------------------
  // Done for a message comes the cycle after it, with every walk it may
  // cover marked.
  logic                       msg_valid_q;
  logic       [CORE_ID_W-1:0] msg_issuer_q;
  sst_fence_t                 msg_fence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) msg_valid_q <= 1'b0;
    else msg_valid_q <= ring_pool_msg_valid;
  end

  always_ff @(posedge clk) begin
    if (ring_pool_msg_valid) begin
      msg_issuer_q <= ring_pool_msg.issuer;
      msg_fence_q  <= ring_pool_msg.fence;
    end
  end

  a_done_after_message :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|pool_ring_done) |-> (msg_valid_q && pool_ring_done == (MAX_CORES'(1'b1) << msg_issuer_q)));

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_marks
    logic covered;

    assign covered = msg_valid_q && (ctx_state[walker] != CTX_FREE) && sst_walk_marked_by(
        msg_fence_q, ctx_walk[walker].req.ctx
    );

    a_done_marks_in_place :
    assert property (@(posedge clk) disable iff (!rst_n) covered |-> ctx_marked[walker]);

    a_marked_no_issue :
    assert property (@(posedge clk) disable iff (!rst_n) !(ctx_marked[walker] && issue_request[walker]));
  end

  // ---------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pool_axi_req_valid && !axi_pool_req_ready) |=> (pool_axi_req_valid && $stable(
      pool_axi_req
  )));

  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_axi_req_valid |-> (pool_axi_req.addr[2:0] == '0));

  a_req_walker_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_axi_req_valid |-> (32'(pool_axi_req.walker) < N_WALKERS));

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_fire && !req_excl) |-> !read_pending_q[pool_axi_req.walker]);

  a_one_excl :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_fire && req_excl) |-> !excl_pending_q[pool_axi_req.walker]);

  a_read_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    (axi_pool_rd_valid && !axi_pool_rd.excl) |-> read_pending_q[axi_pool_rd.walker]);

  a_excl_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    (axi_pool_rd_valid && axi_pool_rd.excl) |-> excl_pending_q[axi_pool_rd.walker]);

  a_write_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_pool_wr_valid |-> excl_pending_q[axi_pool_wr.walker]);

  a_rsp_context_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_pool_rd_valid |-> ctx_waiting[axi_pool_rd.walker]);

  // Flops are only known once reset has taken effect, hence the delay.
  a_no_walk_in_reset :
  assert property (@(posedge clk) !active_q |-> (pool_slice_walk_ready == '0));

  a_no_mem_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pool_axi_req_valid);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sst_walker_pool sst_walker_pool_checker #(
    .N_SLICES (N_SLICES),
    .N_WALKERS(N_WALKERS)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .slice_pool_walk_valid(slice_pool_walk_valid),
    .slice_pool_walk      (slice_pool_walk),
    .pool_slice_walk_ready(pool_slice_walk_ready),
    .pool_slice_rsp_valid (pool_slice_rsp_valid),
    .pool_slice_rsp       (pool_slice_rsp),
    .pool_axi_req_valid   (pool_axi_req_valid),
    .pool_axi_req         (pool_axi_req),
    .axi_pool_req_ready   (axi_pool_req_ready),
    .axi_pool_rd_valid    (axi_pool_rd_valid),
    .axi_pool_rd          (axi_pool_rd),
    .axi_pool_wr_valid    (axi_pool_wr_valid),
    .axi_pool_wr          (axi_pool_wr),
    .ctx_state            (ctx_state),
    .ctx_ready            (ctx_ready),
    .ctx_free             (ctx_free),
    .sched_select         (sched_select),
    .issue_grant          (issue_grant),
    .wb_valid             (wb_valid),
    .wb_walker            (wb_walker),
    .active_q             (active_q),
    .ring_pool_msg_valid  (ring_pool_msg_valid),
    .ring_pool_msg        (ring_pool_msg),
    .pool_ring_done       (pool_ring_done),
    .ctx_marked           (ctx_marked),
    .issue_request        (issue_request),
    .ctx_walk             (ctx_walk),
    .pool_regs_log_valid  (pool_regs_log_valid)
);
