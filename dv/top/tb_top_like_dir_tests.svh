// ============================================================================
// tb_top_like_dir_tests.svh : hand-worked and lag LIKE tests of tb_top
// ============================================================================

// ==========================================================================
// Hand-worked LIKE jobs
// ==========================================================================

// One nullable STRING column and one INT32 column, the STRING column first
// unless str_col is 1. Each leaf names one of the two columns. The FILTER
// jobs of like_smoke give the rows they must select as a mask worked out by
// hand from the Interface Specification (sections 5.5 and 6.4) and checked
// against Python's re module.

typedef struct {
  string           name;
  byte unsigned    opcode;
  int unsigned     str_col;
  byte unsigned    oper;
  string           pattern;
  int              pat_len;
  byte unsigned    pat_class[64];
  int unsigned     nleaves;
  bit              leaf_numeric[2];
  byte unsigned    leaf_op[2];
  longint unsigned leaf_const[2];
  int unsigned     nnodes;
  byte unsigned    node_op;
  byte unsigned    node_left;
  byte unsigned    node_right;
  byte unsigned    root;
  byte unsigned    status;
} ldir_job_t;

typedef struct {
  int unsigned     rows;
  longint unsigned offsets_addr;
  longint unsigned bytes_addr;
  longint unsigned nulls_addr;
  longint unsigned values_addr;
} ldir_cols_t;

// Strings, null flags and INT32 values placed in tb_mem
function automatic void ldir_put_columns(input byte unsigned text[$], input int unsigned ends[$],
                                         input bit nulls[$], input int values[$],
                                         output ldir_cols_t cols);
  longint unsigned offsets[];
  longint unsigned column [];
  byte unsigned    bytes  [];
  byte unsigned    bitmap [];
  cols.rows  = ends.size();
  offsets    = new[cols.rows + 1];
  column     = new[cols.rows];
  bytes      = new[text.size() == 0 ? 1 : text.size()];
  bitmap     = new[(cols.rows + 7) / 8];
  offsets[0] = 0;
  foreach (ends[r]) offsets[r+1] = ends[r];
  foreach (text[i]) bytes[i] = text[i];
  foreach (bitmap[i]) bitmap[i] = 8'hff;
  foreach (nulls[r]) if (nulls[r]) bitmap[r/8][r%8] = 1'b0;
  foreach (values[r]) column[r] = 64'(unsigned'(values[r]));

  cols.offsets_addr = omq_gen_alloc(used, knobs, 4 * (cols.rows + 1));
  cols.bytes_addr   = omq_gen_alloc(used, knobs, bytes.size());
  cols.nulls_addr   = omq_gen_alloc(used, knobs, bitmap.size());
  cols.values_addr  = omq_gen_alloc(used, knobs, 4 * cols.rows);
  omq_mem_write_values(tb_mem, cols.offsets_addr, cols.rows + 1, 4, offsets);
  omq_mem_write_bytes(tb_mem, cols.bytes_addr, bytes.size(), bytes);
  omq_mem_write_bytes(tb_mem, cols.nulls_addr, bitmap.size(), bitmap);
  omq_mem_write_values(tb_mem, cols.values_addr, cols.rows, 4, column);
endfunction

// Pattern with % and _ as wildcards and every other byte a literal
function automatic void ldir_pattern(ref ldir_job_t job, input string pattern);
  job.pattern = pattern;
  job.pat_len = pattern.len();
  for (int i = 0; i < 64; i++) job.pat_class[i] = OMQ_PAT_LITERAL;
  for (int i = 0; i < pattern.len(); i++) begin
    if (pattern[i] == "%") job.pat_class[i] = OMQ_PAT_ANY_SEQ;
    if (pattern[i] == "_") job.pat_class[i] = OMQ_PAT_ANY_ONE;
  end
endfunction

// One pattern leaf on the STRING column, as root
function automatic ldir_job_t ldir_single(input string name, input byte unsigned oper,
                                          input string pattern);
  ldir_job_t job;
  job.name            = name;
  job.opcode          = OMQ_OP_FILTER;
  job.str_col         = 0;
  job.oper            = oper;
  job.nleaves         = 1;
  job.leaf_numeric[0] = 1'b0;
  job.leaf_op[0]      = oper;
  job.nnodes          = 0;
  job.root            = 0;
  job.status          = OMQ_ST_OK;
  ldir_pattern(job, pattern);
  return job;
