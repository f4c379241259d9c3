// ============================================================================
// tb_top_bounds_tests.svh : leaf constant, string range and ring tests
// ============================================================================

// ==========================================================================
// Setup, runs and NumPy
// ==========================================================================

string bnd_numpy_dir;
int unsigned bnd_numpy_cases;
int unsigned bnd_hangs;

task automatic bnd_bring_up(input int unsigned log2 = 5);
  bring_up(log2);
  model_caps = CAPS;
  expect_clear();
  mem_clear_data();
  jobs.delete();
  err_clear();
  head_seen           = 0;
  check_reads_drained = 1'b1;
  u_mem.rd_latency    = 30;
  bnd_hangs           = 0;
  bnd_numpy_cases     = 0;
  bnd_numpy_dir       = $sformatf("%s/%s_%0d", dump_dir, test_name, seed);
  void'($system({"rm -rf ", bnd_numpy_dir}));
endtask

// FILTER jobs of the list that completed, dumped for check_filter.py
function automatic void bnd_dump(ref omq_mem_t inputs);
  foreach (jobs[i]) begin
    if (jobs[i].status != OMQ_ST_OK && jobs[i].status != OMQ_ST_CAPACITY) continue;
    if (omq_dump_pkg::omq_dump_job(
            $sformatf(
                "%s/job%0d", bnd_numpy_dir, bnd_numpy_cases
            ),
            inputs,
            tb_mem,
            jobs[i].desc_addr,
            jobs[i].ring,
            jobs[i].slot,
            u_host.ring_cmpl[jobs[i].ring],
            model_caps
        ))
      bnd_numpy_cases++;
  end
endfunction

function automatic void bnd_numpy(input string tag);
  int rc;
  if (bnd_numpy_cases == 0) begin
    tb_error($sformatf("%s: no FILTER job for the NumPy checker", tag));
    return;
  end
  $fflush();
  rc = $system({"python3 -B ", numpy_check, " ", bnd_numpy_dir});
  if (rc != 0)
    tb_error($sformatf("%s: NumPy checker failed on %s (status %0d)", tag, bnd_numpy_dir, rc));
endfunction

// Run the jobs posted on every ring, check them and keep the completed
// FILTER jobs for NumPy. A stuck engine stops the test.
task automatic bnd_run(input string tag, input longint unsigned limit = 200_000);
  omq_mem_t inputs;
  if (jobs.size() == 0) return;
  inputs = tb_mem;
  for (int r = 0; r < 4; r++) u_host.write_tail(r);
  grp_drain(tag, limit);
  head_seen = u_host.ring_tail[0];
  void'(check_jobs(tag));
  bnd_dump(inputs);
  expect_clear();
  jobs.delete();
  mem_clear_data();
endtask

