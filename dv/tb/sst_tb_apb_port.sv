// =============================================================================
// sst_tb_apb_port.sv : APB4 master model for the register port
// =============================================================================

module sst_tb_apb_port #(
  parameter int unsigned WAIT_LIMIT = 64
) (
  input  logic        clk,
  input  logic        rst_n,
  output logic        psel,
  output logic        penable,
  output logic        pwrite,
  output logic [11:0] paddr,
  output logic [31:0] pwdata,
  output logic [3:0]  pstrb,
  output logic [2:0]  pprot,
  input  logic [31:0] prdata,
  input  logic        pready,
  input  logic        pslverr
);

  import sst_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    logic [2:0]  prot;
  } apb_request_t;

  typedef struct {
    logic [31:0] rdata;
    bit          slverr;
    bit          aborted;
    int unsigned wait_states;
    longint      setup_cycle;
    longint      done_cycle;
  } apb_result_t;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  // Bookkeeping starts known, because the first reset would otherwise answer
  // a transfer that was never issued.
  apb_request_t queue [$];
  apb_result_t  results [longint];
  longint       issued      = 0;
  longint       finished    = 0;
  longint       current     = 0;
  apb_state_e   state       = APB_IDLE;
  int unsigned  waited      = 0;
  longint       setup_cycle = 0;

  function automatic longint now();
    return (env != null) ? env.cycle : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Test interface
  // ---------------------------------------------------------------------------
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata, input logic [3:0] strb,
                          input logic [2:0] prot, output logic [31:0] rdata, output bit slverr, output bit aborted,
                          output int unsigned wait_states, output longint setup_at, output longint done_at);
    longint      ticket;
    apb_result_t result;
    ticket = issued++;
    queue.push_back('{write: write, addr: addr, wdata: wdata, strb: strb, prot: prot});
    while (!results.exists(ticket)) @(negedge clk);
    result = results[ticket];
    results.delete(ticket);
    rdata       = result.rdata;
    slverr      = result.slverr;
    aborted     = result.aborted;
    wait_states = result.wait_states;
    setup_at    = result.setup_cycle;
    done_at     = result.done_cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Bus engine
  // ---------------------------------------------------------------------------
  function automatic void drive_setup(apb_request_t request);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= request.write;
    paddr   <= request.addr;
    pwdata  <= request.wdata;
    pstrb   <= request.strb;
    pprot   <= request.prot;
  endfunction

  // An aborted transfer is answered at once, so a test never waits on a reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (state != APB_IDLE) begin
        results[current] = '{rdata: 'x, slverr: 1'b0, aborted: 1'b1, wait_states: waited,
                              setup_cycle: setup_cycle, done_cycle: now()};
        finished++;
      end
      state   = APB_IDLE;
      psel    <= 1'b0;
      penable <= 1'b0;
      pwrite  <= 1'b0;
      paddr   <= '0;
      pwdata  <= '0;
      pstrb   <= '0;
      pprot   <= '0;
    end else begin
      case (state)
        APB_SETUP: begin
          penable <= 1'b1;
          state = APB_ACCESS;
        end
        APB_ACCESS: begin
          if (pready) begin
            if ($isunknown(pslverr) || (!pwrite && $isunknown(prdata)))
              env.error($sformatf("apb: unknown %s at %h", $isunknown(pslverr) ? "pslverr" : "prdata", paddr));
            results[current] = '{rdata: prdata, slverr: pslverr, aborted: 1'b0, wait_states: waited,
                                  setup_cycle: setup_cycle, done_cycle: now()};
            finished++;
            state   = APB_IDLE;
            psel    <= 1'b0;
            penable <= 1'b0;
          end else if (++waited > WAIT_LIMIT) begin
            env.error($sformatf("apb: no pready within %0d cycles at %h", WAIT_LIMIT, paddr));
            results[current] = '{rdata: 'x, slverr: 1'b1, aborted: 1'b1, wait_states: waited,
                                  setup_cycle: setup_cycle, done_cycle: now()};
            finished++;
            state   = APB_IDLE;
            psel    <= 1'b0;
            penable <= 1'b0;
          end
        end
        default: ;
      endcase

      // A new setup follows a completed transfer without an idle cycle
      if (state == APB_IDLE && queue.size() != 0) begin
        current     = finished;
        waited      = 0;
        setup_cycle = now();
        drive_setup(queue.pop_front());
        state = APB_SETUP;
      end
    end
  end

endmodule
