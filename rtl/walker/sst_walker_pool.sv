// =============================================================================
// sst_walker_pool.sv : page-table walker pool
// =============================================================================

module sst_walker_pool
  import sst_pkg::*;
  import sst_walk_pkg::*;
#(
    parameter int unsigned N_SLICES          = 4,
    parameter int unsigned N_WALKERS         = 8,
    // smaller walk caches serve reduced layouts only
    parameter int unsigned VS_CACHE_ENTRIES  = 64,
    parameter int unsigned G_CACHE_ENTRIES   = 64,
    parameter int unsigned PTP_CACHE_ENTRIES = 32
) (
    input logic     clk,
    input logic     rst_n,
    // the L2 and fault-log enables act in the slices and the register block
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // walk requests and results
    input  logic          [N_SLICES-1:0] slice_pool_walk_valid,
    input  sst_walk_req_t [N_SLICES-1:0] slice_pool_walk,
    output logic          [N_SLICES-1:0] pool_slice_walk_ready,
    output logic          [N_SLICES-1:0] pool_slice_rsp_valid,
    output sst_walk_rsp_t                pool_slice_rsp,

    // memory port
    output logic            pool_axi_req_valid,
    output sst_mem_req_t    pool_axi_req,
    input  logic            axi_pool_req_ready,
    input  logic            axi_pool_rd_valid,
    // excl is implied by the step the context waits in
    /* verilator lint_off UNUSEDSIGNAL */
    input  sst_mem_rd_rsp_t axi_pool_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            axi_pool_wr_valid,
    // the bank of a write is always that of the walk awaiting it
    /* verilator lint_off UNUSEDSIGNAL */
    input  sst_mem_wr_rsp_t axi_pool_wr,
    /* verilator lint_on UNUSEDSIGNAL */

    // write withdrawal
    output logic [N_WALKERS-1:0] pool_axi_mark,
    output logic [N_WALKERS-1:0] pool_axi_cancel,
    input  logic [N_WALKERS-1:0] axi_pool_wr_held,
    input  logic [N_WALKERS-1:0] axi_pool_wr_withdrawn,

    // shootdown ring node
    input  logic                           ring_pool_msg_valid,
    input  sst_inval_msg_t                 ring_pool_msg,
    input  logic           [MAX_CORES-1:0] ring_retire,
    output logic           [MAX_CORES-1:0] pool_ring_done,

    // fault log
    output logic            pool_regs_log_valid,
    output sst_log_record_t pool_regs_log
);

  localparam int unsigned WALKER_W = (N_WALKERS > 1) ? $clog2(N_WALKERS) : 1;

  sst_ctx_state_e [N_WALKERS-1:0]      ctx_state;
  logic           [N_WALKERS-1:0]      ctx_marked;
  logic           [N_WALKERS-1:0]      ctx_bank;
  logic           [N_WALKERS-1:0][1:0] ctx_draining;
  sst_walk_ctx_t  [N_WALKERS-1:0]      ctx_walk;
  sst_walk_land_t [N_WALKERS-1:0]      ctx_land;

  // ---------------------------------------------------------------------------
  // Port enable
  // ---------------------------------------------------------------------------
  // Low in reset and in the cycle it is released, so no walk is taken then.
  logic                                active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  // Ready is an offer to one slice, registered a cycle ahead while a context
  // is left free, so it never depends on the slice's request. A slice still
  // waiting at the end of a cycle holds its request, so an offer to it is
  // taken. With none waiting, the slice just served is offered again for its
  // next walk, or else the next one in turn.
  logic          [ N_WALKERS-1:0] ctx_free;
  logic          [ N_WALKERS-1:0] alloc_onehot;
  logic          [ N_WALKERS-1:0] free_left;
  logic          [  N_SLICES-1:0] slice_accept;
  logic          [  N_SLICES-1:0] slice_waiting;
  logic          [  N_SLICES-1:0] offer_request;
  logic          [  N_SLICES-1:0] offer_grant;
  logic                           offer_next;
  logic          [  N_SLICES-1:0] offer_q;
  logic          [SLICE_ID_W-1:0] offer_slice;
  logic          [SLICE_ID_W-1:0] offer_slice_q;
  logic                           alloc_fire;
  sst_walk_req_t                  alloc_req;
  // the offer request is never empty
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           offer_grant_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // A context whose two banks both drain takes no walk.
  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_free
    assign ctx_free[walker] = (ctx_state[walker] == CTX_FREE) && !(&ctx_draining[walker]);
  end

  assign alloc_onehot  = ctx_free & ~(ctx_free - 1'b1);
  assign slice_accept  = slice_pool_walk_valid & offer_q;
  assign alloc_fire    = |slice_accept;

  assign slice_waiting = slice_pool_walk_valid & ~slice_accept;
  assign offer_request = (|slice_waiting) ? slice_waiting : (alloc_fire ? slice_accept : '1);
  assign free_left     = ctx_free & ~(alloc_fire ? alloc_onehot : '0);
  assign offer_next    = active_q && (|free_left);

  sst_rr_arbiter #(
      .N(N_SLICES)
  ) u_slice_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (offer_request),
      .advance    (offer_next),
      .grant      (offer_grant),
      .grant_valid(offer_grant_valid)
  );

  always_comb begin
    offer_slice = '0;
    for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
      if (offer_grant[slice]) offer_slice |= SLICE_ID_W'(slice);
    end
  end

  // The request mux takes the offered slice from its own index flops, so the
  // ready flops drive little more than the ports.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q       <= '0;
      offer_slice_q <= '0;
    end else begin
      offer_q <= offer_next ? offer_grant : '0;
      if (offer_next) offer_slice_q <= offer_slice;
    end
  end

  assign pool_slice_walk_ready = offer_q;

  always_comb begin
    alloc_req = '0;
    for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
      if (offer_slice_q == SLICE_ID_W'(slice)) alloc_req |= slice_pool_walk[slice];
    end
  end

  // ---------------------------------------------------------------------------
  // Step scheduling
  // ---------------------------------------------------------------------------
  logic           [N_WALKERS-1:0] ctx_ready;
  logic           [N_WALKERS-1:0] sched_select;
  logic                           sched_valid;
  logic           [ WALKER_W-1:0] sched_walker;
  sst_walk_ctx_t                  sched_walk;
  sst_walk_land_t                 sched_land;

  // A marked context waiting to issue is stepped instead, and drops its walk.
  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_ready
    assign ctx_ready[walker] = (ctx_state[walker] == CTX_READY)
        || (ctx_state[walker] == CTX_ISSUE && ctx_marked[walker]);
  end

  sst_rr_arbiter #(
      .N(N_WALKERS)
  ) u_step_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ctx_ready),
      .advance    (1'b1),
      .grant      (sched_select),
      .grant_valid(sched_valid)
  );

  always_comb begin
    sched_walker = '0;
    sched_walk   = '0;
    sched_land   = '0;
    for (int unsigned walker = 0; walker < N_WALKERS; walker++) begin
      if (sched_select[walker]) begin
        sched_walker |= WALKER_W'(walker);
        sched_walk |= ctx_walk[walker];
        sched_land |= ctx_land[walker];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring node
  // ---------------------------------------------------------------------------
  // Every walk the message may cover is marked at the end of the arrival
  // cycle, the walk being accepted in that cycle included. The walk being
  // accepted is neither stepped nor issued in that cycle, so only the marks
  // of walks already held go to the step pipeline and the issue arbiter.
  logic [N_WALKERS-1:0] ctx_alloc;
  logic [N_WALKERS-1:0] ctx_mark_held;
  logic [N_WALKERS-1:0] ctx_mark_now;
  logic [N_WALKERS-1:0] step_marked;
  logic                 alloc_mark;

  sst_cover_key_t [N_WALKERS-1:0] ctx_request_key;

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_request_key
    assign ctx_request_key[walker] = sst_request_key(
        ctx_walk[walker].req.ctx, ctx_walk[walker].req.vpn
    );
  end

  assign alloc_mark = ring_pool_msg_valid && sst_walk_marked_by(
      ring_pool_msg.fence, alloc_req.ctx, alloc_req.vpn
  );

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_mark
    logic mark_cover;

    assign ctx_alloc[walker] = alloc_fire && alloc_onehot[walker];
    assign mark_cover = sst_fence_covers(ring_pool_msg.fence, ctx_request_key[walker]);
    assign ctx_mark_held[walker] = ring_pool_msg_valid && (ctx_state[walker] != CTX_FREE) && mark_cover;
    assign ctx_mark_now[walker] = ctx_mark_held[walker] || (ctx_alloc[walker] && alloc_mark);
  end

  assign step_marked = ctx_marked | ctx_mark_held;

  // Done is decided in the cycle after the arrival, when the memory port has
  // seen the marks. A write that was on the bus in the arrival cycle cannot
  // be withdrawn, so done waits for its response. A write still in the port
  // is withdrawn in that cycle instead.
  logic                                msg_valid_q;
  logic [CORE_ID_W-1:0]                msg_issuer_q;
  logic [N_WALKERS-1:0]                msg_cover_q;
  logic [MAX_CORES-1:0]                done_wait_q;
  logic [MAX_CORES-1:0]                done_blocked;
  logic [MAX_CORES-1:0]                done_next;
  logic [MAX_CORES-1:0]                ring_done_q;
  logic [MAX_CORES-1:0]                msg_arrival;
  logic [N_WALKERS-1:0][MAX_CORES-1:0] hold_q;
  logic [N_WALKERS-1:0][MAX_CORES-1:0] hold_now;

  assign msg_arrival = ring_pool_msg_valid ? (MAX_CORES'(1'b1) << ring_pool_msg.issuer) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) msg_valid_q <= 1'b0;
    else msg_valid_q <= ring_pool_msg_valid;
  end

  always_ff @(posedge clk) begin
    if (ring_pool_msg_valid) begin
      msg_issuer_q <= ring_pool_msg.issuer;
      msg_cover_q  <= ctx_mark_held;
    end
  end

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_hold
    logic new_hold;

    assign new_hold = msg_valid_q && msg_cover_q[walker];

    for (genvar issuer = 0; issuer < MAX_CORES; issuer++) begin : g_issuer
      assign hold_now[walker][issuer] = axi_pool_wr_held[walker]
          && (hold_q[walker][issuer] || (new_hold && (msg_issuer_q == CORE_ID_W'(unsigned'(issuer)))));
    end
  end

  always_comb begin
    done_blocked = '0;
    for (int unsigned walker = 0; walker < N_WALKERS; walker++) begin
      done_blocked |= hold_now[walker];
    end
  end

  assign done_next = done_wait_q & ~done_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wait_q <= '0;
      hold_q      <= '0;
    end else begin
      done_wait_q <= (done_wait_q & ~done_next) | msg_arrival;
      hold_q      <= hold_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_done_q <= '0;
    else ring_done_q <= done_next;
  end

  assign pool_ring_done = ring_done_q;

  // ---------------------------------------------------------------------------
  // Walk caches
  // ---------------------------------------------------------------------------
  logic                         vs_probe;
  logic                         g_probe;
  logic                         ptp_probe;
  logic             [VPN_W-1:0] probe_gpa_page;
  logic                         probe_g_pbmte;
  sst_walk_probe_t              vs_result;
  sst_walk_probe_t              g_result;
  sst_walk_probe_t              ptp_result;
  logic                         insert_valid;
  sst_walk_insert_t             insert;
  logic                         insert_fire;

  assign vs_probe       = sched_valid && sched_walk.step == STEP_START;
  assign g_probe        = sched_valid && sched_walk.step == STEP_G_START;
  assign ptp_probe      = g_probe && sched_walk.g_goal == GOAL_S1_TABLE;
  assign probe_gpa_page = VPN_W'(sched_walk.gpa[PA_W-1:OFFSET_W]);
  assign probe_g_pbmte  = sst_g_pbmte(sched_walk.req.attr, sched_walk.req.ctx);

  sst_walk_cache #(
      .KIND             ("VS"),
      .ENTRIES          (VS_CACHE_ENTRIES),
      .REGISTERED_LOOKUP(1'b1)
  ) u_vs_cache (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg_enable                  (cfg.vs_cache_enable),
      .pool_cache_lookup_valid     (vs_probe),
      .pool_cache_lookup_ctx       (sched_walk.req.ctx),
      .pool_cache_lookup_page      (sched_walk.req.vpn),
      .pool_cache_lookup_pbmte     (probe_g_pbmte),
      .cache_pool_hit              (vs_result.hit),
      .cache_pool_level            (vs_result.level),
      .cache_pool_ppn              (vs_result.ppn),
      .cache_pool_global           (vs_result.is_global),
      .cache_pool_perm             (vs_result.perm),
      .cache_pool_table_pbmt       (vs_result.table_pbmt),
      .cache_pool_pbmt             (vs_result.pbmt),
      .pool_cache_insert_valid     (insert_fire && insert.cache == CACHE_VS),
      .pool_cache_insert_ctx       (insert.ctx),
      .pool_cache_insert_page      (insert.page),
      .pool_cache_insert_level     (insert.level),
      .pool_cache_insert_global    (insert.is_global),
      .pool_cache_insert_ppn       (insert.ppn),
      .pool_cache_insert_perm      (insert.perm),
      .pool_cache_insert_table_pbmt(insert.table_pbmt),
      .pool_cache_insert_pbmt      (insert.pbmt),
      .ring_cache_inval_valid      (ring_pool_msg_valid),
      .ring_cache_inval            (ring_pool_msg.fence)
  );

  sst_walk_cache #(
      .KIND             ("G"),
      .ENTRIES          (G_CACHE_ENTRIES),
      .REGISTERED_LOOKUP(1'b1)
  ) u_g_cache (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg_enable                  (cfg.g_cache_enable),
      .pool_cache_lookup_valid     (g_probe),
      .pool_cache_lookup_ctx       (sched_walk.req.ctx),
      .pool_cache_lookup_page      (probe_gpa_page),
      .pool_cache_lookup_pbmte     (probe_g_pbmte),
      .cache_pool_hit              (g_result.hit),
      .cache_pool_level            (g_result.level),
      .cache_pool_ppn              (g_result.ppn),
      .cache_pool_global           (g_result.is_global),
      .cache_pool_perm             (g_result.perm),
      .cache_pool_table_pbmt       (g_result.table_pbmt),
      .cache_pool_pbmt             (g_result.pbmt),
      .pool_cache_insert_valid     (insert_fire && insert.cache == CACHE_G),
      .pool_cache_insert_ctx       (insert.ctx),
      .pool_cache_insert_page      (insert.page),
      .pool_cache_insert_level     (insert.level),
      .pool_cache_insert_global    (insert.is_global),
      .pool_cache_insert_ppn       (insert.ppn),
      .pool_cache_insert_perm      (insert.perm),
      .pool_cache_insert_table_pbmt(insert.table_pbmt),
      .pool_cache_insert_pbmt      (insert.pbmt),
      .ring_cache_inval_valid      (ring_pool_msg_valid),
      .ring_cache_inval            (ring_pool_msg.fence)
  );

  sst_walk_cache #(
      .KIND             ("PTP"),
      .ENTRIES          (PTP_CACHE_ENTRIES),
      .REGISTERED_LOOKUP(1'b1)
  ) u_ptp_cache (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg_enable                  (cfg.ptp_cache_enable),
      .pool_cache_lookup_valid     (ptp_probe),
      .pool_cache_lookup_ctx       (sched_walk.req.ctx),
      .pool_cache_lookup_page      (probe_gpa_page),
      .pool_cache_lookup_pbmte     (probe_g_pbmte),
      .cache_pool_hit              (ptp_result.hit),
      .cache_pool_level            (ptp_result.level),
      .cache_pool_ppn              (ptp_result.ppn),
      .cache_pool_global           (ptp_result.is_global),
      .cache_pool_perm             (ptp_result.perm),
      .cache_pool_table_pbmt       (ptp_result.table_pbmt),
      .cache_pool_pbmt             (ptp_result.pbmt),
      .pool_cache_insert_valid     (insert_fire && insert.cache == CACHE_PTP),
      .pool_cache_insert_ctx       (insert.ctx),
      .pool_cache_insert_page      (insert.page),
      .pool_cache_insert_level     (insert.level),
      .pool_cache_insert_global    (insert.is_global),
      .pool_cache_insert_ppn       (insert.ppn),
      .pool_cache_insert_perm      (insert.perm),
      .pool_cache_insert_table_pbmt(insert.table_pbmt),
      .pool_cache_insert_pbmt      (insert.pbmt),
      .ring_cache_inval_valid      (ring_pool_msg_valid),
      .ring_cache_inval            (ring_pool_msg.fence)
  );

  // ---------------------------------------------------------------------------
  // Step pipeline
  // ---------------------------------------------------------------------------
  logic                           wb_valid;
  logic            [WALKER_W-1:0] wb_walker;
  sst_walk_ctx_t                  wb_walk;
  sst_ctx_state_e                 wb_state;
  logic                           rsp_valid;
  sst_walk_rsp_t                  rsp;
  logic                           log_valid;
  sst_log_record_t                log_record;

  sst_walk_step #(
      .N_WALKERS(N_WALKERS)
  ) u_step (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_hw_ad_enable       (cfg.hw_ad_enable),
      .cfg_ad_retry_limit     (cfg.ad_retry_limit),
      .cfg_g_probe            (cfg.g_cache_enable),
      .cfg_ptp_probe          (cfg.ptp_cache_enable),
      .sched_step_valid       (sched_valid),
      .sched_step_walker      (sched_walker),
      .sched_step_ctx         (sched_walk),
      .sched_step_land        (sched_land),
      .cache_step_vs          (vs_result),
      .cache_step_g           (g_result),
      .cache_step_ptp         (ptp_result),
      .pool_step_marked       (step_marked),
      .step_ctx_wb_valid      (wb_valid),
      .step_ctx_wb_walker     (wb_walker),
      .step_ctx_wb            (wb_walk),
      .step_ctx_wb_state      (wb_state),
      .step_cache_insert_valid(insert_valid),
      .step_cache_insert      (insert),
      .step_rsp_valid         (rsp_valid),
      .step_rsp               (rsp),
      .step_log_valid         (log_valid),
      .step_log               (log_record)
  );

  // ---------------------------------------------------------------------------
  // Insert check
  // ---------------------------------------------------------------------------
  // Each context's table read is a request of the node. Its insert is
  // dropped when a covering message was active at any time since the read.
  logic       [N_WALKERS-1:0] ctx_grant;
  logic       [N_WALKERS-1:0] ctx_read_sent;
  logic       [MAX_CORES-1:0] insert_cover;
  logic                       insert_cover_arriving;
  logic                       insert_drop;
  sst_fence_t [MAX_CORES-1:0] desc_fence;
  // re-send waits and the active set are for holders that re-send
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [N_WALKERS-1:0] ctx_insert_wait;
  logic       [MAX_CORES-1:0] desc_active;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_read_sent
    assign ctx_read_sent[walker] = ctx_grant[walker] && ctx_walk[walker].mem_op == MEM_READ;
  end

  for (genvar issuer = 0; issuer < MAX_CORES; issuer++) begin : g_insert_cover
    assign insert_cover[issuer] = sst_insert_covered(
        desc_fence[issuer], insert.cache, insert.ctx, insert.is_global
    );
  end

  assign insert_cover_arriving = sst_insert_covered(
      ring_pool_msg.fence, insert.cache, insert.ctx, insert.is_global
  );

  logic           [MAX_CORES-1:0] desc_arrive;
  logic           [MAX_CORES-1:0] desc_overwrite;
  sst_fence_t                     desc_evict_fence;

  sst_fence_table u_fence_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .arrive_valid    (ring_pool_msg_valid),
      .arrive_msg      (ring_pool_msg),
      .retire          (ring_retire),
      .desc_active     (desc_active),
      .desc_fence      (desc_fence),
      .desc_arrive     (desc_arrive),
      .desc_overwrite  (desc_overwrite),
      .desc_evict_fence(desc_evict_fence)
  );

  sst_walk_watch #(
      .N_HOLDERS(N_WALKERS)
  ) u_walk_watch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .desc_active         (desc_active),
      .desc_arrive         (desc_arrive),
      .desc_overwrite      (desc_overwrite),
      .desc_evict_fence    (desc_evict_fence),
      .retire              (ring_retire),
      .holder_send         (ctx_read_sent),
      .holder_key          (ctx_request_key),
      .check_valid         (insert_valid),
      .check_holder        (wb_walker),
      .check_cover         (insert_cover),
      .check_cover_arriving(insert_cover_arriving),
      .check_drop          (insert_drop),
      .holder_wait         (ctx_insert_wait)
  );

  assign insert_fire = insert_valid && !insert_drop;

  // ---------------------------------------------------------------------------
  // Memory issue
  // ---------------------------------------------------------------------------
  logic         [N_WALKERS-1:0] ctx_issue;
  logic         [N_WALKERS-1:0] issue_request;
  logic         [N_WALKERS-1:0] issue_grant;
  logic                         issue_valid;
  logic                         issue_load;
  sst_mem_req_t                 issue_req;
  logic                         req_valid_q;
  sst_mem_req_t                 req_q;

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_issue
    assign ctx_issue[walker] = (ctx_state[walker] == CTX_ISSUE);
  end

  // A context marked now or earlier issues nothing more.
  assign issue_request = ctx_issue & ~step_marked;

  assign issue_load = issue_valid && (!req_valid_q || axi_pool_req_ready);

  sst_rr_arbiter #(
      .N(N_WALKERS)
  ) u_issue_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (issue_request),
      .advance    (issue_load),
      .grant      (issue_grant),
      .grant_valid(issue_valid)
  );

  sst_mem_req_t [N_WALKERS-1:0] ctx_req;

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_ctx_req
    assign ctx_req[walker].walker   = WALKER_ID_W'(unsigned'(walker));
    assign ctx_req[walker].bank     = ctx_bank[walker];
    assign ctx_req[walker].op       = ctx_walk[walker].mem_op;
    assign ctx_req[walker].mem_type = ctx_walk[walker].mem_type;
    assign ctx_req[walker].addr     = ctx_walk[walker].mem_addr;
    assign ctx_req[walker].wdata    = ctx_walk[walker].mem_wdata;
  end

  always_comb begin
    issue_req = '0;
    for (int unsigned walker = 0; walker < N_WALKERS; walker++) begin
      if (issue_grant[walker]) issue_req |= ctx_req[walker];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (issue_load) begin
      req_valid_q <= 1'b1;
    end else if (axi_pool_req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) req_q <= issue_req;
  end

  assign pool_axi_req_valid = req_valid_q;
  assign pool_axi_req       = req_q;

  // The port withdraws a queued write of a marked walk. Only the walk that
  // issued a write can be waiting on it, so the mark alone is enough. The
  // marks of the arrival cycle go to the port as well, where they keep a
  // write off the bus until its cancel is seen.
  assign pool_axi_mark      = ctx_mark_held;
  assign pool_axi_cancel    = ctx_marked;

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  logic [N_WALKERS-1:0] ctx_wb;
  logic [N_WALKERS-1:0] ctx_rd;
  logic [N_WALKERS-1:0] ctx_wr;

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_ctx
    localparam logic [WALKER_ID_W-1:0] ID = WALKER_ID_W'(unsigned'(walker));

    assign ctx_wb[walker]    = wb_valid && (wb_walker == ID[WALKER_W-1:0]);
    assign ctx_grant[walker] = issue_load && issue_grant[walker];
    assign ctx_rd[walker]    = axi_pool_rd_valid && (axi_pool_rd.walker == ID);
    assign ctx_wr[walker]    = axi_pool_wr_valid && (axi_pool_wr.walker == ID);

    sst_walk_context u_ctx (
        .clk                 (clk),
        .rst_n               (rst_n),
        .pool_ctx_alloc      (ctx_alloc[walker]),
        .pool_ctx_alloc_req  (alloc_req),
        .pool_ctx_mark       (ctx_mark_now[walker]),
        .sched_ctx_select    (sched_select[walker]),
        .step_ctx_wb_valid   (ctx_wb[walker]),
        .step_ctx_wb         (wb_walk),
        .step_ctx_wb_state   (wb_state),
        .issue_ctx_grant     (ctx_grant[walker]),
        .axi_ctx_rd_valid    (ctx_rd[walker]),
        .axi_ctx_rd_bank     (axi_pool_rd.bank),
        .axi_ctx_rd_data     (axi_pool_rd.rdata),
        .axi_ctx_rd_error    (axi_pool_rd.error),
        .axi_ctx_wr_valid    (ctx_wr[walker]),
        .axi_ctx_wr_status   (axi_pool_wr.status),
        .axi_ctx_wr_withdrawn(axi_pool_wr_withdrawn[walker]),
        .ctx_state           (ctx_state[walker]),
        .ctx_marked          (ctx_marked[walker]),
        .ctx_bank            (ctx_bank[walker]),
        .ctx_draining        (ctx_draining[walker]),
        .ctx_walk            (ctx_walk[walker]),
        .ctx_land            (ctx_land[walker])
    );
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  // The valid is decoded per slice ahead of its flop, because the slices have
  // no time left to decode it themselves.
  logic          [N_SLICES-1:0] rsp_slice;
  logic          [N_SLICES-1:0] rsp_valid_q;
  sst_walk_rsp_t                rsp_q;

  always_comb begin
    for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
      rsp_slice[slice] = rsp_valid && (rsp.slice == SLICE_ID_W'(slice));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_q <= '0;
    else rsp_valid_q <= rsp_slice;
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) rsp_q <= rsp;
  end

  assign pool_slice_rsp_valid = rsp_valid_q;
  assign pool_slice_rsp       = rsp_q;

  // ---------------------------------------------------------------------------
  // Fault log
  // ---------------------------------------------------------------------------
  logic            log_valid_q;
  sst_log_record_t log_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_valid_q <= 1'b0;
    else log_valid_q <= log_valid;
  end

  always_ff @(posedge clk) begin
    if (log_valid) log_q <= log_record;
  end

  assign pool_regs_log_valid = log_valid_q;
  assign pool_regs_log       = log_q;

endmodule
