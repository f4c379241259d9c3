// ============================================================================
// tb_agg_tests.svh : omq_agg unit tests
// ============================================================================

// ============================================================================
// Jobs, groups and rows
// ============================================================================

bit key_used[logic [OMQ_KEY_W-1:0]];

task automatic new_job(
    input int keys, input int width, input int naggs, input logic [2:0] func0 = OMQ_AGG_COUNT_STAR,
    input logic [2:0] func1 = OMQ_AGG_SUM, input logic [2:0] func2 = OMQ_AGG_MAX);
  job_keys    = keys;
  job_width   = width;
  job_naggs   = naggs;
  job_func[0] = func0;
  job_func[1] = func1;
  job_func[2] = func2;
  expect_err  = '0;
  rows.delete();
  forced_hash.delete();
  key_used.delete();
endtask

task automatic random_job();
  job_keys  = $urandom_range(1, 4);
  job_width = (job_keys <= 2 && chance(50)) ? 8 : 4;
  job_naggs = $urandom_range(0, 3);
  for (int agg = 0; agg < OMQ_MAX_AGGS; agg++) job_func[agg] = 3'($urandom_range(0, 4));
  expect_err = '0;
  rows.delete();
  forced_hash.delete();
  key_used.delete();
endtask

// Normalized key: job_keys columns of job_width bytes, a null column and the
// bytes above the last column zero
function automatic logic [127:0] key_of(input logic [127:0] value, input logic [3:0] nulls);
  logic [127:0] key;
  key = '0;
  for (int b = 0; b < job_keys * job_width; b++) begin
    if (!nulls[b/job_width]) key[b*8+:8] = value[b*8+:8];
  end
  return key;
endfunction

function automatic logic [3:0] all_columns();
  return 4'((1 << job_keys) - 1);
endfunction

// A key not used before in this job
function automatic logic [GROUP_W-1:0] fresh_group();
  logic [127:0] key;
  do key = key_of({$urandom, $urandom, $urandom, $urandom}, 4'd0); while (key_used.exists(key));
  key_used[key] = 1'b1;
  return {4'd0, key};
endfunction

// A fresh key on a chosen home and fingerprint
function automatic logic [GROUP_W-1:0] group_at(input logic [12:0] home, input logic [7:0] fp);
  logic [GROUP_W-1:0] group;
  logic [       63:0] hash;
  group                             = fresh_group();
  hash                              = {$urandom, $urandom};
  hash[13:3]                        = home[12:2];
  hash[1:0]                         = home[1:0];
  hash[21:14]                       = fp;
  forced_hash[group[OMQ_KEY_W-1:0]] = hash;
  return group;
endfunction

function automatic logic [63:0] random_agg_value();
  case ($urandom_range(
      9
  ))
    0:       return 64'h8000_0000_0000_0000;
    1:       return 64'h7FFF_FFFF_FFFF_FFFF;
    2, 3:    return {$urandom, $urandom};
    4:       return 64'(longint'($urandom_range(1000000)) - 500000);
    default: return 64'(longint'($urandom_range(2000)) - 1000);
  endcase
endfunction

// Values under a null aggregate are noise, as a column stores any value
// under a null row
function automatic row_t make_row(input logic [GROUP_W-1:0] group, input int null_pct);
  row_t row;
  row.key   = group[OMQ_KEY_W-1:0];
  row.nulls = group[GROUP_W-1:OMQ_KEY_W];
  for (int agg = 0; agg < OMQ_MAX_AGGS; agg++) begin
    row.agg_nulls[agg]     = chance(null_pct);
    row.values[agg*64+:64] = row.agg_nulls[agg] ? {$urandom, $urandom} : random_agg_value();
  end
  return row;
endfunction

task automatic add_random_rows(ref logic [GROUP_W-1:0] groups[$], input int count,
                               input int null_pct);
  repeat (count) rows.push_back(make_row(groups[$urandom_range(groups.size()-1)], null_pct));
endtask

// Runs of one group, one to max_run rows long
task automatic add_runs(ref logic [GROUP_W-1:0] groups[$], input int count, input int max_run,
                        input int null_pct);
  while (count > 0) begin
    logic [GROUP_W-1:0] group;
    int                 run;
    group = groups[$urandom_range(groups.size()-1)];
    run   = $urandom_range(1, max_run);
    if (run > count) run = count;
    repeat (run) rows.push_back(make_row(group, null_pct));
    count -= run;
  end
