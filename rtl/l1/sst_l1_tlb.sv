// =============================================================================
// sst_l1_tlb.sv : L1 TLB, lookup pipeline and response
// =============================================================================

module sst_l1_tlb
  import sst_pkg::*;
#(
    parameter int unsigned L1_ID     = 0,
    parameter int unsigned N_SLICES  = 4,
    parameter int unsigned N_ENTRIES = L1_ENTRIES
) (
    input logic     clk,
    input logic     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the A/D update enable matters here
    input sst_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // core lookup port
    input  logic            core_l1_req_valid,
    input  sst_lookup_req_t core_l1_req,
    output logic            l1_core_req_ready,
    output logic            l1_core_rsp_valid,
    output sst_lookup_rsp_t l1_core_rsp,
    output logic            l1_core_cpl_valid,
    output sst_completion_t l1_core_cpl,

    // slice request ports
    output logic        [N_SLICES-1:0] l1_xbar_req_valid,
    output sst_l2_req_t [N_SLICES-1:0] l1_xbar_req,
    input  logic        [N_SLICES-1:0] xbar_l1_req_ready,

    // landing registers
    input logic        [L1_MISS-1:0] xbar_l1_land_valid,
    input sst_l2_rsp_t [L1_MISS-1:0] xbar_l1_land,

    // shootdown ring
    input logic                           ring_l1_msg_valid,
    input sst_inval_msg_t                 ring_l1_msg,
    input logic           [MAX_CORES-1:0] ring_retire,

    // fence descriptors shared by the core's two L1s
    input logic       [MAX_CORES-1:0] table_l1_desc_active,
    input sst_fence_t [MAX_CORES-1:0] table_l1_desc_fence,
    input logic       [MAX_CORES-1:0] table_l1_desc_arrive,
    input logic       [MAX_CORES-1:0] table_l1_desc_overwrite,
    input sst_fence_t                 table_l1_desc_evict
);

  localparam int unsigned L1_INDEX_W = $clog2(N_ENTRIES);

  // ---------------------------------------------------------------------------
  // Request cycle
  // ---------------------------------------------------------------------------
  logic                        req_ready_q;
  logic                        lookup_accept;
  sst_ctx_t                    lookup_ctx;
  logic       [     VPN_W-1:0] lookup_vpn;
  logic       [ N_ENTRIES-1:0] lookup_hit;
  logic       [ N_ENTRIES-1:0] lookup_slow;
  logic       [ N_ENTRIES-1:0] lookup_pbmt_fault;
  sst_fault_e                  lookup_address_fault;
  logic       [SLICE_ID_W-1:0] lookup_slice;

  // ready stays low through reset and its release cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_ready_q <= 1'b0;
    else req_ready_q <= 1'b1;
  end

  assign l1_core_req_ready = req_ready_q;
  assign lookup_accept     = core_l1_req_valid && req_ready_q;
  assign lookup_ctx        = sst_ctx_normalize(core_l1_req.ctx);
  assign lookup_vpn        = core_l1_req.va[VPN_W+OFFSET_W-1:OFFSET_W];
  assign lookup_slice      = sst_slice_of(lookup_vpn, lookup_ctx.vmid, N_SLICES);

  // canonical VA, or a GPA inside the G-stage range when the first stage is Bare
  always_comb begin
    lookup_address_fault = FAULT_NONE;
    if (lookup_ctx.s1_mode == MODE_SV39) begin
      if (core_l1_req.va[63:39] != {25{core_l1_req.va[38]}}) lookup_address_fault = FAULT_PAGE;
    end else if (lookup_ctx.s1_mode == MODE_SV48) begin
      if (core_l1_req.va[63:48] != {16{core_l1_req.va[47]}}) lookup_address_fault = FAULT_PAGE;
    end else if (lookup_ctx.virt) begin
      if (lookup_ctx.g_mode == MODE_SV39 && core_l1_req.va[63:41] != '0) begin
        lookup_address_fault = FAULT_GUEST_PAGE;
      end
      if (lookup_ctx.g_mode == MODE_SV48 && core_l1_req.va[63:50] != '0) begin
        lookup_address_fault = FAULT_GUEST_PAGE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response cycle registers
  // ---------------------------------------------------------------------------
  logic                        stage1_valid_q;
  logic       [ N_ENTRIES-1:0] stage1_hit_q;
  logic                        stage1_hit_any_q;
  logic                        stage1_hit_lost_q;
  logic                        stage1_slow_hit_q;
  logic                        stage1_pbmt_fault_q;
  logic       [ N_ENTRIES-1:0] array_changing;
  sst_fault_e                  stage1_address_fault_q;
  logic       [     TAG_W-1:0] stage1_tag_q;
  logic       [      PA_W-1:0] stage1_va_q;
  sst_attr_t                   stage1_attr_q;
  sst_ctx_t                    stage1_ctx_q;
  logic       [SLICE_ID_W-1:0] stage1_slice_q;

  // The hit summaries are registered, including a hit on an entry that changes
  // in this cycle, because the fast miss request depends on them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q         <= 1'b0;
      stage1_hit_q           <= '0;
      stage1_hit_any_q       <= 1'b0;
      stage1_hit_lost_q      <= 1'b0;
      stage1_slow_hit_q      <= 1'b0;
      stage1_pbmt_fault_q    <= 1'b0;
      stage1_address_fault_q <= FAULT_NONE;
    end else begin
      stage1_valid_q <= lookup_accept;
      if (lookup_accept) begin
        stage1_hit_q           <= lookup_hit;
        stage1_hit_any_q       <= |lookup_hit;
        stage1_hit_lost_q      <= |(lookup_hit & array_changing);
        stage1_slow_hit_q      <= |(lookup_hit & lookup_slow);
        stage1_pbmt_fault_q    <= |(lookup_hit & lookup_pbmt_fault);
        stage1_address_fault_q <= lookup_address_fault;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_accept) begin
      stage1_tag_q   <= core_l1_req.tag;
      stage1_va_q    <= core_l1_req.va[PA_W-1:0];
      stage1_attr_q  <= core_l1_req.attr;
      stage1_ctx_q   <= lookup_ctx;
      stage1_slice_q <= lookup_slice;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry array
  // ---------------------------------------------------------------------------
  logic      [ N_ENTRIES-1:0] array_changed;
  logic      [ N_ENTRIES-1:0] stage1_hit;
  sst_leaf_t                  stage1_leaf;
  logic      [L1_INDEX_W-1:0] stage1_hit_index;
  logic                       fill_replace;
  logic      [L1_INDEX_W-1:0] fill_index;
  logic                       fill_valid;
  logic      [     VPN_W-1:0] fill_vpn;
  sst_ctx_t                   fill_ctx;
  sst_leaf_t                  fill_leaf;

  // A fill or a flash in the request cycle may have changed the entry that hit,
  // so that hit is dropped and the request takes the miss path.
  assign stage1_hit = stage1_hit_q & ~array_changed;

  sst_l1_array #(
      .N_ENTRIES(N_ENTRIES)
  ) u_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_vpn       (lookup_vpn),
      .lookup_ctx       (lookup_ctx),
      .lookup_attr      (core_l1_req.attr),
      .lookup_ad_enable (cfg.hw_ad_enable),
      .lookup_hit       (lookup_hit),
      .lookup_slow      (lookup_slow),
      .lookup_pbmt_fault(lookup_pbmt_fault),
      .read_select      (stage1_hit),
      .read_leaf        (stage1_leaf),
      .read_index       (stage1_hit_index),
      .array_changed    (array_changed),
      .array_changing   (array_changing),
      .fill_valid       (fill_valid),
      .fill_replace     (fill_replace),
      .fill_index       (fill_index),
      .fill_vpn         (fill_vpn),
      .fill_ctx         (fill_ctx),
      .fill_leaf        (fill_leaf),
      .inval_valid      (ring_l1_msg_valid),
      .inval            (ring_l1_msg.fence)
  );

  // ---------------------------------------------------------------------------
  // Hit classification
  // ---------------------------------------------------------------------------
  logic       stage1_any_hit;
  sst_fault_e stage1_verdict;
  logic       stage1_ad_ok;
  logic       stage1_lookup_ok;
  logic       stage1_plain_miss;
  logic       stage1_slow;
  logic       stage1_miss;
  logic       stage1_can_queue;
  sst_leaf_t  stage1_check_leaf;

  // The PBMT checks come from the per-entry vectors, so the selected entry is
  // checked here without its PBMT.
  always_comb begin
    stage1_check_leaf         = stage1_leaf;
    stage1_check_leaf.s1_pbmt = PBMT_PMA;
    stage1_check_leaf.g_pbmt  = PBMT_PMA;
  end

  assign stage1_any_hit    = stage1_hit_any_q && !stage1_hit_lost_q;
  assign stage1_verdict    = sst_check_access(stage1_attr_q, stage1_ctx_q, stage1_check_leaf);
  assign stage1_ad_ok      = sst_ad_ok(stage1_attr_q.access, stage1_ctx_q, stage1_leaf);
  assign stage1_lookup_ok  = stage1_valid_q && stage1_address_fault_q == FAULT_NONE;

  // A hit that needs the walk (G-stage denial, missing D, or a flagged table
  // page under a clear G-stage enable) leaves with the plain misses, from the
  // summary registered in the request cycle.
  assign stage1_plain_miss = stage1_lookup_ok && !stage1_any_hit;
  assign stage1_slow       = stage1_lookup_ok && stage1_any_hit && stage1_slow_hit_q;
  assign stage1_miss       = stage1_plain_miss || stage1_slow;

  // ---------------------------------------------------------------------------
  // Hit channel
  // ---------------------------------------------------------------------------
  always_comb begin
    l1_core_rsp        = '0;
    l1_core_rsp.tag    = stage1_tag_q;
    l1_core_rsp.status = LOOKUP_MISS;
    if (stage1_address_fault_q != FAULT_NONE) begin
      l1_core_rsp.status = LOOKUP_FAULT;
      l1_core_rsp.fault  = stage1_address_fault_q;
      if (stage1_address_fault_q == FAULT_GUEST_PAGE) begin
        l1_core_rsp.fault_gpa = stage1_va_q;
      end
    end else if (stage1_miss) begin
      l1_core_rsp.status = stage1_can_queue ? LOOKUP_MISS : LOOKUP_RETRY;
    end else if (stage1_pbmt_fault_q || stage1_verdict != FAULT_NONE || !stage1_ad_ok) begin
      l1_core_rsp.status = LOOKUP_FAULT;
      l1_core_rsp.fault  = FAULT_PAGE;
    end else begin
      l1_core_rsp.status = LOOKUP_HIT;
      l1_core_rsp.ppn = sst_page_in_leaf(
          stage1_leaf.ppn, PPN_W'(stage1_va_q[VPN_W+OFFSET_W-1:OFFSET_W]), stage1_leaf.level,
          stage1_leaf.napot);
      l1_core_rsp.level    = stage1_leaf.level;
      l1_core_rsp.napot    = stage1_leaf.napot;
      l1_core_rsp.mem_type = sst_mem_type(stage1_leaf);
    end
  end

  assign l1_core_rsp_valid = stage1_valid_q;

  // ---------------------------------------------------------------------------
  // Miss queue
  // ---------------------------------------------------------------------------
  sst_l1_miss_queue #(
      .L1_ID    (L1_ID),
      .N_SLICES (N_SLICES),
      .N_ENTRIES(N_ENTRIES)
  ) u_miss_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .lookup_valid      (lookup_accept),
      .lookup_tag        (core_l1_req.tag),
      .lookup_vpn        (lookup_vpn),
      .lookup_ctx        (lookup_ctx),
      .lookup_attr       (core_l1_req.attr),
      .stage1_miss       (stage1_miss),
      .stage1_slow       (stage1_slow),
      .stage1_hit_index  (stage1_hit_index),
      .stage1_tag        (stage1_tag_q),
      .stage1_vpn        (stage1_va_q[VPN_W+OFFSET_W-1:OFFSET_W]),
      .stage1_ctx        (stage1_ctx_q),
      .stage1_attr       (stage1_attr_q),
      .stage1_slice      (stage1_slice_q),
      .stage1_can_queue  (stage1_can_queue),
      .l1_xbar_req_valid (l1_xbar_req_valid),
      .l1_xbar_req       (l1_xbar_req),
      .xbar_l1_req_ready (xbar_l1_req_ready),
      .xbar_l1_land_valid(xbar_l1_land_valid),
      .xbar_l1_land      (xbar_l1_land),
      .l1_core_cpl_valid (l1_core_cpl_valid),
      .l1_core_cpl       (l1_core_cpl),
      .fill_valid        (fill_valid),
      .fill_replace      (fill_replace),
      .fill_index        (fill_index),
      .fill_vpn          (fill_vpn),
      .fill_ctx          (fill_ctx),
      .fill_leaf         (fill_leaf),
      .ring_msg_valid    (ring_l1_msg_valid),
      .ring_msg          (ring_l1_msg),
      .ring_retire       (ring_retire),
      .desc_active       (table_l1_desc_active),
      .desc_fence        (table_l1_desc_fence),
      .desc_arrive       (table_l1_desc_arrive),
      .desc_overwrite    (table_l1_desc_overwrite),
      .desc_evict_fence  (table_l1_desc_evict)
  );

endmodule
