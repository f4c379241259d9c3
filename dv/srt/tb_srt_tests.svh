// ============================================================================
// tb_srt_tests.svh : tests of the sort unit testbench
// ============================================================================

// Back-pressure and gaps on every port
task automatic noisy();
  gap_pct       = 20;
  ready_pct     = 60;
  ctx_ready_pct = 50;
  rec_gap_pct   = 20;
endtask

// ============================================================================
// Tests
// ============================================================================

task automatic test_one_run();
  for (int job = 0; job < 6; job++) begin
    job_defaults();
    random_keys($urandom_range(1, 4));
    job_rows = $urandom_range(1, 2000);
    sel_pct  = (job % 2 == 0) ? 100 : 60;
    null_pct = 20;
    if (job >= 3) noisy();
    run_job($sformatf("one_run %0d", job));
  end
endtask

task automatic test_runs_16();
  job_defaults();
  random_keys(2);
  job_rows = 16 * RUN_RECS - 37;
  null_pct = 10;
  run_job("runs_16");
  job_defaults();
  random_keys(1);
  job_rows = 16 * RUN_RECS;
  noisy();
  run_job("runs_16 noisy");
endtask

task automatic test_runs_17();
  job_defaults();
  random_keys(3);
  job_rows = 16 * RUN_RECS + 300;
  null_pct = 10;
  run_job("runs_17");
endtask

task automatic test_topn();
  longint tops[3];
  job_defaults();
  random_keys(2);
  job_rows = 5000;
  sel_pct  = 80;
  make_rows();
  // One id, exactly the selected rows, and more than there are
  tops[0] = 1;
  tops[1] = 0;
  foreach (row_sel[r]) tops[1] += row_sel[r];
  tops[2] = tops[1] + 77;
  foreach (tops[i]) begin
    job_topn  = tops[i];
    keep_rows = 1'b1;
    run_job($sformatf("topn %0d of 5000", job_topn));
  end
  job_topn = 3;
  job_rows = 700;
  run_job("topn 3 of one run");
  job_topn = 1001;
  job_rows = 9000;
  noisy();
  run_job("topn 1001 cut in RUN_GEN");
endtask

task automatic test_topn_cut();
  job_defaults();
  random_keys(1);
  job_rows = 16 * RUN_RECS + 2500;
  job_topn = 3001;
  run_job("topn_cut 3001 of 17 runs");
endtask

task automatic test_equal_keys();
  job_defaults();
  random_keys(2);
  pool     = 1;
  job_rows = 7000;
  run_job("equal_keys");
  job_defaults();
  job_keys    = 1;
  job_type[0] = OMQ_TYPE_DOUBLE;
  pool        = 3;
  job_rows    = 5000;
  run_job("equal_keys doubles");
endtask

task automatic test_nulls();
  for (int job = 0; job < 4; job++) begin
    job_defaults();
    random_keys($urandom_range(1, 3));
    for (int c = 0; c < 8; c++) job_nullable[c] = 1'b1;
    null_pct = (job < 2) ? 50 : 90;
    pool     = 4;
    job_rows = (job % 2 == 0) ? 1500 : 6000;
    run_job($sformatf("nulls %0d", job));
  end
endtask

task automatic test_types();
  bit [3:0] types[7] = '{
      OMQ_TYPE_INT8,
      OMQ_TYPE_INT16,
      OMQ_TYPE_INT32,
      OMQ_TYPE_INT64,
      OMQ_TYPE_DATE,
      OMQ_TYPE_DECIMAL64,
      OMQ_TYPE_DOUBLE
  };
  foreach (types[t]) begin
    job_defaults();
    job_ncols       = 3;
    job_type[1]     = types[t];
    job_type[2]     = OMQ_TYPE_STRING;
    job_key_col[0]  = 1;
    job_key_desc[0] = t % 2;
    job_rows        = 3000;
    run_job($sformatf("type %0d", types[t]));
  end
endtask

task automatic test_empty();
  job_defaults();
  job_rows = 0;
  run_job("ROWS_A zero");
  job_defaults();
  job_rows = 900;
  sel_pct  = 0;
  run_job("nothing selected");
  idle_modes();
endtask

