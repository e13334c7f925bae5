// =============================================================================
// tb_walker.sv : walker pool unit testbench
// =============================================================================

module tb_walker
  import sst_pkg::*;
  import tb_walker_model_pkg::*;
#(
  parameter int unsigned N_SLICES  = 4,
  parameter int unsigned N_WALKERS = 8
);

  localparam int TIMEOUT = 20000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                         clk;
  logic                         rst_n;
  sst_cfg_t                     cfg;
  logic          [N_SLICES-1:0] slice_pool_walk_valid;
  sst_walk_req_t [N_SLICES-1:0] slice_pool_walk;
  logic          [N_SLICES-1:0] pool_slice_walk_ready;
  logic          [N_SLICES-1:0] pool_slice_rsp_valid;
  logic                         rsp_any;

  assign rsp_any = |pool_slice_rsp_valid;
  sst_walk_rsp_t                pool_slice_rsp;
  logic                         pool_axi_req_valid;
  sst_mem_req_t                 pool_axi_req;
  logic                         axi_pool_req_ready;
  logic                         axi_pool_rd_valid;
  sst_mem_rd_rsp_t              axi_pool_rd;
  logic                         axi_pool_wr_valid;
  sst_mem_wr_rsp_t              axi_pool_wr;
  logic         [N_WALKERS-1:0] pool_axi_mark;
  logic         [N_WALKERS-1:0] pool_axi_cancel;
  logic         [N_WALKERS-1:0] axi_pool_wr_held;
  logic         [N_WALKERS-1:0] axi_pool_wr_withdrawn;
  logic                         ring_pool_msg_valid;
  sst_inval_msg_t               ring_pool_msg;
  logic                         ring_msg_valid_q;
  sst_inval_msg_t               ring_msg_q;
  logic         [MAX_CORES-1:0] ring_retire;
  logic         [MAX_CORES-1:0] pool_ring_done;
  logic                         pool_regs_log_valid;
  sst_log_record_t              pool_regs_log;

  sst_walker_pool #(
    .N_SLICES  (N_SLICES),
    .N_WALKERS (N_WALKERS)
  ) u_dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg                   (cfg),
    .slice_pool_walk_valid (slice_pool_walk_valid),
    .slice_pool_walk       (slice_pool_walk),
    .pool_slice_walk_ready (pool_slice_walk_ready),
    .pool_slice_rsp_valid  (pool_slice_rsp_valid),
    .pool_slice_rsp        (pool_slice_rsp),
    .pool_axi_req_valid    (pool_axi_req_valid),
    .pool_axi_req          (pool_axi_req),
    .axi_pool_req_ready    (axi_pool_req_ready),
    .axi_pool_rd_valid     (axi_pool_rd_valid),
    .axi_pool_rd           (axi_pool_rd),
    .axi_pool_wr_valid     (axi_pool_wr_valid),
    .axi_pool_wr           (axi_pool_wr),
    .pool_axi_mark         (pool_axi_mark),
    .pool_axi_cancel       (pool_axi_cancel),
    .axi_pool_wr_held      (axi_pool_wr_held),
    .axi_pool_wr_withdrawn (axi_pool_wr_withdrawn),
    .ring_pool_msg_valid   (ring_pool_msg_valid),
    .ring_pool_msg         (ring_pool_msg),
    .ring_retire           (ring_retire),
    .pool_ring_done        (pool_ring_done),
    .pool_regs_log_valid   (pool_regs_log_valid),
    .pool_regs_log         (pool_regs_log)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  tb_memory  mem     = new();
  pt_builder builder = new(mem, 64'h1000_0000, 64'h4000_0000);
  walk_model model   = new(mem);

  longint unsigned cycle;
  int              ready_percent   = 100;
  int              present_percent = 75;
  int              latency_max     = 1;
  int              checked         = 0;
  int              rewalks         = 0;
  int              fault_count[4];
  int              nested_ok       = 0;
  int              excl_fails      = 0;
  int              op_count[3];
  bit              exact_mode      = 1'b1;
  pte_t            mutate_on_excl[addr_t];

  class walk_item;
    sst_walk_req_t   req;
    model_out_t      pre;
    pte_t            overlay[addr_t];
    ad_update_t      updates[$];
    model_out_t      got;
    bit              done;
    bit              dropped;
    bit              covered;
    bit              drop_armed;
    longint unsigned drop_after;
    bit              message_on_send;
    longint unsigned accepted;
    bit              key_covered;
    longint unsigned key_covered_at;
  endclass

  typedef walk_item walk_item_queue_t[$];

  walk_item send_queue[N_SLICES][$];
  walk_item outstanding[N_SLICES][N_MSHR];
  int       outstanding_count;
  ad_update_t all_updates[$];

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Memory responder
  // ---------------------------------------------------------------------------
  // Requests wait a random latency and complete in random order, one read
  // and one write response per cycle. The exclusive monitor is per AXI ID,
  // and a competing writer rewrites a PTE right after an exclusive read of it
  // as many times as mem.competing says.
  //
  // Writes follow the memory port. A write waits in the port and is put on
  // the bus after write_present_delay cycles, unless its walker is cancelled
  // first, when it is withdrawn. A write due in a cycle in which its walker
  // is marked waits for the cancel. A write on the bus is held until its
  // response. Directed tests hold the responses of an ID, release one at a
  // chosen edge, and make a read return a bus error or an invalid PTE.
  localparam int N_IDS = 2 * MAX_WALKERS;

  typedef struct {
    sst_mem_req_t    req;
    longint unsigned due;
    longint unsigned accepted;
    bit              presented;
  } mem_pending_t;

  mem_pending_t pending[$];
  bit           monitor_valid[N_IDS];
  addr_t        monitor_addr[N_IDS];
  int           write_present_delay = 0;
  bit           hold_read[N_IDS];
  bit           hold_write[N_IDS];
  bit           release_read[N_IDS];
  bit           release_write[N_IDS];
  bit           error_read[N_IDS];
  bit           poison_read[N_IDS];
  bit           hold_ready;
  int           withdrawn_count;
  int           presented_count;
  int           mark_kept_count;
  longint unsigned rd_cycle[N_IDS];
  longint unsigned wr_cycle[N_IDS];
  longint unsigned withdrawn_cycle[MAX_WALKERS];
  addr_t           bus_write_addr[MAX_WALKERS];

  // Memory types the model expects on each address since the map was last
  // cleared, one bit per type. A directed walk alone must touch predicted
  // addresses only.
  bit [3:0] addr_types[addr_t];
  bit       types_strict;
  int       types_unpredicted;
  int       type_seen[3][4];

  function automatic void check_type(sst_mem_req_t req);
    addr_t key;
    key = addr_t'(req.addr) >> 3;
    if (!addr_types.exists(key)) begin
      if (types_strict) $fatal(1, "%s at %0h not predicted by the model", req.op.name(), req.addr);
      types_unpredicted++;
      return;
    end
    if (!addr_types[key][req.mem_type]) begin
      $fatal(1, "%s at %0h with memory type %s, expected mask %b", req.op.name(), req.addr, req.mem_type.name(),
             addr_types[key]);
    end
    type_seen[req.op][req.mem_type]++;
  endfunction

  function automatic int id_of(sst_mem_req_t req);
    return int'({req.bank, req.walker});
  endfunction

  function automatic void break_monitors(addr_t addr);
    for (int id = 0; id < N_IDS; id++) begin
      if (monitor_valid[id] && (monitor_addr[id] >> 3) == (addr >> 3)) monitor_valid[id] = 0;
    end
  endfunction

  // a released response goes first, a held one never
  function automatic int pick_due(bit want_write);
    int candidates[$];
    foreach (pending[index]) begin
      int id;
      id = id_of(pending[index].req);
      if ((pending[index].req.op == MEM_WRITE_EXCL) != want_write) continue;
      if (want_write && !pending[index].presented) continue;
      if (want_write ? release_write[id] : release_read[id]) return index;
      if (want_write ? hold_write[id] : hold_read[id]) continue;
      if (pending[index].due <= cycle) candidates.push_back(index);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic void clear_holds();
    for (int id = 0; id < N_IDS; id++) begin
      hold_read[id]     = 0;
      hold_write[id]    = 0;
      release_read[id]  = 0;
      release_write[id] = 0;
      error_read[id]    = 0;
      poison_read[id]   = 0;
    end
    hold_ready          = 0;
    write_present_delay = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      foreach (monitor_valid[id]) monitor_valid[id] = 0;
      axi_pool_req_ready    <= 1'b0;
      axi_pool_rd_valid     <= 1'b0;
      axi_pool_wr_valid     <= 1'b0;
      axi_pool_rd           <= '0;
      axi_pool_wr           <= '0;
      axi_pool_wr_held      <= '0;
      axi_pool_wr_withdrawn <= '0;
    end else begin
      int                   index;
      logic [N_WALKERS-1:0] held;
      logic [N_WALKERS-1:0] withdrawn;

      // queued writes: withdrawn when cancelled, else put on the bus
      held      = axi_pool_wr_held;
      withdrawn = '0;
      for (int entry = pending.size() - 1; entry >= 0; entry--) begin
        sst_mem_req_t req;
        req = pending[entry].req;
        if (req.op != MEM_WRITE_EXCL || pending[entry].presented) continue;
        if (pool_axi_cancel[req.walker] && pending[entry].accepted < cycle) begin
          withdrawn[req.walker]       = 1'b1;
          withdrawn_cycle[req.walker] = cycle + 1;
          withdrawn_count++;
          pending.delete(entry);
        end else if (cycle >= pending[entry].accepted + longint'(write_present_delay)
                     && pool_axi_mark[req.walker]) begin
          mark_kept_count++;
        end else if (cycle >= pending[entry].accepted + longint'(write_present_delay)) begin
          pending[entry].presented   = 1;
          pending[entry].due         = cycle + longint'($urandom_range(latency_max, 1));
          held[req.walker]           = 1'b1;
          bus_write_addr[req.walker] = addr_t'(req.addr);
          presented_count++;
        end
      end
      axi_pool_wr_withdrawn <= withdrawn;

      // accept
      if (pool_axi_req_valid && axi_pool_req_ready) begin
        op_count[pool_axi_req.op]++;
        check_type(pool_axi_req);
        pending.push_back('{req: pool_axi_req, due: cycle + longint'($urandom_range(latency_max, 1)),
                            accepted: cycle, presented: 0});
      end

      // read response
      axi_pool_rd_valid <= 1'b0;
      index = pick_due(0);
      if (index >= 0) begin
        sst_mem_req_t    req;
        sst_mem_rd_rsp_t rsp;
        addr_t           addr;
        int              id;
        req        = pending[index].req;
        addr       = addr_t'(req.addr);
        id         = id_of(req);
        pending.delete(index);
        release_read[id] = 0;
        rd_cycle[id]     = cycle + 1;
        rsp.walker = req.walker;
        rsp.bank   = req.bank;
        rsp.excl   = (req.op == MEM_READ_EXCL);
        rsp.error  = error_read[id] || mem.has_read_error(addr) || (rsp.excl && mem.has_excl_error(addr));
        if (rsp.excl && mutate_on_excl.exists(addr >> 3)) begin
          mem.write(addr, mutate_on_excl[addr >> 3]);
          break_monitors(addr);
          mutate_on_excl.delete(addr >> 3);
        end
        rsp.rdata = rsp.error ? 64'hdead_beef_dead_beef : (poison_read[id] ? '0 : mem.read(addr));
        if (rsp.excl && !rsp.error) begin
          monitor_valid[id] = 1;
          monitor_addr[id]  = addr;
          if (mem.competing_fails(addr) > 0) begin
            mem.competing[addr >> 3]--;
            mem.write(addr, mem.read(addr));
            break_monitors(addr);
          end
        end
        axi_pool_rd_valid <= 1'b1;
        axi_pool_rd       <= rsp;
      end

      // write response, which ends the hold of its walker
      axi_pool_wr_valid <= 1'b0;
      index = pick_due(1);
      if (index >= 0) begin
        sst_mem_req_t    req;
        sst_mem_wr_rsp_t rsp;
        addr_t           addr;
        int              id;
        req        = pending[index].req;
        addr       = addr_t'(req.addr);
        id         = id_of(req);
        pending.delete(index);
        release_write[id] = 0;
        wr_cycle[id]      = cycle + 1;
        rsp.walker = req.walker;
        rsp.bank   = req.bank;
        if (mem.has_write_error(addr)) begin
          rsp.status = MEM_WR_ERROR;
        end else if (monitor_valid[id] && (monitor_addr[id] >> 3) == (addr >> 3)) begin
          mem.write(addr, req.wdata);
          break_monitors(addr);
          rsp.status = MEM_WR_DONE;
        end else begin
          rsp.status = MEM_WR_EXCL_FAIL;
          excl_fails++;
        end
        monitor_valid[id] = 0;
        held[req.walker]  = 1'b0;
        axi_pool_wr_valid <= 1'b1;
        axi_pool_wr       <= rsp;
      end
      axi_pool_wr_held <= held;

      axi_pool_req_ready <= !hold_ready && ($urandom_range(99) < ready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Ring node and fault-log monitors
  // ---------------------------------------------------------------------------
  sst_inval_msg_t  message_next;
  bit              message_request;
  logic [MAX_CORES-1:0] retire_request;
  longint unsigned message_seen;
  bit              message_seen_valid;
  int              done_count;
  int              drop_count;
  int              log_count[4];
  int              log_implicit;
  bit              excl_watch;
  longint unsigned excl_watch_from;
  bit              presenting;
  longint unsigned present_cycle;
  int              excl_after_mark;
  int              excl_before_mark;

  initial begin
    message_request = 0;
    retire_request  = '0;
    excl_watch      = 0;
  end

  // A message armed by a walk arrives in the cycle that walk is accepted.
  // The offer is a pool flop, so it is known early in the cycle.
  logic accept_message_armed;
  int   accept_message_slice;
  logic accept_message;

  assign accept_message = accept_message_armed && slice_pool_walk_valid[accept_message_slice]
      && pool_slice_walk_ready[accept_message_slice];
  assign ring_pool_msg_valid = ring_msg_valid_q || accept_message;
  assign ring_pool_msg = accept_message ? message_next : ring_msg_q;

  // Done pulses two cycles after each message, for its issuer, unless a
  // write of a walk that the message may cover was on the bus in the cycle
  // after the message. Then it may wait, but only until the cycle after the
  // last such write is answered, and it ends a wait only in the cycle after
  // one of them is answered.
  longint unsigned      done_arrival[MAX_CORES];
  longint unsigned      done_cycle[MAX_CORES];
  bit                   done_waiting[MAX_CORES];
  sst_fence_t           done_fence[MAX_CORES];
  logic [N_WALKERS-1:0] done_held[MAX_CORES];
  logic [N_WALKERS-1:0] held_prev;
  int                   done_late;
  int                   held_uncovered;
  int                   held_unknown;
  int                   last_issuer;

  // walks accepted and not yet answered
  function automatic walk_item_queue_t live_walks();
    walk_item live[$];
    foreach (outstanding[slice, mshr]) begin
      if (outstanding[slice][mshr] != null) live.push_back(outstanding[slice][mshr]);
    end
    return live;
  endfunction

  // A write on the bus is the A/D update of an outstanding walk whose model
  // updates name its address. A write of no known walk holds no done.
  function automatic logic [N_WALKERS-1:0] covered_writes(sst_fence_t fence, logic [N_WALKERS-1:0] held);
    logic [N_WALKERS-1:0] covered;
    walk_item             live[$];
    covered = '0;
    live    = live_walks();
    for (int walker = 0; walker < N_WALKERS; walker++) begin
      bit known;
      if (!held[walker]) continue;
      known = 0;
      foreach (live[entry]) begin
        foreach (live[entry].updates[index]) begin
          if ((live[entry].updates[index].addr >> 3) != (bus_write_addr[walker] >> 3)) continue;
          known = 1;
          if (walk_may_cover(fence, live[entry].req.ctx, live[entry].req.vpn)) covered[walker] = 1'b1;
        end
      end
      if (!known) held_unknown++;
      else if (!covered[walker]) held_uncovered++;
    end
    return covered;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presenting = 0;
      held_prev  = '0;
      foreach (done_waiting[issuer]) done_waiting[issuer] = 0;
    end else begin
      if (message_seen_valid && cycle == message_seen + 1 && done_waiting[last_issuer]) begin
        done_held[last_issuer] = covered_writes(done_fence[last_issuer], axi_pool_wr_held);
      end
      for (int issuer = 0; issuer < MAX_CORES; issuer++) begin
        if (pool_ring_done[issuer]) begin
          if (!done_waiting[issuer]) $fatal(1, "done %0h without a message", pool_ring_done);
          if (cycle < done_arrival[issuer] + 2) $fatal(1, "done for issuer %0d before the marks", issuer);
          if (cycle > done_arrival[issuer] + 2) begin
            if ((done_held[issuer] & ~held_prev) == '0 || done_held[issuer] == '0)
              $fatal(1, "done for issuer %0d late with no write of a covered walk answered before it", issuer);
            done_late++;
          end
          done_waiting[issuer] = 0;
          done_cycle[issuer]   = cycle;
          done_count++;
        end else if (done_waiting[issuer] && cycle >= done_arrival[issuer] + 2
                     && (done_held[issuer] & held_prev) == '0) begin
          $fatal(1, "no done for issuer %0d after the message at cycle %0d, no write of a covered walk held", issuer,
                 done_arrival[issuer]);
        end
      end
      if (ring_pool_msg_valid) begin
        if (done_waiting[ring_pool_msg.issuer]) $fatal(1, "second message of issuer %0d", ring_pool_msg.issuer);
        done_waiting[ring_pool_msg.issuer] = 1;
        done_arrival[ring_pool_msg.issuer] = cycle;
        done_fence[ring_pool_msg.issuer]   = ring_pool_msg.fence;
        last_issuer                        = int'(ring_pool_msg.issuer);
        message_seen       = cycle;
        message_seen_valid = 1;
      end
      held_prev = axi_pool_wr_held;

      if (pool_axi_req_valid && !presenting) begin
        presenting    = 1;
        present_cycle = cycle;
      end
      if (pool_axi_req_valid && axi_pool_req_ready) begin
        if (excl_watch && pool_axi_req.op != MEM_READ && present_cycle > excl_watch_from) begin
          excl_after_mark++;
          $display("  exclusive %s at %0h presented in cycle %0d, message in cycle %0d", pool_axi_req.op.name(),
                   pool_axi_req.addr, present_cycle, excl_watch_from);
        end
        if (excl_watch && pool_axi_req.op != MEM_READ && present_cycle <= excl_watch_from) excl_before_mark++;
        presenting = 0;
      end
    end
  end

  function automatic void check_log(walk_item item);
    bit              want;
    sst_log_record_t expect_log;
    sst_ctx_t        ctx;
    want = item.got.rewalk || item.got.fault != FAULT_NONE;
    if (pool_regs_log_valid != want) begin
      $fatal(1, "fault log %0b for vpn %0h, expected %0b: %s", pool_regs_log_valid, item.req.vpn, want,
             out_text(item.got));
    end
    if (!want) return;
    ctx                  = item.req.ctx;
    expect_log           = '0;
    expect_log.cause     = item.got.rewalk ? LOG_AD_RETRY
                         : (item.got.fault == FAULT_PAGE) ? LOG_PAGE
                         : (item.got.fault == FAULT_GUEST_PAGE) ? LOG_GUEST_PAGE : LOG_ACCESS;
    expect_log.implicit  = item.got.fault_implicit;
    expect_log.access    = item.req.attr.access;
    expect_log.requester = item.req.requester;
    expect_log.virt      = ctx.virt;
    expect_log.vmid      = ctx.virt ? ctx.vmid : '0;
    expect_log.asid      = (ctx.s1_mode == MODE_BARE) ? '0 : ctx.asid;
    expect_log.vpn       = item.req.vpn;
    expect_log.gpa       = (item.got.fault == FAULT_GUEST_PAGE) ? PA_W'(item.got.fault_gpa) : '0;
    if (pool_regs_log != expect_log) begin
      $display("got:    %p", pool_regs_log);
      $display("expect: %p", expect_log);
      $fatal(1, "fault-log record mismatch");
    end
    log_count[expect_log.cause]++;
    if (expect_log.cause == LOG_GUEST_PAGE && expect_log.implicit) log_implicit++;
  endfunction

  // ---------------------------------------------------------------------------
  // Slice driver and scoreboard
  // ---------------------------------------------------------------------------
  function automatic string leaf_text(sst_leaf_t leaf);
    return $sformatf("ppn=%0h gppn=%0h lvl=%0d/%0b s1lvl=%0d/%0b glvl=%0d/%0b s1=%b g=%b pbmt=%0d/%0d table=%0b",
                     leaf.ppn, leaf.gppn, leaf.level, leaf.napot, leaf.s1_level, leaf.s1_napot, leaf.g_level,
                     leaf.g_napot, leaf.s1_perm, leaf.g_perm, leaf.s1_pbmt, leaf.g_pbmt, leaf.table_pbmt);
  endfunction

  function automatic string out_text(model_out_t out);
    return $sformatf("rewalk=%0b fault=%s gpa=%0h implicit=%0b ad_checked=%0b %s", out.rewalk, out.fault.name(),
                     out.fault_gpa, out.fault_implicit, out.ad_write_checked, leaf_text(out.leaf));
  endfunction

  function automatic model_out_t from_rsp(sst_walk_rsp_t rsp);
    model_out_t out;
    out.rewalk         = rsp.rewalk;
    out.fault          = rsp.result.fault;
    out.fault_gpa      = addr_t'(rsp.result.fault_gpa);
    out.fault_implicit = rsp.result.fault_implicit;
    out.ad_write_checked = rsp.result.ad_write_checked;
    out.leaf           = rsp.result.leaf;
    return out;
  endfunction

  // A/D bits of the leaf may lie anywhere between the state at acceptance and
  // the state at the response, because other walks set them meanwhile.
  function automatic bit ad_between(sst_perm_t low, sst_perm_t got, sst_perm_t high);
    return (!low.a || got.a) && (!got.a || high.a) && (!low.d || got.d) && (!got.d || high.d);
  endfunction

  function automatic void check_result(walk_item item, model_out_t got);
    model_out_t expect_out;
    bit         ok;
    bit         leaf_checked;

    // the leaf is returned with every result except a rewalk and the faults
    // that end the walk before the VS-stage leaf is read
    leaf_checked = !got.rewalk && (got.fault == FAULT_NONE
                                   || (got.fault == FAULT_GUEST_PAGE && !got.fault_implicit)
                                   || (got.fault == FAULT_GUEST_PAGE && got.ad_write_checked));
    if (exact_mode) begin
      expect_out = item.pre;
      ok = (got.rewalk == expect_out.rewalk) && (got.fault == expect_out.fault)
        && (got.fault_gpa == expect_out.fault_gpa) && (got.fault_implicit == expect_out.fault_implicit)
        && (got.ad_write_checked == expect_out.ad_write_checked)
        && (!leaf_checked || got.leaf == expect_out.leaf);
    end else if (got.rewalk) begin
      expect_out = item.pre;
      ok = item.updates.size() > 0 && got.fault == FAULT_NONE;
    end else begin
      sst_leaf_t masked_got;
      sst_leaf_t masked_expect;
      expect_out = model.walk(item.req, cfg.hw_ad_enable, int'(cfg.ad_retry_limit));
      masked_got    = got.leaf;
      masked_expect = expect_out.leaf;
      masked_got.s1_perm.a    = 0;
      masked_got.s1_perm.d    = 0;
      masked_got.g_perm.a     = 0;
      masked_got.g_perm.d     = 0;
      masked_expect.s1_perm.a = 0;
      masked_expect.s1_perm.d = 0;
      masked_expect.g_perm.a  = 0;
      masked_expect.g_perm.d  = 0;
      ok = !expect_out.rewalk && (got.fault == expect_out.fault) && (got.fault_gpa == expect_out.fault_gpa)
        && (got.fault_implicit == expect_out.fault_implicit)
        && (got.ad_write_checked == expect_out.ad_write_checked)
        && (!leaf_checked
            || ((masked_got == masked_expect)
                && ad_between(item.pre.leaf.s1_perm, got.leaf.s1_perm, expect_out.leaf.s1_perm)
                && ad_between(item.pre.leaf.g_perm, got.leaf.g_perm, expect_out.leaf.g_perm)));
    end
    if (!ok) begin
      $display("req: vpn=%0h access=%s priv=%0d ctx virt=%0b s1=%s g=%s", item.req.vpn, item.req.attr.access.name(),
               item.req.attr.priv, item.req.ctx.virt, item.req.ctx.s1_mode.name(), item.req.ctx.g_mode.name());
      $display("got:    %s", out_text(got));
      $display("expect: %s", out_text(expect_out));
      $fatal(1, "walk result mismatch");
    end
    checked++;
  endfunction

  // Walks in progress whose request key a message covers, the walk accepted
  // in the arrival cycle included. A walk may come back dropped only after
  // such a message.
  function automatic void note_key_cover(sst_fence_t fence);
    walk_item live[$];
    live = live_walks();
    foreach (live[index]) begin
      if (live[index].key_covered || !walk_may_cover(fence, live[index].req.ctx, live[index].req.vpn)) continue;
      live[index].key_covered    = 1;
      live[index].key_covered_at = cycle;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_pool_walk_valid <= '0;
      slice_pool_walk       <= '0;
      ring_msg_valid_q      <= 1'b0;
      ring_msg_q            <= '0;
      accept_message_armed  <= 1'b0;
      ring_retire           <= '0;
      foreach (outstanding[slice, mshr]) outstanding[slice][mshr] = null;
      foreach (send_queue[slice]) send_queue[slice].delete();
      outstanding_count = 0;
    end else begin
      int rsp_to;

      // ring node inputs, one cycle each
      ring_msg_valid_q <= 1'b0;
      ring_retire      <= '0;
      if (message_request) begin
        ring_msg_valid_q <= 1'b1;
        ring_msg_q       <= message_next;
        message_request = 0;
      end
      if (retire_request != '0) begin
        ring_retire <= retire_request;
        retire_request = '0;
      end

      // results, each slice taking its own valid and the shared payload
      if (pool_regs_log_valid && !rsp_any) $fatal(1, "fault-log record without a walk result");
      if (!$onehot0(pool_slice_rsp_valid)) $fatal(1, "result valid %b to several slices", pool_slice_rsp_valid);
      rsp_to = -1;
      for (int slice = 0; slice < N_SLICES; slice++) begin
        if (pool_slice_rsp_valid[slice]) rsp_to = slice;
      end
      if (rsp_any && int'(pool_slice_rsp.slice) != rsp_to) begin
        $fatal(1, "result valid to slice %0d with the payload of slice %0d", rsp_to, pool_slice_rsp.slice);
      end
      if (rsp_any && pool_slice_rsp.dropped) begin
        walk_item item;
        item = outstanding[rsp_to][pool_slice_rsp.mshr];
        if (item == null) $fatal(1, "dropped result for slice %0d mshr %0d with no walk", rsp_to,
                                 pool_slice_rsp.mshr);
        if (!item.drop_armed || cycle <= item.drop_after) begin
          $fatal(1, "walk of vpn %0h dropped with no covering message", item.req.vpn);
        end
        if (!item.key_covered || cycle <= item.key_covered_at) begin
          $fatal(1, "walk of vpn %0h dropped with no message since its acceptance covering its request key",
                 item.req.vpn);
        end
        if (pool_slice_rsp.rewalk || pool_slice_rsp.result != '0) $fatal(1, "dropped result carries data");
        if (pool_regs_log_valid) $fatal(1, "dropped walk logged");
        outstanding[rsp_to][pool_slice_rsp.mshr] = null;
        outstanding_count--;
        item.dropped = 1;
        item.done    = 1;
        drop_count++;
      end else if (rsp_any) begin
        walk_item item;
        item = outstanding[rsp_to][pool_slice_rsp.mshr];
        if (item == null) $fatal(1, "result for slice %0d mshr %0d with no walk", rsp_to, pool_slice_rsp.mshr);
        if (item.drop_armed && cycle > item.drop_after) begin
          $fatal(1, "walk of vpn %0h not dropped: %s", item.req.vpn, out_text(from_rsp(pool_slice_rsp)));
        end
        outstanding[rsp_to][pool_slice_rsp.mshr] = null;
        outstanding_count--;
        item.got = from_rsp(pool_slice_rsp);
        check_result(item, item.got);
        check_log(item);
        fault_count[item.got.fault]++;
        if (item.got.fault == FAULT_NONE && item.req.ctx.virt && item.req.ctx.s1_mode != MODE_BARE
            && item.req.ctx.g_mode != MODE_BARE) nested_ok++;
        if (item.got.rewalk) begin
          rewalks++;
          if (!exact_mode) send_queue[rsp_to].push_back(item);
          else item.done = 1;
        end else begin
          item.done = 1;
        end
      end

      // acceptance and next request per slice; like an MSHR, a slice may
      // present its next walk in the cycle after an acceptance
      for (int slice = 0; slice < N_SLICES; slice++) begin
        bit taken;
        taken = 0;
        if (slice_pool_walk_valid[slice] && pool_slice_walk_ready[slice]) begin
          walk_item item;
          item = send_queue[slice].pop_front();
          item.pre     = model.walk(item.req, cfg.hw_ad_enable, int'(cfg.ad_retry_limit));
          foreach (model.types[key]) addr_types[key] |= 4'(1) << model.types[key];
          item.overlay = model.overlay;
          item.updates = model.updates;
          foreach (model.updates[index]) all_updates.push_back(model.updates[index]);
          outstanding[slice][slice_pool_walk[slice].mshr] = item;
          outstanding_count++;
          item.accepted    = cycle;
          item.key_covered = 0;
          slice_pool_walk_valid[slice] <= 1'b0;
          if (item.message_on_send) accept_message_armed <= 1'b0;
          taken = 1;
        end
        if ((taken || !slice_pool_walk_valid[slice]) && send_queue[slice].size() > 0) begin
          int mshr;
          mshr = -1;
          for (int candidate = 0; candidate < N_MSHR; candidate++) begin
            if (outstanding[slice][candidate] == null && mshr < 0) mshr = candidate;
          end
          if (mshr >= 0 && $urandom_range(99) < present_percent) begin
            sst_walk_req_t req;
            req                          = send_queue[slice][0].req;
            req.slice                    = SLICE_ID_W'(slice);
            req.mshr                     = MSHR_ID_W'(mshr);
            send_queue[slice][0].req     = req;
            slice_pool_walk_valid[slice] <= 1'b1;
            slice_pool_walk[slice]       <= req;
            if (send_queue[slice][0].message_on_send) begin
              accept_message_armed <= 1'b1;
              accept_message_slice <= slice;
            end
          end
        end
      end

      // A result stepped in or after the arrival cycle of a covering message
      // reaches this block after the arrival edge and must come back dropped.
      if (ring_pool_msg_valid) begin
        foreach (outstanding[slice, mshr]) begin
          walk_item item;
          item = outstanding[slice][mshr];
          if (item != null && item.covered && !item.drop_armed) begin
            item.drop_armed = 1;
            item.drop_after = cycle;
          end
        end
        note_key_cover(ring_pool_msg.fence);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Offer model and full-rate coverage
  // ---------------------------------------------------------------------------
  // The offer of a cycle is decided at the end of the cycle before, and only
  // while a context stays free after that cycle's acceptance. A context is
  // free from the cycle in which its result reaches the slices. Waiting
  // slices are offered in turn after the slice last offered. With none
  // waiting, the slice just served is offered again, or else the next one.
  //
  // No starvation bound is specified, so the one the rotation gives is
  // checked. A waiting slice is offered the ready before any other slice is
  // offered twice, so it is accepted within N_SLICES - 1 offers to other
  // slices, counted from the cycle it first presents. With a context free in
  // every cycle that is a wait of at most N_SLICES - 1 cycles.
  localparam int FULL_RATE_STRETCH = 64;

  int                  model_busy;
  bit                  model_active;
  int                  model_last;
  logic [N_SLICES-1:0] model_offer;
  logic [N_SLICES-1:0] valid_prev;
  logic [N_SLICES-1:0] accept_prev;
  logic [N_SLICES-1:0] new_request_prev;
  int                  free_prev;
  int                  rsp_prev;
  int                  wait_offers[N_SLICES];
  logic [N_SLICES-1:0] wait_offered[N_SLICES];
  int                  wait_offers_max;
  int                  wait_cycles[N_SLICES];
  int                  wait_cycles_max;
  int                  accept_run;
  int                  accept_run_max;
  int                  full_run;
  int                  full_run_max;

  // coverage
  int cov_accept_repeat[N_SLICES];
  int cov_accept_switch[N_SLICES];
  int cov_rsp_repeat[N_SLICES];
  int cov_rsp_switch[N_SLICES];
  int cov_full_rate_cycles;
  int cov_full_rate_stretches;
  int cov_accept_runs;
  int cov_freed_at_request;
  int cov_result_at_request;
  int cov_wait_at_bound;
  int cov_contended_offers;

  logic [2:0] offer_unmodelled;
  int         offer_skipped;

  function automatic bit both_ids_busy();
    int count[MAX_WALKERS];
    foreach (count[walker]) count[walker] = 0;
    foreach (pending[index]) count[pending[index].req.walker]++;
    if (pool_axi_req_valid) count[pool_axi_req.walker]++;
    foreach (count[walker]) if (count[walker] > 1) return 1;
    return 0;
  endfunction

  function automatic int next_in_turn(logic [N_SLICES-1:0] request, int last);
    for (int step = 1; step <= N_SLICES; step++) begin
      if (request[(last + step) % N_SLICES]) return (last + step) % N_SLICES;
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_unmodelled = '0;
      model_busy       = 0;
      model_active     = 0;
      model_last       = N_SLICES - 1;
      model_offer      = '0;
      valid_prev       = '0;
      accept_prev      = '0;
      new_request_prev = '0;
      free_prev        = N_WALKERS;
      rsp_prev         = -1;
      accept_run       = 0;
      full_run         = 0;
      foreach (wait_offers[slice]) begin
        wait_offers[slice]  = 0;
        wait_offered[slice] = '0;
        wait_cycles[slice]  = 0;
      end
    end else begin
      logic [N_SLICES-1:0] accept;
      logic [N_SLICES-1:0] waiting;
      logic [N_SLICES-1:0] new_request;
      logic [N_SLICES-1:0] request;
      int                  free;
      int                  rsp_slice;
      int                  offered;

      rsp_slice = -1;
      offered   = -1;
      for (int slice = 0; slice < N_SLICES; slice++) begin
        if (pool_slice_rsp_valid[slice]) rsp_slice = slice;
        if (pool_slice_walk_ready[slice]) offered = slice;
      end
      free = N_WALKERS - model_busy + int'(rsp_slice >= 0);
      if (free < 0 || free > N_WALKERS) $fatal(1, "cycle %0d: %0d walkers free in the model", cycle, free);

      // A walker with accesses on both IDs may have no free ID, which the
      // model does not know, so then it follows the design's offer.
      offer_unmodelled = (offer_unmodelled << 1) | 3'(both_ids_busy());
      if (offer_unmodelled != '0) begin
        model_offer = pool_slice_walk_ready;
        if (offered >= 0) model_last = offered;
        offer_skipped++;
      end

      // offer against the model
      if (pool_slice_walk_ready !== model_offer) begin
        $fatal(1, "cycle %0d: walk ready %b, model offers %b (valid %b, last valid %b, accepted %b, %0d free)",
               cycle, pool_slice_walk_ready, model_offer, slice_pool_walk_valid, valid_prev, accept_prev, free);
      end
      accept      = slice_pool_walk_valid & pool_slice_walk_ready;
      waiting     = slice_pool_walk_valid & ~accept;
      new_request = slice_pool_walk_valid & ~(valid_prev & ~accept_prev);
      if (!$onehot0(pool_slice_walk_ready)) $fatal(1, "cycle %0d: walk ready %b", cycle, pool_slice_walk_ready);
      if (accept != '0 && free == 0) $fatal(1, "cycle %0d: walk accepted with every walker busy", cycle);

      // starvation bound per waiting slice
      for (int slice = 0; slice < N_SLICES; slice++) begin
        if (!slice_pool_walk_valid[slice]) begin
          wait_offers[slice]  = 0;
          wait_offered[slice] = '0;
          wait_cycles[slice]  = 0;
        end else if (offered == slice) begin
          if (wait_offers[slice] == N_SLICES - 1) cov_wait_at_bound++;
          if (wait_offers[slice] > wait_offers_max) wait_offers_max = wait_offers[slice];
          if (wait_cycles[slice] > wait_cycles_max) wait_cycles_max = wait_cycles[slice];
          wait_offers[slice]  = 0;
          wait_offered[slice] = '0;
          wait_cycles[slice]  = 0;
        end else begin
          wait_cycles[slice]++;
          if (offered >= 0) begin
            if (wait_offered[slice][offered]) begin
              $fatal(1, "cycle %0d: slice %0d offered twice while slice %0d waits", cycle, offered, slice);
            end
            wait_offered[slice][offered] = 1'b1;
            wait_offers[slice]++;
          end
          if (wait_offers[slice] > N_SLICES - 1) begin
            $fatal(1, "cycle %0d: slice %0d waits after %0d offers to others", cycle, slice, wait_offers[slice]);
          end
        end
      end

      // acceptances in consecutive cycles
      for (int slice = 0; slice < N_SLICES; slice++) begin
        if (accept[slice] && accept_prev[slice]) cov_accept_repeat[slice]++;
        if (accept[slice] && (accept_prev & ~accept) != '0) cov_accept_switch[slice]++;
      end
      accept_run = (accept != '0) ? accept_run + 1 : 0;
      if (accept_run == N_WALKERS) cov_accept_runs++;
      if (accept_run > accept_run_max) accept_run_max = accept_run;

      // every slice presenting
      full_run = (&slice_pool_walk_valid) ? full_run + 1 : 0;
      if (full_run == FULL_RATE_STRETCH) cov_full_rate_stretches++;
      if (full_run > full_run_max) full_run_max = full_run;
      if ((&slice_pool_walk_valid) && accept != '0) cov_full_rate_cycles++;

      // results in consecutive cycles
      if (rsp_slice >= 0 && rsp_prev == rsp_slice) cov_rsp_repeat[rsp_slice]++;
      if (rsp_slice >= 0 && rsp_prev >= 0 && rsp_prev != rsp_slice) cov_rsp_switch[rsp_slice]++;

      // every walker busy as a new walk arrives, one freed in that cycle
      // (result seen in the next) or one result returning in it
      if (free_prev == 0 && rsp_slice >= 0 && new_request_prev != '0) cov_freed_at_request++;
      if (free == 1 && rsp_slice >= 0 && new_request != '0) cov_result_at_request++;

      // next offer
      request     = (waiting != '0) ? waiting : ((accept != '0) ? accept : '1);
      model_offer = '0;
      if (model_active && free - int'(accept != '0) > 0) begin
        model_last              = next_in_turn(request, model_last);
        model_offer[model_last] = 1'b1;
        if ($countones(waiting) > 1) cov_contended_offers++;
      end
      model_active     = 1;
      model_busy       = model_busy - int'(rsp_slice >= 0) + int'(accept != '0);
      valid_prev       = slice_pool_walk_valid;
      accept_prev      = accept;
      new_request_prev = new_request;
      free_prev        = free;
      rsp_prev         = rsp_slice;
    end
  end

  task automatic report_coverage();
    string names[$];
    int    counts[$];
    for (int slice = 0; slice < N_SLICES; slice++) begin
      names.push_back($sformatf("slice %0d accepted in consecutive cycles", slice));
      counts.push_back(cov_accept_repeat[slice]);
      names.push_back($sformatf("slice %0d accepted the cycle after another", slice));
      counts.push_back(cov_accept_switch[slice]);
      names.push_back($sformatf("slice %0d result in consecutive cycles", slice));
      counts.push_back(cov_rsp_repeat[slice]);
      names.push_back($sformatf("slice %0d result the cycle after another", slice));
      counts.push_back(cov_rsp_switch[slice]);
    end
    names.push_back("cycles every slice presents, one accepted");
    counts.push_back(cov_full_rate_cycles);
    names.push_back($sformatf("stretches of %0d cycles every slice presents", FULL_RATE_STRETCH));
    counts.push_back(cov_full_rate_stretches);
    names.push_back($sformatf("runs of %0d acceptances in consecutive cycles", N_WALKERS));
    counts.push_back(cov_accept_runs);
    names.push_back("all walkers busy, one freed as a walk arrives");
    counts.push_back(cov_freed_at_request);
    names.push_back("all walkers busy, result as a walk arrives");
    counts.push_back(cov_result_at_request);
    names.push_back("offers among two or more waiting slices");
    counts.push_back(cov_contended_offers);
    names.push_back($sformatf("acceptances after %0d offers to others", N_SLICES - 1));
    counts.push_back(cov_wait_at_bound);
    $display("full-rate coverage");
    foreach (names[index]) $display("  %-48s %0d", names[index], counts[index]);
    $display("  longest run of acceptances %0d, of every slice presenting %0d cycles", accept_run_max, full_run_max);
    $display("  longest wait %0d offers to others, %0d cycles", wait_offers_max, wait_cycles_max);
    foreach (counts[index]) begin
      if (counts[index] == 0) $fatal(1, "coverage event never seen: %s", names[index]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  function automatic int pending_walks();
    int count;
    count = outstanding_count + int'($countones(slice_pool_walk_valid));
    foreach (send_queue[slice]) count += send_queue[slice].size();
    return count;
  endfunction

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (pending_walks() > 0 || slice_pool_walk_valid != '0) begin
      @(posedge clk);
      waited++;
      if (waited > TIMEOUT) $fatal(1, "walks did not complete: %0d left", pending_walks());
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic walk_item queue_walk(sst_ctx_t ctx, addr_t vpn, sst_access_e access, sst_priv_e priv = PRIV_S,
                                          bit sum = 0, bit mxr = 0, bit g_mxr = 0, int slice = -1,
                                          bit s1_pbmte = 0, bit g_pbmte = 0);
    walk_item item;
    item                  = new();
    item.req              = '0;
    item.req.vpn          = VPN_W'(vpn);
    item.req.ctx          = ctx;
    item.req.attr.access  = access;
    item.req.attr.priv    = priv;
    item.req.attr.s1_sum  = sum;
    item.req.attr.s1_mxr  = mxr;
    item.req.attr.g_mxr   = g_mxr;
    item.req.attr.s1_pbmte = s1_pbmte;
    item.req.attr.g_pbmte  = g_pbmte;
    item.req.requester    = L1_ID_W'($urandom);
    send_queue[(slice < 0) ? $urandom_range(N_SLICES - 1) : slice].push_back(item);
    return item;
  endfunction

  // one walk alone, checked exactly against the model, memory included
  task automatic run_one(string name, sst_ctx_t ctx, addr_t vpn, sst_access_e access, sst_fault_e want,
                         output walk_item item, input sst_priv_e priv = PRIV_S, input bit sum = 0,
                         input bit g_mxr = 0, input bit keep_caches = 0, input bit s1_pbmte = 0,
                         input bit g_pbmte = 0);
    pte_t prior[addr_t];
    if (!keep_caches) flush_caches();
    prior = mem.words;
    exact_mode = 1;
    addr_types.delete();
    types_strict = 1;
    item = queue_walk(ctx, vpn, access, priv, sum, 0, g_mxr, -1, s1_pbmte, g_pbmte);
    wait_idle();
    types_strict = 0;
    if (!item.done) $fatal(1, "%s: no result", name);
    if (item.pre.fault != want && !(want == FAULT_NONE && item.pre.rewalk)) begin
      $fatal(1, "%s: test setup gives %s, wanted %s", name, out_text(item.pre), want.name());
    end
    foreach (mem.words[key]) begin
      pte_t expect_word;
      expect_word = item.overlay.exists(key) ? item.overlay[key] : (prior.exists(key) ? prior[key] : '0);
      if (mem.words[key] != expect_word && !mutate_seen(key)) begin
        $fatal(1, "%s: memory at %0h is %0h, expected %0h", name, key << 3, mem.words[key], expect_word);
      end
    end
    $display("  %-44s %s", name, out_text(item.got));
  endtask

  // Directed tests edit page tables without fences, so each walk starts
  // with the caches cleared by their enables.
  task automatic flush_caches();
    sst_cfg_t saved;
    saved                = cfg;
    cfg.vs_cache_enable  = 0;
    cfg.g_cache_enable   = 0;
    cfg.ptp_cache_enable = 0;
    repeat (2) @(posedge clk);
    cfg = saved;
  endtask

  function automatic void caches_enable(bit on);
    cfg.vs_cache_enable  = on;
    cfg.g_cache_enable   = on;
    cfg.ptp_cache_enable = on;
  endfunction

  function automatic bit caches_on();
    return cfg.vs_cache_enable && cfg.g_cache_enable && cfg.ptp_cache_enable;
  endfunction

  function automatic sst_fence_t fence_of(sst_fence_kind_e kind, bit virt, int vmid, int asid, addr_t addr = 0,
                                          bit all_vmids = 0);
    sst_fence_t fence;
    fence           = '0;
    fence.kind      = kind;
    fence.virt      = virt;
    fence.vmid      = VMID_W'(vmid);
    fence.asid      = ASID_W'(asid);
    fence.addr      = VA_W'(addr);
    fence.all_vmids = all_vmids;
    return fence;
  endfunction

  // message from one issuer; the retire follows a few cycles later
  task automatic send_message(sst_fence_t fence, int issuer);
    @(negedge clk);
    message_next        = '0;
    message_next.issuer = CORE_ID_W'(issuer);
    message_next.dest   = '1;
    message_next.fence  = fence;
    message_request     = 1;
    @(negedge clk);
    @(negedge clk);
  endtask

  task automatic retire(int issuer);
    @(negedge clk);
    retire_request = MAX_CORES'(1) << issuer;
    @(negedge clk);
  endtask

  addr_t mutated_keys[$];

  function automatic bit mutate_seen(addr_t key);
    foreach (mutated_keys[index]) if (mutated_keys[index] == key) return 1;
    return 0;
  endfunction

  function automatic sst_ctx_t host_ctx(sst_mode_e mode, addr_t root);
    sst_ctx_t ctx;
    ctx         = '0;
    ctx.s1_mode = mode;
    ctx.asid    = 16'h1;
    ctx.s1_root = PPN_W'(root >> 12);
    return ctx;
  endfunction

  function automatic sst_ctx_t guest_ctx(sst_mode_e s1_mode, addr_t s1_root, sst_mode_e g_mode, addr_t g_root);
    sst_ctx_t ctx;
    ctx         = '0;
    ctx.virt    = 1;
    ctx.s1_mode = s1_mode;
    ctx.asid    = 16'h2;
    ctx.s1_root = PPN_W'(s1_root >> 12);
    ctx.g_mode  = g_mode;
    ctx.vmid    = 14'h5;
    ctx.g_root  = PPN_W'(g_root >> 12);
    return ctx;
  endfunction

  // new G-stage root, with the guest table region mapped by one 1 GiB leaf
  function automatic addr_t new_g_root(sst_mode_e mode, pte_t region_flags);
    addr_t root;
    root = builder.host_pages(4, 4);
    void'(builder.map(0, 1, root >> 12, mode, 64'h4000_0000 >> 12, 2,
                      make_pte(64'h40_0000_0000 >> 12, region_flags)));
    return root;
  endfunction

  // the G leaf PTE address of a guest page, found by the same raw lookup
  function automatic addr_t g_leaf_addr(addr_t g_root, sst_mode_e mode, addr_t gpa);
    addr_t table_addr;
    int    top;
    top        = levels_of(mode) - 1;
    table_addr = (g_root >> 12 & ~addr_t'(3)) << 12;
    for (int level = top; level >= 0; level--) begin
      addr_t slot;
      pte_t  pte;
      slot = table_addr + ((gpa >> (12 + 9 * level)) & ((level == top) ? 'h7ff : 'h1ff)) * 8;
      pte  = mem.read(slot);
      if (pte[1] || pte[3] || !pte[0]) return slot;
      table_addr = pte_ppn(pte) << 12;
    end
    return 0;
  endfunction

  function automatic void use_g(addr_t g_root, sst_mode_e mode);
    builder.g_root_ppn = g_root >> 12;
    builder.g_mode     = mode;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed: single stage
  // ---------------------------------------------------------------------------
  localparam pte_t LEAF_RWX = V | R | W | X | A | D;
  localparam pte_t LEAF_R   = V | R | A | D;

  task automatic test_single_stage();
    addr_t    root39;
    addr_t    root48;
    sst_ctx_t ctx39;
    sst_ctx_t ctx48;
    walk_item item;
    addr_t    slot;

    $display("single stage");
    root39 = builder.host_pages(1);
    root48 = builder.host_pages(1);
    ctx39  = host_ctx(MODE_SV39, root39);
    ctx48  = host_ctx(MODE_SV48, root48);

    // page sizes
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h00123, 0, make_pte('h8_1234, LEAF_RWX)));
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h00400, 1, make_pte('h8_4000, LEAF_RWX)));
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h40000, 2, make_pte('hc_0000, LEAF_RWX)));
    run_one("sv39 4k", ctx39, 'h00123, ACCESS_LOAD, FAULT_NONE, item);
    run_one("sv39 2m", ctx39, 'h00455, ACCESS_LOAD, FAULT_NONE, item);
    run_one("sv39 1g", ctx39, 'h4abcd, ACCESS_STORE, FAULT_NONE, item);
    void'(builder.map(0, 0, root48 >> 12, MODE_SV48, 'h1_0000_0123, 0, make_pte('h8_5555, LEAF_RWX)));
    void'(builder.map(0, 0, root48 >> 12, MODE_SV48, 'h1_0000_0400, 1, make_pte('h8_6000, LEAF_RWX)));
    void'(builder.map(0, 0, root48 >> 12, MODE_SV48, 'h1_0004_0000, 2, make_pte('h10_0000, LEAF_RWX)));
    void'(builder.map(0, 0, root48 >> 12, MODE_SV48, 'h8_0000_0000, 3, make_pte('h80_0000_0000, LEAF_RWX | G)));
    run_one("sv48 4k", ctx48, 'h1_0000_0123, ACCESS_LOAD, FAULT_NONE, item);
    run_one("sv48 2m", ctx48, 'h1_0000_05ff, ACCESS_FETCH, FAULT_NONE, item);
    run_one("sv48 1g", ctx48, 'h1_0007_ffff, ACCESS_LOAD, FAULT_NONE, item);
    run_one("sv48 512g", ctx48, 'h8_0712_3456, ACCESS_LOAD, FAULT_NONE, item);
    if (item.got.leaf.level != LEVEL_512G || !item.got.leaf.s1_perm.g) $fatal(1, "512g leaf level or global");

    // faults of the PTE itself
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h01001, 0, make_pte('h9_0001, R | A)));
    run_one("sv39 V clear", ctx39, 'h01001, ACCESS_LOAD, FAULT_PAGE, item);
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h01002, 0, make_pte('h9_0002, V | W | A | D)));
    run_one("sv39 W without R", ctx39, 'h01002, ACCESS_LOAD, FAULT_PAGE, item);
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h01003, 0, make_pte('h9_0003, LEAF_RWX) | (64'h1 << 63)));
    run_one("sv39 N bit", ctx39, 'h01003, ACCESS_LOAD, FAULT_PAGE, item);
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h01004, 0, make_pte('h9_0004, LEAF_RWX) | (64'h1 << 61)));
    run_one("sv39 PBMT NC, PBMTE clear", ctx39, 'h01004, ACCESS_LOAD, FAULT_NONE, item);
    if (item.got.leaf.s1_pbmt != PBMT_NC) $fatal(1, "PBMT of the leaf");
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h01005, 0, make_pte('h9_0005, LEAF_RWX) | (64'h1 << 54)));
    run_one("sv39 reserved bit 54", ctx39, 'h01005, ACCESS_LOAD, FAULT_PAGE, item);
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h01006, 0, make_pte('h9_0006, LEAF_R) | (64'h1 << 8)));
    run_one("sv39 RSW bits ignored", ctx39, 'h01006, ACCESS_LOAD, FAULT_NONE, item);

    // non-leaf encodings
    slot = builder.map(0, 0, root39 >> 12, MODE_SV39, 'h02000, 1, make_pte(builder.host_pages(1) >> 12, V | A));
    run_one("sv39 non-leaf with A", ctx39, 'h02000, ACCESS_LOAD, FAULT_PAGE, item);
    slot = builder.map(0, 0, root39 >> 12, MODE_SV39, 'h02200, 1, make_pte(builder.host_pages(1) >> 12, V | D));
    run_one("sv39 non-leaf with D", ctx39, 'h02200, ACCESS_LOAD, FAULT_PAGE, item);
    slot = builder.map(0, 0, root39 >> 12, MODE_SV39, 'h02400, 1, make_pte(builder.host_pages(1) >> 12, V | U));
    run_one("sv39 non-leaf with U", ctx39, 'h02400, ACCESS_LOAD, FAULT_PAGE, item);
    slot = builder.map(0, 0, root39 >> 12, MODE_SV39, 'h02601, 0, make_pte(builder.host_pages(1) >> 12, V));
    run_one("sv39 non-leaf at level 0", ctx39, 'h02601, ACCESS_LOAD, FAULT_PAGE, item);
    slot = builder.map(0, 0, root48 >> 12, MODE_SV48, 'h2_0000_0000, 3, make_pte(builder.host_pages(1) >> 12, V | G));
    void'(builder.map(0, 0, root48 >> 12, MODE_SV48, 'h2_0000_0007, 0, make_pte('h7_7777, LEAF_R)));
    run_one("sv48 global non-leaf", ctx48, 'h2_0000_0007, ACCESS_LOAD, FAULT_NONE, item);
    if (!item.got.leaf.s1_perm.g) $fatal(1, "global bit of a non-leaf not inherited");

    // misaligned superpages
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h03000, 1, make_pte('h8_8001, LEAF_RWX)));
    run_one("sv39 misaligned 2m", ctx39, 'h03000, ACCESS_LOAD, FAULT_PAGE, item);
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h80000, 2, make_pte('hc_0200, LEAF_RWX)));
    run_one("sv39 misaligned 1g", ctx39, 'h80000, ACCESS_LOAD, FAULT_PAGE, item);
    void'(builder.map(0, 0, root48 >> 12, MODE_SV48, 'h10_0000_0000, 3, make_pte('h80_0004_0000, LEAF_RWX)));
    run_one("sv48 misaligned 512g", ctx48, 'h10_0000_0000, ACCESS_LOAD, FAULT_PAGE, item);

    // unmapped
    run_one("sv39 unmapped", ctx39, 'h3_ffff, ACCESS_LOAD, FAULT_PAGE, item);

    // VS stage with the G stage Bare walks the same tables
    begin
      sst_ctx_t vs_only;
      vs_only = guest_ctx(MODE_SV39, root39, MODE_BARE, 0);
      run_one("vs-only sv39 4k", vs_only, 'h00123, ACCESS_LOAD, FAULT_NONE, item);
      if (item.got.leaf.gppn != item.got.leaf.ppn || item.got.leaf.g_level != LEVEL_512G) $fatal(1, "vs-only leaf");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed: G stage only
  // ---------------------------------------------------------------------------
  task automatic test_g_only();
    addr_t    g39;
    addr_t    g48;
    sst_ctx_t ctx39;
    sst_ctx_t ctx48;
    walk_item item;

    $display("G stage only");
    g39   = new_g_root(MODE_SV39, LEAF_RWX | U);
    g48   = new_g_root(MODE_SV48, LEAF_RWX | U);
    ctx39 = guest_ctx(MODE_BARE, 0, MODE_SV39, g39);
    ctx48 = guest_ctx(MODE_BARE, 0, MODE_SV48, g48);

    // top index bits 40:39 exercise the wide root
    void'(builder.map(0, 1, g39 >> 12, MODE_SV39, 'h1800_0123, 0, make_pte('h2_0123, LEAF_RWX | U)));
    void'(builder.map(0, 1, g39 >> 12, MODE_SV39, 'h1800_0400, 1, make_pte('h2_0400, LEAF_RWX | U)));
    void'(builder.map(0, 1, g39 >> 12, MODE_SV39, 'h1c00_0000, 2, make_pte('h4000_0000, LEAF_RWX | U)));
    run_one("sv39x4 4k", ctx39, 'h1800_0123, ACCESS_LOAD, FAULT_NONE, item);
    run_one("sv39x4 2m", ctx39, 'h1800_05aa, ACCESS_STORE, FAULT_NONE, item);
    run_one("sv39x4 1g", ctx39, 'h1c03_0001, ACCESS_FETCH, FAULT_NONE, item);
    void'(builder.map(0, 1, g48 >> 12, MODE_SV48, 'h30_0000_0123, 0, make_pte('h3_0123, LEAF_RWX | U)));
    void'(builder.map(0, 1, g48 >> 12, MODE_SV48, 'h38_0000_0000, 3, make_pte('h100_0000_0000, LEAF_RWX | U)));
    void'(builder.map(0, 1, g48 >> 12, MODE_SV48, 'h30_0004_0000, 2, make_pte('h1_0004_0000, LEAF_RWX | U)));
    run_one("sv48x4 4k", ctx48, 'h30_0000_0123, ACCESS_LOAD, FAULT_NONE, item);
    run_one("sv48x4 1g", ctx48, 'h30_0007_0123, ACCESS_LOAD, FAULT_NONE, item);
    run_one("sv48x4 512g", ctx48, 'h38_0234_5678, ACCESS_LOAD, FAULT_NONE, item);
    if (item.got.leaf.s1_level != LEVEL_512G || item.got.leaf.gppn != PPN_W'('h38_0234_5678)) begin
      $fatal(1, "G-only leaf placement");
    end

    // faults
    void'(builder.map(0, 1, g39 >> 12, MODE_SV39, 'h1800_1001, 0, make_pte('h2_1001, V | R | W | X | A | D)));
    run_one("sv39x4 leaf with U clear", ctx39, 'h1800_1001, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
    void'(builder.map(0, 1, g39 >> 12, MODE_SV39, 'h1800_1002, 0, make_pte('h2_1002, V | W | U)));
    run_one("sv39x4 W without R", ctx39, 'h1800_1002, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
    void'(builder.map(0, 1, g39 >> 12, MODE_SV39, 'h1802_0000, 1, make_pte('h2_0001, LEAF_RWX | U)));
    run_one("sv39x4 misaligned 2m", ctx39, 'h1802_0003, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
    run_one("sv39x4 unmapped", ctx39, 'h1804_0000, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
    void'(builder.map(0, 1, g48 >> 12, MODE_SV48, 'h30_8000_0000, 2, make_pte(builder.host_pages(1) >> 12, V | U)));
    run_one("sv48x4 non-leaf with U", ctx48, 'h30_8000_0000, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
    if (item.got.fault_gpa != 56'h30_8000_0000 << 12 || item.got.fault_implicit) $fatal(1, "leaf gpa report");
  endtask

  // ---------------------------------------------------------------------------
  // Directed: nested
  // ---------------------------------------------------------------------------
  task automatic test_nested();
    addr_t    g39;
    addr_t    g48;
    addr_t    vs39;
    addr_t    vs48;
    sst_ctx_t ctx;
    walk_item item;
    addr_t    slot;

    $display("nested");
    g39 = new_g_root(MODE_SV39, LEAF_RWX | U);
    g48 = new_g_root(MODE_SV48, LEAF_RWX | U);

    // data GPAs mapped in both G roots
    for (int index = 0; index < 2; index++) begin
      addr_t     g_root;
      sst_mode_e mode;
      g_root = (index == 0) ? g39 : g48;
      mode   = (index == 0) ? MODE_SV39 : MODE_SV48;
      void'(builder.map(0, 1, g_root >> 12, mode, 'h8_0000, 2, make_pte('h20_0000, LEAF_RWX | U)));
      void'(builder.map(0, 1, g_root >> 12, mode, 'hc_0000, 1, make_pte('h30_0000, LEAF_RWX | U)));
      void'(builder.map(0, 1, g_root >> 12, mode, 'hc_0200, 0, make_pte('h30_0755, LEAF_RWX | U)));
      void'(builder.map(0, 1, g_root >> 12, mode, 'hc_0201, 0, make_pte('h30_0756, V | R | U | A | D)));
    end

    use_g(g39, MODE_SV39);
    vs39 = builder.guest_page();
    void'(builder.map(1, 0, vs39 >> 12, MODE_SV39, 'h00010, 0, make_pte('hc_0200, LEAF_RWX)));
    void'(builder.map(1, 0, vs39 >> 12, MODE_SV39, 'h00200, 1, make_pte('h8_0200, LEAF_RWX)));
    void'(builder.map(1, 0, vs39 >> 12, MODE_SV39, 'h40000, 2, make_pte('h8_0000, LEAF_RWX)));
    void'(builder.map(1, 0, vs39 >> 12, MODE_SV39, 'h00011, 0, make_pte('hc_0201, LEAF_RWX)));
    ctx = guest_ctx(MODE_SV39, vs39, MODE_SV39, g39);
    run_one("sv39/sv39x4 4k over 4k", ctx, 'h00010, ACCESS_LOAD, FAULT_NONE, item);
    run_one("sv39/sv39x4 2m over 1g", ctx, 'h00345, ACCESS_LOAD, FAULT_NONE, item);
    run_one("sv39/sv39x4 1g over 1g", ctx, 'h4_1234, ACCESS_STORE, FAULT_NONE, item);
    if (item.got.leaf.level != LEVEL_1G) $fatal(1, "combined level");
    run_one("sv39/sv39x4 G store denied", ctx, 'h00011, ACCESS_STORE, FAULT_NONE, item);

    // VS Sv48 over Sv48x4 and mixed modes
    use_g(g48, MODE_SV48);
    vs48 = builder.guest_page();
    void'(builder.map(1, 0, vs48 >> 12, MODE_SV48, 'h7_0000_0010, 0, make_pte('hc_0200, LEAF_RWX)));
    void'(builder.map(1, 0, vs48 >> 12, MODE_SV48, 'h8_0000_0000, 3, make_pte('h0, LEAF_RWX)));
    ctx = guest_ctx(MODE_SV48, vs48, MODE_SV48, g48);
    run_one("sv48/sv48x4 4k", ctx, 'h7_0000_0010, ACCESS_LOAD, FAULT_NONE, item);
    run_one("sv48/sv48x4 512g over 1g", ctx, 'h8_0008_0123, ACCESS_LOAD, FAULT_NONE, item);
    run_one("sv48/sv48x4 512g, GPA unmapped", ctx, 'h8_0400_0000, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
    if (item.got.fault_implicit || item.got.fault_gpa != 56'h400_0000 << 12) $fatal(1, "leaf GPF report");
    if (item.got.leaf.s1_perm != '{r: 1, w: 1, x: 1, u: 0, g: 0, a: 1, d: 1} || item.got.leaf.s1_level != LEVEL_512G) begin
      $fatal(1, "VS leaf of a 512g final GPF");
    end

    // Final G-stage faults under a VS leaf that denies the store. The walk
    // reports the guest-page fault with the VS leaf, and the L1 decides.
    void'(builder.map(1, 0, vs48 >> 12, MODE_SV48, 'h7_0000_0011, 0, make_pte('hc_0300, V | R | X | A)));
    run_one("final G PTE invalid, VS leaf W clear", ctx, 'h7_0000_0011, ACCESS_STORE, FAULT_GUEST_PAGE, item);
    if (item.got.fault_implicit || item.got.fault_gpa != 56'hc_0300 << 12
        || item.got.leaf.s1_perm != '{r: 1, w: 0, x: 1, u: 0, g: 0, a: 1, d: 0}
        || item.got.leaf.s1_level != LEVEL_4K) begin
      $fatal(1, "VS leaf of a final GPF");
    end
    void'(builder.map(0, 1, g48 >> 12, MODE_SV48, 'hc_0202, 0, make_pte('h30_0757, LEAF_RWX)));
    void'(builder.map(1, 0, vs48 >> 12, MODE_SV48, 'h7_0000_0012, 0, make_pte('hc_0202, V | R | X | U | A)));
    run_one("final G leaf U clear, VS leaf user", ctx, 'h7_0000_0012, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
    if (item.got.fault_implicit || item.got.leaf.s1_perm != '{r: 1, w: 0, x: 1, u: 1, g: 0, a: 1, d: 0}) begin
      $fatal(1, "VS leaf of a final GPF on a G leaf with U clear");
    end

    // The final GPA is translated even when the VS leaf denies the walk's own
    // access, because merged requests of other types need the translation.
    void'(builder.map(1, 0, vs48 >> 12, MODE_SV48, 'h7_0000_0013, 0, make_pte('hc_0200, V | R | X | A)));
    run_one("VS leaf denies the store, G translated", ctx, 'h7_0000_0013, ACCESS_STORE, FAULT_NONE, item);
    if (item.got.leaf.ppn != PPN_W'('h30_0755) || !item.got.leaf.g_perm.w || item.got.leaf.s1_perm.w
        || item.got.leaf.s1_perm.d) begin
      $fatal(1, "G translation under a denying VS leaf");
    end

    // implicit faults, with the guest tables on 4 KiB G pages
    begin
      addr_t     g_fine;
      addr_t     vs_fine;
      addr_t     leaf_table_gpa;
      addr_t     pte_gpa;
      sst_ctx_t  fine;
      g_fine = builder.host_pages(4, 4);
      use_g(g_fine, MODE_SV39);
      void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hc_0200, 0, make_pte('h30_0755, LEAF_RWX | U)));
      vs_fine = alloc_fine_guest_page(g_fine, LEAF_RWX | U);
      fine = guest_ctx(MODE_SV39, vs_fine, MODE_SV39, g_fine);

      // build a chain whose leaf table sits on its own G page
      leaf_table_gpa = map_fine_chain(g_fine, vs_fine, 'h00020, make_pte('hc_0200, LEAF_RWX));
      pte_gpa        = leaf_table_gpa + ('h020 & 'h1ff) * 8;
      run_one("nested fine 4k", fine, 'h00020, ACCESS_LOAD, FAULT_NONE, item);

      slot = g_leaf_addr(g_fine, MODE_SV39, leaf_table_gpa);
      mem.write(slot, mem.read(slot) & ~V);
      run_one("implicit read, G leaf invalid", fine, 'h00020, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
      if (!item.got.fault_implicit || item.got.fault_gpa != 56'(pte_gpa)) $fatal(1, "implicit GPF report");
      mem.write(slot, (mem.read(slot) | V) & ~(R | W));
      run_one("implicit read, G leaf X only", fine, 'h00020, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
      run_one("implicit read, X only, MXR ignored", fine, 'h00020, ACCESS_LOAD, FAULT_GUEST_PAGE, item, PRIV_S, 0, 1);
      mem.write(slot, mem.read(slot) & ~U | R | W);
      run_one("implicit read, G leaf U clear", fine, 'h00020, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
      mem.write(slot, (mem.read(slot) | U) & ~(A | D));
      run_one("implicit read sets G A", fine, 'h00020, ACCESS_LOAD, FAULT_NONE, item);
      if (!mem.read(slot)[6] || mem.read(slot)[7]) $fatal(1, "implicit read A/D of the G leaf");
      mem.write(slot, mem.read(slot) & ~(A | D));
      cfg.hw_ad_enable = 0;
      run_one("implicit read, G A clear, no hw A/D", fine, 'h00020, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
      cfg.hw_ad_enable = 1;

      // implicit write for the VS A/D update
      leaf_table_gpa = map_fine_chain(g_fine, vs_fine, 'h00021, make_pte('hc_0200, V | R | W | X));
      slot = g_leaf_addr(g_fine, MODE_SV39, leaf_table_gpa);
      mem.write(slot, mem.read(slot) & ~(W | D));
      run_one("VS A update, G leaf read-only", fine, 'h00021, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
      if (!item.got.fault_implicit || item.got.fault_gpa != 56'(leaf_table_gpa + 'h21 * 8)) $fatal(1, "write GPF");
      mem.write(slot, mem.read(slot) | W);
      run_one("VS A update sets G A and D first", fine, 'h00021, ACCESS_STORE, FAULT_NONE, item);
      if ((mem.read(slot) & (A | D)) != (A | D)) $fatal(1, "implicit write A/D of the G leaf");

      // The denied A/D write wins over the final translation, and nothing is written.
      void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hc_0210, 0, make_pte('h30_0760, LEAF_RWX)));
      void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hc_0211, 0, make_pte('h30_0761, LEAF_R | U)));
      void'(map_fine_chain(g_fine, vs_fine, 'h00023, make_pte('hc_0210, V | R | W)));
      void'(map_fine_chain(g_fine, vs_fine, 'h00024, make_pte('hc_0211, V | R | W | A)));
      void'(map_fine_chain(g_fine, vs_fine, 'h00025, make_pte('hc_0210, V | R)));
      void'(map_fine_chain(g_fine, vs_fine, 'h00026, make_pte(64'h300_0000_0000 >> 12, V | R | W)));
      mem.write(slot, mem.read(slot) & ~W);
      run_one("A write denied before final G U clear", fine, 'h00023, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
      if (!item.got.fault_implicit || item.got.fault_gpa != 56'(leaf_table_gpa + 'h23 * 8)) $fatal(1, "order GPF");
      run_one("A write denied, store", fine, 'h00023, ACCESS_STORE, FAULT_GUEST_PAGE, item);
      if (!item.got.fault_implicit) $fatal(1, "order GPF, store");
      run_one("D write denied before final G store denial", fine, 'h00024, ACCESS_STORE, FAULT_GUEST_PAGE, item);
      if (!item.got.fault_implicit || item.got.fault_gpa != 56'(leaf_table_gpa + 'h24 * 8)) $fatal(1, "D order GPF");

      // the denial carries the VS-stage leaf, so merged waiters can be judged
      if (!item.got.ad_write_checked || item.got.leaf.s1_level != LEVEL_4K
          || item.got.leaf.s1_perm != '{r: 1, w: 1, x: 0, u: 0, g: 0, a: 1, d: 0}) begin
        $fatal(1, "denied A/D write report");
      end
      run_one("D clear, load needs no write", fine, 'h00024, ACCESS_LOAD, FAULT_NONE, item);
      if (item.got.ad_write_checked) $fatal(1, "A/D write read-only page reported writable");
      run_one("A clear, VS leaf denies the store", fine, 'h00025, ACCESS_STORE, FAULT_GUEST_PAGE, item);
      if (item.got.fault_implicit || item.got.fault_gpa != 56'hc_0210 << 12) $fatal(1, "VS-denied order");
      if (item.got.ad_write_checked) $fatal(1, "A/D write reported checked on a read-only page");
      run_one("A write denied before final GPA range", fine, 'h00026, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
      if (!item.got.fault_implicit) $fatal(1, "order GPF, GPA range");
      cfg.hw_ad_enable = 0;
      run_one("A clear, no hw A/D, final G U clear", fine, 'h00023, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
      if (item.got.fault_implicit) $fatal(1, "order without hw A/D");
      cfg.hw_ad_enable = 1;
      mem.write(slot, mem.read(slot) | W);
      run_one("D clear, load, A/D write permitted", fine, 'h00024, ACCESS_LOAD, FAULT_NONE, item);
      if (!item.got.ad_write_checked) $fatal(1, "permitted A/D write not reported");
      run_one("A clear, VS leaf denies the store, write permitted", fine, 'h00025, ACCESS_STORE,
              FAULT_GUEST_PAGE, item);
      if (!item.got.ad_write_checked || item.got.fault_implicit) $fatal(1, "permitted A/D write on a final GPF");

      // intermediate and leaf GPAs out of the Sv39x4 range
      builder.table_write(1, vs_fine + 1 * 8, make_pte(64'h200_0000_0000 >> 12, V));
      run_one("intermediate GPA out of range", fine, 'h40022, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
      if (!item.got.fault_implicit || item.got.fault_gpa != 56'h200_0000_0000) $fatal(1, "table GPA report");
      builder.table_write(1, vs_fine + 2 * 8, make_pte(64'h300_0000_0000 >> 12, LEAF_RWX));
      run_one("leaf GPA out of range", fine, 'h80022, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
      if (item.got.fault_implicit || item.got.fault_gpa != 56'h300_0002_2000) $fatal(1, "leaf GPA report");
    end

    // longest walk: Sv48 over Sv48x4 with every page 4 KiB
    begin
      addr_t    g_fine;
      addr_t    vs_fine;
      sst_ctx_t fine;
      int       reads;
      int       want;
      addr_t    gpas[$];
      g_fine = builder.host_pages(4, 4);
      use_g(g_fine, MODE_SV48);
      void'(builder.map(0, 1, g_fine >> 12, MODE_SV48, 'h1_2345_6789, 0, make_pte('h30_0757, LEAF_RWX | U)));
      vs_fine = alloc_fine_guest_page(g_fine, LEAF_RWX | U, MODE_SV48);
      void'(map_fine_chain(g_fine, vs_fine, 'h5_0000_0020, make_pte('h1_2345_6789, LEAF_RWX), MODE_SV48, MODE_SV48));
      fine  = guest_ctx(MODE_SV48, vs_fine, MODE_SV48, g_fine);
      chain_gpas(vs_fine, 'h5_0000_0020, MODE_SV48, gpas);
      gpas.push_back(64'h1_2345_6789 << 12);
      want  = nested_reads(gpas, 4, 4, caches_on());
      if (!caches_on() && want != 24) $fatal(1, "longest walk model gives %0d reads", want);
      reads = op_count[MEM_READ];
      run_one("sv48/sv48x4 all 4k pages", fine, 'h5_0000_0020, ACCESS_LOAD, FAULT_NONE, item);
      reads = op_count[MEM_READ] - reads;
      if (reads != want) $fatal(1, "longest walk made %0d reads, expected %0d", reads, want);
      $display("  longest walk made %0d reads", reads);
    end
  endtask

  // guest table page with its own 4 KiB G leaf
  function automatic addr_t alloc_fine_guest_page(addr_t g_root, pte_t flags, sst_mode_e g_mode = MODE_SV39);
    addr_t gpa;
    gpa = builder.guest_page();
    void'(builder.map(0, 1, g_root >> 12, g_mode, gpa >> 12, 0, make_pte(builder.host_pages(1) >> 12, flags)));
    return gpa;
  endfunction

  // Sv39 chain for one VA with fresh tables on their own G pages, returns the
  // GPA of the table that holds the leaf
  function automatic addr_t map_fine_chain(addr_t g_root, addr_t vs_root, addr_t vpn, pte_t leaf,
                                           sst_mode_e vs_mode = MODE_SV39, sst_mode_e g_mode = MODE_SV39);
    addr_t table_gpa;
    table_gpa = vs_root;
    for (int level = levels_of(vs_mode) - 1; level > 0; level--) begin
      addr_t slot;
      pte_t  pte;
      slot = table_gpa + ((vpn >> (9 * level)) & 'h1ff) * 8;
      pte  = builder.table_read(1, slot);
      if (!pte[0]) begin
        pte = make_pte(alloc_fine_guest_page(g_root, LEAF_RWX | U, g_mode) >> 12, V);
        builder.table_write(1, slot, pte);
      end
      table_gpa = pte_ppn(pte) << 12;
    end
    builder.table_write(1, table_gpa + (vpn & 'h1ff) * 8, leaf);
    return table_gpa;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed: A/D updates and the exclusive procedure
  // ---------------------------------------------------------------------------
  task automatic test_ad();
    addr_t    root;
    sst_ctx_t ctx;
    walk_item item;
    addr_t    slot;

    $display("A/D updates");
    root = builder.host_pages(1);
    ctx  = host_ctx(MODE_SV39, root);

    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00100, 0, make_pte('h5_0100, V | R | W));
    run_one("load sets A", ctx, 'h00100, ACCESS_LOAD, FAULT_NONE, item);
    if (mem.read(slot) != make_pte('h5_0100, V | R | W | A)) $fatal(1, "A not set");
    run_one("store sets D", ctx, 'h00100, ACCESS_STORE, FAULT_NONE, item);
    if (mem.read(slot) != make_pte('h5_0100, V | R | W | A | D)) $fatal(1, "D not set");

    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00101, 0, make_pte('h5_0101, V | R));
    run_one("store not permitted, no update", ctx, 'h00101, ACCESS_STORE, FAULT_NONE, item);
    if (item.got.leaf.s1_perm.a) $fatal(1, "A reported set");
    run_one("user load of S page, no update", ctx, 'h00101, ACCESS_LOAD, FAULT_NONE, item, PRIV_U);
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00102, 0, make_pte('h5_0102, V | R | U));
    run_one("S load of U page without SUM", ctx, 'h00102, ACCESS_LOAD, FAULT_NONE, item);
    run_one("S load of U page with SUM", ctx, 'h00102, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 1);
    if (!mem.read(slot)[6]) $fatal(1, "A not set with SUM");

    cfg.hw_ad_enable = 0;
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00103, 0, make_pte('h5_0103, V | R | W));
    run_one("hw A/D disabled", ctx, 'h00103, ACCESS_STORE, FAULT_NONE, item);
    cfg.hw_ad_enable = 1;

    // competing writer
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00104, 0, make_pte('h5_0104, V | R | W));
    mem.competing[slot >> 3] = 3;
    run_one("exclusive fails 3 times", ctx, 'h00104, ACCESS_STORE, FAULT_NONE, item);
    if (item.got.rewalk || !item.got.leaf.s1_perm.d) $fatal(1, "retry did not succeed");
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00105, 0, make_pte('h5_0105, V | R | W));
    mem.competing[slot >> 3] = 16;
    run_one("exclusive fails to the limit", ctx, 'h00105, ACCESS_LOAD, FAULT_NONE, item);
    if (!item.got.rewalk) $fatal(1, "no rewalk at the limit");
    mem.competing.delete();
    cfg.ad_retry_limit = 4;
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00106, 0, make_pte('h5_0106, V | R | W));
    mem.competing[slot >> 3] = 3;
    run_one("limit 4, fails 3", ctx, 'h00106, ACCESS_LOAD, FAULT_NONE, item);
    if (item.got.rewalk) $fatal(1, "rewalk below the limit");
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00107, 0, make_pte('h5_0107, V | R | W));
    mem.competing[slot >> 3] = 4;
    run_one("limit 4, fails 4", ctx, 'h00107, ACCESS_LOAD, FAULT_NONE, item);
    if (!item.got.rewalk) $fatal(1, "no rewalk at limit 4");
    mem.competing.delete();
    cfg.ad_retry_limit = AD_RETRY_W'(AD_RETRY_RESET);

    // errors
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00108, 0, make_pte('h5_0108, V | R | W));
    mem.excl_error[slot >> 3] = 1;
    run_one("exclusive read without EXOKAY", ctx, 'h00108, ACCESS_LOAD, FAULT_ACCESS, item);
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00109, 0, make_pte('h5_0109, V | R | W));
    mem.write_error[slot >> 3] = 1;
    run_one("write error", ctx, 'h00109, ACCESS_LOAD, FAULT_ACCESS, item);
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h0010a, 0, make_pte('h5_010a, LEAF_RWX));
    mem.read_error[slot >> 3] = 1;
    run_one("read error on the leaf", ctx, 'h0010a, ACCESS_LOAD, FAULT_ACCESS, item);
    mem.read_error[(root + 8 * ('h40022 >> 18)) >> 3] = 1;
    run_one("read error on the root", ctx, 'h40022, ACCESS_LOAD, FAULT_ACCESS, item);
    mem.clear_controls();

    // PTE changed between the walk and the exclusive read
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h0010b, 0, make_pte('h5_010b, V | R | W));
    mutate_on_excl[slot >> 3] = make_pte('h6_010b, V | R | W);
    mutated_keys.push_back(slot >> 3);
    exact_mode = 0;
    item = queue_walk(ctx, 'h0010b, ACCESS_LOAD);
    wait_idle();
    if (item.got.fault != FAULT_NONE || item.got.leaf.ppn != PPN_W'('h6_010b) || !item.got.leaf.s1_perm.a) begin
      $fatal(1, "restart after a changed PTE: %s", out_text(item.got));
    end
    if (mem.read(slot) != make_pte('h6_010b, V | R | W | A)) $fatal(1, "restart memory");
    $display("  %-44s %s", "PTE changed before exclusive, restart", out_text(item.got));

    // nested, both stages need A
    begin
      addr_t    g_root;
      addr_t    vs_root;
      addr_t    vs_slot;
      addr_t    g_slot;
      g_root = new_g_root(MODE_SV39, V | R | W | X | U);
      void'(builder.map(0, 1, g_root >> 12, MODE_SV39, 'hd_0000, 0, make_pte('h31_0000, V | R | W | X | U)));
      use_g(g_root, MODE_SV39);
      vs_root = builder.guest_page();
      vs_slot = builder.map(1, 0, vs_root >> 12, MODE_SV39, 'h00300, 0, make_pte('hd_0000, V | R | W));
      ctx = guest_ctx(MODE_SV39, vs_root, MODE_SV39, g_root);
      run_one("nested store, A/D in every stage", ctx, 'h00300, ACCESS_STORE, FAULT_NONE, item);
      g_slot = g_leaf_addr(g_root, MODE_SV39, 'hd_0000 << 12);
      if ((mem.read(g_slot) & (A | D)) != (A | D)) $fatal(1, "G leaf A/D");
      if ((builder.table_read(1, vs_slot) & (A | D)) != (A | D)) $fatal(1, "VS leaf A/D");
      if ((mem.read(g_leaf_addr(g_root, MODE_SV39, 64'h4000_0000)) & (A | D)) != (A | D)) $fatal(1, "PTG A/D");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed: Svnapot and Svpbmt
  // ---------------------------------------------------------------------------
  // Expected results come from the model. The explicit checks below name the
  // field each case is about, with values worked out from the page tables.
  function automatic void expect_leaf(string name, walk_item item, addr_t ppn, sst_level_e level, bit napot);
    if (item.got.leaf.ppn != PPN_W'(ppn) || item.got.leaf.level != level || item.got.leaf.napot != napot) begin
      $fatal(1, "%s: ppn %0h level %0d napot %0b, expected %0h %0d %0b", name, item.got.leaf.ppn,
             item.got.leaf.level, item.got.leaf.napot, ppn, level, napot);
    end
  endfunction

  // sixteen identical PTEs of one 64 KiB region, returns their slots
  function automatic void map_napot(bit g_stage, addr_t root, sst_mode_e mode, addr_t first_page, addr_t ppn,
                                    pte_t flags, ref addr_t slots[$]);
    slots.delete();
    for (int page = 0; page < 16; page++) begin
      slots.push_back(builder.map(0, g_stage, root >> 12, mode, first_page + page, 0, make_napot_pte(ppn, flags)));
    end
  endfunction

  // every PTE of the region as written, but for the A/D bits set in one
  function automatic void expect_region(string name, addr_t slots[$], addr_t ppn, pte_t flags, int touched,
                                        pte_t set_bits);
    foreach (slots[page]) begin
      pte_t want;
      want = make_napot_pte(ppn, flags) | ((page == touched) ? set_bits : '0);
      if (mem.read(slots[page]) != want) begin
        $fatal(1, "%s: PTE %0d is %0h, expected %0h", name, page, mem.read(slots[page]), want);
      end
    end
  endfunction

  localparam int NAPOT_LOW_BITS[6] = '{0, 4, 8, 9, 12, 15};

  task automatic test_napot_single();
    addr_t    root39;
    addr_t    root48;
    sst_ctx_t ctx39;
    sst_ctx_t ctx48;
    walk_item item;
    addr_t    slots[$];
    addr_t    slot;

    $display("Svnapot and Svpbmt, single stage");
    root39 = builder.host_pages(1);
    root48 = builder.host_pages(1);
    ctx39  = host_ctx(MODE_SV39, root39);
    ctx48  = host_ctx(MODE_SV48, root48);

    // 64 KiB pages
    map_napot(0, root39, MODE_SV39, 'h01230, 'h8_5670, LEAF_RWX, slots);
    run_one("sv39 napot page 0", ctx39, 'h01230, ACCESS_LOAD, FAULT_NONE, item);
    expect_leaf("sv39 napot page 0", item, 'h8_5670, LEVEL_4K, 1);
    run_one("sv39 napot page 5", ctx39, 'h01235, ACCESS_FETCH, FAULT_NONE, item);
    expect_leaf("sv39 napot page 5", item, 'h8_5675, LEVEL_4K, 1);
    run_one("sv39 napot page 15", ctx39, 'h0123f, ACCESS_STORE, FAULT_NONE, item);
    expect_leaf("sv39 napot page 15", item, 'h8_567f, LEVEL_4K, 1);
    if (!item.got.leaf.s1_napot || item.got.leaf.g_napot) $fatal(1, "sv39 napot stage forms");
    map_napot(0, root48, MODE_SV48, 'h3_0000_1230, 'h9_1110, LEAF_RWX, slots);
    run_one("sv48 napot page 10", ctx48, 'h3_0000_123a, ACCESS_LOAD, FAULT_NONE, item);
    expect_leaf("sv48 napot page 10", item, 'h9_111a, LEVEL_4K, 1);

    // A/D of a NAPOT PTE: only the PTE read, written back as read
    map_napot(0, root39, MODE_SV39, 'h01240, 'h8_5680, V | R | W, slots);
    run_one("sv39 napot store sets A/D in its PTE", ctx39, 'h01249, ACCESS_STORE, FAULT_NONE, item);
    expect_region("sv39 napot store", slots, 'h8_5680, V | R | W, 9, A | D);
    run_one("sv39 napot load sets A in its PTE", ctx39, 'h01242, ACCESS_LOAD, FAULT_NONE, item);
    if (mem.read(slots[2]) != make_napot_pte('h8_5680, V | R | W | A)) $fatal(1, "napot load A");

    // reserved N encodings
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h04000, 1, make_pte('h8_8000, LEAF_RWX) | N));
    run_one("sv39 N at level 1", ctx39, 'h04008, ACCESS_LOAD, FAULT_PAGE, item);
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h100000, 2, make_pte('h100_0000, LEAF_RWX) | N));
    run_one("sv39 N at level 2", ctx39, 'h100008, ACCESS_LOAD, FAULT_PAGE, item);
    void'(builder.map(0, 0, root48 >> 12, MODE_SV48, 'h4_0000_0000, 3, make_pte('h80_0000_0000, LEAF_RWX) | N));
    run_one("sv48 N at level 3", ctx48, 'h4_0000_0008, ACCESS_LOAD, FAULT_PAGE, item);
    foreach (NAPOT_LOW_BITS[index]) begin
      int low;
      low = NAPOT_LOW_BITS[index];
      void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h04800 + low, 0, make_pte('h8_9000 + low, LEAF_RWX) | N));
      run_one($sformatf("sv39 N with PPN bits 3:0 %b", 4'(low)), ctx39, 'h04800 + low, ACCESS_LOAD,
              (low == 8) ? FAULT_NONE : FAULT_PAGE, item);
    end
    slot = builder.map(0, 0, root39 >> 12, MODE_SV39, 'h05000, 1, make_pte(builder.host_pages(1) >> 12, V) | N);
    run_one("sv39 non-leaf with N", ctx39, 'h05000, ACCESS_LOAD, FAULT_PAGE, item);
    slot = builder.map(0, 0, root39 >> 12, MODE_SV39, 'h05200, 1,
                       make_pte(builder.host_pages(1) >> 12, V) | PBMT_NC_BITS);
    run_one("sv39 non-leaf with PBMT NC", ctx39, 'h05200, ACCESS_LOAD, FAULT_PAGE, item, PRIV_S, 0, 0, 0, 1);
    slot = builder.map(0, 0, root39 >> 12, MODE_SV39, 'h140000, 2,
                       make_pte(builder.host_pages(1) >> 12, V) | PBMT_IO_BITS);
    run_one("sv39 level 2 non-leaf with PBMT IO", ctx39, 'h140000, ACCESS_LOAD, FAULT_PAGE, item, PRIV_S, 0, 0, 0, 1);
    slot = builder.map(0, 0, root48 >> 12, MODE_SV48, 'h5_0000_0000, 3,
                       make_pte(builder.host_pages(1) >> 12, V) | N);
    run_one("sv48 level 3 non-leaf with N", ctx48, 'h5_0000_0000, ACCESS_LOAD, FAULT_PAGE, item);

    // PBMT
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h06000, 0, make_pte('h8_a000, LEAF_RWX) | PBMT_BAD));
    run_one("sv39 PBMT 3, PBMTE set", ctx39, 'h06000, ACCESS_LOAD, FAULT_PAGE, item, PRIV_S, 0, 0, 0, 1);
    slot = builder.map(0, 0, root39 >> 12, MODE_SV39, 'h06001, 0, make_pte('h8_a001, V | R | W) | PBMT_NC_BITS);
    run_one("sv39 NC, PBMTE clear, no A/D", ctx39, 'h06001, ACCESS_STORE, FAULT_NONE, item);
    if (item.got.leaf.s1_pbmt != PBMT_NC || item.got.leaf.s1_perm.a || mem.read(slot)[6]) $fatal(1, "NC, PBMTE clear");
    run_one("sv39 NC, PBMTE set", ctx39, 'h06001, ACCESS_STORE, FAULT_NONE, item, PRIV_S, 0, 0, 0, 1);
    if (item.got.leaf.s1_pbmt != PBMT_NC || (mem.read(slot) & (A | D)) != (A | D)) $fatal(1, "NC, PBMTE set");
    void'(builder.map(0, 0, root39 >> 12, MODE_SV39, 'h06200, 1, make_pte('h8_a200, LEAF_RWX) | PBMT_IO_BITS));
    run_one("sv39 2m IO, PBMTE set", ctx39, 'h06234, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 0, 1);
    if (item.got.leaf.s1_pbmt != PBMT_IO || item.got.leaf.g_pbmt != PBMT_PMA) $fatal(1, "2m IO");
    map_napot(0, root48, MODE_SV48, 'h3_0000_1250, 'h9_1130, V | R | A | PBMT_IO_BITS, slots);
    run_one("sv48 napot IO, PBMTE clear", ctx48, 'h3_0000_1253, ACCESS_LOAD, FAULT_NONE, item);
    if (item.got.leaf.s1_pbmt != PBMT_IO || !item.got.leaf.napot) $fatal(1, "napot IO");
    begin
      sst_ctx_t vs_only;
      vs_only = guest_ctx(MODE_SV39, root39, MODE_BARE, 0);
      run_one("vs-only NC, henvcfg PBMTE set", vs_only, 'h06001, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 0, 1);
      if (item.got.leaf.s1_pbmt != PBMT_NC || item.got.leaf.g_pbmt != PBMT_PMA) $fatal(1, "vs-only NC");
      run_one("vs-only napot", vs_only, 'h01237, ACCESS_LOAD, FAULT_NONE, item);
      expect_leaf("vs-only napot", item, 'h8_5677, LEVEL_4K, 1);
    end
  endtask

  task automatic test_napot_g_only();
    addr_t    g39;
    addr_t    g48;
    sst_ctx_t ctx39;
    sst_ctx_t ctx48;
    walk_item item;
    addr_t    slots[$];
    addr_t    slot;

    $display("Svnapot and Svpbmt, G stage only");
    g39   = new_g_root(MODE_SV39, LEAF_RWX | U);
    g48   = new_g_root(MODE_SV48, LEAF_RWX | U);
    ctx39 = guest_ctx(MODE_BARE, 0, MODE_SV39, g39);
    ctx48 = guest_ctx(MODE_BARE, 0, MODE_SV48, g48);

    map_napot(1, g39, MODE_SV39, 'h1900_0120, 'h2_2340, LEAF_RWX | U, slots);
    run_one("sv39x4 napot page 7", ctx39, 'h1900_0127, ACCESS_LOAD, FAULT_NONE, item);
    expect_leaf("sv39x4 napot page 7", item, 'h2_2347, LEVEL_4K, 1);
    if (!item.got.leaf.g_napot || !item.got.leaf.s1_napot || item.got.leaf.s1_pbmt != PBMT_PMA) begin
      $fatal(1, "G-only napot stage forms");
    end
    map_napot(1, g48, MODE_SV48, 'h30_0000_0130, 'h3_3330, LEAF_RWX | U, slots);
    run_one("sv48x4 napot page 14", ctx48, 'h30_0000_013e, ACCESS_STORE, FAULT_NONE, item);
    expect_leaf("sv48x4 napot page 14", item, 'h3_333e, LEVEL_4K, 1);

    // A/D of a G-stage NAPOT PTE
    map_napot(1, g39, MODE_SV39, 'h1900_0130, 'h2_2350, V | R | W | U, slots);
    run_one("sv39x4 napot store sets A/D in its PTE", ctx39, 'h1900_013c, ACCESS_STORE, FAULT_NONE, item);
    expect_region("sv39x4 napot store", slots, 'h2_2350, V | R | W | U, 12, A | D);

    // reserved encodings
    void'(builder.map(0, 1, g39 >> 12, MODE_SV39, 'h1900_0400, 1, make_pte('h2_4000, LEAF_RWX | U) | N));
    run_one("sv39x4 N at level 1", ctx39, 'h1900_0403, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
    if (item.got.fault_implicit || item.got.fault_gpa != 56'h1900_0403 << 12) $fatal(1, "G N level 1 report");
    void'(builder.map(0, 1, g48 >> 12, MODE_SV48, 'h31_0000_0000, 2, make_pte('h4_0000_0000, LEAF_RWX | U) | N));
    run_one("sv48x4 N at level 2", ctx48, 'h31_0000_0001, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
    void'(builder.map(0, 1, g39 >> 12, MODE_SV39, 'h1900_0140, 0, make_pte('h2_2344, LEAF_RWX | U) | N));
    run_one("sv39x4 N with PPN bits 3:0 0100", ctx39, 'h1900_0140, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
    void'(builder.map(0, 1, g39 >> 12, MODE_SV39, 'h1900_0141, 0, make_pte('h2_2341, LEAF_RWX | U) | PBMT_BAD));
    run_one("sv39x4 PBMT 3", ctx39, 'h1900_0141, ACCESS_LOAD, FAULT_GUEST_PAGE, item, PRIV_S, 0, 0, 0, 1, 1);
    slot = builder.map(0, 1, g39 >> 12, MODE_SV39, 'h1900_0600, 1,
                       make_pte(builder.host_pages(1) >> 12, V) | PBMT_NC_BITS);
    run_one("sv39x4 non-leaf with PBMT NC", ctx39, 'h1900_0600, ACCESS_LOAD, FAULT_GUEST_PAGE, item, PRIV_S, 0, 0, 0,
            1, 1);
    slot = builder.map(0, 1, g39 >> 12, MODE_SV39, 'h1900_0800, 1, make_pte(builder.host_pages(1) >> 12, V) | N);
    run_one("sv39x4 non-leaf with N", ctx39, 'h1900_0800, ACCESS_LOAD, FAULT_GUEST_PAGE, item);

    // PBMT with menvcfg.PBMTE clear and set
    slot = builder.map(0, 1, g39 >> 12, MODE_SV39, 'h1900_0142, 0, make_pte('h2_2342, V | R | W | U) | PBMT_IO_BITS);
    run_one("sv39x4 IO, PBMTE clear, no A/D", ctx39, 'h1900_0142, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 0, 1);
    if (item.got.leaf.g_pbmt != PBMT_IO || item.got.leaf.s1_pbmt != PBMT_PMA || mem.read(slot)[6]) begin
      $fatal(1, "G IO, PBMTE clear");
    end
    run_one("sv39x4 IO, PBMTE set", ctx39, 'h1900_0142, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 0, 0, 1);
    if (item.got.leaf.g_pbmt != PBMT_IO || !mem.read(slot)[6]) $fatal(1, "G IO, PBMTE set");
    map_napot(1, g39, MODE_SV39, 'h1900_0150, 'h2_2360, LEAF_RWX | U | PBMT_NC_BITS, slots);
    run_one("sv39x4 napot NC", ctx39, 'h1900_0151, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 0, 0, 1);
    if (item.got.leaf.g_pbmt != PBMT_NC || !item.got.leaf.g_napot) $fatal(1, "G napot NC");
  endtask

  task automatic test_napot_nested();
    addr_t    g_fine;
    addr_t    vs_fine;
    sst_ctx_t fine;
    walk_item item;
    addr_t    slots[$];
    addr_t    gpas[$];
    addr_t    leaf_table_gpa;
    addr_t    slot;
    addr_t    ptg_slot;
    pte_t     saved;

    $display("Svnapot and Svpbmt, nested");
    g_fine = builder.host_pages(4, 4);
    use_g(g_fine, MODE_SV39);

    // data pages in the G stage: 4 KiB, NAPOT and 2 MiB
    void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hd_0105, 0, make_pte('h31_0505, LEAF_RWX | U)));
    void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hd_0100, 0, make_pte('h31_0500, LEAF_RWX | U)));
    map_napot(1, g_fine, MODE_SV39, 'hd_0200, 'h31_0200, LEAF_RWX | U, slots);
    void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hd_0400, 1, make_pte('h31_0400, LEAF_RWX | U)));
    vs_fine = alloc_fine_guest_page(g_fine, LEAF_RWX | U);
    fine    = guest_ctx(MODE_SV39, vs_fine, MODE_SV39, g_fine);

    // sizes of the two stages
    for (int page = 0; page < 16; page++) begin
      void'(map_fine_chain(g_fine, vs_fine, 'h00030 + page, make_napot_pte('hd_0100, LEAF_RWX)));
      void'(map_fine_chain(g_fine, vs_fine, 'h00040 + page, make_napot_pte('hd_0400, LEAF_RWX)));
      void'(map_fine_chain(g_fine, vs_fine, 'h00060 + page, make_napot_pte('hd_0200, LEAF_RWX)));
    end
    void'(map_fine_chain(g_fine, vs_fine, 'h00050, make_pte('hd_0203, LEAF_RWX)));
    run_one("VS napot over G 4k", fine, 'h00035, ACCESS_LOAD, FAULT_NONE, item);
    expect_leaf("VS napot over G 4k", item, 'h31_0505, LEVEL_4K, 0);
    if (!item.got.leaf.s1_napot || item.got.leaf.g_napot || item.got.leaf.gppn != PPN_W'('hd_0105)) begin
      $fatal(1, "VS napot over G 4k forms");
    end
    run_one("VS napot over G 2m", fine, 'h0004b, ACCESS_STORE, FAULT_NONE, item);
    expect_leaf("VS napot over G 2m", item, 'h31_040b, LEVEL_4K, 1);
    run_one("VS 4k over G napot", fine, 'h00050, ACCESS_LOAD, FAULT_NONE, item);
    expect_leaf("VS 4k over G napot", item, 'h31_0203, LEVEL_4K, 0);
    if (item.got.leaf.s1_napot || !item.got.leaf.g_napot) $fatal(1, "VS 4k over G napot forms");
    run_one("VS napot over G napot", fine, 'h0006e, ACCESS_FETCH, FAULT_NONE, item);
    expect_leaf("VS napot over G napot", item, 'h31_020e, LEVEL_4K, 1);
    void'(map_fine_chain(g_fine, vs_fine, 'h00200, '0));
    gpas.delete();
    chain_gpas(vs_fine, 'h00200, MODE_SV39, gpas);
    builder.table_write(1, gpas[1] + 1 * 8, make_pte('hd_0200, LEAF_RWX));
    run_one("VS 2m over G napot", fine, 'h00209, ACCESS_LOAD, FAULT_NONE, item);
    expect_leaf("VS 2m over G napot", item, 'h31_0209, LEVEL_4K, 1);
    if (item.got.leaf.s1_level != LEVEL_2M || item.got.leaf.g_level != LEVEL_4K) $fatal(1, "VS 2m over G napot");

    // reserved encodings of the VS stage over the G stage
    void'(map_fine_chain(g_fine, vs_fine, 'h00051, make_pte('hd_0104, LEAF_RWX) | N));
    run_one("VS N with PPN bits 3:0 0100", fine, 'h00051, ACCESS_LOAD, FAULT_PAGE, item);
    void'(map_fine_chain(g_fine, vs_fine, 'h00052, make_pte('hd_0100, LEAF_RWX) | PBMT_BAD));
    run_one("VS PBMT 3", fine, 'h00052, ACCESS_LOAD, FAULT_PAGE, item, PRIV_S, 0, 0, 0, 1, 1);
    builder.table_write(1, gpas[1] + 2 * 8, make_pte('hd_0400, LEAF_RWX) | N);
    run_one("VS N at level 1", fine, 'h00400, ACCESS_LOAD, FAULT_PAGE, item);
    builder.table_write(1, gpas[1] + 3 * 8, make_pte(alloc_fine_guest_page(g_fine, LEAF_RWX | U) >> 12, V)
                                            | PBMT_NC_BITS);
    run_one("VS non-leaf with PBMT NC", fine, 'h00600, ACCESS_LOAD, FAULT_PAGE, item, PRIV_S, 0, 0, 0, 1, 1);

    // per-stage enables on a nested leaf
    void'(map_fine_chain(g_fine, vs_fine, 'h00053, make_pte('hd_0100, V | R | W) | PBMT_NC_BITS));
    run_one("VS NC, henvcfg PBMTE clear", fine, 'h00053, ACCESS_STORE, FAULT_NONE, item, PRIV_S, 0, 0, 0, 0, 1);
    if (item.got.leaf.s1_pbmt != PBMT_NC || item.got.leaf.s1_perm.a) $fatal(1, "VS NC, PBMTE clear");
    run_one("VS NC, henvcfg PBMTE set", fine, 'h00053, ACCESS_STORE, FAULT_NONE, item, PRIV_S, 0, 0, 0, 1, 0);
    if (item.got.leaf.s1_pbmt != PBMT_NC || !item.got.leaf.s1_perm.d) $fatal(1, "VS NC, PBMTE set");
    void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hd_0110, 0, make_pte('h31_0510, V | R | W | U)
                                                                   | PBMT_IO_BITS));
    void'(map_fine_chain(g_fine, vs_fine, 'h00054, make_pte('hd_0110, LEAF_RWX)));
    run_one("G IO under VS, menvcfg PBMTE clear", fine, 'h00054, ACCESS_STORE, FAULT_NONE, item, PRIV_S, 0, 0, 0, 1, 0);
    if (item.got.leaf.g_pbmt != PBMT_IO || item.got.leaf.g_perm.a) $fatal(1, "G IO under VS, PBMTE clear");
    run_one("G IO under VS, menvcfg PBMTE set", fine, 'h00054, ACCESS_STORE, FAULT_NONE, item, PRIV_S, 0, 0, 0, 0, 1);
    if (item.got.leaf.g_pbmt != PBMT_IO || !item.got.leaf.g_perm.d) $fatal(1, "G IO under VS, PBMTE set");

    // A VS leaf that its own enable rejects needs no A/D write, so a
    // read-only table page gives no implicit fault for it.
    leaf_table_gpa = map_fine_chain(g_fine, vs_fine, 'h00055, make_pte('hd_0100, V | R | W) | PBMT_NC_BITS);
    ptg_slot = g_leaf_addr(g_fine, MODE_SV39, leaf_table_gpa);
    saved    = mem.read(ptg_slot);
    mem.write(ptg_slot, saved & ~W);
    run_one("VS NC, henvcfg PBMTE clear, table page read-only", fine, 'h00055, ACCESS_LOAD, FAULT_NONE, item);
    if (item.got.leaf.s1_pbmt != PBMT_NC || item.got.leaf.s1_perm.a || item.got.ad_write_checked) begin
      $fatal(1, "VS NC under a read-only table page, PBMTE clear");
    end
    run_one("VS NC, henvcfg PBMTE set, table page read-only", fine, 'h00055, ACCESS_LOAD, FAULT_GUEST_PAGE, item,
            PRIV_S, 0, 0, 0, 1);
    if (!item.got.fault_implicit || !item.got.ad_write_checked) $fatal(1, "VS NC under a read-only table page");
    mem.write(ptg_slot, saved);

    // A/D of NAPOT PTEs in both stages of one walk
    map_napot(1, g_fine, MODE_SV39, 'hd_0300, 'h31_0300, V | R | W | U, slots);
    for (int page = 0; page < 16; page++) begin
      void'(map_fine_chain(g_fine, vs_fine, 'h00070 + page, make_napot_pte('hd_0300, V | R | W)));
    end
    run_one("nested napot store, A/D in both stages", fine, 'h00077, ACCESS_STORE, FAULT_NONE, item);
    expect_region("G napot store", slots, 'h31_0300, V | R | W | U, 7, A | D);
    for (int page = 0; page < 16; page++) begin
      pte_t want;
      want = make_napot_pte('hd_0300, V | R | W) | ((page == 7) ? (A | D) : '0);
      gpas.delete();
      chain_gpas(vs_fine, 'h00070 + page, MODE_SV39, gpas);
      if (builder.table_read(1, gpas[2] + ('h70 + page) * 8) != want) $fatal(1, "VS napot PTE %0d after store", page);
    end

    // G-stage PBMT of a VS-stage table page
    leaf_table_gpa = map_fine_chain(g_fine, vs_fine, 'h00090, make_pte('hd_0100, V | R | W));
    ptg_slot = g_leaf_addr(g_fine, MODE_SV39, leaf_table_gpa);
    mem.write(ptg_slot, (mem.read(ptg_slot) & ~(A | D)) | PBMT_NC_BITS);
    run_one("table page NC, menvcfg PBMTE clear", fine, 'h00090, ACCESS_LOAD, FAULT_GUEST_PAGE, item, PRIV_S, 0, 0, 0,
            1, 0);
    if (!item.got.fault_implicit || item.got.fault_gpa != 56'(leaf_table_gpa + 'h90 * 8) || mem.read(ptg_slot)[6]) begin
      $fatal(1, "table page NC report");
    end
    run_one("table page NC, menvcfg PBMTE set", fine, 'h00090, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 0, 0, 1);
    if (!item.got.leaf.table_pbmt || item.got.leaf.s1_pbmt != PBMT_PMA || item.got.leaf.g_pbmt != PBMT_PMA) begin
      $fatal(1, "table page NC flag");
    end
    mem.write(ptg_slot, (mem.read(ptg_slot) & ~(pte_t'(3) << 61) & ~D) | PBMT_IO_BITS);
    run_one("table page IO, VS A/D write", fine, 'h00090, ACCESS_STORE, FAULT_NONE, item, PRIV_S, 0, 0, 0, 0, 1);
    if (!item.got.leaf.table_pbmt || !item.got.leaf.s1_perm.d) $fatal(1, "table page IO store");
    mem.write(ptg_slot, mem.read(ptg_slot) | PBMT_BAD);
    run_one("table page PBMT 3", fine, 'h00090, ACCESS_LOAD, FAULT_GUEST_PAGE, item, PRIV_S, 0, 0, 0, 0, 1);
    if (!item.got.fault_implicit) $fatal(1, "table page PBMT 3 report");
    mem.write(ptg_slot, (mem.read(ptg_slot) & ~PBMT_BAD) | N);
    if (pte_ppn(mem.read(ptg_slot)) % 16 != 8) begin
      run_one("table page G leaf N, PPN bits 3:0 wrong", fine, 'h00090, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
      if (!item.got.fault_implicit) $fatal(1, "table page G leaf N report");
    end
    mem.write(ptg_slot, mem.read(ptg_slot) & ~N);
    ptg_slot = g_leaf_addr(g_fine, MODE_SV39, vs_fine);
    mem.write(ptg_slot, mem.read(ptg_slot) | PBMT_IO_BITS);
    run_one("root table page IO, PBMTE clear", fine, 'h00090, ACCESS_LOAD, FAULT_GUEST_PAGE, item);
    if (!item.got.fault_implicit || item.got.fault_gpa != 56'(vs_fine)) $fatal(1, "root table page IO report");
    run_one("root table page IO, PBMTE set", fine, 'h00090, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 0, 0, 1);
    mem.write(ptg_slot, mem.read(ptg_slot) & ~PBMT_IO_BITS);

    // a VS-stage table page inside a G-stage NAPOT page
    begin
      addr_t region;
      addr_t table_gpa;
      region = builder.host_pages(16, 16);
      map_napot(1, g_fine, MODE_SV39, 'h5_0000, region >> 12, LEAF_RWX | U | A | D | PBMT_NC_BITS, slots);
      gpas.delete();
      chain_gpas(vs_fine, 'h00090, MODE_SV39, gpas);
      for (int page = 3; page < 5; page++) begin
        table_gpa = addr_t'('h5_0000 + page) << 12;
        builder.table_write(1, gpas[1] + (page + 1) * 8, make_pte(table_gpa >> 12, V));
        builder.table_write(1, table_gpa + page * 8, make_pte('hd_0100 + page, LEAF_RWX));
        void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hd_0100 + page, 0,
                          make_pte('h31_0600 + page, LEAF_RWX | U)));
      end
      run_one("table page in a G napot page", fine, 'h00803, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 0, 0, 1);
      expect_leaf("table page in a G napot page", item, 'h31_0603, LEVEL_4K, 0);
      run_one("next table page of the napot page", fine, 'h00a04, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 1, 0,
              1);
      expect_leaf("next table page of the napot page", item, 'h31_0604, LEVEL_4K, 0);
      // the guest page-table page cache holds page 3 of the region, not its first page
      run_one("table page in a G napot page, cached", fine, 'h00803, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 1, 0,
              1);
      expect_leaf("table page in a G napot page, cached", item, 'h31_0603, LEVEL_4K, 0);
      run_one("table page in a G napot NC page, PBMTE clear", fine, 'h00a04, ACCESS_LOAD, FAULT_GUEST_PAGE, item,
              PRIV_S, 0, 0, 1);
    end
  endtask

  // Warm caches, then the same walks with the G-stage PBMTE clear. A flagged
  // VS-stage entry must be passed over and a typed guest page-table page
  // entry must fault, as a walk from memory would.
  task automatic test_napot_caches();
    addr_t    g_fine;
    addr_t    vs_root;
    sst_ctx_t fine;
    walk_item item;
    addr_t    gpas[$];
    addr_t    ptg_slot;
    bit       vs_enable;

    $display("Svpbmt, walk caches");
    g_fine  = builder.host_pages(4, 4);
    use_g(g_fine, MODE_SV39);
    void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hd_0700, 0, make_pte('h31_0700, LEAF_RWX | U)));
    vs_root = alloc_fine_guest_page(g_fine, LEAF_RWX | U);
    fine    = guest_ctx(MODE_SV39, vs_root, MODE_SV39, g_fine);
    void'(map_fine_chain(g_fine, vs_root, 'h00100, make_pte('hd_0700, LEAF_RWX)));
    void'(map_fine_chain(g_fine, vs_root, 'h00101, make_pte('hd_0700, LEAF_RWX)));
    gpas.delete();
    chain_gpas(vs_root, 'h00100, MODE_SV39, gpas);
    ptg_slot = g_leaf_addr(g_fine, MODE_SV39, gpas[1]);
    mem.write(ptg_slot, mem.read(ptg_slot) | PBMT_NC_BITS);

    run_one("warm, menvcfg PBMTE set", fine, 'h00100, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 0, 0, 1);
    if (!item.got.leaf.table_pbmt) $fatal(1, "warm walk flag");
    run_one("flagged entry, PBMTE clear", fine, 'h00101, ACCESS_LOAD, FAULT_GUEST_PAGE, item, PRIV_S, 0, 0, 1, 0, 0);
    if (!item.got.fault_implicit || item.got.fault_gpa != 56'(gpas[1] + 0 * 8)) $fatal(1, "flagged entry report");
    run_one("flagged entry, PBMTE set", fine, 'h00101, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 1, 0, 1);
    if (!item.got.leaf.table_pbmt) $fatal(1, "flagged entry flag");

    // the guest page-table page cache alone
    vs_enable = cfg.vs_cache_enable;
    cfg.vs_cache_enable = 0;
    run_one("typed table page cached, PBMTE set", fine, 'h00100, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 1, 0,
            1);
    run_one("typed table page cached, PBMTE clear", fine, 'h00101, ACCESS_LOAD, FAULT_GUEST_PAGE, item, PRIV_S, 0, 0,
            1, 0, 0);
    cfg.vs_cache_enable = vs_enable;
  endtask

  // ---------------------------------------------------------------------------
  // Directed: eight walkers setting A at once
  // ---------------------------------------------------------------------------
  task automatic test_eight_at_once();
    addr_t    root;
    sst_ctx_t ctx;
    walk_item items[$];
    addr_t    shared_slot;

    $display("eight walkers setting A at once");
    root = builder.host_pages(1);
    ctx  = host_ctx(MODE_SV39, root);
    shared_slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00500, 0, make_pte('h7_0500, V | R | W));
    for (int page = 1; page < 8; page++) begin
      void'(builder.map(0, 0, root >> 12, MODE_SV39, 'h00500 + page, 0, make_pte('h7_0500 + page, V | R | W)));
    end
    exact_mode = 0;
    ready_percent = 100;
    latency_max = 3;
    for (int walk = 0; walk < 8; walk++) items.push_back(queue_walk(ctx, 'h00500 + walk, ACCESS_LOAD, PRIV_S, 0, 0, 0,
                                                                    walk % N_SLICES));
    for (int walk = 0; walk < 8; walk++) items.push_back(queue_walk(ctx, 'h00500, ACCESS_STORE, PRIV_S, 0, 0, 0,
                                                                    walk % N_SLICES));
    wait_idle();
    foreach (items[index]) begin
      if (items[index].got.rewalk || items[index].got.fault != FAULT_NONE || !items[index].got.leaf.s1_perm.a) begin
        $fatal(1, "walk %0d: %s", index, out_text(items[index].got));
      end
    end
    if (mem.read(shared_slot) != make_pte('h7_0500, V | R | W | A | D)) $fatal(1, "shared leaf A/D");
    $display("  16 walks, 8 on one PTE, all set A/D, %0d rewalks", rewalks);

    // nested: eight stores whose VS tables share one G leaf with A and D clear
    begin
      addr_t    g_root;
      addr_t    vs_root;
      addr_t    region_slot;
      addr_t    vs_slots[$];
      g_root = new_g_root(MODE_SV39, V | R | W | X | U);
      void'(builder.map(0, 1, g_root >> 12, MODE_SV39, 'he_0000, 2, make_pte('h40_0000, LEAF_RWX | U)));
      use_g(g_root, MODE_SV39);
      vs_root = builder.guest_page();
      for (int page = 0; page < 8; page++) begin
        vs_slots.push_back(builder.map(1, 0, vs_root >> 12, MODE_SV39, 'h00600 + page, 0,
                                       make_pte('he_0000 + page, V | R | W)));
      end
      ctx = guest_ctx(MODE_SV39, vs_root, MODE_SV39, g_root);
      items.delete();
      for (int walk = 0; walk < 8; walk++) items.push_back(queue_walk(ctx, 'h00600 + walk, ACCESS_STORE, PRIV_S, 0,
                                                                      0, 0, walk % N_SLICES));
      wait_idle();
      foreach (items[index]) begin
        if (items[index].got.rewalk || items[index].got.fault != FAULT_NONE || !items[index].got.leaf.s1_perm.d) begin
          $fatal(1, "nested walk %0d: %s", index, out_text(items[index].got));
        end
      end
      region_slot = g_leaf_addr(g_root, MODE_SV39, 64'h4000_0000);
      if ((mem.read(region_slot) & (A | D)) != (A | D)) $fatal(1, "shared G leaf A/D");
      foreach (vs_slots[index]) begin
        if ((builder.table_read(1, vs_slots[index]) & (A | D)) != (A | D)) $fatal(1, "VS leaf %0d A/D", index);
      end
      $display("  8 nested stores through one G leaf with A/D clear, %0d rewalks, %0d failed exclusives so far",
               rewalks, excl_fails);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  class space_c;
    sst_ctx_t ctx;
    addr_t    pages[$];
    int       page_levels[$];
    int       vpn_bits;
    function new(sst_ctx_t ctx, int vpn_bits);
      this.ctx      = ctx;
      this.vpn_bits = vpn_bits;
    endfunction
  endclass

  space_c spaces[$];

  function automatic pte_t random_flags(bit g_stage);
    pte_t flags;
    flags = V;
    case ($urandom_range(5))
      0:       flags |= R;
      1:       flags |= R | W;
      2:       flags |= X;
      3:       flags |= R | X;
      4:       flags |= R | W | X;
      default: flags |= ($urandom_range(7) == 0) ? W : (R | W);
    endcase
    if (g_stage ? ($urandom_range(9) != 0) : $urandom_range(1)) flags |= U;
    if (!g_stage && $urandom_range(3) == 0) flags |= G;
    if ($urandom_range(9) < 6) flags |= A;
    if ($urandom_range(1)) flags |= D;
    if ($urandom_range(49) == 0) flags &= ~V;
    if ($urandom_range(49) == 0) flags |= pte_t'(1) << (54 + $urandom_range(6));
    case ($urandom_range(11))
      0:       flags |= PBMT_NC_BITS;
      1:       flags |= PBMT_IO_BITS;
      default: if ($urandom_range(59) == 0) flags |= PBMT_BAD;
    endcase
    if ($urandom_range(59) == 0) flags |= N;
    return flags;
  endfunction

  function automatic addr_t random_ppn(int level, addr_t limit_bits);
    addr_t ppn;
    ppn = {$urandom, $urandom} & ((addr_t'(1) << limit_bits) - 1);
    ppn &= ~((addr_t'(1) << (9 * level)) - 1);
    if (level > 0 && $urandom_range(19) == 0) ppn |= 1;
    return ppn;
  endfunction

  function automatic void fill_space(space_c space, int count, bit g_stage, int target_bits, space_c targets);
    sst_mode_e mode;
    addr_t     root;
    int        top;
    mode = g_stage ? space.ctx.g_mode : space.ctx.s1_mode;
    root = g_stage ? addr_t'(space.ctx.g_root) : addr_t'(space.ctx.s1_root);
    top  = levels_of(mode) - 1;
    for (int entry = 0; entry < count; entry++) begin
      int    level;
      addr_t page;
      addr_t target;
      addr_t slot;
      level = $urandom_range(top);
      page  = ({$urandom, $urandom} & ((addr_t'(1) << space.vpn_bits) - 1)) & ~((addr_t'(1) << (9 * level)) - 1);
      if (g_stage && page < ('h8_0000)) page += 'h8_0000;
      if (page >= (addr_t'(1) << space.vpn_bits)) continue;
      if (targets != null && targets.pages.size() > 0 && $urandom_range(9) != 0) begin
        int pick;
        pick   = $urandom_range(targets.pages.size() - 1);
        target = targets.pages[pick]
               | ({$urandom, $urandom} & ((addr_t'(1) << (9 * targets.page_levels[pick])) - 1));
        target &= ~((addr_t'(1) << (9 * level)) - 1);
        if (level > 0 && $urandom_range(19) == 0) target |= 1;
      end else begin
        target = random_ppn(level, target_bits);
      end
      // one 4 KiB leaf in six is a NAPOT PTE
      if (level == 0 && $urandom_range(5) == 0) begin
        slot = builder.map(space.ctx.virt && !g_stage && space.ctx.g_mode != MODE_BARE, g_stage, root, mode, page,
                           level, make_napot_pte(target, random_flags(g_stage)));
      end else begin
        slot = builder.map(space.ctx.virt && !g_stage && space.ctx.g_mode != MODE_BARE, g_stage, root, mode, page,
                           level, make_pte(target, random_flags(g_stage)));
      end
      if (slot != 0) begin
        space.pages.push_back(page);
        space.page_levels.push_back(level);
      end
    end
  endfunction

  task automatic test_random(int walks);
    addr_t g39;
    addr_t g48;
    pte_t  initial_words[addr_t];

    $display("random traffic");

    // G stages, the guest table region with random A/D, and typed NC or IO
    // in Sv39x4
    addr_types.delete();
    g39 = new_g_root(MODE_SV39, V | R | W | X | U | ($urandom_range(1) ? A : 0)
                                | ($urandom_range(1) ? PBMT_NC_BITS : PBMT_IO_BITS));
    g48 = new_g_root(MODE_SV48, V | R | W | U);
    add_space(guest_ctx(MODE_BARE, 0, MODE_SV39, g39), 29, 1, 44, null);
    add_space(guest_ctx(MODE_BARE, 0, MODE_SV48, g48), 38, 1, 44, null);

    // host and VS-only
    add_space(host_ctx(MODE_SV39, builder.host_pages(1)), 27, 0, 44, null);
    add_space(host_ctx(MODE_SV48, builder.host_pages(1)), 36, 0, 44, null);
    add_space(guest_ctx(MODE_SV39, builder.host_pages(1), MODE_BARE, 0), 27, 0, 44, null);

    // nested, leaves aimed mostly at G-mapped guest pages
    use_g(g39, MODE_SV39);
    add_space(guest_ctx(MODE_SV39, builder.guest_page(), MODE_SV39, g39), 27, 0, 29, spaces[0]);
    add_space(guest_ctx(MODE_SV48, builder.guest_page(), MODE_SV39, g39), 36, 0, 29, spaces[0]);
    use_g(g48, MODE_SV48);
    add_space(guest_ctx(MODE_SV48, builder.guest_page(), MODE_SV48, g48), 36, 0, 38, spaces[1]);
    add_space(guest_ctx(MODE_SV39, builder.guest_page(), MODE_SV48, g48), 27, 0, 38, spaces[1]);

    // a few non-leaf PTEs carry N or a PBMT type
    foreach (mem.words[key]) begin
      pte_t word;
      word = mem.words[key];
      if (word[0] && (word[3:1] == 0) && $urandom_range(199) == 0) begin
        mem.words[key] = word | ($urandom_range(1) ? N : (pte_t'($urandom_range(3, 1)) << 61));
      end
    end

    // a few PTEs answer with a bus error, or without EXOKAY
    foreach (mem.words[key]) begin
      if ($urandom_range(299) == 0) mem.read_error[key] = 1;
      else if ($urandom_range(99) == 0) mem.excl_error[key] = 1;
    end

    // traffic
    initial_words = mem.words;
    all_updates.delete();
    exact_mode    = 0;
    ready_percent = 70;
    latency_max   = 24;
    for (int walk = 0; walk < walks; walk++) begin
      queue_random_walk(-1);
      if (walk % 64 == 63) wait_idle_below(48);
    end
    wait_idle();
    check_updates_only(initial_words);
    mem.clear_controls();
    $display("  %0d random walks checked, %0d rewalks", walks, rewalks);
    $display("  results so far: none %0d, page %0d, guest-page %0d, access %0d, nested translated %0d",
             fault_count[FAULT_NONE], fault_count[FAULT_PAGE], fault_count[FAULT_GUEST_PAGE],
             fault_count[FAULT_ACCESS], nested_ok);
    $display("  memory requests: read %0d, exclusive read %0d, exclusive write %0d", op_count[MEM_READ],
             op_count[MEM_READ_EXCL], op_count[MEM_WRITE_EXCL]);
  endtask

  // a walk in a random space, mostly to a mapped page
  function automatic void queue_random_walk(int slice);
    int    pick;
    addr_t vpn;
    pick = $urandom_range(spaces.size() - 1);
    if (spaces[pick].pages.size() > 0 && $urandom_range(4) != 0) begin
      int entry;
      entry = $urandom_range(spaces[pick].pages.size() - 1);
      vpn   = spaces[pick].pages[entry]
            | ({$urandom, $urandom} & ((addr_t'(1) << (9 * spaces[pick].page_levels[entry])) - 1));
    end else begin
      vpn = {$urandom, $urandom} & ((addr_t'(1) << spaces[pick].vpn_bits) - 1);
    end
    void'(queue_walk(spaces[pick].ctx, vpn, sst_access_e'($urandom_range(2)), sst_priv_e'($urandom_range(1)),
                     $urandom_range(1), $urandom_range(1), $urandom_range(1), slice, $urandom_range(3) != 0,
                     $urandom_range(3) != 0));
  endfunction

  // memory only changed by the A/D bits that some walk had to set
  function automatic void check_updates_only(pte_t initial_words[addr_t]);
    foreach (all_updates[index]) begin
      addr_t key;
      key = all_updates[index].addr >> 3;
      initial_words[key] |= all_updates[index].mask;
    end
    foreach (mem.words[key]) begin
      if (!initial_words.exists(key) || initial_words[key] != mem.words[key]) begin
        $fatal(1, "memory at %0h is %0h, expected %0h", key << 3, mem.words[key],
               initial_words.exists(key) ? initial_words[key] : '0);
      end
    end
  endfunction

  function automatic void add_space(sst_ctx_t ctx, int vpn_bits, bit g_stage, int target_bits, space_c targets);
    space_c space;
    space = new(ctx, vpn_bits);
    fill_space(space, 60, g_stage, target_bits, targets);
    spaces.push_back(space);
  endfunction

  task automatic wait_idle_below(int limit);
    while (pending_walks() > limit) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Full request rate
  // ---------------------------------------------------------------------------
  // Every slice presents a walk in every cycle. Bursts from idle find every
  // walker free, every second one coming from a single slice, and the long
  // run keeps the walkers saturated while results return at the rate the
  // step pipeline allows.
  task automatic test_full_rate(int bursts, int walks);
    pte_t            initial_words[addr_t];
    longint unsigned start;

    $display("full request rate");
    start           = cycle;
    initial_words   = mem.words;
    all_updates.delete();
    exact_mode      = 0;
    ready_percent   = 100;
    latency_max     = 2;
    present_percent = 100;
    for (int burst = 0; burst < bursts; burst++) begin
      for (int walk = 0; walk < 2 * N_WALKERS; walk++) begin
        queue_random_walk((burst % 2 == 0) ? walk % N_SLICES : (burst / 2) % N_SLICES);
      end
      wait_idle();
    end
    for (int walk = 0; walk < walks; walk++) queue_random_walk(walk % N_SLICES);
    wait_idle();
    check_updates_only(initial_words);
    present_percent = 75;
    $display("  %0d bursts of %0d walks, then %0d walks with every slice presenting, %0d cycles", bursts,
             2 * N_WALKERS, walks, cycle - start);
  endtask

  // Every walker is busy and a new walk is presented a swept number of
  // cycles later, so some delay puts it in the cycle a walker is freed.
  task automatic test_freed_at_request();
    addr_t           root;
    sst_ctx_t        ctx;
    walk_item        items[$];
    walk_item        late;
    int              seen;
    longint unsigned start;

    $display("all walkers busy, new walk as one is freed");
    root = builder.host_pages(1);
    ctx  = host_ctx(MODE_SV39, root);
    for (int page = 0; page <= N_WALKERS; page++) begin
      void'(builder.map(0, 0, root >> 12, MODE_SV39, 'h00c00 + page, 0, make_pte('h7_0c00 + page, LEAF_RWX)));
    end
    exact_mode      = 1;
    ready_percent   = 100;
    latency_max     = 1;
    present_percent = 100;
    seen            = cov_freed_at_request;
    start           = cycle;
    for (int delay = 0; delay < 64; delay++) begin
      items.delete();
      for (int walk = 0; walk < N_WALKERS; walk++) begin
        items.push_back(queue_walk(ctx, 'h00c00 + walk, ACCESS_LOAD, PRIV_S, 0, 0, 0, walk % N_SLICES));
      end
      foreach (items[index]) wait_accepted(items[index]);
      repeat (delay) @(negedge clk);
      late = queue_walk(ctx, 'h00c00 + N_WALKERS, ACCESS_LOAD, PRIV_S, 0, 0, 0, delay % N_SLICES);
      items.push_back(late);
      wait_idle();
      foreach (items[index]) begin
        if (!items[index].done || items[index].got.fault != FAULT_NONE) $fatal(1, "walk %0d, delay %0d", index, delay);
      end
    end
    present_percent = 75;
    $display("  new walk after 0 to 63 cycles: freed in its cycle %0d times, %0d cycles", cov_freed_at_request - seen,
             cycle - start);
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic
  // ---------------------------------------------------------------------------
  task automatic test_reset();
    walk_item item;
    addr_t    root;
    sst_ctx_t ctx;
    $display("reset in mid-traffic");
    exact_mode    = 0;
    ready_percent = 80;
    latency_max   = 12;
    for (int walk = 0; walk < 40; walk++) begin
      int    pick;
      pick = $urandom_range(spaces.size() - 1);
      if (spaces[pick].pages.size() == 0) continue;
      void'(queue_walk(spaces[pick].ctx, spaces[pick].pages[$urandom_range(spaces[pick].pages.size() - 1)],
                       ACCESS_LOAD));
    end
    repeat (60) @(posedge clk);
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    if (pool_slice_walk_ready != '0 || pool_axi_req_valid) $fatal(1, "ports active in reset");
    rst_n = 1;

    // a walk presented in the first cycle after reset
    root = builder.host_pages(1);
    ctx  = host_ctx(MODE_SV39, root);
    void'(builder.map(0, 0, root >> 12, MODE_SV39, 'h00777, 0, make_pte('h7_7777, LEAF_RWX)));
    exact_mode = 1;
    item = queue_walk(ctx, 'h00777, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    wait_idle();
    if (!item.done || item.got.fault != FAULT_NONE || item.got.leaf.ppn != PPN_W'('h7_7777)) begin
      $fatal(1, "walk after reset: %s", out_text(item.got));
    end
    $display("  walks void across reset, first walk after it translated");
  endtask

  // ---------------------------------------------------------------------------
  // Read counts of a nested walk
  // ---------------------------------------------------------------------------
  // GPAs of the VS table pages of one walk, root first
  function automatic void chain_gpas(addr_t vs_root, addr_t vpn, sst_mode_e vs_mode, ref addr_t gpas[$]);
    addr_t table_gpa;
    table_gpa = vs_root;
    for (int level = levels_of(vs_mode) - 1; level >= 0; level--) begin
      gpas.push_back(table_gpa);
      if (level > 0) table_gpa = pte_ppn(builder.table_read(1, table_gpa + ((vpn >> (9 * level)) & 'h1ff) * 8)) << 12;
    end
  endfunction

  // Reads of a nested walk from cold caches, given the GPAs it translates in
  // order. With the G-stage cache a translation starts below the deepest
  // table shared with an earlier one of the same walk.
  function automatic int nested_reads(addr_t gpas[$], int vs_levels, int g_levels, bit caches);
    int reads;
    if (!caches) return vs_levels * (g_levels + 1) + g_levels;
    reads = vs_levels;
    foreach (gpas[index]) begin
      int best;
      best = 0;
      for (int earlier = 0; earlier < index; earlier++) begin
        int shared;
        addr_t page_a;
        addr_t page_b;
        page_a = gpas[index] >> 12;
        page_b = gpas[earlier] >> 12;
        shared = 0;
        for (int level = g_levels - 1; level > 0; level--) begin
          if ((page_a >> (9 * level)) != (page_b >> (9 * level))) break;
          shared++;
        end
        if (shared > best) best = shared;
      end
      reads += g_levels - best;
    end
    return reads;
  endfunction

  // ---------------------------------------------------------------------------
  // Walk caches: warm walks
  // ---------------------------------------------------------------------------
  // Sv39 over Sv39x4 with every table on its own 4 KiB G page: 3 VS levels of
  // one G walk and one read each, then the final G walk.
  localparam int NESTED_WARM_READS = 2;

  task automatic test_warm_walks();
    addr_t    g_fine;
    addr_t    vs_fine;
    addr_t    leaf_table;
    addr_t    slot;
    sst_ctx_t ctx;
    walk_item item;
    walk_item cold;
    int       reads;
    int       want;
    int       cold_reads;
    addr_t    gpas[$];

    $display("walk caches %s", caches_on() ? "on" : "off");
    latency_max   = 3;
    ready_percent = 100;
    g_fine = builder.host_pages(4, 4);
    use_g(g_fine, MODE_SV39);
    void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hc_0400, 0, make_pte('h31_0400, LEAF_RWX | U)));
    void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hc_0401, 0, make_pte('h31_0401, LEAF_RWX | U)));
    vs_fine = alloc_fine_guest_page(g_fine, LEAF_RWX | U);
    void'(map_fine_chain(g_fine, vs_fine, 'h00030, make_pte('hc_0400, LEAF_RWX)));
    void'(map_fine_chain(g_fine, vs_fine, 'h00031, make_pte('hc_0401, LEAF_RWX)));
    ctx = guest_ctx(MODE_SV39, vs_fine, MODE_SV39, g_fine);

    // cold, repeated, neighbour page
    chain_gpas(vs_fine, 'h00030, MODE_SV39, gpas);
    gpas.push_back(64'hc_0400 << 12);
    cold_reads = nested_reads(gpas, 3, 3, caches_on());
    reads = op_count[MEM_READ];
    run_one("nested, cold", ctx, 'h00030, ACCESS_LOAD, FAULT_NONE, item);
    reads = op_count[MEM_READ] - reads;
    if (reads != cold_reads) $fatal(1, "cold nested walk made %0d reads, expected %0d", reads, cold_reads);
    want  = caches_on() ? NESTED_WARM_READS : cold_reads;
    reads = op_count[MEM_READ];
    run_one("nested, repeated", ctx, 'h00030, ACCESS_LOAD, FAULT_NONE, item, PRIV_S, 0, 0, 1);
    reads = op_count[MEM_READ] - reads;
    if (reads != want) $fatal(1, "repeated nested walk made %0d reads, expected %0d", reads, want);
    reads = op_count[MEM_READ];
    run_one("nested, neighbour page", ctx, 'h00031, ACCESS_STORE, FAULT_NONE, item, PRIV_S, 0, 0, 1);
    reads = op_count[MEM_READ] - reads;
    if (reads != want) $fatal(1, "neighbour nested walk made %0d reads, expected %0d", reads, want);
    $display("  nested walk reads: cold %0d, warm %0d", cold_reads, want);

    // Implicit-write guest-page fault: the leaf table's G leaf has no W, and
    // the VS leaf needs A. The warm walk takes the table from the cache.
    leaf_table = map_fine_chain(g_fine, vs_fine, 'h00032, make_pte('hc_0400, V | R | W | X));
    void'(map_fine_chain(g_fine, vs_fine, 'h00033, make_pte('hc_0401, LEAF_RWX)));
    slot = g_leaf_addr(g_fine, MODE_SV39, leaf_table);
    mem.write(slot, mem.read(slot) & ~(W | D));
    run_one("implicit write fault, cold", ctx, 'h00032, ACCESS_LOAD, FAULT_GUEST_PAGE, cold);
    run_one("warm the table page", ctx, 'h00033, ACCESS_LOAD, FAULT_NONE, item);
    reads = op_count[MEM_READ];
    run_one("implicit write fault, warm", ctx, 'h00032, ACCESS_LOAD, FAULT_GUEST_PAGE, item, PRIV_S, 0, 0, 1);
    reads = op_count[MEM_READ] - reads;
    if (item.got != cold.got || !item.got.fault_implicit || item.got.fault_gpa != leaf_table + 'h32 * 8) begin
      $fatal(1, "warm fault %s differs from cold %s", out_text(item.got), out_text(cold.got));
    end

    // The fault ends the walk at its VS leaf, so the final G-stage walk (one
    // read when warm, three when cold) is not made.
    want = want - (caches_on() ? 1 : 3);
    if (reads != want) $fatal(1, "warm faulting walk made %0d reads, expected %0d", reads, want);

    // implicit-read guest-page fault on a table page next to a warm one
    leaf_table = map_fine_chain(g_fine, vs_fine, 'h00234, make_pte('hc_0400, LEAF_RWX));
    slot = g_leaf_addr(g_fine, MODE_SV39, leaf_table);
    mem.write(slot, mem.read(slot) & ~R);
    run_one("implicit read fault, cold", ctx, 'h00234, ACCESS_LOAD, FAULT_GUEST_PAGE, cold);
    run_one("warm the upper tables", ctx, 'h00030, ACCESS_LOAD, FAULT_NONE, item);
    run_one("implicit read fault, warm", ctx, 'h00234, ACCESS_LOAD, FAULT_GUEST_PAGE, item, PRIV_S, 0, 0, 1);
    if (item.got != cold.got || item.got.fault_gpa != leaf_table + 'h34 * 8) begin
      $fatal(1, "warm read fault %s differs from cold %s", out_text(item.got), out_text(cold.got));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Ring node: marking and dropped results
  // ---------------------------------------------------------------------------
  task automatic wait_accepted(walk_item item);
    int waited;
    waited = 0;
    while (item.accepted == 0) begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT) $fatal(1, "walk not accepted");
    end
  endtask

  // One walk, and a covering message after delay cycles. The walk must come
  // back dropped unless it finished first, and no exclusive may be presented
  // after the message.
  task automatic marked_walk(sst_ctx_t ctx, addr_t vpn, sst_access_e access, sst_fence_t fence, int delay,
                             output walk_item item);
    exact_mode = 0;
    item = queue_walk(ctx, vpn, access, PRIV_S, 0, 0, 0, 0);
    item.covered = 1;
    wait_accepted(item);
    repeat (delay) @(negedge clk);
    excl_watch      = 1;
    excl_watch_from = ~longint'(0);
    send_message(fence, 3);
    excl_watch_from = item.drop_after;
    wait_idle();
    retire(3);
    excl_watch = 0;
    if (excl_after_mark != 0) $fatal(1, "exclusive presented after the mark, delay %0d", delay);
  endtask

  task automatic test_marking();
    addr_t    root;
    addr_t    slot;
    addr_t    g_fine;
    addr_t    vs_fine;
    addr_t    leaf_table;
    sst_ctx_t ctx;
    sst_ctx_t nested;
    walk_item item;
    int       dropped;
    int       finished;
    int       fails_before;

    $display("ring node, caches %s", caches_on() ? "on" : "off");
    latency_max   = 4;
    ready_percent = 100;
    root = builder.host_pages(1);
    ctx  = host_ctx(MODE_SV39, root);
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00900, 0, make_pte('h9_0900, V | R | W));

    // message at every point of a walk that sets A and D
    dropped  = 0;
    finished = 0;
    excl_before_mark = 0;
    for (int delay = 0; delay < 80; delay++) begin
      mem.write(slot, make_pte('h9_0900, V | R | W));
      flush_caches();
      marked_walk(ctx, 'h00900, ACCESS_STORE, fence_of(FENCE_VS_ASID, 0, 0, 1), delay, item);
      if (item.dropped) dropped++;
      else finished++;
    end
    if (dropped == 0) $fatal(1, "no walk was marked");
    if (finished == 0 || excl_before_mark == 0) $fatal(1, "the sweep missed the end of the walk");
    $display("  host store walk, message after 0 to 79 cycles: %0d dropped, %0d finished first, %0d exclusives",
             dropped, finished, excl_before_mark);

    // walk accepted in the arrival cycle
    flush_caches();
    mem.write(slot, make_pte('h9_0900, V | R | W));
    message_next        = '0;
    message_next.issuer = 4'd2;
    message_next.fence  = fence_of(FENCE_VS_VA, 0, 0, 0, 64'h0090_0000);
    item = queue_walk(ctx, 'h00900, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    item.covered         = 1;
    item.message_on_send = 1;
    wait_idle();
    retire(2);
    if (!item.dropped || !item.drop_armed || item.accepted != item.drop_after) begin
      $fatal(1, "walk accepted in the arrival cycle: dropped %0b, accepted %0d, message %0d", item.dropped,
             item.accepted, item.drop_after);
    end
    $display("  walk accepted in the arrival cycle dropped");

    // nested walk, G-stage messages
    g_fine = builder.host_pages(4, 4);
    use_g(g_fine, MODE_SV39);
    void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hc_0500, 0, make_pte('h32_0500, V | R | W | U)));
    vs_fine    = alloc_fine_guest_page(g_fine, LEAF_RWX | U);
    leaf_table = map_fine_chain(g_fine, vs_fine, 'h00040, make_pte('hc_0500, V | R | W));
    nested     = guest_ctx(MODE_SV39, vs_fine, MODE_SV39, g_fine);
    dropped    = 0;
    for (int delay = 0; delay < 120; delay += 7) begin
      flush_caches();
      marked_walk(nested, 'h00040, ACCESS_STORE, fence_of(FENCE_G_GPA, 1, 5, 0, leaf_table), delay, item);
      if (item.dropped) dropped++;
    end
    if (dropped == 0) $fatal(1, "no nested walk was marked");
    $display("  nested store walk, GPA message: %0d dropped", dropped);

    // other VMID and other ASID: not marked
    flush_caches();
    exact_mode = 0;
    item = queue_walk(nested, 'h00040, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    wait_accepted(item);
    send_message(fence_of(FENCE_G_VMID, 1, 6, 0), 5);
    send_message(fence_of(FENCE_VS_ASID, 1, 5, 7), 6);
    send_message(fence_of(FENCE_VS_ALL, 0, 0, 0), 7);
    wait_idle();
    retire(5);
    retire(6);
    retire(7);
    if (item.dropped || item.got.fault != FAULT_NONE) $fatal(1, "walk marked by a message of another scope");
    $display("  messages of another VMID, ASID or the host leave the walk alone");

    // marked while the exclusive keeps failing: dropped, not rewalk
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00901, 0, make_pte('h9_0901, V | R | W));
    mem.competing[slot >> 3] = 1000;
    fails_before = excl_fails;
    exact_mode = 0;
    item = queue_walk(ctx, 'h00901, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    item.covered = 1;
    while (excl_fails < fails_before + 8) @(negedge clk);
    excl_watch      = 1;
    excl_watch_from = ~longint'(0);
    send_message(fence_of(FENCE_VS_ALL, 0, 0, 0), 8);
    excl_watch_from = item.drop_after;
    wait_idle();
    retire(8);
    excl_watch = 0;
    mem.competing.delete();
    if (!item.dropped) $fatal(1, "marked walk at the retry limit: %s", out_text(item.got));
    if (excl_after_mark != 0) $fatal(1, "exclusive presented after the mark at the retry limit");
    $display("  marked walk with failing exclusives dropped after %0d failures", excl_fails - fails_before);
    $display("  %0d done pulses checked", done_count);
  endtask

  // A G-stage read in flight when a GPA message passes is not inserted into
  // the guest page-table page cache.
  task automatic test_insert_race();
    addr_t    g_fine;
    addr_t    vs_fine;
    addr_t    leaf_table;
    addr_t    g_slot;
    sst_ctx_t ctx;
    walk_item item;
    int       waited;

    $display("ring_walk_cache_insert_race");
    latency_max   = 30;
    ready_percent = 100;
    g_fine = builder.host_pages(4, 4);
    use_g(g_fine, MODE_SV39);
    void'(builder.map(0, 1, g_fine >> 12, MODE_SV39, 'hc_0600, 0, make_pte('h33_0600, LEAF_RWX | U)));
    vs_fine    = alloc_fine_guest_page(g_fine, LEAF_RWX | U);
    leaf_table = map_fine_chain(g_fine, vs_fine, 'h00050, make_pte('hc_0600, LEAF_RWX));
    ctx        = guest_ctx(MODE_SV39, vs_fine, MODE_SV39, g_fine);
    g_slot     = g_leaf_addr(g_fine, MODE_SV39, leaf_table);
    flush_caches();

    exact_mode = 0;
    race_addr  = g_slot;
    race_seen  = 0;
    item = queue_walk(ctx, 'h00050, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    item.covered = 1;
    waited = 0;
    while (!race_seen) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "G leaf read of the leaf table never issued");
    end
    send_message(fence_of(FENCE_G_GPA, 1, 5, 0, leaf_table), 9);
    if (!race_pending) $fatal(1, "G leaf read returned before the message");
    hold_read[race_id] = 0;
    wait_idle();
    retire(9);
    race_addr = 0;
    if (!item.dropped) $fatal(1, "walk with the G read in flight not dropped");

    // the walk returned at once, and its read drains afterwards
    waited = 0;
    while (race_pending) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "drained G leaf read never returned");
    end
    repeat (4) @(negedge clk);
    for (int entry = 0; entry < 32; entry++) begin
      if (u_dut.u_ptp_cache.valid_q[entry] && u_dut.u_ptp_cache.entry_q[entry].page == VPN_W'(leaf_table >> 12)) begin
        $fatal(1, "table page inserted after the GPA message");
      end
    end
    $display("  G read in flight over the GPA message: walk dropped, table page not inserted");
  endtask

  // G leaf read of the watched address in flight. It is held from its
  // acceptance until the test releases it, because a random latency could
  // return it before the message arrives.
  addr_t race_addr;
  bit    race_seen;
  bit    race_pending;
  int    race_id;

  always @(posedge clk) begin
    if (pool_axi_req_valid && axi_pool_req_ready && race_addr != 0 && addr_t'(pool_axi_req.addr) == race_addr) begin
      race_seen          = 1;
      race_pending       = 1;
      race_id            = id_of(pool_axi_req);
      hold_read[race_id] = 1;
    end
    if (axi_pool_rd_valid && race_pending && int'({axi_pool_rd.bank, axi_pool_rd.walker}) == race_id) race_pending = 0;
  end

  // ---------------------------------------------------------------------------
  // Ring node: address messages and the request key
  // ---------------------------------------------------------------------------
  logic [N_WALKERS-1:0] arrival_marks;

  always @(posedge clk) begin
    if (rst_n && ring_pool_msg_valid) arrival_marks = pool_axi_mark;
  end

  // walker of the one read waiting in the responder, or -1
  function automatic int read_walker();
    foreach (pending[index]) begin
      if (pending[index].req.op != MEM_WRITE_EXCL) return int'(pending[index].req.walker);
    end
    return -1;
  endfunction

  // One walk held on its first read while an address message arrives. A
  // message inside the range of the walk's request key marks it and the walk
  // returns dropped with the read still held. One outside leaves it unmarked,
  // and it completes once the read is answered.
  task automatic keyed_walk(string name, sst_ctx_t ctx, addr_t vpn, sst_fence_t fence, bit in_key, int issuer);
    walk_item item;
    int       walker;
    int       waited;

    if (walk_may_cover(fence, ctx, VPN_W'(vpn)) != in_key)
      $fatal(1, "%s: test setup gives cover %0b", name, !in_key);
    waited = 0;
    while (pending.size() != 0) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "%s: responder not idle", name);
    end
    flush_caches();

    exact_mode = 1;
    for (int id = 0; id < N_IDS; id++) hold_read[id] = 1;
    item = queue_walk(ctx, vpn, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    item.covered = in_key;
    waited = 0;
    while (read_walker() < 0) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "%s: walk took no read", name);
    end
    walker = read_walker();
    if (item.pre.fault != FAULT_NONE || item.pre.rewalk)
      $fatal(1, "%s: test setup gives %s", name, out_text(item.pre));

    send_message(fence, issuer);
    if (arrival_marks != (N_WALKERS'(in_key) << walker))
      $fatal(1, "%s: marks %b in the arrival cycle, walk on walker %0d", name, arrival_marks, walker);
    if (in_key) begin
      waited = 0;
      while (!item.done) begin
        @(negedge clk);
        if (++waited > 40) $fatal(1, "%s: marked walk waiting on a read not returned at once", name);
      end
      if (!item.dropped) $fatal(1, "%s: marked walk not dropped", name);
    end else begin
      repeat (8) @(negedge clk);
      if (item.done) $fatal(1, "%s: walk returned with its read held", name);
    end

    clear_holds();
    wait_idle();
    retire(issuer);
    if (item.dropped != in_key || !item.done) $fatal(1, "%s: dropped %0b, expected %0b", name, item.dropped, in_key);
    if (!in_key && (item.got.fault != FAULT_NONE || item.got.leaf.ppn != item.pre.leaf.ppn))
      $fatal(1, "%s: %s", name, out_text(item.got));
    $display("  %-44s %s", name, in_key ? "marked, dropped" : "unmarked, completed");
  endtask

  // Sv39 host walk and Sv48 guest walk, so the key spans 1 GiB and 512 GiB.
  // The address inside differs from the walk's in the top bit of the key
  // range, which also puts it on another 2 MiB or 1 GiB region. The address
  // outside differs in the bit above the range.
  task automatic test_key_marking();
    addr_t    root;
    addr_t    g48;
    addr_t    vs48;
    sst_ctx_t contexts[2];
    addr_t    vpns[2];
    int       range_log2[2];
    string    labels[2];

    $display("ring node, address messages by request key, caches %s", caches_on() ? "on" : "off");
    latency_max   = 4;
    ready_percent = 100;
    clear_holds();

    root = builder.host_pages(1);
    void'(builder.map(0, 0, root >> 12, MODE_SV39, 'h00e40, 0, make_pte('h7_0e40, LEAF_RWX)));
    contexts[0]   = host_ctx(MODE_SV39, root);
    vpns[0]       = 'h00e40;
    range_log2[0] = 30;
    labels[0]     = "sv39 host";

    g48 = new_g_root(MODE_SV48, LEAF_RWX | U);
    void'(builder.map(0, 1, g48 >> 12, MODE_SV48, 'hc_0e40, 0, make_pte('h31_0e40, LEAF_RWX | U)));
    use_g(g48, MODE_SV48);
    vs48 = builder.guest_page();
    void'(builder.map(1, 0, vs48 >> 12, MODE_SV48, 'h7_0000_0e40, 0, make_pte('hc_0e40, LEAF_RWX)));
    contexts[1]   = guest_ctx(MODE_SV48, vs48, MODE_SV48, g48);
    vpns[1]       = 'h7_0000_0e40;
    range_log2[1] = 39;
    labels[1]     = "sv48/sv48x4 guest";

    foreach (contexts[run]) begin
      sst_ctx_t ctx;
      addr_t    va;
      addr_t    va_outside;
      addr_t    va_inside;
      ctx        = contexts[run];
      va         = vpns[run] << 12;
      va_outside = va ^ (addr_t'(1) << range_log2[run]);
      va_inside  = va ^ (addr_t'(1) << (range_log2[run] - 1));
      keyed_walk({labels[run], ", VA and ASID outside"}, ctx, vpns[run],
                 fence_of(FENCE_VS_VA_ASID, ctx.virt, ctx.vmid, ctx.asid, va_outside), 0, 3);
      keyed_walk({labels[run], ", VA and ASID inside"}, ctx, vpns[run],
                 fence_of(FENCE_VS_VA_ASID, ctx.virt, ctx.vmid, ctx.asid, va_inside), 1, 3);
      keyed_walk({labels[run], ", VA outside"}, ctx, vpns[run],
                 fence_of(FENCE_VS_VA, ctx.virt, ctx.vmid, 0, va_outside), 0, 4);
      keyed_walk({labels[run], ", VA inside"}, ctx, vpns[run],
                 fence_of(FENCE_VS_VA, ctx.virt, ctx.vmid, 0, va_inside), 1, 4);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Ring node: reserved fence kind
  // ---------------------------------------------------------------------------
  // Messages of kind 7 arrive throughout a set of walks in four contexts. The
  // same walks run first without messages, and both runs must agree.
  localparam sst_fence_kind_e FENCE_RESERVED = sst_fence_kind_e'(3'd7);
  localparam int              RESERVED_WALKS = 16;

  int reserved_arrivals;
  int reserved_busy_max;
  int reserved_mixed;
  int mark_cycles;
  int insert_drops;

  always @(posedge clk) begin
    if (rst_n && (pool_axi_mark != '0 || pool_axi_cancel != '0)) mark_cycles++;
    if (rst_n && u_dut.insert_valid && u_dut.insert_drop) insert_drops++;
    if (rst_n && ring_pool_msg_valid && ring_pool_msg.fence.kind == FENCE_RESERVED) begin
      bit host;
      bit guest;
      host  = 0;
      guest = 0;
      foreach (outstanding[slice, mshr]) begin
        if (outstanding[slice][mshr] == null) continue;
        if (outstanding[slice][mshr].req.ctx.virt) guest = 1;
        else host = 1;
      end
      reserved_arrivals++;
      if (outstanding_count > reserved_busy_max) reserved_busy_max = outstanding_count;
      if (host && guest) reserved_mixed++;
    end
  end

  // operands that would cover the walks under any real kind
  function automatic sst_fence_t reserved_fence(int index);
    case (index % 4)
      0:       return fence_of(FENCE_RESERVED, 0, 0, 1, 64'h00e0_0000);
      1:       return fence_of(FENCE_RESERVED, 1, 5, 2, 64'h00e0_1000);
      2:       return fence_of(FENCE_RESERVED, 1, 6, 0, 64'he000_0000, 1);
      default: return fence_of(FENCE_RESERVED, 0, 0, 3);
    endcase
  endfunction

  task automatic test_reserved_kind();
    addr_t       root39;
    addr_t       root48;
    addr_t       g39;
    addr_t       g48;
    addr_t       vs39;
    addr_t       vs48;
    sst_ctx_t    contexts[4];
    addr_t       vpns[4];
    pte_t        initial_words[addr_t];
    walk_item    runs[2][$];
    walk_item    warm[$];
    int          reads[2];
    int          excl_reads[2];
    int          writes[2];
    int          warm_reads[2];
    int          drops_before;
    int          marks_before;
    int          inserts_before;
    int          late_before;
    int          done_before;
    int          messages;
    int          warm_start;

    $display("ring node, reserved fence kind, caches %s", caches_on() ? "on" : "off");
    latency_max   = 24;
    ready_percent = 100;

    // host Sv39 and Sv48, guests of VMID 5 and 6, every leaf with A and D clear
    root39 = builder.host_pages(1);
    root48 = builder.host_pages(1);
    contexts[0]      = host_ctx(MODE_SV39, root39);
    contexts[1]      = host_ctx(MODE_SV48, root48);
    contexts[1].asid = 16'h3;
    vpns[0]          = 'h00e00;
    vpns[1]          = 'h1_0000_0e00;
    g39 = new_g_root(MODE_SV39, LEAF_RWX | U);
    g48 = new_g_root(MODE_SV48, LEAF_RWX | U);
    void'(builder.map(0, 1, g39 >> 12, MODE_SV39, 'he_0000, 2, make_pte('h40_0000, LEAF_RWX | U)));
    void'(builder.map(0, 1, g48 >> 12, MODE_SV48, 'he_0000, 2, make_pte('h40_0000, LEAF_RWX | U)));
    use_g(g39, MODE_SV39);
    vs39 = builder.guest_page();
    use_g(g48, MODE_SV48);
    vs48 = builder.guest_page();
    contexts[2]      = guest_ctx(MODE_SV39, vs39, MODE_SV39, g39);
    contexts[3]      = guest_ctx(MODE_SV48, vs48, MODE_SV48, g48);
    contexts[3].vmid = 14'h6;
    vpns[2]          = 'h00e01;
    vpns[3]          = 'h2_0000_0e01;
    for (int page = 0; page < RESERVED_WALKS / 4; page++) begin
      void'(builder.map(0, 0, root39 >> 12, MODE_SV39, vpns[0] + page, 0, make_pte('h7_0e00 + page, V | R | W)));
      void'(builder.map(0, 0, root48 >> 12, MODE_SV48, vpns[1] + page, 0, make_pte('h7_1e00 + page, V | R | W)));
      use_g(g39, MODE_SV39);
      void'(builder.map(1, 0, vs39 >> 12, MODE_SV39, vpns[2] + page, 0, make_pte('he_0100 + page, V | R | W)));
      use_g(g48, MODE_SV48);
      void'(builder.map(1, 0, vs48 >> 12, MODE_SV48, vpns[3] + page, 0, make_pte('he_0200 + page, V | R | W)));
    end
    initial_words = mem.words;

    // run 0 without messages, run 1 with them
    for (int run = 0; run < 2; run++) begin
      mem.words = initial_words;
      flush_caches();
      exact_mode        = 1;
      drops_before      = drop_count;
      marks_before      = mark_cycles;
      inserts_before    = insert_drops;
      late_before       = done_late;
      done_before       = done_count;
      reads[run]        = op_count[MEM_READ];
      excl_reads[run]   = op_count[MEM_READ_EXCL];
      writes[run]       = op_count[MEM_WRITE_EXCL];
      reserved_arrivals = 0;
      reserved_busy_max = 0;
      reserved_mixed    = 0;
      for (int walk = 0; walk < RESERVED_WALKS; walk++) begin
        runs[run].push_back(queue_walk(contexts[walk % 4], vpns[walk % 4] + addr_t'(walk / 4),
                                       (walk % 3 == 0) ? ACCESS_STORE : ACCESS_LOAD, PRIV_S, 0, 0, 0,
                                       walk % N_SLICES));
      end

      // one message in the cycle the first walk is accepted, then one every
      // few cycles from two issuers in turn, each retired before its next
      messages = 0;
      if (run == 1) begin
        message_next        = '0;
        message_next.issuer = 4'd2;
        message_next.dest   = '1;
        message_next.fence  = reserved_fence(1);
        runs[run][0].message_on_send = 1;
        wait_accepted(runs[run][0]);
        retire(2);
        messages = 1;
        while (pending_walks() > 0) begin
          send_message(reserved_fence(messages), messages % 2);
          retire(messages % 2);
          messages++;
          if (messages > TIMEOUT) $fatal(1, "reserved kind: walks did not complete");
        end
      end
      wait_idle();
      reads[run]      = op_count[MEM_READ] - reads[run];
      excl_reads[run] = op_count[MEM_READ_EXCL] - excl_reads[run];
      writes[run]     = op_count[MEM_WRITE_EXCL] - writes[run];

      // restarts, marks and dropped inserts, counted at the pool
      if (drop_count != drops_before)
        $fatal(1, "reserved kind: %0d walks dropped for a restart", drop_count - drops_before);
      if (mark_cycles != marks_before)
        $fatal(1, "reserved kind: walks marked at the memory port in %0d cycles", mark_cycles - marks_before);
      if (insert_drops != inserts_before)
        $fatal(1, "reserved kind: %0d walk-cache inserts dropped", insert_drops - inserts_before);
      if (done_late != late_before) $fatal(1, "reserved kind: %0d done pulses held", done_late - late_before);
      if (done_count - done_before != messages)
        $fatal(1, "reserved kind: %0d done pulses for %0d messages", done_count - done_before, messages);
      if (reserved_arrivals != messages) $fatal(1, "reserved kind: %0d of %0d messages seen", reserved_arrivals,
                                                messages);
      if (run == 1 && (reserved_busy_max < N_WALKERS || reserved_mixed == 0))
        $fatal(1, "reserved kind: at most %0d walks out at a message, %0d with host and guest walks",
               reserved_busy_max, reserved_mixed);

      // same walks again on warm caches, whose reads show any insert lost
      warm_start = op_count[MEM_READ];
      warm.delete();
      for (int walk = 0; walk < RESERVED_WALKS; walk++) begin
        warm.push_back(queue_walk(runs[run][walk].req.ctx, addr_t'(runs[run][walk].req.vpn),
                                  runs[run][walk].req.attr.access, PRIV_S, 0, 0, 0, walk % N_SLICES));
      end
      wait_idle();
      warm_reads[run] = op_count[MEM_READ] - warm_start;
    end

    for (int walk = 0; walk < RESERVED_WALKS; walk++) begin
      if (!runs[1][walk].done || runs[1][walk].dropped || runs[1][walk].got != runs[0][walk].got
          || runs[1][walk].got.fault != FAULT_NONE || runs[1][walk].got.rewalk) begin
        $fatal(1, "reserved kind: walk %0d gave %s, without messages %s", walk, out_text(runs[1][walk].got),
               out_text(runs[0][walk].got));
      end
    end
    if (excl_reads[1] != excl_reads[0] || writes[1] != writes[0])
      $fatal(1, "reserved kind: %0d exclusive reads and %0d writes, without messages %0d and %0d", excl_reads[1],
             writes[1], excl_reads[0], writes[0]);

    // With the caches on, cold reads depend on the order in which the walks
    // fill the caches, and a probe drops its hit in the cycle of any message.
    if (!caches_on() && reads[1] != reads[0])
      $fatal(1, "reserved kind: %0d reads, without messages %0d", reads[1], reads[0]);
    if (warm_reads[1] != warm_reads[0])
      $fatal(1, "reserved kind: %0d reads on warm caches, without messages %0d", warm_reads[1], warm_reads[0]);
    $display("  %0d walks under %0d messages, up to %0d out at once: no restart, mark or lost insert",
             RESERVED_WALKS, messages, reserved_busy_max);
    $display("  reads cold %0d and %0d, warm %0d and %0d, done 2 cycles after every message", reads[0], reads[1],
             warm_reads[0], warm_reads[1]);
  endtask

  // ---------------------------------------------------------------------------
  // Fault log
  // ---------------------------------------------------------------------------
  // The register block applies the log enable, so the pool presents every
  // record whatever its value.
  task automatic test_log_disable();
    addr_t    root;
    sst_ctx_t ctx;
    walk_item item;
    int       logged;
    $display("fault log enable");
    root = builder.host_pages(1);
    ctx  = host_ctx(MODE_SV39, root);
    logged = log_count[LOG_PAGE];
    cfg.fault_log_enable = 0;
    run_one("page fault, log enable clear", ctx, 'h00a00, ACCESS_LOAD, FAULT_PAGE, item);
    cfg.fault_log_enable = 1;
    if (log_count[LOG_PAGE] != logged + 1) $fatal(1, "page fault not presented with the log enable clear");
  endtask

  // ---------------------------------------------------------------------------
  // Draining reads and held writes
  // ---------------------------------------------------------------------------
  int same_cycle_request;
  int same_cycle_write;
  int marked_between;

  // ID of a read of this walker waiting in the responder, or -1
  function automatic int read_waiting(int walker, int skip = -1);
    foreach (pending[index]) begin
      if (int'(pending[index].req.walker) == walker && pending[index].req.op != MEM_WRITE_EXCL
          && id_of(pending[index].req) != skip)
        return id_of(pending[index].req);
    end
    return -1;
  endfunction

  function automatic longint unsigned write_accepted(int walker);
    foreach (pending[index]) begin
      if (int'(pending[index].req.walker) == walker && pending[index].req.op == MEM_WRITE_EXCL
          && !pending[index].presented)
        return pending[index].accepted;
    end
    $fatal(1, "walker %0d has no write in the port", walker);
    return 0;
  endfunction

  function automatic int write_waiting(int walker, bit on_bus);
    foreach (pending[index]) begin
      if (int'(pending[index].req.walker) == walker && pending[index].req.op == MEM_WRITE_EXCL
          && pending[index].presented == on_bus)
        return id_of(pending[index].req);
    end
    return -1;
  endfunction

  // ID of a write on the bus of any walker, or -1
  function automatic int bus_write_id();
    for (int walker = 0; walker < N_WALKERS; walker++) begin
      if (write_waiting(walker, 1) >= 0) return write_waiting(walker, 1);
    end
    return -1;
  endfunction

  task automatic hold_walker(int walker, bit on);
    hold_read[walker]               = on;
    hold_read[walker + MAX_WALKERS] = on;
  endtask

  // A walk that walker 0 takes and that a message marks while its read is
  // held. It comes back dropped at once, leaving the read to drain.
  task automatic drained_walk(sst_ctx_t ctx, addr_t vpn, int issuer, inout int drained_id);
    walk_item item;
    int       waited;
    item = queue_walk(ctx, vpn, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    item.covered = 1;
    waited = 0;
    while (read_waiting(0) < 0 || (drained_id >= 0 && read_waiting(0, drained_id) < 0)) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "walk took no read on walker 0");
    end
    drained_id = (drained_id >= 0) ? read_waiting(0, drained_id) : read_waiting(0);
    send_message(fence_of(FENCE_VS_ASID, 0, 0, 1), issuer);
    waited = 0;
    while (!item.done) begin
      @(negedge clk);
      if (++waited > 40) $fatal(1, "marked walk waiting on a read not returned at once");
    end
    if (!item.dropped) $fatal(1, "marked walk not dropped");
    retire(issuer);
  endtask

  task automatic test_drain();
    addr_t    root;
    sst_ctx_t ctx;
    walk_item item;
    walk_item others[$];
    addr_t    slot;
    int       first;
    int       second;
    int       waited;
    int       logged;
    int       presented;
    int       kept;
    longint unsigned due;
    longint unsigned message_cycle;
    addr_t           guest_root;
    addr_t           guest_slot;
    sst_ctx_t        guest;
    sst_fence_t      other_vm[$];
    int              uncovered;

    $display("draining reads and held writes");
    root = builder.host_pages(1);
    ctx  = host_ctx(MODE_SV39, root);
    guest_root = builder.host_pages(1);
    guest      = guest_ctx(MODE_SV39, guest_root, MODE_BARE, 0);
    other_vm   = '{fence_of(FENCE_G_VMID, 1, 6, 0), fence_of(FENCE_VS_ASID, 1, 6, 2),
                   fence_of(FENCE_G_GPA, 1, 6, 0, 64'h0d19_0000)};
    for (int page = 0; page < 16; page++) begin
      void'(builder.map(0, 0, root >> 12, MODE_SV39, 'h00d00 + page, 0, make_pte('h7_0d00 + page, LEAF_RWX)));
    end
    exact_mode    = 0;
    ready_percent = 100;
    latency_max   = 2;
    clear_holds();

    // drained read answered while the next walk presents its read on the
    // other ID, with an invalid PTE as data that must not land
    flush_caches();
    hold_walker(0, 1);
    first = -1;
    drained_walk(ctx, 'h00d00, 3, first);
    hold_read[first ^ MAX_WALKERS] = 0;
    poison_read[first]             = 1;
    hold_ready                     = 1;
    item = queue_walk(ctx, 'h00d01, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    waited = 0;
    while (!(pool_axi_req_valid && id_of(pool_axi_req) == (first ^ MAX_WALKERS))) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "next walk took no read on the other ID");
    end
    release_read[first] = 1;
    @(negedge clk);
    if (axi_pool_rd_valid && int'({axi_pool_rd.bank, axi_pool_rd.walker}) == first && pool_axi_req_valid
        && id_of(pool_axi_req) == (first ^ MAX_WALKERS)) same_cycle_request++;
    hold_ready = 0;
    wait_idle();
    if (!item.done || item.got.fault != FAULT_NONE || item.got.leaf.ppn != PPN_W'('h7_0d01))
      $fatal(1, "walk beside a drained read: %s", out_text(item.got));
    clear_holds();

    // drained read answered in the cycle the next walk's write response
    // returns on the other ID
    flush_caches();
    slot = builder.map(0, 0, root >> 12, MODE_SV39, 'h00d18, 0, make_pte('h7_0d18, V | R | W));
    mem.write(slot, make_pte('h7_0d18, V | R | W));
    hold_walker(0, 1);
    first = -1;
    drained_walk(ctx, 'h00d02, 4, first);
    hold_read[first ^ MAX_WALKERS]  = 0;
    hold_write[first ^ MAX_WALKERS] = 1;
    poison_read[first]              = 1;
    item = queue_walk(ctx, 'h00d18, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    waited = 0;
    while (write_waiting(0, 1) != (first ^ MAX_WALKERS)) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "next walk sent no write on the other ID");
    end
    release_read[first]               = 1;
    release_write[first ^ MAX_WALKERS] = 1;
    @(negedge clk);
    if (axi_pool_rd_valid && int'({axi_pool_rd.bank, axi_pool_rd.walker}) == first && axi_pool_wr_valid
        && int'({axi_pool_wr.bank, axi_pool_wr.walker}) == (first ^ MAX_WALKERS)) same_cycle_write++;
    wait_idle();
    if (!item.done || item.got.fault != FAULT_NONE || !mem.read(slot)[6])
      $fatal(1, "A/D walk beside a drained read: %s, PTE %0h", out_text(item.got), mem.read(slot));
    clear_holds();
    if (same_cycle_request == 0 || same_cycle_write == 0) $fatal(1, "drained read not answered beside the other ID");
    $display("  drained read answered beside the next walk's read request and beside its write response");

    // A drained read that returns a bus error is discarded, not logged.
    flush_caches();
    hold_walker(0, 1);
    first = -1;
    drained_walk(ctx, 'h00d03, 5, first);
    logged = log_count[LOG_ACCESS];
    error_read[first]   = 1;
    release_read[first] = 1;
    repeat (8) @(negedge clk);
    clear_holds();
    item = queue_walk(ctx, 'h00d04, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    wait_idle();
    if (log_count[LOG_ACCESS] != logged || item.got.fault != FAULT_NONE)
      $fatal(1, "drained read with a bus error reached the log or the next walk");
    $display("  drained read answered with a bus error: discarded, nothing logged");

    // message between the exclusive read and the write, swept over the delay
    for (int delay = 0; delay < 8; delay++) begin
      int excl_id;
      flush_caches();
      mem.write(slot, make_pte('h7_0d18, V | R | W));
      presented = op_count[MEM_WRITE_EXCL];
      item = queue_walk(ctx, 'h00d18, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
      item.covered = 1;
      waited = 0;
      while (!(axi_pool_rd_valid && axi_pool_rd.excl)) begin
        @(negedge clk);
        if (++waited > TIMEOUT) $fatal(1, "no exclusive read");
      end
      repeat (delay) @(negedge clk);
      excl_watch      = 1;
      excl_watch_from = ~longint'(0);
      send_message(fence_of(FENCE_VS_ASID, 0, 0, 1), 6);
      excl_watch_from = item.drop_after;
      wait_idle();
      retire(6);
      excl_watch = 0;
      if (excl_after_mark != 0) $fatal(1, "write presented after the mark");
      if (item.dropped && op_count[MEM_WRITE_EXCL] == presented) marked_between++;
    end
    if (marked_between == 0) $fatal(1, "no walk marked between its exclusive read and write");
    $display("  marked between exclusive read and write: %0d of 8 delays, no write", marked_between);

    // A write still in the port when the walk is marked is withdrawn, and
    // done does not wait.
    flush_caches();
    mem.write(slot, make_pte('h7_0d18, V | R | W));
    write_present_delay = 40;
    item = queue_walk(ctx, 'h00d18, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    item.covered = 1;
    waited = 0;
    while (write_waiting(0, 0) < 0) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "no write in the port");
    end
    first     = withdrawn_count;
    presented = presented_count;
    send_message(fence_of(FENCE_VS_ASID, 0, 0, 1), 7);
    wait_idle();
    retire(7);
    if (withdrawn_count != first + 1 || presented_count != presented || !item.dropped || mem.read(slot)[6])
      $fatal(1, "queued write not withdrawn: %0d withdrawn, dropped %0b", withdrawn_count - first, item.dropped);
    clear_holds();
    $display("  write queued in the port withdrawn, walk dropped, done not held");

    // The port would put the write on the bus at the end of the arrival
    // cycle, before the cancel is out. The mark of that cycle keeps it in
    // the port, so it is withdrawn and done does not wait.
    flush_caches();
    mem.write(slot, make_pte('h7_0d18, V | R | W));
    write_present_delay = 1000;
    item = queue_walk(ctx, 'h00d18, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    item.covered = 1;
    waited = 0;
    while (write_waiting(0, 0) < 0) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "no write in the port");
    end
    first     = withdrawn_count;
    presented = presented_count;
    kept      = mark_kept_count;
    due       = cycle + 2;
    write_present_delay = int'(due - write_accepted(0));
    send_message(fence_of(FENCE_VS_ASID, 0, 0, 1), 13);
    message_cycle = done_arrival[13];
    wait_idle();
    retire(13);
    if (mark_kept_count != kept + 1 || message_cycle != due)
      $fatal(1, "write due in cycle %0d, message in cycle %0d, kept %0d times", due, message_cycle,
             mark_kept_count - kept);
    if (withdrawn_count != first + 1 || presented_count != presented || !item.dropped || mem.read(slot)[6])
      $fatal(1, "write due in the arrival cycle not withdrawn: %0d withdrawn, %0d presented, dropped %0b",
             withdrawn_count - first, presented_count - presented, item.dropped);
    if (done_cycle[13] != message_cycle + 2)
      $fatal(1, "done in cycle %0d for the message in cycle %0d", done_cycle[13], message_cycle);
    clear_holds();
    $display("  write due in the arrival cycle kept in the port, withdrawn, done not held");

    // A write on the bus holds done until its response.
    flush_caches();
    mem.write(slot, make_pte('h7_0d18, V | R | W));
    for (int id = 0; id < N_IDS; id++) hold_write[id] = 1;
    item = queue_walk(ctx, 'h00d18, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    item.covered = 1;
    waited = 0;
    while (write_waiting(0, 1) < 0) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "no write on the bus");
    end
    first = write_waiting(0, 1);
    send_message(fence_of(FENCE_VS_ASID, 0, 0, 1), 8);
    message_cycle = done_arrival[8];
    repeat (30) @(negedge clk);
    if (!done_waiting[8]) $fatal(1, "done before the held write was answered");
    release_write[first] = 1;
    waited = 0;
    while (done_waiting[8]) begin
      @(negedge clk);
      if (++waited > 10) $fatal(1, "done not sent after the write response");
    end
    if (done_cycle[8] != wr_cycle[first] + 1)
      $fatal(1, "done in cycle %0d, write response in %0d", done_cycle[8], wr_cycle[first]);
    wait_idle();
    retire(8);
    if (!item.dropped) $fatal(1, "walk with a held write not dropped");
    clear_holds();
    $display("  write on the bus held done for %0d cycles, done the cycle after the response",
             done_cycle[8] - message_cycle);

    // A write on the bus of a walk that the message does not mark leaves
    // done on time, and the walk completes.
    flush_caches();
    mem.write(slot, make_pte('h7_0d18, V | R | W));
    for (int id = 0; id < N_IDS; id++) hold_write[id] = 1;
    item = queue_walk(ctx, 'h00d18, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    waited = 0;
    while (write_waiting(0, 1) < 0) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "no write on the bus");
    end
    first = write_waiting(0, 1);
    send_message(fence_of(FENCE_VS_ASID, 0, 0, 2), 14);
    message_cycle = done_arrival[14];
    waited = 0;
    while (done_waiting[14]) begin
      @(negedge clk);
      if (++waited > 10) $fatal(1, "done held by the write of a walk the message does not mark");
    end
    if (done_cycle[14] != message_cycle + 2 || write_waiting(0, 1) != first)
      $fatal(1, "done in cycle %0d for the message in cycle %0d, write %0d on the bus", done_cycle[14],
             message_cycle, write_waiting(0, 1));
    release_write[first] = 1;
    wait_idle();
    retire(14);
    if (item.dropped || item.got.fault != FAULT_NONE || !mem.read(slot)[6])
      $fatal(1, "walk beside a message that does not mark it: %s, PTE %0h", out_text(item.got), mem.read(slot));
    clear_holds();
    $display("  write on the bus of an unmarked walk: done two cycles after the message, walk completed");

    // The A/D write of a guest walk on the bus leaves the done of messages
    // scoped to another VMID on time, its own ASID included.
    flush_caches();
    guest_slot = builder.map(0, 0, guest_root >> 12, MODE_SV39, 'h00d19, 0, make_pte('h7_0d19, V | R | W));
    for (int id = 0; id < N_IDS; id++) hold_write[id] = 1;
    item = queue_walk(guest, 'h00d19, ACCESS_STORE, PRIV_S, 0, 0, 0, 0);
    waited = 0;
    while (bus_write_id() < 0) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "no write on the bus");
    end
    first     = bus_write_id();
    uncovered = held_uncovered;
    foreach (other_vm[index]) begin
      send_message(other_vm[index], index);
      message_cycle = done_arrival[index];
      waited = 0;
      while (done_waiting[index]) begin
        @(negedge clk);
        if (++waited > 10) $fatal(1, "done held by the write of a walk of another VMID");
      end
      if (done_cycle[index] != message_cycle + 2 || bus_write_id() != first)
        $fatal(1, "%s for VMID 6: done in cycle %0d for the message in cycle %0d, write %0d on the bus",
               other_vm[index].kind.name(), done_cycle[index], message_cycle, bus_write_id());
    end
    if (held_uncovered != uncovered + other_vm.size())
      $fatal(1, "%0d of %0d messages saw the guest write as uncovered", held_uncovered - uncovered, other_vm.size());
    release_write[first] = 1;
    wait_idle();
    foreach (other_vm[index]) retire(index);
    if (item.dropped || item.got.fault != FAULT_NONE || !mem.read(guest_slot)[6] || !mem.read(guest_slot)[7])
      $fatal(1, "guest walk beside messages of another VMID: %s, PTE %0h", out_text(item.got), mem.read(guest_slot));
    clear_holds();
    $display("  write on the bus of a walk of another VMID: done two cycles after %0d messages, walk completed",
             other_vm.size());

    // The same write, its walk marked by one message, holds that message's
    // done only. A message from another issuer that does not mark the walk
    // is done on time while the first still waits.
    flush_caches();
    mem.write(slot, make_pte('h7_0d18, V | R | W));
    for (int id = 0; id < N_IDS; id++) hold_write[id] = 1;
    item = queue_walk(ctx, 'h00d18, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    item.covered = 1;
    waited = 0;
    while (write_waiting(0, 1) < 0) begin
      @(negedge clk);
      if (++waited > TIMEOUT) $fatal(1, "no write on the bus");
    end
    first = write_waiting(0, 1);
    send_message(fence_of(FENCE_VS_ASID, 0, 0, 1), 15);
    repeat (4) @(negedge clk);
    send_message(fence_of(FENCE_VS_ASID, 0, 0, 2), 14);
    message_cycle = done_arrival[14];
    waited = 0;
    while (done_waiting[14]) begin
      @(negedge clk);
      if (++waited > 10) $fatal(1, "done held by the write of a walk another issuer's message marked");
    end
    if (done_cycle[14] != message_cycle + 2 || !done_waiting[15])
      $fatal(1, "done in cycle %0d for the message in cycle %0d, marking message waiting %0b", done_cycle[14],
             message_cycle, done_waiting[15]);
    release_write[first] = 1;
    waited = 0;
    while (done_waiting[15]) begin
      @(negedge clk);
      if (++waited > 10) $fatal(1, "done not sent after the write response");
    end
    if (done_cycle[15] != wr_cycle[first] + 1)
      $fatal(1, "done in cycle %0d, write response in %0d", done_cycle[15], wr_cycle[first]);
    wait_idle();
    retire(15);
    retire(14);
    if (!item.dropped) $fatal(1, "walk with a held write not dropped");
    clear_holds();
    $display("  write on the bus held only the done of the message that marked its walk");

    // Both IDs of walker 0 draining: it takes no walk, and with every other
    // walker busy no ready is offered.
    flush_caches();
    for (int walker = 0; walker < N_WALKERS; walker++) hold_walker(walker, 1);
    first = -1;
    drained_walk(ctx, 'h00d05, 9, first);
    second = first;
    drained_walk(ctx, 'h00d06, 10, second);
    if ((second ^ first) != MAX_WALKERS) $fatal(1, "second walk of walker 0 not on its other ID");
    others.delete();
    for (int walk = 1; walk < N_WALKERS; walk++) begin
      others.push_back(queue_walk(ctx, 'h00d06 + walk, ACCESS_LOAD, PRIV_S, 0, 0, 0, walk % N_SLICES));
    end
    foreach (others[index]) wait_accepted(others[index]);
    repeat (4) @(negedge clk);
    if (read_waiting(0, first) >= 0 && read_waiting(0, first) != second) $fatal(1, "walker 0 took a walk");
    item = queue_walk(ctx, 'h00d0f, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    repeat (20) begin
      @(negedge clk);
      if (pool_slice_walk_ready != '0 || item.accepted != 0) $fatal(1, "walk offered with no walker free");
    end
    release_read[first] = 1;
    wait_accepted(item);
    waited = 0;
    while (read_waiting(0, second) != first) begin
      @(negedge clk);
      if (++waited > 20) $fatal(1, "walk after the drain not on the drained ID");
    end
    clear_holds();
    wait_idle();
    foreach (others[index]) if (others[index].got.fault != FAULT_NONE) $fatal(1, "walk beside the drains");
    if (item.got.leaf.ppn != PPN_W'('h7_0d0f)) $fatal(1, "walk after the drain: %s", out_text(item.got));
    $display("  both IDs of walker 0 draining: no walk taken and no ready offered until one drains");

    // reset with both IDs of walker 0 draining, then a walk presented in the
    // first cycle after reset
    flush_caches();
    hold_walker(0, 1);
    first = -1;
    drained_walk(ctx, 'h00d05, 11, first);
    drained_walk(ctx, 'h00d06, 12, first);
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    clear_holds();
    rst_n = 1;
    item = queue_walk(ctx, 'h00d07, ACCESS_LOAD, PRIV_S, 0, 0, 0, 0);
    wait_idle();
    if (!item.done || item.got.leaf.ppn != PPN_W'('h7_0d07)) $fatal(1, "walk after reset: %s", out_text(item.got));
    $display("  reset with two draining reads, first walk after it translated");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 0;
    cfg   = CFG_RESET;
    clear_holds();
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (2) @(posedge clk);

    // caches off, then on
    for (int phase = 0; phase < 2; phase++) begin
      caches_enable(phase == 1);
      $display("== walk caches %s", caches_on() ? "on" : "off");
      test_single_stage();
      test_g_only();
      test_nested();
      test_ad();
      test_napot_single();
      test_napot_g_only();
      test_napot_nested();
      test_napot_caches();
      test_eight_at_once();
      test_warm_walks();
      test_marking();
      test_insert_race();
      test_key_marking();
      test_reserved_kind();
      test_drain();
      test_log_disable();
      test_random(8000);
      test_full_rate(16, 2000);
      test_freed_at_request();
      test_reset();
    end

    // every fault-log cause was seen and checked
    foreach (log_count[cause]) begin
      if (log_count[cause] == 0) $fatal(1, "no fault-log record of cause %s", sst_log_cause_e'(cause));
    end
    if (log_implicit == 0) $fatal(1, "no implicit guest-page fault logged");

    // NC and IO on table reads and on both halves of an A/D update
    $display("memory types checked (PMA/NC/IO): read %0d/%0d/%0d, exclusive read %0d/%0d/%0d, write %0d/%0d/%0d, %0d unpredicted",
             type_seen[MEM_READ][PBMT_PMA], type_seen[MEM_READ][PBMT_NC], type_seen[MEM_READ][PBMT_IO],
             type_seen[MEM_READ_EXCL][PBMT_PMA], type_seen[MEM_READ_EXCL][PBMT_NC], type_seen[MEM_READ_EXCL][PBMT_IO],
             type_seen[MEM_WRITE_EXCL][PBMT_PMA], type_seen[MEM_WRITE_EXCL][PBMT_NC],
             type_seen[MEM_WRITE_EXCL][PBMT_IO], types_unpredicted);
    foreach (type_seen[op]) begin
      if (type_seen[op][PBMT_NC] == 0 || type_seen[op][PBMT_IO] == 0) begin
        $fatal(1, "no NC or IO access of kind %s", sst_mem_op_e'(op));
      end
    end
    report_coverage();
    $display("fault-log records checked: page %0d, guest-page %0d (implicit %0d), access %0d, retry limit %0d",
             log_count[LOG_PAGE], log_count[LOG_GUEST_PAGE], log_implicit, log_count[LOG_ACCESS],
             log_count[LOG_AD_RETRY]);
    $display("%0d dropped results checked, %0d done pulses (%0d held by a write), offer unmodelled in %0d cycles",
             drop_count, done_count, done_late, offer_skipped);
    $display("writes on the bus at a message: %0d of uncovered walks, %0d of no known walk", held_uncovered,
             held_unknown);
    $display("%0d walk results checked", checked);
    $display("RESULT: PASS walker");
    $finish;
  end

endmodule
