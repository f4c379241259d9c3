// ============================================================================
// omq_rd_req.v : read context walk, tag grant and AR issue
// ============================================================================

module omq_rd_req (
  clk,
  rst_n,
  rd_start_i,
  rd_clear_i,
  rd_stop_i,
  rd_flush_i,
  rd_act_i,
  rd_val_addr_i,
  rd_nul_addr_i,
  rd_val_blocks_i,
  rd_nul_blocks_i,
  rd_wclass_i,
  rd_str_base_i,
  rd_str_ahead_i,
  rd_str_valid_i,
  rd_str_first_i,
  rd_str_limit_i,
  rd_str_rows_i,
  rd_str_cursor_i,
  rd_str_span_i,
  rd_merge_i,
  rd_single_i,
  rd_run_load_i,
  rd_run_addr_i,
  rd_run_blocks_i,
  rd_rec_pop_i,
  rd_rec_credit_i,
  rd_ctl_want_i,
  rd_ctl_blk_i,
  rd_ctl_off_i,
  rd_ctl_len_i,
  rd_ctl_last_i,
  rd_ctl_apply_o,
  rd_count_i,
  rd_freed_i,
  rd_alloc_o,
  rd_alloc_walker_o,
  rd_alloc_tag_o,
  rd_alloc_len_o,
  rd_alloc_ctl_o,
  rd_alloc_last_o,
  rd_drop_o,
  rd_walk_done_o,
  rd_ar_idle_o,
  rd_str_want_o,
  m_axi_arid,
  m_axi_araddr,
  m_axi_arlen,
  m_axi_arsize,
  m_axi_arburst,
  m_axi_arcache,
  m_axi_arprot,
  m_axi_arvalid,
  m_axi_arready
);

  `include "omq_cfg.vh"
  `include "omq_stream.vh"

  input wire clk;
  input wire rst_n;

  // Phase setup
  input wire rd_start_i;
  input wire rd_clear_i;
  input wire rd_stop_i;
  input wire rd_flush_i;
  input wire [OMQ_RD_CTL_WALKER-1:0] rd_act_i;
  input wire [OMQ_MAX_COLS*OMQ_BLK_W-1:0] rd_val_addr_i;
  input wire [OMQ_MAX_COLS*OMQ_BLK_W-1:0] rd_nul_addr_i;
  input wire [OMQ_MAX_COLS*OMQ_RD_BLOCKS_W-1:0] rd_val_blocks_i;
  input wire [OMQ_MAX_COLS*OMQ_RD_BLOCKS_W-1:0] rd_nul_blocks_i;
  input wire [OMQ_MAX_COLS*OMQ_WCLASS_W-1:0] rd_wclass_i;
  input wire [OMQ_BLK_W-1:0] rd_str_base_i;
  input wire [OMQ_BLK_W-1:0] rd_str_ahead_i;

  // String range from the unpacker
  input wire rd_str_valid_i;
  input wire [OMQ_ROW_W-OMQ_BURST_LOG2-1:0] rd_str_first_i;
  input wire [OMQ_ROW_W-1:0] rd_str_limit_i;
  input wire [OMQ_ROW_W-1:0] rd_str_rows_i;
  input wire [OMQ_ROW_W-1:0] rd_str_cursor_i;
  input wire [OMQ_ROW_W-1:0] rd_str_span_i;

  // Run contexts of a merge pass on walkers 0 to 15
  input wire rd_merge_i;
  input wire rd_single_i;
  input wire [OMQ_SRT_WAYS-1:0] rd_run_load_i;
  input wire [OMQ_BLK_W-1:0] rd_run_addr_i;
  input wire [OMQ_SRT_BYTES_W-OMQ_BURST_LOG2-1:0] rd_run_blocks_i;
  input wire [OMQ_SRT_WAYS-1:0] rd_rec_pop_i;
  input wire [OMQ_SRT_WAYS*$clog2(OMQ_SRT_RD_DEPTH+1)-1:0] rd_rec_credit_i;

  // Control context
  input wire rd_ctl_want_i;
  input wire [OMQ_BLK_W-1:0] rd_ctl_blk_i;
  input wire [OMQ_BURST_BEAT_W-1:0] rd_ctl_off_i;
  input wire [OMQ_BURST_BEAT_W-1:0] rd_ctl_len_i;
  input wire rd_ctl_last_i;
  output wire rd_ctl_apply_o;

  // Tag lists
  input wire [OMQ_RD_WALKERS*OMQ_RD_COUNT_W-1:0] rd_count_i;
  input wire [OMQ_RD_TAGS-1:0] rd_freed_i;
  output wire rd_alloc_o;
  output wire [OMQ_RD_WALKERS-1:0] rd_alloc_walker_o;
  output wire [OMQ_RD_TAG_W-1:0] rd_alloc_tag_o;
  output wire [OMQ_BURST_BEAT_W-1:0] rd_alloc_len_o;
  output wire rd_alloc_ctl_o;
  output wire rd_alloc_last_o;
  output wire [OMQ_RD_TAGS-1:0] rd_drop_o;

  // Status
  output wire rd_walk_done_o;
  output wire rd_ar_idle_o;
  output wire rd_str_want_o;

  // AXI4 read address
  output wire [OMQ_ID_W-1:0] m_axi_arid;
  output wire [OMQ_ADDR_W-1:0] m_axi_araddr;
  output wire [OMQ_LEN_W-1:0] m_axi_arlen;
  output wire [OMQ_SIZE_W-1:0] m_axi_arsize;
  output wire [OMQ_BURST_W-1:0] m_axi_arburst;
  output wire [OMQ_CACHE_W-1:0] m_axi_arcache;
  output wire [OMQ_PROT_W-1:0] m_axi_arprot;
  output wire m_axi_arvalid;
  input wire m_axi_arready;

  localparam integer WALKERS = OMQ_RD_WALKERS;
  localparam integer COLS = OMQ_MAX_COLS;
  localparam integer STR_WALKER = OMQ_RD_STR_WALKER;
  localparam integer CTL_WALKER = OMQ_RD_CTL_WALKER;
  localparam integer TAG_W = OMQ_RD_TAG_W;
  localparam integer TAGS = OMQ_RD_TAGS;
  localparam integer BLK_W = OMQ_BLK_W;
  localparam integer CNT_W = OMQ_RD_BLOCKS_W;
  localparam integer LEFT_W = OMQ_SRT_BYTES_W - OMQ_BURST_LOG2;
  localparam integer KEY_W = 29;
  localparam integer SBLK_W = 26;
  localparam integer COUNT_W = OMQ_RD_COUNT_W;
  localparam integer POOL_W = 8;
  localparam integer REQ_W = 3 * WALKERS - 1;
  localparam integer AR_W = TAG_W + OMQ_ADDR_W + OMQ_LEN_W;
  localparam integer AR_DEPTH = 4;

  localparam [POOL_W-1:0] POOL_ALL = 8'd64;
  localparam [POOL_W-1:0] POOL_ONE = 8'd1;
  localparam [POOL_W-1:0] POOL_TWO = 8'd2;
  localparam [POOL_W-1:0] POOL_NONE = 8'd0;
  localparam [POOL_W-1:0] POOL_SHARED = 8'd1;
  localparam [COUNT_W-1:0] COUNT_TWO = 7'd2;
  localparam [COUNT_W-1:0] COUNT_FOUR = 7'd4;
  localparam [LEFT_W-1:0] LEFT_ONE = 1;
  localparam [KEY_W-1:0] KEY_BITMAP_STEP = 29'd64;
  localparam [KEY_W-1:0] KEY_RUN_STEP = OMQ_BURST_BEATS[KEY_W-1:0];
  localparam [KEY_W-1:0] KEY_RUN_SLACK = 2 * KEY_RUN_STEP;
  localparam integer CREDIT_W = $clog2(OMQ_SRT_RD_DEPTH + 1);
  localparam integer ROOM_W = 8;
  localparam [ROOM_W-1:0] ROOM_BLOCK = OMQ_BURST_BEATS[ROOM_W-1:0];
  localparam integer HOT_W = 5;
  localparam [HOT_W-1:0] HOT_SPAN = {HOT_W{1'b1}};
  localparam [HOT_W-1:0] HOT_ONE = 1;

  // Row keys count units of 16 rows, the rows of one block of 8-byte values
  function automatic [KEY_W-1:0] key_step;
    input [1:0] wclass;
    begin
      case (wclass)
        OMQ_WCLASS_1B: key_step = 29'd8;
        OMQ_WCLASS_2B: key_step = 29'd4;
        OMQ_WCLASS_4B: key_step = 29'd2;
        default:       key_step = 29'd1;
      endcase
    end
  endfunction

  // Lowest set bit, prefix tree
  function automatic [REQ_W-1:0] lowest_one;
    input [REQ_W-1:0] req;
    reg     [REQ_W-1:0] below;
    integer             span;
    integer             bit_idx;
    begin
      below = {req[REQ_W-2:0], 1'b0};
      for (span = 1; span < REQ_W; span = span * 2) begin
        for (bit_idx = REQ_W - 1; bit_idx >= span; bit_idx = bit_idx - 1) begin
          below[bit_idx] = below[bit_idx] | below[bit_idx-span];
        end
      end
      lowest_one = req & ~below;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Grant register
  // --------------------------------------------------------------------------

  reg                rd_grant_valid_q;
  reg  [WALKERS-1:0] rd_grant_q;
  reg                rd_grant_pool_q;
  reg  [  TAG_W-1:0] rd_grant_tag_q;
  wire [WALKERS-1:0] rd_apply;
  wire [WALKERS-1:0] rd_count_lt2;
  wire [WALKERS-1:0] rd_count_zero;
  wire [WALKERS-1:0] rd_below;
  wire [WALKERS-1:0] rd_res_two;
  wire [WALKERS-1:0] rd_res_held;
  wire [WALKERS-1:0] rd_want;
  wire [WALKERS-1:0] rd_active;
  wire [WALKERS-1:0] rd_eligible;
  wire [WALKERS-1:0] rd_claim;
  wire [       15:0] rd_popped;
  wire [       15:0] rd_min_want;
  wire [       15:0] rd_hot;

  assign rd_apply = rd_grant_valid_q ? rd_grant_q : {WALKERS{1'b0}};

  genvar walker;
  generate
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin : g_count
      wire [COUNT_W-1:0] count;

      assign count                 = rd_count_i[walker*COUNT_W+:COUNT_W];
      assign rd_count_lt2[walker]  = (count < COUNT_TWO);
      assign rd_count_zero[walker] = (count == 7'd0);
      // A run context of a merge pass keeps no reserve of its own. It may
      // take a tag ahead of the pool while its leaf has room for every record
      // it holds in the buffer and for one more block, because such a tag
      // drains without any pop. With equal keys the tree drains one run at a
      // time, and that run needs about 50 tags in flight at a 200-cycle
      // latency.
      if (walker < 16) begin : g_run
        wire [ROOM_W-1:0] credit;
        wire [ROOM_W-1:0] need;
        wire              room;

        assign credit = {{(ROOM_W - CREDIT_W) {1'b0}}, rd_rec_credit_i[walker*CREDIT_W+:CREDIT_W]};
        assign need = {{(ROOM_W - 4) {1'b0}}, count[1:0], 2'b00} + ROOM_BLOCK;
        assign room = (count < COUNT_FOUR) && (credit >= need);

        assign rd_below[walker] = rd_merge_i ? room : rd_count_lt2[walker];
        assign rd_res_two[walker] = rd_count_zero[walker] && !rd_merge_i;
        assign rd_res_held[walker] = !rd_merge_i;
      end else begin : g_col
        assign rd_below[walker]    = rd_count_lt2[walker];
        assign rd_res_two[walker]  = rd_count_zero[walker];
        assign rd_res_held[walker] = 1'b1;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Column walkers: values 0 to 7, bitmaps 8 to 15
  // --------------------------------------------------------------------------

  wire [16*BLK_W-1:0] rd_walk_addr;
  wire [16*KEY_W-1:0] rd_walk_key;
  wire [      16-1:0] rd_walk_class_sel;

  generate
    for (walker = 0; walker < 16; walker = walker + 1) begin : g_walk
      localparam integer COL = walker % COLS;
      localparam integer IS_BITMAP = walker / COLS;

      reg  [ BLK_W-1:0] addr_q;
      reg  [LEFT_W-1:0] left_q;
      reg  [ KEY_W-1:0] key_q;
      reg               active_q;
      reg               popped_q;
      reg  [ HOT_W-1:0] hot_q;
      wire [ KEY_W-1:0] step;
      wire [ BLK_W-1:0] start_addr;
      wire [ CNT_W-1:0] start_blocks;
      wire [ KEY_W-1:0] key_add;
      wire              key_sub;
      wire [ KEY_W-1:0] key_next;

      if (IS_BITMAP != 0) begin : g_bitmap
        assign step         = KEY_BITMAP_STEP;
        assign start_addr   = rd_nul_addr_i[COL*BLK_W+:BLK_W];
        assign start_blocks = rd_nul_blocks_i[COL*CNT_W+:CNT_W];
      end else begin : g_values
        assign step         = key_step(rd_wclass_i[COL*2+:2]);
        assign start_addr   = rd_val_addr_i[COL*BLK_W+:BLK_W];
        assign start_blocks = rd_val_blocks_i[COL*CNT_W+:CNT_W];
      end

      // A run context counts records requested and not yet popped, which
      // never goes below zero while the leaf pops follow the records sent
      assign key_add  = rd_apply[walker] ? (rd_merge_i ? KEY_RUN_STEP : step) : {KEY_W{1'b0}};
      assign key_sub  = rd_merge_i && rd_rec_pop_i[walker] && (key_q != {KEY_W{1'b0}});
      assign key_next = key_q + key_add - {{(KEY_W - 1) {1'b0}}, key_sub};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active_q <= 1'b0;
          left_q   <= {LEFT_W{1'b0}};
          key_q    <= {KEY_W{1'b0}};
        end else if (rd_clear_i) begin
          active_q <= 1'b0;
          left_q   <= {LEFT_W{1'b0}};
        end else if (rd_start_i) begin
          active_q <= rd_act_i[walker] && (start_blocks != {CNT_W{1'b0}});
          left_q   <= {{(LEFT_W - CNT_W) {1'b0}}, start_blocks};
          key_q    <= {KEY_W{1'b0}};
        end else if (rd_run_load_i[walker]) begin
          active_q <= rd_run_blocks_i != {LEFT_W{1'b0}};
          left_q   <= rd_run_blocks_i;
          key_q    <= {KEY_W{1'b0}};
        end else begin
          if (rd_apply[walker]) begin
            active_q <= (left_q != LEFT_ONE);
            left_q   <= left_q - LEFT_ONE;
          end
          key_q <= key_next;
        end
      end

      // A run context competes for the pool only once the tree has popped
      // it since its last pool tag, which keeps the pool for the runs in use
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          popped_q <= 1'b0;
        end else if (rd_clear_i || rd_start_i || rd_run_load_i[walker]) begin
          popped_q <= 1'b0;
        end else if (rd_merge_i && rd_rec_pop_i[walker]) begin
          popped_q <= 1'b1;
        end else if (rd_apply[walker] && rd_grant_pool_q) begin
          popped_q <= 1'b0;
        end
      end

      // Pops of the last HOT_SPAN cycles
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hot_q <= {HOT_W{1'b0}};
        end else if (rd_clear_i || rd_start_i || rd_run_load_i[walker]) begin
          hot_q <= {HOT_W{1'b0}};
        end else if (rd_merge_i && rd_rec_pop_i[walker]) begin
          hot_q <= HOT_SPAN;
        end else if (hot_q != {HOT_W{1'b0}}) begin
          hot_q <= hot_q - HOT_ONE;
        end
      end

      always @(posedge clk) begin
        if (rd_start_i) begin
          addr_q <= start_addr;
        end else if (rd_run_load_i[walker]) begin
          addr_q <= rd_run_addr_i;
        end else if (rd_apply[walker]) begin
          addr_q <= addr_q + {{(BLK_W - 1) {1'b0}}, 1'b1};
        end
      end

      assign rd_want[walker]                   = active_q;
      assign rd_active[walker]                 = active_q;
      assign rd_walk_addr[walker*BLK_W+:BLK_W] = addr_q;
      assign rd_walk_key[walker*KEY_W+:KEY_W]  = key_q;
      assign rd_walk_class_sel[walker]         = (IS_BITMAP != 0);
      assign rd_popped[walker]                 = popped_q || !rd_merge_i;
      assign rd_hot[walker]                    = hot_q != {HOT_W{1'b0}};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // String bytes walker
  // --------------------------------------------------------------------------

  reg               rd_str_active_q;
  reg               rd_str_ahead_q;
  reg               rd_str_seen_q;
  reg               rd_str_known_q;
  reg               rd_str_want_q;
  reg  [      24:0] rd_str_first_q;
  reg  [      31:0] rd_str_limit_q;
  reg  [SBLK_W-1:0] rd_str_end_q;
  reg  [SBLK_W-1:0] rd_str_blk_q;
  reg  [ BLK_W-1:0] rd_str_addr_q;
  wire              rd_str_bytes_apply;
  wire [SBLK_W-1:0] rd_str_blk_next;

  // The first tag of the walker reads the offsets block that holds
  // offset[ROWS_A], then the walker waits for the range of the bytes
  assign rd_str_bytes_apply = rd_apply[STR_WALKER] && !rd_str_ahead_q;
  assign rd_str_blk_next = rd_str_bytes_apply ? rd_str_blk_q + {{(SBLK_W - 1) {1'b0}}, 1'b1} :
                                                rd_str_blk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_str_active_q <= 1'b0;
      rd_str_ahead_q  <= 1'b0;
      rd_str_seen_q   <= 1'b0;
      rd_str_known_q  <= 1'b0;
      rd_str_want_q   <= 1'b0;
    end else if (rd_clear_i) begin
      rd_str_active_q <= 1'b0;
      rd_str_ahead_q  <= 1'b0;
      rd_str_seen_q   <= 1'b0;
      rd_str_known_q  <= 1'b0;
      rd_str_want_q   <= 1'b0;
    end else if (rd_start_i) begin
      rd_str_active_q <= rd_act_i[STR_WALKER];
      rd_str_ahead_q  <= rd_act_i[STR_WALKER];
      rd_str_seen_q   <= 1'b0;
      rd_str_known_q  <= 1'b0;
      rd_str_want_q   <= 1'b0;
    end else begin
      if (rd_apply[STR_WALKER]) begin
        rd_str_ahead_q <= 1'b0;
      end
      rd_str_seen_q <= rd_str_seen_q || (rd_str_valid_i && rd_str_active_q);
      rd_str_known_q <= rd_str_known_q || rd_str_seen_q;
      rd_str_want_q  <= rd_str_active_q && rd_str_known_q && !rd_str_ahead_q &&
                        (rd_str_blk_next < rd_str_end_q);
    end
  end

  // The start address waits one cycle after the range is seen for its add
  always @(posedge clk) begin
    if (rd_str_valid_i) begin
      rd_str_limit_q <= rd_str_limit_i;
    end
    if (rd_str_valid_i && !rd_str_seen_q) begin
      rd_str_first_q <= rd_str_first_i;
    end
    rd_str_end_q <= {1'b0, rd_str_limit_q[31:7]} + {25'd0, |rd_str_limit_q[6:0]};
    if (rd_str_seen_q && !rd_str_known_q) begin
      rd_str_blk_q  <= {1'b0, rd_str_first_q};
      rd_str_addr_q <= rd_str_base_i + {{(BLK_W - 25) {1'b0}}, rd_str_first_q};
    end else if (rd_str_bytes_apply) begin
      rd_str_blk_q  <= rd_str_blk_next;
      rd_str_addr_q <= rd_str_addr_q + {{(BLK_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Row of the next unrequested byte, in units of 16 rows. The walker ranks
  // at row 0 until its range is known and stays in the lowest-row search
  // while its phase runs, so that the offsets of its column cannot take the
  // pool before the first string byte is requested. Rows set up so far are
  // counted exactly, and bytes past the cursor are turned into rows
  // at the rate of the last eight rows, rounded to a power of two, because a
  // true divide would not fit the cycle. A shift of 3 is eight rows.
  localparam integer DIFF_W = 35;

  reg signed  [DIFF_W-1:0] rd_skey_diff_q;
  reg         [       4:0] rd_skey_shift_q;
  reg         [      31:0] rd_skey_rows_q;
  reg signed  [DIFF_W-1:0] rd_skey_est_q;
  reg         [      31:0] rd_skey_base_q;
  reg         [ KEY_W-1:0] rd_str_key_q;
  reg         [       2:0] rd_skey_want_q;
  reg         [       4:0] rd_skey_lead;
  wire signed [DIFF_W-1:0] rd_skey_sum;
  integer                  lead_bit;

  always @(*) begin
    rd_skey_lead = 5'd0;
    for (lead_bit = 0; lead_bit < 32; lead_bit = lead_bit + 1) begin
      if (rd_str_span_i[lead_bit]) begin
        rd_skey_lead = lead_bit[4:0];
      end
    end
  end

  assign rd_skey_sum = $signed({3'd0, rd_skey_base_q}) + rd_skey_est_q;

  always @(posedge clk) begin
    rd_skey_diff_q  <= $signed({2'd0, rd_str_blk_q, 7'd0}) - $signed({3'd0, rd_str_cursor_i});
    rd_skey_shift_q <= rd_skey_lead;
    rd_skey_rows_q  <= rd_str_rows_i;
    rd_skey_est_q   <= (rd_skey_diff_q <<< 3) >>> rd_skey_shift_q;
    rd_skey_base_q  <= rd_skey_rows_q;
    if (rd_str_ahead_q || !rd_str_known_q || rd_skey_sum[DIFF_W-1]) begin
      rd_str_key_q <= {KEY_W{1'b0}};
    end else begin
      rd_str_key_q <= rd_skey_sum[4+:KEY_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_skey_want_q <= 3'd0;
    end else begin
      rd_skey_want_q <= {rd_skey_want_q[1:0], rd_str_active_q && !rd_merge_i};
    end
  end

  assign rd_want[STR_WALKER]   = rd_str_ahead_q || rd_str_want_q;
  assign rd_active[STR_WALKER] = rd_str_active_q;
  assign rd_want[CTL_WALKER]   = rd_ctl_want_i;
  assign rd_active[CTL_WALKER] = 1'b0;
  assign rd_str_want_o         = rd_str_want_q;

  // --------------------------------------------------------------------------
  // Lowest row: pipelined minimum of the column walker keys
  // --------------------------------------------------------------------------

  reg     [8*KEY_W-1:0] rd_min1_key_q;
  reg     [        7:0] rd_min1_valid_q;
  reg     [4*KEY_W-1:0] rd_min2_key_q;
  reg     [        3:0] rd_min2_valid_q;
  reg     [2*KEY_W-1:0] rd_min3_key_q;
  reg     [        1:0] rd_min3_valid_q;
  reg     [  KEY_W-1:0] rd_min_key_q;
  reg                   rd_min_valid_q;
  reg     [5*KEY_W-1:0] rd_bound_q;
  reg     [  KEY_W-1:0] rd_lowest_q;
  reg     [  KEY_W-1:0] rd_run_bound_q;
  reg                   rd_bound_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bitmap walkers take the pool by their urgency alone
  reg     [       15:0] rd_elig_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [       15:0] rd_urgent_q;
  reg     [       15:0] rd_run_elig_q;
  wire    [       15:0] rd_elig_next;
  wire    [       15:0] rd_urgent_next;
  wire    [       15:0] rd_run_elig_next;
  wire    [        7:0] rd_min1_valid_d;
  wire    [        3:0] rd_min2_valid_d;
  wire    [        1:0] rd_min3_valid_d;
  integer               pair;
  wire    [  KEY_W-1:0] rd_min3_pick;
  wire                  rd_min3_pick_valid;
  reg                   rd_str_elig_q;
  reg                   rd_str_urgent_q;

  assign rd_min3_pick_valid = rd_min3_valid_q[0] || rd_min3_valid_q[1];
  assign rd_min3_pick = (rd_min3_valid_q[0] && (!rd_min3_valid_q[1] ||
                         (rd_min3_key_q[0+:KEY_W] <= rd_min3_key_q[KEY_W+:KEY_W]))) ?
                        rd_min3_key_q[0+:KEY_W] : rd_min3_key_q[KEY_W+:KEY_W];

  assign rd_min_want = rd_want[15:0] & rd_popped;

  generate
    for (walker = 0; walker < 8; walker = walker + 1) begin : g_min1
      assign rd_min1_valid_d[walker] = rd_min_want[2*walker] || rd_min_want[2*walker+1];
    end
    for (walker = 0; walker < 4; walker = walker + 1) begin : g_min2
      assign rd_min2_valid_d[walker] = rd_min1_valid_q[2*walker] || rd_min1_valid_q[2*walker+1];
    end
    for (walker = 0; walker < 2; walker = walker + 1) begin : g_min3
      assign rd_min3_valid_d[walker] = rd_min2_valid_q[2*walker] || rd_min2_valid_q[2*walker+1];
    end
  endgenerate

  generate
    for (walker = 0; walker < 16; walker = walker + 1) begin : g_elig
      wire [2:0] bound_sel;

      assign bound_sel = rd_walk_class_sel[walker] ? 3'd4 : {1'b0, rd_wclass_i[(walker%COLS)*2+:2]};
      assign rd_elig_next[walker] = !rd_bound_valid_q ||
                                    (rd_walk_key[walker*KEY_W+:KEY_W] <=
                                     rd_bound_q[bound_sel*KEY_W+:KEY_W]);
      assign rd_urgent_next[walker] = !rd_bound_valid_q ||
                                      (rd_walk_key[walker*KEY_W+:KEY_W] <= rd_lowest_q);
      assign rd_run_elig_next[walker] = !rd_bound_valid_q ||
                                        (rd_walk_key[walker*KEY_W+:KEY_W] <= rd_run_bound_q);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_min1_valid_q  <= 8'd0;
      rd_min2_valid_q  <= 4'd0;
      rd_min3_valid_q  <= 2'd0;
      rd_min_valid_q   <= 1'b0;
      rd_bound_valid_q <= 1'b0;
      rd_elig_q        <= 16'd0;
      rd_urgent_q      <= 16'd0;
      rd_run_elig_q    <= 16'd0;
      rd_str_elig_q    <= 1'b0;
      rd_str_urgent_q  <= 1'b0;
    end else begin
      rd_min1_valid_q <= rd_min1_valid_d;
      rd_min2_valid_q <= rd_min2_valid_d;
      rd_min3_valid_q <= rd_min3_valid_d;
      rd_min_valid_q <= rd_min3_valid_q[0] || rd_min3_valid_q[1] || rd_skey_want_q[2];
      rd_bound_valid_q <= rd_min_valid_q;
      rd_elig_q <= rd_elig_next;
      rd_urgent_q <= rd_urgent_next;
      rd_run_elig_q <= rd_run_elig_next;
      // The string bytes take pool tags within two blocks of 8-byte values
      // (32 rows) of the lowest row
      rd_str_elig_q    <= !rd_bound_valid_q || (rd_str_key_q <= rd_bound_q[OMQ_WCLASS_8B*KEY_W+:KEY_W]);
      rd_str_urgent_q <= !rd_bound_valid_q || (rd_str_key_q <= rd_lowest_q);
    end
  end

  // A walker takes pool tags while its key is within two blocks of the lowest
  always @(posedge clk) begin
    for (pair = 0; pair < 8; pair = pair + 1) begin
      rd_min1_key_q[pair*KEY_W+:KEY_W] <=
        (rd_min_want[2*pair] && (!rd_min_want[2*pair+1] ||
         (rd_walk_key[2*pair*KEY_W+:KEY_W] <= rd_walk_key[(2*pair+1)*KEY_W+:KEY_W]))) ?
        rd_walk_key[2*pair*KEY_W+:KEY_W] : rd_walk_key[(2*pair+1)*KEY_W+:KEY_W];
    end
    for (pair = 0; pair < 4; pair = pair + 1) begin
      rd_min2_key_q[pair*KEY_W+:KEY_W] <=
        (rd_min1_valid_q[2*pair] && (!rd_min1_valid_q[2*pair+1] ||
         (rd_min1_key_q[2*pair*KEY_W+:KEY_W] <= rd_min1_key_q[(2*pair+1)*KEY_W+:KEY_W]))) ?
        rd_min1_key_q[2*pair*KEY_W+:KEY_W] : rd_min1_key_q[(2*pair+1)*KEY_W+:KEY_W];
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin
      rd_min3_key_q[pair*KEY_W+:KEY_W] <=
        (rd_min2_valid_q[2*pair] && (!rd_min2_valid_q[2*pair+1] ||
         (rd_min2_key_q[2*pair*KEY_W+:KEY_W] <= rd_min2_key_q[(2*pair+1)*KEY_W+:KEY_W]))) ?
        rd_min2_key_q[2*pair*KEY_W+:KEY_W] : rd_min2_key_q[(2*pair+1)*KEY_W+:KEY_W];
    end
    rd_min_key_q <= (rd_skey_want_q[2] && (!rd_min3_pick_valid || (rd_str_key_q < rd_min3_pick))) ?
                    rd_str_key_q : rd_min3_pick;
    rd_bound_q[0*KEY_W+:KEY_W] <= rd_min_key_q + 29'd16;
    rd_bound_q[1*KEY_W+:KEY_W] <= rd_min_key_q + 29'd8;
    rd_bound_q[2*KEY_W+:KEY_W] <= rd_min_key_q + 29'd4;
    rd_bound_q[3*KEY_W+:KEY_W] <= rd_min_key_q + 29'd2;
    rd_bound_q[4*KEY_W+:KEY_W] <= rd_min_key_q + 29'd128;
    rd_lowest_q <= rd_min_key_q;
    rd_run_bound_q <= rd_min_key_q + KEY_RUN_SLACK;
  end

  // Sorted or equal keys drain the runs in context order. While the tree
  // pops only runs that are fully requested, and no run with blocks left has
  // been popped for HOT_SPAN cycles, the lowest run still reading may take
  // the pool, so that it is ready when the tree reaches it. The one run of a
  // second-pass phase always ranks so, because its consumer pops in order
  // and needs every tag of the pool to cover the memory latency.
  reg  [15:0] rd_spare_q;
  wire [15:0] rd_first_active;

  assign rd_first_active = rd_active[15:0] & (~rd_active[15:0] + 16'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_spare_q <= 16'd0;
    end else begin
      rd_spare_q <= (rd_single_i || (rd_merge_i && (|(~rd_active[15:0] & rd_hot)) &&
                                     !(|(rd_active[15:0] & rd_hot)))) ? rd_first_active : 16'd0;
    end
  end

  // A bitmap block covers 1,024 rows and would hold a reserve for hundreds of
  // cycles, so bitmap walkers keep no reserve. They take pool tags only while
  // they hold the lowest row, which comes ahead of the rest of the pool.
  //
  // In a merge pass a run context takes pool tags only while it has been
  // popped since its last pool tag and is within two blocks of the fewest
  // records requested and not yet popped among such runs. The minimum is five
  // cycles old, so a bound at the minimum itself would hold the run the tree
  // drains to one block in six cycles.
  assign rd_eligible[15:0]       = rd_merge_i ? ((rd_run_elig_q & rd_popped) | rd_spare_q) :
                                                {rd_urgent_q[15:8], rd_elig_q[7:0]};
  assign rd_claim = rd_active & {1'b0, 1'b1, {8{rd_merge_i}}, 8'hFF};
  assign rd_eligible[STR_WALKER] = rd_str_elig_q;
  assign rd_eligible[CTL_WALKER] = 1'b1;

  // --------------------------------------------------------------------------
  // Tag grant
  // --------------------------------------------------------------------------

  wire [   TAGS-1:0] rd_free_map;
  reg  [   TAGS-1:0] rd_free_q;
  wire [  TAG_W-1:0] rd_free_tag;
  wire               rd_free_any;
  wire [        2:0] rd_ar_level;
  wire               rd_ar_in_ready;
  wire               rd_ar_room;
  wire               rd_pool_ok;
  wire [WALKERS-1:0] rd_mask;
  wire [WALKERS-1:0] rd_res_req;
  wire [WALKERS-1:0] rd_pool_req;
  wire [WALKERS-1:0] rd_urgent;
  wire [  REQ_W-1:0] rd_req_order;
  wire [  REQ_W-1:0] rd_req_pick;
  wire [WALKERS-1:0] rd_pool_pick;
  wire [WALKERS-1:0] rd_grant;
  wire               rd_grant_any;
  wire               rd_go;

  // Tag taken by the grant in flight is not offered again
  assign rd_free_map = rd_free_q & ~(rd_grant_valid_q ? ({{(TAGS - 1) {1'b0}}, 1'b1} <<
                                                        rd_grant_tag_q) : {TAGS{1'b0}});

  omq_prio_enc #(
    .N    (TAGS),
    .IDX_W(TAG_W)
  ) u_free_enc (
    .req_i  (rd_free_map),
    .idx_o  (rd_free_tag),
    .valid_o(rd_free_any)
  );

  assign rd_ar_room = ({1'b0, rd_ar_level} + {3'd0, rd_grant_valid_q}) < 4'd4;
  assign rd_go = !rd_stop_i && !rd_flush_i && rd_ar_room && rd_ar_in_ready && rd_free_any;
  assign rd_mask = rd_apply;
  assign rd_res_req = rd_want & rd_claim & rd_below & ~rd_mask;
  assign rd_pool_req = rd_want & ~(rd_claim & rd_below) & rd_eligible & ~rd_mask &
                       {WALKERS{rd_pool_ok}};

  // Reserve requests first, then pool requests at the lowest row, then the
  // rest of the pool. The string walker goes ahead of its offsets.
  assign rd_urgent = {1'b0, rd_str_urgent_q, rd_urgent_q};
  assign rd_req_order = {
    rd_pool_req[CTL_WALKER],
    rd_pool_req[15:0] & ~rd_urgent[15:0],
    rd_pool_req[STR_WALKER] & ~rd_urgent[STR_WALKER],
    rd_pool_req[15:0] & rd_urgent[15:0],
    rd_pool_req[STR_WALKER] & rd_urgent[STR_WALKER],
    rd_res_req
  };
  assign rd_req_pick = lowest_one(rd_req_order);
  assign rd_pool_pick = {
    rd_req_pick[REQ_W-1], rd_req_pick[35] | rd_req_pick[18], rd_req_pick[51:36] | rd_req_pick[34:19]
  };
  assign rd_grant = rd_req_pick[WALKERS-1:0] | rd_pool_pick;
  assign rd_grant_any = |rd_req_order;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_grant_valid_q <= 1'b0;
      rd_grant_q       <= {WALKERS{1'b0}};
      rd_grant_pool_q  <= 1'b0;
    end else begin
      rd_grant_valid_q <= rd_go && rd_grant_any && !rd_clear_i;
      rd_grant_q       <= rd_grant;
      rd_grant_pool_q  <= |rd_pool_pick;
    end
  end

  always @(posedge clk) begin
    rd_grant_tag_q <= rd_free_tag;
  end

  // --------------------------------------------------------------------------
  // Pool of free tags beyond the unused reserves
  // --------------------------------------------------------------------------

  reg     [POOL_W-1:0] rd_free_count;
  reg     [POOL_W-1:0] rd_unused;
  reg     [POOL_W-1:0] rd_free_count_q;
  reg     [POOL_W-1:0] rd_unused_q;
  reg     [POOL_W-1:0] rd_pool_q;
  reg     [       1:0] rd_pool_hist_q;
  wire    [POOL_W-1:0] rd_pool_pend;
  wire                 rd_pool_taken;
  integer              free_idx;
  integer              walk_idx;

  always @(*) begin
    rd_free_count = {POOL_W{1'b0}};
    rd_unused     = {POOL_W{1'b0}};
    for (free_idx = 0; free_idx < TAGS; free_idx = free_idx + 1) begin
      rd_free_count = rd_free_count + {{(POOL_W - 1) {1'b0}}, rd_free_q[free_idx]};
    end
    for (walk_idx = 0; walk_idx < WALKERS; walk_idx = walk_idx + 1) begin
      if (rd_claim[walk_idx] && rd_below[walk_idx] && rd_res_held[walk_idx]) begin
        rd_unused = rd_unused + (rd_res_two[walk_idx] ? POOL_TWO : POOL_ONE);
      end
    end
  end

  // The pool is three cycles old, so the pool grants of those cycles are
  // taken off again. In a merge pass every grant counts, because no reserve
  // is set aside for the tags taken ahead of the pool, and one tag stays out
  // of the pool. A run the tree waits for then always gets a tag, since the
  // tags that only fit in their leaves free themselves without a pop.
  assign rd_pool_taken = rd_grant_valid_q && (rd_grant_pool_q || rd_merge_i);
  assign rd_pool_pend = {{(POOL_W - 2) {1'b0}}, rd_pool_hist_q[0] & rd_pool_hist_q[1],
                         rd_pool_hist_q[0] ^ rd_pool_hist_q[1]} +
                        {{(POOL_W - 1) {1'b0}}, rd_pool_taken};
  assign rd_pool_ok = $signed(rd_pool_q) > $signed(rd_pool_pend);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_free_q       <= {TAGS{1'b1}};
      rd_free_count_q <= POOL_ALL;
      rd_unused_q     <= {POOL_W{1'b0}};
      rd_pool_q       <= POOL_ALL;
      rd_pool_hist_q  <= 2'd0;
    end else if (rd_clear_i) begin
      rd_free_q       <= {TAGS{1'b1}};
      rd_free_count_q <= POOL_ALL;
      rd_unused_q     <= {POOL_W{1'b0}};
      rd_pool_q       <= POOL_ALL;
      rd_pool_hist_q  <= 2'd0;
    end else begin
      rd_free_q       <= rd_free_map | rd_freed_i;
      rd_free_count_q <= rd_free_count;
      rd_unused_q     <= rd_unused;
      rd_pool_q       <= rd_free_count_q - rd_unused_q - (rd_merge_i ? POOL_SHARED : POOL_NONE);
      rd_pool_hist_q  <= {rd_pool_hist_q[0], rd_pool_taken};
    end
  end

  // --------------------------------------------------------------------------
  // AR issue
  // --------------------------------------------------------------------------

  reg     [BLK_W-1:0] rd_ar_blk;
  wire    [ AR_W-1:0] rd_ar_in;
  wire    [ AR_W-1:0] rd_ar_out;
  wire    [      1:0] rd_ar_off;
  wire    [      1:0] rd_ar_len;
  integer             sel;

  always @(*) begin
    rd_ar_blk = {BLK_W{1'b0}};
    for (sel = 0; sel < 16; sel = sel + 1) begin
      if (rd_grant_q[sel]) begin
        rd_ar_blk = rd_ar_blk | rd_walk_addr[sel*BLK_W+:BLK_W];
      end
    end
    if (rd_grant_q[STR_WALKER]) begin
      rd_ar_blk = rd_ar_blk | (rd_str_ahead_q ? rd_str_ahead_i : rd_str_addr_q);
    end
    if (rd_grant_q[CTL_WALKER]) begin
      rd_ar_blk = rd_ar_blk | rd_ctl_blk_i;
    end
  end

  assign rd_ar_off = rd_grant_q[CTL_WALKER] ? rd_ctl_off_i : 2'd0;
  assign rd_ar_len = rd_grant_q[CTL_WALKER] ? rd_ctl_len_i : 2'd3;
  assign rd_ar_in  = {rd_grant_tag_q, rd_ar_blk, rd_ar_off, 5'd0, 6'd0, rd_ar_len};

  // AR queue with its head on the bus. A flush keeps only a head that waits
  // for ARREADY and drops the rest, returning their tags as complete.
  reg  [    AR_W-1:0] rd_arq_data_q      [0:AR_DEPTH-1];
  reg  [AR_DEPTH-1:0] rd_arq_valid_q;
  reg  [AR_DEPTH-1:0] rd_arq_shift_valid;
  reg  [AR_DEPTH-1:0] rd_arq_load;
  reg  [    TAGS-1:0] rd_drop;
  reg  [    TAGS-1:0] rd_drop_q;
  wire                rd_arq_pop;

  assign rd_arq_pop = rd_arq_valid_q[0] && m_axi_arready;
  assign rd_ar_level    = {2'd0, rd_arq_valid_q[0]} + {2'd0, rd_arq_valid_q[1]} +
                          {2'd0, rd_arq_valid_q[2]} + {2'd0, rd_arq_valid_q[3]};
  assign rd_ar_in_ready = !rd_arq_valid_q[AR_DEPTH-1];

  always @(*) begin : arq_next
    integer slot;
    rd_drop = {TAGS{1'b0}};
    for (slot = 0; slot < AR_DEPTH; slot = slot + 1) begin
      if (slot + 1 < AR_DEPTH) begin
        rd_arq_shift_valid[slot] = rd_arq_pop ? rd_arq_valid_q[(slot+1)%AR_DEPTH] :
                                                rd_arq_valid_q[slot];
      end else begin
        rd_arq_shift_valid[slot] = !rd_arq_pop && rd_arq_valid_q[slot];
      end
      if (slot == 0) begin
        rd_arq_load[slot] = !rd_arq_shift_valid[slot];
      end else begin
        rd_arq_load[slot] = !rd_arq_shift_valid[slot] && rd_arq_shift_valid[slot-1];
      end
      if (rd_flush_i && rd_arq_valid_q[slot] && (slot != 0)) begin
        rd_drop = rd_drop | ({{(TAGS - 1) {1'b0}}, 1'b1} << rd_arq_data_q[slot][AR_W-1-:TAG_W]);
      end
    end
    if (rd_flush_i && rd_grant_valid_q) begin
      rd_drop = rd_drop | ({{(TAGS - 1) {1'b0}}, 1'b1} << rd_grant_tag_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_arq_valid_q <= {AR_DEPTH{1'b0}};
      rd_drop_q      <= {TAGS{1'b0}};
    end else begin
      if (rd_flush_i) begin
        rd_arq_valid_q <= {{(AR_DEPTH - 1) {1'b0}}, rd_arq_valid_q[0] && !m_axi_arready};
      end else begin
        rd_arq_valid_q <= rd_arq_shift_valid | (rd_arq_load & {AR_DEPTH{rd_grant_valid_q}});
      end
      rd_drop_q <= rd_drop;
    end
  end

  always @(posedge clk) begin : arq_data
    integer slot;
    for (slot = 0; slot < AR_DEPTH; slot = slot + 1) begin
      if (rd_grant_valid_q && rd_arq_load[slot]) begin
        rd_arq_data_q[slot] <= rd_ar_in;
      end else if (rd_arq_pop && (slot + 1 < AR_DEPTH)) begin
        rd_arq_data_q[slot] <= rd_arq_data_q[(slot+1)%AR_DEPTH];
      end
    end
  end

  assign m_axi_arvalid     = rd_arq_valid_q[0];
  assign rd_ar_out         = rd_arq_data_q[0];
  assign rd_drop_o         = rd_drop_q;

  assign m_axi_arid        = rd_ar_out[AR_W-1-:TAG_W];
  assign m_axi_araddr      = rd_ar_out[OMQ_LEN_W+:OMQ_ADDR_W];
  assign m_axi_arlen       = rd_ar_out[0+:OMQ_LEN_W];
  assign m_axi_arsize      = OMQ_SIZE_32B;
  assign m_axi_arburst     = OMQ_BURST_INCR;
  assign m_axi_arcache     = OMQ_AXCACHE;
  assign m_axi_arprot      = OMQ_AXPROT;

  // --------------------------------------------------------------------------
  // Allocation and status
  // --------------------------------------------------------------------------

  assign rd_alloc_o        = rd_grant_valid_q;
  assign rd_alloc_walker_o = rd_grant_q;
  assign rd_alloc_tag_o    = rd_grant_tag_q;
  assign rd_alloc_len_o    = rd_ar_len;
  assign rd_alloc_ctl_o    = rd_grant_q[CTL_WALKER];
  assign rd_alloc_last_o   = rd_grant_q[CTL_WALKER] && rd_ctl_last_i;
  assign rd_ctl_apply_o    = rd_apply[CTL_WALKER];
  assign rd_walk_done_o    = !(|rd_active[15:0]);
  assign rd_ar_idle_o      = !rd_grant_valid_q && (rd_ar_level == 3'd0);

endmodule
