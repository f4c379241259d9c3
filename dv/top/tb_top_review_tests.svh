// ============================================================================
// tb_top_review_tests.svh : aborts landing in every sequencer state
// ============================================================================

// ==========================================================================
// Sequencer monitor
// ==========================================================================

localparam int REVIEW_STATES = 16;
localparam bit [3:0] REVIEW_S_FETCH = 4'd1;
localparam bit [3:0] REVIEW_S_MODE = 4'd2;
localparam bit [3:0] REVIEW_S_START = 4'd3;
localparam bit [3:0] REVIEW_S_RECORD = 4'd9;

bit                    review_watch;
bit              [3:0] review_state_q;
longint unsigned       review_fetch_cycle;
longint unsigned       review_record_cycle;
longint unsigned       review_mode_cycles  [$];
longint unsigned       review_drain_cycles [$];
longint unsigned       review_hit_cycle;
bit              [3:0] review_hit_state;
int unsigned           review_drains = 1;

// Entry cycles of the fetch, of every S_MODE and of the record, the drain
// pulses, and the state in the cycle the abort is first seen
always @(posedge clk) begin
  if (bfm_rst_n && review_watch) begin
    if (u_dut.u_cmd.u_seq.seq_state_q != review_state_q) begin
      case (u_dut.u_cmd.u_seq.seq_state_q)
        REVIEW_S_FETCH:  review_fetch_cycle = cycle;
        REVIEW_S_MODE:   review_mode_cycles.push_back(cycle);
        REVIEW_S_RECORD: review_record_cycle = cycle;
        default:         ;
      endcase
    end
    if (u_dut.u_cmd.u_seq.ph_drain_q) review_drain_cycles.push_back(cycle);
    if (review_hit_cycle == 0 && u_dut.u_cmd.u_seq.seq_abort_hit &&
        !u_dut.u_cmd.u_seq.seq_abort_q) begin
      review_hit_cycle = cycle;
      review_hit_state = u_dut.u_cmd.u_seq.seq_state_q;
    end
  end
  review_state_q <= u_dut.u_cmd.u_seq.seq_state_q;
end

function automatic void review_arm();
  review_watch        = 1'b1;
  review_fetch_cycle  = 0;
  review_record_cycle = 0;
  review_hit_cycle    = 0;
  review_hit_state    = 0;
  review_mode_cycles.delete();
  review_drain_cycles.delete();
endfunction

// ==========================================================================
// Jobs
// ==========================================================================

// A LIKE FILTER (one phase), a SORT (RUN_GEN and MERGE when large), a
// GROUPBY (AGGREGATE and GROUP_OUT) and a small JOIN (BUILD_A to PROBE)
task automatic review_job(input int unsigned kind, input bit short_job, output omq_gen_info_t info);
  omq_gen_sort_spec_t sspec;
  omq_gen_grp_spec_t  gspec;
  case (kind)
    0:       omq_gen_like_filter(tb_mem, used, knobs, next_desc(0), info);
    1: begin
      omq_gen_sort_plain_spec(short_job ? omq_gen_range(1, 300) : omq_gen_range(2100, 2600), 1,
                              OMQ_TYPE_INT64, sspec);
      omq_gen_sort_job(tb_mem, used, knobs, next_desc(0), sspec, info);
    end
    2: begin
      omq_gen_grp_plain_spec(omq_gen_range(100, 600), 1, OMQ_TYPE_INT64, omq_gen_range(1, 100),
                             gspec);
      grp_aggs(gspec);
      omq_gen_grp_job(tb_mem, used, knobs, next_desc(0), gspec, info);
    end
    default: err_small_join(info);
  endcase
endtask

// Wait for an event of the job in flight: 0 the fetch, 1 the first drain,
// 2 the last drain, counted as in the calibration run
task automatic review_wait_event(input int unsigned event_kind, output longint unsigned at);
  int unsigned waited = 0;
  at = 0;
  while (at == 0 && waited < 2_000_000) begin
    @(posedge clk);
    waited++;
    case (event_kind)
      0: at = review_fetch_cycle;
      1: at = review_drain_cycles.size() > 0 ? review_drain_cycles[0] : 0;
      default: begin
        if (review_drain_cycles.size() >= review_drains) at = review_drain_cycles[review_drains-1];
      end
    endcase
  end
endtask

