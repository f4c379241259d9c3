// ============================================================================
// omq_wr_buf.v : write combining buffer and burst issue
// ============================================================================

module omq_wr_buf (
  clk,
  rst_n,
  buf_hold_valid_i,
  buf_hold_data_i,
  buf_hold_bytes_i,
  buf_hold_final_i,
  buf_hold_urgent_i,
  buf_hold_take_o,
  buf_ld_a_valid_i,
  buf_ld_a_stream_i,
  buf_ld_a_addr_i,
  buf_ld_b_valid_i,
  buf_ld_b_stream_i,
  buf_ld_b_addr_i,
  buf_run_i,
  buf_walk_i,
  buf_keep_i,
  buf_clear_i,
  buf_pending_o,
  buf_busy_o,
  buf_rd_idle_o,
  buf_aq_valid_o,
  buf_aq_ready_i,
  buf_aq_addr_o,
  buf_aq_len_o,
  buf_w_valid_o,
  buf_w_ready_i,
  buf_w_data_o,
  buf_w_strb_o,
  buf_w_last_o,
  buf_rec_push_i,
  buf_rec_data_i,
  buf_scr_valid_i,
  buf_scr_ready_o,
  buf_scr_data_i,
  buf_scr_first_i,
  buf_scr_addr_i,
  buf_snk_valid_i,
  buf_snk_ready_o,
  buf_snk_data_i,
  buf_part_valid_i,
  buf_part_take_o,
  buf_part_stream_i,
  buf_part_block_i,
  buf_part_beat_i,
  buf_part_data_i
);

  `include "omq_cfg.vh"
  `include "omq_stream.vh"

  input wire clk;
  input wire rst_n;

  // Beats from the FILTER packing registers (streams 64 to 80)
  input wire [OMQ_WR_SOURCES-1:0] buf_hold_valid_i;
  input wire [OMQ_WR_SOURCES*OMQ_DATA_W-1:0] buf_hold_data_i;
  input wire [OMQ_WR_SOURCES*OMQ_BEAT_FILL_W-1:0] buf_hold_bytes_i;
  input wire [OMQ_WR_SOURCES-1:0] buf_hold_final_i;
  input wire [OMQ_WR_SOURCES-1:0] buf_hold_urgent_i;
  output wire [OMQ_WR_SOURCES-1:0] buf_hold_take_o;

  // Stream addresses
  input wire buf_ld_a_valid_i;
  input wire [OMQ_WR_STREAM_W-1:0] buf_ld_a_stream_i;
  input wire [OMQ_BLK_W-1:0] buf_ld_a_addr_i;
  input wire buf_ld_b_valid_i;
  input wire [OMQ_WR_STREAM_W-1:0] buf_ld_b_stream_i;
  input wire [OMQ_BLK_W-1:0] buf_ld_b_addr_i;

  // Control
  input wire buf_run_i;
  input wire buf_walk_i;
  input wire buf_keep_i;
  input wire buf_clear_i;
  output wire buf_pending_o;
  output wire buf_busy_o;
  output wire buf_rd_idle_o;

  // Bursts waiting for AW
  output wire buf_aq_valid_o;
  input wire buf_aq_ready_i;
  output wire [OMQ_BLK_W-1:0] buf_aq_addr_o;
  output wire [OMQ_BURST_BEAT_W-1:0] buf_aq_len_o;

  // W beats
  output wire buf_w_valid_o;
  input wire buf_w_ready_i;
  output wire [OMQ_DATA_W-1:0] buf_w_data_o;
  output wire [OMQ_STRB_W-1:0] buf_w_strb_o;
  output wire buf_w_last_o;

  // Completion record data
  input wire buf_rec_push_i;
  input wire [OMQ_DATA_W-1:0] buf_rec_data_i;

  // Scratch records for stream 0, one beat each
  input wire buf_scr_valid_i;
  output wire buf_scr_ready_o;
  input wire [OMQ_DATA_W-1:0] buf_scr_data_i;
  input wire buf_scr_first_i;
  input wire [OMQ_BLK_W-1:0] buf_scr_addr_i;

  // Whole sink beats for the primary stream, past its packing register
  input wire buf_snk_valid_i;
  output wire buf_snk_ready_o;
  input wire [OMQ_DATA_W-1:0] buf_snk_data_i;

  // Partition beats for streams 0 to 63
  input wire buf_part_valid_i;
  output wire buf_part_take_o;
  input wire [OMQ_PART_W-1:0] buf_part_stream_i;
  input wire [OMQ_BLK_W-1:0] buf_part_block_i;
  input wire [OMQ_BURST_BEAT_W-1:0] buf_part_beat_i;
  input wire [OMQ_DATA_W-1:0] buf_part_data_i;

  localparam integer STREAMS = OMQ_WR_STREAMS;
  localparam integer STREAM_W = OMQ_WR_STREAM_W;
  localparam integer SOURCES = OMQ_WR_SOURCES;
  localparam integer SOURCE_W = OMQ_WR_SOURCE_W;
  localparam integer FIRST_SOURCE = OMQ_WR_STREAMS - OMQ_WR_SOURCES;
  localparam integer SPARES = OMQ_WR_SPARES;
  localparam integer SCR_SPARE = STREAMS + SPARES;
  localparam integer SLOTS = SCR_SPARE + 1;
  localparam integer SLOT_W = STREAM_W;
  localparam integer SPARE_STEP = STREAMS - FIRST_SOURCE;
  localparam integer BLOCK_W = OMQ_BLK_W;
  localparam integer COUNT_W = 3;
  localparam integer RAM_DEPTH = SLOTS * OMQ_BURST_BEATS;
  localparam integer RAM_ADDR_W = 9;
  localparam integer QUEUE_DEPTH = 16;
  localparam integer QUEUE_LEVEL_W = 5;
  localparam integer AQ_W = BLOCK_W + 2;
  localparam integer WBUF_DEPTH = 10;
  localparam integer WBUF_LEVEL_W = 4;
  localparam integer WBUF_W = OMQ_DATA_W + OMQ_STRB_W + 1;

  localparam [COUNT_W-1:0] COUNT_LAST = 3'd3;
  localparam [SLOT_W-1:0] SCR_MAIN_SLOT = OMQ_WS_PART0;
  localparam [SLOT_W-1:0] SCR_SPARE_SLOT = SCR_SPARE[SLOT_W-1:0];
  localparam [SLOT_W-1:0] SNK_MAIN_SLOT = OMQ_WS_PRIMARY;
  localparam [SLOT_W-1:0] SNK_SPARE_SLOT = SNK_MAIN_SLOT + SPARE_STEP[SLOT_W-1:0];
  localparam [5:0] BEAT_BYTES = 6'd32;
  localparam integer LOAD_LIMIT = WBUF_DEPTH - OMQ_BURST_BEATS - 1;
  localparam [WBUF_LEVEL_W-1:0] WBUF_LOAD = LOAD_LIMIT[WBUF_LEVEL_W-1:0];

  // ==========================================================================
  // Slot state
  // ==========================================================================

  // A slot is busy from the moment it is queued for issue until the reader
  // takes its first beat. The reader starts a slot only when the W buffer
  // has room for the whole burst and then reads one beat a cycle, so a new
  // beat written behind it never overtakes the read. Queued slots have no
  // AW yet.
  //
  // The byte streams (sources 0 to 8) also have a spare slot, numbered from
  // STREAMS, and fill one slot while the other waits to be read. With one
  // slot, the three cycles from issue to the first read held a stream that
  // fills a beat every two cycles to four beats in eleven cycles. The two
  // slots of a stream are read in the order they filled. Stream 0 carries
  // the scratch records of a sort and has a spare slot of its own, the last
  // one, which it fills one beat a cycle outside the grant path.
  reg  [COUNT_W-1:0] buf_count_q          [0:STREAMS-1];
  reg  [        1:0] buf_len_q            [  0:SLOTS-1];
  reg  [        5:0] buf_bytes_q          [  0:SLOTS-1];
  reg  [BLOCK_W-1:0] buf_addr_q           [0:STREAMS-1];
  reg  [  SLOTS-1:0] buf_slot_busy_q;
  reg  [  SLOTS-1:0] buf_queued_q;
  reg  [ SPARES-1:0] buf_fill_spare_q;
  reg  [ SPARES-1:0] buf_head_spare_q;
  reg                buf_scr_fill_spare_q;
  reg                buf_scr_head_spare_q;
  wire [SOURCES-1:0] fill_busy;
  wire [STREAMS-1:0] stream_queued;

  // Slot being filled, and streams with a slot waiting to be read
  genvar fill_source;
  generate
    for (fill_source = 0; fill_source < SOURCES; fill_source = fill_source + 1) begin : g_fill
      localparam integer MAIN = FIRST_SOURCE + fill_source;
      localparam integer SPARE = STREAMS + fill_source;

      if (fill_source < SPARES) begin : g_pair
        assign fill_busy[fill_source] = buf_fill_spare_q[fill_source] ? buf_slot_busy_q[SPARE] :
                                                                        buf_slot_busy_q[MAIN];
        assign stream_queued[MAIN] = buf_queued_q[MAIN] || buf_queued_q[SPARE];
      end else begin : g_single
        assign fill_busy[fill_source] = buf_slot_busy_q[MAIN];
        assign stream_queued[MAIN]    = buf_queued_q[MAIN];
      end
    end
  endgenerate

  assign stream_queued[0]                = buf_queued_q[SCR_MAIN_SLOT] || buf_queued_q[SCR_SPARE];
  assign stream_queued[FIRST_SOURCE-1:1] = buf_queued_q[FIRST_SOURCE-1:1];

  // Grant of a packed beat, chosen one cycle ahead of its execution. Urgent
  // sources go ahead of the round-robin order. The source being executed is
  // left out of the choice, since its holding register is being emptied.
  reg  [ SOURCES-1:0] buf_sel_q;
  reg  [SOURCE_W-1:0] buf_sel_idx_q;
  reg                 buf_sel_valid_q;
  wire [ SOURCES-1:0] grant_req;
  wire [ SOURCES-1:0] grant_urgent;
  wire [ SOURCES-1:0] rr_grant_onehot;
  wire [SOURCE_W-1:0] rr_grant_idx;
  wire [SOURCE_W-1:0] urgent_grant_idx;
  wire                urgent_grant_any;
  reg  [ SOURCES-1:0] grant_onehot;
  wire [SOURCE_W-1:0] grant_idx;
  wire                grant_valid;

  assign grant_req    = buf_hold_valid_i & ~fill_busy & ~buf_sel_q & {SOURCES{buf_run_i}};
  assign grant_urgent = grant_req & buf_hold_urgent_i;

  omq_rr_arb #(
    .N    (SOURCES),
    .IDX_W(SOURCE_W)
  ) u_grant_arb (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_i        (grant_req),
    .advance_i    (grant_valid && !urgent_grant_any),
    .grant_o      (rr_grant_onehot),
    .grant_idx_o  (rr_grant_idx),
    .grant_valid_o(grant_valid)
  );

  omq_prio_enc #(
    .N    (SOURCES),
    .IDX_W(SOURCE_W)
  ) u_grant_enc (
    .req_i  (grant_urgent),
    .idx_o  (urgent_grant_idx),
    .valid_o(urgent_grant_any)
  );

  assign grant_idx = urgent_grant_any ? urgent_grant_idx : rr_grant_idx;

  always @(*) begin : grant_decode
    integer source;

    for (source = 0; source < SOURCES; source = source + 1) begin
      grant_onehot[source] = urgent_grant_any ? (urgent_grant_idx == source[SOURCE_W-1:0]) :
                                                rr_grant_onehot[source];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_sel_q       <= {SOURCES{1'b0}};
      buf_sel_idx_q   <= {SOURCE_W{1'b0}};
      buf_sel_valid_q <= 1'b0;
    end else if (!buf_run_i || !grant_valid) begin
      buf_sel_q       <= {SOURCES{1'b0}};
      buf_sel_valid_q <= 1'b0;
    end else begin
      buf_sel_q       <= grant_onehot;
      buf_sel_idx_q   <= grant_idx;
      buf_sel_valid_q <= 1'b1;
    end
  end

  // Execution of the chosen grant
  wire exec_valid;

  assign exec_valid = buf_sel_valid_q && buf_run_i;

  // Direct fill of scratch beats and of whole sink beats, one beat a cycle.
  // A direct beat uses the RAM write port only in a cycle without a grant,
  // which never comes while a sink or the scratch port is active. The sink
  // offers a direct beat only while its packing register is empty, so the
  // beat never overtakes one of the grant path.
  wire              scr_fill_busy;
  wire [SLOT_W-1:0] scr_fill_slot;
  wire              scr_take;
  wire              scr_issue;
  wire [SLOT_W-1:0] snk_fill_slot;
  wire              snk_take;
  wire              snk_issue;

  assign scr_fill_busy   = buf_scr_fill_spare_q ? buf_slot_busy_q[SCR_SPARE] :
                                                  buf_slot_busy_q[SCR_MAIN_SLOT];
  assign scr_fill_slot = buf_scr_fill_spare_q ? SCR_SPARE_SLOT : SCR_MAIN_SLOT;
  assign buf_scr_ready_o = buf_run_i && !exec_valid && !scr_fill_busy;
  assign scr_take = buf_scr_valid_i && buf_scr_ready_o;
  assign scr_issue = scr_take && (buf_count_q[OMQ_WS_PART0] == COUNT_LAST);

  assign snk_fill_slot = buf_fill_spare_q[0] ? SNK_SPARE_SLOT : SNK_MAIN_SLOT;
  assign buf_snk_ready_o = buf_run_i && !exec_valid && !scr_take && !fill_busy[0];
  assign snk_take = buf_snk_valid_i && buf_snk_ready_o;
  assign snk_issue = snk_take && (buf_count_q[OMQ_WS_PRIMARY] == COUNT_LAST);

  // Partition beats take the write port last. They never meet scratch
  // records, which come only in sort phases, and yield to a whole sink beat
  // by its valid alone, which keeps the scratch input out of their path. A
  // partition stream has one slot, so a beat 0 waits until the reader has
  // taken the first beat of the stream's previous burst. Stream 0 fills
  // whichever of its two slots the scratch port would fill next, and waits
  // for both, which keeps the pair in step for a later sort job.
  wire              part_busy;
  wire              part_take;
  wire              part_issue;
  wire [SLOT_W-1:0] part_slot;

  assign part_busy  = (buf_part_stream_i == {OMQ_PART_W{1'b0}}) ?
                      (buf_slot_busy_q[SCR_MAIN_SLOT] || buf_slot_busy_q[SCR_SPARE]) :
                      buf_slot_busy_q[{1'b0, buf_part_stream_i}];
  assign part_take  = buf_part_valid_i && buf_run_i && !exec_valid && !buf_snk_valid_i &&
                      !((buf_part_beat_i == 2'd0) && part_busy);
  assign part_issue = part_take && (buf_part_beat_i == COUNT_LAST[1:0]);
  assign part_slot  = (buf_part_stream_i == {OMQ_PART_W{1'b0}}) ? scr_fill_slot :
                                                                  {1'b0, buf_part_stream_i};
  assign buf_part_take_o = part_take;

  reg [   COUNT_W-1:0] grant_count;
  reg [OMQ_DATA_W-1:0] grant_data;
  reg [           5:0] grant_bytes;
  reg                  grant_final;

  always @(*) begin : grant_mux
    integer source;

    grant_count = {COUNT_W{1'b0}};
    grant_data  = {OMQ_DATA_W{1'b0}};
    grant_bytes = 6'd0;
    grant_final = 1'b0;
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (buf_sel_q[source]) begin
        grant_count = grant_count | buf_count_q[FIRST_SOURCE+source];
        grant_data  = grant_data | buf_hold_data_i[source*OMQ_DATA_W+:OMQ_DATA_W];
        grant_bytes = grant_bytes | buf_hold_bytes_i[source*6+:6];
        grant_final = grant_final | buf_hold_final_i[source];
      end
    end
  end

  wire                grant_issue;
  wire [STREAM_W-1:0] grant_stream;
  wire                grant_spare;
  wire [  SLOT_W-1:0] grant_slot;

  assign grant_issue     = exec_valid && (grant_final || (grant_count == COUNT_LAST));
  assign grant_stream    = FIRST_SOURCE[STREAM_W-1:0] + {2'b00, buf_sel_idx_q};
  assign grant_spare     = |(buf_sel_q[SPARES-1:0] & buf_fill_spare_q);
  assign grant_slot      = grant_spare ? grant_stream + SPARE_STEP[SLOT_W-1:0] : grant_stream;
  assign buf_hold_take_o = buf_sel_q & {SOURCES{exec_valid}};

  // Slot picker, one stream at a time. A queued stream whose next beat
  // waits on a busy slot and whose packing register is urgent goes first,
  // because that stream can stall the whole compaction pipeline. Other
  // streams are taken round-robin. AW order follows the picks, and a picked
  // stream has no AW until the reader loads its oldest slot, so an urgent
  // stream may displace it. A slot stays queued until it is loaded, and the
  // picked stream is kept out of the next choice. A flush can leave slots
  // queued for the clear to drop, so no pick is taken in the clear cycle,
  // since it would later load a dropped slot.
  reg                 buf_pick_valid_q;
  reg                 buf_pick_urgent_q;
  reg  [STREAM_W-1:0] buf_pick_stream_q;
  wire [ SOURCES-1:0] pick_urgent;
  wire [SOURCE_W-1:0] urgent_idx;
  wire                urgent_any;
  wire [ STREAMS-1:0] rr_onehot;
  wire [STREAM_W-1:0] rr_idx;
  wire                rr_any;
  wire                pick_en;
  wire                pick_swap;
  wire                rd_load;
  reg  [ STREAMS-1:0] pick_mask;
  wire [ STREAMS-1:0] pick_req;

  always @(*) begin : pick_decode
    integer stream;

    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      pick_mask[stream] = buf_pick_valid_q && (buf_pick_stream_q == stream[STREAM_W-1:0]);
    end
  end

  assign pick_req = stream_queued & ~pick_mask;
  assign pick_urgent = pick_req[STREAMS-1:FIRST_SOURCE] & buf_hold_valid_i & buf_hold_urgent_i &
                       fill_busy;
  assign pick_swap = buf_pick_valid_q && !buf_pick_urgent_q && urgent_any && !rd_load;
  assign pick_en = buf_run_i && (!buf_pick_valid_q || rd_load || pick_swap);

  omq_prio_enc #(
    .N    (SOURCES),
    .IDX_W(SOURCE_W)
  ) u_urgent_enc (
    .req_i  (pick_urgent),
    .idx_o  (urgent_idx),
    .valid_o(urgent_any)
  );

  omq_rr_arb #(
    .N    (STREAMS),
    .IDX_W(STREAM_W)
  ) u_pick_arb (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_i        (pick_req),
    .advance_i    (pick_en && rr_any && !urgent_any),
    .grant_o      (rr_onehot),
    .grant_idx_o  (rr_idx),
    .grant_valid_o(rr_any)
  );

  wire [STREAM_W-1:0] pick_idx;

  assign pick_idx = urgent_any ? (FIRST_SOURCE[STREAM_W-1:0] + {2'b00, urgent_idx}) : rr_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_pick_valid_q  <= 1'b0;
      buf_pick_urgent_q <= 1'b0;
      buf_pick_stream_q <= {STREAM_W{1'b0}};
    end else if (!buf_run_i || buf_clear_i) begin
      buf_pick_valid_q <= 1'b0;
    end else if (pick_en) begin
      buf_pick_valid_q  <= rr_any;
      buf_pick_urgent_q <= urgent_any;
      buf_pick_stream_q <= pick_idx;
    end
  end

  // Slot reader
  reg                     buf_rd_valid_q;
  reg  [      SLOT_W-1:0] buf_rd_slot_q;
  reg  [             1:0] buf_rd_len_q;
  reg  [             5:0] buf_rd_bytes_q;
  reg  [             1:0] buf_rd_beat_q;
  reg  [WBUF_LEVEL_W-1:0] buf_wcredit_q;
  wire                    rd_go;
  wire                    rd_last;
  wire                    aq_in_ready;

  assign rd_go = buf_rd_valid_q;
  assign rd_last = (buf_rd_beat_q == buf_rd_len_q);
  assign rd_load = buf_pick_valid_q && aq_in_ready && (buf_wcredit_q <= WBUF_LOAD) &&
                   (!buf_rd_valid_q || rd_last);

  // Oldest slot of the picked stream
  reg  [SPARES-1:0] pick_pair;
  wire              load_spare;
  wire [SLOT_W-1:0] load_slot;

  always @(*) begin : pair_decode
    integer pair;

    for (pair = 0; pair < SPARES; pair = pair + 1) begin
      pick_pair[pair] = (buf_pick_stream_q - FIRST_SOURCE[STREAM_W-1:0] == pair[STREAM_W-1:0]);
    end
  end

  wire load_scr_spare;

  assign load_spare = |(pick_pair & buf_head_spare_q);
  assign load_scr_spare = (buf_pick_stream_q == OMQ_WS_PART0) && buf_scr_head_spare_q;
  assign load_slot      = load_scr_spare ? SCR_SPARE_SLOT :
                          load_spare ? buf_pick_stream_q + SPARE_STEP[SLOT_W-1:0] :
                                       buf_pick_stream_q;

  // Slot issued by a grant, a direct beat or the walk at the end of a phase
  wire [  SLOTS-1:0] issue_slot;
  wire [  SLOTS-1:0] issue_grant;
  wire [  SLOTS-1:0] issue_direct;
  wire [2*SLOTS-1:0] walk_len;
  wire [ SPARES-1:0] issue_pair;
  wire               issue_scr_pair;

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_issue
      localparam integer STREAM = (slot_index < STREAMS) ? slot_index :
                                  (slot_index == SCR_SPARE) ? 0 : slot_index - SPARE_STEP;
      localparam integer PAIR = STREAM - FIRST_SOURCE;
      localparam [STREAM_W-1:0] STREAM_ID = STREAM[STREAM_W-1:0];

      wire slot_fill;
      wire stream_grant;
      wire stream_direct;
      wire stream_walk;

      assign stream_grant = grant_issue && (grant_stream == STREAM_ID);
      assign stream_direct = ((STREAM_ID == OMQ_WS_PART0) && scr_issue) ||
                             ((STREAM_ID == OMQ_WS_PRIMARY) && snk_issue) ||
                             ((STREAM < OMQ_PARTS) && part_issue &&
                              (buf_part_stream_i == STREAM_ID[OMQ_PART_W-1:0]));
      assign stream_walk = buf_walk_i && (buf_count_q[STREAM] != {COUNT_W{1'b0}}) &&
                           !(buf_keep_i && (STREAM_ID == OMQ_WS_PRIMARY));

      if (slot_index == SCR_SPARE) begin : g_scr_spare
        assign slot_fill      = buf_scr_fill_spare_q;
        assign issue_scr_pair = stream_direct || stream_walk;
      end else if (slot_index == 0) begin : g_scr_main
        assign slot_fill = !buf_scr_fill_spare_q;
      end else if (slot_index >= STREAMS) begin : g_spare
        assign slot_fill        = buf_fill_spare_q[PAIR];
        assign issue_pair[PAIR] = stream_grant || stream_direct || stream_walk;
      end else if ((slot_index >= FIRST_SOURCE) && (PAIR < SPARES)) begin : g_main
        assign slot_fill = !buf_fill_spare_q[PAIR];
      end else begin : g_only
        assign slot_fill = 1'b1;
      end

      assign issue_slot[slot_index] = slot_fill && (stream_grant || stream_direct || stream_walk);
      assign issue_grant[slot_index] = slot_fill && stream_grant;
      assign issue_direct[slot_index] = slot_fill && stream_direct;
      assign walk_len[2*slot_index+:2] = buf_count_q[STREAM][1:0] - 2'd1;
    end
  endgenerate

  // Slot state updates
  always @(posedge clk or negedge rst_n) begin : slot_update
    integer stream;
    integer slot;

    if (!rst_n) begin
      for (stream = 0; stream < STREAMS; stream = stream + 1) begin
        buf_count_q[stream] <= {COUNT_W{1'b0}};
      end
      buf_slot_busy_q      <= {SLOTS{1'b0}};
      buf_queued_q         <= {SLOTS{1'b0}};
      buf_fill_spare_q     <= {SPARES{1'b0}};
      buf_head_spare_q     <= {SPARES{1'b0}};
      buf_scr_fill_spare_q <= 1'b0;
      buf_scr_head_spare_q <= 1'b0;
    end else if (buf_clear_i) begin
      for (stream = 0; stream < STREAMS; stream = stream + 1) begin
        buf_count_q[stream] <= {COUNT_W{1'b0}};
      end
      buf_slot_busy_q      <= {SLOTS{1'b0}};
      buf_queued_q         <= {SLOTS{1'b0}};
      buf_fill_spare_q     <= {SPARES{1'b0}};
      buf_head_spare_q     <= {SPARES{1'b0}};
      buf_scr_fill_spare_q <= 1'b0;
      buf_scr_head_spare_q <= 1'b0;
    end else begin
      for (stream = 0; stream < STREAMS; stream = stream + 1) begin
        if (exec_valid && (grant_stream == stream[STREAM_W-1:0])) begin
          buf_count_q[stream] <= grant_issue ? {COUNT_W{1'b0}} : grant_count + 3'd1;
        end else if (scr_take && (stream[STREAM_W-1:0] == OMQ_WS_PART0)) begin
          buf_count_q[stream] <= scr_issue ? {COUNT_W{1'b0}} : buf_count_q[stream] + 3'd1;
        end else if (snk_take && (stream[STREAM_W-1:0] == OMQ_WS_PRIMARY)) begin
          buf_count_q[stream] <= snk_issue ? {COUNT_W{1'b0}} : buf_count_q[stream] + 3'd1;
        end else if (part_take && (stream < OMQ_PARTS) &&
                     (buf_part_stream_i == stream[OMQ_PART_W-1:0])) begin
          buf_count_q[stream] <= part_issue ? {COUNT_W{1'b0}} : {1'b0, buf_part_beat_i} + 3'd1;
        end else if (buf_walk_i && !(buf_keep_i && (stream[STREAM_W-1:0] == OMQ_WS_PRIMARY))) begin
          buf_count_q[stream] <= {COUNT_W{1'b0}};
        end
      end

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (issue_slot[slot]) begin
          buf_slot_busy_q[slot] <= 1'b1;
          buf_queued_q[slot]    <= 1'b1;
        end else begin
          if (rd_load && (load_slot == slot[SLOT_W-1:0])) begin
            buf_queued_q[slot] <= 1'b0;
          end
          if (rd_go && (buf_rd_beat_q == 2'd0) && (buf_rd_slot_q == slot[SLOT_W-1:0])) begin
            buf_slot_busy_q[slot] <= 1'b0;
          end
        end
      end

      buf_fill_spare_q <= buf_fill_spare_q ^ issue_pair;
      buf_head_spare_q <= buf_head_spare_q ^ (pick_pair & {SPARES{rd_load}});
      buf_scr_fill_spare_q <= buf_scr_fill_spare_q ^ issue_scr_pair;
      buf_scr_head_spare_q <= buf_scr_head_spare_q ^
                              (rd_load && (buf_pick_stream_q == OMQ_WS_PART0));
    end
  end

  always @(posedge clk) begin : slot_issue
    integer slot;

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (issue_grant[slot]) begin
        buf_len_q[slot]   <= grant_count[1:0];
        buf_bytes_q[slot] <= grant_bytes;
      end else if (issue_direct[slot]) begin
        buf_len_q[slot]   <= COUNT_LAST[1:0];
        buf_bytes_q[slot] <= BEAT_BYTES;
      end else if (issue_slot[slot]) begin
        buf_len_q[slot]   <= walk_len[2*slot+:2];
        buf_bytes_q[slot] <= BEAT_BYTES;
      end
    end
  end

  // ==========================================================================
  // Combining RAM
  // ==========================================================================

  reg                  buf_ram_we_q;
  reg [RAM_ADDR_W-1:0] buf_ram_waddr_q;
  reg [OMQ_DATA_W-1:0] buf_ram_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_ram_we_q <= 1'b0;
    end else begin
      buf_ram_we_q <= exec_valid || scr_take || snk_take || part_take;
    end
  end

  // Every grant writes, because a final beat with no bytes is never formed
  always @(posedge clk) begin
    if (exec_valid) begin
      buf_ram_waddr_q <= {grant_slot, grant_count[1:0]};
      buf_ram_wdata_q <= grant_data;
    end else if (scr_take) begin
      buf_ram_waddr_q <= {scr_fill_slot, buf_count_q[OMQ_WS_PART0][1:0]};
      buf_ram_wdata_q <= buf_scr_data_i;
    end else if (snk_take) begin
      buf_ram_waddr_q <= {snk_fill_slot, buf_count_q[OMQ_WS_PRIMARY][1:0]};
      buf_ram_wdata_q <= buf_snk_data_i;
    end else if (part_take) begin
      buf_ram_waddr_q <= {part_slot, buf_part_beat_i};
      buf_ram_wdata_q <= buf_part_data_i;
    end
  end

  wire [OMQ_DATA_W-1:0] ram_rdata;

  omq_ram_1r1w #(
    .WIDTH (OMQ_DATA_W),
    .DEPTH (RAM_DEPTH),
    .ADDR_W(RAM_ADDR_W)
  ) u_comb_ram (
    .clk      (clk),
    .wr_en_i  (buf_ram_we_q),
    .wr_addr_i(buf_ram_waddr_q),
    .wr_data_i(buf_ram_wdata_q),
    .rd_en_i  (rd_go),
    .rd_addr_i({buf_rd_slot_q, buf_rd_beat_q}),
    .rd_data_o(ram_rdata)
  );

  // ==========================================================================
  // Burst issue
  // ==========================================================================

  wire [BLOCK_W-1:0] pick_addr;
  wire [        1:0] pick_len;

  assign pick_addr = buf_addr_q[buf_pick_stream_q];
  assign pick_len  = buf_len_q[load_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd_valid_q <= 1'b0;
      buf_rd_beat_q  <= 2'd0;
    end else begin
      if (rd_load) begin
        buf_rd_valid_q <= 1'b1;
        buf_rd_beat_q  <= 2'd0;
      end else if (rd_go) begin
        buf_rd_valid_q <= !rd_last;
        buf_rd_beat_q  <= buf_rd_beat_q + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_load) begin
      buf_rd_slot_q  <= load_slot;
      buf_rd_len_q   <= pick_len;
      buf_rd_bytes_q <= buf_bytes_q[load_slot];
    end
  end

  // Block address update, one cycle after the load. A stream is loaded
  // again two cycles later at the earliest, since the picked stream is left
  // out of the choice made at its load, so the next load reads the new
  // address.
  reg                buf_inc_valid_q;
  reg [STREAM_W-1:0] buf_inc_stream_q;
  reg [ BLOCK_W-1:0] buf_inc_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_inc_valid_q <= 1'b0;
    end else begin
      buf_inc_valid_q <= rd_load;
    end
  end

  always @(posedge clk) begin
    if (rd_load) begin
      buf_inc_stream_q <= buf_pick_stream_q;
      buf_inc_addr_q   <= pick_addr;
    end
  end

  always @(posedge clk or negedge rst_n) begin : addr_update
    integer stream;

    if (!rst_n) begin
      for (stream = 0; stream < STREAMS; stream = stream + 1) begin
        buf_addr_q[stream] <= {BLOCK_W{1'b0}};
      end
    end else begin
      if (buf_inc_valid_q) begin
        buf_addr_q[buf_inc_stream_q] <= buf_inc_addr_q + {{(BLOCK_W - 1) {1'b0}}, 1'b1};
      end
      if (buf_ld_a_valid_i) begin
        buf_addr_q[buf_ld_a_stream_i] <= buf_ld_a_addr_i;
      end
      if (buf_ld_b_valid_i) begin
        buf_addr_q[buf_ld_b_stream_i] <= buf_ld_b_addr_i;
      end
      if (scr_take && buf_scr_first_i) begin
        buf_addr_q[OMQ_WS_PART0] <= buf_scr_addr_i;
      end
      if (part_take && (buf_part_beat_i == 2'd0)) begin
        buf_addr_q[{1'b0, buf_part_stream_i}] <= buf_part_block_i;
      end
    end
  end

  // Bursts waiting for AW, in reader order
  wire [QUEUE_LEVEL_W-1:0] aq_level;

  omq_fifo #(
    .WIDTH  (AQ_W),
    .DEPTH  (QUEUE_DEPTH),
    .LEVEL_W(QUEUE_LEVEL_W)
  ) u_aw_queue (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (rd_load),
    .in_ready_o (aq_in_ready),
    .in_data_i  ({pick_addr, pick_len}),
    .out_valid_o(buf_aq_valid_o),
    .out_ready_i(buf_aq_ready_i),
    .out_data_o ({buf_aq_addr_o, buf_aq_len_o}),
    .level_o    (aq_level)
  );

  // ==========================================================================
  // W buffer
  // ==========================================================================

  reg                     buf_rd1_valid_q;
  reg  [  OMQ_STRB_W-1:0] buf_rd1_strb_q;
  reg                     buf_rd1_last_q;
  wire                    wbuf_pop;
  wire                    wbuf_valid;
  wire [      WBUF_W-1:0] wbuf_out;
  wire [WBUF_LEVEL_W-1:0] wbuf_level;
  wire                    wbuf_in_ready;
  wire [  OMQ_STRB_W-1:0] last_strb;

  assign last_strb = ~({OMQ_STRB_W{1'b1}} << buf_rd_bytes_q);
  assign wbuf_pop  = wbuf_valid && buf_w_ready_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd1_valid_q <= 1'b0;
      buf_wcredit_q   <= {WBUF_LEVEL_W{1'b0}};
    end else begin
      buf_rd1_valid_q <= rd_go;
      buf_wcredit_q   <= buf_wcredit_q + {3'd0, rd_go || buf_rec_push_i} - {3'd0, wbuf_pop};
    end
  end

  always @(posedge clk) begin
    if (rd_go) begin
      buf_rd1_strb_q <= rd_last ? last_strb : {OMQ_STRB_W{1'b1}};
      buf_rd1_last_q <= rd_last;
    end
  end

  omq_fifo #(
    .WIDTH  (WBUF_W),
    .DEPTH  (WBUF_DEPTH),
    .LEVEL_W(WBUF_LEVEL_W)
  ) u_w_buffer (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid_i(buf_rd1_valid_q || buf_rec_push_i),
    .in_ready_o(wbuf_in_ready),
    .in_data_i  (buf_rec_push_i ? {buf_rec_data_i, {OMQ_STRB_W{1'b1}}, 1'b1} :
                                  {ram_rdata, buf_rd1_strb_q, buf_rd1_last_q}),
    .out_valid_o(wbuf_valid),
    .out_ready_i(buf_w_ready_i),
    .out_data_o(wbuf_out),
    .level_o(wbuf_level)
  );

  assign buf_w_valid_o = wbuf_valid;
  assign {buf_w_data_o, buf_w_strb_o, buf_w_last_o} = wbuf_out;

  // ==========================================================================
  // Status
  // ==========================================================================

  assign buf_pending_o = |buf_queued_q;
  assign buf_busy_o = buf_sel_valid_q || buf_ram_we_q || buf_inc_valid_q;
  assign buf_rd_idle_o = !buf_pick_valid_q && !buf_rd_valid_q && !buf_rd1_valid_q &&
                         (buf_wcredit_q == {WBUF_LEVEL_W{1'b0}});

  // Levels are implied by the credit count
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_signals;
  assign unused_signals = ^{aq_level, wbuf_level, wbuf_in_ready, rr_onehot};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
