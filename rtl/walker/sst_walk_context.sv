// =============================================================================
// sst_walk_context.sv : one walk context and its landing register
// =============================================================================

module sst_walk_context
  import sst_pkg::*;
  import sst_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation
    input logic          pool_ctx_alloc,
    input sst_walk_req_t pool_ctx_alloc_req,
    input logic          pool_ctx_mark,

    // step pipeline
    input logic           sched_ctx_select,
    input logic           step_ctx_wb_valid,
    input sst_walk_ctx_t  step_ctx_wb,
    input sst_ctx_state_e step_ctx_wb_state,

    // memory
    input logic                           issue_ctx_grant,
    input logic                           axi_ctx_rd_valid,
    input logic                           axi_ctx_rd_bank,
    input logic               [PTE_W-1:0] axi_ctx_rd_data,
    input logic                           axi_ctx_rd_error,
    input logic                           axi_ctx_wr_valid,
    input sst_mem_wr_status_e             axi_ctx_wr_status,
    input logic                           axi_ctx_wr_withdrawn,

    output sst_ctx_state_e       ctx_state,
    output logic                 ctx_marked,
    output logic                 ctx_bank,
    output logic           [1:0] ctx_draining,
    output sst_walk_ctx_t        ctx_walk,
    output sst_walk_land_t       ctx_land
);

  sst_ctx_state_e       state_q;
  logic                 marked_q;
  logic                 bank_q;
  logic           [1:0] draining_q;
  sst_walk_ctx_t        walk_q;
  sst_walk_land_t       land_q;
  logic                 rd_landed;
  logic                 wr_landed;
  logic                 landed;
  logic                 drain_start;
  logic                 waiting_read;

  // A read for the other bank, or for a context that no longer waits, is a
  // drained read and is discarded. A write is always awaited.
  assign rd_landed    = (state_q == CTX_WAIT) && axi_ctx_rd_valid && (axi_ctx_rd_bank == bank_q);
  assign wr_landed    = (state_q == CTX_WAIT) && (axi_ctx_wr_valid || axi_ctx_wr_withdrawn);
  assign landed       = rd_landed || wr_landed;
  assign waiting_read = (walk_q.mem_op != MEM_WRITE_EXCL);

  // A marked walk that waits on a read gives up the read and returns dropped
  // at its next step, so a slow memory never holds a walker past a shootdown.
  assign drain_start  = (state_q == CTX_WAIT) && marked_q && waiting_read && !landed;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CTX_FREE;
    end else begin
      case (state_q)
        CTX_FREE:  if (pool_ctx_alloc) state_q <= CTX_READY;
        CTX_READY: if (sched_ctx_select) state_q <= CTX_STEP;
        CTX_STEP:  if (step_ctx_wb_valid) state_q <= step_ctx_wb_state;
        CTX_ISSUE: begin
          if (issue_ctx_grant) state_q <= CTX_WAIT;
          else if (sched_ctx_select) state_q <= CTX_STEP;
        end
        CTX_WAIT:  if (landed || drain_start) state_q <= CTX_READY;
        default:   state_q <= CTX_FREE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Invalidation mark
  // ---------------------------------------------------------------------------
  // A walk accepted in the cycle a covering message arrives is marked with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q <= 1'b0;
    end else if (state_q == CTX_FREE) begin
      marked_q <= pool_ctx_alloc && pool_ctx_mark;
    end else if (pool_ctx_mark) begin
      marked_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI ID bank
  // ---------------------------------------------------------------------------
  // A new walk keeps the bank of the last one unless that bank is draining.
  // The pool allocates only while one bank is free of drains.
  logic [1:0] drain_clear;

  assign drain_clear[0] = axi_ctx_rd_valid && !axi_ctx_rd_bank && !rd_landed;
  assign drain_clear[1] = axi_ctx_rd_valid && axi_ctx_rd_bank && !rd_landed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q     <= 1'b0;
      draining_q <= '0;
    end else begin
      if (pool_ctx_alloc && (state_q == CTX_FREE)) bank_q <= bank_q ^ draining_q[bank_q];
      draining_q[0] <= (draining_q[0] && !drain_clear[0]) || (drain_start && !bank_q);
      draining_q[1] <= (draining_q[1] && !drain_clear[1]) || (drain_start && bank_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Walk registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (pool_ctx_alloc && (state_q == CTX_FREE)) begin
      walk_q      <= '0;
      walk_q.req  <= pool_ctx_alloc_req;
      walk_q.step <= STEP_START;
    end else if (step_ctx_wb_valid && (state_q == CTX_STEP)) begin
      walk_q <= step_ctx_wb;
    end
  end

  // ---------------------------------------------------------------------------
  // Landing register
  // ---------------------------------------------------------------------------
  // Only a marked walk has its write withdrawn, and it drops at its next
  // step, so the status given for a withdrawal is never used.
  always_ff @(posedge clk) begin
    if (rd_landed) begin
      land_q.rd_data  <= axi_ctx_rd_data;
      land_q.rd_error <= axi_ctx_rd_error;
    end
    if (wr_landed) begin
      land_q.wr_status <= axi_ctx_wr_withdrawn ? MEM_WR_EXCL_FAIL : axi_ctx_wr_status;
    end
  end

  assign ctx_state    = state_q;
  assign ctx_marked   = marked_q;
  assign ctx_bank     = bank_q;
  assign ctx_draining = draining_q;
  assign ctx_walk     = walk_q;
  assign ctx_land     = land_q;

endmodule
