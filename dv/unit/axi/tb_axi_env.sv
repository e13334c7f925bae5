// =============================================================================
// tb_axi_env.sv : memory port against a behavioural AXI4 slave
// =============================================================================

module tb_axi_env
  import sst_pkg::*;
#(
    parameter int unsigned N_WALKERS = 8,
    parameter int unsigned CYCLES    = 21000
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned N_IDS = 1 << AXI_ID_W;
  localparam int unsigned MEM_WORDS = 32;
  localparam int unsigned MAX_RETRIES = 4;
  localparam logic [PA_W-1:0] MEM_BASE = 56'h00_1234_5678_9000;
  localparam int unsigned PHASE_CYCLES = 1000;
  localparam int unsigned STALL_START = 100;
  localparam int unsigned STALL_END = 700;
  localparam int unsigned WRITE_RELEASE = STALL_START + 50;
  localparam int unsigned AR_WRITERS = (N_WALKERS >= 4) ? N_WALKERS / 4 : 1;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                               rst_n;
  logic                               pool_axi_req_valid;
  sst_mem_req_t                       pool_axi_req;
  logic                               axi_pool_req_ready;
  logic                               axi_pool_rd_valid;
  sst_mem_rd_rsp_t                    axi_pool_rd;
  logic                               axi_pool_wr_valid;
  sst_mem_wr_rsp_t                    axi_pool_wr;
  logic            [    AXI_ID_W-1:0] awid;
  logic            [  AXI_ADDR_W-1:0] awaddr;
  logic            [             7:0] awlen;
  logic            [             2:0] awsize;
  logic            [             1:0] awburst;
  logic                               awlock;
  logic            [             3:0] awcache;
  logic            [             2:0] awprot;
  logic            [             3:0] awqos;
  logic                               awvalid;
  logic                               awready;
  logic            [  AXI_DATA_W-1:0] wdata;
  logic            [AXI_DATA_W/8-1:0] wstrb;
  logic                               wlast;
  logic                               wvalid;
  logic                               wready;
  logic            [    AXI_ID_W-1:0] bid;
  logic            [             1:0] bresp;
  logic                               bvalid;
  logic                               bready;
  logic            [    AXI_ID_W-1:0] arid;
  logic            [  AXI_ADDR_W-1:0] araddr;
  logic            [             7:0] arlen;
  logic            [             2:0] arsize;
  logic            [             1:0] arburst;
  logic                               arlock;
  logic            [             3:0] arcache;
  logic            [             2:0] arprot;
  logic            [             3:0] arqos;
  logic                               arvalid;
  logic                               arready;
  logic            [    AXI_ID_W-1:0] rid;
  logic            [  AXI_DATA_W-1:0] rdata;
  logic            [             1:0] rresp;
  logic                               rlast;
  logic                               rvalid;
  logic                               rready;

  // R and B transfers of the previous cycle
  logic                               seen_rvalid;
  logic            [    AXI_ID_W-1:0] seen_rid;
  logic            [  AXI_DATA_W-1:0] seen_rdata;
  logic            [             1:0] seen_rresp;
  logic                               seen_bvalid;
  logic            [    AXI_ID_W-1:0] seen_bid;
  logic            [             1:0] seen_bresp;

  sst_axi_port #(
      .N_WALKERS(N_WALKERS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .pool_axi_req_valid(pool_axi_req_valid),
      .pool_axi_req      (pool_axi_req),
      .axi_pool_req_ready(axi_pool_req_ready),
      .axi_pool_rd_valid (axi_pool_rd_valid),
      .axi_pool_rd       (axi_pool_rd),
      .axi_pool_wr_valid (axi_pool_wr_valid),
      .axi_pool_wr       (axi_pool_wr),
      .m_axi_awid        (awid),
      .m_axi_awaddr      (awaddr),
      .m_axi_awlen       (awlen),
      .m_axi_awsize      (awsize),
      .m_axi_awburst     (awburst),
      .m_axi_awlock      (awlock),
      .m_axi_awcache     (awcache),
      .m_axi_awprot      (awprot),
      .m_axi_awqos       (awqos),
      .m_axi_awvalid     (awvalid),
      .m_axi_awready     (awready),
      .m_axi_wdata       (wdata),
      .m_axi_wstrb       (wstrb),
      .m_axi_wlast       (wlast),
      .m_axi_wvalid      (wvalid),
      .m_axi_wready      (wready),
      .m_axi_bid         (bid),
      .m_axi_bresp       (bresp),
      .m_axi_bvalid      (bvalid),
      .m_axi_bready      (bready),
      .m_axi_arid        (arid),
      .m_axi_araddr      (araddr),
      .m_axi_arlen       (arlen),
      .m_axi_arsize      (arsize),
      .m_axi_arburst     (arburst),
      .m_axi_arlock      (arlock),
      .m_axi_arcache     (arcache),
      .m_axi_arprot      (arprot),
      .m_axi_arqos       (arqos),
      .m_axi_arvalid     (arvalid),
      .m_axi_arready     (arready),
      .m_axi_rid         (rid),
      .m_axi_rdata       (rdata),
      .m_axi_rresp       (rresp),
      .m_axi_rlast       (rlast),
      .m_axi_rvalid      (rvalid),
      .m_axi_rready      (rready)
  );

  // ---------------------------------------------------------------------------
  // Expected AXI requests, in pool order per channel
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [PA_W-1:0]     addr;
    logic                lock;
  } address_t;

  address_t        expected_ar[$];
  address_t        expected_aw[$];
  logic     [63:0] expected_w [$];

  // ---------------------------------------------------------------------------
  // Slave model
  // ---------------------------------------------------------------------------
  // Reads complete in any order once their latency has passed. Writes pair
  // AW and W in arrival order. Each ID has its own exclusive monitor, and a
  // successful write to an address clears every monitor on it.
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [PA_W-1:0]     addr;
    logic                lock;
    logic [63:0]         data;
    int unsigned         due;
  } access_t;

  access_t                slave_reads  [        $];
  address_t               slave_aw     [        $];
  logic        [    63:0] slave_w      [        $];
  access_t                slave_writes [        $];
  logic        [    63:0] memory       [MEM_WORDS];
  logic                   monitor_valid[    N_IDS];
  logic        [PA_W-1:0] monitor_addr [    N_IDS];
  int unsigned            cycle;

  // phases
  typedef enum int {
    PHASE_FULL_RATE,
    PHASE_SLOW,
    PHASE_CONGESTED,
    PHASE_ERRORS,
    PHASE_W_STALL,
    PHASE_AW_STALL,
    PHASE_AR_STALL,
    PHASE_COUNT
  } phase_e;

  typedef enum int {
    ROLE_ANY,
    ROLE_READER,
    ROLE_WRITER
  } role_e;

  phase_e      phase;
  int unsigned phase_cycle;
  logic        stalled;

  // stimulus knobs, changed by phase
  int unsigned ready_odds;
  int unsigned max_latency;
  int unsigned error_odds;
  int unsigned no_monitor_odds;
  int unsigned intruder_odds;
  int unsigned request_odds;

  // coverage counters
  int unsigned count_reads;
  int unsigned count_excl_reads;
  int unsigned count_writes;
  int unsigned count_write_done;
  int unsigned count_write_fail;
  int unsigned count_write_error;
  int unsigned count_read_error;
  int unsigned count_excl_okay;
  int unsigned count_out_of_order;
  int unsigned count_w_before_aw;
  int unsigned count_full_rate;
  int unsigned count_stall_reads   [PHASE_COUNT];
  int unsigned count_stall_writes  [PHASE_COUNT];
  int unsigned count_stall_passed  [PHASE_COUNT];
  int unsigned count_channel_full;
  int unsigned most_ar_waiting;
  int unsigned most_aw_waiting;
  int unsigned most_w_waiting;
  int unsigned issue_number;
  int unsigned last_returned_issue;

  function automatic int unsigned word_of(logic [PA_W-1:0] addr);
    return int'(addr[3+:$clog2(MEM_WORDS)]);
  endfunction

  function automatic logic [1:0] random_error();
    return $urandom_range(0, 1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  endfunction

  // ---------------------------------------------------------------------------
  // Walker models
  // ---------------------------------------------------------------------------
  typedef enum int {
    EXCL_IDLE,
    EXCL_READ,
    EXCL_WANT_WRITE,
    EXCL_WRITE,
    EXCL_WANT_READ
  } excl_state_e;

  logic                   read_busy     [N_WALKERS];
  excl_state_e            excl_state    [N_WALKERS];
  logic        [PA_W-1:0] excl_addr     [N_WALKERS];
  logic        [    63:0] excl_data     [N_WALKERS];
  int unsigned            excl_tries    [N_WALKERS];
  int unsigned            issue_of_id   [    N_IDS];
  logic                   pool_accepted;

  function automatic logic [PA_W-1:0] random_addr();
    return MEM_BASE | PA_W'($urandom_range(0, MEM_WORDS - 1) << 3);
  endfunction

  task automatic reset_models();
    expected_ar.delete();
    expected_aw.delete();
    expected_w.delete();
    slave_reads.delete();
    slave_aw.delete();
    slave_w.delete();
    slave_writes.delete();
    for (int unsigned id = 0; id < N_IDS; id++) monitor_valid[id] = 1'b0;
    for (int unsigned walker = 0; walker < N_WALKERS; walker++) begin
      read_busy[walker]  = 1'b0;
      excl_state[walker] = EXCL_IDLE;
      excl_tries[walker] = 0;
    end
    pool_axi_req_valid = 1'b0;
    pool_accepted      = 1'b0;
    rvalid             = 1'b0;
    bvalid             = 1'b0;
    seen_rvalid        = 1'b0;
    seen_bvalid        = 1'b0;
  endtask

  // In the stall phases some walkers only read and the others only run
  // exclusive pairs, so one channel fills while the others carry traffic.
  function automatic role_e role_of(int unsigned walker);
    case (phase)
      PHASE_W_STALL, PHASE_AW_STALL: return (walker == N_WALKERS - 1) ? ROLE_READER : ROLE_WRITER;
      PHASE_AR_STALL: return (walker < AR_WRITERS) ? ROLE_WRITER : ROLE_READER;
      default: return ROLE_ANY;
    endcase
  endfunction

  // A walker has one access outstanding at a time. In the AR stall the
  // writers hold their writes until the readers have filled the AR buffer.
  function automatic logic may_send(int unsigned walker);
    logic held;
    held = phase == PHASE_AR_STALL && phase_cycle < WRITE_RELEASE;
    if (read_busy[walker] || excl_state[walker] inside {EXCL_READ, EXCL_WRITE}) return 1'b0;
    if (held && role_of(walker) == ROLE_WRITER && excl_state[walker] == EXCL_WANT_WRITE)
      return 1'b0;
    return 1'b1;
  endfunction

  // one new request when the port is free, from a random walker that may send
  task automatic drive_pool();
    int unsigned walker;
    int unsigned choice;
    int unsigned senders[$];
    role_e       role;

    if (pool_accepted) begin
      pool_axi_req_valid = 1'b0;
      pool_accepted      = 1'b0;
    end
    if (pool_axi_req_valid || $urandom_range(0, 99) >= request_odds) return;
    for (int unsigned candidate = 0; candidate < N_WALKERS; candidate++) begin
      if (may_send(candidate)) senders.push_back(candidate);
    end
    if (senders.size() == 0) return;
    walker = senders[$urandom_range(0, senders.size()-1)];
    choice = $urandom_range(0, 2);
    role   = role_of(walker);

    // a reader gives up a failed exclusive pair
    if (role == ROLE_READER && excl_state[walker] == EXCL_WANT_READ) begin
      excl_state[walker] = EXCL_IDLE;
      excl_tries[walker] = 0;
    end

    pool_axi_req.walker = WALKER_ID_W'(walker);
    pool_axi_req.wdata  = {$urandom, $urandom};
    if (excl_state[walker] == EXCL_WANT_WRITE) begin
      pool_axi_req.op    = MEM_WRITE_EXCL;
      pool_axi_req.addr  = excl_addr[walker];
      pool_axi_req.wdata = excl_data[walker];
    end else if (role != ROLE_READER
                 && (choice == 0 || role == ROLE_WRITER || excl_state[walker] == EXCL_WANT_READ)) begin
      pool_axi_req.op = MEM_READ_EXCL;
      pool_axi_req.addr = (excl_state[walker] == EXCL_WANT_READ) ? excl_addr[walker] : random_addr();
    end else begin
      pool_axi_req.op   = MEM_READ;
      pool_axi_req.addr = random_addr();
    end
    pool_axi_req_valid = 1'b1;
  endtask

  task automatic accept_pool();
    int unsigned walker;
    walker = int'(pool_axi_req.walker);
    case (pool_axi_req.op)
      MEM_READ: begin
        read_busy[walker] = 1'b1;
        expected_ar.push_back('{id: {1'b0, pool_axi_req.walker}, addr: pool_axi_req.addr,
                              lock: 1'b0});
        issue_of_id[{1'b0, pool_axi_req.walker}] = issue_number++;
      end
      MEM_READ_EXCL: begin
        excl_state[walker] = EXCL_READ;
        excl_addr[walker]  = pool_axi_req.addr;
        expected_ar.push_back('{id: {1'b1, pool_axi_req.walker}, addr: pool_axi_req.addr,
                              lock: 1'b1});
        issue_of_id[{1'b1, pool_axi_req.walker}] = issue_number++;
      end
      default: begin
        excl_state[walker] = EXCL_WRITE;
        expected_aw.push_back('{id: {1'b1, pool_axi_req.walker}, addr: pool_axi_req.addr,
                              lock: 1'b1});
        expected_w.push_back(pool_axi_req.wdata);
      end
    endcase
    pool_accepted = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Slave driving
  // ---------------------------------------------------------------------------
  task automatic drive_slave();
    arready = ($urandom_range(0, 99) < ready_odds);
    awready = ($urandom_range(0, 99) < ready_odds);
    wready  = ($urandom_range(0, 99) < ready_odds);

    // another master writes now and then, breaking reservations
    if ($urandom_range(0, 999) < intruder_odds) begin
      logic [PA_W-1:0] addr;
      addr                  = random_addr();
      memory[word_of(addr)] = {$urandom, $urandom};
      for (int unsigned id = 0; id < N_IDS; id++)
      if (monitor_addr[id] == addr) monitor_valid[id] = 1'b0;
    end

    // pair write address and data
    while (slave_aw.size() > 0 && slave_w.size() > 0) begin
      address_t address;
      address = slave_aw.pop_front();
      slave_writes.push_back('{id: address.id, addr: address.addr, lock: 1'b1,
                             data: slave_w.pop_front(),
                             due: cycle + $urandom_range(1, max_latency)});
    end

    // read data, any due read
    rvalid = 1'b0;
    rlast  = 1'b0;
    rid    = AXI_ID_W'($urandom);
    rdata  = {$urandom, $urandom};
    rresp  = 2'($urandom);
    if (slave_reads.size() > 0 && $urandom_range(0, 3) != 0) begin
      int unsigned pick;
      pick = $urandom_range(0, slave_reads.size() - 1);
      if (slave_reads[pick].due <= cycle) begin
        access_t access;
        access = slave_reads[pick];
        slave_reads.delete(pick);
        rvalid = 1'b1;
        rlast  = 1'b1;
        rid    = access.id;
        rdata  = memory[word_of(access.addr)];
        if ($urandom_range(0, 99) < error_odds) begin
          rresp = random_error();
        end else if (access.lock && $urandom_range(0, 99) >= no_monitor_odds) begin
          rresp                    = AXI_RESP_EXOKAY;
          monitor_valid[access.id] = 1'b1;
          monitor_addr[access.id]  = access.addr;
        end else begin
          rresp = AXI_RESP_OKAY;
        end
      end
    end

    // write response, any due write
    bvalid = 1'b0;
    bid    = AXI_ID_W'($urandom);
    bresp  = 2'($urandom);
    if (slave_writes.size() > 0 && $urandom_range(0, 3) != 0) begin
      int unsigned pick;
      pick = $urandom_range(0, slave_writes.size() - 1);
      if (slave_writes[pick].due <= cycle) begin
        access_t access;
        access = slave_writes[pick];
        slave_writes.delete(pick);
        bvalid = 1'b1;
        bid    = access.id;
        if ($urandom_range(0, 99) < error_odds) begin
          bresp = random_error();
        end else if (monitor_valid[access.id] && monitor_addr[access.id] == access.addr) begin
          bresp                        = AXI_RESP_EXOKAY;
          memory[word_of(access.addr)] = access.data;
          for (int unsigned id = 0; id < N_IDS; id++) begin
            if (monitor_addr[id] == access.addr) monitor_valid[id] = 1'b0;
          end
        end else begin
          bresp = AXI_RESP_OKAY;
        end
        monitor_valid[access.id] = 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks, made just before the edge that samples the handshakes
  // ---------------------------------------------------------------------------
  task automatic check_cycle(logic full_rate);
    logic room;

    if (pool_axi_req_valid && full_rate) begin
      if (!axi_pool_req_ready)
        $fatal(1, "axi W=%0d: request refused with every channel ready", N_WALKERS);
      count_full_rate++;
    end

    // Every channel buffers one request per walker, and a request waits
    // only while some buffer is full.
    room = expected_ar.size() < N_WALKERS && expected_aw.size() < N_WALKERS
           && expected_w.size() < N_WALKERS;
    if (axi_pool_req_ready !== room) begin
      $fatal(1, "axi W=%0d: request ready %b with %0d AR, %0d AW, %0d W waiting", N_WALKERS,
             axi_pool_req_ready, expected_ar.size(), expected_aw.size(), expected_w.size());
    end
    if (pool_axi_req_valid && !room)
      $fatal(1, "axi W=%0d: walker model sent with a buffer full", N_WALKERS);
    if (!room) count_channel_full++;
    if (expected_ar.size() > most_ar_waiting) most_ar_waiting = expected_ar.size();
    if (expected_aw.size() > most_aw_waiting) most_aw_waiting = expected_aw.size();
    if (expected_w.size() > most_w_waiting) most_w_waiting = expected_w.size();
    if (arvalid !== (expected_ar.size() != 0) || awvalid !== (expected_aw.size() != 0)
        || wvalid !== (expected_w.size() != 0)) begin
      $fatal(1, "axi W=%0d: valid ar %b aw %b w %b with %0d AR, %0d AW, %0d W waiting", N_WALKERS,
             arvalid, awvalid, wvalid, expected_ar.size(), expected_aw.size(), expected_w.size());
    end

    // requests that a two-entry buffer on the stalled channel would refuse
    if (stalled && pool_axi_req_valid && axi_pool_req_ready) begin
      logic is_write;
      is_write = (pool_axi_req.op == MEM_WRITE_EXCL);
      case (phase)
        PHASE_W_STALL: if (!is_write && expected_w.size() >= 2) count_stall_passed[phase]++;
        PHASE_AW_STALL: if (!is_write && expected_aw.size() >= 2) count_stall_passed[phase]++;
        PHASE_AR_STALL: if (is_write && expected_ar.size() >= 2) count_stall_passed[phase]++;
        default: ;
      endcase
    end

    // requests
    if (arvalid && arready) begin
      address_t expected;
      if (expected_ar.size() == 0) $fatal(1, "axi W=%0d: AR with nothing requested", N_WALKERS);
      expected = expected_ar.pop_front();
      if (arid !== expected.id || araddr !== expected.addr || arlock !== expected.lock) begin
        $fatal(1, "axi W=%0d: AR id %h addr %h lock %b, expected %h %h %b", N_WALKERS, arid,
               araddr, arlock, expected.id, expected.addr, expected.lock);
      end
      if (arlen !== 8'd0 || arsize !== 3'd3 || arburst !== 2'b01 || arcache !== 4'b0011 || arprot !== 3'b001
          || arqos !== 4'd0) begin
        $fatal(1, "axi W=%0d: AR attributes", N_WALKERS);
      end
      slave_reads.push_back('{id: arid, addr: araddr, lock: arlock, data: '0,
                            due: cycle + $urandom_range(1, max_latency)});
    end

    if (awvalid && awready) begin
      address_t expected;
      if (expected_aw.size() == 0) $fatal(1, "axi W=%0d: AW with nothing requested", N_WALKERS);
      expected = expected_aw.pop_front();
      if (awid !== expected.id || awaddr !== expected.addr || awlock !== 1'b1) begin
        $fatal(1, "axi W=%0d: AW id %h addr %h lock %b, expected %h %h", N_WALKERS, awid, awaddr,
               awlock, expected.id, expected.addr);
      end
      if (awlen !== 8'd0 || awsize !== 3'd3 || awburst !== 2'b01 || awcache !== 4'b0011 || awprot !== 3'b001
          || awqos !== 4'd0) begin
        $fatal(1, "axi W=%0d: AW attributes", N_WALKERS);
      end
      slave_aw.push_back('{id: awid, addr: awaddr, lock: awlock});
    end

    if (wvalid && wready) begin
      logic [63:0] expected;
      if (expected_w.size() == 0) $fatal(1, "axi W=%0d: W with nothing requested", N_WALKERS);
      expected = expected_w.pop_front();
      if (wdata !== expected || wstrb !== 8'hff || wlast !== 1'b1) begin
        $fatal(1, "axi W=%0d: W data %h strb %h last %b, expected %h", N_WALKERS, wdata, wstrb,
               wlast, expected);
      end
      if (slave_aw.size() == 0 && !(awvalid && awready)) count_w_before_aw++;
      slave_w.push_back(wdata);
    end

    // read responses, delivered to the pool one cycle after their transfer
    if (rready !== 1'b1) $fatal(1, "axi W=%0d: RREADY low outside reset", N_WALKERS);
    if (axi_pool_rd_valid !== seen_rvalid)
      $fatal(1, "axi W=%0d: rd_valid %b", N_WALKERS, axi_pool_rd_valid);
    if (seen_rvalid) begin
      logic        excl;
      logic        error;
      int unsigned walker;
      excl = seen_rid[AXI_ID_W-1];
      walker = int'(seen_rid[WALKER_ID_W-1:0]);
      error  = (seen_rresp == AXI_RESP_SLVERR) || (seen_rresp == AXI_RESP_DECERR)
               || (excl && seen_rresp != AXI_RESP_EXOKAY);
      if (axi_pool_rd.walker !== WALKER_ID_W'(walker) || axi_pool_rd.excl !== excl
          || axi_pool_rd.rdata !== seen_rdata || axi_pool_rd.error !== error) begin
        $fatal(1, "axi W=%0d: read response walker %0d excl %b error %b, expected %0d %b %b",
               N_WALKERS, axi_pool_rd.walker, axi_pool_rd.excl, axi_pool_rd.error, walker, excl,
               error);
      end
      if (issue_of_id[seen_rid] < last_returned_issue) count_out_of_order++;
      last_returned_issue = issue_of_id[seen_rid];
      if (seen_rresp[1]) count_read_error++;
      if (excl) begin
        if (excl_state[walker] != EXCL_READ)
          $fatal(1, "axi W=%0d: exclusive data for walker %0d unasked", N_WALKERS, walker);
        count_excl_reads++;
        if (seen_rresp == AXI_RESP_OKAY) count_excl_okay++;
        if (error) begin
          excl_state[walker] = EXCL_IDLE;
        end else begin
          excl_state[walker] = EXCL_WANT_WRITE;
          excl_data[walker]  = seen_rdata | 64'h40;
        end
      end else begin
        if (!read_busy[walker])
          $fatal(1, "axi W=%0d: read data for walker %0d unasked", N_WALKERS, walker);
        read_busy[walker] = 1'b0;
        count_reads++;
        if (stalled) count_stall_reads[phase]++;
      end
    end

    // write responses
    if (bready !== 1'b1) $fatal(1, "axi W=%0d: BREADY low outside reset", N_WALKERS);
    if (axi_pool_wr_valid !== seen_bvalid)
      $fatal(1, "axi W=%0d: wr_valid %b", N_WALKERS, axi_pool_wr_valid);
    if (seen_bvalid) begin
      sst_mem_wr_status_e status;
      int unsigned        walker;
      walker = int'(seen_bid[WALKER_ID_W-1:0]);
      case (seen_bresp)
        AXI_RESP_EXOKAY: status = MEM_WR_DONE;
        AXI_RESP_OKAY:   status = MEM_WR_EXCL_FAIL;
        default:         status = MEM_WR_ERROR;
      endcase
      if (axi_pool_wr.walker !== WALKER_ID_W'(walker) || axi_pool_wr.status !== status) begin
        $fatal(1, "axi W=%0d: write response walker %0d status %0d, expected %0d %0d", N_WALKERS,
               axi_pool_wr.walker, axi_pool_wr.status, walker, status);
      end
      if (excl_state[walker] != EXCL_WRITE)
        $fatal(1, "axi W=%0d: write response for walker %0d unasked", N_WALKERS, walker);
      count_writes++;
      if (stalled) count_stall_writes[phase]++;
      case (status)
        MEM_WR_DONE: begin
          count_write_done++;
          excl_state[walker] = EXCL_IDLE;
          excl_tries[walker] = 0;
        end
        MEM_WR_EXCL_FAIL: begin
          count_write_fail++;
          excl_tries[walker]++;
          excl_state[walker] = (excl_tries[walker] < MAX_RETRIES) ? EXCL_WANT_READ : EXCL_IDLE;
          if (excl_state[walker] == EXCL_IDLE) excl_tries[walker] = 0;
        end
        default: begin
          count_write_error++;
          excl_state[walker] = EXCL_IDLE;
          excl_tries[walker] = 0;
        end
      endcase
    end

    seen_rvalid = rvalid;
    seen_rid    = rid;
    seen_rdata  = rdata;
    seen_rresp  = rresp;
    seen_bvalid = bvalid;
    seen_bid    = bid;
    seen_bresp  = bresp;

    if (pool_axi_req_valid && axi_pool_req_ready) accept_pool();
  endtask

  // reset state seen on every output
  task automatic check_quiet(string when);
    if (arvalid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 || rready !== 1'b0 || bready !== 1'b0
        || axi_pool_req_ready !== 1'b0) begin
      $fatal(1, "axi W=%0d: port active %s (ar %b aw %b w %b r %b b %b req %b)", N_WALKERS, when,
             arvalid, awvalid, wvalid, rready, bready, axi_pool_req_ready);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic set_phase();
    case (phase)
      PHASE_FULL_RATE: begin
        ready_odds = 100;
        max_latency = 3;
        error_odds = 0;
        no_monitor_odds = 0;
        intruder_odds = 0;
        request_odds = 100;
      end
      PHASE_SLOW: begin
        ready_odds = 60;
        max_latency = 30;
        error_odds = 5;
        no_monitor_odds = 5;
        intruder_odds = 20;
        request_odds = 70;
      end
      PHASE_CONGESTED: begin
        ready_odds = 20;
        max_latency = 60;
        error_odds = 3;
        no_monitor_odds = 2;
        intruder_odds = 80;
        request_odds = 90;
      end
      PHASE_ERRORS: begin
        ready_odds = 90;
        max_latency = 8;
        error_odds = 8;
        no_monitor_odds = 10;
        intruder_odds = 5;
        request_odds = 40;
      end
      default: begin
        ready_odds = 100;
        max_latency = 8;
        error_odds = 0;
        no_monitor_odds = 0;
        intruder_odds = 0;
        request_odds = 100;
      end
    endcase
  endtask

  // The reset always starts with a falling edge, because the model of an
  // asynchronous reset flop acts only on the edge.
  task automatic reset_port(int unsigned cycles);
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    reset_models();
    repeat (cycles) begin
      @(negedge clk);
      #1;
      check_quiet("in reset");
    end
    rst_n               = 1'b1;

    // a request is already waiting in the cycle reset is released
    arready             = 1'b1;
    awready             = 1'b1;
    wready              = 1'b1;
    pool_axi_req_valid  = 1'b1;
    pool_axi_req.walker = '0;
    pool_axi_req.op     = MEM_READ;
    pool_axi_req.addr   = random_addr();
    pool_axi_req.wdata  = '0;
    #1;
    check_quiet("in the release cycle");
  endtask

  initial begin
    done               = 1'b0;
    rvalid             = 1'b0;
    bvalid             = 1'b0;
    rlast              = 1'b0;
    rid                = '0;
    rdata              = '0;
    rresp              = '0;
    bid                = '0;
    bresp              = '0;
    arready            = 1'b0;
    awready            = 1'b0;
    wready             = 1'b0;
    pool_axi_req       = '0;
    count_reads        = 0;
    count_excl_reads   = 0;
    count_writes       = 0;
    count_write_done   = 0;
    count_write_fail   = 0;
    count_write_error  = 0;
    count_read_error   = 0;
    count_excl_okay    = 0;
    count_out_of_order = 0;
    count_w_before_aw  = 0;
    count_full_rate    = 0;
    count_channel_full = 0;
    most_ar_waiting    = 0;
    most_aw_waiting    = 0;
    most_w_waiting     = 0;
    for (int unsigned index = 0; index < PHASE_COUNT; index++) begin
      count_stall_reads[index]  = 0;
      count_stall_writes[index] = 0;
      count_stall_passed[index] = 0;
    end
    issue_number        = 0;
    last_returned_issue = 0;
    for (int unsigned word = 0; word < MEM_WORDS; word++) memory[word] = {$urandom, $urandom};
    for (int unsigned id = 0; id < N_IDS; id++) monitor_addr[id] = '0;
    phase       = PHASE_FULL_RATE;
    phase_cycle = 0;
    stalled     = 1'b0;
    set_phase();
    reset_port(3);

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      phase = phase_e'((cycle / PHASE_CYCLES) % PHASE_COUNT);
      phase_cycle = cycle % PHASE_CYCLES;
      stalled     = phase inside {PHASE_W_STALL, PHASE_AW_STALL, PHASE_AR_STALL}
                    && phase_cycle >= STALL_START && phase_cycle < STALL_END;
      set_phase();

      @(negedge clk);
      if (cycle == CYCLES / 2 + 137) begin
        reset_port(2);
        continue;
      end
      drive_slave();
      if (phase == PHASE_FULL_RATE) begin
        arready = 1'b1;
        awready = 1'b1;
        wready  = 1'b1;
      end
      if (stalled) begin
        case (phase)
          PHASE_W_STALL:  wready = 1'b0;
          PHASE_AW_STALL: awready = 1'b0;
          default:        arready = 1'b0;
        endcase
      end
      drive_pool();
      #1;
      // the buffers need two cycles to drain what a slower phase left
      check_cycle(phase == PHASE_FULL_RATE && phase_cycle >= 2);
    end

    if (count_reads == 0 || count_excl_reads == 0 || count_write_done == 0 || count_write_fail == 0
        || count_write_error == 0 || count_read_error == 0 || count_excl_okay == 0 || count_out_of_order == 0
        || count_w_before_aw == 0 || count_full_rate == 0) begin
      $fatal(1, "axi W=%0d: a case was never reached", N_WALKERS);
    end
    if (count_stall_reads[PHASE_W_STALL] == 0 || count_stall_reads[PHASE_AW_STALL] == 0
        || count_stall_writes[PHASE_AR_STALL] == 0 || count_channel_full == 0) begin
      $fatal(1, "axi W=%0d: no traffic beside a stalled channel", N_WALKERS);
    end
    if ((N_WALKERS >= 3 && (count_stall_passed[PHASE_W_STALL] == 0
                            || count_stall_passed[PHASE_AW_STALL] == 0))
        || (N_WALKERS - AR_WRITERS >= 2 && count_stall_passed[PHASE_AR_STALL] == 0)) begin
      $fatal(1, "axi W=%0d: no request passed a stalled channel holding two", N_WALKERS);
    end
    $display(
        "axi W=%0d: %0d reads, %0d exclusive reads (%0d OKAY), %0d writes (%0d done, %0d failed, %0d errors)",
        N_WALKERS, count_reads, count_excl_reads, count_excl_okay, count_writes, count_write_done,
        count_write_fail, count_write_error);
    $display(
        "axi W=%0d: %0d read errors, %0d out-of-order returns, %0d W before AW, %0d full-rate requests",
        N_WALKERS, count_read_error, count_out_of_order, count_w_before_aw, count_full_rate);
    $display(
        "axi W=%0d: stalls W %0d reads %0d passed, AW %0d reads %0d passed, AR %0d writes %0d passed, %0d full",
        N_WALKERS, count_stall_reads[PHASE_W_STALL], count_stall_passed[PHASE_W_STALL],
        count_stall_reads[PHASE_AW_STALL], count_stall_passed[PHASE_AW_STALL],
        count_stall_writes[PHASE_AR_STALL], count_stall_passed[PHASE_AR_STALL], count_channel_full);
    $display("axi W=%0d: most waiting %0d AR, %0d AW, %0d W", N_WALKERS, most_ar_waiting,
             most_aw_waiting, most_w_waiting);
    done = 1'b1;
  end

endmodule
