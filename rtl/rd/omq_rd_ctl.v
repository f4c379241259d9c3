// ============================================================================
// omq_rd_ctl.v : control context bursts and in-order return
// ============================================================================

module omq_rd_ctl (
  clk,
  rst_n,
  rd_flush_i,
  rd_clear_i,
  rd_block_i,
  cmd_ctl_req_valid_i,
  cmd_ctl_req_ready_o,
  cmd_ctl_req_addr_i,
  cmd_ctl_req_bytes_i,
  rd_want_o,
  rd_blk_o,
  rd_off_o,
  rd_len_o,
  rd_last_o,
  rd_apply_i,
  rd_avail_i,
  rd_head_i,
  rd_head_len_i,
  rd_head_last_i,
  rd_pop_o,
  unp_rob_rd_en_i,
  rd_rob_rd_en_o,
  rd_rob_rd_addr_o,
  rd_rob_rd_data_i,
  rd_resp_addr_o,
  rd_resp_i,
  rd_ctl_valid_o,
  rd_ctl_ready_i,
  rd_ctl_data_o,
  rd_ctl_last_o,
  rd_ctl_resp_o,
  rd_idle_o
);

  `include "omq_cfg.vh"
  `include "omq_stream.vh"

  input wire clk;
  input wire rst_n;

  // Phase state
  input wire rd_flush_i;
  input wire rd_clear_i;
  input wire rd_block_i;

  // Requests from omq_cmd
  input wire cmd_ctl_req_valid_i;
  output wire cmd_ctl_req_ready_o;
  /* verilator lint_off UNUSEDSIGNAL */
  // Addresses and lengths are multiples of 32 bytes
  input wire [OMQ_ADDR_W-1:0] cmd_ctl_req_addr_i;
  input wire [OMQ_CTL_BYTES_W-1:0] cmd_ctl_req_bytes_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // Burst split
  output wire rd_want_o;
  output wire [OMQ_BLK_W-1:0] rd_blk_o;
  output wire [OMQ_BURST_BEAT_W-1:0] rd_off_o;
  output wire [OMQ_BURST_BEAT_W-1:0] rd_len_o;
  output wire rd_last_o;
  input wire rd_apply_i;

  // Oldest control tag
  input wire rd_avail_i;
  input wire [OMQ_RD_TAG_W-1:0] rd_head_i;
  input wire [OMQ_BURST_BEAT_W-1:0] rd_head_len_i;
  input wire rd_head_last_i;
  output wire rd_pop_o;

  // Reorder buffer
  input wire unp_rob_rd_en_i;
  output wire rd_rob_rd_en_o;
  output wire [OMQ_ROB_ADDR_W-1:0] rd_rob_rd_addr_o;
  input wire [OMQ_DATA_W-1:0] rd_rob_rd_data_i;
  output wire [OMQ_ROB_ADDR_W-1:0] rd_resp_addr_o;
  input wire [OMQ_RESP_W-1:0] rd_resp_i;

  // Return stream
  output wire rd_ctl_valid_o;
  input wire rd_ctl_ready_i;
  output wire [OMQ_DATA_W-1:0] rd_ctl_data_o;
  output wire rd_ctl_last_o;
  output wire [OMQ_RESP_W-1:0] rd_ctl_resp_o;

  output wire rd_idle_o;

  localparam integer BLK_W = OMQ_ADDR_W - 7;
  localparam integer OUT_W = OMQ_DATA_W + 3;
  localparam integer OUT_DEPTH = 4;
  localparam [2:0] OCC_FULL = 3'd4;

  // --------------------------------------------------------------------------
  // Burst split at 128-byte boundaries
  // --------------------------------------------------------------------------

  reg              rd_busy_q;
  reg  [BLK_W-1:0] rd_blk_q;
  reg  [      1:0] rd_off_q;
  reg  [      6:0] rd_left_q;
  wire [      2:0] rd_room;
  wire [      6:0] rd_beats;
  wire             rd_last;
  wire             rd_accept;

  assign rd_room   = 3'd4 - {1'b0, rd_off_q};
  assign rd_last   = (rd_left_q <= {4'd0, rd_room});
  assign rd_beats  = rd_last ? rd_left_q : {4'd0, rd_room};
  assign rd_accept = cmd_ctl_req_valid_i && cmd_ctl_req_ready_o;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q <= 1'b0;
    end else if (rd_flush_i || rd_clear_i) begin
      rd_busy_q <= 1'b0;
    end else if (rd_accept) begin
      rd_busy_q <= 1'b1;
    end else if (rd_apply_i && rd_last) begin
      rd_busy_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rd_accept) begin
      rd_blk_q  <= cmd_ctl_req_addr_i[OMQ_ADDR_W-1:7];
      rd_off_q  <= cmd_ctl_req_addr_i[6:5];
      rd_left_q <= cmd_ctl_req_bytes_i[11:5];
    end else if (rd_apply_i) begin
      rd_blk_q  <= rd_blk_q + {{(BLK_W - 1) {1'b0}}, 1'b1};
      rd_off_q  <= 2'd0;
      rd_left_q <= rd_left_q - rd_beats;
    end
  end

  assign cmd_ctl_req_ready_o = !rd_busy_q && !rd_block_i && !rd_flush_i;
  assign rd_want_o           = rd_busy_q && !rd_flush_i;
  assign rd_blk_o            = rd_blk_q;
  assign rd_off_o            = rd_off_q;
  assign rd_len_o            = rd_beats[1:0] - 2'd1;
  assign rd_last_o           = rd_last;

  // --------------------------------------------------------------------------
  // Buffer reads of the oldest tag
  // --------------------------------------------------------------------------

  reg  [      1:0] rd_beat_q;
  reg  [      2:0] rd_occ_q;
  reg              rd_p1_valid_q;
  reg              rd_p1_last_q;
  reg  [      7:0] rd_p1_addr_q;
  reg              rd_p2_valid_q;
  reg              rd_p2_last_q;
  reg  [      1:0] rd_p2_resp_q;
  wire             rd_issue;
  wire             rd_tag_end;
  wire             rd_out_valid;
  wire             rd_out_pop;
  wire             rd_drop;
  wire             rd_in_ready;
  wire [OUT_W-1:0] rd_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The level is tracked by the occupancy counter, which also covers reads in flight
  wire [      2:0] rd_out_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_issue   = rd_avail_i && !rd_flush_i && !unp_rob_rd_en_i && (rd_occ_q != OCC_FULL);
  assign rd_tag_end = (rd_beat_q == rd_head_len_i);
  assign rd_drop    = rd_p2_valid_q && rd_flush_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_q     <= 2'd0;
      rd_occ_q      <= 3'd0;
      rd_p1_valid_q <= 1'b0;
      rd_p2_valid_q <= 1'b0;
    end else begin
      if (rd_clear_i) begin
        rd_beat_q <= 2'd0;
      end else if (rd_issue) begin
        rd_beat_q <= rd_tag_end ? 2'd0 : rd_beat_q + 2'd1;
      end
      rd_occ_q      <= rd_occ_q + {2'd0, rd_issue} - {2'd0, rd_out_pop} - {2'd0, rd_drop};
      rd_p1_valid_q <= rd_issue;
      rd_p2_valid_q <= rd_p1_valid_q;
    end
  end

  always @(posedge clk) begin
    rd_p1_last_q <= rd_head_last_i && rd_tag_end;
    rd_p1_addr_q <= {rd_head_i, rd_beat_q};
    rd_p2_last_q <= rd_p1_last_q;
    rd_p2_resp_q <= rd_resp_i;
  end

  assign rd_pop_o         = rd_issue && rd_tag_end;
  assign rd_rob_rd_en_o   = rd_issue;
  assign rd_rob_rd_addr_o = {rd_head_i, rd_beat_q};
  assign rd_resp_addr_o   = rd_p1_addr_q;

  // --------------------------------------------------------------------------
  // Return queue, emptied without handshakes during a flush
  // --------------------------------------------------------------------------

  omq_fifo #(
    .WIDTH  (OUT_W),
    .DEPTH  (OUT_DEPTH),
    .LEVEL_W(3)
  ) u_out_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (rd_p2_valid_q && !rd_flush_i && rd_in_ready),
    .in_ready_o (rd_in_ready),
    .in_data_i  ({rd_rob_rd_data_i, rd_p2_last_q, rd_p2_resp_q}),
    .out_valid_o(rd_out_valid),
    .out_ready_i(rd_ctl_ready_i || rd_flush_i),
    .out_data_o (rd_out_data),
    .level_o    (rd_out_level)
  );

  assign rd_out_pop     = rd_out_valid && (rd_ctl_ready_i || rd_flush_i);
  assign rd_ctl_valid_o = rd_out_valid && !rd_flush_i;
  assign rd_ctl_data_o  = rd_out_data[OUT_W-1-:OMQ_DATA_W];
  assign rd_ctl_last_o  = rd_out_data[2];
  assign rd_ctl_resp_o  = rd_out_data[1:0];
  assign rd_idle_o      = (rd_occ_q == 3'd0);

endmodule
