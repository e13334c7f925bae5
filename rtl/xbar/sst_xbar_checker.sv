// =============================================================================
// sst_xbar_checker.sv : crossbar handshake, fairness and routing checks
// =============================================================================

// The reset is both a flop reset and an assertion disable here, which is
// harmless in a checker.
/* verilator lint_off SYNCASYNCNET */
module sst_xbar_checker
  import sst_pkg::*;
#(
    parameter  int unsigned N_CORES  = 16,
    parameter  int unsigned N_SLICES = 4,
    localparam int unsigned N_L1     = 2 * N_CORES
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic             [    N_L1-1:0][N_SLICES-1:0] l1_xbar_req_valid,
    input sst_l2_req_t      [    N_L1-1:0][N_SLICES-1:0] l1_xbar_req,
    input logic             [    N_L1-1:0][N_SLICES-1:0] xbar_l1_req_ready,
    input logic             [N_SLICES-1:0]               xbar_slice_req_valid,
    input sst_l2_req_t      [N_SLICES-1:0]               xbar_slice_req,
    input logic             [N_SLICES-1:0]               slice_xbar_lookup_valid,
    input sst_lookup_lane_t [N_SLICES-1:0]               slice_xbar_lookup,
    input logic             [N_SLICES-1:0]               slice_xbar_cpl_valid,
    input sst_cpl_lane_t    [N_SLICES-1:0]               slice_xbar_cpl,
    input logic             [    N_L1-1:0][ L1_MISS-1:0] xbar_l1_land_valid,
    input sst_l2_rsp_t      [    N_L1-1:0][ L1_MISS-1:0] xbar_l1_land
);

  localparam int unsigned WAIT_W = $clog2(N_L1) + 1;
  localparam int unsigned USED_W = N_L1 * L1_MISS;
  localparam logic [DEST_W-1:0] USED_MASK = {DEST_W{1'b1}} >> (DEST_W - USED_W);

  // ---------------------------------------------------------------------------
  // Request lanes
  // ---------------------------------------------------------------------------
  for (genvar slice = 0; slice < N_SLICES; slice++) begin : g_slice
    logic [N_L1-1:0] request;
    logic [N_L1-1:0] grant;
    logic [N_L1-1:0] held_error;
    logic [N_L1-1:0] source_error;
    logic [N_L1-1:0] route_error;
    logic [N_L1-1:0] wait_error;

    for (genvar l1 = 0; l1 < N_L1; l1++) begin : g_l1
      logic        [WAIT_W-1:0] wait_q;
      logic                     held_q;
      sst_l2_req_t              held_req_q;

      assign request[l1] = l1_xbar_req_valid[l1][slice];
      assign grant[l1]   = xbar_l1_req_ready[l1][slice];

      // grants to other L1s while this one waits
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q <= '0;
        end else if (!request[l1] || grant[l1]) begin
          wait_q <= '0;
        end else if (xbar_slice_req_valid[slice]) begin
          wait_q <= wait_q + 1'b1;
        end
      end

      // The held state is registered here, because Verilator 5.052 samples a
      // |=> antecedent after the edge when it is logic of flops.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) held_q <= 1'b0;
        else held_q <= request[l1] && !grant[l1];
      end

      always_ff @(posedge clk) begin
        held_req_q <= l1_xbar_req[l1][slice];
      end

      assign held_error[l1] = held_q && !(request[l1] && l1_xbar_req[l1][slice] == held_req_q);
      assign source_error[l1] = request[l1] && l1_xbar_req[l1][slice].l1 != L1_ID_W'(unsigned'(l1));
      assign route_error[l1] = grant[l1] && xbar_slice_req[slice] != l1_xbar_req[l1][slice];
      assign wait_error[l1] = request[l1] && !grant[l1] && wait_q >= WAIT_W'(N_L1 - 1);
    end

    // one assertion per slice covers every L1, which keeps the model small
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n) held_error == '0);

    a_req_source :
    assert property (@(posedge clk) disable iff (!rst_n) source_error == '0);

    a_req_routed :
    assert property (@(posedge clk) disable iff (!rst_n) route_error == '0);

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_error == '0);

    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

    a_slice_valid :
    assert property (@(posedge clk) disable iff (!rst_n) xbar_slice_req_valid[slice] == (|request));

  end

  // ---------------------------------------------------------------------------
  // Response lanes
  // ---------------------------------------------------------------------------
  logic [N_SLICES-1:0][DEST_W-1:0] lookup_dest;
  logic [N_SLICES-1:0][DEST_W-1:0] cpl_dest;

  for (genvar slice = 0; slice < N_SLICES; slice++) begin : g_lane
    always_comb begin
      lookup_dest[slice] = '0;
      if (slice_xbar_lookup_valid[slice]) begin
        lookup_dest[slice][{slice_xbar_lookup[slice].l1, slice_xbar_lookup[slice].entry}] = 1'b1;
      end
    end

    assign cpl_dest[slice] = slice_xbar_cpl_valid[slice] ? slice_xbar_cpl[slice].dest : '0;

    a_lookup_l1_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      slice_xbar_lookup_valid[slice] |-> 32'(slice_xbar_lookup[slice].l1) < N_L1);

    a_cpl_dest_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      slice_xbar_cpl_valid[slice] |-> (slice_xbar_cpl[slice].dest & ~USED_MASK) == '0);

    a_lookup_data :
    assert property (@(posedge clk) disable iff (!rst_n)
      slice_xbar_lookup_valid[slice] |->
        xbar_l1_land[slice_xbar_lookup[slice].l1][slice_xbar_lookup[slice].entry] ==
        slice_xbar_lookup[slice].rsp);

    a_cpl_dest_any :
    assert property (@(posedge clk) disable iff (!rst_n)
      slice_xbar_cpl_valid[slice] |-> slice_xbar_cpl[slice].dest != '0);
  end

  // one source per miss entry and cycle
  logic [USED_W-1:0] multiple_sources;
  logic [USED_W-1:0] land_error;

  for (genvar bit_index = 0; bit_index < USED_W; bit_index++) begin : g_entry
    logic [2*N_SLICES-1:0] sources;

    for (genvar slice = 0; slice < N_SLICES; slice++) begin : g_source
      assign sources[slice]          = lookup_dest[slice][bit_index];
      assign sources[N_SLICES+slice] = cpl_dest[slice][bit_index];
    end

    assign multiple_sources[bit_index] = !$onehot0(sources);
    assign land_error[bit_index]       = xbar_l1_land_valid[bit_index/L1_MISS][bit_index%L1_MISS] != (|sources);
  end

  a_single_source :
  assert property (@(posedge clk) disable iff (!rst_n) multiple_sources == '0);

  a_land_valid :
  assert property (@(posedge clk) disable iff (!rst_n) land_error == '0);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sst_xbar sst_xbar_checker #(
    .N_CORES (N_CORES),
    .N_SLICES(N_SLICES)
) u_sst_xbar_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .l1_xbar_req_valid      (l1_xbar_req_valid),
    .l1_xbar_req            (l1_xbar_req),
    .xbar_l1_req_ready      (xbar_l1_req_ready),
    .xbar_slice_req_valid   (xbar_slice_req_valid),
    .xbar_slice_req         (xbar_slice_req),
    .slice_xbar_lookup_valid(slice_xbar_lookup_valid),
    .slice_xbar_lookup      (slice_xbar_lookup),
    .slice_xbar_cpl_valid   (slice_xbar_cpl_valid),
    .slice_xbar_cpl         (slice_xbar_cpl),
    .xbar_l1_land_valid     (xbar_l1_land_valid),
    .xbar_l1_land           (xbar_l1_land)
);
