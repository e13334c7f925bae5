// =============================================================================
// sst_walk_epoch.sv : invalidation descriptors and result checking
// =============================================================================

module sst_walk_epoch
  import sst_pkg::*;
#(
    parameter  int unsigned N_HOLDERS = 4,
    localparam int unsigned HOLDER_W  = (N_HOLDERS > 1) ? $clog2(N_HOLDERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // messages reaching the node, retire broadcast
    input logic                           arrive_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the destination set is the ring's concern
    input sst_inval_msg_t                 arrive_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [MAX_CORES-1:0] retire,

    // requests leaving the holders
    input logic [N_HOLDERS-1:0] holder_send,

    // result check; the node tests coverage against desc_fence itself
    input  logic                 check_valid,
    input  logic [ HOLDER_W-1:0] check_holder,
    input  logic [MAX_CORES-1:0] check_cover,
    input  logic                 check_cover_arriving,
    output logic                 check_drop,

    // a dropped holder re-sends only once this is low
    output logic [N_HOLDERS-1:0] holder_wait,

    // descriptor table, one entry per issuer
    output logic       [MAX_CORES-1:0] desc_active,
    output sst_fence_t [MAX_CORES-1:0] desc_fence
);

  // ---------------------------------------------------------------------------
  // Descriptor table
  // ---------------------------------------------------------------------------
  // An issuer has one shootdown in flight, so its entry is reused only after
  // its retire. A retired entry stays until the same issuer fences again.
  logic [MAX_CORES-1:0] desc_active_q;
  logic [MAX_CORES-1:0] desc_written_q;
  logic [MAX_CORES-1:0] arrive_onehot;
  logic [MAX_CORES-1:0] overwrite_onehot;

  // A reserved-kind message is not recorded. Recorded, it would take its
  // issuer's descriptor, and a watched descriptor that is overwritten drops
  // the request whatever either message covers.
  logic arrive_recorded;

  assign arrive_recorded  = arrive_valid && !sst_fence_reserved(arrive_msg.fence);
  assign arrive_onehot    = arrive_recorded ? (MAX_CORES'(1) << arrive_msg.issuer) : '0;
  assign overwrite_onehot = arrive_onehot & desc_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_active_q  <= '0;
      desc_written_q <= '0;
    end else begin
      desc_active_q  <= (desc_active_q & ~retire) | arrive_onehot;
      desc_written_q <= desc_written_q | arrive_onehot;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned issuer = 0; issuer < MAX_CORES; issuer++) begin
      if (arrive_onehot[issuer]) desc_fence[issuer] <= arrive_msg.fence;
    end
  end

  assign desc_active = desc_active_q;

  // ---------------------------------------------------------------------------
  // Per-holder watch sets
  // ---------------------------------------------------------------------------
  // watch: descriptors active at the send or arrived since. lost: a watched
  // descriptor was overwritten, so the request counts as covered.
  logic [N_HOLDERS-1:0][MAX_CORES-1:0] watch_q;
  logic [N_HOLDERS-1:0]                lost_q;
  logic [N_HOLDERS-1:0][MAX_CORES-1:0] wait_q;
  logic [MAX_CORES-1:0]                check_watch;
  logic [MAX_CORES-1:0]                check_hits;
  logic [MAX_CORES-1:0]                check_waits;

  assign check_watch = watch_q[check_holder];
  assign check_hits = (check_watch & check_cover) | (check_cover_arriving ? arrive_onehot : '0);
  assign check_drop = check_valid && (lost_q[check_holder] || (|check_hits));

  // A watched descriptor that has retired can be overwritten in the check
  // cycle, so the wait set takes the active watched covers and the arriving
  // cover only, never a watch bit of the arriving issuer.
  assign check_waits = ((check_watch & check_cover & desc_active_q)
                        | (check_cover_arriving ? arrive_onehot : '0)) & ~retire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= '0;
      lost_q  <= '0;
      wait_q  <= '0;
    end else begin
      for (int unsigned holder = 0; holder < N_HOLDERS; holder++) begin
        if (holder_send[holder]) begin
          watch_q[holder] <= desc_active_q | arrive_onehot;
          lost_q[holder]  <= 1'b0;
          wait_q[holder]  <= '0;
        end else begin
          watch_q[holder] <= watch_q[holder] | arrive_onehot;
          if (|(watch_q[holder] & overwrite_onehot)) lost_q[holder] <= 1'b1;
          if (check_drop && check_holder == HOLDER_W'(holder)) begin
            wait_q[holder] <= check_waits;
          end else begin
            wait_q[holder] <= wait_q[holder] & ~retire;
          end
        end
      end
    end
  end

  for (genvar holder = 0; holder < N_HOLDERS; holder++) begin : g_wait
    assign holder_wait[holder] = |wait_q[holder];
  end

endmodule
