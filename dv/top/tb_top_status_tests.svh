// ============================================================================
// tb_top_status_tests.svh : STATUS reads across the start of a job
// ============================================================================

// ==========================================================================
// Port monitors
// ==========================================================================

// STATUS may show the old state for up to STATUS_LAG cycles after a
// record's B handshake (Interface Specification, section 3.2)
localparam int unsigned STATUS_LAG = 4;
localparam int unsigned STATUS_TAIL = 40;
localparam int unsigned STATUS_MAX_OFFSETS = 24;
localparam int unsigned STATUS_ROWS = 60;
localparam int unsigned STATUS_REPORTS = 12;

typedef struct {
  longint unsigned ar;
  longint unsigned r;
  bit [31:0]       value;
} status_read_t;

// Two jobs of one run and their AXI4 events, zero while not seen
typedef struct {
  byte unsigned    opcode   [2];
  int              ring     [2];
  int unsigned     slot     [2];
  longint unsigned desc_ar  [2];
  longint unsigned desc_r   [2];
  longint unsigned next_ar  [2];
  longint unsigned shown    [2];
  longint unsigned record_b [2];
  int unsigned     head     [4];
  int unsigned     tail     [4];
  int unsigned     mask     [4];
} status_run_t;

bit                    status_watch;
status_read_t          status_reads       [$];
longint unsigned       status_ar_cycles   [$];
bit              [11:0] status_ar_addrs   [$];
bit                    status_desc_watch;
longint unsigned       status_desc_addr   [2];
longint unsigned       status_desc_ar     [2];
longint unsigned       status_desc_r      [2];
longint unsigned       status_next_ar     [2];
bit              [ 1:0] status_desc_halves[2];
bit              [63:0] status_desc_open  [2];
omq_mem_t              status_image;
string                 status_text        [2];

// AXI4-Lite reads, paired in order, each with its AR and R handshake cycles
always @(posedge clk) begin
  if (status_watch) begin
    if (s_axil_arvalid && s_axil_arready) begin
      status_ar_cycles.push_back(cycle);
      status_ar_addrs.push_back(s_axil_araddr);
    end
    if (s_axil_rvalid && s_axil_rready && status_ar_cycles.size() != 0) begin
      status_read_t entry;
      bit [11:0]    addr;
      entry.ar    = status_ar_cycles.pop_front();
      entry.r     = cycle;
      entry.value = s_axil_rdata;
      addr        = status_ar_addrs.pop_front();
      if (addr == OMQ_REG_STATUS) status_reads.push_back(entry);
    end
  end
end

