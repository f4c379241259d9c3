// ============================================================================
// omq_ref_pkg.sv : transaction-level reference model of a job
// ============================================================================

package omq_ref_pkg;

`include "omq_cfg.vh"
`include "omq_job.vh"
`include "omq_regs.vh"

  // Memory image: key is byte address >> 5, byte i of a word in bits 8i+7:8i
  typedef bit [255:0] omq_mem_t[longint unsigned];
  typedef bit [31:0] omq_mask_t[longint unsigned];

  typedef struct {
    longint unsigned base;
    longint unsigned bytes;
  } omq_region_t;

  typedef struct {
    byte unsigned    opcode;
    byte unsigned    flags;
    int unsigned     job_len;
    longint unsigned job_addr;
    int unsigned     rows_a;
    int unsigned     rows_b;
    longint unsigned scratch_addr;
    longint unsigned scratch_size;
    longint unsigned user_tag;
  } omq_desc_t;

  typedef struct {
    byte unsigned    ncols;
    byte unsigned    nleaves;
    byte unsigned    nnodes;
    byte unsigned    root;
    int unsigned     capacity;
    longint unsigned out_addr;
    byte unsigned    col_type   [8];
    byte unsigned    col_scale  [8];
    longint unsigned values     [8];
    longint unsigned nulls      [8];
    longint unsigned out_values [8];
    longint unsigned out_nulls  [8];
    byte unsigned    leaf_col   [16];
    byte unsigned    leaf_op    [16];
    longint unsigned const_a    [16];
    longint unsigned const_b    [16];
    byte unsigned    node_op    [15];
    byte unsigned    node_left  [15];
    byte unsigned    node_right [15];
    byte unsigned    pat_len;
    byte unsigned    pat        [64];
    byte unsigned    pat_class  [64];
    byte unsigned    oper       [32];
  } omq_job_t;

  // Three-valued results
  localparam byte unsigned OMQ_F = 8'd0;
  localparam byte unsigned OMQ_T = 8'd1;
  localparam byte unsigned OMQ_U = 8'd2;

  localparam longint unsigned OMQ_ADDR_LIMIT = 64'h0001_0000_0000_0000;

  // --------------------------------------------------------------------------
  // Memory access
  // --------------------------------------------------------------------------

  function automatic bit [255:0] omq_mem_word(ref omq_mem_t mem, input longint unsigned addr);
    longint unsigned key = addr >> 5;
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic byte unsigned omq_mem_rd8(ref omq_mem_t mem, input longint unsigned addr);
    bit [255:0] word = omq_mem_word(mem, addr);
    return word[8*addr[4:0]+:8];
  endfunction

  function automatic longint unsigned omq_mem_rd(ref omq_mem_t mem, input longint unsigned addr,
                                                 input int unsigned bytes);
    longint unsigned value = 0;
    for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | omq_mem_rd8(mem, addr + i);
    return value;
  endfunction

  function automatic void omq_mem_wr8(ref omq_mem_t mem, input longint unsigned addr,
                                      input byte unsigned data);
    bit [255:0] word = omq_mem_word(mem, addr);
    word[8*addr[4:0]+:8] = data;
    mem[addr>>5] = word;
  endfunction

  function automatic void omq_mem_wr(ref omq_mem_t mem, input longint unsigned addr,
                                     input int unsigned bytes, input longint unsigned value);
    for (int i = 0; i < bytes; i++) omq_mem_wr8(mem, addr + i, 8'(value >> (8 * i)));
  endfunction

  // Bulk byte copies, one map access per word
  function automatic void omq_mem_read_bytes(ref omq_mem_t mem, input longint unsigned addr,
                                             input longint unsigned count,
                                             ref byte unsigned buffer[]);
    longint unsigned pos = 0;
    if (buffer.size() < count) buffer = new[count];
    while (pos < count) begin
      longint unsigned a     = addr + pos;
      bit [255:0]      word  = omq_mem_word(mem, a);
      int unsigned     first = a[4:0];
      bit [63:0]       lane[4];
      lane[0] = word[63:0];
      lane[1] = word[127:64];
      lane[2] = word[191:128];
      lane[3] = word[255:192];
      for (int i = first; i < 32 && pos < count; i++) begin
        buffer[pos] = 8'(lane[i/8] >> (8 * (i % 8)));
        pos++;
      end
    end
  endfunction

  function automatic void omq_mem_write_bytes(ref omq_mem_t mem, input longint unsigned addr,
                                              input longint unsigned count,
                                              ref byte unsigned buffer[]);
    longint unsigned pos = 0;
    while (pos < count) begin
      longint unsigned a     = addr + pos;
      bit [255:0]      word;
      int unsigned     first = a[4:0];
      if (first == 0 && count - pos >= 32) word = '0;
      else word = omq_mem_word(mem, a);
      for (int i = first; i < 32 && pos < count; i++) begin
        word[8*i+:8] = buffer[pos];
        pos++;
      end
      mem[a>>5] = word;
    end
  endfunction

  // Values of width 1, 2, 4 or 8 bytes, zero-extended
  function automatic void omq_mem_read_values(ref omq_mem_t mem, input longint unsigned addr,
                                              input longint unsigned count,
                                              input int unsigned width,
                                              ref longint unsigned values[]);
    if (values.size() < count) values = new[count];
    if (addr % width == 0) begin
      longint unsigned pos = 0;
      int unsigned     per_lane = 8 / width;
      while (pos < count) begin
        longint unsigned a     = addr + pos * width;
        bit [255:0]      word  = omq_mem_word(mem, a);
        bit [63:0]       lane[4];
        int unsigned     slot  = a[4:0] / width;
        int unsigned     slots = 32 / width;
        lane[0] = word[63:0];
        lane[1] = word[127:64];
        lane[2] = word[191:128];
        lane[3] = word[255:192];
        for (int unsigned j = slot; j < slots && pos < count; j++) begin
          bit [63:0] v = lane[j/per_lane] >> (8 * width * (j % per_lane));
          case (width)
            1:       values[pos] = {56'd0, v[7:0]};
            2:       values[pos] = {48'd0, v[15:0]};
            4:       values[pos] = {32'd0, v[31:0]};
            default: values[pos] = v;
          endcase
          pos++;
        end
      end
    end else begin
      byte unsigned raw[];
      omq_mem_read_bytes(mem, addr, count * width, raw);
      for (longint unsigned i = 0; i < count; i++) begin
        longint unsigned v = 0;
        for (int b = width - 1; b >= 0; b--) v = (v << 8) | raw[i*width+b];
        values[i] = v;
      end
    end
  endfunction

  function automatic void omq_mem_write_values(ref omq_mem_t mem, input longint unsigned addr,
                                               input longint unsigned count,
                                               input int unsigned width,
                                               ref longint unsigned values[]);
    byte unsigned raw[];
    raw = new[count * width];
    for (longint unsigned i = 0; i < count; i++)
      for (int b = 0; b < width; b++) raw[i*width+b] = 8'(values[i] >> (8 * b));
    omq_mem_write_bytes(mem, addr, count * width, raw);
  endfunction

  // Expected bytes, merged into exp_data and exp_mask
  function automatic void omq_exp_put_bytes(ref omq_mem_t exp_data, ref omq_mask_t exp_mask,
                                            input longint unsigned addr,
                                            input longint unsigned count,
                                            ref byte unsigned buffer[]);
    longint unsigned pos = 0;
    while (pos < count) begin
      longint unsigned a     = addr + pos;
      longint unsigned key   = a >> 5;
      bit [255:0]      data  = '0;
      bit [31:0]       mask  = '0;
      int unsigned     first = a[4:0];
      if (a[4:0] == 0 && count - pos >= 32 && !exp_mask.exists(key)) begin
        bit [63:0] lane[4];
        for (int q = 0; q < 4; q++) begin
          lane[q] = 0;
          for (int i = 7; i >= 0; i--) lane[q] = (lane[q] << 8) | buffer[pos+8*q+i];
        end
        exp_data[key] = {lane[3], lane[2], lane[1], lane[0]};
        exp_mask[key] = '1;
        pos += 32;
        continue;
      end
      for (int i = first; i < 32 && pos < count; i++) begin
        data[8*i+:8] = buffer[pos];
        mask[i]      = 1'b1;
        pos++;
      end
      if (exp_mask.exists(key)) begin
        bit [255:0] keep = '0;
        for (int i = 0; i < 32; i++) if (mask[i]) keep[8*i+:8] = 8'hFF;
        exp_data[key] = (exp_data[key] & ~keep) | data;
        exp_mask[key] = exp_mask[key] | mask;
      end else begin
        exp_data[key] = data;
        exp_mask[key] = mask;
      end
    end
  endfunction

  // Validity bitmap as one bit per row, set when not null
  function automatic void omq_mem_read_bitmap(ref omq_mem_t mem, input longint unsigned addr,
                                              input longint unsigned rows, ref bit valid[]);
    byte unsigned raw[];
    longint unsigned bytes = (rows + 7) / 8;
    omq_mem_read_bytes(mem, addr, bytes, raw);
    valid = new[rows];
    for (longint unsigned r = 0; r < rows; r++) valid[r] = raw[r>>3][r[2:0]];
  endfunction

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------

  // Bytes per value, offsets for STRING
  function automatic int unsigned omq_ref_width(input byte unsigned type_code);
    case (type_code)
      OMQ_TYPE_INT8:   return 1;
      OMQ_TYPE_INT16:  return 2;
      OMQ_TYPE_INT32:  return 4;
      OMQ_TYPE_DATE:   return 4;
      OMQ_TYPE_STRING: return 4;
      default:         return 8;
    endcase
  endfunction

  function automatic bit omq_ref_is_nan(input longint unsigned raw);
    return raw[62:52] == 11'h7FF && raw[51:0] != 0;
  endfunction

  // Signed key in the comparison order of the type. Doubles map to a signed
  // integer order: -0 folds onto +0 and every NaN onto one value above +inf.
  function automatic longint omq_ref_key(input byte unsigned type_code,
                                         input longint unsigned raw);
    case (type_code)
      OMQ_TYPE_INT8:   return longint'({{56{raw[7]}}, raw[7:0]});
      OMQ_TYPE_INT16:  return longint'({{48{raw[15]}}, raw[15:0]});
      OMQ_TYPE_INT32,
      OMQ_TYPE_DATE:   return longint'({{32{raw[31]}}, raw[31:0]});
      OMQ_TYPE_DOUBLE: begin
        if (omq_ref_is_nan(raw)) return 64'sh7FF8_0000_0000_0000;
        if (raw == 64'h8000_0000_0000_0000) return 0;
        if (raw[63]) return longint'(raw ^ 64'h7FFF_FFFF_FFFF_FFFF);
        return longint'(raw);
      end
      default:         return longint'(raw);
    endcase
  endfunction

  // Leaf constant in the same order. An integer constant keeps its whole
  // 64-bit signed value, so one outside a narrow column's range compares
  // unequal to every value of the column instead of by its low bytes.
  function automatic longint omq_ref_const_key(input byte unsigned type_code,
                                               input longint unsigned raw);
    if (type_code == OMQ_TYPE_DOUBLE) return omq_ref_key(type_code, raw);
    return longint'(raw);
  endfunction

  // Status of a job whose read got resp. EXOKAY is never asked for and
  // counts as SLVERR.
  function automatic byte unsigned omq_ref_read_status(input bit [1:0] resp);
    case (resp)
      2'b00:   return OMQ_ST_OK;
      2'b11:   return OMQ_ST_READ_DECERR;
      default: return OMQ_ST_READ_SLVERR;
    endcase
  endfunction

  function automatic byte unsigned omq_ref_not(input byte unsigned v);
    if (v == OMQ_U) return OMQ_U;
    return (v == OMQ_T) ? OMQ_F : OMQ_T;
  endfunction

  function automatic byte unsigned omq_ref_ref_value(input byte unsigned ref_byte,
                                                     input byte unsigned v);
    return ref_byte[7] ? omq_ref_not(v) : v;
  endfunction

  function automatic byte unsigned omq_ref_and(input byte unsigned a, input byte unsigned b);
    if (a == OMQ_F || b == OMQ_F) return OMQ_F;
    if (a == OMQ_T && b == OMQ_T) return OMQ_T;
    return OMQ_U;
  endfunction

  function automatic byte unsigned omq_ref_or(input byte unsigned a, input byte unsigned b);
    if (a == OMQ_T || b == OMQ_T) return OMQ_T;
    if (a == OMQ_F && b == OMQ_F) return OMQ_F;
    return OMQ_U;
  endfunction

  // --------------------------------------------------------------------------
  // Descriptor and job block
  // --------------------------------------------------------------------------

  function automatic void omq_ref_decode_desc(ref omq_mem_t mem, input longint unsigned desc_addr,
                                              output omq_desc_t desc);
    byte unsigned raw[];
    omq_mem_read_bytes(mem, desc_addr, OMQ_DESC_BYTES, raw);
    desc.opcode       = raw[OMQ_DESC_OPCODE];
    desc.flags        = raw[OMQ_DESC_FLAGS];
    desc.job_len      = int'(omq_ref_le(raw, OMQ_DESC_JOB_LEN, 4));
    desc.job_addr     = omq_ref_le(raw, OMQ_DESC_JOB_ADDR, 8);
    desc.rows_a       = int'(omq_ref_le(raw, OMQ_DESC_ROWS_A, 4));
    desc.rows_b       = int'(omq_ref_le(raw, OMQ_DESC_ROWS_B, 4));
    desc.scratch_addr = omq_ref_le(raw, OMQ_DESC_SCR_ADDR, 8);
    desc.scratch_size = omq_ref_le(raw, OMQ_DESC_SCR_SIZE, 8);
    desc.user_tag     = omq_ref_le(raw, OMQ_DESC_TAG, 8);
  endfunction

  function automatic longint unsigned omq_ref_le(ref byte unsigned raw[], input int unsigned pos,
                                                 input int unsigned bytes);
    longint unsigned value = 0;
    for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | raw[pos+i];
    return value;
  endfunction

  function automatic bit omq_ref_block_usable(input omq_desc_t desc);
    if (desc.job_len == 0 || desc.job_len % OMQ_SECTION_BYTES != 0) return 1'b0;
    if (desc.job_len > OMQ_JOB_MAX_BYTES) return 1'b0;
    if (desc.job_addr % OMQ_SECTION_BYTES != 0) return 1'b0;
    if (desc.job_addr >= OMQ_ADDR_LIMIT) return 1'b0;
    return 1'b1;
  endfunction

  // Sections past JOB_LEN, or of an unusable job block, read as zero
  function automatic void omq_ref_decode_job(ref omq_mem_t mem, input omq_desc_t desc,
                                             output omq_job_t job);
    byte unsigned raw[];
    int unsigned  span;
    raw  = new[OMQ_SEC_OPER * OMQ_SECTION_BYTES + OMQ_SECTION_BYTES];
    span = 0;
    if (omq_ref_block_usable(desc)) span = desc.job_len < raw.size() ? desc.job_len : raw.size();
    if (span > 0) omq_mem_read_bytes(mem, desc.job_addr, span, raw);
    for (int i = span; i < raw.size(); i++) raw[i] = 0;

    // Header
    job.ncols    = raw[OMQ_HDR_NCOLS];
    job.nleaves  = raw[OMQ_HDR_NLEAVES];
    job.nnodes   = raw[OMQ_HDR_NNODES];
    job.root     = raw[OMQ_HDR_ROOT];
    job.capacity = int'(omq_ref_le(raw, OMQ_HDR_CAPACITY, 4));
    job.out_addr = omq_ref_le(raw, OMQ_HDR_OUT_ADDR, 8);
    for (int c = 0; c < 8; c++) begin
      int unsigned sec = (OMQ_SEC_COL0 + c) * OMQ_SECTION_BYTES;
      job.col_type[c]   = raw[OMQ_HDR_COL_TYPE+c];
      job.col_scale[c]  = raw[OMQ_HDR_COL_SCALE+c];
      job.values[c]     = omq_ref_le(raw, sec + OMQ_COL_VALUES, 8);
      job.nulls[c]      = omq_ref_le(raw, sec + OMQ_COL_NULLS, 8);
      job.out_values[c] = omq_ref_le(raw, sec + OMQ_COL_OUT_VALUES, 8);
      job.out_nulls[c]  = omq_ref_le(raw, sec + OMQ_COL_OUT_NULLS, 8);
    end

    // Predicate
    for (int l = 0; l < 16; l++) begin
      int unsigned sec = (OMQ_SEC_LEAF0 + l) * OMQ_SECTION_BYTES;
      job.leaf_col[l] = raw[sec+OMQ_LEAF_COLUMN];
      job.leaf_op[l]  = raw[sec+OMQ_LEAF_OPER];
      job.const_a[l]  = omq_ref_le(raw, sec + OMQ_LEAF_CONST_A, 8);
      job.const_b[l]  = omq_ref_le(raw, sec + OMQ_LEAF_CONST_B, 8);
    end
    for (int i = 0; i < 15; i++) begin
      int unsigned pos = (OMQ_SEC_NODE0 + i / 8) * OMQ_SECTION_BYTES + OMQ_NODE_BYTES * (i % 8);
      job.node_op[i]    = raw[pos+OMQ_NODE_OPER];
      job.node_left[i]  = raw[pos+OMQ_NODE_LEFT];
      job.node_right[i] = raw[pos+OMQ_NODE_RIGHT];
    end

    // LIKE pattern
    job.pat_len = raw[OMQ_SEC_LIKE*OMQ_SECTION_BYTES+OMQ_LIKE_LENGTH];
    for (int i = 0; i < 64; i++) begin
      byte unsigned classes = raw[OMQ_SEC_LIKE*OMQ_SECTION_BYTES+OMQ_LIKE_CLASSES+i/4];
      job.pat[i]       = raw[OMQ_SEC_PATTERN0*OMQ_SECTION_BYTES+i];
      job.pat_class[i] = (classes >> (2 * (i % 4))) & 8'h3;
    end

    // Operator section
    for (int i = 0; i < 32; i++) job.oper[i] = raw[OMQ_SEC_OPER*OMQ_SECTION_BYTES+i];
  endfunction

  function automatic void omq_ref_load(ref omq_mem_t mem, input longint unsigned desc_addr,
                                       output omq_desc_t desc, output omq_job_t job);
    omq_ref_decode_desc(mem, desc_addr, desc);
    omq_ref_decode_job(mem, desc, job);
  endfunction

  // --------------------------------------------------------------------------
  // Checks before the job starts
  // --------------------------------------------------------------------------

  function automatic byte unsigned omq_ref_type(input omq_job_t job, input int unsigned col);
    return job.col_type[col] & 8'h0F;
  endfunction

  function automatic bit omq_ref_nullable(input omq_job_t job, input int unsigned col);
    return job.col_type[col][OMQ_CT_NULLABLE];
  endfunction

  function automatic bit omq_ref_project(input omq_job_t job, input int unsigned col);
    return job.col_type[col][OMQ_CT_PROJECT];
  endfunction

  function automatic bit omq_ref_is_like(input byte unsigned oper);
    return oper == OMQ_CMP_LIKE || oper == OMQ_CMP_ILIKE;
  endfunction

  function automatic int unsigned omq_ref_leaves_seen(input omq_job_t job);
    return job.nleaves > OMQ_MAX_LEAVES ? OMQ_MAX_LEAVES : job.nleaves;
  endfunction

  // Key width in bytes, STRING counted as zero
  function automatic int unsigned omq_ref_key_width(input omq_job_t job, input int unsigned col);
    byte unsigned t = omq_ref_type(job, col % 8);
    if (t == OMQ_TYPE_STRING || t > OMQ_TYPE_STRING) return 0;
    return omq_ref_width(t);
  endfunction

  function automatic int unsigned omq_ref_keys_seen(input omq_job_t job);
    return job.oper[OMQ_OPER_KEYS] > OMQ_MAX_KEY_COLS ? OMQ_MAX_KEY_COLS : job.oper[OMQ_OPER_KEYS];
  endfunction

  function automatic bit omq_ref_addr_bad(input longint unsigned addr);
    return addr % OMQ_BURST_BYTES != 0 || addr >= OMQ_ADDR_LIMIT;
  endfunction

  function automatic bit omq_ref_ref_bad(input omq_job_t job, input byte unsigned ref_byte,
                                         input int unsigned limit_node);
    int unsigned item = ref_byte & 8'h1F;
    if (item < OMQ_REF_NODE_BASE) return item >= job.nleaves;
    return item - OMQ_REF_NODE_BASE >= limit_node;
  endfunction

  // Status of every fault found before the job starts
  function automatic byte unsigned omq_ref_check(input omq_desc_t desc, input omq_job_t job,
                                                 input int unsigned caps);
    int unsigned leaves = omq_ref_leaves_seen(job);
    int unsigned keys   = omq_ref_keys_seen(job);
    int unsigned likes  = 0;
    bit          is_op  = desc.opcode >= OMQ_OP_FILTER && desc.opcode <= OMQ_OP_SORT;

    if (!is_op) return OMQ_ST_BAD_OPCODE;

    if (!caps[desc.opcode-1]) return OMQ_ST_UNSUPPORTED;
    if (desc.opcode == OMQ_OP_JOIN && omq_ref_join_partitioned(desc) &&
        !caps[OMQ_CAPS_PARTITION])
      return OMQ_ST_UNSUPPORTED;
    for (int l = 0; l < leaves; l++)
      if (omq_ref_is_like(job.leaf_op[l])) likes++;
    if (likes > 0 && !caps[OMQ_CAPS_LIKE]) return OMQ_ST_UNSUPPORTED;

    if (!omq_ref_block_usable(desc)) return OMQ_ST_BAD_JOB;
    if (desc.opcode != OMQ_OP_FILTER && desc.scratch_addr >= OMQ_ADDR_LIMIT)
      return OMQ_ST_BAD_JOB;

    if (job.ncols > OMQ_MAX_COLS) return OMQ_ST_TOO_MANY_COLS;
    if (job.nleaves > OMQ_MAX_LEAVES) return OMQ_ST_TOO_MANY_LEAVES;
    if (likes > 0 && job.pat_len > OMQ_MAX_PATTERN) return OMQ_ST_PATTERN_LONG;

    // Key widths
    if (desc.opcode == OMQ_OP_JOIN || desc.opcode == OMQ_OP_GROUPBY) begin
      int unsigned build = 0;
      int unsigned probe = 0;
      for (int k = 0; k < keys; k++) begin
        build += omq_ref_key_width(job, k);
        probe += omq_ref_key_width(job, 4 + k);
      end
      if (build > OMQ_MAX_KEY_BYTES) return OMQ_ST_KEY_WIDE;
      if (desc.opcode == OMQ_OP_JOIN && probe > OMQ_MAX_KEY_BYTES) return OMQ_ST_KEY_WIDE;
    end
    if (desc.opcode == OMQ_OP_SORT) begin
      int unsigned width = 0;
      for (int k = 0; k < keys; k++)
        width += omq_ref_key_width(job, job.oper[OMQ_OPER_SKEY0+k] & 8'h7);
      if (width > OMQ_MAX_SORT_KEY) return OMQ_ST_SORT_KEY_WIDE;
    end
    if (desc.opcode == OMQ_OP_GROUPBY) begin
      int unsigned naggs = job.oper[OMQ_OPER_NAGGS] > OMQ_MAX_AGGS ? OMQ_MAX_AGGS
                                                                    : job.oper[OMQ_OPER_NAGGS];
      for (int a = 0; a < naggs; a++) begin
        byte unsigned agg = job.oper[OMQ_OPER_AGG0+a];
        if ((agg & 8'h7) == OMQ_AGG_SUM && omq_ref_type(job, (agg >> 4) & 8'h7) == OMQ_TYPE_DOUBLE)
          return OMQ_ST_SUM_DOUBLE;
      end
    end
    if (desc.opcode == OMQ_OP_SORT && omq_ref_sort_spills(desc) &&
        desc.scratch_size < 2 * omq_ref_sort_half(desc))
      return OMQ_ST_SCRATCH_SMALL;
    if (desc.opcode == OMQ_OP_JOIN && omq_ref_join_partitioned(desc) &&
        desc.scratch_size < omq_ref_join_scratch(desc))
      return OMQ_ST_SCRATCH_SMALL;

    return omq_ref_check_fields(desc, job);
  endfunction

  // BAD_JOB cases checked after the specific codes
  function automatic byte unsigned omq_ref_check_fields(input omq_desc_t desc,
                                                        input omq_job_t job);
    int unsigned ncols  = job.ncols;
    int unsigned likes  = 0;
    bit          filter = desc.opcode == OMQ_OP_FILTER;
    bit          like_col[8];

    // Columns
    if (ncols == 0) return OMQ_ST_BAD_JOB;
    for (int c = 0; c < ncols; c++) begin
      like_col[c] = 1'b0;
      if (omq_ref_type(job, c) > OMQ_TYPE_STRING) return OMQ_ST_BAD_JOB;
      if (filter && omq_ref_project(job, c) && omq_ref_type(job, c) == OMQ_TYPE_STRING)
        return OMQ_ST_BAD_JOB;
    end

    // Tree shape
    if (job.nleaves == 0 && job.nnodes != 0) return OMQ_ST_BAD_JOB;
    if (job.nleaves != 0 && job.nnodes != job.nleaves - 1) return OMQ_ST_BAD_JOB;
    for (int i = 0; i < job.nnodes; i++) begin
      if (omq_ref_ref_bad(job, job.node_left[i], i)) return OMQ_ST_BAD_JOB;
      if (omq_ref_ref_bad(job, job.node_right[i], i)) return OMQ_ST_BAD_JOB;
    end
    if (job.nleaves != 0 && omq_ref_ref_bad(job, job.root, job.nnodes)) return OMQ_ST_BAD_JOB;

    // Leaves
    for (int l = 0; l < job.nleaves; l++) begin
      byte unsigned t;
      if (job.leaf_col[l] >= ncols) return OMQ_ST_BAD_JOB;
      if (job.leaf_op[l] > OMQ_CMP_ILIKE) return OMQ_ST_BAD_JOB;
      t = omq_ref_type(job, job.leaf_col[l]);
      if (t == OMQ_TYPE_STRING) begin
        if (job.leaf_op[l] != OMQ_CMP_IS_NULL && job.leaf_op[l] != OMQ_CMP_NOT_NULL &&
            !omq_ref_is_like(job.leaf_op[l]))
          return OMQ_ST_BAD_JOB;
      end else if (omq_ref_is_like(job.leaf_op[l])) return OMQ_ST_BAD_JOB;
      if (omq_ref_is_like(job.leaf_op[l])) begin
        likes++;
        like_col[job.leaf_col[l]] = 1'b1;
      end
    end
    if (likes > 1) return OMQ_ST_BAD_JOB;

    // Addresses in use
    if (omq_ref_addr_bad(job.out_addr)) return OMQ_ST_BAD_JOB;
    for (int c = 0; c < ncols; c++) begin
      bit string_col = omq_ref_type(job, c) == OMQ_TYPE_STRING;
      if (omq_ref_addr_bad(job.values[c])) return OMQ_ST_BAD_JOB;
      if (omq_ref_nullable(job, c) && omq_ref_addr_bad(job.nulls[c])) return OMQ_ST_BAD_JOB;
      if (string_col && like_col[c] && omq_ref_addr_bad(job.out_values[c])) return OMQ_ST_BAD_JOB;
      if (filter && !string_col && omq_ref_project(job, c)) begin
        if (omq_ref_addr_bad(job.out_values[c])) return OMQ_ST_BAD_JOB;
        if (omq_ref_nullable(job, c) && omq_ref_addr_bad(job.out_nulls[c]))
          return OMQ_ST_BAD_JOB;
      end
    end

    if (!filter) return omq_ref_check_oper(desc, job);
    return OMQ_ST_OK;
  endfunction

  // Operator section limits
  function automatic byte unsigned omq_ref_check_oper(input omq_desc_t desc,
                                                      input omq_job_t job);
    int unsigned keys  = job.oper[OMQ_OPER_KEYS];
    int unsigned ncols = job.ncols;
    if (keys < 1 || keys > OMQ_MAX_KEY_COLS) return OMQ_ST_BAD_JOB;
    case (desc.opcode)
      OMQ_OP_JOIN: begin
        if (job.nleaves != 0) return OMQ_ST_BAD_JOB;
        for (int k = 0; k < keys; k++) begin
          if (k >= ncols || 4 + k >= ncols) return OMQ_ST_BAD_JOB;
          if (omq_ref_type(job, k) == OMQ_TYPE_STRING) return OMQ_ST_BAD_JOB;
          if (omq_ref_type(job, 4 + k) == OMQ_TYPE_STRING) return OMQ_ST_BAD_JOB;
          if (omq_ref_width(omq_ref_type(job, k)) != omq_ref_width(omq_ref_type(job, 4 + k)))
            return OMQ_ST_BAD_JOB;
        end
        if (omq_ref_join_partitioned(desc) &&
            omq_ref_scratch_bad(desc.scratch_addr, omq_ref_join_scratch(desc)))
          return OMQ_ST_BAD_JOB;
      end
      OMQ_OP_GROUPBY: begin
        int unsigned naggs = job.oper[OMQ_OPER_NAGGS];
        for (int k = 0; k < keys; k++) begin
          if (k >= ncols) return OMQ_ST_BAD_JOB;
          if (omq_ref_type(job, k) == OMQ_TYPE_STRING) return OMQ_ST_BAD_JOB;
        end
        if (naggs > OMQ_MAX_AGGS) return OMQ_ST_BAD_JOB;
        for (int a = 0; a < naggs; a++) begin
          byte unsigned agg  = job.oper[OMQ_OPER_AGG0+a];
          byte unsigned func = agg & 8'h7;
          int unsigned  col  = (agg >> 4) & 8'h7;
          byte unsigned t    = omq_ref_type(job, col);
          if (func > OMQ_AGG_MAX) return OMQ_ST_BAD_JOB;
          if (func != OMQ_AGG_COUNT_STAR && col >= ncols) return OMQ_ST_BAD_JOB;
          if ((func == OMQ_AGG_SUM || func == OMQ_AGG_MIN || func == OMQ_AGG_MAX) &&
              t != OMQ_TYPE_INT64 && t != OMQ_TYPE_DECIMAL64)
            return OMQ_ST_BAD_JOB;
        end
      end
      default: begin
        for (int k = 0; k < keys; k++) begin
          int unsigned col = job.oper[OMQ_OPER_SKEY0+k] & 8'h7;
          if (col >= ncols) return OMQ_ST_BAD_JOB;
          if (omq_ref_type(job, col) == OMQ_TYPE_STRING) return OMQ_ST_BAD_JOB;
        end
        if (omq_ref_sort_spills(desc) && omq_ref_addr_bad(desc.scratch_addr))
          return OMQ_ST_BAD_JOB;
      end
    endcase
    return OMQ_ST_OK;
  endfunction

  // --------------------------------------------------------------------------
  // Output regions
  // --------------------------------------------------------------------------

  function automatic void omq_ref_add_region(ref omq_region_t regions[$],
                                             input longint unsigned base,
                                             input longint unsigned bytes);
    omq_region_t region;
    if (bytes == 0) return;
    region.base  = base;
    region.bytes = bytes;
    regions.push_back(region);
  endfunction

  // Output regions of a job, whatever its status, sized for min(CAPACITY,
  // rows) records, and the scratch bytes it may write. restarts tells
  // whether a GROUPBY finds more than 8,192 groups.
  function automatic void omq_ref_regions(input omq_desc_t desc, input omq_job_t job,
                                          ref omq_region_t regions[$],
                                          input bit restarts = 1'b0);
    longint unsigned records;
    longint unsigned rows = desc.rows_a;
    int unsigned     ncols = job.ncols > OMQ_MAX_COLS ? OMQ_MAX_COLS : job.ncols;
    if (!omq_ref_block_usable(desc)) return;
    if (desc.opcode == OMQ_OP_JOIN) begin
      rows = desc.rows_b;
      if ((desc.flags & 8'h3) < 2 && desc.rows_a > 1) rows = longint'(desc.rows_a) * desc.rows_b;
    end
    records = job.capacity < rows ? job.capacity : rows;
    case (desc.opcode)
      OMQ_OP_FILTER: begin
        omq_ref_add_region(regions, job.out_addr, 4 * records);
        for (int c = 0; c < ncols; c++) begin
          if (!omq_ref_project(job, c) || omq_ref_type(job, c) >= OMQ_TYPE_STRING) continue;
          omq_ref_add_region(regions, job.out_values[c],
                             records * omq_ref_width(omq_ref_type(job, c)));
          if (omq_ref_nullable(job, c)) omq_ref_add_region(regions, job.out_nulls[c],
                                                           (records + 7) / 8);
        end
      end
      OMQ_OP_JOIN: begin
        int unsigned jtype = desc.flags & 8'h3;
        omq_ref_add_region(regions, job.out_addr, records * (jtype < 2 ? 8 : 4));
        omq_ref_add_region(regions, desc.scratch_addr, omq_ref_scratch_need(desc, restarts));
      end
      OMQ_OP_GROUPBY: begin
        omq_ref_add_region(regions, job.out_addr, 64 * records);
        omq_ref_add_region(regions, desc.scratch_addr, omq_ref_scratch_need(desc, restarts));
      end
      OMQ_OP_SORT: begin
        omq_ref_add_region(regions, job.out_addr, 4 * records);
        omq_ref_add_region(regions, desc.scratch_addr, omq_ref_scratch_need(desc, restarts));
      end
      default: ;
    endcase
  endfunction

  // Regions of a job that ends with a fault found while it runs or
  // ABORTED. A GROUPBY past 8,192 groups may have restarted, unless caps
  // has no partitioning.
  function automatic void omq_ref_out_regions(ref omq_mem_t mem, input longint unsigned desc_addr,
                                              ref omq_region_t regions[$],
                                              input int unsigned caps = 32'hFFFF_FFFF);
    omq_desc_t desc;
    omq_job_t  job;
    omq_ref_load(mem, desc_addr, desc, job);
    omq_ref_regions(desc, job, regions, omq_ref_group_restarts(mem, desc, job, caps));
  endfunction

  // Status of a job whose write of output or scratch took response resp,
  // OK for OKAY. EXOKAY, which the engine never asks for, counts as SLVERR,
  // as it does for a read (Interface Specification, section 7).
  function automatic byte unsigned omq_ref_write_status(input bit [1:0] resp);
    case (resp)
      2'b00:   return OMQ_ST_OK;
      2'b11:   return OMQ_ST_WRITE_DECERR;
      default: return OMQ_ST_WRITE_SLVERR;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Completion record
  // --------------------------------------------------------------------------

  function automatic bit [255:0] omq_ref_record_word(input byte unsigned opcode,
                                                     input byte unsigned status,
                                                     input int unsigned ring,
                                                     input longint unsigned user_tag,
                                                     input longint unsigned rows_in,
                                                     input longint unsigned rows_out);
    bit [255:0] word = '0;
    word[8*OMQ_CMPL_VALID+:8]    = 8'd1;
    word[8*OMQ_CMPL_STATUS+:8]   = status;
    word[8*OMQ_CMPL_OPCODE+:8]   = opcode;
    word[8*OMQ_CMPL_RING+:8]     = 8'(ring);
    word[8*OMQ_CMPL_TAG+:64]     = user_tag;
    if (status == OMQ_ST_OK) begin
      word[8*OMQ_CMPL_ROWS_IN+:64]  = rows_in;
      word[8*OMQ_CMPL_ROWS_OUT+:64] = rows_out;
    end
    return word;
  endfunction

  // The record goes to cmpl_addr + 32 x index, cmpl_addr being the ring's
  // CMPL base. It replaces any record expected there before. With desc_read
  // clear the descriptor is taken as unread, so OPCODE and USER_TAG are zero.
  // ROWS_IN and ROWS_OUT are zero unless status is OK.
  function automatic void omq_ref_record(ref omq_mem_t mem, input longint unsigned desc_addr,
                                         input int unsigned ring, input int unsigned index,
                                         input longint unsigned cmpl_addr,
                                         input byte unsigned status,
                                         input longint unsigned rows_out,
                                         input bit desc_read,
                                         ref omq_mem_t exp_data, ref omq_mask_t exp_mask);
    omq_desc_t       desc;
    longint unsigned rows_in;
    longint unsigned key = (cmpl_addr + longint'(index) * OMQ_CMPL_BYTES) >> 5;
    omq_ref_decode_desc(mem, desc_addr, desc);
    if (!desc_read) begin
      desc.opcode   = 0;
      desc.user_tag = 0;
    end
    rows_in = desc.rows_a;
    if (desc.opcode == OMQ_OP_JOIN) rows_in += desc.rows_b;
    exp_data[key] = omq_ref_record_word(desc.opcode, status, ring, desc.user_tag, rows_in,
                                        rows_out);
    exp_mask[key] = '1;
  endfunction

  // --------------------------------------------------------------------------
  // FILTER
  // --------------------------------------------------------------------------

  // ILIKE folds 0x41 to 0x5A and no other byte
  function automatic byte unsigned omq_ref_fold(input byte unsigned c, input bit fold);
    if (fold && c >= 8'h41 && c <= 8'h5A) return c | 8'h20;
    return c;
  endfunction

  function automatic int unsigned omq_ref_pat_len(input omq_job_t job);
    return job.pat_len > OMQ_MAX_PATTERN ? OMQ_MAX_PATTERN : job.pat_len;
  endfunction

  // Pattern items are consumed one at a time over the set of text prefixes
  // that the items so far can match. Classes 0 and 3 are literal bytes.
  function automatic bit omq_ref_like(input byte unsigned text[], input omq_job_t job,
                                      input bit fold);
    int unsigned length = text.size();
    bit          reach[];
    bit          next[];
    reach    = new[length + 1];
    next     = new[length + 1];
    reach[0] = 1'b1;

    for (int p = 0; p < omq_ref_pat_len(job); p++) begin
      byte unsigned literal = omq_ref_fold(job.pat[p], fold);
      next[0] = job.pat_class[p] == OMQ_PAT_ANY_SEQ && reach[0];
      for (int unsigned j = 1; j <= length; j++) begin
        case (job.pat_class[p])
          OMQ_PAT_ANY_SEQ: next[j] = reach[j] || next[j-1];
          OMQ_PAT_ANY_ONE: next[j] = reach[j-1];
          default:         next[j] = reach[j-1] && omq_ref_fold(text[j-1], fold) == literal;
        endcase
      end
      reach = next;
    end

    return reach[length];
  endfunction

  // Leaf results of every row, three-valued. keys and nulls hold the
  // column's comparison keys and null flags.
  function automatic void omq_ref_eval_leaf(input omq_job_t job, input int unsigned leaf,
                                            input longint unsigned rows, ref longint keys[],
                                            ref bit nulls[], ref longint unsigned offsets[],
                                            ref byte unsigned strings[],
                                            ref byte unsigned result[]);
    byte unsigned t     = omq_ref_type(job, job.leaf_col[leaf]);
    byte unsigned oper  = job.leaf_op[leaf];
    longint       key_a = omq_ref_const_key(t, job.const_a[leaf]);
    longint       key_b = omq_ref_const_key(t, job.const_b[leaf]);
    result = new[rows];
    case (oper)
      OMQ_CMP_IS_NULL:  foreach (result[r]) result[r] = nulls[r] ? OMQ_T : OMQ_F;
      OMQ_CMP_NOT_NULL: foreach (result[r]) result[r] = nulls[r] ? OMQ_F : OMQ_T;
      OMQ_CMP_EQ:       foreach (result[r]) result[r] = keys[r] == key_a ? OMQ_T : OMQ_F;
      OMQ_CMP_NE:       foreach (result[r]) result[r] = keys[r] != key_a ? OMQ_T : OMQ_F;
      OMQ_CMP_LT:       foreach (result[r]) result[r] = keys[r] < key_a ? OMQ_T : OMQ_F;
      OMQ_CMP_LE:       foreach (result[r]) result[r] = keys[r] <= key_a ? OMQ_T : OMQ_F;
      OMQ_CMP_GT:       foreach (result[r]) result[r] = keys[r] > key_a ? OMQ_T : OMQ_F;
      OMQ_CMP_GE:       foreach (result[r]) result[r] = keys[r] >= key_a ? OMQ_T : OMQ_F;
      OMQ_CMP_BETWEEN:
        foreach (result[r]) result[r] = key_a <= keys[r] && keys[r] <= key_b ? OMQ_T : OMQ_F;
      default: begin
        longint unsigned first = offsets[0];
        foreach (result[r]) begin
          byte unsigned    text[];
          longint unsigned last = offsets[r+1];
          if (offsets[r] > first) first = offsets[r];
          text = new[last > first ? last - first : 0];
          for (int i = 0; i < text.size(); i++) text[i] = strings[first+i];
          result[r] = omq_ref_like(text, job, oper == OMQ_CMP_ILIKE) ? OMQ_T : OMQ_F;
        end
      end
    endcase

    // Null rows are unknown except for IS NULL and IS NOT NULL
    if (oper != OMQ_CMP_IS_NULL && oper != OMQ_CMP_NOT_NULL)
      foreach (result[r]) if (nulls[r]) result[r] = OMQ_U;
  endfunction

  // Selection flags from decoded columns, values and valid indexed
  // col * rows + row. offsets and strings belong to the LIKE column, offsets
  // rebased so that strings[0] is the byte at the lowest offset.
  function automatic void omq_ref_eval(input omq_job_t job, input longint unsigned rows,
                                       ref longint unsigned values[], ref bit valid[],
                                       ref longint unsigned offsets[],
                                       ref byte unsigned strings[], ref bit selected[]);
    byte unsigned leaf_res[16][];
    byte unsigned item[31];
    selected = new[rows];
    if (job.nleaves == 0) begin
      foreach (selected[r]) selected[r] = 1'b1;
      return;
    end
    for (int l = 0; l < job.nleaves; l++) begin
      longint          keys[];
      bit              nulls[];
      longint unsigned base     = longint'(job.leaf_col[l]) * rows;
      byte unsigned    t        = omq_ref_type(job, job.leaf_col[l]);
      bit              nullable = omq_ref_nullable(job, job.leaf_col[l]);
      keys  = new[rows];
      nulls = new[rows];
      foreach (keys[r]) begin
        keys[r]  = omq_ref_key(t, values[base+r]);
        nulls[r] = nullable && !valid[base+r];
      end
      omq_ref_eval_leaf(job, l, rows, keys, nulls, offsets, strings, leaf_res[l]);
    end
    if (job.nnodes == 0) begin
      foreach (selected[r])
        selected[r] = omq_ref_ref_value(job.root, leaf_res[omq_ref_slot(job.root)][r]) == OMQ_T;
      return;
    end
    for (longint unsigned r = 0; r < rows; r++) begin
      for (int l = 0; l < job.nleaves; l++) item[l] = leaf_res[l][r];
      for (int i = 0; i < job.nnodes; i++) begin
        byte unsigned left  = omq_ref_ref_value(job.node_left[i],
                                                item[omq_ref_slot(job.node_left[i])]);
        byte unsigned right = omq_ref_ref_value(job.node_right[i],
                                                item[omq_ref_slot(job.node_right[i])]);
        item[16+i] = job.node_op[i][0] ? omq_ref_or(left, right) : omq_ref_and(left, right);
      end
      selected[r] = omq_ref_ref_value(job.root, item[omq_ref_slot(job.root)]) == OMQ_T;
    end
  endfunction

  function automatic int unsigned omq_ref_slot(input byte unsigned ref_byte);
    return ref_byte & 8'h1F;
  endfunction

  // Columns of a FILTER job from memory, laid out for omq_ref_eval
  function automatic void omq_ref_read_columns(ref omq_mem_t mem, input omq_job_t job,
                                               input longint unsigned rows,
                                               ref longint unsigned values[], ref bit valid[],
                                               ref longint unsigned offsets[],
                                               ref byte unsigned strings[]);
    values  = new[rows * job.ncols];
    valid   = new[rows * job.ncols];
    offsets = new[0];
    strings = new[0];
    for (int c = 0; c < job.ncols; c++) begin
      longint unsigned col_values[];
      bit              col_valid[];
      byte unsigned    t = omq_ref_type(job, c);
      omq_mem_read_values(mem, job.values[c], rows, omq_ref_width(t), col_values);
      if (omq_ref_nullable(job, c)) omq_mem_read_bitmap(mem, job.nulls[c], rows, col_valid);
      for (longint unsigned r = 0; r < rows; r++) begin
        values[c*rows+r] = col_values[r];
        valid[c*rows+r]  = omq_ref_nullable(job, c) ? col_valid[r] : 1'b1;
      end
    end

    // String bytes of the LIKE column
    for (int l = 0; l < job.nleaves; l++) begin
      int unsigned     c = job.leaf_col[l];
      longint unsigned low;
      longint unsigned high;
      if (!omq_ref_is_like(job.leaf_op[l])) continue;
      omq_mem_read_values(mem, job.values[c], rows + 1, 4, offsets);
      low  = offsets[0];
      high = offsets[0];
      foreach (offsets[r]) begin
        if (offsets[r] < low) low = offsets[r];
        if (offsets[r] > high) high = offsets[r];
      end
      foreach (offsets[r]) offsets[r] -= low;
      omq_mem_read_bytes(mem, job.out_values[c] + low, high - low, strings);
    end
  endfunction

  // Expected FILTER outputs, status OK or CAPACITY
  function automatic void omq_ref_filter(ref omq_mem_t mem, input omq_desc_t desc,
                                         input omq_job_t job, ref omq_mem_t exp_data,
                                         ref omq_mask_t exp_mask, output byte unsigned status,
                                         output longint unsigned rows_out);
    longint unsigned rows = desc.rows_a;
    longint unsigned values[];
    bit              valid[];
    longint unsigned offsets[];
    byte unsigned    strings[];
    bit              selected[];
    longint unsigned ids[];
    longint unsigned count = 0;
    byte unsigned    out[];

    omq_ref_read_columns(mem, job, rows, values, valid, offsets, strings);
    omq_ref_eval(job, rows, values, valid, offsets, strings, selected);
    foreach (selected[r]) if (selected[r]) count++;
    rows_out = count;
    if (count > job.capacity) begin
      status   = OMQ_ST_CAPACITY;
      rows_out = 0;
      return;
    end
    status = OMQ_ST_OK;
    ids    = new[count];
    count  = 0;
    foreach (selected[r]) if (selected[r]) begin
      ids[count] = r;
      count++;
    end

    // Selection vector
    out = new[4 * count];
    foreach (ids[i]) for (int b = 0; b < 4; b++) out[4*i+b] = 8'(ids[i] >> (8 * b));
    omq_exp_put_bytes(exp_data, exp_mask, job.out_addr, 4 * count, out);

    // Projected columns and their bitmaps
    for (int c = 0; c < job.ncols; c++) begin
      int unsigned     width = omq_ref_width(omq_ref_type(job, c));
      longint unsigned base  = longint'(c) * rows;
      if (!omq_ref_project(job, c)) continue;
      out = new[width * count];
      foreach (ids[i])
        for (int b = 0; b < width; b++) out[width*i+b] = 8'(values[base+ids[i]] >> (8 * b));
      omq_exp_put_bytes(exp_data, exp_mask, job.out_values[c], width * count, out);
      if (!omq_ref_nullable(job, c)) continue;
      out = new[(count + 7) / 8];
      foreach (out[i]) out[i] = 0;
      foreach (ids[i]) if (valid[base+ids[i]]) out[i/8][i%8] = 1'b1;
      omq_exp_put_bytes(exp_data, exp_mask, job.out_nulls[c], (count + 7) / 8, out);
    end
  endfunction

  // --------------------------------------------------------------------------
  // JOIN
  // --------------------------------------------------------------------------

  typedef bit [OMQ_KEY_W-1:0] omq_key_t;

  localparam int unsigned OMQ_NO_MATCH = 32'hFFFF_FFFF;

  function automatic bit omq_ref_join_partitioned(input omq_desc_t desc);
    return desc.rows_a > OMQ_TBL_ENTRIES || desc.flags[OMQ_FLAG_PARTITION];
  endfunction

  function automatic int unsigned omq_ref_join_type(input omq_desc_t desc);
    return desc.flags & 8'h3;
  endfunction

  function automatic int unsigned omq_ref_join_width(input int unsigned jtype);
    return jtype == OMQ_JOIN_INNER || jtype == OMQ_JOIN_LEFT ? 8 : 4;
  endfunction

  // One half of the key times its constant, the 128-bit product folded
  function automatic bit [63:0] omq_ref_hash_half(input bit [63:0] half, input bit [63:0] mul);
    bit [127:0] product = {64'd0, half} * {64'd0, mul};
    return product[127:64] ^ product[63:0];
  endfunction

  function automatic bit [OMQ_HASH_W-1:0] omq_ref_hash(input omq_key_t key);
    return omq_ref_hash_half(key[63:0], OMQ_HASH_MUL_LO) ^
           omq_ref_hash_half(key[127:64], OMQ_HASH_MUL_HI);
  endfunction

  function automatic int unsigned omq_ref_home(input omq_key_t key);
    bit [OMQ_HASH_W-1:0] hash = omq_ref_hash(key);
    return hash[OMQ_HASH_FP_LO-1:OMQ_HASH_HOME_LO];
  endfunction

  // Key with one raw column value placed at byte pos
  function automatic omq_key_t omq_ref_key_put(input omq_key_t key, input int unsigned pos,
                                               input int unsigned width,
                                               input longint unsigned raw);
    for (int b = 0; b < width; b++) key[8*(pos+b)+:8] = 8'(raw >> (8 * b));
    return key;
  endfunction

  // Normalized key of one row: columns at their widths from byte 0, zero
  // above the last one. A null column stays zero and sets its null bit.
  function automatic omq_key_t omq_ref_join_key(input int unsigned keys,
                                                input int unsigned widths[4],
                                                input longint unsigned raw[4],
                                                input bit valid[4],
                                                output bit [OMQ_KEY_NULL_W-1:0] nulls);
    omq_key_t    key = '0;
    int unsigned pos = 0;
    nulls = '0;
    for (int c = 0; c < keys; c++) begin
      if (valid[c]) key = omq_ref_key_put(key, pos, widths[c], raw[c]);
      else nulls[c] = 1'b1;
      pos += widths[c];
    end
    return key;
  endfunction

  // Keys of one side from memory, first being column 0 or 4
  function automatic void omq_ref_join_side(ref omq_mem_t mem, input omq_job_t job,
                                            input int unsigned first,
                                            input longint unsigned rows, ref omq_key_t key[],
                                            ref bit is_null[]);
    int unsigned keys = job.oper[OMQ_OPER_KEYS];
    int unsigned pos  = 0;
    key     = new[rows];
    is_null = new[rows];
    foreach (key[r]) begin
      key[r]     = '0;
      is_null[r] = 1'b0;
    end
    for (int c = 0; c < keys; c++) begin
      int unsigned     col   = first + c;
      int unsigned     width = omq_ref_width(omq_ref_type(job, col));
      longint unsigned values[];
      bit              valid[];
      omq_mem_read_values(mem, job.values[col], rows, width, values);
      if (omq_ref_nullable(job, col)) omq_mem_read_bitmap(mem, job.nulls[col], rows, valid);
      for (longint unsigned r = 0; r < rows; r++) begin
        if (omq_ref_nullable(job, col) && !valid[r]) is_null[r] = 1'b1;
        else key[r] = omq_ref_key_put(key[r], pos, width, values[r]);
      end
      pos += width;
    end
  endfunction

  // Records in the model's order, ascending probe row and then build row.
  // Pairs hold the probe id in bits 31:0 and the build id in bits 63:32.
  function automatic void omq_ref_join_records(input int unsigned jtype, ref omq_key_t build_key[],
                                               ref bit build_null[], ref omq_key_t probe_key[],
                                               ref bit probe_null[],
                                               ref longint unsigned records[$]);
    int first[omq_key_t];
    int next_row[];
    records.delete();

    // Chains in ascending build row
    next_row = new[build_key.size()];
    for (int r = build_key.size() - 1; r >= 0; r--) begin
      next_row[r] = -1;
      if (build_null[r]) continue;
      if (first.exists(build_key[r])) next_row[r] = first[build_key[r]];
      first[build_key[r]] = r;
    end

    // Probe rows
    foreach (probe_key[p]) begin
      int          b = -1;
      bit [31:0]   probe_id = p;
      if (!probe_null[p] && first.exists(probe_key[p])) b = first[probe_key[p]];
      case (jtype)
        OMQ_JOIN_INNER, OMQ_JOIN_LEFT: begin
          if (b < 0 && jtype == OMQ_JOIN_LEFT) records.push_back({OMQ_NO_MATCH, probe_id});
          for (; b >= 0; b = next_row[b]) records.push_back({32'(b), probe_id});
        end
        OMQ_JOIN_SEMI: if (b >= 0) records.push_back({32'd0, probe_id});
        default:       if (b < 0) records.push_back({32'd0, probe_id});
      endcase
    end
  endfunction

  function automatic void omq_ref_join_bytes(ref longint unsigned records[$],
                                             input int unsigned width, ref byte unsigned out[]);
    out = new[width * records.size()];
    foreach (records[i]) for (int b = 0; b < width; b++) out[width*i+b] = 8'(records[i] >> (8 * b));
  endfunction

  // Expected JOIN output, status OK or CAPACITY
  function automatic void omq_ref_join(ref omq_mem_t mem, input omq_desc_t desc,
                                       input omq_job_t job, ref omq_mem_t exp_data,
                                       ref omq_mask_t exp_mask, output byte unsigned status,
                                       output longint unsigned rows_out);
    int unsigned     jtype = omq_ref_join_type(desc);
    int unsigned     width = omq_ref_join_width(jtype);
    omq_key_t        build_key[];
    bit              build_null[];
    omq_key_t        probe_key[];
    bit              probe_null[];
    longint unsigned records[$];
    byte unsigned    out[];

    omq_ref_join_side(mem, job, 0, desc.rows_a, build_key, build_null);
    omq_ref_join_side(mem, job, 4, desc.rows_b, probe_key, probe_null);
    omq_ref_join_records(jtype, build_key, build_null, probe_key, probe_null, records);
    rows_out = records.size();
    if (omq_ref_join_partitioned(desc) && omq_ref_join_part_max(build_key, build_null) >
                                          OMQ_PART_BUILD_MAX) begin
      status   = OMQ_ST_PART_OVERFLOW;
      rows_out = 0;
      return;
    end
    if (rows_out > job.capacity) begin
      status   = OMQ_ST_CAPACITY;
      rows_out = 0;
      return;
    end
    status = OMQ_ST_OK;
    omq_ref_join_bytes(records, width, out);
    omq_exp_put_bytes(exp_data, exp_mask, job.out_addr, out.size(), out);
  endfunction

  // Puts the first count records of a JOIN output in memory into the model's
  // order, so that an output in free order compares byte for byte. Other
  // opcodes are left alone.
  function automatic void omq_ref_join_canon(ref omq_mem_t mem, input longint unsigned desc_addr,
                                             input longint unsigned count);
    omq_desc_t       desc;
    omq_job_t        job;
    int unsigned     width;
    byte unsigned    raw[];
    longint unsigned order[$];
    omq_ref_load(mem, desc_addr, desc, job);
    if (desc.opcode != OMQ_OP_JOIN || count == 0) return;
    width = omq_ref_join_width(omq_ref_join_type(desc));
    omq_mem_read_bytes(mem, job.out_addr, width * count, raw);

    // Sort on probe id first
    for (longint unsigned i = 0; i < count; i++) begin
      bit [31:0] probe_id = 0;
      bit [31:0] build_id = 0;
      for (int b = 0; b < 4; b++) probe_id[8*b+:8] = raw[width*i+b];
      if (width == 8) for (int b = 0; b < 4; b++) build_id[8*b+:8] = raw[width*i+4+b];
      order.push_back({probe_id, build_id});
    end
    order.sort();
    foreach (order[i]) order[i] = {order[i][31:0], order[i][63:32]};
    omq_ref_join_bytes(order, width, raw);
    omq_mem_write_bytes(mem, job.out_addr, raw.size(), raw);
  endfunction

  // --------------------------------------------------------------------------
  // Partitioning
  // --------------------------------------------------------------------------

  localparam longint unsigned OMQ_PART_JOIN_BYTES  = 32;
  localparam longint unsigned OMQ_PART_JOIN_EXTRA  = 16384;
  localparam longint unsigned OMQ_PART_GROUP_BYTES = 64;
  localparam longint unsigned OMQ_PART_GROUP_EXTRA = 8192;

  // Partition of a key: hash bits 63 to 58
  function automatic int unsigned omq_ref_part(input omq_key_t key);
    bit [OMQ_HASH_W-1:0] hash = omq_ref_hash(key);
    return hash[OMQ_HASH_W-1:OMQ_HASH_PART_LO];
  endfunction

  function automatic longint unsigned omq_ref_join_scratch(input omq_desc_t desc);
    return OMQ_PART_JOIN_BYTES * (longint'(desc.rows_a) + desc.rows_b) + OMQ_PART_JOIN_EXTRA;
  endfunction

  function automatic longint unsigned omq_ref_group_scratch(input omq_desc_t desc);
    return OMQ_PART_GROUP_BYTES * longint'(desc.rows_a) + OMQ_PART_GROUP_EXTRA;
  endfunction

  // Scratch area of need bytes misaligned or ending above 2^48
  function automatic bit omq_ref_scratch_bad(input longint unsigned addr,
                                             input longint unsigned need);
    if (addr % OMQ_BURST_BYTES != 0 || addr >= OMQ_ADDR_LIMIT) return 1'b1;
    return need > OMQ_ADDR_LIMIT - addr;
  endfunction

  // Build rows of every partition, rows with a null key column left out
  function automatic void omq_ref_join_part_rows(ref omq_key_t build_key[], ref bit build_null[],
                                                 output int unsigned counts[OMQ_PARTS]);
    foreach (counts[p]) counts[p] = 0;
    foreach (build_key[r]) if (!build_null[r]) counts[omq_ref_part(build_key[r])]++;
  endfunction

  function automatic int unsigned omq_ref_join_part_max(ref omq_key_t build_key[],
                                                        ref bit build_null[]);
    int unsigned counts[OMQ_PARTS];
    int unsigned most = 0;
    omq_ref_join_part_rows(build_key, build_null, counts);
    foreach (counts[p]) if (counts[p] > most) most = counts[p];
    return most;
  endfunction

  // Scratch bytes that a completed partitioned job may have written
  function automatic void omq_ref_part_scratch(input omq_desc_t desc,
                                               input longint unsigned rows_out,
                                               ref omq_region_t regions[$]);
    if (desc.opcode == OMQ_OP_JOIN && omq_ref_join_partitioned(desc))
      omq_ref_add_region(regions, desc.scratch_addr, omq_ref_join_scratch(desc));
    if (desc.opcode == OMQ_OP_GROUPBY && rows_out > OMQ_MAX_GROUPS)
      omq_ref_add_region(regions, desc.scratch_addr, omq_ref_group_scratch(desc));
  endfunction

  // --------------------------------------------------------------------------
  // GROUPBY
  // --------------------------------------------------------------------------

  // Group identity: key null bits above the 16-byte key
  typedef bit [OMQ_KEY_NULL_W+OMQ_KEY_W-1:0] omq_group_key_t;

  // Output record, byte i in bits 8i+7:8i
  typedef bit [511:0] omq_group_rec_t;

  localparam int unsigned OMQ_GROUP_REC_BYTES = 64;
  localparam int unsigned OMQ_GROUP_KEY_NULL  = 16;
  localparam int unsigned OMQ_GROUP_AGG_NULL  = 17;
  localparam int unsigned OMQ_GROUP_OVERFLOW  = 18;
  localparam int unsigned OMQ_GROUP_AGG0      = 32;

  // SUM in 128 bits, so any 2^32 int64 values add up exactly
  typedef struct {
    bit [OMQ_KEY_W-1:0]      key;
    bit [OMQ_KEY_NULL_W-1:0] nulls;
    longint unsigned         count     [OMQ_MAX_AGGS];
    bit signed [127:0]       sum       [OMQ_MAX_AGGS];
    longint                  min_value [OMQ_MAX_AGGS];
    longint                  max_value [OMQ_MAX_AGGS];
    bit                      seen      [OMQ_MAX_AGGS];
  } omq_group_t;

  // Home slot {hash[13:3], hash[1:0]} and bank pair hash[1:0] of a group
  // (Microarchitecture, section 8.4.1)
  function automatic int unsigned omq_ref_group_home(input omq_key_t key);
    bit [OMQ_HASH_W-1:0] hash = omq_ref_hash(key);
    return {hash[13:3], hash[1:0]};
  endfunction

  function automatic int unsigned omq_ref_group_pair(input omq_key_t key);
    bit [OMQ_HASH_W-1:0] hash = omq_ref_hash(key);
    return hash[1:0];
  endfunction

  function automatic byte unsigned omq_ref_agg_func(input omq_job_t job, input int unsigned agg);
    return job.oper[OMQ_OPER_AGG0+agg] & 8'h7;
  endfunction

  function automatic int unsigned omq_ref_agg_col(input omq_job_t job, input int unsigned agg);
    return (job.oper[OMQ_OPER_AGG0+agg] >> 4) & 8'h7;
  endfunction

  // Selected rows gathered into groups in order of first appearance
  function automatic void omq_ref_group_rows(ref omq_mem_t mem, input omq_desc_t desc,
                                             input omq_job_t job, ref omq_group_t groups[$]);
    longint unsigned rows  = desc.rows_a;
    int unsigned     keys  = job.oper[OMQ_OPER_KEYS];
    int unsigned     naggs = job.oper[OMQ_OPER_NAGGS];
    longint unsigned values[];
    bit              valid[];
    longint unsigned offsets[];
    byte unsigned    strings[];
    bit              selected[];
    int unsigned     index[omq_group_key_t];

    omq_ref_read_columns(mem, job, rows, values, valid, offsets, strings);
    omq_ref_eval(job, rows, values, valid, offsets, strings, selected);
    groups.delete();
    for (longint unsigned r = 0; r < rows; r++) begin
      omq_key_t                key   = '0;
      bit [OMQ_KEY_NULL_W-1:0] nulls = '0;
      int unsigned             pos   = 0;
      int unsigned             g;
      if (!selected[r]) continue;

      // Key
      for (int c = 0; c < keys; c++) begin
        int unsigned width = omq_ref_width(omq_ref_type(job, c));
        if (valid[c*rows+r]) key = omq_ref_key_put(key, pos, width, values[c*rows+r]);
        else nulls[c] = 1'b1;
        pos += width;
      end
      if (!index.exists({nulls, key})) begin
        omq_group_t fresh;
        fresh.key   = key;
        fresh.nulls = nulls;
        for (int a = 0; a < OMQ_MAX_AGGS; a++) begin
          fresh.count[a]     = 0;
          fresh.sum[a]       = 0;
          fresh.min_value[a] = 0;
          fresh.max_value[a] = 0;
          fresh.seen[a]      = 1'b0;
        end
        index[{nulls, key}] = groups.size();
        groups.push_back(fresh);
      end
      g = index[{nulls, key}];

      // Aggregates
      for (int a = 0; a < naggs; a++) begin
        int unsigned     col   = omq_ref_agg_col(job, a);
        bit              has   = valid[col*rows+r];
        longint          value = longint'(values[col*rows+r]);
        case (omq_ref_agg_func(job, a))
          OMQ_AGG_COUNT_STAR: groups[g].count[a]++;
          OMQ_AGG_COUNT:      if (has) groups[g].count[a]++;
          default: if (has) begin
            if (!groups[g].seen[a] || value < groups[g].min_value[a]) groups[g].min_value[a] = value;
            if (!groups[g].seen[a] || value > groups[g].max_value[a]) groups[g].max_value[a] = value;
            groups[g].sum[a]  = groups[g].sum[a] + 128'(signed'(value));
            groups[g].seen[a] = 1'b1;
          end
        endcase
      end
    end
  endfunction

  function automatic bit omq_ref_sum_overflow(input bit signed [127:0] sum);
    return sum > 128'sh7FFF_FFFF_FFFF_FFFF || sum < -128'sh8000_0000_0000_0000;
  endfunction

  // Record of one group (Interface Specification, section 6.5)
  function automatic omq_group_rec_t omq_ref_group_record(input omq_job_t job,
                                                          input omq_group_t group);
    omq_group_rec_t rec   = '0;
    int unsigned    naggs = job.oper[OMQ_OPER_NAGGS];
    rec[OMQ_KEY_W-1:0]                        = group.key;
    rec[8*OMQ_GROUP_KEY_NULL+:OMQ_KEY_NULL_W] = group.nulls;
    for (int a = 0; a < naggs; a++) begin
      longint unsigned field = 0;
      case (omq_ref_agg_func(job, a))
        OMQ_AGG_COUNT_STAR, OMQ_AGG_COUNT: field = group.count[a];
        OMQ_AGG_SUM: if (group.seen[a]) begin
          field = group.sum[a][63:0];
          rec[8*OMQ_GROUP_OVERFLOW+a] = omq_ref_sum_overflow(group.sum[a]);
        end
        OMQ_AGG_MIN: if (group.seen[a]) field = group.min_value[a];
        default:     if (group.seen[a]) field = group.max_value[a];
      endcase
      if (omq_ref_agg_func(job, a) > OMQ_AGG_COUNT && !group.seen[a])
        rec[8*OMQ_GROUP_AGG_NULL+a] = 1'b1;
      rec[8*(OMQ_GROUP_AGG0+8*a)+:64] = field;
    end
    return rec;
  endfunction

  // Records in ascending order of their bytes, byte 0 most significant
  function automatic void omq_ref_group_sort(ref omq_group_rec_t recs[$]);
    foreach (recs[i]) recs[i] = {<<8{recs[i]}};
    recs.sort();
    foreach (recs[i]) recs[i] = {<<8{recs[i]}};
  endfunction

  function automatic void omq_ref_group_bytes(ref omq_group_rec_t recs[$], ref byte unsigned out[]);
    out = new[OMQ_GROUP_REC_BYTES * recs.size()];
    foreach (recs[i])
      for (int b = 0; b < OMQ_GROUP_REC_BYTES; b++)
        out[OMQ_GROUP_REC_BYTES*i+b] = recs[i][8*b+:8];
  endfunction

  // Expected records of a GROUPBY job in canonical order, whatever the status
  function automatic void omq_ref_group_records(ref omq_mem_t mem, input omq_desc_t desc,
                                                input omq_job_t job,
                                                ref omq_group_rec_t recs[$]);
    omq_group_t groups[$];
    omq_ref_group_rows(mem, desc, job, groups);
    recs.delete();
    foreach (groups[g]) recs.push_back(omq_ref_group_record(job, groups[g]));
    omq_ref_group_sort(recs);
  endfunction

  // Groups of every partition
  function automatic void omq_ref_group_part_counts(ref omq_group_rec_t recs[$],
                                                    output int unsigned counts[OMQ_PARTS]);
    foreach (counts[p]) counts[p] = 0;
    foreach (recs[i]) counts[omq_ref_part(recs[i][OMQ_KEY_W-1:0])]++;
  endfunction

  // Status of a GROUPBY of the given groups. Past 8,192 groups a build with
  // partitioning restarts and checks its scratch area, then each partition
  // must hold 8,192 groups at most.
  function automatic byte unsigned omq_ref_group_status(input omq_desc_t desc,
                                                        input omq_job_t job,
                                                        ref omq_group_rec_t recs[$],
                                                        input int unsigned caps);
    int unsigned counts[OMQ_PARTS];
    if (recs.size() > OMQ_MAX_GROUPS) begin
      if (!caps[OMQ_CAPS_PARTITION]) return OMQ_ST_PART_OVERFLOW;
      if (desc.scratch_size < omq_ref_group_scratch(desc)) return OMQ_ST_SCRATCH_SMALL;
      if (omq_ref_scratch_bad(desc.scratch_addr, omq_ref_group_scratch(desc))) return OMQ_ST_BAD_JOB;
      omq_ref_group_part_counts(recs, counts);
      foreach (counts[p]) if (counts[p] > OMQ_MAX_GROUPS) return OMQ_ST_PART_OVERFLOW;
    end
    if (recs.size() > job.capacity) return OMQ_ST_CAPACITY;
    return OMQ_ST_OK;
  endfunction

  // Expected GROUPBY output, status OK, CAPACITY, PART_OVERFLOW or a scratch
  // fault of the restart. A job past both PART_OVERFLOW and CAPACITY reports
  // PART_OVERFLOW here, but the record may hold either code, so generators
  // keep clear of that case.
  function automatic void omq_ref_groupby(ref omq_mem_t mem, input omq_desc_t desc,
                                          input omq_job_t job, ref omq_mem_t exp_data,
                                          ref omq_mask_t exp_mask, output byte unsigned status,
                                          output longint unsigned rows_out,
                                          input int unsigned caps = 0);
    omq_group_rec_t recs[$];
    byte unsigned   out[];
    omq_ref_group_records(mem, desc, job, recs);
    rows_out = recs.size();
    status   = omq_ref_group_status(desc, job, recs, caps);
    if (status != OMQ_ST_OK) begin
      rows_out = 0;
      return;
    end
    omq_ref_group_bytes(recs, out);
    omq_exp_put_bytes(exp_data, exp_mask, job.out_addr, out.size(), out);
  endfunction

  // Puts the first count records of a GROUPBY output in memory into the
  // model's order. Other opcodes are left alone.
  function automatic void omq_ref_groupby_canon(ref omq_mem_t mem,
                                                input longint unsigned desc_addr,
                                                input longint unsigned count);
    omq_desc_t      desc;
    omq_job_t       job;
    byte unsigned   raw[];
    omq_group_rec_t recs[$];
    omq_ref_load(mem, desc_addr, desc, job);
    if (desc.opcode != OMQ_OP_GROUPBY || count == 0) return;
    omq_mem_read_bytes(mem, job.out_addr, OMQ_GROUP_REC_BYTES * count, raw);
    for (longint unsigned i = 0; i < count; i++) begin
      omq_group_rec_t rec;
      for (int b = 0; b < OMQ_GROUP_REC_BYTES; b++) rec[8*b+:8] = raw[OMQ_GROUP_REC_BYTES*i+b];
      recs.push_back(rec);
    end
    omq_ref_group_sort(recs);
    omq_ref_group_bytes(recs, raw);
    omq_mem_write_bytes(mem, job.out_addr, raw.size(), raw);
  endfunction

  // Output of any opcode in free order put into the model's order
  function automatic void omq_ref_canon(ref omq_mem_t mem, input longint unsigned desc_addr,
                                        input longint unsigned count);
    omq_ref_join_canon(mem, desc_addr, count);
    omq_ref_groupby_canon(mem, desc_addr, count);
  endfunction

  // --------------------------------------------------------------------------
  // SORT
  // --------------------------------------------------------------------------

  localparam int unsigned OMQ_SORT_RUN_ROWS  = 2048;
  localparam int unsigned OMQ_SORT_FAN_IN    = 16;
  localparam int unsigned OMQ_SORT_REC_BYTES = 32;

  // One key slot: null bit above a 64-bit order-preserving value
  localparam int unsigned OMQ_SORT_SLOT_W  = 65;
  localparam int unsigned OMQ_SORT_ORDER_W = OMQ_MAX_KEY_COLS * OMQ_SORT_SLOT_W + OMQ_ROW_W;

  typedef bit [OMQ_SORT_ORDER_W-1:0] omq_sort_order_t;

  function automatic bit omq_ref_sort_spills(input omq_desc_t desc);
    return desc.rows_a > OMQ_SORT_RUN_ROWS;
  endfunction

  // One scratch half: 32 x ROWS_A rounded up to a multiple of 128
  function automatic longint unsigned omq_ref_sort_half(input omq_desc_t desc);
    return (longint'(OMQ_SORT_REC_BYTES) * desc.rows_a + OMQ_BURST_BYTES - 1) &
           ~longint'(OMQ_BURST_BYTES - 1);
  endfunction

  function automatic int unsigned omq_ref_sort_col(input omq_job_t job, input int unsigned k);
    return job.oper[OMQ_OPER_SKEY0+k] & 8'h7;
  endfunction

  function automatic bit omq_ref_sort_descending(input omq_job_t job, input int unsigned k);
    return job.oper[OMQ_OPER_SKEY0+k][4];
  endfunction

  function automatic bit omq_ref_sort_nulls_first(input omq_job_t job, input int unsigned k);
    return job.oper[OMQ_OPER_SKEY0+k][5];
  endfunction

  function automatic int unsigned omq_ref_sort_topn(input omq_job_t job);
    int unsigned topn = 0;
    for (int b = 3; b >= 0; b--) topn = (topn << 8) | job.oper[OMQ_OPER_TOPN+b];
    return topn;
  endfunction

  // Value in unsigned order: the signed key of 6.4 with its sign bit
  // flipped, inverted for a descending key
  function automatic bit [63:0] omq_ref_sort_value(input byte unsigned type_code,
                                                   input longint unsigned raw,
                                                   input bit descending);
    bit [63:0] value = omq_ref_key(type_code, raw) ^ 64'h8000_0000_0000_0000;
    return descending ? ~value : value;
  endfunction

  // Order word of one row. A null slot keeps its value at zero, so two
  // nulls tie and the next key or the row id decides.
  function automatic omq_sort_order_t omq_ref_sort_order(input omq_job_t job,
                                                         input longint unsigned rows,
                                                         input longint unsigned row,
                                                         ref longint unsigned values[],
                                                         ref bit valid[]);
    omq_sort_order_t order = '0;
    int unsigned     keys  = job.oper[OMQ_OPER_KEYS];
    for (int k = 0; k < keys; k++) begin
      int unsigned col      = omq_ref_sort_col(job, k);
      bit          null_row = !valid[col*rows+row];
      bit          null_bit = null_row ^ omq_ref_sort_nulls_first(job, k);
      bit [63:0]   value    = '0;
      int unsigned top      = OMQ_SORT_ORDER_W - k * OMQ_SORT_SLOT_W;
      if (!null_row)
        value = omq_ref_sort_value(omq_ref_type(job, col), values[col*rows+row],
                                   omq_ref_sort_descending(job, k));
      order[top-1-:OMQ_SORT_SLOT_W] = {null_bit, value};
    end
    order[OMQ_ROW_W-1:0] = row;
    return order;
  endfunction

  // Selected row ids in sorted order, before TOPN and CAPACITY
  function automatic void omq_ref_sort_ids(ref omq_mem_t mem, input omq_desc_t desc,
                                           input omq_job_t job, ref int unsigned ids[$]);
    longint unsigned rows = desc.rows_a;
    longint unsigned values[];
    bit              valid[];
    longint unsigned offsets[];
    byte unsigned    strings[];
    bit              selected[];
    omq_sort_order_t orders[$];
    omq_ref_read_columns(mem, job, rows, values, valid, offsets, strings);
    omq_ref_eval(job, rows, values, valid, offsets, strings, selected);
    for (longint unsigned r = 0; r < rows; r++)
      if (selected[r]) orders.push_back(omq_ref_sort_order(job, rows, r, values, valid));
    orders.sort();
    ids.delete();
    foreach (orders[i]) ids.push_back(orders[i][OMQ_ROW_W-1:0]);
  endfunction

  // Row ids the job writes when it completes: every selected row, or the
  // first TOPN of them
  function automatic longint unsigned omq_ref_sort_count(input omq_job_t job,
                                                         input longint unsigned selected);
    int unsigned topn = omq_ref_sort_topn(job);
    if (topn > 0 && topn < selected) return topn;
    return selected;
  endfunction

  // Expected SORT output, status OK or CAPACITY
  function automatic void omq_ref_sort(ref omq_mem_t mem, input omq_desc_t desc,
                                       input omq_job_t job, ref omq_mem_t exp_data,
                                       ref omq_mask_t exp_mask, output byte unsigned status,
                                       output longint unsigned rows_out);
    int unsigned  ids[$];
    byte unsigned out[];
    omq_ref_sort_ids(mem, desc, job, ids);
    rows_out = omq_ref_sort_count(job, ids.size());
    if (rows_out > job.capacity) begin
      status   = OMQ_ST_CAPACITY;
      rows_out = 0;
      return;
    end
    status = OMQ_ST_OK;
    out    = new[4 * rows_out];
    for (longint unsigned i = 0; i < rows_out; i++)
      for (int b = 0; b < 4; b++) out[4*i+b] = 8'(ids[i] >> (8 * b));
    omq_exp_put_bytes(exp_data, exp_mask, job.out_addr, out.size(), out);
  endfunction

  // Scratch bytes a spilled SORT may write even when it completes: both
  // halves and nothing past them
  function automatic void omq_ref_sort_scratch(input omq_desc_t desc,
                                               ref omq_region_t regions[$]);
    if (desc.opcode != OMQ_OP_SORT || !omq_ref_sort_spills(desc)) return;
    omq_ref_add_region(regions, desc.scratch_addr, 2 * omq_ref_sort_half(desc));
  endfunction

  // Merge passes after run generation for n selected rows
  function automatic int unsigned omq_ref_sort_passes(input longint unsigned selected);
    longint unsigned runs   = (selected + OMQ_SORT_RUN_ROWS - 1) / OMQ_SORT_RUN_ROWS;
    int unsigned     passes = 1;
    while (runs > OMQ_SORT_FAN_IN) begin
      runs = (runs + OMQ_SORT_FAN_IN - 1) / OMQ_SORT_FAN_IN;
      passes++;
    end
    return passes;
  endfunction

  // --------------------------------------------------------------------------
  // Scratch area of any status
  // --------------------------------------------------------------------------

  // Scratch bytes a job may write whatever its status: the size that the
  // Interface Specification, section 6.7, requires of a partitioned JOIN, a
  // GROUPBY that restarts or a SORT of more than 2,048 rows. None for other
  // jobs, and none when SCRATCH_SIZE is below that size, because the job
  // then ends SCRATCH_SMALL before it uses the area.
  function automatic longint unsigned omq_ref_scratch_need(input omq_desc_t desc,
                                                           input bit restarts);
    longint unsigned need = 0;
    case (desc.opcode)
      OMQ_OP_JOIN:    if (omq_ref_join_partitioned(desc)) need = omq_ref_join_scratch(desc);
      OMQ_OP_GROUPBY: if (restarts) need = omq_ref_group_scratch(desc);
      OMQ_OP_SORT:    if (omq_ref_sort_spills(desc)) need = 2 * omq_ref_sort_half(desc);
      default:        ;
    endcase
    return desc.scratch_size < need ? 0 : need;
  endfunction

  // A sound GROUPBY that finds more than 8,192 groups in a build with
  // partitioning
  function automatic bit omq_ref_group_restarts(ref omq_mem_t mem, input omq_desc_t desc,
                                                input omq_job_t job, input int unsigned caps);
    omq_group_rec_t recs[$];
    if (desc.opcode != OMQ_OP_GROUPBY || desc.rows_a <= OMQ_MAX_GROUPS) return 1'b0;
    if (!caps[OMQ_CAPS_PARTITION] || omq_ref_check(desc, job, caps) != OMQ_ST_OK) return 1'b0;
    omq_ref_group_records(mem, desc, job, recs);
    return recs.size() > OMQ_MAX_GROUPS;
  endfunction

  // --------------------------------------------------------------------------
  // Job
  // --------------------------------------------------------------------------

  // Expected bytes of one job: outputs and record for OK, only the record
  // otherwise, with the output regions added to dontcare. A spilled SORT
  // or partitioned JOIN or GROUPBY that completes adds the scratch bytes it
  // may write to dontcare. The record goes
  // to cmpl_addr + 32 x index, cmpl_addr being the ring's CMPL base.
  function automatic void omq_ref_run(ref omq_mem_t mem, input longint unsigned desc_addr,
                                      input int unsigned ring, input int unsigned index,
                                      input longint unsigned cmpl_addr, input int unsigned caps,
                                      ref omq_mem_t exp_data, ref omq_mask_t exp_mask,
                                      ref omq_region_t dontcare[$],
                                      output byte unsigned status,
                                      output longint unsigned rows_out);
    omq_desc_t desc;
    omq_job_t  job;
    omq_ref_load(mem, desc_addr, desc, job);
    rows_out = 0;
    status   = omq_ref_check(desc, job, caps);

    // Operators
    if (status == OMQ_ST_OK) begin
      case (desc.opcode)
        OMQ_OP_FILTER: omq_ref_filter(mem, desc, job, exp_data, exp_mask, status, rows_out);
        OMQ_OP_JOIN:   omq_ref_join(mem, desc, job, exp_data, exp_mask, status, rows_out);
        OMQ_OP_GROUPBY:
        omq_ref_groupby(mem, desc, job, exp_data, exp_mask, status, rows_out, caps);
        default:       omq_ref_sort(mem, desc, job, exp_data, exp_mask, status, rows_out);
      endcase
    end

    if (status != OMQ_ST_OK)
      omq_ref_regions(desc, job, dontcare, omq_ref_group_restarts(mem, desc, job, caps));
    else begin
      omq_ref_sort_scratch(desc, dontcare);
      omq_ref_part_scratch(desc, rows_out, dontcare);
    end
    omq_ref_record(mem, desc_addr, ring, index, cmpl_addr, status, rows_out, 1'b1, exp_data,
                   exp_mask);
  endfunction

endpackage
