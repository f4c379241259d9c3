// ============================================================================
// tb_top_flt_tests.svh : leaf constants outside narrow column ranges
// ============================================================================

// ==========================================================================
// Cases
// ==========================================================================

// One column of four equal rows, not nullable and projected, under one leaf
// whose constant lies outside the range of the column's type
typedef struct {
  byte unsigned    type_code;
  longint unsigned value;
  byte unsigned    oper;
  longint unsigned const_a;
  longint unsigned const_b;
} flt_const_case_t;

localparam int unsigned FLT_CONST_ROWS = 4;

function automatic bit flt_const_lookup(input string name, output flt_const_case_t tc);
  tc = '{OMQ_TYPE_INT8, 64'd0, OMQ_CMP_EQ, 64'd0, 64'd0};
  case (name)
    "flt_const_int8_eq": tc = '{OMQ_TYPE_INT8, 64'h2C, OMQ_CMP_EQ, 64'd300, 64'd0};
    "flt_const_int8_ne": tc = '{OMQ_TYPE_INT8, 64'h2C, OMQ_CMP_NE, 64'd300, 64'd0};
    "flt_const_int8_gt": tc = '{OMQ_TYPE_INT8, 64'h80, OMQ_CMP_GT, 64'hFFFF_FFFF_FFFF_FF00, 64'd0};
    "flt_const_int16_eq":
    tc = '{OMQ_TYPE_INT16, 64'h144D, OMQ_CMP_EQ, 64'hD0A0_F295_A019_144D, 64'd0};
    "flt_const_int16_lt":
    tc = '{OMQ_TYPE_INT16, 64'd10, OMQ_CMP_LT, 64'hD0A0_F295_A019_144D, 64'd0};
    "flt_const_int32_eq": tc = '{OMQ_TYPE_INT32, 64'd5, OMQ_CMP_EQ, 64'h0000_0001_0000_0005, 64'd0};
    "flt_const_int16_between":
    tc = '{
        OMQ_TYPE_INT16,
        64'hFFFF,
        OMQ_CMP_BETWEEN,
        64'hFFFF_FFFF_FFFF_0000,
        64'h0000_0000_0000_FFFF
    };
    "flt_const_date_eq": tc = '{OMQ_TYPE_DATE, 64'd7, OMQ_CMP_EQ, 64'h0000_0001_0000_0007, 64'd0};
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

function automatic bit flt_test_known(input string name);
  flt_const_case_t tc;
  return flt_const_lookup(name, tc);
endfunction

// ==========================================================================
// Job
// ==========================================================================

