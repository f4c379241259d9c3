// ============================================================================
// omq_wr_cmp.v : selected-row compaction for FILTER output
// ============================================================================

module omq_wr_cmp (
  clk,
  rst_n,
  flt_sel_valid_i,
  flt_sel_ready_o,
  flt_sel_data_i,
  flt_sel_null_i,
  flt_sel_lanes_i,
  flt_sel_mask_i,
  flt_sel_row_i,
  flt_sel_beat_i,
  cmp_run_i,
  cmp_drop_i,
  cmp_clear_i,
  cmp_stall_i,
  cmp_cap_load_i,
  cmp_cap_i,
  cmp_rows_clear_i,
  cmp_val_beat_i,
  cmp_nul_beat_i,
  cmp_byte_off_i,
  cmp_slot_i,
  cmp_wclass_i,
  cmp_wide_beat_i,
  cmp_sel_en_o,
  cmp_sel_data_o,
  cmp_sel_bytes_o,
  cmp_val_en_o,
  cmp_val_data_o,
  cmp_val_bytes_o,
  cmp_nul_en_o,
  cmp_nul_bits_o,
  cmp_nul_count_o,
  cmp_rows_o,
  cmp_cap_err_o,
  cmp_empty_o
);

  `include "omq_cfg.vh"
  `include "omq_stream.vh"

  input wire clk;
  input wire rst_n;

  // Selected batch stream
  input wire flt_sel_valid_i;
  output wire flt_sel_ready_o;
  input wire [OMQ_BATCH_W-1:0] flt_sel_data_i;
  input wire [OMQ_NULL_W-1:0] flt_sel_null_i;
  input wire [OMQ_LANES-1:0] flt_sel_lanes_i;
  input wire [OMQ_LANES-1:0] flt_sel_mask_i;
  input wire [OMQ_ROW_W-1:0] flt_sel_row_i;
  input wire [OMQ_BEAT_IDX_W-1:0] flt_sel_beat_i;

  // Control
  input wire cmp_run_i;
  input wire cmp_drop_i;
  input wire cmp_clear_i;
  input wire cmp_stall_i;
  input wire cmp_cap_load_i;
  input wire [OMQ_ROW_W-1:0] cmp_cap_i;
  input wire cmp_rows_clear_i;

  // Column layout
  input wire [OMQ_MAX_COLS*(1<<OMQ_BEAT_IDX_W)-1:0] cmp_val_beat_i;
  input wire [OMQ_MAX_COLS*(1<<OMQ_BEAT_IDX_W)-1:0] cmp_nul_beat_i;
  input wire [OMQ_MAX_COLS*OMQ_SLOT_W-1:0] cmp_byte_off_i;
  input wire [OMQ_MAX_COLS*OMQ_SLOT_W-1:0] cmp_slot_i;
  input wire [OMQ_MAX_COLS*OMQ_WCLASS_W-1:0] cmp_wclass_i;
  input wire [(1<<OMQ_BEAT_IDX_W)-1:0] cmp_wide_beat_i;

  // Stream fields
  output wire cmp_sel_en_o;
  output wire [OMQ_DATA_W-1:0] cmp_sel_data_o;
  output wire [OMQ_BEAT_FILL_W-1:0] cmp_sel_bytes_o;
  output wire [OMQ_MAX_COLS-1:0] cmp_val_en_o;
  output wire [OMQ_MAX_COLS*OMQ_DATA_W-1:0] cmp_val_data_o;
  output wire [OMQ_MAX_COLS*OMQ_BEAT_FILL_W-1:0] cmp_val_bytes_o;
  output wire [OMQ_MAX_COLS-1:0] cmp_nul_en_o;
  output wire [OMQ_MAX_COLS*OMQ_LANES-1:0] cmp_nul_bits_o;
  output wire [OMQ_MAX_COLS*OMQ_LANE_CNT_W-1:0] cmp_nul_count_o;

  // Status
  output wire [OMQ_ROW_W-1:0] cmp_rows_o;
  output wire cmp_cap_err_o;
  output wire cmp_empty_o;

  localparam integer ROW_HI_W = OMQ_ROW_W - OMQ_BEAT_IDX_W;
  localparam integer SKID_W = OMQ_BATCH_W + OMQ_NULL_W + OMQ_LANES + ROW_HI_W + OMQ_BEAT_IDX_W;
  localparam integer CNT_W = OMQ_LANE_CNT_W;
  localparam integer LANE_IDX_W = OMQ_LANE_IDX_W;

  localparam [7:0] LANES_LOW = 8'h0F;
  localparam [7:0] LANES_HIGH = 8'hF0;

  // ==========================================================================
  // Input register
  // ==========================================================================

  wire              skid_valid;
  wire              skid_ready;
  wire [SKID_W-1:0] skid_data;
  wire [SKID_W-1:0] skid_in;

  assign skid_in = {
    flt_sel_data_i,
    flt_sel_null_i,
    flt_sel_mask_i & flt_sel_lanes_i,
    flt_sel_row_i[OMQ_ROW_W-1:OMQ_BEAT_IDX_W],
    flt_sel_beat_i
  };

  omq_skid #(
    .WIDTH(SKID_W)
  ) u_skid (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (1'b0),
    .in_valid_i (flt_sel_valid_i),
    .in_ready_o (flt_sel_ready_o),
    .in_data_i  (skid_in),
    .out_valid_o(skid_valid),
    .out_ready_i(skid_ready),
    .out_data_o (skid_data)
  );

  wire [OMQ_BATCH_W-1:0] in_data;
  wire [ OMQ_NULL_W-1:0] in_null;
  wire [  OMQ_LANES-1:0] in_mask;
  wire [   ROW_HI_W-1:0] in_row_hi;
  wire [            2:0] in_beat;

  assign {in_data, in_null, in_mask, in_row_hi, in_beat} = skid_data;

  // Pipeline advance
  reg  cmp_s2_valid_q;
  reg  cmp_s2_split_q;
  reg  cmp_s2_pass_q;
  wire cmp_hold_split;
  wire cmp_adv;
  wire cmp_adv_front;

  assign cmp_hold_split = cmp_s2_valid_q && cmp_s2_split_q && !cmp_s2_pass_q;
  assign cmp_adv        = !cmp_stall_i;
  assign cmp_adv_front  = cmp_adv && !cmp_hold_split;
  assign skid_ready     = cmp_drop_i || (cmp_run_i && cmp_adv_front);

  // ==========================================================================
  // Stage 1: selected-lane counts
  // ==========================================================================

  reg [CNT_W-1:0] in_prefix[0:OMQ_LANES-1];
  reg [CNT_W-1:0] in_pop;

  always @(*) begin : in_count
    integer lane;

    in_pop = {CNT_W{1'b0}};
    for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
      in_prefix[lane] = in_pop;
      in_pop          = in_pop + {3'b000, in_mask[lane]};
    end
  end

  reg                   cmp_s1_valid_q;
  reg [OMQ_BATCH_W-1:0] cmp_s1_data_q;
  reg [ OMQ_NULL_W-1:0] cmp_s1_null_q;
  reg [  OMQ_LANES-1:0] cmp_s1_mask_q;
  reg [   ROW_HI_W-1:0] cmp_s1_row_hi_q;
  reg [            2:0] cmp_s1_beat_q;
  reg [      CNT_W-1:0] cmp_s1_pop_q;
  reg [OMQ_LANES*3-1:0] cmp_s1_prefix_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_s1_valid_q <= 1'b0;
    end else if (cmp_clear_i) begin
      cmp_s1_valid_q <= 1'b0;
    end else if (cmp_adv_front) begin
      cmp_s1_valid_q <= skid_valid && cmp_run_i && !cmp_drop_i;
    end
  end

  always @(posedge clk) begin : s1_load
    integer lane;

    if (cmp_adv_front) begin
      cmp_s1_data_q   <= in_data;
      cmp_s1_null_q   <= in_null;
      cmp_s1_mask_q   <= in_mask;
      cmp_s1_row_hi_q <= in_row_hi;
      cmp_s1_beat_q   <= in_beat;
      cmp_s1_pop_q    <= in_pop;
      for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
        cmp_s1_prefix_q[lane*3+:3] <= in_prefix[lane][2:0];
      end
    end
  end

  // ==========================================================================
  // Stage 2: capacity on the first beat of a batch
  // ==========================================================================

  reg  [OMQ_ROW_W-1:0] cmp_remain_q;
  reg  [OMQ_ROW_W-1:0] cmp_rows_q;
  reg  [OMQ_LANES-1:0] cmp_batch_mask_q;
  reg                  cmp_cap_err_q;

  wire                 s1_first;
  wire                 s1_take;
  wire                 remain_small;
  wire                 cap_over;
  wire [    CNT_W-1:0] cap_count;
  reg  [OMQ_LANES-1:0] cap_mask;
  wire [OMQ_LANES-1:0] later_mask;
  reg  [    CNT_W-1:0] later_pop;
  wire [OMQ_LANES-1:0] s1_mask_eff;
  wire [    CNT_W-1:0] s1_pop_eff;

  assign s1_first     = (cmp_s1_beat_q == 3'd0);
  assign s1_take      = cmp_s1_valid_q && cmp_adv_front;
  assign remain_small = ~|cmp_remain_q[OMQ_ROW_W-1:3];
  assign cap_over     = remain_small && (cmp_s1_pop_q > {1'b0, cmp_remain_q[2:0]});
  assign cap_count    = cap_over ? {1'b0, cmp_remain_q[2:0]} : cmp_s1_pop_q;
  assign later_mask   = cmp_s1_mask_q & cmp_batch_mask_q;
  assign s1_mask_eff  = s1_first ? cap_mask : later_mask;
  assign s1_pop_eff   = s1_first ? cap_count : later_pop;

  always @(*) begin : cap_trim
    integer lane;

    for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
      cap_mask[lane] = cmp_s1_mask_q[lane] &&
                       (!remain_small || (cmp_s1_prefix_q[lane*3+:3] < cmp_remain_q[2:0]));
    end
  end

  always @(*) begin : later_count
    integer lane;

    later_pop = {CNT_W{1'b0}};
    for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
      later_pop = later_pop + {3'b000, later_mask[lane]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_remain_q     <= {OMQ_ROW_W{1'b0}};
      cmp_rows_q       <= {OMQ_ROW_W{1'b0}};
      cmp_batch_mask_q <= {OMQ_LANES{1'b0}};
      cmp_cap_err_q    <= 1'b0;
    end else begin
      cmp_cap_err_q <= s1_take && s1_first && cap_over && !cmp_drop_i;
      if (cmp_cap_load_i) begin
        cmp_remain_q <= cmp_cap_i;
      end else if (s1_take && s1_first) begin
        cmp_remain_q <= cmp_remain_q - {28'd0, cap_count};
      end
      if (cmp_rows_clear_i) begin
        cmp_rows_q <= {OMQ_ROW_W{1'b0}};
      end else if (s1_take && s1_first) begin
        cmp_rows_q <= cmp_rows_q + {28'd0, cap_count};
      end
      if (s1_take && s1_first) begin
        cmp_batch_mask_q <= cap_mask;
      end
    end
  end

  reg [OMQ_BATCH_W-1:0] cmp_s2_data_q;
  reg [ OMQ_NULL_W-1:0] cmp_s2_null_q;
  reg [  OMQ_LANES-1:0] cmp_s2_mask_q;
  reg [   ROW_HI_W-1:0] cmp_s2_row_hi_q;
  reg [            2:0] cmp_s2_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_s2_valid_q <= 1'b0;
      cmp_s2_split_q <= 1'b0;
      cmp_s2_pass_q  <= 1'b0;
    end else if (cmp_clear_i) begin
      cmp_s2_valid_q <= 1'b0;
      cmp_s2_split_q <= 1'b0;
      cmp_s2_pass_q  <= 1'b0;
    end else if (cmp_adv) begin
      if (cmp_hold_split) begin
        cmp_s2_pass_q <= 1'b1;
      end else begin
        cmp_s2_valid_q <= cmp_s1_valid_q;
        cmp_s2_split_q <= cmp_wide_beat_i[cmp_s1_beat_q] && (s1_pop_eff > 4'd4);
        cmp_s2_pass_q  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cmp_adv_front) begin
      cmp_s2_data_q   <= cmp_s1_data_q;
      cmp_s2_null_q   <= cmp_s1_null_q;
      cmp_s2_mask_q   <= s1_mask_eff;
      cmp_s2_row_hi_q <= cmp_s1_row_hi_q;
      cmp_s2_beat_q   <= cmp_s1_beat_q;
    end
  end

  // ==========================================================================
  // Stage 3: pass masks
  // ==========================================================================

  // A beat with a projected 8-byte column and more than four selected lanes
  // is sent as two passes, lanes 0 to 3 and then 4 to 7, so that no stream
  // receives more than 32 bytes in one cycle.
  reg [OMQ_LANES-1:0] pass_mask;
  reg [    CNT_W-1:0] pass_prefix[0:OMQ_LANES-1];
  reg [    CNT_W-1:0] pass_pop;

  always @(*) begin : pass_split
    integer lane;

    if (!cmp_s2_split_q) begin
      pass_mask = cmp_s2_mask_q;
    end else if (!cmp_s2_pass_q) begin
      pass_mask = cmp_s2_mask_q & LANES_LOW;
    end else begin
      pass_mask = cmp_s2_mask_q & LANES_HIGH;
    end
    pass_pop = {CNT_W{1'b0}};
    for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
      pass_prefix[lane] = pass_pop;
      pass_pop          = pass_pop + {3'b000, pass_mask[lane]};
    end
  end

  reg                   cmp_s3_valid_q;
  reg [OMQ_BATCH_W-1:0] cmp_s3_data_q;
  reg [ OMQ_NULL_W-1:0] cmp_s3_null_q;
  reg [  OMQ_LANES-1:0] cmp_s3_mask_q;
  reg [OMQ_LANES*3-1:0] cmp_s3_prefix_q;
  reg [      CNT_W-1:0] cmp_s3_pop_q;
  reg [   ROW_HI_W-1:0] cmp_s3_row_hi_q;
  reg [            2:0] cmp_s3_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_s3_valid_q <= 1'b0;
    end else if (cmp_clear_i) begin
      cmp_s3_valid_q <= 1'b0;
    end else if (cmp_adv) begin
      cmp_s3_valid_q <= cmp_s2_valid_q;
    end
  end

  always @(posedge clk) begin : s3_load
    integer lane;

    if (cmp_adv) begin
      cmp_s3_data_q   <= cmp_s2_data_q;
      cmp_s3_null_q   <= cmp_s2_null_q;
      cmp_s3_mask_q   <= pass_mask;
      cmp_s3_pop_q    <= pass_pop;
      cmp_s3_row_hi_q <= cmp_s2_row_hi_q;
      cmp_s3_beat_q   <= cmp_s2_beat_q;
      for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
        cmp_s3_prefix_q[lane*3+:3] <= pass_prefix[lane][2:0];
      end
    end
  end

  // ==========================================================================
  // Stage 4: lane crossbar
  // ==========================================================================

  reg [OMQ_LANE_W-1:0] pick_data[0:OMQ_LANES-1];
  reg [ OMQ_SLOTS-1:0] pick_null[0:OMQ_LANES-1];
  reg [LANE_IDX_W-1:0] pick_lane[0:OMQ_LANES-1];

  always @(*) begin : crossbar
    integer lane;
    integer dest;

    for (dest = 0; dest < OMQ_LANES; dest = dest + 1) begin
      pick_data[dest] = {OMQ_LANE_W{1'b0}};
      pick_null[dest] = {OMQ_SLOTS{1'b0}};
      pick_lane[dest] = {LANE_IDX_W{1'b0}};
      for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
        if (cmp_s3_mask_q[lane] && (cmp_s3_prefix_q[lane*3+:3] == dest[2:0])) begin
          pick_data[dest] = pick_data[dest] | cmp_s3_data_q[lane*OMQ_LANE_W+:OMQ_LANE_W];
          pick_null[dest] = pick_null[dest] | cmp_s3_null_q[lane*OMQ_SLOTS+:OMQ_SLOTS];
          pick_lane[dest] = pick_lane[dest] | lane[2:0];
        end
      end
    end
  end

  reg                            cmp_s4_valid_q;
  reg [         OMQ_BATCH_W-1:0] cmp_s4_data_q;
  reg [          OMQ_NULL_W-1:0] cmp_s4_null_q;
  reg [OMQ_LANES*LANE_IDX_W-1:0] cmp_s4_lane_q;
  reg [               CNT_W-1:0] cmp_s4_pop_q;
  reg [            ROW_HI_W-1:0] cmp_s4_row_hi_q;
  reg [                     2:0] cmp_s4_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_s4_valid_q <= 1'b0;
    end else if (cmp_clear_i) begin
      cmp_s4_valid_q <= 1'b0;
    end else if (cmp_adv) begin
      cmp_s4_valid_q <= cmp_s3_valid_q;
    end
  end

  always @(posedge clk) begin : s4_load
    integer dest;

    if (cmp_adv) begin
      cmp_s4_pop_q    <= cmp_s3_pop_q;
      cmp_s4_row_hi_q <= cmp_s3_row_hi_q;
      cmp_s4_beat_q   <= cmp_s3_beat_q;
      for (dest = 0; dest < OMQ_LANES; dest = dest + 1) begin
        cmp_s4_data_q[dest*OMQ_LANE_W+:OMQ_LANE_W] <= pick_data[dest];
        cmp_s4_null_q[dest*OMQ_SLOTS+:OMQ_SLOTS]   <= pick_null[dest];
        cmp_s4_lane_q[dest*LANE_IDX_W+:LANE_IDX_W] <= pick_lane[dest];
      end
    end
  end

  // ==========================================================================
  // Fields per stream
  // ==========================================================================

  wire                     s4_first;
  reg     [OMQ_DATA_W-1:0] sel_data;
  integer                  row_idx;

  assign s4_first = (cmp_s4_beat_q == 3'd0);

  // Selection vector
  always @(*) begin
    for (row_idx = 0; row_idx < OMQ_LANES; row_idx = row_idx + 1) begin
      sel_data[row_idx*OMQ_ROW_W+:OMQ_ROW_W] = {
        cmp_s4_row_hi_q, cmp_s4_lane_q[row_idx*LANE_IDX_W+:LANE_IDX_W]
      };
    end
  end

  // Projected values and validity
  wire [OMQ_LANES*OMQ_DATA_W-1:0] val_data;
  wire [         OMQ_LANES*6-1:0] val_bytes;
  wire [           OMQ_LANES-1:0] val_en;
  wire [         OMQ_LANES*8-1:0] nul_bits;
  wire [           OMQ_LANES-1:0] nul_en;

  genvar col;
  generate
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin : g_col
      wire    [            2:0] byte_off;
      wire    [            2:0] slot;
      wire    [            1:0] wclass;
      reg     [OMQ_BATCH_W-1:0] shifted;
      reg     [ OMQ_DATA_W-1:0] col_bytes;
      reg     [            7:0] valid_bits;
      reg     [  OMQ_SLOTS-1:0] null_slots;
      integer                   pos;

      assign byte_off = cmp_byte_off_i[col*3+:3];
      assign slot     = cmp_slot_i[col*3+:3];
      assign wclass   = cmp_wclass_i[col*2+:2];

      always @(*) begin
        for (pos = 0; pos < OMQ_LANES; pos = pos + 1) begin
          shifted[pos*OMQ_LANE_W+:OMQ_LANE_W] =
              cmp_s4_data_q[pos*OMQ_LANE_W+:OMQ_LANE_W] >> {byte_off, 3'b000};
        end
        for (pos = 0; pos < OMQ_BEAT_BYTES; pos = pos + 1) begin
          case (wclass)
            OMQ_WCLASS_1B: col_bytes[pos*8+:8] = shifted[(pos%8)*OMQ_LANE_W+:8];
            OMQ_WCLASS_2B: col_bytes[pos*8+:8] = shifted[((pos/2)%8)*OMQ_LANE_W+(pos%2)*8+:8];
            OMQ_WCLASS_4B: col_bytes[pos*8+:8] = shifted[(pos/4)*OMQ_LANE_W+(pos%4)*8+:8];
            default:       col_bytes[pos*8+:8] = shifted[(pos/8)*OMQ_LANE_W+(pos%8)*8+:8];
          endcase
        end
        for (pos = 0; pos < OMQ_LANES; pos = pos + 1) begin
          null_slots      = cmp_s4_null_q[pos*OMQ_SLOTS+:OMQ_SLOTS];
          valid_bits[pos] = (pos < cmp_s4_pop_q) && !null_slots[slot];
        end
      end

      assign val_data[col*OMQ_DATA_W+:OMQ_DATA_W] = col_bytes;
      assign val_bytes[col*6+:6] = {2'b00, cmp_s4_pop_q} << wclass;
      assign val_en[col] = cmp_s4_valid_q && cmp_val_beat_i[col*8+cmp_s4_beat_q];
      assign nul_bits[col*8+:8] = valid_bits;
      assign nul_en[col] = cmp_s4_valid_q && cmp_nul_beat_i[col*8+cmp_s4_beat_q];
    end
  endgenerate

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // The fields leave straight from stage 4. A stall holds stage 4, so the
  // packing registers see the same fields until they take them.
  assign cmp_sel_en_o = cmp_s4_valid_q && s4_first;
  assign cmp_sel_data_o = sel_data;
  assign cmp_sel_bytes_o = {cmp_s4_pop_q, 2'b00};
  assign cmp_val_en_o = val_en;
  assign cmp_val_data_o = val_data;
  assign cmp_val_bytes_o = val_bytes;
  assign cmp_nul_en_o = nul_en;
  assign cmp_nul_bits_o = nul_bits;
  assign cmp_nul_count_o = {OMQ_LANES{cmp_s4_pop_q}};
  assign cmp_rows_o = cmp_rows_q;
  assign cmp_cap_err_o = cmp_cap_err_q;
  assign cmp_empty_o     = !skid_valid && !cmp_s1_valid_q && !cmp_s2_valid_q && !cmp_s3_valid_q &&
                           !cmp_s4_valid_q;

  // Batches start at a multiple of eight rows
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_row;
  assign unused_row = ^flt_sel_row_i[OMQ_BEAT_IDX_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
