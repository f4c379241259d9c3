// ============================================================================
// omq_flt_buf.v : filter batch buffer and selected beat output
// ============================================================================

module omq_flt_buf #(
  parameter integer PAY_W = 621
) (
  clk,
  rst_n,
  buf_flush_i,
  buf_run_i,
  buf_like_job_i,
  buf_in_valid_i,
  buf_in_last_i,
  buf_in_data_i,
  buf_in_ready_o,
  buf_mask_valid_i,
  buf_mask_i,
  lk_valid_i,
  lk_ready_o,
  lk_true_i,
  lk_null_i,
  buf_out_valid_o,
  buf_out_ready_i,
  buf_out_data_o,
  buf_out_mask_o,
  buf_busy_o
);

  `include "omq_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire buf_flush_i;
  input wire buf_run_i;
  input wire buf_like_job_i;
  input wire buf_in_valid_i;
  input wire buf_in_last_i;
  input wire [PAY_W-1:0] buf_in_data_i;
  output reg buf_in_ready_o;
  input wire buf_mask_valid_i;
  input wire [OMQ_FLT_MASK_W-1:0] buf_mask_i;
  input wire lk_valid_i;
  output wire lk_ready_o;
  input wire [OMQ_LANES-1:0] lk_true_i;
  input wire [OMQ_LANES-1:0] lk_null_i;
  output wire buf_out_valid_o;
  input wire buf_out_ready_i;
  output wire [PAY_W-1:0] buf_out_data_o;
  output wire [OMQ_LANES-1:0] buf_out_mask_o;
  output wire buf_busy_o;

  localparam integer DEPTH = 128;
  localparam integer ADDR_W = 7;
  localparam integer COUNT_W = ADDR_W + 1;
  localparam integer MASK_W = OMQ_FLT_MASK_W;
  localparam integer OUT_W = PAY_W + OMQ_LANES;
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  // Beat store
  reg     [   ADDR_W-1:0] buf_wr_ptr_q;
  reg     [   ADDR_W-1:0] buf_rd_ptr_q;
  reg     [  COUNT_W-1:0] buf_count_q;
  reg     [    DEPTH-1:0] buf_last_q;
  wire    [    PAY_W-1:0] buf_rd_data;

  // Masks of finished batches: a register file behind a two-entry head
  reg     [   ADDR_W-1:0] buf_mask_wr_q;
  reg     [   ADDR_W-1:0] buf_mask_rd_q;
  reg     [  COUNT_W-1:0] buf_mask_count_q;
  reg                     buf_mask_fetch_q;
  reg                     buf_head_valid_q;
  reg     [   MASK_W-1:0] buf_head_q;
  reg                     buf_next_valid_q;
  reg     [   MASK_W-1:0] buf_next_q;
  wire    [   MASK_W-1:0] buf_mask_rd_data;
  wire    [          1:0] buf_head_used;
  wire                    buf_mask_held;
  wire                    buf_mask_pop;
  wire                    buf_mask_fetch;
  wire                    buf_mask_bypass;
  wire                    buf_mask_stored;
  wire                    buf_head_push;
  wire    [   MASK_W-1:0] buf_head_in;

  // LIKE result of the next batch
  reg                     buf_lk_valid_q;
  reg     [OMQ_LANES-1:0] buf_lk_true_q;
  reg     [OMQ_LANES-1:0] buf_lk_null_q;
  wire                    buf_lk_push;

  // Read side
  reg                     buf_in_batch_q;
  reg     [OMQ_LANES-1:0] buf_cur_mask_q;
  reg                     buf_rd_valid_q;
  reg     [OMQ_LANES-1:0] buf_rd_mask_q;
  reg     [OMQ_LANES-1:0] buf_start_mask;
  wire    [OMQ_LANES-1:0] buf_rd_mask_d;
  wire                    buf_batch_ready;
  wire                    buf_out_space;
  wire                    buf_issue;
  wire                    buf_start;
  wire                    buf_write;
  wire    [  COUNT_W-1:0] buf_count_d;
  integer                 lane;

  // Output register and skid entry
  reg                     buf_main_valid_q;
  reg     [    OUT_W-1:0] buf_main_q;
  reg                     buf_skid_valid_q;
  reg     [    OUT_W-1:0] buf_skid_q;
  wire                    buf_pop;
  wire                    buf_main_free;
  wire    [          1:0] buf_held;

  // ==========================================================================
  // Beat store
  // ==========================================================================

  assign buf_write = buf_in_valid_i && !buf_flush_i;

  omq_ram_1r1w #(
    .WIDTH (PAY_W),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
  ) u_ram (
    .clk      (clk),
    .wr_en_i  (buf_write),
    .wr_addr_i(buf_wr_ptr_q),
    .wr_data_i(buf_in_data_i),
    .rd_en_i  (buf_issue),
    .rd_addr_i(buf_rd_ptr_q),
    .rd_data_o(buf_rd_data)
  );

  assign buf_count_d = buf_count_q + {{(COUNT_W - 1) {1'b0}}, buf_write} -
                       {{(COUNT_W - 1) {1'b0}}, buf_issue};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr_q   <= {ADDR_W{1'b0}};
      buf_rd_ptr_q   <= {ADDR_W{1'b0}};
      buf_count_q    <= {COUNT_W{1'b0}};
      buf_last_q     <= {DEPTH{1'b0}};
      buf_in_ready_o <= 1'b0;
    end else if (buf_flush_i) begin
      buf_wr_ptr_q   <= {ADDR_W{1'b0}};
      buf_rd_ptr_q   <= {ADDR_W{1'b0}};
      buf_count_q    <= {COUNT_W{1'b0}};
      buf_in_ready_o <= 1'b1;
    end else begin
      if (buf_write) begin
        buf_wr_ptr_q             <= buf_wr_ptr_q + 1'b1;
        buf_last_q[buf_wr_ptr_q] <= buf_in_last_i;
      end
      if (buf_issue) begin
        buf_rd_ptr_q <= buf_rd_ptr_q + 1'b1;
      end
      buf_count_q    <= buf_count_d;
      buf_in_ready_o <= (buf_count_d < FULL);
    end
  end

  // ==========================================================================
  // Mask queue
  // ==========================================================================

  // The register file has a cycle of read latency, so two masks are kept
  // ahead of it. A read is started while the head registers, counting the
  // read in flight, have room after this cycle's pop, which keeps one batch
  // start a cycle. A mask goes straight to the head registers only when the
  // file is empty and no read is in flight, to keep the order.
  assign buf_mask_held = (buf_mask_count_q != {COUNT_W{1'b0}});
  assign buf_mask_pop = buf_issue && buf_start;
  assign buf_head_used   = {1'b0, buf_head_valid_q} + {1'b0, buf_next_valid_q} +
                           {1'b0, buf_mask_fetch_q} - {1'b0, buf_mask_pop};
  assign buf_mask_fetch = buf_mask_held && (buf_head_used < 2'd2) && !buf_flush_i;
  assign buf_mask_bypass = buf_mask_valid_i && !buf_mask_held && !buf_mask_fetch_q &&
                           (buf_head_used < 2'd2);
  assign buf_mask_stored = buf_mask_valid_i && !buf_mask_bypass && !buf_flush_i;
  assign buf_head_push = buf_mask_fetch_q || buf_mask_bypass;
  assign buf_head_in = buf_mask_fetch_q ? buf_mask_rd_data : buf_mask_i;

  omq_ram_1r1w #(
    .WIDTH    (MASK_W),
    .DEPTH    (DEPTH),
    .ADDR_W   (ADDR_W),
    .FLOP_BITS(0)
  ) u_mask_ram (
    .clk      (clk),
    .wr_en_i  (buf_mask_stored),
    .wr_addr_i(buf_mask_wr_q),
    .wr_data_i(buf_mask_i),
    .rd_en_i  (buf_mask_fetch),
    .rd_addr_i(buf_mask_rd_q),
    .rd_data_o(buf_mask_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_mask_wr_q    <= {ADDR_W{1'b0}};
      buf_mask_rd_q    <= {ADDR_W{1'b0}};
      buf_mask_count_q <= {COUNT_W{1'b0}};
      buf_mask_fetch_q <= 1'b0;
      buf_head_valid_q <= 1'b0;
      buf_next_valid_q <= 1'b0;
    end else if (buf_flush_i) begin
      buf_mask_wr_q    <= {ADDR_W{1'b0}};
      buf_mask_rd_q    <= {ADDR_W{1'b0}};
      buf_mask_count_q <= {COUNT_W{1'b0}};
      buf_mask_fetch_q <= 1'b0;
      buf_head_valid_q <= 1'b0;
      buf_next_valid_q <= 1'b0;
    end else begin
      if (buf_mask_stored) begin
        buf_mask_wr_q <= buf_mask_wr_q + 1'b1;
      end
      if (buf_mask_fetch) begin
        buf_mask_rd_q <= buf_mask_rd_q + 1'b1;
      end
      buf_mask_count_q <= buf_mask_count_q + {{(COUNT_W - 1) {1'b0}}, buf_mask_stored} -
                          {{(COUNT_W - 1) {1'b0}}, buf_mask_fetch};
      buf_mask_fetch_q <= buf_mask_fetch;

      // Head pair
      if (buf_mask_pop) begin
        buf_head_valid_q <= buf_next_valid_q || buf_head_push;
        buf_next_valid_q <= buf_next_valid_q && buf_head_push;
      end else if (buf_head_push) begin
        buf_head_valid_q <= 1'b1;
        buf_next_valid_q <= buf_head_valid_q;
      end
    end
  end

  always @(posedge clk) begin
    if (buf_mask_pop) begin
      buf_head_q <= buf_next_valid_q ? buf_next_q : buf_head_in;
      buf_next_q <= buf_head_in;
    end else if (buf_head_push) begin
      if (buf_head_valid_q) begin
        buf_next_q <= buf_head_in;
      end else begin
        buf_head_q <= buf_head_in;
      end
    end
  end

  // ==========================================================================
  // LIKE results
  // ==========================================================================

  assign lk_ready_o  = buf_run_i && buf_like_job_i && !buf_flush_i &&
                       (!buf_lk_valid_q || buf_mask_pop);
  assign buf_lk_push = lk_valid_i && lk_ready_o;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_lk_valid_q <= 1'b0;
    end else if (buf_flush_i) begin
      buf_lk_valid_q <= 1'b0;
    end else if (buf_lk_push) begin
      buf_lk_valid_q <= 1'b1;
    end else if (buf_mask_pop) begin
      buf_lk_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (buf_lk_push) begin
      buf_lk_true_q <= lk_true_i;
      buf_lk_null_q <= lk_null_i;
    end
  end

  // ==========================================================================
  // Read issue
  // ==========================================================================

  // A batch may start once its mask is queued and, for a LIKE job, its LIKE
  // result is held.
  assign buf_start = !buf_in_batch_q;
  assign buf_batch_ready = buf_head_valid_q && (!buf_like_job_i || buf_lk_valid_q);
  assign buf_pop = buf_main_valid_q && buf_out_ready_i;
  assign buf_held        = {1'b0, buf_main_valid_q} + {1'b0, buf_skid_valid_q} +
                           {1'b0, buf_rd_valid_q} - {1'b0, buf_pop};
  assign buf_out_space = (buf_held <= 2'd1);
  assign buf_issue       = !buf_flush_i && (buf_count_q != {COUNT_W{1'b0}}) &&
                           (buf_in_batch_q || buf_batch_ready) && buf_out_space;

  // Mask of a starting batch
  always @(*) begin
    for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
      if (!buf_like_job_i || (!buf_lk_null_q[lane] && buf_lk_true_q[lane])) begin
        buf_start_mask[lane] = buf_head_q[lane];
      end else if (!buf_lk_null_q[lane]) begin
        buf_start_mask[lane] = buf_head_q[OMQ_LANES+lane];
      end else begin
        buf_start_mask[lane] = buf_head_q[2*OMQ_LANES+lane];
      end
    end
  end

  assign buf_rd_mask_d = buf_start ? buf_start_mask : buf_cur_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_in_batch_q <= 1'b0;
      buf_rd_valid_q <= 1'b0;
    end else if (buf_flush_i) begin
      buf_in_batch_q <= 1'b0;
      buf_rd_valid_q <= 1'b0;
    end else begin
      if (buf_issue) begin
        buf_in_batch_q <= !buf_last_q[buf_rd_ptr_q];
      end
      buf_rd_valid_q <= buf_issue;
    end
  end

  always @(posedge clk) begin
    if (buf_issue) begin
      buf_cur_mask_q <= buf_rd_mask_d;
      buf_rd_mask_q  <= buf_rd_mask_d;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  assign buf_main_free = !buf_main_valid_q || buf_out_ready_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_main_valid_q <= 1'b0;
      buf_skid_valid_q <= 1'b0;
    end else if (buf_flush_i) begin
      buf_main_valid_q <= 1'b0;
      buf_skid_valid_q <= 1'b0;
    end else if (buf_main_free) begin
      buf_main_valid_q <= buf_skid_valid_q || buf_rd_valid_q;
      buf_skid_valid_q <= buf_skid_valid_q && buf_rd_valid_q;
    end else if (buf_rd_valid_q) begin
      buf_skid_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (buf_main_free) begin
      if (buf_skid_valid_q) begin
        buf_main_q <= buf_skid_q;
      end else if (buf_rd_valid_q) begin
        buf_main_q <= {buf_rd_mask_q, buf_rd_data};
      end
    end
    if (buf_rd_valid_q && (buf_skid_valid_q || !buf_main_free)) begin
      buf_skid_q <= {buf_rd_mask_q, buf_rd_data};
    end
  end

  assign buf_out_valid_o = buf_main_valid_q;
  assign buf_out_data_o = buf_main_q[PAY_W-1:0];
  assign buf_out_mask_o = buf_main_q[OUT_W-1:PAY_W];

  assign buf_busy_o = (buf_count_q != {COUNT_W{1'b0}}) || (buf_mask_count_q != {COUNT_W{1'b0}}) ||
                      buf_mask_fetch_q || buf_rd_valid_q || buf_main_valid_q || buf_skid_valid_q ||
                      buf_lk_valid_q;

endmodule
