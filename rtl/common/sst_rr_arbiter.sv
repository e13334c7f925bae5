// =============================================================================
// sst_rr_arbiter.sv : round-robin arbiter with one-hot grant
// =============================================================================

module sst_rr_arbiter #(
  parameter int unsigned N = 4
) (
  input  logic         clk,
  input  logic         rst_n,
  input  logic [N-1:0] request,
  input  logic         advance,
  output logic [N-1:0] grant,
  output logic         grant_valid
);

  // mask holds the requesters after the last winner
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_request = request & mask_q;

  // lowest set bit of each candidate vector
  assign masked_grant = masked_request & ~(masked_request - 1'b1);
  assign plain_grant  = request & ~(request - 1'b1);

  assign grant       = (|masked_request) ? masked_grant : plain_grant;
  assign grant_valid = |request;

  // winner and everyone below it go to the back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && grant_valid) begin
      mask_q <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
