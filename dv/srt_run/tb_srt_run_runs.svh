// ============================================================================
// tb_srt_run_runs.svh : run generation tests of omq_srt_run
// ============================================================================

// ============================================================================
// Harness
// ============================================================================

logic                           rn_start = 1'b0;
logic                           rn_stop = 1'b0;
logic [     OMQ_SRT_RECS_W-1:0] rn_keep = RUN;
logic                           rn_blk_valid = 1'b0;
logic [    OMQ_SRT_BLOCK_W-1:0] rn_blk_data = '0;
logic [   OMQ_SRT_BCOUNT_W-1:0] rn_blk_count = '0;
logic                           rn_blk_last = 1'b0;
wire                            rn_blk_ready;
wire  [               WAYS-1:0] rn_leaf_valid;
wire  [         WAYS*REC_W-1:0] rn_leaf_data;
wire  [               WAYS-1:0] rn_leaf_pop;
wire                            rn_tree_valid;
wire  [              REC_W-1:0] rn_tree_data;
wire                            rn_tree_ready;
wire                            rn_tree_clear;
wire                            rn_out_valid;
wire  [              REC_W-1:0] rn_out_data;
wire                            rn_out_ids;
wire                            rn_out_last;
logic                           rn_out_ready = 1'b0;
wire                            rn_done;
wire  [     OMQ_SRT_RUNS_W-1:0] rn_runs;
wire  [     OMQ_SRT_RECS_W-1:0] rn_recs;
wire                            rn_ids;
wire                            rn_idle;

