// =============================================================================
// sst_ram_macro_32x46.sv : simulation model of the fakeregfile_32x46 macro
// =============================================================================

// Ports follow the Liberty pin list. Enables are active high and a set mask
// bit writes its data bit. A read of the address written on the same edge
// returns the old word.
//
// The module carries the macro's own name, so it differs from the file name.
/* verilator lint_off DECLFILENAME */
module fakeregfile_32x46 (
  input  logic        rclk,
  input  logic        wclk,
  input  logic        ren_in,
  input  logic        wen_in,
  input  logic [4:0]  raddr_in,
  input  logic [4:0]  waddr_in,
  input  logic [45:0] wdata_in,
  input  logic [45:0] wmask_in,
  output logic [45:0] rdata_out
);

  logic [45:0] memory_q [32];

  always_ff @(posedge wclk) begin
    if (wen_in) memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= memory_q[raddr_in];
  end

endmodule
/* verilator lint_on DECLFILENAME */
