// =============================================================================
// sst_walker_pool.sv : page-table walker pool
// =============================================================================

module sst_walker_pool
  import sst_pkg::*;
  import sst_walk_pkg::*;
#(
    parameter int unsigned N_SLICES  = 4,
    parameter int unsigned N_WALKERS = 8
) (
    input logic     clk,
    input logic     rst_n,
    // Only the A/D fields of cfg are used until the walk caches are in.
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // walk requests and results
    input  logic          [N_SLICES-1:0] slice_pool_walk_valid,
    input  sst_walk_req_t [N_SLICES-1:0] slice_pool_walk,
    output logic          [N_SLICES-1:0] pool_slice_walk_ready,
    output logic                         pool_slice_rsp_valid,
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
    input  sst_mem_wr_rsp_t axi_pool_wr
);

  localparam int unsigned WALKER_W = (N_WALKERS > 1) ? $clog2(N_WALKERS) : 1;

  sst_ctx_state_e [N_WALKERS-1:0] ctx_state;
  sst_walk_ctx_t [N_WALKERS-1:0] ctx_walk;
  sst_walk_land_t [N_WALKERS-1:0] ctx_land;

  // ---------------------------------------------------------------------------
  // Port enable
  // ---------------------------------------------------------------------------
  // Low in reset and in the cycle it is released, so no walk is taken then.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  logic          [N_WALKERS-1:0] ctx_free;
  logic          [N_WALKERS-1:0] alloc_onehot;
  logic                          alloc_possible;
  logic          [ N_SLICES-1:0] slice_grant;
  logic                          slice_grant_valid;
  logic                          alloc_fire;
  sst_walk_req_t                 alloc_req;

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_free
    assign ctx_free[walker] = (ctx_state[walker] == CTX_FREE);
  end

  assign alloc_possible = active_q && (|ctx_free);
  assign alloc_onehot   = ctx_free & ~(ctx_free - 1'b1);

  sst_rr_arbiter #(
      .N(N_SLICES)
  ) u_slice_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (slice_pool_walk_valid),
      .advance    (alloc_possible),
      .grant      (slice_grant),
      .grant_valid(slice_grant_valid)
  );

  assign pool_slice_walk_ready = alloc_possible ? slice_grant : '0;
  assign alloc_fire            = alloc_possible && slice_grant_valid;

  always_comb begin
    alloc_req = '0;
    for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
      if (slice_grant[slice]) alloc_req |= slice_pool_walk[slice];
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

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_ready
    assign ctx_ready[walker] = (ctx_state[walker] == CTX_READY);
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
  // Step pipeline
  // ---------------------------------------------------------------------------
  logic                          wb_valid;
  logic           [WALKER_W-1:0] wb_walker;
  sst_walk_ctx_t                 wb_walk;
  sst_ctx_state_e                wb_state;
  logic                          rsp_valid;
  sst_walk_rsp_t                 rsp;

  sst_walk_step #(
      .N_WALKERS(N_WALKERS)
  ) u_step (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_hw_ad_enable  (cfg.hw_ad_enable),
      .cfg_ad_retry_limit(cfg.ad_retry_limit),
      .sched_step_valid  (sched_valid),
      .sched_step_walker (sched_walker),
      .sched_step_ctx    (sched_walk),
      .sched_step_land   (sched_land),
      .step_ctx_wb_valid (wb_valid),
      .step_ctx_wb_walker(wb_walker),
      .step_ctx_wb       (wb_walk),
      .step_ctx_wb_state (wb_state),
      .step_rsp_valid    (rsp_valid),
      .step_rsp          (rsp)
  );

  // ---------------------------------------------------------------------------
  // Memory issue
  // ---------------------------------------------------------------------------
  logic         [N_WALKERS-1:0] ctx_issue;
  logic         [N_WALKERS-1:0] issue_grant;
  logic                         issue_valid;
  logic                         issue_load;
  sst_mem_req_t                 issue_req;
  logic                         req_valid_q;
  sst_mem_req_t                 req_q;

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_issue
    assign ctx_issue[walker] = (ctx_state[walker] == CTX_ISSUE);
  end

  assign issue_load = issue_valid && (!req_valid_q || axi_pool_req_ready);

  sst_rr_arbiter #(
      .N(N_WALKERS)
  ) u_issue_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ctx_issue),
      .advance    (issue_load),
      .grant      (issue_grant),
      .grant_valid(issue_valid)
  );

  sst_mem_req_t [N_WALKERS-1:0] ctx_req;

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_ctx_req
    assign ctx_req[walker].walker = WALKER_ID_W'(unsigned'(walker));
    assign ctx_req[walker].op     = ctx_walk[walker].mem_op;
    assign ctx_req[walker].addr   = ctx_walk[walker].mem_addr;
    assign ctx_req[walker].wdata  = ctx_walk[walker].mem_wdata;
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

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  logic [N_WALKERS-1:0] ctx_alloc;
  logic [N_WALKERS-1:0] ctx_wb;
  logic [N_WALKERS-1:0] ctx_grant;
  logic [N_WALKERS-1:0] ctx_rd;
  logic [N_WALKERS-1:0] ctx_wr;

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_ctx
    localparam logic [WALKER_ID_W-1:0] ID = WALKER_ID_W'(unsigned'(walker));

    assign ctx_alloc[walker] = alloc_fire && alloc_onehot[walker];
    assign ctx_wb[walker]    = wb_valid && (wb_walker == ID[WALKER_W-1:0]);
    assign ctx_grant[walker] = issue_load && issue_grant[walker];
    assign ctx_rd[walker]    = axi_pool_rd_valid && (axi_pool_rd.walker == ID);
    assign ctx_wr[walker]    = axi_pool_wr_valid && (axi_pool_wr.walker == ID);

    sst_walk_context u_ctx (
        .clk               (clk),
        .rst_n             (rst_n),
        .pool_ctx_alloc    (ctx_alloc[walker]),
        .pool_ctx_alloc_req(alloc_req),
        .sched_ctx_select  (sched_select[walker]),
        .step_ctx_wb_valid (ctx_wb[walker]),
        .step_ctx_wb       (wb_walk),
        .step_ctx_wb_state (wb_state),
        .issue_ctx_grant   (ctx_grant[walker]),
        .axi_ctx_rd_valid  (ctx_rd[walker]),
        .axi_ctx_rd_data   (axi_pool_rd.rdata),
        .axi_ctx_rd_error  (axi_pool_rd.error),
        .axi_ctx_wr_valid  (ctx_wr[walker]),
        .axi_ctx_wr_status (axi_pool_wr.status),
        .ctx_state         (ctx_state[walker]),
        .ctx_walk          (ctx_walk[walker]),
        .ctx_land          (ctx_land[walker])
    );
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  logic          rsp_valid_q;
  sst_walk_rsp_t rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= rsp_valid;
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) rsp_q <= rsp;
  end

  assign pool_slice_rsp_valid = rsp_valid_q;
  assign pool_slice_rsp       = rsp_q;

endmodule
