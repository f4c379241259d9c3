// ============================================================================
// tb_top_fault_tests.svh : job ends after write errors and aborts
// ============================================================================

// ==========================================================================
// Jobs
// ==========================================================================

localparam int FAULT_FILTER_ONE = 0;
localparam int FAULT_FILTER_SEL = 1;
localparam int FAULT_FILTER_PROJ = 2;
localparam int FAULT_JOIN_ONE = 3;
localparam int FAULT_JOIN = 4;
localparam int FAULT_GROUP_ONE = 5;
localparam int FAULT_GROUP_MANY = 6;
localparam int FAULT_SORT_ONE = 7;
localparam int FAULT_SORT_RUN = 8;
localparam int FAULT_SORT_RUNS = 9;
localparam int FAULT_SORT_MERGE = 10;
localparam int FAULT_JOIN_PART = 11;
localparam int FAULT_JOIN_PART_WIDE = 12;
localparam int FAULT_GROUP_RESTART = 13;

// Write classes, places and SCATTER sides of an injected fault
localparam int FAULT_OUT = 0;
localparam int FAULT_SCRATCH = 1;

localparam int FAULT_ONLY = 0;
localparam int FAULT_FIRST = 1;
localparam int FAULT_MIDDLE = 2;
localparam int FAULT_LAST = 3;

localparam int FAULT_ANY = 0;
localparam int FAULT_SCATTER_FEW = 1;
localparam int FAULT_SCATTER_MANY = 2;

// Cycles from the abort call to the W handshake of the CTRL write
localparam int FAULT_LEAD = 3;

// Job of a kind at the tail of a ring. A follow job is a short job of
// its family.
task automatic fault_job(input int kind, input int ring, input bit follow,
                         output omq_gen_info_t info);
  longint unsigned    desc = next_desc(ring);
  longint unsigned    keys                   [ $];
  bit                 taken                  [longint unsigned];
  longint unsigned    build                  [];
  longint unsigned    probe                  [];
  bit                 build_ok               [];
  bit                 probe_ok               [];
  omq_gen_grp_spec_t  grp;
  omq_gen_sort_spec_t srt;
  int unsigned        rows;
  int unsigned        build_rows;
  int unsigned        probe_rows;
  case (kind)
    FAULT_FILTER_ONE, FAULT_FILTER_SEL, FAULT_FILTER_PROJ: begin
      rows          = follow ? 300 : kind == FAULT_FILTER_ONE ? 12 : 2000;
      knobs.sel_pct = 50;
      if (kind == FAULT_FILTER_PROJ)
        omq_gen_uniform(tb_mem, used, knobs, desc, rows, 2, OMQ_TYPE_INT64, 1'b1, 1'b1, info);
      else omq_gen_uniform(tb_mem, used, knobs, desc, rows, 1, OMQ_TYPE_INT32, 1'b0, 1'b0, info);
      knobs_default();
    end

    FAULT_JOIN_ONE, FAULT_JOIN: begin
      build_rows = follow ? 200 : kind == FAULT_JOIN_ONE ? 3 : 800;
      probe_rows = follow ? 200 : kind == FAULT_JOIN_ONE ? 3 : 1200;
      distinct_keys(build_rows, keys, taken);
      build = new[build_rows];
      probe = new[probe_rows];
      foreach (build[i]) build[i] = keys[i];
      foreach (probe[i]) probe[i] = i % 3 == 2 ? fresh_key(taken) : keys[$urandom%build_rows];

      // One probe row matches, so the output is one 8-byte record
      if (kind == FAULT_JOIN_ONE && !follow) begin
        probe[0] = keys[1];
        probe[1] = fresh_key(taken);
        probe[2] = fresh_key(taken);
      end
      omq_gen_join_int64(tb_mem, used, knobs, desc, OMQ_JOIN_INNER, build, probe, info);
    end

    FAULT_GROUP_ONE, FAULT_GROUP_MANY, FAULT_GROUP_RESTART: begin
      if (kind == FAULT_GROUP_RESTART && !follow) part_restart_job(ring, 9000, info);
      else begin
        omq_gen_grp_plain_spec(follow ? 300 : 1500, 1, OMQ_TYPE_INT64,
                               kind == FAULT_GROUP_ONE ? 1 : follow ? 40 : 300, grp);
        grp_aggs(grp);
        omq_gen_grp_job(tb_mem, used, knobs, desc, grp, info);
      end
    end

    FAULT_SORT_ONE, FAULT_SORT_RUN, FAULT_SORT_RUNS, FAULT_SORT_MERGE: begin
      case (kind)
        FAULT_SORT_ONE:  rows = 20;
        FAULT_SORT_RUN:  rows = 2000;
        FAULT_SORT_RUNS: rows = 5000;
        default:         rows = OMQ_SORT_FAN_IN * OMQ_SORT_RUN_ROWS + OMQ_SORT_RUN_ROWS + 1;
      endcase
      if (follow) rows = 800;
      omq_gen_sort_plain_spec(rows, 1, OMQ_TYPE_INT64, srt);
      srt.descending[0] = $urandom % 2;
      omq_gen_sort_job(tb_mem, used, knobs, desc, srt, info);
    end

    default: begin
      // Forced partitioned join. The narrow build puts one row in each of
      // five partitions, so each of its SCATTER bursts is the only write of
      // its partition.
      if (follow || kind == FAULT_JOIN_PART_WIDE) begin
        build_rows = follow ? 60 : 600;
        distinct_keys(build_rows, keys, taken);
      end else begin
        int unsigned parts[5] = '{3, 17, 30, 44, 60};
        keys.delete();
        foreach (parts[p]) omq_gen_part_keys(parts[p], 1, keys, taken);
        build_rows = keys.size();
      end
      probe_rows = follow ? 60 : 600;
      build      = new[build_rows];
      build_ok   = new[build_rows];
      probe      = new[probe_rows];
      probe_ok   = new[probe_rows];
      foreach (build[i]) begin
        build[i]    = keys[i];
        build_ok[i] = 1'b1;
      end
      foreach (probe[i]) begin
        probe[i]    = i % 4 == 0 ? keys[$urandom%build_rows] : fresh_key(taken);
        probe_ok[i] = 1'b1;
      end
      omq_gen_part_join_int64(tb_mem, used, knobs, desc, OMQ_JOIN_INNER, 1'b1, build, build_ok,
                              probe, probe_ok, info);
    end
  endcase
