// ============================================================================
// omq_cmd_arb.v : ring work detection and priority arbiter
// ============================================================================

module omq_cmd_arb (
  clk,
  rst_n,
  arb_enable_i,
  arb_prio_i,
  arb_log2_i,
  arb_head_i,
  arb_tail_i,
  arb_take_i,
  arb_pending_o,
  arb_work_o,
  arb_grant_valid_o,
  arb_grant_ring_o
);

  `include "omq_cfg.vh"
  `include "omq_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [OMQ_RINGS-1:0] arb_enable_i;
  input wire [OMQ_RINGS*OMQ_PRIO_W-1:0] arb_prio_i;
  input wire [OMQ_RINGS*OMQ_SIZE_LOG2_W-1:0] arb_log2_i;
  input wire [OMQ_RINGS*OMQ_RING_IDX_W-1:0] arb_head_i;
  input wire [OMQ_RINGS*OMQ_RING_IDX_W-1:0] arb_tail_i;
  input wire arb_take_i;
  output wire arb_pending_o;
  output wire arb_work_o;
  output wire arb_grant_valid_o;
  output wire [OMQ_RING_W-1:0] arb_grant_ring_o;

  localparam integer PRIO_W = OMQ_PRIO_W;
  localparam integer LOG2_W = OMQ_SIZE_LOG2_W;
  localparam integer LAST_RING = OMQ_RINGS - 1;
  localparam [OMQ_RING_W-1:0] RING_LAST = LAST_RING[OMQ_RING_W-1:0];

  // ==========================================================================
  // Stage 1: rings holding work
  // ==========================================================================

  reg  [OMQ_RINGS-1:0] arb_work_q;
  wire [OMQ_RINGS-1:0] arb_work_now;

  genvar ring;
  generate
    for (ring = 0; ring < OMQ_RINGS; ring = ring + 1) begin : g_work
      wire [OMQ_RING_IDX_W-1:0] work_mask;
      wire [OMQ_RING_IDX_W-1:0] work_diff;

      // LOG2 = 0 gives an empty mask, so the ring never holds work
      assign work_mask = ~({OMQ_RING_IDX_W{1'b1}} << arb_log2_i[ring*LOG2_W+:LOG2_W]);
      assign work_diff = (arb_head_i[ring*OMQ_RING_IDX_W+:OMQ_RING_IDX_W] ^
                          arb_tail_i[ring*OMQ_RING_IDX_W+:OMQ_RING_IDX_W]) & work_mask;

      assign arb_work_now[ring] = arb_enable_i[ring] && (|work_diff);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arb_work_q[ring] <= 1'b0;
        end else begin
          arb_work_q[ring] <= arb_work_now[ring];
        end
      end
    end
  endgenerate

  assign arb_pending_o = |arb_work_q;
  assign arb_work_o    = |arb_work_now;

  // ==========================================================================
  // Stage 2: rings at the highest priority
  // ==========================================================================

  reg     [OMQ_RINGS-1:0] arb_top_q;
  reg     [OMQ_RINGS-1:0] arb_top;
  integer                 mine;
  integer                 other;

  always @(*) begin
    arb_top = arb_work_q;
    for (mine = 0; mine < OMQ_RINGS; mine = mine + 1) begin
      for (other = 0; other < OMQ_RINGS; other = other + 1) begin
        if (arb_work_q[other] &&
            (arb_prio_i[other*PRIO_W+:PRIO_W] > arb_prio_i[mine*PRIO_W+:PRIO_W])) begin
          arb_top[mine] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_top_q <= {OMQ_RINGS{1'b0}};
    end else begin
      arb_top_q <= arb_top;
    end
  end

  // ==========================================================================
  // Stage 3: round-robin after the ring that last ran
  // ==========================================================================

  reg     [OMQ_RING_W-1:0] arb_last_q;
  reg     [OMQ_RING_W-1:0] arb_grant_q;
  reg                      arb_grant_valid_q;
  reg     [OMQ_RING_W-1:0] arb_pick;
  reg                      arb_pick_valid;
  reg     [OMQ_RING_W-1:0] arb_cand;
  integer                  step;

  always @(*) begin
    arb_pick       = {OMQ_RING_W{1'b0}};
    arb_pick_valid = 1'b0;
    arb_cand       = {OMQ_RING_W{1'b0}};
    for (step = OMQ_RINGS; step >= 1; step = step - 1) begin
      arb_cand = arb_last_q + step[OMQ_RING_W-1:0];
      if (arb_top_q[arb_cand]) begin
        arb_pick       = arb_cand;
        arb_pick_valid = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last_q        <= RING_LAST;
      arb_grant_q       <= {OMQ_RING_W{1'b0}};
      arb_grant_valid_q <= 1'b0;
    end else begin
      arb_grant_q       <= arb_pick;
      arb_grant_valid_q <= arb_pick_valid;
      if (arb_take_i) begin
        arb_last_q <= arb_grant_q;
      end
    end
  end

  assign arb_grant_valid_o = arb_grant_valid_q;
  assign arb_grant_ring_o  = arb_grant_q;

endmodule
