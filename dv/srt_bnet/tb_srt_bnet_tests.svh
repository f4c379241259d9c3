// ============================================================================
// tb_srt_bnet_tests.svh : record build and bitonic network tests
// ============================================================================

// ============================================================================
// Record build helpers
// ============================================================================

// One job through the record builder, checked record by record
task automatic run_rec_job(input string name, input int gap_pct, input int busy_pct,
                           input bit junk_null = 1'b0);
  int rows = model.row_value.size();
  configure();
  check_cfg();
  clear_seen();
  rec_open = 1'b1;
  fork
    send_batches(gap_pct, junk_null);
    if (busy_pct > 0) sink_pattern(busy_pct, rows * 3 + 200);
  join
  if (rows > 0) wait_rec_last(name);
  step(4);
  rec_open = 1'b0;
  if (rows > 0) check_records(name);
  else if (rec_seen.size() > 0) fail($sformatf("%s: records with no rows", name));
  step(2);
endtask

// One job through the record builder and the network
task automatic run_chain_job(input string name, input int gap_pct, input int busy_pct);
  rec_t expected                      [$];
  int   rows = model.row_value.size();
  configure();
  clear_seen();
  chain    = 1'b1;
  rec_open = 1'b1;
  fork
    send_batches(gap_pct);
    if (busy_pct > 0) blk_pattern(busy_pct, rows * 3 + 400);
  join
  wait_blk_last(name);
  step(4);
  rec_open = 1'b0;
  chain    = 1'b0;
  for (int row = 0; row < rows; row++) begin
    if (model.row_sel[row]) expected.push_back(model.expect_record(row));
  end
  check_blocks(name, expected, !(rec_seen.size() > 0 && rec_seen[$].one));
  step(2);
endtask

// ============================================================================
// Configuration
// ============================================================================

task automatic test_cfg_fields();
  for (int job = 0; job < 200; job++) begin
    model.random_job(0);
    case (job % 4)
      0:       model.rows_a = $urandom();
      1:       model.rows_a = $urandom_range(5000);
      2:       model.rows_a = 32'hFFFF_FFFF - $urandom_range(3);
      default: model.rows_a = $urandom_range(3);
    endcase
    case (job % 5)
      0:       model.topn = 0;
      1:       model.topn = $urandom_range(8);
      2:       model.topn = 2045 + $urandom_range(6);
      3:       model.topn = 32'hFFFF_FFFF - $urandom_range(3);
      default: model.topn = $urandom();
    endcase
    configure();
    check_cfg();
  end
endtask

// ============================================================================
// Record build
// ============================================================================

// Every key type with every descending, nulls-first and NULLABLE setting
task automatic test_rec_types();
  for (int code = 0; code <= int'(OMQ_TYPE_DOUBLE); code++) begin
    for (int flags = 0; flags < 8; flags++) begin
      model.ncols = 3;
      for (int col = 0; col < OMQ_MAX_COLS; col++) begin
        model.col_type[col]     = 4'($urandom_range(6));
        model.col_nullable[col] = chance(50);
      end
      model.col_type[1]     = 4'(code);
      model.col_nullable[1] = flags[2];
      model.nkeys           = 2;
      model.key_col[0]      = 1;
      model.key_desc[0]     = flags[0];
      model.key_nfirst[0]   = flags[1];
      model.key_col[1]      = 0;
      model.key_desc[1]     = chance(50);
      model.key_nfirst[1]   = chance(50);
      if (sort_job::type_bytes(
              model.col_type[0]
          ) + sort_job::type_bytes(
              model.col_type[1]
          ) > OMQ_MAX_SORT_KEY)
        model.nkeys = 1;
      model.topn   = 0;
      model.rows_a = 61;
      model.make_plan();
      model.make_rows(61, 30, 20);
      run_rec_job($sformatf("type %0d flags %0d", code, flags), 10, 20);
    end
  end
endtask

task automatic test_rec_random();
  for (int job = 0; job < 30; job++) begin
    model.random_job($urandom_range(300, 1));
    run_rec_job($sformatf("job %0d", job), $urandom_range(40), $urandom_range(50));
  end
endtask

// Narrow columns packed at every slot of their beat
task automatic test_rec_slots();
  bit [3:0] codes[3] = '{OMQ_TYPE_INT8, OMQ_TYPE_INT16, OMQ_TYPE_INT32};
  foreach (codes[index]) begin
    for (int first = 0; first < 8; first++) begin
      model.ncols = 8;
      for (int col = 0; col < OMQ_MAX_COLS; col++) begin
        model.col_type[col]     = (col == 7 && index == 2) ? OMQ_TYPE_DATE : codes[index];
        model.col_nullable[col] = chance(50);
      end
      model.nkeys = KEYS;
      for (int key = 0; key < KEYS; key++) begin
        model.key_col[key]    = (first + key * 3) % 8;
        model.key_desc[key]   = chance(50);
        model.key_nfirst[key] = chance(50);
      end
      model.topn   = 10;
      model.rows_a = 45;
      model.make_plan();
      model.make_rows(45, 25, 25);
      run_rec_job($sformatf(
                  "width %0d first key column %0d", sort_job::type_bytes(codes[index]), first), 0,
                  0);
    end
  end
endtask

// DOUBLE keys from the special values: -0, +0, infinities, NaN payloads
task automatic test_rec_doubles();
  for (int job = 0; job < 16; job++) begin
    model.ncols = $urandom_range(4, 2);
    for (int col = 0; col < OMQ_MAX_COLS; col++) begin
      model.col_type[col]     = OMQ_TYPE_DOUBLE;
      model.col_nullable[col] = chance(50);
    end
    model.col_type[1] = 4'($urandom_range(5));
    model.nkeys       = 3;
    for (int key = 0; key < KEYS; key++) begin
      model.key_col[key]    = key % model.ncols;
      model.key_desc[key]   = job[key];
      model.key_nfirst[key] = job[key+1];
    end
    if (sort_job::type_bytes(model.col_type[1]) + 16 > OMQ_MAX_SORT_KEY) model.nkeys = 2;
    model.topn   = 0;
    model.rows_a = 200;
    model.make_plan();
    model.make_rows(200, 15, 10);
    run_rec_job($sformatf("doubles %0d", job), 5, 10);
  end
endtask

// Null bits on columns that are not NULLABLE must not reach the record
task automatic test_rec_nonnull();
  for (int job = 0; job < 10; job++) begin
    model.random_job($urandom_range(120, 9));
    run_rec_job($sformatf("junk nulls %0d", job), 10, 10, 1'b1);
  end
endtask

// No selected row: one closing transfer. No rows: nothing, and the record
// build keeps taking beats.
task automatic test_rec_zero();
  model.random_job(37);
  foreach (model.row_sel[row]) model.row_sel[row] = 1'b0;
  run_rec_job("none selected", 0, 0);
  if (rec_seen.size() != 1 || rec_seen[0].one)
    fail($sformatf("none selected: %0d transfers", rec_seen.size()));

  model.random_job(0);
  run_rec_job("no rows", 0, 0);
  rec_open = 1'b1;
  step(2);
  if (!sel_ready) fail("no rows: batch ready low with nothing to do");
  rec_open = 1'b0;

  // Only the last batch has no selected row
  model.random_job(40);
  for (int row = 32; row < 40; row++) model.row_sel[row] = 1'b0;
  model.row_sel[3] = 1'b1;
  run_rec_job("empty last batch", 0, 30);
endtask

// A clear in the middle of a job drops it, and the next job is whole
task automatic test_rec_clear();
  for (int job = 0; job < 6; job++) begin
    model.random_job(200);
    configure();
    rec_open = 1'b1;
    fork
      begin : feed
        send_batches(10);
      end
      begin
        step($urandom_range(150, 5));
        disable feed;
      end
    join
    rec_clear = 1'b1;
    step();
    sel_valid = 1'b0;
    rec_clear = 1'b0;
    rec_open  = 1'b0;
    step(3);
    model.random_job($urandom_range(100, 1));
    run_rec_job($sformatf("after clear %0d", job), 10, 20);
  end
endtask

// Record-bound: one-beat batches, every row selected, one record a cycle.
// Beat-bound: eight-beat batches of fewer records, and one-beat batches of
// no record, take one beat a cycle.
task automatic test_rec_rate();
  longint span;

  model.ncols = 1;
  for (int col = 0; col < OMQ_MAX_COLS; col++) begin
    model.col_type[col]     = OMQ_TYPE_INT64;
    model.col_nullable[col] = 1'b1;
  end
  model.nkeys      = 1;
  model.key_col[0] = 0;
  model.topn       = 0;
  model.rows_a     = 1024;
  model.make_plan();
  model.make_rows(1024, 10, 0);
  run_rec_job("record rate", 0, 0);
  span = longint'(rec_seen[$].at - rec_seen[0].at) + 1;
  $display("record rate: %0d transfers in %0d cycles", rec_seen.size(), span);
  if (span != longint'(rec_seen.size())) fail("record rate: not one record a cycle");

  model.ncols = 8;
  model.nkeys = 4;
  for (int key = 0; key < KEYS; key++) model.key_col[key] = key * 2;
  model.col_type[4] = OMQ_TYPE_INT32;
  model.col_type[6] = OMQ_TYPE_INT32;
  model.rows_a      = 1024;
  model.make_plan();
  model.make_rows(1024, 10, 100);
  for (int row = 0; row < 1024; row++) model.row_sel[row] = (row % 8) < model.plan_beats - 1;
  run_rec_job("beat rate", 0, 0);
  span = longint'(beat_at[$] - beat_at[0]) + 1;
  $display("beat rate: %0d beats in %0d cycles", beat_at.size(), span);
  if (span != longint'(beat_at.size())) fail("beat rate: not one beat a cycle");

  model.ncols       = 1;
  model.nkeys       = 1;
  model.key_col[0]  = 0;
  model.col_type[0] = OMQ_TYPE_INT8;
  model.make_plan();
  model.make_rows(1024, 10, 100);
  model.row_sel[1000] = 1'b1;
  run_rec_job("empty batches", 0, 0);
  span = longint'(beat_at[$] - beat_at[0]) + 1;
  $display("empty batches: %0d beats in %0d cycles", beat_at.size(), span);
  if (span != longint'(beat_at.size())) fail("empty batches: not one beat a cycle");

  // Batches of one to eight beats and any number of records, back to
  // back, against a pipeline with unlimited buffering between the beats
  // and the records. The bound allows 3 percent and the pipeline latency.
  for (int job = 0; job < 24; job++) begin
    longint fill_end = 0;
    longint drain_end = 0;
    model.random_job(512);
    foreach (model.row_sel[row]) model.row_sel[row] = chance((job % 9) * 12);
    for (int batch = 0; batch < 64; batch++) begin
      int records = 0;
      for (int lane = 0; lane < 8; lane++) records += model.row_sel[batch*8+lane];
      fill_end += model.plan_beats;
      if (records > 0 || batch == 63) begin
        drain_end = (drain_end > fill_end ? drain_end : fill_end) + (records > 0 ? records : 1);
      end
    end
    run_rec_job($sformatf("mixed rate %0d", job), 0, 0);
    span = longint'(rec_seen[$].at - beat_at[0]) + 1;
    $display("mixed rate %0d: %0d beats, %0d transfers in %0d cycles, unbuffered %0d", job,
             beat_at.size(), rec_seen.size(), span, drain_end);
    if (span > drain_end + drain_end / 32 + 4)
      fail($sformatf("mixed rate %0d: %0d cycles against %0d unbuffered", job, span, drain_end));
  end
endtask

// ============================================================================
// Bitonic network
// ============================================================================

task automatic run_bnet(input string name, input int count, input int key_spread, input int gap_pct,
                        input int busy_pct, input bit empty_last);
  rec_t recs[$];
  for (int index = 0; index < count; index++) begin
    recs.push_back(random_record($urandom_range(32'h7FFF_FFFF), key_spread));
  end
  clear_seen();
  fork
    drive_records(recs, gap_pct, empty_last);
    if (busy_pct > 0) blk_pattern(busy_pct, count * 4 + 200);
  join
  wait_blk_last(name);
  step(4);
  check_blocks(name, recs, empty_last || count == 0);
endtask

task automatic test_bnet_random();
  for (int job = 0; job < 40; job++) begin
    run_bnet($sformatf("random %0d", job), $urandom_range(200), chance(50) ? 3 : 255,
             $urandom_range(30), $urandom_range(60), chance(30));
  end
endtask

// Every short block size, alone and after full blocks
task automatic test_bnet_short();
  for (int count = 0; count <= 2 * BLOCK + 1; count++) begin
    run_bnet($sformatf("%0d records", count), count, 7, 10, 20, 1'b0);
    run_bnet($sformatf("%0d records, empty last", count), count, 7, 10, 20, 1'b1);
  end
endtask

// Keys all equal, so only row ids order the block
task automatic test_bnet_ties();
  for (int job = 0; job < 10; job++) begin
    run_bnet($sformatf("ties %0d", job), 100, 0, 5, 20, 1'b0);
  end
endtask

task automatic test_bnet_backpressure();
  for (int job = 0; job < 10; job++) begin
    run_bnet($sformatf("backpressure %0d", job), $urandom_range(120, 20), 255, 0, 90, chance(50));
  end
endtask

// Records back to back and the block port always ready: no stall
task automatic test_bnet_rate();
  longint span;
  run_bnet("rate", 1024, 255, 0, 0, 1'b0);
  span = longint'(net_seen[$].at - net_seen[0].at) + 1;
  $display("network rate: %0d records in %0d cycles, %0d stall cycles", net_seen.size(), span,
           net_stall);
  if (span != longint'(net_seen.size()) || net_stall != 0)
    fail("network rate: not one record a cycle");
endtask

task automatic test_bnet_clear();
  for (int job = 0; job < 8; job++) begin
    rec_t recs[$];
    for (int index = 0; index < 100; index++) recs.push_back(random_record(index, 255));
    fork
      begin : feed
        drive_records(recs, 10, 1'b0);
      end
      begin
        blk_pattern(50, $urandom_range(100, 3));
        disable feed;
      end
    join
    // The stream may drop only in the clear cycle
    bnet_clear = 1'b1;
    step();
    drv_valid  = 1'b0;
    drv_one    = 1'b0;
    drv_last   = 1'b0;
    bnet_clear = 1'b0;
    step(2);
    if (blk_valid) fail("block offered after a clear");
    run_bnet($sformatf("after clear %0d", job), $urandom_range(60), 255, 10, 20, chance(50));
  end
endtask

// Record build into the network
task automatic test_chain();
  for (int job = 0; job < 12; job++) begin
    model.random_job($urandom_range(260, 1));
    run_chain_job($sformatf("chain %0d", job), $urandom_range(20), $urandom_range(40));
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test(input string name);
  reset_bench();
  case (name)
    "cfg_fields":        test_cfg_fields();
    "rec_types":         test_rec_types();
    "rec_random":        test_rec_random();
    "rec_slots":         test_rec_slots();
    "rec_doubles":       test_rec_doubles();
    "rec_nonnull":       test_rec_nonnull();
    "rec_zero":          test_rec_zero();
    "rec_clear":         test_rec_clear();
    "rec_rate":          test_rec_rate();
    "bnet_random":       test_bnet_random();
    "bnet_short":        test_bnet_short();
    "bnet_ties":         test_bnet_ties();
    "bnet_backpressure": test_bnet_backpressure();
    "bnet_rate":         test_bnet_rate();
    "bnet_clear":        test_bnet_clear();
    "chain":             test_chain();
    default:             fail($sformatf("unknown test '%s'", name));
  endcase
endtask