task automatic test_flush();
  // Flush in each phase, each followed by a good job
  for (int phase = 0; phase < 3; phase++) begin
    job_defaults();
    random_keys(1);
    job_rows = 16 * RUN_RECS + 300;
    run_job($sformatf("flush in phase %0d", phase), phase, $urandom_range(50, 3000));
    job_defaults();
    random_keys(2);
    job_rows = 5000;
    noisy();
    run_job($sformatf("after flush in phase %0d", phase));
  end
endtask

// A job of 17 runs cut in each of its merge passes, each followed by a job
// of two merge passes
task automatic test_flush_merge();
  for (int phase = 1; phase <= 2; phase++) begin
    job_defaults();
    random_keys($urandom_range(1, 3));
    job_rows = 16 * RUN_RECS + $urandom_range(1, 3000);
    run_job($sformatf("flush in MERGE %0d", phase), phase, $urandom_range(20, 4000));
    job_defaults();
    random_keys($urandom_range(1, 3));
    job_rows = 16 * RUN_RECS + $urandom_range(1, 3000);
    if (phase == 2) noisy();
    run_job($sformatf("after flush in MERGE %0d", phase));
  end
endtask

task automatic test_reset();
  job_defaults();
  random_keys(1);
  job_rows = 6000;
  fork
    run_job("reset cut");
  join_none
  step($urandom_range(2000, 9000));
  disable fork;
  rst_n      = 1'b0;
  sel_valid  = 1'b0;
  stop_input = 1'b0;
  rdm_reset();
  step(3);
  rst_n = 1'b1;
  step(4);
  job_defaults();
  random_keys(2);
  job_rows = 5000;
  run_job("after reset");
endtask

task automatic check_run_gen_rate(input string name);
  if (rate_in < RATE_TARGET)
    fail($sformatf("%s: RUN_GEN rate %0.4f below %0.2f", name, rate_in, RATE_TARGET));
endtask

task automatic check_final_rate(input string name);
  real bound;
  bound = RATE_TARGET * real'(rate_final_recs) / real'(rate_final_recs + FILL_CYCLES);
  if (rate_final_recs == 0) fail($sformatf("%s: no final merge pass measured", name));
  else if (rate_final < bound)
    fail($sformatf(
         "%s: final pass rate %0.4f below %0.4f, %0d idle cycles",
         name,
         rate_final,
         bound,
         rate_final_idle
         ));
endtask

// 16 runs of one INT32 key with a fixed 200-cycle memory and no
// back-pressure, random and then ascending keys. Sorted input drains one
// leaf at a time in the final pass, which leans on the credit loop alone.
task automatic rate_jobs(input bit final_pass);
  for (int job = 0; job < 2; job++) begin
    string name;
    job_defaults();
    job_ncols       = 1;
    job_type[0]     = OMQ_TYPE_INT32;
    job_rows        = 16 * RUN_RECS;
    mem_delay_fixed = 1'b1;
    mem_delay_max   = 200;
    ascending       = job == 1;
    name            = ascending ? "rate sorted input" : "rate";
    run_job(name);
    if (final_pass) check_final_rate(name);
    else check_run_gen_rate(name);
  end
endtask

task automatic test_random();
  for (int job = 0; job < 4; job++) begin
    job_defaults();
    random_keys($urandom_range(1, 4));
    job_rows = $urandom_range(1, 12000);
    sel_pct  = $urandom_range(10, 100);
    null_pct = $urandom_range(0, 50);
    pool     = chance(50) ? $urandom_range(1, 40) : 0;
    if (chance(50)) job_topn = $urandom_range(1, 6000);
    if (chance(50)) noisy();
    run_job($sformatf("random %0d", job));
  end
endtask

task automatic run_test(input string name);
  case (name)
    "one_run":     test_one_run();
    "runs_16":     test_runs_16();
    "runs_17":     test_runs_17();
    "topn":        test_topn();
    "topn_cut":    test_topn_cut();
    "equal_keys":  test_equal_keys();
    "nulls":       test_nulls();
    "types":       test_types();
    "empty":       test_empty();
    "flush":       test_flush();
    "flush_merge": test_flush_merge();
    "reset":       test_reset();
    "rate_run":    rate_jobs(1'b0);
    "rate_merge":  rate_jobs(1'b1);
    "random":      test_random();
    default:       fail($sformatf("unknown test '%s'", name));
  endcase
endtask
