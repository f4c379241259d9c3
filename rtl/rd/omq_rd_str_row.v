// ============================================================================
// omq_rd_str_row.v : string row setup, one offsets beat a cycle
// ============================================================================

module omq_rd_str_row (
  clk,
  rst_n,
  clear_i,
  start_i,
  cfg_rows_i,
  cfg_nullable_i,
  off_have_i,
  off_head_i,
  off_take_o,
  bm_have_i,
  bm_head_i,
  bm_take_o,
  first_valid_o,
  first_o,
  cursor_o,
  rows_o,
  span_o,
  setup_done_o,
  rec_valid_o,
  rec_count_o,
  rec_end_o,
  rec_len_o,
  rec_null_o,
  rec_last_o,
  rec_take_i
);

  `include "omq_cfg.vh"

  localparam integer LANES = OMQ_LANES;
  localparam integer OFFSET_W = 32;
  localparam integer COUNT_W = OMQ_LANE_CNT_W;
  localparam integer BEATS_W = OMQ_ROW_W - 3;

  input wire clk;
  input wire rst_n;
  input wire clear_i;
  input wire start_i;
  input wire [OMQ_ROW_W-1:0] cfg_rows_i;
  input wire cfg_nullable_i;
  input wire off_have_i;
  input wire [OMQ_DATA_W-1:0] off_head_i;
  output wire off_take_o;
  input wire bm_have_i;
  input wire [OMQ_DATA_W-1:0] bm_head_i;
  output wire bm_take_o;
  output wire first_valid_o;
  output wire [OFFSET_W-1:0] first_o;
  output wire [OFFSET_W-1:0] cursor_o;
  output wire [OMQ_ROW_W-1:0] rows_o;
  output wire [OFFSET_W-1:0] span_o;
  output wire setup_done_o;
  output wire rec_valid_o;
  output wire [COUNT_W-1:0] rec_count_o;
  output wire [LANES*OFFSET_W-1:0] rec_end_o;
  output wire [LANES*OFFSET_W-1:0] rec_len_o;
  output wire [LANES-1:0] rec_null_o;
  output wire rec_last_o;
  input wire rec_take_i;

  function automatic [OFFSET_W-1:0] max2;
    input [OFFSET_W-1:0] a;
    input [OFFSET_W-1:0] b;
    begin
      max2 = (a > b) ? a : b;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Beat walk
  // --------------------------------------------------------------------------

  reg                       rec_valid_q;
  reg                       setup_run_q;
  reg  [       BEATS_W-1:0] setup_beat_q;
  reg  [       BEATS_W-1:0] setup_last_beat_q;
  reg  [       BEATS_W-1:0] setup_last_byte_q;
  reg                       setup_bit7_q;
  wire                      setup_adv;
  wire                      setup_first_beat;
  wire                      setup_last_beat;
  wire                      setup_uses_byte;
  wire                      setup_take;
  wire [               2:0] setup_hi;
  wire [               7:0] setup_byte;
  reg  [         LANES-1:0] setup_lane_off;
  reg  [         LANES-1:0] setup_lane_row;
  reg  [         LANES-1:0] setup_lane_null;
  reg  [LANES*OFFSET_W-1:0] setup_level1;

  assign setup_first_beat = (setup_beat_q == {BEATS_W{1'b0}});
  assign setup_last_beat = (setup_beat_q == setup_last_beat_q);
  assign setup_hi = setup_last_beat ? cfg_rows_i[2:0] : 3'd7;
  assign setup_uses_byte = !setup_last_beat || (cfg_rows_i[2:0] != 3'd0);
  assign setup_byte = bm_head_i[setup_beat_q[4:0]*8+:8];
  assign setup_take       = setup_run_q && setup_adv && off_have_i &&
                            (!cfg_nullable_i || !setup_uses_byte || bm_have_i);

  assign off_take_o = setup_take;
  assign bm_take_o  = setup_take && cfg_nullable_i && setup_uses_byte &&
                      ((setup_beat_q[4:0] == 5'd31) || (setup_beat_q == setup_last_byte_q));

  // Lane j of beat k holds offset[8k + j], the end of row 8k + j - 1
  always @(*) begin : lane_loop
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      setup_lane_off[lane] = (lane[2:0] <= setup_hi);
      setup_lane_row[lane] = setup_lane_off[lane] && !(setup_first_beat && (lane == 0));
      setup_lane_null[lane] = cfg_nullable_i && ((lane == 0) ? !setup_bit7_q : !setup_byte[(lane+7)%8]);
    end
  end

  // First level of the prefix maximum, straight from the staged beat
  always @(*) begin : level1_loop
    integer                lane;
    reg     [OFFSET_W-1:0] here;
    reg     [OFFSET_W-1:0] below;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      here = setup_lane_off[lane] ? off_head_i[lane*OFFSET_W+:OFFSET_W] : {OFFSET_W{1'b0}};
      if (lane == 0) begin
        setup_level1[lane*OFFSET_W+:OFFSET_W] = here;
      end else begin
        below = setup_lane_off[(lane+7)%8] ? off_head_i[((lane+7)%8)*OFFSET_W+:OFFSET_W] :
                                              {OFFSET_W{1'b0}};
        setup_level1[lane*OFFSET_W+:OFFSET_W] = max2(here, below);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_run_q  <= 1'b0;
      setup_beat_q <= {BEATS_W{1'b0}};
      setup_bit7_q <= 1'b1;
    end else if (clear_i) begin
      setup_run_q  <= 1'b0;
      setup_beat_q <= {BEATS_W{1'b0}};
      setup_bit7_q <= 1'b1;
    end else if (start_i) begin
      setup_run_q  <= 1'b1;
      setup_beat_q <= {BEATS_W{1'b0}};
      setup_bit7_q <= 1'b1;
    end else if (setup_take) begin
      setup_beat_q <= setup_beat_q + {{(BEATS_W - 1) {1'b0}}, 1'b1};
      setup_bit7_q <= setup_byte[7];
      if (setup_last_beat) begin
        setup_run_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start_i) begin
      setup_last_beat_q <= cfg_rows_i[OMQ_ROW_W-1:3];
      setup_last_byte_q <= cfg_rows_i[OMQ_ROW_W-1:3] - {{(BEATS_W - 1) {1'b0}}, (cfg_rows_i[2:0] == 3'd0)};
    end
  end

  // --------------------------------------------------------------------------
  // Prefix maximum, levels 1 to 3
  // --------------------------------------------------------------------------

  reg                       pm1_valid_q;
  reg                       pm2_valid_q;
  reg                       pm3_valid_q;
  reg  [LANES*OFFSET_W-1:0] pm1_max_q;
  reg  [LANES*OFFSET_W-1:0] pm2_max_q;
  reg  [LANES*OFFSET_W-1:0] pm3_max_q;
  reg  [       LANES*3-1:0] pm1_flags_q;
  reg  [       LANES*3-1:0] pm2_flags_q;
  reg  [       LANES*3-1:0] pm3_flags_q;
  reg  [               1:0] pm1_beat_q;
  reg  [               1:0] pm2_beat_q;
  reg  [               1:0] pm3_beat_q;
  reg  [LANES*OFFSET_W-1:0] pm2_max_d;
  reg  [LANES*OFFSET_W-1:0] pm3_max_d;
  wire [       LANES*3-1:0] setup_flags;

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_flags
      assign setup_flags[gl*3+:3] = {
        setup_lane_row[gl],
        setup_lane_null[gl],
        setup_lane_row[gl] && setup_last_beat && (gl == setup_hi)
      };
    end
  endgenerate

  always @(*) begin : level23_loop
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane >= 2) begin
        pm2_max_d[lane*OFFSET_W+:OFFSET_W] =
            max2(pm1_max_q[lane*OFFSET_W+:OFFSET_W], pm1_max_q[((lane+6)%8)*OFFSET_W+:OFFSET_W]);
      end else begin
        pm2_max_d[lane*OFFSET_W+:OFFSET_W] = pm1_max_q[lane*OFFSET_W+:OFFSET_W];
      end
      if (lane >= 4) begin
        pm3_max_d[lane*OFFSET_W+:OFFSET_W] =
            max2(pm2_max_q[lane*OFFSET_W+:OFFSET_W], pm2_max_q[((lane+4)%8)*OFFSET_W+:OFFSET_W]);
      end else begin
        pm3_max_d[lane*OFFSET_W+:OFFSET_W] = pm2_max_q[lane*OFFSET_W+:OFFSET_W];
      end
    end
  end

  // The whole setup moves together and holds while its records wait
  assign setup_adv = !rec_valid_q || rec_take_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm1_valid_q <= 1'b0;
      pm2_valid_q <= 1'b0;
      pm3_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      pm1_valid_q <= 1'b0;
      pm2_valid_q <= 1'b0;
      pm3_valid_q <= 1'b0;
    end else if (setup_adv) begin
      pm1_valid_q <= setup_take;
      pm2_valid_q <= pm1_valid_q;
      pm3_valid_q <= pm2_valid_q;
    end
  end

  always @(posedge clk) begin
    if (setup_adv) begin
      pm1_max_q   <= setup_level1;
      pm1_flags_q <= setup_flags;
      pm1_beat_q  <= {setup_first_beat, setup_last_beat};
      pm2_max_q   <= pm2_max_d;
      pm2_flags_q <= pm1_flags_q;
      pm2_beat_q  <= pm1_beat_q;
      pm3_max_q   <= pm3_max_d;
      pm3_flags_q <= pm2_flags_q;
      pm3_beat_q  <= pm2_beat_q;
    end
  end

  // --------------------------------------------------------------------------
  // Running cursor
  // --------------------------------------------------------------------------

  reg                       cur_valid_q;
  reg  [      OFFSET_W-1:0] cur_cursor_q;
  reg  [      OFFSET_W-1:0] cur_before_q;
  reg  [LANES*OFFSET_W-1:0] cur_end_q;
  reg  [       LANES*3-1:0] cur_flags_q;
  reg                       cur_first_beat_q;
  reg                       first_valid_q;
  reg  [      OFFSET_W-1:0] first_q;
  reg                       setup_done_q;
  reg  [     OMQ_ROW_W-1:0] rows_q;
  reg  [      OFFSET_W-1:0] span_q;
  reg  [LANES*OFFSET_W-1:0] cur_end_d;
  reg  [       COUNT_W-1:0] pm3_rows;
  wire                      cur_load;

  // Only this compare with the cursor sits in the loop
  always @(*) begin : cursor_loop
    integer lane;
    pm3_rows = {COUNT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      cur_end_d[lane*OFFSET_W+:OFFSET_W] = max2(cur_cursor_q, pm3_max_q[lane*OFFSET_W+:OFFSET_W]);
      pm3_rows = pm3_rows + {{(COUNT_W - 1) {1'b0}}, pm3_flags_q[lane*3+2]};
    end
  end

  assign cur_load = setup_adv && pm3_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q   <= 1'b0;
      cur_cursor_q  <= {OFFSET_W{1'b0}};
      first_valid_q <= 1'b0;
      setup_done_q  <= 1'b0;
      rows_q        <= {OMQ_ROW_W{1'b0}};
      span_q        <= {OFFSET_W{1'b0}};
    end else if (clear_i || start_i) begin
      cur_valid_q   <= 1'b0;
      cur_cursor_q  <= {OFFSET_W{1'b0}};
      first_valid_q <= 1'b0;
      setup_done_q  <= 1'b0;
      rows_q        <= {OMQ_ROW_W{1'b0}};
      span_q        <= {OFFSET_W{1'b0}};
    end else if (setup_adv) begin
      cur_valid_q <= pm3_valid_q;
      if (pm3_valid_q) begin
        cur_cursor_q <= cur_end_d[(LANES-1)*OFFSET_W+:OFFSET_W];
        rows_q <= rows_q + {{(OMQ_ROW_W - COUNT_W) {1'b0}}, pm3_rows};
        span_q       <= cur_end_d[(LANES-1)*OFFSET_W+:OFFSET_W] -
                        (pm3_beat_q[1] ? cur_end_d[0+:OFFSET_W] : cur_cursor_q);
        if (pm3_beat_q[1]) begin
          first_valid_q <= 1'b1;
        end
        if (pm3_beat_q[0]) begin
          setup_done_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cur_load) begin
      cur_before_q     <= cur_cursor_q;
      cur_end_q        <= cur_end_d;
      cur_flags_q      <= pm3_flags_q;
      cur_first_beat_q <= pm3_beat_q[1];
      if (pm3_beat_q[1]) begin
        first_q <= cur_end_d[0+:OFFSET_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row records
  // --------------------------------------------------------------------------

  // Rows sit in lanes 0 up, so beat 0, whose lane 0 starts row 0, shifts by one
  reg [       COUNT_W-1:0] rec_count_q;
  reg [LANES*OFFSET_W-1:0] rec_end_q;
  reg [LANES*OFFSET_W-1:0] rec_len_q;
  reg [         LANES-1:0] rec_null_q;
  reg                      rec_last_q;
  reg [LANES*OFFSET_W-1:0] rec_end_d;
  reg [LANES*OFFSET_W-1:0] rec_len_d;
  reg [         LANES-1:0] rec_null_d;
  reg                      rec_last_d;
  reg [       COUNT_W-1:0] rec_count_d;

  always @(*) begin : rec_loop
    integer                lane;
    integer                src;
    reg     [OFFSET_W-1:0] start;
    rec_count_d = {COUNT_W{1'b0}};
    rec_last_d  = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      src = cur_first_beat_q ? ((lane + 1) % LANES) : lane;
      start = (src == 0) ? cur_before_q : cur_end_q[((src+7)%8)*OFFSET_W+:OFFSET_W];
      rec_end_d[lane*OFFSET_W+:OFFSET_W] = cur_end_q[src*OFFSET_W+:OFFSET_W];
      rec_len_d[lane*OFFSET_W+:OFFSET_W] = cur_end_q[src*OFFSET_W+:OFFSET_W] - start;
      rec_null_d[lane] = cur_flags_q[src*3+1];
      rec_count_d = rec_count_d + {{(COUNT_W - 1) {1'b0}}, cur_flags_q[lane*3+2]};
      rec_last_d = rec_last_d | cur_flags_q[lane*3];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      rec_valid_q <= 1'b0;
    end else if (setup_adv) begin
      rec_valid_q <= cur_valid_q;
    end
  end

  always @(posedge clk) begin
    if (setup_adv) begin
      rec_end_q   <= rec_end_d;
      rec_len_q   <= rec_len_d;
      rec_null_q  <= rec_null_d;
      rec_last_q  <= rec_last_d;
      rec_count_q <= rec_count_d;
    end
  end

  assign first_valid_o = first_valid_q;
  assign first_o       = first_q;
  assign cursor_o      = cur_cursor_q;
  assign rows_o        = rows_q;
  assign span_o        = span_q;
  assign setup_done_o  = setup_done_q;
  assign rec_valid_o   = rec_valid_q;
  assign rec_count_o   = rec_count_q;
  assign rec_end_o     = rec_end_q;
  assign rec_len_o     = rec_len_q;
  assign rec_null_o    = rec_null_q;
  assign rec_last_o    = rec_last_q;

endmodule
