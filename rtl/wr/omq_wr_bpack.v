// ============================================================================
// omq_wr_bpack.v : 256-bit packing register of one validity bitmap
// ============================================================================

module omq_wr_bpack (
  clk,
  rst_n,
  bp_clear_i,
  bp_adv_i,
  bp_en_i,
  bp_bits_i,
  bp_count_i,
  bp_final_i,
  bp_stall_o,
  bp_idle_o,
  bp_half_o,
  hold_valid_o,
  hold_data_o,
  hold_bytes_o,
  hold_final_o,
  hold_take_i
);

  `include "omq_cfg.vh"

  input wire clk;
  input wire rst_n;

  // Validity bits from compaction
  input wire bp_clear_i;
  input wire bp_adv_i;
  input wire bp_en_i;
  input wire [OMQ_LANES-1:0] bp_bits_i;
  input wire [OMQ_LANE_CNT_W-1:0] bp_count_i;
  input wire bp_final_i;
  output wire bp_stall_o;
  output wire bp_idle_o;
  output wire bp_half_o;

  // Beat for the combining buffer
  output wire hold_valid_o;
  output wire [OMQ_DATA_W-1:0] hold_data_o;
  output wire [OMQ_BEAT_FILL_W-1:0] hold_bytes_o;
  output wire hold_final_o;
  input wire hold_take_i;

  localparam integer FILL_W = 8;
  localparam integer LAST_BYTE = OMQ_BEAT_BYTES - 1;
  localparam [5:0] BEAT_BYTES = 6'd32;

  reg     [    FILL_W-1:0] bp_fill_q;
  reg     [OMQ_DATA_W-1:0] bp_data_q;
  reg                      bp_hold_valid_q;
  reg     [OMQ_DATA_W-1:0] bp_hold_data_q;
  reg     [           5:0] bp_hold_bytes_q;
  reg                      bp_hold_final_q;

  wire    [      FILL_W:0] bp_sum;
  wire                     bp_full;
  wire                     bp_take;
  wire                     bp_flush_out;
  wire    [           4:0] bp_byte_idx;
  wire    [          15:0] bp_shifted;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the byte count of the rounded fill is used
  wire    [           8:0] bp_fill_round;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [OMQ_DATA_W-1:0] bp_merged;
  wire    [OMQ_DATA_W-1:0] bp_spill;
  integer                  pos;

  // Bits above the fill point are kept zero, so the final byte is padded with
  // zeros and new bits can be merged with an OR.
  assign bp_sum        = {1'b0, bp_fill_q} + {5'd0, bp_count_i};
  assign bp_full       = bp_sum[FILL_W];
  assign bp_take       = bp_adv_i && bp_en_i;
  assign bp_flush_out  = bp_final_i && (bp_fill_q != {FILL_W{1'b0}}) && !bp_hold_valid_q;
  assign bp_byte_idx   = bp_fill_q[7:3];
  assign bp_shifted    = {8'd0, bp_bits_i} << bp_fill_q[2:0];
  assign bp_fill_round = {1'b0, bp_fill_q} + 9'd7;

  // Place the bits in the byte at the fill point and the byte after it
  always @(*) begin
    for (pos = 0; pos < OMQ_BEAT_BYTES; pos = pos + 1) begin
      bp_merged[pos*8+:8] = bp_data_q[pos*8+:8];
      if (bp_byte_idx == pos[4:0]) begin
        bp_merged[pos*8+:8] = bp_merged[pos*8+:8] | bp_shifted[7:0];
      end
      if ((pos > 0) && (bp_byte_idx == pos[4:0] - 5'd1)) begin
        bp_merged[pos*8+:8] = bp_merged[pos*8+:8] | bp_shifted[15:8];
      end
    end
  end

  assign bp_spill = (bp_byte_idx == LAST_BYTE[4:0]) ? {248'd0, bp_shifted[15:8]} : {OMQ_DATA_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_fill_q       <= {FILL_W{1'b0}};
      bp_data_q       <= {OMQ_DATA_W{1'b0}};
      bp_hold_valid_q <= 1'b0;
    end else if (bp_clear_i) begin
      bp_fill_q       <= {FILL_W{1'b0}};
      bp_data_q       <= {OMQ_DATA_W{1'b0}};
      bp_hold_valid_q <= 1'b0;
    end else begin
      if (bp_take) begin
        bp_fill_q <= bp_sum[FILL_W-1:0];
        bp_data_q <= bp_full ? bp_spill : bp_merged;
      end else if (bp_flush_out) begin
        bp_fill_q <= {FILL_W{1'b0}};
        bp_data_q <= {OMQ_DATA_W{1'b0}};
      end
      if ((bp_take && bp_full) || bp_flush_out) begin
        bp_hold_valid_q <= 1'b1;
      end else if (hold_take_i) begin
        bp_hold_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (bp_take && bp_full) begin
      bp_hold_data_q  <= bp_merged;
      bp_hold_bytes_q <= BEAT_BYTES;
      bp_hold_final_q <= 1'b0;
    end else if (bp_flush_out) begin
      bp_hold_data_q  <= bp_data_q;
      bp_hold_bytes_q <= bp_fill_round[8:3];
      bp_hold_final_q <= 1'b1;
    end
  end

  assign bp_stall_o   = bp_en_i && bp_full && bp_hold_valid_q && !hold_take_i;
  assign bp_half_o    = bp_fill_q[FILL_W-1];
  assign bp_idle_o    = (bp_fill_q == {FILL_W{1'b0}}) && !bp_hold_valid_q;
  assign hold_valid_o = bp_hold_valid_q;
  assign hold_data_o  = bp_hold_data_q;
  assign hold_bytes_o = bp_hold_bytes_q;
  assign hold_final_o = bp_hold_final_q;

endmodule
