// =============================================================================
// sst_ram_1r1w_model.sv : behavioural model of the 1R1W macro
// =============================================================================

module sst_ram_1r1w_model #(
  parameter int unsigned  DEPTH  = 128,
  parameter int unsigned  WIDTH  = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              read_enable,
  input  logic [ADDR_W-1:0] read_addr,
  output logic [WIDTH-1:0]  read_data,
  input  logic              write_enable,
  input  logic [ADDR_W-1:0] write_addr,
  input  logic [WIDTH-1:0]  write_data,
  input  logic [WIDTH-1:0]  write_mask
);

  logic [WIDTH-1:0] memory_q [DEPTH];
  logic [WIDTH-1:0] read_data_q;

  // The read samples the row before this edge's write, so a same-row read
  // returns the old row whatever the mask.
  always_ff @(posedge clk) begin
    if (read_enable) read_data_q <= memory_q[read_addr];
    if (write_enable) begin
      memory_q[write_addr] <= (memory_q[write_addr] & ~write_mask) | (write_data & write_mask);
    end
  end

  assign read_data = read_data_q;

endmodule