// Descriptor reads. A burst belongs to the descriptor it starts in, and a
// descriptor has been read at the last R beat of its bursts once both of
// its beats were asked for. The first AR after that is kept for the log.
always @(posedge clk) begin
  if (status_desc_watch) begin
    if (m_axi_arvalid && m_axi_arready)
      for (int j = 0; j < 2; j++) begin
        longint unsigned first;
        if (status_desc_r[j] != 0 && status_next_ar[j] == 0) status_next_ar[j] = cycle;
        first = 64'(m_axi_araddr);
        if (first >= status_desc_addr[j] && first < status_desc_addr[j] + OMQ_DESC_BYTES) begin
          if (status_desc_ar[j] == 0) status_desc_ar[j] = cycle;
          status_desc_open[j][m_axi_arid] = 1'b1;
          for (int beat = 0; beat <= int'(m_axi_arlen); beat++)
          if (first + 32 * beat < status_desc_addr[j] + OMQ_DESC_BYTES)
            status_desc_halves[j][int'((first+32*beat-status_desc_addr[j])/32)] = 1'b1;
        end
      end
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast)
      for (int j = 0; j < 2; j++)
      if (status_desc_open[j][m_axi_rid]) begin
        status_desc_open[j][m_axi_rid] = 1'b0;
        if (status_desc_open[j] == 0 && status_desc_halves[j] == 2'b11 && status_desc_r[j] == 0)
          status_desc_r[j] = cycle;
      end
  end
end

// ==========================================================================
// Legal values
// ==========================================================================

function automatic bit [31:0] status_value(input bit busy, input int ring, input bit pending,
                                           input byte unsigned opcode);
  return {16'd0, opcode, 4'd0, pending, 2'(ring), busy};
endfunction

// BUSY, ring and opcode that STATUS may show in a cycle. Reads start after
// the first descriptor AR, and every bound is a handshake seen at the ports.
// The specification gives no delay from a descriptor's last R beat to its
// opcode in STATUS, so a job may show opcode zero up to the R handshake of
// the first read that returned its opcode, and not after it.
function automatic bit status_state_ok(input status_run_t run, input longint unsigned at,
                                       input bit busy, input int ring, input byte unsigned opcode);
  longint unsigned first_end = run.record_b[0];
  bit              second_end = run.record_b[1] != 0;

  // Idle after reset
  if (!busy && ring == 0 && opcode == 0 && at <= run.desc_ar[0]) return 1'b1;

  // First job
  if (busy && ring == run.ring[0] && opcode == 0 && (run.shown[0] == 0 || at <= run.shown[0]) &&
      at <= first_end + STATUS_LAG)
    return 1'b1;
  if (busy && ring == run.ring[0] && opcode == run.opcode[0] && at >= run.desc_r[0] &&
      at <= first_end + STATUS_LAG)
    return 1'b1;

  // Between the jobs, and the second job up to its descriptor
  if (!busy && ring == run.ring[0] && opcode == 0 && at > first_end && at <= run.desc_ar[1])
    return 1'b1;
  if (busy && ring == run.ring[1] && opcode == 0 && at > first_end &&
      (run.shown[1] == 0 || at <= run.shown[1]) &&
      (!second_end || at <= run.record_b[1] + STATUS_LAG))
    return 1'b1;

  // Second job, then idle
  if (busy && ring == run.ring[1] && opcode == run.opcode[1] && at >= run.desc_r[1] &&
      (!second_end || at <= run.record_b[1] + STATUS_LAG))
    return 1'b1;
  if (!busy && ring == run.ring[1] && opcode == 0 && second_end && at > run.record_b[1])
    return 1'b1;
  return 1'b0;
endfunction

// PENDING values possible in a cycle: bit 0 when it may read 0, bit 1 when
// it may read 1. Every ring is enabled, and HEAD advances within STATUS_LAG
// cycles after each record's B handshake.
function automatic bit [1:0] status_pending(input status_run_t run, input longint unsigned at);
  bit may_zero = 1'b1;
  bit may_one = 1'b0;
  for (int r = 0; r < 4; r++) begin
    int unsigned done = 0;
    int unsigned open = 0;
    bit          ring_zero = 1'b0;
    bit          ring_one = 1'b0;
    for (int j = 0; j < 2; j++) begin
      if (run.ring[j] != r || run.record_b[j] == 0) continue;
      if (at > run.record_b[j] + STATUS_LAG) done++;
      else if (at > run.record_b[j]) open++;
    end
    for (int step = 0; step <= open; step++) begin
      int unsigned head;
      head = run.head[r] + done + step;
      if (((head ^ run.tail[r]) & run.mask[r]) != 0) ring_one = 1'b1;
      else ring_zero = 1'b1;
    end
    if (!ring_zero) may_zero = 1'b0;
    if (ring_one) may_one = 1'b1;
  end
  return {may_one, may_zero};
endfunction

function automatic bit status_legal_at(input status_run_t run, input longint unsigned at,
                                       input bit [31:0] value);
  bit [1:0] pending;
  if (value[31:16] != 0 || value[7:4] != 0) return 1'b0;
  pending = status_pending(run, at);
  if (!pending[value[OMQ_STATUS_PEND]]) return 1'b0;
  return status_state_ok(run, at, value[OMQ_STATUS_BUSY], int'(value[2:1]), value[15:8]);
endfunction

function automatic bit status_legal(input status_run_t run, input status_read_t read);
  for (longint unsigned at = read.ar; at <= read.r; at++)
  if (status_legal_at(run, at, read.value)) return 1'b1;
  return 1'b0;
endfunction

// Values legal somewhere in a read's window, for the error message
function automatic string status_legal_text(input status_run_t run, input status_read_t read);
  int           rings  [3];
  byte unsigned opcodes[3];
  bit    [31:0] found  [$];
  string        text = "";
  rings   = '{0, run.ring[0], run.ring[1]};
  opcodes = '{8'd0, run.opcode[0], run.opcode[1]};
  for (int busy = 0; busy < 2; busy++)
    for (int r = 0; r < 3; r++)
      for (int op = 0; op < 3; op++)
        for (int pending = 0; pending < 2; pending++) begin
          status_read_t candidate;
          bit           known = 1'b0;
          candidate       = read;
          candidate.value = status_value(busy[0], rings[r], pending[0], opcodes[op]);
          foreach (found[i]) if (found[i] == candidate.value) known = 1'b1;
          if (known) continue;
          if (status_legal(run, candidate)) begin
            found.push_back(candidate.value);
            text = {text, $sformatf(" 0x%08h", candidate.value)};
          end
        end
  return text == "" ? " none" : text;
endfunction

// ==========================================================================
// Jobs
// ==========================================================================

// A job of STATUS_ROWS rows at the tail of a ring
task automatic status_job(input byte unsigned opcode, input int ring, output omq_gen_info_t info);
  omq_gen_grp_spec_t  grp;
  omq_gen_sort_spec_t srt;
  longint unsigned    keys [$];
  bit                 taken[longint unsigned];
  longint unsigned    build[];
  longint unsigned    probe[];
  case (opcode)
    OMQ_OP_FILTER: begin
      knobs.sel_pct = 50;
      omq_gen_uniform(tb_mem, used, knobs, next_desc(ring), STATUS_ROWS, 1, OMQ_TYPE_INT32, 1'b0,
                      1'b0, info);
      knobs_default();
    end
    OMQ_OP_GROUPBY: begin
      omq_gen_grp_plain_spec(STATUS_ROWS, 1, OMQ_TYPE_INT64, 8, grp);
      grp_aggs(grp);
      omq_gen_grp_job(tb_mem, used, knobs, next_desc(ring), grp, info);
    end
    OMQ_OP_JOIN: begin
      distinct_keys(STATUS_ROWS, keys, taken);
      build = new[STATUS_ROWS];
      probe = new[STATUS_ROWS];
      foreach (build[i]) build[i] = keys[i];
      foreach (probe[i]) probe[i] = i % 3 == 2 ? fresh_key(taken) : keys[$urandom%STATUS_ROWS];
      omq_gen_join_int64(tb_mem, used, knobs, next_desc(ring), OMQ_JOIN_INNER, build, probe, info);
    end
    default: begin
      omq_gen_sort_plain_spec(STATUS_ROWS, 1, OMQ_TYPE_INT64, srt);
      omq_gen_sort_job(tb_mem, used, knobs, next_desc(ring), srt, info);
    end
  endcase
endtask

// One run of the two jobs from reset. Back-to-back STATUS reads start
// offset cycles after the first descriptor AR and go on until STATUS_TAIL
// cycles after the second descriptor's last R beat. The jobs are drawn on
// the first run and their memory image is restored on the others, so that
// every run follows one timeline.
task automatic status_run(input string tag, input byte unsigned opcode[2], input int ring[2],
                          input bit draw, input int unsigned offset, output status_run_t run);
  omq_gen_info_t          info;
  job_t                   job;
  bit              [31:0] data;
  longint unsigned        start;

  bring_up(4, 1'b0);
  expect_clear();
  jobs.delete();
  if (draw) begin
    mem_clear_data();
    for (int j = 0; j < 2; j++) begin
      status_job(opcode[j], ring[j], info);
      status_text[j] = info.text;
      u_host.ring_tail[ring[j]]++;
    end
    for (int r = 0; r < 4; r++) u_host.ring_tail[r] = 0;
    status_image = tb_mem;
  end else tb_mem = status_image;

  // Expectations
  for (int r = 0; r < 4; r++) begin
    run.head[r] = u_host.ring_tail[r];
    run.mask[r] = (1 << u_host.ring_log2[r]) - 1;
  end
  for (int j = 0; j < 2; j++) begin
    run.opcode[j]       = opcode[j];
    run.ring[j]         = ring[j];
    run.record_b[j]     = 0;
    status_desc_addr[j] = next_desc(ring[j]);
    if (omq_mem_rd(tb_mem, status_desc_addr[j] + OMQ_DESC_OPCODE, 1) != opcode[j])
      tb_error($sformatf("%s: descriptor %0d does not hold opcode %0d", tag, j, opcode[j]));
    expect_job(ring[j], $sformatf("%s, job %0d: %s", tag, j, status_text[j]), job);
    run.slot[j] = job.slot;
    if (job.status != OMQ_ST_OK)
      tb_error($sformatf("%s: job %0d expected with status %02h", tag, j, job.status));
  end
  for (int r = 0; r < 4; r++) run.tail[r] = u_host.ring_tail[r];

  // Post with one TAIL write a ring, then start the arbiter
  status_desc_ar     = '{0, 0};
  status_desc_r      = '{0, 0};
  status_next_ar     = '{0, 0};
  status_desc_halves = '{2'b00, 2'b00};
  status_desc_open   = '{64'd0, 64'd0};
  status_desc_watch  = 1'b1;
  u_host.write_tail(ring[0]);
  if (ring[1] != ring[0]) u_host.write_tail(ring[1]);
  u_host.write32(OMQ_REG_CTRL, 32'h1);
  start = cycle;
  while (status_desc_ar[0] == 0 && cycle - start < 100_000) @(posedge clk);
  repeat (offset) @(posedge clk);

  // Reads
  status_reads.delete();
  status_ar_cycles.delete();
  status_ar_addrs.delete();
  status_watch = 1'b1;
  do u_host.read32(OMQ_REG_STATUS, data);
  while (!(status_desc_r[1] != 0 && cycle > status_desc_r[1] + STATUS_TAIL + 8) &&
         cycle - start < 200_000);
  status_watch = 1'b0;

  wait_drain(50_000);
  status_desc_watch = 1'b0;
  run.desc_ar = status_desc_ar;
  run.desc_r  = status_desc_r;
  run.next_ar = status_next_ar;
  run.shown   = '{0, 0};
  foreach (record_events[i])
    for (int j = 0; j < 2; j++)
    if (record_events[i].ring == ring[j] && record_events[i].slot == run.slot[j])
      run.record_b[j] = record_events[i].b_cycle;
  void'(check_jobs($sformatf("%s, offset %0d", tag, offset)));
endtask

// ==========================================================================
// Sweep
// ==========================================================================

// Runs at offsets 0, 1 and so on until every cycle from the first record's
// B handshake to STATUS_TAIL cycles after the second descriptor's last R
// beat lies in the window of some read and is the AR cycle of some read.
// Every read must be legal in some cycle of its window.
task automatic status_sweep(input string tag, input byte unsigned opcode[2], input int ring[2]);
  status_run_t     run;
  bit              covered  [];
  bit              started  [];
  longint          span = 0;
  longint          to_ar = 0;
  longint          to_r = 0;
  longint          seen_second = -1;
  int unsigned     offset;
  int unsigned     reads = 0;
  int unsigned     illegal = 0;
  int unsigned     missing = 0;
  int unsigned     missing_ar = 0;
  string           gaps = "";
  string           extent = "";

  for (offset = 0; offset < STATUS_MAX_OFFSETS; offset++) begin
    longint first_end;
    status_run(tag, opcode, ring, offset == 0, offset, run);
    if (run.desc_ar[0] == 0 || run.desc_r[0] == 0 || run.record_b[0] == 0 ||
        run.desc_ar[1] == 0 || run.desc_r[1] == 0) begin
      tb_error($sformatf(
               "%s: offset %0d: events missing (descriptor AR %0d, record B %0d, descriptor AR %0d and last R %0d)",
               tag,
               offset,
               run.desc_ar[0],
               run.record_b[0],
               run.desc_ar[1],
               run.desc_r[1]
               ));
      return;
    end
    if (!(run.desc_ar[0] < run.record_b[0] && run.record_b[0] < run.desc_ar[1]))
      tb_error($sformatf("%s: offset %0d: the jobs did not run in posting order", tag, offset));

    // One timeline for every offset
    first_end = longint'(run.record_b[0]);
    if (offset == 0) begin
      span    = longint'(run.desc_r[1]) + STATUS_TAIL - first_end;
      to_ar   = longint'(run.desc_ar[1]) - first_end;
      to_r    = longint'(run.desc_r[1]) - first_end;
      covered = new[int'(span)+1];
      started = new[int'(span)+1];
    end else if (longint'(run.desc_ar[1]) - first_end != to_ar ||
                 longint'(run.desc_r[1]) - first_end != to_r)
      tb_error($sformatf(
               "%s: offset %0d: descriptor AR and last R at B+%0d and B+%0d, B+%0d and B+%0d at offset 0",
               tag,
               offset,
               longint'(run.desc_ar[1]) - first_end,
               longint'(run.desc_r[1]) - first_end,
               to_ar,
               to_r
               ));

    // First read that showed each job's opcode
    foreach (status_reads[i]) begin
      bit [31:0] value;
      value = status_reads[i].value;
      for (int j = 0; j < 2; j++)
      if (run.shown[j] == 0 && value[OMQ_STATUS_BUSY] && int'(value[2:1]) == ring[j] &&
          value[15:8] == opcode[j] && status_reads[i].r >= run.desc_r[j])
        run.shown[j] = status_reads[i].r;
    end
    if (run.shown[1] == 0 || run.shown[1] > run.desc_r[1] + STATUS_TAIL)
      tb_error($sformatf(
               "%s: offset %0d: no read up to %0d cycles after the second descriptor's last R beat showed its opcode",
               tag,
               offset,
               STATUS_TAIL
               ));
    else if (seen_second < 0 || longint'(run.shown[1] - run.desc_r[1]) < seen_second)
      seen_second = longint'(run.shown[1] - run.desc_r[1]);

    // Values and windows
    foreach (status_reads[i]) begin
      status_read_t read;
      longint       first;
      longint       last;
      read = status_reads[i];
      reads++;
      if (!status_legal(run, read)) begin
        illegal++;
        if (illegal <= STATUS_REPORTS)
          tb_error($sformatf(
                   "%s: offset %0d: STATUS read 0x%08h in cycles %0d to %0d (B+%0d to B+%0d), record B at %0d, descriptor AR at %0d and last R at %0d, legal there:%s",
                   tag,
                   offset,
                   read.value,
                   read.ar,
                   read.r,
                   longint'(read.ar) - first_end,
                   longint'(read.r) - first_end,
                   run.record_b[0],
                   run.desc_ar[1],
                   run.desc_r[1],
                   status_legal_text(
                       run, read
                   )
                   ));
      end
      first = longint'(read.ar) - first_end;
      last  = longint'(read.r) - first_end;
      if (first >= 0 && first <= span) started[first] = 1'b1;
      for (longint at = first; at <= last; at++) if (at >= 0 && at <= span) covered[at] = 1'b1;
    end
    missing    = 0;
    missing_ar = 0;
    foreach (covered[d]) begin
      if (!covered[d]) missing++;
      if (!started[d]) missing_ar++;
    end
    $display("%s: offset %0d: %0d reads, record B at %0d, descriptor AR at B+%0d, last R at B+%0d, next AR at B+%0d, opcode shown by B+%0d, %0d cycles of %0d outside every window, %0d without an AR",
             tag, offset, status_reads.size(), run.record_b[0], to_ar, to_r,
             longint'(run.next_ar[1]) - first_end, longint'(run.shown[1]) - first_end, missing,
             span + 1, missing_ar);
    if (missing == 0 && missing_ar == 0) break;
  end

  // Coverage of the span, naming the first cycles left out
  foreach (covered[d])
  if ((!covered[d] || !started[d]) && gaps.len() < 400)
    gaps = {gaps, $sformatf(" B+%0d%s", d, covered[d] ? " (AR)" : "")};
  if (missing != 0)
    tb_error($sformatf("%s: %0d cycles of the span sampled by no read:%s", tag, missing, gaps));
  else if (missing_ar != 0)
    tb_error($sformatf("%s: %0d cycles of the span are the AR cycle of no read:%s", tag,
                       missing_ar, gaps));
  if (missing != 0 || missing_ar != 0) extent = " in part";
  $display("%s: offsets 0 to %0d, %0d reads, %0d illegal, span of %0d cycles covered%s, second opcode first seen by a read ending %0d cycles after the descriptor's last R beat",
           tag, offset < STATUS_MAX_OFFSETS ? offset : STATUS_MAX_OFFSETS - 1, reads, illegal,
           span + 1, extent, seen_second);
endtask

// Both memory timings for one pair of jobs
task automatic test_status_pair(input string tag, input byte unsigned first_opcode,
                                input int first_ring, input byte unsigned second_opcode,
                                input int second_ring);
  int unsigned  rd_latency[2] = '{40, 1};
  int unsigned  wr_latency[2] = '{20, 0};
  byte unsigned opcode    [2];
  int           ring      [2];
  opcode           = '{first_opcode, second_opcode};
  ring             = '{first_ring, second_ring};
  max_cycles       = 4_000_000;
  u_host.max_delay = 0;
  memory_stress(0);
  for (int variant = 0; variant < 2; variant++) begin
    u_mem.rd_latency = rd_latency[variant];
    u_mem.wr_latency = wr_latency[variant];
    status_sweep($sformatf("%s, read latency %0d, write latency %0d", tag, rd_latency[variant],
                           wr_latency[variant]), opcode, ring);
  end
endtask

// ==========================================================================
// Dispatch
// ==========================================================================

function automatic bit status_test_known(input string name);
  case (name)
    "status_filter_groupby", "status_groupby_filter", "status_ring_switch",
        "status_same_opcode", "status_join_sort":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic test_status_named(input string name);
  case (name)
    "status_filter_groupby":
    test_status_pair("FILTER then GROUPBY on ring 0", OMQ_OP_FILTER, 0, OMQ_OP_GROUPBY, 0);
    "status_groupby_filter":
    test_status_pair("GROUPBY then FILTER on ring 0", OMQ_OP_GROUPBY, 0, OMQ_OP_FILTER, 0);
    "status_ring_switch":
    test_status_pair("FILTER on ring 1 then GROUPBY on ring 2", OMQ_OP_FILTER, 1, OMQ_OP_GROUPBY, 2);
    "status_same_opcode":
    test_status_pair("FILTER then FILTER on ring 0", OMQ_OP_FILTER, 0, OMQ_OP_FILTER, 0);
    "status_join_sort":
    test_status_pair("JOIN then SORT on ring 0", OMQ_OP_JOIN, 0, OMQ_OP_SORT, 0);
    default: tb_error({"unknown test ", name});
  endcase
endtask