endtask

task automatic new_groups(ref logic [GROUP_W-1:0] groups[$], input int count);
  repeat (count) groups.push_back(fresh_group());
endtask

task automatic random_knobs();
  int pick[4] = '{0, 10, 40, 75};
  key_full_rate  = 1'b0;
  key_gap_pct    = pick[$urandom_range(3)];
  key_single_pct = pick[$urandom_range(3)];
  snk_ready_pct  = chance(30) ? 100 : $urandom_range(15, 90);
endtask

task automatic full_rate_knobs();
  key_full_rate  = 1'b1;
  key_gap_pct    = 0;
  key_single_pct = 0;
  snk_ready_pct  = 100;
endtask

// ============================================================================
// Tests
// ============================================================================

task automatic test_one_group();
  logic [GROUP_W-1:0] groups[$];
  bit                 done;
  new_job(2, 8, 3, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM, OMQ_AGG_MAX);
  random_knobs();
  new_groups(groups, 1);
  add_random_rows(groups, 3000, 0);
  run_job("one_group", done);

  new_job(1, 8, 3, OMQ_AGG_COUNT, OMQ_AGG_MIN, OMQ_AGG_SUM);
  full_rate_knobs();
  groups.delete();
  new_groups(groups, 1);
  add_random_rows(groups, 501, 30);
  run_job("one_group nulls full rate", done);

  // No row at all: only the last transfer, and no record
  new_job(2, 8, 2, OMQ_AGG_SUM, OMQ_AGG_COUNT_STAR);
  random_knobs();
  run_job("no rows", done);
endtask

// Every row a group of its own
task automatic test_distinct();
  logic [GROUP_W-1:0] groups[$];
  bit                 done;
  new_job(2, 8, 3, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM, OMQ_AGG_MIN);
  random_knobs();
  new_groups(groups, 300);
  foreach (groups[g]) rows.push_back(make_row(groups[g], 10));
  run_job("distinct 300", done);

  groups.delete();
  new_job(1, 4, 2, OMQ_AGG_COUNT, OMQ_AGG_MAX);
  random_knobs();
  key_gap_pct = 0;
  new_groups(groups, OMQ_MAX_GROUPS);
  foreach (groups[g]) rows.push_back(make_row(groups[g], 10));
  run_job("distinct 8192", done);

  groups.delete();
  new_job(2, 8, 3, OMQ_AGG_SUM, OMQ_AGG_COUNT_STAR, OMQ_AGG_MIN);
  full_rate_knobs();
  new_groups(groups, OMQ_MAX_GROUPS);
  foreach (groups[g]) rows.push_back(make_row(groups[g], 0));
  add_random_rows(groups, 8000, 5);
  rows.shuffle();
  run_job("distinct 8192 twice over", done);
endtask

// One group more than the table holds: PART_OVERFLOW, no record, and the
// next job exact
task automatic test_overflow();
  logic [GROUP_W-1:0] groups[$];
  bit                 done;
  new_job(2, 8, 1, OMQ_AGG_COUNT_STAR);
  random_knobs();
  key_gap_pct = 0;
  new_groups(groups, OMQ_MAX_GROUPS + 1);
  foreach (groups[g]) rows.push_back(make_row(groups[g], 0));
  expect_err = OMQ_ST_PART_OVERFLOW;
  err_count  = 0;
  run_job("overflow shuffled", done);
  if (err_count != 1) fail("overflow shuffled: no PART_OVERFLOW");
  if (rec_list.size() != 0) fail($sformatf("overflow: %0d records written", rec_list.size()));

  // The new group arrives last, after repeats of every other one
  groups.delete();
  new_job(1, 8, 3, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM, OMQ_AGG_MAX);
  full_rate_knobs();
  new_groups(groups, OMQ_MAX_GROUPS + 1);
  for (int g = 0; g < OMQ_MAX_GROUPS; g++) rows.push_back(make_row(groups[g], 0));
  for (int g = 0; g < 800; g++)
    rows.push_back(make_row(groups[$urandom_range(OMQ_MAX_GROUPS-1)], 0));
  rows.push_back(make_row(groups[OMQ_MAX_GROUPS], 0));
  expect_err = OMQ_ST_PART_OVERFLOW;
  err_count  = 0;
  run_job("overflow last", done);
  if (err_count != 1) fail("overflow last: no PART_OVERFLOW");

  groups.delete();
  new_job(2, 8, 3, OMQ_AGG_COUNT, OMQ_AGG_SUM, OMQ_AGG_MIN);
  random_knobs();
  new_groups(groups, 50);
  add_random_rows(groups, 400, 10);
  run_job("after overflow", done);
  if (!done) fail("after overflow: job did not finish");
