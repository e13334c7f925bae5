// =============================================================================
// tb_netlist_xstart.sv : netlist reset from unknown state
// =============================================================================

`timescale 1ns / 1ps

module tb_netlist_xstart;

  localparam int N_CORES       = 4;
  localparam int RESET_CYCLES  = 8;
  localparam int IDLE_CYCLES   = 64;
  localparam int CONTROL_COUNT = 16;

  // Counting from the first edge that samples rst_n high, the internal reset
  // ends at edge 2 and the ready flops are set at edge 3.
  localparam int READY_EDGE = 3;

  logic clk;
  logic rst_n;

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  logic [N_CORES-1:0] itlb_core_req_ready;
  logic [N_CORES-1:0] itlb_core_rsp_valid;
  logic [N_CORES-1:0] itlb_core_cpl_valid;
  logic [N_CORES-1:0] dtlb_core_req_ready;
  logic [N_CORES-1:0] dtlb_core_rsp_valid;
  logic [N_CORES-1:0] dtlb_core_cpl_valid;
  logic [N_CORES-1:0] fence_core_req_ready;
  logic [N_CORES-1:0] fence_core_ack;
  logic               m_axi_awvalid;
  logic               m_axi_wvalid;
  logic               m_axi_bready;
  logic               m_axi_arvalid;
  logic               m_axi_rready;
  logic               s_apb_pready;
  logic               s_apb_pslverr;
  logic               fault_irq;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  // Requesters are idle, the memory is ready and never answers, and every
  // payload input is zero.
  sst_top_netlist u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .core_itlb_req_valid  ('0),
    .core_itlb_req        ('0),
    .itlb_core_req_ready  (itlb_core_req_ready),
    .itlb_core_rsp_valid  (itlb_core_rsp_valid),
    .itlb_core_rsp        (),
    .itlb_core_cpl_valid  (itlb_core_cpl_valid),
    .itlb_core_cpl        (),
    .core_dtlb_req_valid  ('0),
    .core_dtlb_req        ('0),
    .dtlb_core_req_ready  (dtlb_core_req_ready),
    .dtlb_core_rsp_valid  (dtlb_core_rsp_valid),
    .dtlb_core_rsp        (),
    .dtlb_core_cpl_valid  (dtlb_core_cpl_valid),
    .dtlb_core_cpl        (),
    .core_fence_req_valid ('0),
    .core_fence_req       ('0),
    .fence_core_req_ready (fence_core_req_ready),
    .fence_core_ack       (fence_core_ack),
    .m_axi_awid           (),
    .m_axi_awaddr         (),
    .m_axi_awlen          (),
    .m_axi_awsize         (),
    .m_axi_awburst        (),
    .m_axi_awlock         (),
    .m_axi_awcache        (),
    .m_axi_awprot         (),
    .m_axi_awqos          (),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (1'b1),
    .m_axi_wdata          (),
    .m_axi_wstrb          (),
    .m_axi_wlast          (),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (1'b1),
    .m_axi_bid            ('0),
    .m_axi_bresp          ('0),
    .m_axi_bvalid         (1'b0),
    .m_axi_bready         (m_axi_bready),
    .m_axi_arid           (),
    .m_axi_araddr         (),
    .m_axi_arlen          (),
    .m_axi_arsize         (),
    .m_axi_arburst        (),
    .m_axi_arlock         (),
    .m_axi_arcache        (),
    .m_axi_arprot         (),
    .m_axi_arqos          (),
    .m_axi_arvalid        (m_axi_arvalid),
    .m_axi_arready        (1'b1),
    .m_axi_rid            ('0),
    .m_axi_rdata          ('0),
    .m_axi_rresp          ('0),
    .m_axi_rlast          (1'b0),
    .m_axi_rvalid         (1'b0),
    .m_axi_rready         (m_axi_rready),
    .s_apb_psel           (1'b0),
    .s_apb_penable        (1'b0),
    .s_apb_pwrite         (1'b0),
    .s_apb_paddr          ('0),
    .s_apb_pwdata         ('0),
    .s_apb_pstrb          ('0),
    .s_apb_pprot          ('0),
    .s_apb_prdata         (),
    .s_apb_pready         (s_apb_pready),
    .s_apb_pslverr        (s_apb_pslverr),
    .fault_irq            (fault_irq)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int    errors;
  int    cycle;
  int    edge_count;
  string names  [CONTROL_COUNT];
  logic  [N_CORES-1:0] values [CONTROL_COUNT];
  int    widths [CONTROL_COUNT];
  bit    low_in_reset [CONTROL_COUNT];
  bit    high_when_ready [CONTROL_COUNT];
  bit    failed [CONTROL_COUNT];

  function automatic string bits_of(logic [N_CORES-1:0] value, int width);
    string text;
    text = "";
    for (int b = width - 1; b >= 0; b--) text = {text, $sformatf("%b", value[b])};
    return text;
  endfunction

  task automatic sample();
    values = '{itlb_core_req_ready, itlb_core_rsp_valid, itlb_core_cpl_valid,
               dtlb_core_req_ready, dtlb_core_rsp_valid, dtlb_core_cpl_valid,
               fence_core_req_ready, fence_core_ack,
               m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready,
               s_apb_pready, s_apb_pslverr, fault_irq};
  endtask

  task automatic fail(int index, string what);
    errors++;
    failed[index] = 1'b1;
    if (errors <= 100) $display("ERROR cycle %0d (edge %0d): %s", cycle, edge_count, what);
  endtask

  function automatic logic [N_CORES-1:0] ones(int width);
    return (N_CORES'(1) << width) - 1'b1;
  endfunction

  task automatic check_outputs(bit before_ready, bit reset_values_only = 1'b0);
    sample();
    for (int i = 0; i < CONTROL_COUNT; i++) begin
      logic [N_CORES-1:0] value;
      string              shown;
      if (reset_values_only && !low_in_reset[i]) continue;
      value = values[i] & ones(widths[i]);
      shown = bits_of(value, widths[i]);
      if ($isunknown(value)) begin
        fail(i, $sformatf("%s is %s", names[i], shown));
      end else if (before_ready && low_in_reset[i] && value != '0) begin
        fail(i, $sformatf("%s is %s before edge %0d, expected 0", names[i], shown, READY_EDGE));
      end else if (!before_ready && high_when_ready[i] && value != ones(widths[i])) begin
        fail(i, $sformatf("%s is %s from edge %0d on, expected all ones", names[i], shown, READY_EDGE));
      end
    end
  endtask

  initial begin
    names           = '{"itlb_core_req_ready", "itlb_core_rsp_valid", "itlb_core_cpl_valid",
                        "dtlb_core_req_ready", "dtlb_core_rsp_valid", "dtlb_core_cpl_valid",
                        "fence_core_req_ready", "fence_core_ack",
                        "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
                        "s_apb_pready", "s_apb_pslverr", "fault_irq"};
    widths          = '{N_CORES, N_CORES, N_CORES, N_CORES, N_CORES, N_CORES, N_CORES, N_CORES,
                        1, 1, 1, 1, 1, 1, 1, 1};
    low_in_reset    = '{1, 0, 0, 1, 0, 0, 1, 0, 1, 1, 1, 1, 1, 1, 0, 0};
    high_when_ready = '{1, 0, 0, 1, 0, 0, 0, 0, 0, 0, 1, 0, 1, 0, 0, 0};
  end

  // ---------------------------------------------------------------------------
  // Clock, reset and idle cycles
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Outputs are sampled at the falling edge, half a cycle after the flops move.
  initial begin
    errors     = 0;
    cycle      = 0;
    edge_count = 0;
    rst_n      = 1'b0;

    // The reset is asynchronous, so the outputs it resets are low before the
    // first clock edge.
    #2;
    check_outputs(1'b1, 1'b1);

    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle++;
      check_outputs(1'b1);
    end
    rst_n = 1'b1;

    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      cycle++;
      edge_count++;
      check_outputs(edge_count < READY_EDGE);
    end

    if (errors != 0) begin
      string list;
      list = "";
      for (int i = 0; i < CONTROL_COUNT; i++) if (failed[i]) list = {list, " ", names[i]};
      $display("ERROR failing outputs:%s", list);
      $display("RESULT: FAIL netlist_xstart with %0d errors", errors);
      $fatal(1);
    end
    $display("RESULT: PASS netlist_xstart (%0d reset cycles, %0d idle cycles, %0d control outputs)",
             RESET_CYCLES, IDLE_CYCLES, CONTROL_COUNT);
    $finish;
  end

endmodule