omq_srt_run u_run (
  .clk             (clk),
  .rst_n           (rst_n),
  .run_start_i     (rn_start),
  .run_stop_i      (rn_stop),
  .cfg_keep_i      (rn_keep),
  .blk_valid_i     (rn_blk_valid),
  .blk_ready_o     (rn_blk_ready),
  .blk_data_i      (rn_blk_data),
  .blk_count_i     (rn_blk_count),
  .blk_last_i      (rn_blk_last),
  .run_leaf_valid_o(rn_leaf_valid),
  .run_leaf_data_o (rn_leaf_data),
  .tree_leaf_pop_i (rn_leaf_pop),
  .mrg_push_valid_i(1'b0),
  .mrg_push_way_i  ('0),
  .mrg_push_data_i ('0),
  .mrg_pop_i       ('0),
  .mrg_clear_i     (1'b0),
  .tree_out_valid_i(rn_tree_valid),
  .tree_out_data_i (rn_tree_data),
  .run_tree_ready_o(rn_tree_ready),
  .run_tree_clear_o(rn_tree_clear),
  .run_out_valid_o (rn_out_valid),
  .run_out_data_o  (rn_out_data),
  .run_out_ids_o   (rn_out_ids),
  .run_out_last_o  (rn_out_last),
  .out_run_ready_i (rn_out_ready),
  .run_done_o      (rn_done),
  .run_runs_o      (rn_runs),
  .run_recs_o      (rn_recs),
  .run_ids_o       (rn_ids),
  .run_idle_o      (rn_idle)
);

omq_srt_tree #(
  .WAYS(WAYS)
) u_run_tree (
  .clk              (clk),
  .rst_n            (rst_n),
  .tree_clear_i     (rn_tree_clear),
  .tree_leaf_valid_i(rn_leaf_valid),
  .tree_leaf_data_i (rn_leaf_data),
  .tree_leaf_pop_o  (rn_leaf_pop),
  .tree_out_valid_o (rn_tree_valid),
  .tree_out_ready_i (rn_tree_ready),
  .tree_out_data_o  (rn_tree_data)
);

// ============================================================================
// Block source
// ============================================================================

typedef struct {
  logic [OMQ_SRT_BLOCK_W-1:0] data;
  int                         count;
  bit                         last;
  longint                     earliest;
} blk_t;

blk_t   rn_blocks    [$];
int     rn_gap_pct = 0;
longint rn_first_offer = -1;
longint rn_offer = 0;
longint rn_last_take = 0;
longint rn_late = 0;
bit     rn_paced = 1'b0;
bit     rn_blk_ready_seen = 1'b0;

// omq_srt_bnet needs its array back six cycles after offering a block, so in
// paced mode a block taken later than that holds up every later block
localparam int BNET_SLACK = 5;

always @(negedge clk) begin
  if (rn_blk_valid && rn_blk_ready_seen) begin
    rn_blk_valid = 1'b0;
    void'(rn_blocks.pop_front());
  end
  if (!rn_blk_valid && rn_blocks.size() != 0 && cycle >= rn_blocks[0].earliest &&
      !chance(rn_gap_pct)) begin
    rn_blk_valid = 1'b1;
    rn_blk_data  = rn_blocks[0].data;
    rn_blk_count = rn_blocks[0].count;
    rn_blk_last  = rn_blocks[0].last;
    rn_offer     = cycle;
    if (rn_first_offer < 0) rn_first_offer = cycle;
  end
end

always @(posedge clk) begin
  rn_blk_ready_seen = rn_blk_valid && rn_blk_ready;
  if (rn_blk_ready_seen) begin
    rn_last_take = cycle;
    if (rn_paced && cycle - rn_offer > BNET_SLACK) begin
      rn_late += cycle - rn_offer - BNET_SLACK;
      for (int b = 1; b < rn_blocks.size(); b++)
        rn_blocks[b].earliest += cycle - rn_offer - BNET_SLACK;
    end
  end
end

// ============================================================================
// Output check
// ============================================================================

// Expected segments: every run of 2,048 input records sorted on its own, or
// one lone end marker when the input holds no record
rec_q_t rn_expect      [$];
bit     rn_expect_ids;
int     rn_seg = 0;
int     rn_pos = 0;
bit     rn_final_seen = 1'b0;
int     rn_ready_pct = 100;
longint rn_first_out = -1;
longint rn_last_out = 0;
int     rn_out_count = 0;

always @(negedge clk) rn_out_ready = chance(rn_ready_pct);

bit     rn_check = 1'b1;

always @(posedge clk) begin
  if (rn_check && rn_out_valid && rn_out_ready) begin
    if (rn_final_seen) fail("output after the last end marker");
    if (rn_out_ids !== rn_expect_ids)
      fail($sformatf("segment %0d: ids flag %0b, expected %0b", rn_seg, rn_out_ids, rn_expect_ids));
    if (rn_seg >= rn_expect.size()) begin
      fail($sformatf("segment %0d not expected", rn_seg));
    end else if (rn_out_data[OMQ_SRT_END_BIT]) begin
      if (rn_out_data !== END_MARKER) fail("end marker with other bits set");
      if (rn_pos != rn_expect[rn_seg].size())
        fail($sformatf("segment %0d ended after %0d records, expected %0d", rn_seg, rn_pos,
                       rn_expect[rn_seg].size()));
      if (rn_out_last !== (rn_seg == rn_expect.size() - 1))
        fail($sformatf("segment %0d: last flag %0b", rn_seg, rn_out_last));
      rn_final_seen = rn_out_last;
      rn_seg++;
      rn_pos = 0;
    end else begin
      if (rn_out_last) fail("last flag on a record");
      if (rn_pos >= rn_expect[rn_seg].size()) begin
        fail($sformatf("segment %0d: extra record %h", rn_seg, rn_out_data));
      end else if (rn_out_data !== rn_expect[rn_seg][rn_pos]) begin
        fail($sformatf("segment %0d record %0d: got %h expected %h", rn_seg, rn_pos, rn_out_data,
                       rn_expect[rn_seg][rn_pos]));
      end
      rn_pos++;
      rn_out_count++;
      if (rn_first_out < 0) rn_first_out = cycle;
      rn_last_out = cycle;
    end
  end
end

// ============================================================================
// Page accounting
// ============================================================================

// Every page handed out must be free, every page freed must be in use, and
// at the end of the phase only the two prefetched pages may still be held
bit pg_used   [PAGES];
int pg_allocs = 0;
int pg_frees = 0;
int pg_peak = 0;
int pg_held = 0;

always @(posedge clk) begin
  if (rn_start) begin
    foreach (pg_used[p]) pg_used[p] = 1'b0;
    pg_held = 0;
  end else begin
    if (u_run.u_page.alloc_go) begin
      if (pg_used[u_run.u_page.alloc_page]) fail($sformatf("page %0d handed out twice", u_run.u_page.alloc_page));
      pg_used[u_run.u_page.alloc_page] = 1'b1;
      pg_allocs++;
      pg_held++;
    end
    for (int port = 0; port < 2; port++) begin
      if (u_run.free_a_go[port]) begin
        int page;
        page = u_run.free_a_page[port*OMQ_SRT_PAGE_W+:OMQ_SRT_PAGE_W];
        if (!pg_used[page]) fail($sformatf("block page %0d freed while free", page));
        pg_used[page] = 1'b0;
        pg_frees++;
        pg_held--;
      end
    end
    if (u_run.free_b_go) begin
      if (!pg_used[u_run.free_b_page])
        fail($sformatf("sub-run page %0d freed while free", u_run.free_b_page));
      pg_used[u_run.free_b_page] = 1'b0;
      pg_frees++;
      pg_held--;
    end
    if (pg_held > pg_peak) pg_peak = pg_held;
  end
end

task automatic check_pages_idle();
  int held = 0;
  foreach (pg_used[p]) begin
    if (pg_used[p]) begin
      held++;
      if (!((u_run.u_page.pf_sub_valid_q && u_run.u_page.pf_sub_page_q == p) ||
            (u_run.u_page.pf_blk_valid_q && u_run.u_page.pf_blk_page_q == p)))
        fail($sformatf("page %0d lost: in use after the phase", p));
    end
  end
  if (held != int'(u_run.u_page.pf_sub_valid_q) + int'(u_run.u_page.pf_blk_valid_q))
    fail($sformatf("%0d pages held after the phase", held));
endtask

// ============================================================================
// Phase
// ============================================================================

// Records in input order with unique rising row ids, cut into blocks of 16
// that the bench sorts itself, as omq_srt_bnet would. An input that ends on
// a block boundary may close with an empty last block.
task automatic run_phase(input string name, input int records, input int key_mode,
                         input bit empty_last = 1'b0, input int gap_pct = 20,
                         input int ready_pct = 80, input int keep = RUN,
                         input bit paced = 1'b0);
  rec_t   input_q[$];
  int     blocks = 0;
  int     err_start = errors;
  longint start;
  longint expect_recs = 0;
  int     runs;

  // Key mode 3 is ascending input, which drains one leaf at a time
  for (int i = 0; i < records; i++)
    input_q.push_back(make_rec((key_mode == 3) ? OMQ_SRT_KEY_W'(i) << 100 : rand_key(key_mode),
                               3 * i + 1));

  // Expected runs
  rn_expect.delete();
  for (int r = 0; r * RUN < records; r++) begin
    rec_t seg[$];
    for (int i = r * RUN; i < records && i < (r + 1) * RUN; i++) seg.push_back(input_q[i]);
    sort_recs(seg);
    rn_expect.push_back(seg);
  end
  runs          = rn_expect.size();
  rn_expect_ids = (runs <= 1);
  if (runs == 0) begin
    rec_t none[$];
    rn_expect.push_back(none);
  end
  if (!rn_expect_ids)
    foreach (rn_expect[r]) expect_recs += (rn_expect[r].size() < keep) ? rn_expect[r].size() : keep;

  // Blocks
  rn_blocks.delete();
  for (int b = 0; b * BLOCK < records; b++) begin
    rec_t chunk[$];
    blk_t blk;
    for (int i = b * BLOCK; i < records && i < (b + 1) * BLOCK; i++) chunk.push_back(input_q[i]);
    sort_recs(chunk);
    blk.count = chunk.size();
    for (int i = 0; i < BLOCK; i++) blk.data[i*REC_W+:REC_W] = (i < chunk.size()) ? chunk[i] : END_MARKER;
    blk.last     = 1'b0;
    blk.earliest = 0;
    rn_blocks.push_back(blk);
    blocks++;
  end
  if (records == 0 || empty_last) begin
    blk_t blk;
    blk.data = '0;
    for (int i = 0; i < BLOCK; i++) blk.data[i*REC_W+:REC_W] = END_MARKER;
    blk.count    = 0;
    blk.last     = 1'b1;
    blk.earliest = 0;
    rn_blocks.push_back(blk);
  end else begin
    rn_blocks[rn_blocks.size()-1].last = 1'b1;
  end

  // Start
  rn_seg         = 0;
  rn_pos         = 0;
  rn_final_seen  = 1'b0;
  rn_first_out   = -1;
  rn_out_count   = 0;
  rn_first_offer = -1;
  rn_gap_pct     = gap_pct;
  rn_ready_pct   = ready_pct;
  rn_keep        = keep;
  pg_peak        = 0;
  rn_start       = 1'b1;
  step();
  rn_start = 1'b0;
  start    = cycle;
  rn_paced = paced;
  rn_late  = 0;
  if (paced) foreach (rn_blocks[b]) rn_blocks[b].earliest = start + 2 + BLOCK * b;

  // Done pulse and report
  while (!rn_done) begin
    step();
    if (cycle - start > IDLE_LIMIT + 4 * longint'(records)) begin
      fail($sformatf("%s: no done after %0d cycles, %0d of %0d segments out", name, cycle - start,
                     rn_seg, rn_expect.size()));
      break;
    end
  end
  if (rn_done) begin
    if (rn_runs != runs) fail($sformatf("%s: %0d runs reported, %0d expected", name, rn_runs, runs));
    if (rn_ids !== rn_expect_ids) fail($sformatf("%s: ids flag reported %0b", name, rn_ids));
    if (rn_recs != expect_recs)
      fail($sformatf("%s: %0d scratch records reported, %0d expected", name, rn_recs, expect_recs));
  end
  step(2);
  if (!rn_final_seen) fail($sformatf("%s: last end marker not seen", name));
  if (rn_blocks.size() != 0) fail($sformatf("%s: %0d blocks not taken", name, rn_blocks.size()));
  check_pages_idle();
  $display("%s: %0d records, %0d blocks, %0d runs, %0d cycles, peak %0d pages held, %0s", name,
           records, blocks, runs, cycle - start, pg_peak, errors == err_start ? "ok" : "MISMATCH");
endtask

// ============================================================================
// Tests
// ============================================================================

task automatic test_run_one();
  run_phase("one run", RUN, 2);
  run_phase("one run, empty last block", RUN, 2, 1'b1);
  run_phase("one run, slow sink", RUN, 1, 1'b0, 50, 30);
endtask

task automatic test_run_short();
  run_phase("short input", 300, 2);
  run_phase("one partial block", 7, 2);
  run_phase("one record", 1, 2);
  run_phase("two runs, short last", RUN + 333, 2);
  run_phase("three runs, one block last", 2 * RUN + 16, 1, 1'b1);
endtask

task automatic test_run_several();
  run_phase("several runs", 5 * RUN + 1000, 2, 1'b0, 10, 90);
  run_phase("several runs, exact", 3 * RUN, 1, 1'b1, 30, 70);
  run_phase("several runs, group edge", 2 * RUN + 256, 2, 1'b1, 0, 100);
endtask

task automatic test_run_equal();
  run_phase("equal keys, one run", RUN - 5, 0);
  run_phase("equal keys, several runs", 3 * RUN + 77, 0, 1'b0, 5, 95);
endtask

task automatic test_run_topn();
  run_phase("top 100", 3 * RUN + 500, 2, 1'b0, 10, 90, 100);
  run_phase("top 1000", 2 * RUN + 999, 1, 1'b0, 10, 90, 1000);
  run_phase("top 4", RUN + 1, 2, 1'b0, 10, 90, 4);
  run_phase("top 100, one run", 700, 2, 1'b0, 10, 90, 100);
endtask

// A phase stopped at a random point, then a full phase that must come out
// complete and with every page accounted for
task automatic test_run_flush();
  for (int k = 0; k < 4; k++) begin
    rec_t q[$];
    rn_check = 1'b0;
    rn_blocks.delete();
    for (int b = 0; b < 200; b++) begin
      blk_t blk;
      q.delete();
      for (int i = 0; i < BLOCK; i++) q.push_back(make_rec(rand_key(2), 16 * b + i));
      sort_recs(q);
      for (int i = 0; i < BLOCK; i++) blk.data[i*REC_W+:REC_W] = q[i];
      blk.count    = BLOCK;
      blk.last     = (b == 199);
      blk.earliest = 0;
      rn_blocks.push_back(blk);
    end
    rn_gap_pct   = 10;
    rn_ready_pct = 70;
    rn_start     = 1'b1;
    step();
    rn_start = 1'b0;
    step($urandom_range(50, 4000));
    rn_stop = 1'b1;
    rn_blocks.delete();
    rn_blk_valid = 1'b0;
    step();
    rn_stop = 1'b0;
    step(3);
    if (rn_out_valid || rn_done) fail("output or done after the stop");
    rn_check = 1'b1;
    run_phase($sformatf("after stop %0d", k), RUN + 600, 2);
  end
endtask

// Blocks arrive as fast as they are taken while the sink is slow, so the
// run tables fill, the 16-way tree waits for a table and the pages run low
task automatic test_run_slow();
  run_phase("slow sink, several runs", 6 * RUN + 700, 2, 1'b0, 0, 25);
  run_phase("stalled sink, equal keys", 4 * RUN, 0, 1'b1, 0, 10);
  if (pg_peak < PAGES - 32) fail($sformatf("peak of %0d pages held, pages never ran low", pg_peak));
endtask

task automatic test_run_empty();
  run_phase("no records", 0, 2);
  run_phase("after empty", 40, 2);
endtask

// Blocks are offered one every 16 cycles, so the input asks for one record
// a cycle, and the sink is always ready. A block taken more than five cycles
// after it was offered holds up the input, as omq_srt_bnet would. Both rates
// must reach the floor given with +RATE, 0.95 by default. The specified
// figure of one record a cycle is run as a separate list entry.
task automatic test_run_rate();
  real target = 0.95;
  void'($value$plusargs("RATE=%f", target));
  rate_phase("rate", 2, target);
  rate_phase("rate, sorted input", 3, target);
endtask

task automatic rate_phase(input string name, input int key_mode, input real target);
  int     records = 24 * RUN;
  real    in_rate;
  real    out_rate;
  longint input_cycles;
  run_phase(name, records, key_mode, 1'b0, 0, 100, RUN, 1'b1);
  input_cycles = rn_last_take - rn_first_offer + 1;
  in_rate      = real'(records) / real'(input_cycles);
  out_rate     = real'(rn_out_count) / real'(rn_last_out - rn_first_out + 1);
  $display("%s: input %0d records in %0d cycles (%.3f a cycle), output %.3f a cycle", name,
           records, input_cycles, in_rate, out_rate);
  $display("%s: blocks taken late held the input %0d cycles", name, rn_late);
  if (in_rate < target) fail($sformatf("%s: input rate %.3f below %.3f", name, in_rate, target));
  if (out_rate < target) fail($sformatf("%s: output rate %.3f below %.3f", name, out_rate, target));
endtask
