// =============================================================================
// sst_l1_miss_drain.sv : L1 landed-response drain and completion
// =============================================================================

module sst_l1_miss_drain
  import sst_pkg::*;
#(
    parameter  int unsigned N_ENTRIES  = L1_ENTRIES,
    localparam int unsigned L1_INDEX_W = $clog2(N_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic ad_enable,

    // miss entries
    input logic        [L1_MISS-1:0]                 entry_landed,
    input sst_result_t [L1_MISS-1:0]                 entry_result,
    input logic        [L1_MISS-1:0][     VPN_W-1:0] entry_vpn,
    input sst_ctx_t    [L1_MISS-1:0]                 entry_ctx,
    input sst_attr_t   [L1_MISS-1:0]                 entry_send_attr,
    input logic        [L1_MISS-1:0][    N_TAGS-1:0] entry_waiters,
    input logic        [L1_MISS-1:0]                 entry_replace,
    input logic        [L1_MISS-1:0][L1_INDEX_W-1:0] entry_hit_index,
    input sst_attr_t   [ N_TAGS-1:0]                 tag_attr,

    // request joining in the drain cycle
    input logic               stage1_miss,
    input logic [L1_MISS-1:0] stage1_match_predicted,
    input logic [ N_TAGS-1:0] stage1_tag_bit,

    // drain decision
    output logic      [L1_MISS-1:0] drain_grant,
    output logic                    drain_valid,
    output logic                    drain_drop,
    output logic      [ N_TAGS-1:0] drain_remaining,
    output sst_attr_t               drain_resend_attr,
    output logic                    drain_cpl_valid,

    // completion
    output logic            l1_core_cpl_valid,
    output sst_completion_t l1_core_cpl,

    // array fill
    output logic                       fill_valid,
    output logic                       fill_replace,
    output logic      [L1_INDEX_W-1:0] fill_index,
    output logic      [     VPN_W-1:0] fill_vpn,
    output sst_ctx_t                   fill_ctx,
    output sst_leaf_t                  fill_leaf,

    // walk epochs
    input  logic                           ring_msg_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the fence is tested here, the table records the message
    input  sst_inval_msg_t                 ring_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [MAX_CORES-1:0] ring_retire,
    input  logic           [MAX_CORES-1:0] desc_active,
    input  sst_fence_t     [MAX_CORES-1:0] desc_fence,
    input  logic           [MAX_CORES-1:0] desc_arrive,
    input  logic           [MAX_CORES-1:0] desc_overwrite,
    input  sst_fence_t                     desc_evict_fence,
    input  logic           [  L1_MISS-1:0] holder_send,
    output logic           [  L1_MISS-1:0] holder_wait
);

  function automatic logic [MISS_ID_W-1:0] index_of(logic [L1_MISS-1:0] onehot);
    logic [MISS_ID_W-1:0] index;
    index = '0;
    for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
      if (onehot[entry]) index = index | MISS_ID_W'(entry);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Drain select
  // ---------------------------------------------------------------------------
  logic            [MISS_ID_W-1:0] drain_index;
  sst_result_t                     drain_result;
  sst_ctx_t                        drain_ctx;
  sst_ctx_t                        drain_host_ctx;
  logic            [   N_TAGS-1:0] drain_waiters;
  logic            [   N_TAGS-1:0] drain_complete;
  logic                            drain_final_guest_fault;
  logic                            drain_ad_write_denied;
  logic                            drain_sent_g_pbmte;
  logic            [   N_TAGS-1:0] drain_other_enable;
  sst_completion_t                 drain_cpl;
  logic            [   N_TAGS-1:0] drain_stay;
  logic            [   N_TAGS-1:0] drain_resend_tag;

  sst_rr_arbiter #(
      .N(L1_MISS)
  ) u_drain_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (entry_landed),
      .advance    (1'b1),
      .grant      (drain_grant),
      .grant_valid(drain_valid)
  );

  assign drain_index = index_of(drain_grant);
  assign drain_result = entry_result[drain_index];
  assign drain_ctx = entry_ctx[drain_index];

  // A miss that joins the entry in the drain cycle, slow or plain, is drained
  // with the others, so that it is not sent to the slice again.
  assign drain_waiters = entry_waiters[drain_index]
                       | ((stage1_miss && stage1_match_predicted[drain_index]) ? stage1_tag_bit : '0);

  // same context with the G stage taken out, for the VS-only verdict
  always_comb begin
    drain_host_ctx      = drain_ctx;
    drain_host_ctx.virt = 1'b0;
  end

  assign drain_final_guest_fault = drain_result.fault == FAULT_GUEST_PAGE
                                && !drain_result.fault_implicit
                                && drain_ctx.s1_mode != MODE_BARE;

  assign drain_ad_write_denied = drain_result.fault == FAULT_GUEST_PAGE
                              && drain_result.fault_implicit
                              && drain_result.ad_write_checked;

  assign drain_sent_g_pbmte = sst_g_pbmte(entry_send_attr[drain_index], drain_ctx);

  // ---------------------------------------------------------------------------
  // Waiter verdicts
  // ---------------------------------------------------------------------------
  always_comb begin
    drain_cpl       = '0;
    drain_cpl.ppn   = drain_result.leaf.ppn;
    drain_cpl.level = drain_result.leaf.level;
    drain_cpl.napot = drain_result.leaf.napot;
    drain_complete     = '0;
    drain_stay         = '0;
    drain_other_enable = '0;
    if (drain_result.fault != FAULT_NONE) begin
      drain_cpl.fault_gpa      = drain_result.fault_gpa;
      drain_cpl.fault_implicit = drain_result.fault_implicit;
    end else begin
      drain_cpl.fault_gpa      = {drain_result.leaf.gppn, OFFSET_W'(0)};
      drain_cpl.fault_implicit = 1'b0;
      drain_cpl.mem_type       = sst_mem_type(drain_result.leaf);
    end
    for (int unsigned tag = 0; tag < N_TAGS; tag++) begin
      sst_fault_e verdict;
      logic       s1_denied;
      logic       s1_ad_missing;
      logic       g_pbmte;
      logic       stay;
      s1_denied = sst_check_access(tag_attr[tag], drain_host_ctx, drain_result.leaf) != FAULT_NONE;
      s1_ad_missing = !sst_ad_ok(tag_attr[tag].access, drain_host_ctx, drain_result.leaf);
      g_pbmte = sst_g_pbmte(tag_attr[tag], drain_ctx);
      stay = 1'b0;

      // A waiter whose G-stage enable differs from the walk's is sent again
      // with its own, wherever the walk's table pages could answer otherwise
      // for it: a clear enable after any fault or past a flagged table page,
      // a set enable after an implicit guest-page fault.
      drain_other_enable[tag] = (g_pbmte != drain_sent_g_pbmte) && (g_pbmte
          ? drain_result.fault == FAULT_GUEST_PAGE && drain_result.fault_implicit
          : drain_result.fault != FAULT_NONE || drain_result.leaf.table_pbmt);

      // A waiter that needs the VS-stage A/D write is answered by the G-stage
      // check of that write, which comes after its first-stage check and
      // before the final GPA is translated. When the walk did not make that
      // check, or the waiter needs the final translation that the walk did
      // not make, the waiter is sent again with its own access. With hardware
      // updates off in the drain cycle, the missing bit is a page fault.
      if (drain_result.fault != FAULT_NONE) begin
        verdict = drain_result.fault;
        if (drain_ad_write_denied || drain_final_guest_fault) begin
          if (s1_denied || (!ad_enable && s1_ad_missing)) verdict = FAULT_PAGE;
          else if (drain_ad_write_denied) stay = !s1_ad_missing;
          else stay = ad_enable && s1_ad_missing && !drain_result.ad_write_checked;
        end
      end else begin
        verdict = sst_check_access(tag_attr[tag], drain_ctx, drain_result.leaf);

        // Without hardware updates a missing VS-stage A or D bit faults before
        // the final GPA is translated, so it wins over a G-stage denial.
        if (verdict == FAULT_GUEST_PAGE && s1_ad_missing) begin
          if (!ad_enable) verdict = FAULT_PAGE;
          else stay = !drain_result.ad_write_checked;
        end else if (verdict == FAULT_NONE && !sst_ad_ok(
                tag_attr[tag].access, drain_ctx, drain_result.leaf
            )) begin
          if (ad_enable) stay = 1'b1;
          else verdict = s1_ad_missing ? FAULT_PAGE : FAULT_GUEST_PAGE;
        end
      end
      drain_stay[tag] = drain_waiters[tag] && (stay || drain_other_enable[tag]);
      drain_complete[tag] = drain_waiters[tag] && !drain_stay[tag] && !drain_drop;
      if (drain_complete[tag]) drain_cpl.fault[tag] = verdict;
    end
    drain_cpl.tags = drain_complete;
  end

  assign drain_cpl_valid = drain_valid && (|drain_complete);
  assign drain_remaining = drain_waiters & ~drain_complete;

  // The completion leaves from flops, one cycle after the drain, to meet the
  // output delay budget of the completion port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_core_cpl_valid <= 1'b0;
      l1_core_cpl       <= '0;
    end else begin
      l1_core_cpl_valid <= drain_cpl_valid;
      if (drain_cpl_valid) l1_core_cpl <= drain_cpl;
    end
  end

  // a waiter that still needs A or D is sent again with its own attributes
  always_comb begin
    drain_resend_tag  = drain_stay & ~(drain_stay - 1'b1);
    drain_resend_attr = '0;
    for (int unsigned tag = 0; tag < N_TAGS; tag++) begin
      if (drain_resend_tag[tag]) drain_resend_attr = drain_resend_attr | tag_attr[tag];
    end
  end

  // ---------------------------------------------------------------------------
  // Array fill
  // ---------------------------------------------------------------------------
  assign fill_valid = drain_valid && !drain_drop && drain_result.fault == FAULT_NONE && sst_ad_ok(
      ACCESS_LOAD, drain_ctx, drain_result.leaf
  );
  assign fill_replace = entry_replace[drain_index];
  assign fill_index = entry_hit_index[drain_index];
  assign fill_vpn = entry_vpn[drain_index];
  assign fill_ctx = drain_ctx;
  assign fill_leaf = drain_result.leaf;

  // ---------------------------------------------------------------------------
  // Walk epochs
  // ---------------------------------------------------------------------------
  sst_cover_key_t [L1_MISS-1:0] holder_key;

  for (genvar entry = 0; entry < L1_MISS; entry++) begin : g_holder_key
    assign holder_key[entry] = sst_request_key(entry_ctx[entry], entry_vpn[entry]);
  end

  sst_cover_key_t                 drain_key;
  logic           [MAX_CORES-1:0] drain_cover;
  logic                           drain_cover_arriving;

  // A fault carries no leaf that bounds what it rests on, so it is checked
  // with the request key, as the slice does.
  always_comb begin
    if (drain_result.fault == FAULT_NONE) begin
      drain_key.virt      = drain_ctx.virt;
      drain_key.vmid      = drain_ctx.vmid;
      drain_key.asid      = drain_ctx.asid;
      drain_key.is_global = drain_result.leaf.s1_perm.g;
      drain_key.vpn       = entry_vpn[drain_index];
      drain_key.s1_level  = drain_result.leaf.s1_level;
      drain_key.s1_napot  = drain_result.leaf.s1_napot;
    end else begin
      drain_key = holder_key[drain_index];
    end
  end

  always_comb begin
    for (int unsigned issuer = 0; issuer < MAX_CORES; issuer++) begin
      drain_cover[issuer] = sst_fence_covers(desc_fence[issuer], drain_key);
    end
  end

  assign drain_cover_arriving = ring_msg_valid && sst_fence_covers(ring_msg.fence, drain_key);

  sst_walk_watch #(
      .N_HOLDERS(L1_MISS)
  ) u_walk_watch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .desc_active         (desc_active),
      .desc_arrive         (desc_arrive),
      .desc_overwrite      (desc_overwrite),
      .desc_evict_fence    (desc_evict_fence),
      .retire              (ring_retire),
      .holder_send         (holder_send),
      .holder_key          (holder_key),
      .check_valid         (drain_valid),
      .check_holder        (drain_index),
      .check_cover         (drain_cover),
      .check_cover_arriving(drain_cover_arriving),
      .check_drop          (drain_drop),
      .holder_wait         (holder_wait)
  );

endmodule
