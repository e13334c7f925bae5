// =============================================================================
// sst_l2_slice_cover.sv : L2 slice cover points
// =============================================================================

module sst_l2_slice_cover
  import sst_pkg::*;
  import sst_l2_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ring_slice_msg_valid,
    // only the fence type is covered
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_inval_msg_t       ring_slice_msg,
    input sst_cpl_lane_t        slice_xbar_cpl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 slice_xbar_cpl_valid,
    input logic   [N_BANKS-1:0] bank_fill,
    input logic                 fill_cancel
);

  sst_fence_kind_e kind;

  assign kind = ring_slice_msg.fence.kind;

  // ---------------------------------------------------------------------------
  // Fence types at the slice node
  // ---------------------------------------------------------------------------
  c_fence_vs_va_asid : cover property (@(posedge clk) disable iff (!rst_n)
    ring_slice_msg_valid && kind == FENCE_VS_VA_ASID);
  c_fence_vs_asid : cover property (@(posedge clk) disable iff (!rst_n)
    ring_slice_msg_valid && kind == FENCE_VS_ASID);
  c_fence_vs_va : cover property (@(posedge clk) disable iff (!rst_n)
    ring_slice_msg_valid && kind == FENCE_VS_VA);
  c_fence_vs_all : cover property (@(posedge clk) disable iff (!rst_n)
    ring_slice_msg_valid && kind == FENCE_VS_ALL);
  c_fence_g_gpa : cover property (@(posedge clk) disable iff (!rst_n)
    ring_slice_msg_valid && kind == FENCE_G_GPA);
  c_fence_g_vmid : cover property (@(posedge clk) disable iff (!rst_n)
    ring_slice_msg_valid && kind == FENCE_G_VMID);
  c_fence_g_all : cover property (@(posedge clk) disable iff (!rst_n)
    ring_slice_msg_valid && kind == FENCE_G_ALL);

  // ---------------------------------------------------------------------------
  // Fills of each bank
  // ---------------------------------------------------------------------------
  // Banks are indexed by first-stage leaf size, bank 0 being the 4 KiB array.
  c_fill_4k : cover property (@(posedge clk) disable iff (!rst_n)
    bank_fill[LEVEL_4K] && !fill_cancel);
  c_fill_2m : cover property (@(posedge clk) disable iff (!rst_n)
    bank_fill[LEVEL_2M] && !fill_cancel);
  c_fill_1g : cover property (@(posedge clk) disable iff (!rst_n)
    bank_fill[LEVEL_1G] && !fill_cancel);
  c_fill_512g : cover property (@(posedge clk) disable iff (!rst_n)
    bank_fill[LEVEL_512G] && !fill_cancel);

  // ---------------------------------------------------------------------------
  // MSHR merge across L1s
  // ---------------------------------------------------------------------------
  logic [MAX_L1-1:0] completion_l1;

  always_comb begin
    for (int l1 = 0; l1 < MAX_L1; l1++) begin
      completion_l1[l1] = |slice_xbar_cpl.dest[l1*L1_MISS+:L1_MISS];
    end
  end

  c_mshr_merge_l1s : cover property (@(posedge clk) disable iff (!rst_n)
    slice_xbar_cpl_valid && $countones(completion_l1) > 1);

endmodule

bind sst_l2_slice_core sst_l2_slice_cover u_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ring_slice_msg_valid(ring_slice_msg_valid),
    .ring_slice_msg      (ring_slice_msg),
    .slice_xbar_cpl      (slice_xbar_cpl),
    .slice_xbar_cpl_valid(slice_xbar_cpl_valid),
    .bank_fill           (slice_bank_fill_valid),
    .fill_cancel         (slice_bank_fill_cancel)
);