endfunction

// A leaf 0 on the INT32 column and the pattern leaf 1, under one node
function automatic ldir_job_t ldir_pair(
    input string name, input byte unsigned oper, input string pattern, input byte unsigned num_op,
    input longint unsigned num_const, input byte unsigned node_op, input byte unsigned left,
    input byte unsigned right, input byte unsigned root);
  ldir_job_t job;
  job                 = ldir_single(name, oper, pattern);
  job.nleaves         = 2;
  job.leaf_numeric[0] = 1'b1;
  job.leaf_op[0]      = num_op;
  job.leaf_const[0]   = num_const;
  job.leaf_numeric[1] = 1'b0;
  job.leaf_op[1]      = oper;
  job.nnodes          = 1;
  job.node_op         = node_op;
  job.node_left       = left;
  job.node_right      = right;
  job.root            = root;
  return job;
endfunction

// Descriptor and job block at the tail slot of ring 0. A GROUPBY keys on
// the INT32 column with COUNT(*) and gets the scratch area of a restart.
function automatic longint unsigned ldir_post(input ldir_job_t job, input ldir_cols_t cols);
  longint unsigned job_addr;
  longint unsigned out_addr;
  longint unsigned out_bytes;
  longint unsigned desc_addr;
  longint unsigned scratch_size;
  byte unsigned    block        [];
  omq_desc_t       desc;
  int unsigned     ldir_sec;
  int unsigned     str_sec;
  int unsigned     num_sec;
  int unsigned     num_col;
  int unsigned     last_sec;

  num_col   = 1 - job.str_col;
  last_sec  = job.opcode == OMQ_OP_GROUPBY ? OMQ_SEC_OPER : OMQ_SEC_LIKE;
  out_bytes = (job.opcode == OMQ_OP_GROUPBY ? 64 : 4) * cols.rows;
  job_addr  = omq_gen_alloc(used, knobs, OMQ_JOB_MAX_BYTES);
  out_addr  = omq_gen_alloc(used, knobs, out_bytes);
  omq_gen_fill_random(tb_mem, out_addr, out_bytes + 128);
  block = new[32 * (last_sec + 1)];
  foreach (block[i]) block[i] = 8'd0;

  // Header
  block[OMQ_HDR_NCOLS]   = 2;
  block[OMQ_HDR_NLEAVES] = 8'(job.nleaves);
  block[OMQ_HDR_NNODES]  = 8'(job.nnodes);
  block[OMQ_HDR_ROOT]    = job.root;
  omq_gen_put(block, OMQ_HDR_CAPACITY, 4, 32'hffff_ffff);
  omq_gen_put(block, OMQ_HDR_OUT_ADDR, 8, out_addr);
  block[OMQ_HDR_COL_TYPE+job.str_col] = OMQ_TYPE_STRING | 8'h10;
  block[OMQ_HDR_COL_TYPE+num_col]     = OMQ_TYPE_INT32;

  // Columns
  str_sec = (OMQ_SEC_COL0 + job.str_col) * OMQ_SECTION_BYTES;
  num_sec = (OMQ_SEC_COL0 + num_col) * OMQ_SECTION_BYTES;
  omq_gen_put(block, str_sec + OMQ_COL_VALUES, 8, cols.offsets_addr);
  omq_gen_put(block, str_sec + OMQ_COL_NULLS, 8, cols.nulls_addr);
  omq_gen_put(block, str_sec + OMQ_COL_STR_BYTES, 8, cols.bytes_addr);
  omq_gen_put(block, num_sec + OMQ_COL_VALUES, 8, cols.values_addr);

  // Leaves and node
  for (int l = 0; l < job.nleaves; l++) begin
    int unsigned sec = (OMQ_SEC_LEAF0 + l) * OMQ_SECTION_BYTES;
    block[sec+OMQ_LEAF_COLUMN] = 8'(job.leaf_numeric[l] ? num_col : job.str_col);
    block[sec+OMQ_LEAF_OPER]   = job.leaf_op[l];
    omq_gen_put(block, sec + OMQ_LEAF_CONST_A, 8, job.leaf_const[l]);
  end
  if (job.nnodes > 0) begin
    block[OMQ_SEC_NODE0*OMQ_SECTION_BYTES+OMQ_NODE_OPER]  = job.node_op;
    block[OMQ_SEC_NODE0*OMQ_SECTION_BYTES+OMQ_NODE_LEFT]  = job.node_left;
    block[OMQ_SEC_NODE0*OMQ_SECTION_BYTES+OMQ_NODE_RIGHT] = job.node_right;
  end

  // Pattern
  ldir_sec = OMQ_SEC_LIKE * OMQ_SECTION_BYTES;
  block[ldir_sec+OMQ_LIKE_LENGTH] = 8'(job.pat_len);
  for (int i = 0; i < job.pattern.len() && i < 64; i++) begin
    block[OMQ_SEC_PATTERN0*OMQ_SECTION_BYTES+i] = job.pattern[i];
    block[ldir_sec+OMQ_LIKE_CLASSES+i/4] |= job.pat_class[i] << (2 * (i % 4));
  end

  // Group-by operator and scratch area
  desc.scratch_addr = 0;
  desc.scratch_size = 0;
  if (job.opcode == OMQ_OP_GROUPBY) begin
    block[OMQ_SEC_OPER*OMQ_SECTION_BYTES+OMQ_OPER_KEYS]  = 1;
    block[OMQ_SEC_OPER*OMQ_SECTION_BYTES+OMQ_OPER_NAGGS] = 1;
    block[OMQ_SEC_OPER*OMQ_SECTION_BYTES+OMQ_OPER_AGG0]  = 0;
    scratch_size      = 64 * cols.rows + 8192;
    desc.scratch_addr = omq_gen_alloc(used, knobs, scratch_size);
    desc.scratch_size = scratch_size;
  end
  omq_mem_write_bytes(tb_mem, job_addr, block.size(), block);

  // Descriptor
  desc_addr     = next_desc(0);
  desc.opcode   = job.opcode;
  desc.flags    = 0;
  desc.job_len  = block.size();
  desc.job_addr = job_addr;
  desc.rows_a   = cols.rows;
  desc.rows_b   = 0;
  desc.user_tag = omq_gen_rand64();
  omq_gen_write_desc(tb_mem, desc_addr, desc);
  return out_addr;
endfunction

// Runs one job and compares its record and selection vector with the rows
// that the expected mask (bit r for row r) selects
task automatic ldir_run(input ldir_job_t job, input ldir_cols_t cols, input bit expected[$]);
  longint unsigned out_addr;
  longint unsigned cmpl_addr;
  int unsigned     slot;
  int unsigned     want      [$];
  byte unsigned    status;
  longint unsigned rows_out;

  foreach (expected[r]) if (expected[r]) want.push_back(r);
  if (job.status != OMQ_ST_OK) want.delete();
  slot      = u_host.ring_slot(0, u_host.ring_tail[0]);
  cmpl_addr = u_host.ring_cmpl[0] + 32 * slot;
  out_addr  = ldir_post(job, cols);
  omq_mem_wr(tb_mem, cmpl_addr, 8, 0);
  u_host.ring_tail[0] = (u_host.ring_tail[0] + 1) & 16'hffff;
  u_host.write_tail(0);
  wait_drain();

  status   = omq_mem_rd8(tb_mem, cmpl_addr + 1);
  rows_out = omq_mem_rd(tb_mem, cmpl_addr + 24, 8);
  if (omq_mem_rd8(tb_mem, cmpl_addr) != 8'd1) tb_error($sformatf("%s: no record", job.name));
  if (status != job.status)
    tb_error($sformatf("%s: status 0x%02h, expected 0x%02h", job.name, status, job.status));
  if (rows_out != want.size())
    tb_error($sformatf("%s: %0d rows out, expected %0d", job.name, rows_out, want.size()));
  foreach (want[i]) begin
    longint unsigned row;
    row = omq_mem_rd(tb_mem, out_addr + 4 * i, 4);
    if (row != want[i])
      tb_error($sformatf("%s: selection %0d is row %0d, expected %0d", job.name, i, row, want[i]));
  end
  $display("%s: status 0x%02h, %0d rows selected", job.name, status, rows_out);
endtask

function automatic void ldir_text(ref byte unsigned text[$], ref int unsigned ends[$],
                                  input string value);
  for (int i = 0; i < value.len(); i++) text.push_back(value[i]);
  ends.push_back(text.size());
endfunction

function automatic void ldir_mask(ref bit expected[$], input int unsigned rows,
                                  input longint unsigned mask);
  expected.delete();
  for (int r = 0; r < rows; r++) expected.push_back(mask[r]);
endfunction

task automatic test_like_smoke();
  byte unsigned text    [$];
  int unsigned  ends    [$];
  bit           nulls   [$];
  int           values  [$];
  bit           expected[$];
  string        row_text[14];
  ldir_cols_t   cols;
  ldir_job_t    job;
  localparam byte unsigned REF_NODE0 = 8'd16;
  localparam byte unsigned REF_NOT = 8'h80;

  bring_up(4);
  memory_stress(10);
  u_mem.rd_latency = 40;
  mem_clear_data();

  // Rows 3 and 12 are null, row 3 over bytes that would match "a%b_"
  row_text = '{
      "ab",
      "abc",
      "axxbz",
      "abz",
      "",
      "Abc",
      "a_b%",
      "abbb",
      "xab1",
      "aqqqqqqqqqqqqqqqqqqqqqqqqqqqqqqb9",
      "ab~",
      "abcd",
      "",
      "B"
  };
  values = '{0, 200, 0, 260, 0, 0, 0, 0, 0, 0, 0, 300, 0, 0};
  foreach (row_text[r]) begin
    ldir_text(text, ends, row_text[r]);
    nulls.push_back(r == 3 || r == 12);
  end
  ldir_put_columns(text, ends, nulls, values, cols);

  job = ldir_single("like a%b_", OMQ_CMP_LIKE, "a%b_");
  ldir_mask(expected, 14, 14'h06c6);
  ldir_run(job, cols, expected);

  // c1 > 100 OR NOT (c0 ILIKE '%AB%'), with the LIKE leaf in position 1
  job = ldir_pair(
      "ilike or not",
      OMQ_CMP_ILIKE,
      "%AB%",
      OMQ_CMP_GT,
      100,
      OMQ_NODE_OR,
      8'd0,
      REF_NOT | 8'd1,
      REF_NODE0
  );
  ldir_mask(expected, 14, 14'h2a5e);
  ldir_run(job, cols, expected);

  job = ldir_single("like empty", OMQ_CMP_LIKE, "");
  ldir_mask(expected, 14, 14'h0010);
  ldir_run(job, cols, expected);

  job      = ldir_single("not like %", OMQ_CMP_LIKE, "%");
  job.root = REF_NOT;
  ldir_mask(expected, 14, 14'h0000);
  ldir_run(job, cols, expected);

  // NOT (c0 LIKE '%b%' AND c1 > 250): null AND true stays unknown (row 3),
  // null AND false is false (row 12)
  job = ldir_pair(
      "not (like and)",
      OMQ_CMP_LIKE,
      "%b%",
      OMQ_CMP_GT,
      250,
      OMQ_NODE_AND,
      8'd1,
      8'd0,
      REF_NOT | REF_NODE0
  );
  ldir_mask(expected, 14, 14'h37f7);
  ldir_run(job, cols, expected);

  job = ldir_single("ilike A%", OMQ_CMP_ILIKE, "A%");
  ldir_mask(expected, 14, 14'h0ee7);
  ldir_run(job, cols, expected);

  // Class 3 is a literal
  job              = ldir_single("like class 3", OMQ_CMP_LIKE, "ab");
  job.pat_class[1] = 8'd3;
  ldir_mask(expected, 14, 14'h0001);
  ldir_run(job, cols, expected);

  job         = ldir_single("pattern long", OMQ_CMP_LIKE, "a%");
  job.pat_len = OMQ_MAX_PATTERN + 1;
  job.status  = OMQ_ST_PATTERN_LONG;
  ldir_mask(expected, 14, 14'h0000);
  ldir_run(job, cols, expected);
endtask

// ==========================================================================
// LIKE verdicts behind long strings
// ==========================================================================

// Row r holds 40 + (7r mod 90) bytes of x, with y as the last byte when r is
// a multiple of 3, and is null when r mod 11 is 5. c1 holds r. With
// c0 LIKE '%y' OR c1 < 50, row r is selected when r < 50, or when r is a
// multiple of 3 and not null. Each row takes several string transfers, so
// one-beat batches wait in the filter buffer for their verdicts.
task automatic test_like_lag();
  byte unsigned text        [$];
  int unsigned  ends        [$];
  bit           nulls       [$];
  int           values      [$];
  bit           expected    [$];
  ldir_cols_t   cols;
  ldir_job_t    job;
  int unsigned  rows = 2000;

  bring_up(4);
  memory_stress(10);
  u_mem.rd_latency = 100;
  mem_clear_data();
  for (int r = 0; r < rows; r++) begin
    int unsigned length = 40 + (7 * r) % 90;
    for (int i = 0; i < length; i++) text.push_back(i == length - 1 && r % 3 == 0 ? "y" : "x");
    ends.push_back(text.size());
    nulls.push_back(r % 11 == 5);
    values.push_back(r);
    expected.push_back(r < 50 || (r % 3 == 0 && r % 11 != 5));
  end
  ldir_put_columns(text, ends, nulls, values, cols);
  job = ldir_pair("like lag", OMQ_CMP_LIKE, "%y", OMQ_CMP_LT, 50, OMQ_NODE_OR, 8'd1, 8'd0, 8'd16);
  ldir_run(job, cols, expected);
endtask

// ==========================================================================
// LIKE verdict one beat behind its batch
// ==========================================================================

// Lag of each LIKE verdict at the ports of omq_flt, in cycles from the last
// beat of its batch to the verdict. Verdicts taken before that beat are
// counted in bin 0. A verdict one cycle behind the last beat, with the
// first beat of the next batch taken in the same cycle, arrives one beat
// behind its batch.
longint unsigned lag_beats   [$];
longint unsigned lag_verdicts[$];
longint unsigned lag_count   [5];
longint unsigned lag_one_beat;

function automatic int lag_bin(input longint lag);
  if (lag < 0) return 0;
  if (lag <= 2) return 1 + int'(lag);
  return 4;
endfunction

always @(posedge clk) begin
  if (!rst_n || u_dut.u_flt.cmd_phase_start_i || u_dut.u_flt.cmd_phase_flush_i) begin
    lag_beats.delete();
    lag_verdicts.delete();
  end else begin
    bit beat;
    bit last_beat;
    beat      = u_dut.u_flt.rd_bat_valid_i && u_dut.u_flt.rd_bat_ready_o;
    last_beat = beat && u_dut.u_flt.rd_bat_last_beat_i;
    if (last_beat) begin
      if (lag_verdicts.size() != 0) begin
        lag_count[0]++;
        void'(lag_verdicts.pop_front());
      end else begin
        lag_beats.push_back(cycle);
      end
    end
    if (u_dut.u_flt.lk_valid_i && u_dut.u_flt.lk_ready_o) begin
      if (lag_beats.size() != 0) begin
        longint lag;
        lag = longint'(cycle - lag_beats.pop_front());
        lag_count[lag_bin(lag)]++;
        if (lag == 1 && beat && u_dut.u_flt.rd_bat_beat_i == 0) lag_one_beat++;
      end else begin
        lag_verdicts.push_back(cycle);
      end
    end
  end
end

function automatic void lag_clear();
  foreach (lag_count[i]) lag_count[i] = 0;
  lag_one_beat = 0;
endfunction

// One STRING column after zero to seven INT64 columns, so that a batch
// takes one to eight beats, with strings around two bytes a beat of the
// batch. The string side then carries a batch in about the cycles that the
// batch side takes, and the verdicts land around the last beats.
task automatic test_like_lag_one_beat();
  omq_gen_spec_t spec;
  omq_gen_info_t info;
  int unsigned   latencies[] = '{1, 30, 100, 200};
  like_bring_up(5);
  lag_clear();
  for (int numeric = 0; numeric < 8; numeric++) begin
    u_mem.rd_latency = latencies[numeric%4];
    memory_stress(numeric % 2 ? 5 : 0);
    for (int shape = 0; shape < 6; shape++) begin
      int width = 2 * (numeric + 1) + shape - 3;
      omq_gen_plain_spec(omq_gen_range(400, 1600), numeric + 1, OMQ_TYPE_INT64, 1'b0, 1'b0, spec);
      spec.type_code[numeric] = OMQ_TYPE_STRING;
      spec.nullable[numeric]  = shape == 5;
      spec.null_pct[numeric]  = 20;
      spec.leaf_col[0]        = numeric;
      spec.leaf_op[0]         = shape % 2 ? OMQ_CMP_ILIKE : OMQ_CMP_LIKE;
      spec.str_min            = width > 2 ? width - 2 : 0;
      spec.str_max            = width > 0 ? width + 2 : 2;
      spec.str_bytes          = OMQ_STR_CASE;
      spec.pat_derive         = 1'b1;
      omq_gen_build(tb_mem, used, knobs, next_desc(0), spec, info);
      add_job($sformatf("lag %0d INT64 columns, strings of %0d to %0d bytes", numeric,
                        spec.str_min, spec.str_max), info);
    end
    flush_batch($sformatf("lag with %0d INT64 columns", numeric), 1'b1);
  end
  $display("like lag: verdicts before their last beat %0d, with it %0d, 1 cycle after %0d (%0d with the next batch's first beat), 2 after %0d, later %0d",
           lag_count[0], lag_count[1], lag_count[2], lag_one_beat, lag_count[3], lag_count[4]);
  if (lag_one_beat == 0)
    tb_error("like lag: no verdict came one beat behind its batch");
endtask

// ==========================================================================
// Random FILTER jobs with LIKE leaves
// ==========================================================================

task automatic test_like_rings();
  omq_gen_info_t info;
  bring_up(4);
  memory_stress(15);
  knobs.max_rows   = 800;
  knobs.string_pct = 40;
  knobs.allow_like = 1'b1;
  for (int batch = 0; batch < 6; batch++) begin
    expect_clear();
    mem_clear_data();
    jobs.delete();
    for (int i = 0; i < 12; i++) begin
      int ring;
      ring = $urandom_range(3);
      if (i % 3 == 0) omq_gen_like_base(tb_mem, used, knobs, next_desc(ring), 1, info);
      else omq_gen_filter(tb_mem, used, knobs, next_desc(ring), info);
      post_job(ring, info, 1'b0);
    end
    for (int r = 0; r < 4; r++) u_host.write_tail(r);
    u_mem.rd_latency = $urandom_range(1, 250);
    wait_drain();
    void'(check_jobs($sformatf("like batch %0d", batch)));
  end
endtask

// ==========================================================================
// GROUPBY restart with a LIKE leaf
// ==========================================================================

// 12,000 distinct INT32 keys in column 0 and strings in column 1. Rows whose
// string starts with k and is not null are selected, about 8,860 of them,
// which is more than the table's 8,192 groups, so the job restarts
// partitioned and filters its rows again in HISTOGRAM and SCATTER. The
// records and the status come from the model.
task automatic test_like_groupby_restart();
  byte unsigned text         [$];
  int unsigned  ends         [$];
  bit           nulls        [$];
  int           values       [$];
  ldir_cols_t   cols;
  ldir_job_t    job;
  job_t         model_job;
  int unsigned  rows = 12000;

  bring_up(4);
  memory_stress(10);
  u_mem.rd_latency = 60;
  expect_clear();
  mem_clear_data();
  jobs.delete();
  for (int r = 0; r < rows; r++) begin
    text.push_back(r % 5 == 0 ? "z" : "k");
    for (int i = 0; i < r % 4; i++) text.push_back(8'(97 + i));
    ends.push_back(text.size());
    nulls.push_back(r % 13 == 7);
    values.push_back(r * 3 + 1);
  end
  ldir_put_columns(text, ends, nulls, values, cols);
  job         = ldir_single("groupby like restart", OMQ_CMP_LIKE, "k%");
  job.opcode  = OMQ_OP_GROUPBY;
  job.str_col = 1;
  void'(ldir_post(job, cols));
  expect_job(0, job.name, model_job);
  if (model_job.status != OMQ_ST_OK || model_job.rows_out <= OMQ_MAX_GROUPS)
    tb_error($sformatf(
             "model gives status 0x%02h and %0d groups, not a restart",
             model_job.status,
             model_job.rows_out
             ));
  u_host.write_tail(0);
  wait_drain();
  void'(check_jobs("groupby like restart"));
endtask
