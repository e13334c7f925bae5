// =============================================================================
// sst_xbar.sv : L1 to L2 slice request crossbar
// =============================================================================

module sst_xbar
  import sst_pkg::*;
#(
    parameter  int unsigned N_CORES  = 16,
    parameter  int unsigned N_SLICES = 4,
    localparam int unsigned N_L1     = 2 * N_CORES
) (
    input logic clk,
    input logic rst_n,

    // requests from the L1 miss queues
    input  logic        [N_L1-1:0][N_SLICES-1:0] l1_xbar_req_valid,
    input  sst_l2_req_t [N_L1-1:0][N_SLICES-1:0] l1_xbar_req,
    output logic        [N_L1-1:0][N_SLICES-1:0] xbar_l1_req_ready,

    // granted request to each slice
    output logic        [N_SLICES-1:0] xbar_slice_req_valid,
    output sst_l2_req_t [N_SLICES-1:0] xbar_slice_req,

    // slice response lanes
    input logic             [N_SLICES-1:0] slice_xbar_lookup_valid,
    input sst_lookup_lane_t [N_SLICES-1:0] slice_xbar_lookup,
    input logic             [N_SLICES-1:0] slice_xbar_cpl_valid,
    input sst_cpl_lane_t    [N_SLICES-1:0] slice_xbar_cpl,

    // L1 landing registers
    output logic        [N_L1-1:0][L1_MISS-1:0] xbar_l1_land_valid,
    output sst_l2_rsp_t [N_L1-1:0][L1_MISS-1:0] xbar_l1_land
);

  localparam int unsigned N_SOURCES = 2 * N_SLICES;

  // ---------------------------------------------------------------------------
  // Request lanes
  // ---------------------------------------------------------------------------
  for (genvar slice = 0; slice < N_SLICES; slice++) begin : g_request_lane
    logic        [N_L1-1:0] request;
    sst_l2_req_t [N_L1-1:0] request_data;
    logic        [N_L1-1:0] grant;

    for (genvar l1 = 0; l1 < N_L1; l1++) begin : g_request
      assign request[l1]                  = l1_xbar_req_valid[l1][slice];
      assign request_data[l1]             = l1_xbar_req[l1][slice];
      assign xbar_l1_req_ready[l1][slice] = grant[l1];
    end

    sst_xbar_request_lane #(
        .N_L1(N_L1)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .request     (request),
        .request_data(request_data),
        .grant       (grant),
        .grant_valid (xbar_slice_req_valid[slice]),
        .winner      (xbar_slice_req[slice])
    );
  end

  // ---------------------------------------------------------------------------
  // Response lanes
  // ---------------------------------------------------------------------------
  // Sources 0 to N_SLICES-1 are the lookup lanes, the rest the completion
  // lanes. At most one source targets a miss entry in a cycle.
  logic        [N_SOURCES-1:0][DEST_W-1:0] source_dest;
  sst_l2_rsp_t [N_SOURCES-1:0]             source_rsp;

  for (genvar slice = 0; slice < N_SLICES; slice++) begin : g_source
    always_comb begin
      source_dest[slice] = '0;
      source_dest[slice][{
        slice_xbar_lookup[slice].l1, slice_xbar_lookup[slice].entry
      }] = slice_xbar_lookup_valid[slice];
    end

    assign source_dest[N_SLICES+slice] = slice_xbar_cpl_valid[slice] ? slice_xbar_cpl[slice].dest : '0;
    assign source_rsp[slice] = slice_xbar_lookup[slice].rsp;
    assign source_rsp[N_SLICES+slice] = slice_xbar_cpl[slice].rsp;
  end

  for (genvar l1 = 0; l1 < N_L1; l1++) begin : g_land_l1
    for (genvar entry = 0; entry < L1_MISS; entry++) begin : g_land_entry
      localparam int unsigned DEST_BIT = l1 * L1_MISS + entry;

      logic [N_SOURCES-1:0] hit;

      for (genvar source = 0; source < N_SOURCES; source++) begin : g_hit
        assign hit[source] = source_dest[source][DEST_BIT];
      end

      always_comb begin
        xbar_l1_land[l1][entry] = '0;
        for (int unsigned source = 0; source < N_SOURCES; source++) begin
          if (hit[source]) xbar_l1_land[l1][entry] = xbar_l1_land[l1][entry] | source_rsp[source];
        end
      end

      assign xbar_l1_land_valid[l1][entry] = |hit;
    end
  end

endmodule
