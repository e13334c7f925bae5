// =============================================================================
// sst_fence_table.sv : fence descriptors of one ring node
// =============================================================================

module sst_fence_table
  import sst_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // messages reaching the node, retire broadcast
    input logic                           arrive_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the destination set is the ring's concern
    input sst_inval_msg_t                 arrive_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [MAX_CORES-1:0] retire,

    // descriptor table, one entry per issuer
    output logic       [MAX_CORES-1:0] desc_active,
    output sst_fence_t [MAX_CORES-1:0] desc_fence,

    // recorded arrival, and the part of it that replaces a written entry
    output logic [MAX_CORES-1:0] desc_arrive,
    output logic [MAX_CORES-1:0] desc_overwrite,

    // entry replaced in the previous cycle
    output sst_fence_t desc_evict_fence
);

  // An issuer has one shootdown in flight, so its entry is reused only after
  // its retire. A retired entry stays until the same issuer fences again.
  logic [MAX_CORES-1:0] desc_active_q;
  logic [MAX_CORES-1:0] desc_written_q;

  // A reserved-kind message fences nothing and is not recorded, so it never
  // takes its issuer's descriptor.
  logic arrive_recorded;

  assign arrive_recorded = arrive_valid && !sst_fence_reserved(arrive_msg.fence);
  assign desc_arrive     = arrive_recorded ? (MAX_CORES'(1) << arrive_msg.issuer) : '0;
  assign desc_overwrite  = desc_arrive & desc_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_active_q  <= '0;
      desc_written_q <= '0;
    end else begin
      desc_active_q  <= (desc_active_q & ~retire) | desc_arrive;
      desc_written_q <= desc_written_q | desc_arrive;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (desc_arrive[issuer]) desc_fence[issuer] <= arrive_msg.fence;
    end
  end

  // Only one message reaches the node per cycle, so a single register keeps
  // the replaced entry.
  sst_fence_t evict_fence_q;

  always_ff @(posedge clk) begin
    if (|desc_overwrite) evict_fence_q <= desc_fence[arrive_msg.issuer];
  end

  assign desc_active      = desc_active_q;
  assign desc_evict_fence = evict_fence_q;

endmodule