// Cycles from an event to the state it leads to: the first S_MODE, the
// S_MODE after the first drain (or the record of a one-phase job), and the
// record
function automatic longint unsigned review_offset(input int unsigned event_kind);
  case (event_kind)
    0: return review_mode_cycles.size() > 0 ? review_mode_cycles[0] - review_fetch_cycle : 0;
    1: begin
      if (review_drain_cycles.size() == 0) return 0;
      foreach (review_mode_cycles[i])
      if (review_mode_cycles[i] > review_drain_cycles[0])
        return review_mode_cycles[i] - review_drain_cycles[0];
      return review_record_cycle - review_drain_cycles[0];
    end
    default:
    return review_drain_cycles.size() > 0 ? review_record_cycle - review_drain_cycles[$] : 0;
  endcase
endfunction

// One job run clean, which also gives the offsets of its events
task automatic review_clean(input int unsigned kind, input bit short_job, input string tag);
  omq_gen_info_t info;
  job_t          job;
  review_job(kind, short_job, info);
  expect_job(0, info.text, job);
  review_arm();
  u_host.write_tail(0);
  err_wait(tag, 0, 400_000);
  void'(check_jobs(tag));
  review_drains = review_drain_cycles.size() > 0 ? review_drain_cycles.size() : 1;
endtask

// ==========================================================================
// Abort in every sequencer state
// ==========================================================================

