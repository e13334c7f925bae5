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
    input logic               [PTE_W-1:0] axi_ctx_rd_data,
    input logic                           axi_ctx_rd_error,
    input logic                           axi_ctx_wr_valid,
    input sst_mem_wr_status_e             axi_ctx_wr_status,

    output sst_ctx_state_e ctx_state,
    output logic           ctx_marked,
    output sst_walk_ctx_t  ctx_walk,
    output sst_walk_land_t ctx_land
);

  sst_ctx_state_e state_q;
  logic           marked_q;
  sst_walk_ctx_t  walk_q;
  sst_walk_land_t land_q;
  logic           landed;

  // A response for a context that is not waiting is dropped. Only a read
  // issued before a reset can cause one, and the system resets memory with us.
  assign landed = (state_q == CTX_WAIT) && (axi_ctx_rd_valid || axi_ctx_wr_valid);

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
        CTX_WAIT:  if (landed) state_q <= CTX_READY;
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
  always_ff @(posedge clk) begin
    if (landed && axi_ctx_rd_valid) begin
      land_q.rd_data  <= axi_ctx_rd_data;
      land_q.rd_error <= axi_ctx_rd_error;
    end
    if (landed && axi_ctx_wr_valid) begin
      land_q.wr_status <= axi_ctx_wr_status;
    end
  end

  assign ctx_state  = state_q;
  assign ctx_marked = marked_q;
  assign ctx_walk   = walk_q;
  assign ctx_land   = land_q;

endmodule
