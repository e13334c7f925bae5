// =============================================================================
// sst_regs.sv : APB4 registers, fault log and shootdown domains
// =============================================================================

module sst_regs
  import sst_pkg::*;
#(
    parameter int unsigned N_CORES   = 16,
    parameter int unsigned N_SLICES  = 4,
    parameter int unsigned N_WALKERS = 8
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         s_apb_psel,
    input  logic                                         s_apb_penable,
    input  logic                                         s_apb_pwrite,
    input  logic            [       11:0]                s_apb_paddr,
    input  logic            [       31:0]                s_apb_pwdata,
    input  logic            [        3:0]                s_apb_pstrb,
    // only the privileged bit of PPROT is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [        2:0]                s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [       31:0]                s_apb_prdata,
    output logic                                         s_apb_pready,
    output logic                                         s_apb_pslverr,
    output sst_cfg_t                                     regs_cfg,
    output logic            [N_CORES-1:0][MAX_CORES-1:0] regs_ring_dest,
    input  logic                                         pool_regs_log_valid,
    input  sst_log_record_t                              pool_regs_log,
    output logic                                         fault_irq
);

  // ---------------------------------------------------------------------------
  // Widths and map
  // ---------------------------------------------------------------------------
  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned DOMAIN_W = 4;
  localparam int unsigned DOMAIN_REGS = 2;
  localparam int unsigned CORES_PER_REG = DATA_W / DOMAIN_W;
  localparam int unsigned LOG_DEPTH = 8;
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH) + 1;
  localparam int unsigned LOG_W = $bits(sst_log_record_t);
  localparam int unsigned OVERFLOW_W = 16;
  localparam int unsigned IRQ_W = 2;
  localparam int unsigned CTRL_W = 6;
  localparam int unsigned PMA_CACHE_W = 4;

  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_AD_RETRY = 12'h014;
  localparam logic [ADDR_W-1:0] ADDR_MEM_ATTR = 12'h018;
  localparam logic [ADDR_W-1:0] ADDR_DOMAIN0 = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_DOMAIN1 = 12'h024;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h030;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h034;
  localparam logic [ADDR_W-1:0] ADDR_LOG_STATUS = 12'h040;
  localparam logic [ADDR_W-1:0] ADDR_LOG_OVERFLOW = 12'h044;
  localparam logic [ADDR_W-1:0] ADDR_LOG_CTRL = 12'h048;
  localparam logic [ADDR_W-1:0] ADDR_LOG_INFO = 12'h050;
  localparam logic [ADDR_W-1:0] ADDR_LOG_CONTEXT = 12'h054;
  localparam logic [ADDR_W-1:0] ADDR_LOG_VPN_LO = 12'h058;
  localparam logic [ADDR_W-1:0] ADDR_LOG_VPN_HI = 12'h05c;
  localparam logic [ADDR_W-1:0] ADDR_LOG_GPA_LO = 12'h060;
  localparam logic [ADDR_W-1:0] ADDR_LOG_GPA_HI = 12'h064;

  localparam logic [15:0] ID_MAGIC = 16'h5354;
  localparam logic [15:0] ID_VERSION = 16'h0100;

  // LOG_CTRL command bits
  localparam int unsigned LOG_CTRL_POP = 0;
  localparam int unsigned LOG_CTRL_CLEAR_OVERFLOW = 1;

  // IRQ bits
  localparam int unsigned IRQ_RECORD = 0;
  localparam int unsigned IRQ_OVERFLOW = 1;

  // every present core in domain 0
  localparam logic [MAX_CORES-1:0] ALL_PRESENT = MAX_CORES'((32'd1 << N_CORES) - 1);

  // ---------------------------------------------------------------------------
  // APB request capture
  // ---------------------------------------------------------------------------
  // The request is taken in the setup phase and executed in the first access
  // cycle, so decode and write work from flops and every transfer has one wait
  // state. A master whose setup phase fell in reset is captured in its access
  // phase instead and gets two wait states.
  typedef struct packed {
    logic              write;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] wdata;
    logic [STRB_W-1:0] strb;
    logic              privileged;
  } apb_request_t;

  logic                      request_valid_q;
  apb_request_t              request_q;
  logic                      pready_q;
  logic                      pslverr_q;
  logic         [DATA_W-1:0] prdata_q;
  logic                      capture;
  logic                      execute;

  assign capture = s_apb_psel && !request_valid_q && !pready_q;
  assign execute = request_valid_q && s_apb_psel && s_apb_penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) request_valid_q <= 1'b0;
    else if (capture) request_valid_q <= 1'b1;
    else if (execute || !s_apb_psel) request_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      request_q.write      <= s_apb_pwrite;
      request_q.addr       <= s_apb_paddr;
      request_q.wdata      <= s_apb_pwdata;
      request_q.strb       <= s_apb_pstrb;
      request_q.privileged <= s_apb_pprot[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  sst_cfg_t                                         cfg_q;
  logic            [    N_CORES-1:0][ DOMAIN_W-1:0] domain_q;
  logic            [    N_CORES-1:0][MAX_CORES-1:0] dest_q;
  logic            [      IRQ_W-1:0]                irq_status_q;
  logic            [      IRQ_W-1:0]                irq_enable_q;
  logic            [ OVERFLOW_W-1:0]                overflow_q;

  // fault log
  logic                                             log_in_valid_q;
  sst_log_record_t                                  log_in_q;
  logic                                             log_push_ready;
  logic                                             log_pop_valid;
  logic                                             log_pop;
  logic            [      LOG_W-1:0]                log_head_bits;
  sst_log_record_t                                  log_head;
  logic            [LOG_COUNT_W-1:0]                log_count;
  logic                                             log_pushed;
  logic                                             log_dropped;

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  logic            [     DATA_W-1:0]                ctrl_word;
  logic            [     DATA_W-1:0]                retry_word;
  logic            [     DATA_W-1:0]                mem_attr_word;
  logic            [DOMAIN_REGS-1:0][   DATA_W-1:0] domain_word;
  logic            [     DATA_W-1:0]                build_word;
  logic            [     DATA_W-1:0]                info_word;
  logic            [     DATA_W-1:0]                context_word;

  assign ctrl_word = {
    {(DATA_W - CTRL_W) {1'b0}},
    cfg_q.fault_log_enable,
    cfg_q.hw_ad_enable,
    cfg_q.ptp_cache_enable,
    cfg_q.g_cache_enable,
    cfg_q.vs_cache_enable,
    cfg_q.l2_enable
  };

  assign retry_word = {{(DATA_W - AD_RETRY_W) {1'b0}}, cfg_q.ad_retry_limit};
  assign mem_attr_word = {{(DATA_W - PMA_CACHE_W) {1'b0}}, cfg_q.pma_cache};

  assign build_word = {12'b0, 4'(N_WALKERS), 5'b0, 3'(N_SLICES), 3'b0, 5'(N_CORES)};

  always_comb begin
    domain_word = '0;
    for (int unsigned core = 0; core < N_CORES; core++) begin
      domain_word[core/CORES_PER_REG][(core%CORES_PER_REG)*DOMAIN_W+:DOMAIN_W] = domain_q[core];
    end
  end

  // record words, zero while the log is empty
  assign log_head = log_pop_valid ? sst_log_record_t'(log_head_bits) : '0;

  assign info_word = {
    log_pop_valid,
    14'b0,
    log_head.virt,
    3'b0,
    log_head.requester,
    2'b0,
    log_head.access,
    1'b0,
    log_head.implicit,
    log_head.cause
  };

  assign context_word = {2'b0, log_head.vmid, log_head.asid};

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic              decode_mapped;
  logic              decode_writable;
  logic [DATA_W-1:0] decode_rdata;
  logic              request_error;
  logic              write_accept;
  logic [DATA_W-1:0] byte_mask;
  logic [DATA_W-1:0] write_bits;

  always_comb begin
    decode_mapped   = 1'b1;
    decode_writable = 1'b0;
    decode_rdata    = '0;
    case (request_q.addr)
      ADDR_ID:           decode_rdata = {ID_MAGIC, ID_VERSION};
      ADDR_BUILD:        decode_rdata = build_word;
      ADDR_CTRL: begin
        decode_rdata    = ctrl_word;
        decode_writable = 1'b1;
      end
      ADDR_AD_RETRY: begin
        decode_rdata    = retry_word;
        decode_writable = 1'b1;
      end
      ADDR_MEM_ATTR: begin
        decode_rdata    = mem_attr_word;
        decode_writable = 1'b1;
      end
      ADDR_DOMAIN0: begin
        decode_rdata    = domain_word[0];
        decode_writable = 1'b1;
      end
      ADDR_DOMAIN1: begin
        decode_rdata    = domain_word[1];
        decode_writable = 1'b1;
      end
      ADDR_IRQ_STATUS: begin
        decode_rdata    = {{(DATA_W - IRQ_W) {1'b0}}, irq_status_q};
        decode_writable = 1'b1;
      end
      ADDR_IRQ_ENABLE: begin
        decode_rdata    = {{(DATA_W - IRQ_W) {1'b0}}, irq_enable_q};
        decode_writable = 1'b1;
      end
      ADDR_LOG_STATUS:   decode_rdata = {{(DATA_W - LOG_COUNT_W) {1'b0}}, log_count};
      ADDR_LOG_OVERFLOW: decode_rdata = {{(DATA_W - OVERFLOW_W) {1'b0}}, overflow_q};
      ADDR_LOG_CTRL:     decode_writable = 1'b1;
      ADDR_LOG_INFO:     decode_rdata = info_word;
      ADDR_LOG_CONTEXT:  decode_rdata = context_word;
      ADDR_LOG_VPN_LO:   decode_rdata = log_head.vpn[31:0];
      ADDR_LOG_VPN_HI:   decode_rdata = {{(2 * DATA_W - VPN_W) {1'b0}}, log_head.vpn[VPN_W-1:32]};
      ADDR_LOG_GPA_LO:   decode_rdata = log_head.gpa[31:0];
      ADDR_LOG_GPA_HI:   decode_rdata = {{(2 * DATA_W - PA_W) {1'b0}}, log_head.gpa[PA_W-1:32]};
      default:           decode_mapped = 1'b0;
    endcase
  end

  assign request_error = !decode_mapped || !request_q.privileged
                      || (request_q.write && !decode_writable);
  assign write_accept = execute && request_q.write && !request_error;

  always_comb begin
    for (int unsigned lane = 0; lane < STRB_W; lane++) begin
      byte_mask[lane*8+:8] = {8{request_q.strb[lane]}};
    end
  end

  // strobed data for commands and W1C, merged data for read-write words
  assign write_bits = request_q.wdata & byte_mask;

  logic                               ctrl_write;
  logic                               retry_write;
  logic                               mem_attr_write;
  logic [DOMAIN_REGS-1:0]             domain_write;
  logic                               irq_status_write;
  logic                               irq_enable_write;
  logic                               log_ctrl_write;
  logic [     CTRL_W-1:0]             ctrl_next;
  logic [ AD_RETRY_W-1:0]             retry_next;
  logic [PMA_CACHE_W-1:0]             mem_attr_next;
  logic [DOMAIN_REGS-1:0][DATA_W-1:0] domain_next;

  assign ctrl_write = write_accept && (request_q.addr == ADDR_CTRL);
  assign retry_write = write_accept && (request_q.addr == ADDR_AD_RETRY);
  assign mem_attr_write = write_accept && (request_q.addr == ADDR_MEM_ATTR);
  assign domain_write[0] = write_accept && (request_q.addr == ADDR_DOMAIN0);
  assign domain_write[1] = write_accept && (request_q.addr == ADDR_DOMAIN1);
  assign irq_status_write = write_accept && (request_q.addr == ADDR_IRQ_STATUS);
  assign irq_enable_write = write_accept && (request_q.addr == ADDR_IRQ_ENABLE);
  assign log_ctrl_write = write_accept && (request_q.addr == ADDR_LOG_CTRL);

  assign ctrl_next = (ctrl_word[CTRL_W-1:0] & ~byte_mask[CTRL_W-1:0]) | write_bits[CTRL_W-1:0];
  assign retry_next     = (retry_word[AD_RETRY_W-1:0] & ~byte_mask[AD_RETRY_W-1:0])
                        | write_bits[AD_RETRY_W-1:0];
  assign mem_attr_next  = (mem_attr_word[PMA_CACHE_W-1:0] & ~byte_mask[PMA_CACHE_W-1:0])
                        | write_bits[PMA_CACHE_W-1:0];
  assign domain_next[0] = (domain_word[0] & ~byte_mask) | write_bits;
  assign domain_next[1] = (domain_word[1] & ~byte_mask) | write_bits;

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= execute;
      pslverr_q <= execute && request_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prdata_q <= '0;
    else if (execute) prdata_q <= (request_q.write || request_error) ? '0 : decode_rdata;
  end

  assign s_apb_pready  = pready_q;
  assign s_apb_pslverr = pslverr_q;
  assign s_apb_prdata  = prdata_q;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CFG_RESET;
    end else begin
      if (ctrl_write) begin
        cfg_q.l2_enable        <= ctrl_next[0];
        cfg_q.vs_cache_enable  <= ctrl_next[1];
        cfg_q.g_cache_enable   <= ctrl_next[2];
        cfg_q.ptp_cache_enable <= ctrl_next[3];
        cfg_q.hw_ad_enable     <= ctrl_next[4];
        cfg_q.fault_log_enable <= ctrl_next[5];
      end
      if (retry_write) cfg_q.ad_retry_limit <= retry_next;
      if (mem_attr_write) cfg_q.pma_cache <= mem_attr_next;
    end
  end

  assign regs_cfg = cfg_q;

  // ---------------------------------------------------------------------------
  // Shootdown domains
  // ---------------------------------------------------------------------------
  for (genvar core = 0; core < N_CORES; core++) begin : g_domain
    localparam int unsigned REG = core / CORES_PER_REG;
    localparam int unsigned LSB = (core % CORES_PER_REG) * DOMAIN_W;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) domain_q[core] <= '0;
      else if (domain_write[REG]) domain_q[core] <= domain_next[REG][LSB+:DOMAIN_W];
    end
  end

  // The destination sets are registered to keep the compare off the ring's
  // admission path. They change one cycle after the domain register, at the
  // edge that completes the write's APB transfer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned issuer = 0; issuer < N_CORES; issuer++) dest_q[issuer] <= ALL_PRESENT;
    end else begin
      for (int unsigned issuer = 0; issuer < N_CORES; issuer++) begin
        for (int unsigned core = 0; core < MAX_CORES; core++) begin
          if (core < N_CORES) dest_q[issuer][core] <= (domain_q[core] == domain_q[issuer]);
          else dest_q[issuer][core] <= 1'b0;
        end
      end
    end
  end

  assign regs_ring_dest = dest_q;

  // ---------------------------------------------------------------------------
  // Fault log
  // ---------------------------------------------------------------------------
  // Records are registered once on arrival so the pool's output path ends here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_in_valid_q <= 1'b0;
    else log_in_valid_q <= pool_regs_log_valid && cfg_q.fault_log_enable;
  end

  always_ff @(posedge clk) begin
    if (pool_regs_log_valid) log_in_q <= pool_regs_log;
  end

  assign log_pop     = log_ctrl_write && write_bits[LOG_CTRL_POP];
  assign log_pushed  = log_in_valid_q && log_push_ready;
  assign log_dropped = log_in_valid_q && !log_push_ready;

  sst_fifo #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(LOG_W)
  ) u_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(log_in_valid_q),
      .push_ready(log_push_ready),
      .push_data (log_in_q),
      .pop_valid (log_pop_valid),
      .pop_ready (log_pop),
      .pop_data  (log_head_bits),
      .count     (log_count)
  );

  // saturating drop count, a drop in the clearing cycle counts
  logic overflow_clear;

  assign overflow_clear = log_ctrl_write && write_bits[LOG_CTRL_CLEAR_OVERFLOW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else if (overflow_clear || log_dropped) begin
      if (overflow_clear) overflow_q <= OVERFLOW_W'(log_dropped);
      else if (overflow_q != '1) overflow_q <= overflow_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  // A new event wins over a write-one-to-clear in the same cycle. The
  // interrupt flop takes the next status and enables, so the level follows
  // the registers without delay and never glitches when both change at one
  // edge.
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_enable_d;
  logic             fault_irq_q;

  assign irq_event[IRQ_RECORD]   = log_pushed;
  assign irq_event[IRQ_OVERFLOW] = log_dropped;

  assign irq_status_d = (irq_status_q & ~(irq_status_write ? write_bits[IRQ_W-1:0] : '0)) | irq_event;
  assign irq_enable_d = irq_enable_write ? (write_bits[IRQ_W-1:0] | (irq_enable_q & ~byte_mask[IRQ_W-1:0]))
                                         : irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      fault_irq_q  <= 1'b0;
    end else begin
      if (irq_status_write || (irq_event != '0)) irq_status_q <= irq_status_d;
      if (irq_enable_write) irq_enable_q <= irq_enable_d;
      fault_irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign fault_irq = fault_irq_q;

endmodule
