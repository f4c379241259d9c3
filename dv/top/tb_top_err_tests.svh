// ============================================================================
// tb_top_err_tests.svh : phase ends after aborts and write errors
// ============================================================================

// ==========================================================================
// Monitors
// ==========================================================================

localparam bit [3:0] ERR_SEQ_MODE = 4'd2;
localparam bit [3:0] ERR_SEQ_START = 4'd3;

longint unsigned       err_out_lo;
longint unsigned       err_out_hi;
longint unsigned       err_aw_cycle;
longint unsigned       err_abort_cycle;
bit              [3:0] err_abort_state;

// First AW of the second pass into the watched output region, and the
// sequencer state in the cycle an abort is first seen
always @(posedge clk) begin
  if (bfm_rst_n) begin
    if (err_aw_cycle == 0 && err_out_hi != 0 && u_dut.u_cmd.cmd_phase_spill_o &&
        m_axi_awvalid && m_axi_awready && m_axi_awaddr >= err_out_lo &&
        m_axi_awaddr < err_out_hi)
      err_aw_cycle = cycle;
    if (err_abort_cycle == 0 && u_dut.u_cmd.u_seq.seq_abort_hit &&
        !u_dut.u_cmd.u_seq.seq_abort_q) begin
      err_abort_cycle = cycle;
      err_abort_state = u_dut.u_cmd.u_seq.seq_state_q;
    end
  end
end

// ==========================================================================
// Common sequences
// ==========================================================================

