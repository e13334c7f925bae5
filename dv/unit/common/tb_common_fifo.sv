// =============================================================================
// tb_common_fifo.sv : flop FIFO against a queue model
// =============================================================================

module tb_common_fifo #(
    parameter  int unsigned DEPTH  = 4,
    parameter  int unsigned CYCLES = 4000,
    localparam int unsigned WIDTH  = 16,
    localparam int unsigned PTR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done
);

  logic             rst_n;
  logic             push_valid;
  logic             push_ready;
  logic [WIDTH-1:0] push_data;
  logic             pop_valid;
  logic             pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [  PTR_W:0] count;

  sst_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  // ---------------------------------------------------------------------------
  // Model and checks
  // ---------------------------------------------------------------------------
  logic        [WIDTH-1:0] model       [$];
  int unsigned             pushes;
  int unsigned             pops;
  int unsigned             full_cycles;

  task automatic check_cycle();
    if (push_ready !== (model.size() < DEPTH))
      $fatal(1, "fifo DEPTH=%0d: push_ready %b at %0d entries", DEPTH, push_ready, model.size());
    if (pop_valid !== (model.size() > 0))
      $fatal(1, "fifo DEPTH=%0d: pop_valid %b at %0d entries", DEPTH, pop_valid, model.size());
    if (count !== (PTR_W + 1)'(model.size()))
      $fatal(1, "fifo DEPTH=%0d: count %0d, expected %0d", DEPTH, count, model.size());
    if (model.size() > 0 && pop_data !== model[0])
      $fatal(1, "fifo DEPTH=%0d: pop_data %h, expected %h", DEPTH, pop_data, model[0]);
    if (model.size() == DEPTH) full_cycles++;

    if (pop_valid && pop_ready) begin
      void'(model.pop_front());
      pops++;
    end
    if (push_valid && push_ready) begin
      model.push_back(push_data);
      pushes++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Phases lean towards filling, then draining, then balance, so both the
  // full and the empty boundary are crossed often.
  initial begin
    int unsigned push_odds;
    int unsigned pop_odds;

    done        = 1'b0;
    rst_n       = 1'b0;
    push_valid  = 1'b0;
    pop_ready   = 1'b0;
    push_data   = '0;
    pushes      = 0;
    pops        = 0;
    full_cycles = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // reset with entries held, then a push in the first cycle after it
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        model.delete();
        @(negedge clk);
        rst_n = 1'b1;
      end

      case ((cycle / 200) % 3)
        0: begin
          push_odds = 90;
          pop_odds  = 30;
        end
        1: begin
          push_odds = 30;
          pop_odds  = 90;
        end
        default: begin
          push_odds = 60;
          pop_odds  = 60;
        end
      endcase
      push_valid = ($urandom_range(0, 99) < push_odds) || (cycle == CYCLES / 2);
      push_data  = WIDTH'($urandom);
      pop_ready  = ($urandom_range(0, 99) < pop_odds);
      #1;
      check_cycle();
    end

    if (full_cycles == 0 || pops == 0)
      $fatal(1, "fifo DEPTH=%0d: never full or never popped", DEPTH);
    $display("fifo DEPTH=%0d: %0d pushes, %0d pops, full in %0d cycles", DEPTH, pushes, pops,
             full_cycles);
    done = 1'b1;
  end

endmodule
