// =============================================================================
// sst_top_gate.sv : synthesized small build in place of sst_top
// =============================================================================

// The module takes the name of the RTL top, so that tb_top instantiates the
// netlist unchanged. The netlist itself is sst_top_netlist.
/* verilator lint_off DECLFILENAME */
module sst_top
  import sst_pkg::*;
#(
  parameter int unsigned N_CORES   = 4,
  parameter int unsigned N_SLICES  = 1,
  parameter int unsigned N_WALKERS = 2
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

  // ---------------------------------------------------------------------------
  // Build check
  // ---------------------------------------------------------------------------
  if (N_CORES != 4 || N_SLICES != 1 || N_WALKERS != 2) begin : g_wrong_build
    $error("the netlist holds the small build only (4 cores, 1 slice, 2 walkers)");
  end

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  sst_top_netlist u_netlist (
    .clk                  (clk),
    .rst_n                (rst_n),
    .core_itlb_req_valid  (core_itlb_req_valid),
    .core_itlb_req        (core_itlb_req),
    .itlb_core_req_ready  (itlb_core_req_ready),
    .itlb_core_rsp_valid  (itlb_core_rsp_valid),
    .itlb_core_rsp        (itlb_core_rsp),
    .itlb_core_cpl_valid  (itlb_core_cpl_valid),
    .itlb_core_cpl        (itlb_core_cpl),
    .core_dtlb_req_valid  (core_dtlb_req_valid),
    .core_dtlb_req        (core_dtlb_req),
    .dtlb_core_req_ready  (dtlb_core_req_ready),
    .dtlb_core_rsp_valid  (dtlb_core_rsp_valid),
    .dtlb_core_rsp        (dtlb_core_rsp),
    .dtlb_core_cpl_valid  (dtlb_core_cpl_valid),
    .dtlb_core_cpl        (dtlb_core_cpl),
    .core_fence_req_valid (core_fence_req_valid),
    .core_fence_req       (core_fence_req),
    .fence_core_req_ready (fence_core_req_ready),
    .fence_core_ack       (fence_core_ack),
    .m_axi_awid           (m_axi_awid),
    .m_axi_awaddr         (m_axi_awaddr),
    .m_axi_awlen          (m_axi_awlen),
    .m_axi_awsize         (m_axi_awsize),
    .m_axi_awburst        (m_axi_awburst),
    .m_axi_awlock         (m_axi_awlock),
    .m_axi_awcache        (m_axi_awcache),
    .m_axi_awprot         (m_axi_awprot),
    .m_axi_awqos          (m_axi_awqos),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (m_axi_awready),
    .m_axi_wdata          (m_axi_wdata),
    .m_axi_wstrb          (m_axi_wstrb),
    .m_axi_wlast          (m_axi_wlast),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (m_axi_wready),
    .m_axi_bid            (m_axi_bid),
    .m_axi_bresp          (m_axi_bresp),
    .m_axi_bvalid         (m_axi_bvalid),
    .m_axi_bready         (m_axi_bready),
    .m_axi_arid           (m_axi_arid),
    .m_axi_araddr         (m_axi_araddr),
    .m_axi_arlen          (m_axi_arlen),
    .m_axi_arsize         (m_axi_arsize),
    .m_axi_arburst        (m_axi_arburst),
    .m_axi_arlock         (m_axi_arlock),
    .m_axi_arcache        (m_axi_arcache),
    .m_axi_arprot         (m_axi_arprot),
    .m_axi_arqos          (m_axi_arqos),
    .m_axi_arvalid        (m_axi_arvalid),
    .m_axi_arready        (m_axi_arready),
    .m_axi_rid            (m_axi_rid),
    .m_axi_rdata          (m_axi_rdata),
    .m_axi_rresp          (m_axi_rresp),
    .m_axi_rlast          (m_axi_rlast),
    .m_axi_rvalid         (m_axi_rvalid),
    .m_axi_rready         (m_axi_rready),
    .s_apb_psel           (s_apb_psel),
    .s_apb_penable        (s_apb_penable),
    .s_apb_pwrite         (s_apb_pwrite),
    .s_apb_paddr          (s_apb_paddr),
    .s_apb_pwdata         (s_apb_pwdata),
    .s_apb_pstrb          (s_apb_pstrb),
    .s_apb_pprot          (s_apb_pprot),
    .s_apb_prdata         (s_apb_prdata),
    .s_apb_pready         (s_apb_pready),
    .s_apb_pslverr        (s_apb_pslverr),
    .fault_irq            (fault_irq)
  );

endmodule
/* verilator lint_on DECLFILENAME */
