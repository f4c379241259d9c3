// ============================================================================
// tb_join_tests.svh : omq_join unit tests
// ============================================================================

// ============================================================================
// Row generation
// ============================================================================

task automatic new_job(input logic [1:0] kind, input int keys, input int width);
  job_type  = kind;
  job_keys  = keys;
  job_width = width;
  build_rows.delete();
  probe_rows.delete();
endtask

// Random key layout: one to four columns of 4 or 8 bytes within 16 bytes
task automatic random_layout();
  job_keys  = $urandom_range(1, 4);
  job_width = (job_keys <= 2 && chance(50)) ? 8 : 4;
endtask

function automatic logic [127:0] fresh_value();
  return key_of(random_value(), 4'd0);
endfunction

// Values whose keys share a home, and optionally the fingerprint of match_fp.
// With distinct_fp set, every value found also has a fingerprint of its own.
task automatic find_home_values(input logic [13:0] home, input int count, input bit same_fp,
                                input logic [7:0] match_fp, input bit distinct_fp,
                                ref logic [127:0] found[$]);
  logic   [127:0] value;
  logic   [ 63:0] hash;
  bit             fp_used[logic [7:0]];
  longint         tries;
  foreach (found[i]) fp_used[fp_of(found[i])] = 1'b1;
  value = fresh_value();
  tries = 0;
  while (count > 0 && tries < 64'd60_000_000) begin
    value[63:0] = value[63:0] + 1;
    tries++;
    hash = key_hash_of(value);
    if (hash[13:0] != home) continue;
    if (same_fp && hash[21:14] != match_fp) continue;
    if (distinct_fp && fp_used.exists(hash[21:14])) continue;
    fp_used[hash[21:14]] = 1'b1;
    found.push_back(value);
    count--;
  end
  if (count > 0) fail($sformatf("home search for %04h gave up, %0d values short", home, count));
endtask

// Random rows: keys from a pool with duplicates, misses and nulls
task automatic random_rows(input int build_count, input int probe_count, input int pool_size,
                           input int null_pct, input int miss_pct, input int unsigned build_base,
                           input int unsigned probe_base, ref logic [127:0] pool[$]);
  while (pool.size() < pool_size) pool.push_back(fresh_value());
  for (int i = 0; i < build_count; i++) begin
    logic [3:0] nulls;
    nulls = chance(null_pct) ? random_nulls() : 4'd0;
    build_rows.push_back(make_row(pool[$urandom_range(pool.size()-1)], nulls, build_base + i));
  end
  for (int i = 0; i < probe_count; i++) begin
    logic [  3:0] nulls;
    logic [127:0] value;
    nulls = chance(null_pct) ? random_nulls() : 4'd0;
    value = chance(miss_pct) ? fresh_value() : pool[$urandom_range(pool.size()-1)];
    probe_rows.push_back(make_row(value, nulls, probe_base + i));
  end
endtask

// With +STALLS, a job that drew no key gap or no record-port stall draws
// one again. The extra draws come last, so a seed without it keeps its data.
task automatic random_knobs();
  int pick[4] = '{0, 10, 40, 75};
  key_full_rate = 1'b0;
  key_gap_pct   = pick[$urandom_range(3)];
  snk_ready_pct = chance(30) ? 100 : $urandom_range(15, 90);
  if (stalls_forced) begin
    if (key_gap_pct == 0) key_gap_pct = pick[$urandom_range(1, 3)];
    if (snk_ready_pct == 100) snk_ready_pct = $urandom_range(15, 90);
  end
endtask

task automatic full_rate_knobs();
  key_full_rate = 1'b1;
  key_gap_pct   = 0;
  snk_ready_pct = 100;
endtask

// ============================================================================
// Directed homes and chains
// ============================================================================

// One key from both lanes in consecutive cycles, then different keys of the
// same home back to back, for every join type
task automatic test_home_b2b();
  logic     [127:0] same_home[$];
  logic     [127:0] missing  [$];
  key_row_t         build_set[$];
  key_row_t         probe_set[$];
  full_rate_knobs();
  new_job(OMQ_JOIN_INNER, 2, 8);
  same_home.push_back(fresh_value());
  find_home_values(home_of(same_home[0]), 5, 1'b0, '0, 1'b0, same_home);
  find_home_values(home_of(same_home[0]), 2, 1'b0, '0, 1'b0, missing);
  for (int i = 0; i < 8; i++) build_set.push_back(make_row(same_home[0], 4'd0, 100 + i));
  for (int round = 0; round < 2; round++)
    for (int k = 1; k < 6; k++)
      build_set.push_back(make_row(same_home[k], 4'd0, 200 + 10 * k + round));
  for (int i = 0; i < 2; i++) build_set.push_back(make_row(same_home[0], 4'd0, 300 + i));
  for (int round = 0; round < 2; round++) begin
    foreach (same_home[k]) probe_set.push_back(make_row(same_home[k], 4'd0, 1000 + 10 * k + round));
    foreach (missing[k]) probe_set.push_back(make_row(missing[k], 4'd0, 2000 + 10 * k + round));
  end
  for (int kind = 0; kind < 4; kind++) begin
    job_type   = 2'(kind);
    build_rows = build_set;
    probe_rows = probe_set;
    run_job($sformatf("home_b2b type %0d", kind));
  end
endtask

// Random builds with duplicates and nulls, three jobs of one join type
task automatic test_random(input logic [1:0] kind);
  for (int job = 0; job < 3; job++) begin
    logic [127:0] pool[$];
    new_job(kind, 2, 8);
    random_layout();
    random_knobs();
    random_rows($urandom_range(50, 3000), $urandom_range(50, 3000), $urandom_range(20, 1500),
                $urandom_range(0, 15), $urandom_range(0, 40), $urandom_range(0, 1 << 20),
                $urandom_range(0, 1 << 20), pool);
    run_job($sformatf("random job %0d keys %0dx%0d", job, job_keys, job_width));
  end
endtask

// A chain of 300 duplicates, and a second key of the same home with its own
// chain of 20
task automatic test_dup_chain();
  logic [127:0] pool      [$];
  logic [127:0] chain_keys[$];
  random_knobs();
  new_job(OMQ_JOIN_INNER, 2, 8);
  chain_keys.push_back(fresh_value());
  find_home_values(home_of(chain_keys[0]), 1, 1'b0, '0, 1'b0, chain_keys);
  random_rows(200, 300, 150, 5, 30, 0, 50000, pool);
  for (int i = 0; i < 300; i++) build_rows.push_back(make_row(chain_keys[0], 4'd0, 1000 + i));
  for (int i = 0; i < 20; i++) build_rows.push_back(make_row(chain_keys[1], 4'd0, 2000 + i));
  build_rows.shuffle();
  for (int i = 0; i < 5; i++) probe_rows.push_back(make_row(chain_keys[0], 4'd0, 60000 + i));
  for (int i = 0; i < 3; i++) probe_rows.push_back(make_row(chain_keys[1], 4'd0, 61000 + i));
  probe_rows.shuffle();
  run_job("dup_chain inner");
  job_type = OMQ_JOIN_SEMI;
  run_job("dup_chain semi");
  job_type = OMQ_JOIN_LEFT;
  full_rate_knobs();
  run_job("dup_chain left full rate");
endtask

// Forty displaced keys on one home: 36 with fingerprints of their own and
// four that share the fingerprint of the first
task automatic test_home_crowd();
  logic [127:0] pool   [$];
  logic [127:0] crowd  [$];
  logic [127:0] twins  [$];
  logic [127:0] missing[$];
  logic [ 13:0] home;
  int           row;
  new_job(OMQ_JOIN_INNER, 2, 8);
  crowd.push_back(fresh_value());
  home = home_of(crowd[0]);
  find_home_values(home, 35, 1'b0, '0, 1'b1, crowd);
  find_home_values(home, 4, 1'b1, fp_of(crowd[0]), 1'b0, twins);
  find_home_values(home, 2, 1'b0, '0, 1'b1, missing);
  find_home_values(home, 2, 1'b1, fp_of(crowd[0]), 1'b0, missing);
  foreach (twins[i]) crowd.push_back(twins[i]);
  $display("home_crowd: %0d keys on home %04h, fingerprint %02h shared by %0d", crowd.size(), home,
           fp_of(crowd[0]), twins.size() + 1);
  random_rows(500, 500, 400, 5, 30, 0, 70000, pool);
  row = 10000;
  foreach (crowd[k]) begin
    int copies;
    copies = $urandom_range(1, 3);
    repeat (copies) build_rows.push_back(make_row(crowd[k], 4'd0, row++));
  end
  build_rows.shuffle();
  row = 80000;
  for (int round = 0; round < 2; round++) begin
    foreach (crowd[k]) probe_rows.push_back(make_row(crowd[k], 4'd0, row++));
    foreach (missing[k]) probe_rows.push_back(make_row(missing[k], 4'd0, row++));
  end
  probe_rows.shuffle();
  random_knobs();
  run_job("home_crowd inner");
  job_type = OMQ_JOIN_ANTI;
  full_rate_knobs();
  run_job("home_crowd anti full rate");
endtask

// 16,384 build rows fill every entry, then a small job on the next epoch
task automatic test_fill_table();
  logic [127:0] pool[$];
  new_job(OMQ_JOIN_INNER, 2, 8);
  random_knobs();
  key_gap_pct = 0;
  random_rows(FILL_ROWS, 4096, 11000, 0, 20, 0, 1 << 24, pool);
  run_job("fill_table");
  pool.delete();
  new_job(OMQ_JOIN_LEFT, 3, 4);
  random_rows(500, 500, 300, 10, 30, 1 << 25, 1 << 26, pool);
  run_job("fill_table next job");
endtask

// Parked records whose slot is then claimed as a home: eight keys of one
// home are parked, then keys whose homes are the lowest and highest entries
// take those slots from the allocator's likely picks
task automatic test_parked_move();
  for (int round = 0; round < 2; round++) begin
    logic        [127:0] parked [$];
    logic        [127:0] claim  [$];
    logic        [127:0] missing[$];
    int unsigned         row;
    new_job(round == 0 ? OMQ_JOIN_INNER : OMQ_JOIN_LEFT, 2, 8);
    parked.push_back(fresh_value());
    find_home_values(home_of(parked[0]), 8, 1'b0, '0, 1'b0, parked);
    for (int entry = 0; entry < 48; entry++) find_home_values(14'(entry), 1, 1'b0, '0, 1'b0, claim);
    for (int entry = OMQ_TBL_ENTRIES - 16; entry < OMQ_TBL_ENTRIES; entry++)
    find_home_values(14'(entry), 1, 1'b0, '0, 1'b0, claim);
    find_home_values(home_of(parked[0]), 2, 1'b0, '0, 1'b0, missing);
    row = round << 20;
    foreach (parked[k]) build_rows.push_back(make_row(parked[k], 4'd0, row++));
    foreach (claim[k]) build_rows.push_back(make_row(claim[k], 4'd0, row++));
    foreach (parked[k]) build_rows.push_back(make_row(parked[k], 4'd0, row++));
    foreach (claim[k]) if (k % 3 == 0) build_rows.push_back(make_row(claim[k], 4'd0, row++));
    row = (round << 20) + (1 << 19);
    for (int copy = 0; copy < 2; copy++) begin
      foreach (parked[k]) probe_rows.push_back(make_row(parked[k], 4'd0, row++));
      foreach (claim[k]) probe_rows.push_back(make_row(claim[k], 4'd0, row++));
      foreach (missing[k]) probe_rows.push_back(make_row(missing[k], 4'd0, row++));
    end
    if (round == 0) full_rate_knobs();
    else random_knobs();
    run_job($sformatf("parked_move type %0d", job_type));
  end
endtask

// Jobs of other opcodes: the join must finish each phase in the cycle after
// its start without touching the table, and a join must still run afterwards
task automatic test_other_jobs();
  logic [7:0] opcodes[3] = '{OMQ_OP_FILTER, OMQ_OP_GROUPBY, OMQ_OP_SORT};
  logic [3:0] modes[3][2] = '{
      '{OMQ_MODE_SCAN, OMQ_MODE_SCAN},
      '{OMQ_MODE_AGGREGATE, OMQ_MODE_GROUP_OUT},
      '{OMQ_MODE_RUN_GEN, OMQ_MODE_MERGE}
  };
  logic [127:0] pool[$];
  foreach (opcodes[job]) begin
    new_job(OMQ_JOIN_INNER, 2, 8);
    job_opcode = opcodes[job];
    send_config(100, 100);
    for (int phase = 0; phase < 2; phase++) begin
      bit     ok;
      longint grants;
      grants = activity;
      run_phase($sformatf("opcode %0d", job_opcode), modes[job][phase], ok);
      if (ok && done_cycle != start_cycle + 1)
        fail($sformatf(
             "opcode %0d mode %0d: join done %0d cycles after start",
             job_opcode,
             modes[job][phase],
             done_cycle - start_cycle
             ));
      if (activity != grants)
        fail($sformatf(
             "opcode %0d mode %0d: join used the table or a stream", job_opcode, modes[job][phase]
             ));
    end
    $display("opcode %0d: join idle through both phases", job_opcode);
  end
  job_opcode = OMQ_OP_JOIN;
  new_job(OMQ_JOIN_LEFT, 2, 8);
  random_knobs();
  random_rows(1000, 1000, 600, 5, 20, 0, 1 << 20, pool);
  run_job("join after other jobs");
endtask

// Heavy output against a sink that is ready one cycle in twenty
task automatic test_slow_sink();
  logic [127:0] pool[$];
  new_job(OMQ_JOIN_LEFT, 2, 8);
  random_rows(1500, 1500, 60, 5, 20, 0, 1 << 20, pool);
  key_full_rate = 1'b0;
  key_gap_pct   = 0;
  snk_ready_pct = 5;
  run_job("slow_sink left");
  job_type = OMQ_JOIN_INNER;
  run_job("slow_sink inner");
endtask

// Half the rows null, and empty build or probe sides, for every join type
task automatic test_nulls_empty();
  for (int kind = 0; kind < 4; kind++) begin
    logic [127:0] pool[$];
    new_job(2'(kind), 2, 8);
    random_layout();
    random_knobs();
    random_rows(800, 800, 300, 50, 20, 0, 1 << 20, pool);
    run_job($sformatf("nulls type %0d", kind));
    probe_rows.delete();
    run_job($sformatf("empty probe type %0d", kind));
    build_rows.delete();
    random_rows(0, 300, 0, 10, 0, 0, 1 << 21, pool);
    run_job($sformatf("empty build type %0d", kind));
  end
endtask

// ============================================================================
// Flush, reset and epochs
// ============================================================================

// Flush in BUILD_A, BUILD_B or PROBE, then a clean job on a new epoch whose
// keys overlap the cut job and whose row ids do not. Three rounds, each cut
// at its own point.
task automatic test_flush(input logic [3:0] mode);
  for (int round = 0; round < 3; round++) begin
    logic [127:0] pool      [$];
    bit           ok;
    int           cut_after;
    new_job(2'($urandom_range(3)), 2, 8);
    random_knobs();
    random_rows(mode == OMQ_MODE_BUILD_B ? 6000 : 3000, 3000, 2500, 5, 20, round << 24,
                (round << 24) + (1 << 20), pool);
    build_expected();
    send_config(build_rows.size(), probe_rows.size());
    case (mode)
      OMQ_MODE_BUILD_A: begin
        cut_after = round == 0 ? $urandom_range(1, 3) : $urandom_range(4, 600);
        run_phase("flush build", OMQ_MODE_BUILD_A, ok, CUT_FLUSH, cut_after);
      end
      OMQ_MODE_BUILD_B: begin
        cut_after = round == 0 ? $urandom_range(1, 3) : $urandom_range(4, 200);
        run_phase("flush build", OMQ_MODE_BUILD_A, ok);
        if (ok) run_phase("flush link", OMQ_MODE_BUILD_B, ok, CUT_FLUSH, cut_after);
      end
      default: begin
        cut_after = round == 0 ? $urandom_range(1, 3) : $urandom_range(4, 600);
        run_phase("flush build", OMQ_MODE_BUILD_A, ok);
        if (ok) run_phase("flush link", OMQ_MODE_BUILD_B, ok);
        if (ok) run_phase("flush probe", OMQ_MODE_PROBE, ok, CUT_FLUSH, cut_after);
      end
    endcase

    // Clean job after the flush
    build_rows.delete();
    probe_rows.delete();
    random_knobs();
    random_rows(2000, 2000, 0, 5, 20, (round << 24) + (1 << 22), (round << 24) + (1 << 23), pool);
    run_job($sformatf("after flush %0d", round));
  end
endtask

// Reset in mid-probe, then a job that must find none of the old entries
task automatic test_reset_probe();
  logic [127:0] pool[$];
  bit           ok;
  new_job(OMQ_JOIN_INNER, 2, 8);
  random_knobs();
  random_rows(3000, 4000, 2000, 0, 10, 0, 1 << 20, pool);
  run_job("before reset", CUT_RESET, $urandom_range(50, 500));

  // Old keys probed against a build of new keys and a few old ones
  new_job(OMQ_JOIN_INNER, 2, 8);
  random_knobs();
  for (int i = 0; i < 1500; i++) build_rows.push_back(make_row(fresh_value(), 4'd0, (1 << 22) + i));
  for (int i = 0; i < 100; i++) build_rows.push_back(make_row(pool[i], 4'd0, (1 << 22) + 5000 + i));
  for (int i = 0; i < 3000; i++)
    probe_rows.push_back(make_row(pool[$urandom_range(pool.size()-1)], 4'd0, (1 << 23) + i));
  for (int i = 0; i < 500; i++)
    probe_rows.push_back(make_row(build_rows[$urandom_range(1499)].key, 4'd0, (1 << 23) + 3000 + i
                         ));
  probe_rows.shuffle();
  run_job("after reset");
  job_type = OMQ_JOIN_LEFT;
  run_job("after reset, left");
endtask

// Seventeen small jobs wrap the epoch, so the table must sweep once more at
// the BUILD_A start that passes epoch 15
task automatic test_epoch_wrap();
  logic   [127:0] pool        [$];
  longint         busy_before;
  busy_before = busy_cycles;
  for (int job = 0; job < 17; job++) begin
    new_job(2'($urandom_range(3)), 2, 8);
    random_knobs();
    random_rows($urandom_range(50, 300), $urandom_range(50, 300), 400, 5, 20, job * (1 << 20),
                (1 << 28) + job * (1 << 20), pool);
    run_job($sformatf("epoch job %0d", job));
  end
  $display("epoch_wrap: table busy for %0d cycles over 17 jobs", busy_cycles - busy_before);
  if (busy_cycles - busy_before < longint'(OMQ_TBL_ROWS))
    fail($sformatf(
         "epoch_wrap: table busy for only %0d cycles, no sweep at the wrap",
         busy_cycles - busy_before
         ));
endtask

// ============================================================================
// Probe rate
// ============================================================================

// Probe rows drawn from the 8,192 build keys, or with hit_pct below 100 partly
// from fresh keys that miss
task automatic test_probe_rate(input int hit_pct);
  logic  [127:0] keys   [$];
  int            probes;
  int            items;
  real           rate;
  real           reads;
  string         name;
  name = $sformatf("probe_rate %0d%% hits", hit_pct);
  new_job(OMQ_JOIN_INNER, 2, 8);
  full_rate_knobs();
  for (int i = 0; i < 8192; i++) begin
    keys.push_back(fresh_value());
    build_rows.push_back(make_row(keys[i], 4'd0, i));
  end
  probes = 65536;
  for (int i = 0; i < probes; i++) begin
    logic [127:0] value;
    value = chance(hit_pct) ? keys[$urandom_range(keys.size()-1)] : fresh_value();
    probe_rows.push_back(make_row(value, 4'd0, i));
  end
  items = omq_join_chk_pkg::lanes;
  run_job(name);
  items = omq_join_chk_pkg::lanes - items;
  if (key_rows_sent != probes) begin
    fail($sformatf("%s: %0d of %0d probe rows sent", name, key_rows_sent, probes));
    return;
  end
  rate  = real'(probes) / real'(key_last_cycle - key_first_cycle + 1);
  reads = real'(bank_reads) / real'(probes);
  $display("%s: %0d probe rows in %0d cycles, %.3f rows a cycle", name, probes,
           key_last_cycle - key_first_cycle + 1, rate);
  $display("%s: %0d bank reads, %.3f reads a probe", name, bank_reads, reads);
  $display("%s: phase of %0d cycles, key stream refused in %0d, match stream %.3f lanes a cycle",
           name, probe_cycles, key_stalls, real'(items) / real'(probe_cycles));
  $display("%s: %0d record transfers of %.2f bytes on average, none offered in %0d cycles", name,
           snk_transfers, snk_transfers == 0 ? 0.0 : real'(snk_total_bytes) / real'(snk_transfers),
           snk_stalls);
  if (rate < RATE_TARGET)
    fail($sformatf("%s: %.3f rows a cycle, below %.2f", name, rate, RATE_TARGET));
  if (reads > READS_TARGET)
    fail($sformatf("%s: %.3f reads a probe, above %.2f", name, reads, READS_TARGET));
endtask

// ============================================================================
// Checker self-tests
// ============================================================================

// A probe row id given twice must make the bound checker report the row
// taken twice and its second end marker
task automatic test_chk_plant();
  logic [127:0] pool[$];
  omq_join_chk_pkg::quiet = 1'b1;
  new_job(OMQ_JOIN_INNER, 2, 8);
  random_knobs();
  random_rows(200, 200, 100, 0, 0, 0, 5000, pool);
  probe_rows[1] = probe_rows[0];
  run_job("chk_plant");
  foreach (omq_join_chk_pkg::caught[rule])
    $display("chk_plant: bound checker caught %s %0d times", rule, omq_join_chk_pkg::caught[rule]);
  if (!omq_join_chk_pkg::caught.exists("row_retaken"))
    fail("chk_plant: bound checker missed the row taken twice");
  if (!omq_join_chk_pkg::caught.exists("end_twice"))
    fail("chk_plant: bound checker missed the second end marker");
endtask

// Match lane codes {hit, end, match}
localparam logic [2:0] MT_EMPTY   = 3'b000;
localparam logic [2:0] MT_MATCH   = 3'b001;
localparam logic [2:0] MT_END     = 3'b010;
localparam logic [2:0] MT_END_HIT = 3'b110;
localparam logic [2:0] MT_LAST    = 3'b111;

task automatic st_quiet();
  {st_start, st_flush, st_done, st_ack}                                            = '0;
  {st_key_valid, st_key_lanes, st_key_null, st_key_row, st_key_last, st_key_ready} = '0;
  st_key_take                                                                      = 1'b0;
  {st_mt_valid, st_mt_ready, st_mt_match, st_mt_end, st_mt_hit}                    = '0;
  {st_mt_probe, st_mt_build}                                                       = '0;
endtask

task automatic st_begin(input logic [1:0] kind, input bit start);
  st_quiet();
  st_rst_n = 1'b0;
  step();
  st_rst_n = 1'b1;
  st_jtype = kind;
  step();
  st_start = start;
  step();
  st_start = 1'b0;
  step();
endtask

// Key transfer of up to two rows, null mask per row
task automatic st_take(input int lanes, input int unsigned row0, input int unsigned row1,
                       input logic [3:0] null0 = 4'd0, input logic [3:0] null1 = 4'd0);
  st_key_valid = 1'b1;
  st_key_ready = 1'b1;
  st_key_take  = 1'b1;
  st_key_lanes = lanes == 2 ? 2'b11 : 2'b01;
  st_key_row   = {row1, row0};
  st_key_null  = {null1, null0};
  step();
  st_quiet();
endtask

// Match stream transfer, lane 1 used when probe1 is not negative
task automatic st_mt(input logic [2:0] code0, input int unsigned probe0, input int unsigned build0,
                     input logic [2:0] code1 = MT_EMPTY, input longint probe1 = -1,
                     input int unsigned build1 = 0);
  st_mt_valid = probe1 < 0 ? 2'b01 : 2'b11;
  st_mt_ready = 1'b1;
  st_mt_match = {code1[0], code0[0]};
  st_mt_end   = {code1[1], code0[1]};
  st_mt_hit   = {code1[2], code0[2]};
  st_mt_probe = {32'(probe1), 32'(probe0)};
  st_mt_build = {32'(build1), 32'(build0)};
  step();
  st_quiet();
endtask

task automatic st_pulse_done();
  st_done = 1'b1;
  step();
  st_done = 1'b0;
  step(2);
endtask

// Each case must raise its own rule, the legal case none
task automatic st_expect(input string name, input string rule, input int total_before,
                         input int rule_before);
  int now;
  step(2);
  now = u_chk_self.caught.exists(rule) ? u_chk_self.caught[rule] : 0;
  if (rule == "") begin
    if (u_chk_self.fail_count != total_before)
      fail($sformatf(
           "chk_self %s: legal traffic raised %0d rules", name, u_chk_self.fail_count - total_before
           ));
    else $display("chk_self %s: no rule raised", name);
  end else if (now == rule_before) begin
    fail($sformatf("chk_self %s: rule %s not raised", name, rule));
  end else begin
    $display("chk_self %s: %s raised", name, rule);
  end
endtask

// Cases named after their rule, except the variants below
function automatic string st_rule_of(input string name);
  case (name)
    "hit_set", "hit_clear", "hit_lane": return "hit_wrong";
    "open_null":                        return "open_at_done";
    "held_flags":                       return "mt_held";
    default:                            return name;
  endcase
endfunction

task automatic test_chk_self();
  string cases[] = '{
      "",
      "end_twice",
      "match_after_end",
      "pair_twice",
      "end_not_taken",
      "match_not_taken",
      "open_at_done",
      "open_null",
      "null_match",
      "semi_extra",
      "hit_set",
      "hit_clear",
      "hit_lane",
      "end_alone",
      "mt_empty",
      "mt_held",
      "held_flags",
      "key_held",
      "key_lanes",
      "key_empty",
      "key_take",
      "key_ready_idle",
      "done_idle",
      "ack_idle",
      "row_retaken",
      "mt_idle"
  };
  foreach (cases[index]) begin
    int    total_before;
    int    rule_before;
    string name;
    string rule;
    name = cases[index];
    rule = st_rule_of(name);
    st_begin(name == "semi_extra" ? OMQ_JOIN_SEMI : OMQ_JOIN_INNER,
             name != "key_ready_idle" && name != "done_idle" && name != "ack_idle");
    total_before = u_chk_self.fail_count;
    rule_before  = u_chk_self.caught.exists(rule) ? u_chk_self.caught[rule] : 0;
    case (name)
      "": begin
        st_take(2, 1, 2);
        st_take(1, 3, 0, 4'b0010);
        st_take(2, 4, 6);
        st_mt(MT_MATCH, 1, 10, MT_MATCH, 2, 11);

        // Held two cycles, then taken
        st_mt_valid = 2'b01;
        st_mt_match = 2'b01;
        st_mt_probe = 64'd1;
        st_mt_build = 64'd12;
        step(2);
        st_mt_ready = 1'b1;
        step();
        st_quiet();

        // Ends on the last match, alone for the null row and the miss
        st_mt(MT_LAST, 1, 13, MT_LAST, 2, 14);
        st_mt(MT_END, 3, 0, MT_LAST, 4, 15);
        st_mt(MT_END, 6, 0);
        st_pulse_done();
        st_flush = 1'b1;
        step();
        st_flush = 1'b0;
        step(2);
        st_ack = 1'b1;
        step();
        st_ack = 1'b0;
      end
      "end_twice": begin
        st_take(1, 5, 0);
        st_mt(MT_END, 5, 0);
        st_mt(MT_END, 5, 0);
      end
      "match_after_end": begin
        st_take(1, 5, 0);
        st_mt(MT_END, 5, 0, MT_MATCH, 5, 9);
      end
      "pair_twice": begin
        st_take(1, 5, 0);
        st_mt(MT_MATCH, 5, 9);
        st_mt(MT_LAST, 5, 9);
      end
      "end_not_taken":   st_mt(MT_END, 7, 0);
      "match_not_taken": st_mt(MT_MATCH, 8, 1);
      "open_at_done": begin
        st_take(2, 5, 6);
        st_mt(MT_END, 6, 0);
        st_pulse_done();
      end
      "open_null": begin
        st_take(1, 5, 0, 4'b0100);
        st_pulse_done();
      end
      "null_match": begin
        st_take(1, 5, 0, 4'b0001);
        st_mt(MT_LAST, 5, 1);
      end
      "semi_extra": begin
        st_take(1, 5, 0);
        st_mt(MT_MATCH, 5, 1, MT_LAST, 5, 2);
      end
      "hit_set": begin
        st_take(1, 5, 0);
        st_mt(MT_END_HIT, 5, 0);
      end
      "hit_clear": begin
        st_take(1, 5, 0);
        st_mt(MT_MATCH, 5, 1);
        st_mt(MT_MATCH | MT_END, 5, 2);
      end
      "hit_lane": begin
        st_take(1, 5, 0);
        st_mt(MT_MATCH | MT_END, 5, 1);
      end
      "end_alone": begin
        st_take(1, 5, 0);
        st_mt(MT_MATCH, 5, 1);
        st_mt(MT_END_HIT, 5, 0);
      end
      "mt_empty": begin
        st_take(1, 5, 0);
        st_mt(MT_EMPTY, 5, 0);
        st_mt(MT_END, 5, 0);
      end
      "mt_held": begin
        st_mt_valid = 2'b01;
        st_mt_match = 2'b01;
        st_mt_probe = 64'd5;
        step();
        st_mt_probe = 64'd6;
        step();
        st_quiet();
      end
      "held_flags": begin
        st_mt_valid = 2'b01;
        st_mt_match = 2'b01;
        st_mt_end   = 2'b01;
        st_mt_hit   = 2'b01;
        st_mt_probe = 64'd5;
        st_mt_build = 64'd3;
        step();
        st_mt_match = 2'b00;
        step();
        st_quiet();
      end
      "key_held": begin
        st_key_valid = 1'b1;
        st_key_lanes = 2'b01;
        step();
        st_quiet();
        step();
      end
      "key_lanes": begin
        st_key_valid = 1'b1;
        st_key_lanes = 2'b10;
        step();
        st_quiet();
      end
      "key_empty": begin
        st_key_valid = 1'b1;
        st_key_ready = 1'b1;
        st_key_take  = 1'b1;
        step();
        st_quiet();
      end
      "key_take": begin
        st_key_take = 1'b1;
        step();
        st_quiet();
      end
      "key_ready_idle": begin
        st_key_ready = 1'b1;
        step();
        st_quiet();
      end
      "done_idle":       st_pulse_done();
      "ack_idle": begin
        st_ack = 1'b1;
        step();
        st_quiet();
      end
      "row_retaken":     st_take(2, 5, 5);
      "mt_idle": begin
        st_take(1, 5, 0);
        st_mt(MT_END, 5, 0);
        st_pulse_done();
        st_mt(MT_END, 5, 0);
      end
      default:           fail($sformatf("chk_self: no case for %s", name));
    endcase
    st_expect(name == "" ? "legal" : name, rule, total_before, rule_before);
  end
  $display("chk_self: %0d rules raised in all", u_chk_self.fail_count);
endtask

// The comparison must report a reference that lost a record and one that
// holds a record never produced
task automatic test_bench_self();
  logic [127:0] pool[$];
  new_job(OMQ_JOIN_INNER, 2, 8);
  random_knobs();
  random_rows(300, 300, 100, 0, 20, 0, 1 << 20, pool);
  tamper_expected = 1'b1;
  expect_failures = 1'b1;
  run_job("bench_self");
  expect_failures = 1'b0;
  tamper_expected = 1'b0;
  if (expected_failures < 2)
    fail($sformatf(
         "bench_self: comparison raised %0d failures for two planted faults", expected_failures));
  else $display("bench_self: comparison raised %0d failures as planted", expected_failures);
endtask

// ============================================================================
// Test selection
// ============================================================================

task automatic run_test(input string test);
  case (test)
    "home_b2b":        test_home_b2b();
    "rand_inner":      test_random(OMQ_JOIN_INNER);
    "rand_left":       test_random(OMQ_JOIN_LEFT);
    "rand_semi":       test_random(OMQ_JOIN_SEMI);
    "rand_anti":       test_random(OMQ_JOIN_ANTI);
    "dup_chain":       test_dup_chain();
    "home_crowd":      test_home_crowd();
    "fill_table":      test_fill_table();
    "slow_sink":       test_slow_sink();
    "parked_move":     test_parked_move();
    "other_jobs":      test_other_jobs();
    "bench_self":      test_bench_self();
    "nulls_empty":     test_nulls_empty();
    "flush_build_a":   test_flush(OMQ_MODE_BUILD_A);
    "flush_build_b":   test_flush(OMQ_MODE_BUILD_B);
    "flush_probe":     test_flush(OMQ_MODE_PROBE);
    "reset_probe":     test_reset_probe();
    "epoch_wrap":      test_epoch_wrap();
    "probe_rate":      test_probe_rate(100);
    "probe_rate_mix":  test_probe_rate(50);
    "probe_rate_miss": test_probe_rate(0);
    "chk_self":        test_chk_self();
    "chk_plant":       test_chk_plant();
    default:           fail($sformatf("unknown +TEST=%s", test));
  endcase
endtask
