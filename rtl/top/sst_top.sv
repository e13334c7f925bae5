// =============================================================================
// sst_top.sv : Seedsnipe-TLB translation subsystem top level
// =============================================================================

module sst_top
  import sst_pkg::*;
#(
  parameter int unsigned N_CORES   = 16,
  parameter int unsigned N_SLICES  = 4,
  parameter int unsigned N_WALKERS = 8
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // instruction lookup
  input  logic            [N_CORES-1:0]       core_itlb_req_valid,
  input  sst_lookup_req_t [N_CORES-1:0]       core_itlb_req,
  output logic            [N_CORES-1:0]       itlb_core_req_ready,
  output logic            [N_CORES-1:0]       itlb_core_rsp_valid,
  output sst_lookup_rsp_t [N_CORES-1:0]       itlb_core_rsp,
  output logic            [N_CORES-1:0]       itlb_core_cpl_valid,
  output sst_completion_t [N_CORES-1:0]       itlb_core_cpl,

  // data lookup
  input  logic            [N_CORES-1:0]       core_dtlb_req_valid,
  input  sst_lookup_req_t [N_CORES-1:0]       core_dtlb_req,
  output logic            [N_CORES-1:0]       dtlb_core_req_ready,
  output logic            [N_CORES-1:0]       dtlb_core_rsp_valid,
  output sst_lookup_rsp_t [N_CORES-1:0]       dtlb_core_rsp,
  output logic            [N_CORES-1:0]       dtlb_core_cpl_valid,
  output sst_completion_t [N_CORES-1:0]       dtlb_core_cpl,

  // fence
  input  logic            [N_CORES-1:0]       core_fence_req_valid,
  input  sst_fence_t      [N_CORES-1:0]       core_fence_req,
  output logic            [N_CORES-1:0]       fence_core_req_ready,
  output logic            [N_CORES-1:0]       fence_core_ack,

  // AXI4 memory master
  output logic [AXI_ID_W-1:0]                 m_axi_awid,
  output logic [AXI_ADDR_W-1:0]               m_axi_awaddr,
  output logic [7:0]                          m_axi_awlen,
  output logic [2:0]                          m_axi_awsize,
  output logic [1:0]                          m_axi_awburst,
  output logic                                m_axi_awlock,
  output logic [3:0]                          m_axi_awcache,
  output logic [2:0]                          m_axi_awprot,
  output logic [3:0]                          m_axi_awqos,
  output logic                                m_axi_awvalid,
  input  logic                                m_axi_awready,
  output logic [AXI_DATA_W-1:0]               m_axi_wdata,
  output logic [AXI_DATA_W/8-1:0]             m_axi_wstrb,
  output logic                                m_axi_wlast,
  output logic                                m_axi_wvalid,
  input  logic                                m_axi_wready,
  input  logic [AXI_ID_W-1:0]                 m_axi_bid,
  input  logic [1:0]                          m_axi_bresp,
  input  logic                                m_axi_bvalid,
  output logic                                m_axi_bready,
  output logic [AXI_ID_W-1:0]                 m_axi_arid,
  output logic [AXI_ADDR_W-1:0]               m_axi_araddr,
  output logic [7:0]                          m_axi_arlen,
  output logic [2:0]                          m_axi_arsize,
  output logic [1:0]                          m_axi_arburst,
  output logic                                m_axi_arlock,
  output logic [3:0]                          m_axi_arcache,
  output logic [2:0]                          m_axi_arprot,
  output logic [3:0]                          m_axi_arqos,
  output logic                                m_axi_arvalid,
  input  logic                                m_axi_arready,
  input  logic [AXI_ID_W-1:0]                 m_axi_rid,
  input  logic [AXI_DATA_W-1:0]               m_axi_rdata,
  input  logic [1:0]                          m_axi_rresp,
  input  logic                                m_axi_rlast,
  input  logic                                m_axi_rvalid,
  output logic                                m_axi_rready,

  // APB4 register slave
  input  logic                                s_apb_psel,
  input  logic                                s_apb_penable,
  input  logic                                s_apb_pwrite,
  input  logic [11:0]                         s_apb_paddr,
  input  logic [31:0]                         s_apb_pwdata,
  input  logic [3:0]                          s_apb_pstrb,
  input  logic [2:0]                          s_apb_pprot,
  output logic [31:0]                         s_apb_prdata,
  output logic                                s_apb_pready,
  output logic                                s_apb_pslverr,

  // interrupt
  output logic                                fault_irq
);

  localparam int unsigned N_L1 = 2 * N_CORES;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_n_sync;

  sst_reset_sync u_reset_sync (
    .clk         (clk),
    .rst_n_async (rst_n),
    .rst_n_sync  (rst_n_sync)
  );

  // ---------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------
  sst_cfg_t                             cfg;
  logic            [N_CORES-1:0][MAX_CORES-1:0] regs_ring_dest;
  logic                                 pool_regs_log_valid;
  sst_log_record_t                      pool_regs_log;

  sst_regs #(
    .N_CORES   (N_CORES),
    .N_SLICES  (N_SLICES),
    .N_WALKERS (N_WALKERS)
  ) u_regs (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .s_apb_psel          (s_apb_psel),
    .s_apb_penable       (s_apb_penable),
    .s_apb_pwrite        (s_apb_pwrite),
    .s_apb_paddr         (s_apb_paddr),
    .s_apb_pwdata        (s_apb_pwdata),
    .s_apb_pstrb         (s_apb_pstrb),
    .s_apb_pprot         (s_apb_pprot),
    .s_apb_prdata        (s_apb_prdata),
    .s_apb_pready        (s_apb_pready),
    .s_apb_pslverr       (s_apb_pslverr),
    .regs_cfg            (cfg),
    .regs_ring_dest      (regs_ring_dest),
    .pool_regs_log_valid (pool_regs_log_valid),
    .pool_regs_log       (pool_regs_log),
    .fault_irq           (fault_irq)
  );

  // ---------------------------------------------------------------------------
  // Shootdown ring
  // ---------------------------------------------------------------------------
  logic           [N_CORES-1:0]                 ring_l1_msg_valid;
  sst_inval_msg_t [N_CORES-1:0]                 ring_l1_msg;
  logic           [N_SLICES-1:0]                ring_slice_msg_valid;
  sst_inval_msg_t [N_SLICES-1:0]                ring_slice_msg;
  logic           [N_SLICES-1:0][MAX_CORES-1:0] slice_ring_done;
  logic                                         ring_pool_msg_valid;
  sst_inval_msg_t                               ring_pool_msg;
  logic           [MAX_CORES-1:0]               pool_ring_done;
  logic           [MAX_CORES-1:0]               ring_retire;

  sst_shootdown_ring #(
    .N_CORES  (N_CORES),
    .N_SLICES (N_SLICES)
  ) u_ring (
    .clk                  (clk),
    .rst_n                (rst_n_sync),
    .core_fence_req_valid (core_fence_req_valid),
    .core_fence_req       (core_fence_req),
    .fence_core_req_ready (fence_core_req_ready),
    .fence_core_ack       (fence_core_ack),
    .regs_ring_dest       (regs_ring_dest),
    .ring_l1_msg_valid    (ring_l1_msg_valid),
    .ring_l1_msg          (ring_l1_msg),
    .ring_slice_msg_valid (ring_slice_msg_valid),
    .ring_slice_msg       (ring_slice_msg),
    .slice_ring_done      (slice_ring_done),
    .ring_pool_msg_valid  (ring_pool_msg_valid),
    .ring_pool_msg        (ring_pool_msg),
    .pool_ring_done       (pool_ring_done),
    .ring_retire          (ring_retire)
  );

  // ---------------------------------------------------------------------------
  // L1 TLBs, even index instruction, odd index data
  // ---------------------------------------------------------------------------
  logic            [N_L1-1:0]                 l1_req_valid;
  sst_lookup_req_t [N_L1-1:0]                 l1_req;
  logic            [N_L1-1:0]                 l1_req_ready;
  logic            [N_L1-1:0]                 l1_rsp_valid;
  sst_lookup_rsp_t [N_L1-1:0]                 l1_rsp;
  logic            [N_L1-1:0]                 l1_cpl_valid;
  sst_completion_t [N_L1-1:0]                 l1_cpl;

  logic            [N_L1-1:0][N_SLICES-1:0]   l1_xbar_req_valid;
  sst_l2_req_t     [N_L1-1:0][N_SLICES-1:0]   l1_xbar_req;
  logic            [N_L1-1:0][N_SLICES-1:0]   xbar_l1_req_ready;
  logic            [N_L1-1:0][L1_MISS-1:0]    xbar_l1_land_valid;
  sst_l2_rsp_t     [N_L1-1:0][L1_MISS-1:0]    xbar_l1_land;

  for (genvar core = 0; core < N_CORES; core++) begin : g_core_ports
    assign l1_req_valid[2*core]     = core_itlb_req_valid[core];
    assign l1_req[2*core]           = core_itlb_req[core];
    assign itlb_core_req_ready[core] = l1_req_ready[2*core];
    assign itlb_core_rsp_valid[core] = l1_rsp_valid[2*core];
    assign itlb_core_rsp[core]       = l1_rsp[2*core];
    assign itlb_core_cpl_valid[core] = l1_cpl_valid[2*core];
    assign itlb_core_cpl[core]       = l1_cpl[2*core];

    assign l1_req_valid[2*core+1]   = core_dtlb_req_valid[core];
    assign l1_req[2*core+1]         = core_dtlb_req[core];
    assign dtlb_core_req_ready[core] = l1_req_ready[2*core+1];
    assign dtlb_core_rsp_valid[core] = l1_rsp_valid[2*core+1];
    assign dtlb_core_rsp[core]       = l1_rsp[2*core+1];
    assign dtlb_core_cpl_valid[core] = l1_cpl_valid[2*core+1];
    assign dtlb_core_cpl[core]       = l1_cpl[2*core+1];
  end

  // one descriptor table per core, shared by its two L1s
  logic       [N_CORES-1:0][MAX_CORES-1:0] table_l1_desc_active;
  sst_fence_t [N_CORES-1:0][MAX_CORES-1:0] table_l1_desc_fence;
  logic       [N_CORES-1:0][MAX_CORES-1:0] table_l1_desc_arrive;
  logic       [N_CORES-1:0][MAX_CORES-1:0] table_l1_desc_overwrite;
  sst_fence_t [N_CORES-1:0]                table_l1_desc_evict;

  for (genvar core = 0; core < N_CORES; core++) begin : g_fence_table
    sst_fence_table u_fence_table (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .arrive_valid     (ring_l1_msg_valid[core]),
      .arrive_msg       (ring_l1_msg[core]),
      .retire           (ring_retire),
      .desc_active      (table_l1_desc_active[core]),
      .desc_fence       (table_l1_desc_fence[core]),
      .desc_arrive      (table_l1_desc_arrive[core]),
      .desc_overwrite   (table_l1_desc_overwrite[core]),
      .desc_evict_fence (table_l1_desc_evict[core])
    );
  end

  for (genvar l1 = 0; l1 < N_L1; l1++) begin : g_l1
    sst_l1_tlb #(
      .L1_ID    (l1),
      .N_SLICES (N_SLICES)
    ) u_l1_tlb (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .cfg                     (cfg),
      .core_l1_req_valid       (l1_req_valid[l1]),
      .core_l1_req             (l1_req[l1]),
      .l1_core_req_ready       (l1_req_ready[l1]),
      .l1_core_rsp_valid       (l1_rsp_valid[l1]),
      .l1_core_rsp             (l1_rsp[l1]),
      .l1_core_cpl_valid       (l1_cpl_valid[l1]),
      .l1_core_cpl             (l1_cpl[l1]),
      .l1_xbar_req_valid       (l1_xbar_req_valid[l1]),
      .l1_xbar_req             (l1_xbar_req[l1]),
      .xbar_l1_req_ready       (xbar_l1_req_ready[l1]),
      .xbar_l1_land_valid      (xbar_l1_land_valid[l1]),
      .xbar_l1_land            (xbar_l1_land[l1]),
      .ring_l1_msg_valid       (ring_l1_msg_valid[l1/2]),
      .ring_l1_msg             (ring_l1_msg[l1/2]),
      .ring_retire             (ring_retire),
      .table_l1_desc_active    (table_l1_desc_active[l1/2]),
      .table_l1_desc_fence     (table_l1_desc_fence[l1/2]),
      .table_l1_desc_arrive    (table_l1_desc_arrive[l1/2]),
      .table_l1_desc_overwrite (table_l1_desc_overwrite[l1/2]),
      .table_l1_desc_evict     (table_l1_desc_evict[l1/2])
    );
  end

  // ---------------------------------------------------------------------------
  // Crossbar
  // ---------------------------------------------------------------------------
  logic             [N_SLICES-1:0] xbar_slice_req_valid;
  sst_l2_req_t      [N_SLICES-1:0] xbar_slice_req;
  logic             [N_SLICES-1:0] slice_xbar_lookup_valid;
  sst_lookup_lane_t [N_SLICES-1:0] slice_xbar_lookup;
  logic             [N_SLICES-1:0] slice_xbar_cpl_valid;
  sst_cpl_lane_t    [N_SLICES-1:0] slice_xbar_cpl;

  sst_xbar #(
    .N_CORES  (N_CORES),
    .N_SLICES (N_SLICES)
  ) u_xbar (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
    .l1_xbar_req_valid       (l1_xbar_req_valid),
    .l1_xbar_req             (l1_xbar_req),
    .xbar_l1_req_ready       (xbar_l1_req_ready),
    .xbar_slice_req_valid    (xbar_slice_req_valid),
    .xbar_slice_req          (xbar_slice_req),
    .slice_xbar_lookup_valid (slice_xbar_lookup_valid),
    .slice_xbar_lookup       (slice_xbar_lookup),
    .slice_xbar_cpl_valid    (slice_xbar_cpl_valid),
    .slice_xbar_cpl          (slice_xbar_cpl),
    .xbar_l1_land_valid      (xbar_l1_land_valid),
    .xbar_l1_land            (xbar_l1_land)
  );

  // ---------------------------------------------------------------------------
  // L2 slices
  // ---------------------------------------------------------------------------
  logic          [N_SLICES-1:0] slice_pool_walk_valid;
  sst_walk_req_t [N_SLICES-1:0] slice_pool_walk;
  logic          [N_SLICES-1:0] pool_slice_walk_ready;
  logic          [N_SLICES-1:0] pool_slice_rsp_valid;
  sst_walk_rsp_t                pool_slice_rsp;

  for (genvar slice = 0; slice < N_SLICES; slice++) begin : g_slice
    sst_l2_slice #(
      .SLICE_ID (slice)
    ) u_l2_slice (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .cfg                     (cfg),
      .xbar_slice_req_valid    (xbar_slice_req_valid[slice]),
      .xbar_slice_req          (xbar_slice_req[slice]),
      .slice_xbar_lookup_valid (slice_xbar_lookup_valid[slice]),
      .slice_xbar_lookup       (slice_xbar_lookup[slice]),
      .slice_xbar_cpl_valid    (slice_xbar_cpl_valid[slice]),
      .slice_xbar_cpl          (slice_xbar_cpl[slice]),
      .slice_pool_walk_valid   (slice_pool_walk_valid[slice]),
      .slice_pool_walk         (slice_pool_walk[slice]),
      .pool_slice_walk_ready   (pool_slice_walk_ready[slice]),
      .pool_slice_rsp_valid    (pool_slice_rsp_valid[slice]),
      .pool_slice_rsp          (pool_slice_rsp),
      .ring_slice_msg_valid    (ring_slice_msg_valid[slice]),
      .ring_slice_msg          (ring_slice_msg[slice]),
      .ring_retire             (ring_retire),
      .slice_ring_done         (slice_ring_done[slice])
    );
  end

  // ---------------------------------------------------------------------------
  // Walker pool
  // ---------------------------------------------------------------------------
  logic            pool_axi_req_valid;
  sst_mem_req_t    pool_axi_req;
  logic            axi_pool_req_ready;
  logic            axi_pool_rd_valid;
  sst_mem_rd_rsp_t axi_pool_rd;
  logic            axi_pool_wr_valid;
  sst_mem_wr_rsp_t axi_pool_wr;
  logic            [N_WALKERS-1:0] pool_axi_mark;
  logic            [N_WALKERS-1:0] pool_axi_cancel;
  logic            [N_WALKERS-1:0] axi_pool_wr_held;
  logic            [N_WALKERS-1:0] axi_pool_wr_withdrawn;

  sst_walker_pool #(
    .N_SLICES  (N_SLICES),
    .N_WALKERS (N_WALKERS)
  ) u_walker_pool (
    .clk                   (clk),
    .rst_n                 (rst_n_sync),
    .cfg                   (cfg),
    .slice_pool_walk_valid (slice_pool_walk_valid),
    .slice_pool_walk       (slice_pool_walk),
    .pool_slice_walk_ready (pool_slice_walk_ready),
    .pool_slice_rsp_valid  (pool_slice_rsp_valid),
    .pool_slice_rsp        (pool_slice_rsp),
    .pool_axi_req_valid    (pool_axi_req_valid),
    .pool_axi_req          (pool_axi_req),
    .axi_pool_req_ready    (axi_pool_req_ready),
    .axi_pool_rd_valid     (axi_pool_rd_valid),
    .axi_pool_rd           (axi_pool_rd),
    .axi_pool_wr_valid     (axi_pool_wr_valid),
    .axi_pool_wr           (axi_pool_wr),
    .pool_axi_mark         (pool_axi_mark),
    .pool_axi_cancel       (pool_axi_cancel),
    .axi_pool_wr_held      (axi_pool_wr_held),
    .axi_pool_wr_withdrawn (axi_pool_wr_withdrawn),
    .ring_pool_msg_valid   (ring_pool_msg_valid),
    .ring_pool_msg         (ring_pool_msg),
    .ring_retire           (ring_retire),
    .pool_ring_done        (pool_ring_done),
    .pool_regs_log_valid   (pool_regs_log_valid),
    .pool_regs_log         (pool_regs_log)
  );

  // ---------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------
  sst_axi_port #(
    .N_WALKERS (N_WALKERS)
  ) u_axi_port (
    .clk                (clk),
    .rst_n              (rst_n_sync),
    .pool_axi_req_valid (pool_axi_req_valid),
    .pool_axi_req       (pool_axi_req),
    .axi_pool_req_ready (axi_pool_req_ready),
    .axi_pool_rd_valid  (axi_pool_rd_valid),
    .axi_pool_rd        (axi_pool_rd),
    .axi_pool_wr_valid  (axi_pool_wr_valid),
    .axi_pool_wr        (axi_pool_wr),
    .pool_axi_mark      (pool_axi_mark),
    .pool_axi_cancel    (pool_axi_cancel),
    .axi_pool_wr_held   (axi_pool_wr_held),
    .axi_pool_wr_withdrawn (axi_pool_wr_withdrawn),
    .regs_axi_pma_cache (cfg.pma_cache),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_awlock       (m_axi_awlock),
    .m_axi_awcache      (m_axi_awcache),
    .m_axi_awprot       (m_axi_awprot),
    .m_axi_awqos        (m_axi_awqos),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_bid          (m_axi_bid),
    .m_axi_bresp        (m_axi_bresp),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arlock       (m_axi_arlock),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arprot       (m_axi_arprot),
    .m_axi_arqos        (m_axi_arqos),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready)
  );

endmodule
