// =============================================================================
// tb_xbar_env.sv : crossbar traffic test for one build
// =============================================================================

module tb_xbar_env
  import sst_pkg::*;
#(
    parameter  int unsigned N_CORES  = 4,
    parameter  int unsigned N_SLICES = 2,
    parameter  int unsigned CYCLES   = 6000,
    localparam int unsigned N_L1     = 2 * N_CORES
) (
    input  logic clk,
    output logic done
);

  logic                                          rst_n;
  logic             [    N_L1-1:0][N_SLICES-1:0] l1_xbar_req_valid;
  sst_l2_req_t      [    N_L1-1:0][N_SLICES-1:0] l1_xbar_req;
  logic             [    N_L1-1:0][N_SLICES-1:0] xbar_l1_req_ready;
  logic             [N_SLICES-1:0]               xbar_slice_req_valid;
  sst_l2_req_t      [N_SLICES-1:0]               xbar_slice_req;
  logic             [N_SLICES-1:0]               slice_xbar_lookup_valid;
  sst_lookup_lane_t [N_SLICES-1:0]               slice_xbar_lookup;
  logic             [N_SLICES-1:0]               slice_xbar_cpl_valid;
  sst_cpl_lane_t    [N_SLICES-1:0]               slice_xbar_cpl;
  logic             [    N_L1-1:0][ L1_MISS-1:0] xbar_l1_land_valid;
  sst_l2_rsp_t      [    N_L1-1:0][ L1_MISS-1:0] xbar_l1_land;

  sst_xbar #(
      .N_CORES (N_CORES),
      .N_SLICES(N_SLICES)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .l1_xbar_req_valid      (l1_xbar_req_valid),
      .l1_xbar_req            (l1_xbar_req),
      .xbar_l1_req_ready      (xbar_l1_req_ready),
      .xbar_slice_req_valid   (xbar_slice_req_valid),
      .xbar_slice_req         (xbar_slice_req),
      .slice_xbar_lookup_valid(slice_xbar_lookup_valid),
      .slice_xbar_lookup      (slice_xbar_lookup),
      .slice_xbar_cpl_valid   (slice_xbar_cpl_valid),
      .slice_xbar_cpl         (slice_xbar_cpl),
      .xbar_l1_land_valid     (xbar_l1_land_valid),
      .xbar_l1_land           (xbar_l1_land)
  );

  // ---------------------------------------------------------------------------
  // Random payloads
  // ---------------------------------------------------------------------------
  function automatic sst_l2_rsp_t random_rsp();
    logic [$bits(sst_l2_rsp_t)-1:0] bits;
    bits = '0;
    repeat (($bits(sst_l2_rsp_t) + 31) / 32) bits = {bits, $urandom};
    return bits;
  endfunction

  function automatic sst_l2_req_t random_req(int unsigned l1);
    logic        [$bits(sst_l2_req_t)-1:0] bits;
    sst_l2_req_t                           req;
    bits = '0;
    repeat (($bits(sst_l2_req_t) + 31) / 32) bits = {bits, $urandom};
    req    = bits;
    req.l1 = L1_ID_W'(l1);
    return req;
  endfunction

  // ---------------------------------------------------------------------------
  // Request model
  // ---------------------------------------------------------------------------
  // Each slice grants the first waiting L1 after its last winner. The wait
  // of a request is counted in grants to other L1s.
  int unsigned                          last_winner   [N_SLICES];
  int unsigned                          waited        [    N_L1] [N_SLICES];
  int unsigned                          worst_wait;
  int unsigned                          granted_total;
  logic        [N_L1-1:0][N_SLICES-1:0] granted_last;

  task automatic reset_request_model();
    for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
      last_winner[slice] = N_L1 - 1;
      for (int unsigned l1 = 0; l1 < N_L1; l1++) waited[l1][slice] = 0;
    end
    l1_xbar_req_valid = '0;
    granted_last      = '0;
  endtask

  task automatic drive_requests(int unsigned density);
    for (int unsigned l1 = 0; l1 < N_L1; l1++) begin
      for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
        if (granted_last[l1][slice]) l1_xbar_req_valid[l1][slice] = 1'b0;
        if (!l1_xbar_req_valid[l1][slice] && $urandom_range(0, 99) < density) begin
          l1_xbar_req_valid[l1][slice] = 1'b1;
          l1_xbar_req[l1][slice]       = random_req(l1);
        end else if (!l1_xbar_req_valid[l1][slice]) begin
          // idle ports carry junk, which must never reach a slice
          l1_xbar_req[l1][slice] = random_req(l1);
        end
      end
    end
  endtask

  task automatic check_requests();
    for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
      int              winner;
      logic [N_L1-1:0] expected_ready;

      winner = -1;
      for (int unsigned step = 1; step <= N_L1; step++) begin
        int unsigned l1;
        l1 = (last_winner[slice] + step) % N_L1;
        if (l1_xbar_req_valid[l1][slice]) begin
          winner = int'(l1);
          break;
        end
      end

      expected_ready = '0;
      if (winner >= 0) expected_ready[winner] = 1'b1;
      for (int unsigned l1 = 0; l1 < N_L1; l1++) begin
        if (xbar_l1_req_ready[l1][slice] !== expected_ready[l1]) begin
          $fatal(1, "xbar %0dx%0d: slice %0d ready of L1 %0d is %b, expected winner %0d", N_CORES,
                 N_SLICES, slice, l1, xbar_l1_req_ready[l1][slice], winner);
        end
      end
      if (xbar_slice_req_valid[slice] !== (winner >= 0)) begin
        $fatal(1, "xbar %0dx%0d: slice %0d valid %b", N_CORES, N_SLICES, slice,
               xbar_slice_req_valid[slice]);
      end
      if (winner >= 0 && xbar_slice_req[slice] !== l1_xbar_req[winner][slice]) begin
        $fatal(1, "xbar %0dx%0d: slice %0d payload differs from L1 %0d", N_CORES, N_SLICES, slice,
               winner);
      end

      // wait bound, counted on the crossbar's own grants
      for (int unsigned l1 = 0; l1 < N_L1; l1++) begin
        granted_last[l1][slice] = expected_ready[l1];
        if (!l1_xbar_req_valid[l1][slice] || xbar_l1_req_ready[l1][slice]) begin
          waited[l1][slice] = 0;
        end else if (xbar_slice_req_valid[slice]) begin
          waited[l1][slice]++;
          if (waited[l1][slice] > worst_wait) worst_wait = waited[l1][slice];
          if (waited[l1][slice] > N_L1 - 1) begin
            $fatal(1, "xbar %0dx%0d: L1 %0d waits at slice %0d after %0d grants to others",
                   N_CORES, N_SLICES, l1, slice, waited[l1][slice]);
          end
        end
      end
      if (winner >= 0) begin
        last_winner[slice] = winner;
        granted_total++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Response model
  // ---------------------------------------------------------------------------
  logic        [N_L1-1:0][L1_MISS-1:0] expected_valid;
  sst_l2_rsp_t [N_L1-1:0][L1_MISS-1:0] expected_rsp;
  int unsigned                         landed_total;
  int unsigned                         multicast_total;

  task automatic pick_free_target(output int unsigned l1, output int unsigned entry,
                                  output logic found);
    found = 1'b0;
    for (int unsigned attempt = 0; attempt < 16 && !found; attempt++) begin
      l1    = $urandom_range(0, N_L1 - 1);
      entry = $urandom_range(0, L1_MISS - 1);
      found = !expected_valid[l1][entry];
    end
  endtask

  task automatic drive_responses(int unsigned density);
    expected_valid = '0;
    for (int unsigned slice = 0; slice < N_SLICES; slice++) begin
      int unsigned l1;
      int unsigned entry;
      logic        found;

      // lookup lane
      slice_xbar_lookup[slice].rsp   = random_rsp();
      slice_xbar_lookup[slice].l1    = L1_ID_W'($urandom);
      slice_xbar_lookup[slice].entry = MISS_ID_W'($urandom);
      slice_xbar_lookup_valid[slice] = 1'b0;
      if ($urandom_range(0, 99) < density) begin
        pick_free_target(l1, entry, found);
        if (found) begin
          slice_xbar_lookup_valid[slice] = 1'b1;
          slice_xbar_lookup[slice].l1    = L1_ID_W'(l1);
          slice_xbar_lookup[slice].entry = MISS_ID_W'(entry);
          expected_valid[l1][entry]      = 1'b1;
          expected_rsp[l1][entry]        = slice_xbar_lookup[slice].rsp;
        end
      end

      // completion lane, one to six waiters
      slice_xbar_cpl[slice].rsp   = random_rsp();
      slice_xbar_cpl[slice].dest  = {$urandom, $urandom, $urandom, $urandom};
      slice_xbar_cpl_valid[slice] = 1'b0;
      if ($urandom_range(0, 99) < density) begin
        int unsigned waiters;
        waiters                    = $urandom_range(1, 6);
        slice_xbar_cpl[slice].dest = '0;
        for (int unsigned waiter = 0; waiter < waiters; waiter++) begin
          pick_free_target(l1, entry, found);
          if (found) begin
            slice_xbar_cpl_valid[slice]                  = 1'b1;
            slice_xbar_cpl[slice].dest[l1*L1_MISS+entry] = 1'b1;
            expected_valid[l1][entry]                    = 1'b1;
            expected_rsp[l1][entry]                      = slice_xbar_cpl[slice].rsp;
          end
        end
        if (waiters > 1 && $countones(slice_xbar_cpl[slice].dest) > 1) multicast_total++;
      end
    end
  endtask

  task automatic check_responses();
    for (int unsigned l1 = 0; l1 < N_L1; l1++) begin
      for (int unsigned entry = 0; entry < L1_MISS; entry++) begin
        if (xbar_l1_land_valid[l1][entry] !== expected_valid[l1][entry]) begin
          $fatal(1, "xbar %0dx%0d: land_valid of L1 %0d entry %0d is %b", N_CORES, N_SLICES, l1,
                 entry, xbar_l1_land_valid[l1][entry]);
        end
        if (expected_valid[l1][entry]) begin
          landed_total++;
          if (xbar_l1_land[l1][entry] !== expected_rsp[l1][entry]) begin
            $fatal(1, "xbar %0dx%0d: landed response of L1 %0d entry %0d differs", N_CORES,
                   N_SLICES, l1, entry);
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // The first quarter keeps every request port busy, so the worst wait of
  // N_L1-1 grants must be reached. Reset comes once in mid-traffic.
  initial begin
    done                    = 1'b0;
    rst_n                   = 1'b0;
    l1_xbar_req             = '0;
    slice_xbar_lookup_valid = '0;
    slice_xbar_cpl_valid    = '0;
    slice_xbar_lookup       = '0;
    slice_xbar_cpl          = '0;
    worst_wait              = 0;
    granted_total           = 0;
    landed_total            = 0;
    multicast_total         = 0;
    reset_request_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        reset_request_model();
        @(negedge clk);
        rst_n = 1'b1;
      end

      drive_requests(cycle < CYCLES / 4 ? 100 : (cycle % 1000 < 500 ? 30 : 5));
      drive_responses(cycle % 700 < 350 ? 70 : 20);
      #1;
      check_requests();
      check_responses();
    end

    if (worst_wait != N_L1 - 1) begin
      $fatal(1, "xbar %0dx%0d: worst wait %0d grants, expected exactly %0d under saturation",
             N_CORES, N_SLICES, worst_wait, N_L1 - 1);
    end
    if (multicast_total == 0)
      $fatal(1, "xbar %0dx%0d: no multicast completion was sent", N_CORES, N_SLICES);
    $display("xbar %0dx%0d: %0d grants, worst wait %0d grants, %0d landings, %0d multicasts",
             N_CORES, N_SLICES, granted_total, worst_wait, landed_total, multicast_total);
    done = 1'b1;
  end

endmodule
