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
    input logic                                 clk,
    input logic                                 rst_n,
    input logic            [ N_SLICES-1:0]      slice_pool_walk_valid,
    input sst_walk_req_t   [ N_SLICES-1:0]      slice_pool_walk,
    input logic            [ N_SLICES-1:0]      pool_slice_walk_ready,
    input logic            [ N_SLICES-1:0]      pool_slice_rsp_valid,
    input sst_walk_rsp_t                        pool_slice_rsp,
    input logic                                 pool_axi_req_valid,
    input sst_mem_req_t                         pool_axi_req,
    input logic                                 axi_pool_req_ready,
    input logic                                 axi_pool_rd_valid,
    // the status of a write is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_mem_rd_rsp_t                      axi_pool_rd,
    input logic                                 axi_pool_wr_valid,
    input sst_mem_wr_rsp_t                      axi_pool_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [N_WALKERS-1:0]      axi_pool_wr_held,
    input logic            [N_WALKERS-1:0]      axi_pool_wr_withdrawn,
    input sst_ctx_state_e  [N_WALKERS-1:0]      ctx_state,
    input logic            [N_WALKERS-1:0]      ctx_bank,
    input logic            [N_WALKERS-1:0][1:0] ctx_draining,
    input sst_walk_land_t  [N_WALKERS-1:0]      ctx_land,
    input logic            [N_WALKERS-1:0]      step_marked,
    input logic                                 insert_valid,
    input logic                                 log_valid,
    input logic                                 rsp_valid,
    // only the dropped flag of a step result is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_walk_rsp_t                        rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [N_WALKERS-1:0]      ctx_ready,
    input logic            [N_WALKERS-1:0]      ctx_free,
    input logic            [N_WALKERS-1:0]      sched_select,
    input logic            [N_WALKERS-1:0]      issue_grant,
    input logic                                 wb_valid,
    input logic            [ WALKER_W-1:0]      wb_walker,
    input logic                                 active_q,
    input logic                                 ring_pool_msg_valid,
    // the destination set is the ring's concern
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_inval_msg_t                       ring_pool_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [MAX_CORES-1:0]      pool_ring_done,
    input logic            [N_WALKERS-1:0]      ctx_marked,
    input logic            [N_WALKERS-1:0]      issue_request,
    input sst_walk_ctx_t   [N_WALKERS-1:0]      ctx_walk,
    input logic                                 pool_regs_log_valid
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
  // Outstanding memory accesses per AXI ID
  // ---------------------------------------------------------------------------
  // An ID is {bank, walker}. A write keeps its ID until its response or its
  // withdrawal.
  localparam int unsigned N_IDS = 2 * MAX_WALKERS;

  logic                        req_fire;
  logic [   AXI_ID_W-1:0]      req_id;
  logic [   AXI_ID_W-1:0]      rd_id;
  logic [   AXI_ID_W-1:0]      wr_id;
  logic [      N_IDS-1:0]      id_busy_q;
  logic [      N_IDS-1:0]      id_write_q;
  logic [MAX_WALKERS-1:0]      write_bank_q;
  logic [MAX_WALKERS-1:0]      withdrawn;
  logic [MAX_WALKERS-1:0][1:0] draining;
  logic [MAX_WALKERS-1:0]      waiting;
  logic [MAX_WALKERS-1:0]      bank;

  assign req_fire = pool_axi_req_valid && axi_pool_req_ready;
  assign req_id   = {pool_axi_req.bank, pool_axi_req.walker};
  assign rd_id    = {axi_pool_rd.bank, axi_pool_rd.walker};
  assign wr_id    = {axi_pool_wr.bank, axi_pool_wr.walker};

  for (genvar walker = 0; walker < MAX_WALKERS; walker++) begin : g_walker_view
    if (walker < N_WALKERS) begin : g_used
      assign withdrawn[walker] = axi_pool_wr_withdrawn[walker];
      assign draining[walker]  = ctx_draining[walker];
      assign waiting[walker]   = (ctx_state[walker] == CTX_WAIT);
      assign bank[walker]      = ctx_bank[walker];
    end else begin : g_unused
      assign withdrawn[walker] = 1'b0;
      assign draining[walker]  = '0;
      assign waiting[walker]   = 1'b0;
      assign bank[walker]      = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q    <= '0;
      id_write_q   <= '0;
      write_bank_q <= '0;
    end else begin
      if (axi_pool_rd_valid) id_busy_q[rd_id] <= 1'b0;
      if (axi_pool_wr_valid) id_busy_q[wr_id] <= 1'b0;
      for (int unsigned walker = 0; walker < MAX_WALKERS; walker++) begin
        if (withdrawn[walker]) id_busy_q[{write_bank_q[walker], WALKER_ID_W'(walker)}] <= 1'b0;
      end
      if (req_fire) begin
        id_busy_q[req_id]  <= 1'b1;
        id_write_q[req_id] <= (pool_axi_req.op == MEM_WRITE_EXCL);
      end
      if (req_fire && pool_axi_req.op == MEM_WRITE_EXCL)
        write_bank_q[pool_axi_req.walker] <= pool_axi_req.bank;
    end
  end

  // accesses and writes outstanding per walker
  logic [MAX_WALKERS-1:0][1:0] walker_busy;
  logic [MAX_WALKERS-1:0][1:0] walker_write;

  for (genvar walker = 0; walker < MAX_WALKERS; walker++) begin : g_walker_busy
    assign walker_busy[walker] = {id_busy_q[MAX_WALKERS+walker], id_busy_q[walker]};
    assign walker_write[walker] = walker_busy[walker]
        & {id_write_q[MAX_WALKERS+walker], id_write_q[walker]};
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
  // Every walk a message may cover is marked in the cycle after it. Done
  // comes once per message, not before the second cycle after it, and at the
  // latest in the cycle after one in which no write of a walk that message
  // marked was held. Only a write already on the bus in the arrival cycle
  // counts, and it counts for the issuers whose messages marked its walk.
  logic       msg_valid_q;
  sst_fence_t msg_fence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) msg_valid_q <= 1'b0;
    else msg_valid_q <= ring_pool_msg_valid;
  end

  always_ff @(posedge clk) begin
    if (ring_pool_msg_valid) begin
      msg_fence_q <= ring_pool_msg.fence;
    end
  end

  logic [MAX_CORES-1:0] done_pending_q;
  logic [MAX_CORES-1:0] done_arrived_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pending_q <= '0;
      done_arrived_q <= '0;
    end else begin
      done_pending_q <= (done_pending_q & ~pool_ring_done)
          | (ring_pool_msg_valid ? (MAX_CORES'(1'b1) << ring_pool_msg.issuer) : '0);
      done_arrived_q <= ring_pool_msg_valid ? (MAX_CORES'(1'b1) << ring_pool_msg.issuer) : '0;
    end
  end

  // held writes of marked walks, by issuer
  logic [CORE_ID_W-1:0]                msg_issuer_q;
  logic [N_WALKERS-1:0]                bus_marked;
  logic [N_WALKERS-1:0]                bus_marked_q;
  logic [N_WALKERS-1:0][MAX_CORES-1:0] marked_hold;
  logic [N_WALKERS-1:0][MAX_CORES-1:0] marked_hold_q;
  logic [MAX_CORES-1:0]                marked_held;
  logic [MAX_CORES-1:0]                marked_held_q;

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_marked_hold
    assign bus_marked[walker] = ring_pool_msg_valid && axi_pool_wr_held[walker]
        && (ctx_state[walker] != CTX_FREE) && sst_walk_marked_by(
        ring_pool_msg.fence, ctx_walk[walker].req.ctx, ctx_walk[walker].req.vpn
    );

    for (genvar issuer = 0; issuer < MAX_CORES; issuer++) begin : g_issuer
      assign marked_hold[walker][issuer] = axi_pool_wr_held[walker] && (marked_hold_q[walker][issuer]
          || (msg_valid_q && bus_marked_q[walker] && msg_issuer_q == CORE_ID_W'(unsigned'(issuer))));
    end
  end

  always_comb begin
    marked_held = '0;
    for (int unsigned walker = 0; walker < N_WALKERS; walker++) begin
      marked_held |= marked_hold[walker];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_marked_q  <= '0;
      marked_hold_q <= '0;
      marked_held_q <= '0;
    end else begin
      bus_marked_q  <= bus_marked;
      marked_hold_q <= marked_hold;
      marked_held_q <= marked_held;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_pool_msg_valid) msg_issuer_q <= ring_pool_msg.issuer;
  end

  a_done_after_message :
  assert property (@(posedge clk) disable iff (!rst_n) (pool_ring_done & ~(done_pending_q & ~done_arrived_q)) == '0);

  a_message_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_pool_msg_valid |-> !done_pending_q[ring_pool_msg.issuer]);

  a_done_unless_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (done_pending_q & ~done_arrived_q & ~pool_ring_done & ~marked_held_q) == '0)
  else $error("done %b late with marked writes held %b", done_pending_q & ~done_arrived_q & ~pool_ring_done,
              marked_held_q);

  a_done_after_marked_writes :
  assert property (@(posedge clk) disable iff (!rst_n) (pool_ring_done & marked_held_q) == '0);

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_marks
    logic covered;

    assign covered = msg_valid_q && (ctx_state[walker] != CTX_FREE) && sst_walk_marked_by(
        msg_fence_q, ctx_walk[walker].req.ctx, ctx_walk[walker].req.vpn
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

  // One access per ID, so at most two per walker, and one write per walker.
  a_one_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> !id_busy_q[req_id]);

  a_one_write_per_walker :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_fire && pool_axi_req.op == MEM_WRITE_EXCL) |-> (walker_write[pool_axi_req.walker] == '0));

  a_read_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_pool_rd_valid |-> id_busy_q[rd_id] && !id_write_q[rd_id]);

  a_write_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_pool_wr_valid |-> id_busy_q[wr_id] && id_write_q[wr_id]);

  // The port only withdraws a write that the pool cancelled, and answers it
  // then by withdrawal or by a write response, never both.
  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_withdraw
    logic [AXI_ID_W-1:0] write_id;

    assign write_id = {write_bank_q[walker], WALKER_ID_W'(walker)};

    a_withdrawn_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      withdrawn[walker] |-> id_busy_q[write_id] && id_write_q[write_id] && ctx_marked[walker]
                            && !(axi_pool_wr_valid && wr_id == write_id));

    a_held_is_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      axi_pool_wr_held[walker] |-> id_busy_q[write_id] && id_write_q[write_id]);
  end

  // A read returns to the bank its context waits on, or to a draining bank.
  a_rsp_context_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_pool_rd_valid |-> (waiting[axi_pool_rd.walker] && bank[axi_pool_rd.walker] == axi_pool_rd.bank)
                          || draining[axi_pool_rd.walker][axi_pool_rd.bank]);

  a_drain_not_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_pool_rd_valid && draining[axi_pool_rd.walker][axi_pool_rd.bank]
      |-> !(waiting[axi_pool_rd.walker] && bank[axi_pool_rd.walker] == axi_pool_rd.bank));

  // ---------------------------------------------------------------------------
  // Draining reads
  // ---------------------------------------------------------------------------
  // A drain starts only from a marked context waiting on a read of that
  // bank, and a draining bank holds an outstanding read.
  logic           [N_WALKERS-1:0][      1:0] draining_q;
  logic           [N_WALKERS-1:0]            drain_entry_q;
  logic           [N_WALKERS-1:0]            drained_q;
  sst_walk_land_t [N_WALKERS-1:0]            land_q;
  logic           [N_WALKERS-1:0]            fresh_valid_q;
  logic           [N_WALKERS-1:0][PTE_W-1:0] fresh_data_q;
  logic           [N_WALKERS-1:0]            fresh_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q    <= '0;
      drain_entry_q <= '0;
      drained_q     <= '0;
      fresh_valid_q <= '0;
    end else begin
      for (int unsigned walker = 0; walker < N_WALKERS; walker++) begin
        draining_q[walker] <= ctx_draining[walker];
        drain_entry_q[walker] <= ctx_marked[walker] && ctx_state[walker] == CTX_WAIT
                                 && ctx_walk[walker].mem_op != MEM_WRITE_EXCL;
        drained_q[walker]     <= axi_pool_rd_valid && 32'(axi_pool_rd.walker) == walker
                                 && ctx_draining[walker][axi_pool_rd.bank];
        if (axi_pool_rd_valid && 32'(axi_pool_rd.walker) == walker && ctx_state[walker] == CTX_WAIT
            && ctx_bank[walker] == axi_pool_rd.bank) begin
          fresh_valid_q[walker] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned walker = 0; walker < N_WALKERS; walker++) begin
      land_q[walker] <= ctx_land[walker];
      if (axi_pool_rd_valid && 32'(axi_pool_rd.walker) == walker && ctx_state[walker] == CTX_WAIT
          && ctx_bank[walker] == axi_pool_rd.bank) begin
        fresh_data_q[walker]  <= axi_pool_rd.rdata;
        fresh_error_q[walker] <= axi_pool_rd.error;
      end
    end
  end

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_drain
    for (genvar drain_bank = 0; drain_bank < 2; drain_bank++) begin : g_bank
      logic [AXI_ID_W-1:0] id;

      assign id = {1'(unsigned'(drain_bank)), WALKER_ID_W'(unsigned'(walker))};

      a_drain_start :
      assert property (@(posedge clk) disable iff (!rst_n)
        ctx_draining[walker][drain_bank] && !draining_q[walker][drain_bank]
          |-> drain_entry_q[walker] && ctx_bank[walker] == 1'(unsigned'(drain_bank)));

      // The read may still wait at the port's input when the drain starts.
      a_drain_outstanding :
      assert property (@(posedge clk) disable iff (!rst_n)
        ctx_draining[walker][drain_bank]
          |-> (id_busy_q[id] && !id_write_q[id]) || (pool_axi_req_valid && req_id == id));
    end

    // The landing register keeps its read data when a drained read returns.
    a_drain_not_landed :
    assert property (@(posedge clk) disable iff (!rst_n)
      drained_q[walker] |-> ctx_land[walker].rd_data == land_q[walker].rd_data
                            && ctx_land[walker].rd_error == land_q[walker].rd_error);

    // A step that uses read data uses the last read its context awaited.
    a_step_data_fresh :
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_select[walker] && ctx_state[walker] == CTX_READY && !ctx_marked[walker]
        && ctx_walk[walker].step inside {STEP_S1_PTE, STEP_G_PTE, STEP_EXCL_READ}
        |-> fresh_valid_q[walker] && ctx_land[walker].rd_data == fresh_data_q[walker]
            && ctx_land[walker].rd_error == fresh_error_q[walker]);
  end

  // ---------------------------------------------------------------------------
  // Memory types
  // ---------------------------------------------------------------------------
  // Only the VS-stage PTE reads and A/D accesses of a nested walk take the
  // G-stage type of their table page. Every other access takes the PMA.
  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_mem_type
    logic nested;
    logic table_access;

    assign nested = ctx_walk[walker].req.ctx.virt && ctx_walk[walker].req.ctx.s1_mode != MODE_BARE
                    && ctx_walk[walker].req.ctx.g_mode != MODE_BARE;
    assign table_access = nested && (ctx_walk[walker].step == STEP_S1_PTE
        || (ctx_walk[walker].step inside {STEP_EXCL_READ, STEP_EXCL_WRITE} && ctx_walk[walker].ad_target == AD_S1));

    a_mem_type_pma :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctx_state[walker] == CTX_ISSUE && !table_access |-> ctx_walk[walker].mem_type == PBMT_PMA);

    a_mem_type_table_page :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctx_state[walker] == CTX_ISSUE && table_access
        |-> ctx_walk[walker].mem_type == sst_pbmt_e'(ctx_walk[walker].ptg_pte[PTE_PBMT_LSB+:2])
            && ctx_walk[walker].mem_type != PBMT_RSVD);
  end

  // A marked walk's step inserts nothing, logs nothing and returns dropped.
  a_marked_step_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid && step_marked[wb_walker] |-> !insert_valid && !log_valid && (!rsp_valid || rsp.dropped));

  // Flops are only known once reset has taken effect, hence the delay. The
  // release cycle is checked on its own, because a bench may start with
  // reset low and no edge on it.
  a_no_walk_in_reset :
  assert property (@(posedge clk) !rst_n |=> (pool_slice_walk_ready == '0));

  a_no_walk_at_release :
  assert property (@(posedge clk) rst_n && !active_q |-> (pool_slice_walk_ready == '0));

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
    .axi_pool_wr_held     (axi_pool_wr_held),
    .axi_pool_wr_withdrawn(axi_pool_wr_withdrawn),
    .ctx_state            (ctx_state),
    .ctx_bank             (ctx_bank),
    .ctx_draining         (ctx_draining),
    .ctx_land             (ctx_land),
    .step_marked          (step_marked),
    .insert_valid         (insert_valid),
    .log_valid            (log_valid),
    .rsp_valid            (rsp_valid),
    .rsp                  (rsp),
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
