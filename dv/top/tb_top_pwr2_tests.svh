// ============================================================================
// tb_top_pwr2_tests.svh : reset in each Q-channel state, stray responses
// ============================================================================

// ==========================================================================
// Monitors and common steps
// ==========================================================================

bit              qrst_watch;
int unsigned     qrst_after;
longint unsigned qrst_cycles;
longint unsigned spill_aw_base [$];
longint unsigned spill_aw_bytes[$];
longint unsigned spill_ar_base [$];
longint unsigned spill_ar_bytes[$];
bit              spill_watch;

// Port values the Interface Specification, section 9.1, fixes during reset
// and the cycles after it. qrst_after counts the edges since rst_n rose.
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) qrst_after <= 0;
  else if (qrst_after < 1000) qrst_after <= qrst_after + 1;
end

always @(posedge clk) begin
  if (qrst_watch && (!rst_n || qrst_after < 2)) begin
    string phase;
    phase = !rst_n ? "in reset" : $sformatf("%0d cycles after reset", qrst_after);
    qrst_cycles++;
    if (qacceptn || qdeny || qactive)
      tb_error(
          $sformatf(
          "Q-channel outputs %b%b%b (qacceptn qdeny qactive) %s", qacceptn, qdeny, qactive, phase));
    if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid)
      tb_error($sformatf("AXI4 valid high %s", phase));
    if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid)
      tb_error($sformatf("AXI4-Lite ready or valid high %s", phase));
    if (irq) tb_error($sformatf("irq high %s", phase));
    if ((!rst_n || qrst_after == 0) && (m_axi_rready || m_axi_bready))
      tb_error($sformatf("RREADY %b BREADY %b %s", m_axi_rready, m_axi_bready, phase));
  end
end

