// ============================================================================
// omq_rd_unpack_bat.v : batch beat assembly from staged columns
// ============================================================================

module omq_rd_unpack_bat (
  clk,
  rst_n,
  clear_i,
  start_i,
  cfg_beat_i,
  cfg_slot_i,
  cfg_wclass_i,
  cfg_in_batch_i,
  cfg_skip_i,
  cfg_beats_i,
  cfg_nullable_i,
  cfg_slot_bytes_i,
  cfg_batches_i,
  cfg_last_lanes_i,
  val_have_one_i,
  val_have_two_i,
  val_head0_i,
  val_head1_i,
  bm_have_i,
  bm_head0_i,
  val_take_one_o,
  val_take_two_o,
  bm_take_o,
  bat_done_o,
  rd_bat_valid_o,
  rd_bat_ready_i,
  rd_bat_data_o,
  rd_bat_null_o,
  rd_bat_lanes_o,
  rd_bat_row_o,
  rd_bat_beat_o,
  rd_bat_last_beat_o,
  rd_bat_last_batch_o
);

  `include "omq_cfg.vh"
  `include "omq_stream.vh"

  input wire clk;
  input wire rst_n;
  input wire clear_i;
  input wire start_i;
  input wire [OMQ_MAX_COLS*OMQ_BEAT_IDX_W-1:0] cfg_beat_i;
  input wire [OMQ_MAX_COLS*OMQ_SLOT_W-1:0] cfg_slot_i;
  input wire [OMQ_MAX_COLS*OMQ_WCLASS_W-1:0] cfg_wclass_i;
  input wire [OMQ_MAX_COLS-1:0] cfg_in_batch_i;
  input wire [OMQ_MAX_COLS-1:0] cfg_skip_i;
  input wire [OMQ_PLAN_BEATS_W-1:0] cfg_beats_i;
  input wire [OMQ_MAX_COLS-1:0] cfg_nullable_i;
  input wire [OMQ_MAX_COLS*OMQ_SLOTS-1:0] cfg_slot_bytes_i;
  input wire [OMQ_BATCHES_W-1:0] cfg_batches_i;
  input wire [OMQ_LANES-1:0] cfg_last_lanes_i;
  input wire [OMQ_MAX_COLS-1:0] val_have_one_i;
  input wire [OMQ_MAX_COLS-1:0] val_have_two_i;
  input wire [OMQ_MAX_COLS*OMQ_DATA_W-1:0] val_head0_i;
  input wire [OMQ_MAX_COLS*OMQ_DATA_W-1:0] val_head1_i;
  input wire [OMQ_MAX_COLS-1:0] bm_have_i;
  input wire [OMQ_MAX_COLS*OMQ_DATA_W-1:0] bm_head0_i;
  output reg [OMQ_MAX_COLS-1:0] val_take_one_o;
  output reg [OMQ_MAX_COLS-1:0] val_take_two_o;
  output reg [OMQ_MAX_COLS-1:0] bm_take_o;
  output wire bat_done_o;
  output wire rd_bat_valid_o;
  input wire rd_bat_ready_i;
  output wire [OMQ_BATCH_W-1:0] rd_bat_data_o;
  output wire [OMQ_NULL_W-1:0] rd_bat_null_o;
  output wire [OMQ_LANES-1:0] rd_bat_lanes_o;
  output wire [OMQ_ROW_W-1:0] rd_bat_row_o;
  output wire [OMQ_BEAT_IDX_W-1:0] rd_bat_beat_o;
  output wire rd_bat_last_beat_o;
  output wire rd_bat_last_batch_o;

  localparam integer BYTE_W = 8;
  localparam integer PAYLOAD_W = OMQ_BATCH_W + OMQ_NULL_W + OMQ_LANES + OMQ_ROW_W + OMQ_BEAT_IDX_W + 2;

  reg                                 bat_run_q;
  reg  [                        29:0] bat_batch_q;
  reg  [                        29:0] bat_left_q;
  reg                                 bat_last_batch_q;
  reg  [                         2:0] bat_beat_q;
  reg                                 bat_last_beat_q;
  reg  [                         7:0] bat_in_beat_q;
  reg                                 bat_done_q;

  reg  [                         7:0] bat_col_ok;
  reg  [                         7:0] bat_next_in_beat;
  reg  [                         7:0] bat_first_in_beat;
  reg  [             OMQ_BATCH_W-1:0] bat_data;
  reg  [              OMQ_NULL_W-1:0] bat_null;
  wire [OMQ_MAX_COLS*OMQ_BATCH_W-1:0] bat_col_data;
  wire [ OMQ_MAX_COLS*OMQ_NULL_W-1:0] bat_col_null;

  wire                                bat_emit;
  wire                                bat_slice_ready;
  wire [                         2:0] bat_next_beat;
  wire [                         7:0] bat_lanes;
  wire [               PAYLOAD_W-1:0] bat_payload;
  wire [               PAYLOAD_W-1:0] bat_out_payload;
  wire                                bat_out_last;


  // --------------------------------------------------------------------------
  // Readiness of the columns of this beat
  // --------------------------------------------------------------------------
  always @(*) begin : col_loop_1
    integer col;
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
      bat_col_ok[col] = (cfg_skip_i[col] ||
                         ((cfg_wclass_i[col*2+:2] == OMQ_WCLASS_8B) ? val_have_two_i[col] :
                          val_have_one_i[col])) && (!cfg_nullable_i[col] || bm_have_i[col]);
    end
  end

  assign bat_emit      = bat_run_q && bat_slice_ready && (&(bat_col_ok | ~bat_in_beat_q));
  assign bat_next_beat = bat_last_beat_q ? 3'd0 : bat_beat_q + 3'd1;

  always @(*) begin : col_loop_2
    integer col;
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
      bat_next_in_beat[col]  = cfg_in_batch_i[col] && (cfg_beat_i[col*3+:3] == bat_next_beat);
      bat_first_in_beat[col] = cfg_in_batch_i[col] && (cfg_beat_i[col*3+:3] == 3'd0);
    end
  end

  // Staging releases
  always @(*) begin : col_loop_3
    integer col;
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
      val_take_one_o[col] = 1'b0;
      val_take_two_o[col] = 1'b0;
      bm_take_o[col]      = 1'b0;
      if (bat_emit && bat_in_beat_q[col] && !cfg_skip_i[col]) begin
        case (cfg_wclass_i[col*2+:2])
          OMQ_WCLASS_1B: val_take_one_o[col] = (bat_batch_q[1:0] == 2'd3) || bat_last_batch_q;
          OMQ_WCLASS_2B: val_take_one_o[col] = bat_batch_q[0] || bat_last_batch_q;
          OMQ_WCLASS_4B: val_take_one_o[col] = 1'b1;
          default:       val_take_two_o[col] = 1'b1;
        endcase
      end
      if (bat_emit && bat_in_beat_q[col]) begin
        bm_take_o[col] = cfg_nullable_i[col] && ((bat_batch_q[4:0] == 5'd31) || bat_last_batch_q);
      end
    end
  end

  // Batch and beat counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bat_run_q        <= 1'b0;
      bat_batch_q      <= 30'd0;
      bat_left_q       <= 30'd0;
      bat_last_batch_q <= 1'b0;
      bat_beat_q       <= 3'd0;
      bat_last_beat_q  <= 1'b0;
      bat_in_beat_q    <= 8'd0;
    end else if (clear_i) begin
      bat_run_q        <= 1'b0;
      bat_batch_q      <= 30'd0;
      bat_left_q       <= 30'd0;
      bat_last_batch_q <= 1'b0;
      bat_beat_q       <= 3'd0;
      bat_last_beat_q  <= 1'b0;
      bat_in_beat_q    <= 8'd0;
    end else if (start_i) begin
      bat_run_q        <= 1'b1;
      bat_batch_q      <= 30'd0;
      bat_left_q       <= cfg_batches_i;
      bat_last_batch_q <= (cfg_batches_i == 30'd1);
      bat_beat_q       <= 3'd0;
      bat_last_beat_q  <= (cfg_beats_i == 4'd1);
      bat_in_beat_q    <= bat_first_in_beat;
    end else if (bat_emit) begin
      bat_beat_q      <= bat_next_beat;
      bat_last_beat_q <= ({1'b0, bat_next_beat} == cfg_beats_i - 4'd1);
      bat_in_beat_q   <= bat_next_in_beat;
      if (bat_last_beat_q) begin
        bat_batch_q      <= bat_batch_q + 30'd1;
        bat_left_q       <= bat_left_q - 30'd1;
        bat_last_batch_q <= (bat_left_q == 30'd2);
        if (bat_last_batch_q) begin
          bat_run_q <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lane fields at their slots
  // --------------------------------------------------------------------------
  assign bat_lanes = bat_last_batch_q ? cfg_last_lanes_i : {OMQ_LANES{1'b1}};

  // Each column offers the byte of every lane position from a few fixed
  // places in its staged beats, chosen by width class and batch bits.
  genvar gcol;
  genvar glane;
  genvar gbyte;
  generate
    for (gcol = 0; gcol < OMQ_MAX_COLS; gcol = gcol + 1) begin : g_col
      wire [OMQ_DATA_W-1:0] head0;
      wire [OMQ_DATA_W-1:0] head1;
      wire [OMQ_DATA_W-1:0] bitmap;
      wire [    BYTE_W-1:0] bitmap_byte;
      wire [           3:0] pick1;
      wire [           1:0] pick2;
      wire                  pick4;
      wire                  pick8;
      wire                  use_col;

      assign head0 = val_head0_i[gcol*OMQ_DATA_W+:OMQ_DATA_W] & {OMQ_DATA_W{!cfg_skip_i[gcol]}};
      assign head1 = val_head1_i[gcol*OMQ_DATA_W+:OMQ_DATA_W] & {OMQ_DATA_W{!cfg_skip_i[gcol]}};
      assign bitmap = bm_head0_i[gcol*OMQ_DATA_W+:OMQ_DATA_W];
      assign bitmap_byte = bitmap[bat_batch_q[4:0]*BYTE_W+:BYTE_W];
      assign use_col = bat_in_beat_q[gcol];
      assign pick1[0] = (cfg_wclass_i[gcol*2+:2] == OMQ_WCLASS_1B) && (bat_batch_q[1:0] == 2'd0);
      assign pick1[1] = (cfg_wclass_i[gcol*2+:2] == OMQ_WCLASS_1B) && (bat_batch_q[1:0] == 2'd1);
      assign pick1[2] = (cfg_wclass_i[gcol*2+:2] == OMQ_WCLASS_1B) && (bat_batch_q[1:0] == 2'd2);
      assign pick1[3] = (cfg_wclass_i[gcol*2+:2] == OMQ_WCLASS_1B) && (bat_batch_q[1:0] == 2'd3);
      assign pick2[0] = (cfg_wclass_i[gcol*2+:2] == OMQ_WCLASS_2B) && !bat_batch_q[0];
      assign pick2[1] = (cfg_wclass_i[gcol*2+:2] == OMQ_WCLASS_2B) && bat_batch_q[0];
      assign pick4 = (cfg_wclass_i[gcol*2+:2] == OMQ_WCLASS_4B);
      assign pick8 = (cfg_wclass_i[gcol*2+:2] == OMQ_WCLASS_8B);

      for (glane = 0; glane < OMQ_LANES; glane = glane + 1) begin : g_lane
        wire lane_on;

        assign lane_on = use_col && bat_lanes[glane];

        for (gbyte = 0; gbyte < OMQ_SLOTS; gbyte = gbyte + 1) begin : g_byte
          localparam integer POS1 = glane;
          localparam integer POS2 = glane * 2 + gbyte % 2;
          localparam integer POS4 = glane * 4 + gbyte % 4;
          localparam integer POS8 = (glane % 4) * 8 + gbyte;

          wire [BYTE_W-1:0] wide;
          wire [BYTE_W-1:0] field;

          assign wide = (glane < 4) ? head0[POS8*BYTE_W+:BYTE_W] : head1[POS8*BYTE_W+:BYTE_W];
          assign field = ({BYTE_W{pick1[0]}} & head0[POS1*BYTE_W+:BYTE_W]) |
                         ({BYTE_W{pick1[1]}} & head0[(POS1+8)*BYTE_W+:BYTE_W]) |
                         ({BYTE_W{pick1[2]}} & head0[(POS1+16)*BYTE_W+:BYTE_W]) |
                         ({BYTE_W{pick1[3]}} & head0[(POS1+24)*BYTE_W+:BYTE_W]) |
                         ({BYTE_W{pick2[0]}} & head0[POS2*BYTE_W+:BYTE_W]) |
                         ({BYTE_W{pick2[1]}} & head0[(POS2+16)*BYTE_W+:BYTE_W]) |
                         ({BYTE_W{pick4}} & head0[POS4*BYTE_W+:BYTE_W]) |
                         ({BYTE_W{pick8}} & wide);
          assign bat_col_data[(gcol*OMQ_LANES*OMQ_SLOTS+glane*OMQ_SLOTS+gbyte)*BYTE_W+:BYTE_W] =
              field & {BYTE_W{lane_on && cfg_slot_bytes_i[gcol*OMQ_SLOTS+gbyte]}};
          assign bat_col_null[gcol*OMQ_NULL_W+glane*OMQ_SLOTS+gbyte] =
              lane_on && cfg_nullable_i[gcol] && !bitmap_byte[glane] &&
              (cfg_slot_i[gcol*3+:3] == gbyte);
        end
      end
    end
  endgenerate

  always @(*) begin : col_loop_4
    integer col;
    bat_data = {OMQ_BATCH_W{1'b0}};
    bat_null = {OMQ_NULL_W{1'b0}};
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
      bat_data = bat_data | bat_col_data[col*OMQ_BATCH_W+:OMQ_BATCH_W];
      bat_null = bat_null | bat_col_null[col*OMQ_NULL_W+:OMQ_NULL_W];
    end
  end

  // --------------------------------------------------------------------------
  // Output slice
  // --------------------------------------------------------------------------
  assign bat_payload = {
    bat_data,
    bat_null,
    bat_lanes,
    bat_batch_q[28:0],
    3'd0,
    bat_beat_q,
    bat_last_beat_q,
    bat_last_batch_q
  };

  omq_skid #(
    .WIDTH(PAYLOAD_W)
  ) u_slice (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (clear_i),
    .in_valid_i (bat_emit),
    .in_ready_o (bat_slice_ready),
    .in_data_i  (bat_payload),
    .out_valid_o(rd_bat_valid_o),
    .out_ready_i(rd_bat_ready_i),
    .out_data_o (bat_out_payload)
  );

  assign rd_bat_data_o = bat_out_payload[PAYLOAD_W-1-:OMQ_BATCH_W];
  assign rd_bat_null_o = bat_out_payload[PAYLOAD_W-OMQ_BATCH_W-1-:OMQ_NULL_W];
  assign rd_bat_lanes_o = bat_out_payload[OMQ_ROW_W+OMQ_BEAT_IDX_W+2+:OMQ_LANES];
  assign rd_bat_row_o = bat_out_payload[OMQ_BEAT_IDX_W+2+:OMQ_ROW_W];
  assign rd_bat_beat_o = bat_out_payload[2+:OMQ_BEAT_IDX_W];
  assign rd_bat_last_beat_o = bat_out_payload[1];
  assign rd_bat_last_batch_o = bat_out_payload[0];
  assign bat_out_last        = rd_bat_valid_o && rd_bat_ready_i && bat_out_payload[1] && bat_out_payload[0];

  // End of the batch stream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bat_done_q <= 1'b0;
    end else if (clear_i || start_i) begin
      bat_done_q <= 1'b0;
    end else if (bat_out_last) begin
      bat_done_q <= 1'b1;
    end
  end

  assign bat_done_o = bat_done_q;

endmodule
