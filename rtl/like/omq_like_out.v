// ============================================================================
// omq_like_out.v : LIKE verdict compaction, batches and leaf stream
// ============================================================================

module omq_like_out (
  clk,
  rst_n,
  out_flush_i,
  out_load_i,
  out_rows_i,
  out_valid_i,
  out_true_i,
  out_null_i,
  out_end_i,
  out_level_o,
  out_last_o,
  lk_valid_o,
  lk_ready_i,
  lk_true_o,
  lk_null_o
);

  `include "omq_cfg.vh"

  localparam integer SLOTS = OMQ_STR_BYTES;
  localparam integer LANES = OMQ_LANES;
  localparam integer ENDS = 4;
  localparam integer COUNT_W = 3;
  localparam integer SPAN = LANES + ENDS;
  localparam integer TOTAL_W = 4;
  localparam integer DEPTH = 32;
  localparam integer PTR_W = 5;
  localparam integer LEVEL_W = 6;
  localparam integer ENTRY_W = 2 * LANES + 1;
  localparam integer LAST_BIT = 2 * LANES;

  localparam [TOTAL_W-1:0] FULL_BATCH = LANES[TOTAL_W-1:0];
  localparam [4:0] ENDS_MAX = ENDS[4:0];

  input wire clk;
  input wire rst_n;
  input wire out_flush_i;
  input wire out_load_i;
  input wire [OMQ_ROW_W-1:0] out_rows_i;
  input wire out_valid_i;
  input wire [SLOTS-1:0] out_true_i;
  input wire [SLOTS-1:0] out_null_i;
  input wire [SLOTS-1:0] out_end_i;
  output wire [LEVEL_W-1:0] out_level_o;
  output wire out_last_o;
  output wire lk_valid_o;
  input wire lk_ready_i;
  output wire [LANES-1:0] lk_true_o;
  output wire [LANES-1:0] lk_null_o;

  // P1
  reg     [  COUNT_W-1:0] p1_count;
  reg     [     ENDS-1:0] p1_true;
  reg     [     ENDS-1:0] p1_null;
  reg     [          4:0] p1_prefix;
  reg                     p1_valid_q;
  reg     [  COUNT_W-1:0] p1_count_q;
  reg     [     ENDS-1:0] p1_true_q;
  reg     [     ENDS-1:0] p1_null_q;
  integer                 slot;

  // P2
  reg     [    LANES-1:0] p2_true_q;
  reg     [    LANES-1:0] p2_null_q;
  reg     [  COUNT_W-1:0] p2_held_q;
  reg                     p2_close_q;
  reg     [OMQ_ROW_W-1:0] p2_rows_q;
  reg     [     SPAN-1:0] p2_span_true;
  reg     [     SPAN-1:0] p2_span_null;
  wire    [  TOTAL_W-1:0] p2_total;
  wire                    p2_final;
  wire                    p2_full;
  reg                     p2_push;
  reg     [  ENTRY_W-1:0] p2_entry;
  integer                 lane;
  integer                 pick;

  // FIFO
  reg     [  ENTRY_W-1:0] fifo_mem_q   [0:DEPTH-1];
  reg     [    PTR_W-1:0] fifo_wr_q;
  reg     [    PTR_W-1:0] fifo_rd_q;
  reg     [  LEVEL_W-1:0] fifo_level_q;
  wire    [  ENTRY_W-1:0] fifo_head;
  wire                    fifo_pop;

  // ==========================================================================
  // P1: verdict compaction
  // ==========================================================================

  // The string stream ends at most four rows a transfer, so only four
  // outputs are built
  always @(*) begin
    p1_true   = {ENDS{1'b0}};
    p1_null   = {ENDS{1'b0}};
    p1_prefix = 5'd0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (out_end_i[slot] && (p1_prefix < ENDS_MAX)) begin
        p1_true[p1_prefix[1:0]] = out_true_i[slot];
        p1_null[p1_prefix[1:0]] = out_null_i[slot];
      end
      p1_prefix = p1_prefix + {4'd0, out_end_i[slot]};
    end
    p1_count = (p1_prefix > ENDS_MAX) ? ENDS[COUNT_W-1:0] : p1_prefix[COUNT_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= out_valid_i && !out_flush_i;
    end
  end

  always @(posedge clk) begin
    p1_count_q <= p1_count;
    p1_true_q  <= p1_true;
    p1_null_q  <= p1_null;
  end

  // ==========================================================================
  // P2: batch assembly
  // ==========================================================================

  assign p2_total = {1'b0, p2_held_q} + {1'b0, p1_count_q};
  assign p2_full = p1_valid_q && (p2_total >= FULL_BATCH);
  assign p2_final = p1_valid_q && (p1_count_q != {COUNT_W{1'b0}}) &&
                    (p2_rows_q == {{(OMQ_ROW_W - COUNT_W) {1'b0}}, p1_count_q});

  // New verdicts land after the rows held
  always @(*) begin
    p2_span_true = {{ENDS{1'b0}}, p2_true_q};
    p2_span_null = {{ENDS{1'b0}}, p2_null_q};
    for (lane = 0; lane < SPAN; lane = lane + 1) begin
      for (pick = 0; pick < ENDS; pick = pick + 1) begin
        if ((pick < {29'd0, p1_count_q}) && (lane == {29'd0, p2_held_q} + pick)) begin
          p2_span_true[lane] = p1_true_q[pick];
          p2_span_null[lane] = p1_null_q[pick];
        end
      end
    end
  end

  // A batch closed by the last row while rows are left over goes out in the
  // next cycle, which no row can use
  always @(*) begin
    p2_push  = 1'b0;
    p2_entry = {1'b1, p2_null_q, p2_true_q};
    if (p2_close_q) begin
      p2_push = 1'b1;
    end else if (p2_full) begin
      p2_push = 1'b1;
      p2_entry = {
        p2_final && (p2_total == FULL_BATCH), p2_span_null[LANES-1:0], p2_span_true[LANES-1:0]
      };
    end else if (p2_final) begin
      p2_push  = 1'b1;
      p2_entry = {1'b1, p2_span_null[LANES-1:0], p2_span_true[LANES-1:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_true_q  <= {LANES{1'b0}};
      p2_null_q  <= {LANES{1'b0}};
      p2_held_q  <= {COUNT_W{1'b0}};
      p2_close_q <= 1'b0;
      p2_rows_q  <= {OMQ_ROW_W{1'b0}};
    end else if (out_flush_i) begin
      p2_true_q  <= {LANES{1'b0}};
      p2_null_q  <= {LANES{1'b0}};
      p2_held_q  <= {COUNT_W{1'b0}};
      p2_close_q <= 1'b0;
      p2_rows_q  <= {OMQ_ROW_W{1'b0}};
    end else if (out_load_i) begin
      p2_true_q  <= {LANES{1'b0}};
      p2_null_q  <= {LANES{1'b0}};
      p2_held_q  <= {COUNT_W{1'b0}};
      p2_close_q <= 1'b0;
      p2_rows_q  <= out_rows_i;
    end else if (p2_close_q) begin
      p2_true_q  <= {LANES{1'b0}};
      p2_null_q  <= {LANES{1'b0}};
      p2_held_q  <= {COUNT_W{1'b0}};
      p2_close_q <= 1'b0;
    end else if (p1_valid_q) begin
      p2_rows_q <= p2_rows_q - {{(OMQ_ROW_W - COUNT_W) {1'b0}}, p1_count_q};
      if (p2_full) begin
        p2_true_q  <= {{(LANES - ENDS) {1'b0}}, p2_span_true[SPAN-1:LANES]};
        p2_null_q  <= {{(LANES - ENDS) {1'b0}}, p2_span_null[SPAN-1:LANES]};
        p2_held_q  <= p2_total[COUNT_W-1:0];
        p2_close_q <= p2_final && (p2_total != FULL_BATCH);
      end else if (p2_final) begin
        p2_true_q <= {LANES{1'b0}};
        p2_null_q <= {LANES{1'b0}};
        p2_held_q <= {COUNT_W{1'b0}};
      end else begin
        p2_true_q <= p2_span_true[LANES-1:0];
        p2_null_q <= p2_span_null[LANES-1:0];
        p2_held_q <= p2_total[COUNT_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Verdict FIFO
  // ==========================================================================

  assign fifo_head = fifo_mem_q[fifo_rd_q];
  assign fifo_pop  = lk_valid_o && lk_ready_i;

  always @(posedge clk) begin
    if (p2_push) begin
      fifo_mem_q[fifo_wr_q] <= p2_entry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q    <= {PTR_W{1'b0}};
      fifo_rd_q    <= {PTR_W{1'b0}};
      fifo_level_q <= {LEVEL_W{1'b0}};
    end else if (out_flush_i) begin
      fifo_wr_q    <= {PTR_W{1'b0}};
      fifo_rd_q    <= {PTR_W{1'b0}};
      fifo_level_q <= {LEVEL_W{1'b0}};
    end else begin
      if (p2_push) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
      fifo_level_q <= fifo_level_q + {{(LEVEL_W - 1) {1'b0}}, p2_push} -
                      {{(LEVEL_W - 1) {1'b0}}, fifo_pop};
    end
  end

  assign out_level_o = fifo_level_q;
  assign out_last_o  = fifo_pop && fifo_head[LAST_BIT];
  assign lk_valid_o  = (fifo_level_q != {LEVEL_W{1'b0}}) && !out_flush_i;
  assign lk_true_o   = fifo_head[LANES-1:0];
  assign lk_null_o   = fifo_head[2*LANES-1:LANES];

endmodule
