// ============================================================================
// tb_top_pwr_tests.svh : top-level Q-channel and clock gate tests
// ============================================================================

// ==========================================================================
// Monitors and common steps
// ==========================================================================

longint unsigned pwr_aw_cycles [$];
longint unsigned pwr_accept_cycle;
logic            pwr_qacceptn_q;

always @(posedge clk) begin
  if (bfm_rst_n && m_axi_awvalid && m_axi_awready) pwr_aw_cycles.push_back(cycle);
  if (bfm_rst_n && pwr_qacceptn_q && !qacceptn) pwr_accept_cycle = cycle;
  pwr_qacceptn_q <= qacceptn;
end

// Power control must be present, and the gate checker bound. Without them
// the test stops at once rather than run every case to a known failure.
task automatic pwr_require();
  bit [31:0] caps;
  u_host.read32(OMQ_REG_CAPS, caps);
  if (!caps[OMQ_CAPS_QCHANNEL])
    tb_error($sformatf("CAPS reads 0x%08h: power control is not in this build", caps));
`ifndef OMQ_PWR_BUILT
  tb_error("bench built without OMQ_PWR_BUILT: the clock gate checker is not bound");
`endif
  if (tb_errors == 0) return;
  $display("%0d errors", tb_errors);
  $display("TEST FAILED");
  $fatal(1);
endtask

// Every enable low on an idle engine. The cmd enable follows AXI4-Lite
// traffic, so the check waits a few cycles after the last access.
task automatic pwr_gates_idle(input string tag);
  u_host.wait_cycles(8);
`ifdef OMQ_PWR_BUILT
  if (u_dut.u_pwr_chk.gate_en != '0)
    tb_error($sformatf("%s: enables 0x%03h on an idle engine", tag, u_dut.u_pwr_chk.gate_en));
`endif
  if (qactive) tb_error($sformatf("%s: qactive high on an idle engine", tag));
endtask

function automatic longint unsigned pwr_stopped_seen();
`ifdef OMQ_PWR_BUILT
  return u_dut.u_pwr_chk.stopped_cycles;
`else
  return 0;
`endif
endfunction

function automatic int pwr_jobs_configured();
`ifdef OMQ_PWR_BUILT
  return u_dut.u_pwr_chk.jobs_configured;
`else
  return 0;
`endif
endfunction

function automatic string pwr_resp_name(input qch_resp_t resp);
  case (resp)
    QCH_ACCEPTED: return "accepted";
    QCH_DENIED:   return "denied";
    default:      return "no answer";
  endcase
endfunction

// Request, expect an answer, and check it where the case decides it
task automatic pwr_request(input string tag, input qch_resp_t expected, output qch_resp_t resp);
  u_qch.request(resp);
  if (resp == QCH_NONE) tb_error($sformatf("%s: request not answered", tag));
  else if (expected != QCH_NONE && resp != expected)
    tb_error($sformatf("%s: request %s, expected %s", tag, pwr_resp_name(resp), pwr_resp_name(
             expected)));
endtask

// Hold the stopped state, with the ports and the memory quiet
task automatic pwr_hold(input string tag, input int unsigned cycles);
  bit irq_level = irq;
  repeat (cycles) begin
    @(posedge clk);
    if (qacceptn) tb_error($sformatf("%s: QACCEPTn rose with QREQn low", tag));
    if (!u_mem.idle()) tb_error($sformatf("%s: memory traffic while stopped", tag));
    if (irq != irq_level) tb_error($sformatf("%s: irq changed while stopped", tag));
  end
endtask

// Leave the stopped or denied state
task automatic pwr_release(input qch_resp_t resp, input int unsigned hold, input string tag);
  if (resp == QCH_ACCEPTED) pwr_hold(tag, hold);
  else u_host.wait_cycles(hold);
  if (resp != QCH_NONE) u_qch.exit();
endtask

// A clean start for a test case
task automatic pwr_fresh();
  expect_clear();
  mem_clear_data();
  jobs.delete();
  pwr_aw_cycles.delete();
endtask

// Accept on an idle engine, stop for a while and leave
task automatic pwr_stop_idle(input string tag, input int unsigned hold);
  qch_resp_t resp;
  pwr_gates_idle(tag);
  pwr_request(tag, QCH_ACCEPTED, resp);
  pwr_release(resp, hold, tag);
