// ============================================================================
// omq_rd_unpack_walk.v : tag and beat walk of one context consumer
// ============================================================================

module omq_rd_unpack_walk (
  clk,
  rst_n,
  clear_i,
  load_i,
  load_reads_i,
  load_skip_i,
  load_open_i,
  load_beat_i,
  avail_i,
  space_i,
  pop_i,
  grant_i,
  req_o,
  evt_o,
  done_o,
  finished_o,
  beat_o
);

  `include "omq_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire clear_i;
  input wire load_i;
  input wire [OMQ_RD_READS_W-1:0] load_reads_i;
  input wire load_skip_i;
  input wire load_open_i;
  input wire [OMQ_BURST_BEAT_W-1:0] load_beat_i;
  input wire avail_i;
  input wire space_i;
  input wire pop_i;
  input wire grant_i;
  output wire req_o;
  output wire evt_o;
  output wire done_o;
  output wire finished_o;
  output wire [OMQ_BURST_BEAT_W-1:0] beat_o;

  localparam [OMQ_RD_READS_W-1:0] READS_ZERO = {OMQ_RD_READS_W{1'b0}};
  localparam [OMQ_RD_READS_W-1:0] READS_ONE = 1;
  localparam [OMQ_RD_READS_W-1:0] READS_TWO = 2;
  localparam [OMQ_BURST_BEAT_W-1:0] BEAT_ZERO = {OMQ_BURST_BEAT_W{1'b0}};
  localparam [OMQ_BURST_BEAT_W-1:0] BEAT_ONE = 1;
  localparam [OMQ_BURST_BEAT_W-1:0] BEAT_LAST = {OMQ_BURST_BEAT_W{1'b1}};

  reg  [  OMQ_RD_READS_W-1:0] walk_reads_q;
  reg                         walk_reads_one_q;
  reg                         walk_reads_zero_q;
  reg                         walk_skip_q;
  reg                         walk_open_q;
  reg  [OMQ_BURST_BEAT_W-1:0] walk_beat_q;
  reg                         walk_head_done_q;

  wire                        walk_more;
  wire                        walk_last_read;
  wire                        walk_skip_now;
  wire                        walk_finished;

  // Requests
  assign walk_more = walk_open_q || !walk_reads_zero_q;
  assign walk_last_read = !walk_open_q && walk_reads_one_q;
  assign walk_finished = !walk_open_q && walk_reads_zero_q && !walk_skip_q;
  assign req_o = walk_more && !walk_head_done_q && avail_i && space_i;

  // A trailing beat that is never read still holds its tag, which is popped
  // as soon as it is shown.
  assign walk_skip_now = !walk_open_q && walk_reads_zero_q && walk_skip_q &&
                         !walk_head_done_q && avail_i;

  assign evt_o = (grant_i && ((walk_beat_q == BEAT_LAST) || walk_last_read)) || walk_skip_now;
  assign done_o = walk_head_done_q || walk_finished;
  assign finished_o = walk_finished;
  assign beat_o = walk_beat_q;

  // Walk state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_reads_q      <= READS_ZERO;
      walk_reads_one_q  <= 1'b0;
      walk_reads_zero_q <= 1'b1;
      walk_skip_q       <= 1'b0;
      walk_open_q       <= 1'b0;
      walk_beat_q       <= BEAT_ZERO;
      walk_head_done_q  <= 1'b0;
    end else if (clear_i) begin
      walk_reads_q      <= READS_ZERO;
      walk_reads_one_q  <= 1'b0;
      walk_reads_zero_q <= 1'b1;
      walk_skip_q       <= 1'b0;
      walk_open_q       <= 1'b0;
      walk_beat_q       <= BEAT_ZERO;
      walk_head_done_q  <= 1'b0;
    end else if (load_i) begin
      walk_reads_q      <= load_reads_i;
      walk_reads_one_q  <= (load_reads_i == READS_ONE);
      walk_reads_zero_q <= (load_reads_i == READS_ZERO);
      walk_skip_q       <= load_skip_i;
      walk_open_q       <= load_open_i;
      walk_beat_q       <= load_beat_i;
      walk_head_done_q  <= 1'b0;
    end else begin
      if (grant_i) begin
        walk_beat_q <= walk_beat_q + BEAT_ONE;
        if (!walk_open_q) begin
          walk_reads_q      <= walk_reads_q - READS_ONE;
          walk_reads_one_q  <= (walk_reads_q == READS_TWO);
          walk_reads_zero_q <= walk_reads_one_q;
        end
        if (walk_last_read && (walk_beat_q != BEAT_LAST)) begin
          walk_skip_q <= 1'b0;
        end
      end
      if (walk_skip_now) begin
        walk_skip_q <= 1'b0;
      end
      if (pop_i) begin
        walk_head_done_q <= 1'b0;
      end else if (evt_o) begin
        walk_head_done_q <= 1'b1;
      end
    end
  end

endmodule
