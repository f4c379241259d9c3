// ============================================================================
// omq_wr_pack.v : 32-byte packing register of one byte stream
// ============================================================================

module omq_wr_pack (
  clk,
  rst_n,
  pk_clear_i,
  pk_adv_i,
  pk_en_i,
  pk_data_i,
  pk_bytes_i,
  pk_final_i,
  pk_stall_o,
  pk_idle_o,
  pk_half_o,
  hold_valid_o,
  hold_data_o,
  hold_bytes_o,
  hold_final_o,
  hold_take_i
);

  `include "omq_cfg.vh"

  input wire clk;
  input wire rst_n;

  // Fields from compaction
  input wire pk_clear_i;
  input wire pk_adv_i;
  input wire pk_en_i;
  input wire [OMQ_DATA_W-1:0] pk_data_i;
  input wire [OMQ_BEAT_FILL_W-1:0] pk_bytes_i;
  input wire pk_final_i;
  output wire pk_stall_o;
  output wire pk_idle_o;
  output wire pk_half_o;

  // Beat for the combining buffer
  output wire hold_valid_o;
  output wire [OMQ_DATA_W-1:0] hold_data_o;
  output wire [OMQ_BEAT_FILL_W-1:0] hold_bytes_o;
  output wire hold_final_o;
  input wire hold_take_i;

  localparam integer FILL_W = 5;
  localparam [5:0] BEAT_BYTES = 6'd32;

  reg     [    FILL_W-1:0] pk_fill_q;
  reg     [OMQ_DATA_W-1:0] pk_data_q;
  reg                      pk_hold_valid_q;
  reg     [OMQ_DATA_W-1:0] pk_hold_data_q;
  reg     [           5:0] pk_hold_bytes_q;
  reg                      pk_hold_final_q;

  wire    [           5:0] pk_sum;
  wire                     pk_full;
  wire                     pk_take;
  wire                     pk_flush_out;
  reg     [OMQ_DATA_W-1:0] pk_rot;
  reg     [OMQ_DATA_W-1:0] pk_merged;
  integer                  step;
  integer                  pos;

  assign pk_sum       = {1'b0, pk_fill_q} + pk_bytes_i;
  assign pk_full      = pk_sum[5];
  assign pk_take      = pk_adv_i && pk_en_i;
  assign pk_flush_out = pk_final_i && (pk_fill_q != {FILL_W{1'b0}}) && !pk_hold_valid_q;

  // Append at the fill point. The rotate is built as five shared byte
  // steps, because an index per byte maps to 32 separate 32:1 muxes.
  always @(*) begin
    pk_rot = pk_data_i;
    for (step = 0; step < FILL_W; step = step + 1) begin
      if (pk_fill_q[step]) begin
        pk_rot = (pk_rot << (8 << step)) | (pk_rot >> (OMQ_DATA_W - (8 << step)));
      end
    end
    for (pos = 0; pos < OMQ_BEAT_BYTES; pos = pos + 1) begin
      pk_merged[pos*8+:8] = (pos < pk_fill_q) ? pk_data_q[pos*8+:8] : pk_rot[pos*8+:8];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_fill_q       <= {FILL_W{1'b0}};
      pk_hold_valid_q <= 1'b0;
    end else if (pk_clear_i) begin
      pk_fill_q       <= {FILL_W{1'b0}};
      pk_hold_valid_q <= 1'b0;
    end else begin
      if (pk_take) begin
        pk_fill_q <= pk_sum[FILL_W-1:0];
      end else if (pk_flush_out) begin
        pk_fill_q <= {FILL_W{1'b0}};
      end
      if ((pk_take && pk_full) || pk_flush_out) begin
        pk_hold_valid_q <= 1'b1;
      end else if (hold_take_i) begin
        pk_hold_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pk_take) begin
      pk_data_q <= pk_full ? pk_rot : pk_merged;
    end
    if (pk_take && pk_full) begin
      pk_hold_data_q  <= pk_merged;
      pk_hold_bytes_q <= BEAT_BYTES;
      pk_hold_final_q <= 1'b0;
    end else if (pk_flush_out) begin
      pk_hold_data_q  <= pk_data_q;
      pk_hold_bytes_q <= {1'b0, pk_fill_q};
      pk_hold_final_q <= 1'b1;
    end
  end

  assign pk_stall_o   = pk_en_i && pk_full && pk_hold_valid_q && !hold_take_i;
  assign pk_half_o    = pk_fill_q[FILL_W-1];
  assign pk_idle_o    = (pk_fill_q == {FILL_W{1'b0}}) && !pk_hold_valid_q;
  assign hold_valid_o = pk_hold_valid_q;
  assign hold_data_o  = pk_hold_data_q;
  assign hold_bytes_o = pk_hold_bytes_q;
  assign hold_final_o = pk_hold_final_q;

endmodule
