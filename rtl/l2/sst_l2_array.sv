// =============================================================================
// sst_l2_array.sv : one set-associative bank of the L2 slice
// =============================================================================

module sst_l2_array
  import sst_pkg::*;
  import sst_l2_pkg::*;
#(
    parameter  int unsigned SETS      = 128,
    parameter  int unsigned WAYS      = 8,
    parameter  int unsigned INDEX_LSB = 0,
    localparam int unsigned SET_W     = $clog2(SETS),
    localparam int unsigned WAY_W     = $clog2(WAYS)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // read stage
    input logic             read_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the set index bits are read
    input logic [VPN_W-1:0] read_vpn,
    /* verilator lint_on UNUSEDSIGNAL */

    // compare stage
    input  logic          [   VPN_W-1:0] compare_vpn,
    input  logic          [  ASID_W-1:0] compare_asid,
    input  logic          [VM_TAG_W-1:0] compare_ctx_tag,
    input  sst_ctx_t                     compare_ctx,
    output logic                         hit,
    output logic                         hit_dirty,
    output logic          [WAY_ID_W-1:0] hit_way,
    output sst_l2_entry_t                hit_entry,

    // fill
    input logic                         fill_valid,
    input sst_l2_entry_t                fill_entry,
    input logic          [VM_TAG_W-1:0] fill_ctx_tag,
    input logic                         fill_way_forced,
    /* verilator lint_off UNUSEDSIGNAL */
    // the superpage banks use two of the three way bits
    input logic          [WAY_ID_W-1:0] fill_way,
    /* verilator lint_on UNUSEDSIGNAL */

    // context clear
    input logic                clear_valid,
    input logic [VM_TAG_W-1:0] clear_ctx_tag
);

  localparam int unsigned ENTRY_W = $bits(sst_l2_entry_t);

  // ---------------------------------------------------------------------------
  // State in flops
  // ---------------------------------------------------------------------------
  logic [    WAYS-1:0] valid_q         [SETS];
  logic [VM_TAG_W-1:0] ctx_tag_q       [SETS] [WAYS];
  logic [   WAY_W-1:0] pointer_q       [SETS];

  // ---------------------------------------------------------------------------
  // Fill victim
  // ---------------------------------------------------------------------------
  logic [   SET_W-1:0] fill_set;
  logic [    WAYS-1:0] fill_set_valid;
  logic [   WAY_W-1:0] fill_victim;
  logic [    WAYS-1:0] fill_free;
  logic [    WAYS-1:0] fill_free_first;

  assign fill_set        = fill_entry.vpn[INDEX_LSB+:SET_W];
  assign fill_set_valid  = valid_q[fill_set];

  assign fill_free       = ~fill_set_valid;
  assign fill_free_first = fill_free & ~(fill_free - 1'b1);

  always_comb begin
    fill_victim = pointer_q[fill_set];
    if (|fill_free) begin
      fill_victim = '0;
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (fill_free_first[way]) fill_victim = fill_victim | WAY_W'(way);
      end
    end
    if (fill_way_forced) fill_victim = fill_way[WAY_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Payload RAMs, one per way
  // ---------------------------------------------------------------------------
  logic [ENTRY_W-1:0] ram_read_data[WAYS];

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    sst_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk         (clk),
        .read_enable (read_valid),
        .read_addr   (read_vpn[INDEX_LSB+:SET_W]),
        .read_data   (ram_read_data[way]),
        .write_enable(fill_valid && (fill_victim == WAY_W'(unsigned'(way)))),
        .write_addr  (fill_set),
        .write_data  (fill_entry)
    );
  end

  // ---------------------------------------------------------------------------
  // Valid bits, context tags and replacement pointers
  // ---------------------------------------------------------------------------
  // A context clear and a fill can meet on one way. The fill is applied last
  // because its context tag is never the one being cleared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned set = 0; set < SETS; set++) begin
        valid_q[set]   <= '0;
        pointer_q[set] <= '0;
      end
    end else begin
      for (int unsigned set = 0; set < SETS; set++) begin
        for (int unsigned way = 0; way < WAYS; way++) begin
          if (!enable || (clear_valid && ctx_tag_q[set][way] == clear_ctx_tag)) begin
            valid_q[set][way] <= 1'b0;
          end
        end
      end
      if (fill_valid) begin
        valid_q[fill_set][fill_victim] <= 1'b1;
        pointer_q[fill_set]            <= fill_victim + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) ctx_tag_q[fill_set][fill_victim] <= fill_ctx_tag;
  end

  // ---------------------------------------------------------------------------
  // Same-set fill forwarding
  // ---------------------------------------------------------------------------
  // The fill is held for one cycle and replaces its way at the compare,
  // because the RAM returns old data when a fill writes the set being read.
  logic                      forward_valid_q;
  logic          [SET_W-1:0] forward_set_q;
  logic          [WAY_W-1:0] forward_way_q;
  sst_l2_entry_t             forward_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) forward_valid_q <= 1'b0;
    else forward_valid_q <= fill_valid;
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      forward_set_q   <= fill_set;
      forward_way_q   <= fill_victim;
      forward_entry_q <= fill_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag compare
  // ---------------------------------------------------------------------------
  logic [SET_W-1:0] compare_set;
  sst_l2_entry_t    way_entry [WAYS];
  logic [WAYS-1:0]  way_match;
  logic [WAYS-1:0]  way_dirty;
  logic [WAYS-1:0]  way_select;
  logic [WAYS-1:0]  candidates;

  assign compare_set = compare_vpn[INDEX_LSB+:SET_W];

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (forward_valid_q && forward_set_q == compare_set && forward_way_q == WAY_W'(way)) begin
        way_entry[way] = forward_entry_q;
      end else begin
        way_entry[way] = sst_l2_entry_t'(ram_read_data[way]);
      end
      way_match[way] = valid_q[compare_set][way]
          && (ctx_tag_q[compare_set][way] == compare_ctx_tag)
          && ((way_entry[way].asid == compare_asid) || way_entry[way].leaf.s1_perm.g)
          && (((way_entry[way].vpn ^ compare_vpn) & ~sst_l2_offset_mask(way_entry[way].leaf.level))
          == '0);
      way_dirty[way] = sst_ad_ok(ACCESS_STORE, compare_ctx, way_entry[way].leaf);
    end
  end

  // ---------------------------------------------------------------------------
  // Hit select, D set preferred
  // ---------------------------------------------------------------------------
  assign candidates = (|(way_match & way_dirty)) ? (way_match & way_dirty) : way_match;
  assign way_select = candidates & ~(candidates - 1'b1);

  always_comb begin
    hit_entry = '0;
    hit_way   = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (way_select[way]) begin
        hit_entry = hit_entry | way_entry[way];
        hit_way   = hit_way | WAY_ID_W'(way);
      end
    end
  end

  assign hit       = |way_match;
  assign hit_dirty = |(way_match & way_dirty);

endmodule
