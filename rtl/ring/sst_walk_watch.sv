// =============================================================================
// sst_walk_watch.sv : walk-epoch watch sets of a node's request holders
// =============================================================================

module sst_walk_watch
  import sst_pkg::*;
#(
    parameter  int unsigned N_HOLDERS = 4,
    localparam int unsigned HOLDER_W  = (N_HOLDERS > 1) ? $clog2(N_HOLDERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // descriptor table of the node
    input logic       [MAX_CORES-1:0] desc_active,
    input logic       [MAX_CORES-1:0] desc_arrive,
    input logic       [MAX_CORES-1:0] desc_overwrite,
    input sst_fence_t                 desc_evict_fence,
    input logic       [MAX_CORES-1:0] retire,

    // requests leaving the holders, and what each request is known to be
    input logic           [N_HOLDERS-1:0] holder_send,
    input sst_cover_key_t [N_HOLDERS-1:0] holder_key,

    // result check; the holder tests coverage against the table itself
    input  logic                 check_valid,
    input  logic [ HOLDER_W-1:0] check_holder,
    input  logic [MAX_CORES-1:0] check_cover,
    input  logic                 check_cover_arriving,
    output logic                 check_drop,

    // a dropped holder re-sends only once this is low
    output logic [N_HOLDERS-1:0] holder_wait
);

  // watch: descriptors active at the send or arrived since. evicted: a
  // watched descriptor was overwritten in the previous cycle. lost: an
  // overwritten watched descriptor may cover the request.
  logic [N_HOLDERS-1:0][MAX_CORES-1:0] watch_q;
  logic [N_HOLDERS-1:0]                evicted_q;
  logic [N_HOLDERS-1:0]                lost_q;
  logic [N_HOLDERS-1:0][MAX_CORES-1:0] wait_q;
  logic [N_HOLDERS-1:0]                watched_overwrite;
  logic [N_HOLDERS-1:0]                evict_cover;
  logic [MAX_CORES-1:0]                check_watch;
  logic [MAX_CORES-1:0]                check_hits;
  logic [MAX_CORES-1:0]                check_waits;

  // The result is not known when the descriptor goes, so the replaced one is
  // tested against the request key, which is at least as wide.
  for (genvar holder = 0; holder < N_HOLDERS; holder++) begin : g_evict
    assign watched_overwrite[holder] = |(watch_q[holder] & desc_overwrite);
    assign evict_cover[holder] = evicted_q[holder] && sst_fence_covers(
        desc_evict_fence, holder_key[holder]
    );
  end

  assign check_watch = watch_q[check_holder];
  assign check_hits  = (check_watch & check_cover) | (check_cover_arriving ? desc_arrive : '0);
  assign check_drop  = check_valid && (lost_q[check_holder] || evict_cover[check_holder] || (|check_hits));

  // A watched descriptor that has retired can be overwritten in the check
  // cycle, so the wait set takes the active watched covers and the arriving
  // cover only, never a watch bit of the arriving issuer.
  assign check_waits = ((check_watch & check_cover & desc_active)
                        | (check_cover_arriving ? desc_arrive : '0)) & ~retire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= '0;
      lost_q  <= '0;
      wait_q  <= '0;
    end else begin
      for (int unsigned holder = 0; holder < N_HOLDERS; holder++) begin
        if (holder_send[holder]) begin
          watch_q[holder] <= desc_active | desc_arrive;
          lost_q[holder]  <= 1'b0;
          wait_q[holder]  <= '0;
        end else begin
          watch_q[holder] <= watch_q[holder] | desc_arrive;
          if (evict_cover[holder]) lost_q[holder] <= 1'b1;
          if (check_drop && check_holder == HOLDER_W'(holder)) begin
            wait_q[holder] <= check_waits;
          end else begin
            wait_q[holder] <= wait_q[holder] & ~retire;
          end
        end
      end
    end
  end

  // A send in the overwrite cycle starts a request that never watched the
  // replaced descriptor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) evicted_q <= '0;
    else evicted_q <= watched_overwrite & ~holder_send;
  end

  for (genvar holder = 0; holder < N_HOLDERS; holder++) begin : g_wait
    assign holder_wait[holder] = |wait_q[holder];
  end

endmodule
