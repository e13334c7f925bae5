// =============================================================================
// sst_l1_tlb_cover.sv : L1 TLB cover points
// =============================================================================

module sst_l1_tlb_cover
  import sst_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            ring_l1_msg_valid,
    // only the fence type and the completion tags are covered
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_inval_msg_t  ring_l1_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            l1_core_cpl_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_completion_t l1_core_cpl
    /* verilator lint_on UNUSEDSIGNAL */
);

  sst_fence_kind_e kind;

  assign kind = ring_l1_msg.fence.kind;

  // ---------------------------------------------------------------------------
  // Fence types at the L1 node
  // ---------------------------------------------------------------------------
  c_fence_vs_va_asid : cover property (@(posedge clk) disable iff (!rst_n)
    ring_l1_msg_valid && kind == FENCE_VS_VA_ASID);
  c_fence_vs_asid : cover property (@(posedge clk) disable iff (!rst_n)
    ring_l1_msg_valid && kind == FENCE_VS_ASID);
  c_fence_vs_va : cover property (@(posedge clk) disable iff (!rst_n)
    ring_l1_msg_valid && kind == FENCE_VS_VA);
  c_fence_vs_all : cover property (@(posedge clk) disable iff (!rst_n)
    ring_l1_msg_valid && kind == FENCE_VS_ALL);
  c_fence_g_gpa : cover property (@(posedge clk) disable iff (!rst_n)
    ring_l1_msg_valid && kind == FENCE_G_GPA);
  c_fence_g_vmid : cover property (@(posedge clk) disable iff (!rst_n)
    ring_l1_msg_valid && kind == FENCE_G_VMID);
  c_fence_g_all : cover property (@(posedge clk) disable iff (!rst_n)
    ring_l1_msg_valid && kind == FENCE_G_ALL);

  // ---------------------------------------------------------------------------
  // Miss merging
  // ---------------------------------------------------------------------------
  // A completion that carries several tags served requests merged into one
  // miss entry.
  c_merged_completion : cover property (@(posedge clk) disable iff (!rst_n)
    l1_core_cpl_valid && $countones(l1_core_cpl.tags) > 1);

endmodule

bind sst_l1_tlb sst_l1_tlb_cover u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .ring_l1_msg_valid(ring_l1_msg_valid),
    .ring_l1_msg      (ring_l1_msg),
    .l1_core_cpl_valid(l1_core_cpl_valid),
    .l1_core_cpl      (l1_core_cpl)
);
