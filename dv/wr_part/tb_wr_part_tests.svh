// ============================================================================
// tb_wr_part_tests.svh : tests of the omq_wr partition bench
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

// Beats of several streams in random order, each stream in its own order
task automatic part_mix(input int counts[PARTS], input int side);
  int left      [PARTS];
  int total = 0;
  left = counts;
  foreach (left[p]) total += left[p];
  while (total > 0) begin
    int p;
    p = $urandom_range(PARTS - 1);
    while (left[p] == 0) p = (p + 1) % PARTS;
    part_push(p, side);
    left[p]--;
    total--;
  end
endtask

function automatic int bursts_of(input int counts[PARTS]);
  int bursts = 0;
  foreach (counts[p]) bursts += (counts[p] + 3) / 4;
  return bursts;
endfunction

task automatic check_bursts(input string tag, input longint unsigned first_burst,
                            input int expected);
  if (u_mem.wr_bursts - first_burst != expected)
    fail($sformatf(
         "%s: %0d write bursts, expected %0d", tag, u_mem.wr_bursts - first_burst, expected));
endtask

function automatic real part_rate();
  if (part_last < part_first) return 0.0;
  return real'(part_taken) / real'(part_last - part_first + 1);
endfunction

// Second pass of a partitioned job: every phase but the last keeps the
// primary stream, and each output phase adds 1 to 3 records
task automatic second_pass(input string tag, input logic [7:0] opcode, input int rec_bytes);
  for (int p = 0; p < PARTS; p++) begin
    bit last;
    last = (p == PARTS - 1);
    if (opcode == OP_JOIN) begin
      phase_begin(OMQ_MODE_BUILD_A, 1'b1);
      phase_end($sformatf("%s build_a %0d", tag, p));
      phase_begin(OMQ_MODE_BUILD_B, 1'b1);
      phase_end($sformatf("%s build_b %0d", tag, p));
      phase_begin(OMQ_MODE_PROBE, !last);
    end else begin
      phase_begin(OMQ_MODE_AGGREGATE, 1'b1);
      phase_end($sformatf("%s aggregate %0d", tag, p));
      phase_begin(OMQ_MODE_GROUP_OUT, !last);
    end
    sink_push($urandom_range(3, 1), rec_bytes, 1'b1);
    phase_end($sformatf("%s output %0d", tag, p));
  end
endtask

// A plain job after an error or flush, which must find no state left over.
// Stream 5 stays empty, so a beat of it left over from the flushed phase
// would show as a stray burst.
task automatic clean_job(input string tag);
  int counts[PARTS];
  expect_clear();
  configure(OP_JOIN, 1000, OUT_BASE);
  foreach (counts[p]) counts[p] = $urandom_range(6);
  counts[5] = 0;
  phase_begin(OMQ_MODE_SCATTER, 1'b1);
  part_mix(counts, 0);
  phase_end({tag, " clean scatter"});
  phase_begin(OMQ_MODE_PROBE, 1'b0);
  sink_push(5, 8, 1'b1);
  phase_end({tag, " clean probe"});
  check_memory({tag, " clean job"});
  check_rows({tag, " clean job"});
endtask

// ============================================================================
// Slots
// ============================================================================

// Whole slots only: every burst is a full aligned block
task automatic test_part_full();
  int              counts      [PARTS];
  longint unsigned first_burst;
  foreach (counts[p]) counts[p] = chance(25) ? 4 * $urandom_range(4, 1) : 0;
  counts[0]  = 8;
  counts[63] = 4;
  configure(OP_JOIN, 0, OUT_BASE);
  first_burst = u_mem.wr_bursts;
  phase_begin(OMQ_MODE_SCATTER, 1'b0);
  part_mix(counts, 0);
  phase_end("part_full");
  check_memory("part_full");
  check_bursts("part_full", first_burst, bursts_of(counts));
endtask

// Partial slots at the drain, one burst each with strobes on its beats only
task automatic test_part_partial();
  int              counts      [PARTS];
  longint unsigned first_burst;
  foreach (counts[p]) counts[p] = $urandom_range(11);
  counts[0] = 1;
  counts[1] = 2;
  counts[2] = 3;
  counts[3] = 5;
  counts[4] = 7;
  configure(OP_GROUPBY, 0, OUT_BASE);
  first_burst = u_mem.wr_bursts;
  phase_begin(OMQ_MODE_SCATTER, 1'b0);
  part_mix(counts, 0);
  phase_end("part_partial");
  check_memory("part_partial");
  check_bursts("part_partial", first_burst, bursts_of(counts));
endtask

// Back-to-back blocks of one stream: each new block waits for the burst of
// the last one to be read
task automatic test_part_back_to_back();
  configure(OP_JOIN, 0, OUT_BASE);
  phase_begin(OMQ_MODE_SCATTER, 1'b0);
  part_measure();
  for (int i = 0; i < 256; i++) part_push(9, 0);
  wait_inputs_idle();
  $display("part_back_to_back: stream 9, 64 blocks, %0d beats in %0d cycles, %.3f beats a cycle",
           part_taken, part_last - part_first + 1, part_rate());
  part_measure();
  for (int i = 0; i < 64; i++) part_push(0, 0);
  wait_inputs_idle();
  $display("part_back_to_back: stream 0, 16 blocks, %0d beats in %0d cycles, %.3f beats a cycle",
           part_taken, part_last - part_first + 1, part_rate());
  part_timing = 1'b0;
  phase_end("part_back_to_back");
  check_memory("part_back_to_back");
endtask

// One beat a cycle while the streams differ. Sixty-four streams in turn,
// one block each, must go in at exactly one beat a cycle, since no beat
// starts a block behind a waiting slot. With 16 blocks in turn, the
// beats 3 of all streams come within 64 cycles and the reader needs 256
// cycles for those slots, so beats 0 of the next blocks wait. That rate,
// and those of random streams at 20 and 200-cycle B latency, are printed.
task automatic part_rate_run(input string what, input int beats, input bit random_order);
  part_measure();
  for (int i = 0; i < beats; i++)
    part_push(random_order ? $urandom_range(PARTS - 1) : i % PARTS, 0);
  wait_inputs_idle();
  $display("part_interleave: %s, %0d beats in %0d cycles, %.3f beats a cycle", what, part_taken,
           part_last - part_first + 1, part_rate());
endtask

task automatic test_part_interleave();
  configure(OP_JOIN, 0, OUT_BASE);
  phase_begin(OMQ_MODE_SCATTER, 1'b0);
  part_rate_run("64 streams in turn, one block each", 4 * PARTS, 1'b0);
  if (part_last - part_first + 1 != 4 * PARTS)
    fail($sformatf(
         "part_interleave: %0d beats of distinct blocks took %0d cycles",
         4 * PARTS,
         part_last - part_first + 1
         ));
  part_rate_run("64 streams in turn, 16 blocks each", 64 * PARTS, 1'b0);
  part_rate_run("random streams, B latency 20", 64 * PARTS, 1'b1);
  phase_end("part_interleave");
  check_memory("part_interleave");
  expect_clear();
  u_mem.wr_latency = 200;
  phase_begin(OMQ_MODE_SCATTER, 1'b0);
  part_rewind();
  part_rate_run("random streams, B latency 200", 64 * PARTS, 1'b1);
  part_timing = 1'b0;
  phase_end("part_interleave latency 200");
  check_memory("part_interleave latency 200");
endtask

// Random streams, gaps and memory stalls over both sides
task automatic test_part_random();
  int counts[PARTS];
  u_mem.aw_stall_pct = 30;
  u_mem.w_stall_pct  = 30;
  u_mem.b_gap_pct    = 30;
  u_mem.reorder      = 1'b1;
  part_gap_pct       = 30;
  configure(OP_JOIN, 1000, OUT_BASE);
  for (int side = 0; side < 2; side++) begin
    foreach (counts[p]) counts[p] = $urandom_range(40);
    part_rewind();
    phase_begin(OMQ_MODE_SCATTER, 1'b1);
    part_mix(counts, side);
    if (side == 1) sink_push(9, 8, 1'b1);
    phase_end($sformatf("part_random side %0d", side));
  end
  phase_begin(OMQ_MODE_PROBE, 1'b0);
  sink_push(3, 8, 1'b1);
  phase_end("part_random probe");
  check_memory("part_random");
  check_rows("part_random");
endtask

// ============================================================================
// Kept primary stream
// ============================================================================

// JOIN: null-key rows in the probe-side SCATTER, then 64 partitions
task automatic test_keep_join(input int rec_bytes);
  int    counts[PARTS];
  string tag;
  tag             = (rec_bytes == 8) ? "keep_join" : "keep_anti";
  u_mem.b_gap_pct = 20;
  configure(OP_JOIN, 100000, OUT_BASE);
  for (int side = 0; side < 2; side++) begin
    foreach (counts[p]) counts[p] = $urandom_range(9);
    part_rewind();
    phase_begin(OMQ_MODE_HISTOGRAM, 1'b1);
    phase_end($sformatf("%s histogram %0d", tag, side));
    phase_begin(OMQ_MODE_SCATTER, 1'b1);
    part_mix(counts, side);
    if (side == 1) sink_push(3, rec_bytes, 1'b1);
    phase_end($sformatf("%s scatter %0d", tag, side));
  end
  second_pass(tag, OP_JOIN, rec_bytes);
  check_memory(tag);
  check_rows(tag);
endtask

// GROUPBY: 64-byte group records, whole beats past the packing register
task automatic test_keep_groupby();
  int counts[PARTS];
  configure(OP_GROUPBY, 100000, OUT_BASE);
  foreach (counts[p]) counts[p] = 2 * $urandom_range(5);
  phase_begin(OMQ_MODE_HISTOGRAM, 1'b1);
  phase_end("keep_groupby histogram");
  phase_begin(OMQ_MODE_SCATTER, 1'b1);
  part_mix(counts, 0);
  phase_end("keep_groupby scatter");
  second_pass("keep_groupby", OP_GROUPBY, 64);
  check_memory("keep_groupby");
  check_rows("keep_groupby");
endtask

// A flush drops the kept partial beat and slot, so the next job starts clean
task automatic test_keep_flush();
  int counts[PARTS];
  configure(OP_JOIN, 1000, OUT_BASE);
  foreach (counts[p]) counts[p] = $urandom_range(6);
  phase_begin(OMQ_MODE_SCATTER, 1'b1);
  part_mix(counts, 1);
  sink_push(3, 8, 1'b0);
  phase_end("keep_flush scatter");
  phase_begin(OMQ_MODE_PROBE, 1'b1);
  sink_push(6, 8, 1'b0);
  phase_end("keep_flush probe 0");
  phase_begin(OMQ_MODE_BUILD_A, 1'b1);
  phase_end("keep_flush build_a 1");
  step(50);
  check_memory("keep_flush before the flush");
  flush("keep_flush");
  check_written_subset("keep_flush");
  clean_job("keep_flush");
endtask

// ============================================================================
// Errors and flush
// ============================================================================

// A B error on one partition block reports the status and leaves no write
// outstanding after the flush
task automatic test_scatter_berr(input logic [1:0] resp);
  int          counts     [PARTS];
  int          waited = 0;
  string       tag;
  logic  [7:0] code;
  tag  = (resp == 2'b10) ? "scatter_slverr" : "scatter_decerr";
  code = (resp == 2'b10) ? ST_WRITE_SLVERR : ST_WRITE_DECERR;
  configure(OP_JOIN, 1000, OUT_BASE);
  err_add(PART_BASE + 5 * REGION_BYTES + 128, 128, resp, 1'b1);
  foreach (counts[p]) counts[p] = $urandom_range(24, 8);
  phase_begin(OMQ_MODE_SCATTER, 1'b1);
  part_mix(counts, 0);
  sink_push(2, 8, 1'b1);
  while (err_count == 0 && waited < IDLE_LIMIT) begin
    step(1);
    waited++;
  end
  if (err_count == 0) fail($sformatf("%s: no error reported", tag));
  else if (err_code_seen != code)
    fail($sformatf("%s: error code %02h, expected %02h", tag, err_code_seen, code));
  if (done_count != 0) fail($sformatf("%s: done after the error", tag));
  waited = 0;
  while ((part_q.size() != 0 || prt_valid) && waited < IDLE_LIMIT) begin
    step(1);
    waited++;
  end
  if (waited >= IDLE_LIMIT) fail($sformatf("%s: beats not taken after the error", tag));
  step($urandom_range(40));
  flush(tag);
  err_clear();
  clean_job(tag);
endtask

// A flush in mid-traffic drops data without AW and waits for issued bursts
task automatic test_scatter_flush();
  int counts[PARTS];
  u_mem.aw_stall_pct = 60;
  u_mem.w_stall_pct  = 40;
  u_mem.wr_latency   = 120;
  configure(OP_JOIN, 1000, OUT_BASE);
  foreach (counts[p]) counts[p] = $urandom_range(30);
  phase_begin(OMQ_MODE_SCATTER, 1'b1);
  part_mix(counts, 0);
  sink_push(7, 8, 1'b1);
  part_measure();
  while (part_taken < 400) step(1);
  part_timing = 1'b0;
  flush("scatter_flush");
  check_written_subset("scatter_flush");
  if (done_count != 0) fail("scatter_flush: done without a drain");
  u_mem.aw_stall_pct = 0;
  u_mem.w_stall_pct  = 0;
  u_mem.wr_latency   = 20;
  clean_job("scatter_flush");
endtask

// A flush while the port waits: AW never ready, so the second block of
// stream 5 waits behind its first slot and holds the input register full
task automatic test_flush_blocked();
  int waited = 0;
  u_mem.aw_stall_pct = 100;
  configure(OP_JOIN, 1000, OUT_BASE);
  phase_begin(OMQ_MODE_SCATTER, 1'b1);
  for (int p = 16; p < 48; p++) for (int i = 0; i < 4; i++) part_push(p, 0);
  for (int i = 0; i < 8; i++) part_push(5, 0);
  for (int i = 0; i < 8; i++) part_push(6, 0);
  while (!(prt_valid && !prt_ready && (prt_stream == 6'd5))) begin
    step(1);
    waited++;
    if (waited >= IDLE_LIMIT) break;
  end
  if (waited >= IDLE_LIMIT) fail("flush_blocked: stream 5 never waited");
  step(20);
  if (!(prt_valid && !prt_ready)) fail("flush_blocked: port not waiting before the flush");
  u_mem.aw_stall_pct = 0;
  flush("flush_blocked");
  check_written_subset("flush_blocked");
  clean_job("flush_blocked");
endtask

// Null-key rows of SCATTER count against CAPACITY
task automatic test_scatter_capacity();
  int waited = 0;
  configure(OP_JOIN, 6, OUT_BASE);
  phase_begin(OMQ_MODE_SCATTER, 1'b1);
  for (int i = 0; i < 6; i++) sink_push(1, 8, 1'b1);
  sink_push(1, 8, 1'b0);
  while (err_count == 0 && waited < IDLE_LIMIT) begin
    step(1);
    waited++;
  end
  if (err_count == 0) fail("scatter_capacity: no error reported");
  else if (err_code_seen != ST_CAPACITY)
    fail($sformatf("scatter_capacity: error code %02h, expected %02h", err_code_seen, ST_CAPACITY));
  if (rows_out != 6) fail($sformatf("scatter_capacity: wr_rows_out %0d, expected 6", rows_out));
  flush("scatter_capacity");
  check_written_subset("scatter_capacity");
  clean_job("scatter_capacity");
endtask

// ============================================================================
// Test selection
// ============================================================================

task automatic run_test(input string name);
  case (name)
    "part_full":         test_part_full();
    "part_partial":      test_part_partial();
    "part_back_to_back": test_part_back_to_back();
    "part_interleave":   test_part_interleave();
    "part_random":       test_part_random();
    "keep_join":         test_keep_join(8);
    "keep_anti":         test_keep_join(4);
    "keep_groupby":      test_keep_groupby();
    "keep_flush":        test_keep_flush();
    "scatter_slverr":    test_scatter_berr(2'b10);
    "scatter_decerr":    test_scatter_berr(2'b11);
    "scatter_flush":     test_scatter_flush();
    "flush_blocked":     test_flush_blocked();
    "scatter_capacity":  test_scatter_capacity();
    default:             fail($sformatf("unknown test '%s'", name));
  endcase
endtask