endtask

// Wait until a ring's HEAD reaches an index
task automatic pwr_wait_head(input string tag, input int ring, input int unsigned index);
  bit [31:0] head;
  int unsigned mask;
  mask = (1 << u_host.ring_log2[ring]) - 1;
  for (int n = 0; n < 20000; n++) begin
    u_host.read32(u_host.ring_reg(ring, OMQ_RING_HEAD), head);
    if (((head ^ index) & mask) == 0) return;
    u_host.wait_cycles(50);
  end
  tb_error($sformatf("%s: ring %0d HEAD 0x%0h never reached 0x%0h", tag, ring, head, index));
endtask

function automatic longint unsigned pwr_record_b(input int ring);
  foreach (record_events[i])
  if (record_events[i].ring == ring && record_events[i].b_cycle != 0)
    return record_events[i].b_cycle;
  return 0;
endfunction

function automatic longint unsigned pwr_record_aw(input int ring);
  foreach (record_events[i]) if (record_events[i].ring == ring) return record_events[i].aw_cycle;
  return 0;
endfunction

// ==========================================================================
// Quiet stop
// ==========================================================================

task automatic test_qch_quiet();
  omq_gen_info_t   info;
  qch_resp_t       resp;
  bit              [31:0] data;
  bit              read_done = 1'b0;
  bit              write_done = 1'b0;
  bit              woken = 1'b0;
  longint unsigned stopped_before;
  bring_up(4);
  pwr_require();
  memory_stress(10);

  // A job first, so that the units hold state across the stop and irq is high
  pwr_fresh();
  omq_gen_filter(tb_mem, used, knobs, next_desc(0), info);
  post_job(0, info);
  wait_drain();
  void'(check_jobs("qch_quiet: job before the stop"));
  if (!irq) tb_error("qch_quiet: irq low after a completed job with DONE enabled");

  stopped_before = pwr_stopped_seen();
  pwr_gates_idle("qch_quiet before the request");
  pwr_request("qch_quiet", QCH_ACCEPTED, resp);
  if (resp == QCH_ACCEPTED) begin

    // Register accesses arrive in the stopped state and wait for the exit
    fork
      begin
        u_host.wait_cycles(3000);
        u_host.read32(OMQ_REG_ID, data);
        read_done = 1'b1;
      end
      begin
        u_host.wait_cycles(5000);
        u_host.write32(OMQ_REG_INT_ENABLE, 32'h0f);
        write_done = 1'b1;
      end
      begin
        wait (s_axil_arvalid);
        repeat (2) @(posedge clk);
        woken = qactive;
      end
    join_none
    pwr_hold("qch_quiet", 10_000);
    if (read_done || write_done) tb_error("qch_quiet: an AXI4-Lite transfer completed while stopped");
    if (!woken) tb_error("qch_quiet: qactive low with an AXI4-Lite valid waiting in the stop");
    u_qch.exit();
    wait fork;
    if (!read_done || !write_done)
      tb_error("qch_quiet: AXI4-Lite transfers posted in the stop did not complete after the exit");
    if (data != OMQ_ID_VALUE) tb_error($sformatf("qch_quiet: ID read 0x%08h after the exit", data));
    u_host.expect32(OMQ_REG_INT_ENABLE, 32'h0f, 32'hff);
    u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
`ifdef OMQ_PWR_BUILT
    if (pwr_stopped_seen() - stopped_before < 10_000)
      tb_error($sformatf("qch_quiet: gate checker saw %0d stopped cycles",
                         pwr_stopped_seen() - stopped_before));
`endif
  end

  // A job after the exit
  pwr_fresh();
  clear_done();
  omq_gen_filter(tb_mem, used, knobs, next_desc(1), info);
  post_job(1, info);
  wait_drain();
  void'(check_jobs("qch_quiet: job after the exit"));
  $display("qch_quiet: %0d stopped cycles, %0d accepts", u_qch.stopped_cycles, u_qch.accepts);
endtask

// ==========================================================================
// Requests while writes and reads are in flight
// ==========================================================================

// The same job from reset each time, so that its timing repeats, with a
// request at each cycle offset from 30 cycles before its fourth-last data
// AW to 24 cycles after the B of its completion record
task automatic test_qch_write_sweep();
  omq_gen_info_t   info;
  omq_mem_t        image;
  job_t            job;
  qch_resp_t       resp;
  longint unsigned t_start;
  longint unsigned t_data;
  longint unsigned t_end;
  int unsigned     accepted = 0;
  int unsigned     denied = 0;
  int unsigned     offsets = 0;
  max_cycles = 10_000_000;

  for (int pass = -1; pass < int'(t_end - t_data); pass++) begin
    longint unsigned t_tail;
    longint unsigned t_req;
    longint unsigned rec_aw;
    longint unsigned rec_b;
    string           tag;
    bring_up(4);
    if (pass == -1) pwr_require();
    u_host.max_delay = 0;
    memory_stress(0);
    u_mem.rd_latency = 30;
    u_mem.wr_latency = 40;
    pwr_fresh();
    if (pass == -1) begin
      knobs.sel_pct = 60;
      omq_gen_uniform(tb_mem, used, knobs, next_desc(0), 700, 3, OMQ_TYPE_INT64, 1'b1, 1'b1, info);
      knobs_default();
      image = tb_mem;
    end else begin
      tb_mem = image;
    end
    expect_job(0, "write sweep job", job);
    tag = pass < 0 ? "write sweep reference" : $sformatf("write sweep offset %0d", pass);

    t_tail = cycle;
    fork
      u_host.write_tail(0);
      if (pass >= 0) begin
        repeat (t_data + pass) @(posedge clk);
        t_req = cycle;
        u_qch.request(resp);
      end
    join
    if (pass >= 0) begin
      if (resp == QCH_NONE) tb_error($sformatf("%s: request not answered", tag));
      else if (resp == QCH_ACCEPTED) accepted++;
      else denied++;
    end
    if (pass >= 0 && resp == QCH_ACCEPTED) begin
      pwr_release(resp, 20, tag);
      rec_b = pwr_record_b(0);
      if (rec_b == 0 || rec_b >= pwr_accept_cycle)
        tb_error($sformatf("%s: accepted before the completion record's B", tag));
    end else if (pass >= 0) begin
      pwr_release(resp, $urandom_range(30), tag);
    end
    wait_drain();
    void'(check_jobs(tag));

    rec_aw = pwr_record_aw(0);
    rec_b  = pwr_record_b(0);
    if (rec_aw == 0 || rec_b == 0) begin
      tb_error($sformatf("%s: completion record not seen", tag));
      break;
    end

    // Window from the reference run
    if (pass == -1) begin
      int last = 0;
      foreach (pwr_aw_cycles[i]) if (pwr_aw_cycles[i] < rec_aw) last = i;
      if (last < 4 || pwr_aw_cycles[last-3] < t_tail + 40) begin
        tb_error("write sweep: the reference job wrote fewer than four data bursts");
        break;
      end
      t_data = pwr_aw_cycles[last-3] - t_tail - 30;
      t_end  = rec_b - t_tail + 24;
      $display("write sweep: data AWs from %0d, record AW at %0d and B at %0d after the TAIL write",
               pwr_aw_cycles[0] - t_tail, rec_aw - t_tail, rec_b - t_tail);
      continue;
    end

    // Requests before the record's AW meet a running job, and requests well
    // after its B meet an idle engine
    offsets++;
    if (t_req + 2 < rec_aw && resp != QCH_DENIED)
      tb_error($sformatf("%s: request %s while the job ran", tag, pwr_resp_name(resp)));
    if (t_req > rec_b + 16 && resp != QCH_ACCEPTED)
      tb_error($sformatf("%s: request %s on an idle engine", tag, pwr_resp_name(resp)));
  end
  if (accepted == 0 || denied == 0)
    tb_error($sformatf("write sweep: %0d accepted and %0d denied, both expected", accepted, denied));
  $display("write sweep: %0d offsets, %0d accepted, %0d denied", offsets, accepted, denied);
endtask

// Requests while a job has many reads outstanding, and while an aborted
// job drains its reads
task automatic test_qch_read_flight();
  omq_gen_info_t info;
  job_t          job;
  qch_resp_t     resp;
  bit            seen;
  int unsigned   waited;
  bring_up(4);
  pwr_require();
  check_reads_drained = 1'b1;
  u_mem.rd_latency    = 200;
  memory_stress(5);

  for (int n = 0; n < 2; n++) begin
    pwr_fresh();
    omq_gen_uniform(tb_mem, used, knobs, next_desc(n), 20000, 4, OMQ_TYPE_INT64, 1'b1, 1'b1, info);
    expect_job(n, info.text, job);
    u_host.write_tail(n);
    wait_active(n, seen);
    for (int k = 0; k < 6; k++) begin
      waited = 0;
      while (u_mem.rd_outstanding < 16 && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (u_mem.rd_outstanding == 0) begin
        tb_error($sformatf("read flight %0d: no reads in flight", n));
        break;
      end
      pwr_request($sformatf("read flight %0d request %0d", n, k), QCH_DENIED, resp);
      pwr_release(resp, $urandom_range(100), "read flight");
      u_host.wait_cycles($urandom_range(50, 400));

      // Abort the second job and request while its reads drain
      if (n == 1 && k == 2) begin
        u_host.ring_abort(n);
        if (u_mem.rd_outstanding == 0) tb_error("read flight: reads drained before the request");
        pwr_request("read flight after the abort", QCH_DENIED, resp);
        pwr_release(resp, 10, "read flight after the abort");
        break;
      end
    end
    wait_drain();
    if (n == 1) settle_abort("read flight abort", job, exp_data, exp_mask);
    void'(check_jobs($sformatf("read flight %0d", n)));
    pwr_stop_idle($sformatf("read flight %0d after the job", n), 100);
  end
  $display("read flight: %0d denies, %0d accepts", u_qch.denies, u_qch.accepts);
endtask

// ==========================================================================
// Requests around register accesses, job starts and aborts
// ==========================================================================

// A TAIL write at each offset from -8 to +12 cycles around the request.
// kind 0: RUN set, so the write starts a job. kind 1: RUN clear, so the
// enabled ring holds work. kind 2: the ring is disabled.
task automatic pwr_tail_case(input int kind, input int offset);
  omq_gen_info_t info;
  job_t          job;
  qch_resp_t     resp;
  qch_resp_t     expected;
  string         tag;
  int            ring;
  ring = (offset + 8) % 4;
  tag  = $sformatf("TAIL write kind %0d at %0d", kind, offset);
  bring_up(4, kind == 0);
  u_host.max_delay = 0;
  memory_stress(0);
  u_mem.rd_latency = 20;
  pwr_fresh();
  if (kind == 2) u_host.ring_ctrl(ring, 0, 1'b0);
  omq_gen_uniform(tb_mem, used, knobs, next_desc(ring), omq_gen_range(50, 300), 2, OMQ_TYPE_INT32,
                  1'b0, 1'b1, info);
  expect_job(ring, {tag, ": ", info.text}, job);
  u_host.wait_cycles(10);

  expected = QCH_NONE;
  if (offset <= -8 && kind != 2) expected = QCH_DENIED;
  if (offset >= 12 || kind == 2) expected = QCH_ACCEPTED;
  fork
    begin
      if (offset > 0) repeat (offset) @(posedge clk);
      u_host.write_tail(ring);
    end
  join_none
  if (offset < 0) repeat (-offset) @(posedge clk);
  pwr_request(tag, expected, resp);

  // An accepted request leaves the write waiting until the exit
  if (resp == QCH_ACCEPTED) begin
    pwr_hold(tag, 40);
    u_qch.exit();
  end else if (resp == QCH_DENIED) begin
    u_host.wait_cycles($urandom_range(20));
    u_qch.exit();
  end
  wait fork;

  // Work that stays behind a disabled ring or a clear RUN
  if (kind == 1) begin
    pwr_request({tag, ", work pending"}, QCH_DENIED, resp);
    pwr_release(resp, 5, tag);
    u_host.write32(OMQ_REG_CTRL, 32'h1);
  end
  if (kind == 2) begin
    pwr_request({tag, ", disabled ring holding work"}, QCH_ACCEPTED, resp);
    pwr_release(resp, 20, tag);
    u_host.ring_ctrl(ring, 0, 1'b1);
    u_host.write32(OMQ_REG_CTRL, 32'h1);
  end
  wait_drain();
  void'(check_jobs(tag));
  if (record_events.size() != 1)
    tb_error($sformatf("%s: %0d completion records, expected 1", tag, record_events.size()));
endtask

task automatic test_qch_job_start();
  for (int offset = -8; offset <= 12; offset++) begin
    pwr_tail_case(0, offset);
    if (offset == -8) pwr_require();
  end
  $display("job start: %0d accepts, %0d denies", u_qch.accepts, u_qch.denies);
endtask

task automatic test_qch_tail_write();
  for (int kind = 1; kind <= 2; kind++)
  for (int offset = -8; offset <= 12; offset++) begin
    pwr_tail_case(kind, offset);
    if (kind == 1 && offset == -8) pwr_require();
  end
  $display("TAIL write: %0d accepts, %0d denies", u_qch.accepts, u_qch.denies);
endtask

// A register read and a write of INT_ENABLE at each offset around a
// request on an idle engine: always accepted, the data intact
task automatic test_qch_reg_read();
  bring_up(4);
  pwr_require();
  u_host.max_delay = 0;
  for (int kind = 0; kind < 2; kind++)
  for (int offset = -6; offset <= 12; offset++) begin
    qch_resp_t        resp;
    bit        [31:0] data;
    bit        [31:0] value;
    string            tag;
    tag   = $sformatf("%s at %0d", kind ? "INT_ENABLE write" : "ID read", offset);
    value = $urandom & 32'hff;
    fork
      begin
        if (offset < 0) repeat (-offset) @(posedge clk);
        pwr_request(tag, QCH_ACCEPTED, resp);
        pwr_release(resp, $urandom_range(5, 30), tag);
      end
      begin
        if (offset > 0) repeat (offset) @(posedge clk);
        if (kind) u_host.write32(OMQ_REG_INT_ENABLE, value);
        else u_host.read32(OMQ_REG_ID, data);
      end
    join
    if (kind) u_host.expect32(OMQ_REG_INT_ENABLE, value, 32'hff);
    else if (data != OMQ_ID_VALUE) tb_error($sformatf("%s: ID read 0x%08h", tag, data));
  end
  u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);

  // A job after the sweep
  begin
    omq_gen_info_t info;
    pwr_fresh();
    omq_gen_filter(tb_mem, used, knobs, next_desc(2), info);
    post_job(2, info);
    wait_drain();
    void'(check_jobs("register sweep: job after it"));
  end
  $display("register sweep: %0d accepts, %0d denies", u_qch.accepts, u_qch.denies);
endtask

// An ABORT write at each offset around a request while the ring's job runs
// with a second descriptor behind it. The aborted ring then holds only
// disabled work, so a request after the record is accepted.
task automatic test_qch_abort();
  max_cycles = 10_000_000;
  for (int offset = -8; offset <= 8; offset++) begin
    omq_gen_info_t info;
    job_t          job;
    qch_resp_t     resp;
    bit            seen;
    string         tag;
    int            ring;
    ring = (offset + 8) % 4;
    tag  = $sformatf("abort at %0d", offset);
    bring_up(4);
    if (offset == -8) pwr_require();
    check_reads_drained = 1'b1;
    u_host.max_delay    = 0;
    memory_stress(offset % 2 ? 10 : 0);
    u_mem.rd_latency = 100;
    pwr_fresh();
    omq_gen_uniform(tb_mem, used, knobs, next_desc(ring), 20000, 3, OMQ_TYPE_INT32, 1'b1, 1'b1,
                    info);
    expect_job(ring, info.text, job);
    omq_gen_filter(tb_mem, used, knobs, next_desc(ring), info);
    u_host.ring_tail[ring]++;
    u_host.write_tail(ring);
    wait_active(ring, seen);
    u_host.wait_cycles($urandom_range(100, 1000));
    fork
      begin
        if (offset < 0) repeat (-offset) @(posedge clk);
        pwr_request(tag, QCH_DENIED, resp);
        pwr_release(resp, $urandom_range(20), tag);
      end
      begin
        if (offset > 0) repeat (offset) @(posedge clk);
        u_host.ring_abort(ring);
      end
    join
    pwr_wait_head(tag, ring, job.index + 1);
    u_host.wait_cycles(20);
    u_host.expect32(u_host.ring_reg(ring, OMQ_RING_CTRL), 32'h0, 32'h9);
    settle_abort(tag, job, exp_data, exp_mask);
    void'(check_jobs(tag));
    pwr_stop_idle({tag, ", aborted ring holding a descriptor"}, 30);
    if (record_events.size() != 1)
      tb_error($sformatf("%s: %0d completion records, expected 1", tag, record_events.size()));
  end
endtask

// Ring states with descriptors: an enabled ring with RUN clear denies, a
// disabled ring, a ring of LOG2 0 and a ring whose HEAD and TAIL differ only
// above LOG2 accept
task automatic test_qch_ring_work();
  omq_gen_info_t info;
  qch_resp_t     resp;
  bring_up(4, 1'b0);
  pwr_require();
  pwr_fresh();

  // Enabled ring, RUN clear
  omq_gen_filter(tb_mem, used, knobs, next_desc(1), info);
  u_host.ring_tail[1]++;
  u_host.write_tail(1);
  for (int n = 0; n < 4; n++) begin
    pwr_request("enabled ring with work", QCH_DENIED, resp);
    pwr_release(resp, $urandom_range(40), "enabled ring with work");
  end

  // Disabled by ENABLE and by ABORT
  u_host.ring_ctrl(1, 0, 1'b0);
  pwr_stop_idle("disabled ring with work", 50);
  u_host.ring_ctrl(1, 0, 1'b1);
  pwr_request("enabled again", QCH_DENIED, resp);
  pwr_release(resp, 5, "enabled again");
  u_host.ring_abort(1);
  pwr_stop_idle("aborted ring with work", 50);

  // LOG2 0 never holds work, and TAIL counts only below LOG2
  u_host.write32(u_host.ring_reg(2, OMQ_RING_CTRL), 32'h0);
  u_host.write32(u_host.ring_reg(2, OMQ_RING_SIZE), 32'h0);
  u_host.write32(u_host.ring_reg(2, OMQ_RING_HEAD), 32'h0);
  u_host.write32(u_host.ring_reg(2, OMQ_RING_CTRL), 32'h1);
  u_host.write32(u_host.ring_reg(2, OMQ_RING_TAIL), 32'h5);
  pwr_stop_idle("ring of LOG2 0 with TAIL 5", 50);
  u_host.write32(u_host.ring_reg(3, OMQ_RING_TAIL), 32'h10);
  pwr_stop_idle("ring of LOG2 4 with TAIL 16 over HEAD 0", 50);
  u_host.write32(u_host.ring_reg(2, OMQ_RING_CTRL), 32'h0);
  u_host.write32(u_host.ring_reg(3, OMQ_RING_CTRL), 32'h0);

  // The enabled ring's job still runs once RUN is set
  pwr_fresh();
  omq_gen_filter(tb_mem, used, knobs, next_desc(0), info);
  post_job(0, info);
  pwr_request("enabled ring with work, RUN clear", QCH_DENIED, resp);
  pwr_release(resp, 5, "enabled ring with work, RUN clear");
  u_host.write32(OMQ_REG_CTRL, 32'h1);
  pwr_wait_head("ring work", 0, u_host.ring_tail[0]);
  u_host.wait_cycles(20);
  void'(check_jobs("ring work: job after RUN"));
  pwr_stop_idle("ring work: idle after the job", 50);
endtask

// The two halves of a register write apart: AW at each offset from 6
// cycles before to 6 after the request, and W 1 to 5 cycles after it, or W
// first and AW after it. The engine is idle, so each request is accepted,
// and INT_ENABLE holds the value once the write completes.
task automatic test_qch_half_write();
  int unsigned accepted = 0;
  int unsigned denied = 0;
  bring_up(4);
  pwr_require();
  u_host.max_delay = 0;
  for (int order = 0; order < 2; order++)
  for (int offset = -6; offset <= 6; offset++)
  for (int lag = 1; lag <= 5; lag++) begin
    qch_resp_t        resp;
    bit        [31:0] value;
    string            tag;
    tag   = $sformatf("%s first at %0d, other half %0d later", order ? "W" : "AW", offset, lag);
    value = $urandom & 32'hff;
    u_host.aw_lag = offset + 6 + (order ? lag : 0);
    u_host.w_lag  = offset + 6 + (order ? 0 : lag);
    fork
      u_host.write32(OMQ_REG_INT_ENABLE, value);
      begin
        repeat (6) @(posedge clk);
        pwr_request(tag, QCH_ACCEPTED, resp);
        if (resp == QCH_ACCEPTED) accepted++;
        if (resp == QCH_DENIED) denied++;
        pwr_release(resp, $urandom_range(1, 10), tag);
      end
    join
    u_host.aw_lag = 0;
    u_host.w_lag  = 0;
    u_host.expect32(OMQ_REG_INT_ENABLE, value, 32'hff);
  end
  u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
  pwr_stop_idle("half writes: idle after them", 20);
  $display("half writes: %0d accepted, %0d denied", accepted, denied);
endtask

// A register read whose R the host holds off for 5,000 cycles. The request
// waits through the transfer and is denied once the wait count runs out.
task automatic test_qch_lite_stall();
  qch_resp_t resp;
  bit [31:0] data;
  bring_up(4);
  pwr_require();
  u_qch.timeout = 10_000;
  u_host.r_hold = 5000;
  fork
    u_host.read32(OMQ_REG_ID, data);
    begin
      wait (s_axil_rvalid);
      repeat (10) @(posedge clk);
      pwr_request("R held off", QCH_DENIED, resp);
      if (resp == QCH_DENIED && u_qch.last_wait < 4095)
        tb_error($sformatf("R held off: denied after %0d cycles, before the wait count ran out",
                           u_qch.last_wait));
      pwr_release(resp, 10, "R held off");
    end
  join
  u_host.r_hold = 0;
  if (data != OMQ_ID_VALUE) tb_error($sformatf("R held off: ID read 0x%08h", data));
  $display("R held off: answered after %0d cycles", u_qch.last_wait);
  pwr_stop_idle("R held off: idle after the read", 20);
endtask

// ==========================================================================
// Clock gates per job type
// ==========================================================================

// One job at a time from an idle engine, with the gate checker judging the
// enables of the job, then a stop on the idle engine
task automatic pwr_job_alone(input string tag, input int ring);
  int configured;
  configured = pwr_jobs_configured();
  u_host.write_tail(ring);
  grp_drain(tag, 8_000_000);
  void'(check_jobs(tag));
`ifdef OMQ_PWR_BUILT
  if (jobs[jobs.size()-1].status == OMQ_ST_OK && pwr_jobs_configured() != configured + 1)
    tb_error($sformatf("%s: gate checker saw %0d configured jobs, expected 1", tag,
                       pwr_jobs_configured() - configured));
`endif
  pwr_stop_idle({tag, ": idle after the job"}, 30);
  pwr_fresh();
endtask

task automatic test_pwr_jobs(input string name);
  omq_gen_info_t       info;
  omq_gen_join_spec_t  spec;
  omq_gen_part_knobs_t pk;
  max_cycles = 40_000_000;
  bring_up(4);
  pwr_require();
  check_reads_drained = 1'b1;
  memory_stress(10);
  u_mem.rd_latency = 80;
  knobs.string_pct = 0;
  pwr_fresh();
  for (int n = 0; n < 3; n++) begin
    string tag;
    int    ring;
    ring = n % 4;
    tag  = $sformatf("%s job %0d", name, n);
    case (name)
      "pwr_filter": omq_gen_filter(tb_mem, used, knobs, next_desc(ring), info);
      "pwr_join":   omq_gen_join(tb_mem, used, knobs, next_desc(ring), n % 4, n % 2, info);
      "pwr_groupby": omq_gen_groupby(tb_mem, used, knobs, next_desc(ring), info);
      "pwr_sort":   omq_gen_sort(tb_mem, used, knobs, next_desc(ring), info);
      default: begin
        omq_gen_join_plain_spec(2000, 1500, 1 + n % 2, OMQ_TYPE_INT64, n % 4, spec);
        pk = omq_gen_part_default(1500);
        omq_gen_part_join(tb_mem, used, knobs, next_desc(ring), spec, pk, 1'b1, info);
        omq_gen_poison(tb_mem, info.out_addr, omq_ref_join_width(spec.jtype) * longint'(info.selected));
      end
    endcase
    post_job(ring, info, 1'b0);
    pwr_job_alone(tag, ring);
  end
endtask

// ==========================================================================
// Reset in the stopped state
// ==========================================================================

// Reset while stopped, with QREQn held low (stays stopped) or raised in
// reset (leaves for run), and an access in the first cycle after release
task automatic test_qch_reset(input bit release_high);
  omq_gen_info_t info;
  qch_resp_t     resp;
  bit            [31:0] data;
  bit            done = 1'b0;
  string         tag;
  tag = release_high ? "reset in stop, QREQn high" : "reset in stop, QREQn low";
  bring_up(4);
  pwr_require();
  for (int n = 0; n < 3; n++) begin
    pwr_fresh();
    omq_gen_filter(tb_mem, used, knobs, next_desc(n), info);
    post_job(n, info);
    wait_drain();
    void'(check_jobs($sformatf("%s: job before reset %0d", tag, n)));
    pwr_gates_idle(tag);
    pwr_request(tag, QCH_ACCEPTED, resp);
    if (resp != QCH_ACCEPTED) break;
    pwr_hold(tag, $urandom_range(5, 50));

    // Reset, QREQn raised inside it or held low
    rst_n <= 1'b0;
    u_host.wait_cycles($urandom_range(2, 10));
    if (release_high) u_qch.qreqn <= 1'b1;
    u_host.wait_cycles(3);
    u_host.max_delay = 0;
    done = 1'b0;
    rst_n <= 1'b1;
    fork
      begin
        if (n == 1) u_host.write32(OMQ_REG_INT_ENABLE, 32'h3c);
        else u_host.read32(n == 0 ? OMQ_REG_ID : OMQ_REG_VERSION, data);
        done = 1'b1;
      end
    join_none
    if (!release_high) begin
      pwr_hold(tag, 60);
      if (done) tb_error($sformatf("%s: access completed before the exit", tag));
      u_qch.qreqn <= 1'b1;
    end
    repeat (200) begin
      if (done) break;
      @(posedge clk);
    end
    if (!done) tb_error($sformatf("%s: access after reset not completed", tag));
    wait fork;
    if (n == 0 && data != OMQ_ID_VALUE) tb_error($sformatf("%s: ID read 0x%08h", tag, data));
    if (n == 2 && data != OMQ_VERSION_VALUE)
      tb_error($sformatf("%s: VERSION read 0x%08h", tag, data));
    if (n == 1) u_host.expect32(OMQ_REG_INT_ENABLE, 32'h3c);
    else u_host.expect32(OMQ_REG_INT_ENABLE, 32'h0);
    u_host.expect32(OMQ_REG_CTRL, 32'h0);
    u_host.expect32(OMQ_REG_INT_STATUS, 32'h0);
    u_host.expect32(u_host.ring_reg(n, OMQ_RING_TAIL), 32'h0);
    u_host.max_delay = 3;

    // Rings again, and a job
    for (int r = 0; r < 4; r++) u_host.ring_setup(r, ring_base_addr(r), 4, ring_cmpl_addr(r));
    u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
    u_host.write32(OMQ_REG_CTRL, 32'h1);
    pwr_fresh();
    omq_gen_filter(tb_mem, used, knobs, next_desc((n + 1) % 4), info);
    post_job((n + 1) % 4, info);
    wait_drain();
    void'(check_jobs($sformatf("%s: job after reset %0d", tag, n)));
  end
endtask

// ==========================================================================
// Test selection
// ==========================================================================

function automatic bit pwr_test_known(input string name);
  case (name)
    "qch_quiet", "qch_write_sweep", "qch_read_flight", "qch_job_start", "qch_tail_write",
    "qch_reg_read", "qch_abort", "qch_ring_work", "qch_reset_low", "qch_reset_high",
    "qch_half_write", "qch_lite_stall",
    "pwr_filter", "pwr_join", "pwr_groupby", "pwr_sort", "pwr_join_part":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic test_pwr_named(input string name);
  case (name)
    "qch_quiet":       test_qch_quiet();
    "qch_write_sweep": test_qch_write_sweep();
    "qch_read_flight": test_qch_read_flight();
    "qch_job_start":   test_qch_job_start();
    "qch_tail_write":  test_qch_tail_write();
    "qch_reg_read":    test_qch_reg_read();
    "qch_abort":       test_qch_abort();
    "qch_ring_work":   test_qch_ring_work();
    "qch_reset_low":   test_qch_reset(1'b0);
    "qch_reset_high":  test_qch_reset(1'b1);
    "qch_half_write":  test_qch_half_write();
    "qch_lite_stall":  test_qch_lite_stall();
    default:           test_pwr_jobs(name);
  endcase
endtask
