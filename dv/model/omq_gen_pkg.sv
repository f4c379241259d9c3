// ============================================================================
// omq_gen_pkg.sv : random and directed job generator
// ============================================================================

package omq_gen_pkg;

  import omq_ref_pkg::*;

  typedef struct {
    int unsigned     min_rows;
    int unsigned     max_rows;
    int unsigned     max_cols;
    int unsigned     max_leaves;
    int              sel_pct;
    int              null_pct;
    int unsigned     nullable_pct;
    int unsigned     project_pct;
    int unsigned     string_pct;
    int unsigned     small_cap_pct;
    int unsigned     exact_cap_pct;
    int unsigned     not_pct;
    bit              allow_like;
    int unsigned     down_pct;
    bit              junk;
    longint unsigned win_base;
    longint unsigned win_bytes;
  } omq_gen_knobs_t;

  // Job as built, with the status the builder aimed at and the CAPS bits
  // needed for that status to show
  typedef struct {
    longint unsigned desc_addr;
    longint unsigned job_addr;
    int unsigned     job_len;
    byte unsigned    opcode;
    int unsigned     rows;
    int unsigned     ncols;
    int unsigned     nleaves;
    int unsigned     nnodes;
    int unsigned     capacity;
    longint unsigned out_addr;
    longint unsigned user_tag;
    byte unsigned    col_type        [8];
    bit              nullable        [8];
    bit              project         [8];
    longint unsigned values_addr     [8];
    longint unsigned nulls_addr      [8];
    longint unsigned out_values_addr [8];
    longint unsigned out_nulls_addr  [8];
    int unsigned     n_out;
    omq_region_t     out_regions     [17];
    int unsigned     selected;
    int unsigned     rows_b;
    int unsigned     keys;
    int unsigned     jtype;
    byte unsigned    intended;
    int unsigned     caps_needed;
    string           text;
  } omq_gen_info_t;

  // Job contents before they are placed in memory
  typedef struct {
    int unsigned     rows;
    int unsigned     ncols;
    byte unsigned    type_code [8];
    bit              nullable  [8];
    bit              project   [8];
    int unsigned     null_pct  [8];
    int unsigned     spread    [8];
    int unsigned     nleaves;
    byte unsigned    leaf_col  [16];
    byte unsigned    leaf_op   [16];
    bit              const_set [16];
    longint unsigned const_a   [16];
    longint unsigned const_b   [16];
    bit              tree_set;
    byte unsigned    node_op   [15];
    byte unsigned    node_left [15];
    byte unsigned    node_right[15];
    byte unsigned    root;
    int unsigned     cap_mode;
    int unsigned     capacity;
    int              sel_pct;
    byte unsigned    pat_len;
    byte unsigned    pat       [64];
    byte unsigned    pat_class [64];
    int unsigned     str_min;
    int unsigned     str_max;
    int unsigned     str_bytes;
    int unsigned     str_down_pct;
    bit              pat_derive;
  } omq_gen_spec_t;

  // String bytes: short alphabet, letters around the folded range, any byte
  localparam int unsigned OMQ_STR_SHORT = 0;
  localparam int unsigned OMQ_STR_CASE  = 1;
  localparam int unsigned OMQ_STR_ANY   = 2;

  localparam int unsigned OMQ_CAP_ENOUGH = 0;
  localparam int unsigned OMQ_CAP_EXACT  = 1;
  localparam int unsigned OMQ_CAP_SMALL  = 2;
  localparam int unsigned OMQ_CAP_GIVEN  = 3;

  // CAPS of this build and of a full build
  localparam int unsigned OMQ_CAPS_BUILD = 32'h03;
  localparam int unsigned OMQ_CAPS_ALL   = 32'h1F;

  // --------------------------------------------------------------------------
  // Setup
  // --------------------------------------------------------------------------

  function automatic void omq_gen_seed(input int unsigned seed);
    process self = process::self();
    self.srandom(seed);
  endfunction

  function automatic omq_gen_knobs_t omq_gen_default_knobs();
    omq_gen_knobs_t knobs;
    knobs.min_rows      = 0;
    knobs.max_rows      = 3000;
    knobs.max_cols      = 8;
    knobs.max_leaves    = 16;
    knobs.sel_pct       = -1;
    knobs.null_pct      = -1;
    knobs.nullable_pct  = 50;
    knobs.project_pct   = 50;
    knobs.string_pct    = 10;
    knobs.small_cap_pct = 10;
    knobs.exact_cap_pct = 15;
    knobs.not_pct       = 25;
    knobs.allow_like    = 1'b0;
    knobs.down_pct      = 0;
    knobs.junk          = 1'b1;
    knobs.win_base      = 64'h0000_0001_0000_0000;
    knobs.win_bytes     = 64'h0000_0000_4000_0000;
    return knobs;
  endfunction

  function automatic int unsigned omq_gen_range(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit omq_gen_chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic longint unsigned omq_gen_rand64();
    return {$urandom, $urandom};
  endfunction

  // 128-byte aligned buffer inside the window, clear of every region in used
  function automatic longint unsigned omq_gen_alloc(ref omq_region_t used[$],
                                                    input omq_gen_knobs_t knobs,
                                                    input longint unsigned bytes);
    longint unsigned size   = bytes == 0 ? 128 : (bytes + 127) & ~64'd127;
    longint unsigned blocks = knobs.win_bytes / 128;
    omq_region_t     region;
    if (size > knobs.win_bytes) $fatal(1, "omq_gen_alloc: %0d bytes do not fit the window", bytes);
    for (int attempt = 0; attempt < 1000; attempt++) begin
      longint unsigned base = knobs.win_base + 128 * (omq_gen_rand64() % blocks);
      bit              clash = 1'b0;
      if (base + size > knobs.win_base + knobs.win_bytes) continue;
      foreach (used[i])
        if (base < used[i].base + used[i].bytes && used[i].base < base + size) begin
          clash = 1'b1;
          break;
        end
      if (clash) continue;
      region.base  = base;
      region.bytes = size;
      used.push_back(region);
      return base;
    end
    $fatal(1, "omq_gen_alloc: window full");
    return 0;
  endfunction

  function automatic void omq_gen_fill_random(ref omq_mem_t mem, input longint unsigned addr,
                                              input longint unsigned bytes);
    for (longint unsigned a = addr & ~64'd31; a < addr + bytes; a += 32) begin
      bit [255:0] word;
      for (int i = 0; i < 8; i++) word[32*i+:32] = $urandom;
      mem[a>>5] = word;
    end
  endfunction

  function automatic void omq_gen_write_desc(ref omq_mem_t mem, input longint unsigned desc_addr,
                                             input omq_desc_t desc);
    omq_mem_wr(mem, desc_addr + OMQ_DESC_OPCODE, 1, desc.opcode);
    omq_mem_wr(mem, desc_addr + OMQ_DESC_FLAGS, 1, desc.flags);
    omq_mem_wr(mem, desc_addr + OMQ_DESC_JOB_LEN, 4, desc.job_len);
    omq_mem_wr(mem, desc_addr + OMQ_DESC_JOB_ADDR, 8, desc.job_addr);
    omq_mem_wr(mem, desc_addr + OMQ_DESC_ROWS_A, 4, desc.rows_a);
    omq_mem_wr(mem, desc_addr + OMQ_DESC_ROWS_B, 4, desc.rows_b);
    omq_mem_wr(mem, desc_addr + OMQ_DESC_SCR_ADDR, 8, desc.scratch_addr);
    omq_mem_wr(mem, desc_addr + OMQ_DESC_SCR_SIZE, 8, desc.scratch_size);
    omq_mem_wr(mem, desc_addr + OMQ_DESC_TAG, 8, desc.user_tag);
  endfunction

  // --------------------------------------------------------------------------
  // Values
  // --------------------------------------------------------------------------

  function automatic longint unsigned omq_gen_mask(input byte unsigned type_code,
                                                   input longint unsigned raw);
    case (omq_ref_width(type_code))
      1:       return raw & 64'hFF;
      2:       return raw & 64'hFFFF;
      4:       return raw & 64'hFFFF_FFFF;
      default: return raw;
    endcase
  endfunction

  // Sign-extended constant of a raw column value
  function automatic longint unsigned omq_gen_const_of(input byte unsigned type_code,
                                                       input longint unsigned raw);
    if (type_code == OMQ_TYPE_DOUBLE) return raw;
    return longint'(omq_ref_key(type_code, raw));
  endfunction

  function automatic longint unsigned omq_gen_special_double();
    case ($urandom % 20)
      0:       return 64'h0000_0000_0000_0000;
      1:       return 64'h8000_0000_0000_0000;
      2:       return 64'h7FF8_0000_0000_0000;
      3:       return 64'h7FF0_0000_0000_0001;
      4:       return 64'hFFF8_0000_0000_0000;
      5:       return 64'h7FFF_FFFF_FFFF_FFFF;
      6:       return 64'hFFFF_FFFF_FFFF_FFFF;
      7:       return 64'h7FF4_0000_DEAD_BEEF;
      8:       return 64'h7FF0_0000_0000_0000;
      9:       return 64'hFFF0_0000_0000_0000;
      10:      return 64'h7FEF_FFFF_FFFF_FFFF;
      11:      return 64'hFFEF_FFFF_FFFF_FFFF;
      12:      return 64'h0010_0000_0000_0000;
      13:      return 64'h0000_0000_0000_0001;
      14:      return 64'h8000_0000_0000_0001;
      15:      return $realtobits(1.0e308);
      16:      return $realtobits(-1.0e308);
      17:      return $realtobits(1.0);
      18:      return $realtobits(-1.0);
      default: return $realtobits(0.5);
    endcase
  endfunction

  function automatic longint unsigned omq_gen_special_int(input byte unsigned type_code);
    int unsigned     bits = 8 * omq_ref_width(type_code);
    longint unsigned min_value = 64'h1 << (bits - 1);
    if (type_code == OMQ_TYPE_DATE && omq_gen_chance(50)) begin
      case ($urandom % 5)
        0:       return omq_gen_mask(type_code, -64'sd719162);
        1:       return 0;
        2:       return 2932896;
        3:       return 18262;
        default: return omq_gen_mask(type_code, -64'sd1);
      endcase
    end
    case ($urandom % 7)
      0:       return omq_gen_mask(type_code, min_value);
      1:       return omq_gen_mask(type_code, min_value - 1);
      2:       return 0;
      3:       return omq_gen_mask(type_code, -64'sd1);
      4:       return 1;
      5:       return omq_gen_mask(type_code, min_value + 1);
      default: return omq_gen_mask(type_code, min_value - 2);
    endcase
  endfunction

  // Raw value: spread 0 narrow range, 1 full range, 2 mostly special values
  function automatic longint unsigned omq_gen_value(input byte unsigned type_code,
                                                    input int unsigned spread);
    int unsigned pick = $urandom % 100;
    int          small_value = int'($urandom % 81) - 40;
    real         quarter = small_value / 4.0;
    if (type_code == OMQ_TYPE_DOUBLE) begin
      if (pick < 10 || (spread == 2 && pick < 50)) return omq_gen_special_double();
      if (spread == 1) return omq_gen_rand64();
      return $realtobits(quarter);
    end
    if (pick < 5 || (spread == 2 && pick < 50)) return omq_gen_special_int(type_code);
    if (spread == 1) return omq_gen_mask(type_code, omq_gen_rand64());
    return omq_gen_mask(type_code, longint'(small_value / 2));
  endfunction

  // Constant for a leaf: a value of the column, a special value or random
  function automatic longint unsigned omq_gen_pick_const(input byte unsigned type_code,
                                                         input int unsigned spread,
                                                         ref longint unsigned values[],
                                                         input longint unsigned base,
                                                         input int unsigned rows);
    if (rows > 0 && omq_gen_chance(60))
      return omq_gen_const_of(type_code, values[base+($urandom%rows)]);
    return omq_gen_const_of(type_code, omq_gen_value(type_code, omq_gen_chance(50) ? 2 : spread));
  endfunction

  // --------------------------------------------------------------------------
  // Random contents
  // --------------------------------------------------------------------------

  function automatic int unsigned omq_gen_rows(input omq_gen_knobs_t knobs);
    int unsigned rows;
    case ($urandom % 10)
      0:       rows = $urandom % 2;
      1, 2, 3: rows = omq_gen_range(2, 80);
      4, 5, 6: rows = omq_gen_range(2, 1100);
      default: rows = omq_gen_range(0, knobs.max_rows);
    endcase
    if (rows < knobs.min_rows) rows = knobs.min_rows;
    if (rows > knobs.max_rows) rows = knobs.max_rows;
    return rows;
  endfunction

  function automatic int unsigned omq_gen_null_pct(input omq_gen_knobs_t knobs);
    if (knobs.null_pct >= 0) return knobs.null_pct;
    case ($urandom % 6)
      0:       return 0;
      1:       return 1;
      2:       return 10;
      3:       return 50;
      4:       return 90;
      default: return 100;
    endcase
  endfunction

  function automatic void omq_gen_random_tree(ref omq_gen_spec_t spec, input int unsigned not_pct);
    byte unsigned pool[$];
    for (int l = 0; l < spec.nleaves; l++) pool.push_back(byte'(l));
    for (int i = 0; i + 1 < spec.nleaves; i++) begin
      int unsigned  a = $urandom % pool.size();
      byte unsigned left = pool[a];
      byte unsigned right;
      pool.delete(a);
      a     = $urandom % pool.size();
      right = pool[a];
      pool.delete(a);
      spec.node_op[i]    = $urandom % 2;
      spec.node_left[i]  = left | (omq_gen_chance(not_pct) ? 8'h80 : 8'h00);
      spec.node_right[i] = right | (omq_gen_chance(not_pct) ? 8'h80 : 8'h00);
      pool.push_back(byte'(OMQ_REF_NODE_BASE + i));
    end
    spec.root     = spec.nleaves == 0 ? 0 : pool[0] | (omq_gen_chance(not_pct) ? 8'h80 : 8'h00);
    spec.tree_set = 1'b1;
  endfunction

  function automatic void omq_gen_random_pattern(ref omq_gen_spec_t spec);
    string alphabet = "abAB_%x";
    spec.pat_len = omq_gen_range(0, 12);
    for (int i = 0; i < 64; i++) begin
      spec.pat[i]       = alphabet[$urandom%5];
      spec.pat_class[i] = OMQ_PAT_LITERAL;
      if (omq_gen_chance(15)) spec.pat_class[i] = OMQ_PAT_ANY_ONE;
      if (omq_gen_chance(15)) spec.pat_class[i] = OMQ_PAT_ANY_SEQ;
    end
  endfunction

  function automatic void omq_gen_random_spec(input omq_gen_knobs_t knobs,
                                              output omq_gen_spec_t spec);
    bit has_like = 1'b0;
    spec.rows  = omq_gen_rows(knobs);
    spec.ncols = omq_gen_range(1, knobs.max_cols);
    for (int c = 0; c < 8; c++) begin
      spec.type_code[c] = $urandom % 7;
      if (omq_gen_chance(knobs.string_pct)) spec.type_code[c] = OMQ_TYPE_STRING;
      spec.nullable[c] = omq_gen_chance(knobs.nullable_pct);
      spec.project[c]  = omq_gen_chance(knobs.project_pct) && spec.type_code[c] != OMQ_TYPE_STRING;
      spec.null_pct[c] = omq_gen_null_pct(knobs);
      spec.spread[c]   = $urandom % 3;
    end

    // Leaves
    case ($urandom % 8)
      0:       spec.nleaves = 0;
      1, 2:    spec.nleaves = 1;
      default: spec.nleaves = omq_gen_range(2, knobs.max_leaves);
    endcase
    if (spec.nleaves > knobs.max_leaves) spec.nleaves = knobs.max_leaves;
    for (int l = 0; l < 16; l++) begin
      spec.leaf_col[l]  = $urandom % spec.ncols;
      spec.const_set[l] = 1'b0;
      if (spec.type_code[spec.leaf_col[l]] == OMQ_TYPE_STRING) begin
        spec.leaf_op[l] = omq_gen_chance(50) ? OMQ_CMP_IS_NULL : OMQ_CMP_NOT_NULL;
        if (knobs.allow_like && !has_like && l < spec.nleaves && omq_gen_chance(60)) begin
          spec.leaf_op[l] = omq_gen_chance(50) ? OMQ_CMP_LIKE : OMQ_CMP_ILIKE;
          has_like        = 1'b1;
        end
      end else begin
        spec.leaf_op[l] = $urandom % 9;
      end
    end
    omq_gen_random_tree(spec, knobs.not_pct);
    omq_gen_random_pattern(spec);

    // Capacity
    spec.cap_mode = OMQ_CAP_ENOUGH;
    if (omq_gen_chance(knobs.exact_cap_pct)) spec.cap_mode = OMQ_CAP_EXACT;
    if (omq_gen_chance(knobs.small_cap_pct)) spec.cap_mode = OMQ_CAP_SMALL;
    spec.capacity     = 0;
    spec.sel_pct      = knobs.sel_pct;
    spec.str_min      = 0;
    spec.str_max      = 0;
    spec.str_bytes    = OMQ_STR_SHORT;
    spec.str_down_pct = 0;
    spec.pat_derive   = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Selectivity steering
  // --------------------------------------------------------------------------

  // Sorted keys of the non-null values of one column. The keys are sorted
  // as unsigned values with the sign bit flipped, which keeps the result
  // independent of how sort() treats a signed element type.
  function automatic void omq_gen_sorted_keys(input omq_gen_spec_t spec, input int unsigned col,
                                              ref longint unsigned values[], ref bit valid[],
                                              input int unsigned rows, ref longint keys[$]);
    longint unsigned biased[$];
    for (int unsigned r = 0; r < rows; r++)
      if (valid[col*rows+r])
        biased.push_back(omq_ref_key(spec.type_code[col], values[col*rows+r]) ^ 64'h8000_0000_0000_0000);
    biased.sort();
    keys.delete();
    foreach (biased[i]) keys.push_back(longint'(biased[i] ^ 64'h8000_0000_0000_0000));
  endfunction

  function automatic longint unsigned omq_gen_const_of_key(input byte unsigned type_code,
                                                           input longint key);
    if (type_code != OMQ_TYPE_DOUBLE) return key;
    if (key < 0) return key ^ 64'h7FFF_FFFF_FFFF_FFFF;
    return key;
  endfunction

  function automatic longint omq_gen_quantile(ref longint keys[$], input real q);
    int index;
    if (q < 0.0) q = 0.0;
    index = int'($floor(q * keys.size()));
    if (index >= keys.size()) return keys[keys.size()-1] + (keys[keys.size()-1] < 64'sh7FF0_0000_0000_0000 ? 1 : 0);
    return keys[index];
  endfunction

  // Leaf constants for a steering position t in 0 to 1
  function automatic void omq_gen_steer_consts(ref omq_job_t job, input omq_gen_spec_t spec,
                                               ref longint unsigned values[], ref bit valid[],
                                               input int unsigned rows, input real t,
                                               ref real lower[16]);
    for (int l = 0; l < job.nleaves; l++) begin
      longint       keys[$];
      int unsigned  col = job.leaf_col[l];
      byte unsigned type_code = spec.type_code[col];
      if (spec.const_set[l] || type_code == OMQ_TYPE_STRING) continue;
      omq_gen_sorted_keys(spec, col, values, valid, rows, keys);
      if (keys.size() == 0) continue;
      case (job.leaf_op[l])
        OMQ_CMP_LT, OMQ_CMP_LE:
          job.const_a[l] = omq_gen_const_of_key(type_code, omq_gen_quantile(keys, t));
        OMQ_CMP_GT, OMQ_CMP_GE:
          job.const_a[l] = omq_gen_const_of_key(type_code, omq_gen_quantile(keys, 1.0 - t));
        OMQ_CMP_BETWEEN: begin
          real low = lower[l] * (1.0 - t);
          job.const_a[l] = omq_gen_const_of_key(type_code, omq_gen_quantile(keys, low));
          job.const_b[l] = omq_gen_const_of_key(type_code, omq_gen_quantile(keys, low + t));
        end
        default: ;
      endcase
    end
  endfunction

  function automatic real omq_gen_measure(input omq_job_t job, ref longint unsigned values[],
                                          ref bit valid[], input int unsigned rows,
                                          ref longint unsigned offsets[],
                                          ref byte unsigned strings[]);
    bit          selected[];
    int unsigned count = 0;
    if (rows == 0) return 0.0;
    omq_ref_eval(job, rows, values, valid, offsets, strings, selected);
    foreach (selected[r]) if (selected[r]) count++;
    return $itor(count) / $itor(rows);
  endfunction

  // Bisection on t over a sample of the first rows
  function automatic void omq_gen_steer(ref omq_job_t job, input omq_gen_spec_t spec,
                                        ref longint unsigned values[], ref bit valid[],
                                        ref longint unsigned offsets[],
                                        ref byte unsigned strings[]);
    int unsigned     rows = spec.rows < 4096 ? spec.rows : 4096;
    longint unsigned sample_values[];
    bit              sample_valid[];
    real             target = $itor(spec.sel_pct) / 100.0;
    real             low = 0.0;
    real             high = 1.0;
    real             lower[16];
    if (rows == 0) return;
    for (int l = 0; l < 16; l++) lower[l] = $itor($urandom % 1000) / 1000.0;
    sample_values = new[rows * spec.ncols];
    sample_valid  = new[rows * spec.ncols];
    for (int c = 0; c < spec.ncols; c++)
      for (int unsigned r = 0; r < rows; r++) begin
        sample_values[c*rows+r] = values[c*spec.rows+r];
        sample_valid[c*rows+r]  = valid[c*spec.rows+r];
      end
    for (int step = 0; step < 12; step++) begin
      real t = (low + high) / 2.0;
      omq_gen_steer_consts(job, spec, sample_values, sample_valid, rows, t, lower);
      if (omq_gen_measure(job, sample_values, sample_valid, rows, offsets, strings) < target)
        low = t;
      else high = t;
    end
    omq_gen_steer_consts(job, spec, sample_values, sample_valid, rows, (low + high) / 2.0, lower);
  endfunction

  // --------------------------------------------------------------------------
  // Strings and LIKE patterns
  // --------------------------------------------------------------------------

  function automatic byte unsigned omq_gen_str_byte(input int unsigned mode);
    string alphabet = "aAbB_%x";
    case (mode)
      OMQ_STR_SHORT: return alphabet[$urandom%7];
      OMQ_STR_CASE: begin
        case ($urandom % 12)
          0, 1:    return "a";
          2, 3:    return "A";
          4:       return "b";
          5:       return "B";
          6:       return "z";
          7:       return "Z";
          8:       return 8'h40;
          9:       return 8'h5B;
          10:      return 8'h60;
          default: return 8'h7B;
        endcase
      end
      default: begin
        if (omq_gen_chance(50)) return omq_gen_str_byte(OMQ_STR_CASE);
        return 8'($urandom);
      end
    endcase
  endfunction

  // Offsets from 0 and the bytes they cover. With str_max zero, lengths are
  // 0 to 8 over the short alphabet. str_down_pct of the rows end below
  // their start, which makes them empty.
  function automatic void omq_gen_strings(input omq_gen_spec_t spec, ref longint unsigned offsets[],
                                          ref byte unsigned strings[]);
    int unsigned     rows = spec.rows;
    longint unsigned top  = 0;
    offsets    = new[rows + 1];
    offsets[0] = 0;
    if (spec.str_max == 0) begin
      for (int unsigned r = 0; r < rows; r++) offsets[r+1] = offsets[r] + ($urandom % 9);
      strings = new[offsets[rows]];
      foreach (strings[i]) strings[i] = omq_gen_str_byte(OMQ_STR_SHORT);
      return;
    end
    for (int unsigned r = 0; r < rows; r++) begin
      if (offsets[r] > 0 && omq_gen_chance(spec.str_down_pct))
        offsets[r+1] = offsets[r] - omq_gen_range(1, offsets[r] < 40 ? offsets[r] : 40);
      else offsets[r+1] = offsets[r] + omq_gen_range(spec.str_min, spec.str_max);
      if (offsets[r+1] > top) top = offsets[r+1];
    end
    strings = new[top];
    foreach (strings[i]) strings[i] = omq_gen_str_byte(spec.str_bytes);
  endfunction

  // Pattern from one string of the column: a slice of it with some bytes
  // turned into _ or %, case flipped for ILIKE, and the cut ends covered by
  // % or _ runs. Short slices match many rows of a small alphabet. A
  // pattern that would pass 64 bytes ends in %.
  function automatic void omq_gen_derive_pattern(ref omq_job_t job, ref longint unsigned offsets[],
                                                 ref byte unsigned strings[], ref bit valid[],
                                                 input longint unsigned base);
    byte unsigned    items[$];
    byte unsigned    kinds[$];
    longint unsigned first = 0;
    longint unsigned last  = 0;
    int unsigned     rows  = offsets.size() - 1;
    int unsigned     span;
    int unsigned     keep;
    int unsigned     cut_head;
    int unsigned     cut_tail;
    bit              fold  = 1'b0;

    for (int l = 0; l < job.nleaves; l++) if (job.leaf_op[l] == OMQ_CMP_ILIKE) fold = 1'b1;
    for (int attempt = 0; attempt < 8 && rows > 0; attempt++) begin
      int unsigned r = $urandom % rows;
      first = offsets[r];
      last  = offsets[r+1] > offsets[r] ? offsets[r+1] : offsets[r];
      if (last > first && valid[base+r]) break;
    end
    if (last <= first) return;

    // Short infix, short prefix, or most of the string
    span = last - first;
    case ($urandom % 4)
      0, 1: begin
        cut_head = $urandom % span;
        keep     = omq_gen_range(1, 4);
        cut_tail = span - cut_head > keep ? span - cut_head - keep : 0;
      end
      2: begin
        cut_head = 0;
        keep     = omq_gen_range(1, 3);
        cut_tail = span > keep ? span - keep : 0;
      end
      default: begin
        cut_head = omq_gen_chance(50) ? $urandom % span : 0;
        cut_tail = omq_gen_chance(50) ? $urandom % (span - cut_head) : 0;
      end
    endcase
    if (cut_head > 0) begin
      if (cut_head <= 3 && omq_gen_chance(50)) repeat (cut_head) begin
        items.push_back("_");
        kinds.push_back(OMQ_PAT_ANY_ONE);
      end else begin
        items.push_back("%");
        kinds.push_back(OMQ_PAT_ANY_SEQ);
      end
    end
    for (longint unsigned i = first + cut_head; i < last - cut_tail; i++) begin
      byte unsigned c    = strings[i];
      int unsigned  draw = $urandom % 100;
      if (fold && omq_gen_chance(30) && ((c >= "a" && c <= "z") || (c >= "A" && c <= "Z")))
        c ^= 8'h20;
      if (draw < 8) begin
        items.push_back("_");
        kinds.push_back(OMQ_PAT_ANY_ONE);
      end else if (draw < 14) begin
        items.push_back("%");
        kinds.push_back(OMQ_PAT_ANY_SEQ);
        i += $urandom % 3;
      end else begin
        items.push_back(c);
        kinds.push_back(draw < 20 ? 2'd3 : OMQ_PAT_LITERAL);
      end
    end
    if (cut_tail > 0 || omq_gen_chance(10)) begin
      items.push_back("%");
      kinds.push_back(OMQ_PAT_ANY_SEQ);
    end
    if (items.size() > OMQ_MAX_PATTERN) begin
      items = items[0:OMQ_MAX_PATTERN-1];
      kinds = kinds[0:OMQ_MAX_PATTERN-1];
      kinds[OMQ_MAX_PATTERN-1] = OMQ_PAT_ANY_SEQ;
      items[OMQ_MAX_PATTERN-1] = "%";
    end

    job.pat_len = items.size();
    foreach (items[i]) begin
      job.pat[i]       = items[i];
      job.pat_class[i] = kinds[i];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Placement
  // --------------------------------------------------------------------------

  function automatic void omq_gen_add_out(ref omq_gen_info_t info, input longint unsigned base,
                                          input longint unsigned bytes);
    info.out_regions[info.n_out].base  = base;
    info.out_regions[info.n_out].bytes = bytes;
    info.n_out++;
  endfunction

  // Places a spec in memory: data, job block and descriptor
  function automatic void omq_gen_build(ref omq_mem_t mem, ref omq_region_t used[$],
                                        input omq_gen_knobs_t knobs,
                                        input longint unsigned desc_addr,
                                        input omq_gen_spec_t spec, output omq_gen_info_t info);
    longint unsigned offsets[];
    byte unsigned    strings[];
    omq_gen_place(mem, used, knobs, desc_addr, spec, 1'b0, offsets, strings, info);
  endfunction

  // As omq_gen_build, with the offsets and bytes of every STRING column
  // given when strings_given is set. offsets holds rows + 1 entries, and
  // strings covers the largest of them.
  function automatic void omq_gen_place(ref omq_mem_t mem, ref omq_region_t used[$],
                                        input omq_gen_knobs_t knobs,
                                        input longint unsigned desc_addr,
                                        input omq_gen_spec_t spec, input bit strings_given,
                                        ref longint unsigned offsets[],
                                        ref byte unsigned strings[], output omq_gen_info_t info);
    int unsigned     rows = spec.rows;
    longint unsigned values[];
    bit              valid[];
    bit              selected[];
    int unsigned     count;
    longint unsigned records;
    omq_job_t        job;
    omq_desc_t       desc;
    int unsigned     last_section;
    byte unsigned    block[];
    int unsigned     like_col = 8;

    info.desc_addr   = desc_addr;
    info.opcode      = OMQ_OP_FILTER;
    info.rows        = rows;
    info.ncols       = spec.ncols;
    info.nleaves     = spec.nleaves;
    info.nnodes      = spec.nleaves == 0 ? 0 : spec.nleaves - 1;
    info.n_out       = 0;
    info.intended    = OMQ_ST_OK;
    info.caps_needed = 1 << OMQ_CAPS_FILTER;
    for (int l = 0; l < spec.nleaves; l++)
      if (omq_ref_is_like(spec.leaf_op[l])) begin
        like_col = spec.leaf_col[l];
        info.caps_needed |= 1 << OMQ_CAPS_LIKE;
      end

    // Column data
    values = new[rows * spec.ncols];
    valid  = new[rows * spec.ncols];
    for (int c = 0; c < spec.ncols; c++)
      for (int unsigned r = 0; r < rows; r++) begin
        values[c*rows+r] = omq_gen_value(spec.type_code[c], spec.spread[c]);
        valid[c*rows+r]  = !(spec.nullable[c] && omq_gen_chance(spec.null_pct[c]));
      end

    // Job block with every section decoded by the model
    job.ncols    = spec.ncols;
    job.nleaves  = spec.nleaves;
    job.nnodes   = info.nnodes;
    job.root     = spec.root;
    job.capacity = 0;
    job.pat_len  = spec.pat_len;
    for (int c = 0; c < 8; c++) begin
      job.col_type[c] = spec.type_code[c] | (spec.nullable[c] ? 8'h10 : 8'h00) |
                        (spec.project[c] ? 8'h20 : 8'h00);
      job.col_scale[c] = $urandom % 19;
    end
    for (int l = 0; l < 16; l++) begin
      int unsigned col = spec.leaf_col[l];
      job.leaf_col[l] = spec.leaf_col[l];
      job.leaf_op[l]  = spec.leaf_op[l];
      job.const_a[l]  = spec.const_a[l];
      job.const_b[l]  = spec.const_b[l];
      if (!spec.const_set[l] && col < spec.ncols && spec.type_code[col] != OMQ_TYPE_STRING) begin
        job.const_a[l] = omq_gen_pick_const(spec.type_code[col], spec.spread[col], values,
                                            col * rows, rows);
        job.const_b[l] = omq_gen_pick_const(spec.type_code[col], spec.spread[col], values,
                                            col * rows, rows);
        if (omq_gen_chance(80) &&
            omq_ref_key(spec.type_code[col], job.const_a[l]) >
            omq_ref_key(spec.type_code[col], job.const_b[l])) begin
          longint unsigned swap = job.const_a[l];
          job.const_a[l] = job.const_b[l];
          job.const_b[l] = swap;
        end
      end
    end
    for (int i = 0; i < 15; i++) begin
      job.node_op[i]    = spec.node_op[i];
      job.node_left[i]  = spec.node_left[i];
      job.node_right[i] = spec.node_right[i];
    end
    for (int i = 0; i < 64; i++) begin
      job.pat[i]       = spec.pat[i];
      job.pat_class[i] = spec.pat_class[i];
    end
    for (int i = 0; i < 32; i++) job.oper[i] = 0;

    // Strings of every STRING column share one layout
    if (!strings_given) omq_gen_strings(spec, offsets, strings);
    if (spec.pat_derive && like_col < 8)
      omq_gen_derive_pattern(job, offsets, strings, valid, like_col * rows);

    if (spec.sel_pct >= 0) omq_gen_steer(job, spec, values, valid, offsets, strings);

    // Capacity from the selected count
    omq_ref_eval(job, rows, values, valid, offsets, strings, selected);
    count = 0;
    foreach (selected[r]) if (selected[r]) count++;
    info.selected = count;
    case (spec.cap_mode)
      OMQ_CAP_EXACT: job.capacity = count;
      OMQ_CAP_SMALL: job.capacity = count == 0 ? 0 : $urandom % count;
      OMQ_CAP_GIVEN: job.capacity = spec.capacity;
      default:       job.capacity = omq_gen_chance(50) ? rows + ($urandom % 64) : 32'hFFFF_FFFF;
    endcase
    if (spec.cap_mode == OMQ_CAP_SMALL && count > 0) info.intended = OMQ_ST_CAPACITY;
    if (spec.cap_mode == OMQ_CAP_GIVEN && count > spec.capacity) info.intended = OMQ_ST_CAPACITY;
    records = job.capacity < rows ? job.capacity : rows;

    // Buffers
    job.out_addr = omq_gen_alloc(used, knobs, 4 * records);
    omq_gen_fill_random(mem, job.out_addr, 4 * records + 128);
    omq_gen_add_out(info, job.out_addr, 4 * records);
    for (int c = 0; c < 8; c++) begin
      int unsigned width = omq_ref_width(spec.type_code[c]);
      job.values[c]     = omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF;
      job.nulls[c]      = omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF;
      job.out_values[c] = omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF;
      job.out_nulls[c]  = omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF;
      if (!knobs.junk) begin
        job.values[c]     = 0;
        job.nulls[c]      = 0;
        job.out_values[c] = 0;
        job.out_nulls[c]  = 0;
      end
      if (c >= spec.ncols) continue;
      if (spec.type_code[c] == OMQ_TYPE_STRING) begin
        job.values[c] = omq_gen_alloc(used, knobs, 4 * (rows + 1));
        omq_gen_fill_random(mem, job.values[c], 4 * (rows + 1) + 128);
        omq_mem_write_values(mem, job.values[c], rows + 1, 4, offsets);
        job.out_values[c] = omq_gen_alloc(used, knobs, strings.size());
        omq_gen_fill_random(mem, job.out_values[c], strings.size() + 128);
        omq_mem_write_bytes(mem, job.out_values[c], strings.size(), strings);
      end else begin
        longint unsigned column[];
        column = new[rows];
        for (int unsigned r = 0; r < rows; r++) column[r] = values[c*rows+r];
        job.values[c] = omq_gen_alloc(used, knobs, width * rows);
        omq_gen_fill_random(mem, job.values[c], width * rows + 128);
        omq_mem_write_values(mem, job.values[c], rows, width, column);
      end
      if (spec.nullable[c]) begin
        byte unsigned bitmap[];
        bitmap = new[(rows + 7) / 8];
        foreach (bitmap[i]) bitmap[i] = $urandom;
        for (int unsigned r = 0; r < rows; r++) bitmap[r/8][r%8] = valid[c*rows+r];
        job.nulls[c] = omq_gen_alloc(used, knobs, bitmap.size());
        omq_gen_fill_random(mem, job.nulls[c], bitmap.size() + 128);
        omq_mem_write_bytes(mem, job.nulls[c], bitmap.size(), bitmap);
      end
      if (spec.project[c] && spec.type_code[c] != OMQ_TYPE_STRING) begin
        job.out_values[c] = omq_gen_alloc(used, knobs, width * records);
        omq_gen_fill_random(mem, job.out_values[c], width * records + 128);
        omq_gen_add_out(info, job.out_values[c], width * records);
        if (spec.nullable[c]) begin
          job.out_nulls[c] = omq_gen_alloc(used, knobs, (records + 7) / 8);
          omq_gen_fill_random(mem, job.out_nulls[c], (records + 7) / 8 + 128);
          omq_gen_add_out(info, job.out_nulls[c], (records + 7) / 8);
        end
      end
    end

    // Job block, junk past the used sections
    last_section = spec.ncols;
    if (spec.nleaves > 0) last_section = OMQ_SEC_LEAF0 + spec.nleaves - 1;
    if (spec.nleaves > 1) last_section = OMQ_SEC_NODE0 + (spec.nleaves - 2) / 8;
    if (like_col < 8) last_section = OMQ_SEC_LIKE;
    block = new[OMQ_JOB_MAX_BYTES];
    foreach (block[i]) block[i] = knobs.junk ? 8'($urandom) : 8'd0;
    omq_gen_pack_job(job, spec, knobs.junk, block);
    info.job_len = 32 * omq_gen_range(last_section + 1, 64);
    if (omq_gen_chance(50)) info.job_len = 32 * (last_section + 1);
    info.job_addr = omq_gen_alloc(used, knobs, OMQ_JOB_MAX_BYTES);
    omq_mem_write_bytes(mem, info.job_addr, OMQ_JOB_MAX_BYTES, block);

    // Descriptor, reserved fields and fields unused by FILTER as junk
    desc.opcode       = OMQ_OP_FILTER;
    desc.flags        = knobs.junk ? $urandom : 0;
    desc.job_len      = info.job_len;
    desc.job_addr     = info.job_addr;
    desc.rows_a       = rows;
    desc.rows_b       = knobs.junk ? $urandom : 0;
    desc.scratch_addr = knobs.junk ? omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF : 0;
    desc.scratch_size = knobs.junk ? omq_gen_rand64() : 0;
    desc.user_tag     = omq_gen_rand64();
    if (knobs.junk) omq_gen_fill_random(mem, desc_addr & ~64'd63, 64);
    omq_gen_write_desc(mem, desc_addr, desc);

    // Summary
    info.capacity = job.capacity;
    info.out_addr = job.out_addr;
    info.user_tag = desc.user_tag;
    for (int c = 0; c < 8; c++) begin
      info.col_type[c]        = spec.type_code[c];
      info.nullable[c]        = spec.nullable[c];
      info.project[c]         = spec.project[c];
      info.values_addr[c]     = job.values[c];
      info.nulls_addr[c]      = job.nulls[c];
      info.out_values_addr[c] = job.out_values[c];
      info.out_nulls_addr[c]  = job.out_nulls[c];
    end
    info.text = omq_gen_describe(info, job);
  endfunction

  function automatic void omq_gen_put(ref byte unsigned block[], input int unsigned pos,
                                      input int unsigned bytes, input longint unsigned value);
    for (int i = 0; i < bytes; i++) block[pos+i] = 8'(value >> (8 * i));
  endfunction

  // Encodes the decoded fields of job into block. Unused columns, leaves and
  // nodes keep the junk already in block when junk is set.
  function automatic void omq_gen_pack_job(input omq_job_t job, input omq_gen_spec_t spec,
                                           input bit junk, ref byte unsigned block[]);
    int unsigned keep_cols   = junk ? job.ncols : 8;
    int unsigned keep_leaves = junk ? job.nleaves : 16;
    int unsigned keep_nodes  = junk ? job.nnodes : 15;
    for (int i = 0; i < 32; i++) block[i] = 0;
    block[OMQ_HDR_NCOLS]   = job.ncols;
    block[OMQ_HDR_NLEAVES] = job.nleaves;
    block[OMQ_HDR_NNODES]  = job.nnodes;
    block[OMQ_HDR_ROOT]    = job.root;
    omq_gen_put(block, OMQ_HDR_CAPACITY, 4, job.capacity);
    omq_gen_put(block, OMQ_HDR_OUT_ADDR, 8, job.out_addr);
    for (int c = 0; c < 8; c++) begin
      int unsigned sec = (OMQ_SEC_COL0 + c) * OMQ_SECTION_BYTES;
      block[OMQ_HDR_COL_TYPE+c]  = c < keep_cols ? job.col_type[c] : 8'($urandom);
      block[OMQ_HDR_COL_SCALE+c] = job.col_scale[c];
      omq_gen_put(block, sec + OMQ_COL_VALUES, 8, job.values[c]);
      omq_gen_put(block, sec + OMQ_COL_NULLS, 8, job.nulls[c]);
      omq_gen_put(block, sec + OMQ_COL_OUT_VALUES, 8, job.out_values[c]);
      omq_gen_put(block, sec + OMQ_COL_OUT_NULLS, 8, job.out_nulls[c]);
    end
    for (int l = 0; l < keep_leaves; l++) begin
      int unsigned sec = (OMQ_SEC_LEAF0 + l) * OMQ_SECTION_BYTES;
      for (int i = 0; i < 32; i++) block[sec+i] = 0;
      block[sec+OMQ_LEAF_COLUMN] = job.leaf_col[l];
      block[sec+OMQ_LEAF_OPER]   = job.leaf_op[l];
      omq_gen_put(block, sec + OMQ_LEAF_CONST_A, 8, job.const_a[l]);
      omq_gen_put(block, sec + OMQ_LEAF_CONST_B, 8, job.const_b[l]);
    end
    for (int i = 0; i < keep_nodes; i++) begin
      int unsigned pos = (OMQ_SEC_NODE0 + i / 8) * OMQ_SECTION_BYTES + OMQ_NODE_BYTES * (i % 8);
      block[pos+OMQ_NODE_OPER]  = job.node_op[i];
      block[pos+OMQ_NODE_LEFT]  = job.node_left[i];
      block[pos+OMQ_NODE_RIGHT] = job.node_right[i];
      block[pos+3]              = 0;
    end
    for (int i = 0; i < 32; i++) block[OMQ_SEC_LIKE*OMQ_SECTION_BYTES+i] = 0;
    block[OMQ_SEC_LIKE*OMQ_SECTION_BYTES+OMQ_LIKE_LENGTH] = job.pat_len;
    for (int i = 0; i < 64; i++) begin
      int unsigned pos = OMQ_SEC_LIKE * OMQ_SECTION_BYTES + OMQ_LIKE_CLASSES + i / 4;
      block[OMQ_SEC_PATTERN0*OMQ_SECTION_BYTES+i] = job.pat[i];
      block[pos] = block[pos] | (job.pat_class[i] << (2 * (i % 4)));
    end
    for (int i = 0; i < 32; i++) block[OMQ_SEC_OPER*OMQ_SECTION_BYTES+i] = job.oper[i];
  endfunction

  function automatic string omq_gen_describe(input omq_gen_info_t info, input omq_job_t job);
    string text;
    text = $sformatf("rows %0d cols %0d leaves %0d cap %0d sel %0d types", info.rows, info.ncols,
                     info.nleaves, info.capacity, info.selected);
    for (int c = 0; c < info.ncols; c++)
      text = {text, $sformatf(" %0d%s%s", info.col_type[c], info.nullable[c] ? "n" : "",
                              info.project[c] ? "p" : "")};
    return text;
  endfunction

  // --------------------------------------------------------------------------
  // FILTER jobs
  // --------------------------------------------------------------------------

  // Random FILTER job with its descriptor at desc_addr
  function automatic void omq_gen_filter(ref omq_mem_t mem, ref omq_region_t used[$],
                                         input omq_gen_knobs_t knobs,
                                         input longint unsigned desc_addr,
                                         output omq_gen_info_t info);
    omq_gen_spec_t spec;
    omq_gen_random_spec(knobs, spec);
    omq_gen_build(mem, used, knobs, desc_addr, spec, info);
  endfunction

  // Random FILTER spec with one LIKE or ILIKE leaf on a STRING column at
  // like_col (random when 8 or more). Other leaves on that column test
  // for null. knobs.down_pct of the rows of some jobs have offsets that go
  // down.
  function automatic void omq_gen_like_spec(input omq_gen_knobs_t knobs, input int unsigned like_col,
                                            output omq_gen_spec_t spec);
    omq_gen_knobs_t plain = knobs;
    int unsigned    leaf;
    plain.string_pct = 0;
    plain.allow_like = 1'b0;
    omq_gen_random_spec(plain, spec);
    if (like_col >= 8) like_col = $urandom % spec.ncols;
    if (like_col >= spec.ncols) spec.ncols = like_col + 1;
    if (spec.nleaves == 0) begin
      spec.nleaves = 1;
      omq_gen_random_tree(spec, knobs.not_pct);
    end
    spec.type_code[like_col] = OMQ_TYPE_STRING;
    spec.project[like_col]   = 1'b0;
    leaf                     = $urandom % spec.nleaves;
    for (int l = 0; l < 16; l++) begin
      if (spec.leaf_col[l] >= spec.ncols) spec.leaf_col[l] = $urandom % spec.ncols;
      if (spec.leaf_col[l] == like_col)
        spec.leaf_op[l] = omq_gen_chance(50) ? OMQ_CMP_IS_NULL : OMQ_CMP_NOT_NULL;
    end
    spec.leaf_col[leaf] = like_col;
    spec.leaf_op[leaf]  = omq_gen_chance(50) ? OMQ_CMP_LIKE : OMQ_CMP_ILIKE;

    // String shapes
    case ($urandom % 7)
      0: begin
        spec.str_min = 0;
        spec.str_max = 8;
      end
      1: begin
        spec.str_min = 0;
        spec.str_max = 16;
      end
      2: begin
        spec.str_min = 0;
        spec.str_max = 40;
      end
      3: begin
        spec.str_min = 8;
        spec.str_max = 8;
      end
      4: begin
        spec.str_min = 16;
        spec.str_max = 16;
      end
      5: begin
        spec.str_min = 1;
        spec.str_max = 100;
      end
      default: begin
        spec.str_min = 0;
        spec.str_max = 300;
      end
    endcase
    spec.str_bytes    = $urandom % 3;
    spec.str_down_pct = omq_gen_chance(15) ? knobs.down_pct : 0;
    spec.pat_derive   = omq_gen_chance(80);
  endfunction

  function automatic void omq_gen_like_filter(ref omq_mem_t mem, ref omq_region_t used[$],
                                              input omq_gen_knobs_t knobs,
                                              input longint unsigned desc_addr,
                                              output omq_gen_info_t info);
    omq_gen_spec_t spec;
    omq_gen_like_spec(knobs, 8, spec);
    omq_gen_build(mem, used, knobs, desc_addr, spec, info);
  endfunction

  function automatic void omq_gen_plain_spec(input int unsigned rows, input int unsigned ncols,
                                             input byte unsigned type_code, input bit nullable,
                                             input bit project, output omq_gen_spec_t spec);
    spec.rows  = rows;
    spec.ncols = ncols;
    for (int c = 0; c < 8; c++) begin
      spec.type_code[c] = type_code;
      spec.nullable[c]  = nullable;
      spec.project[c]   = project;
      spec.null_pct[c]  = 10;
      spec.spread[c]    = 1;
    end
    spec.nleaves = 1;
    for (int l = 0; l < 16; l++) begin
      spec.leaf_col[l]  = 0;
      spec.leaf_op[l]   = OMQ_CMP_LT;
      spec.const_set[l] = 1'b0;
      spec.const_a[l]   = 0;
      spec.const_b[l]   = 0;
    end
    for (int i = 0; i < 15; i++) begin
      spec.node_op[i]    = 0;
      spec.node_left[i]  = 0;
      spec.node_right[i] = 0;
    end
    spec.root     = 0;
    spec.tree_set = 1'b1;
    spec.cap_mode = OMQ_CAP_ENOUGH;
    spec.capacity = 0;
    spec.sel_pct  = -1;
    spec.pat_len  = 0;
    for (int i = 0; i < 64; i++) begin
      spec.pat[i]       = 0;
      spec.pat_class[i] = 0;
    end
    spec.str_min      = 0;
    spec.str_max      = 0;
    spec.str_bytes    = OMQ_STR_SHORT;
    spec.str_down_pct = 0;
    spec.pat_derive   = 1'b0;
  endfunction

  // One leaf on one column of the given type
  function automatic void omq_gen_single_leaf(ref omq_mem_t mem, ref omq_region_t used[$],
                                              input omq_gen_knobs_t knobs,
                                              input longint unsigned desc_addr,
                                              input int unsigned rows,
                                              input byte unsigned type_code, input bit nullable,
                                              input byte unsigned oper,
                                              input longint unsigned const_a,
                                              input longint unsigned const_b,
                                              output omq_gen_info_t info);
    omq_gen_spec_t spec;
    omq_gen_plain_spec(rows, 1, type_code, nullable, type_code != OMQ_TYPE_STRING, spec);
    spec.spread[0]    = $urandom % 3;
    spec.null_pct[0]  = omq_gen_null_pct(knobs);
    spec.leaf_op[0]   = oper;
    spec.const_set[0] = 1'b1;
    spec.const_a[0]   = const_a;
    spec.const_b[0]   = const_b;
    omq_gen_build(mem, used, knobs, desc_addr, spec, info);
  endfunction

  // Chain of 15 nodes over 16 leaves
  function automatic void omq_gen_chain(ref omq_mem_t mem, ref omq_region_t used[$],
                                        input omq_gen_knobs_t knobs,
                                        input longint unsigned desc_addr, input int unsigned rows,
                                        output omq_gen_info_t info);
    omq_gen_spec_t spec;
    omq_gen_random_spec(knobs, spec);
    spec.rows    = rows;
    spec.nleaves = 16;
    for (int i = 0; i < 15; i++) begin
      spec.node_op[i]    = $urandom % 2;
      spec.node_left[i]  = (i == 0 ? 8'd0 : 8'(OMQ_REF_NODE_BASE + i - 1)) |
                           (omq_gen_chance(knobs.not_pct) ? 8'h80 : 8'h00);
      spec.node_right[i] = 8'(i + 1) | (omq_gen_chance(knobs.not_pct) ? 8'h80 : 8'h00);
    end
    spec.root = 8'(OMQ_REF_NODE_BASE + 14) | (omq_gen_chance(knobs.not_pct) ? 8'h80 : 8'h00);
    omq_gen_build(mem, used, knobs, desc_addr, spec, info);
  endfunction

  // ncols columns of one type, one leaf on column 0 steered to knobs.sel_pct
  function automatic void omq_gen_uniform(ref omq_mem_t mem, ref omq_region_t used[$],
                                          input omq_gen_knobs_t knobs,
                                          input longint unsigned desc_addr,
                                          input int unsigned rows, input int unsigned ncols,
                                          input byte unsigned type_code, input bit nullable,
                                          input bit project, output omq_gen_info_t info);
    omq_gen_spec_t spec;
    omq_gen_plain_spec(rows, ncols, type_code, nullable, project, spec);
    spec.sel_pct = knobs.sel_pct;
    omq_gen_build(mem, used, knobs, desc_addr, spec, info);
  endfunction

  // Bandwidth set: 0 one nullable INT64, 1 eight nullable columns, 2 eight
  // INT32, 3 four INT16, 4 eight INT8, 5 one INT8
  function automatic void omq_gen_bandwidth(ref omq_mem_t mem, ref omq_region_t used[$],
                                            input omq_gen_knobs_t knobs,
                                            input longint unsigned desc_addr,
                                            input int unsigned rows, input int unsigned variant,
                                            output omq_gen_info_t info);
    omq_gen_spec_t spec;
    case (variant)
      0:       omq_gen_plain_spec(rows, 1, OMQ_TYPE_INT64, 1'b1, 1'b1, spec);
      1: begin
        omq_gen_plain_spec(rows, 8, OMQ_TYPE_INT64, 1'b1, 1'b1, spec);
        for (int c = 0; c < 8; c++) spec.type_code[c] = c % 7;
      end
      2:       omq_gen_plain_spec(rows, 8, OMQ_TYPE_INT32, 1'b0, 1'b1, spec);
      3:       omq_gen_plain_spec(rows, 4, OMQ_TYPE_INT16, 1'b0, 1'b1, spec);
      4:       omq_gen_plain_spec(rows, 8, OMQ_TYPE_INT8, 1'b0, 1'b1, spec);
      default: omq_gen_plain_spec(rows, 1, OMQ_TYPE_INT8, 1'b0, 1'b1, spec);
    endcase
    spec.sel_pct = knobs.sel_pct < 0 ? 25 : knobs.sel_pct;
    omq_gen_build(mem, used, knobs, desc_addr, spec, info);
  endfunction

  // --------------------------------------------------------------------------
  // Malformed jobs, one builder per status code
  // --------------------------------------------------------------------------

  // Small valid FILTER job to corrupt
  function automatic void omq_gen_base(ref omq_mem_t mem, ref omq_region_t used[$],
                                       input omq_gen_knobs_t knobs,
                                       input longint unsigned desc_addr,
                                       output omq_gen_info_t info);
    omq_gen_knobs_t tight = knobs;
    omq_gen_spec_t  spec;
    tight.min_rows      = 1;
    tight.max_rows      = 200;
    tight.max_leaves    = 15;
    tight.small_cap_pct = 0;
    tight.string_pct    = 0;
    omq_gen_random_spec(tight, spec);
    if (spec.nleaves == 0) begin
      spec.nleaves = 1;
      omq_gen_random_tree(spec, knobs.not_pct);
    end
    spec.cap_mode = OMQ_CAP_ENOUGH;
    omq_gen_build(mem, used, tight, desc_addr, spec, info);
  endfunction

  // Job block with one STRING column carrying LIKE leaves
  function automatic void omq_gen_like_base(ref omq_mem_t mem, ref omq_region_t used[$],
                                            input omq_gen_knobs_t knobs,
                                            input longint unsigned desc_addr,
                                            input int unsigned likes,
                                            output omq_gen_info_t info);
    omq_gen_spec_t spec;
    omq_gen_plain_spec(omq_gen_range(1, 100), 2, OMQ_TYPE_STRING, 1'b1, 1'b0, spec);
    spec.type_code[1] = OMQ_TYPE_INT32;
    spec.nleaves      = likes + 1;
    for (int l = 0; l < spec.nleaves; l++) begin
      spec.leaf_col[l] = l == spec.nleaves - 1 ? 1 : 0;
      spec.leaf_op[l]  = l == spec.nleaves - 1 ? OMQ_CMP_GT : OMQ_CMP_LIKE + ($urandom % 2);
    end
    omq_gen_random_tree(spec, knobs.not_pct);
    omq_gen_random_pattern(spec);
    omq_gen_build(mem, used, knobs, desc_addr, spec, info);
  endfunction

  function automatic void omq_gen_set_job(ref omq_mem_t mem, input omq_gen_info_t info,
                                          input int unsigned pos, input int unsigned bytes,
                                          input longint unsigned value);
    omq_mem_wr(mem, info.job_addr + pos, bytes, value);
  endfunction

  function automatic void omq_gen_set_desc(ref omq_mem_t mem, input omq_gen_info_t info,
                                           input int unsigned pos, input int unsigned bytes,
                                           input longint unsigned value);
    omq_mem_wr(mem, info.desc_addr + pos, bytes, value);
  endfunction

  // Junk leaves past NLEAVES lose any LIKE operator, so that raising NLEAVES
  // does not bring in UNSUPPORTED
  function automatic void omq_gen_plain_leaves(ref omq_mem_t mem, input omq_gen_info_t info);
    for (int l = info.nleaves; l < 16; l++)
      omq_gen_set_job(mem, info, (OMQ_SEC_LEAF0 + l) * OMQ_SECTION_BYTES + OMQ_LEAF_OPER, 1,
                      $urandom % 9);
  endfunction

  // Lower-priority fault added half of the time: OUT_ADDR misaligned
  function automatic void omq_gen_extra_fault(ref omq_mem_t mem, input omq_gen_info_t info);
    if (omq_gen_chance(50)) omq_gen_set_job(mem, info, OMQ_HDR_OUT_ADDR, 8, info.out_addr + 32);
  endfunction

  function automatic void omq_gen_mark(ref omq_gen_info_t info, input byte unsigned status,
                                       input int unsigned caps_needed);
    info.intended    = status;
    info.caps_needed = caps_needed;
    info.text        = {info.text, $sformatf(" intended 0x%02h", status)};
  endfunction

  function automatic void omq_gen_bad_opcode(ref omq_mem_t mem, ref omq_region_t used[$],
                                             input omq_gen_knobs_t knobs,
                                             input longint unsigned desc_addr,
                                             output omq_gen_info_t info);
    byte unsigned opcode = omq_gen_chance(30) ? 0 : omq_gen_range(5, 255);
    omq_gen_base(mem, used, knobs, desc_addr, info);
    omq_gen_set_desc(mem, info, OMQ_DESC_OPCODE, 1, opcode);
    if (omq_gen_chance(50)) omq_gen_set_desc(mem, info, OMQ_DESC_JOB_LEN, 4, 0);
    info.opcode = opcode;
    omq_gen_mark(info, OMQ_ST_BAD_OPCODE, 0);
  endfunction

  // Operator section of a JOIN, GROUPBY or SORT job over the base columns
  function automatic void omq_gen_operator(ref omq_mem_t mem, ref omq_region_t used[$],
                                           input omq_gen_knobs_t knobs,
                                           ref omq_gen_info_t info,
                                           input byte unsigned opcode);
    longint unsigned scratch = omq_gen_alloc(used, knobs, 4096);
    int unsigned     sec     = OMQ_SEC_OPER * OMQ_SECTION_BYTES;
    omq_gen_set_desc(mem, info, OMQ_DESC_OPCODE, 1, opcode);
    omq_gen_set_desc(mem, info, OMQ_DESC_FLAGS, 1, 0);
    omq_gen_set_desc(mem, info, OMQ_DESC_SCR_ADDR, 8, scratch);
    omq_gen_set_desc(mem, info, OMQ_DESC_SCR_SIZE, 8, 4096);
    omq_gen_set_desc(mem, info, OMQ_DESC_ROWS_B, 4, info.rows);
    omq_gen_set_desc(mem, info, OMQ_DESC_JOB_LEN, 4, OMQ_JOB_MAX_BYTES);
    omq_gen_set_job(mem, info, OMQ_HDR_NCOLS, 1, 8);
    omq_gen_set_job(mem, info, OMQ_HDR_NLEAVES, 1, 0);
    omq_gen_set_job(mem, info, OMQ_HDR_NNODES, 1, 0);
    for (int c = 0; c < 8; c++) begin
      omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + c, 1, OMQ_TYPE_INT32);
      omq_gen_set_job(mem, info, (OMQ_SEC_COL0 + c) * OMQ_SECTION_BYTES + OMQ_COL_VALUES, 8,
                      info.out_addr);
    end
    for (int i = 0; i < 32; i++) omq_gen_set_job(mem, info, sec + i, 1, 0);
    omq_gen_set_job(mem, info, sec + OMQ_OPER_KEYS, 1, 1);
    if (opcode == OMQ_OP_SORT) omq_gen_set_job(mem, info, sec + OMQ_OPER_SKEY0, 1, 1);
    info.opcode = opcode;
  endfunction

  // variant 0 partitioned JOIN, 1 GROUPBY, 2 SORT, 3 LIKE leaf
  function automatic void omq_gen_unsupported(ref omq_mem_t mem, ref omq_region_t used[$],
                                              input omq_gen_knobs_t knobs,
                                              input longint unsigned desc_addr,
                                              input int unsigned variant,
                                              output omq_gen_info_t info);
    if (variant >= 3) begin
      omq_gen_like_base(mem, used, knobs, desc_addr, 1, info);
      omq_gen_extra_fault(mem, info);
      omq_gen_mark(info, OMQ_ST_UNSUPPORTED, 1 << OMQ_CAPS_FILTER);
      return;
    end
    omq_gen_base(mem, used, knobs, desc_addr, info);
    omq_gen_operator(mem, used, knobs, info, OMQ_OP_JOIN + variant);
    if (variant == 0) begin
      if (omq_gen_chance(50)) omq_gen_set_desc(mem, info, OMQ_DESC_FLAGS, 1, 8'h04);
      else omq_gen_set_desc(mem, info, OMQ_DESC_ROWS_A, 4, OMQ_TBL_ENTRIES + omq_gen_range(1, 4096));
    end
    omq_gen_extra_fault(mem, info);
    omq_gen_mark(info, OMQ_ST_UNSUPPORTED, 1 << OMQ_CAPS_FILTER);
  endfunction

  // Job block unusable: variant 0 JOB_LEN zero, 1 JOB_LEN not a multiple
  // of 32, 2 JOB_LEN above 2048, 3 JOB_ADDR unaligned, 4 JOB_ADDR at or
  // above 2^48
  function automatic void omq_gen_bad_block(ref omq_mem_t mem, ref omq_region_t used[$],
                                            input omq_gen_knobs_t knobs,
                                            input longint unsigned desc_addr,
                                            input int unsigned variant,
                                            output omq_gen_info_t info);
    omq_gen_base(mem, used, knobs, desc_addr, info);
    omq_gen_set_job(mem, info, OMQ_HDR_NCOLS, 1, omq_gen_range(9, 255));
    case (variant)
      0: omq_gen_set_desc(mem, info, OMQ_DESC_JOB_LEN, 4, 0);
      1: omq_gen_set_desc(mem, info, OMQ_DESC_JOB_LEN, 4, info.job_len - omq_gen_range(1, 31));
      2: omq_gen_set_desc(mem, info, OMQ_DESC_JOB_LEN, 4,
                          omq_gen_chance(50) ? 2080 : 32 * omq_gen_range(65, 1 << 20));
      3: omq_gen_set_desc(mem, info, OMQ_DESC_JOB_ADDR, 8, info.job_addr + omq_gen_range(1, 31));
      default:
        omq_gen_set_desc(mem, info, OMQ_DESC_JOB_ADDR, 8,
                         info.job_addr | (64'h1 << omq_gen_range(48, 63)));
    endcase
    omq_gen_mark(info, OMQ_ST_BAD_JOB, 1 << OMQ_CAPS_FILTER);
  endfunction

  function automatic void omq_gen_too_many_cols(ref omq_mem_t mem, ref omq_region_t used[$],
                                                input omq_gen_knobs_t knobs,
                                                input longint unsigned desc_addr,
                                                output omq_gen_info_t info);
    omq_gen_base(mem, used, knobs, desc_addr, info);
    omq_gen_set_job(mem, info, OMQ_HDR_NCOLS, 1, omq_gen_range(9, 255));
    if (omq_gen_chance(50)) begin
      omq_gen_set_job(mem, info, OMQ_HDR_NLEAVES, 1, omq_gen_range(17, 255));
      omq_gen_plain_leaves(mem, info);
    end
    omq_gen_extra_fault(mem, info);
    omq_gen_mark(info, OMQ_ST_TOO_MANY_COLS, 1 << OMQ_CAPS_FILTER);
  endfunction

  function automatic void omq_gen_too_many_leaves(ref omq_mem_t mem, ref omq_region_t used[$],
                                                  input omq_gen_knobs_t knobs,
                                                  input longint unsigned desc_addr,
                                                  output omq_gen_info_t info);
    byte unsigned nleaves = omq_gen_range(17, 255);
    omq_gen_base(mem, used, knobs, desc_addr, info);
    omq_gen_set_job(mem, info, OMQ_HDR_NLEAVES, 1, nleaves);
    omq_gen_plain_leaves(mem, info);
    if (omq_gen_chance(50)) omq_gen_set_job(mem, info, OMQ_HDR_NNODES, 1, nleaves - 1);
    omq_gen_extra_fault(mem, info);
    omq_gen_mark(info, OMQ_ST_TOO_MANY_LEAVES, 1 << OMQ_CAPS_FILTER);
  endfunction

  function automatic void omq_gen_pattern_long(ref omq_mem_t mem, ref omq_region_t used[$],
                                               input omq_gen_knobs_t knobs,
                                               input longint unsigned desc_addr,
                                               output omq_gen_info_t info);
    omq_gen_like_base(mem, used, knobs, desc_addr, 1, info);
    omq_gen_set_job(mem, info, OMQ_SEC_LIKE * OMQ_SECTION_BYTES + OMQ_LIKE_LENGTH, 1,
                    omq_gen_range(65, 255));
    omq_gen_set_desc(mem, info, OMQ_DESC_JOB_LEN, 4, OMQ_JOB_MAX_BYTES);
    omq_gen_extra_fault(mem, info);
    omq_gen_mark(info, OMQ_ST_PATTERN_LONG, (1 << OMQ_CAPS_FILTER) | (1 << OMQ_CAPS_LIKE));
  endfunction

  // variant 0 JOIN, 1 GROUPBY
  function automatic void omq_gen_key_wide(ref omq_mem_t mem, ref omq_region_t used[$],
                                           input omq_gen_knobs_t knobs,
                                           input longint unsigned desc_addr,
                                           input int unsigned variant,
                                           output omq_gen_info_t info);
    byte unsigned opcode = variant == 0 ? OMQ_OP_JOIN : OMQ_OP_GROUPBY;
    int unsigned  first  = variant == 0 && omq_gen_chance(50) ? 4 : 0;
    omq_gen_base(mem, used, knobs, desc_addr, info);
    omq_gen_operator(mem, used, knobs, info, opcode);
    omq_gen_set_job(mem, info, OMQ_SEC_OPER * OMQ_SECTION_BYTES + OMQ_OPER_KEYS, 1, 3);
    for (int k = 0; k < 3; k++)
      omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + first + k, 1,
                      k == 2 ? OMQ_TYPE_INT8 + $urandom % 4 : OMQ_TYPE_INT64);
    omq_gen_extra_fault(mem, info);
    omq_gen_mark(info, OMQ_ST_KEY_WIDE, 1 << (opcode - 1));
  endfunction

  function automatic void omq_gen_sort_key_wide(ref omq_mem_t mem, ref omq_region_t used[$],
                                                input omq_gen_knobs_t knobs,
                                                input longint unsigned desc_addr,
                                                output omq_gen_info_t info);
    int unsigned sec = OMQ_SEC_OPER * OMQ_SECTION_BYTES;
    omq_gen_base(mem, used, knobs, desc_addr, info);
    omq_gen_operator(mem, used, knobs, info, OMQ_OP_SORT);
    omq_gen_set_job(mem, info, sec + OMQ_OPER_KEYS, 1, 4);
    for (int k = 0; k < 4; k++) begin
      omq_gen_set_job(mem, info, sec + OMQ_OPER_SKEY0 + k, 1, k | ($urandom & 8'h30));
      omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + k, 1,
                      k == 3 ? OMQ_TYPE_INT8 + $urandom % 4 : OMQ_TYPE_DOUBLE);
    end
    omq_gen_extra_fault(mem, info);
    omq_gen_mark(info, OMQ_ST_SORT_KEY_WIDE, 1 << (OMQ_OP_SORT - 1));
  endfunction

  function automatic void omq_gen_sum_on_double(ref omq_mem_t mem, ref omq_region_t used[$],
                                                input omq_gen_knobs_t knobs,
                                                input longint unsigned desc_addr,
                                                output omq_gen_info_t info);
    int unsigned sec = OMQ_SEC_OPER * OMQ_SECTION_BYTES;
    int unsigned agg = $urandom % 3;
    omq_gen_base(mem, used, knobs, desc_addr, info);
    omq_gen_operator(mem, used, knobs, info, OMQ_OP_GROUPBY);
    omq_gen_set_job(mem, info, sec + OMQ_OPER_NAGGS, 1, 3);
    for (int a = 0; a < 3; a++)
      omq_gen_set_job(mem, info, sec + OMQ_OPER_AGG0 + a, 1,
                      a == agg ? (8'h50 | OMQ_AGG_SUM) : ((a + 1) << 4 | OMQ_AGG_COUNT));
    omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + 5, 1, OMQ_TYPE_DOUBLE | 8'h10);
    omq_gen_extra_fault(mem, info);
    omq_gen_mark(info, OMQ_ST_SUM_DOUBLE, 1 << (OMQ_OP_GROUPBY - 1));
  endfunction

  // CAPACITY: more rows selected than CAPACITY allows
  function automatic void omq_gen_capacity(ref omq_mem_t mem, ref omq_region_t used[$],
                                           input omq_gen_knobs_t knobs,
                                           input longint unsigned desc_addr,
                                           output omq_gen_info_t info);
    omq_gen_spec_t spec;
    omq_gen_plain_spec(omq_gen_range(2, 300), omq_gen_range(1, 8), $urandom % 7, 1'b1, 1'b1, spec);
    spec.nleaves  = 0;
    spec.cap_mode = OMQ_CAP_SMALL;
    omq_gen_build(mem, used, knobs, desc_addr, spec, info);
    omq_gen_mark(info, OMQ_ST_CAPACITY, 1 << OMQ_CAPS_FILTER);
  endfunction

  // Other malformed fields:
  //    0 NCOLS zero                  8 ROOT out of range
  //    1 type code above 7           9 leaf COLUMN not below NCOLS
  //    2 PROJECT on a STRING column 10 operator above 10
  //    3 NNODES not NLEAVES - 1     11 operator not allowed for the type
  //    4 NNODES with no leaves      12 two LIKE leaves
  //    5 reference to a missing leaf 13 used address not 128-byte aligned
  //    6 reference to a later node  14 used address at or above 2^48
  //    7 reference to a missing node 15 operator section out of limits
  localparam int unsigned OMQ_GEN_BAD_FIELDS = 16;

  function automatic void omq_gen_bad_field(ref omq_mem_t mem, ref omq_region_t used[$],
                                            input omq_gen_knobs_t knobs,
                                            input longint unsigned desc_addr,
                                            input int unsigned variant,
                                            output omq_gen_info_t info);
    int unsigned caps_needed = 1 << OMQ_CAPS_FILTER;
    int unsigned node_sec    = OMQ_SEC_NODE0 * OMQ_SECTION_BYTES;
    int unsigned leaf_sec;
    omq_desc_t   desc;
    omq_job_t    job;
    if (variant == 12) begin
      omq_gen_like_base(mem, used, knobs, desc_addr, 2, info);
      caps_needed |= 1 << OMQ_CAPS_LIKE;
    end else if (variant == 2 || variant == 11) begin
      omq_gen_like_base(mem, used, knobs, desc_addr, 0, info);
    end else omq_gen_base(mem, used, knobs, desc_addr, info);
    omq_gen_set_desc(mem, info, OMQ_DESC_JOB_LEN, 4, OMQ_JOB_MAX_BYTES);
    omq_ref_load(mem, desc_addr, desc, job);
    leaf_sec = (OMQ_SEC_LEAF0 + $urandom % job.nleaves) * OMQ_SECTION_BYTES;
    case (variant)
      0: omq_gen_set_job(mem, info, OMQ_HDR_NCOLS, 1, 0);
      1: omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + $urandom % job.ncols, 1,
                         omq_gen_range(8, 15) | ($urandom & 8'h30));
      2: omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE, 1, OMQ_TYPE_STRING | 8'h20);
      3: omq_gen_set_job(mem, info, OMQ_HDR_NNODES, 1,
                         omq_gen_chance(50) ? job.nleaves : job.nleaves - 2);
      4: begin
        omq_gen_set_job(mem, info, OMQ_HDR_NLEAVES, 1, 0);
        omq_gen_set_job(mem, info, OMQ_HDR_NNODES, 1, omq_gen_range(1, 15));
      end
      5, 6, 7: begin
        int unsigned node;
        byte unsigned bad;
        if (job.nleaves < 2) begin
          omq_gen_set_job(mem, info, OMQ_HDR_NLEAVES, 1, 2);
          omq_gen_set_job(mem, info, OMQ_HDR_NNODES, 1, 1);
          omq_gen_set_job(mem, info, OMQ_HDR_ROOT, 1, OMQ_REF_NODE_BASE);
          omq_gen_set_job(mem, info, (OMQ_SEC_LEAF0 + 1) * OMQ_SECTION_BYTES, 1, job.leaf_col[0]);
          omq_gen_set_job(mem, info, (OMQ_SEC_LEAF0 + 1) * OMQ_SECTION_BYTES + 1, 1, 8);
          omq_gen_set_job(mem, info, node_sec, 4, 32'h0000_0100);
          job.nleaves = 2;
          job.nnodes  = 1;
        end
        node = $urandom % job.nnodes;
        case (variant)
          5:       bad = omq_gen_range(job.nleaves, 15);
          6:       bad = OMQ_REF_NODE_BASE + omq_gen_range(node, job.nnodes - 1);
          default: bad = omq_gen_range(OMQ_REF_NODE_BASE + job.nnodes, 31);
        endcase
        omq_gen_set_job(mem, info, (OMQ_SEC_NODE0 + node / 8) * OMQ_SECTION_BYTES +
                        OMQ_NODE_BYTES * (node % 8) + ($urandom % 2 ? OMQ_NODE_LEFT
                                                                    : OMQ_NODE_RIGHT), 1,
                        bad | ($urandom & 8'h80));
      end
      8: omq_gen_set_job(mem, info, OMQ_HDR_ROOT, 1,
                         (omq_gen_chance(50) ? omq_gen_range(job.nleaves, 15)
                                             : omq_gen_range(OMQ_REF_NODE_BASE + job.nnodes, 31))
                         | ($urandom & 8'h80));
      9: omq_gen_set_job(mem, info, leaf_sec + OMQ_LEAF_COLUMN, 1, omq_gen_range(job.ncols, 255));
      10: omq_gen_set_job(mem, info, leaf_sec + OMQ_LEAF_OPER, 1, omq_gen_range(11, 255));
      11: begin
        omq_gen_set_job(mem, info, OMQ_SEC_LEAF0 * OMQ_SECTION_BYTES + OMQ_LEAF_COLUMN, 1, 0);
        omq_gen_set_job(mem, info, OMQ_SEC_LEAF0 * OMQ_SECTION_BYTES + OMQ_LEAF_OPER, 1,
                        $urandom % 7);
      end
      12: ;
      13, 14: begin
        longint unsigned bad_bits = variant == 13 ? 64'h1 << omq_gen_range(0, 6)
                                                  : 64'h1 << omq_gen_range(48, 63);
        int unsigned     col      = $urandom % job.ncols;
        int unsigned     sec      = (OMQ_SEC_COL0 + col) * OMQ_SECTION_BYTES;
        case ($urandom % 4)
          0: omq_gen_set_job(mem, info, OMQ_HDR_OUT_ADDR, 8, job.out_addr | bad_bits);
          1: omq_gen_set_job(mem, info, sec + OMQ_COL_VALUES, 8, job.values[col] | bad_bits);
          2: begin
            omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + col, 1, job.col_type[col] | 8'h10);
            omq_gen_set_job(mem, info, sec + OMQ_COL_NULLS, 8, job.nulls[col] | bad_bits);
          end
          default: begin
            if (omq_ref_type(job, col) == OMQ_TYPE_STRING) col = (col + 1) % job.ncols;
            sec = (OMQ_SEC_COL0 + col) * OMQ_SECTION_BYTES;
            if (omq_ref_type(job, col) == OMQ_TYPE_STRING || omq_gen_chance(50)) begin
              omq_gen_set_job(mem, info, OMQ_HDR_OUT_ADDR, 8, job.out_addr | bad_bits);
            end else begin
              bit nulls = omq_gen_chance(50);
              omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + col, 1,
                              job.col_type[col] | 8'h20 | (nulls ? 8'h10 : 8'h00));
              omq_gen_set_job(mem, info, sec + (nulls ? OMQ_COL_OUT_NULLS : OMQ_COL_OUT_VALUES),
                              8, (nulls ? job.out_nulls[col] : job.out_values[col]) | bad_bits);
            end
          end
        endcase
      end
      default: begin
        int unsigned sec = OMQ_SEC_OPER * OMQ_SECTION_BYTES;
        byte unsigned opcode = OMQ_OP_JOIN + $urandom % 3;
        omq_gen_operator(mem, used, knobs, info, opcode);
        caps_needed = 1 << (opcode - 1);
        case ($urandom % 3)
          0: omq_gen_set_job(mem, info, sec + OMQ_OPER_KEYS, 1,
                             omq_gen_chance(50) ? 0 : omq_gen_range(5, 255));
          1: omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + (opcode == OMQ_OP_SORT ? 1 : 0), 1,
                             OMQ_TYPE_STRING);
          default: begin
            if (opcode == OMQ_OP_GROUPBY)
              omq_gen_set_job(mem, info, sec + OMQ_OPER_NAGGS, 1, omq_gen_range(4, 255));
            else omq_gen_set_job(mem, info, OMQ_HDR_NCOLS, 1, opcode == OMQ_OP_JOIN ? 4 : 1);
            if (opcode == OMQ_OP_SORT)
              omq_gen_set_job(mem, info, sec + OMQ_OPER_SKEY0, 1, 8'h05);
          end
        endcase
      end
    endcase
    omq_gen_mark(info, OMQ_ST_BAD_JOB, caps_needed);
  endfunction

  // --------------------------------------------------------------------------
  // JOIN jobs
  // --------------------------------------------------------------------------

  // Layout of a JOIN job. Build keys are columns 0 to keys - 1, probe keys
  // columns 4 to 3 + keys, every other column below ncols is a filler.
  typedef struct {
    int unsigned  rows_a;
    int unsigned  rows_b;
    int unsigned  keys;
    int unsigned  jtype;
    int unsigned  ncols;
    byte unsigned type_code [8];
    bit           nullable  [8];
    int unsigned  cap_mode;
    int unsigned  capacity;
  } omq_gen_join_spec_t;

  // Key values: a pool of distinct build tuples, drawn uniformly or with a
  // Zipf-like skew, and probe rows that hit the pool at hit_pct
  typedef struct {
    int unsigned pool;
    bit          skewed;
    int unsigned hit_pct;
    int unsigned null_pct;
    int unsigned zero_null_pct;
  } omq_gen_key_knobs_t;

  localparam int unsigned OMQ_GEN_JOIN_BAD = 16;

  function automatic void omq_gen_join_plain_spec(input int unsigned rows_a,
                                                  input int unsigned rows_b,
                                                  input int unsigned keys,
                                                  input byte unsigned type_code,
                                                  input int unsigned jtype,
                                                  output omq_gen_join_spec_t spec);
    spec.rows_a   = rows_a;
    spec.rows_b   = rows_b;
    spec.keys     = keys;
    spec.jtype    = jtype;
    spec.ncols    = 4 + keys;
    spec.cap_mode = OMQ_CAP_ENOUGH;
    spec.capacity = 0;
    for (int c = 0; c < 8; c++) begin
      spec.type_code[c] = c % 4 < keys ? type_code : OMQ_TYPE_INT32;
      spec.nullable[c]  = 1'b0;
    end
  endfunction

  function automatic omq_gen_key_knobs_t omq_gen_key_default(input int unsigned pool);
    omq_gen_key_knobs_t kk;
    kk.pool          = pool;
    kk.skewed        = 1'b0;
    kk.hit_pct       = 70;
    kk.null_pct      = 10;
    kk.zero_null_pct = 50;
    return kk;
  endfunction

  // Another type of the same width
  function automatic byte unsigned omq_gen_same_width(input byte unsigned type_code);
    case (omq_ref_width(type_code))
      1:       return OMQ_TYPE_INT8;
      2:       return OMQ_TYPE_INT16;
      4:       return omq_gen_chance(50) ? OMQ_TYPE_INT32 : OMQ_TYPE_DATE;
      default: begin
        case ($urandom % 3)
          0:       return OMQ_TYPE_INT64;
          1:       return OMQ_TYPE_DECIMAL64;
          default: return OMQ_TYPE_DOUBLE;
        endcase
      end
    endcase
  endfunction

  // One to four key columns of mixed widths, 16 bytes at most, probe types
  // of the same widths, nullable columns and fillers of any type
  function automatic void omq_gen_join_random_spec(input omq_gen_knobs_t knobs,
                                                   input int unsigned jtype,
                                                   output omq_gen_join_spec_t spec);
    int unsigned width = 0;
    omq_gen_join_plain_spec(omq_gen_rows(knobs), omq_gen_rows(knobs), omq_gen_range(1, 4),
                            OMQ_TYPE_INT32, jtype, spec);
    for (int c = 0; c < spec.keys; c++) begin
      byte unsigned t = $urandom % 7;
      while (width + omq_ref_width(t) + (spec.keys - 1 - c) > OMQ_MAX_KEY_BYTES) t = $urandom % 3;
      width += omq_ref_width(t);
      spec.type_code[c]     = t;
      spec.type_code[4+c]   = omq_gen_same_width(t);
      spec.nullable[c]      = omq_gen_chance(knobs.nullable_pct);
      spec.nullable[4+c]    = omq_gen_chance(knobs.nullable_pct);
    end
    spec.ncols = omq_gen_range(4 + spec.keys, 8);
    for (int c = 0; c < 8; c++)
      if (c % 4 >= spec.keys) begin
        spec.type_code[c] = $urandom % 8;
        spec.nullable[c]  = omq_gen_chance(30);
      end
    if (omq_gen_chance(knobs.exact_cap_pct)) spec.cap_mode = OMQ_CAP_EXACT;
    if (omq_gen_chance(knobs.small_cap_pct)) spec.cap_mode = OMQ_CAP_SMALL;
  endfunction

  // Index into a pool of size entries, log-uniform when skewed so that the
  // first entries take most of the draws
  function automatic int unsigned omq_gen_pick(input int unsigned size, input bit skewed);
    real         u;
    int unsigned idx;
    if (!skewed) return $urandom % size;
    u   = $urandom / 4294967296.0;
    idx = int'($floor($exp(u * $ln(size + 1.0)))) - 1;
    return idx >= size ? size - 1 : idx;
  endfunction

  function automatic omq_key_t omq_gen_tuple_key(input omq_gen_join_spec_t spec,
                                                 input longint unsigned raw[4]);
    int unsigned         widths[4];
    bit                  valid[4];
    bit [OMQ_KEY_NULL_W-1:0] nulls;
    for (int c = 0; c < 4; c++) begin
      widths[c] = omq_ref_width(spec.type_code[c]);
      valid[c]  = 1'b1;
    end
    return omq_ref_join_key(spec.keys, widths, raw, valid, nulls);
  endfunction

  // Key column values of both sides, indexed c x rows + r. A null row holds
  // zero at zero_null_pct and junk otherwise.
  function automatic void omq_gen_join_keys(input omq_gen_join_spec_t spec,
                                            input omq_gen_key_knobs_t kk,
                                            ref longint unsigned build[], ref bit build_ok[],
                                            ref longint unsigned probe[], ref bit probe_ok[]);
    longint unsigned pool[$];
    bit              seen[omq_key_t];
    int unsigned     spread[4];
    int unsigned     tuples = 0;
    for (int c = 0; c < 4; c++) spread[c] = $urandom % 3;

    // Distinct tuples
    for (int attempt = 0; attempt < 4 * kk.pool + 16 && tuples < kk.pool; attempt++) begin
      longint unsigned raw[4];
      omq_key_t        key;
      for (int c = 0; c < 4; c++)
        raw[c] = c < spec.keys ? omq_gen_value(spec.type_code[c], spread[c]) : 0;
      key = omq_gen_tuple_key(spec, raw);
      if (seen.exists(key)) continue;
      seen[key] = 1'b1;
      for (int c = 0; c < 4; c++) pool.push_back(raw[c]);
      tuples++;
    end

    // Build side from the pool
    build    = new[spec.keys * spec.rows_a];
    build_ok = new[spec.keys * spec.rows_a];
    for (int unsigned r = 0; r < spec.rows_a; r++) begin
      int unsigned idx = tuples == 0 ? 0 : omq_gen_pick(tuples, kk.skewed);
      for (int c = 0; c < spec.keys; c++) begin
        int unsigned i = c * spec.rows_a + r;
        build[i]    = tuples == 0 ? omq_gen_value(spec.type_code[c], 1) : pool[4*idx+c];
        build_ok[i] = !(spec.nullable[c] && omq_gen_chance(kk.null_pct));
        if (!build_ok[i] && omq_gen_chance(kk.zero_null_pct)) build[i] = 0;
      end
    end

    // Probe side, hits from the pool and fresh values otherwise
    probe    = new[spec.keys * spec.rows_b];
    probe_ok = new[spec.keys * spec.rows_b];
    for (int unsigned r = 0; r < spec.rows_b; r++) begin
      bit          hit = tuples > 0 && omq_gen_chance(kk.hit_pct);
      int unsigned idx = hit ? omq_gen_pick(tuples, kk.skewed) : 0;
      for (int c = 0; c < spec.keys; c++) begin
        int unsigned i = c * spec.rows_b + r;
        probe[i]    = hit ? pool[4*idx+c] : omq_gen_value(spec.type_code[4+c], spread[c]);
        probe_ok[i] = !(spec.nullable[4+c] && omq_gen_chance(kk.null_pct));
        if (!probe_ok[i] && omq_gen_chance(kk.zero_null_pct)) probe[i] = 0;
      end
    end
  endfunction

  // Keys of one side as the model forms them
  function automatic void omq_gen_side_keys(input omq_gen_join_spec_t spec, input int unsigned first,
                                            input int unsigned rows, ref longint unsigned values[],
                                            ref bit valid[], ref omq_key_t key[],
                                            ref bit is_null[]);
    int unsigned widths[4];
    for (int c = 0; c < 4; c++) widths[c] = omq_ref_width(spec.type_code[first+c]);
    key     = new[rows];
    is_null = new[rows];
    for (int unsigned r = 0; r < rows; r++) begin
      longint unsigned         raw[4];
      bit                      ok[4];
      bit [OMQ_KEY_NULL_W-1:0] nulls;
      for (int c = 0; c < 4; c++) begin
        raw[c] = c < spec.keys ? values[c*rows+r] : 0;
        ok[c]  = c < spec.keys ? valid[c*rows+r] : 1'b1;
      end
      key[r]     = omq_ref_join_key(spec.keys, widths, raw, ok, nulls);
      is_null[r] = nulls != 0;
    end
  endfunction

  function automatic longint unsigned omq_gen_join_count(input omq_gen_join_spec_t spec,
                                                         ref longint unsigned build[],
                                                         ref bit build_ok[],
                                                         ref longint unsigned probe[],
                                                         ref bit probe_ok[]);
    omq_key_t        build_key[];
    bit              build_null[];
    omq_key_t        probe_key[];
    bit              probe_null[];
    longint unsigned records[$];
    omq_gen_side_keys(spec, 0, spec.rows_a, build, build_ok, build_key, build_null);
    omq_gen_side_keys(spec, 4, spec.rows_b, probe, probe_ok, probe_key, probe_null);
    omq_ref_join_records(spec.jtype, build_key, build_null, probe_key, probe_null, records);
    return records.size();
  endfunction

  // One column and its bitmap in memory, values indexed c x rows + r
  function automatic void omq_gen_put_column(ref omq_mem_t mem, ref omq_region_t used[$],
                                             input omq_gen_knobs_t knobs, input int unsigned c,
                                             input byte unsigned type_code, input bit nullable,
                                             input int unsigned rows,
                                             ref longint unsigned values[], ref bit valid[],
                                             output longint unsigned values_addr,
                                             output longint unsigned nulls_addr);
    int unsigned     width = omq_ref_width(type_code);
    longint unsigned column[];
    byte unsigned    bitmap[];
    column = new[rows];
    for (int unsigned r = 0; r < rows; r++) column[r] = values[c*rows+r];
    values_addr = omq_gen_alloc(used, knobs, width * rows);
    omq_gen_fill_random(mem, values_addr, width * rows + 128);
    omq_mem_write_values(mem, values_addr, rows, width, column);
    nulls_addr = omq_gen_rand64() & 64'h0000_FFFF_FFFF_FF80;
    if (!nullable) return;
    bitmap = new[(rows + 7) / 8];
    foreach (bitmap[i]) bitmap[i] = $urandom;
    for (int unsigned r = 0; r < rows; r++) bitmap[r/8][r%8] = valid[c*rows+r];
    nulls_addr = omq_gen_alloc(used, knobs, bitmap.size());
    omq_gen_fill_random(mem, nulls_addr, bitmap.size() + 128);
    omq_mem_write_bytes(mem, nulls_addr, bitmap.size(), bitmap);
  endfunction

  // Places a JOIN job: key columns, fillers, job block and descriptor
  function automatic void omq_gen_join_build(ref omq_mem_t mem, ref omq_region_t used[$],
                                             input omq_gen_knobs_t knobs,
                                             input longint unsigned desc_addr,
                                             input omq_gen_join_spec_t spec,
                                             ref longint unsigned build[], ref bit build_ok[],
                                             ref longint unsigned probe[], ref bit probe_ok[],
                                             output omq_gen_info_t info);
    int unsigned     width = omq_ref_join_width(spec.jtype);
    longint unsigned count;
    longint unsigned bound;
    longint unsigned records;
    longint unsigned scratch;
    byte unsigned    block[];
    omq_desc_t       desc;

    info.desc_addr   = desc_addr;
    info.opcode      = OMQ_OP_JOIN;
    info.rows        = spec.rows_a;
    info.rows_b      = spec.rows_b;
    info.keys        = spec.keys;
    info.jtype       = spec.jtype;
    info.ncols       = spec.ncols;
    info.nleaves     = 0;
    info.nnodes      = 0;
    info.n_out       = 0;
    info.intended    = OMQ_ST_OK;
    info.caps_needed = 1 << OMQ_CAPS_JOIN;

    // Capacity from the record count
    count         = omq_gen_join_count(spec, build, build_ok, probe, probe_ok);
    info.selected = count;
    case (spec.cap_mode)
      OMQ_CAP_EXACT: info.capacity = count;
      OMQ_CAP_SMALL: info.capacity = count == 0 ? 0 : $urandom % count;
      OMQ_CAP_GIVEN: info.capacity = spec.capacity;
      default:       info.capacity = omq_gen_chance(80) ? count + ($urandom % 64) : 32'hFFFF_FFFF;
    endcase
    if (count > info.capacity) info.intended = OMQ_ST_CAPACITY;

    // Output sized for what the engine may write, capped for an unbounded
    // CAPACITY so that a large join does not take the whole window
    bound   = spec.jtype < 2 && spec.rows_a > 1 ? longint'(spec.rows_a) * spec.rows_b : spec.rows_b;
    records = info.capacity < bound ? info.capacity : bound;
    if (records > count + 1024) records = count + 1024;
    info.out_addr = omq_gen_alloc(used, knobs, width * records);
    omq_gen_fill_random(mem, info.out_addr, width * records + 128);
    omq_gen_add_out(info, info.out_addr, width * count);

    // Columns
    for (int c = 0; c < 8; c++) begin
      info.col_type[c]        = spec.type_code[c];
      info.nullable[c]        = spec.nullable[c];
      info.project[c]         = 1'b0;
      info.values_addr[c]     = omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF;
      info.nulls_addr[c]      = omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF;
      info.out_values_addr[c] = omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF;
      info.out_nulls_addr[c]  = omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF;
      if (c >= spec.ncols) continue;
      if (c % 4 < spec.keys && c < 4)
        omq_gen_put_column(mem, used, knobs, c, spec.type_code[c], spec.nullable[c], spec.rows_a,
                           build, build_ok, info.values_addr[c], info.nulls_addr[c]);
      else if (c % 4 < spec.keys)
        omq_gen_put_column(mem, used, knobs, c - 4, spec.type_code[c], spec.nullable[c],
                           spec.rows_b, probe, probe_ok, info.values_addr[c], info.nulls_addr[c]);
      else begin
        info.values_addr[c] = omq_gen_alloc(used, knobs, 128);
        omq_gen_fill_random(mem, info.values_addr[c], 128);
        if (spec.nullable[c]) begin
          info.nulls_addr[c] = omq_gen_alloc(used, knobs, 128);
          omq_gen_fill_random(mem, info.nulls_addr[c], 128);
        end
      end
    end

    // Job block: header, column table and operator section, junk elsewhere
    block = new[OMQ_JOB_MAX_BYTES];
    foreach (block[i]) block[i] = knobs.junk ? 8'($urandom) : 8'd0;
    for (int i = 0; i < OMQ_SECTION_BYTES; i++) block[i] = 0;
    block[OMQ_HDR_NCOLS]   = spec.ncols;
    block[OMQ_HDR_NLEAVES] = 0;
    block[OMQ_HDR_NNODES]  = 0;
    block[OMQ_HDR_ROOT]    = knobs.junk ? 8'($urandom) : 8'd0;
    omq_gen_put(block, OMQ_HDR_CAPACITY, 4, info.capacity);
    omq_gen_put(block, OMQ_HDR_OUT_ADDR, 8, info.out_addr);
    for (int c = 0; c < 8; c++) begin
      int unsigned sec = (OMQ_SEC_COL0 + c) * OMQ_SECTION_BYTES;
      block[OMQ_HDR_COL_TYPE+c]  = c < spec.ncols ? spec.type_code[c] |
                                                   (spec.nullable[c] ? 8'h10 : 8'h00)
                                                 : 8'($urandom);
      block[OMQ_HDR_COL_SCALE+c] = $urandom % 19;
      omq_gen_put(block, sec + OMQ_COL_VALUES, 8, info.values_addr[c]);
      omq_gen_put(block, sec + OMQ_COL_NULLS, 8, info.nulls_addr[c]);
      omq_gen_put(block, sec + OMQ_COL_OUT_VALUES, 8, info.out_values_addr[c]);
      omq_gen_put(block, sec + OMQ_COL_OUT_NULLS, 8, info.out_nulls_addr[c]);
    end
    block[OMQ_SEC_OPER*OMQ_SECTION_BYTES+OMQ_OPER_KEYS] = spec.keys;
    info.job_len = 32 * omq_gen_range(OMQ_SEC_OPER + 1, OMQ_SECTIONS);
    if (omq_gen_chance(50)) info.job_len = 32 * (OMQ_SEC_OPER + 1);
    info.job_addr = omq_gen_alloc(used, knobs, OMQ_JOB_MAX_BYTES);
    omq_mem_write_bytes(mem, info.job_addr, OMQ_JOB_MAX_BYTES, block);

    // Descriptor with a scratch area that a partitioned join would need
    scratch           = 32 * (longint'(spec.rows_a) + spec.rows_b) + 16384;
    desc.opcode       = OMQ_OP_JOIN;
    desc.flags        = spec.jtype | (knobs.junk ? 8'($urandom) & 8'hF8 : 8'h00);
    desc.job_len      = info.job_len;
    desc.job_addr     = info.job_addr;
    desc.rows_a       = spec.rows_a;
    desc.rows_b       = spec.rows_b;
    desc.scratch_addr = omq_gen_alloc(used, knobs, scratch);
    desc.scratch_size = scratch;
    desc.user_tag     = omq_gen_rand64();
    if (knobs.junk) omq_gen_fill_random(mem, desc_addr & ~64'd63, 64);
    omq_gen_write_desc(mem, desc_addr, desc);
    info.user_tag = desc.user_tag;

    info.text = $sformatf("join type %0d rows %0d x %0d keys %0d cap %0d records %0d types",
                          spec.jtype, spec.rows_a, spec.rows_b, spec.keys, info.capacity, count);
    for (int c = 0; c < spec.ncols; c++)
      info.text = {info.text, $sformatf(" %0d%s", spec.type_code[c], spec.nullable[c] ? "n" : "")};
  endfunction

  // Random JOIN of the given type
  function automatic void omq_gen_join(ref omq_mem_t mem, ref omq_region_t used[$],
                                       input omq_gen_knobs_t knobs,
                                       input longint unsigned desc_addr, input int unsigned jtype,
                                       input bit skewed, output omq_gen_info_t info);
    omq_gen_join_spec_t spec;
    omq_gen_key_knobs_t kk;
    longint unsigned    build[];
    bit                 build_ok[];
    longint unsigned    probe[];
    bit                 probe_ok[];
    omq_gen_join_random_spec(knobs, jtype, spec);
    kk          = omq_gen_key_default(omq_gen_range(1, spec.rows_a + 1));
    kk.skewed   = skewed;
    kk.hit_pct  = omq_gen_range(0, 100);
    kk.null_pct = omq_gen_null_pct(knobs);

    // Few keys over a short build, so that the output stays small
    if (omq_gen_chance(25)) begin
      kk.pool     = omq_gen_range(1, 8);
      spec.rows_a = spec.rows_a > 64 ? 64 : spec.rows_a;
    end
    omq_gen_join_keys(spec, kk, build, build_ok, probe, probe_ok);
    omq_gen_join_build(mem, used, knobs, desc_addr, spec, build, build_ok, probe, probe_ok, info);
  endfunction

  // Single int64 key columns on both sides from explicit values
  function automatic void omq_gen_join_int64(ref omq_mem_t mem, ref omq_region_t used[$],
                                             input omq_gen_knobs_t knobs,
                                             input longint unsigned desc_addr,
                                             input int unsigned jtype,
                                             ref longint unsigned build[],
                                             ref longint unsigned probe[],
                                             output omq_gen_info_t info);
    omq_gen_join_spec_t spec;
    bit                 build_ok[];
    bit                 probe_ok[];
    omq_gen_join_plain_spec(build.size(), probe.size(), 1, OMQ_TYPE_INT64, jtype, spec);
    build_ok = new[build.size()];
    probe_ok = new[probe.size()];
    foreach (build_ok[i]) build_ok[i] = 1'b1;
    foreach (probe_ok[i]) probe_ok[i] = 1'b1;
    omq_gen_join_build(mem, used, knobs, desc_addr, spec, build, build_ok, probe, probe_ok, info);
  endfunction

  // --------------------------------------------------------------------------
  // Crafted JOIN keys
  // --------------------------------------------------------------------------

  function automatic int unsigned omq_gen_home64(input longint unsigned value);
    return omq_ref_home({64'd0, value});
  endfunction

  // Distinct int64 keys whose home slot is home
  function automatic void omq_gen_home_keys(input int unsigned home, input int unsigned count,
                                            ref longint unsigned keys[$]);
    bit taken[longint unsigned];
    keys.delete();
    while (keys.size() < count) begin
      longint unsigned value = omq_gen_rand64();
      if (omq_gen_home64(value) != home || taken.exists(value)) continue;
      taken[value] = 1'b1;
      keys.push_back(value);
    end
  endfunction

  // For every int64 key another one of the same home, none of them equal
  // to a key of the list or to each other
  function automatic void omq_gen_home_mates(ref longint unsigned keys[$],
                                             ref longint unsigned mates[$]);
    longint unsigned spare[];
    bit              have[];
    bit              taken[longint unsigned];
    spare = new[OMQ_TBL_ENTRIES];
    have  = new[OMQ_TBL_ENTRIES];
    foreach (keys[i]) taken[keys[i]] = 1'b1;
    for (int i = 0; i < 4 * OMQ_TBL_ENTRIES; i++) begin
      longint unsigned value = omq_gen_rand64();
      int unsigned     home  = omq_gen_home64(value);
      if (taken.exists(value)) continue;
      spare[home] = value;
      have[home]  = 1'b1;
    end
    mates.delete();
    foreach (keys[i]) begin
      int unsigned home = omq_gen_home64(keys[i]);
      while (!have[home] || taken.exists(spare[home])) begin
        longint unsigned value = omq_gen_rand64();
        if (omq_gen_home64(value) == home) begin
          spare[home] = value;
          have[home]  = 1'b1;
        end
      end
      taken[spare[home]] = 1'b1;
      mates.push_back(spare[home]);
      have[home] = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Malformed JOIN jobs
  // --------------------------------------------------------------------------

  // Variants, with the status expected:
  //    0 key columns of 17 to 24 bytes      KEY_WIDE
  //    1 NLEAVES 1 with a sound leaf        BAD_JOB
  //    2 NCOLS 3 + KEYS                     BAD_JOB
  //    3 STRING build key                   BAD_JOB
  //    4 STRING probe key                   BAD_JOB
  //    5 probe key narrower than its build  BAD_JOB
  //    6 KEYS 0                             BAD_JOB
  //    7 KEYS above 4                       BAD_JOB
  //    8 OUT_ADDR not 128-byte aligned      BAD_JOB
  //    9 key VALUES not aligned             BAD_JOB
  //   10 key NULLS not aligned              BAD_JOB
  //   11 JOB_LEN unusable                   BAD_JOB
  //   12 SCRATCH_ADDR at or above 2^48      BAD_JOB
  //   13 ROWS_A above 16,384                UNSUPPORTED
  //   14 FLAGS bit 2                        UNSUPPORTED
  //   15 filler type code above 7           BAD_JOB
  function automatic void omq_gen_join_bad(ref omq_mem_t mem, ref omq_region_t used[$],
                                           input omq_gen_knobs_t knobs,
                                           input longint unsigned desc_addr,
                                           input int unsigned variant,
                                           output omq_gen_info_t info);
    omq_gen_join_spec_t spec;
    omq_gen_key_knobs_t kk;
    longint unsigned    build[];
    bit                 build_ok[];
    longint unsigned    probe[];
    bit                 probe_ok[];
    int unsigned        keys   = variant == 0 ? 2 : omq_gen_range(1, 2);
    byte unsigned       status = OMQ_ST_BAD_JOB;
    int unsigned        oper   = OMQ_SEC_OPER * OMQ_SECTION_BYTES;
    omq_gen_join_plain_spec(omq_gen_range(1, 100), omq_gen_range(1, 100), keys,
                            variant == 0 ? OMQ_TYPE_INT64 : OMQ_TYPE_INT32, $urandom % 4, spec);
    spec.nullable[0] = 1'b1;
    spec.nullable[4] = omq_gen_chance(50);
    kk = omq_gen_key_default(20);
    omq_gen_join_keys(spec, kk, build, build_ok, probe, probe_ok);
    omq_gen_join_build(mem, used, knobs, desc_addr, spec, build, build_ok, probe, probe_ok, info);
    case (variant)
      0: begin
        byte unsigned t = OMQ_TYPE_INT8 + $urandom % 4;
        omq_gen_set_job(mem, info, oper + OMQ_OPER_KEYS, 1, 3);
        omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + 2, 1, t);
        omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + 6, 1, t);
        status = OMQ_ST_KEY_WIDE;
      end
      1: begin
        int unsigned leaf = OMQ_SEC_LEAF0 * OMQ_SECTION_BYTES;
        omq_gen_set_job(mem, info, OMQ_HDR_NLEAVES, 1, 1);
        omq_gen_set_job(mem, info, OMQ_HDR_NNODES, 1, 0);
        omq_gen_set_job(mem, info, OMQ_HDR_ROOT, 1, 0);
        omq_gen_set_job(mem, info, leaf + OMQ_LEAF_COLUMN, 1, 0);
        omq_gen_set_job(mem, info, leaf + OMQ_LEAF_OPER, 1, OMQ_CMP_EQ);
      end
      2: omq_gen_set_job(mem, info, OMQ_HDR_NCOLS, 1, 3 + keys);
      3: omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + $urandom % keys, 1, OMQ_TYPE_STRING);
      4: omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + 4 + $urandom % keys, 1, OMQ_TYPE_STRING);
      5: omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + 4, 1,
                         omq_gen_chance(50) ? OMQ_TYPE_INT16 : OMQ_TYPE_INT8);
      6: omq_gen_set_job(mem, info, oper + OMQ_OPER_KEYS, 1, 0);
      7: begin
        omq_gen_set_job(mem, info, oper + OMQ_OPER_KEYS, 1, omq_gen_range(5, 255));
        omq_gen_set_job(mem, info, OMQ_HDR_NCOLS, 1, 8);
        for (int c = 0; c < 8; c++) omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + c, 1, OMQ_TYPE_INT32);
      end
      8: omq_gen_set_job(mem, info, OMQ_HDR_OUT_ADDR, 8, info.out_addr + 32 * omq_gen_range(1, 3));
      9: begin
        int unsigned col = omq_gen_chance(50) ? 0 : 4;
        omq_gen_set_job(mem, info, (OMQ_SEC_COL0 + col) * OMQ_SECTION_BYTES + OMQ_COL_VALUES, 8,
                        info.values_addr[col] + (64'h1 << omq_gen_range(0, 6)));
      end
      10: omq_gen_set_job(mem, info, OMQ_SEC_COL0 * OMQ_SECTION_BYTES + OMQ_COL_NULLS, 8,
                          info.nulls_addr[0] + (64'h1 << omq_gen_range(0, 6)));
      11: omq_gen_set_desc(mem, info, OMQ_DESC_JOB_LEN, 4,
                           omq_gen_chance(50) ? 0 : info.job_len + omq_gen_range(1, 31));
      12: omq_gen_set_desc(mem, info, OMQ_DESC_SCR_ADDR, 8, 64'h1 << omq_gen_range(48, 63));
      13, 14: begin
        if (variant == 13)
          omq_gen_set_desc(mem, info, OMQ_DESC_ROWS_A, 4,
                           omq_gen_chance(50) ? OMQ_TBL_ENTRIES + 1 : omq_gen_range(16385, 1 << 24));
        else omq_gen_set_desc(mem, info, OMQ_DESC_FLAGS, 1, spec.jtype | 8'h04);
        if (omq_gen_chance(50)) omq_gen_set_desc(mem, info, OMQ_DESC_JOB_LEN, 4, 0);
        status = OMQ_ST_UNSUPPORTED;
      end
      default: omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + 3, 1, omq_gen_range(8, 15));
    endcase
    omq_gen_mark(info, status, 1 << OMQ_CAPS_JOIN);
  endfunction

  // --------------------------------------------------------------------------
  // GROUPBY jobs
  // --------------------------------------------------------------------------

  // Layout of a GROUPBY job. Key columns are 0 to keys - 1, the other
  // columns below ncols feed the aggregates and the predicate.
  typedef struct {
    int unsigned  rows;
    int unsigned  keys;
    int unsigned  ncols;
    byte unsigned type_code [8];
    bit           nullable  [8];
    int unsigned  null_pct  [8];
    int unsigned  spread    [8];
    int unsigned  groups;
    bit           every_key;
    bit           skewed;
    int unsigned  collide;
    int unsigned  home;
    int unsigned  naggs;
    byte unsigned agg_func  [3];
    int unsigned  agg_col   [3];
    int unsigned  nleaves;
    int unsigned  cap_mode;
    int unsigned  capacity;
  } omq_gen_grp_spec_t;

  // Key placement: free, every pool key on home slot spec.home, or every
  // pool key on bank pair spec.home mod 4
  localparam int unsigned OMQ_GRP_FREE      = 0;
  localparam int unsigned OMQ_GRP_SAME_HOME = 1;
  localparam int unsigned OMQ_GRP_SAME_PAIR = 2;

  // Aggregate column spreads beyond those of omq_gen_value
  localparam int unsigned OMQ_GRP_EXTREME   = 3;
  localparam int unsigned OMQ_GRP_MIN_ONLY  = 4;

  localparam int unsigned OMQ_GEN_GRP_BAD   = 14;

  function automatic void omq_gen_grp_plain_spec(input int unsigned rows, input int unsigned keys,
                                                 input byte unsigned key_type,
                                                 input int unsigned groups,
                                                 output omq_gen_grp_spec_t spec);
    spec.rows      = rows;
    spec.keys      = keys;
    spec.ncols     = keys;
    spec.groups    = groups;
    spec.every_key = 1'b1;
    spec.skewed    = 1'b0;
    spec.collide   = OMQ_GRP_FREE;
    spec.home      = 0;
    spec.naggs     = 0;
    spec.nleaves   = 0;
    spec.cap_mode  = OMQ_CAP_ENOUGH;
    spec.capacity  = 0;
    for (int c = 0; c < 8; c++) begin
      spec.type_code[c] = c < keys ? key_type : OMQ_TYPE_INT64;
      spec.nullable[c]  = 1'b0;
      spec.null_pct[c]  = 0;
      spec.spread[c]    = 1;
    end
    for (int a = 0; a < 3; a++) begin
      spec.agg_func[a] = OMQ_AGG_COUNT_STAR;
      spec.agg_col[a]  = 0;
    end
  endfunction

  // Adds one aggregate on a new column of the given type, or on column
  // col when col is below ncols
  function automatic void omq_gen_grp_add_agg(ref omq_gen_grp_spec_t spec,
                                              input byte unsigned func, input int unsigned col,
                                              input byte unsigned type_code, input bit nullable,
                                              input int unsigned null_pct,
                                              input int unsigned spread);
    if (col >= spec.ncols) begin
      col                  = spec.ncols;
      spec.type_code[col]  = type_code;
      spec.nullable[col]   = nullable;
      spec.null_pct[col]   = null_pct;
      spec.spread[col]     = spread;
      spec.ncols++;
    end
    spec.agg_func[spec.naggs] = func;
    spec.agg_col[spec.naggs]  = col;
    spec.naggs++;
  endfunction

  function automatic bit omq_gen_grp_summable(input byte unsigned type_code);
    return type_code == OMQ_TYPE_INT64 || type_code == OMQ_TYPE_DECIMAL64;
  endfunction

  // Random layout: one to four key columns of mixed widths, zero to three
  // aggregates of every function, nullable columns and a predicate
  function automatic void omq_gen_grp_random_spec(input omq_gen_knobs_t knobs,
                                                  output omq_gen_grp_spec_t spec);
    int unsigned width = 0;
    int unsigned extra;
    int unsigned sums[$];
    omq_gen_grp_plain_spec(omq_gen_rows(knobs), omq_gen_range(1, 4), OMQ_TYPE_INT32, 1, spec);

    // Keys
    for (int c = 0; c < spec.keys; c++) begin
      byte unsigned t = $urandom % 7;
      while (width + omq_ref_width(t) + (spec.keys - 1 - c) > OMQ_MAX_KEY_BYTES) t = $urandom % 3;
      width += omq_ref_width(t);
      spec.type_code[c] = t;
      spec.nullable[c]  = omq_gen_chance(knobs.nullable_pct);
      spec.null_pct[c]  = omq_gen_null_pct(knobs);
      spec.spread[c]    = $urandom % 3;
    end
    case ($urandom % 6)
      0:       spec.groups = 1;
      1, 2:    spec.groups = omq_gen_range(2, 12);
      3:       spec.groups = omq_gen_range(13, 300);
      default: spec.groups = omq_gen_range(1, spec.rows + 1);
    endcase
    if (spec.groups > 30) for (int c = 0; c < spec.keys; c++) spec.spread[c] = 1;
    spec.every_key = omq_gen_chance(50);
    spec.skewed    = omq_gen_chance(30);
    if (omq_gen_chance(10)) spec.collide = omq_gen_chance(50) ? OMQ_GRP_SAME_HOME : OMQ_GRP_SAME_PAIR;
    if (spec.collide == OMQ_GRP_SAME_HOME && spec.groups > 48) spec.groups = 48;

    // Other columns, most of them summable
    extra = omq_gen_range(0, 8 - spec.keys);
    for (int c = spec.keys; c < spec.keys + extra; c++) begin
      spec.type_code[c] = omq_gen_chance(70) ? (omq_gen_chance(50) ? OMQ_TYPE_INT64
                                                                    : OMQ_TYPE_DECIMAL64)
                                             : $urandom % 7;
      spec.nullable[c]  = omq_gen_chance(knobs.nullable_pct);
      spec.null_pct[c]  = omq_gen_null_pct(knobs);
      spec.spread[c]    = $urandom % 4;
    end
    spec.ncols = spec.keys + extra;
    for (int c = 0; c < spec.ncols; c++) if (omq_gen_grp_summable(spec.type_code[c])) sums.push_back(c);

    // Aggregates
    spec.naggs = $urandom % 4;
    for (int a = 0; a < spec.naggs; a++) begin
      spec.agg_func[a] = $urandom % 5;
      spec.agg_col[a]  = $urandom % spec.ncols;
      if (spec.agg_func[a] > OMQ_AGG_COUNT) begin
        if (sums.size() == 0) spec.agg_func[a] = OMQ_AGG_COUNT;
        else spec.agg_col[a] = sums[$urandom%sums.size()];
      end
    end

    // Predicate
    case ($urandom % 4)
      0, 1:    spec.nleaves = 0;
      2:       spec.nleaves = 1;
      default: spec.nleaves = omq_gen_range(2, 4);
    endcase
    if (omq_gen_chance(knobs.exact_cap_pct)) spec.cap_mode = OMQ_CAP_EXACT;
    if (omq_gen_chance(knobs.small_cap_pct)) spec.cap_mode = OMQ_CAP_SMALL;
  endfunction

  function automatic omq_key_t omq_gen_grp_tuple_key(input omq_gen_grp_spec_t spec,
                                                     input longint unsigned raw[4]);
    int unsigned             widths[4];
    bit                      valid[4];
    bit [OMQ_KEY_NULL_W-1:0] nulls;
    for (int c = 0; c < 4; c++) begin
      widths[c] = omq_ref_width(spec.type_code[c]);
      valid[c]  = 1'b1;
    end
    return omq_ref_join_key(spec.keys, widths, raw, valid, nulls);
  endfunction

  // Value of a non-key column
  function automatic longint unsigned omq_gen_grp_value(input byte unsigned type_code,
                                                        input int unsigned spread);
    if (spread == OMQ_GRP_MIN_ONLY) return 64'h8000_0000_0000_0000;
    if (spread != OMQ_GRP_EXTREME || !omq_gen_grp_summable(type_code))
      return omq_gen_value(type_code, spread > 2 ? 1 : spread);
    case ($urandom % 6)
      0:       return 64'h8000_0000_0000_0000;
      1:       return 64'h7FFF_FFFF_FFFF_FFFF;
      2:       return 64'h8000_0000_0000_0001;
      3:       return 64'h7FFF_FFFF_FFFF_FFFE;
      4:       return omq_gen_rand64() | 64'h4000_0000_0000_0000;
      default: return omq_gen_rand64();
    endcase
  endfunction

  // Info, columns and predicate of a GROUPBY or SORT job: columns placed in
  // memory, then random leaves on them with constants from the data and a
  // random tree
  function automatic void omq_gen_cols_pred(ref omq_mem_t mem, ref omq_region_t used[$],
                                            input omq_gen_knobs_t knobs,
                                            input longint unsigned desc_addr,
                                            input byte unsigned opcode, input int unsigned rows,
                                            input int unsigned keys, input int unsigned ncols,
                                            input byte unsigned type_code[8],
                                            input bit nullable[8], input int unsigned spread[8],
                                            input int unsigned nleaves,
                                            ref longint unsigned values[], ref bit valid[],
                                            output omq_gen_info_t info, output omq_job_t job,
                                            output omq_gen_spec_t tree);
    info.desc_addr = desc_addr;
    info.opcode    = opcode;
    info.rows      = rows;
    info.rows_b    = 0;
    info.keys      = keys;
    info.jtype     = 0;
    info.ncols     = ncols;
    info.nleaves   = nleaves;
    info.nnodes    = nleaves == 0 ? 0 : nleaves - 1;
    info.n_out     = 0;
    info.intended  = OMQ_ST_OK;

    // Columns
    for (int c = 0; c < 8; c++) begin
      info.col_type[c]        = type_code[c];
      info.nullable[c]        = nullable[c];
      info.project[c]         = 1'b0;
      info.values_addr[c]     = knobs.junk ? omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF : 0;
      info.nulls_addr[c]      = knobs.junk ? omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF : 0;
      info.out_values_addr[c] = knobs.junk ? omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF : 0;
      info.out_nulls_addr[c]  = knobs.junk ? omq_gen_rand64() & 64'h0000_FFFF_FFFF_FFFF : 0;
      if (c < ncols)
        omq_gen_put_column(mem, used, knobs, c, type_code[c], nullable[c], rows, values, valid,
                           info.values_addr[c], info.nulls_addr[c]);
    end

    // Job contents, leaves on random columns with constants from the data.
    // Spreads past 2 only shape aggregate values, so the constants take them
    // modulo 3.
    job.ncols    = ncols;
    job.nleaves  = nleaves;
    job.nnodes   = info.nnodes;
    job.capacity = 0;
    job.out_addr = 0;
    job.pat_len  = 0;
    for (int c = 0; c < 8; c++) begin
      job.col_type[c]   = type_code[c] | (nullable[c] ? 8'h10 : 8'h00) |
                          (knobs.junk && omq_gen_chance(20) ? 8'h20 : 8'h00);
      job.col_scale[c]  = $urandom % 19;
      job.values[c]     = info.values_addr[c];
      job.nulls[c]      = info.nulls_addr[c];
      job.out_values[c] = info.out_values_addr[c];
      job.out_nulls[c]  = info.out_nulls_addr[c];
    end
    tree.nleaves = nleaves;
    omq_gen_random_tree(tree, knobs.not_pct);
    job.root = tree.root;
    for (int l = 0; l < 16; l++) begin
      int unsigned col = $urandom % ncols;
      job.leaf_col[l] = col;
      job.leaf_op[l]  = $urandom % 9;
      job.const_a[l]  = omq_gen_pick_const(type_code[col], spread[col] % 3, values, col * rows,
                                           rows);
      job.const_b[l]  = omq_gen_pick_const(type_code[col], spread[col] % 3, values, col * rows,
                                           rows);
    end
    job.node_op    = tree.node_op;
    job.node_left  = tree.node_left;
    job.node_right = tree.node_right;
    job.pat        = '{default: 0};
    job.pat_class  = '{default: 0};
  endfunction

  // Column values indexed c x rows + r. Key tuples come from a pool of
  // spec.groups distinct keys, each drawn at least once when spec.every_key is
  // set. A null row holds zero or junk.
  function automatic void omq_gen_grp_values(input omq_gen_grp_spec_t spec,
                                             ref longint unsigned values[], ref bit valid[]);
    longint unsigned pool[$];
    bit              seen[omq_key_t];
    int unsigned     tuples = 0;
    int unsigned     order[];
    int unsigned     limit;
    values = new[spec.ncols * spec.rows];
    valid  = new[spec.ncols * spec.rows];

    // Distinct tuples, on one home or bank pair when asked
    limit = spec.collide == OMQ_GRP_SAME_HOME ? 40000 * spec.groups + 1000 : 8 * spec.groups + 64;
    for (int attempt = 0; attempt < limit && tuples < spec.groups; attempt++) begin
      longint unsigned raw[4];
      omq_key_t        key;
      for (int c = 0; c < 4; c++)
        raw[c] = c < spec.keys ? omq_gen_value(spec.type_code[c], spec.spread[c]) : 0;
      key = omq_gen_grp_tuple_key(spec, raw);
      if (seen.exists(key)) continue;
      if (spec.collide == OMQ_GRP_SAME_HOME && omq_ref_group_home(key) != spec.home) continue;
      if (spec.collide == OMQ_GRP_SAME_PAIR && omq_ref_group_pair(key) != spec.home % 4) continue;
      seen[key] = 1'b1;
      for (int c = 0; c < 4; c++) pool.push_back(raw[c]);
      tuples++;
    end

    // Rows: the first ones walk the pool in a shuffled order
    order = new[tuples];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    for (int unsigned r = 0; r < spec.rows; r++) begin
      int unsigned idx;
      if (spec.every_key && r < tuples) idx = order[r];
      else idx = tuples == 0 ? 0 : omq_gen_pick(tuples, spec.skewed);
      for (int c = 0; c < spec.keys; c++) begin
        int unsigned i = c * spec.rows + r;
        values[i] = tuples == 0 ? omq_gen_value(spec.type_code[c], 1) : pool[4*idx+c];
        valid[i]  = !(spec.nullable[c] && omq_gen_chance(spec.null_pct[c]));
        if (!valid[i]) values[i] = omq_gen_chance(50) ? 0 : omq_gen_mask(spec.type_code[c],
                                                                          omq_gen_rand64());
      end
    end

    // Other columns
    for (int c = spec.keys; c < spec.ncols; c++)
      for (int unsigned r = 0; r < spec.rows; r++) begin
        int unsigned i = c * spec.rows + r;
        values[i] = omq_gen_mask(spec.type_code[c], omq_gen_grp_value(spec.type_code[c],
                                                                      spec.spread[c]));
        valid[i]  = !(spec.nullable[c] && omq_gen_chance(spec.null_pct[c]));
      end
  endfunction

  // Places a GROUPBY job: columns, predicate, job block and descriptor
  function automatic void omq_gen_grp_build(ref omq_mem_t mem, ref omq_region_t used[$],
                                            input omq_gen_knobs_t knobs,
                                            input longint unsigned desc_addr,
                                            input omq_gen_grp_spec_t spec,
                                            ref longint unsigned values[], ref bit valid[],
                                            output omq_gen_info_t info);
    omq_job_t        job;
    omq_desc_t       desc;
    omq_gen_spec_t   tree;
    omq_group_t      groups[$];
    byte unsigned    block[];
    longint unsigned records;
    longint unsigned scratch;
    int unsigned     count;
    int unsigned     last_section;
    int unsigned     sec = OMQ_SEC_OPER * OMQ_SECTION_BYTES;

    omq_gen_cols_pred(mem, used, knobs, desc_addr, OMQ_OP_GROUPBY, spec.rows, spec.keys,
                      spec.ncols, spec.type_code, spec.nullable, spec.spread, spec.nleaves,
                      values, valid, info, job, tree);
    info.caps_needed = 1 << OMQ_CAPS_GROUPBY;

    // Operator section
    for (int i = 0; i < 32; i++) job.oper[i] = 0;
    job.oper[OMQ_OPER_KEYS]  = spec.keys;
    job.oper[OMQ_OPER_NAGGS] = spec.naggs;
    for (int a = 0; a < 3; a++)
      job.oper[OMQ_OPER_AGG0+a] = a < spec.naggs ? spec.agg_func[a] | (spec.agg_col[a] << 4) :
                                  knobs.junk ? 8'($urandom) : 8'h00;

    // Job block and descriptor
    block = new[OMQ_JOB_MAX_BYTES];
    foreach (block[i]) block[i] = knobs.junk ? 8'($urandom) : 8'd0;
    omq_gen_pack_job(job, tree, knobs.junk, block);
    info.job_len = 32 * omq_gen_range(OMQ_SEC_OPER + 1, OMQ_SECTIONS);
    if (omq_gen_chance(50)) info.job_len = 32 * (OMQ_SEC_OPER + 1);
    info.job_addr = omq_gen_alloc(used, knobs, OMQ_JOB_MAX_BYTES);
    omq_mem_write_bytes(mem, info.job_addr, OMQ_JOB_MAX_BYTES, block);
    scratch           = 64 * longint'(spec.rows) + 8192;
    desc.opcode       = OMQ_OP_GROUPBY;
    desc.flags        = knobs.junk ? $urandom : 0;
    desc.job_len      = info.job_len;
    desc.job_addr     = info.job_addr;
    desc.rows_a       = spec.rows;
    desc.rows_b       = knobs.junk ? $urandom : 0;
    desc.scratch_addr = omq_gen_alloc(used, knobs, scratch);
    desc.scratch_size = scratch;
    desc.user_tag     = omq_gen_rand64();
    if (knobs.junk) omq_gen_fill_random(mem, desc_addr & ~64'd63, 64);
    omq_gen_write_desc(mem, desc_addr, desc);
    info.user_tag = desc.user_tag;

    // Capacity from the group count, clear of PART_OVERFLOW
    omq_ref_decode_job(mem, desc, job);
    omq_ref_group_rows(mem, desc, job, groups);
    count         = groups.size();
    info.selected = count;
    case (spec.cap_mode)
      OMQ_CAP_EXACT: info.capacity = count;
      OMQ_CAP_SMALL: info.capacity = count == 0 ? 0 : $urandom % count;
      OMQ_CAP_GIVEN: info.capacity = spec.capacity;
      default:       info.capacity = omq_gen_chance(70) ? count + ($urandom % 64) : 32'hFFFF_FFFF;
    endcase
    if (count > OMQ_MAX_GROUPS) begin
      if (info.capacity < count) info.capacity = 32'hFFFF_FFFF;
      info.intended = OMQ_ST_PART_OVERFLOW;
    end else if (count > info.capacity) info.intended = OMQ_ST_CAPACITY;

    // Output sized for what the engine may write, trimmed to the groups
    // and a margin so that a large unbounded job stays small
    records = info.capacity < spec.rows ? info.capacity : spec.rows;
    if (records > count + 256) records = count + 256;
    info.out_addr = omq_gen_alloc(used, knobs, OMQ_GROUP_REC_BYTES * records);
    omq_gen_fill_random(mem, info.out_addr, OMQ_GROUP_REC_BYTES * records + 128);
    omq_gen_add_out(info, info.out_addr, OMQ_GROUP_REC_BYTES * count);
    omq_gen_set_job(mem, info, OMQ_HDR_CAPACITY, 4, info.capacity);
    omq_gen_set_job(mem, info, OMQ_HDR_OUT_ADDR, 8, info.out_addr);

    info.text = $sformatf("groupby rows %0d keys %0d groups %0d cap %0d leaves %0d aggs", spec.rows,
                          spec.keys, count, info.capacity, spec.nleaves);
    for (int a = 0; a < spec.naggs; a++)
      info.text = {info.text, $sformatf(" %0d:%0d", spec.agg_func[a], spec.agg_col[a])};
    info.text = {info.text, " types"};
    for (int c = 0; c < spec.ncols; c++)
      info.text = {info.text, $sformatf(" %0d%s", spec.type_code[c], spec.nullable[c] ? "n" : "")};
    if (spec.collide != OMQ_GRP_FREE)
      info.text = {info.text, $sformatf(" collide %0d home %0d", spec.collide, spec.home)};
  endfunction

  // GROUPBY job from a spec, values drawn by omq_gen_grp_values
  function automatic void omq_gen_grp_job(ref omq_mem_t mem, ref omq_region_t used[$],
                                          input omq_gen_knobs_t knobs,
                                          input longint unsigned desc_addr,
                                          input omq_gen_grp_spec_t spec,
                                          output omq_gen_info_t info);
    longint unsigned values[];
    bit              valid[];
    omq_gen_grp_values(spec, values, valid);
    omq_gen_grp_build(mem, used, knobs, desc_addr, spec, values, valid, info);
  endfunction

  // Random GROUPBY job
  function automatic void omq_gen_groupby(ref omq_mem_t mem, ref omq_region_t used[$],
                                          input omq_gen_knobs_t knobs,
                                          input longint unsigned desc_addr,
                                          output omq_gen_info_t info);
    omq_gen_grp_spec_t spec;
    omq_gen_grp_random_spec(knobs, spec);
    spec.home = $urandom % (1 << OMQ_GRP_SLOT_W);
    omq_gen_grp_job(mem, used, knobs, desc_addr, spec, info);
  endfunction

  // Malformed GROUPBY jobs, with the status expected:
  //    0 key columns of 17 to 24 bytes       KEY_WIDE
  //    1 SUM on a DOUBLE column              SUM_ON_DOUBLE
  //    2 KEYS 0                              BAD_JOB
  //    3 KEYS above 4                        BAD_JOB
  //    4 key column not below NCOLS          BAD_JOB
  //    5 STRING key column                   BAD_JOB
  //    6 NAGGS above 3                       BAD_JOB
  //    7 aggregate function above 4          BAD_JOB
  //    8 aggregate column not below NCOLS    BAD_JOB
  //    9 MIN or MAX on an INT32 column       BAD_JOB
  //   10 SUM on a DOUBLE with KEY_WIDE too   KEY_WIDE
  //   11 OUT_ADDR not 128-byte aligned       BAD_JOB
  //   12 SCRATCH_ADDR at or above 2^48       BAD_JOB
  //   13 JOB_LEN unusable                    BAD_JOB
  function automatic void omq_gen_grp_bad(ref omq_mem_t mem, ref omq_region_t used[$],
                                          input omq_gen_knobs_t knobs,
                                          input longint unsigned desc_addr,
                                          input int unsigned variant,
                                          output omq_gen_info_t info);
    omq_gen_grp_spec_t spec;
    byte unsigned      status = OMQ_ST_BAD_JOB;
    int unsigned       oper   = OMQ_SEC_OPER * OMQ_SECTION_BYTES;
    omq_gen_grp_plain_spec(omq_gen_range(1, 100), 2, OMQ_TYPE_INT64, 5, spec);
    omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b1, 20, 0);
    omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT, 8, OMQ_TYPE_INT32, 1'b1, 20, 0);
    omq_gen_grp_add_agg(spec, OMQ_AGG_MAX, 2, OMQ_TYPE_INT64, 1'b0, 0, 0);
    omq_gen_grp_job(mem, used, knobs, desc_addr, spec, info);
    case (variant)
      0, 10: begin
        omq_gen_set_job(mem, info, OMQ_HDR_NCOLS, 1, 4);
        omq_gen_set_job(mem, info, oper + OMQ_OPER_KEYS, 1, 3);
        omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + 2, 1, OMQ_TYPE_INT8 + $urandom % 4);
        omq_gen_set_job(mem, info, oper + OMQ_OPER_AGG0, 1, 8'h30 | OMQ_AGG_COUNT);
        if (variant == 10) begin
          omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + 3, 1, OMQ_TYPE_DOUBLE);
          omq_gen_set_job(mem, info, oper + OMQ_OPER_AGG0, 1, 8'h30 | OMQ_AGG_SUM);
        end
        omq_gen_set_job(mem, info, oper + OMQ_OPER_AGG0 + 2, 1, 8'h00 | OMQ_AGG_MAX);
        status = OMQ_ST_KEY_WIDE;
      end
      1: begin
        omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + 2, 1, OMQ_TYPE_DOUBLE | 8'h10);
        omq_gen_set_job(mem, info, oper + OMQ_OPER_AGG0 + 2, 1, 8'h00 | OMQ_AGG_MIN);
        status = OMQ_ST_SUM_DOUBLE;
      end
      2: omq_gen_set_job(mem, info, oper + OMQ_OPER_KEYS, 1, 0);
      3: begin
        omq_gen_set_job(mem, info, oper + OMQ_OPER_KEYS, 1, omq_gen_range(5, 255));
        for (int c = 0; c < 4; c++) omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + c, 1, OMQ_TYPE_INT32);
      end
      4: begin
        omq_gen_set_job(mem, info, OMQ_HDR_NCOLS, 1, 1);
        omq_gen_set_job(mem, info, oper + OMQ_OPER_NAGGS, 1, 1);
        omq_gen_set_job(mem, info, oper + OMQ_OPER_AGG0, 1, OMQ_AGG_COUNT_STAR);
      end
      5: omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + $urandom % 2, 1, OMQ_TYPE_STRING);
      6: omq_gen_set_job(mem, info, oper + OMQ_OPER_NAGGS, 1, omq_gen_range(4, 255));
      7: omq_gen_set_job(mem, info, oper + OMQ_OPER_AGG0 + $urandom % 3, 1,
                         8'h10 | omq_gen_range(5, 7));
      8: begin
        omq_gen_set_job(mem, info, oper + OMQ_OPER_AGG0 + 1, 1, 8'h50 | OMQ_AGG_COUNT);
        omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + 5, 1, OMQ_TYPE_INT64);
      end
      9: omq_gen_set_job(mem, info, oper + OMQ_OPER_AGG0 + 1, 1,
                         8'h30 | (omq_gen_chance(50) ? OMQ_AGG_MIN : OMQ_AGG_MAX));
      11: omq_gen_set_job(mem, info, OMQ_HDR_OUT_ADDR, 8, info.out_addr + 32 * omq_gen_range(1, 3));
      12: omq_gen_set_desc(mem, info, OMQ_DESC_SCR_ADDR, 8, 64'h1 << omq_gen_range(48, 63));
      default: omq_gen_set_desc(mem, info, OMQ_DESC_JOB_LEN, 4,
                                omq_gen_chance(50) ? 0 : info.job_len + omq_gen_range(1, 31));
    endcase
    omq_gen_mark(info, status, 1 << OMQ_CAPS_GROUPBY);
  endfunction

  // --------------------------------------------------------------------------
  // SORT jobs
  // --------------------------------------------------------------------------

  // Layout of a SORT job. Key k sorts on column key_col[k] and the other
  // columns below ncols feed the predicate. A column with distinct n > 0
  // draws its values from a pool of n, so distinct 1 makes every value equal.
  typedef struct {
    int unsigned  rows;
    int unsigned  ncols;
    byte unsigned type_code   [8];
    bit           nullable    [8];
    int unsigned  null_pct    [8];
    int unsigned  spread      [8];
    int unsigned  distinct    [8];
    int unsigned  keys;
    int unsigned  key_col     [4];
    bit           descending  [4];
    bit           nulls_first [4];
    int unsigned  nleaves;
    int unsigned  pred_col;
    int unsigned  sel_pct;
    int unsigned  topn;
    int unsigned  scratch_mode;
    int unsigned  cap_mode;
    int unsigned  capacity;
  } omq_gen_sort_spec_t;

  // Scratch area: exactly the minimum, more than it, 1 to 128 bytes short
  // of it, or none
  localparam int unsigned OMQ_SCR_EXACT = 0;
  localparam int unsigned OMQ_SCR_ROOM  = 1;
  localparam int unsigned OMQ_SCR_SHORT = 2;
  localparam int unsigned OMQ_SCR_NONE  = 3;

  localparam int unsigned OMQ_GEN_SORT_BAD = 11;

  function automatic void omq_gen_sort_plain_spec(input int unsigned rows,
                                                  input int unsigned keys,
                                                  input byte unsigned key_type,
                                                  output omq_gen_sort_spec_t spec);
    spec.rows         = rows;
    spec.ncols        = keys;
    spec.keys         = keys;
    spec.nleaves      = 0;
    spec.pred_col     = 0;
    spec.sel_pct      = 50;
    spec.topn         = 0;
    spec.scratch_mode = OMQ_SCR_EXACT;
    spec.cap_mode     = OMQ_CAP_ENOUGH;
    spec.capacity     = 0;
    for (int c = 0; c < 8; c++) begin
      spec.type_code[c] = c < keys ? key_type : OMQ_TYPE_INT32;
      spec.nullable[c]  = 1'b0;
      spec.null_pct[c]  = 0;
      spec.spread[c]    = 1;
      spec.distinct[c]  = 0;
    end
    for (int k = 0; k < 4; k++) begin
      spec.key_col[k]     = k;
      spec.descending[k]  = 1'b0;
      spec.nulls_first[k] = 1'b0;
    end
  endfunction

  // Key types of 24 bytes at most in all, the rest one byte each at least
  function automatic void omq_gen_sort_key_types(ref omq_gen_sort_spec_t spec);
    int unsigned width = 0;
    for (int k = 0; k < spec.keys; k++) begin
      byte unsigned t = $urandom % 7;
      while (width + omq_ref_width(t) + (spec.keys - 1 - k) > OMQ_MAX_SORT_KEY) t = $urandom % 3;
      width += omq_ref_width(t);
      spec.type_code[k] = t;
    end
  endfunction

  // Random layout: one to four keys of mixed types and orders, nullable
  // columns, pools of equal values, a predicate, TOPN and CAPACITY
  function automatic void omq_gen_sort_random_spec(input omq_gen_knobs_t knobs,
                                                   output omq_gen_sort_spec_t spec);
    int unsigned extra;
    omq_gen_sort_plain_spec(omq_gen_rows(knobs), omq_gen_range(1, 4), OMQ_TYPE_INT32, spec);
    omq_gen_sort_key_types(spec);
    extra      = omq_gen_range(0, 8 - spec.keys);
    spec.ncols = spec.keys + extra;
    for (int c = spec.keys; c < spec.ncols; c++) spec.type_code[c] = $urandom % 7;
    for (int c = 0; c < spec.ncols; c++) begin
      spec.nullable[c] = omq_gen_chance(knobs.nullable_pct);
      spec.null_pct[c] = omq_gen_null_pct(knobs);
      spec.spread[c]   = $urandom % 3;
      if (omq_gen_chance(25)) spec.distinct[c] = omq_gen_range(1, 6);
    end

    // Keys on shuffled columns, now and then one column twice
    begin
      byte unsigned key_type[4];
      int unsigned  cols[$];
      for (int k = 0; k < spec.keys; k++) begin
        key_type[k] = spec.type_code[k];
        cols.push_back(k);
      end
      cols.shuffle();
      for (int k = 0; k < spec.keys; k++) begin
        spec.key_col[k]         = cols[k];
        spec.type_code[cols[k]] = key_type[k];
        spec.descending[k]      = $urandom % 2;
        spec.nulls_first[k]     = $urandom % 2;
      end
    end
    if (spec.keys > 1 && omq_gen_chance(10)) begin
      spec.key_col[spec.keys-1] = spec.key_col[0];
      omq_gen_sort_fit(spec);
    end

    // Predicate, TOPN and CAPACITY
    case ($urandom % 4)
      0, 1:    spec.nleaves = 0;
      2:       spec.nleaves = 1;
      default: spec.nleaves = omq_gen_range(2, 4);
    endcase
    spec.pred_col = $urandom % spec.ncols;
    spec.sel_pct  = omq_gen_range(5, 95);
    case ($urandom % 10)
      0:       spec.topn = 1;
      1:       spec.topn = spec.rows;
      2:       spec.topn = spec.rows + omq_gen_range(1, 100);
      3:       spec.topn = omq_gen_range(1, spec.rows + 1);
      default: spec.topn = 0;
    endcase
    spec.scratch_mode = omq_gen_chance(50) ? OMQ_SCR_EXACT : OMQ_SCR_ROOM;
    if (spec.rows <= OMQ_SORT_RUN_ROWS && omq_gen_chance(30)) spec.scratch_mode = OMQ_SCR_NONE;
    if (omq_gen_chance(knobs.exact_cap_pct)) spec.cap_mode = OMQ_CAP_EXACT;
    if (omq_gen_chance(knobs.small_cap_pct)) spec.cap_mode = OMQ_CAP_SMALL;
  endfunction

  // Narrows the types of keys on a repeated column until the key fits
  function automatic void omq_gen_sort_fit(ref omq_gen_sort_spec_t spec);
    int unsigned width;
    do begin
      width = 0;
      for (int k = 0; k < spec.keys; k++) width += omq_ref_width(spec.type_code[spec.key_col[k]]);
      if (width > OMQ_MAX_SORT_KEY) spec.type_code[spec.key_col[$urandom%spec.keys]] = $urandom % 3;
    end while (width > OMQ_MAX_SORT_KEY);
  endfunction

  // Column values indexed c x rows + r. Null rows hold zero now and then and
  // a random value of the column's width otherwise.
  function automatic void omq_gen_sort_values(input omq_gen_sort_spec_t spec,
                                              ref longint unsigned values[], ref bit valid[]);
    values = new[spec.ncols * spec.rows];
    valid  = new[spec.ncols * spec.rows];
    for (int c = 0; c < spec.ncols; c++) begin
      longint unsigned pool[$];
      for (int i = 0; i < spec.distinct[c]; i++)
        pool.push_back(omq_gen_value(spec.type_code[c], spec.spread[c]));
      for (int unsigned r = 0; r < spec.rows; r++) begin
        int unsigned i = c * spec.rows + r;
        values[i] = pool.size() > 0 ? pool[$urandom%pool.size()]
                                    : omq_gen_value(spec.type_code[c], spec.spread[c]);
        valid[i]  = !(spec.nullable[c] && omq_gen_chance(spec.null_pct[c]));
        if (!valid[i])
          values[i] = omq_gen_chance(20) ? 0 : omq_gen_mask(spec.type_code[c], omq_gen_rand64());
      end
    end
  endfunction

  // Constant that about pct percent of the non-null values lie below
  function automatic longint unsigned omq_gen_sort_cut(input omq_gen_sort_spec_t spec,
                                                       input int unsigned col,
                                                       ref longint unsigned values[],
                                                       ref bit valid[], input int unsigned pct);
    omq_gen_spec_t layout;
    longint        keys[$];
    layout.type_code[col] = spec.type_code[col];
    omq_gen_sorted_keys(layout, col, values, valid, spec.rows, keys);
    if (keys.size() == 0) return 0;
    return omq_gen_const_of_key(spec.type_code[col], omq_gen_quantile(keys, pct / 100.0));
  endfunction

  function automatic longint unsigned omq_gen_sort_scratch(input omq_gen_sort_spec_t spec);
    longint unsigned half = (32 * longint'(spec.rows) + 127) & ~64'd127;
    case (spec.scratch_mode)
      OMQ_SCR_EXACT: return 2 * half;
      OMQ_SCR_ROOM:  return 2 * half + 128 * omq_gen_range(1, 8);
      OMQ_SCR_SHORT: return half == 0 ? 0 : 2 * half - omq_gen_range(1, 128);
      default:       return 0;
    endcase
  endfunction

  // Places a SORT job: columns, predicate, job block and descriptor
  function automatic void omq_gen_sort_build(ref omq_mem_t mem, ref omq_region_t used[$],
                                             input omq_gen_knobs_t knobs,
                                             input longint unsigned desc_addr,
                                             input omq_gen_sort_spec_t spec,
                                             ref longint unsigned values[], ref bit valid[],
                                             output omq_gen_info_t info);
    omq_job_t        job;
    omq_desc_t       desc;
    omq_gen_spec_t   tree;
    byte unsigned    block[];
    int unsigned     ids[$];
    longint unsigned records;
    longint unsigned count;
    bit              spills = spec.rows > OMQ_SORT_RUN_ROWS;

    omq_gen_cols_pred(mem, used, knobs, desc_addr, OMQ_OP_SORT, spec.rows, spec.keys,
                      spec.ncols, spec.type_code, spec.nullable, spec.spread, spec.nleaves,
                      values, valid, info, job, tree);
    info.caps_needed = 1 << OMQ_CAPS_SORT;

    // One leaf steered to sel_pct
    if (spec.nleaves == 1) begin
      job.root       = 0;
      job.leaf_col[0] = spec.pred_col;
      job.leaf_op[0]  = OMQ_CMP_LT;
      job.const_a[0]  = omq_gen_sort_cut(spec, spec.pred_col, values, valid, spec.sel_pct);
    end

    // Operator section, junk in every bit it does not define
    for (int i = 0; i < 32; i++) job.oper[i] = knobs.junk ? 8'($urandom) : 8'h00;
    job.oper[OMQ_OPER_KEYS] = spec.keys;
    for (int k = 0; k < spec.keys; k++)
      job.oper[OMQ_OPER_SKEY0+k] = spec.key_col[k] | (spec.descending[k] ? 8'h10 : 8'h00) |
                                   (spec.nulls_first[k] ? 8'h20 : 8'h00) |
                                   (knobs.junk ? 8'($urandom) & 8'hC8 : 8'h00);
    for (int b = 0; b < 4; b++) job.oper[OMQ_OPER_TOPN+b] = 8'(spec.topn >> (8 * b));

    // Job block and descriptor
    block = new[OMQ_JOB_MAX_BYTES];
    foreach (block[i]) block[i] = knobs.junk ? 8'($urandom) : 8'd0;
    omq_gen_pack_job(job, tree, knobs.junk, block);
    info.job_len = 32 * omq_gen_range(OMQ_SEC_OPER + 1, OMQ_SECTIONS);
    if (omq_gen_chance(50)) info.job_len = 32 * (OMQ_SEC_OPER + 1);
    info.job_addr = omq_gen_alloc(used, knobs, OMQ_JOB_MAX_BYTES);
    omq_mem_write_bytes(mem, info.job_addr, OMQ_JOB_MAX_BYTES, block);
    desc.opcode       = OMQ_OP_SORT;
    desc.flags        = knobs.junk ? $urandom : 0;
    desc.job_len      = info.job_len;
    desc.job_addr     = info.job_addr;
    desc.rows_a       = spec.rows;
    desc.rows_b       = knobs.junk ? $urandom : 0;
    desc.scratch_size = omq_gen_sort_scratch(spec);
    desc.scratch_addr = knobs.junk ? omq_gen_rand64() & 64'h0000_FFFF_FFFF_FF80 : 0;
    if (desc.scratch_size > 0) desc.scratch_addr = omq_gen_alloc(used, knobs, desc.scratch_size);
    desc.user_tag     = omq_gen_rand64();
    if (knobs.junk) omq_gen_fill_random(mem, desc_addr & ~64'd63, 64);
    omq_gen_write_desc(mem, desc_addr, desc);
    info.user_tag = desc.user_tag;

    // Capacity from the row ids written
    omq_ref_decode_job(mem, desc, job);
    omq_ref_sort_ids(mem, desc, job, ids);
    count         = omq_ref_sort_count(job, ids.size());
    info.selected = count;
    case (spec.cap_mode)
      OMQ_CAP_EXACT: info.capacity = count;
      OMQ_CAP_SMALL: info.capacity = count == 0 ? 0 : $urandom % count;
      OMQ_CAP_GIVEN: info.capacity = spec.capacity;
      default:       info.capacity = omq_gen_chance(70) ? count + ($urandom % 64) : 32'hFFFF_FFFF;
    endcase
    if (spills && desc.scratch_size < 2 * omq_ref_sort_half(desc))
      info.intended = OMQ_ST_SCRATCH_SMALL;
    else if (count > info.capacity) info.intended = OMQ_ST_CAPACITY;

    // Output sized for what the engine may write
    records       = info.capacity < spec.rows ? info.capacity : spec.rows;
    info.out_addr = omq_gen_alloc(used, knobs, 4 * records);
    omq_gen_fill_random(mem, info.out_addr, 4 * records + 128);
    omq_gen_add_out(info, info.out_addr, 4 * count);
    omq_gen_set_job(mem, info, OMQ_HDR_CAPACITY, 4, info.capacity);
    omq_gen_set_job(mem, info, OMQ_HDR_OUT_ADDR, 8, info.out_addr);

    info.text = $sformatf("sort rows %0d out %0d (of %0d selected) cap %0d topn %0d scratch %0d leaves %0d keys",
                          spec.rows, count, ids.size(), info.capacity, spec.topn,
                          desc.scratch_size, spec.nleaves);
    for (int k = 0; k < spec.keys; k++)
      info.text = {info.text, $sformatf(" %0d%s%s", spec.key_col[k],
                                        spec.descending[k] ? "d" : "a",
                                        spec.nulls_first[k] ? "f" : "l")};
    info.text = {info.text, " types"};
    for (int c = 0; c < spec.ncols; c++)
      info.text = {info.text, $sformatf(" %0d%s%s", spec.type_code[c], spec.nullable[c] ? "n" : "",
                                        spec.distinct[c] > 0 ? $sformatf("=%0d", spec.distinct[c])
                                                             : "")};
  endfunction

  // SORT job from a spec, values drawn by omq_gen_sort_values
  function automatic void omq_gen_sort_job(ref omq_mem_t mem, ref omq_region_t used[$],
                                           input omq_gen_knobs_t knobs,
                                           input longint unsigned desc_addr,
                                           input omq_gen_sort_spec_t spec,
                                           output omq_gen_info_t info);
    longint unsigned values[];
    bit              valid[];
    omq_gen_sort_values(spec, values, valid);
    omq_gen_sort_build(mem, used, knobs, desc_addr, spec, values, valid, info);
  endfunction

  // Random SORT job
  function automatic void omq_gen_sort(ref omq_mem_t mem, ref omq_region_t used[$],
                                       input omq_gen_knobs_t knobs,
                                       input longint unsigned desc_addr,
                                       output omq_gen_info_t info);
    omq_gen_sort_spec_t spec;
    omq_gen_sort_random_spec(knobs, spec);
    omq_gen_sort_job(mem, used, knobs, desc_addr, spec, info);
  endfunction

  // Malformed SORT jobs, with the status expected:
  //    0 keys of 25 bytes                       SORT_KEY_WIDE
  //    1 four DOUBLE keys                       SORT_KEY_WIDE
  //    2 STRING key column                      BAD_JOB
  //    3 spilled, scratch 1 to 128 bytes short  SCRATCH_SMALL
  //    4 spilled, no scratch                    SCRATCH_SMALL
  //    5 KEYS 0                                 BAD_JOB
  //    6 KEYS above 4, first four keys fit      BAD_JOB
  //    7 key column not below NCOLS             BAD_JOB
  //    8 keys too wide and scratch short        SORT_KEY_WIDE
  //    9 scratch short and a STRING key         SCRATCH_SMALL
  //   10 OUT_ADDR not 128-byte aligned          BAD_JOB
  function automatic void omq_gen_sort_bad(ref omq_mem_t mem, ref omq_region_t used[$],
                                           input omq_gen_knobs_t knobs,
                                           input longint unsigned desc_addr,
                                           input int unsigned variant,
                                           output omq_gen_info_t info);
    omq_gen_sort_spec_t spec;
    byte unsigned       status = OMQ_ST_BAD_JOB;
    int unsigned        oper   = OMQ_SEC_OPER * OMQ_SECTION_BYTES;
    bit                 spill  = variant == 3 || variant == 4 || variant == 8 || variant == 9;
    omq_gen_sort_plain_spec(spill ? omq_gen_range(OMQ_SORT_RUN_ROWS + 1, 3000)
                                  : omq_gen_range(1, 100), 3, OMQ_TYPE_INT64, spec);
    spec.ncols        = 4;
    spec.type_code[3] = OMQ_TYPE_INT8;
    spec.nullable[1]  = 1'b1;
    spec.null_pct[1]  = 20;
    if (spill) spec.scratch_mode = variant == 4 ? OMQ_SCR_NONE : OMQ_SCR_SHORT;
    omq_gen_sort_job(mem, used, knobs, desc_addr, spec, info);
    case (variant)
      0, 8: begin
        omq_gen_set_job(mem, info, oper + OMQ_OPER_KEYS, 1, 4);
        omq_gen_set_job(mem, info, oper + OMQ_OPER_SKEY0 + 3, 1, 8'h03 | ($urandom & 8'h30));
        status = OMQ_ST_SORT_KEY_WIDE;
      end
      1: begin
        omq_gen_set_job(mem, info, oper + OMQ_OPER_KEYS, 1, 4);
        for (int k = 0; k < 4; k++) begin
          omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + k, 1, OMQ_TYPE_DOUBLE);
          omq_gen_set_job(mem, info, oper + OMQ_OPER_SKEY0 + k, 1, k | ($urandom & 8'h30));
        end
        status = OMQ_ST_SORT_KEY_WIDE;
      end
      2, 9: begin
        omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE + $urandom % 3, 1,
                        OMQ_TYPE_STRING | ($urandom & 8'h10));
        if (variant == 9) status = OMQ_ST_SCRATCH_SMALL;
      end
      3, 4: status = OMQ_ST_SCRATCH_SMALL;
      5: omq_gen_set_job(mem, info, oper + OMQ_OPER_KEYS, 1, 0);
      6: begin
        omq_gen_set_job(mem, info, oper + OMQ_OPER_KEYS, 1, omq_gen_range(5, 255));
        omq_gen_set_job(mem, info, oper + OMQ_OPER_SKEY0 + 3, 1, 8'h03);
        omq_gen_set_job(mem, info, OMQ_HDR_COL_TYPE, 1, OMQ_TYPE_INT32);
      end
      7: omq_gen_set_job(mem, info, oper + OMQ_OPER_SKEY0 + $urandom % 3, 1,
                         omq_gen_range(4, 7) | ($urandom & 8'h30));
      default: omq_gen_set_job(mem, info, OMQ_HDR_OUT_ADDR, 8, info.out_addr + 32 * omq_gen_range(1, 3));
    endcase
    omq_gen_mark(info, status, 1 << OMQ_CAPS_SORT);
  endfunction

  // --------------------------------------------------------------------------
  // Partitioned JOIN and GROUPBY
  // --------------------------------------------------------------------------

  // CAPS of a build with partitioning
  localparam int unsigned OMQ_CAPS_PART = 32'h4F;

  // Key draw of a partitioned JOIN. Rows of one tuple are capped at per_key
  // on each side, which bounds both the output and the rows of a partition.
  typedef struct {
    int unsigned pool;
    bit          skewed;
    int unsigned per_key;
    int unsigned hit_pct;
    int unsigned null_pct;
  } omq_gen_part_knobs_t;

  function automatic omq_gen_part_knobs_t omq_gen_part_default(input int unsigned pool);
    omq_gen_part_knobs_t pk;
    pk.pool     = pool;
    pk.skewed   = 1'b0;
    pk.per_key  = 64;
    pk.hit_pct  = 70;
    pk.null_pct = 0;
    return pk;
  endfunction

  function automatic int unsigned omq_gen_part64(input longint unsigned value);
    return omq_ref_part({64'd0, value});
  endfunction

  // Distinct int64 keys of one partition appended to keys, none in taken
  function automatic void omq_gen_part_keys(input int unsigned part, input int unsigned count,
                                            ref longint unsigned keys[$],
                                            ref bit taken[longint unsigned]);
    int unsigned found = 0;
    while (found < count) begin
      longint unsigned value = omq_gen_rand64();
      if (omq_gen_part64(value) != part || taken.exists(value)) continue;
      taken[value] = 1'b1;
      keys.push_back(value);
      found++;
    end
  endfunction

  // Pool index of the next row, skipping tuples that already have per_key rows
  function automatic int unsigned omq_gen_part_pick(input int unsigned size, input bit skewed,
                                                    input int unsigned per_key,
                                                    ref int unsigned taken[]);
    int unsigned idx = omq_gen_pick(size, skewed);
    for (int attempt = 0; taken[idx] >= per_key; attempt++)
      idx = attempt < 8 ? $urandom % size : (idx + 1) % size;
    taken[idx]++;
    return idx;
  endfunction

  // Key column values of both sides, indexed c x rows + r
  function automatic void omq_gen_part_join_keys(input omq_gen_join_spec_t spec,
                                                 input omq_gen_part_knobs_t pk,
                                                 ref longint unsigned build[], ref bit build_ok[],
                                                 ref longint unsigned probe[], ref bit probe_ok[]);
    longint unsigned pool[$];
    bit              seen[omq_key_t];
    int unsigned     build_rows[];
    int unsigned     probe_rows[];
    int unsigned     tuples = 0;

    // Distinct tuples
    for (int attempt = 0; attempt < 4 * pk.pool + 16 && tuples < pk.pool; attempt++) begin
      longint unsigned raw[4];
      omq_key_t        key;
      for (int c = 0; c < 4; c++) raw[c] = c < spec.keys ? omq_gen_value(spec.type_code[c], 1) : 0;
      key = omq_gen_tuple_key(spec, raw);
      if (seen.exists(key)) continue;
      seen[key] = 1'b1;
      for (int c = 0; c < 4; c++) pool.push_back(raw[c]);
      tuples++;
    end
    if (longint'(tuples) * pk.per_key < spec.rows_a)
      $fatal(1, "omq_gen_part_join_keys: %0d tuples of %0d rows cannot hold %0d build rows",
             tuples, pk.per_key, spec.rows_a);
    build_rows = new[tuples];
    probe_rows = new[tuples];

    // Build side
    build    = new[spec.keys * spec.rows_a];
    build_ok = new[spec.keys * spec.rows_a];
    for (int unsigned r = 0; r < spec.rows_a; r++) begin
      int unsigned idx = omq_gen_part_pick(tuples, pk.skewed, pk.per_key, build_rows);
      for (int c = 0; c < spec.keys; c++) begin
        int unsigned i = c * spec.rows_a + r;
        build[i]    = pool[4*idx+c];
        build_ok[i] = !(spec.nullable[c] && omq_gen_chance(pk.null_pct));
        if (!build_ok[i] && omq_gen_chance(50)) build[i] = 0;
      end
    end

    // Probe side, fresh values for the misses
    probe    = new[spec.keys * spec.rows_b];
    probe_ok = new[spec.keys * spec.rows_b];
    for (int unsigned r = 0; r < spec.rows_b; r++) begin
      bit          hit = omq_gen_chance(pk.hit_pct) &&
                         longint'(r) < longint'(tuples) * pk.per_key;
      int unsigned idx = hit ? omq_gen_part_pick(tuples, pk.skewed, pk.per_key, probe_rows) : 0;
      for (int c = 0; c < spec.keys; c++) begin
        int unsigned i = c * spec.rows_b + r;
        probe[i]    = hit ? pool[4*idx+c] : omq_gen_value(spec.type_code[4+c], 1);
        probe_ok[i] = !(spec.nullable[4+c] && omq_gen_chance(pk.null_pct));
        if (!probe_ok[i] && omq_gen_chance(50)) probe[i] = 0;
      end
    end
  endfunction

  // Status a partitioned JOIN aims at under caps, from its scratch area and
  // the build rows of its fullest partition
  function automatic void omq_gen_part_join_mark(ref omq_mem_t mem, ref omq_gen_info_t info,
                                                 input int unsigned caps);
    omq_desc_t       desc;
    omq_job_t        job;
    omq_key_t        build_key[];
    bit              build_null[];
    omq_ref_load(mem, info.desc_addr, desc, job);
    info.caps_needed = (1 << OMQ_CAPS_JOIN) | (1 << OMQ_CAPS_PARTITION);
    if (!omq_ref_join_partitioned(desc)) return;
    omq_ref_join_side(mem, job, 0, desc.rows_a, build_key, build_null);
    if (!caps[OMQ_CAPS_PARTITION]) info.intended = OMQ_ST_UNSUPPORTED;
    else if (desc.scratch_size < omq_ref_join_scratch(desc)) info.intended = OMQ_ST_SCRATCH_SMALL;
    else if (omq_ref_scratch_bad(desc.scratch_addr, omq_ref_join_scratch(desc)))
      info.intended = OMQ_ST_BAD_JOB;
    else if (omq_ref_join_part_max(build_key, build_null) > OMQ_PART_BUILD_MAX)
      info.intended = OMQ_ST_PART_OVERFLOW;
    info.text = {info.text, $sformatf(" partitioned, fullest build partition %0d, intended 0x%02h",
                                      omq_ref_join_part_max(build_key, build_null), info.intended)};
  endfunction

  // Partitioned JOIN from a layout and key knobs, forced by FLAGS bit 2 when
  // forced is set
  function automatic void omq_gen_part_join(ref omq_mem_t mem, ref omq_region_t used[$],
                                            input omq_gen_knobs_t knobs,
                                            input longint unsigned desc_addr,
                                            input omq_gen_join_spec_t spec,
                                            input omq_gen_part_knobs_t pk, input bit forced,
                                            output omq_gen_info_t info);
    longint unsigned build[];
    bit              build_ok[];
    longint unsigned probe[];
    bit              probe_ok[];
    omq_gen_part_join_keys(spec, pk, build, build_ok, probe, probe_ok);
    omq_gen_join_build(mem, used, knobs, desc_addr, spec, build, build_ok, probe, probe_ok, info);
    if (forced) omq_gen_set_desc(mem, info, OMQ_DESC_FLAGS, 1,
                                omq_mem_rd(mem, desc_addr + OMQ_DESC_FLAGS, 1) | 8'h04);
    omq_gen_part_join_mark(mem, info, OMQ_CAPS_PART);
  endfunction

  // Partitioned JOIN over explicit int64 keys, nullable columns when the
  // valid flags hold a zero
  function automatic void omq_gen_part_join_int64(ref omq_mem_t mem, ref omq_region_t used[$],
                                                  input omq_gen_knobs_t knobs,
                                                  input longint unsigned desc_addr,
                                                  input int unsigned jtype, input bit forced,
                                                  ref longint unsigned build[], ref bit build_ok[],
                                                  ref longint unsigned probe[], ref bit probe_ok[],
                                                  output omq_gen_info_t info);
    omq_gen_join_spec_t spec;
    omq_gen_join_plain_spec(build.size(), probe.size(), 1, OMQ_TYPE_INT64, jtype, spec);
    foreach (build_ok[i]) if (!build_ok[i]) spec.nullable[0] = 1'b1;
    foreach (probe_ok[i]) if (!probe_ok[i]) spec.nullable[4] = 1'b1;
    omq_gen_join_build(mem, used, knobs, desc_addr, spec, build, build_ok, probe, probe_ok, info);
    if (forced) omq_gen_set_desc(mem, info, OMQ_DESC_FLAGS, 1,
                                omq_mem_rd(mem, desc_addr + OMQ_DESC_FLAGS, 1) | 8'h04);
    omq_gen_part_join_mark(mem, info, OMQ_CAPS_PART);
  endfunction

  // Status a GROUPBY aims at under caps, past 8,192 groups from its scratch
  // area and the groups of its fullest partition
  function automatic void omq_gen_part_grp_mark(ref omq_mem_t mem, ref omq_gen_info_t info,
                                                input int unsigned caps);
    omq_desc_t      desc;
    omq_job_t       job;
    omq_group_rec_t recs[$];
    int unsigned    counts[OMQ_PARTS];
    int unsigned    most = 0;
    omq_ref_load(mem, info.desc_addr, desc, job);
    omq_ref_group_records(mem, desc, job, recs);
    omq_ref_group_part_counts(recs, counts);
    foreach (counts[p]) if (counts[p] > most) most = counts[p];
    info.intended    = omq_ref_group_status(desc, job, recs, caps);
    info.caps_needed = (1 << OMQ_CAPS_GROUPBY) | (1 << OMQ_CAPS_PARTITION);
    info.text = {info.text, $sformatf(" fullest partition %0d groups, intended 0x%02h", most,
                                      info.intended)};
  endfunction

  // Scratch area of a JOIN or GROUPBY moved or resized, its status again
  function automatic void omq_gen_part_scratch(ref omq_mem_t mem, ref omq_gen_info_t info,
                                               input longint unsigned addr,
                                               input longint unsigned bytes);
    omq_gen_set_desc(mem, info, OMQ_DESC_SCR_ADDR, 8, addr);
    omq_gen_set_desc(mem, info, OMQ_DESC_SCR_SIZE, 8, bytes);
    if (info.opcode == OMQ_OP_JOIN) omq_gen_part_join_mark(mem, info, OMQ_CAPS_PART);
    else omq_gen_part_grp_mark(mem, info, OMQ_CAPS_PART);
  endfunction

  // Output region overwritten with a fixed pattern, so that a record left
  // out shows as 0xA5 bytes
  function automatic void omq_gen_poison(ref omq_mem_t mem, input longint unsigned addr,
                                         input longint unsigned bytes);
    for (longint unsigned a = addr & ~64'd31; a < addr + bytes; a += 32) mem[a>>5] = {32{8'hA5}};
  endfunction

endpackage