// Descriptor and job block at the tail slot of ring 0
function automatic void flt_const_post(input flt_const_case_t tc, input longint unsigned desc_addr);
  int unsigned     width;
  int unsigned     col_sec;
  int unsigned     leaf_sec;
  longint unsigned values      [];
  longint unsigned values_addr;
  longint unsigned out_values;
  longint unsigned out_addr;
  longint unsigned job_addr;
  byte unsigned    block       [];
  omq_desc_t       desc;

  width  = omq_ref_width(tc.type_code);
  values = new[FLT_CONST_ROWS];
  foreach (values[r]) values[r] = tc.value;
  values_addr = omq_gen_alloc(used, knobs, width * FLT_CONST_ROWS);
  out_values  = omq_gen_alloc(used, knobs, width * FLT_CONST_ROWS);
  out_addr    = omq_gen_alloc(used, knobs, 4 * FLT_CONST_ROWS);
  job_addr    = omq_gen_alloc(used, knobs, OMQ_JOB_MAX_BYTES);
  omq_mem_write_values(tb_mem, values_addr, FLT_CONST_ROWS, width, values);
  omq_gen_fill_random(tb_mem, out_values, width * FLT_CONST_ROWS);
  omq_gen_fill_random(tb_mem, out_addr, 4 * FLT_CONST_ROWS);

  // Header
  block = new[(OMQ_SEC_LEAF0 + 1) * OMQ_SECTION_BYTES];
  foreach (block[i]) block[i] = 8'd0;
  block[OMQ_HDR_NCOLS]    = 1;
  block[OMQ_HDR_NLEAVES]  = 1;
  block[OMQ_HDR_NNODES]   = 0;
  block[OMQ_HDR_ROOT]     = 0;
  block[OMQ_HDR_COL_TYPE] = tc.type_code | (8'd1 << OMQ_CT_PROJECT);
  omq_gen_put(block, OMQ_HDR_CAPACITY, 4, FLT_CONST_ROWS);
  omq_gen_put(block, OMQ_HDR_OUT_ADDR, 8, out_addr);

  // Column and leaf
  col_sec  = OMQ_SEC_COL0 * OMQ_SECTION_BYTES;
  leaf_sec = OMQ_SEC_LEAF0 * OMQ_SECTION_BYTES;
  omq_gen_put(block, col_sec + OMQ_COL_VALUES, 8, values_addr);
  omq_gen_put(block, col_sec + OMQ_COL_OUT_VALUES, 8, out_values);
  block[leaf_sec+OMQ_LEAF_COLUMN] = 0;
  block[leaf_sec+OMQ_LEAF_OPER]   = tc.oper;
  omq_gen_put(block, leaf_sec + OMQ_LEAF_CONST_A, 8, tc.const_a);
  omq_gen_put(block, leaf_sec + OMQ_LEAF_CONST_B, 8, tc.const_b);
  omq_mem_write_bytes(tb_mem, job_addr, block.size(), block);

  // Descriptor
  desc.opcode       = OMQ_OP_FILTER;
  desc.flags        = 0;
  desc.job_len      = block.size();
  desc.job_addr     = job_addr;
  desc.rows_a       = FLT_CONST_ROWS;
  desc.rows_b       = 0;
  desc.scratch_addr = 0;
  desc.scratch_size = 0;
  desc.user_tag     = omq_gen_rand64();
  omq_gen_write_desc(tb_mem, desc_addr, desc);
endfunction

// ==========================================================================
// Test
// ==========================================================================

// The NumPy filter checker gives the expected record, selection vector and
// projected values. The reference model narrows a leaf constant to the
// column's width before it compares, so it is not used here.
task automatic test_flt_named(input string name);
  flt_const_case_t tc;
  omq_mem_t        inputs;
  longint unsigned desc_addr;
  longint unsigned cmpl_addr;
  int unsigned     slot;
  string           dir;
  int              rc;

  if (!flt_const_lookup(name, tc)) begin
    tb_error({"unknown test ", name});
    return;
  end
  bring_up(4);
  mem_clear_data();
  desc_addr = next_desc(0);
  slot      = u_host.ring_slot(0, u_host.ring_tail[0]);
  cmpl_addr = u_host.ring_cmpl[0] + OMQ_CMPL_BYTES * slot;
  omq_mem_wr(tb_mem, cmpl_addr, 8, 0);
  flt_const_post(tc, desc_addr);
  inputs              = tb_mem;

  // Run
  u_host.ring_tail[0] = (u_host.ring_tail[0] + 1) & 16'hffff;
  u_host.write_tail(0);
  wait_drain();
  if (omq_mem_rd8(tb_mem, cmpl_addr) != 8'd1) tb_error($sformatf("%s: no record", name));
  $display("%s: status 0x%02h, %0d rows selected", name, omq_mem_rd8(tb_mem, cmpl_addr + 1),
           omq_mem_rd(tb_mem, cmpl_addr + 24, 8));

  // NumPy check
  dir = $sformatf("%s/%s_%0d", dump_dir, name, seed);
  if (!omq_dump_pkg::omq_dump_job(
          dir, inputs, tb_mem, desc_addr, 0, slot, u_host.ring_cmpl[0], CAPS
      ))
    tb_error($sformatf("%s: job could not be dumped for the NumPy checker", name));
  rc = $system({"python3 -B ", numpy_check, " ", dir});
  if (rc != 0) tb_error($sformatf("%s: NumPy checker failed on %s (status %0d)", name, dir, rc));
endtask