endtask

// Runs of one group in both lanes and in consecutive cycles
task automatic test_bursts();
  logic [GROUP_W-1:0] groups[$];
  bit                 done;
  new_job(2, 8, 3, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM, OMQ_AGG_MIN);
  full_rate_knobs();
  new_groups(groups, 50);
  add_runs(groups, 6000, 40, 10);
  run_job("bursts full rate", done);

  new_job(3, 4, 3, OMQ_AGG_MAX, OMQ_AGG_COUNT, OMQ_AGG_SUM);
  random_knobs();
  groups.delete();
  new_groups(groups, 30);
  add_runs(groups, 4000, 12, 20);
  run_job("bursts random", done);
endtask

// Groups in turn: two, three, sixteen and seventeen, the last one more than
// the cache holds
task automatic test_pairs();
  int turns[4] = '{2, 3, 16, 17};
  bit done;
  foreach (turns[t]) begin
    logic [GROUP_W-1:0] groups[$];
    new_job(2, 8, 3, OMQ_AGG_SUM, OMQ_AGG_COUNT_STAR, OMQ_AGG_MAX);
    if (t % 2 == 0) full_rate_knobs();
    else random_knobs();
    new_groups(groups, turns[t]);
    for (int i = 0; i < 4000; i++) rows.push_back(make_row(groups[i%turns[t]], 5));
    run_job($sformatf("pairs %0d in turn", turns[t]), done);
  end
endtask

