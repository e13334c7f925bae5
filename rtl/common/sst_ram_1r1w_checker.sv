// =============================================================================
// sst_ram_1r1w_checker.sv : read contract of the RAM wrapper
// =============================================================================

// A shadow copy of the array is kept from the write port, with a known bit
// per stored bit, because the array starts with arbitrary contents. Every
// read must return the shadow row as it stood before the edge that wrote it.
//
// The checker has no reset, so its own known bits and read flag start from
// an initial block, which only simulation runs.
module sst_ram_1r1w_checker #(
  parameter int unsigned  DEPTH  = 128,
  parameter int unsigned  WIDTH  = 64,
  parameter int unsigned  MASK_W = WIDTH,
  localparam int unsigned ADDR_W = $clog2(DEPTH),
  localparam int unsigned UNITS  = WIDTH / MASK_W
) (
  input logic              clk,
  input logic              read_enable,
  input logic [ADDR_W-1:0] read_addr,
  input logic [WIDTH-1:0]  read_data,
  input logic              write_enable,
  input logic [ADDR_W-1:0] write_addr,
  input logic [WIDTH-1:0]  write_data,
  input logic [UNITS-1:0]  write_mask
);

  // ---------------------------------------------------------------------------
  // Shadow array
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] shadow   [DEPTH];
  logic [WIDTH-1:0] known    [DEPTH];
  logic             read_done;
  logic             same_row;
  logic [WIDTH-1:0] expect_data;
  logic [WIDTH-1:0] expect_known;
  logic [WIDTH-1:0] bit_mask;

  always_comb begin
    for (int unsigned unit = 0; unit < UNITS; unit++) begin
      bit_mask[unit*MASK_W+:MASK_W] = {MASK_W{write_mask[unit]}};
    end
  end

  initial begin
    read_done = 1'b0;
    same_row  = 1'b0;
    for (int unsigned row = 0; row < DEPTH; row++) known[row] = '0;
  end

  always @(posedge clk) begin
    read_done <= read_enable;
    same_row  <= read_enable && write_enable && (read_addr == write_addr);
    if (read_enable) begin
      expect_data  <= shadow[read_addr];
      expect_known <= known[read_addr];
    end
    if (write_enable) begin
      shadow[write_addr] <= (shadow[write_addr] & ~bit_mask) | (write_data & bit_mask);
      known[write_addr]  <= known[write_addr] | bit_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  a_read_data :
  assert property (@(posedge clk) read_done && !same_row |-> ((read_data ^ expect_data) & expect_known) == '0)
  else $error("read returned data other than the stored row");

  a_same_row_read_old :
  assert property (@(posedge clk) same_row |-> ((read_data ^ expect_data) & expect_known) == '0)
  else $error("read of the row written in its cycle did not return the old row");

  c_same_row_read :
  cover property (@(posedge clk) same_row);

endmodule

bind sst_ram_1r1w sst_ram_1r1w_checker #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .MASK_W(MASK_W)
) u_checker (
    .clk         (clk),
    .read_enable (read_enable),
    .read_addr   (read_addr),
    .read_data   (read_data),
    .write_enable(write_enable),
    .write_addr  (write_addr),
    .write_data  (write_data),
    .write_mask  (write_mask)
);