// Bursts of the job being watched, as byte ranges
always @(posedge clk) begin
  if (bfm_rst_n && spill_watch) begin
    if (m_axi_awvalid && m_axi_awready) begin
      spill_aw_base.push_back(m_axi_awaddr);
      spill_aw_bytes.push_back(32 * (longint'(m_axi_awlen) + 1));
    end
    if (m_axi_arvalid && m_axi_arready) begin
      spill_ar_base.push_back(m_axi_araddr);
      spill_ar_bytes.push_back(32 * (longint'(m_axi_arlen) + 1));
    end
  end
end

// Reset with the Q-channel controller and the memory model, which follows
// rst_n. The controller holds QREQn low in its own reset, and raises it
// inside the reset when release_high is set.
task automatic qrst_reset(input string tag, input bit release_high);
  qrst_watch = 1'b1;
  rst_n       <= 1'b0;
  u_qch.qreqn <= 1'b0;
  u_host.wait_cycles($urandom_range(2, 8));
  if (release_high) u_qch.qreqn <= 1'b1;
  u_host.wait_cycles(3);
  if (!u_mem.idle()) tb_error($sformatf("%s: memory model still busy in reset", tag));
  rst_n <= 1'b1;
  u_host.wait_cycles(3);
  qrst_watch = 1'b0;
endtask

// After a reset: no burst until a job is posted, the stopped state while
// QREQn stays low, the run state after it rises, and every register at its
// reset value
task automatic qrst_after_reset(input string tag, input int ring);
  bit ok;
  if (!u_qch.qreqn) begin
    u_host.wait_cycles($urandom_range(10, 60));
    if (qacceptn || qdeny) tb_error($sformatf("%s: Q-channel left stopped with QREQn low", tag));
  end
  u_qch.to_run(ok);
  u_host.wait_cycles(100);
  if (ar_count != 0 || aw_count != 0)
    tb_error($sformatf(
             "%s: %0d reads and %0d writes issued after reset with no job", tag, ar_count, aw_count
             ));
  if (qdeny || !qacceptn) tb_error($sformatf("%s: not in run after the exit", tag));
  u_host.expect32(OMQ_REG_CTRL, 32'h0);
  u_host.expect32(OMQ_REG_STATUS, 32'h0);
  u_host.expect32(OMQ_REG_INT_STATUS, 32'h0);
  u_host.expect32(OMQ_REG_INT_ENABLE, 32'h0);
  u_host.expect32(u_host.ring_reg(ring, OMQ_RING_HEAD), 32'h0);
  u_host.expect32(u_host.ring_reg(ring, OMQ_RING_TAIL), 32'h0);
  u_host.expect32(u_host.ring_reg(ring, OMQ_RING_CTRL), 32'h0);
endtask

// Rings again, one job that must match the model, and a stop that the
// burst counts must allow
task automatic qrst_job_after(input string tag, input int ring);
  omq_gen_info_t info;
  for (int r = 0; r < 4; r++) u_host.ring_setup(r, ring_base_addr(r), 4, ring_cmpl_addr(r));
  u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
  u_host.write32(OMQ_REG_CTRL, 32'h1);
  pwr_fresh();
  omq_gen_filter(tb_mem, used, knobs, next_desc(ring), info);
  post_job(ring, info);
  wait_drain();
  void'(check_jobs({tag, ": job after reset"}));
  pwr_stop_idle({tag, ": idle after the job"}, 20);
endtask

// A FILTER job big enough to keep reads and writes in flight
task automatic qrst_long_job(input string tag, input int ring);
  omq_gen_info_t info;
  job_t          job;
  bit            seen;
  pwr_fresh();
  knobs.sel_pct = 50;
  omq_gen_uniform(tb_mem, used, knobs, next_desc(ring), omq_gen_range(8000, 20000), 3,
                  OMQ_TYPE_INT64, 1'b1, 1'b1, info);
  knobs_default();
  expect_job(ring, {tag, ": ", info.text}, job);
  u_host.write_tail(ring);
  wait_active(ring, seen);
endtask

// Wait for bursts of one kind in flight, 0 reads and 1 writes
task automatic qrst_wait_flight(input string tag, input bit writes);
  int unsigned waited = 0;
  while ((writes ? u_mem.wr_outstanding : u_mem.rd_outstanding) == 0 && waited < 200_000) begin
    @(posedge clk);
    waited++;
  end
  if ((writes ? u_mem.wr_outstanding : u_mem.rd_outstanding) == 0)
    tb_error($sformatf("%s: no %s in flight", tag, writes ? "writes" : "reads"));
endtask

// ==========================================================================
// Reset in RUN
// ==========================================================================

// A job with reads or writes in flight, a stopped job with nothing in
// flight, and an idle engine, each cut by a reset with QREQn high in RUN
task automatic test_reset_qch_run();
  max_cycles = 20_000_000;
  bring_up(4);
  pwr_require();
  for (int n = 0; n < 8; n++) begin
    string tag;
    int    ring;
    ring = n % 4;
    tag  = $sformatf("reset in RUN %0d", n);
    memory_stress(n % 2 == 1 ? 10 : 0);
    u_mem.rd_latency = 100;
    u_mem.wr_latency = 60;
    case (n % 4)
      0: begin
        qrst_long_job(tag, ring);
        qrst_wait_flight(tag, 1'b0);
      end
      1: begin
        qrst_long_job(tag, ring);
        qrst_wait_flight(tag, 1'b1);
      end
      2: begin
        qrst_long_job(tag, ring);
        u_host.wait_cycles($urandom_range(10, 3000));
      end
      default: u_host.wait_cycles($urandom_range(10, 100));
    endcase
    if (!qacceptn || qdeny || !u_qch.qreqn)
      tb_error($sformatf("%s: Q-channel not in RUN before the reset", tag));
    $display("%s: reset with %0d reads and %0d writes in flight", tag, u_mem.rd_outstanding,
             u_mem.wr_outstanding);
    qrst_reset(tag, n >= 4);
    pwr_fresh();
    qrst_after_reset(tag, ring);
    qrst_job_after(tag, (ring + 1) % 4);
  end
  if (qrst_cycles == 0) tb_error("reset in RUN: no reset cycle was watched");
endtask

// ==========================================================================
// Reset in REQUEST
// ==========================================================================

// An AXI4-Lite read of ID driven past the host model, so that its R stays
// pending with RREADY low and keeps the request waiting. Forces change at
// the falling edge, clear of the edge at which the block samples. Verilator
// keeps a released port at its forced value until its driver assigns it
// again, so ARVALID is forced low, the idle host's value, before the
// release.
task automatic qrst_held_read(input string tag);
  int unsigned waited = 0;
  @(negedge clk);
  force s_axil_araddr = OMQ_REG_ID;
  force s_axil_arvalid = 1'b1;
  do begin
    @(posedge clk);
    waited++;
  end while (!s_axil_arready && waited < 1000);
  @(negedge clk);
  force s_axil_arvalid = 1'b0;
  release s_axil_arvalid;
  release s_axil_araddr;
  if (waited >= 1000) tb_error($sformatf("%s: held read not taken", tag));
  waited = 0;
  while (!s_axil_rvalid && waited < 20) begin
    @(posedge clk);
    waited++;
  end
  if (!s_axil_rvalid) tb_error($sformatf("%s: R of the held read not presented", tag));
endtask

// Reset at each offset from 0 to 7 cycles after QREQn falls on an idle
// engine, across RUN, the REQUEST cycle and STOPPED, then at offsets of
// 10 to 4,000 cycles into a REQUEST that a pending AXI4-Lite read holds
task automatic test_reset_qch_request();
  int unsigned in_request = 0;
  max_cycles = 20_000_000;
  bring_up(4);
  pwr_require();
  u_host.max_delay = 0;
  for (int n = 0; n < 16; n++) begin
    string       tag;
    int unsigned offset;
    bit          held;
    held   = n >= 8;
    offset = held ? (n % 8 < 4 ? 10 * (n % 8 + 1) : 1000 * (n % 8 - 3)) : n;
    tag    = $sformatf("reset %0d cycles into a request%s", offset, held ? " held by a read" : "");
    memory_stress(0);
    pwr_gates_idle(tag);
    if (held) qrst_held_read(tag);
    u_qch.qreqn <= 1'b0;
    repeat (offset) @(posedge clk);
    if (held && (qdeny || !qacceptn || !s_axil_rvalid))
      tb_error($sformatf(
               "%s: request not waiting on the read (qacceptn %b qdeny %b)", tag, qacceptn, qdeny));
    if (qacceptn && !qdeny) in_request++;
    $display("%s: qacceptn %b qdeny %b at the reset", tag, qacceptn, qdeny);
    qrst_reset(tag, n % 2 == 1);
    pwr_fresh();
    qrst_after_reset(tag, n % 4);
    qrst_job_after(tag, (n + 1) % 4);
  end
  if (in_request < 10)
    tb_error($sformatf("reset in REQUEST: %0d resets with qacceptn high and QREQn low", in_request
             ));
  $display("reset in REQUEST: %0d of 16 resets with qacceptn high and QREQn low", in_request);
endtask

// ==========================================================================
// Reset in DENIED
// ==========================================================================

// A request denied while a job runs, held for a while, then cut by a reset.
// On odd passes the job ends while the deny is held.
task automatic test_reset_qch_denied();
  max_cycles = 20_000_000;
  bring_up(4);
  pwr_require();
  for (int n = 0; n < 6; n++) begin
    qch_resp_t resp;
    string     tag;
    int        ring;
    ring = n % 4;
    tag  = $sformatf("reset in DENIED %0d", n);
    memory_stress(n % 3 == 2 ? 10 : 0);
    u_mem.rd_latency = 100;
    qrst_long_job(tag, ring);
    u_host.wait_cycles($urandom_range(10, 500));
    pwr_request(tag, QCH_DENIED, resp);
    if (resp != QCH_DENIED) break;
    if (n % 2 == 1) begin
      bit [31:0] status;
      wait_drain();
      void'(check_jobs({tag, ": job finished while denied"}));
      u_host.read32(OMQ_REG_STATUS, status);
      if (status[0]) tb_error($sformatf("%s: STATUS.BUSY after the drain", tag));
    end else begin
      u_host.wait_cycles($urandom_range(0, 300));
    end
    if (!qdeny || !qacceptn || u_qch.qreqn)
      tb_error($sformatf("%s: not in DENIED before the reset", tag));
    $display("%s: reset with %0d reads and %0d writes in flight", tag, u_mem.rd_outstanding,
             u_mem.wr_outstanding);
    qrst_reset(tag, n >= 4);
    pwr_fresh();
    qrst_after_reset(tag, ring);
    qrst_job_after(tag, (ring + 1) % 4);
  end
endtask

// ==========================================================================
// Responses the block must not take
// ==========================================================================

// B and R presented by force on the AXI4 port in cycles where the block
// has nothing outstanding. Any such cycle must find BREADY and RREADY low.
// Assertions are turned off meanwhile, because the AXI4 master checker
// requires BREADY high under every B, and Verilator applies $assertoff to
// the whole design. The quiet checker is procedural and stays on. The
// forces change at the falling edge.
bit [5:0] stray_id;

task automatic stray_force(input bit [5:0] id, input bit with_r);
  $assertoff;
  @(negedge clk);
  stray_id = id;
  force m_axi_bvalid = 1'b1;
  force m_axi_bid = stray_id;
  force m_axi_bresp = 2'b00;
  if (with_r) begin
    force m_axi_rvalid = 1'b1;
    force m_axi_rid = stray_id;
    force m_axi_rresp = 2'b00;
    force m_axi_rlast = 1'b1;
  end
endtask

// The memory model has nothing to send here, so its valids are low. They
// are forced low before the release, which Verilator would otherwise leave
// at the forced value until the model assigns them again.
task automatic stray_release(input bit with_r);
  @(negedge clk);
  force m_axi_bvalid = 1'b0;
  release m_axi_bvalid;
  release m_axi_bid;
  release m_axi_bresp;
  if (with_r) begin
    force m_axi_rvalid = 1'b0;
    release m_axi_rvalid;
    release m_axi_rid;
    release m_axi_rresp;
    release m_axi_rlast;
  end
  @(posedge clk);
  $asserton;
endtask

// Hold the stray responses for a number of edges and count those that
// found a ready high
task automatic stray_hold(input string tag, input int unsigned cycles, input bit with_r,
                          output int unsigned taken);
  taken = 0;
  repeat (cycles) begin
    @(posedge clk);
    if (m_axi_bready || (with_r && m_axi_rready)) begin
      taken++;
      tb_error(
          $sformatf(
          "%s: BREADY %b RREADY %b with a stray response presented", tag, m_axi_bready, m_axi_rready
          ));
    end
  end
endtask

function automatic bit stray_gate_open(input int unit);
`ifdef OMQ_PWR_BUILT
  return u_dut.u_pwr_chk.gate_en[unit];
`else
  return 1'b1;
`endif
endfunction

task automatic stray_after(input string tag, input int ring);
  omq_gen_info_t info;
  pwr_fresh();
  omq_gen_filter(tb_mem, used, knobs, next_desc(ring), info);
  post_job(ring, info);
  wait_drain();
  void'(check_jobs({tag, ": job after"}));
  pwr_stop_idle({tag, ": idle after the job"}, 20);
endtask

task automatic test_reset_first_cycle_b();
  int unsigned     taken;
  longint unsigned offered;
  bit              found;
  bit              ok;
  max_cycles = 20_000_000;
  bring_up(4);
  pwr_require();
  u_host.max_delay = 0;
`ifdef OMQ_PWR_BUILT
  offered = u_dut.u_quiet_chk.b_held;
`endif

  // Presented through reset and the stopped cycles after it, QREQn rising
  // inside the reset, until 20 cycles into RUN with omq_wr gated
  for (int n = 0; n < 4; n++) begin
    string tag;
    tag        = $sformatf("stray B through reset %0d", n);
    qrst_watch = 1'b1;
    rst_n       <= 1'b0;
    u_qch.qreqn <= 1'b0;
    @(posedge clk);
    stray_force(6'(n), 1'b1);
    u_host.wait_cycles($urandom_range(2, 6));
    u_qch.qreqn <= 1'b1;
    u_host.wait_cycles(3);
    rst_n <= 1'b1;
    stray_hold(tag, 4, 1'b1, taken);
    qrst_watch = 1'b0;
    while (!qacceptn) stray_hold(tag, 1, 1'b1, taken);
    stray_hold(tag, 20, 1'b1, taken);
    stray_release(1'b1);
    pwr_fresh();
    qrst_after_reset(tag, n);
    qrst_job_after(tag, n);
  end

  // Presented in the first cycle after reset alone
  for (int n = 0; n < 4; n++) begin
    string tag;
    tag        = $sformatf("stray B in the first cycle after reset %0d", n);
    qrst_watch = 1'b1;
    rst_n       <= 1'b0;
    u_qch.qreqn <= 1'b0;
    u_host.wait_cycles(4);
    if (n % 2 == 1) u_qch.qreqn <= 1'b1;
    u_host.wait_cycles(3);
    rst_n <= 1'b1;
    stray_force(6'(n + 8), 1'b1);
    stray_hold(tag, 1, 1'b1, taken);
    stray_release(1'b1);
    u_host.wait_cycles(3);
    qrst_watch = 1'b0;
    pwr_fresh();
    qrst_after_reset(tag, n);
    qrst_job_after(tag, n);
  end

  // Presented in STOPPED after an accept
  for (int n = 0; n < 4; n++) begin
    qch_resp_t resp;
    string     tag;
    tag = $sformatf("stray B in STOPPED %0d", n);
    pwr_gates_idle(tag);
    pwr_request(tag, QCH_ACCEPTED, resp);
    if (resp != QCH_ACCEPTED) continue;
    stray_force(6'(n + 16), 1'b1);
    stray_hold(tag, $urandom_range(1, 60), 1'b1, taken);
    stray_release(1'b1);
    u_qch.exit();
    stray_after(tag, n);
  end

  // Presented on an idle engine in RUN, omq_wr and omq_rd gated
  for (int n = 0; n < 4; n++) begin
    string tag;
    tag = $sformatf("stray B with omq_wr gated %0d", n);
    u_host.wait_cycles(8);
    if (stray_gate_open(OMQ_UNIT_WR) || stray_gate_open(OMQ_UNIT_RD))
      tb_error($sformatf("%s: omq_wr or omq_rd enabled on an idle engine", tag));
    stray_force(6'(n + 24), 1'b1);
    stray_hold(tag, $urandom_range(1, 60), 1'b1, taken);
    stray_release(1'b1);
    stray_after(tag, n);
  end

  // B alone presented in a GROUPBY's AGGREGATE phase, where omq_wr takes no
  // part and owes no response while omq_rd reads. The window closes early
  // if the wr enable rises.
  found = 1'b0;
  for (int n = 0; n < 3; n++) begin
    omq_gen_grp_spec_t spec;
    omq_gen_info_t     info;
    string             tag;
    int unsigned       quiet;
    int unsigned       waited;
    bit                wr_open;
    tag = $sformatf("stray B in AGGREGATE %0d", n);
    pwr_fresh();
    memory_stress(0);
    omq_gen_grp_plain_spec(6000, 1, OMQ_TYPE_INT64, 500, spec);
    grp_aggs(spec);
    grp_post(n, spec, info);
    u_host.write_tail(n);
    quiet  = 0;
    waited = 0;
    while (quiet < 16 && waited < 400_000) begin
      @(posedge clk);
      waited++;
      wr_open = stray_gate_open(OMQ_UNIT_WR);
      if (u_dut.cmd_phase_mode == OMQ_MODE_AGGREGATE && !wr_open && u_mem.wr_outstanding == 0)
        quiet++;
      else quiet = 0;
    end
    if (quiet >= 16) begin
      int unsigned held = 0;
      found = 1'b1;
      stray_force(6'(n + 32), 1'b0);
      wr_open = 1'b0;
      while (held < 8 && !wr_open) begin
        stray_hold(tag, 1, 1'b0, taken);
        wr_open = stray_gate_open(OMQ_UNIT_WR);
        held++;
      end
      stray_release(1'b0);
      $display("%s: stray B held %0d cycles", tag, held);
    end
    grp_drain(tag, 2_000_000);
    void'(check_jobs(tag));
  end
  if (!found) tb_error("stray B in AGGREGATE: no AGGREGATE cycle with omq_wr gated was found");

`ifdef OMQ_PWR_BUILT
  offered = u_dut.u_quiet_chk.b_held - offered;
  if (offered < 40)
    tb_error($sformatf("stray B: the quiet checker saw %0d cycles of B held off", offered));
  $display("stray B: %0d cycles of B held off, seen by the quiet checker", offered);
`endif
endtask

// ==========================================================================
// GROUPBY restart after a spilled job
// ==========================================================================

// Bursts of the watched job that leave its own regions, and any that
// touch the scratch area of another job. A burst may cover bytes of its
// 128-byte block that it does not enable, so the job's regions are taken
// in whole blocks, which the generator never shares between regions.
function automatic void spill_check_bursts(input string tag, input job_t job,
                                           ref omq_region_t others[$]);
  omq_region_t     own         [$];
  longint unsigned rec;
  int unsigned     strays = 0;
  int unsigned     crossed = 0;
  omq_ref_out_regions(tb_mem, job.desc_addr, own);
  rec = u_host.ring_cmpl[job.ring] + 32 * job.slot;
  foreach (spill_aw_base[i]) begin
    longint unsigned base = spill_aw_base[i];
    longint unsigned last = base + spill_aw_bytes[i] - 1;
    bit              owned;
    owned = base >= rec && last < rec + 32;
    foreach (own[r])
    if (base >= (own[r].base & ~64'd127) && last < ((own[r].base + own[r].bytes + 127) & ~64'd127))
      owned = 1'b1;
    if (!owned) begin
      if (strays < 4)
        tb_error($sformatf("%s: write at 0x%0h outside the job's regions", tag, base));
      strays++;
    end
  end
  for (int i = 0; i < spill_aw_base.size() + spill_ar_base.size(); i++) begin
    longint unsigned base;
    longint unsigned bytes;
    if (i < spill_aw_base.size()) begin
      base  = spill_aw_base[i];
      bytes = spill_aw_bytes[i];
    end else begin
      base  = spill_ar_base[i-spill_aw_base.size()];
      bytes = spill_ar_bytes[i-spill_aw_base.size()];
    end
    foreach (others[r])
    if (base < others[r].base + others[r].bytes && base + bytes > others[r].base) begin
      if (crossed < 4)
        tb_error($sformatf("%s: burst at 0x%0h in another job's scratch area", tag, base));
      crossed++;
    end
  end
  $display("%s: %0d writes and %0d reads, %0d outside the job, %0d in other scratch areas", tag,
           spill_aw_base.size(), spill_ar_base.size(), strays, crossed);
endfunction

// Run the posted jobs one at a time in order, each watched alone
task automatic spill_sequence(input string tag, input bit restarts[$]);
  omq_region_t scratch[$];
  foreach (jobs[j]) begin
    omq_desc_t desc;
    omq_job_t  body;
    omq_ref_load(tb_mem, jobs[j].desc_addr, desc, body);
    scratch.push_back('{desc.scratch_addr, desc.scratch_size});
  end
  foreach (jobs[j]) begin
    omq_region_t others[$];
    string       step;
    step = $sformatf("%s job %0d", tag, j);
    foreach (scratch[k]) if (k != j) others.push_back(scratch[k]);
    spill_aw_base.delete();
    spill_aw_bytes.delete();
    spill_ar_base.delete();
    spill_ar_bytes.delete();
    part_watch(jobs[j].desc_addr);
    spill_watch = 1'b1;
    u_host.write_tail(jobs[j].ring);
    pwr_wait_head(step, jobs[j].ring, jobs[j].index + 1);
    u_host.wait_cycles(50);
    spill_watch = 1'b0;
    spill_check_bursts(step, jobs[j], others);
    if (restarts[j] && part_spill_starts == 0)
      tb_error($sformatf("%s: no second-pass phase, the job did not restart", step));
    if (!restarts[j] && part_spill_starts != 0)
      tb_error($sformatf("%s: %0d second-pass phases in a job that fits", step, part_spill_starts));
    pwr_stop_idle({step, ": idle after the job"}, $urandom_range(5, 50));
  end
  void'(check_jobs(tag));
  expect_clear();
  mem_clear_data();
  jobs.delete();
endtask

// A restarting GROUPBY after a partitioned JOIN, after another restarting
// GROUPBY, and after a GROUPBY that fits, each with a scratch area of its
// own
task automatic test_groupby_restart_after_spill();
  omq_gen_join_spec_t  spec;
  omq_gen_part_knobs_t pk;
  omq_gen_grp_spec_t   grp;
  omq_gen_info_t       info;
  bit                  restarts[$];
  max_cycles = 60_000_000;
  part_bring_up();
  pwr_require();
  u_mem.rd_latency = 80;

  omq_gen_join_plain_spec(2000, 1500, 1, OMQ_TYPE_INT64, OMQ_JOIN_INNER, spec);
  pk = omq_gen_part_default(1500);
  part_join_post(0, spec, pk, 1'b1, info);
  part_restart_job(1, 9000, info);
  post_job(1, info, 1'b0);
  restarts = '{1'b1, 1'b1};
  spill_sequence("restart after a partitioned join", restarts);

  part_restart_job(2, 9000, info);
  post_job(2, info, 1'b0);
  part_restart_job(3, 9000, info);
  post_job(3, info, 1'b0);
  restarts = '{1'b1, 1'b1};
  spill_sequence("restart after a restart", restarts);

  omq_gen_join_plain_spec(2500, 1000, 2, OMQ_TYPE_INT32, OMQ_JOIN_LEFT, spec);
  pk = omq_gen_part_default(1000);
  part_join_post(0, spec, pk, 1'b1, info);
  omq_gen_grp_plain_spec(3000, 1, OMQ_TYPE_INT64, 1000, grp);
  grp_aggs(grp);
  part_grp_post(1, grp, info);
  part_restart_job(2, 9000, info);
  post_job(2, info, 1'b0);
  restarts = '{1'b1, 1'b0, 1'b1};
  spill_sequence("restart after a join and a group-by that fits", restarts);
endtask

// ==========================================================================
// Test selection
// ==========================================================================

function automatic bit pwr2_test_known(input string name);
  case (name)
    "reset_qch_run", "reset_qch_request", "reset_qch_denied", "reset_first_cycle_b",
    "groupby_restart_after_spill":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic test_pwr2_named(input string name);
  case (name)
    "reset_qch_run":       test_reset_qch_run();
    "reset_qch_request":   test_reset_qch_request();
    "reset_qch_denied":    test_reset_qch_denied();
    "reset_first_cycle_b": test_reset_first_cycle_b();
    default:               test_groupby_restart_after_spill();
  endcase
endtask