// Wait until a ring has run its posted jobs. A ring still busy at the limit
// is reported and aborted, so that the rest of the test still runs.
task automatic err_wait(input string tag, input int ring, input longint unsigned limit);
  longint unsigned        start;
  bit              [31:0] head;
  bit              [31:0] status;
  bit                     done;
  start = cycle;
  do begin
    u_host.read32(u_host.ring_reg(ring, OMQ_RING_HEAD), head);
    done = ((head ^ u_host.ring_tail[ring]) & ((1 << u_host.ring_log2[ring]) - 1)) == 0;
    if (!done) u_host.wait_cycles(50);
  end while (!done && cycle - start < limit);
  if (!done) begin
    u_host.read32(OMQ_REG_STATUS, status);
    tb_error($sformatf(
             "%s: ring %0d still busy %0d cycles after its tail write, STATUS 0x%0h",
             tag,
             ring,
             limit,
             status
             ));
    u_host.ring_abort(ring);
    wait_drain(200_000);
    u_host.ring_ctrl(ring, 0, 1'b1);
  end
  u_host.wait_cycles(20);
endtask

function automatic byte unsigned err_status(input bit [1:0] resp);
  return resp == 2'b11 ? OMQ_ST_WRITE_DECERR : OMQ_ST_WRITE_SLVERR;
endfunction

// Post a job whose record must carry a write error, run it and check it
task automatic err_run_fault(input omq_gen_info_t info, input longint unsigned addr,
                             input longint unsigned bytes, input bit [1:0] resp, input string tag,
                             input longint unsigned limit);
  expect_clear();
  jobs.delete();
  err_clear();
  err_add(addr, bytes, resp, 1'b1);
  part_post_fault(0, info, err_status(resp), $sformatf("%s, error at 0x%0h", tag, addr));
  u_host.write_tail(0);
  err_wait(tag, 0, limit);
  void'(check_jobs(tag));
  if (record_events.size() != 1)
    tb_error($sformatf("%s: %0d completion records, expected 1", tag, record_events.size()));
  err_clear();
endtask

// Run a job already generated on ring 0 and check it against the model
task automatic err_run_clean(input omq_gen_info_t info, input string tag,
                             input longint unsigned limit);
  expect_clear();
  jobs.delete();
  post_job(0, info, 1'b0);
  u_host.write_tail(0);
  err_wait(tag, 0, limit);
  void'(check_jobs(tag));
  if (record_events.size() != 1)
    tb_error($sformatf("%s: %0d completion records, expected 1", tag, record_events.size()));
endtask

// Small INT64 inner join whose output fits one 128-byte block
task automatic err_small_join(output omq_gen_info_t info);
  longint unsigned keys [ $];
  bit              taken[longint unsigned];
  longint unsigned build[];
  longint unsigned probe[];
  distinct_keys(omq_gen_range(2, 8), keys, taken);
  build = new[keys.size()];
  probe = new[keys.size() + 4];
  foreach (build[i]) build[i] = keys[i];
  foreach (probe[i]) probe[i] = i < keys.size() ? keys[i] : fresh_key(taken);
  probe.shuffle();
  omq_gen_join_int64(tb_mem, used, knobs, next_desc(0), OMQ_JOIN_INNER, build, probe, info);
endtask

// ==========================================================================
// Abort between the partition phases of a join
// ==========================================================================

// A partitioned left outer join aborted a set number of cycles after the
// first AW of its second pass into its output region, then an unpartitioned
// left outer join on the same ring without a reset
task automatic test_err_part_abort();
  int unsigned         delays      [$];
  int unsigned         between = 0;
  omq_gen_join_spec_t  spec;
  omq_gen_part_knobs_t pk;
  omq_gen_info_t       info;
  max_cycles = 40_000_000;
  bring_up(4);
  check_reads_drained = 1'b1;
  u_host.max_delay    = 0;
  u_mem.rd_latency    = 20;
  u_mem.wr_latency    = 6;
  for (int d = 0; d <= 20; d++) delays.push_back(d);
  for (int d = 100; d <= 120; d++) delays.push_back(d);
  for (int k = 0; k < 4; k++) delays.push_back($urandom_range(21, 400));

  foreach (delays[n]) begin
    job_t        job;
    job_t        next;
    string       tag;
    int unsigned waited;
    tag = $sformatf("abort %0d cycles after the first output AW", delays[n]);
    expect_clear();
    mem_clear_data();
    jobs.delete();

    // Partitioned left outer join, FLAGS 0x05
    omq_gen_join_plain_spec(500, 700, 1, OMQ_TYPE_INT64, OMQ_JOIN_LEFT, spec);
    pk         = omq_gen_part_default(300);
    pk.hit_pct = 50;
    omq_gen_part_join(tb_mem, used, knobs, next_desc(0), spec, pk, 1'b1, info);
    omq_gen_set_desc(tb_mem, info, OMQ_DESC_FLAGS, 1, 8'h05);
    omq_gen_poison(tb_mem, info.out_addr, omq_ref_join_width(spec.jtype) * longint'(info.selected));
    err_out_lo      = info.out_addr;
    err_out_hi      = info.out_addr + omq_ref_join_width(spec.jtype) * longint'(info.selected);
    err_aw_cycle    = 0;
    err_abort_cycle = 0;
    err_abort_state = 0;
    expect_job(0, info.text, job);
    u_host.write_tail(0);

    waited = 0;
    while (err_aw_cycle == 0 && waited < 2_000_000) begin
      @(posedge clk);
      waited++;
    end
    if (err_aw_cycle == 0) tb_error($sformatf("%s: no output AW in the second pass", tag));
    while (cycle < err_aw_cycle + delays[n]) @(posedge clk);
    u_host.ring_abort(0);
    err_wait(tag, 0, 300_000);
    err_out_hi = 0;
    if (part_status_seen(job) != OMQ_ST_ABORTED)
      tb_error($sformatf("%s: status 0x%02h, expected ABORTED", tag, part_status_seen(job)));
    settle_abort(tag, job, exp_data, exp_mask);
    if (err_abort_state == ERR_SEQ_MODE || err_abort_state == ERR_SEQ_START) between++;
    $display("%s: abort seen at cycle %0d in sequencer state %0d", tag, err_abort_cycle,
             err_abort_state);

    // Unpartitioned left outer join, FLAGS 0x01, on the same ring
    u_host.ring_ctrl(0, 0, 1'b1);
    omq_gen_join_plain_spec(200, 300, 1, OMQ_TYPE_INT64, OMQ_JOIN_LEFT, spec);
    pk         = omq_gen_part_default(150);
    pk.hit_pct = 50;
    omq_gen_part_join(tb_mem, used, knobs, next_desc(0), spec, pk, 1'b0, info);
    omq_gen_set_desc(tb_mem, info, OMQ_DESC_FLAGS, 1, 8'h01);
    omq_gen_poison(tb_mem, info.out_addr, omq_ref_join_width(spec.jtype) * longint'(info.selected));
    expect_job(0, info.text, next);
    u_host.write_tail(0);
    err_wait({tag, ", next join"}, 0, 300_000);
    void'(check_jobs(tag));
    if (record_events.size() != 2)
      tb_error($sformatf("%s: %0d completion records, expected 2", tag, record_events.size()));
  end
  $display("abort between partition phases: %0d of %0d aborts seen in S_MODE or S_START", between,
           delays.size());
  if (between == 0) tb_error("no abort landed between two phases");
endtask

// ==========================================================================
// Write error on the last write of a job
// ==========================================================================

// SLVERR, DECERR and EXOKAY on the only write of a one-row FILTER, on the
// last burst of a selection vector and of a projected column, and on the
// only write of a SORT, a one-group GROUPBY and a small JOIN. A job of the
// same kind follows on the same ring. Last, EXOKAY on a completion record.
task automatic test_err_write_last();
  bit              [1:0] resp_codes                 [3] = '{2'b10, 2'b11, 2'b01};
  omq_gen_info_t         info;
  job_t                  job;
  longint unsigned       record_addr;
  bit              [7:0] code = OMQ_ST_WRITE_SLVERR;
  bit                    seen;
  max_cycles = 20_000_000;
  bring_up(4);
  check_reads_drained = 1'b1;
  knobs.max_rows      = 1500;
  for (int n = 0; n < 24; n++) begin
    int unsigned              kind;
    bit                 [1:0] resp;
    omq_gen_spec_t            fspec;
    omq_gen_sort_spec_t       sspec;
    omq_gen_grp_spec_t        gspec;
    longint unsigned          addr;
    string                    tag;
    kind = n % 6;
    resp = resp_codes[(n/6)%3];
    memory_stress(n < 18 ? 0 : 10);
    expect_clear();
    mem_clear_data();
    jobs.delete();
    case (kind)
      0: begin
        omq_gen_plain_spec(1, 1, OMQ_TYPE_INT64, 1'b0, 1'b0, fspec);
        fspec.leaf_op[0]   = OMQ_CMP_NOT_NULL;
        fspec.const_set[0] = 1'b1;
        omq_gen_build(tb_mem, used, knobs, next_desc(0), fspec, info);
        if (info.selected != 1) tb_error("the one-row FILTER does not select its row");
        addr = info.out_addr;
        tag  = "FILTER, only write";
      end
      1: begin
        omq_gen_plain_spec(omq_gen_range(300, 1200), 2, OMQ_TYPE_INT32, 1'b0, 1'b0, fspec);
        fspec.sel_pct = 50;
        omq_gen_build(tb_mem, used, knobs, next_desc(0), fspec, info);
        addr = info.out_addr + ((4 * longint'(info.selected) - 1) & ~64'h7f);
        tag  = "FILTER, last burst of the selection vector";
      end
      2: begin
        omq_gen_plain_spec(omq_gen_range(300, 1200), 1, OMQ_TYPE_INT64, 1'b0, 1'b1, fspec);
        fspec.sel_pct = 50;
        omq_gen_build(tb_mem, used, knobs, next_desc(0), fspec, info);
        addr = info.out_values_addr[0] + ((8 * longint'(info.selected) - 1) & ~64'h7f);
        tag  = "FILTER, last burst of a projected column";
      end
      3: begin
        omq_gen_sort_plain_spec(omq_gen_range(1, 32), 1, OMQ_TYPE_INT64, sspec);
        omq_gen_sort_job(tb_mem, used, knobs, next_desc(0), sspec, info);
        addr = info.out_addr;
        tag  = "SORT, only write";
      end
      4: begin
        omq_gen_grp_plain_spec(omq_gen_range(1, 500), 1, OMQ_TYPE_INT64, 1, gspec);
        grp_aggs(gspec);
        omq_gen_grp_job(tb_mem, used, knobs, next_desc(0), gspec, info);
        addr = info.out_addr;
        tag  = "one-group GROUPBY, only write";
      end
      default: begin
        err_small_join(info);
        addr = info.out_addr;
        tag  = "small JOIN, only write";
      end
    endcase
    if (info.selected == 0) tb_error($sformatf("%s: the job writes no output", tag));
    tag = $sformatf("%s, BRESP %02b", tag, resp);
    err_run_fault(info, addr & ~64'h7f, 128, resp, tag, 100_000);

    // Clean job of the same kind on the same ring
    case (kind)
      0, 1, 2: omq_gen_filter(tb_mem, used, knobs, next_desc(0), info);
      3: begin
        omq_gen_sort_plain_spec(omq_gen_range(1, 1500), 1, OMQ_TYPE_INT64, sspec);
        omq_gen_sort_job(tb_mem, used, knobs, next_desc(0), sspec, info);
      end
      4: begin
        omq_gen_grp_plain_spec(omq_gen_range(1, 1500), 1, OMQ_TYPE_INT64, omq_gen_range(1, 200),
                               gspec);
        grp_aggs(gspec);
        omq_gen_grp_job(tb_mem, used, knobs, next_desc(0), gspec, info);
      end
      default: err_small_join(info);
    endcase
    err_run_clean(info, {tag, ", next job"}, 100_000);
  end

  // EXOKAY on the record write
  memory_stress(0);
  expect_clear();
  mem_clear_data();
  jobs.delete();
  err_clear();
  clear_done();
  omq_gen_uniform(tb_mem, used, knobs, next_desc(0), omq_gen_range(10, 300), 1, OMQ_TYPE_INT64,
                  1'b0, 1'b1, info);
  expect_job(0, info.text, job);
  record_addr = u_host.ring_cmpl[0] + 32 * job.slot;
  err_add(record_addr, 32, 2'b01, 1'b1);
  exp_data.delete(record_addr >> 5);
  exp_mask.delete(record_addr >> 5);
  dontcare.push_back('{record_addr, 32});
  u_host.write_tail(0);
  u_host.wait_irq(200_000, seen);
  if (!seen) tb_error("no interrupt after a record write answered with EXOKAY");
  u_host.wait_cycles(50);
  u_host.expect32(u_host.ring_reg(0, OMQ_RING_ERR), {1'b1, 7'd0, code, 16'(job.slot)});
  u_host.expect32(OMQ_REG_INT_STATUS, 32'h10, 32'hff);
  u_host.expect32(u_host.ring_reg(0, OMQ_RING_HEAD), job.slot, 32'hffff);
  void'(check_jobs("record write answered with EXOKAY"));
  err_clear();
endtask

// ==========================================================================
// Write error in a partitioned join
// ==========================================================================

// Build and probe keys of a 300 by 300 join, with the rows of every
// partition on each side given by count0 and count1. Half the probe rows of
// a partition hit its build keys.
task automatic err_part_keys(ref int unsigned count0[64], ref int unsigned count1[64],
                             ref longint unsigned build[], ref longint unsigned probe[]);
  longint unsigned own  [$];
  longint unsigned bkeys[$];
  longint unsigned pkeys[$];
  bit              taken[longint unsigned];
  for (int p = 0; p < 64; p++) begin
    own.delete();
    omq_gen_part_keys(p, count0[p], own, taken);
    foreach (own[i]) bkeys.push_back(own[i]);
    for (int i = 0; i < count1[p]; i++) begin
      if (own.size() > 0 && i % 2 == 0) pkeys.push_back(own[$urandom%own.size()]);
      else omq_gen_part_keys(p, 1, pkeys, taken);
    end
  end
  build = new[bkeys.size()];
  probe = new[pkeys.size()];
  foreach (build[i]) build[i] = bkeys[i];
  foreach (probe[i]) probe[i] = pkeys[i];
  build.shuffle();
  probe.shuffle();
endtask

// Rows a side over the 64 partitions, with one to three rows in target
function automatic void err_part_counts(input int unsigned target, input int unsigned rows,
                                        ref int unsigned count[64]);
  int unsigned rest;
  int unsigned k = 0;
  count[target] = omq_gen_range(1, 3);
  rest          = rows - count[target];
  for (int p = 0; p < 64; p++) begin
    if (p == target) continue;
    count[p] = rest / 63 + (k < rest % 63 ? 1 : 0);
    k++;
  end
endfunction

// Block address of a partition's region on a side (Microarchitecture,
// section 8.6.2)
function automatic longint unsigned err_region(
    input longint unsigned scratch, input int unsigned side, input int unsigned part,
    ref int unsigned count0[64], ref int unsigned count1[64]);
  longint unsigned addr = scratch;
  for (int p = 0; p < 64; p++) begin
    if (side == 0 && p == part) return addr;
    addr += (32 * longint'(count0[p]) + 127) & ~64'h7f;
  end
  for (int p = 0; p < part; p++) addr += (32 * longint'(count1[p]) + 127) & ~64'h7f;
  return addr;
endfunction

// SLVERR and DECERR on the first output burst of the second pass and on a
// SCATTER burst that is the only write of its partition, each job followed
// by a join on the same ring
task automatic test_err_part_write();
  max_cycles = 40_000_000;
  bring_up(4);
  check_reads_drained = 1'b1;
  u_mem.rd_latency    = 40;
  for (int n = 0; n < 12; n++) begin
    bit              [1:0] resp;
    int unsigned           jtype;
    int unsigned           count0  [64];
    int unsigned           count1  [64];
    int unsigned           side;
    int unsigned           target;
    longint unsigned       build   [];
    longint unsigned       probe   [];
    bit                    build_ok[];
    bit                    probe_ok[];
    longint unsigned       scratch;
    longint unsigned       addr;
    omq_gen_info_t         info;
    string                 tag;
    resp   = n % 2 ? 2'b11 : 2'b10;
    jtype  = n % 4;
    side   = (n / 2) % 2;
    target = n % 3 == 0 ? 63 : $urandom_range(63);
    memory_stress(n % 3 == 2 ? 10 : 0);
    expect_clear();
    mem_clear_data();
    jobs.delete();
    err_part_counts(target, 300, count0);
    err_part_counts(target, 300, count1);
    err_part_keys(count0, count1, build, probe);
    part_all_valid(build.size(), build_ok);
    part_all_valid(probe.size(), probe_ok);
    omq_gen_part_join_int64(tb_mem, used, knobs, next_desc(0), jtype, 1'b1, build, build_ok, probe,
                            probe_ok, info);
    scratch = omq_mem_rd(tb_mem, info.desc_addr + OMQ_DESC_SCR_ADDR, 8);
    if (n < 6) begin
      addr = info.out_addr;
      tag  = $sformatf("partitioned join type %0d, first output burst", jtype);
    end else begin
      addr = err_region(scratch, side, target, count0, count1);
      tag = $sformatf(
          "partitioned join type %0d, only SCATTER burst of side %0d partition %0d",
          jtype,
          side,
          target
      );
    end
    tag = $sformatf("%s %s", tag, resp == 2'b11 ? "DECERR" : "SLVERR");
    err_run_fault(info, addr, 128, resp, tag, 300_000);

    err_small_join(info);
    err_run_clean(info, {tag, ", next job"}, 100_000);
  end
endtask

// ==========================================================================
// Test selection
// ==========================================================================

function automatic bit err_test_known(input string name);
  case (name)
    "err_part_abort", "err_write_last", "err_part_write": return 1'b1;
    default:                                              return 1'b0;
  endcase
endfunction

task automatic test_err_named(input string name);
  case (name)
    "err_part_abort": test_err_part_abort();
    "err_write_last": test_err_write_last();
    default:          test_err_part_write();
  endcase
endtask
