// =============================================================================
// sst_walk_step_cover.sv : walk step cover points
// =============================================================================

module sst_walk_step_cover
  import sst_pkg::*;
  import sst_walk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 valid_q,
    // only the step, levels and read error are covered
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_walk_ctx_t        cur_q,
    input sst_walk_land_t       land_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 marked,
    input logic     [PTE_W-1:0] pte,
    input logic     [PPN_W-1:0] pte_ppn,
    input sst_fault_e           fault,
    input logic                 fault_implicit
);

  logic leaf_read;

  assign leaf_read = valid_q && !marked && !land_q.rd_error && !sst_pte_bad(pte) && sst_pte_leaf(pte);

  // ---------------------------------------------------------------------------
  // Guest-page fault on an implicit read
  // ---------------------------------------------------------------------------
  // The implicit read of a VS-stage PTE faults in the G stage, from memory or
  // from the guest page-table page cache.
  c_implicit_read_guest_fault : cover property (@(posedge clk) disable iff (!rst_n)
    valid_q && !marked && fault == FAULT_GUEST_PAGE && fault_implicit &&
    (cur_q.step == STEP_G_PTE || cur_q.step == STEP_G_START));

  // ---------------------------------------------------------------------------
  // Misaligned superpages
  // ---------------------------------------------------------------------------
  c_misaligned_vs_superpage : cover property (@(posedge clk) disable iff (!rst_n)
    leaf_read && cur_q.step == STEP_S1_PTE && sst_ppn_misaligned(pte_ppn, cur_q.s1_level));
  c_misaligned_g_superpage : cover property (@(posedge clk) disable iff (!rst_n)
    leaf_read && cur_q.step == STEP_G_PTE && sst_ppn_misaligned(pte_ppn, cur_q.g_level));

endmodule

bind sst_walk_step sst_walk_step_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid_q       (valid_q),
    .cur_q         (cur_q),
    .land_q        (land_q),
    .marked        (marked),
    .pte           (pte),
    .pte_ppn       (pte_ppn),
    .fault         (fault),
    .fault_implicit(fault_implicit)
);