endtask

// Words of the descriptor run again, kept aside because a later job can
// take its ring slot
longint unsigned fault_desc_words[OMQ_DESC_BYTES/8];

function automatic void fault_save_desc(input longint unsigned desc_addr);
  foreach (fault_desc_words[w]) fault_desc_words[w] = omq_mem_rd(tb_mem, desc_addr + 8 * w, 8);
endfunction

function automatic void fault_copy_desc(input int ring);
  foreach (fault_desc_words[w]) omq_mem_wr(tb_mem, next_desc(ring) + 8 * w, 8, fault_desc_words[w]);
endfunction

// ==========================================================================
// Monitors
// ==========================================================================

typedef struct {
  longint unsigned     cycle;
  bit [OMQ_MODE_W-1:0] mode;
  bit                  side;
  bit                  spill;
  int unsigned         part;
} fault_phase_t;

typedef struct {
  longint unsigned     cycle;
  longint unsigned     addr;
  bit                  scratch;
  bit [OMQ_MODE_W-1:0] mode;
  bit                  side;
} fault_aw_t;

bit              fault_watching;
fault_phase_t    fault_phases        [$];
fault_aw_t       fault_aws           [$];
longint unsigned fault_scratch_base;
longint unsigned fault_scratch_bytes;

// Phase starts of the watched job, and its writes inside the
// fault window of the memory model, each with the phase it was issued in
always @(posedge clk) begin
  if (bfm_rst_n && fault_watching) begin
    if (part_start) begin
      fault_phase_t phase;
      phase.cycle = cycle;
      phase.mode  = part_mode;
      phase.side  = u_dut.u_cmd.cmd_phase_side_o;
      phase.spill = u_dut.u_cmd.cmd_phase_spill_o;
      phase.part  = u_dut.u_cmd.cmd_phase_part_o;
      fault_phases.push_back(phase);
    end
    if (m_axi_awvalid && m_axi_awready && in_regions(m_axi_awaddr, u_mem.fail_regions)) begin
      fault_aw_t write;
      write.cycle = cycle;
      write.addr = m_axi_awaddr;
      write.scratch = m_axi_awaddr >= fault_scratch_base &&
                      m_axi_awaddr < fault_scratch_base + fault_scratch_bytes;
      write.mode = fault_phases.size() > 0 ? fault_phases[$].mode : part_mode;
      write.side = fault_phases.size() > 0 ? fault_phases[$].side : 1'b0;
      fault_aws.push_back(write);
    end
  end
