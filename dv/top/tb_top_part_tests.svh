// ============================================================================
// tb_top_part_tests.svh : top-level partitioned JOIN and GROUPBY tests
// ============================================================================

// ==========================================================================
// Phase, error and traffic monitors
// ==========================================================================

longint unsigned part_hist_start;
longint unsigned part_agg_rows;
longint unsigned part_trig_cycle;
longint unsigned part_trig_rows;
longint unsigned part_scatter_start [2];
longint unsigned part_scatter_end   [2];
longint unsigned part_scatter_beats [2];
bit              part_in_scatter;
bit              part_scatter_side;
longint unsigned part_ovf_cycle;
longint unsigned part_rderr_cycle;
bit [7:0]        part_rderr_code;
longint unsigned part_flush_cycle;
longint unsigned part_desc;
longint unsigned part_desc_ar;
longint unsigned part_err_block;
bit              part_err_once;
bit              part_mutated;
int unsigned     part_spill_starts;
longint unsigned part_lite_w;

wire             part_start = u_dut.u_cmd.cmd_phase_start_o;
wire [OMQ_MODE_W-1:0] part_mode = u_dut.u_cmd.cmd_phase_mode_o;

function automatic void part_watch(input longint unsigned desc_addr);
  part_hist_start   = 0;
  part_agg_rows     = 0;
  part_trig_cycle   = 0;
  part_in_scatter   = 1'b0;
  part_scatter_side = 1'b0;
  part_ovf_cycle    = 0;
  part_rderr_cycle  = 0;
  part_rderr_code   = 0;
  part_flush_cycle  = 0;
  part_desc         = desc_addr;
  part_desc_ar      = 0;
  part_spill_starts = 0;
  for (int s = 0; s < 2; s++) begin
    part_scatter_start[s] = 0;
    part_scatter_end[s]   = 0;
    part_scatter_beats[s] = 0;
  end
endfunction

