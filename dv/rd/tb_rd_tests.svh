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

// Row shapes of the string stream with random backpressure
task automatic test_str_shapes();
  int unsigned rows[5] = '{0, 1, 7, 8, 9};
  int          lengths[7] = '{1, 4, 5, 8, 15, 16, 17};

  // Row counts around one offsets beat
  foreach (rows[i]) begin
    for (int nullable = 0; nullable < 2; nullable++) begin
      like_job(1, 0, rows[i], nullable[0], 5);
      set_knobs(2);
      run_scan($sformatf("str_rows_%0d", rows[i]));
    end
  end

  // Constant lengths, several ending exactly on slot 15
  foreach (lengths[i]) begin
    like_job(1, 0, 700, i % 2 == 1, 4);
    str_const_len = lengths[i];
    set_knobs(2);
    run_scan($sformatf("str_const_%0d", lengths[i]));
  end

  // Short, empty and null rows sharing transfers
  for (int i = 0; i < 4; i++) begin
    like_job(1, 0, 2500, 1'b1, i < 2 ? 5 : 3);
    null_style[0] = i % 2 == 0 ? 4 : 0;
    set_knobs(2);
    run_scan("str_short");
  end

  // Offsets that go down
  for (int i = 0; i < 4; i++) begin
    like_job(1, 0, 1500, i % 2 == 1, i < 2 ? 5 : 0);
    str_down_pct = 10 + 15 * i;
    set_knobs(2);
    run_scan("str_down");
  end

  // Strings of about 1 KiB
  for (int i = 0; i < 2; i++) begin
    like_job(1, 0, 120, i == 1, 6);
    set_knobs(2);
    run_scan("str_1k");
  end

  // Streamed column beside others
  for (int i = 0; i < 4; i++) begin
    like_job(4, i, 1200, chance(50), 5);
    set_knobs(2);
    run_scan("str_shared");
  end
endtask

// Offsets 0, 3, 1, 5, 5 with the last row null: four rows, an empty one
// among them, fit one transfer of seven slots
task automatic test_str_pack();
  longint unsigned transfers;
  int unsigned     offsets[5] = '{0, 3, 1, 5, 5};
  for (int i = 0; i < 4; i++) begin
    like_job(1, 0, 4, 1'b1, 4);
    set_knobs(i == 0 ? 1 : 2);
    prepare_job();
    foreach (offsets[r]) mem_wr(job_values[0] + 4 * r, 64'(offsets[r]), 4);
    mem_wr8(job_nulls[0], 8'h07);
    transfers = str_transfers;
    run_scan("str_pack_empty_null", 1'b1);
    if (str_transfers - transfers != 1)
      fail($sformatf("str_pack_empty_null: %0d transfers, expected one", str_transfers - transfers));
  end
endtask

// A LIKE scan of one string column, counting the bytes of the rows that are
// not null from the first to the last string transfer
task automatic test_str_rate(input string name, input int style, input int length,
                             input bit nullable, input int unsigned rows, input bit gate);
  real rate;
  like_job(1, 0, rows, nullable, style);
  str_const_len      = length;
  null_style[0]      = 4;
  job_like_oper      = OMQ_CMP_LIKE;
  set_knobs(0);
  u_mem.ar_stall_pct = 10;
  u_mem.r_gap_pct    = 5;
  ids_used           = '0;
  str_bytes_base     = str_bytes;
  run_scan(name, 1'b0, 1'b1);
  rate = real'(str_bytes - str_bytes_base) / real'(str_last_cycle - str_first_cycle + 1) / 16.0;
  $display("RD_STR_RATE %s %0.3f of 16 bytes a cycle, %0d bytes, %0d tags used, most outstanding %0d",
           name, rate, str_bytes - str_bytes_base, $countones(ids_used), max_outstanding);
  if (gate && rate < STR_RATE_TARGET)
    fail($sformatf("%s: %0.3f of 16 string bytes a cycle, below %0.2f", name, rate, STR_RATE_TARGET));
endtask

// ============================================================================
// String ranges
// ============================================================================

localparam int RANGE_EMPTY = 0;
localparam int RANGE_NULL_EMPTY = 1;
localparam int RANGE_DOWN_EMPTY = 2;
localparam int RANGE_ONE_BYTE = 3;
localparam int RANGE_TO_BOUNDARY = 4;
localparam int RANGE_INSIDE = 5;
localparam int RANGE_DOWN_MIXED = 6;
localparam int RANGE_NULL_SPAN = 7;
localparam int RANGE_SHAPES = 8;

string range_names[RANGE_SHAPES] = '{
    "empty",
    "null_empty",
    "down_empty",
    "one_byte",
    "to_boundary",
    "inside",
    "down_mixed",
    "null_span"
};

// Ascending offsets from first to first + span in rows steps
function automatic void range_split(ref int unsigned offsets[$], input int unsigned first,
                                    input int unsigned span, input int unsigned rows);
  int unsigned cuts[$];
  for (int unsigned r = 1; r < rows; r++) cuts.push_back($urandom_range(span));
  cuts.sort();
  offsets.push_back(first);
  foreach (cuts[i]) offsets.push_back(first + cuts[i]);
  offsets.push_back(first + span);
endfunction

// Offsets, nulls and string bytes of column 0 in one shape. The memory of
// the job is generated first and then overwritten here.
function automatic void range_place(input int shape, input int unsigned first,
                                    input int unsigned rows);
  int unsigned offsets[$];
  int unsigned high;
  case (shape)
    RANGE_EMPTY, RANGE_NULL_EMPTY: repeat (rows + 1) offsets.push_back(first);
    RANGE_DOWN_EMPTY: begin
      offsets.push_back(first);
      for (int unsigned r = 1; r < rows; r++) offsets.push_back($urandom_range(first));
      offsets.push_back(chance(50) ? first : $urandom_range(first));
    end
    RANGE_ONE_BYTE: begin
      repeat (rows) offsets.push_back(first);
      offsets.push_back(first + 1);
    end
    RANGE_TO_BOUNDARY: range_split(offsets, first, 128 * ((first + 128) / 128) - first, rows);
    RANGE_INSIDE, RANGE_NULL_SPAN: begin
      int unsigned span;
      do span = $urandom_range(1, 300); while ((first + span) % 128 == 0);
      range_split(offsets, first, span, rows);
    end
    default: begin
      int unsigned offset = first;
      offsets.push_back(offset);
      for (int unsigned r = 0; r < rows; r++) begin
        if (chance(30)) offset -= $urandom_range(offset < 40 ? offset : 40);
        else offset += $urandom_range(0, 40);
        offsets.push_back(offset);
      end
    end
  endcase

  high = first;
  foreach (offsets[r]) begin
    mem_wr(job_values[0] + 4 * r, 64'(offsets[r]), 4);
    if (offsets[r] > high) high = offsets[r];
  end
  job_strings[0] = alloc(high + 256);
  fill_blocks(job_strings[0], high + 256);

  // Every row null, or some rows null in the other shapes
  if (shape == RANGE_NULL_EMPTY || shape == RANGE_NULL_SPAN) begin
    job_nullable[0] = 1'b1;
    for (int unsigned b = 0; b < (rows + 7) / 8; b++) mem_wr8(job_nulls[0] + b, 8'h00);
  end
endfunction

// Blocks of string bytes from the one that holds offset[0] to the largest
// offset rounded up to a block. An empty range inside a block reads that
// block (Microarchitecture, section 4.3).
function automatic longint unsigned range_blocks();
  longint unsigned first;
  longint unsigned limit;
  first = mem_rd(job_values[0], 4);
  limit = first;
  for (int unsigned r = 1; r <= job_rows; r++)
  if (mem_rd(job_values[0] + 4 * r, 4) > limit) limit = mem_rd(job_values[0] + 4 * r, 4);
  return ((job_strings[0] + limit + 127) >> 7) - ((job_strings[0] + first) >> 7);
endfunction

// After the phase: exactly those blocks read and no tag held
function automatic void range_check(input string name);
  longint unsigned expected;
  expected = range_blocks();
  if (done_count != 1) fail($sformatf("%s: the phase did not end (%s)", name, job_text()));
  foreach (regions[i]) begin
    if (regions[i].name != "strings 0") continue;
    if (regions[i].next - regions[i].first != expected)
      fail($sformatf(
           "%s: %0d string-bytes blocks read, expected %0d (offset[0] %0d, %s)",
           name,
           regions[i].next - regions[i].first,
           expected,
           mem_rd(
               job_values[0], 4
           ),
           job_text()
           ));
  end
  if (u_dut.u_eng.u_omq_rd_chk.tag_held_q != '0)
    fail($sformatf(
         "%s: tags %016h still held after the phase", name, u_dut.u_eng.u_omq_rd_chk.tag_held_q));
endfunction

task automatic range_scan(input int shape, input int unsigned first, input int unsigned rows,
                          input int knobs);
  string name;
  name = $sformatf("str_range_%s_%0d_%0d", range_names[shape], first, rows);
  like_job(chance(25) ? 2 : 1, 0, rows, chance(50), 0);
  prepare_job();
  range_place(shape, first, rows);
  set_knobs(knobs);
  run_scan(name, 1'b1);
  range_check(name);
endtask

// Every shape at offsets inside, at the start and at the end of a block
task automatic test_str_ranges();
  int unsigned firsts[] = '{
      0,
      1,
      5,
      17,
      23,
      32,
      46,
      64,
      100,
      127,
      128,
      129,
      149,
      255,
      256,
      383,
      1000
  };
  int unsigned rows[] = '{1, 2, 3, 7, 8, 9, 16, 17, 45};
  foreach (firsts[f])
    for (int shape = 0; shape < RANGE_SHAPES; shape++)
      range_scan(shape, firsts[f], rows[(f+shape)%rows.size()], 2);
  range_scan(RANGE_EMPTY, 149, 45, 2);
  range_scan(RANGE_DOWN_EMPTY, 46, 3, 2);
endtask

// offset[0] from 0 to 255, each with empty rows and with one other shape
task automatic test_str_first_sweep();
  for (int unsigned first = 0; first < 256; first++) begin
    range_scan(RANGE_EMPTY, first, 1 + first % 45, first % 4 == 0 ? 2 : 1);
    range_scan(1 + first % (RANGE_SHAPES - 1), first, 1 + (first * 7) % 45, first % 4 == 1 ? 2 : 1);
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
  code = resp == OMQ_RESP_DECERR ? OMQ_ST_READ_DECERR : OMQ_ST_READ_SLVERR;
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

// INT64 columns beside a column of constant short strings. The string bytes
// may take pool tags only near the lowest row, so the other columns keep
// their share of the port.
task automatic test_bw_like(input string name, input int numeric, input int length,
                            input int unsigned rows);
  real percent;
  real rate;
  like_job(numeric + 1, numeric, rows, 1'b0, 4);
  for (int c = 0; c < numeric; c++) begin
    job_type[c]     = OMQ_TYPE_INT64;
    job_nullable[c] = 1'b0;
  end
  str_const_len  = length;
  job_like_oper  = OMQ_CMP_LIKE;
  set_knobs(0);
  ids_used       = '0;
  str_bytes_base = str_bytes;
  run_scan(name, 1'b0, 1'b1);
  percent = u_mem.bw_percent();
  rate = real'(str_bytes - str_bytes_base) / real'(str_last_cycle - str_first_cycle + 1) / 16.0;
  $display("RD_BANDWIDTH %s %0.1f", name, percent);
  $display("RD_STR_RATE %s %0.3f of 16 bytes a cycle, %0d tags used, most outstanding %0d", name,
           rate, $countones(ids_used), max_outstanding);
  if (percent < BW_TARGET)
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

// ============================================================================
// Run generation and merge passes
// ============================================================================

// RUN_GEN reads the columns and rows of a scan
task automatic test_rungen();
  scan_mode = OMQ_MODE_RUN_GEN;
  for (int i = 0; i < 12; i++) begin
    set_job($urandom_range(1, 8), i < 3 ? row_list[i] : $urandom_range(1, 2500));
    random_types(job_ncols, 40);
    if (i % 4 == 3) begin
      job_type[0]  = OMQ_TYPE_STRING;
      job_like_col = 0;
    end
    set_knobs(2);
    run_scan("rungen");
  end
  scan_mode = OMQ_MODE_SCAN;
  set_job(3, 700);
  random_types(3, 40);
  set_knobs(2);
  run_scan("rungen_then_scan");
endtask

task automatic merge_knobs(input int mode, input int delay);
  pop_mode        = mode;
  pop_delay       = delay;
  pop_pct         = 100;
  mrg_early       = 1'b0;
  mrg_expect_err  = 1'b0;
  mrg_flush_after = 0;
  scan_mode       = OMQ_MODE_MERGE;
  set_job(1, 0);
endtask

task automatic merge_end();
  scan_mode = OMQ_MODE_SCAN;
  spill_on  = 1'b0;
endtask

// One group of 1, 15 or 16 runs, short and long
task automatic test_merge_runs(input int runs);
  for (int i = 0; i < 6; i++) begin
    merge_knobs(i % 3, $urandom_range(0, 6));
    set_knobs(i == 0 ? 1 : 2);
    if (i < 2) gen_merge(runs, 16, 1, 12);
    else if (i < 4) gen_merge(runs, 16, 1, 400);
    else gen_merge(runs, 16, 600, 3000);
    run_merge($sformatf("merge_x%0d", runs));
  end
  merge_end();
endtask

// Every run ends inside a block, and runs of one to three records
task automatic test_merge_mid();
  for (int i = 0; i < 6; i++) begin
    merge_knobs(i % 3, $urandom_range(0, 3));
    set_knobs(2);
    gen_merge($urandom_range(1, 16), 16, 1, 3);
    if (i >= 2) begin
      mrg_bytes.delete();
      regions.delete();
      foreach (mrg_addr[r]) begin
        longint unsigned bytes;
        bytes = 32 * (4 * longint'($urandom_range(0, 60)) + $urandom_range(1, 3));
        mrg_bytes.push_back(bytes);
      end
      tb_mem.delete();
      alloc_reset();
      foreach (mrg_addr[r]) begin
        mrg_addr[r] = alloc(mrg_bytes[r]);
        fill_blocks(mrg_addr[r], mrg_bytes[r]);
        add_region($sformatf("run %0d", r), mrg_addr[r], mrg_bytes[r], 1'b1);
      end
    end
    run_merge("merge_mid");
  end
  merge_end();
endtask

// A slow consumer that holds its leaves full
task automatic test_merge_credits();
  for (int i = 0; i < 6; i++) begin
    merge_knobs(i % 3, $urandom_range(0, 30));
    pop_pct = i < 3 ? 10 : 40;
    set_knobs(2);
    gen_merge($urandom_range(2, 16), 16, 1, 200);
    run_merge("merge_credits");
  end
  merge_end();
endtask

// Several groups in one pass, sent after the leaves drain or offered early
task automatic test_merge_groups();
  int runs [5] = '{17, 32, 40, 33, 70};
  int group[5] = '{16, 16, 16, 5, 16};
  for (int i = 0; i < 5; i++) begin
    merge_knobs(i % 2 == 0 ? POP_SHUFFLE : POP_ANY, $urandom_range(0, 4));
    set_knobs(2);
    if (i == 3) begin
      mrg_early = 1'b1;
      pop_delay = 0;
      pop_mode  = POP_ANY;
    end
    gen_merge(runs[i], group[i], 1, i == 4 ? 40 : 300);
    run_merge("merge_groups");
  end

  // A pass with no group, then a scan
  merge_knobs(POP_ANY, 0);
  mrg_addr.delete();
  mrg_bytes.delete();
  mrg_groups.delete();
  regions.delete();
  run_merge("merge_empty");
  merge_end();
  set_job(2, 300);
  set_knobs(2);
  run_scan("merge_then_scan");
endtask

// Equal keys drain one run after the other, and the pool keeps to the run
// with the fewest open records
task automatic test_merge_pool();
  for (int i = 0; i < 3; i++) begin
    merge_knobs(POP_RUNS, $urandom_range(0, 4));
    set_knobs(i == 0 ? 0 : 2);
    gen_merge(16, 16, 300, 900);
    run_merge("merge_pool_equal");
  end
  merge_end();
endtask

// Read errors inside a run, then a clean pass and a scan
task automatic test_merge_error(input bit [1:0] resp);
  bit [7:0] code;
  code = resp == OMQ_RESP_SLVERR ? OMQ_ST_READ_SLVERR : OMQ_ST_READ_DECERR;
  for (int i = 0; i < 6; i++) begin
    string           name;
    int              pick;
    longint unsigned block;
    name = $sformatf("merge_err_%0d", i);
    merge_knobs(i % 3, $urandom_range(0, 4));
    set_knobs(2);
    gen_merge($urandom_range(1, 40), 16, 20, 300);
    pick = $urandom_range(regions.size() - 1);
    block = (regions[pick].first + $urandom_range(regions[pick].last - regions[pick].first - 1)) <<
        7;
    err_clear();
    err_add(block, 128, resp, 1'b0);
    mrg_expect_err = 1'b1;
    run_merge(name);
    if (err_count == 0)
      fail($sformatf("%s: no rd_err with block 0x%0h of %s failing", name, block, regions[pick].name
           ));
    else if (err_code_seen != code)
      fail($sformatf("%s: rd_err code %02h, expected %02h", name, err_code_seen, code));
    step($urandom_range(0, 20));
    flush_and_check(name);
    err_clear();

    // Clean pass and scan afterwards
    merge_knobs(POP_ANY, 1);
    gen_merge($urandom_range(1, 20), 16, 1, 100);
    run_merge({name, "_clean"});
    merge_end();
    set_job($urandom_range(1, 8), $urandom_range(1, 1200));
    random_types(job_ncols, 40);
    run_scan({name, "_scan"});
  end
endtask

// Flush at a random point of a pass, then a scan and a pass
task automatic test_merge_flush();
  for (int i = 0; i < 8; i++) begin
    string name;
    name = $sformatf("merge_flush_%0d", i);
    merge_knobs(i % 3, $urandom_range(0, 4));
    set_knobs(2);
    gen_merge($urandom_range(1, 40), 16, 10, 400);
    mrg_flush_after = i == 0 ? 1 : (i == 1 ? 4 : $urandom_range(5, 3000));
    run_merge(name);
    merge_end();
    set_job($urandom_range(1, 8), $urandom_range(1, 1500));
    random_types(job_ncols, 40);
    if (chance(30)) begin
      job_type[0]  = OMQ_TYPE_STRING;
      job_like_col = 0;
    end
    run_scan({name, "_scan"});
    merge_knobs(POP_SHUFFLE, 2);
    gen_merge($urandom_range(1, 20), 16, 1, 100);
    run_merge({name, "_merge"});
  end
  merge_end();
endtask

// Record rate of a 16-run pass with a 200-cycle memory
task automatic test_merge_rate(input string name, input int mode, input int delay);
  real rate;
  real cycles;
  merge_knobs(mode, delay);
  set_knobs(0);
  gen_merge(16, 16, RUN_RECORDS, RUN_RECORDS);
  ids_used   = '0;
  rate_reads = 0;
  rate_leaf  = 0;
  run_merge(name, 1'b1);
  cycles = real'(rec_last_cycle - rec_first + 1);
  rate   = real'(rec_count - rec_first_base) / cycles;
  $display("RD_RECORD_RATE %s %0.3f records a cycle, pop delay %0d, %0d tags used", name, rate,
           delay, $countones(ids_used));
  $display("RD_RECORD_RATE %s %0.1f reads in flight, %0.1f records in the leaves", name,
           real'(rate_reads) / cycles, real'(rate_leaf) / cycles);
  if (rate < REC_RATE_TARGET)
    fail($sformatf("%s: %0.3f records a cycle, below %0.2f", name, rate, REC_RATE_TARGET));
  merge_end();
endtask

// ============================================================================
// Partition phases
// ============================================================================

// HISTOGRAM and SCATTER read the keys of side 0 or side 1 of a JOIN, and
// every column of a GROUPBY
task automatic test_part_views();
  for (int i = 0; i < 24; i++) begin
    string name;
    view_opcode     = (i % 3 == 2) ? OMQ_OP_GROUPBY : OMQ_OP_JOIN;
    view_side       = i % 3 == 1;
    view_other_rows = chance(30) ? 0 : $urandom_range(1, 3000);
    scan_mode       = (i % 2 == 0) ? OMQ_MODE_HISTOGRAM : OMQ_MODE_SCATTER;
    if (view_opcode == OMQ_OP_JOIN) begin
      set_job($urandom_range(1, 4), i < 3 ? row_list[i] : $urandom_range(1, 2500));
      random_types(job_ncols, 40);
      for (int c = 0; c < job_ncols; c++)
      if (job_type[c] == OMQ_TYPE_STRING) job_type[c] = OMQ_TYPE_INT32;
    end else begin
      set_job($urandom_range(1, 8), $urandom_range(1, 2500));
      random_types(job_ncols, 40);
      if (i % 6 == 5) begin
        job_type[0]  = OMQ_TYPE_STRING;
        job_like_col = 0;
      end
    end
    set_knobs(2);
    name = view_opcode == OMQ_OP_JOIN ? "part_join" : "part_groupby";
    name = {name, view_side ? "_side_1" : "_side_0"};
    name = {name, scan_mode == OMQ_MODE_HISTOGRAM ? "_histogram" : "_scatter"};
    run_scan(name);
  end
  view_opcode = OMQ_OP_FILTER;
  view_side   = 1'b0;
  scan_mode   = OMQ_MODE_SCAN;
  set_job(3, 700);
  random_types(3, 40);
  set_knobs(2);
  run_scan("part_views_then_scan");
endtask

// ============================================================================
// Second-pass phases
// ============================================================================

// One region of partition records read as the single run of context 0
task automatic spill_knobs(input bit [3:0] mode);
  merge_knobs(POP_ANY, 0);
  spill_on   = 1'b1;
  spill_mode = mode;
endtask

function automatic bit [3:0] spill_pick();
  case ($urandom_range(2))
    0:       return OMQ_MODE_BUILD_A;
    1:       return OMQ_MODE_PROBE;
    default: return OMQ_MODE_AGGREGATE;
  endcase
endfunction

function automatic void spill_none();
  mrg_addr.delete();
  mrg_bytes.delete();
  mrg_groups.delete();
  regions.delete();
endfunction

// Beat rate at a 200-cycle memory, in order and with out-of-order
// interleaved returns, then every beat checked in order under stalls of the
// memory and of the consumer. The budget of one beat a cycle is checked with
// returns in order. Random interleaving of a saturated R channel delays the
// oldest tag, and the reorder buffer holds too few tags to hide that, so
// that figure is only printed.
task automatic test_spill_read();
  int beats[7] = '{1, 3, 4, 5, 130, 2001, 4096};
  for (int order = 0; order < 2; order++) begin
    real   rate;
    real   cycles;
    string name;
    name = order == 0 ? "in_order" : "out_of_order";
    spill_knobs(OMQ_MODE_BUILD_A);
    set_knobs(0);
    u_mem.reorder    = order == 1;
    u_mem.interleave = order == 1;
    gen_merge(1, 1, 8192, 8192);
    ids_used   = '0;
    rate_reads = 0;
    run_merge({"spill_rate_", name}, 1'b1);
    cycles = real'(rec_last_cycle - rec_first + 1);
    rate   = real'(rec_count - rec_first_base) / cycles;
    $display("RD_SPILL_RATE %s %0.3f beats a cycle, %0d beats, %0d tags used, %0.1f reads in flight",
             name, rate, rec_count - rec_first_base, $countones(ids_used),
             real'(rate_reads) / cycles);
    if (order == 0 && rate < REC_RATE_TARGET)
      fail($sformatf("spill_rate: %0.3f beats a cycle, below %0.2f", rate, REC_RATE_TARGET));
  end

  for (int i = 0; i < 14; i++) begin
    spill_knobs(spill_pick());
    set_knobs(i < 2 ? 0 : 2);
    if (i >= 2) begin
      u_mem.rd_latency = chance(50) ? 200 : $urandom_range(1, 80);
      u_mem.reorder    = 1'b1;
    end
    pop_pct   = i < 2 ? 100 : (chance(50) ? 100 : $urandom_range(20, 90));
    pop_delay = $urandom_range(0, 8);
    gen_merge(1, 1, beats[i%7], beats[i%7]);
    run_merge($sformatf("spill_read_%0d", i));
  end
  merge_end();
endtask

// A partition without records sends the end entry only
task automatic test_spill_empty();
  for (int i = 0; i < 6; i++) begin
    spill_knobs(spill_pick());
    set_knobs(2);
    spill_none();
    run_merge("spill_empty");
    if (i % 2 == 1) begin
      spill_knobs(spill_pick());
      gen_merge(1, 1, 1, 40);
      run_merge("spill_after_empty");
    end
  end
  merge_end();
  set_job(2, 300);
  set_knobs(2);
  run_scan("spill_empty_then_scan");
endtask

// Flush at a random point of the read, then a scan and a clean phase
task automatic test_spill_flush();
  for (int i = 0; i < 8; i++) begin
    string name;
    name = $sformatf("spill_flush_%0d", i);
    spill_knobs(spill_pick());
    set_knobs(2);
    pop_pct = chance(50) ? 100 : 30;
    gen_merge(1, 1, 50, 3000);
    mrg_flush_after = i == 0 ? 1 : (i == 1 ? 4 : $urandom_range(5, 3000));
    run_merge(name);
    merge_end();
    set_job($urandom_range(1, 8), $urandom_range(1, 1500));
    random_types(job_ncols, 40);
    run_scan({name, "_scan"});
    spill_knobs(spill_pick());
    gen_merge(1, 1, 1, 300);
    run_merge({name, "_clean"});
  end
  merge_end();
endtask

// A record read that fails ends the phase with READ_SLVERR
task automatic test_spill_error();
  for (int i = 0; i < 6; i++) begin
    string           name;
    longint unsigned block;
    name = $sformatf("spill_err_%0d", i);
    spill_knobs(spill_pick());
    set_knobs(2);
    gen_merge(1, 1, 20, 2000);
    block = (regions[0].first + $urandom_range(regions[0].last - regions[0].first - 1)) << 7;
    err_clear();
    err_add(block, 128, OMQ_RESP_SLVERR, 1'b0);
    mrg_expect_err = 1'b1;
    run_merge(name);
    if (err_count == 0) fail($sformatf("%s: no rd_err with block 0x%0h failing", name, block));
    else if (err_code_seen != OMQ_ST_READ_SLVERR)
      fail($sformatf("%s: rd_err code %02h, expected %02h", name, err_code_seen,
                     OMQ_ST_READ_SLVERR));
    step($urandom_range(0, 20));
    flush_and_check(name);
    err_clear();
    spill_knobs(spill_pick());
    gen_merge(1, 1, 1, 200);
    run_merge({name, "_clean"});
  end
  merge_end();
endtask

// Phases of one partition after another, some empty, then a scan and a
// merge pass, which must keep the pool rules of several runs
task automatic test_spill_back();
  for (int i = 0; i < 16; i++) begin
    spill_knobs(spill_pick());
    set_knobs(i % 4 == 0 ? 0 : 2);
    pop_delay = $urandom_range(0, 3);
    if (chance(25)) spill_none();
    else gen_merge(1, 1, 1, chance(30) ? 2500 : 60);
    run_merge($sformatf("spill_back_%0d", i));
  end
  merge_end();
  set_job($urandom_range(1, 8), $urandom_range(1, 1500));
  random_types(job_ncols, 40);
  set_knobs(2);
  run_scan("spill_back_scan");
  merge_knobs(POP_SHUFFLE, 2);
  gen_merge(16, 16, 1, 300);
  run_merge("spill_back_merge");
  merge_end();
endtask

task automatic run_test(input string test);
  case (test)
    "ctl_basic":       test_ctl(1'b0);
    "ctl_resp":        test_ctl(1'b1);
    "ctx_int8":        test_ctx(OMQ_TYPE_INT8);
    "ctx_int16":       test_ctx(OMQ_TYPE_INT16);
    "ctx_int32":       test_ctx(OMQ_TYPE_INT32);
    "ctx_int64":       test_ctx(OMQ_TYPE_INT64);
    "ctx_date":        test_ctx(OMQ_TYPE_DATE);
    "ctx_decimal64":   test_ctx(OMQ_TYPE_DECIMAL64);
    "ctx_double":      test_ctx(OMQ_TYPE_DOUBLE);
    "ctx_string":      test_ctx(OMQ_TYPE_STRING);
    "pack_int8x8":     test_pack(OMQ_TYPE_INT8, 8);
    "pack_int16x4":    test_pack(OMQ_TYPE_INT16, 4);
    "mixed_widths":    test_mixed();
    "null_x8":         test_null_x8();
    "str_like":        test_str_directed();
    "str_mixed":       test_str_mixed();
    "str_shapes":      test_str_shapes();
    "str_pack_empty_null": test_str_pack();
    "str_rate_8":      test_str_rate("const_8", 4, 8, 1'b0, 16384, 1'b1);
    "str_rate_100":    test_str_rate("const_100", 4, 100, 1'b0, 2048, 1'b1);
    "str_rate_geo":    test_str_rate("geo_8_null_25", 5, 0, 1'b1, 16384, 1'b0);
    "str_ranges":      test_str_ranges();
    "str_first_sweep": test_str_first_sweep();
    "rob_order":       test_rob();
    "reserve_x8":      test_reserve();
    "err_slverr":      test_error(OMQ_RESP_SLVERR);
    "err_decerr":      test_error(OMQ_RESP_DECERR);
    "err_exokay":      test_error(OMQ_RESP_EXOKAY);
    "flush_random":    test_flush();
    "bw_int64":        test_bw("int64", OMQ_TYPE_INT64, 1, 1'b0, 32768, 1'b1);
    "bw_int8x8":       test_bw("int8x8", OMQ_TYPE_INT8, 8, 1'b0, 32768, 1'b0);
    "bw_int64_null":   test_bw("int64_null", OMQ_TYPE_INT64, 1, 1'b1, 32768, 1'b1);
    "bw_int32x8":      test_bw("int32x8", OMQ_TYPE_INT32, 8, 1'b0, 8192, 1'b1);
    "bw_null_x8":      test_bw("int32x8_null", OMQ_TYPE_INT32, 8, 1'b1, 8192, 1'b1);
    "bw_like_int64x3": test_bw_like("like_int64x3", 3, 4, 32768);
    "random":          test_random();
    "rungen":          test_rungen();
    "merge_x1":        test_merge_runs(1);
    "merge_x15":       test_merge_runs(15);
    "merge_x16":       test_merge_runs(16);
    "merge_mid":       test_merge_mid();
    "merge_credits":   test_merge_credits();
    "merge_groups":    test_merge_groups();
    "merge_pool":      test_merge_pool();
    "merge_slverr":    test_merge_error(OMQ_RESP_SLVERR);
    "merge_decerr":    test_merge_error(OMQ_RESP_DECERR);
    "merge_flush":     test_merge_flush();
    "merge_rate":       test_merge_rate("shuffle_at_once", POP_SHUFFLE, 0);
    "merge_rate_any":   test_merge_rate("any_at_once", POP_ANY, 0);
    "merge_rate_mix":   test_merge_rate("shuffle_delay_4", POP_SHUFFLE, 4);
    "merge_rate_runs":  test_merge_rate("runs_delay_4", POP_RUNS, 4);
    "merge_rate_equal": test_merge_rate("runs_at_once", POP_RUNS, 0);
    "part_views":       test_part_views();
    "spill_read":       test_spill_read();
    "spill_empty":      test_spill_empty();
    "spill_flush":      test_spill_flush();
    "spill_slverr":     test_spill_error();
    "spill_back":       test_spill_back();
    default:           fail($sformatf("unknown test +TEST=%s", test));
  endcase
endtask
