// ============================================================================
// tb_top_ring_tests.svh : ring register and read response tests of tb_top
// ============================================================================

// ==========================================================================
// One job at a time on ring 0
// ==========================================================================

longint unsigned ring_job_limit = 10_000;

// Runs the jobs posted since the last call. A job that leaves no record
// within ring_job_limit cycles is reported with STATUS, then aborted so
// that the next case finds an idle ring.
task automatic ring_run(input string tag);
  longint unsigned        start;
  bit              [31:0] head;
  bit              [31:0] status;
  bit                     done;
  int unsigned            mask;
  mask  = (1 << u_host.ring_log2[0]) - 1;
  start = cycle;
  u_host.write_tail(0);
  do begin
    u_host.wait_cycles(40);
    u_host.read32(u_host.ring_reg(0, OMQ_RING_HEAD), head);
    done = ((head ^ u_host.ring_tail[0]) & mask) == 0;
  end while (!done && cycle - start < ring_job_limit);
  if (done) begin
    u_host.wait_cycles(20);
    void'(check_jobs(tag));
  end else begin
    u_host.read32(OMQ_REG_STATUS, status);
    tb_error($sformatf(
             "%s: no record after %0d cycles, STATUS 0x%08h, %0d reads and %0d writes outstanding",
             tag,
             ring_job_limit,
             status,
             ar_count - r_count,
             aw_count - b_count
             ));
    u_host.ring_abort(0);
    wait_drain();
    u_host.ring_ctrl(0, 0, 1'b1);
  end
  head_seen = u_host.ring_tail[0];
  expect_clear();
  jobs.delete();
  mem_clear_data();
endtask

// ==========================================================================
// LIKE over string columns without a byte
// ==========================================================================

function automatic void ring_add_offset(input int unsigned offset, input bit is_null = 1'b0);
  like_offsets.push_back(offset);
  like_nulls.push_back(is_null);
endfunction

// rows empty rows at offset[0] = first, all null when nulls is set
function automatic void ring_empty_rows(input int unsigned first, input int unsigned rows,
                                        input bit nulls = 1'b0);
  like_rows_clear(first);
  repeat (rows) ring_add_offset(first, nulls);
endfunction

// FILTER of the rows above, column 0 STRING with one LIKE or ILIKE leaf and
// column 1 INT32 projected. The record and output come from the model.
// want_rows, when not negative, is the selected row count worked out by
// hand, which the model must give too.
task automatic ring_like_job(input string tag, input string pattern, input byte unsigned oper,
                             input int want_rows = -1);
  string name;
  name = $sformatf("%s '%s'", tag, pattern);
  like_pattern(pattern);
  like_post(name, oper, 0, 2);
  if (want_rows >= 0 && jobs[$].rows_out != want_rows)
    tb_error(
        $sformatf(
        "%s: the model selects %0d rows, %0d worked out by hand", name, jobs[$].rows_out, want_rows
        ));
  ring_run(name);
endtask

task automatic test_ring_like_empty();
  string       patterns [] = '{"", "%", "a%", "_", "%%"};
  int          selected [] = '{2, 2, 0, 0, 2};
  int unsigned firsts   [] = '{0, 1, 5, 17, 23, 32, 46, 64, 100, 127, 128, 149, 255};
  int unsigned row_picks[] = '{1, 2, 7, 8, 9, 16, 33, 45};

  like_bring_up();
  memory_stress(5);
  u_mem.rd_latency = 40;
  max_cycles       = 20_000_000;

  // Two empty rows at offset 23 under each pattern, LIKE and ILIKE
  foreach (patterns[k]) begin
    ring_empty_rows(23, 2);
    ring_like_job("offsets 23 23 23 like", patterns[k], OMQ_CMP_LIKE, selected[k]);
    ring_empty_rows(23, 2);
    ring_like_job("offsets 23 23 23 ilike", patterns[k], OMQ_CMP_ILIKE, selected[k]);
  end

  // Empty rows at offset[0] inside, at the start and at the end of a block
  foreach (firsts[f])
    for (int pick = 0; pick < 2; pick++) begin
      int unsigned rows;
      int          k;
      rows = row_picks[(2*f+pick)%row_picks.size()];
      k    = (f + 3 * pick) % patterns.size();
      ring_empty_rows(firsts[f], rows);
      ring_like_job(
          $sformatf("%0d empty rows at %0d", rows, firsts[f]), patterns[k],
          pick ? OMQ_CMP_ILIKE : OMQ_CMP_LIKE,
          patterns[k] == "" || patterns[k] == "%" || patterns[k] == "%%" ? int'(rows) : 0);
    end
  ring_empty_rows(149, 45);
  ring_like_job("45 empty rows at 149", "", OMQ_CMP_LIKE, 45);
  ring_empty_rows(149, 45);
  ring_like_job("45 empty rows at 149", "%", OMQ_CMP_ILIKE, 45);

  // Every row null over empty spans selects nothing
  foreach (firsts[f]) begin
    if (f % 3 != 1) continue;
    ring_empty_rows(firsts[f], 1 + f * 3, 1'b1);
    ring_like_job($sformatf("null rows at %0d", firsts[f]), patterns[f%patterns.size()],
                  OMQ_CMP_LIKE, 0);
  end

  // Offsets that go down, so that every row is empty
  foreach (patterns[k]) begin
    like_rows_clear(46);
    ring_add_offset(20);
    ring_add_offset(10);
    ring_add_offset(46);
    ring_like_job("offsets 46 20 10 46", patterns[k], OMQ_CMP_LIKE, selected[k] == 0 ? 0 : 3);
  end
  like_rows_clear(100);
  ring_add_offset(0);
  ring_add_offset(99);
  ring_add_offset(50, 1'b1);
  ring_add_offset(100);
  ring_like_job("offsets 100 0 99 50 100", "%", OMQ_CMP_LIKE, 3);
  like_rows_clear(127);
  ring_add_offset(3);
  ring_like_job("offsets 127 3", "", OMQ_CMP_ILIKE, 1);
  like_rows_clear(5);
  for (int offset = 4; offset >= 0; offset--) ring_add_offset(offset);
  ring_like_job("offsets 5 down to 0", "_", OMQ_CMP_LIKE, 0);

  // One byte among empty rows at offset 23
  like_rows_clear(23);
  like_add("");
  like_add("a");
  like_add("");
  ring_like_job("one byte at 23", "a%", OMQ_CMP_LIKE, 1);
endtask

// ==========================================================================
// HEAD after a job whose ring was reprogrammed while it ran
// ==========================================================================

// Ring 0 holds 2^3 entries with HEAD written 15, so the job runs at index 7.
// While it runs, ENABLE is cleared and BASE, CMPL and SIZE (LOG2 5) are
// written. The record goes to the CMPL captured at the start, and HEAD
// becomes 7 + 1 modulo 2^3. On the second pass the record write fails, and
// ERR holds index 7 with HEAD left in place. A job on the new ring values
// follows each pass.
task automatic test_ring_head_log2();
  omq_gen_info_t          info;
  job_t                   job;
  longint unsigned        new_base;
  longint unsigned        new_cmpl;
  longint unsigned        record_addr;
  longint unsigned        start;
  bit              [31:0] data;
  bit              [31:0] head;
  int unsigned            next_head;

  bring_up(4);
  memory_stress(5);
  u_mem.rd_latency = 100;
  for (int pass = 0; pass < 2; pass++) begin
    expect_clear();
    mem_clear_data();
    jobs.delete();
    err_clear();
    clear_done();
    u_host.ring_ctrl(0, 0, 1'b0);
    u_host.ring_setup(0, ring_base_addr(0), 3, ring_cmpl_addr(0), 0, 15, 1'b1);
    new_base = ring_base_addr(0) + 64'h4_0000;
    new_cmpl = ring_cmpl_addr(0) + 64'h4_0000;

    omq_gen_uniform(tb_mem, used, knobs, next_desc(0), 20000, 3, OMQ_TYPE_INT32, 1'b1, 1'b1, info);
    expect_job(0, info.text, job);
    if (job.slot != 7) tb_error($sformatf("head log2: job at slot %0d, not 7", job.slot));
    u_host.ring_tail[0] = 0;
    if (pass == 1) begin
      record_addr = u_host.ring_cmpl[0] + 32 * job.slot;
      err_add(record_addr, 32, 2'b10, 1'b1);
      exp_data.delete(record_addr >> 5);
      exp_mask.delete(record_addr >> 5);
      dontcare.push_back('{record_addr, 32});
    end
    u_host.write_tail(0);

    // Reprogram the ring once its job runs
    start = cycle;
    do
    u_host.read32(u_host.ring_reg(0, OMQ_RING_CTRL), data);
    while (!data[OMQ_RCTRL_ACTIVE] && cycle - start < 20_000);
    u_host.ring_ctrl(0, 0, 1'b0);
    u_host.write32(u_host.ring_reg(0, OMQ_RING_BASE_LO), new_base[31:0]);
    u_host.write32(u_host.ring_reg(0, OMQ_RING_BASE_HI), 32'(new_base[47:32]));
    u_host.write32(u_host.ring_reg(0, OMQ_RING_CMPL_LO), new_cmpl[31:0]);
    u_host.write32(u_host.ring_reg(0, OMQ_RING_CMPL_HI), 32'(new_cmpl[47:32]));
    u_host.write32(u_host.ring_reg(0, OMQ_RING_SIZE), 32'd5);
    u_host.read32(u_host.ring_reg(0, OMQ_RING_CTRL), data);
    if (!data[OMQ_RCTRL_ACTIVE])
      tb_error("head log2: the job ended before the ring was reprogrammed");
    u_host.expect32(u_host.ring_reg(0, OMQ_RING_SIZE), 32'd5);

    // Job end
    start = cycle;
    do
    u_host.read32(u_host.ring_reg(0, OMQ_RING_CTRL), data);
    while (data[OMQ_RCTRL_ACTIVE] && cycle - start < 200_000);
    u_host.wait_cycles(50);
    u_host.read32(u_host.ring_reg(0, OMQ_RING_HEAD), head);
    if (pass == 0) begin
      next_head = (job.index + 1) % (1 << 3);
      if (head != next_head)
        tb_error($sformatf(
                 "head log2: HEAD reads %0d after the record of index %0d, expected %0d",
                 head,
                 job.index,
                 next_head
                 ));
      u_host.expect32(OMQ_REG_INT_STATUS, 32'h1, 32'hff);
      u_host.expect32(u_host.ring_reg(0, OMQ_RING_ERR), 32'h0);
    end else begin
      next_head = 15;
      if ((head & 7) != 7)
        tb_error($sformatf("head log2: HEAD reads %0d after a failed record write", head));
      u_host.expect32(u_host.ring_reg(0, OMQ_RING_ERR), {
                      1'b1, 7'd0, OMQ_ST_WRITE_SLVERR, 16'(job.slot)});
      u_host.expect32(OMQ_REG_INT_STATUS, 32'h10, 32'hff);
      u_host.write32(u_host.ring_reg(0, OMQ_RING_ERR), 32'h8000_0000);
    end
    void'(check_jobs($sformatf("head log2 pass %0d", pass)));

    // A job on the new base, completion area and size
    err_clear();
    expect_clear();
    jobs.delete();
    clear_done();
    if (head != next_head) u_host.write32(u_host.ring_reg(0, OMQ_RING_HEAD), next_head);
    u_host.ring_base[0] = new_base;
    u_host.ring_cmpl[0] = new_cmpl;
    u_host.ring_log2[0] = 5;
    u_host.ring_tail[0] = next_head;
    omq_gen_filter(tb_mem, used, knobs, next_desc(0), info);
    expect_job(0, info.text, job);
    u_host.write_tail(0);
    u_host.ring_ctrl(0, 0, 1'b1);
    wait_drain();
    void'(check_jobs($sformatf("head log2 pass %0d, next job", pass)));
    u_host.expect32(u_host.ring_reg(0, OMQ_RING_HEAD), (job.index + 1) % 32);
  end
endtask

// ==========================================================================
// EXOKAY on reads
// ==========================================================================

// RRESP EXOKAY on every beat of one burst ends the job with READ_SLVERR
// (Interface Specification, section 7). The first case is the first burst
// of the values of column 0, then the bitmap of column 0, a burst in the
// middle of column 2, the descriptor and the job block. Each is followed by
// a clean job on the same ring that must match the model.
task automatic test_ring_exokay();
  omq_gen_info_t info;
  job_t          job;
  bring_up(4);
  memory_stress(5);
  for (int kind = 0; kind < 5; kind++) begin
    longint unsigned addr;
    bit              desc_read;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    err_clear();
    omq_gen_uniform(tb_mem, used, knobs, next_desc(0), kind == 0 ? 300 : omq_gen_range(300, 3000),
                    3, OMQ_TYPE_INT32, 1'b1, 1'b1, info);
    desc_read = 1'b1;
    case (kind)
      0:       addr = info.values_addr[0];
      1:       addr = info.nulls_addr[0];
      2:       addr = info.values_addr[2] + 128;
      3: begin
        addr      = next_desc(0);
        desc_read = 1'b0;
      end
      default: addr = info.job_addr;
    endcase
    err_add(addr, 128, 2'b01, 1'b0);

    job.ring      = 0;
    job.index     = u_host.ring_tail[0];
    job.slot      = u_host.ring_slot(0, job.index);
    job.desc_addr = next_desc(0);
    job.status    = OMQ_ST_READ_SLVERR;
    job.rows_out  = 0;
    job.text      = $sformatf("EXOKAY at 0x%0h (case %0d): %s", addr, kind, info.text);
    omq_ref_out_regions(tb_mem, job.desc_addr, dontcare);
    omq_ref_record(tb_mem, job.desc_addr, 0, job.slot, u_host.ring_cmpl[0], job.status, 0,
                   desc_read, exp_data, exp_mask);
    jobs.push_back(job);
    u_host.ring_tail[0]++;
    u_host.write_tail(0);
    wait_drain();
    void'(check_jobs(job.text));

    // Clean job afterwards
    err_clear();
    expect_clear();
    jobs.delete();
    omq_gen_filter(tb_mem, used, knobs, next_desc(0), info);
    post_job(0, info);
    wait_drain();
    void'(check_jobs($sformatf("job after EXOKAY case %0d", kind)));
  end
endtask

// ==========================================================================
// Dispatch
// ==========================================================================

function automatic bit ring_test_known(input string name);
  case (name)
    "ring_like_empty", "ring_head_log2", "ring_exokay": return 1'b1;
    default:                                            return 1'b0;
  endcase
endfunction

task automatic test_ring_named(input string name);
  case (name)
    "ring_like_empty": test_ring_like_empty();
    "ring_head_log2":  test_ring_head_log2();
    "ring_exokay":     test_ring_exokay();
    default:           tb_error({"unknown test ", name});
  endcase
endtask
