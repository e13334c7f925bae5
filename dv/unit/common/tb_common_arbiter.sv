// =============================================================================
// tb_common_arbiter.sv : round-robin arbiter against a pointer model
// =============================================================================

module tb_common_arbiter #(
    parameter int unsigned N      = 4,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done
);

  logic         rst_n;
  logic [N-1:0] request;
  logic         advance;
  logic [N-1:0] grant;
  logic         grant_valid;

  sst_rr_arbiter #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_valid(grant_valid)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // The requester after the last winner has priority. After reset the
  // pointer sits on the top index, so index 0 comes first.
  int unsigned last_winner;
  int unsigned grants;
  int unsigned longest_wait;
  int unsigned waited[N];

  function automatic logic [N-1:0] expected_grant(logic [N-1:0] requests, int unsigned last);
    for (int unsigned step = 1; step <= N; step++) begin
      int unsigned index;
      index = (last + step) % N;
      if (requests[index]) return N'(1) << index;
    end
    return '0;
  endfunction

  task automatic randomize_inputs(int unsigned density);
    for (int unsigned index = 0; index < N; index++) begin
      // a waiting requester mostly stays, as a real client would
      if (request[index] && !grant[index] && $urandom_range(0, 9) != 0) continue;
      request[index] = ($urandom_range(0, 99) < density);
    end
    advance = ($urandom_range(0, 7) != 0);
  endtask

  task automatic check_cycle();
    logic [N-1:0] expected;
    expected = expected_grant(request, last_winner);
    if (grant !== expected) begin
      $fatal(1, "arbiter N=%0d: request %b last %0d grant %b expected %b", N, request, last_winner,
             grant, expected);
    end
    if (grant_valid !== (|request))
      $fatal(1, "arbiter N=%0d: grant_valid %b for request %b", N, grant_valid, request);

    // grants to others while a request is held
    for (int unsigned index = 0; index < N; index++) begin
      if (!request[index] || (grant[index] && advance)) begin
        waited[index] = 0;
      end else if (advance) begin
        waited[index]++;
        if (waited[index] > longest_wait) longest_wait = waited[index];
        if (waited[index] > N - 1)
          $fatal(1, "arbiter N=%0d: requester %0d passed over %0d times", N, index, waited[index]);
      end
    end

    if (advance && grant_valid) begin
      for (int unsigned index = 0; index < N; index++) if (grant[index]) last_winner = index;
      grants++;
    end
  endtask

  task automatic reset_model();
    last_winner = N - 1;
    for (int unsigned index = 0; index < N; index++) waited[index] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    done         = 1'b0;
    rst_n        = 1'b0;
    request      = '0;
    advance      = 1'b0;
    grants       = 0;
    longest_wait = 0;
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // reset in mid-traffic, with the first request right after it
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        reset_model();
        @(negedge clk);
        rst_n = 1'b1;
      end

      randomize_inputs(cycle < CYCLES / 4 ? 100 : (cycle < CYCLES * 3 / 4 ? 50 : 10));
      #1;
      check_cycle();
    end

    if (N > 1 && longest_wait != N - 1)
      $fatal(1, "arbiter N=%0d: worst wait %0d never reached N-1", N, longest_wait);
    if (grants < CYCLES / 4) $fatal(1, "arbiter N=%0d: only %0d grants", N, grants);
    $display("arbiter N=%0d: %0d grants, worst wait %0d grants", N, grants, longest_wait);
    done = 1'b1;
  end

endmodule
