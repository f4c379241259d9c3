// ============================================================================
// tb_srt_bnet.sv : sort record build and bitonic network testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_srt_bnet;

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  // Bench constants
  localparam int MAX_PRINTS = 40;
  localparam int IDLE_LIMIT = 4000;
  localparam int KEYS = OMQ_MAX_KEY_COLS;
  localparam int REC_W = OMQ_SRT_REC_W;
  localparam int BLOCK = OMQ_SRT_BLOCK;
  localparam int RUN_W = OMQ_SRT_RUN_LOG2 + 1;
  localparam bit [REC_W-1:0] END_MARK = {1'b1, {(REC_W - 1) {1'b0}}};

  typedef bit [REC_W-1:0] rec_t;
  typedef bit [63:0] u64_t;

  `include "tb_unit.svh"

  task automatic report(input string name, input string faults[$]);
    foreach (faults[index]) fail({name, ": ", faults[index]});
  endtask

  // ==========================================================================
  // Design
  // ==========================================================================

  wire  [                 2:0] cfg_keys;
  wire  [            KEYS-1:0] cfg_key_used;
  wire  [  KEYS*OMQ_COL_W-1:0] cfg_key_col;
  wire  [          KEYS*4-1:0] cfg_key_bytes;
  wire  [          KEYS*4-1:0] cfg_key_type;
  wire  [            KEYS-1:0] cfg_key_desc;
  wire  [            KEYS-1:0] cfg_key_nfirst;
  wire  [            KEYS-1:0] cfg_key_nullable;
  wire  [          KEYS*3-1:0] cfg_key_beat;
  wire  [          KEYS*3-1:0] cfg_key_slot;
  wire  [          KEYS*3-1:0] cfg_key_pos;
  wire  [          KEYS*8-1:0] cfg_key_msb;
  wire  [       OMQ_ROW_W-1:0] cfg_topn;
  wire  [       OMQ_ROW_W-1:0] cfg_rows_a;
  wire                         cfg_rows_zero;
  wire  [      OMQ_ADDR_W-1:0] cfg_scratch_addr;
  wire  [ OMQ_SRT_BYTES_W-1:0] cfg_half;
  wire  [           RUN_W-1:0] cfg_run_len;

  logic                        rec_clear = 1'b0;
  logic                        rec_open = 1'b0;
  logic                        sel_valid = 1'b0;
  logic [     OMQ_BATCH_W-1:0] sel_data = '0;
  logic [      OMQ_NULL_W-1:0] sel_null = '0;
  logic [       OMQ_LANES-1:0] sel_lanes = '0;
  logic [       OMQ_LANES-1:0] sel_mask = '0;
  logic [       OMQ_ROW_W-1:0] sel_row = '0;
  logic [  OMQ_BEAT_IDX_W-1:0] sel_beat = '0;
  logic                        sel_last_beat = 1'b0;
  logic                        sel_last_batch = 1'b0;
  wire                         sel_ready;

  wire                         rec_valid;
  wire                         rec_ready;
  wire  [           REC_W-1:0] rec_data;
  wire                         rec_one;
  wire                         rec_last;
  logic                        rec_sink_ready = 1'b1;

  // Direct record driver into the network
  logic                        chain = 1'b0;
  logic                        drv_valid = 1'b0;
  logic [           REC_W-1:0] drv_data = '0;
  logic                        drv_one = 1'b0;
  logic                        drv_last = 1'b0;
  logic                        bnet_clear = 1'b0;
  wire                         net_valid;
  wire                         net_ready;
  wire  [           REC_W-1:0] net_data;
  wire                         net_one;
  wire                         net_last;

  wire                         blk_valid;
  logic                        blk_ready = 1'b1;
  wire  [ OMQ_SRT_BLOCK_W-1:0] blk_data;
  wire  [OMQ_SRT_BCOUNT_W-1:0] blk_count;
  wire                         blk_last;

  omq_srt_cfg u_cfg (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cmd_cfg_valid_i       (cfg_valid),
    .cmd_cfg_index_i       (cfg_index),
    .cmd_cfg_data_i        (cfg_data),
    .srt_cfg_keys_o        (cfg_keys),
    .srt_cfg_key_used_o    (cfg_key_used),
    .srt_cfg_key_col_o     (cfg_key_col),
    .srt_cfg_key_bytes_o   (cfg_key_bytes),
    .srt_cfg_key_type_o    (cfg_key_type),
    .srt_cfg_key_desc_o    (cfg_key_desc),
    .srt_cfg_key_nfirst_o  (cfg_key_nfirst),
    .srt_cfg_key_nullable_o(cfg_key_nullable),
    .srt_cfg_key_beat_o    (cfg_key_beat),
    .srt_cfg_key_slot_o    (cfg_key_slot),
    .srt_cfg_key_pos_o     (cfg_key_pos),
    .srt_cfg_key_msb_o     (cfg_key_msb),
    .srt_cfg_topn_o        (cfg_topn),
    .srt_cfg_rows_a_o      (cfg_rows_a),
    .srt_cfg_rows_zero_o   (cfg_rows_zero),
    .srt_cfg_scratch_addr_o(cfg_scratch_addr),
    .srt_cfg_half_o        (cfg_half),
    .srt_cfg_run_len_o     (cfg_run_len)
  );

  omq_srt_rec u_rec (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rec_clear_i           (rec_clear),
    .rec_open_i            (rec_open),
    .srt_cfg_key_used_i    (cfg_key_used),
    .srt_cfg_key_bytes_i   (cfg_key_bytes),
    .srt_cfg_key_type_i    (cfg_key_type),
    .srt_cfg_key_desc_i    (cfg_key_desc),
    .srt_cfg_key_nfirst_i  (cfg_key_nfirst),
    .srt_cfg_key_nullable_i(cfg_key_nullable),
    .srt_cfg_key_beat_i    (cfg_key_beat),
    .srt_cfg_key_slot_i    (cfg_key_slot),
    .srt_cfg_key_pos_i     (cfg_key_pos),
    .srt_cfg_key_msb_i     (cfg_key_msb),
    .flt_sel_valid_i       (sel_valid),
    .flt_sel_data_i        (sel_data),
    .flt_sel_null_i        (sel_null),
    .flt_sel_lanes_i       (sel_lanes),
    .flt_sel_mask_i        (sel_mask),
    .flt_sel_row_i         (sel_row),
    .flt_sel_beat_i        (sel_beat),
    .flt_sel_last_beat_i   (sel_last_beat),
    .flt_sel_last_batch_i  (sel_last_batch),
    .rec_sel_ready_o       (sel_ready),
    .rec_valid_o           (rec_valid),
    .rec_ready_i           (rec_ready),
    .rec_data_o            (rec_data),
    .rec_one_o             (rec_one),
    .rec_last_o            (rec_last)
  );

  // The network takes either the record builder or the bench driver
  assign rec_ready = chain ? net_ready : rec_sink_ready;
  assign net_valid = chain ? rec_valid : drv_valid;
  assign net_data  = chain ? rec_data : drv_data;
  assign net_one   = chain ? rec_one : drv_one;
  assign net_last  = chain ? rec_last : drv_last;

  omq_srt_bnet u_bnet (
    .clk         (clk),
    .rst_n       (rst_n),
    .bnet_clear_i(bnet_clear),
    .rec_valid_i (net_valid),
    .rec_ready_o (net_ready),
    .rec_data_i  (net_data),
    .rec_one_i   (net_one),
    .rec_last_i  (net_last),
    .blk_valid_o (blk_valid),
    .blk_ready_i (blk_ready),
    .blk_data_o  (blk_data),
    .blk_count_o (blk_count),
    .blk_last_o  (blk_last)
  );

  // ==========================================================================
  // Stream checks
  // ==========================================================================

  // A clear may drop a stream, so the checks treat it as a transfer
  omq_stream_chk #(
    .WIDTH(REC_W + 2)
  ) u_rec_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(rec_valid),
    .ready_i(rec_ready || rec_clear),
    .data_i ({rec_data, rec_one, rec_last})
  );

  omq_stream_chk #(
    .WIDTH(REC_W + 2)
  ) u_net_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(net_valid),
    .ready_i(net_ready || bnet_clear || rec_clear),
    .data_i ({net_data, net_one, net_last})
  );

  omq_stream_chk #(
    .WIDTH(OMQ_SRT_BLOCK_W + OMQ_SRT_BCOUNT_W + 1)
  ) u_blk_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(blk_valid),
    .ready_i(blk_ready || bnet_clear),
    .data_i ({blk_data, blk_count, blk_last})
  );

  a_sel_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n) sel_ready |-> rec_open && !rec_clear)
  else fail("batch ready outside the open window");

  // ==========================================================================
  // Monitors
  // ==========================================================================

  typedef struct {
    rec_t data;
    bit one;
    bit last;
    longint unsigned at;
  } rec_xfer_t;

  typedef struct {
    rec_t recs[BLOCK];
    int count;
    bit last;
    longint unsigned at;
  } blk_xfer_t;

  rec_xfer_t       rec_seen      [$];
  rec_xfer_t       net_seen      [$];
  blk_xfer_t       blk_seen      [$];
  longint unsigned beat_at       [$];
  longint unsigned net_stall = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rec_valid && rec_ready && !rec_clear) begin
        rec_seen.push_back('{data: rec_data, one: rec_one, last: rec_last, at: cycle});
      end
      if (net_valid && net_ready && !bnet_clear) begin
        net_seen.push_back('{data: net_data, one: net_one, last: net_last, at: cycle});
      end
      if (net_valid && !net_ready) net_stall++;
      if (sel_valid && sel_ready) beat_at.push_back(cycle);
      if (blk_valid && blk_ready && !bnet_clear) begin
        blk_xfer_t blk;
        for (int slot = 0; slot < BLOCK; slot++) blk.recs[slot] = blk_data[slot*REC_W+:REC_W];
        blk.count = int'(blk_count);
        blk.last  = blk_last;
        blk.at    = cycle;
        blk_seen.push_back(blk);
      end
    end
  end

  task automatic clear_seen();
    rec_seen.delete();
    net_seen.delete();
    blk_seen.delete();
    beat_at.delete();
    net_stall = 0;
  endtask

  // ==========================================================================
  // Job and reference encoding
  // ==========================================================================

  // Outputs of omq_srt_cfg
  typedef struct {
    logic [2:0]                 keys;
    logic [KEYS-1:0]            key_used;
    logic [KEYS*OMQ_COL_W-1:0]  key_col;
    logic [KEYS*4-1:0]          key_bytes;
    logic [KEYS*4-1:0]          key_type;
    logic [KEYS-1:0]            key_desc;
    logic [KEYS-1:0]            key_nfirst;
    logic [KEYS-1:0]            key_nullable;
    logic [KEYS*3-1:0]          key_beat;
    logic [KEYS*3-1:0]          key_slot;
    logic [KEYS*3-1:0]          key_pos;
    logic [KEYS*8-1:0]          key_msb;
    logic [OMQ_ROW_W-1:0]       topn;
    logic [OMQ_ROW_W-1:0]       rows_a;
    logic                       rows_zero;
    logic [OMQ_ADDR_W-1:0]      scratch_addr;
    logic [OMQ_SRT_BYTES_W-1:0] half;
    logic [RUN_W-1:0]           run_len;
  } cfg_view_t;

  // The job and its reference encoding sit in a class so that Verilator
  // compiles them once rather than inline at every call in the tests.
  class sort_job;
    int          ncols;
    bit   [ 3:0] col_type     [OMQ_MAX_COLS];
    bit          col_nullable [OMQ_MAX_COLS];
    int          nkeys;
    int          key_col      [        KEYS];
    bit          key_desc     [        KEYS];
    bit          key_nfirst   [        KEYS];
    bit   [31:0] topn;
    bit   [31:0] rows_a;
    bit   [47:0] scratch_addr;

    // Rows: raw values (low w bytes used), null flags and selection
    u64_t        row_value    [           $] [OMQ_MAX_COLS];
    bit          row_null     [           $] [OMQ_MAX_COLS];
    bit          row_sel      [           $];

    // Beat plan of the batch stream, built from the batch stream rules
    int          plan_beat    [OMQ_MAX_COLS];
    int          plan_slot    [OMQ_MAX_COLS];
    int          plan_beats;

    static function int type_bytes(input bit [3:0] code);
      case (code)
        OMQ_TYPE_INT8:                                  return 1;
        OMQ_TYPE_INT16:                                 return 2;
        OMQ_TYPE_INT32, OMQ_TYPE_DATE, OMQ_TYPE_STRING: return 4;
        default:                                        return 8;
      endcase
    endfunction

    function void make_plan();
      int beat = 0;
      int widths   [4] = '{8, 4, 2, 1};
      foreach (widths[group]) begin
        int per_beat = 8 / widths[group];
        int seen = 0;
        for (int col = 0; col < ncols; col++) begin
          if (type_bytes(col_type[col]) != widths[group]) continue;
          plan_beat[col] = beat + seen / per_beat;
          plan_slot[col] = seen % per_beat;
          seen++;
        end
        beat += (seen + per_beat - 1) / per_beat;
      end
      plan_beats = beat;
    endfunction

    static function u64_t width_mask(input int bytes);
      return bytes == 8 ? '1 : (64'd1 << (8 * bytes)) - 64'd1;
    endfunction

    // Order-preserving value of one key, w bytes wide
    static function u64_t encode_value(input bit [3:0] code, input u64_t raw, input bit desc);
      int   bytes = type_bytes(code);
      u64_t mask = width_mask(bytes);
      u64_t value = raw & mask;
      if (code == OMQ_TYPE_DOUBLE) begin
        if (value[62:52] == 11'h7FF && value[51:0] != 0) value = 64'h7FF8_0000_0000_0000;
        if (value == 64'h8000_0000_0000_0000) value = 0;
        if (value[63]) value = ~value;
        else value[63] = 1'b1;
      end else if (code != OMQ_TYPE_STRING) begin
        value[8*bytes-1] = ~value[8*bytes-1];
      end
      if (desc) value = ~value;
      return value & mask;
    endfunction

    function rec_t expect_record(input int row);
      rec_t rec = '0;
      int   top = OMQ_SRT_KEY_HI;
      for (int key = 0; key < nkeys; key++) begin
        int col = key_col[key];
        int bytes = type_bytes(col_type[col]);
        bit is_null = col_nullable[col] && row_null[row][col];
        u64_t value = is_null ? 64'd0 : encode_value(
            col_type[col], row_value[row][col], key_desc[key]
        );
        rec[top] = key_nfirst[key] ? !is_null : is_null;
        for (int bit_index = 0; bit_index < 8 * bytes; bit_index++) begin
          rec[top-8*bytes+bit_index] = value[bit_index];
        end
        top -= 8 * bytes + 1;
      end
      rec[31:0] = row;
      return rec;
    endfunction

    // Key order of two rows by the SORT output rules, row order on a tie:
    // -1 when row a sorts first
    function int semantic_cmp(input int row_a, input int row_b);
      for (int key = 0; key < nkeys; key++) begin
        int col = key_col[key];
        int bytes = type_bytes(col_type[col]);
        bit null_a = col_nullable[col] && row_null[row_a][col];
        bit null_b = col_nullable[col] && row_null[row_b][col];
        int order = 0;
        if (null_a && null_b) continue;
        if (null_a || null_b) begin
          order = null_a ? -1 : 1;
          return key_nfirst[key] ? order : -order;
        end
        if (col_type[col] == OMQ_TYPE_DOUBLE) begin
          u64_t bits_a = row_value[row_a][col];
          u64_t bits_b = row_value[row_b][col];
          bit   nan_a = bits_a[62:52] == 11'h7FF && bits_a[51:0] != 0;
          bit   nan_b = bits_b[62:52] == 11'h7FF && bits_b[51:0] != 0;
          if (nan_a && nan_b) order = 0;
          else if (nan_a) order = 1;
          else if (nan_b) order = -1;
          else begin
            real value_a = $bitstoreal(bits_a);
            real value_b = $bitstoreal(bits_b);
            order = value_a < value_b ? -1 : value_a > value_b ? 1 : 0;
          end
        end else if (col_type[col] == OMQ_TYPE_STRING) begin
          u64_t value_a = row_value[row_a][col] & width_mask(bytes);
          u64_t value_b = row_value[row_b][col] & width_mask(bytes);
          order = value_a < value_b ? -1 : value_a > value_b ? 1 : 0;
        end else begin
          int     shift = 64 - 8 * bytes;
          longint value_a = longint'(row_value[row_a][col] << shift) >>> shift;
          longint value_b = longint'(row_value[row_b][col] << shift) >>> shift;
          order = value_a < value_b ? -1 : value_a > value_b ? 1 : 0;
        end
        if (key_desc[key]) order = -order;
        if (order != 0) return order;
      end
      return row_a < row_b ? -1 : row_a > row_b ? 1 : 0;
    endfunction

    // Random jobs and values

    static function u64_t random_double();
      case ($urandom_range(
          11
      ))
        0:       return 64'h0000_0000_0000_0000;
        1:       return 64'h8000_0000_0000_0000;
        2:       return 64'h7FF0_0000_0000_0000;
        3:       return 64'hFFF0_0000_0000_0000;
        4:       return 64'h7FF8_0000_0000_0000;
        5:       return {1'b0, 11'h7FF, 52'd1 + 52'($urandom())};
        6:       return {1'b1, 11'h7FF, 52'd1 + 52'($urandom())};
        7:       return {1'($urandom_range(1)), 11'd0, 20'($urandom()), 32'($urandom())};
        8:       return $realtobits(real'($urandom_range(8)) - 4.0);
        default: return {$urandom(), $urandom()};
      endcase
    endfunction

    static function u64_t random_value(input bit [3:0] code, input int spread);
      int bytes = type_bytes(code);
      if (code == OMQ_TYPE_DOUBLE) return random_double();
      case ($urandom_range(
          9
      ))
        0:       return width_mask(bytes) >> 1;
        1:       return u64_t'(1) << (8 * bytes - 1);
        2:       return '1;
        3:       return 0;
        4, 5:    return u64_t'($urandom_range(spread));
        6:       return -u64_t'($urandom_range(spread));
        default: return {$urandom(), $urandom()};
      endcase
    endfunction

    // Numeric key types only, at most 24 key bytes
    function void random_job(input int rows, input int max_cols = 8, input int null_pct = 20,
                             input bit keep_cols = 0);
      int key_bytes = 0;
      if (!keep_cols) begin
        ncols = $urandom_range(max_cols, 1);
        for (int col = 0; col < OMQ_MAX_COLS; col++) begin
          col_type[col]     = 4'($urandom_range(7));
          col_nullable[col] = chance(50);
        end
      end
      nkeys = $urandom_range(KEYS, 1);
      for (int key = 0; key < KEYS; key++) begin
        key_col[key]    = 0;
        key_desc[key]   = chance(50);
        key_nfirst[key] = chance(50);
      end
      for (int key = 0; key < nkeys; key++) begin
        int col;
        int tries = 0;
        do begin
          col = $urandom_range(ncols - 1);
          tries++;
        end while ((col_type[col] == OMQ_TYPE_STRING || key_bytes + type_bytes(
            col_type[col]
        ) > OMQ_MAX_SORT_KEY) && tries < 50);
        if (col_type[col] == OMQ_TYPE_STRING && key == 0) col_type[col] = OMQ_TYPE_INT64;
        if (col_type[col] == OMQ_TYPE_STRING || key_bytes + type_bytes(
                col_type[col]
            ) > OMQ_MAX_SORT_KEY) begin
          nkeys = key;
          break;
        end
        key_col[key] = col;
        key_bytes += type_bytes(col_type[col]);
      end
      topn         = chance(30) ? 0 : chance(50) ? $urandom_range(3000) : $urandom();
      rows_a       = rows;
      scratch_addr = {16'($urandom()), $urandom()} & 48'hFFFF_FFFF_FF80;
      make_rows(rows, null_pct, 30);
      make_plan();
    endfunction

    function void make_rows(input int rows, input int null_pct, input int sel_pct);
      int spread = chance(50) ? 3 : 1000;
      row_value.delete();
      row_null.delete();
      row_sel.delete();
      for (int row = 0; row < rows; row++) begin
        u64_t values[OMQ_MAX_COLS];
        bit   nulls [OMQ_MAX_COLS];
        for (int col = 0; col < OMQ_MAX_COLS; col++) begin
          values[col] = random_value(col_type[col], spread) & width_mask(type_bytes(col_type[col]));
          nulls[col] = col_nullable[col] && chance(null_pct);
        end
        row_value.push_back(values);
        row_null.push_back(nulls);
        row_sel.push_back(chance(100 - sel_pct));
      end
    endfunction

    // Configuration sections 0 to 31, then the descriptor halves. Sections
    // that the sort does not read carry random data.
    function void sections(output bit [255:0] data[$]);
      bit [255:0] header = '0;
      bit [255:0] oper = '0;
      bit [255:0] desc_lo = '0;
      header[OMQ_HDR_NCOLS*8+:8]   = 8'(ncols);
      header[OMQ_HDR_NLEAVES*8+:8] = 8'($urandom_range(3));
      for (int col = 0; col < OMQ_MAX_COLS; col++) begin
        header[(OMQ_HDR_COL_TYPE+col)*8+:8] = {
          2'($urandom()), 1'b0, col_nullable[col], col_type[col]
        };
        header[(OMQ_HDR_COL_SCALE+col)*8+:8] = 8'($urandom());
      end
      oper[OMQ_OPER_KEYS*8+:8] = 8'(nkeys);
      for (int key = 0; key < KEYS; key++) begin
        oper[(OMQ_OPER_SKEY0+key)*8+:8] = {
          2'b00, key_nfirst[key], key_desc[key], 1'b0, 3'(key_col[key])
        };
      end
      oper[OMQ_OPER_TOPN*8+:32]        = topn;
      desc_lo[OMQ_DESC_OPCODE*8+:8]    = OMQ_OP_SORT;
      desc_lo[OMQ_DESC_ROWS_A*8+:32]   = rows_a;
      desc_lo[OMQ_DESC_ROWS_B*8+:32]   = $urandom();
      desc_lo[OMQ_DESC_SCR_ADDR*8+:64] = {16'd0, scratch_addr};
      data.delete();
      for (int index = 0; index < 32; index++) begin
        if (index == OMQ_SEC_HEADER) data.push_back(header);
        else if (index == OMQ_SEC_OPER) data.push_back(oper);
        else data.push_back({8{$urandom()}});
      end
      data.push_back(desc_lo);
      data.push_back({8{$urandom()}});
    endfunction

    // Record stream against the selected rows
    function void record_faults(input rec_xfer_t seen[$], output string faults[$]);
      rec_t expected  [$];
      rec_t got       [$];
      int   lasts = 0;
      faults.delete();
      for (int row = 0; row < row_value.size(); row++) begin
        if (row_sel[row]) expected.push_back(expect_record(row));
      end
      foreach (seen[index]) begin
        if (seen[index].last) lasts++;
        if (seen[index].one) got.push_back(seen[index].data);
        else if (index != seen.size() - 1)
          faults.push_back($sformatf("transfer %0d without a record is not the last", index));
      end
      if (lasts != 1 || seen.size() == 0 || !seen[$].last)
        faults.push_back($sformatf("%0d last transfers, the last one must close the stream", lasts
                         ));
      if (got.size() != expected.size())
        faults.push_back($sformatf("%0d records, expected %0d", got.size(), expected.size()));
      for (int index = 0; index < got.size() && index < expected.size(); index++) begin
        if (got[index] !== expected[index]) begin
          faults.push_back(
              $sformatf(
              "record %0d\n  got      %h\n  expected %h", index, got[index], expected[index]));
        end
      end
      order_faults(got, faults);
    endfunction

    // The unsigned order of the records must be the SORT order of their rows
    function void order_faults(input rec_t records[$], inout string faults[$]);
      rec_t sorted[$] = records;
      sorted.sort();
      for (int index = 1; index < sorted.size(); index++) begin
        int row_a = int'(sorted[index-1][31:0]);
        int row_b = int'(sorted[index][31:0]);
        if (row_a >= row_value.size() || row_b >= row_value.size()) continue;
        if (semantic_cmp(row_a, row_b) >= 0) begin
          faults.push_back($sformatf(
                           "row %0d sorts after row %0d but its record is smaller", row_a, row_b));
        end
      end
    endfunction

    // Configuration outputs against the job
    function void cfg_faults(input cfg_view_t view, output string faults[$]);
      int     top = OMQ_SRT_KEY_HI;
      longint half = ((longint'(rows_a) * 32 + 127) / 128) * 128;
      longint run_len = topn == 0 ? 2048 : ((longint'(topn) + 3) / 4) * 4;
      faults.delete();
      if (run_len > 2048) run_len = 2048;
      if (view.keys != 3'(nkeys))
        faults.push_back($sformatf("keys %0d, expected %0d", view.keys, nkeys));
      for (int key = 0; key < KEYS; key++) begin
        int col = key_col[key];
        int bytes = type_bytes(col_type[col]);
        if (view.key_used[key] != (key < nkeys)) faults.push_back($sformatf("key %0d used", key));
        if (key >= nkeys) continue;
        if (view.key_col[key*3+:3] != 3'(col)) faults.push_back($sformatf("key %0d column", key));
        if (view.key_bytes[key*4+:4] != 4'(bytes))
          faults.push_back($sformatf("key %0d bytes", key));
        if (view.key_type[key*4+:4] != col_type[col])
          faults.push_back($sformatf("key %0d type", key));
        if (view.key_desc[key] != key_desc[key])
          faults.push_back($sformatf("key %0d descending", key));
        if (view.key_nfirst[key] != key_nfirst[key])
          faults.push_back($sformatf("key %0d nulls first", key));
        if (view.key_nullable[key] != col_nullable[col])
          faults.push_back($sformatf("key %0d nullable", key));
        if (view.key_beat[key*3+:3] != 3'(plan_beat[col]))
          faults.push_back(
              $sformatf(
              "key %0d beat %0d, expected %0d", key, view.key_beat[key*3+:3], plan_beat[col]));
        if (view.key_slot[key*3+:3] != 3'(plan_slot[col]))
          faults.push_back(
              $sformatf(
              "key %0d slot %0d, expected %0d", key, view.key_slot[key*3+:3], plan_slot[col]));
        if (view.key_pos[key*3+:3] != 3'(plan_slot[col] * bytes))
          faults.push_back($sformatf("key %0d lane byte", key));
        if (view.key_msb[key*8+:8] != 8'(top))
          faults.push_back($sformatf(
                           "key %0d msb %0d, expected %0d", key, view.key_msb[key*8+:8], top));
        top -= 8 * bytes + 1;
      end
      if (view.topn != topn) faults.push_back("TOPN");
      if (view.rows_a != rows_a) faults.push_back("ROWS_A");
      if (view.rows_zero != (rows_a == 0)) faults.push_back("rows zero");
      if (view.scratch_addr != scratch_addr) faults.push_back("SCRATCH_ADDR");
      if (longint'(view.half) != half)
        faults.push_back($sformatf("half %0d, expected %0d for %0d rows", view.half, half, rows_a));
      if (longint'(view.run_len) != run_len)
        faults.push_back($sformatf(
                         "run length %0d, expected %0d for TOPN %0d", view.run_len, run_len, topn));
    endfunction

  endclass

  sort_job         model = new();

  // ==========================================================================
  // Configuration bus
  // ==========================================================================

  bit      [255:0] job_sections  [$];

  // Sections 0 to 31, then the descriptor halves
  function automatic bit [255:0] section(input int index);
    int position;
    position = index < CFG_SECTIONS ? index : CFG_SECTIONS + index - int'(OMQ_CFG_DESC_LO);
    return job_sections[position];
  endfunction

  task automatic configure();
    model.sections(job_sections);
    send_sections(0);
    // The phase mode leads the start by four cycles
    step(4);
  endtask

  // Configuration outputs against the job
  task automatic check_cfg();
    cfg_view_t view;
    string     faults[$];
    view.keys         = cfg_keys;
    view.key_used     = cfg_key_used;
    view.key_col      = cfg_key_col;
    view.key_bytes    = cfg_key_bytes;
    view.key_type     = cfg_key_type;
    view.key_desc     = cfg_key_desc;
    view.key_nfirst   = cfg_key_nfirst;
    view.key_nullable = cfg_key_nullable;
    view.key_beat     = cfg_key_beat;
    view.key_slot     = cfg_key_slot;
    view.key_pos      = cfg_key_pos;
    view.key_msb      = cfg_key_msb;
    view.topn         = cfg_topn;
    view.rows_a       = cfg_rows_a;
    view.rows_zero    = cfg_rows_zero;
    view.scratch_addr = cfg_scratch_addr;
    view.half         = cfg_half;
    view.run_len      = cfg_run_len;
    model.cfg_faults(view, faults);
    report("cfg", faults);
  endtask

  // ==========================================================================
  // Selected batch driver
  // ==========================================================================

  // gap_pct: chance of an idle cycle before a beat. junk_null sets null bits of
  // columns that are not NULLABLE, which the record build must ignore.
  task automatic send_batches(input int gap_pct, input bit junk_null = 1'b0);
    int rows = model.row_value.size();
    int batches = (rows + 7) / 8;
    for (int batch = 0; batch < batches; batch++) begin
      bit [7:0] lanes = '0;
      bit [7:0] mask = '0;
      for (int lane = 0; lane < 8; lane++) begin
        if (batch * 8 + lane < rows) begin
          lanes[lane] = 1'b1;
          mask[lane]  = model.row_sel[batch*8+lane];
        end
      end
      for (int beat = 0; beat < model.plan_beats; beat++) begin
        bit [OMQ_BATCH_W-1:0] data = '0;
        bit [ OMQ_NULL_W-1:0] nulls = '0;
        for (int lane = 0; lane < 8; lane++) begin
          int row = batch * 8 + lane;
          if (!lanes[lane]) continue;
          for (int col = 0; col < model.ncols; col++) begin
            int bytes = sort_job::type_bytes(model.col_type[col]);
            if (model.plan_beat[col] != beat) continue;
            for (int byte_index = 0; byte_index < bytes; byte_index++) begin
              data[lane*64+(model.plan_slot[col]*bytes+byte_index)*8+:8] =
                  model.row_value[row][col][byte_index*8+:8];
            end
            nulls[lane*8+model.plan_slot[col]] = model.col_nullable[col] ?
                model.row_null[row][col] : junk_null && chance(50);
          end
        end
        while (chance(gap_pct)) step();
        sel_valid      = 1'b1;
        sel_data       = data;
        sel_null       = nulls;
        sel_lanes      = lanes;
        sel_mask       = mask;
        sel_row        = 32'(batch * 8);
        sel_beat       = 3'(beat);
        sel_last_beat  = beat == model.plan_beats - 1;
        sel_last_batch = batch == batches - 1;
        @(posedge clk);
        while (!sel_ready) @(posedge clk);
        @(negedge clk);
        sel_valid = 1'b0;
        sel_data  = '0;
        sel_null  = '0;
      end
    end
  endtask

  // rec_ready pattern on the record port when the network is not chained
  task automatic sink_pattern(input int busy_pct, input int cycles);
    repeat (cycles) begin
      rec_sink_ready = !chance(busy_pct);
      step();
    end
    rec_sink_ready = 1'b1;
  endtask

  task automatic wait_rec_last(input string name);
    int idle = 0;
    while (!(rec_seen.size() > 0 && rec_seen[$].last) && idle < IDLE_LIMIT) begin
      step();
      idle++;
    end
    if (idle >= IDLE_LIMIT) fail($sformatf("%s: record stream never ended", name));
  endtask

  // Records of the selected rows, in row order, and the closing transfer
  task automatic check_records(input string name);
    string faults[$];
    model.record_faults(rec_seen, faults);
    report(name, faults);
  endtask

  // ==========================================================================
  // Block checks
  // ==========================================================================

  function automatic bit [OMQ_SRT_KEY_HI+1:0] cmp_key(input rec_t rec);
    /*verilator no_inline_task*/
    return {rec[OMQ_SRT_END_BIT], rec[OMQ_SRT_KEY_HI:0]};
  endfunction

  // Block i holds input records 16 i to 16 i + count - 1, sorted, padded
  // with end markers. An input closed by a transfer without a record after a
  // full block gives a last block of count zero.
  function automatic void block_faults(input blk_xfer_t blocks[$], input rec_t input_recs[$],
                                       input bit empty_last, output string faults[$]);
    /*verilator no_inline_task*/
    int expect_blocks = (input_recs.size() + BLOCK - 1) / BLOCK;
    int start = 0;
    if (expect_blocks == 0 || (empty_last && input_recs.size() % BLOCK == 0)) expect_blocks++;
    if (blocks.size() != expect_blocks)
      faults.push_back($sformatf("%0d blocks, expected %0d", blocks.size(), expect_blocks));
    foreach (blocks[index]) begin
      int   count = input_recs.size() - start;
      rec_t want                              [$];
      rec_t have                              [$];
      if (count > BLOCK) count = BLOCK;
      if (count < 0) count = 0;
      if (blocks[index].count != count)
        faults.push_back($sformatf(
                         "block %0d count %0d, expected %0d", index, blocks[index].count, count));
      if (blocks[index].last != (index == blocks.size() - 1))
        faults.push_back($sformatf("block %0d last flag %0d", index, blocks[index].last));
      for (int slot = 0; slot < BLOCK; slot++) begin
        rec_t rec = blocks[index].recs[slot];
        if (slot >= blocks[index].count) begin
          if (rec !== END_MARK)
            faults.push_back($sformatf("block %0d slot %0d is not an end marker", index, slot));
        end else begin
          have.push_back(rec);
          if (rec[OMQ_SRT_END_BIT])
            faults.push_back($sformatf("block %0d slot %0d marked", index, slot));
        end
        if (slot > 0 && cmp_key(blocks[index].recs[slot-1]) > cmp_key(rec))
          faults.push_back($sformatf(
                           "block %0d slots %0d and %0d out of order", index, slot - 1, slot));
      end
      for (int offset = 0; offset < count; offset++) want.push_back(input_recs[start+offset]);
      want.sort();
      have.sort();
      if (!same_records(want, have))
        faults.push_back($sformatf("block %0d is not a permutation of its input", index));
      start += count;
    end
  endfunction

  task automatic check_blocks(input string name, input rec_t input_recs[$], input bit empty_last);
    string faults[$];
    block_faults(blk_seen, input_recs, empty_last, faults);
    report(name, faults);
  endtask

  function automatic bit same_records(input rec_t left[$], input rec_t right[$]);
    /*verilator no_inline_task*/
    if (left.size() != right.size()) return 1'b0;
    foreach (left[index]) if (left[index] !== right[index]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_blk_last(input string name);
    int idle = 0;
    while (!(blk_seen.size() > 0 && blk_seen[$].last) && idle < IDLE_LIMIT) begin
      step();
      idle++;
    end
    if (idle >= IDLE_LIMIT) fail($sformatf("%s: block stream never ended", name));
  endtask

  // ==========================================================================
  // Direct record driver
  // ==========================================================================

  // Random records as omq_srt_rec builds them: bits 255 to 228 clear. Keys
  // repeat often so that row ids decide.
  function automatic rec_t random_record(input int row, input int key_spread);
    /*verilator no_inline_task*/
    rec_t rec = '0;
    for (int word = 1; word < 8; word++) rec[word*32+:32] = $urandom();
    rec[OMQ_SRT_KEY_HI:OMQ_SRT_KEY_HI-7] = 8'($urandom_range(key_spread));
    rec[REC_W-1:OMQ_SRT_KEY_HI+1]        = '0;
    rec[31:0]                            = row;
    return rec;
  endfunction

  // gap_pct: idle cycles between records. empty_last closes the input with a
  // transfer that carries no record.
  task automatic drive_records(input rec_t recs[$], input int gap_pct, input bit empty_last);
    int total = recs.size() + (empty_last || recs.size() == 0 ? 1 : 0);
    for (int index = 0; index < total; index++) begin
      while (chance(gap_pct)) step();
      drv_valid = 1'b1;
      drv_one   = index < recs.size();
      drv_data  = index < recs.size() ? recs[index] : '0;
      drv_last  = index == total - 1;
      @(posedge clk);
      while (!net_ready) @(posedge clk);
      @(negedge clk);
      drv_valid = 1'b0;
      drv_one   = 1'b0;
      drv_last  = 1'b0;
    end
  endtask

  task automatic blk_pattern(input int busy_pct, input int cycles);
    repeat (cycles) begin
      blk_ready = !chance(busy_pct);
      step();
    end
    blk_ready = 1'b1;
  endtask

  task automatic reset_bench();
    chain          = 1'b0;
    rec_open       = 1'b0;
    rec_sink_ready = 1'b1;
    blk_ready      = 1'b1;
    rec_clear      = 1'b1;
    bnet_clear     = 1'b1;
    step();
    rec_clear  = 1'b0;
    bnet_clear = 1'b0;
    step(2);
    clear_seen();
  endtask

  `include "tb_srt_bnet_tests.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string test;
    test = test_plusargs();
    reset_pulse();
    step(2);
    run_test(test);
    step(20);
    if (u_rec_chk.fail_count + u_net_chk.fail_count + u_blk_chk.fail_count +
        u_rec.u_rec_chk.fail_count != 0)
      fail("checker failures");
    test_verdict();
  end

endmodule
