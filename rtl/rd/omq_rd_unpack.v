// ============================================================================
// omq_rd_unpack.v : read unpacker, batches and string stream
// ============================================================================

module omq_rd_unpack (
  clk,
  rst_n,
  eng_ph_ncols_i,
  eng_ph_types_i,
  eng_ph_rows_i,
  eng_ph_like_i,
  eng_like_col_i,
  cmd_phase_start_i,
  cmd_phase_flush_i,
  eng_ctx_avail_i,
  eng_ctx_tag_i,
  unp_rob_rd_en_o,
  unp_rob_rd_addr_o,
  eng_rob_rd_data_i,
  unp_ctx_pop_o,
  unp_str_valid_o,
  unp_str_col_o,
  unp_str_first_o,
  unp_str_limit_o,
  unp_str_rows_o,
  unp_str_cursor_o,
  unp_str_span_o,
  unp_done_o,
  unp_flush_ack_o,
  rd_bat_valid_o,
  rd_bat_ready_i,
  rd_bat_data_o,
  rd_bat_null_o,
  rd_bat_lanes_o,
  rd_bat_row_o,
  rd_bat_beat_o,
  rd_bat_last_beat_o,
  rd_bat_last_batch_o,
  rd_str_valid_o,
  rd_str_ready_i,
  rd_str_data_o,
  rd_str_byte_o,
  rd_str_end_o,
  rd_str_null_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer DATA_CTX = OMQ_RD_CTX - 1;

  input wire clk;
  input wire rst_n;
  input wire [OMQ_COL_W:0] eng_ph_ncols_i;
  input wire [OMQ_MAX_COLS*8-1:0] eng_ph_types_i;
  input wire [OMQ_ROW_W-1:0] eng_ph_rows_i;
  input wire eng_ph_like_i;
  input wire [OMQ_COL_W-1:0] eng_like_col_i;
  input wire cmd_phase_start_i;
  input wire cmd_phase_flush_i;
  input wire [DATA_CTX-1:0] eng_ctx_avail_i;
  input wire [DATA_CTX*OMQ_RD_TAG_W-1:0] eng_ctx_tag_i;
  output wire unp_rob_rd_en_o;
  output wire [OMQ_ROB_ADDR_W-1:0] unp_rob_rd_addr_o;
  input wire [OMQ_DATA_W-1:0] eng_rob_rd_data_i;
  output wire [DATA_CTX-1:0] unp_ctx_pop_o;
  output wire unp_str_valid_o;
  output wire [OMQ_COL_W-1:0] unp_str_col_o;
  output wire [OMQ_ROW_W-1:0] unp_str_first_o;
  output wire [OMQ_ROW_W-1:0] unp_str_limit_o;
  output wire [OMQ_ROW_W-1:0] unp_str_rows_o;
  output wire [OMQ_ROW_W-1:0] unp_str_cursor_o;
  output wire [OMQ_ROW_W-1:0] unp_str_span_o;
  output wire unp_done_o;
  output wire unp_flush_ack_o;
  output wire rd_bat_valid_o;
  input wire rd_bat_ready_i;
  output wire [OMQ_BATCH_W-1:0] rd_bat_data_o;
  output wire [OMQ_NULL_W-1:0] rd_bat_null_o;
  output wire [OMQ_LANES-1:0] rd_bat_lanes_o;
  output wire [OMQ_ROW_W-1:0] rd_bat_row_o;
  output wire [OMQ_BEAT_IDX_W-1:0] rd_bat_beat_o;
  output wire rd_bat_last_beat_o;
  output wire rd_bat_last_batch_o;
  output wire rd_str_valid_o;
  input wire rd_str_ready_i;
  output wire [OMQ_STR_BYTES*8-1:0] rd_str_data_o;
  output wire [OMQ_STR_BYTES-1:0] rd_str_byte_o;
  output wire [OMQ_STR_BYTES-1:0] rd_str_end_o;
  output wire [OMQ_STR_BYTES-1:0] rd_str_null_o;

  localparam integer BAT_CTX = 2 * OMQ_MAX_COLS;
  // Five beats per values context keep the read port busy on a lone 8-byte
  // column, whose two beats per batch are held four cycles after the read.
  localparam integer VALUES_DEPTH = 5;
  // Four bitmap beats hold a whole 1,024-row block, so a bitmap tag is popped
  // soon after it arrives instead of being held for most of its rows.
  localparam integer BITMAP_DEPTH = 4;
  localparam [4:0] DEST_STR_OFFSETS = 5'd16;
  localparam [4:0] DEST_STR_BITMAP = 5'd17;
  localparam [4:0] DEST_STR_BYTES = 5'd18;
  localparam [4:0] DEST_STR_AHEAD = 5'd19;

  // Configuration
  wire [     OMQ_MAX_COLS*OMQ_BEAT_IDX_W-1:0] cfg_beat;
  wire [         OMQ_MAX_COLS*OMQ_SLOT_W-1:0] cfg_slot;
  wire [       OMQ_MAX_COLS*OMQ_WCLASS_W-1:0] cfg_wclass;
  wire [                    OMQ_MAX_COLS-1:0] cfg_in_batch;
  wire [                OMQ_PLAN_BEATS_W-1:0] cfg_beats;
  wire [                    OMQ_MAX_COLS-1:0] cfg_nullable;
  wire [                    OMQ_MAX_COLS-1:0] cfg_string;
  wire [          OMQ_MAX_COLS*OMQ_SLOTS-1:0] cfg_slot_bytes;
  wire                                        cfg_like;
  wire [                       OMQ_COL_W-1:0] cfg_like_col;
  wire                                        cfg_rows_zero;
  wire [                       OMQ_ROW_W-1:0] cfg_rows;
  wire [                   OMQ_BATCHES_W-1:0] cfg_batches;
  wire [                       OMQ_LANES-1:0] cfg_last_lanes;
  wire [(1<<OMQ_WCLASS_W)*OMQ_RD_READS_W-1:0] cfg_class_reads;
  wire [                  OMQ_RD_READS_W-1:0] cfg_bitmap_reads;
  wire [                  OMQ_RD_READS_W-1:0] cfg_offset_reads;
  wire                                        cfg_offset_skip;

  // Phase
  reg                                         unp_run_q;
  reg                                         unp_like_q;
  reg                                         unp_done_q;
  reg                                         unp_flush_ack_q;
  wire                                        unp_start_work;
  wire                                        unp_finish;
  wire                                        unp_clear;

  // Batch side contexts
  reg  [                      BAT_CTX*31-1:0] walk_load_reads;
  reg  [                         BAT_CTX-1:0] walk_load_skip;
  wire [                         BAT_CTX-1:0] walk_req;
  wire [                         BAT_CTX-1:0] walk_grant;
  wire [                         BAT_CTX-1:0] walk_evt;
  wire [                         BAT_CTX-1:0] walk_done;
  wire [                         BAT_CTX-1:0] walk_finished;
  wire [                       BAT_CTX*2-1:0] walk_beat;
  wire [                         BAT_CTX-1:0] stage_space;
  wire [                         BAT_CTX-1:0] stage_low;
  wire [                         BAT_CTX-1:0] stage_fill;
  wire [                         BAT_CTX-1:0] stage_have_one;
  wire [              BAT_CTX*OMQ_DATA_W-1:0] stage_head0;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bitmap stages are read one entry at a time
  wire [                         BAT_CTX-1:0] stage_have_two;
  wire [              BAT_CTX*OMQ_DATA_W-1:0] stage_head1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                    OMQ_MAX_COLS-1:0] val_take_one;
  wire [                    OMQ_MAX_COLS-1:0] val_take_two;
  wire [                    OMQ_MAX_COLS-1:0] bm_take;
  wire                                        bat_done;
  reg  [                    OMQ_MAX_COLS-1:0] bat_skip;

  // String side
  wire                                        str_off_evt;
  wire                                        str_off_done;
  wire                                        str_bm_evt;
  wire                                        str_bm_done;
  wire                                        str_byte_evt;
  wire                                        str_req;
  wire [                  OMQ_ROB_ADDR_W-1:0] str_addr;
  wire [               OMQ_RD_STR_DEST_W-1:0] str_dest;
  wire                                        str_grant;
  wire [                OMQ_RD_STR_DESTS-1:0] str_fill;
  wire                                        str_done;
  wire [                         BAT_CTX-1:0] str_evt;
  wire [                         BAT_CTX-1:0] str_done_head;
  reg  [                                 7:0] like_onehot;
  reg                                         like_off_avail;
  reg  [                    OMQ_RD_TAG_W-1:0] like_off_tag;
  reg                                         like_off_pop;
  reg                                         like_bm_avail;
  reg  [                    OMQ_RD_TAG_W-1:0] like_bm_tag;
  reg                                         like_bm_pop;
  reg                                         like_byte_avail;
  reg  [                    OMQ_RD_TAG_W-1:0] like_byte_tag;

  // Read port
  reg  [                         BAT_CTX-1:0] arb_order;
  reg  [                         BAT_CTX-1:0] arb_hungry;
  reg  [                         BAT_CTX-1:0] arb_pick;
  reg  [                         BAT_CTX-1:0] arb_seen;
  reg  [                  OMQ_ROB_ADDR_W-1:0] arb_bat_addr;
  reg  [                                 4:0] arb_bat_dest;
  reg                                         arb_str_turn_q;
  wire                                        arb_bat_any;
  wire                                        arb_take_str;
  wire                                        arb_take_bat;
  wire                                        arb_issue;
  wire [                                 4:0] arb_dest;
  reg                                         ret1_valid_q;
  reg  [                                 4:0] ret1_dest_q;
  reg                                         ret2_valid_q;
  reg  [                                 4:0] ret2_dest_q;
  reg  [                         BAT_CTX-1:0] pop_shared;


  omq_rd_unpack_cfg u_cfg (
    .clk               (clk),
    .rst_n             (rst_n),
    .eng_ph_ncols_i    (eng_ph_ncols_i),
    .eng_ph_types_i    (eng_ph_types_i),
    .eng_ph_rows_i     (eng_ph_rows_i),
    .eng_ph_like_i     (eng_ph_like_i),
    .eng_like_col_i    (eng_like_col_i),
    .cfg_beat_o        (cfg_beat),
    .cfg_slot_o        (cfg_slot),
    .cfg_wclass_o      (cfg_wclass),
    .cfg_in_batch_o    (cfg_in_batch),
    .cfg_beats_o       (cfg_beats),
    .cfg_nullable_o    (cfg_nullable),
    .cfg_string_o      (cfg_string),
    .cfg_slot_bytes_o  (cfg_slot_bytes),
    .cfg_like_o        (cfg_like),
    .cfg_like_col_o    (cfg_like_col),
    .cfg_rows_zero_o   (cfg_rows_zero),
    .cfg_rows_o        (cfg_rows),
    .cfg_batches_o     (cfg_batches),
    .cfg_last_lanes_o  (cfg_last_lanes),
    .cfg_class_reads_o (cfg_class_reads),
    .cfg_bitmap_reads_o(cfg_bitmap_reads),
    .cfg_offset_reads_o(cfg_offset_reads),
    .cfg_offset_skip_o (cfg_offset_skip)
  );

  // --------------------------------------------------------------------------
  // Phase control
  // --------------------------------------------------------------------------
  // The row count of a phase that reads nothing is zero
  assign unp_start_work = cmd_phase_start_i && !cfg_rows_zero;
  assign unp_clear      = cmd_phase_flush_i;
  assign unp_finish     = unp_run_q && bat_done && (!unp_like_q || str_done) && (&walk_finished);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unp_run_q       <= 1'b0;
      unp_like_q      <= 1'b0;
      unp_done_q      <= 1'b0;
      unp_flush_ack_q <= 1'b0;
    end else begin
      unp_flush_ack_q <= unp_clear;
      if (unp_clear) begin
        unp_run_q  <= 1'b0;
        unp_like_q <= 1'b0;
        unp_done_q <= 1'b0;
      end else if (cmd_phase_start_i) begin
        unp_run_q  <= unp_start_work;
        unp_like_q <= unp_start_work && cfg_like;
        unp_done_q <= !unp_start_work;
      end else if (unp_finish) begin
        unp_run_q  <= 1'b0;
        unp_like_q <= 1'b0;
        unp_done_q <= 1'b1;
      end else begin
        unp_done_q <= 1'b0;
      end
    end
  end

  // Beats to read per context. The batch side skips the offsets of the
  // streamed column, whose lanes carry zero and whose tags the string side
  // pops alone.
  always @(*) begin : ctx_loop_1
    integer ctx;
    for (ctx = 0; ctx < OMQ_MAX_COLS; ctx = ctx + 1) begin
      bat_skip[ctx] = cfg_like && (cfg_like_col == ctx[2:0]);
      walk_load_reads[ctx*31+:31] = (cfg_in_batch[ctx] && !bat_skip[ctx]) ?
                                    cfg_class_reads[cfg_wclass[ctx*2+:2]*31+:31] : 31'd0;
      walk_load_skip[ctx] = cfg_in_batch[ctx] && cfg_string[ctx] && cfg_offset_skip && !bat_skip[ctx];
      walk_load_reads[(ctx+OMQ_MAX_COLS)*31+:31] = cfg_nullable[ctx] ? cfg_bitmap_reads : 31'd0;
      walk_load_skip[ctx+OMQ_MAX_COLS] = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Contexts of the batch side: values 0 to 7, bitmaps 8 to 15
  // --------------------------------------------------------------------------
  genvar gctx;
  generate
    for (gctx = 0; gctx < BAT_CTX; gctx = gctx + 1) begin : g_ctx
      omq_rd_unpack_walk u_walk (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear_i     (unp_clear),
        .load_i      (unp_start_work),
        .load_reads_i(walk_load_reads[gctx*31+:31]),
        .load_skip_i (walk_load_skip[gctx]),
        .load_open_i (1'b0),
        .load_beat_i (2'd0),
        .avail_i     (eng_ctx_avail_i[gctx]),
        .space_i     (stage_space[gctx]),
        .pop_i       (unp_ctx_pop_o[gctx]),
        .grant_i     (walk_grant[gctx]),
        .req_o       (walk_req[gctx]),
        .evt_o       (walk_evt[gctx]),
        .done_o      (walk_done[gctx]),
        .finished_o  (walk_finished[gctx]),
        .beat_o      (walk_beat[gctx*2+:2])
      );

      if (gctx < OMQ_MAX_COLS) begin : g_values
        omq_rd_unpack_stage #(
          .DEPTH(VALUES_DEPTH),
          .CNT_W(3)
        ) u_stage (
          .clk        (clk),
          .rst_n      (rst_n),
          .clear_i    (unp_clear || unp_start_work),
          .alloc_i    (walk_grant[gctx]),
          .fill_i     (stage_fill[gctx]),
          .fill_data_i(eng_rob_rd_data_i),
          .take_one_i (val_take_one[gctx]),
          .take_two_i (val_take_two[gctx]),
          .space_o    (stage_space[gctx]),
          .low_o      (stage_low[gctx]),
          .have_one_o (stage_have_one[gctx]),
          .have_two_o (stage_have_two[gctx]),
          .head0_o    (stage_head0[gctx*OMQ_DATA_W+:OMQ_DATA_W]),
          .head1_o    (stage_head1[gctx*OMQ_DATA_W+:OMQ_DATA_W])
        );
      end else begin : g_bitmap
        omq_rd_unpack_stage #(
          .DEPTH(BITMAP_DEPTH),
          .CNT_W(3)
        ) u_stage (
          .clk        (clk),
          .rst_n      (rst_n),
          .clear_i    (unp_clear || unp_start_work),
          .alloc_i    (walk_grant[gctx]),
          .fill_i     (stage_fill[gctx]),
          .fill_data_i(eng_rob_rd_data_i),
          .take_one_i (bm_take[gctx-OMQ_MAX_COLS]),
          .take_two_i (1'b0),
          .space_o    (stage_space[gctx]),
          .low_o      (stage_low[gctx]),
          .have_one_o (stage_have_one[gctx]),
          .have_two_o (stage_have_two[gctx]),
          .head0_o    (stage_head0[gctx*OMQ_DATA_W+:OMQ_DATA_W]),
          .head1_o    (stage_head1[gctx*OMQ_DATA_W+:OMQ_DATA_W])
        );
      end

      assign stage_fill[gctx] = ret2_valid_q && (ret2_dest_q == gctx);
    end
  endgenerate

  omq_rd_unpack_bat u_bat (
    .clk                (clk),
    .rst_n              (rst_n),
    .clear_i            (unp_clear),
    .start_i            (unp_start_work),
    .cfg_beat_i         (cfg_beat),
    .cfg_slot_i         (cfg_slot),
    .cfg_wclass_i       (cfg_wclass),
    .cfg_in_batch_i     (cfg_in_batch),
    .cfg_skip_i         (bat_skip),
    .cfg_beats_i        (cfg_beats),
    .cfg_nullable_i     (cfg_nullable),
    .cfg_slot_bytes_i   (cfg_slot_bytes),
    .cfg_batches_i      (cfg_batches),
    .cfg_last_lanes_i   (cfg_last_lanes),
    .val_have_one_i     (stage_have_one[7:0]),
    .val_have_two_i     (stage_have_two[7:0]),
    .val_head0_i        (stage_head0[0+:8*OMQ_DATA_W]),
    .val_head1_i        (stage_head1[0+:8*OMQ_DATA_W]),
    .bm_have_i          (stage_have_one[15:8]),
    .bm_head0_i         (stage_head0[8*OMQ_DATA_W+:8*OMQ_DATA_W]),
    .val_take_one_o     (val_take_one),
    .val_take_two_o     (val_take_two),
    .bm_take_o          (bm_take),
    .bat_done_o         (bat_done),
    .rd_bat_valid_o     (rd_bat_valid_o),
    .rd_bat_ready_i     (rd_bat_ready_i),
    .rd_bat_data_o      (rd_bat_data_o),
    .rd_bat_null_o      (rd_bat_null_o),
    .rd_bat_lanes_o     (rd_bat_lanes_o),
    .rd_bat_row_o       (rd_bat_row_o),
    .rd_bat_beat_o      (rd_bat_beat_o),
    .rd_bat_last_beat_o (rd_bat_last_beat_o),
    .rd_bat_last_batch_o(rd_bat_last_batch_o)
  );

  // --------------------------------------------------------------------------
  // Contexts of the LIKE column
  // --------------------------------------------------------------------------
  always @(*) begin : ctx_loop_2
    integer ctx;
    like_off_avail  = 1'b0;
    like_off_tag    = 6'd0;
    like_off_pop    = 1'b0;
    like_bm_avail   = 1'b0;
    like_bm_tag     = 6'd0;
    like_bm_pop     = 1'b0;
    like_byte_avail = 1'b0;
    like_byte_tag   = 6'd0;
    for (ctx = 0; ctx < OMQ_MAX_COLS; ctx = ctx + 1) begin
      like_onehot[ctx] = unp_like_q && (cfg_like_col == ctx[2:0]);
      if (like_onehot[ctx]) begin
        like_off_avail  = eng_ctx_avail_i[ctx];
        like_off_tag    = eng_ctx_tag_i[ctx*OMQ_RD_TAG_W+:OMQ_RD_TAG_W];
        like_off_pop    = pop_shared[ctx];
        like_bm_avail   = eng_ctx_avail_i[OMQ_MAX_COLS+ctx];
        like_bm_tag     = eng_ctx_tag_i[(OMQ_MAX_COLS+ctx)*OMQ_RD_TAG_W+:OMQ_RD_TAG_W];
        like_bm_pop     = pop_shared[OMQ_MAX_COLS+ctx];
        like_byte_avail = eng_ctx_avail_i[2*OMQ_MAX_COLS+ctx];
        like_byte_tag   = eng_ctx_tag_i[(2*OMQ_MAX_COLS+ctx)*OMQ_RD_TAG_W+:OMQ_RD_TAG_W];
      end
    end
  end

  omq_rd_str u_str (
    .clk               (clk),
    .rst_n             (rst_n),
    .clear_i           (unp_clear || unp_finish),
    .start_i           (unp_start_work && cfg_like),
    .cfg_rows_i        (cfg_rows),
    .cfg_nullable_i    (cfg_nullable[cfg_like_col]),
    .cfg_offset_reads_i(cfg_offset_reads),
    .cfg_bitmap_reads_i(cfg_bitmap_reads),
    .off_avail_i       (like_off_avail),
    .off_tag_i         (like_off_tag),
    .bm_avail_i        (like_bm_avail),
    .bm_tag_i          (like_bm_tag),
    .byte_avail_i      (like_byte_avail),
    .byte_tag_i        (like_byte_tag),
    .off_pop_i         (like_off_pop),
    .bm_pop_i          (like_bm_pop),
    .off_evt_o         (str_off_evt),
    .off_done_o        (str_off_done),
    .bm_evt_o          (str_bm_evt),
    .bm_done_o         (str_bm_done),
    .byte_evt_o        (str_byte_evt),
    .str_req_o         (str_req),
    .str_addr_o        (str_addr),
    .str_dest_o        (str_dest),
    .str_grant_i       (str_grant),
    .fill_i            (str_fill),
    .fill_data_i       (eng_rob_rd_data_i),
    .unp_str_valid_o   (unp_str_valid_o),
    .unp_str_first_o   (unp_str_first_o),
    .unp_str_limit_o   (unp_str_limit_o),
    .unp_str_rows_o    (unp_str_rows_o),
    .unp_str_cursor_o  (unp_str_cursor_o),
    .unp_str_span_o    (unp_str_span_o),
    .str_done_o        (str_done),
    .rd_str_valid_o    (rd_str_valid_o),
    .rd_str_ready_i    (rd_str_ready_i),
    .rd_str_data_o     (rd_str_data_o),
    .rd_str_byte_o     (rd_str_byte_o),
    .rd_str_end_o      (rd_str_end_o),
    .rd_str_null_o     (rd_str_null_o)
  );

  assign unp_str_col_o = cfg_like_col;

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------

  // Contexts with fewer than two staged beats go first, and within each
  // group bitmaps go ahead of values. String reads alternate with batch
  // reads when both wait.
  always @(*) begin : ctx_loop_3
    integer ctx;
    arb_order    = {walk_req[7:0], walk_req[15:8]};
    arb_hungry   = arb_order & {stage_low[7:0], stage_low[15:8]};
    arb_seen     = {BAT_CTX{1'b0}};
    arb_pick     = {BAT_CTX{1'b0}};
    arb_bat_addr = 8'd0;
    arb_bat_dest = 5'd0;
    if (|arb_hungry) begin
      arb_order = arb_hungry;
    end
    for (ctx = 0; ctx < BAT_CTX; ctx = ctx + 1) begin
      if (ctx > 0) begin
        arb_seen[ctx] = arb_seen[ctx-1] || arb_order[ctx-1];
      end
      arb_pick[ctx] = arb_order[ctx] && !arb_seen[ctx];
    end
    for (ctx = 0; ctx < BAT_CTX; ctx = ctx + 1) begin
      if (arb_pick[(ctx+8)%BAT_CTX]) begin
        arb_bat_addr = arb_bat_addr | {eng_ctx_tag_i[ctx*OMQ_RD_TAG_W+:OMQ_RD_TAG_W], walk_beat[ctx*2+:2]};
        arb_bat_dest = arb_bat_dest | ctx[4:0];
      end
    end
  end

  assign arb_bat_any       = |walk_req;
  assign arb_take_str      = !unp_clear && str_req && (!arb_bat_any || arb_str_turn_q);
  assign arb_take_bat      = !unp_clear && arb_bat_any && !arb_take_str;
  assign arb_issue         = arb_take_str || arb_take_bat;
  assign walk_grant        = arb_take_bat ? {arb_pick[7:0], arb_pick[15:8]} : {BAT_CTX{1'b0}};
  assign str_grant         = arb_take_str;
  assign arb_dest          = arb_take_str ? (DEST_STR_OFFSETS + {3'd0, str_dest}) : arb_bat_dest;

  // Read enable, address and pops leave without a register, so that the
  // engine shows the next tag of a context in the cycle after its pop.
  assign unp_rob_rd_en_o   = arb_issue;
  assign unp_rob_rd_addr_o = arb_take_str ? str_addr : arb_bat_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_str_turn_q <= 1'b0;
      ret1_valid_q   <= 1'b0;
      ret1_dest_q    <= 5'd0;
      ret2_valid_q   <= 1'b0;
      ret2_dest_q    <= 5'd0;
    end else if (unp_clear) begin
      arb_str_turn_q <= 1'b0;
      ret1_valid_q   <= 1'b0;
      ret2_valid_q   <= 1'b0;
    end else begin
      if (str_req && arb_bat_any) begin
        arb_str_turn_q <= !arb_take_str;
      end
      ret1_valid_q <= arb_issue;
      ret1_dest_q  <= arb_dest;
      ret2_valid_q <= ret1_valid_q;
      ret2_dest_q  <= ret1_dest_q;
    end
  end

  assign str_fill[0] = ret2_valid_q && (ret2_dest_q == DEST_STR_OFFSETS);
  assign str_fill[1] = ret2_valid_q && (ret2_dest_q == DEST_STR_BITMAP);
  assign str_fill[2] = ret2_valid_q && (ret2_dest_q == DEST_STR_BYTES);
  assign str_fill[3] = ret2_valid_q && (ret2_dest_q == DEST_STR_AHEAD);

  // --------------------------------------------------------------------------
  // Tag release
  // --------------------------------------------------------------------------

  // A values or bitmap tag of the LIKE column is read by both sides and
  // leaves when the later one is done with it
  genvar gpop;
  generate
    for (gpop = 0; gpop < BAT_CTX; gpop = gpop + 1) begin : g_pop
      if (gpop < OMQ_MAX_COLS) begin : g_values
        assign str_evt[gpop]       = like_onehot[gpop] && str_off_evt;
        assign str_done_head[gpop] = !like_onehot[gpop] || str_off_done;
      end else begin : g_bitmap
        assign str_evt[gpop]       = like_onehot[gpop-OMQ_MAX_COLS] && str_bm_evt;
        assign str_done_head[gpop] = !like_onehot[gpop-OMQ_MAX_COLS] || str_bm_done;
      end
    end
  endgenerate

  always @(*) begin : ctx_loop_4
    integer ctx;
    for (ctx = 0; ctx < BAT_CTX; ctx = ctx + 1) begin
      pop_shared[ctx] = !unp_clear && (walk_evt[ctx] || str_evt[ctx]) &&
                        (walk_done[ctx] || walk_evt[ctx]) && (str_done_head[ctx] || str_evt[ctx]);
    end
  end

  genvar gbyte;
  generate
    for (gbyte = 0; gbyte < OMQ_MAX_COLS; gbyte = gbyte + 1) begin : g_byte_pop
      assign unp_ctx_pop_o[2*OMQ_MAX_COLS+gbyte] = !unp_clear && like_onehot[gbyte] && str_byte_evt;
    end
  endgenerate

  assign unp_ctx_pop_o[BAT_CTX-1:0] = pop_shared;
  assign unp_done_o                 = unp_done_q;
  assign unp_flush_ack_o            = unp_flush_ack_q;

endmodule
