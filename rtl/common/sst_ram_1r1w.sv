// =============================================================================
// sst_ram_1r1w.sv : one-read one-write register-file wrapper
// =============================================================================

// Read data appears the cycle after the read address. A read of the address
// written in the same cycle returns the old contents, as the register-file
// macros do, so callers must forward a same-cycle fill themselves.
module sst_ram_1r1w #(
  parameter int unsigned DEPTH  = 128,
  parameter int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              read_enable,
  input  logic [ADDR_W-1:0] read_addr,
  output logic [WIDTH-1:0]  read_data,
  input  logic              write_enable,
  input  logic [ADDR_W-1:0] write_addr,
  input  logic [WIDTH-1:0]  write_data
);

  sst_ram_1r1w_model #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
  ) u_model (
    .clk          (clk),
    .read_enable  (read_enable),
    .read_addr    (read_addr),
    .read_data    (read_data),
    .write_enable (write_enable),
    .write_addr   (write_addr),
    .write_data   (write_data)
  );

endmodule
