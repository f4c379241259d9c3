// ============================================================================
// tb_top_sort_tests.svh : top-level SORT tests
// ============================================================================

// ==========================================================================
// SORT traffic by address window
// ==========================================================================

omq_region_t     srt_inputs   [$];
longint unsigned srt_scratch;
longint unsigned srt_half;
longint unsigned srt_out;
longint unsigned srt_out_bytes;
bit              srt_watching;
bit              srt_in_seen;
longint unsigned srt_in_first;
longint unsigned srt_rd_first [2];
longint unsigned srt_rd_last  [2];
longint unsigned srt_rd_count [2];
longint unsigned srt_wr_first [2];
longint unsigned srt_wr_last  [2];
longint unsigned srt_wr_count [2];
longint unsigned srt_wr_lead  [2];
longint unsigned srt_out_first;
longint unsigned srt_out_last;
longint unsigned srt_out_count;
longint unsigned srt_out_lead;
longint unsigned srt_out_need;
int unsigned     srt_dumps;
bit              srt_mutated;

// Scratch half of an address, -1 outside both halves
function automatic int srt_half_of(input longint unsigned addr);
  if (srt_half == 0 || addr < srt_scratch || addr >= srt_scratch + 2 * srt_half) return -1;
  return addr < srt_scratch + srt_half ? 0 : 1;
endfunction

// Write timing is taken at the AW handshake
always @(posedge clk) begin
  if (srt_watching && bfm_rst_n) begin
    if (m_axi_arvalid && m_axi_arready) begin
      int half;
      half = srt_half_of(m_axi_araddr);
      if (half >= 0) begin
        if (srt_rd_count[half] == 0) srt_rd_first[half] = cycle;
        srt_rd_last[half] = cycle;
        srt_rd_count[half]++;
      end else if (!srt_in_seen && in_regions(m_axi_araddr, srt_inputs)) begin
        srt_in_seen  = 1'b1;
        srt_in_first = cycle;
      end
    end
    if (m_axi_awvalid && m_axi_awready) begin
      int half;
      half = srt_half_of(m_axi_awaddr);
      if (half >= 0) begin
        if (srt_wr_count[half] == 0) begin
          srt_wr_first[half] = cycle;
          srt_wr_lead[half]  = m_axi_awlen + 1;
        end
        srt_wr_last[half] = cycle;
        srt_wr_count[half]++;
      end else if (m_axi_awaddr >= srt_out && m_axi_awaddr < srt_out + srt_out_bytes) begin
        if (srt_out_count == 0) begin
          srt_out_first = cycle;
          srt_out_lead  = 8 * (m_axi_awlen + 1);
        end
        srt_out_last = cycle;
        srt_out_count++;
      end
    end
  end
end

