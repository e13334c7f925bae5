// =============================================================================
// sst_walker_pool_cover.sv : walker pool cover points
// =============================================================================

module sst_walker_pool_cover
  import sst_pkg::*;
  import sst_walk_pkg::*;
#(
    parameter int unsigned N_SLICES  = 4,
    parameter int unsigned N_WALKERS = 8
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ring_pool_msg_valid,
    // only the fence type, the read data, the rewalk flag and the memory
    // request's kind and type are covered
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_inval_msg_t                       ring_pool_msg,
    input sst_mem_rd_rsp_t                      axi_pool_rd,
    input sst_walk_rsp_t                        pool_slice_rsp,
    input sst_walk_ctx_t   [N_WALKERS-1:0]      ctx_walk,
    input sst_mem_req_t                         pool_axi_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input sst_ctx_state_e  [N_WALKERS-1:0]      ctx_state,
    input logic            [N_WALKERS-1:0]      ctx_rd,
    input logic            [N_WALKERS-1:0]      ctx_mark_held,
    input logic            [N_WALKERS-1:0]      ctx_alloc,
    input logic            [N_WALKERS-1:0][1:0] ctx_draining,
    input logic            [ N_SLICES-1:0]      pool_slice_rsp_valid,
    input logic                                 pool_axi_req_valid,
    input logic                                 axi_pool_req_ready
);

  sst_fence_kind_e kind;

  assign kind = ring_pool_msg.fence.kind;

  // ---------------------------------------------------------------------------
  // Fence types at the walker-pool node
  // ---------------------------------------------------------------------------
  c_fence_vs_va_asid : cover property (@(posedge clk) disable iff (!rst_n)
    ring_pool_msg_valid && kind == FENCE_VS_VA_ASID);
  c_fence_vs_asid : cover property (@(posedge clk) disable iff (!rst_n)
    ring_pool_msg_valid && kind == FENCE_VS_ASID);
  c_fence_vs_va : cover property (@(posedge clk) disable iff (!rst_n)
    ring_pool_msg_valid && kind == FENCE_VS_VA);
  c_fence_vs_all : cover property (@(posedge clk) disable iff (!rst_n)
    ring_pool_msg_valid && kind == FENCE_VS_ALL);
  c_fence_g_gpa : cover property (@(posedge clk) disable iff (!rst_n)
    ring_pool_msg_valid && kind == FENCE_G_GPA);
  c_fence_g_vmid : cover property (@(posedge clk) disable iff (!rst_n)
    ring_pool_msg_valid && kind == FENCE_G_VMID);
  c_fence_g_all : cover property (@(posedge clk) disable iff (!rst_n)
    ring_pool_msg_valid && kind == FENCE_G_ALL);

  // ---------------------------------------------------------------------------
  // Address message against a walk of its ASID
  // ---------------------------------------------------------------------------
  // It marks the walk only when its address lies in the range of the walk's
  // widest leaf.
  logic [N_WALKERS-1:0] same_asid;

  for (genvar walker = 0; walker < N_WALKERS; walker++) begin : g_same_asid
    assign same_asid[walker] = ring_pool_msg_valid && kind == FENCE_VS_VA_ASID
        && ctx_state[walker] != CTX_FREE && sst_fence_scope(ring_pool_msg.fence, ctx_walk[walker].req.ctx)
        && ctx_walk[walker].req.ctx.asid == ring_pool_msg.fence.asid;
  end

  c_address_in_key : cover property (@(posedge clk) disable iff (!rst_n)
    |(same_asid & ctx_mark_held));
  c_address_outside_key : cover property (@(posedge clk) disable iff (!rst_n)
    |(same_asid & ~ctx_mark_held));

  // ---------------------------------------------------------------------------
  // Mark in the cycle of the last PTE
  // ---------------------------------------------------------------------------
  // The leaf PTE is the last one when it ends the only stage, or the G stage
  // of the final guest-physical address. A read to a draining bank belongs to
  // an earlier walk.
  logic [N_WALKERS-1:0] last_pte;
  logic [N_WALKERS-1:0] read_drained;

  always_comb begin
    for (int walker = 0; walker < N_WALKERS; walker++) begin
      logic nested;
      nested = ctx_walk[walker].req.ctx.virt && ctx_walk[walker].req.ctx.g_mode != MODE_BARE;
      read_drained[walker] = ctx_rd[walker] && ctx_draining[walker][axi_pool_rd.bank];
      last_pte[walker] = !read_drained[walker] && sst_pte_leaf(axi_pool_rd.rdata) &&
          ((ctx_walk[walker].step == STEP_G_PTE && ctx_walk[walker].g_goal == GOAL_LEAF) ||
           (ctx_walk[walker].step == STEP_S1_PTE && !nested));
    end
  end

  c_mark_at_last_pte : cover property (@(posedge clk) disable iff (!rst_n)
    |(ctx_rd & ctx_mark_held & last_pte));

  // ---------------------------------------------------------------------------
  // Drained reads
  // ---------------------------------------------------------------------------
  // A walk marked while its read was outstanding returned dropped, and the
  // read now returns to its draining bank and is discarded. A context can also
  // take a new walk on its other bank while one bank drains.
  logic [N_WALKERS-1:0] alloc_beside_drain;

  always_comb begin
    for (int walker = 0; walker < N_WALKERS; walker++) begin
      alloc_beside_drain[walker] = ctx_alloc[walker] && (|ctx_draining[walker]);
    end
  end

  c_read_drained : cover property (@(posedge clk) disable iff (!rst_n)
    |read_drained);
  c_walk_beside_drain : cover property (@(posedge clk) disable iff (!rst_n)
    |alloc_beside_drain);

  // ---------------------------------------------------------------------------
  // A/D retry limit
  // ---------------------------------------------------------------------------
  c_ad_retry_limit : cover property (@(posedge clk) disable iff (!rst_n)
    (|pool_slice_rsp_valid) && pool_slice_rsp.rewalk);

  // ---------------------------------------------------------------------------
  // Memory types of walk accesses
  // ---------------------------------------------------------------------------
  // Only the VS-stage PTE reads and A/D writes of a nested walk carry NC or IO.
  logic mem_accept;

  assign mem_accept = pool_axi_req_valid && axi_pool_req_ready;

  c_read_nc : cover property (@(posedge clk) disable iff (!rst_n)
    mem_accept && pool_axi_req.op == MEM_READ && pool_axi_req.mem_type == PBMT_NC);
  c_read_io : cover property (@(posedge clk) disable iff (!rst_n)
    mem_accept && pool_axi_req.op == MEM_READ && pool_axi_req.mem_type == PBMT_IO);
  c_excl_read_nc : cover property (@(posedge clk) disable iff (!rst_n)
    mem_accept && pool_axi_req.op == MEM_READ_EXCL && pool_axi_req.mem_type == PBMT_NC);
  c_excl_read_io : cover property (@(posedge clk) disable iff (!rst_n)
    mem_accept && pool_axi_req.op == MEM_READ_EXCL && pool_axi_req.mem_type == PBMT_IO);
  c_excl_write_nc : cover property (@(posedge clk) disable iff (!rst_n)
    mem_accept && pool_axi_req.op == MEM_WRITE_EXCL && pool_axi_req.mem_type == PBMT_NC);
  c_excl_write_io : cover property (@(posedge clk) disable iff (!rst_n)
    mem_accept && pool_axi_req.op == MEM_WRITE_EXCL && pool_axi_req.mem_type == PBMT_IO);

endmodule

bind sst_walker_pool sst_walker_pool_cover #(
    .N_SLICES (N_SLICES),
    .N_WALKERS(N_WALKERS)
) u_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ring_pool_msg_valid (ring_pool_msg_valid),
    .ring_pool_msg       (ring_pool_msg),
    .axi_pool_rd         (axi_pool_rd),
    .pool_slice_rsp      (pool_slice_rsp),
    .ctx_walk            (ctx_walk),
    .ctx_state           (ctx_state),
    .ctx_rd              (ctx_rd),
    .ctx_mark_held       (ctx_mark_held),
    .ctx_alloc           (ctx_alloc),
    .ctx_draining        (ctx_draining),
    .pool_slice_rsp_valid(pool_slice_rsp_valid),
    .pool_axi_req_valid  (pool_axi_req_valid),
    .pool_axi_req        (pool_axi_req),
    .axi_pool_req_ready  (axi_pool_req_ready)
);