// Post on ring 0 and run the batch once the ring is nearly full
task automatic bnd_add(input string text, input omq_gen_info_t info);
  job_t job;
  expect_job(0, text, job);
  if (((u_host.ring_tail[0] - head_seen) & 16'hffff) >= (1 << u_host.ring_log2[0]) - 2)
    bnd_run(text);
endtask

// Run one job on ring 0. A job that has not ended within limit cycles is
// reported, and the block, the memory and the rings are reset so that the
// sweep can go on. The test stops after 16 such jobs.
task automatic bnd_run_one(input string text, input longint unsigned limit = 20_000);
  omq_mem_t               inputs;
  longint unsigned        start;
  bit              [31:0] head;
  bit                     done;
  bit                     ok;
  inputs = tb_mem;
  u_host.write_tail(0);
  start = cycle;
  do begin
    u_host.wait_cycles(20);
    u_host.read32(u_host.ring_reg(0, OMQ_RING_HEAD), head);
    done = ((head ^ u_host.ring_tail[0]) & ((1 << u_host.ring_log2[0]) - 1)) == 0;
  end while (!done && cycle - start < limit);
  if (done) begin
    u_host.wait_cycles(10);
    void'(check_jobs(text));
    bnd_dump(inputs);
  end else begin
    tb_error($sformatf(
             "job not ended after %0d cycles (HEAD 0x%04h, TAIL 0x%04h): %s",
             limit,
             head[15:0],
             u_host.ring_tail[0],
             text
             ));
    bnd_hangs++;
    if (bnd_hangs >= 16) begin
      $display("%0d jobs did not end, test stopped", bnd_hangs);
      if (bnd_numpy_cases != 0) bnd_numpy(test_name);
      $display("TEST FAILED");
      $fatal(1);
    end
    reset_with_qch(5, 1'b1);
    u_qch.to_run(ok);
    for (int r = 0; r < 4; r++) u_host.ring_setup(r, ring_base_addr(r), 5, ring_cmpl_addr(r));
    u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
    u_host.write32(OMQ_REG_CTRL, 32'h1);
  end
  expect_clear();
  jobs.delete();
  mem_clear_data();
endtask

// ==========================================================================
// Leaf constants against narrow columns
// ==========================================================================

function automatic bit bnd_integer(input byte unsigned t);
  return t != OMQ_TYPE_DOUBLE && t != OMQ_TYPE_STRING;
endfunction

function automatic bit bnd_narrow(input byte unsigned t);
  return bnd_integer(t) && omq_ref_width(t) < 8;
endfunction

function automatic longint bnd_low(input byte unsigned t);
  return -(64'sd1 <<< (8 * omq_ref_width(t) - 1));
endfunction

function automatic longint bnd_high(input byte unsigned t);
  return (64'sd1 <<< (8 * omq_ref_width(t) - 1)) - 1;
endfunction

function automatic bit bnd_inside(input byte unsigned t, input longint value);
  return value >= bnd_low(t) && value <= bnd_high(t);
endfunction

// Raw column values: both edges, their neighbours, 0, -1, 1 and 44, then
// random values of the type, shuffled
function automatic void bnd_column(input byte unsigned t, input int unsigned rows,
                                   ref longint unsigned column[]);
  longint unsigned picks[$];
  column = new[rows];
  if (t == OMQ_TYPE_DOUBLE) begin
    picks = '{
        64'h0,
        64'h8000_0000_0000_0000,
        64'h7FF8_0000_0000_0000,
        64'h7FF0_0000_0000_0000,
        64'hFFF0_0000_0000_0000,
        $realtobits(44.0),
        $realtobits(-1.0)
    };
  end else begin
    longint values[$];
    values = '{bnd_low(t), bnd_high(t), bnd_low(t) + 1, bnd_high(t) - 1, 0, -1, 1, 44, -44};
    foreach (values[i]) picks.push_back(omq_gen_mask(t, values[i]));
  end
  foreach (column[r]) begin
    if (r < picks.size()) column[r] = picks[r];
    else if (omq_gen_chance(40)) column[r] = picks[$urandom%picks.size()];
    else column[r] = omq_gen_value(t, $urandom % 3);
  end
  column.shuffle();
endfunction

// Constant whose low bytes are those of a column value, with other bytes
// above, that lies outside the type's range. Zero when none was found.
function automatic longint unsigned bnd_alias(input byte unsigned t, input longint unsigned raw);
  int unsigned bits = 8 * omq_ref_width(t);
  int unsigned first = $urandom % 8;
  for (int n = 0; n < 8; n++) begin
    longint unsigned high;
    longint unsigned value;
    case ((first + n) % 8)
      0:       high = 1;
      1:       high = 64'hFFFF_FFFF_FFFF_FFFF;
      2:       high = 0;
      default: high = omq_gen_rand64();
    endcase
    value = (high << bits) | omq_gen_mask(t, raw);
    if (bits < 64 && !bnd_inside(t, longint'(value))) return value;
  end
  return 0;
endfunction

// Constants outside a narrow type: one past each edge, further out, the
// 64-bit extremes and aliases of column values
function automatic void bnd_outside_consts(input byte unsigned t, ref longint unsigned column[],
                                           ref longint unsigned consts[$]);
  longint          low = bnd_low(t);
  longint          high = bnd_high(t);
  longint unsigned picks              [$];
  picks = '{
      high + 1,
      low - 1,
      high + 2 + $urandom % 1000,
      low - 2 - $urandom % 1000,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'h4000_0000_0000_0000 + 44,
      64'd300 << (8 * omq_ref_width(t) - 8)
  };
  for (int i = 0; i < 6; i++) picks.push_back(bnd_alias(t, column[$urandom%column.size()]));
  consts.delete();
  foreach (picks[i]) if (!bnd_inside(t, longint'(picks[i]))) consts.push_back(picks[i]);
endfunction

// Constants of the wide types: edges, column values and values whose low
// bytes are those of a column value
function automatic void bnd_wide_consts(input byte unsigned t, ref longint unsigned column[],
                                        ref longint unsigned consts[$]);
  if (t == OMQ_TYPE_DOUBLE)
    consts = '{
        64'h0,
        64'h8000_0000_0000_0000,
        64'h7FF0_0000_0000_0001,
        64'hFFF0_0000_0000_0000,
        64'h7FEF_FFFF_FFFF_FFFF,
        $realtobits(44.0)
    };
  else consts = '{bnd_low(t), bnd_high(t), bnd_low(t) + 1, bnd_high(t) - 1, 0, 44};
  for (int i = 0; i < 4; i++) begin
    longint unsigned raw = column[$urandom%column.size()];
    consts.push_back(raw);
    consts.push_back((omq_gen_rand64() << 8 * (1 + i)) | (raw & ((64'h1 << 8 * (1 + i)) - 1)));
  end
endfunction

// Constants inside a narrow type: its edges, their neighbours, column
// values and random values of the type
function automatic void bnd_inside_consts(input byte unsigned t, ref longint unsigned column[],
                                          ref longint unsigned consts[$]);
  consts = '{bnd_low(t), bnd_high(t), bnd_low(t) + 1, bnd_high(t) - 1, 0, -1, 44};
  for (int i = 0; i < 3; i++) begin
    consts.push_back(omq_gen_const_of(t, column[$urandom%column.size()]));
    consts.push_back(omq_gen_const_of(t, omq_gen_rand64()));
  end
endfunction

// One leaf over column, NOT on the root in about a third of the jobs
task automatic bnd_leaf_job(input string tag, input byte unsigned t, input byte unsigned oper,
                            input longint unsigned a, input longint unsigned b,
                            ref longint unsigned column[]);
  omq_gen_info_t info;
  bit            negate = omq_gen_chance(30);
  omq_gen_single_leaf(tb_mem, used, knobs, next_desc(0), column.size(), t, omq_gen_chance(50), oper,
                      a, b, info);
  omq_mem_write_values(tb_mem, info.values_addr[0], column.size(), omq_ref_width(t), column);
  if (negate) omq_mem_wr8(tb_mem, info.job_addr + OMQ_HDR_ROOT, 8'h80);
  bnd_add(
      $sformatf(
      "%s type %0d oper %0d%s constants 0x%h 0x%h", tag, t, oper, negate ? " under NOT" : "", a, b),
      info);
endtask

// Every operator against each constant, BETWEEN on pairs of them
task automatic bnd_const_jobs(input string tag, input byte unsigned t,
                              ref longint unsigned column[], ref longint unsigned consts[$]);
  foreach (consts[i])
    for (int op = OMQ_CMP_EQ; op <= OMQ_CMP_GE; op++)
      bnd_leaf_job(tag, t, op, consts[i], omq_gen_rand64(), column);
  foreach (consts[i]) begin
    longint unsigned other = consts[$urandom%consts.size()];
    bnd_leaf_job(tag, t, OMQ_CMP_BETWEEN, consts[i], other, column);
    bnd_leaf_job(tag, t, OMQ_CMP_BETWEEN, other, consts[i], column);
  end
  bnd_leaf_job(tag, t, OMQ_CMP_IS_NULL, consts[0], consts[1], column);
  bnd_leaf_job(tag, t, OMQ_CMP_NOT_NULL, consts[0], consts[1], column);
endtask

// Types INT8, INT16, INT32 and DATE with constants outside their range,
// INT64, DECIMAL64 and DOUBLE with constants at their edges, or every type
// with constants inside its range
task automatic test_bounds_const(input bit outside);
  byte unsigned types[] = '{
      OMQ_TYPE_INT8,
      OMQ_TYPE_INT16,
      OMQ_TYPE_INT32,
      OMQ_TYPE_DATE,
      OMQ_TYPE_INT64,
      OMQ_TYPE_DECIMAL64,
      OMQ_TYPE_DOUBLE
  };
  string tag = outside ? "outside" : "inside";
  bnd_bring_up(5);
  knobs.null_pct = 25;
  foreach (types[k]) begin
    byte unsigned    t = types[k];
    longint unsigned column       [];
    longint unsigned consts       [$ ];
    for (int pass = 0; pass < 2; pass++) begin
      bnd_column(t, omq_gen_range(12, 90), column);
      if (!bnd_narrow(t)) bnd_wide_consts(t, column, consts);
      else if (outside) bnd_outside_consts(t, column, consts);
      else bnd_inside_consts(t, column, consts);
      bnd_const_jobs(tag, t, column, consts);
    end

    // The BETWEEN pairs around the range
    if (bnd_narrow(t)) begin
      longint          low = bnd_low(t);
      longint          high = bnd_high(t);
      longint unsigned pairs              [$];
      if (outside)
        pairs = '{
            low - 1,
            high + 1,
            low - 1,
            0,
            0,
            high + 1,
            high + 1,
            64'h7FFF_FFFF_FFFF_FFFF,
            64'h8000_0000_0000_0000,
            low - 1,
            high + 1,
            low - 1,
            low - 1,
            low - 1,
            high + 1,
            high + 1,
            64'h8000_0000_0000_0000,
            64'h7FFF_FFFF_FFFF_FFFF
        };
      else pairs = '{low, high, low, low, high, high, low + 1, high - 1, high, low, 0, 0, -1, 1};
      for (int i = 0; i + 1 < pairs.size(); i += 2)
      bnd_leaf_job({tag, " pair"}, t, OMQ_CMP_BETWEEN, pairs[i], pairs[i+1], column);
    end
  end
  bnd_run({"constants ", tag});
  bnd_numpy({"constants ", tag});
endtask

// Constant for a leaf of a random job: outside the range of a narrow
// column in outside_pct of the picks, else a column value, an edge or a
// random value of the type
function automatic longint unsigned bnd_pick(input byte unsigned t, ref longint unsigned column[],
                                             input int unsigned outside_pct);
  longint unsigned consts[$];
  if (bnd_narrow(t) && omq_gen_chance(outside_pct)) bnd_outside_consts(t, column, consts);
  else if (bnd_narrow(t)) bnd_inside_consts(t, column, consts);
  else bnd_wide_consts(t, column, consts);
  return consts[$urandom%consts.size()];
endfunction

// Random FILTER jobs of 2 to 16 leaves over mostly narrow columns, the
// constants of every numeric leaf taken from the column's own values
task automatic test_bounds_const_tree();
  omq_gen_info_t info;
  int unsigned   njobs = 120;
  byte unsigned  narrow      [] = '{OMQ_TYPE_INT8, OMQ_TYPE_INT16, OMQ_TYPE_INT32, OMQ_TYPE_DATE};
  void'($value$plusargs("JOBS=%d", njobs));
  bnd_bring_up(4);
  memory_stress(10);
  u_mem.rd_latency    = 60;
  knobs.max_rows      = 600;
  knobs.string_pct    = 0;
  knobs.small_cap_pct = 0;
  knobs.exact_cap_pct = 0;
  knobs.not_pct       = 40;
  for (int batch = 0; batch < (njobs + 11) / 12; batch++) begin
    for (int i = 0; i < 12; i++) begin
      omq_gen_spec_t spec;
      int            ring = $urandom_range(3);
      omq_gen_random_spec(knobs, spec);
      for (int c = 0; c < 8; c++)
      if (omq_gen_chance(75)) spec.type_code[c] = narrow[$urandom%narrow.size()];
      if (spec.nleaves < 2) begin
        spec.nleaves = omq_gen_range(2, 16);
        omq_gen_random_tree(spec, knobs.not_pct);
      end
      for (int l = 0; l < 16; l++) spec.leaf_op[l] = $urandom % 9;
      omq_gen_build(tb_mem, used, knobs, next_desc(ring), spec, info);

      // Constants from the values as written
      for (int l = 0; l < spec.nleaves; l++) begin
        int unsigned     col = spec.leaf_col[l];
        byte unsigned    t = spec.type_code[col];
        longint unsigned column                                                         [];
        longint unsigned leaf = info.job_addr + OMQ_SECTION_BYTES * (OMQ_SEC_LEAF0 + l);
        omq_mem_read_values(tb_mem, info.values_addr[col], spec.rows == 0 ? 1 : spec.rows,
                            omq_ref_width(t), column);
        omq_mem_wr(tb_mem, leaf + OMQ_LEAF_CONST_A, 8, bnd_pick(t, column, 40));
        omq_mem_wr(tb_mem, leaf + OMQ_LEAF_CONST_B, 8, bnd_pick(t, column, 40));
      end
      post_job(ring, info, 1'b0);
    end
    u_mem.rd_latency = $urandom_range(1, 120);
    bnd_run($sformatf("constant tree batch %0d", batch));
  end
  bnd_numpy("constant tree");
endtask

// ==========================================================================
// String ranges under LIKE
// ==========================================================================

// FILTER job of the rows set up by like_rows_clear and like_add, one LIKE
// or ILIKE leaf on column like_col of ncols, the others nullable INT32
function automatic void bnd_like_job(input byte unsigned oper, input int unsigned like_col,
                                     input int unsigned ncols, output omq_gen_info_t info);
  omq_gen_spec_t   spec;
  longint unsigned offsets                  [];
  byte unsigned    strings                  [];
  byte unsigned    bitmap                   [];
  int unsigned     rows = like_nulls.size();
  omq_gen_plain_spec(rows, ncols, OMQ_TYPE_INT32, 1'b1, 1'b1, spec);
  spec.type_code[like_col] = OMQ_TYPE_STRING;
  spec.project[like_col]   = 1'b0;
  spec.leaf_col[0]         = like_col;
  spec.leaf_op[0]          = oper;
  spec.pat_len             = like_pat.size();
  for (int i = 0; i < 64; i++) begin
    spec.pat[i]       = i < like_pat.size() ? like_pat[i] : 8'($urandom);
    spec.pat_class[i] = i < like_cls.size() ? like_cls[i] : 8'($urandom % 4);
  end
  offsets = new[rows + 1];
  foreach (offsets[r]) offsets[r] = like_offsets[r];
  strings = new[like_bytes.size()];
  foreach (strings[i]) strings[i] = like_bytes[i];
  omq_gen_place(tb_mem, used, knobs, next_desc(0), spec, 1'b1, offsets, strings, info);
  bitmap = new[(rows + 7) / 8];
  foreach (bitmap[i]) bitmap[i] = 8'($urandom);
  foreach (like_nulls[r]) bitmap[r/8][r%8] = !like_nulls[r];
  omq_mem_write_bytes(tb_mem, info.nulls_addr[like_col], bitmap.size(), bitmap);
endfunction

// The job above run alone
task automatic bnd_like_run(input string tag, input int unsigned pick, input bit ilike,
                            input int unsigned ncols = 1);
  string         patterns                      [] = '{"", "%", "a%", "_", "%%", "%b%", "a_%", "%a"};
  omq_gen_info_t info;
  job_t          job;
  int unsigned   like_col = (pick / 8) % ncols;
  like_pattern(patterns[pick%patterns.size()]);
  bnd_like_job(ilike ? OMQ_CMP_ILIKE : OMQ_CMP_LIKE, like_col, ncols, info);
  expect_job(0, $sformatf(
             "%s, pattern '%s' %s, %0d rows, offset[0] %0d: %s",
             tag,
             patterns[pick%patterns.size()],
             ilike ? "ilike" : "like",
             like_nulls.size(),
             like_offsets[0],
             info.text
             ), job);
  bnd_run_one(job.text);
endtask

// Columns without a single string byte: every row empty, every row null,
// both, and offsets that go down, with offset[0] from 0 to 300. The
// multiples of 128 come first.
task automatic test_bounds_like_empty();
  int unsigned bases[$];
  max_cycles = 10_000_000;
  bnd_bring_up(5);
  for (int base = 0; base <= 300; base += 128) bases.push_back(base);
  for (int base = 0; base <= 300; base++) if (base % 128 != 0) bases.push_back(base);
  foreach (bases[k])
    for (int shape = 0; shape < 4; shape++) begin
      int unsigned base = bases[k];
      int unsigned rows = 1 + (base * 7 + shape * 13) % 50;
      string       name;
      like_rows_clear(base);
      for (int r = 0; r < rows; r++) begin
        case (shape)
          0: like_add("");
          1: like_add("", 1'b1);
          2: like_add("", r % 3 == 1);
          default: begin
            if (r % 2 == 0) like_add_down(1 + $urandom % 200);
            else like_add("");
            if (r % 5 == 4) like_nulls[like_nulls.size()-1] = 1'b1;
          end
        endcase
      end
      name = shape == 0 ? "empty rows" : shape == 1 ? "null rows" :
             shape == 2 ? "empty and null rows" : "offsets going down";
      bnd_like_run(name, base + shape, (base + shape) % 2 == 1, 1 + shape % 2);
    end
  bnd_numpy("like empty");
endtask

// Rows of 0 to 129 bytes from offset[0] of 0 to 300, so that the string
// range starts and ends inside and on the edge of a 128-byte block, with
// null rows over bytes and offsets that go down
task automatic test_bounds_like_ranges();
  int unsigned lengths          [] = '{0, 1, 2, 3, 5, 15, 16, 17, 31, 32, 40, 127, 128, 129};
  string       alphabet = "aAb";
  max_cycles = 10_000_000;
  bnd_bring_up(5);
  memory_stress(5);
  for (int base = 0; base <= 300; base++)
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned rows = 1 + (base * 11 + pass * 29) % 50;
      like_rows_clear(base);
      for (int r = 0; r < rows; r++) begin
        string text = "";
        int    length = lengths[$urandom%lengths.size()];
        if (omq_gen_chance(50)) length = $urandom % 6;
        for (int i = 0; i < length; i++) text = {text, string'(alphabet[$urandom%3])};
        if (pass == 1 && r % 7 == 3) like_add_down(1 + $urandom % 60);
        else like_add(text, omq_gen_chance(15));
      end

      // End the range on a block edge on every third job
      if (base % 3 == 0 && like_bytes.size() % 128 != 0)
        like_add(like_fill(128 - like_bytes.size() % 128, "b"));
      bnd_like_run(pass ? "ranges with offsets going down" : "ranges", base * 2 + pass,
                   (base + pass) % 2 == 1, 1 + base % 2);
    end
  bnd_numpy("like ranges");
endtask

// ==========================================================================
// Ring registers captured at a job's start
// ==========================================================================

// Wait for the DONE bit of a ring
task automatic bnd_wait_done(input int ring, input longint unsigned limit, output bit done);
  longint unsigned        start = cycle;
  bit              [31:0] status;
  do begin
    u_host.wait_cycles(20);
    u_host.read32(OMQ_REG_INT_STATUS, status);
    done = status[ring];
  end while (!done && cycle - start < limit);
endtask

// A long job at index 2^LOG2 - 1 (pass 0) or 2^LOG2 - 2 (pass 1). While it
// runs, ENABLE is cleared and BASE, SIZE and CMPL are rewritten, to a larger
// SIZE on pass 0 and a smaller one on pass 1. The job must complete at the
// captured CMPL with HEAD wrapped by the captured SIZE, and the next job
// must run from the new BASE, SIZE and CMPL.
task automatic test_bounds_ring_capture();
  bnd_bring_up(4);
  u_mem.rd_latency = 200;
  for (int log2 = 1; log2 <= 15; log2++)
    for (int pass = 0; pass < 2; pass++) begin
      int                     ring = (2 * log2 + pass) % 4;
      int unsigned            index = (1 << log2) - 1 - pass;
      int unsigned            size2;
      int unsigned            head;
      longint unsigned        base2;
      longint unsigned        cmpl2;
      omq_gen_info_t          info;
      job_t                   job;
      bit                     seen;
      bit                     done;
      bit              [31:0] data;
      string                  tag;
      if (pass == 0) size2 = log2 < 15 ? omq_gen_range(log2 + 1, 15) : 0;
      else size2 = omq_gen_range(0, log2 - 1);
      base2 = ring_base_addr(ring) + 64'h0100_0000 + 64'h40 * omq_gen_range(0, 255);
      cmpl2 = ring_cmpl_addr(ring) + 64'h0100_0000 + 64'h20 * omq_gen_range(0, 255);
      tag = $sformatf("ring %0d LOG2 %0d index %0d, SIZE %0d written in the job", ring, log2, index,
                      size2);
      expect_clear();
      mem_clear_data();
      jobs.delete();
      clear_done();

      // Long job at the chosen index
      u_host.ring_ctrl(ring, 0, 1'b0);
      u_host.ring_setup(ring, ring_base_addr(ring) + 64'h40 * pass, log2, ring_cmpl_addr(ring
                        ) + 64'h20 * pass, 0, index);
      omq_gen_uniform(tb_mem, used, knobs, next_desc(ring), omq_gen_range(5000, 8000), 2,
                      OMQ_TYPE_INT64, 1'b1, 1'b1, info);
      expect_job(ring, {tag, ": ", info.text}, job);
      u_host.write_tail(ring);
      wait_active(ring, seen);

      // New ring registers, with ENABLE clear
      u_host.ring_ctrl(ring, 0, 1'b0);
      u_host.write32(u_host.ring_reg(ring, OMQ_RING_BASE_LO), base2[31:0]);
      u_host.write32(u_host.ring_reg(ring, OMQ_RING_BASE_HI), 32'(base2[47:32]));
      u_host.write32(u_host.ring_reg(ring, OMQ_RING_SIZE), size2);
      u_host.write32(u_host.ring_reg(ring, OMQ_RING_CMPL_LO), cmpl2[31:0]);
      u_host.write32(u_host.ring_reg(ring, OMQ_RING_CMPL_HI), 32'(cmpl2[47:32]));
      u_host.read32(u_host.ring_reg(ring, OMQ_RING_CTRL), data);
      if (!data[OMQ_RCTRL_ACTIVE])
        tb_error($sformatf("%s: the job ended before its ring registers were rewritten", tag));
      u_host.expect32(u_host.ring_reg(ring, OMQ_RING_SIZE), size2);
      u_host.expect32(u_host.ring_reg(ring, OMQ_RING_BASE_LO), base2[31:0]);
      u_host.expect32(u_host.ring_reg(ring, OMQ_RING_CMPL_LO), cmpl2[31:0]);

      // The job ends with the captured registers
      bnd_wait_done(ring, 400_000, done);
      if (!done) begin
        tb_error($sformatf("%s: no DONE after 400,000 cycles", tag));
        return;
      end
      u_host.wait_cycles(20);
      u_host.read32(u_host.ring_reg(ring, OMQ_RING_HEAD), data);
      if (data[15:0] != (index + 1) % (1 << log2))
        tb_error($sformatf(
                 "%s: HEAD 0x%04h after the job, expected 0x%04h",
                 tag,
                 data[15:0],
                 (index + 1) % (1 << log2)
                 ));
      void'(check_jobs(tag));
      if (record_events.size() != 1)
        tb_error($sformatf("%s: %0d completion records, expected 1", tag, record_events.size()));

      // The next job, from the registers written during the one above
      u_host.read32(u_host.ring_reg(ring, OMQ_RING_HEAD), data);
      head = data[15:0];
      expect_clear();
      jobs.delete();
      clear_done();
      u_host.ring_base[ring] = base2;
      u_host.ring_cmpl[ring] = cmpl2;
      u_host.ring_log2[ring] = size2;
      u_host.ring_tail[ring] = head;
      if (size2 == 0) begin
        // LOG2 0 holds no work whatever TAIL says
        u_host.write32(u_host.ring_reg(ring, OMQ_RING_TAIL), head + 1);
        u_host.ring_ctrl(ring, 0, 1'b1);
        u_host.wait_cycles(3000);
        u_host.expect32(OMQ_REG_STATUS, 32'h0, 32'h9);
        u_host.expect32(u_host.ring_reg(ring, OMQ_RING_HEAD), head, 32'hffff);
        if (tb_wr_log.size() != 0) tb_error($sformatf("%s: a ring of LOG2 0 ran a job", tag));
        u_host.ring_ctrl(ring, 0, 1'b0);
        size2                  = log2;
        u_host.ring_log2[ring] = size2;
        u_host.write32(u_host.ring_reg(ring, OMQ_RING_SIZE), size2);
        u_host.write32(u_host.ring_reg(ring, OMQ_RING_TAIL), head);
      end
      omq_gen_uniform(tb_mem, used, knobs, next_desc(ring), omq_gen_range(1, 300), 2,
                      OMQ_TYPE_INT32, 1'b1, 1'b1, info);
      expect_job(ring, $sformatf("%s, next job at index %0d: %s", tag, head, info.text), job);
      u_host.write_tail(ring);
      u_host.ring_ctrl(ring, 0, 1'b1);
      bnd_wait_done(ring, 100_000, done);
      if (!done) begin
        tb_error($sformatf("%s: the next job at index %0d gave no DONE", tag, head));
        return;
      end
      u_host.wait_cycles(20);
      u_host.read32(u_host.ring_reg(ring, OMQ_RING_HEAD), data);
      if (data[15:0] != (head + 1) % (1 << size2))
        tb_error($sformatf(
                 "%s: HEAD 0x%04h after the next job, expected 0x%04h",
                 tag,
                 data[15:0],
                 (head + 1) % (1 << size2)
                 ));
      void'(check_jobs($sformatf("%s, next job", tag)));
      if (record_events.size() != 1)
        tb_error($sformatf("%s: next job wrote %0d completion records", tag, record_events.size()));
    end
endtask

// ==========================================================================
// Read responses
// ==========================================================================

// Job whose record must carry a fault status. With desc_read clear the
// descriptor counts as unread, so OPCODE and USER_TAG are zero.
task automatic bnd_post_fault(input int ring, input byte unsigned status, input bit desc_read,
                              input string text);
  job_t job;
  job.ring      = ring;
  job.index     = u_host.ring_tail[ring];
  job.slot      = u_host.ring_slot(ring, job.index);
  job.desc_addr = next_desc(ring);
  job.status    = status;
  job.rows_out  = 0;
  job.text      = text;
  omq_ref_out_regions(tb_mem, job.desc_addr, dontcare);
  omq_ref_record(tb_mem, job.desc_addr, ring, job.slot, u_host.ring_cmpl[ring], status, 0,
                 desc_read, exp_data, exp_mask);
  jobs.push_back(job);
  u_host.ring_tail[ring] = (u_host.ring_tail[ring] + 1) & 16'hffff;
endtask

// Each kind of read answered with each response set in resps, then a checked
// job of the same operator on the same ring. Kinds: 0 descriptor, 1 job
// block, 2 input values, 3 null bitmap, 4 string offsets, 5 string bytes,
// 6 a spilled SORT's scratch runs in its merge pass, 7 a partitioned
// JOIN's partition records in its second pass.
task automatic test_bounds_rresp(input bit [3:0] resps);
  string kinds[] = '{
      "descriptor",
      "job block",
      "input values",
      "null bitmap",
      "string offsets",
      "string bytes",
      "sort scratch",
      "partition records"
  };
  max_cycles = 20_000_000;
  bnd_bring_up(4);
  memory_stress(5);
  u_mem.rd_latency = 60;
  knobs.max_rows   = 1500;
  for (int code = 1; code < 4; code++)
    for (int kind = 0; kind < 8 && resps[code]; kind++) begin
      int                        ring = kind % 4;
      bit                        desc_read = kind != 0;
      bit                  [1:0] resp = 2'(code);
      byte unsigned              status = omq_ref_read_status(resp);
      longint unsigned           addr;
      longint unsigned           bytes = 32;
      omq_gen_info_t             info;
      omq_gen_join_spec_t        join_spec;
      omq_gen_part_knobs_t       pk;
      string                     text;
      expect_clear();
      mem_clear_data();
      jobs.delete();
      err_clear();
      case (kind)
        0, 1, 2, 3: begin
          omq_gen_uniform(tb_mem, used, knobs, next_desc(ring), omq_gen_range(2000, 4000), 3,
                          OMQ_TYPE_INT32, 1'b1, 1'b1, info);
          case (kind)
            0: begin
              addr  = info.desc_addr;
              bytes = 64;
            end
            1:       addr = info.job_addr + 32 * $urandom_range(1);
            2:       addr = info.values_addr[1] + 128 * omq_gen_range(1, 4 * info.rows / 128 - 1);
            default: addr = info.nulls_addr[$urandom%3] + 128 * omq_gen_range(0, info.rows / 1024);
          endcase
        end
        4, 5: begin
          int unsigned     col;
          longint unsigned span;
          like_long_job(ring, info);
          col  = like_col_of(info);
          span = omq_mem_rd(tb_mem, info.values_addr[col] + 4 * info.rows, 4);
          if (kind == 4) addr = info.values_addr[col] + 128 * omq_gen_range(1, info.rows / 32 - 1);
          else addr = info.out_values_addr[col] + 128 * omq_gen_range(1, span / 128 - 1);
        end
        6: begin
          omq_gen_sort_spec_t spec;
          longint unsigned    scratch;
          omq_gen_sort_plain_spec(omq_gen_range(5000, 9000), 1, OMQ_TYPE_INT64, spec);
          srt_orders(spec);
          omq_gen_sort_job(tb_mem, used, knobs, next_desc(ring), spec, info);
          scratch = omq_mem_rd(tb_mem, info.desc_addr + OMQ_DESC_SCR_ADDR, 8);
          addr = scratch + 128 * omq_gen_range(1, 32 * spec.rows / 128 - 2) +
              32 * $urandom_range(3);
        end
        default: begin
          longint unsigned scratch;
          omq_gen_join_plain_spec(4000, 3000, 1, OMQ_TYPE_INT64, $urandom % 4, join_spec);
          pk = omq_gen_part_default(2500);
          omq_gen_part_join(tb_mem, used, knobs, next_desc(ring), join_spec, pk, 1'b1, info);
          scratch = omq_mem_rd(tb_mem, info.desc_addr + OMQ_DESC_SCR_ADDR, 8);
          addr    = scratch + 128 * omq_gen_range(1, 32 * join_spec.rows_a / 128 - 2);
          bytes   = 128;
        end
      endcase
      text = $sformatf("RRESP %02b on the %s at 0x%0h, ring %0d", resp, kinds[kind], addr, ring);
      err_add(addr, bytes, resp, 1'b0);
      bnd_post_fault(ring, status, desc_read, {text, ": ", info.text});
      u_host.write_tail(ring);
      grp_drain(text, 2_000_000);
      void'(check_jobs(text));

      // Clean job of the same kind afterwards
      err_clear();
      expect_clear();
      jobs.delete();
      case (kind)
        0, 1, 2, 3: omq_gen_filter(tb_mem, used, knobs, next_desc(ring), info);
        4, 5:       omq_gen_like_filter(tb_mem, used, knobs, next_desc(ring), info);
        6:          omq_gen_sort(tb_mem, used, knobs, next_desc(ring), info);
        default: begin
          omq_gen_join_plain_spec(3000, 3000, 1, OMQ_TYPE_INT64, $urandom % 4, join_spec);
          omq_gen_part_join(tb_mem, used, knobs, next_desc(ring), join_spec, pk, 1'b1, info);
        end
      endcase
      post_job(ring, info);
      grp_drain({text, ", next job"}, 2_000_000);
      void'(check_jobs({text, ", next job"}));
    end
endtask

// ==========================================================================
// Test selection
// ==========================================================================

function automatic bit bounds_test_known(input string name);
  case (name)
    "bounds_const_inside", "bounds_const_outside", "bounds_const_tree", "bounds_like_empty",
    "bounds_like_ranges", "bounds_ring_capture", "bounds_rresp_err", "bounds_rresp_exokay":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic test_bounds_named(input string name);
  case (name)
    "bounds_const_inside":  test_bounds_const(1'b0);
    "bounds_const_outside": test_bounds_const(1'b1);
    "bounds_const_tree":    test_bounds_const_tree();
    "bounds_like_empty":    test_bounds_like_empty();
    "bounds_like_ranges":   test_bounds_like_ranges();
    "bounds_ring_capture":  test_bounds_ring_capture();
    "bounds_rresp_err":     test_bounds_rresp(4'b1100);
    "bounds_rresp_exokay":  test_bounds_rresp(4'b0010);
    default:                tb_error({"unknown test ", name});
  endcase
endtask