// Watch the traffic of one job from now on
function automatic void srt_watch(input omq_gen_info_t info);
  omq_desc_t       desc;
  omq_job_t        job;
  longint unsigned records;
  omq_ref_load(tb_mem, info.desc_addr, desc, job);
  srt_inputs.delete();
  for (int c = 0; c < info.ncols; c++) begin
    omq_ref_add_region(srt_inputs, info.values_addr[c],
                       longint'(info.rows) * omq_ref_width(info.col_type[c]));
    if (info.nullable[c]) omq_ref_add_region(srt_inputs, info.nulls_addr[c], (info.rows + 7) / 8);
  end
  records       = info.capacity < info.rows ? info.capacity : info.rows;
  srt_scratch   = desc.scratch_addr;
  srt_half      = omq_ref_sort_spills(desc) ? omq_ref_sort_half(desc) : 0;
  srt_out       = info.out_addr;
  srt_out_bytes = 4 * records;
  srt_in_seen   = 1'b0;
  srt_in_first  = 0;
  for (int h = 0; h < 2; h++) begin
    srt_rd_first[h] = 0;
    srt_rd_last[h]  = 0;
    srt_rd_count[h] = 0;
    srt_wr_first[h] = 0;
    srt_wr_last[h]  = 0;
    srt_wr_count[h] = 0;
    srt_wr_lead[h]  = 0;
  end
  srt_out_first = 0;
  srt_out_lead  = 0;
  srt_out_need  = (4 * longint'(info.selected) + OMQ_BURST_BYTES - 1) / OMQ_BURST_BYTES;
  srt_out_last  = 0;
  srt_out_count = 0;
  srt_watching  = 1'b1;
endfunction

function automatic string srt_traffic();
  return $sformatf({"input from %0d, scratch reads %0d/%0d (lower from %0d, upper from %0d), ",
                    "scratch writes %0d/%0d (lower %0d to %0d, upper %0d to %0d), ",
                    "output writes %0d (%0d to %0d)"},
                   srt_in_first, srt_rd_count[0], srt_rd_count[1], srt_rd_first[0],
                   srt_rd_first[1], srt_wr_count[0], srt_wr_count[1], srt_wr_first[0],
                   srt_wr_last[0], srt_wr_first[1], srt_wr_last[1], srt_out_count,
                   srt_out_first, srt_out_last);
endfunction

// ==========================================================================
// Common sequences
// ==========================================================================

// Bring-up that stops the test when SORT is missing from the build or from
// the model's CAPS, because every expectation would then be UNSUPPORTED
task automatic srt_bring_up(input int unsigned log2, output bit ready);
  bit [31:0] caps;
  bring_up(log2);
  u_host.read32(OMQ_REG_CAPS, caps);
  ready = caps[OMQ_CAPS_SORT] && CAPS[OMQ_CAPS_SORT];
  if (!caps[OMQ_CAPS_SORT]) tb_error($sformatf("CAPS reads 0x%08h: SORT is not in this build", caps));
  if (!CAPS[OMQ_CAPS_SORT])
    tb_error($sformatf("bench CAPS 0x%08h has no SORT bit for the model", CAPS));
endtask

// Byte that the expectation holds and check_image compares
function automatic bit srt_expected(input longint unsigned addr);
  return exp_mask.exists(addr >> 5) && exp_mask[addr>>5][addr[4:0]] && !in_regions(addr, dontcare);
endfunction

// With +MUTATE, one expected value of the SORT jobs checked first is made
// wrong, so that a run shows the checks catch it. Row ids 0 and 1 of the
// first job whose ids are compared are swapped, or the STATUS of the first
// SORT record compared is changed when no job has two ids compared.
// +MUTATE=n instead picks the SORT job n places after the first one whose
// record is compared, counted over the whole test, and changes its ids 0
// and 1, its one id, or its STATUS when it has no id.
int srt_mutate_skip = -1;

function automatic void srt_mutate();
  int chosen = -1;
  int pick = -1;
  if (srt_mutated || !$test$plusargs("MUTATE")) return;
  void'($value$plusargs("MUTATE=%d", pick));
  if (pick >= 0 && srt_mutate_skip < 0) srt_mutate_skip = pick;
  foreach (jobs[i]) begin
    omq_desc_t       desc;
    omq_job_t        job;
    longint unsigned record;
    omq_ref_load(tb_mem, jobs[i].desc_addr, desc, job);
    if (desc.opcode != OMQ_OP_SORT) continue;
    record = u_host.ring_cmpl[jobs[i].ring] + 32 * jobs[i].slot;
    if (pick >= 0) begin
      if (!srt_expected(record + OMQ_CMPL_STATUS)) continue;
      if (srt_mutate_skip > 0) begin
        srt_mutate_skip--;
        continue;
      end
      srt_mutate_one(i, job.out_addr);
      return;
    end
    if (chosen < 0 && srt_expected(record + OMQ_CMPL_STATUS)) chosen = i;
    if (srt_expected(job.out_addr) && srt_expected(job.out_addr + 7)) begin
      srt_mutate_swap(i, job.out_addr);
      return;
    end
  end
  if (chosen >= 0) srt_mutate_status(chosen);
endfunction

function automatic void srt_mutate_swap(input int index, input longint unsigned out_addr);
  longint unsigned first  = omq_mem_rd(exp_data, out_addr, 4);
  longint unsigned second = omq_mem_rd(exp_data, out_addr + 4, 4);
  omq_mem_wr(exp_data, out_addr, 4, second);
  omq_mem_wr(exp_data, out_addr + 4, 4, first);
  srt_mutated = 1'b1;
  $display("mutate: row ids 0 and 1 of job %0d swapped in the expectation", index);
endfunction

function automatic void srt_mutate_status(input int index);
  longint unsigned key = (u_host.ring_cmpl[jobs[index].ring] + 32 * jobs[index].slot) >> 5;
  exp_data[key][8*OMQ_CMPL_STATUS] ^= 1'b1;
  srt_mutated = 1'b1;
  $display("mutate: STATUS of job %0d changed in the expectation", index);
endfunction

function automatic void srt_mutate_one(input int index, input longint unsigned out_addr);
  if (srt_expected(out_addr) && srt_expected(out_addr + 7)) begin
    srt_mutate_swap(index, out_addr);
  end else if (srt_expected(out_addr)) begin
    longint unsigned id = omq_mem_rd(exp_data, out_addr, 4);
    omq_mem_wr(exp_data, out_addr, 4, id ^ 1);
    srt_mutated = 1'b1;
    $display("mutate: row id 0 of job %0d changed in the expectation", index);
  end else begin
    srt_mutate_status(index);
  end
endfunction

// Dump every SORT job of the list and run the NumPy checker over them
function automatic void srt_numpy(input string tag, ref omq_mem_t inputs);
  string dir;
  string script;
  int    dumped = 0;
  int    rc;
  if (!$value$plusargs("NUMPY_SORT=%s", script)) script = "dv/numpy/check_sort.py";
  dir = $sformatf("%s/%s_%0d_%0d", dump_dir, test_name, seed, srt_dumps++);
  void'($system({"rm -rf ", dir}));
  foreach (jobs[i]) begin
    omq_desc_t desc;
    omq_job_t  job;
    omq_ref_load(inputs, jobs[i].desc_addr, desc, job);
    if (desc.opcode != OMQ_OP_SORT) continue;
    if (omq_dump_pkg::omq_dump_job($sformatf("%s/job%0d", dir, i), inputs, tb_mem,
                                   jobs[i].desc_addr, jobs[i].ring, jobs[i].slot,
                                   u_host.ring_cmpl[jobs[i].ring], CAPS))
      dumped++;
  end
  if (dumped == 0) begin
    tb_error($sformatf("%s: no SORT job for the NumPy checker", tag));
    return;
  end
  $fflush();
  rc = $system({"python3 -B ", script, " ", dir});
  if (rc != 0) tb_error($sformatf("%s: NumPy checker failed on %s (status %0d)", tag, dir, rc));
endfunction

// Run every posted job, check them against the model and NumPy, start
// afresh. Without a limit the wait allows 30 cycles a row and 100,000 more.
task automatic srt_run(input string tag, input longint unsigned limit = 0,
                       input bit numpy = 1'b1);
  omq_mem_t        inputs;
  longint unsigned rows = 0;
  foreach (jobs[i]) rows += omq_mem_rd(tb_mem, jobs[i].desc_addr + OMQ_DESC_ROWS_A, 4);
  if (limit == 0) limit = 100_000 + 30 * rows;
  if (numpy) inputs = tb_mem;
  $display("%s: %0d jobs, %0d rows posted at cycle %0d", tag, jobs.size(), rows, cycle);
  $fflush();
  for (int r = 0; r < 4; r++) u_host.write_tail(r);
  grp_drain(tag, limit);
  void'(check_jobs(tag));
  if (numpy) srt_numpy(tag, inputs);
  expect_clear();
  mem_clear_data();
  jobs.delete();
endtask

task automatic srt_post(input int ring, input omq_gen_sort_spec_t spec,
                        output omq_gen_info_t info);
  omq_gen_sort_job(tb_mem, used, knobs, next_desc(ring), spec, info);
  post_job(ring, info, 1'b0);
endtask

function automatic longint unsigned srt_half_rows(input int unsigned rows);
  omq_desc_t desc;
  desc.rows_a = rows;
  return omq_ref_sort_half(desc);
endfunction

// Random order and null placement of every key
function automatic void srt_orders(ref omq_gen_sort_spec_t spec);
  for (int k = 0; k < 4; k++) begin
    spec.descending[k]  = $urandom % 2;
    spec.nulls_first[k] = $urandom % 2;
  end
endfunction

// Posts a job whose record is expected to carry a fault found while it runs
task automatic srt_post_fault(input int ring, input omq_gen_info_t info, input byte unsigned status,
                              input string text, output job_t job);
  job.ring      = ring;
  job.index     = u_host.ring_tail[ring];
  job.slot      = u_host.ring_slot(ring, job.index);
  job.desc_addr = info.desc_addr;
  job.status    = status;
  job.rows_out  = 0;
  job.text      = text;
  omq_ref_out_regions(tb_mem, job.desc_addr, dontcare);
  omq_ref_record(tb_mem, job.desc_addr, ring, job.slot, u_host.ring_cmpl[ring], status, 0, 1'b1,
                 exp_data, exp_mask);
  jobs.push_back(job);
  u_host.ring_tail[ring] = (u_host.ring_tail[ring] + 1) & 16'hffff;
  u_host.write_tail(ring);
endtask

// Wait for the first input read (run generation) or the first scratch read
// (merge) of the watched job
task automatic srt_wait(input bit merge, output bit found);
  int unsigned waited;
  waited = 0;
  while (!(merge ? srt_rd_count[0] + srt_rd_count[1] > 0 : srt_in_seen) && waited < 4_000_000)
  begin
    @(posedge clk);
    waited++;
  end
  found = merge ? srt_rd_count[0] + srt_rd_count[1] > 0 : srt_in_seen;
endtask

function automatic bit srt_in_runs();
  return srt_in_seen && srt_rd_count[0] + srt_rd_count[1] == 0;
endfunction

// The final pass writes row ids as it merges, so a pass runs until the
// output has all its bursts
function automatic bit srt_in_merge();
  return srt_rd_count[0] + srt_rd_count[1] > 0 && srt_out_count < srt_out_need;
endfunction

// ==========================================================================
// Functional tests
// ==========================================================================

// 65,536 rows on two keys, and the first 100 of the same data
task automatic test_sort_64k();
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  longint unsigned    values [];
  bit                 valid  [];
  bit                 ready;
  max_cycles = 20_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  memory_stress(5);
  omq_gen_sort_plain_spec(65536, 2, OMQ_TYPE_INT64, spec);
  spec.distinct[0]    = 1000;
  spec.type_code[1]   = OMQ_TYPE_DOUBLE;
  spec.spread[1]      = 2;
  spec.nullable[1]    = 1'b1;
  spec.null_pct[1]    = 10;
  spec.descending[1]  = 1'b1;
  spec.nulls_first[1] = 1'b1;
  omq_gen_sort_values(spec, values, valid);
  omq_gen_sort_build(tb_mem, used, knobs, next_desc(0), spec, values, valid, info);
  post_job(0, info, 1'b0);
  spec.topn = 100;
  omq_gen_sort_build(tb_mem, used, knobs, next_desc(1), spec, values, valid, info);
  post_job(1, info, 1'b0);
  if (info.selected != 100) tb_error($sformatf("64k: top-100 job writes %0d ids", info.selected));
  srt_run("64k");
endtask

// Keys that all compare equal: one value, -0 and +0, NaNs of many bits,
// nulls with junk under them, over one run and over two merge passes
task automatic test_sort_equal();
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  longint unsigned    values [];
  bit                 valid  [];
  bit                 ready;
  longint unsigned    nans   [] = '{64'h7FF8_0000_0000_0000, 64'hFFF8_0000_0000_0000,
                                    64'h7FF0_0000_0000_0001, 64'h7FFF_FFFF_FFFF_FFFF,
                                    64'hFFF4_0000_DEAD_BEEF};
  max_cycles = 20_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  memory_stress(5);

  omq_gen_sort_plain_spec(5000, 1, OMQ_TYPE_INT32, spec);
  spec.distinct[0] = 1;
  srt_post(0, spec, info);
  omq_gen_sort_plain_spec(1500, 3, OMQ_TYPE_INT8, spec);
  spec.type_code[1] = OMQ_TYPE_DOUBLE;
  spec.type_code[2] = OMQ_TYPE_DECIMAL64;
  for (int c = 0; c < 3; c++) spec.distinct[c] = 1;
  srt_orders(spec);
  omq_gen_sort_values(spec, values, valid);
  foreach (valid[i]) if (i >= spec.rows && i < 2 * spec.rows)
    values[i] = $urandom % 2 ? 64'h0 : 64'h8000_0000_0000_0000;
  omq_gen_sort_build(tb_mem, used, knobs, next_desc(1), spec, values, valid, info);
  post_job(1, info, 1'b0);
  omq_gen_sort_plain_spec(3000, 1, OMQ_TYPE_DOUBLE, spec);
  srt_orders(spec);
  omq_gen_sort_values(spec, values, valid);
  foreach (values[i]) values[i] = nans[$urandom%nans.size()];
  omq_gen_sort_build(tb_mem, used, knobs, next_desc(2), spec, values, valid, info);
  post_job(2, info, 1'b0);
  omq_gen_sort_plain_spec(3000, 2, OMQ_TYPE_INT16, spec);
  spec.nullable[0] = 1'b1;
  spec.null_pct[0] = 100;
  spec.distinct[1] = 1;
  srt_orders(spec);
  srt_post(3, spec, info);
  srt_run("equal keys");

  // 20 runs, so two merge passes
  omq_gen_sort_plain_spec(40000, 1, OMQ_TYPE_INT64, spec);
  spec.distinct[0] = 1;
  srt_orders(spec);
  srt_post(0, spec, info);
  srt_run("equal keys over two passes");
endtask

// Nullable keys at every null rate, random values under the nulls
task automatic test_sort_nulls();
  int unsigned        rates [] = '{1, 10, 50, 90, 100, 30};
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  bit                 ready;
  max_cycles = 20_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  memory_stress(10);
  foreach (rates[i]) begin
    omq_gen_sort_plain_spec(omq_gen_range(300, 4500), i % 3 + 1, OMQ_TYPE_INT32, spec);
    spec.type_code[1] = OMQ_TYPE_DOUBLE;
    spec.type_code[2] = OMQ_TYPE_INT8;
    for (int c = 0; c < spec.keys; c++) begin
      spec.nullable[c] = 1'b1;
      spec.null_pct[c] = c == 0 ? rates[i] : rates[(i+c)%rates.size()];
      spec.distinct[c] = omq_gen_range(1, 5);
    end
    srt_orders(spec);
    srt_post(i % 4, spec, info);
  end
  srt_run("nulls");
endtask

// Every combination of order and null placement on two keys
task automatic test_sort_order();
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  bit                 ready;
  max_cycles = 20_000_000;
  srt_bring_up(5, ready);
  if (!ready) return;
  memory_stress(10);
  for (int mode = 0; mode < 16; mode++) begin
    omq_gen_sort_plain_spec(mode % 4 == 3 ? omq_gen_range(2049, 4000) : omq_gen_range(200, 1500),
                            2, OMQ_TYPE_INT16, spec);
    spec.type_code[1] = OMQ_TYPE_INT64;
    for (int c = 0; c < 2; c++) begin
      spec.nullable[c] = 1'b1;
      spec.null_pct[c] = 20;
      spec.distinct[c] = c == 0 ? 5 : 7;
    end
    spec.descending[0]  = mode[0];
    spec.nulls_first[0] = mode[1];
    spec.descending[1]  = mode[2];
    spec.nulls_first[1] = mode[3];
    srt_post(mode % 4, spec, info);
    if (mode % 8 == 7) srt_run($sformatf("orders up to %0d", mode));
  end
endtask

// Doubles with -0, +0, infinities, NaNs and subnormals, every order
task automatic test_sort_doubles();
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  bit                 ready;
  max_cycles = 20_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  memory_stress(10);
  for (int mode = 0; mode < 4; mode++) begin
    omq_gen_sort_plain_spec(omq_gen_range(500, 5000), 1, OMQ_TYPE_DOUBLE, spec);
    spec.spread[0]      = 2;
    spec.nullable[0]    = mode > 1;
    spec.null_pct[0]    = 15;
    spec.descending[0]  = mode[0];
    spec.nulls_first[0] = mode[1];
    srt_post(mode, spec, info);
  end
  for (int n = 0; n < 2; n++) begin
    omq_gen_sort_plain_spec(omq_gen_range(1000, 3000), 2, OMQ_TYPE_DOUBLE, spec);
    spec.spread[0]   = 2;
    spec.spread[1]   = 2;
    spec.distinct[0] = 12;
    spec.nullable[1] = 1'b1;
    spec.null_pct[1] = 10;
    srt_orders(spec);
    srt_post(n, spec, info);
  end
  srt_run("doubles");
endtask

// One to four keys of mixed widths up to 24 bytes, and random layouts
task automatic test_sort_keys();
  byte unsigned       sets  [7][4];
  int unsigned        count [7];
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  bit                 ready;
  max_cycles = 20_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  memory_stress(10);
  sets[0] = '{OMQ_TYPE_INT64, OMQ_TYPE_DOUBLE, OMQ_TYPE_DECIMAL64, 0};
  sets[1] = '{OMQ_TYPE_INT8, OMQ_TYPE_INT16, OMQ_TYPE_INT32, OMQ_TYPE_INT64};
  sets[2] = '{OMQ_TYPE_DATE, OMQ_TYPE_DOUBLE, OMQ_TYPE_INT16, OMQ_TYPE_INT8};
  sets[3] = '{OMQ_TYPE_DOUBLE, OMQ_TYPE_DOUBLE, OMQ_TYPE_INT32, OMQ_TYPE_INT32};
  sets[4] = '{OMQ_TYPE_INT64, OMQ_TYPE_DATE, OMQ_TYPE_INT32, OMQ_TYPE_INT64};
  sets[5] = '{OMQ_TYPE_INT8, 0, 0, 0};
  sets[6] = '{OMQ_TYPE_INT16, OMQ_TYPE_DECIMAL64, 0, 0};
  count   = '{3, 4, 4, 4, 4, 1, 2};
  for (int n = 0; n < 7; n++) begin
    omq_gen_sort_plain_spec(omq_gen_range(500, 4000), count[n], OMQ_TYPE_INT8, spec);
    for (int c = 0; c < count[n]; c++) begin
      spec.type_code[c] = sets[n][c];
      spec.spread[c]    = $urandom % 3;
      spec.distinct[c]  = c + 1 < count[n] ? omq_gen_range(2, 6) : 0;
    end
    srt_orders(spec);
    srt_post(n % 4, spec, info);
  end
  srt_run("key sets");

  // Random layouts, each key count in turn
  knobs.max_rows = 4000;
  for (int batch = 0; batch < 2; batch++) begin
    for (int k = 1; k <= 4; k++) begin
      do omq_gen_sort_random_spec(knobs, spec); while (spec.keys != k);
      spec.cap_mode = OMQ_CAP_ENOUGH;
      srt_post($urandom_range(3), spec, info);
    end
    srt_run($sformatf("random keys %0d", batch));
  end
endtask

// A predicate that selects part of the rows, on a key and on another column
task automatic test_sort_predicate();
  int unsigned        pcts [] = '{10, 50, 90, 30};
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  bit                 ready;
  max_cycles = 20_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  memory_stress(10);
  foreach (pcts[i]) begin
    omq_gen_sort_plain_spec(i == 3 ? 10000 : omq_gen_range(500, 3000), 2, OMQ_TYPE_INT32, spec);
    spec.ncols        = 3;
    spec.type_code[2] = OMQ_TYPE_DOUBLE;
    spec.nullable[2]  = 1'b1;
    spec.null_pct[2]  = 10;
    spec.distinct[0]  = 20;
    spec.nleaves      = 1;
    spec.pred_col     = i % 2 ? 0 : 2;
    spec.sel_pct      = pcts[i];
    srt_orders(spec);
    srt_post(i % 4, spec, info);
    if (info.selected == 0 || info.selected == spec.rows)
      tb_error($sformatf("predicate: %0d of %0d rows selected", info.selected, spec.rows));
  end
  for (int n = 0; n < 4; n++) begin
    omq_gen_sort_plain_spec(omq_gen_range(500, 3000), 1, OMQ_TYPE_INT64, spec);
    spec.ncols   = 4;
    spec.nleaves = omq_gen_range(2, 4);
    for (int c = 1; c < 4; c++) begin
      spec.type_code[c] = $urandom % 7;
      spec.nullable[c]  = 1'b1;
      spec.null_pct[c]  = 20;
      spec.spread[c]    = 0;
    end
    srt_orders(spec);
    srt_post(n, spec, info);
  end
  srt_run("predicate");
endtask

// Zero rows, one row, one full run, one run and a row
task automatic test_sort_small();
  int unsigned        rows [] = '{0, 1, 2, 2047, 2048, 2049, 0, 1};
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  bit                 ready;
  max_cycles = 20_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  memory_stress(10);
  foreach (rows[i]) begin
    omq_gen_sort_plain_spec(rows[i], 1, i % 2 ? OMQ_TYPE_INT32 : OMQ_TYPE_DOUBLE, spec);
    spec.nullable[0] = i > 5;
    spec.null_pct[0] = 50;
    spec.distinct[0] = 50;
    if (rows[i] <= OMQ_SORT_RUN_ROWS && i % 2 == 0) spec.scratch_mode = OMQ_SCR_NONE;
    srt_orders(spec);
    srt_post(i % 4, spec, info);
  end
  srt_run("small");
endtask

// Up to 16 runs take one merge pass and more take two: check the output and
// the halves each pass uses
task automatic test_sort_runs();
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  bit                 ready;
  int unsigned        passes;
  int unsigned        final_half;
  int unsigned        rows;
  if (!$value$plusargs("ROWS=%d", rows)) rows = OMQ_SORT_FAN_IN * OMQ_SORT_RUN_ROWS;
  max_cycles = 20_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  memory_stress(5);
  omq_gen_sort_plain_spec(rows, 2, OMQ_TYPE_INT32, spec);
  spec.distinct[0]  = 300;
  spec.type_code[1] = OMQ_TYPE_INT16;
  spec.nullable[1]  = 1'b1;
  spec.null_pct[1]  = 5;
  srt_orders(spec);
  srt_post(0, spec, info);
  srt_watch(info);
  passes     = omq_ref_sort_passes(info.selected);
  final_half = (passes - 1) % 2;
  srt_run($sformatf("%0d rows", rows));
  $display("runs %0d: %0d merge passes expected, %s", rows, passes, srt_traffic());
  if (srt_wr_count[0] == 0 || srt_rd_count[0] == 0)
    tb_error($sformatf("runs %0d: runs not written to and read from the lower half", rows));
  if (passes == 1 && srt_wr_count[1] + srt_rd_count[1] != 0)
    tb_error($sformatf("runs %0d: upper half used with one merge pass", rows));
  if (passes == 2 && (srt_wr_count[1] == 0 || srt_rd_count[1] == 0))
    tb_error($sformatf("runs %0d: upper half not used with two merge passes", rows));
  if (srt_out_count == 0 || srt_rd_count[final_half] == 0 ||
      srt_rd_last[final_half] < srt_rd_last[1-final_half])
    tb_error($sformatf("runs %0d: final pass does not read the half the pass before wrote", rows));
endtask

// TOPN of 1, of the row count and above it, with a predicate, at CAPACITY
task automatic test_sort_topn();
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  bit                 ready;
  int unsigned        rows;
  max_cycles = 20_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  memory_stress(10);
  for (int n = 0; n < 8; n++) begin
    rows = n < 4 ? 6000 : omq_gen_range(100, 2000);
    omq_gen_sort_plain_spec(rows, 2, OMQ_TYPE_INT64, spec);
    spec.distinct[0]  = 40;
    spec.type_code[1] = OMQ_TYPE_DATE;
    srt_orders(spec);
    case (n % 4)
      0:       spec.topn = 1;
      1:       spec.topn = rows;
      2:       spec.topn = rows + omq_gen_range(1, 1000);
      default: spec.topn = omq_gen_range(2, rows - 1);
    endcase
    if (n == 7) begin
      spec.ncols    = 3;
      spec.nleaves  = 1;
      spec.pred_col = 2;
      spec.sel_pct  = 40;
      spec.topn     = rows / 2;
    end
    if (n == 3 || n == 6) begin
      spec.cap_mode = OMQ_CAP_GIVEN;
      spec.capacity = n == 3 ? spec.topn : (spec.topn < rows ? spec.topn : rows) - 1;
    end
    srt_post(n % 4, spec, info);
    grp_expect(info, n == 6 ? OMQ_ST_CAPACITY : OMQ_ST_OK, $sformatf("topn %0d", n));
    if (n % 4 == 3) srt_run($sformatf("topn up to %0d", n));
  end
endtask

// Faults found before the job starts, and jobs that need no scratch area
task automatic test_sort_malformed();
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  bit                 ready;
  max_cycles = 20_000_000;
  srt_bring_up(5, ready);
  if (!ready) return;
  memory_stress(10);
  for (int rep = 0; rep < 2; rep++)
    for (int v = 0; v < OMQ_GEN_SORT_BAD; v++) begin
      omq_gen_sort_bad(tb_mem, used, knobs, next_desc(0), v, info);
      post_job(0, info, 1'b0);
      if (v % 6 == 5) srt_run($sformatf("malformed up to %0d", v), 0, 1'b0);
    end
  srt_run("malformed", 0, 1'b0);

  // 2,048 rows with no scratch area or a short one complete
  for (int n = 0; n < 2; n++) begin
    omq_gen_sort_plain_spec(OMQ_SORT_RUN_ROWS, 1, OMQ_TYPE_INT64, spec);
    spec.scratch_mode = n == 0 ? OMQ_SCR_NONE : OMQ_SCR_SHORT;
    srt_post(n, spec, info);
    grp_expect(info, OMQ_ST_OK, "no scratch");
  end
  srt_run("no scratch");
endtask

// CAPACITY below, at and above the ids written
task automatic test_sort_capacity();
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  bit                 ready;
  max_cycles = 20_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  memory_stress(10);
  for (int n = 0; n < 9; n++) begin
    omq_gen_sort_plain_spec(n < 3 ? omq_gen_range(2049, 5000) : omq_gen_range(50, 2000), 1,
                            OMQ_TYPE_INT32, spec);
    spec.cap_mode = n % 3 == 0 ? OMQ_CAP_SMALL : n % 3 == 1 ? OMQ_CAP_EXACT : OMQ_CAP_GIVEN;
    spec.capacity = spec.rows + 1;
    if (n == 8) spec.capacity = spec.rows - 1;
    srt_post(n % 4, spec, info);
    grp_expect(info, n % 3 == 0 || n == 8 ? OMQ_ST_CAPACITY : OMQ_ST_OK, "capacity");
  end
  omq_gen_sort_plain_spec(0, 1, OMQ_TYPE_INT32, spec);
  spec.cap_mode = OMQ_CAP_GIVEN;
  spec.capacity = 0;
  srt_post(0, spec, info);
  srt_run("capacity");
endtask

// ==========================================================================
// Abort, errors and reset
// ==========================================================================

// Abort in run generation and in a merge pass, then a job on another ring
task automatic test_sort_abort();
  int unsigned        landed [2];
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  bit                 ready;
  landed     = '{0, 0};
  max_cycles = 40_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  check_reads_drained = 1'b1;
  u_host.max_delay    = 0;
  for (int n = 0; n < 8; n++) begin
    int         target;
    int         ring;
    int         other;
    bit         found;
    bit         in_phase;
    job_t       job;
    bit [255:0] seen;
    target = n % 2;
    ring   = $urandom_range(3);
    other  = (ring + 1 + $urandom_range(2)) % 4;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(n % 3 ? 10 : 0);
    omq_gen_sort_plain_spec(omq_gen_range(6000, 12000), 2, OMQ_TYPE_INT64, spec);
    spec.type_code[1] = OMQ_TYPE_INT32;
    srt_orders(spec);
    omq_gen_sort_job(tb_mem, used, knobs, next_desc(ring), spec, info);
    exp_data.delete();
    exp_mask.delete();
    expect_job(ring, info.text, job);
    srt_watch(info);
    u_host.write_tail(ring);
    srt_wait(target, found);
    if (!found) tb_error($sformatf("sort abort %0d: %s never started", n,
                                   target ? "merge" : "run generation"));
    u_host.wait_cycles(target ? $urandom_range(10, 3000) : $urandom_range(10, 4000));
    in_phase = target ? srt_in_merge() : srt_in_runs();
    u_host.ring_abort(ring);
    in_phase = in_phase && (target ? srt_in_merge() : srt_in_runs());
    grp_drain(test_name, 1_000_000);
    u_host.expect32(u_host.ring_reg(ring, OMQ_RING_HEAD), (job.index + 1) & 16'hffff, 32'hffff);
    settle_abort($sformatf("sort abort %0d", n), job, exp_data, exp_mask);
    seen = '0;
    if (tb_mem.exists((u_host.ring_cmpl[ring] + 32 * job.slot) >> 5))
      seen = tb_mem[(u_host.ring_cmpl[ring] + 32 * job.slot) >> 5];
    if (seen[8*OMQ_CMPL_STATUS+:8] == OMQ_ST_ABORTED && in_phase) landed[target]++;

    omq_gen_sort(tb_mem, used, knobs, next_desc(other), info);
    post_job(other, info);
    grp_drain(test_name, 1_000_000);
    void'(check_jobs($sformatf("sort abort %0d", n)));
    if (record_events.size() != 2)
      tb_error($sformatf("sort abort %0d: %0d completion records, expected 2", n,
                         record_events.size()));
    u_host.ring_ctrl(ring, 0, 1'b1);
  end
  $display("sort abort: %0d in run generation, %0d in a merge pass", landed[0], landed[1]);
  foreach (landed[i])
    if (landed[i] == 0)
      tb_error($sformatf("sort abort: no abort landed in %s", i ? "a merge pass" : "run generation"));
endtask

// Read or write error in run generation and in a merge pass, each followed
// by a clean job. Run generation reads the input and writes the lower
// scratch half, the first merge pass reads the lower half and writes the
// upper half or, when it is the final pass, the output.
task automatic test_sort_errors(input bit write);
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  bit                 ready;
  max_cycles = 40_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  memory_stress(5);
  for (int n = 0; n < (write ? 7 : 6); n++) begin
    job_t            job;
    longint unsigned addr;
    longint unsigned scratch;
    bit [1:0]        resp;
    byte unsigned    status;
    bit              merge;
    bit              wide;
    string           where;
    resp  = n % 2 ? 2'b11 : 2'b10;
    merge = n >= 3;
    wide  = write && n == 6;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    err_clear();
    omq_gen_sort_plain_spec(wide ? 34817 : omq_gen_range(5000, 9000), 1, OMQ_TYPE_INT64, spec);
    spec.nullable[0] = n % 3 == 1;
    spec.null_pct[0] = 10;
    srt_orders(spec);
    omq_gen_sort_job(tb_mem, used, knobs, next_desc(0), spec, info);
    scratch = omq_mem_rd(tb_mem, info.desc_addr + OMQ_DESC_SCR_ADDR, 8);
    if (wide) begin
      addr  = scratch + srt_half_rows(spec.rows) + 128 * omq_gen_range(1, 4000);
      where = "upper scratch half in the first merge pass";
    end else if (merge && write) begin
      addr  = info.out_addr + 128 * omq_gen_range(1, 4 * spec.rows / 128 - 2) + 32;
      where = "output in the final merge pass";
    end else if (merge || write) begin
      addr  = scratch + 128 * omq_gen_range(1, 32 * spec.rows / 128 - 2) + 32 * (n % 4);
      where = merge ? "lower scratch half in the merge pass" : "lower scratch half in run generation";
    end else begin
      addr  = n == 1 ? info.nulls_addr[0] + 128 * omq_gen_range(1, 3)
                                         : info.values_addr[0] + 128 * omq_gen_range(2, 300);
      where = "input in run generation";
    end
    if (write) status = resp == 2'b10 ? OMQ_ST_WRITE_SLVERR : OMQ_ST_WRITE_DECERR;
    else status = resp == 2'b10 ? OMQ_ST_READ_SLVERR : OMQ_ST_READ_DECERR;
    err_add(addr, 32, resp, write);
    srt_watch(info);
    srt_post_fault(0, info, status, $sformatf("sort %s error at 0x%0h on the %s: %s",
                                              write ? "write" : "read", addr, where, info.text),
                   job);
    grp_drain(test_name, 2_000_000);
    void'(check_jobs(job.text));
    $display("sort error %0d: %s", n, srt_traffic());

    expect_clear();
    jobs.delete();
    err_clear();
    omq_gen_sort(tb_mem, used, knobs, next_desc(0), info);
    post_job(0, info, 1'b0);
    srt_run($sformatf("sort after %s error %0d", write ? "write" : "read", n));
  end
endtask

// Reset in a merge pass, then sorts on the same engine
task automatic test_sort_reset();
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  job_t               job;
  bit                 ok;
  bit                 found;
  bit                 ready;
  max_cycles = 40_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  for (int n = 0; n < 4; n++) begin
    int ring;
    ring = n % 4;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(n % 2 ? 10 : 0);
    omq_gen_sort_plain_spec(omq_gen_range(8000, 12000), 2, OMQ_TYPE_INT32, spec);
    spec.type_code[1] = OMQ_TYPE_DOUBLE;
    spec.distinct[0]  = 100;
    srt_orders(spec);
    omq_gen_sort_job(tb_mem, used, knobs, next_desc(ring), spec, info);
    expect_job(ring, info.text, job);
    srt_watch(info);
    u_host.write_tail(ring);
    srt_wait(1'b1, found);
    u_host.wait_cycles($urandom_range(20, 4000));
    if (!srt_in_merge())
      tb_error($sformatf("sort reset %0d: no merge pass running at the reset (%s)", n,
                         srt_traffic()));

    reset_with_qch(5, 1'b1);
    u_qch.to_run(ok);

    expect_clear();
    mem_clear_data();
    jobs.delete();
    srt_watching = 1'b0;
    for (int r = 0; r < 4; r++) u_host.ring_setup(r, ring_base_addr(r), 4, ring_cmpl_addr(r));
    u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
    u_host.write32(OMQ_REG_CTRL, 32'h1);
    omq_gen_sort_plain_spec(omq_gen_range(3000, 7000), 1, OMQ_TYPE_INT64, spec);
    spec.distinct[0] = 500;
    srt_orders(spec);
    srt_post((n + 1) % 4, spec, info);
    omq_gen_sort(tb_mem, used, knobs, next_desc((n + 2) % 4), info);
    post_job((n + 2) % 4, info, 1'b0);
    srt_run($sformatf("sort after reset %0d", n));
  end
endtask

// ==========================================================================
// Rates
// ==========================================================================

// 16 runs of one INT64 key against a 200-cycle memory. Each rate is taken
// between the first and the last write burst of its phase, so the memory
// round trip and the first run, which must be complete before any of it is
// written, stay out of the window. Run generation is timed on the writes of
// the lower scratch half, the final merge pass on the output writes. The
// records of the first burst were made before the window opened.
task automatic test_sort_rate(input string name, input bit equal);
  omq_gen_sort_spec_t spec;
  omq_gen_info_t      info;
  job_t               job;
  bit                 ready;
  real                rate;
  real                bound;
  longint unsigned    first;
  longint unsigned    last;
  longint unsigned    lead;
  if (!$value$plusargs("BOUND=%f", bound)) bound = 0.99;
  max_cycles = 8_000_000;
  srt_bring_up(4, ready);
  if (!ready) return;
  memory_stress(0);
  u_mem.rd_latency = 200;
  expect_clear();
  omq_gen_sort_plain_spec(OMQ_SORT_FAN_IN * OMQ_SORT_RUN_ROWS, 1, OMQ_TYPE_INT64, spec);
  if (equal) spec.distinct[0] = 1;
  omq_gen_sort_job(tb_mem, used, knobs, next_desc(0), spec, info);
  expect_job(0, info.text, job);
  srt_watch(info);
  u_host.write_tail(0);
  grp_drain(test_name, 1_000_000);
  void'(check_jobs({"sort rate ", name}));
  $display("sort rate %s: %s", name, srt_traffic());

  if (name == "runs") begin
    first = srt_wr_first[0];
    last  = srt_wr_last[0];
    lead  = srt_wr_lead[0];
  end else begin
    first = srt_out_first;
    last  = srt_out_last;
    lead  = srt_out_lead;
  end
  if (!srt_in_seen || srt_wr_count[0] < 2 || srt_rd_count[0] == 0 || srt_out_count < 2 ||
      last <= first || lead >= info.selected) begin
    tb_error($sformatf("sort rate %s: phases not seen on the memory port", name));
    return;
  end
  rate = (info.selected - lead) / real'(last - first);
  $display("SORT_RATE %s %0.3f", name, rate);
  $display("sort rate %s: %0d records from cycle %0d to %0d", name, info.selected - lead, first,
           last);
  if (rate < bound) tb_error($sformatf("sort rate %s: %0.3f records a cycle, below %0.2f", name,
                                       rate, bound));
endtask

// ==========================================================================
// Test selection
// ==========================================================================

task automatic test_sort_named(input string name);
  case (name)
    "sort_64k":        test_sort_64k();
    "sort_equal":      test_sort_equal();
    "sort_nulls":      test_sort_nulls();
    "sort_order":      test_sort_order();
    "sort_doubles":    test_sort_doubles();
    "sort_keys":       test_sort_keys();
    "sort_predicate":  test_sort_predicate();
    "sort_small":      test_sort_small();
    "sort_runs_16":    test_sort_runs();
    "sort_runs_17":    test_sort_runs();
    "sort_topn":       test_sort_topn();
    "sort_malformed":  test_sort_malformed();
    "sort_capacity":   test_sort_capacity();
    "sort_abort":      test_sort_abort();
    "sort_rderr":      test_sort_errors(1'b0);
    "sort_wrerr":      test_sort_errors(1'b1);
    "sort_reset":      test_sort_reset();
    "sort_rate_runs":  test_sort_rate("runs", 1'b0);
    "sort_rate_merge": test_sort_rate("merge", 1'b0);
    "sort_rate_equal": test_sort_rate("equal", 1'b1);
    default:           tb_error($sformatf("unknown test %s", name));
  endcase
endtask
