// ============================================================================
// tb_model.sv : self-test of the reference model and generator
// ============================================================================

module tb_model;

  import omq_ref_pkg::*;
  import omq_gen_pkg::*;
  import omq_dump_pkg::*;

  localparam longint unsigned DESC = 64'h0000_0000_0010_0000;
  localparam longint unsigned CMPL = 64'h0000_0000_0020_0000;

  string          test_name;
  string          dump_dir;
  string          checker_path;
  int unsigned    seed;
  int unsigned    errors;
  int unsigned    checks;
  omq_gen_knobs_t knobs;

  function automatic void check(input bit ok, input string text);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL: %s", text);
    end
  endfunction

  // ==========================================================================
  // Job helpers
  // ==========================================================================

  typedef struct {
    omq_mem_t        mem;
    omq_mem_t        exp_data;
    omq_mask_t       exp_mask;
    omq_region_t     dontcare[$];
    omq_region_t     used[$];
    omq_gen_info_t   info;
    byte unsigned    status;
    longint unsigned rows_out;
  } run_t;

  function automatic void run_job(ref run_t run, input int unsigned caps);
    run.exp_data.delete();
    run.exp_mask.delete();
    run.dontcare.delete();
    omq_ref_run(run.mem, DESC, 2, 3, CMPL, caps, run.exp_data, run.exp_mask, run.dontcare,
                run.status, run.rows_out);
  endfunction

  function automatic void fresh(ref run_t run);
    run.mem.delete();
    run.used.delete();
  endfunction

  // Expected bytes, every one of them present in the mask
  function automatic longint unsigned exp_read(ref run_t run, input longint unsigned addr,
                                               input int unsigned bytes);
    longint unsigned value = 0;
    for (int i = bytes - 1; i >= 0; i--) begin
      longint unsigned a = addr + i;
      if (!run.exp_mask.exists(a >> 5) || !run.exp_mask[a>>5][a[4:0]]) begin
        check(0, $sformatf("byte at %h not expected", a));
        return 0;
      end
      value = (value << 8) | run.exp_data[a>>5][8*a[4:0]+:8];
    end
    return value;
  endfunction

  function automatic bit exp_has(ref run_t run, input longint unsigned addr);
    return run.exp_mask.exists(addr >> 5) && run.exp_mask[addr>>5][addr[4:0]];
  endfunction

  function automatic int unsigned exp_bytes(ref run_t run);
    int unsigned count = 0;
    foreach (run.exp_mask[k]) count += $countones(run.exp_mask[k]);
    return count;
  endfunction

  // Single-leaf job over explicit values and validity
  function automatic void leaf_job(ref run_t run, input byte unsigned type_code,
                                   input bit nullable, input longint unsigned values[],
                                   input bit valid[], input byte unsigned oper,
                                   input longint unsigned const_a,
                                   input longint unsigned const_b);
    int unsigned     width = omq_ref_width(type_code);
    longint unsigned vals[];
    byte unsigned    bitmap[];
    fresh(run);
    omq_gen_single_leaf(run.mem, run.used, knobs, DESC, values.size(), type_code, nullable, oper,
                        const_a, const_b, run.info);
    vals = values;
    omq_mem_write_values(run.mem, run.info.values_addr[0], vals.size(), width, vals);
    if (nullable) begin
      bitmap = new[(values.size() + 7) / 8];
      foreach (bitmap[i]) bitmap[i] = 8'hA0;
      foreach (valid[r]) bitmap[r/8][r%8] = valid[r];
      omq_mem_write_bytes(run.mem, run.info.nulls_addr[0], bitmap.size(), bitmap);
    end
  endfunction

  function automatic void expect_sel(ref run_t run, input int unsigned ids[], input string text);
    check(run.status == OMQ_ST_OK, $sformatf("%s: status %02h", text, run.status));
    check(run.rows_out == ids.size(), $sformatf("%s: rows_out %0d, expected %0d", text,
                                                 run.rows_out, ids.size()));
    foreach (ids[i])
      check(exp_read(run, run.info.out_addr + 4 * i, 4) == ids[i],
            $sformatf("%s: selection %0d", text, i));
    check(!exp_has(run, run.info.out_addr + 4 * ids.size()),
          $sformatf("%s: selection vector too long", text));
  endfunction

  function automatic void expect_record(ref run_t run, input byte unsigned status,
                                        input longint unsigned rows_in,
                                        input longint unsigned rows_out, input string text);
    longint unsigned rec = CMPL + 3 * 32;
    check(exp_read(run, rec, 1) == 1, {text, ": record VALID"});
    check(exp_read(run, rec + 1, 1) == status, $sformatf("%s: record STATUS %02h", text,
                                                         exp_read(run, rec + 1, 1)));
    check(exp_read(run, rec + 3, 1) == 2, {text, ": record RING"});
    check(exp_read(run, rec + 4, 4) == 0, {text, ": record reserved"});
    check(exp_read(run, rec + 8, 8) == omq_mem_rd(run.mem, DESC + 40, 8),
          {text, ": record USER_TAG"});
    check(exp_read(run, rec + 16, 8) == rows_in, {text, ": record ROWS_IN"});
    check(exp_read(run, rec + 24, 8) == rows_out, {text, ": record ROWS_OUT"});
  endfunction

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  task automatic test_directed();
    run_t            run;
    longint unsigned v[];
    bit              ok[];
    int unsigned     ids[];
    longint unsigned nan_a = 64'h7FF8_0000_0000_0000;
    longint unsigned nan_b = 64'hFFF0_0000_0000_0042;
    longint unsigned pinf  = 64'h7FF0_0000_0000_0000;
    longint unsigned ninf  = 64'hFFF0_0000_0000_0000;
    longint unsigned nzero = 64'h8000_0000_0000_0000;

    // INT32 [5, -3, null, 7] > 0 with projection
    v   = '{5, 64'hFFFF_FFFD, 64'h1234_5678, 7};
    ok  = '{1, 1, 0, 1};
    leaf_job(run, OMQ_TYPE_INT32, 1'b1, v, ok, OMQ_CMP_GT, 0, 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{0, 3};
    expect_sel(run, ids, "int32 > 0");
    check(exp_read(run, run.info.out_values_addr[0], 8) == 64'h0000_0007_0000_0005,
          "int32 projected values");
    check(exp_read(run, run.info.out_nulls_addr[0], 1) == 8'h03, "int32 projected bitmap");
    check(!exp_has(run, run.info.out_nulls_addr[0] + 1), "bitmap one byte");
    expect_record(run, OMQ_ST_OK, 4, 2, "int32 > 0");
    check(exp_bytes(run) == 8 + 8 + 1 + 32, $sformatf("int32 byte count %0d", exp_bytes(run)));

    // Null value copied as read
    leaf_job(run, OMQ_TYPE_INT32, 1'b1, v, ok, OMQ_CMP_IS_NULL, 0, 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{2};
    expect_sel(run, ids, "int32 is null");
    check(exp_read(run, run.info.out_values_addr[0], 4) == 64'h1234_5678, "null value copied");
    check(exp_read(run, run.info.out_nulls_addr[0], 1) == 8'h00, "null bit cleared");

    // Double: -0 = +0, NaN above +inf, NaNs equal
    v  = '{nzero, nan_a, pinf, ninf, nan_b, 64'h0, $realtobits(1.0e308), $realtobits(-2.5)};
    ok = '{1, 1, 1, 1, 1, 1, 1, 1};
    leaf_job(run, OMQ_TYPE_DOUBLE, 1'b0, v, ok, OMQ_CMP_EQ, 64'h0, 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{0, 5};
    expect_sel(run, ids, "double = +0");
    leaf_job(run, OMQ_TYPE_DOUBLE, 1'b0, v, ok, OMQ_CMP_GT, $realtobits(1.0e308), 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{1, 2, 4};
    expect_sel(run, ids, "double > 1e308");
    leaf_job(run, OMQ_TYPE_DOUBLE, 1'b0, v, ok, OMQ_CMP_EQ, 64'h7FF0_0000_0000_0001, 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{1, 4};
    expect_sel(run, ids, "double = NaN");
    leaf_job(run, OMQ_TYPE_DOUBLE, 1'b0, v, ok, OMQ_CMP_LT, nzero, 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{3, 7};
    expect_sel(run, ids, "double < -0");
    leaf_job(run, OMQ_TYPE_DOUBLE, 1'b0, v, ok, OMQ_CMP_BETWEEN, ninf, pinf);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{0, 2, 3, 5, 6, 7};
    expect_sel(run, ids, "double between -inf and +inf");
    leaf_job(run, OMQ_TYPE_DOUBLE, 1'b0, v, ok, OMQ_CMP_GE, nan_b, 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{1, 4};
    expect_sel(run, ids, "double >= NaN");

    // Integer widths, extremes and sign extension
    v  = '{8'h80, 8'h7F, 8'hFF, 8'h00, 8'h81};
    ok = '{1, 1, 1, 1, 1};
    leaf_job(run, OMQ_TYPE_INT8, 1'b0, v, ok, OMQ_CMP_LT, -64'sd127, 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{0};
    expect_sel(run, ids, "int8 < -127");
    leaf_job(run, OMQ_TYPE_INT8, 1'b0, v, ok, OMQ_CMP_BETWEEN, -64'sd127, -64'sd1);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{2, 4};
    expect_sel(run, ids, "int8 between -127 and -1");
    leaf_job(run, OMQ_TYPE_INT8, 1'b0, v, ok, OMQ_CMP_NE, 0, 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{0, 1, 2, 4};
    expect_sel(run, ids, "int8 <> 0");
    check(exp_read(run, run.info.out_values_addr[0], 4) == 64'h81FF_7F80, "int8 projection");
    v = '{16'h8000, 16'h7FFF, 16'hFFFF};
    ok = '{1, 1, 1};
    leaf_job(run, OMQ_TYPE_INT16, 1'b0, v, ok, OMQ_CMP_LE, -64'sd1, 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{0, 2};
    expect_sel(run, ids, "int16 <= -1");
    v = '{64'h8000_0000_0000_0000, 64'h7FFF_FFFF_FFFF_FFFF, 0};
    leaf_job(run, OMQ_TYPE_INT64, 1'b0, v, ok, OMQ_CMP_GE, 64'h8000_0000_0000_0001, 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{1, 2};
    expect_sel(run, ids, "int64 >= min + 1");
    v = '{32'hFFF5_0676, 0, 18262};
    leaf_job(run, OMQ_TYPE_DATE, 1'b0, v, ok, OMQ_CMP_LT, 0, 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{0};
    expect_sel(run, ids, "date < 1970-01-01");
    v = '{12345, -64'sd12345, 100};
    leaf_job(run, OMQ_TYPE_DECIMAL64, 1'b0, v, ok, OMQ_CMP_BETWEEN, -64'sd12345, 100);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{1, 2};
    expect_sel(run, ids, "decimal between");
    leaf_job(run, OMQ_TYPE_DECIMAL64, 1'b0, v, ok, OMQ_CMP_IS_NULL, 0, 0);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{};
    expect_sel(run, ids, "is null on a non-nullable column");
    check(!exp_has(run, run.info.out_addr), "nothing written for no rows");

    // Capacity 1 with two rows selected
    v  = '{5, 64'hFFFF_FFFD, 64'h1234_5678, 7};
    ok = '{1, 1, 0, 1};
    leaf_job(run, OMQ_TYPE_INT32, 1'b1, v, ok, OMQ_CMP_GT, 0, 0);
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_CAPACITY, 4, 1);
    run_job(run, OMQ_CAPS_BUILD);
    check(run.status == OMQ_ST_CAPACITY, $sformatf("capacity status %02h", run.status));
    check(run.rows_out == 0, "capacity rows_out");
    expect_record(run, OMQ_ST_CAPACITY, 0, 0, "capacity");
    check(exp_bytes(run) == 32, "capacity writes only the record");
    check(run.dontcare.size() == 3 && run.dontcare[0].base == run.info.out_addr &&
          run.dontcare[0].bytes == 4, $sformatf("capacity regions %0d", run.dontcare.size()));
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_CAPACITY, 4, 2);
    run_job(run, OMQ_CAPS_BUILD);
    check(run.status == OMQ_ST_OK, "capacity equal to the count");

    test_logic();
    test_like();
    test_short_block();
  endtask

  // ==========================================================================
  // Constants outside a narrow column's range
  // ==========================================================================

  // One leaf over values, the rows it must select given as a mask
  task automatic const_case(input byte unsigned type_code, input longint unsigned v[],
                            input bit ok[], input byte unsigned oper, input longint unsigned a,
                            input longint unsigned b, input int unsigned want,
                            input bit not_root = 1'b0);
    run_t        run;
    int unsigned ids [$];
    int unsigned list[];
    string       text;
    text = $sformatf("type %0d oper %0d constants %h %h%s", type_code, oper, a, b,
                     not_root ? " under NOT" : "");
    leaf_job(run, type_code, ok.size() != 0, v, ok, oper, a, b);
    if (not_root) omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_ROOT, 1, 8'h80);
    run_job(run, OMQ_CAPS_BUILD);
    foreach (v[r]) if (want[r]) ids.push_back(r);
    list = new[ids.size()];
    foreach (ids[i]) list[i] = ids[i];
    expect_sel(run, list, text);
  endtask

  task automatic test_const_range();
    longint unsigned v[];
    bit              ok[];
    bit              none[];
    longint unsigned far_low = 64'h8000_0000_0000_0000;
    longint unsigned far_high = 64'h7FFF_FFFF_FFFF_FFFF;

    // INT8 [44, -1, 127, -128, 0]. 300 and 0x2C + 2^40 share their low
    // byte with 44, and 255 with -1.
    v = '{44, 8'hFF, 8'h7F, 8'h80, 0};
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_EQ, 44, 0, 5'b00001);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_EQ, 300, 0, 5'b00000);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_EQ, 64'h100_0000_002C, 0, 5'b00000);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_EQ, 255, 0, 5'b00000);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_EQ, -64'sd1, 0, 5'b00010);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_NE, 300, 0, 5'b11111);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_LT, 128, 0, 5'b11111);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_LE, 127, 0, 5'b11111);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_GT, 127, 0, 5'b00000);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_GE, 128, 0, 5'b00000);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_LT, -64'sd128, 0, 5'b00000);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_GT, -64'sd129, 0, 5'b11111);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_LT, far_low, 0, 5'b00000);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_GE, far_low, 0, 5'b11111);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_GT, far_high, 0, 5'b00000);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_BETWEEN, -64'sd200, 300, 5'b11111);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_BETWEEN, 128, 300, 5'b00000);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_BETWEEN, 0, 300, 5'b10101);
    const_case(OMQ_TYPE_INT8, v, none, OMQ_CMP_BETWEEN, 300, 0, 5'b00000);

    // Null rows stay unknown, also under NOT
    ok = '{1, 1, 0, 1, 0};
    const_case(OMQ_TYPE_INT8, v, ok, OMQ_CMP_EQ, 300, 0, 5'b00000);
    const_case(OMQ_TYPE_INT8, v, ok, OMQ_CMP_EQ, 300, 0, 5'b01011, 1'b1);
    const_case(OMQ_TYPE_INT8, v, ok, OMQ_CMP_IS_NULL, 300, 0, 5'b10100);

    // INT16 [-32768, 32767, 44]
    v = '{16'h8000, 16'h7FFF, 44};
    const_case(OMQ_TYPE_INT16, v, none, OMQ_CMP_EQ, 64'h1_002C, 0, 3'b000);
    const_case(OMQ_TYPE_INT16, v, none, OMQ_CMP_EQ, 32768, 0, 3'b000);
    const_case(OMQ_TYPE_INT16, v, none, OMQ_CMP_LT, 32768, 0, 3'b111);
    const_case(OMQ_TYPE_INT16, v, none, OMQ_CMP_GT, -64'sd32769, 0, 3'b111);
    const_case(OMQ_TYPE_INT16, v, none, OMQ_CMP_LE, -64'sd32769, 0, 3'b000);

    // INT32 and DATE [-2^31, 2^31 - 1, 44]
    v = '{32'h8000_0000, 32'h7FFF_FFFF, 44};
    for (int t = 0; t < 2; t++) begin
      byte unsigned code = t == 0 ? OMQ_TYPE_INT32 : OMQ_TYPE_DATE;
      const_case(code, v, none, OMQ_CMP_EQ, 64'h1_0000_002C, 0, 3'b000);
      const_case(code, v, none, OMQ_CMP_EQ, 64'h8000_0000, 0, 3'b000);
      const_case(code, v, none, OMQ_CMP_NE, 64'h8000_0000, 0, 3'b111);
      const_case(code, v, none, OMQ_CMP_LT, 64'h8000_0000, 0, 3'b111);
      const_case(code, v, none, OMQ_CMP_GE, 64'hFFFF_FFFF_7FFF_FFFF, 0, 3'b111);
      const_case(code, v, none, OMQ_CMP_BETWEEN, 64'h8000_0000, far_high, 3'b000);
    end

    // The read status of each response
    check(omq_ref_read_status(2'b00) == OMQ_ST_OK, "OKAY read status");
    check(omq_ref_read_status(2'b01) == OMQ_ST_READ_SLVERR, "EXOKAY read status");
    check(omq_ref_read_status(2'b10) == OMQ_ST_READ_SLVERR, "SLVERR read status");
    check(omq_ref_read_status(2'b11) == OMQ_ST_READ_DECERR, "DECERR read status");
  endtask

  // Three-valued logic on two leaves over one nullable INT32 column: leaf 0
  // "= 1" is unknown on the null row, leaf 1 IS NULL is true there
  task automatic test_logic();
    run_t            run;
    longint unsigned v[];
    bit              ok[];
    int unsigned     ids[];
    byte unsigned    node_sets[8][3];
    int unsigned     expect_sel_row2[8];
    v  = '{1, 2, 9};
    ok = '{1, 1, 0};
    // op, left, right, root; rows 0 (T, F) 1 (F, F) 2 (U, T)
    node_sets[0] = '{1, 8'h00, 8'h01};
    node_sets[1] = '{0, 8'h00, 8'h01};
    node_sets[2] = '{0, 8'h80, 8'h81};
    node_sets[3] = '{1, 8'h80, 8'h01};
    node_sets[4] = '{0, 8'h00, 8'h00};
    node_sets[5] = '{1, 8'h80, 8'h80};
    node_sets[6] = '{1, 8'h00, 8'h81};
    node_sets[7] = '{0, 8'h80, 8'h01};
    for (int n = 0; n < 8; n++) begin
      leaf_job(run, OMQ_TYPE_INT32, 1'b1, v, ok, OMQ_CMP_EQ, 1, 0);
      omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_NLEAVES, 1, 2);
      omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_NNODES, 1, 1);
      omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_ROOT, 1, 16);
      omq_mem_wr(run.mem, run.info.job_addr + 32 * 10, 1, 0);
      omq_mem_wr(run.mem, run.info.job_addr + 32 * 10 + 1, 1, OMQ_CMP_IS_NULL);
      omq_mem_wr(run.mem, run.info.job_addr + 32 * 25, 1, node_sets[n][0]);
      omq_mem_wr(run.mem, run.info.job_addr + 32 * 25 + 1, 1, node_sets[n][1]);
      omq_mem_wr(run.mem, run.info.job_addr + 32 * 25 + 2, 1, node_sets[n][2]);
      omq_mem_wr(run.mem, DESC + OMQ_DESC_JOB_LEN, 4, 2048);
      run_job(run, OMQ_CAPS_BUILD);
      case (n)
        0: ids = '{0, 2};     // T or F, F or F, U or T
        1: ids = '{};         // T and F, F and F, U and T
        2: ids = '{1};        // F and T, T and T, U and F
        3: ids = '{1, 2};     // F or F, T or F, U or T
        4: ids = '{0};        // T and T, F and F, U and U
        5: ids = '{1};        // F or F, T or T, U or U
        6: ids = '{0, 1};     // T or T, F or T, U or F
        default: ids = '{};   // F and F, T and F, U and T
      endcase
      expect_sel(run, ids, $sformatf("logic case %0d", n));
    end

    // NOT on the root: not (U or F) stays unknown
    leaf_job(run, OMQ_TYPE_INT32, 1'b1, v, ok, OMQ_CMP_EQ, 1, 0);
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_ROOT, 1, 8'h80);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{1};
    expect_sel(run, ids, "not on the root");

    // No leaves: every row
    leaf_job(run, OMQ_TYPE_INT32, 1'b1, v, ok, OMQ_CMP_EQ, 1, 0);
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_NLEAVES, 1, 0);
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_ROOT, 1, 8'hFF);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{0, 1, 2};
    expect_sel(run, ids, "no leaves");
  endtask

  function automatic bit like_case(input string pattern, input string classes,
                                   input string text, input bit fold);
    omq_job_t     job;
    byte unsigned bytes[];
    job.pat_len = pattern.len();
    for (int i = 0; i < pattern.len(); i++) begin
      job.pat[i]       = pattern[i];
      job.pat_class[i] = classes[i] - "0";
    end
    bytes = new[text.len()];
    foreach (bytes[i]) bytes[i] = text[i];
    return omq_ref_like(bytes, job, fold);
  endfunction

  // LIKE verdicts of rows over fixed offsets that go down, as T, F and U
  function automatic string like_rows(input string pattern);
    omq_job_t        job;
    longint          keys[];
    bit              nulls[];
    longint unsigned offsets[];
    byte unsigned    strings[];
    byte unsigned    result[];
    string           text = "";
    string           bytes = "abcXYZdefg";
    offsets = '{0, 3, 1, 6, 8, 5, 7, 10};
    strings = new[bytes.len()];
    foreach (strings[i]) strings[i] = bytes[i];
    keys  = new[offsets.size() - 1];
    nulls = new[offsets.size() - 1];
    job.leaf_col[0] = 0;
    job.leaf_op[0]  = OMQ_CMP_LIKE;
    job.pat_len     = pattern.len();
    for (int i = 0; i < pattern.len(); i++) begin
      job.pat[i]       = pattern[i];
      job.pat_class[i] = pattern[i] == "%" ? OMQ_PAT_ANY_SEQ :
                         pattern[i] == "_" ? OMQ_PAT_ANY_ONE : OMQ_PAT_LITERAL;
    end
    omq_ref_eval_leaf(job, 0, keys.size(), keys, nulls, offsets, strings, result);
    foreach (result[r]) text = {text, result[r] == OMQ_T ? "T" : result[r] == OMQ_F ? "F" : "U"};
    return text;
  endfunction

  task automatic test_like();
    check(like_case("a%b", "020", "axxb", 0), "like a%b axxb");
    check(like_case("a%b", "020", "ab", 0), "like a%b ab");
    check(!like_case("a%b", "020", "axxbc", 0), "like a%b axxbc");
    check(!like_case("a_b", "010", "ab", 0), "like a_b ab");
    check(like_case("a_b", "010", "a%b", 0), "like a_b a%b");
    check(like_case("%", "2", "", 0), "like % empty");
    check(like_case("", "", "", 0), "like empty empty");
    check(!like_case("", "", "a", 0), "like empty a");
    check(like_case("%", "0", "%", 0), "literal percent");
    check(!like_case("%", "0", "x", 0), "literal percent on x");
    check(like_case("AB%", "002", "abc", 1), "ilike AB%");
    check(!like_case("AB%", "002", "abc", 0), "like AB% is case sensitive");
    check(like_case("%a%a%", "20202", "banana", 0), "like %a%a%");
    check(!like_case("%aaa%", "20002", "banana", 0), "like %aaa%");
    check(like_case("b_n%", "0102", "BANANA", 1), "ilike b_n%");
    check(!like_case("[", "0", "{", 1), "ilike folds only A to Z");
    check(like_case("a%", "32", "a", 0), "class 3 is a literal byte");
    check(like_case("%_", "30", "%_", 0), "class 3 and 0 wildcards as bytes");
    check(!like_case("%_", "30", "ab", 0), "class 3 percent on other bytes");
    check(like_case("%%%", "222", "", 0), "percent run on empty");
    check(like_case("_%_", "121", "ab", 0), "underscores at both ends");
    check(!like_case("_%_", "121", "a", 0), "underscores need two bytes");
    check(like_case("Z@", "00", "z@", 1), "ilike Z folds, @ stays");
    check(!like_case("@", "0", "`", 1), "ilike 0x40 against 0x60");
    check(!like_case("z", "0", "Z", 0), "like z against Z");

    // Rows abc, -, XYZ, de, -, -, fg: a row starts at the largest offset so far
    check(like_rows("abc") == "TFFFFFF", {"offsets down abc: ", like_rows("abc")});
    check(like_rows("XYZ") == "FFTFFFF", {"offsets down XYZ: ", like_rows("XYZ")});
    check(like_rows("fg") == "FFFFFFT", {"offsets down fg: ", like_rows("fg")});
    check(like_rows("") == "FTFFTTF", {"offsets down empty: ", like_rows("")});
    check(like_rows("__") == "FFFTFFT", {"offsets down __: ", like_rows("__")});
    check(like_rows("%") == "TTTTTTT", {"offsets down %: ", like_rows("%")});
  endtask

  // ==========================================================================
  // LIKE against Python re
  // ==========================================================================

  // Letters on both sides of the folded range, wildcard characters as
  // literal bytes, regex metacharacters and high bytes
  function automatic byte unsigned like_byte();
    case ($urandom % 16)
      0, 1:    return "a";
      2, 3:    return "A";
      4:       return "b";
      5:       return "B";
      6:       return "z";
      7:       return "Z";
      8:       return 8'h40;
      9:       return 8'h5B;
      10:      return 8'h60;
      11:      return 8'h7B;
      12:      return ($urandom % 2) ? "%" : "_";
      13:      return ($urandom % 2) ? "." : 8'h0A;
      14:      return 8'h80 | 8'($urandom);
      default: return 8'($urandom);
    endcase
  endfunction

  function automatic byte unsigned like_flip(input byte unsigned c);
    if ((c >= 8'h41 && c <= 8'h5A) || (c >= 8'h61 && c <= 8'h7A)) return c ^ 8'h20;
    return c;
  endfunction

  function automatic void like_pattern(ref omq_job_t job);
    int unsigned length;
    case ($urandom % 20)
      0:       length = 0;
      1:       length = 64;
      2, 3:    length = omq_gen_range(17, 63);
      default: length = omq_gen_range(1, 16);
    endcase
    job.pat_len = length;

    // Long patterns get few % so that Python's backtracking stays quick
    for (int i = 0; i < 64; i++) begin
      int unsigned draw = $urandom % (length > 16 ? 85 : 100);
      job.pat[i]       = like_byte();
      job.pat_class[i] = draw < 55 ? OMQ_PAT_LITERAL : draw < 65 ? 3 :
                         draw < 80 ? OMQ_PAT_ANY_ONE : OMQ_PAT_ANY_SEQ;
    end
  endfunction

  // About half the texts are built from the pattern, with a case flip or
  // one byte changed now and then, the rest drawn at random
  function automatic void like_text(input omq_job_t job, ref byte unsigned text[]);
    byte unsigned bytes[$];
    if ($urandom % 2) begin
      for (int p = 0; p < job.pat_len; p++) begin
        case (job.pat_class[p])
          OMQ_PAT_ANY_ONE: bytes.push_back(like_byte());
          OMQ_PAT_ANY_SEQ: repeat ($urandom % 5) bytes.push_back(like_byte());
          default:
            bytes.push_back(($urandom % 8 == 0) ? like_flip(job.pat[p]) : job.pat[p]);
        endcase
      end
      if ($urandom % 5 == 0 && bytes.size() > 0) bytes[$urandom%bytes.size()] = like_byte();
      if ($urandom % 10 == 0) bytes.push_back(like_byte());
      if ($urandom % 10 == 0 && bytes.size() > 0) bytes.delete($urandom % bytes.size());
    end else begin
      int unsigned length = ($urandom % 10 == 0) ? omq_gen_range(20, 300) : $urandom % 12;
      repeat (length) bytes.push_back(like_byte());
    end
    text = new[bytes.size()];
    foreach (bytes[i]) text[i] = bytes[i];
  endfunction

  function automatic string like_hex(input byte unsigned bytes[], input int unsigned count);
    string text = "";
    if (count == 0) return "-";
    for (int i = 0; i < count; i++) text = {text, $sformatf("%02x", bytes[i])};
    return text;
  endfunction

  function automatic string like_line(input omq_job_t job, input byte unsigned text[],
                                      input bit fold, input bit verdict);
    byte unsigned pattern[];
    string        classes = "";
    pattern = new[job.pat_len];
    foreach (pattern[i]) begin
      pattern[i] = job.pat[i];
      classes    = {classes, $sformatf("%0d", job.pat_class[i])};
    end
    if (classes == "") classes = "-";
    return $sformatf("%0d %s %s %s %0d", fold, like_hex(pattern, job.pat_len), classes,
                     like_hex(text, text.size()), verdict);
  endfunction

  task automatic test_like_oracle();
    int unsigned cases = 4000;
    int unsigned hits = 0;
    int unsigned fd;
    string       good;
    string       bad;
    string       lines[$];
    void'($value$plusargs("CASES=%d", cases));
    void'($system({"mkdir -p ", dump_dir}));
    good = {dump_dir, "/like_cases.txt"};
    bad  = {dump_dir, "/like_flipped.txt"};

    for (int unsigned n = 0; n < cases; n++) begin
      omq_job_t     job;
      byte unsigned text[];
      bit           fold = $urandom % 2;
      bit           verdict;
      like_pattern(job);
      like_text(job, text);
      verdict = omq_ref_like(text, job, fold);
      if (verdict) hits++;
      lines.push_back(like_line(job, text, fold, verdict));
    end
    $display("like oracle: %0d cases, %0d match", cases, hits);
    check(hits > cases / 5 && hits < cases * 4 / 5, "match rate between 20 and 80 percent");

    fd = $fopen(good, "w");
    foreach (lines[i]) $fdisplay(fd, "%s", lines[i]);
    $fclose(fd);
    check(run_checker_with("dv/model/selftest/check_like.py", good, "") == 0,
          "model verdicts agree with Python re");

    // One verdict flipped must be caught
    fd = $fopen(bad, "w");
    foreach (lines[i]) begin
      string line = lines[i];
      if (i == cases / 2) line[line.len()-1] = line[line.len()-1] == "1" ? "0" : "1";
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
    check(run_checker_with("dv/model/selftest/check_like.py", bad, {bad, ".log"}) == 1,
          "flipped verdict detected");
  endtask

  // Verdicts of the LIKE leaf of a job, as counts of T, F and U
  function automatic void like_leaf_counts(ref run_t run, ref int unsigned counts[3]);
    omq_desc_t       desc;
    omq_job_t        job;
    longint unsigned values[];
    bit              valid[];
    longint unsigned offsets[];
    byte unsigned    strings[];
    omq_ref_load(run.mem, DESC, desc, job);
    omq_ref_read_columns(run.mem, job, desc.rows_a, values, valid, offsets, strings);
    for (int l = 0; l < job.nleaves; l++) begin
      longint       keys[];
      bit           nulls[];
      byte unsigned result[];
      int unsigned  col = job.leaf_col[l];
      if (!omq_ref_is_like(job.leaf_op[l])) continue;
      keys  = new[desc.rows_a];
      nulls = new[desc.rows_a];
      foreach (nulls[r]) nulls[r] = omq_ref_nullable(job, col) && !valid[col*desc.rows_a+r];
      omq_ref_eval_leaf(job, l, desc.rows_a, keys, nulls, offsets, strings, result);
      foreach (result[r]) counts[result[r]]++;
    end
  endfunction

  // Random LIKE jobs through the model and the NumPy filter checker
  task automatic test_like_numpy();
    int unsigned jobs = 200;
    int unsigned dumped = 0;
    int unsigned counts[3] = '{0, 0, 0};
    run_t        run;
    omq_mem_t    mem_out;
    void'($value$plusargs("JOBS=%d", jobs));
    void'($system({"rm -rf ", dump_dir, " && mkdir -p ", dump_dir}));
    knobs.down_pct = 5;
    for (int unsigned n = 0; n < jobs; n++) begin
      fresh(run);
      omq_gen_like_filter(run.mem, run.used, knobs, DESC, run.info);
      run_job(run, OMQ_CAPS_ALL);
      check(run.status == run.info.intended, $sformatf("job %0d: status %02h, intended %02h: %s", n,
                                                       run.status, run.info.intended,
                                                       run.info.text));
      like_leaf_counts(run, counts);
      mem_out = run.mem;
      apply(mem_out, run.exp_data, run.exp_mask);
      if (omq_dump_job($sformatf("%s/case%04d", dump_dir, n), run.mem, mem_out, DESC, 2, 3, CMPL,
                       OMQ_CAPS_ALL))
        dumped++;
    end
    $display("like numpy: %0d jobs, LIKE leaf %0d true, %0d false, %0d unknown", jobs, counts[1],
             counts[0], counts[2]);
    check(dumped == jobs, "every LIKE job dumped");
    check(counts[1] > (counts[0] + counts[1]) / 10, "LIKE leaf true on over 10 percent of rows");
    check(counts[0] > (counts[0] + counts[1]) / 10, "LIKE leaf false on over 10 percent of rows");
    check(run_checker(dump_dir, "") == 0, "NumPy checker on the LIKE jobs");
  endtask

  // PATTERN_LONG on lengths above 64 only, and UNSUPPORTED ahead of it in
  // a build without LIKE
  task automatic test_like_codes();
    run_t run;
    for (int n = 0; n < 8; n++) begin
      byte unsigned length = n < 4 ? 8'd63 + 8'(n) : 8'd255 - 8'(n);
      bit           long   = length > 64;
      fresh(run);
      omq_gen_like_base(run.mem, run.used, knobs, DESC, 1, run.info);
      omq_mem_wr(run.mem, run.info.job_addr + OMQ_SEC_LIKE * OMQ_SECTION_BYTES + OMQ_LIKE_LENGTH,
                 1, length);
      run_job(run, OMQ_CAPS_ALL);
      if (long)
        check(run.status == OMQ_ST_PATTERN_LONG,
              $sformatf("pattern length %0d: status %02h", length, run.status));
      else
        check(run.status == OMQ_ST_OK || run.status == OMQ_ST_CAPACITY,
              $sformatf("pattern length %0d: status %02h", length, run.status));
      run_job(run, OMQ_CAPS_BUILD);
      check(run.status == OMQ_ST_UNSUPPORTED,
            $sformatf("pattern length %0d without LIKE: status %02h", length, run.status));
    end
  endtask

  // Sections past JOB_LEN read as zero: leaf 0 becomes "column 0 = 0"
  task automatic test_short_block();
    run_t            run;
    longint unsigned v[];
    bit              ok[];
    int unsigned     ids[];
    v  = '{3, 0, 0, 8};
    ok = '{1, 1, 0, 1};
    leaf_job(run, OMQ_TYPE_INT32, 1'b1, v, ok, OMQ_CMP_GT, 1, 0);
    omq_mem_wr(run.mem, DESC + OMQ_DESC_JOB_LEN, 4, 32 * 9);
    run_job(run, OMQ_CAPS_BUILD);
    ids = '{1};
    expect_sel(run, ids, "leaf past JOB_LEN");
  endtask

  // ==========================================================================
  // Malformed jobs
  // ==========================================================================

  function automatic void expect_code(ref run_t run, input string text);
    byte unsigned build;
    run_job(run, OMQ_CAPS_ALL);
    check(run.status == run.info.intended, $sformatf("%s full caps: status %02h, expected %02h %s",
                                                     text, run.status, run.info.intended,
                                                     run.info.text));
    build = (run.info.caps_needed & ~OMQ_CAPS_BUILD) != 0 ? OMQ_ST_UNSUPPORTED : run.info.intended;
    run_job(run, OMQ_CAPS_BUILD);
    check(run.status == build, $sformatf("%s build caps: status %02h, expected %02h", text,
                                         run.status, build));
    check(run.rows_out == 0, {text, ": rows_out"});
    check(exp_bytes(run) == 32, $sformatf("%s: %0d bytes expected", text, exp_bytes(run)));
    if (run.status != OMQ_ST_OK) expect_record(run, run.status, 0, 0, text);
  endfunction

  task automatic test_malformed();
    run_t run;
    for (int rep = 0; rep < 20; rep++) begin
      fresh(run);
      omq_gen_bad_opcode(run.mem, run.used, knobs, DESC, run.info);
      expect_code(run, "bad opcode");
      for (int v = 0; v < 4; v++) begin
        fresh(run);
        omq_gen_unsupported(run.mem, run.used, knobs, DESC, v, run.info);
        run_job(run, OMQ_CAPS_BUILD);
        check(run.status == OMQ_ST_UNSUPPORTED, $sformatf("unsupported %0d: %02h", v, run.status));
        expect_record(run, OMQ_ST_UNSUPPORTED, 0, 0, "unsupported");
      end
      for (int v = 0; v < 5; v++) begin
        fresh(run);
        omq_gen_bad_block(run.mem, run.used, knobs, DESC, v, run.info);
        expect_code(run, $sformatf("bad block %0d", v));
        check(run.dontcare.size() == 0, "bad block has no regions");
      end
      fresh(run);
      omq_gen_too_many_cols(run.mem, run.used, knobs, DESC, run.info);
      expect_code(run, "too many columns");
      fresh(run);
      omq_gen_too_many_leaves(run.mem, run.used, knobs, DESC, run.info);
      expect_code(run, "too many leaves");
      fresh(run);
      omq_gen_pattern_long(run.mem, run.used, knobs, DESC, run.info);
      expect_code(run, "pattern long");
      for (int v = 0; v < 2; v++) begin
        fresh(run);
        omq_gen_key_wide(run.mem, run.used, knobs, DESC, v, run.info);
        expect_code(run, $sformatf("key wide %0d", v));
      end
      fresh(run);
      omq_gen_sort_key_wide(run.mem, run.used, knobs, DESC, run.info);
      expect_code(run, "sort key wide");
      fresh(run);
      omq_gen_sum_on_double(run.mem, run.used, knobs, DESC, run.info);
      expect_code(run, "sum on double");
      for (int v = 0; v < OMQ_GEN_BAD_FIELDS; v++) begin
        fresh(run);
        omq_gen_bad_field(run.mem, run.used, knobs, DESC, v, run.info);
        expect_code(run, $sformatf("bad field %0d", v));
        check(run.dontcare.size() > 0, "bad field has regions");
      end
      fresh(run);
      omq_gen_capacity(run.mem, run.used, knobs, DESC, run.info);
      run_job(run, OMQ_CAPS_BUILD);
      check(run.status == OMQ_ST_CAPACITY, $sformatf("capacity: %02h", run.status));
    end

    // Record of a job whose descriptor read failed
    begin
      run_t rec;
      fresh(rec);
      omq_gen_base(rec.mem, rec.used, knobs, DESC, rec.info);
      omq_ref_record(rec.mem, DESC, 1, 5, CMPL, OMQ_ST_READ_DECERR, 99, 1'b0, rec.exp_data,
                     rec.exp_mask);
      check(rec.exp_data[(CMPL+5*32)>>5] == omq_ref_record_word(0, OMQ_ST_READ_DECERR, 1, 0, 0, 0),
            "record of an unread descriptor");
      omq_ref_record(rec.mem, DESC, 1, 5, CMPL, OMQ_ST_ABORTED, 99, 1'b1, rec.exp_data,
                     rec.exp_mask);
      check(rec.exp_data[(CMPL+5*32)>>5][31:0] == 32'h0101_0101 &&
            rec.exp_data[(CMPL+5*32)>>5][255:128] == '0, "record of an aborted job");
    end
  endtask

  // ==========================================================================
  // Random jobs against the NumPy checker
  // ==========================================================================

  function automatic void apply(ref omq_mem_t mem, ref omq_mem_t exp_data,
                                ref omq_mask_t exp_mask);
    foreach (exp_mask[k]) begin
      bit [255:0] word = mem.exists(k) ? mem[k] : '0;
      for (int i = 0; i < 32; i++) if (exp_mask[k][i]) word[8*i+:8] = exp_data[k][8*i+:8];
      mem[k] = word;
    end
  endfunction

  function automatic int run_checker(input string path, input string log);
    string command = $sformatf("python3 -B %s %s", checker_path, path);
    if (log != "") command = {command, " > ", log, " 2>&1"};
    $fflush();
    return $system(command);
  endfunction

  function automatic int run_checker_with(input string script, input string path,
                                          input string log);
    string command = $sformatf("python3 -B %s %s", script, path);
    if (log != "") command = {command, " > ", log, " 2>&1"};
    $fflush();
    return $system(command);
  endfunction

  task automatic test_numpy();
    int unsigned jobs = 300;
    int unsigned dumped = 0;
    int unsigned capacity = 0;
    int unsigned chosen = 0;
    int unsigned found = 0;
    run_t        run;
    omq_mem_t    mem_out;
    omq_mem_t    keep_in;
    omq_mem_t    keep_out;
    omq_gen_info_t keep_info;
    void'($value$plusargs("JOBS=%d", jobs));
    void'($system({"rm -rf ", dump_dir, " && mkdir -p ", dump_dir}));
    knobs.allow_like = 1'b1;
    for (int unsigned n = 0; n < jobs; n++) begin
      fresh(run);
      if (n % 10 == 9) omq_gen_chain(run.mem, run.used, knobs, DESC, omq_gen_range(0, 700), run.info);
      else omq_gen_filter(run.mem, run.used, knobs, DESC, run.info);
      run_job(run, OMQ_CAPS_ALL);
      check(run.status == run.info.intended, $sformatf("job %0d: status %02h, intended %02h: %s", n,
                                                       run.status, run.info.intended,
                                                       run.info.text));
      if (run.status == OMQ_ST_OK) check(run.rows_out == run.info.selected, "selected count");
      if (run.status == OMQ_ST_CAPACITY) capacity++;
      mem_out = run.mem;
      apply(mem_out, run.exp_data, run.exp_mask);
      if (omq_dump_job($sformatf("%s/good/case%04d", dump_dir, n), run.mem, mem_out, DESC, 2, 3,
                       CMPL, OMQ_CAPS_ALL))
        dumped++;
      if (found == 0 && run.status == OMQ_ST_OK && run.rows_out > 8 &&
          run.info.capacity > run.rows_out && run.info.rows > run.rows_out) begin
        for (int c = 0; c < run.info.ncols; c++)
          if (run.info.project[c] && run.info.nullable[c] && run.rows_out % 8 != 0) found = 1;
        if (found) begin
          keep_in   = run.mem;
          keep_out  = mem_out;
          keep_info = run.info;
        end
      end
    end
    $display("numpy: %0d jobs, %0d dumped, %0d with CAPACITY", jobs, dumped, capacity);
    check(dumped == jobs, "every random job dumped");
    check(run_checker({dump_dir, "/good"}, "") == 0, "NumPy checker on the model's output");

    // Corrupted outputs must fail
    check(found == 1, "a job with a projected nullable column for corruption");
    if (found == 1) begin
      omq_mem_t bad;
      int unsigned col = 0;
      longint unsigned sel_end = keep_info.out_addr + 4 * omq_mem_rd(keep_out, CMPL + 96 + 24, 8);
      for (int c = 0; c < keep_info.ncols; c++)
        if (keep_info.project[c] && keep_info.nullable[c]) col = c;
      for (int k = 0; k < 6; k++) begin
        string path = $sformatf("%s/bad%0d", dump_dir, k);
        bad = keep_out;
        case (k)
          0: omq_mem_wr8(bad, keep_info.out_addr + 4, omq_mem_rd8(bad, keep_info.out_addr + 4) ^ 1);
          1: omq_mem_wr8(bad, keep_info.out_values_addr[col],
                         omq_mem_rd8(bad, keep_info.out_values_addr[col]) ^ 8'h80);
          2: begin
            longint unsigned rows_out = omq_mem_rd(keep_out, CMPL + 96 + 24, 8);
            longint unsigned a = keep_info.out_nulls_addr[col] + rows_out / 8;
            omq_mem_wr8(bad, a, omq_mem_rd8(bad, a) | 8'h80);
          end
          3: omq_mem_wr8(bad, sel_end, omq_mem_rd8(bad, sel_end) ^ 8'h10);
          4: omq_mem_wr8(bad, CMPL + 96 + 24, omq_mem_rd8(bad, CMPL + 96 + 24) + 1);
          default: omq_mem_wr8(bad, CMPL + 96 + 8, omq_mem_rd8(bad, CMPL + 96 + 8) ^ 8'h01);
        endcase
        void'(omq_dump_job(path, keep_in, bad, DESC, 2, 3, CMPL, OMQ_CAPS_ALL));
        check(run_checker(path, {path, ".log"}) == 1, $sformatf("corruption %0d detected", k));
      end
      void'(omq_dump_job({dump_dir, "/missing"}, keep_in, keep_out, DESC, 2, 3, CMPL,
                         OMQ_CAPS_ALL));
      void'($system({"rm ", dump_dir, "/missing/out_sel.bin"}));
      check(run_checker({dump_dir, "/missing"}, {dump_dir, "/missing.log"}) == 2,
            "missing file detected");
      void'($system({"mkdir -p ", dump_dir, "/empty"}));
      check(run_checker({dump_dir, "/empty"}, {dump_dir, "/empty.log"}) == 2,
            "empty directory detected");
    end
  endtask

  // ==========================================================================
  // Large jobs
  // ==========================================================================

  task automatic test_perf();
    run_t        run;
    int unsigned rows = 1_000_000;
    void'($value$plusargs("ROWS=%d", rows));
    knobs.sel_pct = 25;
    for (int variant = 0; variant < 6; variant++) begin
      fresh(run);
      omq_gen_bandwidth(run.mem, run.used, knobs, DESC, rows, variant, run.info);
      run_job(run, OMQ_CAPS_BUILD);

      check(run.status == OMQ_ST_OK, $sformatf("bandwidth %0d status %02h", variant, run.status));
      check(run.rows_out == run.info.selected, "bandwidth selected count");
      $display("bandwidth %0d: %s, %0d rows out (%0.1f%%)", variant, run.info.text, run.rows_out,
               100.0 * run.rows_out / rows);
      check(run.rows_out > rows / 5 && run.rows_out < rows * 3 / 10,
            $sformatf("bandwidth %0d selectivity near 25 percent", variant));
    end
  endtask

  // ==========================================================================
  // JOIN
  // ==========================================================================

  // Job over explicit key values, c x rows + r, on a layout from spec
  function automatic void join_job(ref run_t run, input omq_gen_join_spec_t spec,
                                   input longint unsigned build[], input bit build_ok[],
                                   input longint unsigned probe[], input bit probe_ok[]);
    longint unsigned b[];
    bit              b_ok[];
    longint unsigned p[];
    bit              p_ok[];
    fresh(run);
    b    = build;
    b_ok = build_ok;
    p    = probe;
    p_ok = probe_ok;
    spec.rows_a = b.size() / spec.keys;
    spec.rows_b = p.size() / spec.keys;
    omq_gen_join_build(run.mem, run.used, knobs, DESC, spec, b, b_ok, p, p_ok, run.info);
  endfunction

  // Records as the model writes them, pairs as {build, probe}
  function automatic void expect_join(ref run_t run, input longint unsigned records[],
                                      input string text);
    int unsigned width = omq_ref_join_width(run.info.jtype);
    check(run.status == OMQ_ST_OK, $sformatf("%s: status %02h", text, run.status));
    check(run.rows_out == records.size(), $sformatf("%s: rows_out %0d, expected %0d", text,
                                                    run.rows_out, records.size()));
    foreach (records[i])
      check(exp_read(run, run.info.out_addr + width * i, width) == records[i],
            $sformatf("%s: record %0d is %h, expected %h", text, i,
                      exp_read(run, run.info.out_addr + width * i, width), records[i]));
    check(!exp_has(run, run.info.out_addr + width * records.size()),
          $sformatf("%s: output too long", text));
    expect_record(run, OMQ_ST_OK, run.info.rows + run.info.rows_b, records.size(), text);
    check(exp_bytes(run) == width * records.size() + 32,
          $sformatf("%s: %0d bytes expected", text, exp_bytes(run)));
  endfunction

  function automatic longint unsigned pair(input int unsigned probe_id,
                                           input int unsigned build_id);
    return {build_id, probe_id};
  endfunction

  task automatic test_join_hash();
    omq_key_t                key;
    int unsigned             widths[4];
    longint unsigned         raw[4];
    bit                      valid[4];
    bit [OMQ_KEY_NULL_W-1:0] nulls;
    longint unsigned         home_keys[$];
    longint unsigned         mates[$];
    bit                      distinct[longint unsigned];

    // Products worked by hand: 2 x C, C x 2^32, (2^64 - 1) x C
    check(omq_ref_hash(128'd0) == 64'h0, "hash of zero");
    check(omq_ref_hash(128'd1) == 64'h9E37_79B9_7F4A_7C15, "hash of 1");
    check(omq_ref_hash(128'd1 << 64) == 64'hC2B2_AE3D_27D4_EB4F, "hash of 2^64");
    check(omq_ref_hash({64'd1, 64'd1}) == 64'h5C85_D784_589E_975A, "hash of 2^64 + 1");
    check(omq_ref_hash(128'd2) == 64'h3C6E_F372_FE94_F82B, "hash of 2");
    check(omq_ref_hash(128'd1 << 32) == 64'h7F4A_7C15_9E37_79B9, "hash of 2^32");
    check(omq_ref_hash({64'd0, 64'hFFFF_FFFF_FFFF_FFFF}) == 64'hFFFF_FFFF_FFFF_FFFF,
          "hash of 2^64 - 1");
    check(omq_ref_home(128'd1) == 14'h3C15, "home of 1");

    // INT16 0x1234, INT8 0xAB, INT32 0xDEADBEEF
    widths = '{2, 1, 4, 8};
    raw    = '{64'h1234, 64'hAB, 64'hDEAD_BEEF, 64'h5555};
    valid  = '{1, 1, 1, 1};
    key    = omq_ref_join_key(3, widths, raw, valid, nulls);
    check(key == 128'h00DE_ADBE_EFAB_1234 && nulls == 4'b000,
          $sformatf("three-column key %h", key));
    valid = '{1, 0, 1, 1};
    key   = omq_ref_join_key(3, widths, raw, valid, nulls);
    check(key == 128'h00DE_ADBE_EF00_1234 && nulls == 4'b010,
          $sformatf("key with a null column %h nulls %b", key, nulls));
    widths = '{8, 8, 0, 0};
    raw    = '{64'h1111_2222_3333_4444, 64'h8000_0000_0000_0001, 0, 0};
    valid  = '{1, 1, 1, 1};
    key    = omq_ref_join_key(2, widths, raw, valid, nulls);
    check(key == 128'h8000_0000_0000_0001_1111_2222_3333_4444, "two int64 key halves");

    // Crafted keys
    omq_gen_home_keys(14'h2A5, 40, home_keys);
    foreach (home_keys[i]) begin
      check(omq_gen_home64(home_keys[i]) == 14'h2A5, "home key on its home");
      distinct[home_keys[i]] = 1'b1;
    end
    check(distinct.size() == 40, "home keys distinct");
    omq_gen_home_mates(home_keys, mates);
    check(mates.size() == home_keys.size(), "one mate per key");
    foreach (mates[i]) begin
      check(omq_gen_home64(mates[i]) == omq_gen_home64(home_keys[i]), "mate on the same home");
      check(!distinct.exists(mates[i]), "mate differs from every key");
      distinct[mates[i]] = 1'b1;
    end
    check(distinct.size() == 80, "mates distinct");
  endtask

  task automatic test_join_cases();
    omq_gen_join_spec_t spec;
    run_t               run;
    longint unsigned    exp[];
    string              names[4] = '{"inner", "left", "semi", "anti"};

    // INT32, nullable on both sides, zero under the nulls and a real zero
    omq_gen_join_plain_spec(0, 0, 1, OMQ_TYPE_INT32, OMQ_JOIN_INNER, spec);
    spec.nullable[0] = 1'b1;
    spec.nullable[4] = 1'b1;
    for (int jtype = 0; jtype < 4; jtype++) begin
      spec.jtype = jtype;
      join_job(run, spec, '{5, 7, 5, 0, 0}, '{1, 1, 1, 0, 1}, '{5, 0, 0, 9, 7}, '{1, 1, 0, 1, 1});
      run_job(run, OMQ_CAPS_BUILD);
      case (jtype)
        OMQ_JOIN_INNER: exp = '{pair(0, 0), pair(0, 2), pair(1, 4), pair(4, 1)};
        OMQ_JOIN_LEFT:
        exp = '{pair(0, 0), pair(0, 2), pair(1, 4), pair(2, OMQ_NO_MATCH),
                pair(3, OMQ_NO_MATCH), pair(4, 1)};
        OMQ_JOIN_SEMI:  exp = '{0, 1, 4};
        default:        exp = '{2, 3};
      endcase
      expect_join(run, exp, {"int32 ", names[jtype]});
    end

    // CAPACITY one below and exactly at the count
    spec.jtype = OMQ_JOIN_INNER;
    join_job(run, spec, '{5, 7, 5, 0, 0}, '{1, 1, 1, 0, 1}, '{5, 0, 0, 9, 7}, '{1, 1, 0, 1, 1});
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_CAPACITY, 4, 3);
    run_job(run, OMQ_CAPS_BUILD);
    check(run.status == OMQ_ST_CAPACITY && run.rows_out == 0,
          $sformatf("join capacity 3: %02h", run.status));
    expect_record(run, OMQ_ST_CAPACITY, 0, 0, "join capacity");
    check(exp_bytes(run) == 32, "join capacity writes only the record");
    check(run.dontcare.size() > 0 && run.dontcare[0].base == run.info.out_addr &&
          run.dontcare[0].bytes == 24, "join capacity region");
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_CAPACITY, 4, 4);
    run_job(run, OMQ_CAPS_BUILD);
    check(run.status == OMQ_ST_OK && run.rows_out == 4, "join capacity 4");
    run_job(run, 32'h1);
    check(run.status == OMQ_ST_UNSUPPORTED, "join without CAPS bit 1");

    // Doubles compare as bits, and an INT64 probe hits a DOUBLE build
    omq_gen_join_plain_spec(0, 0, 1, OMQ_TYPE_DOUBLE, OMQ_JOIN_INNER, spec);
    join_job(run, spec, '{64'h0, 64'h7FF8_0000_0000_0000, 64'hFFF8_0000_0000_0000},
             '{1, 1, 1},
             '{64'h8000_0000_0000_0000, 64'h7FF8_0000_0000_0000, 64'h7FF0_0000_0000_0001, 64'h0},
             '{1, 1, 1, 1});
    run_job(run, OMQ_CAPS_BUILD);
    exp = '{pair(1, 1), pair(3, 0)};
    expect_join(run, exp, "double bits");
    spec.type_code[4] = OMQ_TYPE_INT64;
    spec.jtype        = OMQ_JOIN_SEMI;
    join_job(run, spec, '{$realtobits(1.0)}, '{1}, '{64'h3FF0_0000_0000_0000, 64'd1}, '{1, 1});
    run_job(run, OMQ_CAPS_BUILD);
    exp = '{0};
    expect_join(run, exp, "int64 probe of a double build");

    // INT32 and INT8 build keys against DATE and INT8 probe keys
    omq_gen_join_plain_spec(0, 0, 2, OMQ_TYPE_INT32, OMQ_JOIN_INNER, spec);
    spec.type_code[1] = OMQ_TYPE_INT8;
    spec.type_code[4] = OMQ_TYPE_DATE;
    spec.type_code[5] = OMQ_TYPE_INT8;
    spec.nullable[5]  = 1'b1;
    join_job(run, spec, '{1, 1, 32'h100, 8'hFF, 8'h01, 8'h00}, '{1, 1, 1, 1, 1, 1},
             '{1, 1, 32'h100, 1, 32'h100, 8'hFF, 8'h7F, 8'h00, 8'h01, 8'h00},
             '{1, 1, 1, 1, 1, 1, 1, 1, 1, 0});
    run_job(run, OMQ_CAPS_BUILD);
    exp = '{pair(0, 0), pair(2, 2), pair(3, 1)};
    expect_join(run, exp, "two-column key");
    spec.jtype = OMQ_JOIN_ANTI;
    join_job(run, spec, '{1, 1, 32'h100, 8'hFF, 8'h01, 8'h00}, '{1, 1, 1, 1, 1, 1},
             '{1, 1, 32'h100, 1, 32'h100, 8'hFF, 8'h7F, 8'h00, 8'h01, 8'h00},
             '{1, 1, 1, 1, 1, 1, 1, 1, 1, 0});
    run_job(run, OMQ_CAPS_BUILD);
    exp = '{1, 4};
    expect_join(run, exp, "two-column key anti");

    // Empty build side, then empty probe side
    omq_gen_join_plain_spec(0, 0, 1, OMQ_TYPE_INT16, OMQ_JOIN_INNER, spec);
    spec.nullable[4] = 1'b1;
    for (int jtype = 0; jtype < 4; jtype++) begin
      spec.jtype = jtype;
      join_job(run, spec, '{}, '{}, '{1, 2, 0}, '{1, 1, 0});
      run_job(run, OMQ_CAPS_BUILD);
      case (jtype)
        OMQ_JOIN_LEFT: exp = '{pair(0, OMQ_NO_MATCH), pair(1, OMQ_NO_MATCH), pair(2, OMQ_NO_MATCH)};
        OMQ_JOIN_ANTI: exp = '{0, 1, 2};
        default:       exp = '{};
      endcase
      expect_join(run, exp, {"empty build ", names[jtype]});
      join_job(run, spec, '{1, 2}, '{1, 1}, '{}, '{});
      run_job(run, OMQ_CAPS_BUILD);
      exp = '{};
      expect_join(run, exp, {"empty probe ", names[jtype]});
    end

    // A build of exactly the table's entries is not partitioned
    begin
      longint unsigned build[];
      longint unsigned probe[];
      omq_gen_info_t   info;
      fresh(run);
      build = new[OMQ_TBL_ENTRIES];
      probe = new[3];
      foreach (build[i]) build[i] = 64'd3 * i;
      probe = '{64'd3, 64'd4, 64'd3 * (OMQ_TBL_ENTRIES - 1)};
      omq_gen_join_int64(run.mem, run.used, knobs, DESC, OMQ_JOIN_INNER, build, probe, run.info);
      run_job(run, OMQ_CAPS_BUILD);
      exp = '{pair(0, 1), pair(2, OMQ_TBL_ENTRIES - 1)};
      expect_join(run, exp, "full table");
      omq_mem_wr(run.mem, DESC + OMQ_DESC_ROWS_A, 4, OMQ_TBL_ENTRIES + 1);
      run_job(run, OMQ_CAPS_BUILD);
      check(run.status == OMQ_ST_UNSUPPORTED, "16,385 build rows");
    end

    // Output in another order sorts back to the model's
    begin
      omq_mem_t        shuffled;
      byte unsigned    raw[];
      longint unsigned values[];
      omq_gen_join_plain_spec(0, 0, 1, OMQ_TYPE_INT32, OMQ_JOIN_LEFT, spec);
      spec.nullable[4] = 1'b1;
      join_job(run, spec, '{5, 7, 5, 0, 0}, '{1, 1, 1, 0, 1}, '{5, 0, 0, 9, 7}, '{1, 1, 0, 1, 1});
      run_job(run, OMQ_CAPS_BUILD);
      shuffled = run.mem;
      apply(shuffled, run.exp_data, run.exp_mask);
      omq_mem_read_values(shuffled, run.info.out_addr, 6, 8, values);
      values.reverse();
      omq_mem_write_values(shuffled, run.info.out_addr, 6, 8, values);
      omq_ref_join_canon(shuffled, DESC, 6);
      for (int i = 0; i < 48; i++)
        check(omq_mem_rd8(shuffled, run.info.out_addr + i) ==
              exp_read(run, run.info.out_addr + i, 1), $sformatf("canonical byte %0d", i));
    end
  endtask

  task automatic test_join_malformed();
    run_t run;
    for (int rep = 0; rep < 10; rep++)
      for (int v = 0; v < OMQ_GEN_JOIN_BAD; v++) begin
        fresh(run);
        omq_gen_join_bad(run.mem, run.used, knobs, DESC, v, run.info);
        run_job(run, OMQ_CAPS_BUILD);
        check(run.status == run.info.intended, $sformatf("join bad %0d: status %02h, expected %02h",
                                                         v, run.status, run.info.intended));
        check(exp_bytes(run) == 32, $sformatf("join bad %0d: only the record", v));
        expect_record(run, run.status, 0, 0, $sformatf("join bad %0d", v));
        run_job(run, 32'h1);
        check(run.status == OMQ_ST_UNSUPPORTED,
              $sformatf("join bad %0d without JOIN: status %02h", v, run.status));
      end
  endtask

  task automatic test_join();
    test_join_hash();
    test_join_cases();
    test_join_malformed();
  endtask

  // Random jobs against a nested-loop join of the generated values
  task automatic test_join_random();
    int unsigned jobs = 300;
    int unsigned by_status[int];
    void'($value$plusargs("JOBS=%d", jobs));
    knobs.max_rows = 400;
    for (int unsigned n = 0; n < jobs; n++) begin
      omq_gen_join_spec_t spec;
      omq_gen_key_knobs_t kk;
      run_t               run;
      longint unsigned    build[];
      bit                 build_ok[];
      longint unsigned    probe[];
      bit                 probe_ok[];
      longint unsigned    exp[$];
      int unsigned        width;
      string              text;
      fresh(run);
      omq_gen_join_random_spec(knobs, n % 4, spec);
      kk          = omq_gen_key_default(omq_gen_range(1, spec.rows_a + 1));
      kk.skewed   = n % 8 >= 4;
      kk.hit_pct  = omq_gen_range(0, 100);
      kk.null_pct = omq_gen_null_pct(knobs);
      omq_gen_join_keys(spec, kk, build, build_ok, probe, probe_ok);
      omq_gen_join_build(run.mem, run.used, knobs, DESC, spec, build, build_ok, probe, probe_ok,
                         run.info);
      run_job(run, OMQ_CAPS_BUILD);
      text = $sformatf("join %0d: %s", n, run.info.text);
      by_status[run.status]++;
      check(run.status == run.info.intended, $sformatf("%s: status %02h", text, run.status));

      // Nested loop, column by column at the key widths
      for (int unsigned p = 0; p < spec.rows_b; p++) begin
        int unsigned hits = 0;
        for (int unsigned b = 0; b < spec.rows_a; b++) begin
          bit equal = 1'b1;
          for (int c = 0; c < spec.keys; c++) begin
            int unsigned w = omq_ref_width(spec.type_code[c]);
            longint unsigned m = w == 8 ? 64'hFFFF_FFFF_FFFF_FFFF : (64'h1 << (8 * w)) - 1;
            if (!build_ok[c*spec.rows_a+b] || !probe_ok[c*spec.rows_b+p] ||
                ((build[c*spec.rows_a+b] ^ probe[c*spec.rows_b+p]) & m) != 0)
              equal = 1'b0;
          end
          if (!equal) continue;
          hits++;
          if (spec.jtype < 2) exp.push_back(pair(p, b));
        end
        if (spec.jtype == OMQ_JOIN_LEFT && hits == 0) exp.push_back(pair(p, OMQ_NO_MATCH));
        if (spec.jtype == OMQ_JOIN_SEMI && hits > 0) exp.push_back(p);
        if (spec.jtype == OMQ_JOIN_ANTI && hits == 0) exp.push_back(p);
      end
      check(run.info.selected == exp.size(), $sformatf("%s: count %0d, nested loop %0d", text,
                                                       run.info.selected, exp.size()));
      if (run.status != OMQ_ST_OK) continue;
      width = omq_ref_join_width(spec.jtype);
      foreach (exp[i])
        if (exp_read(run, run.info.out_addr + width * i, width) != exp[i]) begin
          check(0, $sformatf("%s: record %0d differs", text, i));
          break;
        end
      check(exp_bytes(run) == width * exp.size() + 32, {text, ": byte count"});
    end
    foreach (by_status[s]) $display("join random: status %02h in %0d jobs", s, by_status[s]);
  endtask

  // ==========================================================================
  // GROUPBY
  // ==========================================================================

  localparam int unsigned CAPS_GROUPBY = OMQ_CAPS_BUILD | (1 << OMQ_CAPS_GROUPBY);

  // Record from its fields, as the specification lays it out
  function automatic omq_group_rec_t grp_rec(input bit [127:0] key, input bit [7:0] key_nulls,
                                             input bit [7:0] agg_nulls, input bit [7:0] overflow,
                                             input longint unsigned agg0,
                                             input longint unsigned agg1,
                                             input longint unsigned agg2);
    omq_group_rec_t rec = '0;
    rec[127:0]   = key;
    rec[135:128] = key_nulls;
    rec[143:136] = agg_nulls;
    rec[151:144] = overflow;
    rec[319:256] = agg0;
    rec[383:320] = agg1;
    rec[447:384] = agg2;
    return rec;
  endfunction

  // Job over explicit values, c x rows + r, on a layout from spec
  function automatic void grp_job(ref run_t run, input omq_gen_grp_spec_t spec,
                                  input longint unsigned values[], input bit valid[]);
    longint unsigned v[];
    bit              ok[];
    fresh(run);
    v  = values;
    ok = valid;
    spec.rows = v.size() / spec.ncols;
    omq_gen_grp_build(run.mem, run.used, knobs, DESC, spec, v, ok, run.info);
  endfunction

  // One leaf as the whole predicate
  function automatic void grp_leaf(ref run_t run, input int unsigned col, input byte unsigned oper,
                                   input longint unsigned const_a);
    int unsigned sec = OMQ_SEC_LEAF0 * OMQ_SECTION_BYTES;
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_NLEAVES, 1, 1);
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_NNODES, 1, 0);
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_ROOT, 1, 0);
    omq_mem_wr(run.mem, run.info.job_addr + sec + OMQ_LEAF_COLUMN, 1, col);
    omq_mem_wr(run.mem, run.info.job_addr + sec + OMQ_LEAF_OPER, 1, oper);
    omq_mem_wr(run.mem, run.info.job_addr + sec + OMQ_LEAF_CONST_A, 8, const_a);
  endfunction

  // The model's records: each expected one present once, nothing else
  function automatic void expect_groups(ref run_t run, input omq_group_rec_t recs[],
                                        input string text);
    omq_group_rec_t got[$];
    bit             used_rec[];
    check(run.status == OMQ_ST_OK, $sformatf("%s: status %02h", text, run.status));
    check(run.rows_out == recs.size(), $sformatf("%s: rows_out %0d, expected %0d", text,
                                                 run.rows_out, recs.size()));
    for (int i = 0; i < run.rows_out; i++) begin
      omq_group_rec_t rec;
      for (int b = 0; b < 64; b++) rec[8*b+:8] = exp_read(run, run.info.out_addr + 64 * i + b, 1);
      got.push_back(rec);
    end
    used_rec = new[got.size()];
    foreach (recs[i]) begin
      int hits = 0;
      foreach (got[j]) if (got[j] == recs[i] && !used_rec[j]) begin
        used_rec[j] = 1'b1;
        hits++;
        break;
      end
      check(hits == 1, $sformatf("%s: record %0d missing: %h", text, i, recs[i]));
    end
    check(!exp_has(run, run.info.out_addr + 64 * recs.size()), {text, ": output too long"});
    expect_record(run, OMQ_ST_OK, run.info.rows, recs.size(), text);
    check(exp_bytes(run) == 64 * recs.size() + 32,
          $sformatf("%s: %0d bytes expected", text, exp_bytes(run)));
  endfunction

  task automatic test_groupby_cases();
    omq_gen_grp_spec_t spec;
    run_t              run;
    omq_group_rec_t    exp[];
    longint unsigned   max64 = 64'h7FFF_FFFF_FFFF_FFFF;
    longint unsigned   min64 = 64'h8000_0000_0000_0000;

    // INT32 key with nulls: COUNT(*), SUM and MAX of a nullable INT64
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT32, 1, spec);
    spec.nullable[0] = 1'b1;
    omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT_STAR, 0, 0, 0, 0, 0);
    omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b1, 0, 0);
    omq_gen_grp_add_agg(spec, OMQ_AGG_MAX, 1, 0, 0, 0, 0);
    grp_job(run, spec, '{5, 32'hFFFF_FFFD, 9, 5, 32'hFFFF_FFFD, 0, 10, -64'sd4, 7, 3, 2, 100},
            '{1, 1, 0, 1, 1, 0, 1, 1, 1, 0, 1, 1});
    run_job(run, CAPS_GROUPBY);
    exp = '{grp_rec(128'h5, 0, 0, 0, 2, 10, 10),
            grp_rec(128'hFFFF_FFFD, 0, 0, 0, 2, -64'sd2, 2),
            grp_rec(128'h0, 8'h01, 0, 0, 2, 107, 100)};
    expect_groups(run, exp, "int32 key with nulls");
    run_job(run, OMQ_CAPS_BUILD);
    check(run.status == OMQ_ST_UNSUPPORTED, "groupby without CAPS bit 2");

    // Predicate on the aggregate column: SUM > 0 leaves rows 0, 2, 4, 5
    grp_leaf(run, 1, OMQ_CMP_GT, 0);
    run_job(run, CAPS_GROUPBY);
    exp = '{grp_rec(128'h5, 0, 0, 0, 1, 10, 10),
            grp_rec(128'hFFFF_FFFD, 0, 0, 0, 1, 2, 2),
            grp_rec(128'h0, 8'h01, 0, 0, 2, 107, 100)};
    expect_groups(run, exp, "predicate");
    grp_leaf(run, 1, OMQ_CMP_GT, 1000);
    run_job(run, CAPS_GROUPBY);
    exp = '{};
    expect_groups(run, exp, "predicate selects nothing");

    // INT16, nullable INT8 and DATE keys: a null column and a zero differ
    omq_gen_grp_plain_spec(0, 3, OMQ_TYPE_INT16, 1, spec);
    spec.type_code[1] = OMQ_TYPE_INT8;
    spec.type_code[2] = OMQ_TYPE_DATE;
    spec.nullable[1]  = 1'b1;
    omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT_STAR, 0, 0, 0, 0, 0);
    grp_job(run, spec, '{16'h1234, 16'h1234, 16'h1234, 16'h1234, 16'h1234,
                         8'hAB, 8'h55, 8'h00, 8'h00, 8'hAB,
                         32'h0102_0304, 32'h0102_0304, 32'h0102_0304, 32'h0102_0304, 32'h0102_0305},
            '{1, 1, 1, 1, 1, 1, 0, 1, 0, 1, 1, 1, 1, 1, 1});
    run_job(run, CAPS_GROUPBY);
    exp = '{grp_rec(128'h01_0203_04AB_1234, 0, 0, 0, 1, 0, 0),
            grp_rec(128'h01_0203_0400_1234, 8'h02, 0, 0, 2, 0, 0),
            grp_rec(128'h01_0203_0400_1234, 0, 0, 0, 1, 0, 0),
            grp_rec(128'h01_0203_05AB_1234, 0, 0, 0, 1, 0, 0)};
    expect_groups(run, exp, "three key columns");

    // Every null pattern of two nullable INT64 keys, no aggregates
    omq_gen_grp_plain_spec(0, 2, OMQ_TYPE_INT64, 1, spec);
    spec.nullable[0] = 1'b1;
    spec.nullable[1] = 1'b1;
    grp_job(run, spec, '{7, 7, 1, 2, 7, 3, 3, 3, 4, 3}, '{1, 1, 0, 0, 1, 1, 0, 1, 0, 1});
    run_job(run, CAPS_GROUPBY);
    exp = '{grp_rec({64'd3, 64'd7}, 0, 0, 0, 0, 0, 0),
            grp_rec({64'd0, 64'd7}, 8'h02, 0, 0, 0, 0, 0),
            grp_rec({64'd3, 64'd0}, 8'h01, 0, 0, 0, 0, 0),
            grp_rec({64'd0, 64'd0}, 8'h03, 0, 0, 0, 0, 0)};
    expect_groups(run, exp, "null patterns");

    // SUM past the int64 range, SUM that returns into it, MIN of -2^63
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT64, 1, spec);
    omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b0, 0, 0);
    omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_DECIMAL64, 1'b0, 0, 0);
    omq_gen_grp_add_agg(spec, OMQ_AGG_MIN, 8, OMQ_TYPE_INT64, 1'b1, 0, 0);
    grp_job(run, spec, '{7, 7, 7, max64, max64, 2, max64, 1, -64'sd1, min64, 5, 9},
            '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0});
    run_job(run, CAPS_GROUPBY);
    exp = '{grp_rec(128'h7, 0, 0, 8'h01, 0, max64, min64)};
    expect_groups(run, exp, "sum overflow");

    // Two -2^63 values: the exact sum -2^64 keeps low bits zero
    grp_job(run, spec, '{7, 7, min64, min64, min64, 1, min64, min64},
            '{1, 1, 1, 1, 1, 1, 1, 1});
    run_job(run, CAPS_GROUPBY);
    exp = '{grp_rec(128'h7, 0, 0, 8'h01, 0, min64 + 1, min64)};
    expect_groups(run, exp, "sum of -2^63");

    // No value seen: SUM and MAX null, COUNT(column) zero
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT8, 1, spec);
    omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_DECIMAL64, 1'b1, 0, 0);
    omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT, 1, 0, 0, 0, 0);
    omq_gen_grp_add_agg(spec, OMQ_AGG_MAX, 8, OMQ_TYPE_INT64, 1'b1, 0, 0);
    grp_job(run, spec, '{8'hFF, 8'hFF, 8'h01, 11, 12, 13, 21, 22, -64'sd5},
            '{1, 1, 1, 0, 0, 1, 0, 0, 1});
    run_job(run, CAPS_GROUPBY);
    exp = '{grp_rec(128'hFF, 0, 8'h05, 0, 0, 0, 0),
            grp_rec(128'h01, 0, 0, 0, 13, 1, -64'sd5)};
    expect_groups(run, exp, "aggregates without values");

    // NAGGS 1 with junk in the other aggregate bytes
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_SEC_OPER * 32 + OMQ_OPER_NAGGS, 1, 1);
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_SEC_OPER * 32 + OMQ_OPER_AGG0 + 1, 1, 8'hFF);
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_SEC_OPER * 32 + OMQ_OPER_AGG0 + 2, 1, 8'h77);
    run_job(run, CAPS_GROUPBY);
    exp = '{grp_rec(128'hFF, 0, 8'h01, 0, 0, 0, 0), grp_rec(128'h01, 0, 0, 0, 13, 0, 0)};
    expect_groups(run, exp, "one aggregate");

    // DOUBLE keys group by their bits: -0 and +0 apart, each NaN apart
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_DOUBLE, 1, spec);
    omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT_STAR, 0, 0, 0, 0, 0);
    omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT, 0, 0, 0, 0, 0);
    grp_job(run, spec, '{64'h0, min64, 64'h7FF8_0000_0000_0000, 64'h7FF8_0000_0000_0001, 64'h0,
                         64'h7FF8_0000_0000_0000},
            '{1, 1, 1, 1, 1, 1});
    run_job(run, CAPS_GROUPBY);
    exp = '{grp_rec(128'h0, 0, 0, 0, 2, 2, 0), grp_rec({64'd0, min64}, 0, 0, 0, 1, 1, 0),
            grp_rec(128'h7FF8_0000_0000_0000, 0, 0, 0, 2, 2, 0),
            grp_rec(128'h7FF8_0000_0000_0001, 0, 0, 0, 1, 1, 0)};
    expect_groups(run, exp, "double keys");

    // No rows
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT32, 1, spec);
    omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT_STAR, 0, 0, 0, 0, 0);
    grp_job(run, spec, '{}, '{});
    run_job(run, CAPS_GROUPBY);
    exp = '{};
    expect_groups(run, exp, "no rows");

    // CAPACITY one below and at the group count
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT16, 1, spec);
    grp_job(run, spec, '{1, 2, 3, 1, 2}, '{1, 1, 1, 1, 1});
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_CAPACITY, 4, 2);
    run_job(run, CAPS_GROUPBY);
    check(run.status == OMQ_ST_CAPACITY && run.rows_out == 0,
          $sformatf("groupby capacity 2: %02h", run.status));
    expect_record(run, OMQ_ST_CAPACITY, 0, 0, "groupby capacity");
    check(exp_bytes(run) == 32, "groupby capacity writes only the record");
    check(run.dontcare.size() == 1 && run.dontcare[0].base == run.info.out_addr &&
          run.dontcare[0].bytes == 128, "groupby capacity region");
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_CAPACITY, 4, 3);
    run_job(run, CAPS_GROUPBY);
    check(run.status == OMQ_ST_OK && run.rows_out == 3, "groupby capacity 3");

    // 8,192 groups fit, 8,193 do not
    for (int extra = 0; extra < 2; extra++) begin
      longint unsigned v[];
      bit              ok[];
      omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT64, 1, spec);
      v  = new[OMQ_MAX_GROUPS + extra + 5];
      ok = new[v.size()];
      foreach (v[i]) begin
        v[i]  = i < OMQ_MAX_GROUPS + extra ? 64'd1000 * i : 64'd7000;
        ok[i] = 1'b1;
      end
      grp_job(run, spec, v, ok);
      run_job(run, CAPS_GROUPBY);
      if (extra == 0) check(run.status == OMQ_ST_OK && run.rows_out == OMQ_MAX_GROUPS,
                            $sformatf("8,192 groups: %02h %0d", run.status, run.rows_out));
      else begin
        check(run.status == OMQ_ST_PART_OVERFLOW && run.rows_out == 0,
              $sformatf("8,193 groups: %02h", run.status));
        expect_record(run, OMQ_ST_PART_OVERFLOW, 0, 0, "8,193 groups");
        check(exp_bytes(run) == 32, "8,193 groups write only the record");
      end
    end

    // Output in another order sorts back to the model's
    begin
      omq_mem_t        shuffled;
      longint unsigned words[];
      omq_gen_grp_plain_spec(40, 2, OMQ_TYPE_INT32, 9, spec);
      omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b1, 30, 1);
      fresh(run);
      omq_gen_grp_job(run.mem, run.used, knobs, DESC, spec, run.info);
      run_job(run, CAPS_GROUPBY);
      check(run.rows_out == 9, $sformatf("shuffle job has %0d groups", run.rows_out));
      shuffled = run.mem;
      apply(shuffled, run.exp_data, run.exp_mask);
      omq_mem_read_values(shuffled, run.info.out_addr, 8 * run.rows_out, 8, words);
      for (int i = 0; i < run.rows_out / 2; i++)
        for (int w = 0; w < 8; w++) begin
          longint unsigned keep = words[8*i+w];
          words[8*i+w]                      = words[8*(run.rows_out-1-i)+w];
          words[8*(run.rows_out-1-i)+w] = keep;
        end
      omq_mem_write_values(shuffled, run.info.out_addr, 8 * run.rows_out, 8, words);
      omq_ref_canon(shuffled, DESC, run.rows_out);
      for (int i = 0; i < 64 * run.rows_out; i++)
        check(omq_mem_rd8(shuffled, run.info.out_addr + i) ==
              exp_read(run, run.info.out_addr + i, 1), $sformatf("groupby canonical byte %0d", i));
    end
  endtask

  task automatic test_groupby_keys();
    omq_gen_grp_spec_t spec;
    omq_key_t          key;
    bit                homes[int unsigned];
    bit                pairs[int unsigned];

    // Home slot drops hash bit 2: hash(1) = ...7C15, bits 13:0 = 0x3C15
    check(omq_ref_group_home(128'd1) == 13'h1E09, "group home of 1");
    check(omq_ref_group_pair(128'd1) == 1, "bank pair of 1");
    check(omq_ref_group_home(128'd0) == 0, "group home of 0");

    // Crafted pools on one home and on one bank pair
    for (int mode = 1; mode <= 2; mode++) begin
      longint unsigned values[];
      bit              valid[];
      omq_gen_grp_plain_spec(200, 2, OMQ_TYPE_INT32, 20, spec);
      spec.collide = mode;
      spec.home    = 13'h0ABC;
      omq_gen_grp_values(spec, values, valid);
      homes.delete();
      pairs.delete();
      for (int r = 0; r < spec.rows; r++) begin
        longint unsigned raw[4] = '{values[r], values[spec.rows+r], 0, 0};
        key = omq_gen_grp_tuple_key(spec, raw);
        homes[omq_ref_group_home(key)] = 1'b1;
        pairs[omq_ref_group_pair(key)] = 1'b1;
        if (mode == 1) check(omq_ref_group_home(key) == 13'h0ABC, "key on the chosen home");
        else check(omq_ref_group_pair(key) == 13'h0ABC % 4, "key on the chosen bank pair");
      end
      check(pairs.size() == 1, $sformatf("collide %0d: %0d bank pairs", mode, pairs.size()));
      if (mode == 1) check(homes.size() == 1, $sformatf("collide 1: %0d homes", homes.size()));
      else check(homes.size() > 5, $sformatf("collide 2: keys on only %0d homes", homes.size()));
    end
  endtask

  task automatic test_groupby_malformed();
    run_t run;
    for (int rep = 0; rep < 10; rep++)
      for (int v = 0; v < OMQ_GEN_GRP_BAD; v++) begin
        fresh(run);
        omq_gen_grp_bad(run.mem, run.used, knobs, DESC, v, run.info);
        run_job(run, CAPS_GROUPBY);
        check(run.status == run.info.intended,
              $sformatf("groupby bad %0d: status %02h, expected %02h", v, run.status,
                        run.info.intended));
        check(exp_bytes(run) == 32, $sformatf("groupby bad %0d: only the record", v));
        expect_record(run, run.status, 0, 0, $sformatf("groupby bad %0d", v));
        run_job(run, OMQ_CAPS_BUILD);
        check(run.status == OMQ_ST_UNSUPPORTED,
              $sformatf("groupby bad %0d without GROUPBY: status %02h", v, run.status));
      end
  endtask

  task automatic test_groupby();
    test_groupby_cases();
    test_groupby_keys();
    test_groupby_malformed();
  endtask

  // --------------------------------------------------------------------------
  // Second grouping: linear search over a list, sums in two 64-bit words
  // --------------------------------------------------------------------------

  typedef struct {
    longint unsigned value [4];
    bit              valid [4];
    longint unsigned count [3];
    longint unsigned low   [3];
    longint signed   high  [3];
    longint signed   best  [3];
    bit              seen  [3];
  } plain_group_t;

  function automatic string plain_record(input omq_gen_grp_spec_t spec,
                                         input plain_group_t group);
    byte unsigned bytes[64];
    int unsigned  pos = 0;
    string        text = "";
    foreach (bytes[i]) bytes[i] = 0;
    for (int c = 0; c < spec.keys; c++) begin
      int unsigned width = omq_ref_width(spec.type_code[c]);
      for (int b = 0; b < width; b++)
        bytes[pos+b] = group.valid[c] ? 8'(group.value[c] >> (8 * b)) : 8'd0;
      if (!group.valid[c]) bytes[16] |= 8'(1 << c);
      pos += width;
    end
    for (int a = 0; a < spec.naggs; a++) begin
      longint unsigned field = 0;
      case (spec.agg_func[a])
        OMQ_AGG_COUNT_STAR, OMQ_AGG_COUNT: field = group.count[a];
        OMQ_AGG_SUM: begin
          field = group.low[a];
          if (group.seen[a] && group.high[a] != (group.low[a][63] ? -1 : 0))
            bytes[18] |= 8'(1 << a);
        end
        default: field = group.best[a];
      endcase
      if (spec.agg_func[a] > OMQ_AGG_COUNT && !group.seen[a]) begin
        field = 0;
        bytes[17] |= 8'(1 << a);
      end
      for (int b = 0; b < 8; b++) bytes[32+8*a+b] = 8'(field >> (8 * b));
    end
    foreach (bytes[i]) text = {text, $sformatf("%02h", bytes[i])};
    return text;
  endfunction

  function automatic void plain_groupby(input omq_gen_grp_spec_t spec, ref bit selected[],
                                        ref longint unsigned values[], ref bit valid[],
                                        ref int unsigned records[string]);
    plain_group_t groups[$];
    records.delete();
    for (int unsigned r = 0; r < spec.rows; r++) begin
      plain_group_t row;
      int           found = -1;
      if (!selected[r]) continue;
      for (int c = 0; c < 4; c++) begin
        int unsigned     width = c < spec.keys ? omq_ref_width(spec.type_code[c]) : 8;
        longint unsigned mask  = width == 8 ? '1 : (64'd1 << (8 * width)) - 1;
        row.valid[c] = c < spec.keys ? valid[c*spec.rows+r] : 1'b1;
        row.value[c] = c < spec.keys && row.valid[c] ? values[c*spec.rows+r] & mask : 0;
      end
      foreach (groups[g]) begin
        bit same = 1'b1;
        for (int c = 0; c < spec.keys; c++)
          if (groups[g].valid[c] != row.valid[c] || groups[g].value[c] != row.value[c]) same = 0;
        if (same) begin
          found = g;
          break;
        end
      end
      if (found < 0) begin
        for (int a = 0; a < 3; a++) begin
          row.count[a] = 0;
          row.low[a]   = 0;
          row.high[a]  = 0;
          row.best[a]  = 0;
          row.seen[a]  = 0;
        end
        groups.push_back(row);
        found = groups.size() - 1;
      end
      for (int a = 0; a < spec.naggs; a++) begin
        int unsigned col   = spec.agg_col[a];
        bit          has   = valid[col*spec.rows+r];
        longint      value = longint'(values[col*spec.rows+r]);
        if (spec.agg_func[a] == OMQ_AGG_COUNT_STAR || (spec.agg_func[a] == OMQ_AGG_COUNT && has))
          groups[found].count[a]++;
        if (spec.agg_func[a] <= OMQ_AGG_COUNT || !has) continue;
        begin
          longint unsigned low = groups[found].low[a] + value;
          groups[found].high[a] += (value < 0 ? -1 : 0) + (low < groups[found].low[a] ? 1 : 0);
          groups[found].low[a] = low;
        end
        if (!groups[found].seen[a] ||
            (spec.agg_func[a] == OMQ_AGG_MIN && value < groups[found].best[a]) ||
            (spec.agg_func[a] == OMQ_AGG_MAX && value > groups[found].best[a]))
          groups[found].best[a] = value;
        groups[found].seen[a] = 1'b1;
      end
    end
    foreach (groups[g]) records[plain_record(spec, groups[g])]++;
  endfunction

  // Random jobs against the second grouping
  task automatic test_groupby_random();
    int unsigned jobs = 300;
    int unsigned by_status[int];
    void'($value$plusargs("JOBS=%d", jobs));
    knobs.max_rows = 1200;
    for (int unsigned n = 0; n < jobs; n++) begin
      omq_gen_grp_spec_t spec;
      run_t              run;
      longint unsigned   values[];
      bit                valid[];
      bit                selected[];
      longint unsigned   offsets[];
      byte unsigned      strings[];
      omq_desc_t         desc;
      omq_job_t          job;
      int unsigned       plain[string];
      int unsigned       model[string];
      string             text;
      fresh(run);
      omq_gen_grp_random_spec(knobs, spec);
      spec.home = $urandom % 8192;
      omq_gen_grp_values(spec, values, valid);
      omq_gen_grp_build(run.mem, run.used, knobs, DESC, spec, values, valid, run.info);
      run_job(run, CAPS_GROUPBY);
      text = $sformatf("groupby %0d: %s", n, run.info.text);
      by_status[run.status]++;
      check(run.status == run.info.intended, $sformatf("%s: status %02h", text, run.status));

      omq_ref_load(run.mem, DESC, desc, job);
      omq_ref_eval(job, spec.rows, values, valid, offsets, strings, selected);
      plain_groupby(spec, selected, values, valid, plain);
      check(plain.size() == run.info.selected,
            $sformatf("%s: %0d plain groups", text, plain.size()));
      if (run.status != OMQ_ST_OK) continue;
      for (int i = 0; i < run.rows_out; i++) begin
        string rec = "";
        for (int b = 0; b < 64; b++)
          rec = {rec, $sformatf("%02h", exp_read(run, run.info.out_addr + 64 * i + b, 1))};
        model[rec]++;
      end
      begin
        int unsigned differ = model.size() != plain.size();
        foreach (plain[rec])
          if (!model.exists(rec) || model[rec] != plain[rec]) begin
            if (differ == 0) $display("  plain only: %s", rec);
            differ++;
          end
        check(differ == 0, $sformatf("%s: records differ from the plain grouping", text));
      end
      check(exp_bytes(run) == 64 * run.rows_out + 32, {text, ": byte count"});
    end
    foreach (by_status[s]) $display("groupby random: status %02h in %0d jobs", s, by_status[s]);
  endtask

  // Random jobs through the NumPy checker, then corrupted copies that must
  // fail it
  task automatic test_groupby_numpy();
    int unsigned   jobs = 200;
    int unsigned   dumped = 0;
    int unsigned   found = 0;
    run_t          run;
    omq_mem_t      mem_out;
    omq_mem_t      keep_in;
    omq_mem_t      keep_out;
    omq_gen_info_t keep_info;
    string         script = "dv/numpy/check_groupby.py";
    void'($value$plusargs("JOBS=%d", jobs));
    void'($value$plusargs("GROUPBY_CHECKER=%s", script));
    void'($system({"rm -rf ", dump_dir, " && mkdir -p ", dump_dir}));
    knobs.max_rows = 2000;
    for (int unsigned n = 0; n < jobs; n++) begin
      fresh(run);
      omq_gen_groupby(run.mem, run.used, knobs, DESC, run.info);
      run_job(run, CAPS_GROUPBY);
      check(run.status == run.info.intended, $sformatf("job %0d: status %02h, intended %02h: %s",
                                                       n, run.status, run.info.intended,
                                                       run.info.text));
      mem_out = run.mem;
      apply(mem_out, run.exp_data, run.exp_mask);
      if (omq_dump_job($sformatf("%s/good/case%04d", dump_dir, n), run.mem, mem_out, DESC, 2, 3,
                       CMPL, CAPS_GROUPBY))
        dumped++;
      if (found == 0 && run.status == OMQ_ST_OK && run.rows_out > 2 && run.info.keys > 1 &&
          run.info.capacity > run.rows_out && run.info.rows > run.rows_out) begin
        found     = 1;
        keep_in   = run.mem;
        keep_out  = mem_out;
        keep_info = run.info;
      end
    end
    $display("groupby numpy: %0d jobs, %0d dumped", jobs, dumped);
    check(dumped == jobs, "every random GROUPBY job dumped");
    check(run_checker_with(script, {dump_dir, "/good"}, "") == 0,
          "NumPy GROUPBY checker on the model's output");

    // Corruptions: key byte, key null bit, aggregate, a zero field, a
    // duplicated record, a byte past the output, ROWS_OUT
    check(found == 1, "a multi-key job with groups for corruption");
    if (found == 1) begin
      longint unsigned base  = keep_info.out_addr;
      longint unsigned count = omq_mem_rd(keep_out, CMPL + 96 + 24, 8);
      for (int k = 0; k < 7; k++) begin
        omq_mem_t bad;
        string    path = $sformatf("%s/bad%0d", dump_dir, k);
        bad = keep_out;
        case (k)
          0: omq_mem_wr8(bad, base + 64, omq_mem_rd8(bad, base + 64) ^ 8'h01);
          1: omq_mem_wr8(bad, base + 16, omq_mem_rd8(bad, base + 16) ^ 8'h02);
          2: omq_mem_wr8(bad, base + 64 + 40, omq_mem_rd8(bad, base + 64 + 40) ^ 8'h04);
          3: omq_mem_wr8(bad, base + 64 + 60, 8'h01);
          4: for (int b = 0; b < 64; b++) omq_mem_wr8(bad, base + 64 + b, omq_mem_rd8(bad, base + b));
          5: omq_mem_wr8(bad, base + 64 * count, omq_mem_rd8(bad, base + 64 * count) ^ 8'h10);
          default: omq_mem_wr8(bad, CMPL + 96 + 24, omq_mem_rd8(bad, CMPL + 96 + 24) + 1);
        endcase
        void'(omq_dump_job(path, keep_in, bad, DESC, 2, 3, CMPL, CAPS_GROUPBY));
        check(run_checker_with(script, path, {path, ".log"}) == 1,
              $sformatf("groupby corruption %0d detected", k));
      end
      void'(omq_dump_job({dump_dir, "/missing"}, keep_in, keep_out, DESC, 2, 3, CMPL,
                         CAPS_GROUPBY));
      void'($system({"rm ", dump_dir, "/missing/out_grp.bin"}));
      check(run_checker_with(script, {dump_dir, "/missing"}, {dump_dir, "/missing.log"}) == 2,
            "missing GROUPBY file detected");
    end
  endtask

  // ==========================================================================
  // SORT
  // ==========================================================================

  localparam int unsigned CAPS_SORT = OMQ_CAPS_BUILD | (1 << OMQ_CAPS_SORT);

  // Job over explicit values, c x rows + r, on a layout from spec
  function automatic void sort_job(ref run_t run, input omq_gen_sort_spec_t spec,
                                   input longint unsigned values[], input bit valid[]);
    longint unsigned v[];
    bit              ok[];
    fresh(run);
    v  = values;
    ok = valid;
    spec.rows = spec.ncols == 0 ? 0 : v.size() / spec.ncols;
    omq_gen_sort_build(run.mem, run.used, knobs, DESC, spec, v, ok, run.info);
  endfunction

  function automatic void sort_set(ref run_t run, input int unsigned pos, input int unsigned bytes,
                                   input longint unsigned value);
    omq_mem_wr(run.mem, run.info.job_addr + pos, bytes, value);
  endfunction

  function automatic void sort_topn(ref run_t run, input int unsigned topn);
    sort_set(run, OMQ_SEC_OPER * OMQ_SECTION_BYTES + OMQ_OPER_TOPN, 4, topn);
  endfunction

  // The row ids in order, the record and nothing else
  function automatic void expect_ids(ref run_t run, input int unsigned ids[], input string text);
    expect_sel(run, ids, text);
    expect_record(run, OMQ_ST_OK, run.info.rows, ids.size(), text);
    check(exp_bytes(run) == 4 * ids.size() + 32,
          $sformatf("%s: %0d bytes expected", text, exp_bytes(run)));
  endfunction

  function automatic void expect_fault(ref run_t run, input byte unsigned status,
                                       input string text);
    check(run.status == status && run.rows_out == 0,
          $sformatf("%s: status %02h rows %0d, expected %02h", text, run.status, run.rows_out,
                    status));
    expect_record(run, status, 0, 0, text);
    check(exp_bytes(run) == 32, {text, ": only the record"});
  endfunction

  task automatic test_sort_cases();
    omq_gen_sort_spec_t spec;
    run_t               run;
    int unsigned        exp[];
    longint unsigned    vals[];
    bit                 oks[];
    longint unsigned    neg3 = 32'hFFFF_FFFD;

    // Sizes and pass counts
    begin
      omq_desc_t desc;
      desc.rows_a = 2049;
      check(omq_ref_sort_half(desc) == 65664, "half of 2,049 rows");
      desc.rows_a = 34817;
      check(omq_ref_sort_half(desc) == 1114240, "half of 34,817 rows");
      desc.rows_a = 4;
      check(omq_ref_sort_half(desc) == 128, "half of 4 rows");
      check(omq_ref_sort_passes(0) == 1 && omq_ref_sort_passes(2048) == 1, "one pass for one run");
      check(omq_ref_sort_passes(32768) == 1, "one pass for 16 runs");
      check(omq_ref_sort_passes(32769) == 2 && omq_ref_sort_passes(34817) == 2,
            "two passes for 17 runs");
      check(omq_ref_sort_passes(524289) == 3, "three passes past 256 runs");
    end

    // INT32 ascending and descending, equal keys in row order
    omq_gen_sort_plain_spec(0, 1, OMQ_TYPE_INT32, spec);
    sort_job(run, spec, '{5, neg3, 5, 0, neg3, 7}, '{1, 1, 1, 1, 1, 1});
    run_job(run, CAPS_SORT);
    expect_ids(run, '{1, 4, 3, 0, 2, 5}, "int32 ascending");
    run_job(run, OMQ_CAPS_BUILD);
    check(run.status == OMQ_ST_UNSUPPORTED, "sort without CAPS bit 3");
    spec.descending[0] = 1'b1;
    sort_job(run, spec, '{5, neg3, 5, 0, neg3, 7}, '{1, 1, 1, 1, 1, 1});
    run_job(run, CAPS_SORT);
    expect_ids(run, '{5, 0, 2, 3, 1, 4}, "int32 descending");

    // TOPN and CAPACITY on the descending job
    sort_topn(run, 1);
    run_job(run, CAPS_SORT);
    expect_ids(run, '{5}, "top 1");
    sort_topn(run, 6);
    run_job(run, CAPS_SORT);
    expect_ids(run, '{5, 0, 2, 3, 1, 4}, "top 6 of 6");
    sort_topn(run, 100);
    run_job(run, CAPS_SORT);
    expect_ids(run, '{5, 0, 2, 3, 1, 4}, "top 100 of 6");
    sort_topn(run, 3);
    sort_set(run, OMQ_HDR_CAPACITY, 4, 3);
    run_job(run, CAPS_SORT);
    expect_ids(run, '{5, 0, 2}, "top 3 at capacity 3");
    sort_set(run, OMQ_HDR_CAPACITY, 4, 2);
    run_job(run, CAPS_SORT);
    expect_fault(run, OMQ_ST_CAPACITY, "top 3 at capacity 2");
    check(run.dontcare.size() >= 1 && run.dontcare[0].base == run.info.out_addr &&
          run.dontcare[0].bytes == 8, "capacity region of 2 ids");
    sort_topn(run, 0);
    sort_set(run, OMQ_HDR_CAPACITY, 4, 5);
    run_job(run, CAPS_SORT);
    expect_fault(run, OMQ_ST_CAPACITY, "6 ids at capacity 5");

    // Nullable INT16, every null placement, different junk under the nulls
    omq_gen_sort_plain_spec(0, 1, OMQ_TYPE_INT16, spec);
    spec.nullable[0] = 1'b1;
    vals = '{10, 16'h8000, 3, 16'h7FFF, 10, 16'hFFFF};
    oks  = '{1, 0, 1, 0, 1, 1};
    for (int mode = 0; mode < 4; mode++) begin
      spec.descending[0]  = mode[1];
      spec.nulls_first[0] = mode[0];
      sort_job(run, spec, vals, oks);
      run_job(run, CAPS_SORT);
      case (mode)
        0:       exp = '{5, 2, 0, 4, 1, 3};
        1:       exp = '{1, 3, 5, 2, 0, 4};
        2:       exp = '{0, 4, 2, 5, 1, 3};
        default: exp = '{1, 3, 0, 4, 2, 5};
      endcase
      expect_ids(run, exp, $sformatf("int16 nulls, mode %0d", mode));
    end

    // Doubles: -0 ties +0, NaNs of any bits tie above +inf
    omq_gen_sort_plain_spec(0, 1, OMQ_TYPE_DOUBLE, spec);
    vals = '{64'h0, 64'h7FF8_0000_0000_0000, 64'hFFF0_0000_0000_0000, 64'h8000_0000_0000_0000,
             64'h7FF0_0000_0000_0000, 64'hFFF8_0000_0000_0001, 64'h3FF0_0000_0000_0000,
             64'hBFF0_0000_0000_0000, 64'h7FF0_0000_0000_0001, 64'h8000_0000_0000_0001};
    oks  = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1};
    sort_job(run, spec, vals, oks);
    run_job(run, CAPS_SORT);
    expect_ids(run, '{2, 7, 9, 0, 3, 6, 4, 1, 5, 8}, "doubles ascending");
    spec.descending[0] = 1'b1;
    sort_job(run, spec, vals, oks);
    run_job(run, CAPS_SORT);
    expect_ids(run, '{1, 5, 8, 4, 6, 0, 3, 9, 7, 2}, "doubles descending");

    // INT8 ascending then DATE descending
    omq_gen_sort_plain_spec(0, 2, OMQ_TYPE_INT8, spec);
    spec.type_code[1]  = OMQ_TYPE_DATE;
    spec.descending[1] = 1'b1;
    sort_job(run, spec, '{1, 8'h80, 1, 8'h7F, 8'h80, 1, 5, 9, 7, 32'hFFFF_FFFF, 2, 7},
             '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1});
    run_job(run, CAPS_SORT);
    expect_ids(run, '{1, 4, 2, 5, 0, 3}, "int8 then date descending");

    // Keys in the other column order, bits the section leaves undefined set
    spec.key_col[0] = 1;
    spec.key_col[1] = 0;
    sort_job(run, spec, '{1, 8'h80, 1, 8'h7F, 8'h80, 1, 5, 9, 7, 32'hFFFF_FFFF, 2, 7},
             '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1});
    sort_set(run, OMQ_SEC_OPER * OMQ_SECTION_BYTES + OMQ_OPER_SKEY0, 1, 8'hD9);
    sort_set(run, OMQ_SEC_OPER * OMQ_SECTION_BYTES + OMQ_OPER_SKEY0 + 1, 1, 8'h48);
    run_job(run, CAPS_SORT);
    expect_ids(run, '{1, 2, 5, 0, 4, 3}, "date descending then int8, junk bits");

    // Predicate on a second column: col1 > 0 keeps rows 0, 2, 3, 4
    omq_gen_sort_plain_spec(0, 1, OMQ_TYPE_INT32, spec);
    spec.ncols        = 2;
    spec.type_code[1] = OMQ_TYPE_INT64;
    sort_job(run, spec, '{5, neg3, 5, 0, neg3, 7, 1, -64'sd1, 2, 3, 4, -64'sd5},
             '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1});
    grp_leaf(run, 1, OMQ_CMP_GT, 0);
    run_job(run, CAPS_SORT);
    expect_ids(run, '{4, 3, 0, 2}, "predicate");
    grp_leaf(run, 1, OMQ_CMP_GT, 100);
    run_job(run, CAPS_SORT);
    exp = '{};
    expect_ids(run, exp, "predicate selects nothing");

    // No rows
    omq_gen_sort_plain_spec(0, 1, OMQ_TYPE_INT64, spec);
    sort_job(run, spec, '{}, '{});
    run_job(run, CAPS_SORT);
    exp = '{};
    expect_ids(run, exp, "no rows");

    // Spill at 2,049 rows: the scratch halves may be written, a short
    // scratch area is SCRATCH_SMALL
    omq_gen_sort_plain_spec(2049, 1, OMQ_TYPE_INT64, spec);
    fresh(run);
    omq_gen_sort_job(run.mem, run.used, knobs, DESC, spec, run.info);
    run_job(run, CAPS_SORT);
    begin
      longint unsigned scratch = omq_mem_rd(run.mem, DESC + OMQ_DESC_SCR_ADDR, 8);
      check(run.status == OMQ_ST_OK && run.rows_out == 2049, "2,049 rows sorted");
      check(run.dontcare.size() == 1 && run.dontcare[0].base == scratch &&
            run.dontcare[0].bytes == 2 * 65664, "scratch halves of 2,049 rows");
      omq_mem_wr(run.mem, DESC + OMQ_DESC_SCR_SIZE, 8, 2 * 65664 - 1);
      run_job(run, CAPS_SORT);
      expect_fault(run, OMQ_ST_SCRATCH_SMALL, "scratch one byte short");
      omq_mem_wr(run.mem, DESC + OMQ_DESC_SCR_SIZE, 8, 2 * 65664);
      omq_mem_wr(run.mem, DESC + OMQ_DESC_SCR_ADDR, 8, scratch + 32);
      run_job(run, CAPS_SORT);
      expect_fault(run, OMQ_ST_BAD_JOB, "scratch address not 128-byte aligned");
      omq_mem_wr(run.mem, DESC + OMQ_DESC_SCR_ADDR, 8, 64'h1 << 48);
      omq_mem_wr(run.mem, DESC + OMQ_DESC_SCR_SIZE, 8, 0);
      run_job(run, CAPS_SORT);
      expect_fault(run, OMQ_ST_BAD_JOB, "scratch address at 2^48 before SCRATCH_SMALL");
    end
    omq_gen_sort_plain_spec(2048, 1, OMQ_TYPE_INT64, spec);
    spec.scratch_mode = OMQ_SCR_NONE;
    fresh(run);
    omq_gen_sort_job(run.mem, run.used, knobs, DESC, spec, run.info);
    run_job(run, CAPS_SORT);
    check(run.status == OMQ_ST_OK && run.rows_out == 2048, "2,048 rows without scratch");
    check(run.dontcare.size() == 0, "no scratch bytes at 2,048 rows");
    check(omq_mem_rd(run.mem, DESC + OMQ_DESC_SCR_SIZE, 8) == 0, "no scratch given");
  endtask

  task automatic test_sort_malformed();
    run_t run;
    for (int rep = 0; rep < 10; rep++)
      for (int v = 0; v < OMQ_GEN_SORT_BAD; v++) begin
        fresh(run);
        omq_gen_sort_bad(run.mem, run.used, knobs, DESC, v, run.info);
        run_job(run, CAPS_SORT);
        check(run.status == run.info.intended,
              $sformatf("sort bad %0d: status %02h, expected %02h", v, run.status,
                        run.info.intended));
        expect_fault(run, run.info.intended, $sformatf("sort bad %0d", v));
        run_job(run, OMQ_CAPS_BUILD);
        check(run.status == OMQ_ST_UNSUPPORTED,
              $sformatf("sort bad %0d without SORT: status %02h", v, run.status));
      end
  endtask

  task automatic test_sort();
    test_sort_cases();
    test_sort_malformed();
  endtask

  // --------------------------------------------------------------------------
  // Second ordering: a stable merge sort that compares rows key by key,
  // doubles as reals
  // --------------------------------------------------------------------------

  function automatic int plain_compare_values(input byte unsigned type_code,
                                              input longint unsigned a,
                                              input longint unsigned b);
    if (type_code == OMQ_TYPE_DOUBLE) begin
      bit  a_nan = a[62:52] == 11'h7FF && a[51:0] != 0;
      bit  b_nan = b[62:52] == 11'h7FF && b[51:0] != 0;
      real x;
      real y;
      if (a_nan || b_nan) return a_nan == b_nan ? 0 : a_nan ? 1 : -1;
      x = $bitstoreal(a);
      y = $bitstoreal(b);
      return x < y ? -1 : x > y ? 1 : 0;
    end
    begin
      int unsigned shift = 64 - 8 * omq_ref_width(type_code);
      longint      x = longint'(a << shift) >>> shift;
      longint      y = longint'(b << shift) >>> shift;
      return x < y ? -1 : x > y ? 1 : 0;
    end
  endfunction

  function automatic int plain_compare(input omq_gen_sort_spec_t spec,
                                       ref longint unsigned values[], ref bit valid[],
                                       input int unsigned a, input int unsigned b);
    for (int k = 0; k < spec.keys; k++) begin
      int unsigned c      = spec.key_col[k];
      bit          a_null = !valid[c*spec.rows+a];
      bit          b_null = !valid[c*spec.rows+b];
      int          result;
      if (a_null && b_null) continue;
      if (a_null) return spec.nulls_first[k] ? -1 : 1;
      if (b_null) return spec.nulls_first[k] ? 1 : -1;
      result = plain_compare_values(spec.type_code[c], values[c*spec.rows+a],
                                    values[c*spec.rows+b]);
      if (spec.descending[k]) result = -result;
      if (result != 0) return result;
    end
    return 0;
  endfunction

  // Bottom-up merge sort, the left run winning ties
  function automatic void plain_sort(input omq_gen_sort_spec_t spec, ref longint unsigned values[],
                                     ref bit valid[], ref int unsigned ids[]);
    int unsigned other[];
    other = new[ids.size()];
    for (int width = 1; width < ids.size(); width *= 2) begin
      for (int low = 0; low < ids.size(); low += 2 * width) begin
        int mid  = low + width < ids.size() ? low + width : ids.size();
        int high = low + 2 * width < ids.size() ? low + 2 * width : ids.size();
        int i    = low;
        int j    = mid;
        for (int out = low; out < high; out++) begin
          if (i < mid && (j >= high || plain_compare(spec, values, valid, ids[i], ids[j]) <= 0))
            other[out] = ids[i++];
          else other[out] = ids[j++];
        end
      end
      ids = other;
    end
  endfunction

  // Random jobs against the second ordering
  task automatic test_sort_random();
    int unsigned jobs = 300;
    int unsigned by_status[int];
    int unsigned spilled = 0;
    int unsigned tied = 0;
    void'($value$plusargs("JOBS=%d", jobs));
    knobs.max_rows = 3000;
    for (int unsigned n = 0; n < jobs; n++) begin
      omq_gen_sort_spec_t spec;
      run_t               run;
      longint unsigned    values[];
      bit                 valid[];
      bit                 selected[];
      longint unsigned    offsets[];
      byte unsigned       strings[];
      omq_desc_t          desc;
      omq_job_t           job;
      int unsigned        ids[];
      int unsigned        count;
      string              text;
      fresh(run);
      omq_gen_sort_random_spec(knobs, spec);
      omq_gen_sort_values(spec, values, valid);
      omq_gen_sort_build(run.mem, run.used, knobs, DESC, spec, values, valid, run.info);
      run_job(run, CAPS_SORT);
      text = $sformatf("sort %0d: %s", n, run.info.text);
      by_status[run.status]++;
      check(run.status == run.info.intended, $sformatf("%s: status %02h", text, run.status));
      if (spec.rows > OMQ_SORT_RUN_ROWS) spilled++;

      // Selected rows in row order, sorted the second way
      omq_ref_load(run.mem, DESC, desc, job);
      omq_ref_eval(job, spec.rows, values, valid, offsets, strings, selected);
      count = 0;
      foreach (selected[r]) if (selected[r]) count++;
      ids   = new[count];
      count = 0;
      foreach (selected[r]) if (selected[r]) ids[count++] = r;
      plain_sort(spec, values, valid, ids);
      for (int i = 1; i < ids.size(); i++)
        if (plain_compare(spec, values, valid, ids[i-1], ids[i]) == 0) begin
          tied++;
          break;
        end
      if (spec.topn > 0 && spec.topn < ids.size()) ids = new[spec.topn](ids);
      if (run.status != OMQ_ST_OK) begin
        check(ids.size() > run.info.capacity, {text, ": CAPACITY without cause"});
        continue;
      end
      check(run.rows_out == ids.size(), $sformatf("%s: %0d ids, plain %0d", text, run.rows_out,
                                                  ids.size()));
      foreach (ids[i])
        if (exp_read(run, run.info.out_addr + 4 * i, 4) != ids[i]) begin
          check(0, $sformatf("%s: position %0d holds %0d, plain %0d", text, i,
                             exp_read(run, run.info.out_addr + 4 * i, 4), ids[i]));
          break;
        end
      check(exp_bytes(run) == 4 * ids.size() + 32, {text, ": byte count"});
    end
    foreach (by_status[s]) $display("sort random: status %02h in %0d jobs", s, by_status[s]);
    $display("sort random: %0d jobs spilled, %0d with tied keys", spilled, tied);
    check(spilled > 0 && tied > 0, "random jobs spill and tie");
  endtask

  // Random jobs and doubles with special values through the NumPy checker,
  // then corrupted copies that must fail it
  task automatic test_sort_numpy();
    int unsigned   jobs = 150;
    int unsigned   dumped = 0;
    int unsigned   found = 0;
    run_t          run;
    omq_mem_t      mem_out;
    omq_mem_t      keep_in;
    omq_mem_t      keep_out;
    omq_gen_info_t keep_info;
    string         script = "dv/numpy/check_sort.py";
    void'($value$plusargs("JOBS=%d", jobs));
    void'($value$plusargs("SORT_CHECKER=%s", script));
    void'($system({"rm -rf ", dump_dir, " && mkdir -p ", dump_dir}));
    knobs.max_rows = 3000;
    for (int unsigned n = 0; n < jobs; n++) begin
      fresh(run);
      if (n % 5 == 4) begin
        omq_gen_sort_spec_t spec;
        omq_gen_sort_plain_spec(omq_gen_range(1, 3000), 2, OMQ_TYPE_DOUBLE, spec);
        for (int c = 0; c < 2; c++) begin
          spec.spread[c]      = 2;
          spec.nullable[c]    = 1'b1;
          spec.null_pct[c]    = 10;
          spec.descending[c]  = $urandom % 2;
          spec.nulls_first[c] = $urandom % 2;
        end
        omq_gen_sort_job(run.mem, run.used, knobs, DESC, spec, run.info);
      end else omq_gen_sort(run.mem, run.used, knobs, DESC, run.info);
      run_job(run, CAPS_SORT);
      check(run.status == run.info.intended, $sformatf("job %0d: status %02h, intended %02h: %s",
                                                       n, run.status, run.info.intended,
                                                       run.info.text));
      mem_out = run.mem;
      apply(mem_out, run.exp_data, run.exp_mask);
      if (omq_dump_job($sformatf("%s/good/case%04d", dump_dir, n), run.mem, mem_out, DESC, 2, 3,
                       CMPL, CAPS_SORT))
        dumped++;
      if (found == 0 && run.status == OMQ_ST_OK && run.rows_out > 2 &&
          run.info.capacity > run.rows_out && run.info.rows > run.rows_out) begin
        found     = 1;
        keep_in   = run.mem;
        keep_out  = mem_out;
        keep_info = run.info;
      end
    end
    $display("sort numpy: %0d jobs, %0d dumped", jobs, dumped);
    check(dumped == jobs, "every random SORT job dumped");
    check(run_checker_with(script, {dump_dir, "/good"}, "") == 0,
          "NumPy SORT checker on the model's output");

    // Corruptions: two ids swapped, an id changed, a byte past the output,
    // ROWS_OUT, STATUS
    check(found == 1, "a job with room past its output for corruption");
    if (found == 1) begin
      longint unsigned base  = keep_info.out_addr;
      longint unsigned count = omq_mem_rd(keep_out, CMPL + 96 + 24, 8);
      for (int k = 0; k < 5; k++) begin
        omq_mem_t bad;
        string    path = $sformatf("%s/bad%0d", dump_dir, k);
        bad = keep_out;
        case (k)
          0: begin
            omq_mem_wr(bad, base, 4, omq_mem_rd(keep_out, base + 4, 4));
            omq_mem_wr(bad, base + 4, 4, omq_mem_rd(keep_out, base, 4));
          end
          1: omq_mem_wr8(bad, base + 4 * (count - 1), omq_mem_rd8(bad, base + 4 * (count - 1)) ^ 1);
          2: omq_mem_wr8(bad, base + 4 * count, omq_mem_rd8(bad, base + 4 * count) ^ 8'h10);
          3: omq_mem_wr8(bad, CMPL + 96 + 24, omq_mem_rd8(bad, CMPL + 96 + 24) + 1);
          default: omq_mem_wr8(bad, CMPL + 96 + 1, OMQ_ST_CAPACITY);
        endcase
        void'(omq_dump_job(path, keep_in, bad, DESC, 2, 3, CMPL, CAPS_SORT));
        check(run_checker_with(script, path, {path, ".log"}) == 1,
              $sformatf("sort corruption %0d detected", k));
      end

      // Two tied rows swapped, which only a stable sort tells apart
      begin
        omq_gen_sort_spec_t spec;
        omq_mem_t           bad;
        omq_gen_sort_plain_spec(50, 1, OMQ_TYPE_INT16, spec);
        spec.distinct[0] = 1;
        fresh(run);
        omq_gen_sort_job(run.mem, run.used, knobs, DESC, spec, run.info);
        run_job(run, CAPS_SORT);
        bad = run.mem;
        apply(bad, run.exp_data, run.exp_mask);
        omq_mem_wr(bad, run.info.out_addr + 12, 4, 4);
        omq_mem_wr(bad, run.info.out_addr + 16, 4, 3);
        void'(omq_dump_job({dump_dir, "/bad5"}, run.mem, bad, DESC, 2, 3, CMPL, CAPS_SORT));
        check(run_checker_with(script, {dump_dir, "/bad5"}, {dump_dir, "/bad5.log"}) == 1,
              "sort corruption 5 (tied rows swapped) detected");
      end
      void'(omq_dump_job({dump_dir, "/missing"}, keep_in, keep_out, DESC, 2, 3, CMPL, CAPS_SORT));
      void'($system({"rm ", dump_dir, "/missing/out_ids.bin"}));
      check(run_checker_with(script, {dump_dir, "/missing"}, {dump_dir, "/missing.log"}) == 2,
            "missing SORT file detected");
      void'(omq_dump_job({dump_dir, "/garbled"}, keep_in, keep_out, DESC, 2, 3, CMPL, CAPS_SORT));
      void'($system({"echo '{\"opcode\": 4,' > ", dump_dir, "/garbled/job.json"}));
      check(run_checker_with(script, {dump_dir, "/garbled"}, {dump_dir, "/garbled.log"}) == 2,
            "unparsable SORT job detected");
    end
  endtask

  // ==========================================================================
  // Partitioning
  // ==========================================================================

  localparam int unsigned CAPS_PART = OMQ_CAPS_PART;

  function automatic void expect_status(ref run_t run, input byte unsigned status,
                                        input string text);
    check(run.status == status, $sformatf("%s: status %02h, expected %02h", text, run.status,
                                          status));
    if (status != OMQ_ST_OK) expect_record(run, status, 0, 0, text);
  endfunction

  function automatic bit has_region(ref run_t run, input longint unsigned base,
                                    input longint unsigned bytes);
    foreach (run.dontcare[i])
      if (run.dontcare[i].base == base && run.dontcare[i].bytes == bytes) return 1'b1;
    return 1'b0;
  endfunction

  // Output bytes of the expectation, record excluded
  function automatic void out_bytes(ref run_t run, input longint unsigned bytes,
                                    ref byte unsigned out[]);
    out = new[bytes];
    foreach (out[i]) out[i] = exp_read(run, run.info.out_addr + i, 1);
  endfunction

  // Hash products and partitions worked out by hand from the 128-bit
  // products of the two halves
  task automatic test_part_hash();
    omq_key_t                key;
    int unsigned             widths[4];
    longint unsigned         raw[4];
    bit                      valid[4];
    bit [OMQ_KEY_NULL_W-1:0] nulls;
    longint unsigned         keys[$];
    bit                      taken[longint unsigned];

    check(omq_ref_part(128'd0) == 0, "partition of zero");
    // +MUTATE makes this expected value wrong, to show the test can fail
    check(omq_ref_part(128'd1) == ($test$plusargs("MUTATE") ? 38 : 39),
          "partition of 1 (hash 9E37...)");
    check(omq_ref_part(128'd2) == 15, "partition of 2 (hash 3C6E...)");
    check(omq_ref_part(128'd1 << 64) == 48, "partition of 2^64 (hash C2B2...)");
    check(omq_ref_part({64'd1, 64'd1}) == 23, "partition of 2^64 + 1 (hash 5C85...)");
    check(omq_ref_part(128'h8000_0000_0000_0000) == 51, "partition of 2^63 (hash CF1B...)");
    check(omq_ref_part({64'd0, 64'hFFFF_FFFF_FFFF_FFFF}) == 63, "partition of 2^64 - 1");
    check(omq_ref_part('1) == 0, "partition of 2^128 - 1 (hash 0)");
    check(omq_ref_hash(128'h1234) == 64'h09D3_C4A1_17DA_A504, "hash of 0x1234");
    check(omq_ref_part(128'h1234) == 2, "partition of 0x1234");
    check(omq_ref_hash(128'h0102_0304_0506_0708_1112_1314_1516_1718) == 64'h9F0C_4E46_BAB3_C000,
          "hash of a two-half key");
    check(omq_ref_part(128'h0102_0304_0506_0708_1112_1314_1516_1718) == 39,
          "partition of a two-half key");

    // INT32 0x12345678 then INT16 0xABCD: K = 0xABCD_1234_5678, hash 410D...
    widths = '{4, 2, 0, 0};
    raw    = '{64'h1234_5678, 64'hABCD, 0, 0};
    valid  = '{1, 1, 1, 1};
    key    = omq_ref_join_key(2, widths, raw, valid, nulls);
    check(key == 128'hABCD_1234_5678, $sformatf("two-column key %h", key));
    check(omq_ref_hash(key) == 64'h410D_B14F_9526_970E && omq_ref_part(key) == 16,
          $sformatf("two-column key hash %h", omq_ref_hash(key)));

    // A null column adds zero bytes and its null bit stays out of the hash
    widths = '{2, 1, 4, 0};
    raw    = '{64'h1234, 64'h77, 64'hDEAD_BEEF, 0};
    valid  = '{1, 0, 1, 1};
    key    = omq_ref_join_key(3, widths, raw, valid, nulls);
    check(key == 128'h00DE_ADBE_EF00_1234 && nulls == 4'b0010, "key with a null column");
    check(omq_ref_part(key) == 40, $sformatf("partition of the key with a null column %0d",
                                              omq_ref_part(key)));

    // Crafted keys of one partition
    for (int p = 0; p < 64; p += 21) begin
      keys.delete();
      omq_gen_part_keys(p, 50, keys, taken);
      foreach (keys[i]) check(omq_gen_part64(keys[i]) == p, $sformatf("key of partition %0d", p));
    end
    check(taken.size() == 4 * 50, "crafted keys distinct");
  endtask

  // Forced partitioning gives the records of the same job without it
  task automatic part_join_same(input int unsigned jtype, input int unsigned n);
    omq_gen_join_spec_t  spec;
    omq_gen_part_knobs_t pk;
    run_t                run;
    byte unsigned        plain[];
    byte unsigned        spilled[];
    longint unsigned     rows_plain;
    string               text;
    omq_gen_join_random_spec(knobs, jtype, spec);
    pk          = omq_gen_part_default(omq_gen_range(8, 400));
    pk.skewed   = n % 2;
    pk.per_key  = 400;
    pk.null_pct = 20;
    pk.hit_pct  = omq_gen_range(0, 100);
    fresh(run);
    omq_gen_part_join(run.mem, run.used, knobs, DESC, spec, pk, 1'b0, run.info);
    text = $sformatf("join %0d type %0d: %s", n, jtype, run.info.text);
    run_job(run, CAPS_PART);
    expect_status(run, run.info.intended, {text, " unforced"});
    rows_plain = run.rows_out;
    out_bytes(run, omq_ref_join_width(jtype) * run.rows_out, plain);
    if (run.status == OMQ_ST_OK) check(run.dontcare.size() == 0, {text, ": unforced scratch"});

    omq_gen_set_desc(run.mem, run.info, OMQ_DESC_FLAGS, 1, jtype | 8'h04);
    run_job(run, OMQ_CAPS_BUILD);
    expect_status(run, OMQ_ST_UNSUPPORTED, {text, " forced without CAPS bit 6"});
    run_job(run, CAPS_PART);
    expect_status(run, run.info.intended, {text, " forced"});
    check(run.rows_out == rows_plain, {text, ": forced row count"});
    out_bytes(run, omq_ref_join_width(jtype) * run.rows_out, spilled);
    check(spilled == plain, {text, ": forced records"});
    if (run.status == OMQ_ST_OK)
      check(run.dontcare.size() == 1 &&
            has_region(run, omq_mem_rd(run.mem, DESC + OMQ_DESC_SCR_ADDR, 8),
                       32 * (spec.rows_a + spec.rows_b) + 16384), {text, ": scratch region"});
  endtask

  task automatic test_part_join();
    omq_gen_join_spec_t spec;
    run_t               run;
    longint unsigned    build[];
    bit                 build_ok[];
    longint unsigned    probe[];
    bit                 probe_ok[];
    longint unsigned    keys[$];
    bit                 taken[longint unsigned];
    longint unsigned    need;
    longint unsigned    scratch;
    longint unsigned    exp[];

    knobs.max_rows = 300;
    for (int n = 0; n < 24; n++) part_join_same(n % 4, n);

    // 16,384 build rows stay on the table, 16,385 are partitioned
    build    = new[OMQ_TBL_ENTRIES + 1];
    build_ok = new[build.size()];
    probe    = '{64'd6, 64'd7, 64'd3 * OMQ_TBL_ENTRIES};
    probe_ok = '{1, 1, 1};
    foreach (build[i]) begin
      build[i]    = 64'd3 * i;
      build_ok[i] = 1'b1;
    end
    fresh(run);
    omq_gen_part_join_int64(run.mem, run.used, knobs, DESC, OMQ_JOIN_INNER, 1'b0, build,
                            build_ok, probe, probe_ok, run.info);
    run_job(run, OMQ_CAPS_BUILD);
    expect_status(run, OMQ_ST_UNSUPPORTED, "16,385 build rows without CAPS bit 6");
    run_job(run, CAPS_PART);
    exp = '{pair(0, 2), pair(2, OMQ_TBL_ENTRIES)};
    expect_join(run, exp, "16,385 build rows");

    // Scratch size at the limit and one byte below, alignment, the end of
    // the area at 2^48 and one block past it
    need    = 32 * (longint'(OMQ_TBL_ENTRIES) + 1 + 3) + 16384;
    scratch = omq_mem_rd(run.mem, DESC + OMQ_DESC_SCR_ADDR, 8);
    check(omq_mem_rd(run.mem, DESC + OMQ_DESC_SCR_SIZE, 8) == need, "generated scratch size");
    omq_gen_part_scratch(run.mem, run.info, scratch, need - 1);
    run_job(run, CAPS_PART);
    expect_status(run, OMQ_ST_SCRATCH_SMALL, "join scratch one byte short");
    check(run.info.intended == OMQ_ST_SCRATCH_SMALL, "generator aims at SCRATCH_SMALL");
    omq_gen_part_scratch(run.mem, run.info, scratch + 32, need - 1);
    run_job(run, CAPS_PART);
    expect_status(run, OMQ_ST_SCRATCH_SMALL, "join scratch short and misaligned");
    omq_gen_part_scratch(run.mem, run.info, scratch + 32, need);
    run_job(run, CAPS_PART);
    expect_status(run, OMQ_ST_BAD_JOB, "join scratch misaligned");
    omq_gen_part_scratch(run.mem, run.info, (OMQ_ADDR_LIMIT - need) & ~64'd127, need + 127);
    run_job(run, CAPS_PART);
    expect_status(run, OMQ_ST_OK, "join scratch ending at or below 2^48");
    omq_gen_part_scratch(run.mem, run.info, ((OMQ_ADDR_LIMIT - need) & ~64'd127) + 128, need);
    run_job(run, CAPS_PART);
    expect_status(run, OMQ_ST_BAD_JOB, "join scratch ending past 2^48");
    omq_gen_set_job(run.mem, run.info, OMQ_HDR_OUT_ADDR, 8, run.info.out_addr + 32);
    omq_gen_part_scratch(run.mem, run.info, scratch, need - 1);
    run_job(run, CAPS_PART);
    expect_status(run, OMQ_ST_SCRATCH_SMALL, "SCRATCH_SMALL ahead of a misaligned OUT_ADDR");
    omq_gen_set_job(run.mem, run.info, OMQ_HDR_COL_TYPE + 0, 1, OMQ_TYPE_STRING);
    run_job(run, CAPS_PART);
    expect_status(run, OMQ_ST_SCRATCH_SMALL, "SCRATCH_SMALL ahead of a STRING key");

    // The scratch area of a join on the table is never checked
    build = new[50];
    probe = new[50];
    build_ok = new[50];
    probe_ok = new[50];
    foreach (build[i]) begin
      build[i]    = i;
      probe[i]    = 2 * i;
      build_ok[i] = 1'b1;
      probe_ok[i] = 1'b1;
    end
    fresh(run);
    omq_gen_part_join_int64(run.mem, run.used, knobs, DESC, OMQ_JOIN_SEMI, 1'b0, build, build_ok,
                            probe, probe_ok, run.info);
    omq_gen_part_scratch(run.mem, run.info, 64'hFFFF_FFFF_FF20, 3);
    run_job(run, OMQ_CAPS_BUILD);
    expect_status(run, OMQ_ST_OK, "scratch of a join on the table");
    check(run.rows_out == 25 && run.dontcare.size() == 0, "join on the table output");
    omq_gen_set_desc(run.mem, run.info, OMQ_DESC_FLAGS, 1, OMQ_JOIN_SEMI | 8'h04);
    run_job(run, CAPS_PART);
    expect_status(run, OMQ_ST_SCRATCH_SMALL, "the same join forced");

    // 16,384 build rows of one partition, null rows beside them, then one
    // more distinct key and one more duplicate
    for (int extra = 0; extra < 3; extra++) begin
      int unsigned n;
      keys.delete();
      taken.delete();
      omq_gen_part_keys(0, OMQ_PART_BUILD_MAX + (extra == 1), keys, taken);
      if (extra == 2) keys.push_back(keys[77]);
      omq_gen_part_keys(5, 600, keys, taken);
      n        = keys.size() + 300;
      build    = new[n];
      build_ok = new[n];
      foreach (build[i]) begin
        build[i]    = i < keys.size() ? keys[i] : (i % 2 ? 64'd0 : keys[i%100]);
        build_ok[i] = i < keys.size();
      end
      probe    = new[4];
      probe_ok = new[4];
      probe    = '{keys[0], keys[OMQ_PART_BUILD_MAX-1], keys[keys.size()-1], 64'd0};
      probe_ok = '{1, 1, 1, 1};
      fresh(run);
      omq_gen_part_join_int64(run.mem, run.used, knobs, DESC, OMQ_JOIN_INNER, 1'b0, build,
                              build_ok, probe, probe_ok, run.info);
      run_job(run, CAPS_PART);
      expect_status(run, extra == 0 ? OMQ_ST_OK : OMQ_ST_PART_OVERFLOW,
                    $sformatf("partition of 16,384 build rows and %0d more", extra));
      check(run.info.intended == run.status, $sformatf("generator aims at %02h", run.status));
      if (extra == 0) check(run.rows_out == 3, "records of the full partition");
    end

    // Probe keys all null: left outer and anti emit every probe row
    build    = new[40];
    build_ok = new[40];
    probe    = new[30];
    probe_ok = new[30];
    foreach (build[i]) begin
      build[i]    = i;
      build_ok[i] = 1'b1;
    end
    foreach (probe[i]) begin
      probe[i]    = i % 3 ? 0 : i;
      probe_ok[i] = 1'b0;
    end
    for (int jtype = 0; jtype < 4; jtype++) begin
      fresh(run);
      omq_gen_part_join_int64(run.mem, run.used, knobs, DESC, jtype, 1'b1, build, build_ok, probe,
                              probe_ok, run.info);
      run_job(run, CAPS_PART);
      exp = new[jtype == OMQ_JOIN_LEFT || jtype == OMQ_JOIN_ANTI ? 30 : 0];
      foreach (exp[i]) exp[i] = jtype == OMQ_JOIN_LEFT ? pair(i, OMQ_NO_MATCH) : i;
      expect_join(run, exp, $sformatf("null probe keys, join type %0d", jtype));
    end
  endtask

  // GROUPBY over explicit int64 keys with COUNT(*) and a nullable SUM
  function automatic void part_grp(ref run_t run, input longint unsigned keys[],
                                   input bit key_ok[]);
    omq_gen_grp_spec_t spec;
    longint unsigned   values[];
    bit                valid[];
    omq_gen_grp_plain_spec(keys.size(), 1, OMQ_TYPE_INT64, 1, spec);
    foreach (key_ok[i]) if (!key_ok[i]) spec.nullable[0] = 1'b1;
    omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT_STAR, 0, 0, 0, 0, 0);
    omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b1, 20, 1);
    omq_gen_grp_values(spec, values, valid);
    foreach (keys[r]) begin
      values[r] = keys[r];
      valid[r]  = key_ok[r];
    end
    fresh(run);
    omq_gen_grp_build(run.mem, run.used, knobs, DESC, spec, values, valid, run.info);
    omq_gen_part_grp_mark(run.mem, run.info, CAPS_PART);
  endfunction

  task automatic test_part_groupby();
    run_t            run;
    longint unsigned keys[];
    bit              key_ok[];
    longint unsigned pool[$];
    bit              taken[longint unsigned];
    omq_group_rec_t  recs[$];
    omq_desc_t       desc;
    omq_job_t        job;
    longint unsigned need;
    longint unsigned scratch;

    // 8,192 groups never touch the scratch area, 8,193 restart partitioned
    for (int extra = 0; extra < 2; extra++) begin
      keys   = new[OMQ_MAX_GROUPS + extra + 400];
      key_ok = new[keys.size()];
      foreach (keys[i]) begin
        keys[i]   = i < OMQ_MAX_GROUPS + extra ? 64'd977 * i : 64'd977 * (i % 13);
        key_ok[i] = 1'b1;
      end
      part_grp(run, keys, key_ok);
      need    = 64 * longint'(keys.size()) + 8192;
      scratch = omq_mem_rd(run.mem, DESC + OMQ_DESC_SCR_ADDR, 8);
      check(omq_mem_rd(run.mem, DESC + OMQ_DESC_SCR_SIZE, 8) == need, "generated group scratch");
      run_job(run, CAPS_GROUPBY);
      expect_status(run, extra ? OMQ_ST_PART_OVERFLOW : OMQ_ST_OK,
                    $sformatf("%0d groups without CAPS bit 6", OMQ_MAX_GROUPS + extra));
      run_job(run, CAPS_PART);
      expect_status(run, OMQ_ST_OK, $sformatf("%0d groups", OMQ_MAX_GROUPS + extra));
      check(run.rows_out == OMQ_MAX_GROUPS + extra, "group count");
      check(run.dontcare.size() == extra && (!extra || has_region(run, scratch, need)),
            $sformatf("%0d groups: scratch region", OMQ_MAX_GROUPS + extra));
      omq_ref_load(run.mem, DESC, desc, job);
      omq_ref_group_records(run.mem, desc, job, recs);
      check(recs.size() == OMQ_MAX_GROUPS + extra, "model groups");

      // Scratch checks only at the restart, SCRATCH_SMALL ahead of BAD_JOB
      omq_gen_part_scratch(run.mem, run.info, scratch + 64, need - 1);
      run_job(run, CAPS_PART);
      expect_status(run, extra ? OMQ_ST_SCRATCH_SMALL : OMQ_ST_OK, "short misaligned scratch");
      check(run.info.intended == run.status, "generator aims at the scratch status");
      omq_gen_part_scratch(run.mem, run.info, scratch + 64, need);
      run_job(run, CAPS_PART);
      expect_status(run, extra ? OMQ_ST_BAD_JOB : OMQ_ST_OK, "misaligned scratch");
      omq_gen_part_scratch(run.mem, run.info, scratch, need - 1);
      run_job(run, CAPS_PART);
      expect_status(run, extra ? OMQ_ST_SCRATCH_SMALL : OMQ_ST_OK, "scratch one byte short");
      omq_gen_part_scratch(run.mem, run.info, (OMQ_ADDR_LIMIT - need) & ~64'd127, need);
      run_job(run, CAPS_PART);
      expect_status(run, OMQ_ST_OK, "group scratch ending at or below 2^48");
      omq_gen_part_scratch(run.mem, run.info, ((OMQ_ADDR_LIMIT - need) & ~64'd127) + 128, need);
      run_job(run, CAPS_PART);
      expect_status(run, extra ? OMQ_ST_BAD_JOB : OMQ_ST_OK, "group scratch ending past 2^48");
      omq_gen_part_scratch(run.mem, run.info, OMQ_ADDR_LIMIT, need);
      run_job(run, CAPS_PART);
      expect_status(run, OMQ_ST_BAD_JOB, "group SCRATCH_ADDR at 2^48");
    end

    // CAPACITY after the restart
    part_grp(run, keys, key_ok);
    omq_gen_set_job(run.mem, run.info, OMQ_HDR_CAPACITY, 4, OMQ_MAX_GROUPS);
    run_job(run, CAPS_PART);
    expect_status(run, OMQ_ST_CAPACITY, "restarted group-by one group past CAPACITY");
    omq_gen_set_job(run.mem, run.info, OMQ_HDR_CAPACITY, 4, OMQ_MAX_GROUPS + 1);
    run_job(run, CAPS_PART);
    expect_status(run, OMQ_ST_OK, "restarted group-by at CAPACITY");

    // 8,192 and 8,193 groups in one partition beside 500 in others, and a
    // null key whose zero value shares partition 0
    for (int extra = 0; extra < 2; extra++) begin
      pool.delete();
      taken.delete();
      omq_gen_part_keys(0, OMQ_MAX_GROUPS + extra - 1, pool, taken);
      omq_gen_part_keys(9, 500, pool, taken);
      keys   = new[pool.size() + 200];
      key_ok = new[keys.size()];
      foreach (keys[i]) begin
        keys[i]   = i < pool.size() ? pool[i] : i % 2 ? pool[i%7] : 64'd0;
        key_ok[i] = i < pool.size() || i % 2;
      end
      part_grp(run, keys, key_ok);
      run_job(run, CAPS_PART);
      expect_status(run, extra ^ $test$plusargs("MUTATE") ? OMQ_ST_PART_OVERFLOW : OMQ_ST_OK,
                    $sformatf("partition of %0d groups", OMQ_MAX_GROUPS + extra));
      check(run.info.intended == run.status, "generator aims at the partition status");
      if (!extra) check(run.rows_out == OMQ_MAX_GROUPS + 500, "groups beside the full partition");
    end
  endtask

  // Partitioned group-by cases through the NumPy checker, then a record with
  // a changed status that must fail it
  task automatic test_part_numpy();
    string         script = "dv/numpy/check_groupby.py";
    run_t          run;
    omq_mem_t      mem_out;
    omq_mem_t      keep_in;
    omq_mem_t      keep_out;
    int unsigned   dumped = 0;
    void'($value$plusargs("GROUPBY_CHECKER=%s", script));
    void'($system({"rm -rf ", dump_dir, " && mkdir -p ", dump_dir}));
    for (int n = 0; n < 8; n++) begin
      omq_gen_grp_spec_t spec;
      longint unsigned   need;
      omq_gen_grp_plain_spec(omq_gen_range(9000, 12000), omq_gen_range(1, 2), OMQ_TYPE_INT64, 1,
                             spec);
      spec.groups      = n < 2 ? spec.rows / 2 : omq_gen_range(OMQ_MAX_GROUPS + 1, spec.rows);
      spec.every_key   = 1'b1;
      spec.nullable[0] = n % 2;
      spec.null_pct[0] = 5;
      spec.type_code[1] = OMQ_TYPE_INT16;
      omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_DECIMAL64, 1'b1, 10, OMQ_GRP_EXTREME);
      omq_gen_grp_add_agg(spec, OMQ_AGG_MIN, 8, OMQ_TYPE_INT64, 1'b1, 30, 1);
      omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT, 8, OMQ_TYPE_INT32, 1'b1, 30, 1);
      fresh(run);
      omq_gen_grp_job(run.mem, run.used, knobs, DESC, spec, run.info);
      need = 64 * longint'(spec.rows) + 8192;
      case (n)
        5: omq_gen_part_scratch(run.mem, run.info, omq_mem_rd(run.mem, DESC + 24, 8), need - 1);
        6: omq_gen_part_scratch(run.mem, run.info, omq_mem_rd(run.mem, DESC + 24, 8) + 32, need);
        default: omq_gen_part_grp_mark(run.mem, run.info, CAPS_PART);
      endcase
      run_job(run, CAPS_PART);
      check(run.status == run.info.intended, $sformatf("part numpy %0d: status %02h: %s", n,
                                                       run.status, run.info.text));
      mem_out = run.mem;
      apply(mem_out, run.exp_data, run.exp_mask);
      if (omq_dump_job($sformatf("%s/good/case%0d", dump_dir, n), run.mem, mem_out, DESC, 2, 3,
                       CMPL, CAPS_PART))
        dumped++;
      if (n == 7) begin
        keep_in  = run.mem;
        keep_out = mem_out;
      end
    end
    check(dumped == 8, "every partitioned job dumped");
    check(run_checker_with(script, {dump_dir, "/good"}, "") == 0,
          "NumPy checker on partitioned group-by jobs");

    // OK record turned into PART_OVERFLOW, and a record dropped
    for (int k = 0; k < 2; k++) begin
      omq_mem_t     bad;
      byte unsigned zeros[];
      string        path = $sformatf("%s/bad%0d", dump_dir, k);
      bad   = keep_out;
      zeros = new[64];
      if (k == 0) omq_mem_wr8(bad, CMPL + 96 + 1, OMQ_ST_PART_OVERFLOW);
      else omq_mem_write_bytes(bad, run.info.out_addr + 64, 64, zeros);
      void'(omq_dump_job(path, keep_in, bad, DESC, 2, 3, CMPL, CAPS_PART));
      check(run_checker_with(script, path, {path, ".log"}) == 1,
            $sformatf("partitioned corruption %0d detected", k));
    end
  endtask

  // ==========================================================================
  // Faults found while a job runs
  // ==========================================================================

  // Scratch region of a faulty or aborted job, zero when it has none
  function automatic longint unsigned fault_scratch(ref run_t run, input int unsigned caps);
    omq_region_t     regions [$];
    longint unsigned scratch = omq_mem_rd(run.mem, DESC + OMQ_DESC_SCR_ADDR, 8);
    longint unsigned bytes = 0;
    omq_ref_out_regions(run.mem, DESC, regions, caps);
    foreach (regions[i]) if (regions[i].base == scratch) bytes = regions[i].bytes;
    return bytes;
  endfunction

  // Response codes, and the scratch bytes a faulty or aborted job may write:
  // the size of the Interface Specification, section 6.7, however large
  // SCRATCH_SIZE is, and none where the job needs no scratch area
  task automatic test_fault();
    omq_gen_join_spec_t  join_spec;
    omq_gen_part_knobs_t pk;
    omq_gen_grp_spec_t   grp;
    omq_gen_sort_spec_t  srt;
    run_t                run;
    longint unsigned     need;
    longint unsigned     base;

    // Status of a write or read response
    check(omq_ref_write_status(2'b00) == OMQ_ST_OK, "write OKAY");
    check(omq_ref_write_status(2'b01) == OMQ_ST_WRITE_SLVERR, "write EXOKAY");
    check(omq_ref_write_status(2'b10) == OMQ_ST_WRITE_SLVERR, "write SLVERR");
    check(omq_ref_write_status(2'b11) == OMQ_ST_WRITE_DECERR, "write DECERR");
    check(omq_ref_read_status(2'b00) == OMQ_ST_OK, "read OKAY");
    check(omq_ref_read_status(2'b01) == OMQ_ST_READ_SLVERR, "read EXOKAY");
    check(omq_ref_read_status(2'b10) == OMQ_ST_READ_SLVERR, "read SLVERR");
    check(omq_ref_read_status(2'b11) == OMQ_ST_READ_DECERR, "read DECERR");

    // Record of a write fault
    fresh(run);
    omq_gen_uniform(run.mem, run.used, knobs, DESC, 500, 2, OMQ_TYPE_INT32, 1'b1, 1'b1, run.info);
    run.exp_data.delete();
    run.exp_mask.delete();
    omq_ref_record(run.mem, DESC, 2, 3, CMPL, omq_ref_write_status(2'b01), 123, 1'b1, run.exp_data,
                   run.exp_mask);
    expect_record(run, OMQ_ST_WRITE_SLVERR, 0, 0, "write fault record");
    check(exp_read(run, CMPL + 96 + 2, 1) == OMQ_OP_FILTER, "write fault record OPCODE");

    // Plain JOIN, then forced, with SCRATCH_SIZE at, above and below the need
    fresh(run);
    omq_gen_join_plain_spec(300, 200, 1, OMQ_TYPE_INT64, OMQ_JOIN_INNER, join_spec);
    pk = omq_gen_part_default(100);
    omq_gen_part_join(run.mem, run.used, knobs, DESC, join_spec, pk, 1'b0, run.info);
    need = 32 * (300 + 200) + 16384;
    base = omq_mem_rd(run.mem, DESC + OMQ_DESC_SCR_ADDR, 8);
    check(fault_scratch(run, CAPS_PART) == 0, "plain join: no scratch");
    omq_gen_set_desc(run.mem, run.info, OMQ_DESC_FLAGS, 1, 8'h04);
    check(fault_scratch(run, CAPS_PART) == need, "forced join: scratch of the need");
    omq_gen_set_desc(run.mem, run.info, OMQ_DESC_SCR_SIZE, 8, need + 4096);
    check(fault_scratch(run, CAPS_PART) == need, "forced join, large area: scratch of the need");
    omq_gen_set_desc(run.mem, run.info, OMQ_DESC_SCR_SIZE, 8, need - 1);
    check(fault_scratch(run, CAPS_PART) == 0, "forced join, small area: no scratch");
    run_job(run, CAPS_PART);
    check(run.status == OMQ_ST_SCRATCH_SMALL && !has_region(run, base, need - 1), $sformatf(
          "forced join, small area: status %02h", run.status));

    // GROUPBY of 100 groups, and of 8,300 that restarts unless CAPS lacks
    // partitioning
    fresh(run);
    omq_gen_grp_plain_spec(300, 1, OMQ_TYPE_INT64, 100, grp);
    omq_gen_grp_job(run.mem, run.used, knobs, DESC, grp, run.info);
    check(fault_scratch(run, CAPS_PART) == 0, "group-by of 100 groups: no scratch");
    fresh(run);
    omq_gen_grp_plain_spec(8300, 1, OMQ_TYPE_INT64, 8300, grp);
    omq_gen_grp_job(run.mem, run.used, knobs, DESC, grp, run.info);
    run_job(run, CAPS_PART);
    check(run.status == OMQ_ST_OK && run.rows_out == 8300, $sformatf(
          "group-by of 8,300 groups: status %02h, %0d groups", run.status, run.rows_out));
    omq_gen_set_desc(run.mem, run.info, OMQ_DESC_SCR_SIZE, 8, 64 * 8300 + 8192 + 4096);
    check(fault_scratch(run, CAPS_PART) == 64 * 8300 + 8192, "restarting group-by: scratch");
    check(fault_scratch(run, CAPS_GROUPBY) == 0, "group-by without partitioning: no scratch");
    omq_mem_wr(run.mem, run.info.job_addr + OMQ_HDR_CAPACITY, 4, 100);
    run_job(run, CAPS_PART);
    check(run.status == OMQ_ST_CAPACITY && has_region(run, run.info.out_addr, 6400) && has_region(
          run, omq_mem_rd(run.mem, DESC + OMQ_DESC_SCR_ADDR, 8), 64 * 8300 + 8192), $sformatf(
          "restarting group-by past CAPACITY: status %02h, %0d regions",
          run.status,
          run.dontcare.size()
          ));

    // SORT of one run and of two, with room in the area
    for (int rows = 2048; rows <= 2049; rows++) begin
      fresh(run);
      omq_gen_sort_plain_spec(rows, 1, OMQ_TYPE_INT32, srt);
      srt.scratch_mode = OMQ_SCR_ROOM;
      omq_gen_sort_job(run.mem, run.used, knobs, DESC, srt, run.info);
      check(fault_scratch(run, CAPS_SORT) == (rows > 2048 ? 2 * 65664 : 0), $sformatf(
            "sort of %0d rows: scratch %0d", rows, fault_scratch(run, CAPS_SORT)));
    end
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("SEED=%d", seed)) seed = $urandom;
    if (!$value$plusargs("DUMP=%s", dump_dir)) dump_dir = "build/model/dump";
    if (!$value$plusargs("CHECKER=%s", checker_path)) checker_path = "dv/numpy/check_filter.py";
    omq_gen_seed(seed);
    knobs = omq_gen_default_knobs();
    $display("test %s seed %0d", test_name, seed);
    case (test_name)
      "directed":  test_directed();
      "const_range": test_const_range();
      "malformed": test_malformed();
      "numpy":     test_numpy();
      "perf":      test_perf();
      "like_oracle": test_like_oracle();
      "like_codes":  test_like_codes();
      "like_numpy":  test_like_numpy();
      "join":        test_join();
      "join_random": test_join_random();
      "groupby":        test_groupby();
      "groupby_random": test_groupby_random();
      "groupby_numpy":  test_groupby_numpy();
      "sort":           test_sort();
      "sort_random":    test_sort_random();
      "sort_numpy":     test_sort_numpy();
      "part_hash":      test_part_hash();
      "part_join":      test_part_join();
      "part_groupby":   test_part_groupby();
      "part_numpy":     test_part_numpy();
      "fault":          test_fault();
      default:     check(0, {"unknown test ", test_name});
    endcase
    $display("%0d checks, %0d failed", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
