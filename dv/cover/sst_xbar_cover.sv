// =============================================================================
// sst_xbar_cover.sv : crossbar cover points
// =============================================================================

module sst_xbar_cover
  import sst_pkg::*;
#(
    parameter  int unsigned N_CORES  = 16,
    parameter  int unsigned N_SLICES = 4,
    localparam int unsigned N_L1     = 2 * N_CORES
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic        [N_L1-1:0][N_SLICES-1:0] l1_xbar_req_valid,
    // only the page and context are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input sst_l2_req_t [N_L1-1:0][N_SLICES-1:0] l1_xbar_req
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Every core missing one page in one cycle
  // ---------------------------------------------------------------------------
  // The first L1 with a request on a slice gives the page, and every core must
  // present that page and context from one of its two L1s.
  logic [N_SLICES-1:0] all_cores_one_page;

  always_comb begin
    for (int slice = 0; slice < N_SLICES; slice++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      sst_l2_req_t        first;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [N_CORES-1:0] core_present;
      first = l1_xbar_req[0][slice];
      for (int l1 = N_L1 - 1; l1 >= 0; l1--) begin
        if (l1_xbar_req_valid[l1][slice]) first = l1_xbar_req[l1][slice];
      end
      for (int core = 0; core < N_CORES; core++) begin
        core_present[core] = 1'b0;
        for (int port = 0; port < 2; port++) begin
          if (l1_xbar_req_valid[2*core+port][slice] && l1_xbar_req[2*core+port][slice].vpn == first.vpn &&
              l1_xbar_req[2*core+port][slice].ctx == first.ctx) begin
            core_present[core] = 1'b1;
          end
        end
      end
      all_cores_one_page[slice] = &core_present;
    end
  end

  c_all_cores_one_page : cover property (@(posedge clk) disable iff (!rst_n)
    |all_cores_one_page);

endmodule

bind sst_xbar sst_xbar_cover #(
    .N_CORES (N_CORES),
    .N_SLICES(N_SLICES)
) u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .l1_xbar_req_valid(l1_xbar_req_valid),
    .l1_xbar_req      (l1_xbar_req)
);
