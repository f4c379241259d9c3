// ============================================================================
// tb_top_jobstart_tests.svh : record and ring fields across back-to-back jobs
// ============================================================================

// ==========================================================================
// Monitors
// ==========================================================================

localparam int unsigned JS_FILTER = 0;
localparam int unsigned JS_GROUPBY = 1;
localparam int unsigned JS_SORT = 2;
localparam int unsigned JS_JOIN = 3;

// Longest gap from the first job's record B to the second descriptor AR
localparam longint unsigned JS_GAP_LIMIT = 64;

// Cycle offsets that the CTRL reads must cover: 1 to 24 after the first
// record's B, and -12 to 4 from the second descriptor AR
localparam int JS_FIRST_SPAN = 24;
localparam int JS_SECOND_SPAN = 17;

typedef struct {
  longint unsigned ar_cycle;
  longint unsigned r_cycle;
  bit [11:0]       addr;
  bit [31:0]       data;
} js_read_t;

bit                     js_watch;
longint unsigned        js_ar_cycle      [$];
longint unsigned        js_ar_addr       [$];
js_read_t               js_reads         [$];
longint unsigned        js_lite_cycle;
bit              [11:0] js_lite_addr;
longint unsigned        js_lite_aw_cycle;
longint unsigned        js_lite_w_cycle;
bit                     js_poll_stop;