// Forty groups on one home, four of them on the fingerprint of the first,
// and ten homes of six groups, among random groups
task automatic test_chains();
  logic   [GROUP_W-1:0] groups      [$];
  logic   [       12:0] home;
  logic   [        7:0] fp;
  bit                   done;
  longint               next_before;
  longint               more_before;
  next_before = next_writes;
  more_before = more_writes;
  for (int round = 0; round < 2; round++) begin
    groups.delete();
    new_job(2, 8, 3, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM, OMQ_AGG_MIN);
    home = 13'($urandom);
    fp   = 8'($urandom);
    for (int g = 0; g < 36; g++) groups.push_back(group_at(home, fp + 8'(g)));
    for (int g = 0; g < 4; g++) groups.push_back(group_at(home, fp));
    for (int h = 0; h < 10; h++) begin
      logic [12:0] other;
      other = 13'($urandom);
      for (int g = 0; g < 6; g++) groups.push_back(group_at(other, 8'($urandom)));
    end
    new_groups(groups, 300);
    add_random_rows(groups, 6000, 5);
    if (round == 0) random_knobs();
    else full_rate_knobs();
    $display("chains: 40 groups on home %04h, fingerprint %02h on five of them", home, fp);
    run_job($sformatf("chains round %0d", round), done);
  end

  // A home with more than two displaced groups needs NEXT and MORE
  $display("chains: %0d group writes with NEXT, %0d with MORE", next_writes - next_before,
           more_writes - more_before);
  if (next_writes == next_before || more_writes == more_before)
    fail("chains: no slot write used the NEXT chain");
endtask

// Every group on one home, none elsewhere
task automatic test_one_home();
  for (int round = 0; round < 3; round++) begin
    logic [GROUP_W-1:0] groups[$];
    logic [       12:0] home;
    bit                 done;
    new_job(1, 8, 3, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM, OMQ_AGG_MIN);
    home = 13'($urandom);
    for (int g = 0; g < 46; g++) groups.push_back(group_at(home, 8'($urandom)));
    add_random_rows(groups, 3908, 10);
    if (round == 1) full_rate_knobs();
    else random_knobs();
    run_job($sformatf("one_home %04h round %0d", home, round), done);
  end
endtask

// Groups of one home in turn, more of them than the cache holds, so that
// every row is an eviction and evictions of one group follow closely
task automatic test_home_turns();
  int turns[3] = '{17, 24, 17};
  for (int round = 0; round < 3; round++) begin
    logic [GROUP_W-1:0] groups[$];
    logic [       12:0] homes [2];
    logic [        7:0] fp;
    bit                 done;
    new_job(2, 8, 3, OMQ_AGG_SUM, OMQ_AGG_COUNT_STAR, OMQ_AGG_MIN);
    homes[0] = 13'($urandom);
    homes[1] = homes[0] ^ 13'($urandom_range(1, 8191));
    fp       = 8'($urandom);
    for (int g = 0; g < turns[round]; g++) begin
      groups.push_back(group_at(homes[0], round == 1 && g % 3 == 0 ? fp : 8'($urandom)));
      if (round == 2) groups.push_back(group_at(homes[1], 8'($urandom)));
    end
    for (int i = 0; i < 4000; i++) rows.push_back(make_row(groups[i%groups.size()], 5));
    if (round == 1) random_knobs();
    else full_rate_knobs();
    run_job($sformatf("home_turns %0d groups round %0d", groups.size(), round), done);
  end
endtask

// Flushes while contexts walk two crowded homes, each followed by a job on
// the same homes that must be exact
task automatic test_flush_walk();
  int cuts[6] = '{5, 17, 40, 90, 200, 600};
  foreach (cuts[round]) begin
    logic [GROUP_W-1:0] groups[$];
    logic [       12:0] homes [2];
    bit                 done;
    homes[0] = 13'($urandom);
    homes[1] = homes[0] ^ 13'($urandom_range(1, 8191));
    new_job(2, 8, 3, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM, OMQ_AGG_MAX);
    for (int g = 0; g < 48; g++) groups.push_back(group_at(homes[g%2], 8'($urandom)));
    new_groups(groups, 100);
    for (int i = 0; i < 3000; i++)
    rows.push_back(make_row(
                   groups[chance(70)?$urandom_range(47) : $urandom_range(groups.size()-1)], 10));
    full_rate_knobs();
    run_job($sformatf("flush_walk cut at %0d", cuts[round]), done, 1, CUT_FLUSH, cuts[round]);
    groups.delete();
    new_job(1, 8, 3, OMQ_AGG_MIN, OMQ_AGG_SUM, OMQ_AGG_COUNT);
    for (int g = 0; g < 40; g++) groups.push_back(group_at(homes[g%2], 8'($urandom)));
    new_groups(groups, 60);
    add_random_rows(groups, 2000, 10);
    if (round % 2 == 0) random_knobs();
    else full_rate_knobs();
    run_job($sformatf("after flush_walk cut at %0d", cuts[round]), done);
    if (!done) fail("flush_walk: job after the flush did not finish");
  end
endtask

// The table fills while contexts walk crowded homes, so PART_OVERFLOW ends
// the job with walks and inserts in flight, and the next job on the same
// homes must be exact
task automatic test_overflow_walk();
  logic [GROUP_W-1:0] groups[$];
  logic [       12:0] homes [4];
  bit                 done;
  new_job(2, 8, 2, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM);
  foreach (homes[h]) homes[h] = 13'($urandom);
  for (int g = 0; g < 96; g++) groups.push_back(group_at(homes[g%4], 8'($urandom)));
  new_groups(groups, OMQ_MAX_GROUPS + 1 - groups.size());
  groups.shuffle();
  foreach (groups[g]) begin
    rows.push_back(make_row(groups[g], 5));
    if (g % 8 == 0) rows.push_back(make_row(groups[$urandom_range(g)], 5));
  end
  full_rate_knobs();
  expect_err = OMQ_ST_PART_OVERFLOW;
  err_count  = 0;
  run_job("overflow_walk", done);
  if (err_count != 1) fail("overflow_walk: no PART_OVERFLOW");

  groups.delete();
  new_job(2, 8, 3, OMQ_AGG_SUM, OMQ_AGG_MIN, OMQ_AGG_COUNT_STAR);
  for (int g = 0; g < 60; g++) groups.push_back(group_at(homes[g%4], 8'($urandom)));
  new_groups(groups, 200);
  add_random_rows(groups, 3000, 10);
  random_knobs();
  run_job("after overflow_walk", done);
  if (!done) fail("overflow_walk: job after the overflow did not finish");
endtask

// Homes on one pair of banks
task automatic test_bank_pair();
  logic [GROUP_W-1:0] groups[$];
  logic [        1:0] bank;
  bit                 done;
  new_job(2, 8, 3, OMQ_AGG_SUM, OMQ_AGG_MAX, OMQ_AGG_COUNT);
  bank = 2'($urandom);
  for (int g = 0; g < 400; g++) groups.push_back(group_at({11'($urandom), bank}, 8'($urandom)));
  full_rate_knobs();
  add_random_rows(groups, 6000, 5);
  run_job($sformatf("bank_pair %0d full rate", bank), done);
  rows.delete();
  random_knobs();
  add_runs(groups, 4000, 6, 5);
  run_job($sformatf("bank_pair %0d runs", bank), done);
endtask

// Keys that share a fingerprint, on one home and on many
task automatic test_fp_twins();
  logic [GROUP_W-1:0] groups[$];
  logic [       12:0] home;
  logic [        7:0] fp;
  bit                 done;
  new_job(2, 8, 3, OMQ_AGG_COUNT_STAR, OMQ_AGG_MIN, OMQ_AGG_MAX);
  home = 13'($urandom);
  fp   = 8'($urandom);
  for (int g = 0; g < 12; g++) groups.push_back(group_at(home, fp));
  for (int g = 0; g < 40; g++) groups.push_back(group_at(13'($urandom), fp));
  new_groups(groups, 100);
  random_knobs();
  add_random_rows(groups, 5000, 10);
  run_job("fp_twins random", done);
  rows.delete();
  full_rate_knobs();
  for (int i = 0; i < 3000; i++) rows.push_back(make_row(groups[i%12], 10));
  run_job("fp_twins one home in turn", done);
endtask

// Groups that differ only in their null bits share a hash. One group sees
// only null aggregates.
task automatic test_nulls();
  logic [GROUP_W-1:0] groups[$];
  bit                 done;
  for (int round = 0; round < 2; round++) begin
    groups.delete();
    if (round == 0) new_job(3, 4, 3, OMQ_AGG_COUNT, OMQ_AGG_SUM, OMQ_AGG_MAX);
    else new_job(4, 4, 3, OMQ_AGG_MIN, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM);
    for (int base = 0; base < 6; base++) begin
      logic [127:0] value;
      value = {$urandom, $urandom, $urandom, $urandom};
      for (int mask = 0; mask <= int'(all_columns()); mask++) begin
        logic [127:0] key;
        key           = key_of(value, 4'(mask));
        key_used[key] = 1'b1;
        groups.push_back({4'(mask), key});
      end
    end

    // Column 0 zero against column 0 null
    groups.push_back({4'd0, key_of(128'd0, 4'd0)});
    groups.push_back({4'd1, key_of(128'd0, 4'd1)});
    add_random_rows(groups, 5000, 40);
    repeat (20) rows.push_back(make_row({4'd0, key_of(128'h5A5A, 4'd0)}, 100));
    rows.shuffle();
    random_knobs();
    run_job($sformatf("nulls round %0d", round), done);
  end
endtask

// 65,536 rows of -2^63 on three SUMs, and two small groups either side of
// the int64 range
task automatic test_sum_ovf();
  logic [GROUP_W-1:0] groups[$];
  row_t               row;
  bit                 done;
  new_job(1, 8, 3, OMQ_AGG_SUM, OMQ_AGG_SUM, OMQ_AGG_SUM);
  new_groups(groups, 3);
  row           = make_row(groups[0], 0);
  row.values    = {3{64'h8000_0000_0000_0000}};
  row.agg_nulls = '0;
  repeat (65536) rows.push_back(row);
  row.key    = groups[1][OMQ_KEY_W-1:0];
  row.values = {3{64'h7FFF_FFFF_FFFF_FFFF}};
  rows.insert($urandom_range(rows.size()), row);
  rows.insert($urandom_range(rows.size()), row);
  row.key    = groups[2][OMQ_KEY_W-1:0];
  row.values = {3{64'h8000_0000_0000_0000}};
  rows.insert($urandom_range(rows.size()), row);
  full_rate_knobs();
  run_job("sum_ovf", done);
endtask

// A flush in AGGREGATE, then a fresh job that must be exact
task automatic test_flush_agg();
  for (int round = 0; round < 3; round++) begin
    logic [GROUP_W-1:0] groups    [$];
    bit                 done;
    int                 cut_after;
    new_job(2, 8, 3, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM, OMQ_AGG_MAX);
    random_knobs();
    new_groups(groups, 400);
    add_random_rows(groups, 3000, 10);
    cut_after = round == 0 ? 3 : $urandom_range(50, 2500);
    run_job($sformatf("flush_agg round %0d", round), done, 1, CUT_FLUSH, cut_after);
    groups.delete();
    new_job(2, 8, 3, OMQ_AGG_SUM, OMQ_AGG_MIN, OMQ_AGG_COUNT);
    random_knobs();
    new_groups(groups, 300);
    add_random_rows(groups, 2000, 10);
    run_job($sformatf("after flush_agg round %0d", round), done);
    if (!done) fail("job after a flush in AGGREGATE did not finish");
  end
endtask

// A flush in GROUP_OUT, early and late, against a slow sink, then a fresh
// job
task automatic test_flush_out();
  for (int round = 0; round < 3; round++) begin
    logic [GROUP_W-1:0] groups[$];
    bit                 done;
    new_job(2, 8, 3, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM, OMQ_AGG_MAX);
    random_knobs();
    snk_ready_pct = 20;
    new_groups(groups, 500);
    add_random_rows(groups, 2000, 10);
    run_job($sformatf("flush_out round %0d", round), done, 2, CUT_FLUSH,
            round == 0 ? 2 : $urandom_range(10, 600));
    groups.delete();
    new_job(1, 8, 2, OMQ_AGG_MAX, OMQ_AGG_SUM);
    random_knobs();
    new_groups(groups, round == 0 ? 10 : 200);
    add_random_rows(groups, round == 0 ? 40 : 1500, 10);
    run_job($sformatf("after flush_out round %0d", round), done);
    if (!done) fail("job after a flush in GROUP_OUT did not finish");
  end
endtask

// Reset in AGGREGATE, then a job on other keys
task automatic test_reset_agg();
  logic [GROUP_W-1:0] groups[$];
  bit                 done;
  new_job(2, 8, 3, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM, OMQ_AGG_MAX);
  random_knobs();
  new_groups(groups, 600);
  add_random_rows(groups, 4000, 10);
  run_job("reset_agg", done, 1, CUT_RESET, $urandom_range(200, 1500));
  groups.delete();
  new_job(3, 4, 3, OMQ_AGG_MIN, OMQ_AGG_COUNT, OMQ_AGG_SUM);
  random_knobs();
  new_groups(groups, 500);
  add_random_rows(groups, 3000, 10);
  run_job("after reset_agg", done);
  if (!done) fail("job after reset did not finish");
endtask

// Two rows offered every cycle, rows accepted a cycle measured over the
// AGGREGATE stream. +GROUPS_FIRST sends one row of every group ahead of the
// others, as the top-level generator does.
task automatic test_rate();
  int groups_per_job[3] = '{1, 1000, 8000};
  int rows_per_job  [3] = '{20000, 30000, 40000};
  foreach (groups_per_job[job]) begin
    logic [GROUP_W-1:0] groups[$];
    bit                 done;
    real                rate;
    new_job(2, 8, 3, OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM, OMQ_AGG_MAX);
    full_rate_knobs();
    new_groups(groups, groups_per_job[job]);
    foreach (groups[g]) rows.push_back(make_row(groups[g], 5));
    if ($test$plusargs("GROUPS_FIRST")) begin
      rows.shuffle();
      add_random_rows(groups, rows_per_job[job] - groups.size(), 5);
    end else begin
      add_random_rows(groups, rows_per_job[job] - groups.size(), 5);
      rows.shuffle();
    end
    run_job($sformatf("rate %0d groups", groups_per_job[job]), done);
    if (!done) continue;
    rate = real'(rows_per_job[job]) / real'(key_last_cycle - key_first_cycle + 1);
    $display("rate %0d groups: %0d rows in %0d cycles, %0.3f rows a cycle", groups_per_job[job],
             rows_per_job[job], key_last_cycle - key_first_cycle + 1, rate);
    if (groups_per_job[job] <= 1000 && rate < RATE_TARGET)
      fail($sformatf(
           "rate %0d groups: %0.3f rows a cycle, target %0.2f",
           groups_per_job[job],
           rate,
           RATE_TARGET
           ));
  end
endtask

// Modes without work end in the cycle after their start, untouched
task automatic test_other_modes();
  logic [3:0] modes[9] = '{
      OMQ_MODE_SCAN,
      OMQ_MODE_BUILD_A,
      OMQ_MODE_BUILD_B,
      OMQ_MODE_PROBE,
      OMQ_MODE_HISTOGRAM,
      OMQ_MODE_SCATTER,
      OMQ_MODE_RUN_GEN,
      OMQ_MODE_MERGE,
      OMQ_MODE_CLEAR
  };
  logic [GROUP_W-1:0] groups[$];
  bit done;
  new_job(2, 8, 3);
  send_config(100);
  foreach (modes[m]) begin
    bit     ok;
    longint grants;
    grants = activity;
    run_phase("other_modes", modes[m], ok);
    if (activity != grants)
      fail($sformatf("other_modes: mode %0d used the table or a stream", modes[m]));
  end
  random_knobs();
  new_groups(groups, 100);
  add_random_rows(groups, 800, 10);
  run_job("after other_modes", done);
endtask

// Random layouts, functions and sizes, enough jobs to wrap the epoch
task automatic test_random();
  for (int job = 0; job < 18; job++) begin
    logic [GROUP_W-1:0] groups[$];
    bit                 done;
    random_job();
    random_knobs();
    new_groups(groups, job % 6 == 0 ? $urandom_range(1000, 4000) : $urandom_range(1, 300));
    add_runs(groups, job % 6 == 0 ? 6000 : $urandom_range(1, 1500), $urandom_range(1, 8),
             $urandom_range(0, 50));
    run_job($sformatf(
            "random %0d keys %0dx%0d naggs %0d funcs %0d%0d%0d",
            job,
            job_keys,
            job_width,
            job_naggs,
            job_func[0],
            job_func[1],
            job_func[2]
            ), done);
  end
endtask

// The reference changed in one record must make the comparison fail
task automatic test_bench_self();
  logic [GROUP_W-1:0] groups[$];
  bit                 done;
  new_job(2, 8, 3);
  random_knobs();
  new_groups(groups, 40);
  add_random_rows(groups, 400, 10);
  tamper_expected = 1'b1;
  expect_failures = 1'b1;
  run_job("bench_self", done);
  tamper_expected = 1'b0;
  expect_failures = 1'b0;
  if (expected_failures == 0) fail("bench_self: a changed reference record went unnoticed");
  else $display("bench_self: %0d expected failures", expected_failures);
endtask

task automatic run_test(input string test);
  case (test)
    "one_group":     test_one_group();
    "distinct":      test_distinct();
    "overflow":      test_overflow();
    "bursts":        test_bursts();
    "pairs":         test_pairs();
    "chains":        test_chains();
    "bank_pair":     test_bank_pair();
    "one_home":      test_one_home();
    "home_turns":    test_home_turns();
    "flush_walk":    test_flush_walk();
    "overflow_walk": test_overflow_walk();
    "fp_twins":      test_fp_twins();
    "nulls":         test_nulls();
    "sum_ovf":       test_sum_ovf();
    "flush_agg":     test_flush_agg();
    "flush_out":     test_flush_out();
    "reset_agg":     test_reset_agg();
    "rate":          test_rate();
    "other_modes":   test_other_modes();
    "random":        test_random();
    "bench_self":    test_bench_self();
    default:         fail($sformatf("unknown test %s", test));
  endcase
endtask
