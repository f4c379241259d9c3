// ============================================================================
// omq_join_out.v : join output records and sink packing
// ============================================================================

module omq_join_out (
  clk,
  rst_n,
  clear_i,
  jtype_i,
  mt_valid_i,
  mt_ready_o,
  mt_match_i,
  mt_end_i,
  mt_hit_i,
  mt_probe_i,
  mt_build_i,
  drain_i,
  idle_o,
  snk_rec_valid_o,
  snk_rec_data_o,
  snk_rec_bytes_o,
  snk_rec_count_o,
  snk_rec_ready_i
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer ROW_W = OMQ_ROW_W;
  localparam integer WORDS = OMQ_DATA_W / ROW_W;
  localparam integer IN_WORDS = 2 * LANES;
  localparam integer EXT_W = (WORDS + IN_WORDS) * ROW_W;
  localparam integer FILL_W = 4;

  // Accept a transfer only while the pack can take four words without
  // filling, or while the sink register is free to take a full pack.
  localparam integer SAFE_WORDS = WORDS - IN_WORDS - 1;
  localparam [FILL_W-1:0] FILL_SAFE = SAFE_WORDS[FILL_W-1:0];

  input  wire                       clk;
  input  wire                       rst_n;
  input  wire                       clear_i;
  input  wire                 [1:0] jtype_i;
  input  wire           [LANES-1:0] mt_valid_i;
  output wire                       mt_ready_o;
  input  wire           [LANES-1:0] mt_match_i;
  input  wire           [LANES-1:0] mt_end_i;
  input  wire           [LANES-1:0] mt_hit_i;
  input  wire     [LANES*ROW_W-1:0] mt_probe_i;
  input  wire     [LANES*ROW_W-1:0] mt_build_i;
  input  wire                       drain_i;
  output wire                       idle_o;
  output wire                       snk_rec_valid_o;
  output wire      [OMQ_DATA_W-1:0] snk_rec_data_o;
  output wire [OMQ_REC_BYTES_W-1:0] snk_rec_bytes_o;
  output wire [OMQ_REC_COUNT_W-1:0] snk_rec_count_o;
  input  wire                       snk_rec_ready_i;

  // --------------------------------------------------------------------------
  // Records of the match stream
  // --------------------------------------------------------------------------

  wire                         out_pairs;
  reg     [         LANES-1:0] out_rec;
  reg     [IN_WORDS*ROW_W-1:0] out_words;
  reg     [        FILL_W-1:0] out_nwords;
  wire                         out_take;
  integer                      l;

  assign out_pairs = (jtype_i == OMQ_JOIN_INNER) || (jtype_i == OMQ_JOIN_LEFT);
  assign out_take  = (|mt_valid_i) && mt_ready_o;

  // A lane makes at most one record. A left join row without a match ends
  // on a lane without a match, and that lane gives the NO_MATCH pair.
  always @(*) begin
    out_words  = {(IN_WORDS * ROW_W) {1'b0}};
    out_nwords = {FILL_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      case (jtype_i)
        OMQ_JOIN_INNER: out_rec[l] = mt_valid_i[l] && mt_match_i[l];
        OMQ_JOIN_LEFT:  out_rec[l] = mt_valid_i[l] && (mt_match_i[l] || (mt_end_i[l] && !mt_hit_i[l]));
        OMQ_JOIN_SEMI:  out_rec[l] = mt_valid_i[l] && mt_end_i[l] && mt_hit_i[l];
        default:        out_rec[l] = mt_valid_i[l] && mt_end_i[l] && !mt_hit_i[l];
      endcase
      if (out_rec[l]) begin
        out_words[out_nwords*ROW_W+:ROW_W] = mt_probe_i[l*ROW_W+:ROW_W];
        out_nwords                         = out_nwords + 1'b1;
        if (out_pairs) begin
          out_words[out_nwords*ROW_W+:ROW_W] = mt_match_i[l] ? mt_build_i[l*ROW_W+:ROW_W] :
                                               OMQ_JOIN_NO_MATCH;
          out_nwords = out_nwords + 1'b1;
        end
      end
    end
    if (!out_take) begin
      out_nwords = {FILL_W{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Pack
  // --------------------------------------------------------------------------

  reg  [OMQ_DATA_W-1:0] pack_data_q;
  reg  [    FILL_W-1:0] pack_fill_q;
  reg                   sink_valid_q;
  reg  [OMQ_DATA_W-1:0] sink_data_q;
  reg  [    FILL_W-1:0] sink_words_q;
  wire [     EXT_W-1:0] pack_ext;
  wire [    FILL_W-1:0] pack_total;
  wire                  pack_full;
  wire                  pack_final;
  wire                  pack_emit;

  assign pack_ext   = {{(EXT_W - OMQ_DATA_W) {1'b0}}, pack_data_q} |
                      ({{(EXT_W - IN_WORDS * ROW_W) {1'b0}}, out_words} << (pack_fill_q * ROW_W));
  assign pack_total = pack_fill_q + out_nwords;
  assign pack_full = pack_total >= WORDS[FILL_W-1:0];
  assign pack_final = drain_i && (pack_fill_q != {FILL_W{1'b0}}) && !sink_valid_q;
  assign pack_emit = pack_full || pack_final;

  assign mt_ready_o = !sink_valid_q || (pack_fill_q <= FILL_SAFE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_fill_q  <= {FILL_W{1'b0}};
      pack_data_q  <= {OMQ_DATA_W{1'b0}};
      sink_valid_q <= 1'b0;
    end else if (clear_i) begin
      pack_fill_q  <= {FILL_W{1'b0}};
      pack_data_q  <= {OMQ_DATA_W{1'b0}};
      sink_valid_q <= 1'b0;
    end else begin
      if (pack_full) begin
        pack_fill_q <= pack_total - WORDS[FILL_W-1:0];
        pack_data_q <= {{(2 * OMQ_DATA_W - EXT_W) {1'b0}}, pack_ext[EXT_W-1:OMQ_DATA_W]};
      end else if (pack_final) begin
        pack_fill_q <= {FILL_W{1'b0}};
        pack_data_q <= {OMQ_DATA_W{1'b0}};
      end else begin
        pack_fill_q <= pack_total;
        pack_data_q <= pack_ext[0+:OMQ_DATA_W];
      end
      if (pack_emit) begin
        sink_valid_q <= 1'b1;
      end else if (snk_rec_ready_i) begin
        sink_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pack_emit) begin
      sink_data_q  <= pack_ext[0+:OMQ_DATA_W];
      sink_words_q <= pack_full ? WORDS[FILL_W-1:0] : pack_fill_q;
    end
  end

  // --------------------------------------------------------------------------
  // Sink record port
  // --------------------------------------------------------------------------

  wire [OMQ_REC_BYTES_W-1:0] sink_bytes;
  wire [OMQ_REC_COUNT_W-1:0] sink_count;

  assign sink_bytes = {{(OMQ_REC_BYTES_W - FILL_W) {1'b0}}, sink_words_q} << 2;
  assign sink_count = out_pairs ? {{(OMQ_REC_COUNT_W - FILL_W + 1) {1'b0}}, sink_words_q[FILL_W-1:1]} :
                                  {{(OMQ_REC_COUNT_W - FILL_W) {1'b0}}, sink_words_q};

  assign snk_rec_valid_o = sink_valid_q;
  assign snk_rec_data_o = sink_data_q;
  assign snk_rec_bytes_o = sink_bytes;
  assign snk_rec_count_o = sink_count;
  assign idle_o = (pack_fill_q == {FILL_W{1'b0}}) && !sink_valid_q;

endmodule
