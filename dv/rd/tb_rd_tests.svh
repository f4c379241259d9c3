// ============================================================================
// tb_rd_tests.svh : omq_rd unit tests
// ============================================================================

// ============================================================================
// Control port
// ============================================================================

task automatic test_ctl(input bit with_errors);
  longint unsigned base;
  longint unsigned bad  [$];
  tb_mem.delete();
  err_clear();
  alloc_reset();
  base = alloc(32768);
  fill_blocks(base, 32768);

  // Error blocks, each a whole aligned 128-byte block
  if (with_errors) begin
    for (int i = 0; i < 6; i++) begin
      longint unsigned block;
      block = base + 128 * $urandom_range(4, 250);
      bad.push_back(block);
      err_add(block, 128, i % 2 == 0 ? OMQ_RESP_SLVERR : OMQ_RESP_DECERR, 1'b0);
    end
  end

  // Directed sizes and alignments
  set_knobs(1);
  ctl_request(base, 32);
  ctl_request(base + 32, 2048);
  ctl_request(base + 4096, 2048);
  ctl_request(base + 96, 64);
  ctl_request(base + 224, 32);
  ctl_request(base + 8192 + 32, 96);
  wait_ctl_drained();
  foreach (bad[i]) begin
    ctl_request(bad[i] - 256, 640);
    ctl_request(bad[i] + 64, 32);
  end
  wait_ctl_drained();

  // Random requests under backpressure, some back to back
  for (int i = 0; i < 150; i++) begin
    longint unsigned addr;
    int              bytes;
    if (i % 15 == 0) set_knobs(2);
    bytes = 32 * $urandom_range(1, 64);
    addr  = base + 32 * $urandom_range(0, (32768 - 2048) / 32);
    ctl_request(addr, bytes);
    if (chance(50)) wait_ctl_drained();
    else step($urandom_range(0, 4));
  end
  wait_ctl_drained();

  // Scans between control reads, as between jobs
  set_job(2, 100);
  job_type[1]     = OMQ_TYPE_INT16;
  job_nullable[1] = 1'b1;
  fetch_block     = 1'b1;
  set_knobs(2);
  err_clear();
  run_scan("ctl_then_scan");
  fetch_block = 1'b0;
  $display("control requests checked, %0d errors", errors);
endtask

// ============================================================================
// Context kinds
// ============================================================================

int unsigned row_list[9] = '{0, 1, 7, 8, 9, 31, 33, 1000, 4100};

task automatic test_ctx(input bit [3:0] code);
  for (int nullable = 0; nullable < 2; nullable++) begin
    foreach (row_list[i]) begin
      set_job(1, row_list[i]);
      job_type[0]     = code;
      job_nullable[0] = nullable[0];
      set_knobs(i == 0 ? 1 : 2);
      run_scan($sformatf("ctx_%s", type_name(code)));
    end
  end
endtask

// Narrow columns sharing beats
task automatic test_pack(input bit [3:0] code, input int ncols);
  int unsigned rows[6] = '{1, 8, 9, 33, 1000, 3001};
  foreach (rows[i]) begin
    for (int variant = 0; variant < 2; variant++) begin
      set_job(ncols, rows[i]);
      for (int c = 0; c < ncols; c++) begin
        job_type[c]     = code;
        job_nullable[c] = variant == 1 && chance(50);
      end
      set_knobs(2);
      run_scan($sformatf("pack_%s_x%0d", type_name(code), ncols));
    end
  end
endtask

task automatic test_mixed();
  for (int i = 0; i < 24; i++) begin
    set_job($urandom_range(1, 8), i < 4 ? row_list[$urandom_range(8)] : $urandom_range(1, 2500));
    random_types(job_ncols, 30);
    set_knobs(2);
    run_scan("mixed_widths");
  end

  // Partly filled beats of each width
  for (int n = 1; n <= 8; n++) begin
    set_job(n, 77);
    for (int c = 0; c < n; c++)
    job_type[c] = c % 3 == 0 ? OMQ_TYPE_INT16 : (c % 3 == 1 ? OMQ_TYPE_INT8 : OMQ_TYPE_DATE);
    set_knobs(2);
    run_scan("mixed_partial");
  end
endtask

task automatic test_null_x8();
  for (int i = 0; i < 12; i++) begin
    set_job(8, i < 9 ? row_list[i] : $urandom_range(100, 3000));
    random_types(8, 100);
    set_knobs(2);
    run_scan("null_x8");
  end
endtask

// ============================================================================
// String stream
// ============================================================================

task automatic like_job(input int ncols, input int like_col, input int unsigned rows,
                        input bit nullable, input int style);
  set_job(ncols, rows);
  random_types(ncols, 30);
  job_type[like_col]     = OMQ_TYPE_STRING;
  job_nullable[like_col] = nullable;
  job_like_col           = like_col;
  job_like_oper          = chance(25) ? OMQ_CMP_ILIKE : OMQ_CMP_LIKE;
  str_style              = style;
endtask

task automatic test_str_directed();
  // Row counts, plain and nullable
  foreach (row_list[i]) begin
    like_job(1, 0, row_list[i], i % 2 == 1, 0);
    set_knobs(2);
    run_scan("str_rows");
  end

  // Empty strings only
  like_job(1, 0, 300, 1'b0, 1);
  set_knobs(2);
  run_scan("str_empty");
  like_job(1, 0, 300, 1'b1, 1);
  set_knobs(2);
  run_scan("str_empty_null");

  // Null strings over non-empty offsets
  like_job(1, 0, 400, 1'b1, 3);
  null_style[0] = 2;
  set_knobs(2);
  run_scan("str_all_null");
  like_job(1, 0, 400, 1'b1, 2);
  null_style[0] = 0;
  set_knobs(2);
  run_scan("str_null_long");

  // Long strings crossing 128-byte blocks
  for (int i = 0; i < 3; i++) begin
    like_job(1, 0, 200, 1'b0, 2);
    set_knobs(2);
    run_scan("str_long");
  end

  // Large first offset
  for (int i = 0; i < 3; i++) begin
    like_job(1, 0, 500, i == 2, 0);
    str_first_max = 9000;
    set_knobs(2);
    run_scan("str_first_offset");
  end
endtask

task automatic test_str_mixed();
  for (int i = 0; i < 14; i++) begin
    int ncols;
    ncols = $urandom_range(1, 8);
    like_job(ncols, $urandom_range(ncols - 1), $urandom_range(1, 1500), chance(50), $urandom_range(3
             ) == 0 ? 2 : 0);
    set_knobs(2);
    run_scan("str_mixed");
  end
endtask

// ============================================================================
// Reorder buffer and tags
// ============================================================================

task automatic test_rob();
  for (int job = 0; job < 3; job++) begin
    set_job(5, 2000 + job);
    random_types(5, 40);
    if (job == 2) begin
      job_type[3]  = OMQ_TYPE_STRING;
      job_like_col = 3;
    end
    prepare_job();

    // One job, four memory orders, one expected stream
    for (int style = 0; style < 4; style++) begin
      set_knobs(style == 0 ? 1 : 2);
      if (style == 3) set_knobs(0);
      if (style == 2) begin
        u_mem.reorder    = 1'b1;
        u_mem.interleave = 1'b1;
      end
      ids_used = '0;
      run_scan($sformatf("rob_order_%0d", style), 1'b1);
      $display("RD_TAGS_USED rob_order_%0d %0d, most outstanding %0d", style, $countones(ids_used),
               max_outstanding);
    end
  end
endtask

// Sixteen and seventeen active contexts
task automatic test_reserve();
  for (int i = 0; i < 8; i++) begin
    set_job(8, $urandom_range(2000, 6000));
    random_types(8, 100);
    if (i % 4 == 1) for (int c = 0; c < 8; c++) job_type[c] = OMQ_TYPE_INT8;
    if (i % 4 == 2) for (int c = 0; c < 8; c++) job_type[c] = OMQ_TYPE_INT64;
    if (i % 4 == 3) begin
      job_type[5]  = OMQ_TYPE_STRING;
      job_like_col = 5;
    end
    set_knobs(2);
    if (i % 2 == 0) begin
      bat_ready_pct    = 10;
      u_mem.rd_latency = 200;
    end
    run_scan("reserve_x8");
  end
endtask

// ============================================================================
// Read errors and flushes
// ============================================================================

task automatic test_error(input bit [1:0] resp);
  bit [7:0] code;
  code = resp == OMQ_RESP_SLVERR ? OMQ_ST_READ_SLVERR : OMQ_ST_READ_DECERR;
  for (int i = 0; i < 16; i++) begin
    int              pick;
    longint unsigned block;
    string           name;
    name = $sformatf("err_%0d", i);

    // Job with a failing block in one of its needed ranges
    set_job($urandom_range(1, 6), $urandom_range(300, 3000));
    random_types(job_ncols, 40);
    if (i % 3 == 2) begin
      job_type[0]     = OMQ_TYPE_STRING;
      job_nullable[0] = 1'b0;
      job_like_col    = 0;
      str_style       = 2;
    end
    set_knobs(2);
    err_clear();
    prepare_job();
    do pick = $urandom_range(regions.size() - 1); while (!regions[pick].needed);
    if (i % 3 == 2)
      foreach (regions[r]) if (regions[r].needed && regions[r].name == "strings 0") pick = r;
    block = (regions[pick].first + $urandom_range(regions[pick].last - regions[pick].first - 1)) <<
        7;
    err_add(block, 128, resp, 1'b0);

    // Scan to the error
    start_scan();
    wait_phase({name, " scan"}, 0);
    if (err_count == 0)
      fail($sformatf(
           "%s: no rd_err with block 0x%0h of %s failing (%s)",
           name,
           block,
           regions[pick].name,
           job_text()
           ));
    else if (err_code_seen != code)
      fail($sformatf("%s: rd_err code %02h, expected %02h", name, err_code_seen, code));
    step($urandom_range(0, 20));
    flush_and_check(name);
    $display("%s: block 0x%0h of %s failed with %0d, rd_err %02h (%s)", name, block,
             regions[pick].name, resp, err_code_seen, job_text());

    // Clean job afterwards
    err_clear();
    set_job($urandom_range(1, 8), $urandom_range(1, 1200));
    random_types(job_ncols, 40);
    set_knobs(2);
    run_scan({name, "_clean"});
  end
endtask

task automatic test_flush();
  for (int i = 0; i < 16; i++) begin
    string name;
    int    delay;
    name = $sformatf("flush_%0d", i);
    set_job($urandom_range(1, 8), $urandom_range(200, 4000));
    random_types(job_ncols, 40);
    if (i % 4 == 3) begin
      job_type[0]  = OMQ_TYPE_STRING;
      job_like_col = 0;
    end
    set_knobs(2);
    prepare_job();

    // Flush at a random cycle, very early or after the end in some runs
    delay = i == 0 ? 1 : (i == 1 ? 3 : $urandom_range(1, 4000));
    start_scan();
    for (int k = 0; k < delay && done_count == 0; k++) step(1);
    if (i == 2) wait_phase({name, " scan"}, 0);
    flush_and_check(name);
    $display("%s: flushed after %0d cycles, rd_done %0d (%s)", name, delay, done_count, job_text());

    // Clean job afterwards
    set_job($urandom_range(1, 8), $urandom_range(1, 1500));
    random_types(job_ncols, 40);
    if (chance(30)) begin
      job_type[job_ncols-1] = OMQ_TYPE_STRING;
      job_like_col          = job_ncols - 1;
    end
    set_knobs(2);
    run_scan({name, "_clean"});
  end
endtask

// ============================================================================
// Throughput
// ============================================================================

task automatic test_bw(input string name, input bit [3:0] code, input int ncols, input bit nullable,
                       input int unsigned rows, input bit gate);
  real percent;
  real rate;
  set_job(ncols, rows);
  for (int c = 0; c < ncols; c++) begin
    job_type[c]     = code;
    job_nullable[c] = nullable;
    null_style[c]   = 0;
  end
  set_knobs(0);
  ids_used = '0;
  run_scan(name, 1'b0, 1'b1);
  percent = u_mem.bw_percent();
  rate    = real'(bat_beats - bat_base) / real'(bat_last - bat_first + 1);
  $display("RD_BANDWIDTH %s %0.1f", name, percent);
  $display("RD_BATCH_RATE %s %0.3f beats a cycle, %0d tags used, most outstanding %0d", name, rate,
           $countones(ids_used), max_outstanding);
  if (gate && percent < BW_TARGET)
    fail($sformatf("%s: %0.1f percent of the read port, below %0.1f", name, percent, BW_TARGET));
endtask

// ============================================================================
// Random jobs
// ============================================================================

task automatic test_random();
  fetch_block = 1'b1;
  for (int i = 0; i < 30; i++) begin
    set_job($urandom_range(1, 8), chance(20) ? row_list[$urandom_range(8)] : $urandom_range(1, 3000
            ));
    random_types(job_ncols, 40);
    for (int c = 0; c < job_ncols; c++)
    if (job_type[c] == OMQ_TYPE_STRING && job_like_col < 0 && chance(60)) job_like_col = c;
    str_style = $urandom_range(3) == 0 ? $urandom_range(1, 3) : 0;
    set_knobs(2);
    run_scan("random");
  end
  fetch_block = 1'b0;
endtask

task automatic run_test(input string test);
  case (test)
    "ctl_basic":     test_ctl(1'b0);
    "ctl_resp":      test_ctl(1'b1);
    "ctx_int8":      test_ctx(OMQ_TYPE_INT8);
    "ctx_int16":     test_ctx(OMQ_TYPE_INT16);
    "ctx_int32":     test_ctx(OMQ_TYPE_INT32);
    "ctx_int64":     test_ctx(OMQ_TYPE_INT64);
    "ctx_date":      test_ctx(OMQ_TYPE_DATE);
    "ctx_decimal64": test_ctx(OMQ_TYPE_DECIMAL64);
    "ctx_double":    test_ctx(OMQ_TYPE_DOUBLE);
    "ctx_string":    test_ctx(OMQ_TYPE_STRING);
    "pack_int8x8":   test_pack(OMQ_TYPE_INT8, 8);
    "pack_int16x4":  test_pack(OMQ_TYPE_INT16, 4);
    "mixed_widths":  test_mixed();
    "null_x8":       test_null_x8();
    "str_like":      test_str_directed();
    "str_mixed":     test_str_mixed();
    "rob_order":     test_rob();
    "reserve_x8":    test_reserve();
    "err_slverr":    test_error(OMQ_RESP_SLVERR);
    "err_decerr":    test_error(OMQ_RESP_DECERR);
    "flush_random":  test_flush();
    "bw_int64":      test_bw("int64", OMQ_TYPE_INT64, 1, 1'b0, 32768, 1'b1);
    "bw_int8x8":     test_bw("int8x8", OMQ_TYPE_INT8, 8, 1'b0, 32768, 1'b0);
    "bw_int64_null": test_bw("int64_null", OMQ_TYPE_INT64, 1, 1'b1, 32768, 1'b1);
    "bw_int32x8":    test_bw("int32x8", OMQ_TYPE_INT32, 8, 1'b0, 8192, 1'b1);
    "bw_null_x8":    test_bw("int32x8_null", OMQ_TYPE_INT32, 8, 1'b1, 8192, 1'b1);
    "random":        test_random();
    default:         fail($sformatf("unknown test +TEST=%s", test));
  endcase
endtask