// For each kind of job, aborts timed from the fetch, the first drain and the
// last drain so that they land around the first S_MODE, the phase end and
// the S_MODE that follows it, and the record. Every aborted job is followed
// by a clean job of the same kind on the same ring, which must match the
// model. Fails also when no abort lands in S_MODE or in S_START.
task automatic test_review_abort_states();
  int unsigned     hits            [REVIEW_STATES];
  longint unsigned latency = 6;
  bit              measured = 1'b0;
  max_cycles = 80_000_000;
  like_bring_up(4);
  check_reads_drained = 1'b1;
  u_host.max_delay    = 0;
  u_mem.rd_latency    = 20;
  u_mem.wr_latency    = 6;
  foreach (hits[s]) hits[s] = 0;

  for (int unsigned kind = 0; kind < 4; kind++) begin
    for (int unsigned event_kind = 0; event_kind < 3; event_kind++) begin
      longint unsigned offset;
      longint unsigned first;

      // Offset of the target state from a clean run
      expect_clear();
      mem_clear_data();
      jobs.delete();
      review_clean(kind, 1'b0, $sformatf("review kind %0d calibration", kind));
      offset = review_offset(event_kind);
      first  = offset > latency + 3 ? offset - latency - 3 : 0;

      for (longint unsigned delay = first; delay <= first + 12; delay++) begin
        omq_gen_info_t   info;
        job_t            job;
        longint unsigned at;
        longint unsigned called;
        string           tag;
        tag = $sformatf("review kind %0d event %0d delay %0d", kind, event_kind, delay);
        expect_clear();
        mem_clear_data();
        jobs.delete();
        review_job(kind, 1'b0, info);
        expect_job(0, info.text, job);
        review_arm();
        u_host.write_tail(0);
        review_wait_event(event_kind, at);
        if (at == 0) begin
          tb_error($sformatf("%s: event never seen", tag));
          continue;
        end
        while (cycle < at + delay) @(posedge clk);
        called = cycle;
        u_host.ring_abort(0);
        err_wait(tag, 0, 400_000);
        settle_abort(tag, job, exp_data, exp_mask);
        if (review_hit_cycle != 0) begin
          hits[review_hit_state]++;
          if (!measured) begin
            latency  = review_hit_cycle - called;
            measured = 1'b1;
          end
        end
        $display("%s: abort seen in sequencer state %0d", tag,
                 review_hit_cycle != 0 ? int'(review_hit_state) : -1);

        // Clean job of the same kind on the same ring
        u_host.ring_ctrl(0, 0, 1'b1);
        review_job(kind, 1'b1, info);
        expect_job(0, info.text, job);
        review_arm();
        u_host.write_tail(0);
        err_wait({tag, ", next job"}, 0, 400_000);
        void'(check_jobs(tag));
        if (record_events.size() != 2)
          tb_error($sformatf("%s: %0d completion records, expected 2", tag, record_events.size()));
      end
    end
  end

  review_watch = 1'b0;
  $display("review abort states: abort latency %0d cycles", latency);
  foreach (hits[s])
    if (hits[s] != 0) $display("review abort states: state %0d hit %0d times", s, hits[s]);
  if (hits[REVIEW_S_MODE] == 0) tb_error("review abort states: no abort landed in S_MODE");
  if (hits[REVIEW_S_START] == 0) tb_error("review abort states: no abort landed in S_START");
  if (hits[REVIEW_S_RECORD] + hits[REVIEW_S_RECORD+1] == 0)
    tb_error("review abort states: no abort landed in S_RECORD or S_CMPL");
endtask

// ==========================================================================
// Reset in mid-flush
// ==========================================================================

// A SORT, a GROUPBY and a small JOIN aborted around the S_MODE after their
// first drain, reset with the memory and the Q-channel controller in the
// phase flush or in the write flush, a CTRL read presented in the first
// cycle after the reset, then a clean job of the same kind that must match
// the model. Fails also when no reset lands in S_WACK.
task automatic test_review_reset_flush();
  int unsigned between = 0;
  int unsigned in_write_flush = 0;
  max_cycles = 40_000_000;
  like_bring_up(4);
  check_reads_drained = 1'b1;
  u_host.max_delay    = 0;
  u_mem.rd_latency    = 20;
  u_mem.wr_latency    = 6;

  for (int unsigned kind = 1; kind < 4; kind++) begin
    longint unsigned first;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    review_clean(kind, 1'b0, $sformatf("review reset kind %0d calibration", kind));
    first = review_offset(1) > 9 ? review_offset(1) - 9 : 0;

    for (int unsigned n = 0; n < 8; n++) begin
      omq_gen_info_t          info;
      job_t                   job;
      longint unsigned        at;
      int unsigned            waited;
      bit                     ok;
      bit              [31:0] ctrl;
      bit              [ 3:0] target;
      string                  tag;
      tag = $sformatf("review reset kind %0d case %0d", kind, n);
      expect_clear();
      mem_clear_data();
      jobs.delete();
      review_job(kind, 1'b0, info);
      expect_job(0, info.text, job);
      review_arm();
      u_host.write_tail(0);
      review_wait_event(1, at);
      if (at == 0) begin
        tb_error($sformatf("%s: no drain seen", tag));
        continue;
      end
      while (cycle < at + first + n) @(posedge clk);
      u_host.ring_abort(0);

      // Reset in S_FLUSH or the cycle after it on even cases, and in the
      // first or second cycle of S_WACK, while omq_wr flushes, on odd ones
      target = n % 2 ? 4'd8 : 4'd5;
      waited = 0;
      while (u_dut.u_cmd.u_seq.seq_state_q != target && waited < 100_000) begin
        @(posedge clk);
        waited++;
      end
      if (waited == 100_000) begin
        tb_error($sformatf("%s: no flush seen", tag));
        continue;
      end
      repeat ((n / 2) % 2) @(posedge clk);
      if (review_hit_state == REVIEW_S_MODE || review_hit_state == REVIEW_S_START) between++;
      if (u_dut.u_cmd.u_seq.seq_state_q == 4'd8) in_write_flush++;
      $display("%s: abort seen in state %0d, reset in state %0d", tag, review_hit_state,
               u_dut.u_cmd.u_seq.seq_state_q);
      review_watch = 1'b0;
      reset_with_qch(6, 1'b1);

      // CTRL read presented in the first cycle after the reset
      fork
        u_host.read32(OMQ_REG_CTRL, ctrl);
        u_qch.to_run(ok);
      join
      if (ctrl != 32'h0) tb_error($sformatf("%s: CTRL 0x%08h after reset", tag, ctrl));

      // Clean job of the same kind on a fresh setup
      expect_clear();
      mem_clear_data();
      jobs.delete();
      for (int r = 0; r < 4; r++) u_host.ring_setup(r, ring_base_addr(r), 4, ring_cmpl_addr(r));
      u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
      u_host.write32(OMQ_REG_CTRL, 32'h1);
      review_job(kind, 1'b1, info);
      expect_job(0, info.text, job);
      u_host.write_tail(0);
      err_wait({tag, ", next job"}, 0, 400_000);
      void'(check_jobs(tag));
      if (record_events.size() != 1)
        tb_error($sformatf("%s: %0d completion records, expected 1", tag, record_events.size()));
    end
  end
  $display(
      "review reset flush: %0d of 24 flushes started from S_MODE or S_START, %0d resets in S_WACK",
      between, in_write_flush);
  if (in_write_flush == 0) tb_error("review reset flush: no reset landed in S_WACK");
endtask

// ==========================================================================
// Test selection
// ==========================================================================

function automatic bit review_test_known(input string name);
  case (name)
    "review_abort_states", "review_reset_flush": return 1'b1;
    default:                                     return 1'b0;
  endcase
endfunction

task automatic test_review_named(input string name);
  case (name)
    "review_abort_states": test_review_abort_states();
    default:               test_review_reset_flush();
  endcase
endtask
