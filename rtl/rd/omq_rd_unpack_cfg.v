// ============================================================================
// omq_rd_unpack_cfg.v : unpacker configuration and beat plan tables
// ============================================================================

module omq_rd_unpack_cfg (
  clk,
  rst_n,
  eng_ph_ncols_i,
  eng_ph_types_i,
  eng_ph_rows_i,
  eng_ph_like_i,
  eng_like_col_i,
  cfg_beat_o,
  cfg_slot_o,
  cfg_wclass_o,
  cfg_in_batch_o,
  cfg_beats_o,
  cfg_nullable_o,
  cfg_string_o,
  cfg_slot_bytes_o,
  cfg_like_o,
  cfg_like_col_o,
  cfg_rows_zero_o,
  cfg_rows_o,
  cfg_batches_o,
  cfg_last_lanes_o,
  cfg_class_reads_o,
  cfg_bitmap_reads_o,
  cfg_offset_reads_o,
  cfg_offset_skip_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer BYTE_W = 8;
  localparam integer NCOLS_W = OMQ_COL_W + 1;
  localparam integer WCLASS_W = OMQ_WCLASS_W;
  localparam integer CLASSES = 1 << OMQ_WCLASS_W;
  localparam integer READS_W = OMQ_RD_READS_W;
  localparam integer BATCHES_W = OMQ_BATCHES_W;

  input wire clk;
  input wire rst_n;
  input wire [NCOLS_W-1:0] eng_ph_ncols_i;
  input wire [OMQ_MAX_COLS*BYTE_W-1:0] eng_ph_types_i;
  input wire [OMQ_ROW_W-1:0] eng_ph_rows_i;
  input wire eng_ph_like_i;
  input wire [OMQ_COL_W-1:0] eng_like_col_i;
  output reg [OMQ_MAX_COLS*OMQ_BEAT_IDX_W-1:0] cfg_beat_o;
  output reg [OMQ_MAX_COLS*OMQ_BEAT_IDX_W-1:0] cfg_slot_o;
  output reg [OMQ_MAX_COLS*WCLASS_W-1:0] cfg_wclass_o;
  output reg [OMQ_MAX_COLS-1:0] cfg_in_batch_o;
  output reg [OMQ_PLAN_BEATS_W-1:0] cfg_beats_o;
  output reg [OMQ_MAX_COLS-1:0] cfg_nullable_o;
  output reg [OMQ_MAX_COLS-1:0] cfg_string_o;
  output reg [OMQ_MAX_COLS*OMQ_SLOTS-1:0] cfg_slot_bytes_o;
  output reg cfg_like_o;
  output reg [OMQ_COL_W-1:0] cfg_like_col_o;
  output reg cfg_rows_zero_o;
  output reg [OMQ_ROW_W-1:0] cfg_rows_o;
  output reg [BATCHES_W-1:0] cfg_batches_o;
  output reg [OMQ_LANES-1:0] cfg_last_lanes_o;
  output reg [CLASSES*READS_W-1:0] cfg_class_reads_o;
  output reg [READS_W-1:0] cfg_bitmap_reads_o;
  output reg [READS_W-1:0] cfg_offset_reads_o;
  output reg cfg_offset_skip_o;

  reg     [31:0] cfg_types;
  reg     [ 7:0] cfg_nullable;
  reg     [ 7:0] cfg_string;
  reg     [63:0] cfg_slot_bytes;
  reg     [ 7:0] cfg_last_lanes;

  wire    [23:0] plan_beat;
  wire    [23:0] plan_slot;
  wire    [15:0] plan_wclass;
  wire    [ 7:0] plan_in_batch;
  wire    [ 3:0] plan_beats;

  integer        lane_byte;
  integer        lane;

  // Column types
  always @(*) begin : col_loop_1
    integer col;
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
      cfg_types[col*4+:4] = eng_ph_types_i[col*BYTE_W+:4];
      cfg_nullable[col] = eng_ph_types_i[col*BYTE_W+OMQ_CT_NULLABLE] && (col < eng_ph_ncols_i);
      cfg_string[col] = (eng_ph_types_i[col*BYTE_W+:4] == OMQ_TYPE_STRING) && (col < eng_ph_ncols_i);
    end
  end

  omq_plan u_plan (
    .plan_types_i   (cfg_types),
    .plan_ncols_i   (eng_ph_ncols_i),
    .plan_beat_o    (plan_beat),
    .plan_slot_o    (plan_slot),
    .plan_wclass_o  (plan_wclass),
    .plan_in_batch_o(plan_in_batch),
    .plan_beats_o   (plan_beats)
  );

  // Lane bytes covered by each column's slot
  always @(*) begin : col_loop_2
    integer col;
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
      for (lane_byte = 0; lane_byte < OMQ_SLOTS; lane_byte = lane_byte + 1) begin
        case (plan_wclass[col*2+:2])
          OMQ_WCLASS_1B: cfg_slot_bytes[col*8+lane_byte] = (plan_slot[col*3+:3] == lane_byte[2:0]);
          OMQ_WCLASS_2B: cfg_slot_bytes[col*8+lane_byte] = (plan_slot[col*3+:2] == lane_byte[2:1]);
          OMQ_WCLASS_4B: cfg_slot_bytes[col*8+lane_byte] = (plan_slot[col*3] == lane_byte[2]);
          default:       cfg_slot_bytes[col*8+lane_byte] = 1'b1;
        endcase
      end
    end
  end

  always @(*) begin
    for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
      cfg_last_lanes[lane] = (eng_ph_rows_i[2:0] == 3'd0) || (lane < eng_ph_rows_i[2:0]);
    end
  end

  // Tables, registered from the captured fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_beat_o         <= 24'd0;
      cfg_slot_o         <= 24'd0;
      cfg_wclass_o       <= 16'd0;
      cfg_in_batch_o     <= 8'd0;
      cfg_beats_o        <= 4'd1;
      cfg_nullable_o     <= 8'd0;
      cfg_string_o       <= 8'd0;
      cfg_slot_bytes_o   <= 64'd0;
      cfg_like_o         <= 1'b0;
      cfg_like_col_o     <= 3'd0;
      cfg_rows_zero_o    <= 1'b1;
      cfg_rows_o         <= 32'd0;
      cfg_batches_o      <= 30'd0;
      cfg_last_lanes_o   <= 8'hFF;
      cfg_class_reads_o  <= 124'd0;
      cfg_bitmap_reads_o <= 31'd0;
      cfg_offset_reads_o <= 31'd0;
      cfg_offset_skip_o  <= 1'b0;
    end else begin
      cfg_beat_o <= plan_beat;
      cfg_slot_o <= plan_slot;
      cfg_wclass_o <= plan_wclass;
      cfg_in_batch_o <= plan_in_batch;
      cfg_beats_o <= plan_beats;
      cfg_nullable_o <= cfg_nullable;
      cfg_string_o <= cfg_string;
      cfg_slot_bytes_o <= cfg_slot_bytes;
      cfg_like_o <= eng_ph_like_i && cfg_string[eng_like_col_i];
      cfg_like_col_o <= eng_like_col_i;
      cfg_rows_zero_o <= (eng_ph_rows_i == {OMQ_ROW_W{1'b0}});
      cfg_rows_o <= eng_ph_rows_i;
      cfg_batches_o <= {1'b0, eng_ph_rows_i[31:3]} + {29'd0, (eng_ph_rows_i[2:0] != 3'd0)};
      cfg_last_lanes_o <= cfg_last_lanes;
      // ROB beats per column class: one beat holds 32, 16, 8 and 4 rows
      cfg_class_reads_o[0+:31] <= {4'd0, eng_ph_rows_i[31:5]} + {30'd0, (eng_ph_rows_i[4:0] != 5'd0)};
      cfg_class_reads_o[31+:31] <= {3'd0, eng_ph_rows_i[31:4]} + {30'd0, (eng_ph_rows_i[3:0] != 4'd0)};
      cfg_class_reads_o[62+:31] <= {2'd0, eng_ph_rows_i[31:3]} + {30'd0, (eng_ph_rows_i[2:0] != 3'd0)};
      cfg_class_reads_o[93+:31] <= {
        {1'b0, eng_ph_rows_i[31:3]} + {29'd0, (eng_ph_rows_i[2:0] != 3'd0)}, 1'b0
      };
      cfg_bitmap_reads_o <= {7'd0, eng_ph_rows_i[31:8]} + {30'd0, (eng_ph_rows_i[7:0] != 8'd0)};
      // The offsets array holds one value more than the batches use
      cfg_offset_reads_o <= {2'b0, eng_ph_rows_i[31:3]} + 31'd1;
      cfg_offset_skip_o <= (eng_ph_rows_i[2:0] == 3'd0);
    end
  end

endmodule
