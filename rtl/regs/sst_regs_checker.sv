// =============================================================================
// sst_regs_checker.sv : APB protocol and fault log assertions
// =============================================================================

// The reset is sampled by assertions as well as used as a flop reset, which is
// harmless in a checker.
/* verilator lint_off SYNCASYNCNET */
module sst_regs_checker
  import sst_pkg::*;
#(
    parameter int unsigned N_CORES   = 16,
    parameter int unsigned LOG_DEPTH = 8,
    parameter int unsigned COUNT_W   = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_apb_psel,
    input logic                              s_apb_penable,
    input logic                              s_apb_pwrite,
    input logic [       11:0]                s_apb_paddr,
    input logic [       31:0]                s_apb_pwdata,
    input logic [        3:0]                s_apb_pstrb,
    input logic [        2:0]                s_apb_pprot,
    input logic                              s_apb_pready,
    input logic                              s_apb_pslverr,
    input logic [N_CORES-1:0][MAX_CORES-1:0] regs_ring_dest,
    input logic                              log_push_valid,
    input logic                              log_push_ready,
    input logic                              log_pop_valid,
    input logic                              log_pop_ready,
    input logic [COUNT_W-1:0]                log_count,
    input logic                              log_dropped,
    input logic [       15:0]                overflow_count
);

  logic log_push;
  logic log_pop;

  assign log_push = log_push_valid && log_push_ready;
  assign log_pop  = log_pop_valid && log_pop_ready;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);
  a_pready_low_on_release :
  assert property (@(posedge clk) $rose(rst_n) |-> !s_apb_pready);

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  a_penable_needs_psel :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel);

  a_access_follows_setup :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_request_stable_while_waiting :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    s_apb_psel && s_apb_penable && !s_apb_pready
    |=> s_apb_psel && s_apb_penable && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pstrb
  ) && $stable(
      s_apb_pprot
  ) && (!s_apb_pwrite || $stable(
      s_apb_pwdata
  )));

  a_read_strobes_zero :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    s_apb_psel && !s_apb_pwrite |-> s_apb_pstrb == '0);

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  a_pready_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> s_apb_psel && s_apb_penable);

  a_one_wait_state :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    s_apb_psel && !s_apb_penable |=> !s_apb_pready ##1 s_apb_pready);

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready);

  // ---------------------------------------------------------------------------
  // Fault log
  // ---------------------------------------------------------------------------
  a_log_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= COUNT_W'(LOG_DEPTH));

  a_log_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) log_push |-> log_count < COUNT_W'(LOG_DEPTH));

  a_log_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop |-> log_count != '0);

  a_log_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> log_count == $past(
      log_count
  ) + COUNT_W'($past(
      log_push
  )) - COUNT_W'($past(
      log_pop
  )));

  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) log_dropped |-> log_count == COUNT_W'(LOG_DEPTH));

  a_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n) log_dropped |=> overflow_count != '0);

  // ---------------------------------------------------------------------------
  // Domains
  // ---------------------------------------------------------------------------
  for (genvar issuer = 0; issuer < N_CORES; issuer++) begin : g_issuer
    a_issuer_in_own_domain :
    assert property (@(posedge clk) disable iff (!rst_n) regs_ring_dest[issuer][issuer]);

    for (genvar core = 0; core < MAX_CORES; core++) begin : g_core
      if (core < N_CORES) begin : g_present
        a_domain_symmetric :
        assert property (
          @(posedge clk) disable iff (!rst_n)
          regs_ring_dest[issuer][core] == regs_ring_dest[core][issuer]);
      end else begin : g_absent
        a_absent_core_unreached :
        assert property (@(posedge clk) disable iff (!rst_n) !regs_ring_dest[issuer][core]);
      end
    end
  end

endmodule

bind sst_regs sst_regs_checker #(
    .N_CORES  (N_CORES),
    .LOG_DEPTH(LOG_DEPTH),
    .COUNT_W  (LOG_COUNT_W)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_pstrb   (s_apb_pstrb),
    .s_apb_pprot   (s_apb_pprot),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .regs_ring_dest(regs_ring_dest),
    .log_push_valid(log_in_valid_q),
    .log_push_ready(log_push_ready),
    .log_pop_valid (log_pop_valid),
    .log_pop_ready (log_pop),
    .log_count     (log_count),
    .log_dropped   (log_dropped),
    .overflow_count(overflow_q)
);
