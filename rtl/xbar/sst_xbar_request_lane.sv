// =============================================================================
// sst_xbar_request_lane.sv : slice request arbiter and payload select
// =============================================================================

module sst_xbar_request_lane
  import sst_pkg::*;
#(
    parameter  int unsigned N_L1     = 32,
    localparam int unsigned GROUP    = 8,
    localparam int unsigned N_GROUPS = (N_L1 + GROUP - 1) / GROUP,
    localparam int unsigned N_PADDED = N_GROUPS * GROUP
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic        [N_L1-1:0] request,
    input  sst_l2_req_t [N_L1-1:0] request_data,
    output logic        [N_L1-1:0] grant,
    output logic                   grant_valid,
    output sst_l2_req_t            winner
);

  // mask holds the requesters after the last winner
  logic        [    N_L1-1:0] mask_q;

  logic        [N_PADDED-1:0] padded_request;
  logic        [N_PADDED-1:0] padded_mask;
  sst_l2_req_t [N_PADDED-1:0] padded_data;
  logic        [N_PADDED-1:0] local_grant;
  logic        [N_GROUPS-1:0] group_masked;
  logic        [N_GROUPS-1:0] group_any;
  logic        [N_GROUPS-1:0] group_grant;
  sst_l2_req_t [N_GROUPS-1:0] group_winner;
  logic        [N_GROUPS-1:0] group_through;
  logic        [    N_L1-1:0] mask_next;

  for (genvar index = 0; index < N_PADDED; index++) begin : g_pad
    if (index < N_L1) begin : g_port
      assign padded_request[index] = request[index];
      assign padded_mask[index]    = mask_q[index];
      assign padded_data[index]    = request_data[index];
    end else begin : g_spare
      assign padded_request[index] = 1'b0;
      assign padded_mask[index]    = 1'b0;
      assign padded_data[index]    = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Group arbitration
  // ---------------------------------------------------------------------------
  // The round robin is split into groups of GROUP requesters, and each group
  // picks its own winner in the rotated order at the same time as the groups
  // are compared. The result equals one flat round robin over every L1, but
  // the payload select starts from the local winner without waiting for the
  // full 32-wide search.
  for (genvar group = 0; group < N_GROUPS; group++) begin : g_group
    logic [GROUP-1:0] member_request;
    logic [GROUP-1:0] member_masked;

    assign member_request      = padded_request[group*GROUP+:GROUP];
    assign member_masked       = member_request & padded_mask[group*GROUP+:GROUP];
    assign group_masked[group] = |member_masked;
    assign group_any[group]    = |member_request;

    for (genvar member = 0; member < GROUP; member++) begin : g_member
      localparam int unsigned INDEX = group * GROUP + member;
      localparam logic [GROUP-1:0] AHEAD = GROUP'((1 << member) - 1);

      logic masked_ahead;
      logic plain_ahead;

      assign masked_ahead = |(member_masked & AHEAD);
      assign plain_ahead = |(member_request & AHEAD);

      assign local_grant[INDEX] = padded_mask[INDEX] ?
          member_request[member] && !masked_ahead :
          member_request[member] && !group_masked[group] && !plain_ahead;
    end

    always_comb begin
      group_winner[group] = '0;
      for (int unsigned member = 0; member < GROUP; member++) begin
        if (local_grant[group*GROUP+member]) begin
          group_winner[group] = group_winner[group] | padded_data[group*GROUP+member];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group select
  // ---------------------------------------------------------------------------
  for (genvar group = 0; group < N_GROUPS; group++) begin : g_group_grant
    localparam logic [N_GROUPS-1:0] AHEAD = N_GROUPS'((1 << group) - 1);

    assign group_grant[group] = group_masked[group] ?
        !(|(group_masked & AHEAD)) :
        group_any[group] && !(|group_masked) && !(|(group_any & AHEAD));
  end

  for (genvar index = 0; index < N_L1; index++) begin : g_grant
    assign grant[index] = local_grant[index] && group_grant[index/GROUP];
  end

  assign grant_valid = |request;

  always_comb begin
    winner = '0;
    for (int unsigned group = 0; group < N_GROUPS; group++) begin
      if (group_grant[group]) winner = winner | group_winner[group];
    end
  end

  // ---------------------------------------------------------------------------
  // Round-robin state
  // ---------------------------------------------------------------------------
  // The slice registers every request it is shown, so every grant moves the
  // winner and everyone below it to the back. The next mask is built per group
  // and per member, not as one grant - 1 over every L1, because the final
  // borrow of that chain is the inverted request OR and ABC built grant_valid on it.
  assign group_through = group_grant | (group_grant - 1'b1);

  for (genvar group = 0; group < N_GROUPS; group++) begin : g_mask
    localparam int unsigned FIRST = group * GROUP;
    localparam int unsigned MEMBERS = (N_L1 - FIRST < GROUP) ? N_L1 - FIRST : GROUP;

    logic [MEMBERS-1:0] member_grant;
    logic [MEMBERS-1:0] member_through;

    assign member_grant = local_grant[FIRST+:MEMBERS];
    assign member_through = member_grant | (member_grant - 1'b1);
    assign mask_next[FIRST+:MEMBERS] = group_grant[group] ?
        ~member_through : {MEMBERS{!group_through[group]}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (grant_valid) begin
      mask_q <= mask_next;
    end
  end

endmodule
