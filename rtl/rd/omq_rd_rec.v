// ============================================================================
// omq_rd_rec.v : run contexts and record stream of a merge pass
// ============================================================================

module omq_rd_rec (
  clk,
  rst_n,
  eng_ph_merge_i,
  eng_stop_i,
  cmd_phase_start_i,
  cmd_phase_flush_i,
  srt_ctx_valid_i,
  srt_ctx_ready_o,
  srt_ctx_idx_i,
  srt_ctx_addr_i,
  srt_ctx_bytes_i,
  srt_ctx_last_i,
  srt_ctx_end_i,
  rec_run_load_o,
  rec_run_addr_o,
  rec_run_blocks_o,
  eng_ctx_avail_i,
  eng_ctx_tag_i,
  rec_rob_rd_en_o,
  rec_rob_rd_addr_o,
  eng_rob_rd_data_i,
  rec_ctx_pop_o,
  rec_credit_o,
  rec_done_o,
  rd_rec_valid_o,
  rd_rec_ctx_o,
  rd_rec_data_o,
  rd_rec_last_o,
  srt_rec_pop_i
);

  `include "omq_cfg.vh"

  localparam integer WAYS = OMQ_SRT_WAYS;
  localparam integer WAY_W = OMQ_SRT_WAY_W;
  localparam integer TAG_W = OMQ_RD_TAG_W;
  localparam integer BYTES_W = OMQ_SRT_BYTES_W;
  localparam integer BLOCKS_W = OMQ_SRT_BYTES_W - OMQ_BURST_LOG2;
  localparam integer REC_LOG2 = 5;
  localparam integer RECS_W = OMQ_SRT_BYTES_W - REC_LOG2;
  localparam integer BEAT_W = OMQ_BURST_BEAT_W;
  localparam integer CREDIT_W = $clog2(OMQ_SRT_RD_DEPTH + 1);

  input wire clk;
  input wire rst_n;

  // Phase
  input wire eng_ph_merge_i;
  input wire eng_stop_i;
  input wire cmd_phase_start_i;
  input wire cmd_phase_flush_i;

  // Context port
  input wire srt_ctx_valid_i;
  output wire srt_ctx_ready_o;
  input wire [WAY_W-1:0] srt_ctx_idx_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Runs start on a 128-byte block and hold whole records
  input wire [OMQ_ADDR_W-1:0] srt_ctx_addr_i;
  input wire [BYTES_W-1:0] srt_ctx_bytes_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire srt_ctx_last_i;
  input wire srt_ctx_end_i;

  // Walker loads
  output wire [WAYS-1:0] rec_run_load_o;
  output wire [OMQ_BLK_W-1:0] rec_run_addr_o;
  output wire [BLOCKS_W-1:0] rec_run_blocks_o;

  // Engine side
  input wire [WAYS-1:0] eng_ctx_avail_i;
  input wire [WAYS*TAG_W-1:0] eng_ctx_tag_i;
  output wire rec_rob_rd_en_o;
  output wire [OMQ_ROB_ADDR_W-1:0] rec_rob_rd_addr_o;
  input wire [OMQ_DATA_W-1:0] eng_rob_rd_data_i;
  output wire [WAYS-1:0] rec_ctx_pop_o;
  output wire [WAYS*CREDIT_W-1:0] rec_credit_o;
  output wire rec_done_o;

  // Record stream
  output wire rd_rec_valid_o;
  output wire [WAY_W-1:0] rd_rec_ctx_o;
  output wire [OMQ_SRT_REC_W-1:0] rd_rec_data_o;
  output wire rd_rec_last_o;
  input wire [WAYS-1:0] srt_rec_pop_i;

  localparam [CREDIT_W-1:0] CREDITS = OMQ_SRT_RD_DEPTH[CREDIT_W-1:0];
  localparam [RECS_W-1:0] RECS_ONE = 1;
  localparam [BEAT_W-1:0] BEAT_LAST = {BEAT_W{1'b1}};
  localparam [BEAT_W-1:0] BEAT_ONE = 1;
  localparam [WAYS-1:0] PICK_ONE = 1;

  // Lowest set bit, prefix tree
  function automatic [2*WAYS-1:0] lowest_one;
    input [2*WAYS-1:0] req;
    reg     [2*WAYS-1:0] below;
    integer              span;
    integer              bit_idx;
    begin
      below = {req[2*WAYS-2:0], 1'b0};
      for (span = 1; span < 2 * WAYS; span = span * 2) begin
        for (bit_idx = 2 * WAYS - 1; bit_idx >= span; bit_idx = bit_idx - 1) begin
          below[bit_idx] = below[bit_idx] | below[bit_idx-span];
        end
      end
      lowest_one = req & ~below;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Groups and the context port
  // --------------------------------------------------------------------------

  reg                  rec_run_q;
  reg                  rec_open_q;
  reg                  rec_done_q;
  reg                  rec_ent_valid_q;
  reg  [     WAYS-1:0] rec_ent_sel_q;
  reg  [OMQ_BLK_W-1:0] rec_ent_addr_q;
  reg  [ BLOCKS_W-1:0] rec_ent_blocks_q;
  reg  [   RECS_W-1:0] rec_ent_recs_q;
  wire [     WAYS-1:0] rec_live;
  reg                  rec_ret1_valid_q;
  reg                  rec_ret2_valid_q;
  wire                 rec_take;
  wire                 rec_take_end;
  wire                 rec_take_ctx;
  wire                 rec_group_sent;
  wire [     WAYS-1:0] rec_idx_onehot;

  assign srt_ctx_ready_o = rec_open_q && !cmd_phase_flush_i;
  assign rec_take = srt_ctx_valid_i && rec_open_q && !cmd_phase_flush_i;
  assign rec_take_end = rec_take && srt_ctx_end_i;
  assign rec_take_ctx = rec_take && !srt_ctx_end_i;
  assign rec_idx_onehot = {{(WAYS - 1) {1'b0}}, 1'b1} << srt_ctx_idx_i;

  // Every record of the group has left on the stream
  assign rec_group_sent  = !rec_ent_valid_q && (rec_live == {WAYS{1'b0}}) &&
                           !rec_ret1_valid_q && !rec_ret2_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_run_q       <= 1'b0;
      rec_open_q      <= 1'b0;
      rec_done_q      <= 1'b0;
      rec_ent_valid_q <= 1'b0;
      rec_ent_sel_q   <= {WAYS{1'b0}};
    end else if (cmd_phase_flush_i) begin
      rec_run_q       <= 1'b0;
      rec_open_q      <= 1'b0;
      rec_done_q      <= 1'b0;
      rec_ent_valid_q <= 1'b0;
      rec_ent_sel_q   <= {WAYS{1'b0}};
    end else begin
      rec_done_q      <= rec_take_end;
      rec_ent_valid_q <= rec_take_ctx;
      rec_ent_sel_q   <= rec_take_ctx ? rec_idx_onehot : {WAYS{1'b0}};
      if (cmd_phase_start_i) begin
        rec_run_q  <= eng_ph_merge_i;
        rec_open_q <= eng_ph_merge_i;
      end else if (rec_take_end) begin
        rec_run_q  <= 1'b0;
        rec_open_q <= 1'b0;
      end else if (rec_take_ctx && srt_ctx_last_i) begin
        rec_open_q <= 1'b0;
      end else if (rec_run_q && !rec_open_q && rec_group_sent) begin
        rec_open_q <= 1'b1;
      end
    end
  end

  // Bytes are a multiple of 32 and the address is 128-byte aligned
  always @(posedge clk) begin
    if (rec_take_ctx) begin
      rec_ent_addr_q <= srt_ctx_addr_i[OMQ_ADDR_W-1:OMQ_BURST_LOG2];
      rec_ent_blocks_q <= srt_ctx_bytes_i[BYTES_W-1:OMQ_BURST_LOG2] +
                          {{(BLOCKS_W - 1) {1'b0}}, |srt_ctx_bytes_i[OMQ_BURST_LOG2-1:REC_LOG2]};
      rec_ent_recs_q <= srt_ctx_bytes_i[BYTES_W-1:REC_LOG2];
    end
  end

  assign rec_run_load_o   = rec_ent_sel_q;
  assign rec_run_addr_o   = rec_ent_addr_q;
  assign rec_run_blocks_o = rec_ent_blocks_q;
  assign rec_done_o       = rec_done_q;

  // --------------------------------------------------------------------------
  // Record pick, one buffer beat a cycle
  // --------------------------------------------------------------------------

  reg     [          WAYS-1:0] rec_rr_mask_q;
  wire    [          WAYS-1:0] rec_ready;
  wire    [        2*WAYS-1:0] rec_pick_wide;
  wire    [          WAYS-1:0] rec_pick;
  wire                         rec_issue;
  wire    [        WAYS*2-1:0] rec_beat;
  wire    [          WAYS-1:0] rec_last_rec;
  reg     [OMQ_ROB_ADDR_W-1:0] rec_addr;
  reg     [         WAY_W-1:0] rec_ctx;
  reg                          rec_last;
  integer                      sel;

  // Round robin from the context after the last pick
  assign rec_pick_wide = lowest_one({rec_ready, rec_ready & rec_rr_mask_q});
  assign rec_pick      = rec_pick_wide[WAYS-1:0] | rec_pick_wide[2*WAYS-1:WAYS];
  assign rec_issue     = |rec_ready;

  always @(*) begin
    rec_addr = {OMQ_ROB_ADDR_W{1'b0}};
    rec_ctx  = {WAY_W{1'b0}};
    rec_last = 1'b0;
    for (sel = 0; sel < WAYS; sel = sel + 1) begin
      if (rec_pick[sel]) begin
        rec_addr = rec_addr | {eng_ctx_tag_i[sel*TAG_W+:TAG_W], rec_beat[sel*2+:2]};
        rec_ctx  = rec_ctx | sel[WAY_W-1:0];
        rec_last = rec_last | rec_last_rec[sel];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_rr_mask_q <= {WAYS{1'b1}};
    end else if (rec_issue) begin
      rec_rr_mask_q <= ~((rec_pick << 1) - PICK_ONE);
    end
  end

  // --------------------------------------------------------------------------
  // Per-context state
  // --------------------------------------------------------------------------

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      reg  [  RECS_W-1:0] left_q;
      reg  [  BEAT_W-1:0] beat_q;
      reg  [CREDIT_W-1:0] credit_q;
      reg                 live_q;
      wire                take;
      wire [CREDIT_W-1:0] credit_next;

      assign take = rec_pick[way] && rec_issue;
      assign credit_next = credit_q - {{(CREDIT_W - 1) {1'b0}}, take} +
                           {{(CREDIT_W - 1) {1'b0}}, srt_rec_pop_i[way]};

      // An entry sets a full leaf of credits, so every pop of the group
      // before must arrive ahead of the entry
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q   <= 1'b0;
          beat_q   <= {BEAT_W{1'b0}};
          credit_q <= {CREDIT_W{1'b0}};
        end else if (cmd_phase_flush_i) begin
          live_q   <= 1'b0;
          beat_q   <= {BEAT_W{1'b0}};
          credit_q <= {CREDIT_W{1'b0}};
        end else if (rec_ent_sel_q[way]) begin
          live_q   <= 1'b1;
          beat_q   <= {BEAT_W{1'b0}};
          credit_q <= CREDITS;
        end else begin
          if (take) begin
            live_q <= (left_q != RECS_ONE);
            beat_q <= beat_q + BEAT_ONE;
          end
          credit_q <= credit_next;
        end
      end

      always @(posedge clk) begin
        if (rec_ent_sel_q[way]) begin
          left_q <= rec_ent_recs_q;
        end else if (take) begin
          left_q <= left_q - RECS_ONE;
        end
      end

      assign rec_live[way] = live_q;
      assign rec_ready[way] = live_q && eng_ctx_avail_i[way] && (credit_q != {CREDIT_W{1'b0}}) &&
                              rec_run_q && !eng_stop_i && !cmd_phase_flush_i;
      assign rec_beat[way*2+:2] = beat_q;
      assign rec_credit_o[way*CREDIT_W+:CREDIT_W] = credit_q;
      assign rec_last_rec[way] = (left_q == RECS_ONE);

      // The tag leaves with its last beat or with the last record of the run
      assign rec_ctx_pop_o[way] = take && ((beat_q == BEAT_LAST) || (left_q == RECS_ONE));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Return path, two cycles behind the read
  // --------------------------------------------------------------------------

  reg [WAY_W-1:0] rec_ret1_ctx_q;
  reg             rec_ret1_last_q;
  reg [WAY_W-1:0] rec_ret2_ctx_q;
  reg             rec_ret2_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_ret1_valid_q <= 1'b0;
      rec_ret2_valid_q <= 1'b0;
    end else if (cmd_phase_flush_i) begin
      rec_ret1_valid_q <= 1'b0;
      rec_ret2_valid_q <= 1'b0;
    end else begin
      rec_ret1_valid_q <= rec_issue;
      rec_ret2_valid_q <= rec_ret1_valid_q;
    end
  end

  always @(posedge clk) begin
    rec_ret1_ctx_q  <= rec_ctx;
    rec_ret1_last_q <= rec_last;
    rec_ret2_ctx_q  <= rec_ret1_ctx_q;
    rec_ret2_last_q <= rec_ret1_last_q;
  end

  assign rec_rob_rd_en_o   = rec_issue;
  assign rec_rob_rd_addr_o = rec_addr;
  assign rd_rec_valid_o    = rec_ret2_valid_q && !cmd_phase_flush_i;
  assign rd_rec_ctx_o      = rec_ret2_ctx_q;
  assign rd_rec_data_o     = eng_rob_rd_data_i;
  assign rd_rec_last_o     = rec_ret2_last_q;

endmodule