// AXI4 read addresses, AXI4-Lite reads with the cycles of their AR and R,
// and the cycles of the last AXI4-Lite AW and W
always @(posedge clk) begin
  if (bfm_rst_n && js_watch) begin
    if (m_axi_arvalid && m_axi_arready) begin
      js_ar_cycle.push_back(cycle);
      js_ar_addr.push_back(m_axi_araddr);
    end
    if (s_axil_arvalid && s_axil_arready) begin
      js_lite_cycle = cycle;
      js_lite_addr  = s_axil_araddr;
    end
    if (s_axil_awvalid && s_axil_awready) js_lite_aw_cycle = cycle;
    if (s_axil_wvalid && s_axil_wready) js_lite_w_cycle = cycle;
    if (s_axil_rvalid && s_axil_rready)
      js_reads.push_back('{js_lite_cycle, cycle, js_lite_addr, s_axil_rdata});
  end
end

function automatic void js_arm();
  js_watch = 1'b1;
  js_ar_cycle.delete();
  js_ar_addr.delete();
  js_reads.delete();
endfunction

// Cycle of the first AR into [base, base + bytes), zero when none
function automatic longint unsigned js_first_ar(input longint unsigned base,
                                                input longint unsigned bytes);
  foreach (js_ar_addr[i])
  if (js_ar_addr[i] >= base && js_ar_addr[i] < base + bytes) return js_ar_cycle[i];
  return 0;
endfunction

// Record write of one ring slot, index -1 when none was issued
function automatic int js_record(input int ring, input int unsigned slot);
  foreach (record_events[i])
  if (record_events[i].ring == ring && record_events[i].slot == slot) return i;
  return -1;
endfunction

// ==========================================================================
// Common sequences
// ==========================================================================

task automatic js_bring_up();
  max_cycles = 20_000_000;
  bring_up(4);
  knobs_default();
  model_caps          = CAPS;
  check_reads_drained = 1'b1;
  u_host.max_delay    = 0;
  u_mem.rd_latency    = 40;
  u_mem.wr_latency    = 10;
  expect_clear();
  mem_clear_data();
  jobs.delete();
  err_clear();
endtask

task automatic js_case_begin();
  expect_clear();
  mem_clear_data();
  jobs.delete();
  err_clear();
  clear_done();
  js_arm();
endtask

// Ring set up afresh with HEAD and TAIL at head modulo the ring size, enabled
task automatic js_ring_reset(input int ring, input int unsigned head);
  u_host.ring_ctrl(ring, 0, 1'b0);
  u_host.ring_setup(ring, ring_base_addr(ring), 4, ring_cmpl_addr(ring), 0, head % 16);
endtask

// Slot of the next job of a ring, taken without the model
function automatic void js_take(input int ring, input string text, output job_t job);
  job.ring               = ring;
  job.index              = u_host.ring_tail[ring];
  job.slot               = u_host.ring_slot(ring, job.index);
  job.desc_addr          = u_host.desc_addr(ring, job.index);
  job.status             = OMQ_ST_OK;
  job.rows_out           = 0;
  job.text               = text;
  u_host.ring_tail[ring] = (u_host.ring_tail[ring] + 1) & 16'hffff;
endfunction

// Record with a given status and no output, the output regions undefined.
// With desc_read clear, OPCODE and USER_TAG are zero.
function automatic void js_expect_fault(inout job_t job, input byte unsigned status,
                                        input bit desc_read);
  job.status   = status;
  job.rows_out = 0;
  omq_ref_out_regions(tb_mem, job.desc_addr, dontcare);
  omq_ref_record(tb_mem, job.desc_addr, job.ring, job.slot, u_host.ring_cmpl[job.ring], status, 0,
                 desc_read, exp_data, exp_mask);
  jobs.push_back(job);
endfunction

// Inner join of int64 keys, about two thirds of the probe rows matching
task automatic js_join(input int ring, input int unsigned builds, input int unsigned probes,
                       output omq_gen_info_t info);
  longint unsigned keys [ $];
  bit              taken[longint unsigned];
  longint unsigned build[];
  longint unsigned probe[];
  distinct_keys(builds, keys, taken);
  build = new[builds];
  probe = new[probes];
  foreach (build[i]) build[i] = keys[i];
  foreach (probe[i]) probe[i] = i < builds && i % 3 != 2 ? keys[i] : fresh_key(taken);
  probe.shuffle();
  omq_gen_join_int64(tb_mem, used, knobs, next_desc(ring), OMQ_JOIN_INNER, build, probe, info);
endtask

// Clean job of one kind at the tail of a ring. A FILTER selects about 60
// percent of its rows, a GROUPBY has one group for every six rows and a
// JOIN builds 2 to 8 keys for rows probe rows.
task automatic js_build(input int ring, input int unsigned kind, input int unsigned rows,
                        output omq_gen_info_t info);
  omq_gen_knobs_t     steered;
  omq_gen_grp_spec_t  grp;
  omq_gen_sort_spec_t srt;
  case (kind)
    JS_FILTER: begin
      steered         = knobs;
      steered.sel_pct = rows == 0 ? -1 : 60;
      omq_gen_uniform(tb_mem, used, steered, next_desc(ring), rows, 2, OMQ_TYPE_INT32, 1'b0, 1'b1,
                      info);
    end
    JS_GROUPBY: begin
      omq_gen_grp_plain_spec(rows, 1, OMQ_TYPE_INT64, rows < 6 ? 1 : rows / 6, grp);
      grp_aggs(grp);
      omq_gen_grp_job(tb_mem, used, knobs, next_desc(ring), grp, info);
    end
    JS_SORT: begin
      omq_gen_sort_plain_spec(rows, 1, OMQ_TYPE_INT64, srt);
      srt_orders(srt);
      omq_gen_sort_job(tb_mem, used, knobs, next_desc(ring), srt, info);
    end
    default: js_join(ring, rows == 0 ? 0 : 2 + rows % 7, rows, info);
  endcase
endtask

// First job of a pair, which must complete OK with rows in and out
task automatic js_first(input string tag, input int ring, input int unsigned kind,
                        output job_t job);
  omq_gen_info_t info;
  js_build(ring, kind, kind == JS_JOIN ? omq_gen_range(10, 12) : omq_gen_range(40, 60), info);
  expect_job(ring, {tag, " first job: ", info.text}, job);
  if (job.status != OMQ_ST_OK || job.rows_out == 0)
    tb_error($sformatf(
             "%s: the model gives the first job status %02h and %0d rows out",
             tag,
             job.status,
             job.rows_out
             ));
endtask

// Second job from the model, at the tail of its ring
task automatic js_second(input string tag, input int ring, input omq_gen_info_t info,
                         output job_t job);
  expect_job(ring, {tag, " second job: ", info.text}, job);
endtask

// One TAIL write for both jobs on one ring. On two rings, the second
// ring's TAIL is written once the first job has issued its descriptor read,
// so that the arbiter finds the second job waiting when the first ends.
task automatic js_launch(input string tag, input job_t first, input int ring);
  longint unsigned start;
  u_host.write_tail(first.ring);
  if (ring == first.ring) return;
  start = cycle;
  while (js_first_ar(first.desc_addr, 64) == 0 && cycle - start < 20_000) @(posedge clk);
  if (js_first_ar(first.desc_addr, 64) == 0)
    tb_error($sformatf("%s: no descriptor read of the first job", tag));
  u_host.write_tail(ring);
endtask

// Wait until a record write has its B, or limit cycles
task automatic js_wait_record(input int ring, input int unsigned slot, input longint unsigned limit,
                              output bit found);
  longint unsigned start;
  int              idx;
  start = cycle;
  found = 1'b0;
  while (!found && cycle - start < limit) begin
    @(posedge clk);
    idx   = js_record(ring, slot);
    found = idx >= 0 && record_events[idx].b_cycle != 0;
  end
endtask

// Wait until a record AW is taken, or limit cycles. at is zero when none.
task automatic js_wait_aw(input int ring, input int unsigned slot, input longint unsigned limit,
                          output longint unsigned at);
  longint unsigned start;
  int              idx;
  start = cycle;
  at    = 0;
  while (at == 0 && cycle - start < limit) begin
    @(posedge clk);
    idx = js_record(ring, slot);
    if (idx >= 0) at = record_events[idx].aw_cycle;
  end
endtask

// Wait until an AR into [base, base + bytes), or limit cycles. at is zero
// when none.
task automatic js_wait_ar(input longint unsigned base, input longint unsigned bytes,
                          input longint unsigned limit, output longint unsigned at);
  longint unsigned start;
  start = cycle;
  at    = js_first_ar(base, bytes);
  while (at == 0 && cycle - start < limit) begin
    @(posedge clk);
    at = js_first_ar(base, bytes);
  end
endtask

// The second descriptor must be read soon after the first record's B
function automatic void js_check_gap(input string tag, input job_t first, input job_t second);
  int              idx;
  longint unsigned desc_ar;
  idx     = js_record(first.ring, first.slot);
  desc_ar = js_first_ar(second.desc_addr, 64);
  if (idx < 0 || record_events[idx].b_cycle == 0) begin
    tb_error($sformatf("%s: no record B of the first job", tag));
    return;
  end
  if (desc_ar == 0) begin
    tb_error($sformatf("%s: no descriptor read of the second job", tag));
    return;
  end
  if (desc_ar < record_events[idx].b_cycle || desc_ar > record_events[idx].b_cycle + JS_GAP_LIMIT)
    tb_error($sformatf(
             "%s: second descriptor AR at cycle %0d, first record B at %0d, not back to back",
             tag,
             desc_ar,
             record_events[idx].b_cycle
             ));
endfunction

task automatic js_reg(input string tag, input int ring, input bit [11:0] offset,
                      input bit [31:0] expected, input bit [31:0] mask, input string name);
  bit [31:0] data;
  u_host.read32(ring < 0 ? offset : u_host.ring_reg(ring, offset), data);
  if ((data & mask) != (expected & mask))
    tb_error($sformatf(
             "%s: %s read 0x%08h, expected 0x%08h (mask 0x%08h)",
             tag,
             ring < 0 ? name : $sformatf(
                 "ring %0d %s", ring, name
             ),
             data,
             expected,
             mask
             ));
endtask

function automatic bit [15:0] js_head(input int ring);
  return 16'(u_host.ring_tail[ring] & ((1 << u_host.ring_log2[ring]) - 1));
endfunction

// Rings of a pair with every record written: HEAD past every job, DONE of
// both rings, ERR clear, ENABLE set and ACTIVE clear
task automatic js_check_rings(input string tag, input int first_ring, input int ring);
  js_reg(tag, -1, OMQ_REG_INT_STATUS, (32'h1 << first_ring) | (32'h1 << ring), 32'hff,
         "INT_STATUS");
  for (int r = 0; r < 4; r++) begin
    if (r != first_ring && r != ring) continue;
    js_reg(tag, r, OMQ_RING_HEAD, 32'(js_head(r)), 32'hffff_ffff, "HEAD");
    js_reg(tag, r, OMQ_RING_ERR, 32'h0, 32'hffff_ffff, "ERR");
    js_reg(tag, r, OMQ_RING_CTRL, 32'h1, 32'h11, "CTRL");
  end
endtask

// Both jobs must leave their records, the second one back to back
task automatic js_finish(input string tag, input job_t first, input job_t second);
  wait_drain(200_000);
  js_check_gap(tag, first, second);
  void'(check_jobs(tag));
  js_check_rings(tag, first.ring, second.ring);
endtask

// Ring of the second job: the same ring on even cases, another on odd ones
function automatic int js_other(input int ring, input int unsigned n);
  return n % 2 == 0 ? ring : (ring + 1 + n % 3) % 4;
endfunction

// ==========================================================================
// Descriptor read error
// ==========================================================================

// The second descriptor answers SLVERR or DECERR on both beats, the first
// or the second. Its record carries OPCODE and USER_TAG zero (Interface
// Specification, section 4), the ring of the job, READ_SLVERR or
// READ_DECERR and no rows.
task automatic test_jobstart_desc_error();
  string parts[] = '{"whole descriptor", "bytes 0 to 31", "bytes 32 to 63"};
  js_bring_up();
  for (int unsigned n = 0; n < 12; n++) begin
    int                  first_ring = n % 4;
    int                  ring = js_other(first_ring, n);
    int unsigned         kind = n % 4;
    int unsigned         part = n % 3;
    bit            [1:0] resp = (n / 2) % 2 ? 2'b11 : 2'b10;
    job_t                first;
    job_t                second;
    omq_gen_info_t       info;
    string               tag;
    tag = $sformatf("desc error %0d (%s, RRESP %02b, rings %0d and %0d)", n, parts[part], resp,
                    first_ring, ring);
    js_case_begin();
    js_first(tag, first_ring, kind, first);
    js_build(ring, (kind + 1) % 4, omq_gen_range(10, 30), info);
    js_take(ring, {tag, " second job: ", info.text}, second);
    case (part)
      0:       err_add(second.desc_addr, 64, resp, 1'b0);
      1:       err_add(second.desc_addr, 32, resp, 1'b0);
      default: err_add(second.desc_addr + 32, 32, resp, 1'b0);
    endcase
    js_expect_fault(second, omq_ref_read_status(resp), 1'b0);
    js_launch(tag, first, ring);
    js_finish(tag, first, second);
  end
endtask

// ==========================================================================
// Malformed second job
// ==========================================================================

// BAD_OPCODE with opcodes 0, 5 and above. The record carries the
// descriptor's own OPCODE and USER_TAG.
task automatic test_jobstart_bad_opcode();
  byte unsigned opcodes[] = '{8'h00, 8'h05, 8'h80, 8'hff, 8'h07, 8'h41, 8'h00, 8'hc3};
  js_bring_up();
  foreach (opcodes[n]) begin
    int            first_ring = (n + 1) % 4;
    int            ring = js_other(first_ring, n);
    job_t          first;
    job_t          second;
    omq_gen_info_t info;
    string         tag;
    tag = $sformatf("bad opcode %0d (OPCODE 0x%02h, rings %0d and %0d)", n, opcodes[n], first_ring,
                    ring);
    js_case_begin();
    js_first(tag, first_ring, n % 4, first);
    omq_gen_bad_opcode(tb_mem, used, knobs, next_desc(ring), info);
    omq_gen_set_desc(tb_mem, info, OMQ_DESC_OPCODE, 1, opcodes[n]);
    js_second(tag, ring, info, second);
    if (second.status != OMQ_ST_BAD_OPCODE)
      tb_error($sformatf("%s: the model gives status %02h", tag, second.status));
    js_launch(tag, first, ring);
    js_finish(tag, first, second);
  end
endtask

// BAD_JOB found in the descriptor and in the job block, the validation
// codes from TOO_MANY_COLS to SUM_ON_DOUBLE, and CAPACITY on a FILTER of
// up to 60 rows, each after a clean job of another opcode
task automatic test_jobstart_bad_job();
  int unsigned firsts[] = '{
      JS_GROUPBY,
      JS_SORT,
      JS_JOIN,
      JS_GROUPBY,
      JS_SORT,
      JS_FILTER,
      JS_SORT,
      JS_GROUPBY,
      JS_FILTER,
      JS_JOIN,
      JS_SORT,
      JS_GROUPBY
  };
  js_bring_up();
  foreach (firsts[n]) begin
    int            first_ring = n % 4;
    int            ring = js_other(first_ring, n);
    job_t          first;
    job_t          second;
    omq_gen_info_t info;
    string         tag;
    tag = $sformatf("bad job %0d (rings %0d and %0d)", n, first_ring, ring);
    js_case_begin();
    js_first(tag, first_ring, firsts[n], first);
    case (n)
      0:       omq_gen_bad_block(tb_mem, used, knobs, next_desc(ring), 0, info);
      1:       omq_gen_bad_block(tb_mem, used, knobs, next_desc(ring), 3, info);
      2:       omq_gen_bad_block(tb_mem, used, knobs, next_desc(ring), 4, info);
      3:       omq_gen_too_many_cols(tb_mem, used, knobs, next_desc(ring), info);
      4:       omq_gen_too_many_leaves(tb_mem, used, knobs, next_desc(ring), info);
      5:       omq_gen_key_wide(tb_mem, used, knobs, next_desc(ring), 0, info);
      6:       omq_gen_key_wide(tb_mem, used, knobs, next_desc(ring), 1, info);
      7:       omq_gen_sort_key_wide(tb_mem, used, knobs, next_desc(ring), info);
      8:       omq_gen_sum_on_double(tb_mem, used, knobs, next_desc(ring), info);
      9:       omq_gen_bad_field(tb_mem, used, knobs, next_desc(ring), $urandom_range(15), info);
      10: begin
        omq_gen_spec_t spec;
        omq_gen_plain_spec(omq_gen_range(20, 60), 2, OMQ_TYPE_INT32, 1'b1, 1'b1, spec);
        spec.nleaves  = 0;
        spec.cap_mode = OMQ_CAP_SMALL;
        omq_gen_build(tb_mem, used, knobs, next_desc(ring), spec, info);
        info.intended = OMQ_ST_CAPACITY;
      end
      default: omq_gen_join_bad(tb_mem, used, knobs, next_desc(ring), 2, info);
    endcase
    js_second(tag, ring, info, second);
    if (second.status == OMQ_ST_OK || second.status != info.intended)
      tb_error($sformatf(
               "%s: the model gives status %02h, the generator aimed at %02h",
               tag,
               second.status,
               info.intended
               ));
    js_launch(tag, first, ring);
    js_finish(tag, first, second);
  end
endtask

// ==========================================================================
// Abort during the second fetch
// ==========================================================================

// The second job's ring is aborted as soon as its descriptor read or its
// job block read is issued on AR, so that the abort arrives while the read
// is in flight. The ABORTED record carries the job's OPCODE and USER_TAG
// (Interface Specification, section 3.3). The ring's ENABLE is cleared and
// HEAD moves past the job.
task automatic test_jobstart_abort_fetch();
  js_bring_up();
  for (int unsigned n = 0; n < 8; n++) begin
    int              first_ring = (n + 2) % 4;
    int              ring = js_other(first_ring, n);
    int unsigned     kind = n % 4;
    bit              block = n / 4;
    job_t            first;
    job_t            second;
    omq_gen_info_t   info;
    longint unsigned at;
    longint unsigned done;
    bit              found;
    string           tag;
    tag = $sformatf(
        "abort fetch %0d (%s read, rings %0d and %0d)",
        n,
        block ? "job block" : "descriptor",
        first_ring,
        ring
    );
    js_case_begin();
    js_first(tag, first_ring, kind, first);
    js_build(ring, (kind + 3) % 4, omq_gen_range(10, 30), info);
    js_take(ring, {tag, " second job: ", info.text}, second);
    js_expect_fault(second, OMQ_ST_ABORTED, 1'b1);
    js_launch(tag, first, ring);

    if (block) js_wait_ar(info.job_addr, info.job_len, 20_000, at);
    else js_wait_ar(second.desc_addr, 64, 20_000, at);
    if (at == 0) begin
      tb_error($sformatf("%s: the read to abort in was never issued", tag));
      continue;
    end
    u_host.ring_abort(ring);
    done = cycle;
    if (done >= at + u_mem.rd_latency - 1)
      tb_error($sformatf(
               "%s: abort done at cycle %0d, after the read of cycle %0d returned", tag, done, at));

    js_wait_record(ring, second.slot, 20_000, found);
    if (!found) tb_error($sformatf("%s: no record of the aborted job", tag));
    u_host.wait_cycles(20);
    js_check_gap(tag, first, second);
    void'(check_jobs(tag));
    js_reg(tag, -1, OMQ_REG_INT_STATUS, (32'h1 << first_ring) | (32'h1 << ring), 32'hff,
           "INT_STATUS");
    js_reg(tag, ring, OMQ_RING_CTRL, 32'h0, 32'h11, "CTRL");
    js_reg(tag, ring, OMQ_RING_HEAD, 32'(js_head(ring)), 32'hffff_ffff, "HEAD");
    js_reg(tag, ring, OMQ_RING_ERR, 32'h0, 32'hffff_ffff, "ERR");
    if (ring != first_ring) begin
      js_reg(tag, first_ring, OMQ_RING_CTRL, 32'h1, 32'h11, "CTRL");
      js_reg(tag, first_ring, OMQ_RING_HEAD, 32'(js_head(first_ring)), 32'hffff_ffff, "HEAD");
    end
    u_host.ring_ctrl(ring, 0, 1'b1);
  end
endtask

// ==========================================================================
// Rows of the second job
// ==========================================================================

// ROWS_IN of a record: ROWS_A, plus ROWS_B for JOIN
function automatic longint unsigned js_rows_in(input job_t job);
  longint unsigned rows;
  rows = omq_mem_rd(tb_mem, job.desc_addr + OMQ_DESC_ROWS_A, 4);
  if (omq_mem_rd(tb_mem, job.desc_addr + OMQ_DESC_OPCODE, 1) == OMQ_OP_JOIN)
    rows += omq_mem_rd(tb_mem, job.desc_addr + OMQ_DESC_ROWS_B, 4);
  return rows;
endfunction

// Clean second jobs with fewer rows than the first, no rows, no row
// selected and TOPN, across opcodes. Both ROWS_IN and ROWS_OUT of each
// second job differ from the first job's, so that a value of the first job
// would show. After a JOIN, whose ROWS_IN adds ROWS_B, the second job's
// ROWS_IN is its ROWS_A alone.
task automatic test_jobstart_rows();
  int unsigned firsts[] = '{
      JS_FILTER,
      JS_GROUPBY,
      JS_SORT,
      JS_JOIN,
      JS_FILTER,
      JS_SORT,
      JS_GROUPBY,
      JS_JOIN,
      JS_FILTER,
      JS_SORT
  };
  js_bring_up();
  foreach (firsts[n]) begin
    int                 first_ring = (n + 3) % 4;
    int                 ring = js_other(first_ring, n);
    job_t               first;
    job_t               second;
    omq_gen_info_t      info;
    omq_gen_sort_spec_t srt;
    string              tag;
    tag = $sformatf("rows %0d (rings %0d and %0d)", n, first_ring, ring);
    js_case_begin();
    js_first(tag, first_ring, firsts[n], first);
    case (n)
      0: js_build(ring, JS_FILTER, 7, info);
      1: js_build(ring, JS_GROUPBY, 10, info);
      2: js_build(ring, JS_SORT, 5, info);
      3: js_build(ring, JS_FILTER, 20, info);
      4: js_build(ring, JS_SORT, 0, info);
      5: js_build(ring, JS_GROUPBY, 0, info);
      6: js_build(ring, JS_FILTER, 0, info);
      7: js_join(ring, 0, 3, info);
      8: begin
        omq_gen_single_leaf(tb_mem, used, knobs, next_desc(ring), 30, OMQ_TYPE_INT32, 1'b0,
                            OMQ_CMP_IS_NULL, 0, 0, info);
      end
      default: begin
        omq_gen_sort_plain_spec(33, 1, OMQ_TYPE_INT64, srt);
        srt.topn = 3;
        omq_gen_sort_job(tb_mem, used, knobs, next_desc(ring), srt, info);
      end
    endcase
    js_second(tag, ring, info, second);
    if (second.status != OMQ_ST_OK || second.rows_out == first.rows_out || js_rows_in(
            second
        ) == js_rows_in(
            first
        ))
      tb_error($sformatf(
               "%s: the model gives the second job status %02h, %0d rows in and %0d out, the first %0d and %0d",
               tag,
               second.status,
               js_rows_in(
                   second
               ),
               second.rows_out,
               js_rows_in(
                   first
               ),
               first.rows_out
               ));
    js_launch(tag, first, ring);
    js_finish(tag, first, second);
  end
endtask

// ==========================================================================
// Failed record write
// ==========================================================================

// A B response of SLVERR, DECERR or EXOKAY on the second record (cases 0
// to 5), on the first with the second job on another ring (6), and on both
// on two rings (7). The rings start at distinct HEAD values, so that every
// job has its own index. ERR of a ring holds VALID, the code and the index
// of its own failed job (Interface Specification, section 3.4), HEAD stays
// at that index, ENABLE is cleared and only that ring's ERR bit is set.
// Record write of a job answered with resp, its bytes left undefined
function automatic void js_fail_record(input job_t job, input bit [1:0] resp);
  longint unsigned record_addr;
  record_addr = u_host.ring_cmpl[job.ring] + 32 * job.slot;
  err_add(record_addr, 32, resp, 1'b1);
  exp_data.delete(record_addr >> 5);
  exp_mask.delete(record_addr >> 5);
  dontcare.push_back('{record_addr, 32});
endfunction

// Ring of a failed record write: ERR loaded, HEAD at the index, ENABLE clear
task automatic js_check_failed(input string tag, input job_t job, input bit [1:0] resp);
  bit [7:0] code;
  code = resp == 2'b11 ? OMQ_ST_WRITE_DECERR : OMQ_ST_WRITE_SLVERR;
  js_reg(tag, job.ring, OMQ_RING_ERR, {1'b1, 7'd0, code, 16'(job.slot)}, 32'hffff_ffff, "ERR");
  js_reg(tag, job.ring, OMQ_RING_HEAD, 32'(job.slot), 32'hffff_ffff, "HEAD");
  js_reg(tag, job.ring, OMQ_RING_CTRL, 32'h0, 32'h11, "CTRL");
endtask

// Ring whose last record was written: ERR clear, HEAD past it, ENABLE set
task automatic js_check_done(input string tag, input int ring);
  js_reg(tag, ring, OMQ_RING_ERR, 32'h0, 32'hffff_ffff, "ERR");
  js_reg(tag, ring, OMQ_RING_HEAD, 32'(js_head(ring)), 32'hffff_ffff, "HEAD");
  js_reg(tag, ring, OMQ_RING_CTRL, 32'h1, 32'h11, "CTRL");
endtask

task automatic test_jobstart_cmpl_error();
  bit [1:0] resps[] = '{2'b10, 2'b11, 2'b01};
  js_bring_up();
  for (int unsigned n = 0; n < 8; n++) begin
    int                  first_ring = n % 4;
    int                  ring = n < 6 ? js_other(first_ring, n) : (first_ring + 2) % 4;
    bit            [1:0] first_resp = n == 7 ? 2'b11 : resps[n%3];
    bit            [1:0] second_resp = n == 7 ? 2'b10 : resps[n%3];
    bit                  first_fails = n >= 6;
    bit                  second_fails = n != 6;
    job_t                first;
    job_t                second;
    omq_gen_info_t       info;
    bit            [7:0] int_status;
    bit                  found;
    string               tag;
    if (n == 6) tag = $sformatf("BRESP %02b on the first record", first_resp);
    else if (n == 7) tag = "BRESP 11 on the first record and 10 on the second";
    else tag = $sformatf("BRESP %02b on the second record", second_resp);
    tag = $sformatf("record error %0d (%s, rings %0d and %0d)", n, tag, first_ring, ring);
    for (int r = 0; r < 4; r++) begin
      u_host.write32(u_host.ring_reg(r, OMQ_RING_ERR), 32'h8000_0000);
      js_ring_reset(r, 3 + 5 * r + n);
    end
    js_case_begin();
    js_first(tag, first_ring, (n + 1) % 4, first);
    js_build(ring, (n + 2) % 4, omq_gen_range(10, 30), info);
    js_second(tag, ring, info, second);
    if (second.status != OMQ_ST_OK)
      tb_error($sformatf("%s: the model gives the second job status %02h", tag, second.status));
    if (first_fails) js_fail_record(first, first_resp);
    if (second_fails) js_fail_record(second, second_resp);
    js_launch(tag, first, ring);

    js_wait_record(ring, second.slot, 200_000, found);
    if (!found) tb_error($sformatf("%s: no record write of the second job", tag));
    u_host.wait_cycles(20);
    js_check_gap(tag, first, second);
    void'(check_jobs(tag));

    // Registers of both rings
    int_status = first_fails ? 8'h10 << first_ring : 8'h1 << first_ring;
    int_status |= second_fails ? 8'h10 << ring : 8'h1 << ring;
    js_reg(tag, -1, OMQ_REG_INT_STATUS, 32'(int_status), 32'hff, "INT_STATUS");
    if (second_fails) js_check_failed(tag, second, second_resp);
    else js_check_done(tag, ring);
    if (ring != first_ring) begin
      if (first_fails) js_check_failed(tag, first, first_resp);
      else js_check_done(tag, first_ring);
    end
    err_clear();
  end
  for (int r = 0; r < 4; r++) u_host.write32(u_host.ring_reg(r, OMQ_RING_ERR), 32'h8000_0000);
  clear_done();
endtask

// ==========================================================================
// CTRL.ACTIVE across the boundary
// ==========================================================================

// The first job runs on one ring and the second on another. CTRL of one of
// the two rings is read back to back, each read presented as soon as the
// previous one has completed, from the first descriptor read until 30
// cycles after the second record's B. The first ring's ACTIVE must be clear
// in every read taken more than four cycles after its record's B (Interface
// Specification, section 3.2) and set in every read taken inside its job.
// The second ring's ACTIVE must be clear up to the first record's B, set
// from the second descriptor read to its record's AW, and clear again four
// cycles after that record's B. The second job is a FILTER, a GROUPBY, a
// SORT or a BAD_OPCODE job, which ends right after its descriptor read.
// Polling stops at the first record's AW and starts again 6 to 13 cycles
// after it, so that over the 16 cases the reads of each ring fall on every
// cycle offset from 1 to 24 after the first record's B, and from -12 to 4
// around the second descriptor AR. The test fails if any offset is missed.
task automatic test_jobstart_active();
  int unsigned in_gap = 0;
  bit          first_seen [ JS_FIRST_SPAN];
  bit          second_seen[JS_SECOND_SPAN];
  foreach (first_seen[o]) first_seen[o] = 1'b0;
  foreach (second_seen[o]) second_seen[o] = 1'b0;
  js_bring_up();
  for (int unsigned n = 0; n < 16; n++) begin
    int              first_ring = n % 4;
    int              ring = (first_ring + 1 + (n / 4) % 3) % 4;
    int              polled = n % 2 ? ring : first_ring;
    int unsigned     kind = (n / 2) % 4;
    job_t            first;
    job_t            second;
    omq_gen_info_t   info;
    longint unsigned first_desc;
    longint unsigned first_aw;
    longint unsigned first_b;
    longint unsigned second_desc;
    longint unsigned second_aw;
    longint unsigned second_b;
    int              idx;
    int unsigned     samples = 0;
    int unsigned     window = 0;
    string           tag;
    tag = $sformatf("active %0d (rings %0d and %0d, CTRL of ring %0d polled)", n, first_ring, ring,
                    polled);
    js_case_begin();
    js_first(tag, first_ring, (kind + 1) % 4, first);
    if (kind == 3) begin
      omq_gen_bad_opcode(tb_mem, used, knobs, next_desc(ring), info);
      omq_gen_set_desc(tb_mem, info, OMQ_DESC_OPCODE, 1, 8'h40 + n);
    end else js_build(ring, kind, omq_gen_range(10, 30), info);
    js_second(tag, ring, info, second);

    // Poll from the first descriptor read to the end of the second job
    js_poll_stop = 1'b0;
    u_host.write_tail(first_ring);
    js_wait_ar(first.desc_addr, 64, 20_000, first_desc);
    fork
      begin
        bit              [31:0] data;
        bit                     paused = 1'b0;
        longint unsigned        resume;
        while (!js_poll_stop) begin
          if (!paused && js_record(first_ring, first.slot) >= 0) begin
            paused = 1'b1;
            resume = record_events[js_record(first_ring, first.slot)].aw_cycle + 6 + (n / 2) % 8;
            while (cycle < resume) @(posedge clk);
          end
          u_host.read32(u_host.ring_reg(polled, OMQ_RING_CTRL), data);
        end
      end
      begin
        bit found;
        u_host.write_tail(ring);
        js_wait_record(ring, second.slot, 200_000, found);
        if (!found) tb_error($sformatf("%s: no record of the second job", tag));
        u_host.wait_cycles(30);
        js_poll_stop = 1'b1;
      end
    join
    wait_drain(200_000);
    js_check_gap(tag, first, second);
    void'(check_jobs(tag));
    js_check_rings(tag, first_ring, ring);

    // Event cycles
    idx = js_record(first_ring, first.slot);
    if (idx < 0 || record_events[idx].b_cycle == 0) continue;
    first_aw = record_events[idx].aw_cycle;
    first_b  = record_events[idx].b_cycle;
    idx      = js_record(ring, second.slot);
    if (idx < 0 || record_events[idx].b_cycle == 0) continue;
    second_aw   = record_events[idx].aw_cycle;
    second_b    = record_events[idx].b_cycle;
    second_desc = js_first_ar(second.desc_addr, 64);

    // Every read of the polled CTRL
    foreach (js_reads[i]) begin
      js_read_t rd;
      bit       active;
      rd = js_reads[i];
      if (rd.addr != u_host.ring_reg(polled, OMQ_RING_CTRL)) continue;
      samples++;
      active = rd.data[OMQ_RCTRL_ACTIVE];
      if (rd.data[3:0] != 4'h1)
        tb_error($sformatf(
                 "%s: CTRL read 0x%08h at cycle %0d, ENABLE and PRIORITY changed",
                 tag,
                 rd.data,
                 rd.ar_cycle
                 ));
      if (rd.ar_cycle > first_b && rd.ar_cycle <= second_desc + 16) window++;
      if (polled == first_ring && rd.ar_cycle > first_b && rd.ar_cycle <= first_b + JS_FIRST_SPAN)
        first_seen[rd.ar_cycle-first_b-1] = 1'b1;
      if (polled == ring && rd.ar_cycle + 12 >= second_desc &&
          rd.ar_cycle + 12 < second_desc + JS_SECOND_SPAN)
        second_seen[rd.ar_cycle+12-second_desc] = 1'b1;
      if (polled == first_ring) begin
        if (active && rd.ar_cycle > first_b + 4)
          tb_error($sformatf(
                   "%s: ring %0d ACTIVE in the read of cycles %0d to %0d, its record's B at %0d, the next job on ring %0d",
                   tag,
                   polled,
                   rd.ar_cycle,
                   rd.r_cycle,
                   first_b,
                   ring
                   ));
        if (!active && rd.ar_cycle >= first_desc && rd.r_cycle < first_aw)
          tb_error(
              $sformatf(
              "%s: ring %0d not ACTIVE at cycle %0d while its job runs", tag, polled, rd.ar_cycle));
      end else begin
        if (active && rd.r_cycle <= first_b)
          tb_error($sformatf(
                   "%s: ring %0d ACTIVE in the read of cycles %0d to %0d, while the job of ring %0d runs",
                   tag,
                   polled,
                   rd.ar_cycle,
                   rd.r_cycle,
                   first_ring
                   ));
        if (!active && rd.ar_cycle >= second_desc && rd.r_cycle < second_aw)
          tb_error(
              $sformatf(
              "%s: ring %0d not ACTIVE at cycle %0d while its job runs", tag, polled, rd.ar_cycle));
        if (active && rd.ar_cycle > second_b + 4)
          tb_error($sformatf(
                   "%s: ring %0d ACTIVE at cycle %0d, its record's B at %0d",
                   tag,
                   polled,
                   rd.ar_cycle,
                   second_b
                   ));
      end
    end
    $display(
        "%s: %0d reads, %0d between the first record B (cycle %0d) and 16 cycles after the second descriptor AR (cycle %0d)",
        tag, samples, window, first_b, second_desc);
    if (window == 0) tb_error($sformatf("%s: no read between the two jobs", tag));
    in_gap += window;
  end
  $display("jobstart active: %0d reads across the job boundaries", in_gap);
  foreach (first_seen[o])
    if (!first_seen[o])
      tb_error($sformatf(
               "jobstart active: no read of the first ring %0d cycles after its record B", o + 1));
  foreach (second_seen[o])
    if (!second_seen[o])
      tb_error(
          $sformatf(
          "jobstart active: no read of the second ring at %0d cycles from its descriptor AR", o - 12
          ));
endtask

// ==========================================================================
// Abort of either ring around the boundary
// ==========================================================================

// The first job's record AW is watched, and d cycles later (d = 0 to 36)
// ABORT is written to a ring: the second job's ring when it is another
// (choice 0), the first job's ring with the second job on another (choice
// 1), or the one ring of both (choice 2). The first job has committed, so
// its record carries OK. In choice 1 no job of the aborted ring runs any
// more, so the second job must complete OK. In choices 0 and 2 the second
// job has either not started, so its descriptor is never read and HEAD
// stays at its index, or it ends ABORTED with its OPCODE and USER_TAG
// (Interface Specification, section 3.3). An abort taken (the later of its
// AW and W) after the job has started but ahead of its descriptor AR is
// held to the same record. Choices 0 and 2 must reach the three cases: not started, aborted
// ahead of the descriptor AR and aborted after it.
task automatic test_jobstart_abort_ring();
  int unsigned n = 0;
  js_bring_up();
  for (int unsigned choice = 0; choice < 3; choice++) begin
    int unsigned skipped = 0;
    int unsigned early = 0;
    int unsigned late = 0;
    for (int unsigned d = 0; d <= 36; d++) begin
      int              first_ring = n % 4;
      int              ring = choice == 2 ? first_ring : (first_ring + 1 + n % 3) % 4;
      int              target = choice == 1 ? first_ring : ring;
      int unsigned     kind = n % 4;
      job_t            first;
      job_t            second;
      omq_gen_info_t   info;
      longint unsigned at;
      longint unsigned second_desc;
      longint unsigned abort_w;
      bit              found;
      bit              ran;
      string           outcome;
      string           tag;
      tag = $sformatf(
          "abort ring %0d (choice %0d, %0d cycles after the first record AW, rings %0d and %0d, ring %0d aborted)",
          n,
          choice,
          d,
          first_ring,
          ring,
          target
      );
      n++;
      js_case_begin();
      js_first(tag, first_ring, kind, first);
      js_build(ring, (kind + 1) % 4, omq_gen_range(10, 30), info);
      if (choice == 1) js_second(tag, ring, info, second);
      else js_take(ring, {tag, " second job: ", info.text}, second);
      js_launch(tag, first, ring);

      js_wait_aw(first_ring, first.slot, 20_000, at);
      if (at == 0) begin
        tb_error($sformatf("%s: no record AW of the first job", tag));
        continue;
      end
      while (cycle < at + d) @(posedge clk);
      u_host.ring_abort(target);
      abort_w = js_lite_aw_cycle > js_lite_w_cycle ? js_lite_aw_cycle : js_lite_w_cycle;

      // Outcome of the second job
      js_wait_record(first_ring, first.slot, 20_000, found);
      if (!found) tb_error($sformatf("%s: no record B of the first job", tag));
      if (choice == 1) begin
        js_wait_record(ring, second.slot, 20_000, found);
        if (!found) tb_error($sformatf("%s: no record of the second job", tag));
        ran = 1'b1;
      end else begin
        u_host.wait_cycles(300);
        second_desc = js_first_ar(second.desc_addr, 64);
        ran         = second_desc != 0 || js_record(ring, second.slot) >= 0;
        if (ran) begin
          js_wait_record(ring, second.slot, 20_000, found);
          if (!found) tb_error($sformatf("%s: second descriptor read but no record", tag));
          js_expect_fault(second, OMQ_ST_ABORTED, 1'b1);
          if (second_desc == 0 || abort_w < second_desc) early++;
          else late++;
        end else begin
          skipped++;
        end
      end
      u_host.wait_cycles(20);
      if (ran) js_check_gap(tag, first, second);
      if (!ran) outcome = "not started";
      else if (choice == 1) outcome = "ran";
      else if (second_desc == 0 || abort_w < second_desc)
        outcome = "aborted ahead of its descriptor AR";
      else outcome = "aborted after its descriptor AR";
      $display(
          "%s: abort taken at cycle %0d, first record AW at %0d, second descriptor AR at %0d, second job %s",
          tag, abort_w, at, js_first_ar(second.desc_addr, 64), outcome);
      void'(check_jobs(tag));

      // Registers
      js_reg(tag, -1, OMQ_REG_INT_STATUS, (32'h1 << first_ring) | (ran ? 32'h1 << ring : 32'h0),
             32'hff, "INT_STATUS");
      js_reg(tag, target, OMQ_RING_CTRL, 32'h0, 32'h11, "CTRL");
      if (ring != first_ring)
        js_reg(tag, target == ring ? first_ring : ring, OMQ_RING_CTRL, 32'h1, 32'h11, "CTRL");
      js_reg(tag, first_ring, OMQ_RING_ERR, 32'h0, 32'hffff_ffff, "ERR");
      js_reg(tag, ring, OMQ_RING_ERR, 32'h0, 32'hffff_ffff, "ERR");
      js_reg(tag, ring, OMQ_RING_HEAD, ran ? 32'(js_head(ring)) : 32'(second.slot), 32'hffff_ffff,
             "HEAD");
      if (ring != first_ring)
        js_reg(tag, first_ring, OMQ_RING_HEAD, 32'(js_head(first_ring)), 32'hffff_ffff, "HEAD");

      // Rings emptied and enabled again
      js_ring_reset(first_ring, u_host.ring_tail[first_ring]);
      if (ring != first_ring) js_ring_reset(ring, u_host.ring_tail[ring]);
    end
    $display(
        "jobstart abort ring choice %0d: %0d second jobs not started, %0d aborted with the abort ahead of the descriptor AR, %0d after it",
        choice, skipped, early, late);
    if (choice != 1 && (skipped == 0 || early == 0 || late == 0))
      tb_error($sformatf(
               "jobstart abort ring choice %0d: the sweep did not reach every outcome", choice));
  end
endtask

// ==========================================================================
// Ring size and index of the second ring
// ==========================================================================

// The two jobs run on rings of different LOG2 and at different indices,
// some at the last entry so that HEAD wraps. BASE, SIZE and CMPL are taken
// from the second job's own ring when it starts, so its descriptor and
// record addresses and its HEAD follow that ring (Interface Specification,
// section 3.1). In cases 6 and 7 the second record write fails, and ERR
// must hold that job's index modulo its own ring size.
task automatic test_jobstart_ring_size();
  int unsigned sizes[8][4] = '{
      '{4, 5, 2, 3},
      '{2, 3, 5, 30},
      '{5, 31, 1, 1},
      '{1, 0, 4, 15},
      '{3, 7, 6, 63},
      '{6, 40, 3, 6},
      '{4, 9, 2, 2},
      '{2, 1, 5, 17}
  };
  js_bring_up();
  for (int unsigned n = 0; n < 8; n++) begin
    int            first_ring = n % 4;
    int            ring = (first_ring + 1 + n % 3) % 4;
    bit            fails = n >= 6;
    job_t          first;
    job_t          second;
    omq_gen_info_t info;
    bit            found;
    string         tag;
    tag = $sformatf(
        "ring size %0d (ring %0d LOG2 %0d index %0d, ring %0d LOG2 %0d index %0d)",
        n,
        first_ring,
        sizes[n][0],
        sizes[n][1],
        ring,
        sizes[n][2],
        sizes[n][3]
    );
    u_host.ring_ctrl(first_ring, 0, 1'b0);
    u_host.ring_ctrl(ring, 0, 1'b0);
    u_host.ring_setup(first_ring, ring_base_addr(first_ring), sizes[n][0], ring_cmpl_addr(first_ring
                      ), 0, sizes[n][1]);
    u_host.ring_setup(ring, ring_base_addr(ring), sizes[n][2], ring_cmpl_addr(ring), 0,
                      sizes[n][3]);
    js_case_begin();
    js_first(tag, first_ring, (n + 2) % 4, first);
    js_build(ring, (n + 3) % 4, omq_gen_range(10, 30), info);
    js_second(tag, ring, info, second);
    if (second.status != OMQ_ST_OK)
      tb_error($sformatf("%s: the model gives the second job status %02h", tag, second.status));
    if (fails) js_fail_record(second, 2'b10);
    js_launch(tag, first, ring);

    js_wait_record(ring, second.slot, 200_000, found);
    if (!found) tb_error($sformatf("%s: no record write of the second job", tag));
    u_host.wait_cycles(20);
    js_check_gap(tag, first, second);
    void'(check_jobs(tag));
    js_reg(tag, -1, OMQ_REG_INT_STATUS, (32'h1 << first_ring) | ((fails ? 32'h10 : 32'h1) << ring),
           32'hff, "INT_STATUS");
    js_check_done(tag, first_ring);
    if (fails) js_check_failed(tag, second, 2'b10);
    else js_check_done(tag, ring);

    // Both rings back to LOG2 4, empty and enabled
    u_host.write32(u_host.ring_reg(ring, OMQ_RING_ERR), 32'h8000_0000);
    js_ring_reset(first_ring, 0);
    js_ring_reset(ring, 0);
    err_clear();
  end
  clear_done();
endtask

// ==========================================================================
// Dispatch
// ==========================================================================

function automatic bit jobstart_test_known(input string name);
  case (name)
    "jobstart_desc_error", "jobstart_bad_opcode", "jobstart_bad_job", "jobstart_abort_fetch",
        "jobstart_rows", "jobstart_cmpl_error", "jobstart_active", "jobstart_abort_ring",
        "jobstart_ring_size":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic test_jobstart_named(input string name);
  case (name)
    "jobstart_desc_error":  test_jobstart_desc_error();
    "jobstart_bad_opcode":  test_jobstart_bad_opcode();
    "jobstart_bad_job":     test_jobstart_bad_job();
    "jobstart_abort_fetch": test_jobstart_abort_fetch();
    "jobstart_rows":        test_jobstart_rows();
    "jobstart_cmpl_error":  test_jobstart_cmpl_error();
    "jobstart_active":      test_jobstart_active();
    "jobstart_abort_ring":  test_jobstart_abort_ring();
    "jobstart_ring_size":   test_jobstart_ring_size();
    default:                tb_error({"unknown test ", name});
  endcase
endtask
