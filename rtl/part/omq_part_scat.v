// ============================================================================
// omq_part_scat.v : write pointers, record build and output ports
// ============================================================================

module omq_part_scat (
  clk,
  rst_n,
  scat_flush_i,
  scat_clear_i,
  scat_join_i,
  scat_side_i,
  scat_join_type_i,
  scat_load_i,
  scat_load_part_i,
  scat_load_block_i,
  scat_in_valid_i,
  scat_in_ready_o,
  hsh_key_lanes_i,
  hsh_key_hash_i,
  hsh_key_data_i,
  hsh_key_null_i,
  hsh_key_row_i,
  hsh_key_agg_i,
  hsh_key_agg_null_i,
  hsh_key_last_i,
  scat_end_o,
  prt_wr_valid_o,
  prt_wr_ready_i,
  prt_wr_stream_o,
  prt_wr_block_o,
  prt_wr_beat_o,
  prt_wr_data_o,
  snk_rec_valid_o,
  snk_rec_ready_i,
  snk_rec_data_o,
  snk_rec_bytes_o,
  snk_rec_count_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer PART_W = OMQ_PART_W;
  localparam integer NULL_W = OMQ_KEY_NULL_W;
  localparam integer ROW_W = OMQ_ROW_W;
  localparam integer AGG_W = AGGS * OMQ_AGG_W;
  localparam integer BLK_W = OMQ_BLK_W;
  localparam integer BEAT_W = OMQ_BURST_BEAT_W;
  localparam integer PTR_W = BLK_W + BEAT_W;
  localparam integer DATA_W = OMQ_DATA_W;
  localparam integer BEATS = 2 * LANES;
  localparam integer PICK_W = 2;

  // Held transfer: {last, lanes, agg null, agg, row, key null, key, hash}
  localparam integer HASH_LO = 0;
  localparam integer KEY_LO = HASH_LO + LANES * OMQ_HASH_W;
  localparam integer NULL_LO = KEY_LO + LANES * OMQ_KEY_W;
  localparam integer ROW_LO = NULL_LO + LANES * NULL_W;
  localparam integer AGG_LO = ROW_LO + LANES * ROW_W;
  localparam integer AGG_NULL_LO = AGG_LO + LANES * AGG_W;
  localparam integer LANES_LO = AGG_NULL_LO + LANES * AGGS;
  localparam integer LAST_BIT = LANES_LO + LANES;
  localparam integer HOLD_W = LAST_BIT + 1;

  // Output record sizes on the sink port
  localparam [OMQ_REC_BYTES_W-1:0] BYTES_ANTI = 6'd4;
  localparam [OMQ_REC_BYTES_W-1:0] BYTES_LEFT = 6'd8;

  input wire clk;
  input wire rst_n;
  input wire scat_flush_i;
  input wire scat_clear_i;
  input wire scat_join_i;
  input wire scat_side_i;
  input wire [1:0] scat_join_type_i;
  input wire scat_load_i;
  input wire [PART_W-1:0] scat_load_part_i;
  input wire [BLK_W-1:0] scat_load_block_i;
  input wire scat_in_valid_i;
  output wire scat_in_ready_o;
  input wire [LANES-1:0] hsh_key_lanes_i;
  input wire [LANES*OMQ_HASH_W-1:0] hsh_key_hash_i;
  input wire [LANES*OMQ_KEY_W-1:0] hsh_key_data_i;
  input wire [LANES*NULL_W-1:0] hsh_key_null_i;
  input wire [LANES*ROW_W-1:0] hsh_key_row_i;
  input wire [LANES*AGG_W-1:0] hsh_key_agg_i;
  input wire [LANES*AGGS-1:0] hsh_key_agg_null_i;
  input wire hsh_key_last_i;
  output wire scat_end_o;
  output wire prt_wr_valid_o;
  input wire prt_wr_ready_i;
  output wire [PART_W-1:0] prt_wr_stream_o;
  output wire [BLK_W-1:0] prt_wr_block_o;
  output wire [BEAT_W-1:0] prt_wr_beat_o;
  output wire [DATA_W-1:0] prt_wr_data_o;
  output wire snk_rec_valid_o;
  input wire snk_rec_ready_i;
  output wire [DATA_W-1:0] snk_rec_data_o;
  output wire [OMQ_REC_BYTES_W-1:0] snk_rec_bytes_o;
  output wire [OMQ_REC_COUNT_W-1:0] snk_rec_count_o;

  // Held transfer
  wire [         HOLD_W-1:0] scat_in_data;
  wire                       head_valid;
  wire [         HOLD_W-1:0] head_data;
  wire                       head_pop;
  wire [          LANES-1:0] head_lanes;
  wire                       head_last;
  reg  [          LANES-1:0] head_part_row;
  reg  [          LANES-1:0] head_sink_row;
  reg  [          BEATS-1:0] head_needed;
  reg  [          BEATS-1:0] head_sent_q;
  reg                        head_sink_sent_q;
  wire [          BEATS-1:0] head_pending;
  wire                       head_sink_pending;

  // Beat pick
  reg  [         PICK_W-1:0] pick_index;
  reg  [          BEATS-1:0] pick_onehot;
  wire                       pick_lane;
  wire                       pick_second;
  wire [         PART_W-1:0] pick_part;
  reg  [         DATA_W-1:0] pick_data;

  // Write pointers
  reg  [          PTR_W-1:0] ptr_q             [0:OMQ_PARTS-1];
  reg                        ptr_last_valid_q;
  reg  [         PART_W-1:0] ptr_last_part_q;
  wire [          PTR_W-1:0] ptr_last_next;
  wire                       ptr_forward;
  wire [          PTR_W-1:0] ptr_beat_addr;

  // Partition write port
  reg                        wr_valid_q;
  reg  [         PART_W-1:0] wr_stream_q;
  reg  [          PTR_W-1:0] wr_addr_q;
  reg  [         DATA_W-1:0] wr_data_q;
  wire                       wr_free;
  wire                       wr_load;

  // Sink record port
  reg                        snk_valid_q;
  reg  [         DATA_W-1:0] snk_data_q;
  reg  [OMQ_REC_BYTES_W-1:0] snk_bytes_q;
  reg  [OMQ_REC_COUNT_W-1:0] snk_count_q;
  reg  [         DATA_W-1:0] snk_data_d;
  reg  [OMQ_REC_BYTES_W-1:0] snk_bytes_d;
  reg  [OMQ_REC_COUNT_W-1:0] snk_count_d;
  wire                       snk_free;
  wire                       snk_load;

  // Phase end
  reg                        end_wait_q;
  reg                        end_q;
  wire                       scat_outputs_idle;

  // ==========================================================================
  // Input slice
  // ==========================================================================

  assign scat_in_data = {
    hsh_key_last_i,
    hsh_key_lanes_i,
    hsh_key_agg_null_i,
    hsh_key_agg_i,
    hsh_key_row_i,
    hsh_key_null_i,
    hsh_key_data_i,
    hsh_key_hash_i
  };

  omq_skid #(
    .WIDTH(HOLD_W)
  ) u_skid (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (scat_flush_i),
    .in_valid_i (scat_in_valid_i),
    .in_ready_o (scat_in_ready_o),
    .in_data_i  (scat_in_data),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head_data)
  );

  assign head_lanes = head_data[LANES_LO+:LANES];
  assign head_last  = head_data[LAST_BIT];

  // ==========================================================================
  // Row classes
  // ==========================================================================

  // A join row with a null key goes to no partition. A probe row with a null
  // key becomes an output record of a left outer or anti join.
  always @(*) begin : row_class
    integer lane;
    reg     key_null;
    reg     emits;
    emits = scat_side_i &&
            ((scat_join_type_i == OMQ_JOIN_LEFT) || (scat_join_type_i == OMQ_JOIN_ANTI));
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      key_null              = (head_data[NULL_LO+lane*NULL_W+:NULL_W] != {NULL_W{1'b0}});
      head_part_row[lane]   = head_lanes[lane] && !(scat_join_i && key_null);
      head_sink_row[lane]   = head_lanes[lane] && scat_join_i && key_null && emits;
      head_needed[2*lane]   = head_part_row[lane];
      head_needed[2*lane+1] = head_part_row[lane] && !scat_join_i;
    end
  end

  assign head_pending      = head_valid ? (head_needed & ~head_sent_q) : {BEATS{1'b0}};
  assign head_sink_pending = head_valid && (head_sink_row != {LANES{1'b0}}) && !head_sink_sent_q;

  // ==========================================================================
  // Beat pick and record build
  // ==========================================================================

  // Beats leave in row order: lane 0 before lane 1, beat 0 before beat 1
  always @(*) begin : beat_pick
    integer beat;
    pick_index = {PICK_W{1'b0}};
    for (beat = BEATS - 1; beat >= 0; beat = beat - 1) begin
      if (head_pending[beat]) begin
        pick_index = beat[PICK_W-1:0];
      end
    end
    pick_onehot             = {BEATS{1'b0}};
    pick_onehot[pick_index] = 1'b1;
  end

  assign pick_lane   = pick_index[1];
  assign pick_second = pick_index[0];
  assign pick_part   = head_data[HASH_LO+pick_lane*OMQ_HASH_W+OMQ_HASH_PART_LO+:PART_W];

  always @(*) begin
    pick_data = {DATA_W{1'b0}};
    if (pick_second) begin
      pick_data[OMQ_PREC_AGG_LO+:AGG_W] = head_data[AGG_LO+pick_lane*AGG_W+:AGG_W];
    end else begin
      pick_data[OMQ_PREC_HASH_LO+:OMQ_HASH_W] = head_data[HASH_LO+pick_lane*OMQ_HASH_W+:OMQ_HASH_W];
      pick_data[OMQ_PREC_KEY_LO+:OMQ_KEY_W] = head_data[KEY_LO+pick_lane*OMQ_KEY_W+:OMQ_KEY_W];
      if (scat_join_i) begin
        pick_data[OMQ_PREC_ROW_LO+:ROW_W] = head_data[ROW_LO+pick_lane*ROW_W+:ROW_W];
      end else begin
        pick_data[OMQ_PREC_NULL_LO+:NULL_W]   = head_data[NULL_LO+pick_lane*NULL_W+:NULL_W];
        pick_data[OMQ_PREC_AGG_NULL_LO+:AGGS] = head_data[AGG_NULL_LO+pick_lane*AGGS+:AGGS];
      end
    end
  end

  // ==========================================================================
  // Held transfer progress
  // ==========================================================================

  assign wr_free = !wr_valid_q || prt_wr_ready_i;
  assign wr_load = (head_pending != {BEATS{1'b0}}) && wr_free;
  assign snk_free = !snk_valid_q || snk_rec_ready_i;
  assign snk_load = head_sink_pending && snk_free;
  assign head_pop = head_valid &&
                    ((head_pending & ~(wr_load ? pick_onehot : {BEATS{1'b0}})) == {BEATS{1'b0}}) &&
                    (!head_sink_pending || snk_load);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_sent_q      <= {BEATS{1'b0}};
      head_sink_sent_q <= 1'b0;
    end else if (scat_flush_i || head_pop) begin
      head_sent_q      <= {BEATS{1'b0}};
      head_sink_sent_q <= 1'b0;
    end else begin
      if (wr_load) begin
        head_sent_q <= head_sent_q | pick_onehot;
      end
      if (snk_load) begin
        head_sink_sent_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Write pointers
  // ==========================================================================

  // The pointer of the last beat is written back one cycle after the beat,
  // from registers. A beat of the same partition in that cycle takes the
  // advanced pointer directly, which keeps the 64-way read out of the
  // increment loop.
  assign ptr_last_next = wr_addr_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
  assign ptr_forward   = ptr_last_valid_q && (ptr_last_part_q == pick_part);
  assign ptr_beat_addr = ptr_forward ? ptr_last_next : ptr_q[pick_part];

  always @(posedge clk) begin
    if (scat_load_i) begin
      ptr_q[scat_load_part_i] <= {scat_load_block_i, {BEAT_W{1'b0}}};
    end else if (ptr_last_valid_q) begin
      ptr_q[ptr_last_part_q] <= ptr_last_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_last_valid_q <= 1'b0;
      ptr_last_part_q  <= {PART_W{1'b0}};
    end else if (scat_flush_i || scat_clear_i) begin
      ptr_last_valid_q <= 1'b0;
      ptr_last_part_q  <= {PART_W{1'b0}};
    end else if (wr_load) begin
      ptr_last_valid_q <= 1'b1;
      ptr_last_part_q  <= pick_part;
    end
  end

  // ==========================================================================
  // Partition write port
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q  <= 1'b0;
      wr_stream_q <= {PART_W{1'b0}};
      wr_addr_q   <= {PTR_W{1'b0}};
    end else if (scat_flush_i) begin
      wr_valid_q <= 1'b0;
    end else if (wr_load) begin
      wr_valid_q  <= 1'b1;
      wr_stream_q <= pick_part;
      wr_addr_q   <= ptr_beat_addr;
    end else if (prt_wr_ready_i) begin
      wr_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wr_load) begin
      wr_data_q <= pick_data;
    end
  end

  assign prt_wr_valid_o  = wr_valid_q;
  assign prt_wr_stream_o = wr_stream_q;
  assign prt_wr_block_o  = wr_addr_q[BEAT_W+:BLK_W];
  assign prt_wr_beat_o   = wr_addr_q[BEAT_W-1:0];
  assign prt_wr_data_o   = wr_data_q;

  // ==========================================================================
  // Null-key output records
  // ==========================================================================

  // Records of both lanes share one transfer, packed from byte 0
  always @(*) begin : sink_build
    integer                       lane;
    reg     [OMQ_REC_BYTES_W-1:0] offset;
    reg     [          ROW_W-1:0] row;
    snk_data_d  = {DATA_W{1'b0}};
    snk_count_d = {OMQ_REC_COUNT_W{1'b0}};
    offset      = {OMQ_REC_BYTES_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      row = head_data[ROW_LO+lane*ROW_W+:ROW_W];
      if (head_sink_row[lane]) begin
        snk_data_d[offset*8+:ROW_W] = row;
        if (scat_join_type_i == OMQ_JOIN_LEFT) begin
          snk_data_d[offset*8+ROW_W+:ROW_W] = OMQ_JOIN_NO_MATCH;
          offset                            = offset + BYTES_LEFT;
        end else begin
          offset = offset + BYTES_ANTI;
        end
        snk_count_d = snk_count_d + 1'b1;
      end
    end
    snk_bytes_d = offset;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snk_valid_q <= 1'b0;
      snk_bytes_q <= {OMQ_REC_BYTES_W{1'b0}};
      snk_count_q <= {OMQ_REC_COUNT_W{1'b0}};
    end else if (scat_flush_i) begin
      snk_valid_q <= 1'b0;
    end else if (snk_load) begin
      snk_valid_q <= 1'b1;
      snk_bytes_q <= snk_bytes_d;
      snk_count_q <= snk_count_d;
    end else if (snk_rec_ready_i) begin
      snk_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (snk_load) begin
      snk_data_q <= snk_data_d;
    end
  end

  assign snk_rec_valid_o   = snk_valid_q;
  assign snk_rec_data_o    = snk_data_q;
  assign snk_rec_bytes_o   = snk_bytes_q;
  assign snk_rec_count_o   = snk_count_q;

  // ==========================================================================
  // Phase end
  // ==========================================================================

  // The phase ends once the last transfer has left the slice and both output
  // registers have been taken
  assign scat_outputs_idle = !wr_valid_q && !snk_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_wait_q <= 1'b0;
      end_q      <= 1'b0;
    end else if (scat_flush_i) begin
      end_wait_q <= 1'b0;
      end_q      <= 1'b0;
    end else begin
      end_q <= 1'b0;
      if (head_pop && head_last) begin
        end_wait_q <= 1'b1;
      end else if (end_wait_q && scat_outputs_idle) begin
        end_wait_q <= 1'b0;
        end_q      <= 1'b1;
      end
    end
  end

  assign scat_end_o = end_q;

endmodule
