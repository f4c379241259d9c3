// ============================================================================
// tb_common.sv : tests of the shared leaf modules
// ============================================================================

module tb_common;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #5 clk = ~clk;

  task automatic step(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR: %s", what);
  endtask

  task automatic reset_release();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(2);
  endtask

  // ==========================================================================
  // Priority encoders
  // ==========================================================================

  logic [12:0] pe13_req = '0;
  logic [ 3:0] pe13_idx;
  logic        pe13_valid;
  logic [ 7:0] pe8_req = '0;
  logic [ 2:0] pe8_idx;
  logic        pe8_valid;

  omq_prio_enc #(
    .N    (13),
    .IDX_W(4)
  ) u_pe13 (
    .req_i  (pe13_req),
    .idx_o  (pe13_idx),
    .valid_o(pe13_valid)
  );

  omq_prio_enc #(
    .N    (8),
    .IDX_W(3)
  ) u_pe8 (
    .req_i  (pe8_req),
    .idx_o  (pe8_idx),
    .valid_o(pe8_valid)
  );

  function automatic int lowest_set(input logic [31:0] vector, input int width);
    for (int idx = 0; idx < width; idx++) if (vector[idx]) return idx;
    return -1;
  endfunction

  task automatic run_prio_enc();
    int want;
    for (int value = 0; value < (1 << 13); value++) begin
      pe13_req = 13'(value);
      pe8_req  = 8'(value);
      #1;
      want = lowest_set(32'(value), 13);
      if (pe13_valid !== (want >= 0) || (want >= 0 && int'(pe13_idx) != want))
        fail($sformatf("prio_enc N=13 req %h gave %0d/%0d", value, pe13_valid, pe13_idx));
      want = lowest_set(32'(value), 8);
      if (pe8_valid !== (want >= 0) || (want >= 0 && int'(pe8_idx) != want))
        fail($sformatf("prio_enc N=8 req %h gave %0d/%0d", value, pe8_valid, pe8_idx));
    end
  endtask

  // ==========================================================================
  // Round-robin arbiter
  // ==========================================================================

  localparam int ARB_N = 5;

  logic [ARB_N-1:0] arb_req = '0;
  logic             arb_advance = 1'b0;
  logic [ARB_N-1:0] arb_grant;
  logic [      2:0] arb_idx;
  logic             arb_valid;

  omq_rr_arb #(
    .N    (ARB_N),
    .IDX_W(3)
  ) u_arb (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_i        (arb_req),
    .advance_i    (arb_advance),
    .grant_o      (arb_grant),
    .grant_idx_o  (arb_idx),
    .grant_valid_o(arb_valid)
  );

  task automatic run_rr_arb();
    int pointer = 0;
    int want;
    int grants      [ARB_N];
    reset_release();
    for (int cycle = 0; cycle < 5000; cycle++) begin
      if (cycle % 500 == 250) grants = '{default: 0};
      arb_req     = (cycle % 500 < 250) ? ARB_N'($urandom) : '1;
      arb_advance = 1'($urandom_range(1));
      #1;
      want = -1;
      for (int offset = 0; offset < ARB_N; offset++) begin
        if (want < 0 && arb_req[(pointer+offset)%ARB_N]) want = (pointer + offset) % ARB_N;
      end
      if (arb_valid !== (want >= 0)) fail($sformatf("arb valid %0d, want %0d", arb_valid, want));
      if (want >= 0 && (int'(arb_idx) != want || arb_grant !== ARB_N'(1 << want)))
        fail($sformatf("arb req %b ptr %0d gave %0d/%b", arb_req, pointer, arb_idx, arb_grant));
      if (want < 0 && arb_grant !== '0) fail("arb grant without request");
      if (want >= 0 && arb_advance) begin
        pointer = (want + 1) % ARB_N;
        grants[want]++;
      end
      step();

      // With every request up, advanced grants rotate evenly
      if (cycle % 500 == 499) begin
        for (int idx = 1; idx < ARB_N; idx++)
        if (grants[idx] > grants[0] + 1 || grants[idx] < grants[0] - 1)
          fail($sformatf("arb uneven grants %p", grants));
      end
    end
  endtask

  // ==========================================================================
  // Skid buffer and FIFO throughput
  // ==========================================================================

  logic        sk_in_valid = 1'b0;
  logic        sk_in_ready;
  logic [15:0] sk_in_data = '0;
  logic        sk_out_valid;
  logic        sk_out_ready = 1'b0;
  logic [15:0] sk_out_data;
  logic        f2_in_valid = 1'b0;
  logic        f2_in_ready;
  logic [15:0] f2_in_data = '0;
  logic        f2_out_valid;
  logic        f2_out_ready = 1'b0;
  logic [15:0] f2_out_data;
  logic [ 1:0] f2_level;

  omq_skid #(
    .WIDTH(16)
  ) u_skid (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (1'b0),
    .in_valid_i (sk_in_valid),
    .in_ready_o (sk_in_ready),
    .in_data_i  (sk_in_data),
    .out_valid_o(sk_out_valid),
    .out_ready_i(sk_out_ready),
    .out_data_o (sk_out_data)
  );

  omq_stream_chk #(
    .WIDTH(16)
  ) u_skid_out_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(sk_out_valid),
    .ready_i(sk_out_ready),
    .data_i (sk_out_data)
  );

  omq_fifo #(
    .WIDTH  (16),
    .DEPTH  (2),
    .LEVEL_W(2)
  ) u_fifo2 (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (f2_in_valid),
    .in_ready_o (f2_in_ready),
    .in_data_i  (f2_in_data),
    .out_valid_o(f2_out_valid),
    .out_ready_i(f2_out_ready),
    .out_data_o (f2_out_data),
    .level_o    (f2_level)
  );

  omq_fifo_chk #(
    .WIDTH  (16),
    .DEPTH  (2),
    .LEVEL_W(2)
  ) u_fifo2_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (f2_in_valid),
    .in_ready_o (f2_in_ready),
    .in_data_i  (f2_in_data),
    .out_valid_o(f2_out_valid),
    .out_ready_i(f2_out_ready),
    .out_data_o (f2_out_data),
    .level_o    (f2_level)
  );

  // Random traffic, then both streams at full rate. The skid buffer is
  // scored by a queue here and the FIFO by its checker. Handshakes are
  // sampled just after the inputs change, ahead of the clock edge.
  task automatic run_skid();
    logic [15:0] queue           [$];
    bit          sk_taken = 1'b1;
    bit          f2_taken = 1'b1;
    int          sent = 0;
    int          received = 0;
    int          f2_moved = 0;
    reset_release();
    for (int cycle = 0; cycle < 6000; cycle++) begin
      if (cycle < 3000) begin
        if (sk_taken || !sk_in_valid) begin
          sk_in_valid = 1'($urandom_range(1));
          sk_in_data  = 16'($urandom);
        end
        if (f2_taken || !f2_in_valid) begin
          f2_in_valid = 1'($urandom_range(1));
          f2_in_data  = 16'($urandom);
        end
        sk_out_ready = 1'($urandom_range(1));
        f2_out_ready = 1'($urandom_range(1));
      end else begin
        sk_in_valid  = 1'b1;
        sk_in_data   = 16'(cycle);
        f2_in_valid  = 1'b1;
        f2_in_data   = 16'(cycle);
        sk_out_ready = 1'b1;
        f2_out_ready = 1'b1;
      end
      #1;
      sk_taken = sk_in_valid && sk_in_ready;
      f2_taken = f2_in_valid && f2_in_ready;
      if (sk_taken) begin
        queue.push_back(sk_in_data);
        sent++;
      end
      if (sk_out_valid && sk_out_ready) begin
        received++;
        if (queue.size() == 0) fail("skid output without input");
        else if (sk_out_data !== queue.pop_front()) fail("skid data out of order");
      end
      if (f2_out_valid && f2_out_ready) f2_moved++;
      if (cycle >= 3010 && !(sk_taken && f2_taken && sk_out_valid && f2_out_valid))
        fail($sformatf("cycle %0d: skid or FIFO stalled at full rate", cycle));
      step();
    end
    $display("skid: %0d sent, %0d received, FIFO: %0d words out", sent, received, f2_moved);
  endtask

  // ==========================================================================
  // RAM wrappers, flop and macro builds
  // ==========================================================================

  logic ram_start = 1'b0;
  int   ram_errors       [5];
  int   ram_reads        [5];
  logic ram_done         [5];

  tb_ram_1p_drv #(
    .WIDTH (32),
    .DEPTH (64),
    .ADDR_W(6)
  ) u_ram_1p_flops (
    .clk          (clk),
    .start        (ram_start),
    .errors       (ram_errors[0]),
    .reads_checked(ram_reads[0]),
    .done         (ram_done[0])
  );

  tb_ram_1p_drv #(
    .WIDTH (200),
    .DEPTH (300),
    .ADDR_W(9)
  ) u_ram_1p_macros (
    .clk          (clk),
    .start        (ram_start),
    .errors       (ram_errors[1]),
    .reads_checked(ram_reads[1]),
    .done         (ram_done[1])
  );

  tb_ram_1p_drv #(
    .WIDTH (200),
    .DEPTH (300),
    .ADDR_W(9),
    .HOLD  (0)
  ) u_ram_1p_no_hold (
    .clk          (clk),
    .start        (ram_start),
    .errors       (ram_errors[4]),
    .reads_checked(ram_reads[4]),
    .done         (ram_done[4])
  );

  tb_ram_1r1w_drv #(
    .WIDTH (64),
    .DEPTH (32),
    .ADDR_W(5)
  ) u_ram_1r1w_flops (
    .clk          (clk),
    .start        (ram_start),
    .errors       (ram_errors[2]),
    .reads_checked(ram_reads[2]),
    .done         (ram_done[2])
  );

  tb_ram_1r1w_drv #(
    .WIDTH (100),
    .DEPTH (130),
    .ADDR_W(8)
  ) u_ram_1r1w_macros (
    .clk          (clk),
    .start        (ram_start),
    .errors       (ram_errors[3]),
    .reads_checked(ram_reads[3]),
    .done         (ram_done[3])
  );

  task automatic run_rams();
    ram_start = 1'b1;
    wait (ram_done[0] && ram_done[1] && ram_done[2] && ram_done[3] && ram_done[4]);
    for (int idx = 0; idx < 5; idx++) begin
      $display("ram %0d: %0d reads checked, %0d errors", idx, ram_reads[idx], ram_errors[idx]);
      if (ram_errors[idx] != 0) fail($sformatf("ram %0d read errors", idx));
      if (ram_reads[idx] < 1000) fail($sformatf("ram %0d checked too few reads", idx));
    end
  endtask

  // ==========================================================================
  // Synchronizers and clock gate
  // ==========================================================================

  logic [2:0] sy_d = '0;
  logic [2:0] sy_q;
  logic       rs_in = 1'b0;
  logic       rs_out;
  logic       cg_en = 1'b0;
  logic       cg_test = 1'b0;
  logic       cg_gclk;
  int         cg_edges = 0;

  omq_sync #(
    .WIDTH      (3),
    .RESET_VALUE(5)
  ) u_sync (
    .clk  (clk),
    .rst_n(rst_n),
    .d_i  (sy_d),
    .q_o  (sy_q)
  );

  omq_rst_sync u_rst_sync (
    .clk    (clk),
    .rst_n_i(rs_in),
    .rst_n_o(rs_out)
  );

  omq_cg u_cg (
    .clk      (clk),
    .en_i     (cg_en),
    .test_en_i(cg_test),
    .gclk_o   (cg_gclk)
  );

  always @(posedge cg_gclk) cg_edges++;

  // Transfers across gates: an ungated flop, a flop behind one gate and a
  // flop behind another, as between omq_pwr and two units
  logic [7:0] xg_free_q = '0;
  logic [7:0] xg_first_q;
  logic [7:0] xg_second_q;
  logic       xg_gclk_a;
  logic       xg_gclk_b;

  omq_cg u_cg_a (
    .clk      (clk),
    .en_i     (1'b1),
    .test_en_i(1'b0),
    .gclk_o   (xg_gclk_a)
  );

  omq_cg u_cg_b (
    .clk      (clk),
    .en_i     (1'b1),
    .test_en_i(1'b0),
    .gclk_o   (xg_gclk_b)
  );

  always @(posedge clk) xg_free_q <= xg_free_q + 8'd1;
  always @(posedge xg_gclk_a) xg_first_q <= xg_free_q;
  always @(posedge xg_gclk_b) xg_second_q <= xg_first_q;

  task automatic run_sync();
    logic [2:0] history[$];
    int         edges;
    // Reset value, then a two-cycle delay
    rst_n = 1'b0;
    step(2);
    if (sy_q !== 3'd5) fail($sformatf("sync reset value %0d", sy_q));
    rst_n   = 1'b1;
    history = '{3'd5};
    for (int cycle = 0; cycle < 200; cycle++) begin
      sy_d = 3'($urandom);
      history.push_back(sy_d);
      step();
      if (sy_q !== history.pop_front()) fail($sformatf("sync cycle %0d gave %0d", cycle, sy_q));
    end

    // Reset synchronizer: release after two edges, assertion without a clock
    rs_in = 1'b1;
    step(3);
    if (rs_out !== 1'b1) fail("rst_sync not released");
    #2 rs_in = 1'b0;
    #1;
    if (rs_out !== 1'b0) fail("rst_sync assertion waited for the clock");
    step(2);
    @(posedge clk);
    #1 rs_in = 1'b1;
    @(posedge clk);
    #1;
    if (rs_out !== 1'b0) fail("rst_sync released after one edge");
    @(posedge clk);
    #1;
    if (rs_out !== 1'b1) fail("rst_sync not released after two edges");

    // Clock gate: whole pulses only
    cg_en = 1'b1;
    step();
    edges = cg_edges;
    step(10);
    if (cg_edges - edges != 10)
      fail($sformatf("cg gave %0d edges for 10 enabled", cg_edges - edges));
    cg_en = 1'b0;
    step();
    edges = cg_edges;
    step(10);
    if (cg_edges != edges) fail("cg pulsed while disabled");
    cg_test = 1'b1;
    step();
    edges = cg_edges;
    step(5);
    if (cg_edges - edges != 5) fail("cg ignored test enable");
    cg_test = 1'b0;
    @(posedge clk);
    #1 cg_en = 1'b1;
    #2;
    if (cg_gclk !== 1'b0) fail("cg enable passed during the high phase");
    step();
    @(posedge clk);
    #1 cg_en = 1'b0;
    #2;
    if (cg_gclk !== 1'b1) fail("cg pulse cut by the enable");

    // One edge per hop, never zero
    step(3);
    for (int cycle = 0; cycle < 20; cycle++) begin
      step();
      if (xg_first_q !== xg_free_q - 8'd1 || xg_second_q !== xg_free_q - 8'd2)
        fail($sformatf("cross-gate values %0d %0d after %0d", xg_first_q, xg_second_q, xg_free_q));
    end
  endtask

  // ==========================================================================
  // Q-channel
  // ==========================================================================

  logic qc_qreqn = 1'b0;
  logic qc_deny = 1'b0;
  logic qc_lite_busy = 1'b0;
  logic qc_burst = 1'b0;
  logic qc_qacceptn;
  logic qc_qdeny;
  logic qc_run;
  logic qc_stop_next;
  logic qd_qacceptn;
  logic qd_qdeny;
  logic qd_run;
  logic qd_stop_next;

  omq_qch u_qch (
    .clk            (clk),
    .rst_n          (rst_n),
    .qreqn_i        (qc_qreqn),
    .qch_deny_i     (qc_deny),
    .qch_lite_busy_i(qc_lite_busy),
    .qch_burst_i    (qc_burst),
    .qacceptn_o     (qc_qacceptn),
    .qdeny_o        (qc_qdeny),
    .qch_run_o      (qc_run),
    .qch_stop_next_o(qc_stop_next)
  );

  // A build without power control denies every request
  omq_qch #(
    .ACCEPT(0)
  ) u_qch_deny (
    .clk            (clk),
    .rst_n          (rst_n),
    .qreqn_i        (qc_qreqn),
    .qch_deny_i     (1'b0),
    .qch_lite_busy_i(1'b0),
    .qch_burst_i    (1'b0),
    .qacceptn_o     (qd_qacceptn),
    .qdeny_o        (qd_qdeny),
    .qch_run_o      (qd_run),
    .qch_stop_next_o(qd_stop_next)
  );

  localparam logic [2:0] QC_STOPPED = 3'b000;
  localparam logic [2:0] QC_REQUEST = 3'b001;
  localparam logic [2:0] QC_RUN = 3'b101;
  localparam logic [2:0] QC_DENIED = 3'b111;

  function automatic logic [2:0] qc_state();
    return {qc_run, qc_qdeny, qc_qacceptn};
  endfunction

  // The list gives the state after each of the next edges. A change of
  // QREQn shows three edges later: two in the synchronizer and one in the
  // state.
  task automatic qch_expect(input string name, input logic [2:0] states[$]);
    foreach (states[cycle]) begin
      step();
      if (qc_state() !== states[cycle])
        fail($sformatf(
             "qch %s: cycle %0d state %b, expected %b", name, cycle + 1, qc_state(), states[cycle]
             ));
    end
  endtask

  // Cycles spent in REQUEST until the state leaves it
  task automatic qch_wait_request(output int cycles, input int limit);
    cycles = 0;
    while (qc_state() === QC_REQUEST && cycles < limit) begin
      step();
      cycles++;
    end
  endtask

  task automatic run_qch();
    int cycles;
    rst_n    = 1'b0;
    qc_qreqn = 1'b1;
    step(2);
    if (qc_state() !== QC_STOPPED) fail("qch outputs high in reset");
    if ({qd_run, qd_qdeny, qd_qacceptn} !== QC_STOPPED) fail("deny-only qch outputs high in reset");
    rst_n = 1'b1;
    qch_expect("exit stopped", '{QC_STOPPED, QC_STOPPED, QC_RUN, QC_RUN});

    // Work denies after one REQUEST cycle, and the deny-only build denies
    qc_deny  = 1'b1;
    qc_qreqn = 1'b0;
    qch_expect("deny", '{QC_RUN, QC_RUN, QC_REQUEST, QC_DENIED, QC_DENIED});
    if ({qd_run, qd_qdeny, qd_qacceptn} !== QC_DENIED) fail("deny-only qch did not deny");
    qc_deny  = 1'b0;
    qc_qreqn = 1'b1;
    qch_expect("continue", '{QC_DENIED, QC_DENIED, QC_RUN, QC_RUN});

    // Quiet block: accept, with the stop decision one cycle ahead
    qc_qreqn = 1'b0;
    step(2);
    if (qc_stop_next !== 1'b0) fail("qch stop decision while still in RUN");
    step();
    if (qc_state() !== QC_REQUEST || qc_stop_next !== 1'b1)
      fail($sformatf("qch accept: state %b stop_next %b", qc_state(), qc_stop_next));
    qch_expect("accept", '{QC_STOPPED, QC_STOPPED});
    if (qc_stop_next !== 1'b1) fail("qch stop_next low while stopped");

    // A burst or a transfer in progress makes it wait, and work found late
    // still denies
    qc_qreqn = 1'b1;
    qch_expect("exit again", '{QC_STOPPED, QC_STOPPED, QC_RUN});
    qc_burst = 1'b1;
    qc_qreqn = 1'b0;
    qch_expect("burst wait", '{QC_RUN, QC_RUN, QC_REQUEST, QC_REQUEST, QC_REQUEST});
    step(5000);
    if (qc_state() !== QC_REQUEST) fail("qch left REQUEST with a burst outstanding");
    qc_burst     = 1'b0;
    qc_lite_busy = 1'b1;
    step();
    if (qc_state() !== QC_DENIED) fail("qch did not deny a transfer after the wait ran out");
    qc_lite_busy = 1'b0;
    qc_qreqn     = 1'b1;
    qch_expect("exit deny", '{QC_DENIED, QC_DENIED, QC_RUN});

    // A transfer alone is waited for 4,096 REQUEST cycles, then denied
    qc_lite_busy = 1'b1;
    qc_qreqn     = 1'b0;
    qch_expect("lite wait", '{QC_RUN, QC_RUN, QC_REQUEST});
    qch_wait_request(cycles, 5000);
    if (cycles != 4096 || qc_state() !== QC_DENIED)
      fail($sformatf("qch lite wait: %0d more REQUEST cycles, then state %b", cycles, qc_state()));
    qc_lite_busy = 1'b0;
    qc_qreqn     = 1'b1;
    qch_expect("exit lite", '{QC_DENIED, QC_DENIED, QC_RUN});

    // A transfer that ends inside the wait is followed by an accept
    qc_lite_busy = 1'b1;
    qc_qreqn     = 1'b0;
    qch_expect("short wait", '{QC_RUN, QC_RUN, QC_REQUEST, QC_REQUEST});
    step(100);
    qc_lite_busy = 1'b0;
    qch_expect("accept after wait", '{QC_STOPPED, QC_STOPPED});

    // Withdrawn request and reset while stopped
    qc_qreqn = 1'b1;
    qch_expect("exit before withdraw", '{QC_STOPPED, QC_STOPPED, QC_RUN});
    qc_burst = 1'b1;
    qc_qreqn = 1'b0;
    qch_expect("withdraw", '{QC_RUN, QC_RUN, QC_REQUEST, QC_REQUEST});
    qc_qreqn = 1'b1;
    qch_expect("withdrawn", '{QC_REQUEST, QC_REQUEST, QC_RUN});
    qc_burst = 1'b0;
    rst_n    = 1'b0;
    step();
    if (qc_state() !== QC_STOPPED) fail("qch not stopped in reset");
    rst_n = 1'b1;
    qch_expect("exit after reset", '{QC_STOPPED, QC_STOPPED, QC_RUN});
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "";
    reset_release();
    case (test)
      "prio_enc": run_prio_enc();
      "rr_arb":   run_rr_arb();
      "skid":     run_skid();
      "rams":     run_rams();
      "sync":     run_sync();
      "qch":      run_qch();
      default:    fail($sformatf("unknown +test=%s", test));
    endcase
    step(2);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
