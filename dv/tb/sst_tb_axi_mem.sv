// =============================================================================
// sst_tb_axi_mem.sv : AXI4 L2 memory model with exclusive monitor
// =============================================================================

module sst_tb_axi_mem
  import sst_pkg::*;
#(
  parameter int unsigned N_WALKERS = 8
) (
  input  logic                    clk,
  input  logic                    rst_n,

  input  logic [AXI_ID_W-1:0]     awid,
  input  logic [AXI_ADDR_W-1:0]   awaddr,
  input  logic [7:0]              awlen,
  input  logic [2:0]              awsize,
  input  logic [1:0]              awburst,
  input  logic                    awlock,
  input  logic [3:0]              awcache,
  input  logic [2:0]              awprot,
  input  logic [3:0]              awqos,
  input  logic                    awvalid,
  output logic                    awready,
  input  logic [AXI_DATA_W-1:0]   wdata,
  input  logic [AXI_DATA_W/8-1:0] wstrb,
  input  logic                    wlast,
  input  logic                    wvalid,
  output logic                    wready,
  output logic [AXI_ID_W-1:0]     bid,
  output logic [1:0]              bresp,
  output logic                    bvalid,
  input  logic                    bready,
  input  logic [AXI_ID_W-1:0]     arid,
  input  logic [AXI_ADDR_W-1:0]   araddr,
  input  logic [7:0]              arlen,
  input  logic [2:0]              arsize,
  input  logic [1:0]              arburst,
  input  logic                    arlock,
  input  logic [3:0]              arcache,
  input  logic [2:0]              arprot,
  input  logic [3:0]              arqos,
  input  logic                    arvalid,
  output logic                    arready,
  output logic [AXI_ID_W-1:0]     rid,
  output logic [AXI_DATA_W-1:0]   rdata,
  output logic [1:0]              rresp,
  output logic                    rlast,
  output logic                    rvalid,
  input  logic                    rready
);

  import sst_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Pending transfers
  // ---------------------------------------------------------------------------
  localparam int unsigned N_IDS = 1 << AXI_ID_W;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic                  lock;
    longint                due;
    logic                  early;
    logic [AXI_DATA_W-1:0] data;
  } axi_addr_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_DATA_W/8-1:0] strb;
  } axi_data_t;

  typedef struct {
    logic [1:0] resp;
    longint     due;
  } axi_bresp_t;

  axi_addr_t  read_queue  [N_IDS][$];
  axi_addr_t  aw_queue    [$];
  logic [AXI_ID_W-1:0] aw_id_queue [$];
  axi_data_t  w_queue     [$];
  axi_bresp_t b_queue     [N_IDS][$];

  // exclusive monitor, one granule per ID
  logic                  monitor_armed [N_IDS];
  logic [AXI_ADDR_W-1:0] monitor_addr  [N_IDS];

  int unsigned reads_outstanding;
  int unsigned writes_outstanding [N_IDS];
  longint      cycle;

  function automatic logic [AXI_ADDR_W-1:0] granule(logic [AXI_ADDR_W-1:0] addr);
    return {addr[AXI_ADDR_W-1:3], 3'b000};
  endfunction

  // A write to a granule breaks every exclusive armed on it
  function automatic void monitor_clear(logic [AXI_ADDR_W-1:0] addr);
    for (int id = 0; id < N_IDS; id++) begin
      if (monitor_armed[id] && monitor_addr[id] == granule(addr)) monitor_armed[id] = 1'b0;
    end
  endfunction

  function automatic logic ready_roll(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic longint due_cycle();
    return cycle + longint'($urandom_range(env.axi.latency_max, env.axi.latency_min));
  endfunction

  function automatic logic slow_page(logic [AXI_ADDR_W-1:0] addr);
    return env.axi.slow_pages.exists(addr[AXI_ADDR_W-1:12]);
  endfunction

  function automatic axi_addr_t read_entry();
    axi_addr_t entry;
    entry.addr  = araddr;
    entry.lock  = arlock;
    entry.due   = due_cycle();
    entry.early = slow_page(araddr);
    entry.data  = env.memory_read(araddr);
    if (entry.early) entry.due += longint'(env.axi.slow_pages[araddr[AXI_ADDR_W-1:12]]);
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Request field checks
  // ---------------------------------------------------------------------------
  function automatic void check_read_request();
    int unsigned walker;
    if (arlen != 8'd0 || arsize != 3'd3 || arburst != 2'b01 || arcache != 4'b0011 ||
        arprot != 3'b001 || arqos != 4'd0 || araddr[2:0] != 3'b000) begin
      env.error($sformatf("axi: read id %0d addr %h has len %0d size %0d burst %0d cache %b prot %b qos %0d",
                          arid, araddr, arlen, arsize, arburst, arcache, arprot, arqos));
    end
    walker = arid % 8;
    if (walker >= N_WALKERS) env.error($sformatf("axi: read id %0d belongs to no walker", arid));
    if (read_queue[arid].size() != 0 || writes_outstanding[arid] != 0) begin
      env.error($sformatf("axi: second access outstanding on id %0d", arid));
    end
    if (reads_outstanding >= 16) env.error("axi: more than 16 reads outstanding");
  endfunction

  function automatic void check_write_request();
    if (awlen != 8'd0 || awsize != 3'd3 || awburst != 2'b01 || awcache != 4'b0011 ||
        awprot != 3'b001 || awqos != 4'd0 || awaddr[2:0] != 3'b000) begin
      env.error($sformatf("axi: write id %0d addr %h has len %0d size %0d burst %0d cache %b prot %b qos %0d",
                          awid, awaddr, awlen, awsize, awburst, awcache, awprot, awqos));
    end
    if (!awlock || (awid % 8) >= N_WALKERS) begin
      env.error($sformatf("axi: write id %0d lock %0b is not an exclusive walker write", awid, awlock));
    end
    if (writes_outstanding[awid] != 0 || read_queue[awid].size() != 0) begin
      env.error($sformatf("axi: second access outstanding on id %0d", awid));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Write execution
  // ---------------------------------------------------------------------------
  function automatic logic [1:0] perform_write(logic [AXI_ID_W-1:0] id, axi_addr_t address, axi_data_t data);
    logic [1:0]            error_resp;
    logic [AXI_DATA_W-1:0] old_data;
    logic [AXI_DATA_W-1:0] new_data;

    error_resp = env.axi_error_of(address.addr, 1'b1, cycle);
    if (error_resp != RESP_OKAY) return error_resp;

    // A failed exclusive leaves memory untouched
    if (address.lock && !(monitor_armed[id] && monitor_addr[id] == granule(address.addr))) begin
      env.axi.exclusive_fails++;
      return RESP_OKAY;
    end

    old_data = env.memory_read(address.addr);
    for (int b = 0; b < AXI_DATA_W / 8; b++) begin
      new_data[8*b+:8] = data.strb[b] ? data.data[8*b+:8] : old_data[8*b+:8];
    end
    if (data.strb != '1) env.error($sformatf("axi: write id %0d addr %h strobe %h", id, address.addr, data.strb));
    env.block_write(address.addr, old_data, new_data, cycle);
    monitor_clear(address.addr);
    monitor_armed[id] = 1'b0;
    return address.lock ? RESP_EXOKAY : RESP_OKAY;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel engine
  // ---------------------------------------------------------------------------
  logic [AXI_ID_W-1:0] r_candidates [$];
  logic [AXI_ID_W-1:0] b_candidates [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < N_IDS; id++) begin
        read_queue[id].delete();
        b_queue[id].delete();
        monitor_armed[id]      = 1'b0;
        writes_outstanding[id] = 0;
      end
      aw_queue.delete();
      aw_id_queue.delete();
      w_queue.delete();
      reads_outstanding = 0;
      cycle             = 0;
      if (env != null) env.axi.reads_in_flight = 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
    end else begin
      automatic logic r_busy = rvalid;
      automatic logic b_busy = bvalid;
      cycle++;

      // OS writes break exclusives like any other writer
      env.reuse_pending_pages();
      while (env.monitor_breaks.size() != 0) monitor_clear(env.monitor_breaks.pop_front());

      // handshakes completed at this edge
      if (rvalid && rready) begin
        void'(read_queue[rid].pop_front());
        reads_outstanding--;
        r_busy = 1'b0;
      end
      if (bvalid && bready) begin
        void'(b_queue[bid].pop_front());
        writes_outstanding[bid]--;
        b_busy = 1'b0;
      end
      if (arvalid && arready) begin
        check_read_request();
        read_queue[arid].push_back(read_entry());
        env.read_accepted(araddr, arlock, arid);

        // An early sample is the exclusive read, so the monitor arms now
        if (arlock && slow_page(araddr)) begin
          monitor_armed[arid] = 1'b1;
          monitor_addr[arid]  = granule(araddr);
        end
        reads_outstanding++;
        env.axi.reads++;
      end
      if (awvalid && awready) begin
        check_write_request();
        env.write_accepted(awaddr);
        aw_queue.push_back('{addr: awaddr, lock: awlock, due: due_cycle(), early: 1'b0, data: '0});
        aw_id_queue.push_back(awid);
        writes_outstanding[awid]++;
        env.axi.writes++;
      end
      if (wvalid && wready) begin
        if (!wlast) env.error("axi: wlast low on a single-beat write");
        w_queue.push_back('{data: wdata, strb: wstrb});
      end

      // pair address and data in arrival order
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        automatic axi_addr_t          address = aw_queue.pop_front();
        automatic logic [AXI_ID_W-1:0] id     = aw_id_queue.pop_front();
        automatic axi_data_t          data    = w_queue.pop_front();
        b_queue[id].push_back('{resp: perform_write(id, address, data), due: address.due});
      end

      // next read beat, any ID whose head is due
      if (!r_busy && !env.axi.stall) begin
        r_candidates.delete();
        for (int id = 0; id < N_IDS; id++) begin
          if (read_queue[id].size() != 0 && read_queue[id][0].due <= cycle) r_candidates.push_back(id);
        end
        if (r_candidates.size() != 0) begin
          automatic logic [AXI_ID_W-1:0]   id    = r_candidates[$urandom_range(r_candidates.size() - 1)];
          automatic axi_addr_t             head  = read_queue[id][0];
          automatic logic [1:0]            error = env.axi_error_of(head.addr, 1'b0, cycle);
          automatic logic [AXI_DATA_W-1:0] data  = head.early ? head.data : env.memory_read(head.addr);
          if (error != RESP_OKAY) begin
            rresp <= error;
            rdata <= {$urandom, $urandom};
          end else if (head.lock) begin
            if (!head.early) begin
              monitor_armed[id] = 1'b1;
              monitor_addr[id]  = granule(head.addr);
            end
            rresp <= RESP_EXOKAY;
            rdata <= data;
            env.axi.exclusive_reads++;

            // Competing write of the same value lands before the block can answer
            if (env.competitor_hit(head.addr)) begin
              env.block_write_competitor(head.addr, data, cycle);
              monitor_clear(head.addr);
            end
          end else begin
            rresp <= RESP_OKAY;
            rdata <= data;
          end
          rid    <= id;
          rlast  <= 1'b1;
          rvalid <= 1'b1;
          env.read_returned(head.addr);
        end else begin
          rvalid <= 1'b0;
        end
      end else if (!r_busy) begin
        rvalid <= 1'b0;
      end

      // next write response
      if (!b_busy && !env.axi.stall) begin
        b_candidates.delete();
        for (int id = 0; id < N_IDS; id++) begin
          if (b_queue[id].size() != 0 && b_queue[id][0].due <= cycle) b_candidates.push_back(id);
        end
        if (b_candidates.size() != 0) begin
          automatic logic [AXI_ID_W-1:0] id = b_candidates[$urandom_range(b_candidates.size() - 1)];
          bid    <= id;
          bresp  <= b_queue[id][0].resp;
          bvalid <= 1'b1;
        end else begin
          bvalid <= 1'b0;
        end
      end else if (!b_busy) begin
        bvalid <= 1'b0;
      end

      // backpressure for the next cycle
      arready <= !env.axi.stall && ready_roll(env.axi.ready_percent);
      awready <= !env.axi.stall && ready_roll(env.axi.ready_percent);
      wready  <= !env.axi.stall && ready_roll(env.axi.ready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Master-side handshake rules
  // ---------------------------------------------------------------------------
  ar_stable : assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && !arready |=> arvalid && $stable(arid) && $stable(araddr) && $stable(arlock))
    else env.error("axi: AR payload changed or valid dropped before ready");

  aw_stable : assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable(awid) && $stable(awaddr) && $stable(awlock))
    else env.error("axi: AW payload changed or valid dropped before ready");

  w_stable : assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb))
    else env.error("axi: W payload changed or valid dropped before ready");

  logic [1:0] reset_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n)                  reset_age_q <= '0;
    else if (reset_age_q != 2'd3) reset_age_q <= reset_age_q + 2'd1;
  end

  ready_high : assert property (@(posedge clk) disable iff (!rst_n)
    reset_age_q == 2'd3 |-> rready && bready)
    else env.error($sformatf("axi: rready %0b bready %0b outside reset, edge %0d after release", rready, bready,
                             env.release_edges));

  quiet_in_reset : assert property (@(posedge clk)
    reset_age_q < 2'd2 |-> !arvalid && !awvalid && !wvalid && !rready && !bready)
    else env.error("axi: master active while the block is in reset");

endmodule
