// ============================================================================
// omq_rd_req.v : read context walk, tag grant and AR issue
// ============================================================================

module omq_rd_req (
    input wire clk,
    input wire rst_n,

    // Phase setup
    input wire         rd_start_i,
    input wire         rd_clear_i,
    input wire         rd_stop_i,
    input wire [ 16:0] rd_act_i,
    input wire [327:0] rd_val_addr_i,
    input wire [327:0] rd_nul_addr_i,
    input wire [231:0] rd_val_blocks_i,
    input wire [231:0] rd_nul_blocks_i,
    input wire [ 15:0] rd_wclass_i,
    input wire [  2:0] rd_like_col_i,
    input wire [ 40:0] rd_str_base_i,

    // String range from the unpacker
    input wire        rd_str_valid_i,
    input wire [24:0] rd_str_first_i,
    input wire [31:0] rd_str_limit_i,

    // Control context
    input  wire        rd_ctl_want_i,
    input  wire [40:0] rd_ctl_blk_i,
    input  wire [ 1:0] rd_ctl_off_i,
    input  wire [ 1:0] rd_ctl_len_i,
    input  wire        rd_ctl_last_i,
    output wire        rd_ctl_apply_o,

    // Tag lists
    input  wire [125:0] rd_count_i,
    input  wire [ 63:0] rd_freed_i,
    input  wire [ 17:0] rd_pop_i,
    output wire         rd_alloc_o,
    output wire [ 17:0] rd_alloc_walker_o,
    output wire [  5:0] rd_alloc_tag_o,
    output wire [  1:0] rd_alloc_len_o,
    output wire         rd_alloc_ctl_o,
    output wire         rd_alloc_last_o,

    // Status
    output wire rd_walk_done_o,
    output wire rd_ar_idle_o,
    output wire rd_str_want_o,

    // AXI4 read address
    output wire [ 5:0] m_axi_arid,
    output wire [47:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready
);

  `include "omq_cfg.vh"
  `include "omq_stream.vh"

  localparam integer WALKERS = 18;
  localparam integer COLS = OMQ_MAX_COLS;
  localparam integer STR_WALKER = 16;
  localparam integer CTL_WALKER = 17;
  localparam integer TAG_W = OMQ_RD_TAG_W;
  localparam integer TAGS = OMQ_RD_TAGS;
  localparam integer BLK_W = OMQ_ADDR_W - 7;
  localparam integer CNT_W = 29;
  localparam integer KEY_W = 29;
  localparam integer SBLK_W = 26;
  localparam integer COUNT_W = 7;
  localparam integer SPARE_W = 8;
  localparam integer REQ_W = 2 * WALKERS;
  localparam integer AR_W = TAG_W + OMQ_ADDR_W + OMQ_LEN_W;

  localparam [SPARE_W-1:0] SPARE_ALL = 8'd64;
  localparam [COUNT_W-1:0] COUNT_TWO = 7'd2;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [KEY_W-1:0] KEY_BITMAP_STEP = 29'd64;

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
  wire [WALKERS-1:0] rd_count_le2;
  wire [WALKERS-1:0] rd_count_zero;
  wire [WALKERS-1:0] rd_want;
  wire [WALKERS-1:0] rd_active;
  wire [WALKERS-1:0] rd_last_blk;
  wire [WALKERS-1:0] rd_eligible;

  assign rd_apply = rd_grant_valid_q ? rd_grant_q : {WALKERS{1'b0}};

  genvar walker;
  generate
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin : g_count
      wire [COUNT_W-1:0] count;

      assign count                 = rd_count_i[walker*COUNT_W+:COUNT_W];
      assign rd_count_lt2[walker]  = (count < COUNT_TWO);
      assign rd_count_le2[walker]  = (count <= COUNT_TWO);
      assign rd_count_zero[walker] = (count == 7'd0);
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

      reg  [BLK_W-1:0] addr_q;
      reg  [CNT_W-1:0] left_q;
      reg  [KEY_W-1:0] key_q;
      reg              active_q;
      wire [KEY_W-1:0] step;
      wire [BLK_W-1:0] start_addr;
      wire [CNT_W-1:0] start_blocks;

      if (IS_BITMAP != 0) begin : g_bitmap
        assign step         = KEY_BITMAP_STEP;
        assign start_addr   = rd_nul_addr_i[COL*BLK_W+:BLK_W];
        assign start_blocks = rd_nul_blocks_i[COL*CNT_W+:CNT_W];
      end else begin : g_values
        assign step         = key_step(rd_wclass_i[COL*2+:2]);
        assign start_addr   = rd_val_addr_i[COL*BLK_W+:BLK_W];
        assign start_blocks = rd_val_blocks_i[COL*CNT_W+:CNT_W];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active_q <= 1'b0;
          left_q   <= {CNT_W{1'b0}};
          key_q    <= {KEY_W{1'b0}};
        end else if (rd_clear_i) begin
          active_q <= 1'b0;
          left_q   <= {CNT_W{1'b0}};
        end else if (rd_start_i) begin
          active_q <= rd_act_i[walker] && (start_blocks != {CNT_W{1'b0}});
          left_q   <= start_blocks;
          key_q    <= {KEY_W{1'b0}};
        end else if (rd_apply[walker]) begin
          active_q <= (left_q != CNT_ONE);
          left_q   <= left_q - CNT_ONE;
          key_q    <= key_q + step;
        end
      end

      always @(posedge clk) begin
        if (rd_start_i) begin
          addr_q <= start_addr;
        end else if (rd_apply[walker]) begin
          addr_q <= addr_q + {{(BLK_W - 1) {1'b0}}, 1'b1};
        end
      end

      assign rd_want[walker]                   = active_q;
      assign rd_active[walker]                 = active_q;
      assign rd_last_blk[walker]               = (left_q == CNT_ONE);
      assign rd_walk_addr[walker*BLK_W+:BLK_W] = addr_q;
      assign rd_walk_key[walker*KEY_W+:KEY_W]  = key_q;
      assign rd_walk_class_sel[walker]         = (IS_BITMAP != 0);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // String bytes walker
  // --------------------------------------------------------------------------

  reg               rd_str_active_q;
  reg               rd_str_seen_q;
  reg               rd_str_known_q;
  reg               rd_str_want_q;
  reg  [      24:0] rd_str_first_q;
  reg  [      31:0] rd_str_limit_q;
  reg  [SBLK_W-1:0] rd_str_end_q;
  reg  [SBLK_W-1:0] rd_str_blk_q;
  reg  [ BLK_W-1:0] rd_str_addr_q;
  wire [SBLK_W-1:0] rd_str_blk_next;

  assign rd_str_blk_next = rd_apply[STR_WALKER] ? rd_str_blk_q + {{(SBLK_W - 1) {1'b0}}, 1'b1} :
                                                  rd_str_blk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_str_active_q <= 1'b0;
      rd_str_seen_q   <= 1'b0;
      rd_str_known_q  <= 1'b0;
      rd_str_want_q   <= 1'b0;
    end else if (rd_clear_i) begin
      rd_str_active_q <= 1'b0;
      rd_str_seen_q   <= 1'b0;
      rd_str_known_q  <= 1'b0;
      rd_str_want_q   <= 1'b0;
    end else if (rd_start_i) begin
      rd_str_active_q <= rd_act_i[STR_WALKER];
      rd_str_seen_q   <= 1'b0;
      rd_str_known_q  <= 1'b0;
      rd_str_want_q   <= 1'b0;
    end else begin
      rd_str_seen_q  <= rd_str_seen_q || (rd_str_valid_i && rd_str_active_q);
      rd_str_known_q <= rd_str_known_q || rd_str_seen_q;
      rd_str_want_q  <= rd_str_active_q && rd_str_known_q && (rd_str_blk_next < rd_str_end_q);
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
    end else if (rd_apply[STR_WALKER]) begin
      rd_str_blk_q  <= rd_str_blk_next;
      rd_str_addr_q <= rd_str_addr_q + {{(BLK_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign rd_want[STR_WALKER]     = rd_str_want_q;
  assign rd_active[STR_WALKER]   = rd_str_active_q;
  assign rd_last_blk[STR_WALKER] = 1'b0;
  assign rd_want[CTL_WALKER]     = rd_ctl_want_i;
  assign rd_active[CTL_WALKER]   = 1'b0;
  assign rd_last_blk[CTL_WALKER] = rd_ctl_last_i;
  assign rd_str_want_o           = rd_str_want_q;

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
  reg                   rd_bound_valid_q;
  reg     [       15:0] rd_elig_q;
  wire    [       15:0] rd_elig_next;
  wire    [        7:0] rd_min1_valid_d;
  wire    [        3:0] rd_min2_valid_d;
  wire    [        1:0] rd_min3_valid_d;
  integer               pair;

  generate
    for (walker = 0; walker < 8; walker = walker + 1) begin : g_min1
      assign rd_min1_valid_d[walker] = rd_want[2*walker] || rd_want[2*walker+1];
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
    end else begin
      rd_min1_valid_q  <= rd_min1_valid_d;
      rd_min2_valid_q  <= rd_min2_valid_d;
      rd_min3_valid_q  <= rd_min3_valid_d;
      rd_min_valid_q   <= rd_min3_valid_q[0] || rd_min3_valid_q[1];
      rd_bound_valid_q <= rd_min_valid_q;
      rd_elig_q        <= rd_elig_next;
    end
  end

  // A walker takes pool tags while its key is within two blocks of the lowest
  always @(posedge clk) begin
    for (pair = 0; pair < 8; pair = pair + 1) begin
      rd_min1_key_q[pair*KEY_W+:KEY_W] <=
        (rd_want[2*pair] && (!rd_want[2*pair+1] ||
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
    rd_min_key_q <= (rd_min3_valid_q[0] && (!rd_min3_valid_q[1] ||
                     (rd_min3_key_q[0+:KEY_W] <= rd_min3_key_q[KEY_W+:KEY_W]))) ?
                    rd_min3_key_q[0+:KEY_W] : rd_min3_key_q[KEY_W+:KEY_W];
    rd_bound_q[0*KEY_W+:KEY_W] <= rd_min_key_q + 29'd16;
    rd_bound_q[1*KEY_W+:KEY_W] <= rd_min_key_q + 29'd8;
    rd_bound_q[2*KEY_W+:KEY_W] <= rd_min_key_q + 29'd4;
    rd_bound_q[3*KEY_W+:KEY_W] <= rd_min_key_q + 29'd2;
    rd_bound_q[4*KEY_W+:KEY_W] <= rd_min_key_q + 29'd128;
  end

  assign rd_eligible[15:0]       = rd_elig_q;
  assign rd_eligible[STR_WALKER] = rd_elig_q[{1'b0, rd_like_col_i}];
  assign rd_eligible[CTL_WALKER] = 1'b1;

  // --------------------------------------------------------------------------
  // Tag grant
  // --------------------------------------------------------------------------

  reg  [SPARE_W-1:0] rd_spare_q;
  reg  [WALKERS-1:0] rd_credit_q;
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

  // A pool grant in flight still counts against the spare tags
  assign rd_pool_ok  = (rd_grant_valid_q && rd_grant_pool_q) ? (rd_spare_q >= 8'd2) :
                                                               (rd_spare_q != 8'd0);
  assign rd_ar_room = ({1'b0, rd_ar_level} + {3'd0, rd_grant_valid_q}) < 4'd4;
  assign rd_go = !rd_stop_i && rd_ar_room && rd_ar_in_ready && rd_free_any;
  assign rd_mask = rd_apply;
  assign rd_res_req = rd_want & rd_active & rd_count_lt2 & ~rd_mask;
  assign rd_pool_req = rd_want & ~(rd_active & rd_count_lt2) & rd_eligible & ~rd_mask &
                       {WALKERS{rd_pool_ok}};

  // Reserve requests first, then the pool with the string walker ahead of its offsets
  assign rd_req_order = {
    rd_pool_req[CTL_WALKER], rd_pool_req[15:0], rd_pool_req[STR_WALKER], rd_res_req
  };
  assign rd_req_pick = lowest_one(rd_req_order);
  assign rd_pool_pick = {
    rd_req_pick[REQ_W-1], rd_req_pick[WALKERS], rd_req_pick[REQ_W-2:WALKERS+1]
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
  // Spare tags: free tags beyond the unused reserves of active walkers
  // --------------------------------------------------------------------------

  wire    [WALKERS-1:0] rd_active_next;
  wire    [WALKERS-1:0] rd_credit;
  reg     [        4:0] rd_credit_sum;
  reg     [SPARE_W-1:0] rd_start_spare;
  wire                  rd_grant_cost;
  wire                  rd_grant_refund;
  integer               walk_idx;

  assign rd_active_next = rd_active & ~(rd_apply & rd_last_blk);
  assign rd_credit      = rd_pop_i & ~(rd_active_next & ((rd_apply & rd_count_lt2) |
                                                         (~rd_apply & rd_count_le2)));
  assign rd_grant_cost = |(rd_apply & ~(rd_active & rd_count_lt2));
  assign rd_grant_refund = |(rd_apply & rd_active & rd_last_blk & rd_count_zero);

  always @(*) begin
    rd_credit_sum  = 5'd0;
    rd_start_spare = SPARE_ALL;
    for (walk_idx = 0; walk_idx < WALKERS; walk_idx = walk_idx + 1) begin
      rd_credit_sum = rd_credit_sum + {4'd0, rd_credit_q[walk_idx]};
    end
    for (walk_idx = 0; walk_idx < 17; walk_idx = walk_idx + 1) begin
      if (rd_act_i[walk_idx]) begin
        rd_start_spare = rd_start_spare - 8'd2;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_spare_q  <= SPARE_ALL;
      rd_credit_q <= {WALKERS{1'b0}};
      rd_free_q   <= {TAGS{1'b1}};
    end else if (rd_clear_i) begin
      rd_spare_q  <= SPARE_ALL;
      rd_credit_q <= {WALKERS{1'b0}};
      rd_free_q   <= {TAGS{1'b1}};
    end else begin
      if (rd_start_i) begin
        rd_spare_q <= rd_start_spare;
      end else begin
        rd_spare_q <= rd_spare_q + {3'd0, rd_credit_sum} + {7'd0, rd_grant_refund} -
                      {7'd0, rd_grant_cost};
      end
      rd_credit_q <= rd_credit;
      rd_free_q   <= rd_free_map | rd_freed_i;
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
      rd_ar_blk = rd_ar_blk | rd_str_addr_q;
    end
    if (rd_grant_q[CTL_WALKER]) begin
      rd_ar_blk = rd_ar_blk | rd_ctl_blk_i;
    end
  end

  assign rd_ar_off = rd_grant_q[CTL_WALKER] ? rd_ctl_off_i : 2'd0;
  assign rd_ar_len = rd_grant_q[CTL_WALKER] ? rd_ctl_len_i : 2'd3;
  assign rd_ar_in  = {rd_grant_tag_q, rd_ar_blk, rd_ar_off, 5'd0, 6'd0, rd_ar_len};

  omq_fifo #(
      .WIDTH  (AR_W),
      .DEPTH  (4),
      .LEVEL_W(3)
  ) u_ar_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (rd_grant_valid_q),
      .in_ready_o (rd_ar_in_ready),
      .in_data_i  (rd_ar_in),
      .out_valid_o(m_axi_arvalid),
      .out_ready_i(m_axi_arready),
      .out_data_o (rd_ar_out),
      .level_o    (rd_ar_level)
  );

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