always @(posedge clk) begin
  if (bfm_rst_n) begin

    // Phase starts
    if (part_start) begin
      if (part_in_scatter) part_scatter_end[part_scatter_side] = cycle;
      part_in_scatter = part_mode == OMQ_MODE_SCATTER;
      if (part_in_scatter) begin
        part_scatter_side                     = u_dut.u_cmd.cmd_phase_side_o;
        part_scatter_start[part_scatter_side] = cycle;
      end
      if (part_mode == OMQ_MODE_HISTOGRAM && part_hist_start == 0) part_hist_start = cycle;
      if (u_dut.u_cmd.cmd_phase_spill_o) part_spill_starts++;
    end
    if (part_in_scatter && m_axi_wvalid && m_axi_wready) part_scatter_beats[part_scatter_side]++;

    // Rows into omq_agg in the first AGGREGATE, and the cycle in which they
    // reach part_trig_rows
    if (part_mode == OMQ_MODE_AGGREGATE && !u_dut.u_cmd.cmd_phase_spill_o &&
        u_dut.u_agg.hsh_key_valid_i && u_dut.u_agg.agg_key_ready_o) begin
      part_agg_rows += $countones(u_dut.u_agg.hsh_key_lanes_i);
      if (part_trig_cycle == 0 && part_trig_rows != 0 && part_agg_rows >= part_trig_rows)
        part_trig_cycle = cycle;
    end

    // First errors seen by omq_cmd and the first flush after them
    if (u_dut.u_cmd.unit_err_i[OMQ_UNIT_AGG] && part_ovf_cycle == 0 &&
        u_dut.u_cmd.unit_err_code_i[8*OMQ_UNIT_AGG+:8] == OMQ_ST_PART_OVERFLOW)
      part_ovf_cycle = cycle;
    if (u_dut.u_cmd.unit_err_i[OMQ_UNIT_RD] && part_rderr_cycle == 0) begin
      part_rderr_cycle = cycle;
      part_rderr_code  = u_dut.u_cmd.unit_err_code_i[8*OMQ_UNIT_RD+:8];
    end
    if (u_dut.u_cmd.cmd_phase_flush_o) begin
      if (part_in_scatter) begin
        part_scatter_end[part_scatter_side] = cycle;
        part_in_scatter                     = 1'b0;
      end
      if (part_flush_cycle == 0) part_flush_cycle = cycle;
    end

    if (s_axil_wvalid && s_axil_wready) part_lite_w = cycle;

    // Descriptor read, and a read fault that hits one burst only once
    if (m_axi_arvalid && m_axi_arready) begin
      if (part_desc_ar == 0 && m_axi_araddr == (part_desc & ~64'h1f)) part_desc_ar = cycle;
      if (part_err_once && (m_axi_araddr & ~64'h7f) == part_err_block) part_err_once = 1'b0;
    end
  end
end

// The fault region of a one-time read error goes once its first AR has
// taken the error, so that the input read again after a restart is clean
always @(negedge clk) if (!part_err_once && part_err_block != 0) begin
  err_clear();
  part_err_block = 0;
end

function automatic void part_read_error_once(input longint unsigned addr);
  part_err_block = addr & ~64'h7f;
  part_err_once  = 1'b1;
  err_add(part_err_block, 128, 2'b10, 1'b0);
endfunction

// ==========================================================================
// Common sequences
// ==========================================================================

task automatic part_bring_up(input int unsigned log2 = 4);
  bit [31:0] caps;
  bring_up(log2);
  u_host.read32(OMQ_REG_CAPS, caps);
  if (!caps[OMQ_CAPS_PARTITION])
    tb_error($sformatf("CAPS reads 0x%08h: partitioning is not in this build", caps));
  check_reads_drained = 1'b1;
  memory_stress(10);
  u_mem.rd_latency = 200;
  part_err_block   = 0;
endtask

function automatic void part_expect(input omq_gen_info_t info, input byte unsigned status,
                                    input string tag);
  if (info.intended != status)
    tb_error($sformatf("%s: generator aimed at status %02h, not %02h (%s)", tag, info.intended,
                       status, info.text));
endfunction

// With +MUTATE the first output byte of the first JOIN or GROUPBY job with
// records is changed in the expectation, or else the STATUS of the first
// record, so that a run shows the checks catch it
function automatic void part_mutate();
  if (part_mutated || !$test$plusargs("MUTATE")) return;
  foreach (jobs[i]) begin
    omq_desc_t       desc;
    omq_job_t        job;
    longint unsigned key;
    omq_ref_load(tb_mem, jobs[i].desc_addr, desc, job);
    if (desc.opcode != OMQ_OP_JOIN && desc.opcode != OMQ_OP_GROUPBY) continue;
    if (jobs[i].status != OMQ_ST_OK || jobs[i].rows_out == 0) continue;
    key = job.out_addr >> 5;
    if (!exp_mask.exists(key) || !exp_mask[key][job.out_addr[4:0]]) continue;
    exp_data[key][8*job.out_addr[4:0]] ^= 1'b1;
    part_mutated = 1'b1;
    $display("mutate: first output byte of job %0d changed in the expectation", i);
    return;
  end
  if (jobs.size() > 0) begin
    longint unsigned key = (u_host.ring_cmpl[jobs[0].ring] + 32 * jobs[0].slot) >> 5;
    exp_data[key][8*OMQ_CMPL_STATUS] ^= 1'b1;
    part_mutated = 1'b1;
    $display("mutate: STATUS of job 0 changed in the expectation");
  end
endfunction

// Run every posted job, check the records and the image (outputs as
// multisets), and start afresh. Without a limit the wait allows 60 cycles
// a row and 200,000 more.
task automatic part_run(input string tag, input longint unsigned limit = 0,
                        input bit numpy = 1'b0);
  omq_mem_t        inputs;
  longint unsigned rows = 0;
  foreach (jobs[i]) begin
    rows += omq_mem_rd(tb_mem, jobs[i].desc_addr + OMQ_DESC_ROWS_A, 4);
    if (omq_mem_rd(tb_mem, jobs[i].desc_addr + OMQ_DESC_OPCODE, 1) == OMQ_OP_JOIN)
      rows += omq_mem_rd(tb_mem, jobs[i].desc_addr + OMQ_DESC_ROWS_B, 4);
  end
  if (limit == 0) limit = 200_000 + 60 * rows;
  if (numpy) inputs = tb_mem;
  $display("%s: %0d jobs, %0d rows posted at cycle %0d", tag, jobs.size(), rows, cycle);
  $fflush();
  for (int r = 0; r < 4; r++) u_host.write_tail(r);
  grp_drain(tag, limit);
  part_mutate();
  void'(check_jobs(tag));
  if (numpy) grp_numpy(tag, inputs);
  expect_clear();
  mem_clear_data();
  jobs.delete();
endtask

// Job whose record is expected with a given fault status
task automatic part_post_fault(input int ring, input omq_gen_info_t info,
                               input byte unsigned status, input string tag);
  job_t job;
  job.ring      = ring;
  job.index     = u_host.ring_tail[ring];
  job.slot      = u_host.ring_slot(ring, job.index);
  job.desc_addr = next_desc(ring);
  job.status    = status;
  job.rows_out  = 0;
  job.text      = {tag, ": ", info.text};
  omq_ref_out_regions(tb_mem, job.desc_addr, dontcare);
  omq_ref_record(tb_mem, job.desc_addr, ring, job.slot, u_host.ring_cmpl[ring], status, 0, 1'b1,
                 exp_data, exp_mask);
  jobs.push_back(job);
  u_host.ring_tail[ring] = (u_host.ring_tail[ring] + 1) & 16'hffff;
endtask

// Status seen in the record of a job
function automatic byte unsigned part_status_seen(input job_t job);
  longint unsigned key = (u_host.ring_cmpl[job.ring] + 32 * job.slot) >> 5;
  if (!tb_mem.exists(key)) return 8'hFF;
  return tb_mem[key][8*OMQ_CMPL_STATUS+:8];
endfunction

// Partitioned JOIN of a layout posted on a ring, the output region poisoned
task automatic part_join_post(input int ring, input omq_gen_join_spec_t spec,
                              input omq_gen_part_knobs_t pk, input bit forced,
                              output omq_gen_info_t info);
  omq_gen_part_join(tb_mem, used, knobs, next_desc(ring), spec, pk, forced, info);
  omq_gen_poison(tb_mem, info.out_addr, omq_ref_join_width(spec.jtype) * longint'(info.selected));
  post_job(ring, info, 1'b0);
endtask

task automatic part_join_int64(input int ring, input int unsigned jtype, input bit forced,
                               ref longint unsigned build[], ref bit build_ok[],
                               ref longint unsigned probe[], ref bit probe_ok[],
                               output omq_gen_info_t info);
  omq_gen_part_join_int64(tb_mem, used, knobs, next_desc(ring), jtype, forced, build, build_ok,
                          probe, probe_ok, info);
  omq_gen_poison(tb_mem, info.out_addr, omq_ref_join_width(jtype) * longint'(info.selected));
  post_job(ring, info, 1'b0);
endtask

// GROUPBY over key column 0 given row by row, validity included, with the
// other columns drawn from spec
task automatic part_grp_keys(input int ring, input omq_gen_grp_spec_t spec,
                             input longint unsigned keys[], input bit key_ok[],
                             output omq_gen_info_t info);
  longint unsigned values[];
  bit              valid [];
  spec.rows   = keys.size();
  spec.groups = 1;
  foreach (key_ok[i]) if (!key_ok[i]) spec.nullable[0] = 1'b1;
  omq_gen_grp_values(spec, values, valid);
  foreach (keys[r]) begin
    values[r] = keys[r];
    valid[r]  = key_ok[r];
  end
  omq_gen_grp_build(tb_mem, used, knobs, next_desc(ring), spec, values, valid, info);
  omq_gen_part_grp_mark(tb_mem, info, CAPS);
  omq_gen_poison(tb_mem, info.out_addr, OMQ_GROUP_REC_BYTES * longint'(info.selected));
endtask

task automatic part_grp_post(input int ring, input omq_gen_grp_spec_t spec,
                             output omq_gen_info_t info);
  omq_gen_grp_job(tb_mem, used, knobs, next_desc(ring), spec, info);
  omq_gen_part_grp_mark(tb_mem, info, CAPS);
  omq_gen_poison(tb_mem, info.out_addr, OMQ_GROUP_REC_BYTES * longint'(info.selected));
  post_job(ring, info, 1'b0);
endtask

function automatic void part_all_valid(input int unsigned rows, ref bit valid[]);
  valid = new[rows];
  foreach (valid[i]) valid[i] = 1'b1;
endfunction

// Rows of a test, scaled down by +PART_ROWS where the case allows
function automatic int unsigned part_rows(input int unsigned rows);
  int unsigned scaled;
  if (!$value$plusargs("PART_ROWS=%d", scaled)) return rows;
  return scaled < rows ? scaled : rows;
endfunction

// ==========================================================================
// Random partitioned joins and group-bys
// ==========================================================================

// Build of four times the table, every join type, uniform or skewed keys,
// nulls and duplicates
task automatic test_join_spill(input int unsigned jtype);
  omq_gen_join_spec_t  spec;
  omq_gen_part_knobs_t pk;
  omq_gen_info_t       info;
  int unsigned         build_rows;
  max_cycles = 40_000_000;
  part_bring_up();
  build_rows = part_rows(4 * OMQ_TBL_ENTRIES);
  omq_gen_join_plain_spec(build_rows, build_rows / 3, 1, OMQ_TYPE_INT64, jtype, spec);
  case (jtype)
    OMQ_JOIN_INNER: spec.nullable[4] = 1'b1;
    OMQ_JOIN_LEFT: begin
      spec.keys         = 2;
      spec.ncols        = 6;
      spec.type_code[0] = OMQ_TYPE_INT32;
      spec.type_code[1] = OMQ_TYPE_INT16;
      spec.type_code[4] = OMQ_TYPE_DATE;
      spec.type_code[5] = OMQ_TYPE_INT16;
      spec.nullable[1]  = 1'b1;
      spec.nullable[4]  = 1'b1;
    end
    OMQ_JOIN_SEMI: begin
      spec.keys         = 3;
      spec.ncols        = 8;
      spec.type_code[1] = OMQ_TYPE_INT32;
      spec.type_code[2] = OMQ_TYPE_INT16;
      spec.type_code[4] = OMQ_TYPE_DECIMAL64;
      spec.type_code[5] = OMQ_TYPE_DATE;
      spec.type_code[6] = OMQ_TYPE_INT16;
      spec.nullable[0]  = 1'b1;
    end
    default: begin
      spec.type_code[0] = OMQ_TYPE_DOUBLE;
      spec.type_code[4] = OMQ_TYPE_DOUBLE;
      spec.nullable[0]  = 1'b1;
      spec.nullable[4]  = 1'b1;
    end
  endcase
  pk          = omq_gen_part_default(build_rows / 2);
  pk.skewed   = jtype == OMQ_JOIN_LEFT || jtype == OMQ_JOIN_SEMI;
  pk.per_key  = pk.skewed ? 16 : 6;
  pk.null_pct = 4;
  pk.hit_pct  = 60;
  part_join_post(0, spec, pk, 1'b0, info);
  part_expect(info, OMQ_ST_OK, "spilled join");
  part_run($sformatf("spilled join type %0d", jtype));
endtask

// Group-by of 65,536 rows, uniform or skewed keys, nulls and duplicates,
// the skewed one also through NumPy
task automatic test_groupby_spill(input bit skewed);
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  max_cycles = 40_000_000;
  part_bring_up();
  omq_gen_grp_plain_spec(part_rows(4 * OMQ_TBL_ENTRIES), skewed ? 2 : 1, OMQ_TYPE_INT64,
                         skewed ? 20000 : 30000, spec);
  if (skewed) spec.type_code[1] = OMQ_TYPE_INT16;
  spec.nullable[0] = 1'b1;
  spec.null_pct[0] = 3;
  spec.skewed      = skewed;
  spec.every_key   = 1'b1;
  grp_aggs(spec);
  part_grp_post(1, spec, info);
  part_expect(info, OMQ_ST_OK, "spilled group-by");
  part_run(skewed ? "spilled group-by, skewed" : "spilled group-by, uniform", 0, skewed);
endtask

// About 32,768 groups with every aggregate, nulls and DECIMAL64 overflow,
// checked against the model and NumPy
task automatic test_groupby_spill_aggs();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  max_cycles = 40_000_000;
  part_bring_up();
  for (int n = 0; n < 2; n++) begin
    omq_gen_grp_plain_spec(part_rows(40000), 1, OMQ_TYPE_INT64, 32768, spec);
    spec.nullable[0] = n == 1;
    spec.null_pct[0] = 2;
    if (n == 0) begin
      omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_DECIMAL64, 1'b1, 15, OMQ_GRP_EXTREME);
      omq_gen_grp_add_agg(spec, OMQ_AGG_MIN, 8, OMQ_TYPE_INT64, 1'b1, 40, 1);
      omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT, 8, OMQ_TYPE_INT32, 1'b1, 40, 1);
    end else begin
      omq_gen_grp_add_agg(spec, OMQ_AGG_MAX, 8, OMQ_TYPE_DECIMAL64, 1'b1, 40, 1);
      omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT_STAR, 0, 0, 0, 0, 0);
      omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b1, 10, OMQ_GRP_EXTREME);
    end
    part_grp_post(n, spec, info);
    part_expect(info, OMQ_ST_OK, "spilled aggregates");
  end
  part_run("spilled aggregates", 0, 1'b1);
endtask

// ==========================================================================
// Kept primary stream
// ==========================================================================

// Many partitions of one to three records each, output poisoned
task automatic test_join_spill_dense();
  omq_gen_info_t   info;
  longint unsigned keys     [$];
  bit              taken    [longint unsigned];
  longint unsigned build    [];
  bit              build_ok [];
  longint unsigned probe    [];
  bit              probe_ok [];
  max_cycles = 40_000_000;
  part_bring_up();
  for (int n = 0; n < 8; n++) begin
    int unsigned jtype;
    jtype = n % 4;
    keys.delete();
    taken.delete();

    // Zero to three build keys a partition
    for (int p = 0; p < 64; p++) omq_gen_part_keys(p, (p + n) % 4, keys, taken);
    build = new[keys.size()];
    part_all_valid(build.size(), build_ok);
    foreach (build[i]) build[i] = keys[i];

    // Probe rows: hits, misses of own partitions and null keys
    probe = new[keys.size() + 40];
    part_all_valid(probe.size(), probe_ok);
    foreach (probe[i]) begin
      if (i < keys.size()) probe[i] = keys[i];
      else begin
        probe[i]    = fresh_key(taken);
        probe_ok[i] = !(n >= 4 && i % 3 == 0);
      end
    end
    probe.shuffle();
    part_join_int64(n % 4, jtype, 1'b1, build, build_ok, probe, probe_ok, info);
    part_expect(info, OMQ_ST_OK, "dense join");
    if (n % 2 == 1) part_run($sformatf("dense joins up to %0d", n));
  end
endtask

// Restarted group-by whose partitions past the first hold one to three
// groups each
task automatic test_groupby_spill_dense();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  longint unsigned   pool   [$];
  bit                taken  [longint unsigned];
  longint unsigned   keys   [];
  bit                key_ok [];
  max_cycles = 40_000_000;
  part_bring_up();
  for (int n = 0; n < 2; n++) begin
    pool.delete();
    taken.delete();
    omq_gen_part_keys(n * 37, OMQ_MAX_GROUPS - 64, pool, taken);
    for (int p = 0; p < 64; p++) if (p != n * 37) omq_gen_part_keys(p, 1 + (p + n) % 3, pool, taken);
    keys = new[pool.size() + 500];
    part_all_valid(keys.size(), key_ok);
    foreach (keys[i]) keys[i] = i < pool.size() ? pool[i] : pool[$urandom%pool.size()];
    keys.shuffle();
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT64, 1, spec);
    grp_aggs(spec);
    part_grp_keys(n, spec, keys, key_ok, info);
    post_job(n, info, 1'b0);
    part_expect(info, OMQ_ST_OK, "dense group-by");
  end
  part_run("dense group-bys", 0, 1'b1);
endtask

// ==========================================================================
// Group-by restart
// ==========================================================================

// Group-by whose first rows hold distinct keys, so that it overflows near
// row 8,193, with COUNT(*) and a SUM
task automatic part_restart_job(input int ring, input int unsigned rows,
                                output omq_gen_info_t info);
  omq_gen_grp_spec_t spec;
  omq_gen_grp_plain_spec(rows, 1, OMQ_TYPE_INT64, rows - 600, spec);
  omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT_STAR, 0, 0, 0, 0, 0);
  omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b1, 10, 1);
  omq_gen_grp_job(tb_mem, used, knobs, next_desc(ring), spec, info);
  omq_gen_part_grp_mark(tb_mem, info, CAPS);
endtask

// A read SLVERR on the key column around the overflow. An error seen by
// omq_cmd before the overflow ends the job, one that returns after it is
// drained by the restart flush and dropped.
task automatic test_groupby_restart_err();
  omq_gen_info_t info;
  int unsigned   early = 0;
  int unsigned   after = 0;
  int unsigned   same = 0;
  int unsigned   again = 0;
  max_cycles = 40_000_000;
  part_bring_up();
  for (int n = 0; n < 16; n++) begin
    job_t            job;
    longint unsigned addr;
    byte unsigned    seen;
    int              row;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    err_clear();
    memory_stress(n % 2 ? 10 : 0);
    part_restart_job(0, 12000, info);
    part_expect(info, OMQ_ST_OK, "restart job");

    // Row of the failing burst, from well before the overflow to far past
    // it. Reads run several hundred rows ahead of omq_agg.
    row  = n < 12 ? OMQ_MAX_GROUPS - 400 + 250 * n : OMQ_MAX_GROUPS - 8000 + 1500 * (n - 12);
    if (row < 16) row = 16;
    addr = info.values_addr[0] + 8 * row;
    part_watch(next_desc(0));
    part_read_error_once(addr);
    expect_job(0, info.text, job);
    u_host.write_tail(0);
    grp_drain(test_name, 2_000_000);
    seen = part_status_seen(job);
    $display("restart error %0d: row %0d, read error at %0d, overflow at %0d, flush at %0d, status %02h",
             n, row, part_rderr_cycle, part_ovf_cycle, part_flush_cycle, seen);

    // Outcome by the order in which omq_cmd saw the two faults
    if (part_rderr_cycle != 0 && (part_ovf_cycle == 0 || part_rderr_cycle < part_ovf_cycle)) begin
      early++;
      if (seen != OMQ_ST_READ_SLVERR)
        tb_error($sformatf("restart error %0d: read error ahead of the overflow, status %02h", n,
                           seen));
      part_settle(job, OMQ_ST_READ_SLVERR);
    end else if (part_rderr_cycle != 0 && part_rderr_cycle == part_ovf_cycle) begin
      same++;
      if (seen != OMQ_ST_READ_SLVERR && seen != OMQ_ST_PART_OVERFLOW)
        tb_error($sformatf("restart error %0d: faults in one cycle, status %02h", n, seen));
      part_settle(job, seen);
    end else if (part_rderr_cycle != 0 && part_hist_start != 0 &&
                 part_rderr_cycle > part_hist_start) begin
      again++;
      if (seen != OMQ_ST_READ_SLVERR)
        tb_error($sformatf("restart error %0d: read error after HISTOGRAM began, status %02h", n,
                           seen));
      part_settle(job, OMQ_ST_READ_SLVERR);
    end else begin
      after++;
      if (part_ovf_cycle == 0) tb_error($sformatf("restart error %0d: no overflow seen", n));
    end
    void'(check_jobs($sformatf("restart error %0d", n)));
    if (part_err_block != 0) tb_error($sformatf("restart error %0d: faulty burst never read", n));
  end
  $display("restart error: %0d read errors ahead of the overflow, %0d in its cycle", early, same);
  $display("restart error: %0d drained by the restart, %0d in the partitioned pass", after, again);
  if (early == 0 || after == 0)
    tb_error("restart error: read errors did not fall on both sides of the overflow");

  // A clean restart afterwards
  expect_clear();
  mem_clear_data();
  jobs.delete();
  err_clear();
  part_restart_job(1, 10000, info);
  post_job(1, info, 1'b0);
  part_run("restart after read errors");
endtask

// Expectation of the one job run replaced by a fault record, the write log
// kept
function automatic void part_settle(input job_t job, input byte unsigned status);
  longint unsigned key = (u_host.ring_cmpl[job.ring] + 32 * job.slot) >> 5;
  omq_mask_t       own;
  own = exp_mask;
  foreach (own[k]) if (k != key) exp_mask.delete(k);
  job.status   = status;
  job.rows_out = 0;
  jobs.delete();
  jobs.push_back(job);
  omq_ref_out_regions(tb_mem, job.desc_addr, dontcare);
  omq_ref_record(tb_mem, job.desc_addr, job.ring, job.slot, u_host.ring_cmpl[job.ring], status, 0,
                 1'b1, exp_data, exp_mask);
endfunction

// Aborts swept over the overflow cycle, the restart flush and the cycles
// before HISTOGRAM. Every one must end the job with ABORTED.
task automatic test_groupby_restart_abort();
  omq_gen_info_t   info;
  job_t            job;
  longint unsigned ovf_delay;
  longint unsigned hist_delay;
  int unsigned     before_overflow = 0;
  int unsigned     at_overflow = 0;
  int unsigned     in_hist = 0;
  int unsigned     before_hist = 0;
  int              offsets[$];
  max_cycles = 40_000_000;
  part_bring_up();
  memory_stress(0);
  u_host.max_delay = 0;

  // Overflow and HISTOGRAM start of an undisturbed run, counted from the
  // cycle in which the rows into omq_agg reach 64 below the group limit.
  // The time from TAIL or from the AGGREGATE start to the overflow varies by
  // tens of cycles from job to job, and the first job after reset overflows
  // about 1,800 cycles later into AGGREGATE, so the second job is measured.
  part_trig_rows = OMQ_MAX_GROUPS - 64;
  for (int n = 0; n < 2; n++) begin
    expect_clear();
    mem_clear_data();
    jobs.delete();
    part_restart_job(0, 9000, info);
    part_watch(next_desc(0));
    expect_job(0, info.text, job);
    u_host.write_tail(0);
    grp_drain(test_name, 2_000_000);
    void'(check_jobs($sformatf("restart abort, undisturbed run %0d", n)));
  end
  if (part_trig_cycle == 0 || part_ovf_cycle <= part_trig_cycle || part_hist_start == 0) begin
    tb_error("restart abort: no overflow after the trigger or no HISTOGRAM in the undisturbed run");
    part_trig_rows = 0;
    return;
  end
  ovf_delay  = part_ovf_cycle - part_trig_cycle;
  hist_delay = part_hist_start - part_trig_cycle;
  $display("restart abort: overflow %0d and HISTOGRAM %0d cycles after row %0d into omq_agg",
           ovf_delay, hist_delay, part_trig_rows);

  // Every cycle near the overflow, then a few points up to HISTOGRAM, so the
  // sweep fits the time limit of one test
  for (int d = -4; d <= 4; d++) offsets.push_back(d);
  for (int d = 8; d < hist_delay - ovf_delay + 8; d += (hist_delay - ovf_delay) / 4 + 1)
    offsets.push_back(d);

  foreach (offsets[k]) begin
    longint unsigned t_abort;
    longint          delta;
    longint          target;
    byte unsigned    seen;
    int              ring;
    ring = k % 4;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    part_restart_job(ring, 9000, info);
    part_watch(next_desc(ring));
    expect_job(ring, info.text, job);
    u_host.write_tail(ring);

    // The abort write lands a few cycles after the call, so aim early. The
    // target is computed signed, because a negative offset added to the
    // unsigned cycle count is taken as 2^32 plus the offset.
    while (part_trig_cycle == 0) @(posedge clk);
    target = longint'(part_trig_cycle + ovf_delay) + offsets[k] - 3;
    if (longint'(cycle) > target)
      tb_error($sformatf("restart abort offset %0d: trigger seen after the aim", offsets[k]));
    while (longint'(cycle) < target) @(posedge clk);
    u_host.ring_abort(ring);
    t_abort = part_lite_w;
    grp_drain(test_name, 2_000_000);
    seen  = part_status_seen(job);
    delta = longint'(t_abort) - longint'(part_ovf_cycle);
    if (part_ovf_cycle == 0)
      $display("restart abort offset %0d: abort ahead of any overflow, status %02h", offsets[k],
               seen);
    else
      $display("restart abort offset %0d: abort %0d cycles from the overflow, status %02h",
               offsets[k], delta, seen);
    if (seen != OMQ_ST_ABORTED)
      tb_error($sformatf("restart abort offset %0d: status %02h, abort %0d cycles from the overflow",
                         offsets[k], seen, delta));
    if (part_ovf_cycle == 0) before_overflow++;
    else if (delta >= -3 && delta <= 3) at_overflow++;
    else if (part_ovf_cycle != 0 && delta > 3 && part_hist_start == 0) before_hist++;
    else if (part_ovf_cycle != 0 && delta > 3) in_hist++;
    part_settle(job, OMQ_ST_ABORTED);
    void'(check_jobs($sformatf("restart abort offset %0d", offsets[k])));
    u_host.ring_ctrl(ring, 0, 1'b1);
  end
  part_trig_rows = 0;
  $display("restart abort: %0d aborts ahead of any overflow, %0d within 3 cycles of it",
           before_overflow, at_overflow);
  $display("restart abort: %0d later but before HISTOGRAM, %0d in HISTOGRAM", before_hist, in_hist);
  if (at_overflow == 0 || before_hist == 0)
    tb_error("restart abort: the sweep missed the overflow cycle or the time before HISTOGRAM");

  // A clean restart afterwards
  memory_stress(10);
  part_restart_job(2, 9500, info);
  post_job(2, info, 1'b0);
  part_run("restart after aborts");
endtask

// Scratch faults found at the restart, SCRATCH_SMALL ahead of BAD_JOB, and
// the same faults ignored by a group-by that needs no restart
task automatic test_groupby_restart_scratch();
  omq_gen_info_t   info;
  longint unsigned need;
  longint unsigned base;
  max_cycles = 40_000_000;
  part_bring_up();
  for (int v = 0; v < 8; v++) begin
    byte unsigned status;
    part_restart_job(v % 4, v < 7 ? 9000 : OMQ_MAX_GROUPS + 600 - 1, info);
    need = 64 * longint'(info.rows) + 8192;
    base = omq_mem_rd(tb_mem, info.desc_addr + OMQ_DESC_SCR_ADDR, 8);
    case (v)
      0: omq_gen_part_scratch(tb_mem, info, base + 64, need - 1);
      1: omq_gen_part_scratch(tb_mem, info, base + 32, need);
      2: omq_gen_part_scratch(tb_mem, info, base, need - 1);
      3: omq_gen_part_scratch(tb_mem, info, base, need);
      4: omq_gen_part_scratch(tb_mem, info, ((OMQ_ADDR_LIMIT - need) & ~64'd127) + 128, need);
      5: omq_gen_part_scratch(tb_mem, info, (OMQ_ADDR_LIMIT - need) & ~64'd127, need);
      6: omq_gen_part_scratch(tb_mem, info, ((OMQ_ADDR_LIMIT - need) & ~64'd127) + 128, need - 1);
      default: omq_gen_part_scratch(tb_mem, info, base + 96, 5);
    endcase
    case (v)
      0, 2, 6: status = OMQ_ST_SCRATCH_SMALL;
      1, 4:    status = OMQ_ST_BAD_JOB;
      default: status = OMQ_ST_OK;
    endcase
    part_expect(info, status, $sformatf("restart scratch %0d", v));
    post_job(v % 4, info, 1'b0);
    if (v % 4 == 3) part_run($sformatf("restart scratch up to %0d", v));
  end
endtask

// ==========================================================================
// Per-partition limits
// ==========================================================================

// 16,384 build keys of one partition beside null rows, then 16,385, then
// 16,384 keys and one duplicate
task automatic test_join_spill_overflow();
  omq_gen_info_t   info;
  longint unsigned keys     [$];
  bit              taken    [longint unsigned];
  longint unsigned build    [];
  bit              build_ok [];
  longint unsigned probe    [];
  bit              probe_ok [];
  max_cycles = 40_000_000;
  part_bring_up();
  for (int extra = 0; extra < 3; extra++) begin
    int unsigned part;
    part = extra == 0 ? 0 : $urandom_range(63);
    keys.delete();
    taken.delete();
    omq_gen_part_keys(part, OMQ_PART_BUILD_MAX + (extra == 1), keys, taken);
    if (extra == 2) keys.push_back(keys[$urandom_range(OMQ_PART_BUILD_MAX - 1)]);
    omq_gen_part_keys((part + 7) % 64, 600, keys, taken);
    build    = new[keys.size() + (extra == 0 ? 300 : 0)];
    build_ok = new[build.size()];
    foreach (build[i]) begin
      build[i]    = i < keys.size() ? keys[i] : (i % 2 ? 64'd0 : keys[i%100]);
      build_ok[i] = i < keys.size();
    end
    probe = new[2000];
    part_all_valid(probe.size(), probe_ok);
    foreach (probe[i]) probe[i] = i % 4 ? keys[$urandom%keys.size()] : fresh_key(taken);
    part_join_int64(extra, extra == 0 ? OMQ_JOIN_INNER : OMQ_JOIN_SEMI, 1'b0, build, build_ok,
                    probe, probe_ok, info);
    part_expect(info, extra == 0 ? OMQ_ST_OK : OMQ_ST_PART_OVERFLOW,
                $sformatf("join overflow %0d", extra));
  end
  part_run("join partition limits");
endtask

// 8,192 and 8,193 groups of one partition beside 500 in others
task automatic test_groupby_spill_overflow();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  longint unsigned   pool   [$];
  bit                taken  [longint unsigned];
  longint unsigned   keys   [];
  bit                key_ok [];
  max_cycles = 40_000_000;
  part_bring_up();
  for (int extra = 0; extra < 2; extra++) begin
    int unsigned part;
    part = $urandom_range(63);
    pool.delete();
    taken.delete();
    omq_gen_part_keys(part, OMQ_MAX_GROUPS + extra, pool, taken);
    omq_gen_part_keys((part + 1) % 64, 250, pool, taken);
    omq_gen_part_keys((part + 40) % 64, 250, pool, taken);
    keys = new[pool.size() + 300];
    part_all_valid(keys.size(), key_ok);
    foreach (keys[i]) keys[i] = i < pool.size() ? pool[i] : pool[$urandom%pool.size()];
    keys.shuffle();
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT64, 1, spec);
    grp_aggs(spec);
    part_grp_keys(extra, spec, keys, key_ok, info);
    post_job(extra, info, 1'b0);
    part_expect(info, extra ? OMQ_ST_PART_OVERFLOW : OMQ_ST_OK,
                $sformatf("group-by overflow %0d", extra));
  end
  part_run("group-by partition limits");
endtask

// Exactly 8,192 groups need no scratch area at all, 8,193 restart
task automatic test_groupby_spill_limit();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  longint unsigned   pool   [$];
  bit                taken  [longint unsigned];
  longint unsigned   keys   [];
  bit                key_ok [];
  max_cycles = 40_000_000;
  part_bring_up();
  for (int extra = 0; extra < 2; extra++) begin
    pool.delete();
    taken.delete();
    distinct_keys(OMQ_MAX_GROUPS + extra, pool, taken);
    keys = new[pool.size() + 2000];
    part_all_valid(keys.size(), key_ok);
    foreach (keys[i]) keys[i] = i < pool.size() ? pool[i] : pool[$urandom%pool.size()];
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT64, 1, spec);
    grp_aggs(spec);
    part_grp_keys(extra, spec, keys, key_ok, info);
    if (extra == 0) omq_gen_part_scratch(tb_mem, info, 64'h0000_FFFF_FFFF_FF20, 1);
    post_job(extra, info, 1'b0);
    part_expect(info, OMQ_ST_OK, $sformatf("%0d groups", OMQ_MAX_GROUPS + extra));
  end
  part_run("8,192 and 8,193 groups", 0, 1'b1);
endtask

// Group count crossing the table size late in the job, and one key over
// 65,536 rows
task automatic test_groupby_spill_cross();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  longint unsigned   pool   [$];
  bit                taken  [longint unsigned];
  longint unsigned   keys   [];
  bit                key_ok [];
  max_cycles = 40_000_000;
  part_bring_up();
  distinct_keys(10000, pool, taken);
  keys = new[part_rows(40000)];
  part_all_valid(keys.size(), key_ok);
  foreach (keys[i]) begin
    if (i < keys.size() / 2) keys[i] = pool[$urandom%6000];
    else keys[i] = i % 2 ? pool[6000+$urandom%4000] : pool[$urandom%10000];
    key_ok[i] = i % 97 != 5;
  end
  omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT64, 1, spec);
  grp_aggs(spec);
  part_grp_keys(0, spec, keys, key_ok, info);
  post_job(0, info, 1'b0);
  part_expect(info, OMQ_ST_OK, "crossing group-by");

  keys = new[part_rows(4 * OMQ_TBL_ENTRIES)];
  part_all_valid(keys.size(), key_ok);
  foreach (keys[i]) keys[i] = 64'h0123_4567_89AB_CDEF;
  part_grp_keys(1, spec, keys, key_ok, info);
  post_job(1, info, 1'b0);
  part_expect(info, OMQ_ST_OK, "constant key");
  part_run("crossing and constant group-bys", 0, 1'b1);
endtask

// Strided int64 keys, and a two-column key with a constant low column,
// spread over the partitions
task automatic test_join_spill_strided();
  omq_gen_join_spec_t spec;
  omq_gen_info_t      info;
  longint unsigned    build    [];
  bit                 build_ok [];
  longint unsigned    probe    [];
  bit                 probe_ok [];
  int unsigned        rows;
  max_cycles = 40_000_000;
  part_bring_up();
  rows = part_rows(OMQ_TBL_ENTRIES + 4000);
  build = new[rows];
  part_all_valid(rows, build_ok);
  foreach (build[i]) build[i] = 64'(OMQ_TBL_ENTRIES) * i;
  probe = new[rows / 2];
  part_all_valid(probe.size(), probe_ok);
  foreach (probe[i]) probe[i] = 64'(OMQ_TBL_ENTRIES) * (i % 2 ? $urandom % rows : rows + i);
  part_join_int64(0, OMQ_JOIN_INNER, 1'b0, build, build_ok, probe, probe_ok, info);
  part_expect(info, OMQ_ST_OK, "strided keys");

  // INT32 column 0 constant, INT32 column 1 counting
  omq_gen_join_plain_spec(rows, rows / 2, 2, OMQ_TYPE_INT32, OMQ_JOIN_SEMI, spec);
  build = new[2 * rows];
  part_all_valid(2 * rows, build_ok);
  probe = new[2 * (rows / 2)];
  part_all_valid(2 * (rows / 2), probe_ok);
  foreach (build[i]) build[i] = i < rows ? 32'h5A5A_0000 : i - rows;
  foreach (probe[i]) probe[i] = i < rows / 2 ? 32'h5A5A_0000 : 2 * (i - rows / 2);
  omq_gen_join_build(tb_mem, used, knobs, next_desc(1), spec, build, build_ok, probe, probe_ok,
                     info);
  omq_gen_part_join_mark(tb_mem, info, CAPS);
  post_job(1, info, 1'b0);
  part_expect(info, OMQ_ST_OK, "constant low column");
  part_run("strided and constant-column keys");
endtask

// ==========================================================================
// Scratch area of a join
// ==========================================================================

// Forced join with the scratch area at the limit, one byte short,
// misaligned, and both
task automatic test_join_spill_scratch();
  omq_gen_join_spec_t  spec;
  omq_gen_part_knobs_t pk;
  omq_gen_info_t       info;
  max_cycles = 20_000_000;
  part_bring_up();
  for (int v = 0; v < 6; v++) begin
    longint unsigned need;
    longint unsigned base;
    byte unsigned    status;
    omq_gen_join_plain_spec(300, 250, 1, OMQ_TYPE_INT32, v % 4, spec);
    pk = omq_gen_part_default(200);
    omq_gen_part_join(tb_mem, used, knobs, next_desc(v % 4), spec, pk, 1'b1, info);
    need = 32 * (300 + 250) + 16384;
    base = omq_mem_rd(tb_mem, info.desc_addr + OMQ_DESC_SCR_ADDR, 8);
    case (v)
      0: omq_gen_part_scratch(tb_mem, info, base, need);
      1: omq_gen_part_scratch(tb_mem, info, base, need - 1);
      2: omq_gen_part_scratch(tb_mem, info, base + 64, need);
      3: omq_gen_part_scratch(tb_mem, info, base + 64, need - 1);
      4: omq_gen_part_scratch(tb_mem, info, base, 0);
      default: omq_gen_part_scratch(tb_mem, info, base, need + 4096);
    endcase
    case (v)
      1, 3, 4: status = OMQ_ST_SCRATCH_SMALL;
      2:       status = OMQ_ST_BAD_JOB;
      default: status = OMQ_ST_OK;
    endcase
    part_expect(info, status, $sformatf("join scratch %0d", v));
    post_job(v % 4, info, 1'b0);
  end
  part_run("join scratch limits");
endtask

// Scratch area ending exactly at 2^48, and one block past it
task automatic test_join_spill_scratch_top();
  omq_gen_join_spec_t  spec;
  omq_gen_part_knobs_t pk;
  omq_gen_info_t       info;
  max_cycles = 20_000_000;
  part_bring_up();
  for (int v = 0; v < 4; v++) begin
    longint unsigned need;
    longint unsigned top;
    omq_gen_join_plain_spec(v < 2 ? 400 : OMQ_TBL_ENTRIES + 1, 300, 1, OMQ_TYPE_INT64, v % 2,
                            spec);
    pk = omq_gen_part_default(v < 2 ? 300 : 8000);
    omq_gen_part_join(tb_mem, used, knobs, next_desc(v % 4), spec, pk, v < 2, info);
    need = 32 * (longint'(spec.rows_a) + spec.rows_b) + 16384;
    top  = (OMQ_ADDR_LIMIT - need) & ~64'd127;
    if (v % 2) omq_gen_part_scratch(tb_mem, info, top + 128, need + 128);
    else omq_gen_part_scratch(tb_mem, info, top, need);
    part_expect(info, v % 2 ? OMQ_ST_BAD_JOB : OMQ_ST_OK, $sformatf("scratch top %0d", v));
    post_job(v % 4, info, 1'b0);
  end
  part_run("scratch at the top of the address space");
endtask

// ==========================================================================
// Small forced joins
// ==========================================================================

// Empty build side, empty probe side and probe keys that are all null, for
// every join type
task automatic test_join_spill_edges();
  omq_gen_info_t   info;
  longint unsigned build    [];
  bit              build_ok [];
  longint unsigned probe    [];
  bit              probe_ok [];
  max_cycles = 20_000_000;
  part_bring_up();
  for (int jtype = 0; jtype < 4; jtype++) begin
    build = new[0];
    build_ok = new[0];
    probe = new[300];
    part_all_valid(300, probe_ok);
    foreach (probe[i]) begin
      probe[i]    = omq_gen_rand64();
      probe_ok[i] = i % 10 != 3;
    end
    part_join_int64(0, jtype, 1'b1, build, build_ok, probe, probe_ok, info);

    build = new[300];
    part_all_valid(300, build_ok);
    foreach (build[i]) build[i] = i % 150;
    probe = new[0];
    probe_ok = new[0];
    part_join_int64(1, jtype, 1'b1, build, build_ok, probe, probe_ok, info);

    probe = new[250];
    probe_ok = new[250];
    foreach (probe[i]) begin
      probe[i]    = i % 2 ? 64'd0 : i % 150;
      probe_ok[i] = 1'b0;
    end
    part_join_int64(2, jtype, 1'b1, build, build_ok, probe, probe_ok, info);
    part_expect(info, OMQ_ST_OK, "null probe keys");
    part_run($sformatf("small forced joins, type %0d", jtype));
  end
endtask

// CAPACITY one below the output of a partitioned join, and at it
task automatic test_join_spill_capacity();
  omq_gen_join_spec_t  spec;
  omq_gen_part_knobs_t pk;
  omq_gen_info_t       info;
  max_cycles = 40_000_000;
  part_bring_up();
  for (int v = 0; v < 4; v++) begin
    omq_gen_join_plain_spec(v < 2 ? 3000 : OMQ_TBL_ENTRIES + 200, 3000, 1, OMQ_TYPE_INT64, v % 2,
                            spec);
    spec.cap_mode = v % 2 ? OMQ_CAP_EXACT : OMQ_CAP_GIVEN;
    spec.capacity = 0;
    pk            = omq_gen_part_default(v < 2 ? 1000 : 9000);
    pk.per_key    = 8;
    if (v % 2 == 0) begin
      longint unsigned build[];
      bit              build_ok[];
      longint unsigned probe[];
      bit              probe_ok[];
      omq_gen_part_join_keys(spec, pk, build, build_ok, probe, probe_ok);
      spec.capacity = omq_gen_join_count(spec, build, build_ok, probe, probe_ok) - 1;
      omq_gen_join_build(tb_mem, used, knobs, next_desc(v), spec, build, build_ok, probe, probe_ok,
                         info);
      if (v == 0) omq_gen_set_desc(tb_mem, info, OMQ_DESC_FLAGS, 1, spec.jtype | 8'h04);
      omq_gen_part_join_mark(tb_mem, info, CAPS);
      post_job(v, info, 1'b0);
    end else part_join_post(v, spec, pk, v == 1, info);
    part_expect(info, v % 2 ? OMQ_ST_OK : OMQ_ST_CAPACITY, $sformatf("join capacity %0d", v));
  end
  part_run("partitioned join capacity");
endtask

// ==========================================================================
// Faults, aborts and reset
// ==========================================================================

// Write error on a scatter burst, read error on a partition record read in
// the second pass, each followed by a clean partitioned join
task automatic test_join_spill_errors();
  omq_gen_join_spec_t  spec;
  omq_gen_part_knobs_t pk;
  omq_gen_info_t       info;
  max_cycles = 40_000_000;
  part_bring_up();
  for (int n = 0; n < 4; n++) begin
    bit                    write;
    bit              [1:0] resp;
    byte unsigned          status;
    longint unsigned       base;
    longint unsigned       block;
    write = n % 2 == 0;
    resp  = n < 2 ? 2'b10 : 2'b11;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    err_clear();
    omq_gen_join_plain_spec(4000, 3000, 1, OMQ_TYPE_INT64, n % 4, spec);
    pk = omq_gen_part_default(2500);
    omq_gen_part_join(tb_mem, used, knobs, next_desc(0), spec, pk, 1'b1, info);
    base  = omq_mem_rd(tb_mem, info.desc_addr + OMQ_DESC_SCR_ADDR, 8);
    block = base + 128 * omq_gen_range(1, 32 * spec.rows_a / 128 - 2);
    err_add(block, 128, resp, write);
    if (write) status = resp == 2'b10 ? OMQ_ST_WRITE_SLVERR : OMQ_ST_WRITE_DECERR;
    else status = resp == 2'b10 ? OMQ_ST_READ_SLVERR : OMQ_ST_READ_DECERR;
    part_post_fault(0, info, status, $sformatf("%s error in the scratch area at 0x%0h",
                                               write ? "write" : "read", block));
    u_host.write_tail(0);
    grp_drain(test_name, 2_000_000);
    void'(check_jobs($sformatf("scratch %s error %0d", write ? "write" : "read", n)));

    expect_clear();
    jobs.delete();
    err_clear();
    omq_gen_join_plain_spec(3000, 3000, 1, OMQ_TYPE_INT64, $urandom % 4, spec);
    part_join_post(1, spec, pk, 1'b1, info);
    part_run($sformatf("join after scratch error %0d", n));
  end
endtask

// Aborts at random points of HISTOGRAM, SCATTER and the second pass, each
// followed by a partitioned join on another ring
task automatic test_join_spill_abort();
  omq_gen_join_spec_t  spec;
  omq_gen_part_knobs_t pk;
  omq_gen_info_t       info;
  int unsigned         landed[3];
  landed     = '{0, 0, 0};
  max_cycles = 60_000_000;
  part_bring_up();
  u_host.max_delay = 0;
  for (int n = 0; n < 12; n++) begin
    int          target;
    int          ring;
    int          other;
    int unsigned waited;
    job_t        job;
    bit [3:0]    start_mode;
    bit          start_spill;
    target = n % 3;
    ring   = $urandom_range(3);
    other  = (ring + 1 + $urandom_range(2)) % 4;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(n % 2 ? 10 : 0);
    omq_gen_join_plain_spec(6000, 6000, 1, OMQ_TYPE_INT64, $urandom % 4, spec);
    pk = omq_gen_part_default(4000);
    omq_gen_part_join(tb_mem, used, knobs, next_desc(ring), spec, pk, 1'b1, info);
    expect_job(ring, info.text, job);
    u_host.write_tail(ring);

    // HISTOGRAM, SCATTER, or the spill phases of a second pass
    waited = 0;
    while (waited < 4_000_000 && !(part_mode == OMQ_MODE_HISTOGRAM && part_start)) begin
      @(posedge clk);
      waited++;
    end
    if (target == 1)
      while (waited < 4_000_000 && !(part_mode == OMQ_MODE_SCATTER && part_start)) begin
        @(posedge clk);
        waited++;
      end
    if (target == 2)
      while (waited < 4_000_000 && !(u_dut.u_cmd.cmd_phase_spill_o && part_start)) begin
        @(posedge clk);
        waited++;
      end
    case (target)
      0:       u_host.wait_cycles($urandom_range(5, 1500));
      1:       u_host.wait_cycles($urandom_range(5, 5000));
      default: u_host.wait_cycles($urandom_range(5, 20000));
    endcase
    start_mode  = part_mode;
    start_spill = u_dut.u_cmd.cmd_phase_spill_o;
    u_host.ring_abort(ring);
    grp_drain(test_name, 2_000_000);
    u_host.expect32(u_host.ring_reg(ring, OMQ_RING_HEAD), (job.index + 1) & 16'hffff, 32'hffff);
    settle_abort($sformatf("partitioned join abort %0d", n), job, exp_data, exp_mask);
    if (part_status_seen(job) == OMQ_ST_ABORTED) begin
      if (target == 0 && start_mode == OMQ_MODE_HISTOGRAM) landed[0]++;
      if (target == 1 && start_mode == OMQ_MODE_SCATTER) landed[1]++;
      if (target == 2 && start_spill) landed[2]++;
    end

    omq_gen_join_plain_spec(3000, 2000, 1, OMQ_TYPE_INT64, $urandom % 4, spec);
    pk = omq_gen_part_default(2000);
    omq_gen_part_join(tb_mem, used, knobs, next_desc(other), spec, pk, 1'b1, info);
    post_job(other, info);
    grp_drain(test_name, 2_000_000);
    part_mutate();
    void'(check_jobs($sformatf("partitioned join abort %0d", n)));
    if (record_events.size() != 2)
      tb_error($sformatf("partitioned join abort %0d: %0d completion records, expected 2", n,
                         record_events.size()));
    u_host.ring_ctrl(ring, 0, 1'b1);
  end
  $display("partitioned join abort: %0d in HISTOGRAM, %0d in SCATTER, %0d in the second pass",
           landed[0], landed[1], landed[2]);
  foreach (landed[i])
    if (landed[i] == 0) tb_error($sformatf("partitioned join abort: none landed in target %0d", i));
endtask

// Reset in mid-scatter, then a partitioned join
task automatic test_join_spill_reset();
  omq_gen_join_spec_t  spec;
  omq_gen_part_knobs_t pk;
  omq_gen_info_t       info;
  job_t                job;
  bit                  ok;
  max_cycles = 40_000_000;
  part_bring_up();
  for (int n = 0; n < 3; n++) begin
    int unsigned waited;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(n % 2 ? 10 : 0);
    omq_gen_join_plain_spec(6000, 5000, 1, OMQ_TYPE_INT64, n % 4, spec);
    pk = omq_gen_part_default(4000);
    omq_gen_part_join(tb_mem, used, knobs, next_desc(n % 4), spec, pk, 1'b1, info);
    expect_job(n % 4, info.text, job);
    u_host.write_tail(n % 4);
    waited = 0;
    while (waited < 4_000_000 && !(part_mode == OMQ_MODE_SCATTER && part_start)) begin
      @(posedge clk);
      waited++;
    end
    u_host.wait_cycles($urandom_range(50, 3000));
    if (part_mode != OMQ_MODE_SCATTER)
      tb_error($sformatf("join reset %0d: SCATTER not running at the reset", n));

    reset_with_qch(5, 1'b1);
    u_qch.to_run(ok);

    expect_clear();
    mem_clear_data();
    jobs.delete();
    for (int r = 0; r < 4; r++) u_host.ring_setup(r, ring_base_addr(r), 4, ring_cmpl_addr(r));
    u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
    u_host.write32(OMQ_REG_CTRL, 32'h1);
    omq_gen_join_plain_spec(5000, 4000, 1, OMQ_TYPE_INT64, (n + 1) % 4, spec);
    part_join_post((n + 1) % 4, spec, pk, 1'b1, info);
    part_run($sformatf("partitioned join after reset %0d", n));
  end
endtask

// ==========================================================================
// Mixed traffic
// ==========================================================================

// Partitioned jobs of both kinds between plain ones, posted together on
// the four rings
task automatic test_part_back_to_back();
  omq_gen_join_spec_t  spec;
  omq_gen_part_knobs_t pk;
  omq_gen_grp_spec_t   grp;
  omq_gen_info_t       info;
  max_cycles = 60_000_000;
  part_bring_up();
  for (int batch = 0; batch < 2; batch++) begin
    omq_gen_join_plain_spec(2000, 1500, 1, OMQ_TYPE_INT32, batch, spec);
    pk = omq_gen_part_default(1500);
    part_join_post(0, spec, pk, 1'b1, info);
    part_restart_job(1, 9000, info);
    post_job(1, info, 1'b0);
    omq_gen_join(tb_mem, used, knobs, next_desc(2), 2 + batch, batch, info);
    post_job(2, info, 1'b0);
    omq_gen_join_plain_spec(OMQ_TBL_ENTRIES + 100, 2000, 1, OMQ_TYPE_INT64, 3 - batch, spec);
    pk = omq_gen_part_default(9000);
    part_join_post(3, spec, pk, 1'b0, info);
    omq_gen_groupby(tb_mem, used, knobs, next_desc(0), info);
    post_job(0, info, 1'b0);
    omq_gen_grp_plain_spec(10000, 1, OMQ_TYPE_INT32, 9000, grp);
    grp_aggs(grp);
    part_grp_post(2, grp, info);
    omq_gen_filter(tb_mem, used, knobs, next_desc(1), info);
    post_job(1, info, 1'b0);
    part_run($sformatf("back-to-back batch %0d", batch));
  end
endtask

// ==========================================================================
// Rates
// ==========================================================================

// Cycles a row from the first descriptor read to the record's write
// response, and SCATTER beats a cycle per side, with a 200-cycle memory
task automatic part_rate_report(input string name, input job_t job, input longint unsigned rows,
                                input bit sides);
  longint unsigned done = 0;
  foreach (record_events[i])
    if (record_events[i].ring == job.ring && record_events[i].b_cycle != 0)
      done = record_events[i].b_cycle;
  if (done == 0 || part_desc_ar == 0) begin
    tb_error($sformatf("%s: descriptor read or record not seen", name));
    return;
  end
  $display("PART_CYCLES_PER_ROW %s %0.3f", name, real'(done - part_desc_ar) / rows);
  $display("%s: %0d rows, descriptor read at %0d, record response at %0d, %0d cycles", name, rows,
           part_desc_ar, done, done - part_desc_ar);
  for (int s = 0; s <= sides; s++) begin
    longint unsigned span;
    span = part_scatter_end[s] - part_scatter_start[s];
    if (part_scatter_start[s] == 0 || part_scatter_end[s] <= part_scatter_start[s]) begin
      tb_error($sformatf("%s: SCATTER of side %0d not seen", name, s));
      continue;
    end
    $display("PART_SCATTER_BEATS %s side %0d %0.3f", name, s, real'(part_scatter_beats[s]) / span);
    $display("%s: SCATTER side %0d, %0d beats in %0d cycles", name, s, part_scatter_beats[s],
             span);
  end
endtask

task automatic test_join_spill_rate();
  omq_gen_join_spec_t  spec;
  omq_gen_part_knobs_t pk;
  omq_gen_info_t       info;
  job_t                job;
  int unsigned         rows;
  max_cycles = 40_000_000;
  part_bring_up();
  memory_stress(0);
  rows = part_rows(4 * OMQ_TBL_ENTRIES);
  omq_gen_join_plain_spec(rows, rows, 1, OMQ_TYPE_INT64, OMQ_JOIN_INNER, spec);
  pk         = omq_gen_part_default(rows / 2);
  pk.per_key = 4;
  omq_gen_part_join(tb_mem, used, knobs, next_desc(0), spec, pk, 1'b0, info);
  part_expect(info, OMQ_ST_OK, "join rate");
  part_watch(next_desc(0));
  expect_job(0, info.text, job);
  u_host.write_tail(0);
  grp_drain(test_name, 4_000_000);
  part_mutate();
  void'(check_jobs("join rate"));
  part_rate_report("join", job, 2 * longint'(rows), 1'b1);
endtask

task automatic test_groupby_spill_rate();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  job_t              job;
  int unsigned       rows;
  max_cycles = 40_000_000;
  part_bring_up();
  memory_stress(0);
  rows = part_rows(4 * OMQ_TBL_ENTRIES);
  omq_gen_grp_plain_spec(rows, 1, OMQ_TYPE_INT64, rows, spec);
  omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b0, 0, 1);
  omq_gen_grp_job(tb_mem, used, knobs, next_desc(0), spec, info);
  omq_gen_part_grp_mark(tb_mem, info, CAPS);
  part_expect(info, OMQ_ST_OK, "group-by rate");
  if (info.selected != rows) tb_error($sformatf("group-by rate: %0d groups", info.selected));
  part_watch(next_desc(0));
  expect_job(0, info.text, job);
  u_host.write_tail(0);
  grp_drain(test_name, 4_000_000);
  part_mutate();
  void'(check_jobs("group-by rate"));
  part_rate_report("groupby", job, rows, 1'b0);
endtask

// ==========================================================================
// Test selection
// ==========================================================================

function automatic bit part_test_known(input string name);
  case (name)
    "join_spill_inner", "join_spill_left", "join_spill_semi", "join_spill_anti",
    "groupby_spill_uniform", "groupby_spill_skewed", "groupby_spill_aggs", "join_spill_dense",
    "groupby_spill_dense", "groupby_restart_err", "groupby_restart_abort",
    "groupby_restart_scratch", "join_spill_overflow", "groupby_spill_overflow",
    "groupby_spill_limit", "groupby_spill_cross", "join_spill_scratch",
    "join_spill_scratch_top", "join_spill_edges", "join_spill_capacity", "join_spill_errors",
    "join_spill_abort", "join_spill_reset", "part_back_to_back", "join_spill_rate",
    "groupby_spill_rate", "join_spill_strided":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic test_part_named(input string name);
  case (name)
    "join_spill_inner":        test_join_spill(OMQ_JOIN_INNER);
    "join_spill_left":         test_join_spill(OMQ_JOIN_LEFT);
    "join_spill_semi":         test_join_spill(OMQ_JOIN_SEMI);
    "join_spill_anti":         test_join_spill(OMQ_JOIN_ANTI);
    "groupby_spill_uniform":   test_groupby_spill(1'b0);
    "groupby_spill_skewed":    test_groupby_spill(1'b1);
    "groupby_spill_aggs":      test_groupby_spill_aggs();
    "join_spill_dense":        test_join_spill_dense();
    "groupby_spill_dense":     test_groupby_spill_dense();
    "groupby_restart_err":     test_groupby_restart_err();
    "groupby_restart_abort":   test_groupby_restart_abort();
    "groupby_restart_scratch": test_groupby_restart_scratch();
    "join_spill_overflow":     test_join_spill_overflow();
    "groupby_spill_overflow":  test_groupby_spill_overflow();
    "groupby_spill_limit":     test_groupby_spill_limit();
    "groupby_spill_cross":     test_groupby_spill_cross();
    "join_spill_scratch":      test_join_spill_scratch();
    "join_spill_scratch_top":  test_join_spill_scratch_top();
    "join_spill_edges":        test_join_spill_edges();
    "join_spill_capacity":     test_join_spill_capacity();
    "join_spill_errors":       test_join_spill_errors();
    "join_spill_abort":        test_join_spill_abort();
    "join_spill_reset":        test_join_spill_reset();
    "part_back_to_back":       test_part_back_to_back();
    "join_spill_rate":         test_join_spill_rate();
    "join_spill_strided":      test_join_spill_strided();
    default:                   test_groupby_spill_rate();
  endcase
endtask
