// =============================================================================
// sst_fifo.sv : flop-based synchronous FIFO
// =============================================================================

module sst_fifo #(
  parameter int unsigned DEPTH = 4,
  parameter int unsigned WIDTH = 8,
  localparam int unsigned PTR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push_valid,
  output logic             push_ready,
  input  logic [WIDTH-1:0] push_data,
  output logic             pop_valid,
  input  logic             pop_ready,
  output logic [WIDTH-1:0] pop_data,
  output logic [PTR_W:0]   count
);

  logic [WIDTH-1:0] storage_q [DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W:0]   count_q;
  logic             push;
  logic             pop;

  assign push_ready = (count_q != (PTR_W + 1)'(DEPTH));
  assign pop_valid  = (count_q != '0);
  assign push       = push_valid && push_ready;
  assign pop        = pop_valid && pop_ready;
  assign pop_data   = storage_q[read_ptr_q];
  assign count      = count_q;

  // pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      if (pop)  read_ptr_q  <= (read_ptr_q  == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      if (push != pop) count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // payload, no reset needed
  always_ff @(posedge clk) begin
    if (push) storage_q[write_ptr_q] <= push_data;
  end

endmodule