end

function automatic void fault_watch();
  fault_phases.delete();
  fault_aws.delete();
  fault_watching = 1'b1;
endfunction

// Fault window: every output region and the scratch bytes of a job
function automatic void fault_window(input longint unsigned desc_addr);
  omq_desc_t desc;
  omq_job_t  job;
  omq_ref_load(tb_mem, desc_addr, desc, job);
  u_mem.fail_regions.delete();
  omq_ref_out_regions(tb_mem, desc_addr, u_mem.fail_regions);
  fault_scratch_base  = desc.scratch_addr;
  fault_scratch_bytes = 0;
  foreach (u_mem.fail_regions[i])
  if (u_mem.fail_regions[i].base == desc.scratch_addr)
    fault_scratch_bytes = u_mem.fail_regions[i].bytes;
endfunction

// ==========================================================================
// Common sequences
// ==========================================================================

int unsigned fault_log2 = 4;

task automatic fault_bring_up();
  part_bring_up(fault_log2);
  memory_stress(0);
  u_mem.rd_latency    = 40;
  u_host.max_delay    = 0;
  check_reads_drained = 1'b1;
  max_cycles          = 60_000_000;
endtask

// Wait for every posted job. A hung job is reported and the block reset,
// so that the cases after it still run.
task automatic fault_drain(input string tag, input longint unsigned limit, output bit hung);
  bit [31:0] head;
  bit [31:0] status;
  int        pending = 0;
  wait_drain(limit);
  for (int r = 0; r < 4; r++) begin
    u_host.read32(u_host.ring_reg(r, OMQ_RING_HEAD), head);
    pending += (u_host.ring_tail[r] - head) & ((1 << u_host.ring_log2[r]) - 1);
  end
  u_host.read32(OMQ_REG_STATUS, status);
  hung = pending != 0;
  if (hung) begin
    tb_error($sformatf(
             "%s: %0d jobs hang, STATUS 0x%08h, phase mode %0d, %0d writes and %0d reads outstanding",
             tag,
             pending,
             status,
             u_dut.cmd_phase_mode,
             aw_count - b_count,
             ar_count - r_count
             ));
    void'(check_jobs(tag));
    expect_clear();
    jobs.delete();
    fault_watching = 1'b0;
    u_mem.fail_arm(0, 2'b00);
    fault_bring_up();
    $display("%s: block reset after the hang", tag);
  end else if (status[0]) begin
    tb_error($sformatf("%s: STATUS 0x%08h, BUSY with every job done", tag, status));
  end
endtask

// Cycles a job may take, from its undisturbed run
function automatic longint unsigned fault_limit(input longint unsigned cycles);
  return 4 * cycles + 40_000;
endfunction

// ==========================================================================
// Write errors
// ==========================================================================

// Numbers (from 1) of the writes in the fault window of one class, inside
// SCATTER of one side where filter asks for it
function automatic void fault_pick(ref fault_aw_t writes[$], input int cls, input int filter,
                                   ref int unsigned picked[$]);
  int unsigned count[2] = '{0, 0};
  bit          few;
  foreach (writes[i])
  if (writes[i].scratch && writes[i].mode == OMQ_MODE_SCATTER) count[writes[i].side]++;
  few = count[1] != 0 && count[1] < count[0];
  picked.delete();
  foreach (writes[i]) begin
    if (writes[i].scratch != (cls == FAULT_SCRATCH)) continue;
    if (filter != FAULT_ANY &&
        (writes[i].mode != OMQ_MODE_SCATTER || writes[i].side != (filter == FAULT_SCATTER_FEW ? few : !few)))
      continue;
    picked.push_back(i + 1);
  end
endfunction

function automatic string fault_resp_name(input bit [1:0] resp);
  case (resp)
    2'b01:   return "EXOKAY";
    2'b10:   return "SLVERR";
    2'b11:   return "DECERR";
    default: return "OKAY";
  endcase
endfunction

function automatic string fault_place_name(input int place);
  case (place)
    FAULT_ONLY:   return "only";
    FAULT_FIRST:  return "first";
    FAULT_MIDDLE: return "middle";
    default:      return "last";
  endcase
endfunction

// The faulty write of this run is the one aimed at in the undisturbed run,
// and a last write has no write of its kind after it
function automatic void fault_landed(ref fault_aw_t ref_log[$], input int unsigned nth,
                                     input int place, input string tag);
  fault_aw_t aimed;
  fault_aw_t seen;
  if (fault_aws.size() < nth) begin
    tb_error($sformatf(
             "%s: write %0d of the window never issued, the fault was not injected", tag, nth));
    return;
  end
  aimed = ref_log[nth-1];
  seen  = fault_aws[nth-1];
  if (seen.scratch != aimed.scratch || seen.mode != aimed.mode || seen.side != aimed.side)
    tb_error($sformatf(
             "%s: fault landed on a write at 0x%0h in mode %0d side %0d, aimed at 0x%0h in mode %0d side %0d",
             tag,
             seen.addr,
             seen.mode,
             seen.side,
             aimed.addr,
             aimed.mode,
             aimed.side
             ));
  if (place == FAULT_LAST || place == FAULT_ONLY)
    for (int i = nth; i < fault_aws.size(); i++)
    if (fault_aws[i].scratch == seen.scratch && fault_aws[i].mode == seen.mode &&
          fault_aws[i].side == seen.side)
      tb_error($sformatf("%s: write at 0x%0h followed the faulty last write", tag, fault_aws[i].addr
               ));
endfunction

// One job of a kind run undisturbed, then again once for each case with
// the B response of one chosen write replaced. Each faulty run is followed
// by a job of the same family on the same ring and one on another ring.
task automatic fault_write_cases(input string tag, input int kind, input int ring, input int other,
                                 input int cls[], input int place[], input int filter[],
                                 input bit [1:0] resp[]);
  omq_gen_info_t   info;
  omq_gen_info_t   next;
  job_t            job;
  fault_aw_t       ref_log[$];
  longint unsigned t_tail;
  longint unsigned limit;
  bit              hung;

  // Undisturbed run
  expect_clear();
  jobs.delete();
  err_clear();
  fault_job(kind, ring, 1'b0, info);
  fault_save_desc(info.desc_addr);
  fault_window(info.desc_addr);
  u_mem.fail_arm(0, 2'b00);
  fault_watch();
  expect_job(ring, {tag, " undisturbed: ", info.text}, job);
  t_tail = cycle;
  u_host.write_tail(ring);
  fault_drain({tag, " undisturbed"}, 4_000_000, hung);
  limit = fault_limit(cycle - t_tail);
  void'(check_jobs({tag, " undisturbed"}));
  ref_log = fault_aws;
  begin
    int unsigned outs = 0;
    foreach (ref_log[i]) if (!ref_log[i].scratch) outs++;
    $display("%s: undisturbed run of %0d cycles, %0d output and %0d scratch writes: %s", tag,
             cycle - t_tail, outs, ref_log.size() - outs, info.text);
  end
  if (hung) return;

  foreach (place[c]) begin
    int unsigned         picked     [$];
    int unsigned         nth;
    byte unsigned        status;
    string               text;
    string               kind_name;
    string               side_name;
    bit           [31:0] int_status;
    fault_pick(ref_log, cls[c], filter[c], picked);
    kind_name = cls[c] == FAULT_SCRATCH ? "scratch" : "output";
    side_name = "";
    if (filter[c] == FAULT_SCATTER_FEW) side_name = " of the narrow SCATTER side";
    if (filter[c] == FAULT_SCATTER_MANY) side_name = " of the wide SCATTER side";
    text = $sformatf(
        "%s case %0d (%s on the %s %s write%s)",
        tag,
        c,
        fault_resp_name(
            resp[c]
        ),
        fault_place_name(
            place[c]
        ),
        kind_name,
        side_name
    );
    if (picked.size() == 0 || (place[c] == FAULT_ONLY && picked.size() != 1) ||
        (place[c] == FAULT_MIDDLE && picked.size() < 3)) begin
      tb_error($sformatf("%s: the undisturbed run has %0d such writes", text, picked.size()));
      continue;
    end
    case (place[c])
      FAULT_ONLY, FAULT_FIRST: nth = picked[0];
      FAULT_MIDDLE:            nth = picked[picked.size()/2];
      default:                 nth = picked[$];
    endcase
    text = $sformatf("%s, window write %0d of %0d at 0x%0h", text, nth, ref_log.size(),
                     ref_log[nth-1].addr);

    // Faulty run of the same descriptor
    expect_clear();
    jobs.delete();
    clear_done();
    fault_copy_desc(ring);
    status = omq_ref_write_status(resp[c]);
    part_post_fault(ring, info, status, text);
    u_mem.fail_arm(nth, resp[c]);
    fault_watch();
    u_host.write_tail(ring);
    fault_drain(text, limit, hung);
    u_mem.fail_arm(0, 2'b00);
    fault_landed(ref_log, nth, place[c], text);
    if (!hung) begin
      if (jobs.size() > 0) $display("%s: record status 0x%02h", text, part_status_seen(jobs[0]));
      void'(check_jobs(text));
      u_host.expect32(u_host.ring_reg(ring, OMQ_RING_ERR), 32'h0);
      u_host.read32(OMQ_REG_INT_STATUS, int_status);
      if (int_status[7:0] != 8'(1 << ring))
        tb_error(
            $sformatf(
            "%s: INT_STATUS 0x%02h, expected DONE of ring %0d alone", text, int_status[7:0], ring));
    end

    // Follow-up jobs, the faulty job's regions no longer excused
    expect_clear();
    jobs.delete();
    fault_job(kind, ring, 1'b1, next);
    post_job(ring, next);
    fault_drain({text, ", job after it on the same ring"}, limit, hung);
    if (!hung) begin
      fault_job(kind, other, 1'b1, next);
      post_job(other, next);
      fault_drain({text, ", job after it on another ring"}, limit, hung);
    end
    void'(check_jobs({text, ", jobs after it"}));
    if (!hung && record_events.size() != 2)
      tb_error($sformatf(
               "%s: %0d records after the faulty job, expected 2", text, record_events.size()));
  end
  fault_watching = 1'b0;
endtask

// Every response on the only, first, middle and last output write
task automatic fault_write_all(input string tag, input int kind, input int ring, input bit only);
  int       cls   [$];
  int       place [$];
  int       filter[$];
  bit [1:0] resp  [$];
  bit [1:0] codes [3] = '{2'b10, 2'b11, 2'b01};
  for (int p = only ? FAULT_ONLY : FAULT_FIRST; p <= (only ? FAULT_ONLY : FAULT_LAST); p++)
    foreach (codes[r]) begin
      cls.push_back(FAULT_OUT);
      place.push_back(p);
      filter.push_back(FAULT_ANY);
      resp.push_back(codes[r]);
    end
  fault_write_cases(tag, kind, ring, (ring + 1) % 4, cls, place, filter, resp);
endtask

task automatic test_fault_wr_filter();
  fault_bring_up();
  fault_write_all("filter one write", FAULT_FILTER_ONE, 0, 1'b1);
  fault_write_all("filter selection", FAULT_FILTER_SEL, 1, 1'b0);
  fault_write_all("filter projection", FAULT_FILTER_PROJ, 2, 1'b0);
endtask

task automatic test_fault_wr_join();
  fault_bring_up();
  fault_write_all("join one write", FAULT_JOIN_ONE, 3, 1'b1);
  fault_write_all("join", FAULT_JOIN, 0, 1'b0);
endtask

task automatic test_fault_wr_groupby();
  fault_bring_up();
  fault_write_all("group-by one group", FAULT_GROUP_ONE, 1, 1'b1);
  fault_write_all("group-by", FAULT_GROUP_MANY, 2, 1'b0);
endtask

// Each response on the only output write of a 20-row sort, then the
// first, middle and last output write of one run, then the run writes and
// the last output write of a three-run sort
task automatic test_fault_wr_sort();
  fault_bring_up();
  fault_write_all("sort one write", FAULT_SORT_ONE, 3, 1'b1);
  fault_write_cases("sort one run", FAULT_SORT_RUN, 0, 1, '{FAULT_OUT, FAULT_OUT, FAULT_OUT},
                    '{FAULT_FIRST, FAULT_MIDDLE, FAULT_LAST}, '{FAULT_ANY, FAULT_ANY, FAULT_ANY},
                    '{2'b01, 2'b10, 2'b11});
  fault_write_cases("sort runs", FAULT_SORT_RUNS, 1, 2,
                    '{FAULT_SCRATCH, FAULT_SCRATCH, FAULT_SCRATCH, FAULT_OUT},
                    '{FAULT_FIRST, FAULT_MIDDLE, FAULT_LAST, FAULT_LAST},
                    '{FAULT_ANY, FAULT_ANY, FAULT_ANY, FAULT_ANY}, '{2'b11, 2'b01, 2'b10, 2'b01});
endtask

// SCATTER bursts of the narrow build side, each the only write of its
// partition, and of the probe side, then the first and last output bursts
// of the second pass
task automatic test_fault_wr_join_part();
  fault_bring_up();
  fault_write_cases("partitioned join", FAULT_JOIN_PART, 2, 3,
                    '{
                        FAULT_SCRATCH,
                        FAULT_SCRATCH,
                        FAULT_SCRATCH,
                        FAULT_SCRATCH,
                        FAULT_OUT,
                        FAULT_OUT,
                        FAULT_OUT
                    },
                    '{
                        FAULT_FIRST,
                        FAULT_MIDDLE,
                        FAULT_LAST,
                        FAULT_LAST,
                        FAULT_FIRST,
                        FAULT_FIRST,
                        FAULT_LAST
                    },
                    '{
                        FAULT_SCATTER_FEW,
                        FAULT_SCATTER_FEW,
                        FAULT_SCATTER_FEW,
                        FAULT_SCATTER_MANY,
                        FAULT_ANY,
                        FAULT_ANY,
                        FAULT_ANY
                    },
                    '{2'b10, 2'b11, 2'b01, 2'b10, 2'b11, 2'b01, 2'b10});
endtask

// SCATTER bursts and output bursts after the restart
task automatic test_fault_wr_groupby_restart();
  fault_bring_up();
  fault_write_cases("restarted group-by", FAULT_GROUP_RESTART, 3, 0,
                    '{FAULT_SCRATCH, FAULT_SCRATCH, FAULT_OUT, FAULT_OUT},
                    '{FAULT_FIRST, FAULT_LAST, FAULT_FIRST, FAULT_LAST},
                    '{FAULT_ANY, FAULT_ANY, FAULT_ANY, FAULT_ANY}, '{2'b10, 2'b01, 2'b11, 2'b10});
endtask

// ==========================================================================
// Aborts across phase boundaries
// ==========================================================================

// Phase starts of the undisturbed run whose boundaries are swept
function automatic void fault_bounds(input int kind, ref fault_phase_t phases[$], input int group,
                                     ref int bounds[$]);
  int first_spill = -1;
  int last_part = 0;
  bounds.delete();
  foreach (phases[k]) if (phases[k].spill && first_spill < 0) first_spill = k;
  foreach (phases[k]) if (phases[k].part > last_part) last_part = phases[k].part;
  case (kind)
    FAULT_SORT_MERGE: for (int k = 1; k < phases.size(); k++) bounds.push_back(k);
    default: begin
      if (group == 0) begin
        // Into HISTOGRAM and SCATTER, between SCATTER sides, into the second pass
        for (int k = 1; k < phases.size(); k++)
        if (!phases[k].spill && phases[k].mode != phases[k-1].mode) bounds.push_back(k);
        else if (!phases[k].spill && phases[k].side != phases[k-1].side) bounds.push_back(k);
        if (first_spill > 0) bounds.push_back(first_spill);
      end else begin
        // Inside the first, a middle and the last partition pair, and
        // between partitions
        int parts[3];
        parts = '{0, last_part / 2, last_part};
        foreach (parts[p])
        for (int k = first_spill + 1; k < phases.size(); k++)
        if (phases[k].spill && (phases[k].part == parts[p] || phases[k-1].part == parts[p]) &&
                (phases[k].part != phases[k-1].part || phases[k].mode != phases[k-1].mode ||
                 phases[k].side != phases[k-1].side))
          bounds.push_back(k);
      end
    end
  endcase
endfunction

function automatic string fault_phase_text(input fault_phase_t phase, input longint unsigned base);
  string spill = phase.spill ? " spill" : "";
  return $sformatf(
      "+%0d mode %0d side %0d%s part %0d",
      phase.cycle - base,
      phase.mode,
      phase.side,
      spill,
      phase.part
  );
endfunction

// One job run undisturbed, then again once for each boundary and offset
// with an abort aimed at that many cycles from the phase start. Each abort
// is followed by the ring enabled again and a job of the same family on
// it, whose output lies over the aborted job's.
task automatic fault_abort_sweep(input string tag, input int kind, input int ring, input int group);
  omq_gen_info_t   info;
  omq_gen_info_t   next;
  job_t            job;
  fault_phase_t    ref_phases[$];
  int              bounds    [$];
  int              offsets   [$];
  int              span;
  int              step;
  longint unsigned t_tail;
  longint unsigned limit;
  bit              hung;
  int unsigned     early     [$];
  int unsigned     late      [$];
  if (!$value$plusargs("SPAN=%d", span)) span = 12;
  if (!$value$plusargs("STEP=%d", step)) step = 4;
  for (int d = -span; d <= span; d += step) offsets.push_back(d);

  // Undisturbed runs. The first job after reset takes longer in places, so
  // the phases are taken from the second run.
  expect_clear();
  jobs.delete();
  err_clear();
  fault_job(kind, ring, 1'b0, info);
  fault_save_desc(info.desc_addr);
  fault_window(info.desc_addr);
  for (int run = 0; run < 2; run++) begin
    expect_clear();
    jobs.delete();
    if (run > 0) fault_copy_desc(ring);
    fault_watch();
    expect_job(ring, $sformatf("%s undisturbed run %0d: %s", tag, run, info.text), job);
    t_tail = cycle;
    u_host.write_tail(ring);
    fault_drain({tag, " undisturbed"}, 8_000_000, hung);
    limit = fault_limit(cycle - t_tail);
    void'(check_jobs({tag, " undisturbed"}));
    $display("%s: undisturbed run %0d of %0d cycles, %0d phases: %s", tag, run, cycle - t_tail,
             fault_phases.size(), info.text);
    if (hung) return;
  end
  ref_phases = fault_phases;
  foreach (ref_phases[k]) ref_phases[k].cycle -= t_tail;
  fault_bounds(kind, ref_phases, group, bounds);
  foreach (bounds[b])
    $display(
        "%s: boundary %0d at phase %0d, %s after %s",
        tag,
        b,
        bounds[b],
        fault_phase_text(
            ref_phases[bounds[b]], 0
        ),
        fault_phase_text(
            ref_phases[bounds[b]-1], 0
        )
    );
  if (bounds.size() == 0) tb_error($sformatf("%s: no phase boundary found", tag));

  foreach (bounds[b]) begin
    int k = bounds[b];
    early.push_back(0);
    late.push_back(0);
    foreach (offsets[o]) begin
      int              anchor;
      longint          gap;
      longint          target;
      longint          landing;
      longint unsigned t_anchor;
      longint unsigned t_abort;
      longint unsigned boundary;
      int unsigned     waited;
      string           text;
      text   = $sformatf("%s boundary %0d (phase %0d) offset %0d", tag, b, k, offsets[o]);

      // Aim from the latest phase start far enough ahead of the target
      anchor = k - 1;
      while (anchor >= 0 &&
             longint'(ref_phases[k].cycle - ref_phases[anchor].cycle) + offsets[o] < FAULT_LEAD + 4)
      anchor--;
      gap = anchor >= 0 ? longint'(ref_phases[k].cycle - ref_phases[anchor].cycle) :
                          longint'(ref_phases[k].cycle);

      expect_clear();
      jobs.delete();
      fault_copy_desc(ring);
      part_post_fault(ring, info, OMQ_ST_ABORTED, text);
      fault_watch();
      t_anchor = cycle;
      u_host.write_tail(ring);
      waited = 0;
      if (anchor >= 0) begin
        while (fault_phases.size() <= anchor && waited < limit) begin
          @(posedge clk);
          waited++;
        end
        if (fault_phases.size() > anchor) t_anchor = fault_phases[anchor].cycle;
      end
      target = longint'(t_anchor) + gap + offsets[o] - FAULT_LEAD;
      while (longint'(cycle) < target) @(posedge clk);
      u_host.ring_abort(ring);
      t_abort = part_lite_w;
      fault_drain(text, limit, hung);

      // Landing from the phase start of this run
      boundary = fault_phases.size() > k ? fault_phases[k].cycle : t_anchor + gap;
      landing  = longint'(t_abort) - longint'(boundary);
      if (landing < 0) early[b]++;
      else late[b]++;
      $display(
          "%s: abort written %0d cycles from the phase start, %0d phases started, status 0x%02h",
          text, landing, fault_phases.size(), hung || jobs.size() == 0 ? 8'hFF : part_status_seen(
          jobs[0]));
      if (!hung) void'(check_jobs(text));

      // Next job on the same ring over the aborted job's output
      expect_clear();
      jobs.delete();
      u_host.ring_ctrl(ring, 0, 1'b1);
      fault_job(kind, ring, 1'b1, next);
      omq_gen_set_job(tb_mem, next, OMQ_HDR_OUT_ADDR, 8, info.out_addr);
      next.out_addr = info.out_addr;
      post_job(ring, next);
      fault_drain({text, ", job after it"}, limit, hung);
      void'(check_jobs({text, ", job after it"}));
      if (!hung && record_events.size() != 1)
        tb_error($sformatf(
                 "%s: %0d records after the aborted job, expected 1", text, record_events.size()));
    end
  end
  fault_watching = 1'b0;

  foreach (bounds[b]) begin
    $display("%s: boundary %0d, %0d aborts before the phase start and %0d at or after it", tag, b,
             early[b], late[b]);
    if (early[b] == 0 || late[b] == 0)
      tb_error($sformatf("%s: the sweep missed one side of boundary %0d", tag, b));
  end
endtask

task automatic test_fault_abort_join_part(input int group);
  fault_bring_up();
  fault_abort_sweep($sformatf("partitioned join abort %0d", group), FAULT_JOIN_PART_WIDE, 1, group);
endtask

task automatic test_fault_abort_groupby_restart(input int group);
  fault_bring_up();
  fault_abort_sweep($sformatf("restarted group-by abort %0d", group), FAULT_GROUP_RESTART, 2,
                    group);
endtask

task automatic test_fault_abort_sort_merge();
  fault_bring_up();
  fault_abort_sweep("sort merge abort", FAULT_SORT_MERGE, 3, 0);
endtask

// ==========================================================================
// Test selection
// ==========================================================================

function automatic bit fault_test_known(input string name);
  case (name)
    "fault_wr_filter", "fault_wr_join", "fault_wr_groupby", "fault_wr_sort",
    "fault_wr_join_part", "fault_wr_groupby_restart", "fault_abort_join_part",
    "fault_abort_join_pairs", "fault_abort_groupby_restart", "fault_abort_groupby_pairs",
    "fault_abort_sort_merge":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic test_fault_named(input string name);
  case (name)
    "fault_wr_filter":             test_fault_wr_filter();
    "fault_wr_join":               test_fault_wr_join();
    "fault_wr_groupby":            test_fault_wr_groupby();
    "fault_wr_sort":               test_fault_wr_sort();
    "fault_wr_join_part":          test_fault_wr_join_part();
    "fault_wr_groupby_restart":    test_fault_wr_groupby_restart();
    "fault_abort_join_part":       test_fault_abort_join_part(0);
    "fault_abort_join_pairs":      test_fault_abort_join_part(1);
    "fault_abort_groupby_restart": test_fault_abort_groupby_restart(0);
    "fault_abort_groupby_pairs":   test_fault_abort_groupby_restart(1);
    "fault_abort_sort_merge":      test_fault_abort_sort_merge();
    default:                       tb_error({"unknown test ", name});
  endcase
endtask
