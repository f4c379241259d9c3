// ============================================================================
// tb_top_like_tests.svh : LIKE and ILIKE tests of omq_top
// ============================================================================

// ==========================================================================
// Setup
// ==========================================================================

// The model expects LIKE in the build, so a build without it fails every
// LIKE job with UNSUPPORTED rather than passing them unchecked
task automatic like_bring_up(input int unsigned log2 = 5);
  bit [31:0] caps;
  bring_up(log2);
  model_caps = CAPS | (32'h1 << OMQ_CAPS_LIKE);
  u_host.read32(OMQ_REG_CAPS, caps);
  if (!caps[OMQ_CAPS_LIKE]) tb_error($sformatf("CAPS reads 0x%08h: LIKE is not in this build", caps));
  expect_clear();
  mem_clear_data();
  jobs.delete();
  head_seen = 0;
endtask

// ==========================================================================
// Rows and patterns of directed jobs
// ==========================================================================

longint unsigned like_offsets [$];
byte unsigned    like_bytes   [$];
bit              like_nulls   [$];
byte unsigned    like_pat     [$];
byte unsigned    like_cls     [$];

// offset[0] is base, with base bytes of filler below it
function automatic void like_rows_clear(input int unsigned base = 0);
  like_offsets.delete();
  like_bytes.delete();
  like_nulls.delete();
  repeat (base) like_bytes.push_back("q");
  like_offsets.push_back(base);
endfunction

function automatic void like_add(input string text, input bit is_null = 1'b0);
  for (int i = 0; i < text.len(); i++) like_bytes.push_back(text[i]);
  like_offsets.push_back(like_bytes.size());
  like_nulls.push_back(is_null);
endfunction

function automatic void like_add_bytes(input byte unsigned data[$], input bit is_null = 1'b0);
  foreach (data[i]) like_bytes.push_back(data[i]);
  like_offsets.push_back(like_bytes.size());
  like_nulls.push_back(is_null);
endfunction

// A row whose offset[r + 1] is below offset[r] by drop bytes
function automatic void like_add_down(input int unsigned drop);
  longint unsigned last = like_offsets[$];
  like_offsets.push_back(last > drop ? last - drop : 0);
  like_nulls.push_back(1'b0);
endfunction

function automatic string like_fill(input int unsigned count, input byte unsigned c = "a");
  string text = "";
  repeat (count) text = {text, string'(c)};
  return text;
endfunction

// % and _ are wildcards, every other character a literal byte
function automatic void like_pattern(input string text);
  like_pat.delete();
  like_cls.delete();
  for (int i = 0; i < text.len(); i++) begin
    like_pat.push_back(text[i]);
    like_cls.push_back(text[i] == "%" ? OMQ_PAT_ANY_SEQ :
                       text[i] == "_" ? OMQ_PAT_ANY_ONE : OMQ_PAT_LITERAL);
  end
endfunction

// Pattern with the class of each byte given as a digit
function automatic void like_pattern_classes(input string text, input string classes);
  like_pat.delete();
  like_cls.delete();
  for (int i = 0; i < text.len(); i++) begin
    like_pat.push_back(text[i]);
    like_cls.push_back(classes[i] - "0");
  end
endfunction

// FILTER job over the rows above with one LIKE or ILIKE leaf on column
// like_col of ncols. The other columns are nullable INT32 and projected.
// length overrides the pattern length field when not negative.
task automatic like_post(input string tag, input byte unsigned oper, input int unsigned like_col = 0,
                         input int unsigned ncols = 1, input int length = -1);
  omq_gen_spec_t   spec;
  omq_gen_info_t   info;
  longint unsigned offsets[];
  byte unsigned    strings[];
  byte unsigned    bitmap[];
  int unsigned     rows = like_nulls.size();

  omq_gen_plain_spec(rows, ncols, OMQ_TYPE_INT32, 1'b1, 1'b1, spec);
  spec.type_code[like_col] = OMQ_TYPE_STRING;
  spec.project[like_col]   = 1'b0;
  spec.leaf_col[0]         = like_col;
  spec.leaf_op[0]          = oper;
  spec.pat_len             = length >= 0 ? length : like_pat.size();
  for (int i = 0; i < 64; i++) begin
    spec.pat[i]       = i < like_pat.size() ? like_pat[i] : 8'($urandom);
    spec.pat_class[i] = i < like_cls.size() ? like_cls[i] : 8'($urandom % 4);
  end

  offsets = new[rows + 1];
  foreach (offsets[r]) offsets[r] = like_offsets[r];
  strings = new[like_bytes.size()];
  foreach (strings[i]) strings[i] = like_bytes[i];
  omq_gen_place(tb_mem, used, knobs, next_desc(0), spec, 1'b1, offsets, strings, info);

  // Exact nulls of the string column
  bitmap = new[(rows + 7) / 8];
  foreach (bitmap[i]) bitmap[i] = 8'($urandom);
  foreach (like_nulls[r]) bitmap[r/8][r%8] = !like_nulls[r];
  omq_mem_write_bytes(tb_mem, info.nulls_addr[like_col], bitmap.size(), bitmap);

  add_job({tag, oper == OMQ_CMP_ILIKE ? " ilike" : " like"}, info);
endtask

task automatic like_post_both(input string tag);
  like_post(tag, OMQ_CMP_LIKE);
  like_post(tag, OMQ_CMP_ILIKE);
endtask

// ==========================================================================
// Beat boundaries of the string stream
// ==========================================================================

// Rows of non-null, non-empty strings fill the 16-byte transfers of the
// string stream back to back, so a filler row of shift bytes moves every
// later byte by shift slots. Offsets start on a 128-byte boundary unless
// base says otherwise.
task automatic test_like_beat();
  string patterns[] = '{"%xyz%", "%xyz", "xyz%", "%x_z%", "%xy%z%", "_%xyz%", "%y%"};
  like_bring_up();

  // Match start and end swept over every slot of a transfer
  for (int shift = 0; shift <= 17; shift++)
    foreach (patterns[k]) begin
      like_rows_clear(shift == 17 ? 5 : 0);
      if (shift > 0) like_add(like_fill(shift, "b"));
      for (int position = 0; position <= 21; position++)
        like_add({like_fill(position), "xyz", like_fill(21 - position)});
      like_add("xyz");
      like_add({like_fill(13), "xyz"});
      like_add({like_fill(29), "xyz"});
      like_pattern(patterns[k]);
      like_post($sformatf("beat shift %0d %s", shift, patterns[k]), OMQ_CMP_LIKE);
    end

  // Strings that end on a boundary: 16-, 32- and 48-byte rows
  for (int width = 16; width <= 48; width += 16) begin
    like_rows_clear();
    for (int r = 0; r < 40; r++) begin
      string text = "";
      repeat (width) text = {text, string'(r % 3 == 0 ? "x" : ($urandom % 2 ? "x" : "y"))};
      if (r % 4 == 1) text[width-1] = "z";
      if (r % 4 == 2) text[0] = "z";
      like_add(text);
    end
    foreach (patterns[k]) begin
      like_pattern(patterns[k]);
      like_post($sformatf("width %0d %s", width, patterns[k]), OMQ_CMP_LIKE);
    end
    like_pattern("%z");
    like_post_both($sformatf("width %0d ends z", width));
    like_pattern("z%");
    like_post_both($sformatf("width %0d starts z", width));
    like_pattern({like_fill(width - 1, "_"), "z"});
    like_post_both($sformatf("width %0d fixed length", width));
    like_pattern({like_fill(width, "_")});
    like_post_both($sformatf("width %0d exact length", width));
  end

  // Literal patterns of 15, 16 and 17 bytes against rows of those lengths
  for (int width = 15; width <= 17; width++) begin
    string text = "";
    for (int i = 0; i < width; i++) text = {text, string'(8'("a" + i))};
    like_rows_clear(width == 16 ? 16 : 0);
    like_add(text);
    like_add({text, "a"});
    like_add(text.substr(1, width - 1));
    like_add(text);
    like_add({"a", text});
    like_pattern(text);
    like_post_both($sformatf("literal %0d", width));
    like_pattern({"%", text.substr(width - 3, width - 1)});
    like_post_both($sformatf("suffix of %0d", width));
  end
  flush_batch("like beat", 1'b1);
  like_cover("like beat", 1'b1, 1'b0);
endtask

// ==========================================================================
// Special patterns, empty, null and long strings
// ==========================================================================

function automatic void like_special_rows();
  string row64 = "";
  string kib   = "";
  for (int i = 0; i < 64; i++) row64 = {row64, string'(8'("a" + i % 26))};
  for (int i = 0; i < 1024; i++) kib = {kib, string'(8'("a" + (i * 7) % 5))};
  like_rows_clear();
  like_add("");
  like_add("abc", 1'b1);
  like_add("", 1'b1);
  like_add("a");
  like_add("A");
  like_add("ab");
  like_add("abc");
  like_add("%");
  like_add("_");
  like_add("a%c");
  like_add("ba");
  like_add("aa");
  like_add("");
  like_add("abcdefghijklmnop");
  like_add("abcdefghijklmnopq");
  like_add(row64);
  like_add({row64, "z"});
  like_add(row64.substr(0, 62));
  like_add(kib);
  like_add({kib, "needle"});
  like_add({"needle", kib});
  like_add(kib, 1'b1);
  like_add("");
endfunction

task automatic test_like_patterns();
  string row64 = "";
  string mixed = "";
  like_bring_up();
  for (int i = 0; i < 64; i++) row64 = {row64, string'(8'("a" + i % 26))};
  for (int i = 0; i < 64; i++) mixed = {mixed, string'(i % 5 == 0 ? "_" : row64[i])};
  like_special_rows();

  // Wildcard-only and anchored patterns
  begin
    string patterns[] = '{"", "%", "%%", "%%%%", "%%a%%", "_", "__", "_%", "%_", "_a%", "%a_",
                          "_%_", "a%%c", "%%_%%", "a", "abc", "%c", "a%", "%needle", "needle%",
                          "%needle%", "%b%", "___"};
    foreach (patterns[k]) begin
      like_pattern(patterns[k]);
      like_post_both($sformatf("pattern '%s'", patterns[k]));
    end
  end

  // Class 3 bytes are literal, whatever the byte
  like_pattern_classes("a%c", "030");
  like_post_both("class 3 percent");
  like_pattern_classes("_", "3");
  like_post_both("class 3 underscore");
  like_pattern_classes("%a%", "232");
  like_post_both("class 3 a");

  // 64-byte patterns
  like_pattern(row64);
  like_post_both("64 literal bytes");
  like_pattern(mixed);
  like_post_both("64 bytes with underscores");
  like_pattern({"%", row64.substr(1, 62), "%"});
  like_post_both("64 bytes between percents");
  like_pattern({"%", row64.substr(2, 63), "z"});
  like_post_both("64 bytes with a suffix");

  // Pattern lengths above 64 end the job with PATTERN_LONG
  like_pattern(row64);
  like_post("length 65", OMQ_CMP_LIKE, 0, 1, 65);
  like_post("length 65", OMQ_CMP_ILIKE, 0, 1, 65);
  like_post("length 128", OMQ_CMP_LIKE, 0, 1, 128);
  like_post("length 255", OMQ_CMP_ILIKE, 0, 1, 255);
  like_post("length 64 field", OMQ_CMP_LIKE, 0, 1, 64);
  flush_batch("like patterns", 1'b1);

  // Empty and null rows only, and a job of no rows
  like_rows_clear();
  for (int r = 0; r < 40; r++) like_add(r % 3 == 0 ? "ab" : "", r % 2 == 1);
  begin
    string patterns[] = '{"", "%", "_", "ab", "%%"};
    foreach (patterns[k]) begin
      like_pattern(patterns[k]);
      like_post_both($sformatf("empty and null rows '%s'", patterns[k]));
    end
  end
  like_rows_clear();
  like_pattern("%");
  like_post_both("no rows");
  flush_batch("like empty rows", 1'b1);
  like_cover("like patterns", 1'b0, 1'b1);
endtask

// 1 KiB strings, with needles near both ends and across transfers
task automatic test_like_long();
  like_bring_up();
  for (int n = 0; n < 6; n++) begin
    like_rows_clear(n * 7);
    for (int r = 0; r < 48; r++) begin
      string text = "";
      int    length = r % 3 == 0 ? 1024 : omq_gen_range(1000, 1100);
      for (int i = 0; i < length; i++) text = {text, string'(8'("a" + $urandom % 3))};
      if (r % 4 == 1) text = {text.substr(0, length - 7), "needle"};
      if (r % 4 == 2) text = {"needle", text.substr(6, length - 1)};
      if (r % 4 == 3) begin
        int at = $urandom % (length - 6);
        text = {text.substr(0, at - 1), "NEEDLE", text.substr(at + 6, length - 1)};
      end
      like_add(text, r % 11 == 5);
    end
    like_pattern("%needle");
    like_post_both("long suffix");
    like_pattern("needle%");
    like_post_both("long prefix");
    like_pattern("%needle%");
    like_post_both("long infix");
    like_pattern("%n_e_l_%");
    like_post_both("long infix with underscores");
    like_pattern({"%", like_fill(60, "_"), "%"});
    like_post_both("long underscores");
    like_pattern("%a%b%c%a%b%c%a%b%c%");
    like_post_both("long percents");
  end
  flush_batch("like long", 1'b1);
endtask

// ==========================================================================
// Offsets that go down
// ==========================================================================

// A row whose end offset is below its start is empty. The rows after it
// start at the largest offset so far, not at their own lower offset, so
// they hold none of the bytes of earlier rows.
task automatic test_like_offsets_down();
  string patterns[] = '{"abc", "a%", "%c", "___", "%b%", "", "%"};
  like_bring_up();
  like_rows_clear();
  like_add("xyzxyz");
  like_add_down(3);
  like_add("abc");
  like_add("ab");
  like_add_down(2);
  like_add("c");
  like_add("");
  like_add_down(40);
  like_add("abc");
  like_add("abcabc", 1'b1);
  like_add_down(1);
  like_add_down(1);
  like_add("bc");
  like_add("abcdefghijklmnopqrstuvwxyz");
  like_add_down(20);
  like_add("");
  foreach (patterns[k]) begin
    like_pattern(patterns[k]);
    like_post_both($sformatf("offsets down '%s'", patterns[k]));
  end
  flush_batch("like offsets down", 1'b1);
endtask

// ==========================================================================
// ILIKE folding
// ==========================================================================

// Only 0x41 to 0x5A fold. The bytes next to both letter ranges and the
// upper half, whose Latin-1 letters differ by 0x20 too, must not.
task automatic test_like_ilike();
  byte unsigned probes[$];
  like_bring_up();
  probes = '{8'h40, 8'h41, 8'h5A, 8'h5B, 8'h60, 8'h61, 8'h7A, 8'h7B, 8'h20, 8'h00, 8'h7F};
  for (int b = 8'h80; b <= 8'hFF; b += 8) probes.push_back(8'(b + ($urandom % 8)));
  probes.push_back(8'hC1);
  probes.push_back(8'hE1);
  probes.push_back(8'hFF);

  // Every byte as a one-byte row, and as the middle of three
  like_rows_clear();
  for (int b = 0; b < 256; b++) like_add_bytes('{8'(b)});
  for (int b = 0; b < 256; b++) like_add_bytes('{8'h78, 8'(b), 8'h79});
  foreach (probes[k]) begin
    like_pat     = '{probes[k]};
    like_cls     = '{OMQ_PAT_LITERAL};
    like_post($sformatf("byte %02h", probes[k]), OMQ_CMP_LIKE);
    like_post($sformatf("byte %02h", probes[k]), OMQ_CMP_ILIKE);
    like_pat     = '{8'h78, probes[k], 8'h79};
    like_cls     = '{OMQ_PAT_LITERAL, OMQ_PAT_LITERAL, OMQ_PAT_LITERAL};
    like_post($sformatf("x byte %02h y", probes[k]), OMQ_CMP_ILIKE);
    like_pat     = '{probes[k], 8'h25};
    like_cls     = '{3, OMQ_PAT_ANY_SEQ};
    like_post($sformatf("class 3 byte %02h", probes[k]), OMQ_CMP_ILIKE);
  end
  flush_batch("ilike bytes", 1'b1);

  // Mixed-case words
  like_rows_clear();
  begin
    string words[] = '{"Hello", "hello", "HELLO", "hElLo", "h@llo", "H`LLO", "[hello]", "{HELLO}",
                       "hellO!", "HELLOHELLO", "", "hell", "ZzZz", "zZzZ"};
    string patterns[] = '{"hello", "HELLO", "%LL%", "h_llo", "[%]", "{%}", "%@%", "%`%", "zzzz",
                          "ZZ%"};
    foreach (words[i]) like_add(words[i], i == 3);
    foreach (patterns[k]) begin
      like_pattern(patterns[k]);
      like_post_both($sformatf("words '%s'", patterns[k]));
    end
  end
  flush_batch("ilike words", 1'b1);
  like_cover("like ilike", 1'b0, 1'b1);
endtask

// ==========================================================================
// LIKE with numeric leaves
// ==========================================================================

// Two or three leaves under AND or OR with NOT on either edge or the
// root, 30 percent nulls in every column and the LIKE column at each
// position
task automatic test_like_tree();
  omq_gen_spec_t spec;
  omq_gen_info_t info;
  like_bring_up();
  for (int like_col = 0; like_col < 8; like_col++)
    for (int shape = 0; shape < 10; shape++) begin
      int unsigned other = (like_col + 1 + $urandom % 7) % 8;
      int unsigned third = (other + 1 + $urandom % 6) % 8;
      if (third == like_col) third = (third + 1) % 8;
      omq_gen_plain_spec(omq_gen_range(50, 400), 8, OMQ_TYPE_INT32, 1'b1, 1'b1, spec);
      for (int c = 0; c < 8; c++) begin
        spec.type_code[c] = (c + shape) % 7;
        spec.null_pct[c]  = 30;
        spec.spread[c]    = 0;
      end
      spec.type_code[like_col] = OMQ_TYPE_STRING;
      spec.project[like_col]   = 1'b0;
      spec.str_min             = 0;
      spec.str_max             = 12;
      spec.str_bytes           = OMQ_STR_CASE;
      spec.pat_derive          = 1'b1;

      // Leaves: LIKE first or second, a comparison, and for shapes 8 and 9
      // a null test
      spec.nleaves                = shape < 8 ? 2 : 3;
      spec.leaf_col[shape%2]      = like_col;
      spec.leaf_op[shape%2]       = like_col % 2 ? OMQ_CMP_ILIKE : OMQ_CMP_LIKE;
      spec.leaf_col[1-shape%2]    = other;
      spec.leaf_op[1-shape%2]     = $urandom % 7;
      spec.leaf_col[2]            = third;
      spec.leaf_op[2]             = shape == 8 ? OMQ_CMP_IS_NULL : OMQ_CMP_NOT_NULL;

      // Tree: node 0 joins leaves 0 and 1 under AND (shapes 0 to 3) or OR
      // with NOT nowhere, on the left, on the right or on the root, and
      // node 1 joins node 0 and leaf 2
      spec.node_op[0]    = shape / 4 == 1 ? 1 : 0;
      spec.node_left[0]  = 8'h00 | (shape % 4 == 1 ? 8'h80 : 8'h00);
      spec.node_right[0] = 8'h01 | (shape % 4 == 2 ? 8'h80 : 8'h00);
      spec.node_op[1]    = shape == 8 ? 1 : 0;
      spec.node_left[1]  = OMQ_REF_NODE_BASE;
      spec.node_right[1] = 8'h02 | (shape == 9 ? 8'h80 : 8'h00);
      spec.root          = (spec.nleaves == 2 ? OMQ_REF_NODE_BASE : OMQ_REF_NODE_BASE + 1) |
                           (shape % 4 == 3 ? 8'h80 : 8'h00);
      spec.tree_set      = 1'b1;
      omq_gen_build(tb_mem, used, knobs, next_desc(0), spec, info);
      add_job($sformatf("like column %0d shape %0d", like_col, shape), info);
    end
  flush_batch("like tree", 1'b1);
endtask

// ==========================================================================
// Random LIKE jobs
// ==========================================================================

task automatic test_like_random();
  omq_gen_info_t info;
  int unsigned   njobs = 96;
  void'($value$plusargs("JOBS=%d", njobs));
  like_bring_up(4);
  memory_stress(15);
  knobs.max_rows = 1500;
  for (int batch = 0; batch < (njobs + 11) / 12; batch++) begin
    expect_clear();
    mem_clear_data();
    jobs.delete();
    for (int i = 0; i < 12; i++) begin
      int ring;
      ring = $urandom_range(3);
      omq_gen_like_filter(tb_mem, used, knobs, next_desc(ring), info);
      post_job(ring, info, 1'b0);
    end
    for (int r = 0; r < 4; r++) u_host.write_tail(r);
    u_mem.rd_latency = $urandom_range(1, 250);
    wait_drain();
    void'(check_jobs($sformatf("like random batch %0d", batch)));
  end
endtask

// ==========================================================================
// Abort, read errors and reset in mid-scan
// ==========================================================================

// Long LIKE scan over non-null strings of 0 to 40 bytes, every byte read
function automatic void like_long_job(input int ring, output omq_gen_info_t info);
  omq_gen_spec_t spec;
  omq_gen_like_spec(knobs, 8, spec);
  spec.rows         = omq_gen_range(6000, 20000);
  spec.str_min      = 0;
  spec.str_max      = 40;
  spec.str_down_pct = 0;
  spec.cap_mode     = OMQ_CAP_ENOUGH;
  for (int c = 0; c < 8; c++) spec.nullable[c] = 1'b0;
  omq_gen_build(tb_mem, used, knobs, next_desc(ring), spec, info);
endfunction

function automatic int unsigned like_col_of(input omq_gen_info_t info);
  for (int c = 0; c < info.ncols; c++) if (info.col_type[c] == OMQ_TYPE_STRING) return c;
  return 0;
endfunction

task automatic test_like_abort();
  omq_gen_info_t info;
  job_t          job;
  bit            seen;
  like_bring_up(4);
  check_reads_drained = 1'b1;
  for (int n = 0; n < 8; n++) begin
    int ring;
    int other;
    ring  = $urandom_range(3);
    other = (ring + 1 + $urandom_range(2)) % 4;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(n % 3 == 0 ? 0 : 10);
    u_mem.rd_latency = n % 2 ? 200 : 40;

    like_long_job(ring, info);
    expect_job(ring, info.text, job);
    u_host.write_tail(ring);
    wait_active(ring, seen);
    u_host.wait_cycles($urandom_range(0, 4000));
    u_host.ring_abort(ring);
    wait_drain();
    u_host.expect32(u_host.ring_reg(ring, OMQ_RING_HEAD), (job.index + 1) & 16'hffff, 32'hffff);
    settle_abort($sformatf("like abort %0d", n), job, exp_data, exp_mask);

    // Next LIKE job on another ring
    omq_gen_like_filter(tb_mem, used, knobs, next_desc(other), info);
    post_job(other, info);
    wait_drain();
    void'(check_jobs($sformatf("like abort %0d", n)));
    if (record_events.size() != 2)
      tb_error($sformatf("like abort %0d: %0d completion records, expected 2", n,
                         record_events.size()));
    u_host.ring_ctrl(ring, 0, 1'b1);
  end
endtask

// SLVERR or DECERR on the string bytes or on the offsets of the LIKE column
task automatic test_like_rderr();
  omq_gen_info_t info;
  job_t          job;
  like_bring_up(4);
  memory_stress(5);
  for (int n = 0; n < 8; n++) begin
    longint unsigned       addr;
    longint unsigned       span;
    bit              [1:0] resp;
    byte unsigned          status;
    int unsigned           col;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    err_clear();
    like_long_job(0, info);
    col  = like_col_of(info);
    resp = n % 4 == 3 ? 2'b11 : 2'b10;
    if (n % 2 == 0) begin
      span = omq_mem_rd(tb_mem, info.values_addr[col] + 4 * info.rows, 4);
      addr = info.out_values_addr[col] + 128 * ($urandom % (span / 128)) + 32 * ($urandom % 4);
    end else begin
      span = 4 * (info.rows + 1);
      addr = info.values_addr[col] + 128 * ($urandom % (span / 128));
    end
    status = resp == 2'b10 ? OMQ_ST_READ_SLVERR : OMQ_ST_READ_DECERR;
    err_add(addr, 32, resp, 1'b0);

    job.ring      = 0;
    job.index     = u_host.ring_tail[0];
    job.slot      = u_host.ring_slot(0, job.index);
    job.desc_addr = next_desc(0);
    job.status    = status;
    job.rows_out  = 0;
    job.text      = $sformatf("like read error %0d at 0x%0h: %s", n, addr, info.text);
    omq_ref_out_regions(tb_mem, job.desc_addr, dontcare);
    omq_ref_record(tb_mem, job.desc_addr, 0, job.slot, u_host.ring_cmpl[0], status, 0, 1'b1,
                   exp_data, exp_mask);
    jobs.push_back(job);
    u_host.ring_tail[0]++;
    u_host.write_tail(0);
    wait_drain();
    void'(check_jobs(job.text));

    // Clean LIKE job afterwards
    err_clear();
    omq_gen_like_filter(tb_mem, used, knobs, next_desc(0), info);
    post_job(0, info);
    wait_drain();
    void'(check_jobs($sformatf("like job after read error %0d", n)));
  end
endtask

task automatic test_like_reset();
  omq_gen_info_t info;
  job_t          job;
  bit            ok;
  bit            seen;
  like_bring_up(4);
  for (int n = 0; n < 6; n++) begin
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(n % 2 ? 10 : 0);
    like_long_job(n % 4, info);
    expect_job(n % 4, info.text, job);
    u_host.write_tail(n % 4);
    wait_active(n % 4, seen);
    u_host.wait_cycles($urandom_range(10, 3000));

    reset_with_qch(5, 1'b1);
    u_qch.to_run(ok);
    u_host.expect32(OMQ_REG_CTRL, 32'h0);
    u_host.expect32(u_host.ring_reg(n % 4, OMQ_RING_HEAD), 32'h0);

    // Fresh LIKE job on a fresh setup
    expect_clear();
    mem_clear_data();
    jobs.delete();
    for (int r = 0; r < 4; r++) u_host.ring_setup(r, ring_base_addr(r), 4, ring_cmpl_addr(r));
    u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
    u_host.write32(OMQ_REG_CTRL, 32'h1);
    omq_gen_like_filter(tb_mem, used, knobs, next_desc((n + 1) % 4), info);
    post_job((n + 1) % 4, info);
    wait_drain();
    void'(check_jobs($sformatf("like job after reset %0d", n)));
  end
endtask

// ==========================================================================
// String stream rate
// ==========================================================================

// Bytes of non-null rows carried on the string stream, from its first
// transfer to its last. A null row has no byte slot, so every byte slot
// counts.
longint unsigned str_bytes;
longint unsigned str_first;
longint unsigned str_last;
bit              str_seen;

// Cover counts of the stream: a row ending on its byte in slot 15, a row
// starting in slot 0 after such an end, four row ends in one transfer, null
// and empty rows
longint unsigned str_end_last;
longint unsigned str_start_first;
longint unsigned str_four_ends;
longint unsigned str_null_ends;
longint unsigned str_empty_ends;
bit              str_closed;

always @(posedge clk) begin
  if (!rst_n) begin
    str_bytes       <= 0;
    str_first       <= 0;
    str_last        <= 0;
    str_seen        <= 1'b0;
    str_end_last    <= 0;
    str_start_first <= 0;
    str_four_ends   <= 0;
    str_null_ends   <= 0;
    str_empty_ends  <= 0;
    str_closed      <= 1'b0;
  end else if (u_dut.rd_str_valid && u_dut.rd_str_ready) begin
    bit [15:0] used;
    int        top;
    used = u_dut.rd_str_byte | u_dut.rd_str_end;
    top  = -1;
    for (int s = 0; s < 16; s++) if (used[s]) top = s;
    if (!str_seen) str_first <= cycle;
    str_seen  <= 1'b1;
    str_last  <= cycle;
    str_bytes <= str_bytes + $countones(u_dut.rd_str_byte);
    if (u_dut.rd_str_end[15] && u_dut.rd_str_byte[15]) str_end_last <= str_end_last + 1;
    if (str_closed && u_dut.rd_str_byte[0] && !u_dut.rd_str_end[0])
      str_start_first <= str_start_first + 1;
    if ($countones(u_dut.rd_str_end) == 4) str_four_ends <= str_four_ends + 1;
    str_null_ends  <= str_null_ends + $countones(u_dut.rd_str_end & u_dut.rd_str_null);
    str_empty_ends <= str_empty_ends +
        $countones(u_dut.rd_str_end & ~u_dut.rd_str_byte & ~u_dut.rd_str_null);
    str_closed <= top == 15 && u_dut.rd_str_end[15];
  end
end

function automatic void like_cover(input string tag, input bit need_beat, input bit need_rows);
  $display("%s cover: %0d rows ending in slot 15, %0d starting in slot 0, %0d transfers of four ends, %0d null and %0d empty rows",
           tag, str_end_last, str_start_first, str_four_ends, str_null_ends, str_empty_ends);
  if (need_beat && (str_end_last == 0 || str_start_first == 0))
    tb_error($sformatf("%s: no row ended in slot 15 or started in slot 0", tag));
  if (need_rows && (str_four_ends == 0 || str_null_ends == 0 || str_empty_ends == 0))
    tb_error($sformatf("%s: no transfer of four ends, null row or empty row", tag));
endfunction

task automatic test_like_rate(input string name, input int unsigned length,
                              input int unsigned null_pct = 0);
  omq_gen_spec_t   spec;
  omq_gen_info_t   info;
  job_t            job;
  real             rate;
  int unsigned     rows = length <= 8 ? 65536 : 8192;
  int unsigned     null_rows = 0;
  longint unsigned want;
  max_cycles = 4_000_000;
  like_bring_up(4);
  memory_stress(5);
  u_mem.rd_latency = 200;

  omq_gen_plain_spec(rows, 1, OMQ_TYPE_STRING, null_pct != 0, 1'b0, spec);
  spec.null_pct[0] = null_pct;
  spec.leaf_op[0]  = OMQ_CMP_LIKE;
  spec.str_min     = length;
  spec.str_max     = length;
  spec.str_bytes   = OMQ_STR_SHORT;
  spec.pat_derive  = 1'b1;
  omq_gen_build(tb_mem, used, knobs, next_desc(0), spec, info);
  if (null_pct != 0)
    for (int unsigned r = 0; r < rows; r++) begin
      byte unsigned bitmap = omq_mem_rd8(tb_mem, info.nulls_addr[0] + r / 8);
      if (!bitmap[r%8]) null_rows++;
    end
  want = longint'(rows - null_rows) * length;
  expect_job(0, info.text, job);

  u_host.write_tail(0);
  wait_drain(3_000_000);
  void'(check_jobs({"like rate ", name}));

  if (!str_seen) begin
    tb_error($sformatf("like rate %s: no string stream transfer seen", name));
    return;
  end
  rate = $itor(str_bytes) / (16.0 * $itor(str_last - str_first + 1));
  $display("LIKE_RATE %s %0.3f", name, rate);
  $display("like rate %s: %0d bytes over cycles %0d to %0d, %0d bytes and %0d null rows expected, target 0.90",
           name, str_bytes, str_first, str_last, want, null_rows);
  if (str_bytes != want)
    tb_error($sformatf("like rate %s: %0d string bytes carried, expected %0d", name, str_bytes,
                       want));
  if (str_null_ends != null_rows)
    tb_error($sformatf("like rate %s: %0d null rows carried, expected %0d", name, str_null_ends,
                       null_rows));
  if (rate < 0.90)
    tb_error($sformatf("like rate %s: %0.3f of 16 bytes a cycle, below the target of 0.90", name,
                       rate));
endtask

// ==========================================================================
// Read port beside a LIKE column
// ==========================================================================

// Three INT64 columns, projected, and constant 4-byte strings whose first
// byte is k in a quarter of the rows, under c3 LIKE 'k%'. The port figure
// counts the R beats of the INT64 values, the offsets and the string bytes.
task automatic test_bw_like_three_int64();
  omq_gen_spec_t   spec;
  omq_gen_info_t   info;
  job_t            job;
  longint unsigned offsets    [];
  byte unsigned    strings    [];
  omq_region_t     data_regions[$];
  int unsigned     rows = 65536;
  int unsigned     picked = 0;
  real             pct;
  max_cycles = 4_000_000;
  like_bring_up(4);
  memory_stress(0);
  u_mem.rd_latency = 200;

  omq_gen_plain_spec(rows, 4, OMQ_TYPE_INT64, 1'b0, 1'b1, spec);
  spec.type_code[3] = OMQ_TYPE_STRING;
  spec.project[3]   = 1'b0;
  spec.leaf_col[0]  = 3;
  spec.leaf_op[0]   = OMQ_CMP_LIKE;
  like_pattern("k%");
  spec.pat_len = like_pat.size();
  for (int i = 0; i < 64; i++) begin
    spec.pat[i]       = i < like_pat.size() ? like_pat[i] : 8'($urandom);
    spec.pat_class[i] = i < like_cls.size() ? like_cls[i] : 8'($urandom % 4);
  end
  offsets = new[rows + 1];
  strings = new[4 * rows];
  foreach (offsets[r]) offsets[r] = 4 * r;
  for (int unsigned r = 0; r < rows; r++) begin
    bit hit = $urandom % 4 == 0;
    if (hit) picked++;
    strings[4*r] = hit ? "k" : "z";
    for (int i = 1; i < 4; i++) strings[4*r+i] = 8'("a" + $urandom % 26);
  end
  omq_gen_place(tb_mem, used, knobs, next_desc(0), spec, 1'b1, offsets, strings, info);
  if (info.selected != picked)
    tb_error($sformatf("bandwidth like_three_int64: the model selects %0d rows, %0d start with k",
                       info.selected, picked));

  for (int c = 0; c < 3; c++) data_regions.push_back('{info.values_addr[c], 8 * rows});
  data_regions.push_back('{info.values_addr[3], 4 * (rows + 1)});
  data_regions.push_back('{info.out_values_addr[3], 4 * rows});
  bw_regions = data_regions;
  u_mem.bw_start();
  expect_job(0, info.text, job);
  u_host.write_tail(0);
  wait_drain(2_000_000);
  void'(check_jobs("bandwidth like_three_int64"));
  pct = u_mem.bw_percent();
  $display("BANDWIDTH like_three_int64 %0.1f", pct);
  $display("bandwidth like_three_int64: %0d beats, first data AR at %0d, last data R at %0d, %0d of %0d rows selected, target %0.1f",
           u_mem.bw_beats, u_mem.bw_first_ar, u_mem.bw_last_r, info.selected, rows, BW_TARGET);
  if (pct < BW_TARGET)
    tb_error($sformatf("bandwidth like_three_int64 %0.1f percent, below the target of %0.1f", pct,
                       BW_TARGET));
endtask

// ==========================================================================
// Test selection
// ==========================================================================

function automatic bit like_test_known(input string name);
  case (name)
    "like_beat", "like_patterns", "like_long", "like_ilike", "like_tree", "like_random",
    "like_abort", "like_rderr", "like_reset", "like_rate_8", "like_rate_100",
    "like_offsets_down", "like_rate_8_null25", "bw_like_three_int64", "like_lag_one_beat":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic test_like_named(input string name);
  case (name)
    "like_beat":     test_like_beat();
    "like_patterns": test_like_patterns();
    "like_long":     test_like_long();
    "like_ilike":    test_like_ilike();
    "like_tree":     test_like_tree();
    "like_random":   test_like_random();
    "like_abort":    test_like_abort();
    "like_rderr":    test_like_rderr();
    "like_reset":    test_like_reset();
    "like_rate_8":   test_like_rate("8", 8);
    "like_rate_100": test_like_rate("100", 100);
    "like_offsets_down": test_like_offsets_down();
    "like_rate_8_null25": test_like_rate("8_null25", 8, 25);
    "bw_like_three_int64": test_bw_like_three_int64();
    "like_lag_one_beat": test_like_lag_one_beat();
    default:         tb_error({"unknown test ", name});
  endcase
endtask
