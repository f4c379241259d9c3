// ============================================================================
// omq_srt_out.v : top-N count, row ids and scratch records
// ============================================================================

module omq_srt_out (
  clk,
  rst_n,
  out_start_i,
  out_stop_i,
  out_merge_i,
  cfg_topn_i,
  out_keep_i,
  out_scr_base_i,
  run_out_valid_i,
  run_out_data_i,
  run_out_ids_i,
  run_out_last_i,
  out_run_ready_o,
  mrg_out_valid_i,
  mrg_out_data_i,
  mrg_out_ids_i,
  mrg_out_last_i,
  out_mrg_ready_o,
  out_seg_done_o,
  out_done_o,
  out_idle_o,
  out_scr_count_o,
  srt_scr_valid_o,
  srt_scr_ready_i,
  srt_scr_data_o,
  srt_scr_base_o,
  snk_rec_valid_o,
  snk_rec_ready_i,
  snk_rec_data_o,
  snk_rec_bytes_o,
  snk_rec_count_o
);

  `include "omq_cfg.vh"
  `include "omq_stream.vh"

  localparam integer REC_W = OMQ_SRT_REC_W;
  localparam integer RECS_W = OMQ_SRT_RECS_W;
  localparam integer IDS = OMQ_SRT_IDS;
  localparam integer ID_W = OMQ_ROW_W;
  localparam integer FILL_W = OMQ_REC_COUNT_W;

  localparam [FILL_W-1:0] FILL_ONE = 1;
  localparam [FILL_W-1:0] FILL_FULL = IDS[FILL_W-1:0];
  localparam [RECS_W-1:0] RECS_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire out_start_i;
  input wire out_stop_i;
  input wire out_merge_i;
  input wire [ID_W-1:0] cfg_topn_i;
  input wire [RECS_W-1:0] out_keep_i;
  input wire [OMQ_ADDR_W-1:0] out_scr_base_i;
  input wire run_out_valid_i;
  input wire [REC_W-1:0] run_out_data_i;
  input wire run_out_ids_i;
  input wire run_out_last_i;
  output wire out_run_ready_o;
  input wire mrg_out_valid_i;
  input wire [REC_W-1:0] mrg_out_data_i;
  input wire mrg_out_ids_i;
  input wire mrg_out_last_i;
  output wire out_mrg_ready_o;
  output wire out_seg_done_o;
  output wire out_done_o;
  output wire out_idle_o;
  output wire [RECS_W-1:0] out_scr_count_o;
  output wire srt_scr_valid_o;
  input wire srt_scr_ready_i;
  output wire [REC_W-1:0] srt_scr_data_o;
  output wire [OMQ_ADDR_W-1:0] srt_scr_base_o;
  output wire snk_rec_valid_o;
  input wire snk_rec_ready_i;
  output wire [OMQ_DATA_W-1:0] snk_rec_data_o;
  output wire [OMQ_REC_BYTES_W-1:0] snk_rec_bytes_o;
  output wire [OMQ_REC_COUNT_W-1:0] snk_rec_count_o;

  // Input select
  wire                  in_valid;
  wire [     REC_W-1:0] in_data;
  wire                  in_ids;
  wire                  in_last;
  wire                  in_end;
  wire                  in_ready;
  wire                  in_take;

  // Segment count
  reg  [    RECS_W-1:0] seg_count_q;
  wire [    RECS_W-1:0] seg_limit;
  wire [    RECS_W-1:0] seg_count_d;
  reg                   seg_pass_q;
  wire                  seg_pass;
  reg                   seg_end_q;
  reg                   seg_last_q;
  reg                   seg_done_q;
  reg                   out_done_q;

  // Row-id pack
  reg  [OMQ_DATA_W-1:0] ids_data_q;
  reg  [    FILL_W-1:0] ids_fill_q;
  reg                   ids_sealed_q;
  wire                  ids_take;
  wire                  ids_room;
  wire                  ids_push;
  wire                  ids_seal;
  wire [    FILL_W-1:0] ids_slot;

  // Scratch record
  reg                   scr_valid_q;
  reg  [     REC_W-1:0] scr_data_q;
  reg  [    RECS_W-1:0] scr_count_q;
  reg  [OMQ_ADDR_W-1:0] scr_base_q;
  wire                  scr_room;
  wire                  scr_push;

  // ==========================================================================
  // Input select
  // ==========================================================================

  // Each run or group arrives as its records and then one end marker. The
  // ids flag is steady over the run, and the last flag rides on the end
  // marker of the last run of the phase, which is sent even with no record.
  assign in_valid = out_merge_i ? mrg_out_valid_i : run_out_valid_i;
  assign in_data = out_merge_i ? mrg_out_data_i : run_out_data_i;
  assign in_ids = out_merge_i ? mrg_out_ids_i : run_out_ids_i;
  assign in_last = out_merge_i ? mrg_out_last_i : run_out_last_i;
  assign in_end = in_data[OMQ_SRT_END_BIT];

  assign out_run_ready_o = !out_merge_i && in_ready;
  assign out_mrg_ready_o = out_merge_i && in_ready;

  // ==========================================================================
  // Segment count
  // ==========================================================================

  assign seg_limit = in_ids ? ((cfg_topn_i == {ID_W{1'b0}}) ? {RECS_W{1'b1}} :
                               {{(RECS_W - ID_W) {1'b0}}, cfg_topn_i}) :
                     out_keep_i;
  assign seg_count_d = seg_count_q + RECS_ONE;

  // The pass flag is registered to keep the count compare off the ready
  // path into the merge tree. A segment starts with a pass, since neither
  // limit is ever zero.
  assign seg_pass = seg_pass_q;

  // Dropped records need no room. The end marker waits for room in the pack
  // so it can seal the partial transfer in the same cycle.
  assign ids_take = ids_sealed_q && snk_rec_ready_i;
  assign ids_room = !ids_sealed_q || snk_rec_ready_i;
  assign scr_room = !scr_valid_q || srt_scr_ready_i;

  assign in_ready  = !seg_end_q && !out_stop_i &&
                     (in_end ? (!in_ids || ids_room) :
                      !seg_pass || (in_ids ? ids_room : scr_room));
  assign in_take = in_valid && in_ready;

  assign ids_push = in_take && !in_end && in_ids && seg_pass;
  assign scr_push = in_take && !in_end && !in_ids && seg_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_count_q <= {RECS_W{1'b0}};
      seg_pass_q  <= 1'b1;
      seg_end_q   <= 1'b0;
      seg_last_q  <= 1'b0;
      seg_done_q  <= 1'b0;
      out_done_q  <= 1'b0;
    end else if (out_stop_i || out_start_i) begin
      seg_count_q <= {RECS_W{1'b0}};
      seg_pass_q  <= 1'b1;
      seg_end_q   <= 1'b0;
      seg_last_q  <= 1'b0;
      seg_done_q  <= 1'b0;
      out_done_q  <= 1'b0;
    end else begin
      seg_done_q <= 1'b0;
      out_done_q <= 1'b0;

      if (in_take && in_end) begin
        seg_count_q <= {RECS_W{1'b0}};
        seg_pass_q  <= 1'b1;
        seg_end_q   <= 1'b1;
        seg_last_q  <= in_last;
      end else if (in_take && seg_pass) begin
        seg_count_q <= seg_count_d;
        seg_pass_q  <= seg_count_d < seg_limit;
      end

      // The segment ends once its last transfer has been accepted
      if (seg_end_q && !ids_sealed_q && !scr_valid_q) begin
        seg_end_q  <= 1'b0;
        seg_last_q <= 1'b0;
        seg_done_q <= 1'b1;
        out_done_q <= seg_last_q;
      end
    end
  end

  assign out_seg_done_o = seg_done_q;
  assign out_done_o = out_done_q;
  assign out_idle_o = !ids_sealed_q && !scr_valid_q && !seg_end_q;

  // ==========================================================================
  // Row ids
  // ==========================================================================

  // A full pack is taken in the same cycle as the next id arrives, which then
  // opens a new pack
  assign ids_slot = ids_take ? {FILL_W{1'b0}} : ids_fill_q;
  assign ids_seal = (ids_push && ids_slot == FILL_FULL - FILL_ONE) ||
                    (in_take && in_end && in_ids && ids_slot != {FILL_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ids_data_q   <= {OMQ_DATA_W{1'b0}};
      ids_fill_q   <= {FILL_W{1'b0}};
      ids_sealed_q <= 1'b0;
    end else if (out_stop_i || out_start_i) begin
      ids_data_q   <= {OMQ_DATA_W{1'b0}};
      ids_fill_q   <= {FILL_W{1'b0}};
      ids_sealed_q <= 1'b0;
    end else begin
      if (ids_take) begin
        ids_data_q   <= {OMQ_DATA_W{1'b0}};
        ids_fill_q   <= {FILL_W{1'b0}};
        ids_sealed_q <= 1'b0;
      end

      if (ids_push) begin
        ids_data_q[ids_slot*ID_W+:ID_W] <= in_data[OMQ_SRT_ROW_LO+:ID_W];
        ids_fill_q                      <= ids_slot + FILL_ONE;
      end

      if (ids_seal) begin
        ids_sealed_q <= 1'b1;
      end
    end
  end

  assign snk_rec_valid_o = ids_sealed_q;
  assign snk_rec_data_o  = ids_data_q;
  assign snk_rec_bytes_o = {ids_fill_q, 2'b00};
  assign snk_rec_count_o = ids_fill_q;

  // ==========================================================================
  // Scratch records
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_valid_q <= 1'b0;
      scr_data_q  <= {REC_W{1'b0}};
      scr_count_q <= {RECS_W{1'b0}};
    end else if (out_stop_i || out_start_i) begin
      scr_valid_q <= 1'b0;
      scr_data_q  <= {REC_W{1'b0}};
      scr_count_q <= {RECS_W{1'b0}};
    end else begin
      if (srt_scr_ready_i) begin
        scr_valid_q <= 1'b0;
      end

      if (scr_push) begin
        scr_valid_q <= 1'b1;
        scr_data_q  <= in_data;
        scr_count_q <= scr_count_q + RECS_ONE;
      end
    end
  end

  // Base is sampled at the phase start and held to the next one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_base_q <= {OMQ_ADDR_W{1'b0}};
    end else if (out_start_i) begin
      scr_base_q <= out_scr_base_i;
    end
  end

  assign srt_scr_valid_o = scr_valid_q;
  assign srt_scr_data_o  = scr_data_q;
  assign srt_scr_base_o  = scr_base_q;
  assign out_scr_count_o = scr_count_q;

endmodule
