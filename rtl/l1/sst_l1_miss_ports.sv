// =============================================================================
// sst_l1_miss_ports.sv : L1 miss requests to the slice ports
// =============================================================================

module sst_l1_miss_ports
  import sst_pkg::*;
#(
    parameter int unsigned L1_ID    = 0,
    parameter int unsigned N_SLICES = 4
) (
    input logic clk,
    input logic rst_n,

    // miss entries
    input logic      [L1_MISS-1:0]                 entry_live,
    input logic      [L1_MISS-1:0]                 entry_queued,
    input logic      [L1_MISS-1:0]                 entry_present,
    input logic      [L1_MISS-1:0][   L1_MISS-1:0] entry_older,
    input logic      [L1_MISS-1:0][SLICE_ID_W-1:0] entry_slice_id,
    input logic      [L1_MISS-1:0][     VPN_W-1:0] entry_vpn,
    input sst_ctx_t  [L1_MISS-1:0]                 entry_ctx,
    input sst_attr_t [L1_MISS-1:0]                 entry_attr,

    // new miss of the response cycle
    input logic                       stage1_allocates,
    input logic      [   L1_MISS-1:0] stage1_next_free,
    input logic      [ MISS_ID_W-1:0] stage1_next_index,
    input logic      [     VPN_W-1:0] stage1_vpn,
    input sst_ctx_t                   stage1_ctx,
    input sst_attr_t                  stage1_attr,
    input logic      [SLICE_ID_W-1:0] stage1_slice,

    // slice request ports
    output logic        [N_SLICES-1:0] l1_xbar_req_valid,
    output sst_l2_req_t [N_SLICES-1:0] l1_xbar_req,
    input  logic        [N_SLICES-1:0] xbar_l1_req_ready,

    // per-entry grant view
    output logic                port_fast_any,
    output logic [N_SLICES-1:0] port_valid,
    output logic [ L1_MISS-1:0] entry_oldest,
    output logic [ L1_MISS-1:0] entry_presented,
    output logic [ L1_MISS-1:0] entry_ready,
    output logic [ L1_MISS-1:0] entry_granted,
    output logic [ L1_MISS-1:0] entry_load_now
);

  function automatic logic [MISS_ID_W-1:0] index_of(logic [L1_MISS-1:0] onehot);
    logic [MISS_ID_W-1:0] index;
    index = '0;
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      if (onehot[entry]) index = index | MISS_ID_W'(entry);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Port select
  // ---------------------------------------------------------------------------
  logic [ N_SLICES-1:0]               port_valid_q;
  logic [MISS_ID_W-1:0]               port_entry_q     [N_SLICES];
  logic [ N_SLICES-1:0]               port_fast;
  logic [ N_SLICES-1:0]               port_waiting;
  logic [  L1_MISS-1:0]               port_candidates  [N_SLICES];
  logic [  L1_MISS-1:0]               port_oldest      [N_SLICES];
  logic [MISS_ID_W-1:0]               port_oldest_index[N_SLICES];
  logic [  L1_MISS-1:0][N_SLICES-1:0] entry_slice;
  logic [  L1_MISS-1:0][N_SLICES-1:0] entry_send_slice;

  // Valid and payload never depend on ready, so the grant loop through the
  // crossbar arbiter stays open. A new miss is presented in its placement
  // cycle from the stage flops, so only valid and the entry index are decided
  // in that cycle. A retry landing or a drain in the same cycle comes too
  // late to hold the new miss back, so the miss sent again goes after it.
  always_comb begin
    for (int unsigned slice = 0; slice < N_SLICES; slice++) begin

      // oldest queued entry of this slice
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
        port_candidates[slice][entry] = entry_queued[entry]
                                     && entry_slice_id[entry] == SLICE_ID_W'(slice);
      end
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
        port_oldest[slice][entry] = port_candidates[slice][entry]
                                 && !(|(port_candidates[slice] & entry_older[entry]));
      end
      port_waiting[slice] = |port_candidates[slice];
      port_oldest_index[slice] = index_of(port_oldest[slice]);

      // new entry straight out
      port_fast[slice] = stage1_allocates && stage1_slice == SLICE_ID_W'(slice)
                      && !port_valid_q[slice] && !port_waiting[slice];

      l1_xbar_req_valid[slice] = port_valid_q[slice] || port_fast[slice];
      l1_xbar_req[slice].l1 = L1_ID_W'(L1_ID);
      if (port_valid_q[slice]) begin
        l1_xbar_req[slice].entry = port_entry_q[slice];
        l1_xbar_req[slice].vpn   = entry_vpn[port_entry_q[slice]];
        l1_xbar_req[slice].attr  = entry_attr[port_entry_q[slice]];
        l1_xbar_req[slice].ctx   = entry_ctx[port_entry_q[slice]];
      end else begin
        l1_xbar_req[slice].entry = stage1_next_index;
        l1_xbar_req[slice].vpn   = stage1_vpn;
        l1_xbar_req[slice].attr  = stage1_attr;
        l1_xbar_req[slice].ctx   = stage1_ctx;
      end
    end
  end

  assign port_fast_any = |port_fast;
  assign port_valid    = port_valid_q;

  // ---------------------------------------------------------------------------
  // Per-entry grant
  // ---------------------------------------------------------------------------
  // Ready arrives late in the cycle, so every update it steers is prepared
  // per entry and selected by the ready of the entry's own slice. An entry
  // being allocated uses the slice of the new miss.
  always_comb begin
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
        entry_slice[entry][slice] = entry_live[entry] ? entry_slice_id[entry] == SLICE_ID_W'(slice)
                                                      : stage1_slice == SLICE_ID_W'(slice);
      end
      entry_oldest[entry] = 1'b0;
      for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
        entry_oldest[entry] = entry_oldest[entry] || port_oldest[slice][entry];
      end
      entry_presented[entry] = entry_present[entry] || (stage1_next_free[entry] && port_fast_any);
      entry_ready[entry] = |(entry_slice[entry] & xbar_l1_req_ready);

      // ready comes last, because the walk epoch fans the grant out widely
      entry_send_slice[entry] = entry_presented[entry] ? entry_slice[entry] : '0;
      entry_granted[entry] = |(entry_send_slice[entry] & xbar_l1_req_ready);
      entry_load_now[entry] = entry_oldest[entry] && !(|(entry_slice[entry] & port_valid_q));
    end
  end

  // a granted or empty port takes the oldest waiting entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= '0;
      for (int unsigned slice = 0; slice < N_SLICES; slice++) port_entry_q[slice] <= '0;
    end else begin
      for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
        if (xbar_l1_req_ready[slice] || !port_valid_q[slice]) begin
          port_valid_q[slice] <= port_waiting[slice]
                              || (port_fast[slice] && !xbar_l1_req_ready[slice]);
          if (port_waiting[slice]) port_entry_q[slice] <= port_oldest_index[slice];
          else if (port_fast[slice]) port_entry_q[slice] <= stage1_next_index;
        end
      end
    end
  end

endmodule
