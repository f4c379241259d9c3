// ============================================================================
// omq_join_prb_pick.v : rotating pick of two contexts
// ============================================================================

module omq_join_prb_pick (
  clk,
  rst_n,
  req_i,
  take_i,
  first_idx_o,
  first_valid_o,
  second_idx_o,
  second_valid_o
);

  `include "omq_cfg.vh"

  localparam integer N = OMQ_PROBE_CTX;
  localparam integer IDX_W = OMQ_PROBE_CTX_W;
  localparam integer HALF = N / 2;
  localparam integer HALF_W = IDX_W - 1;

  input  wire             clk;
  input  wire             rst_n;
  input  wire     [N-1:0] req_i;
  input  wire       [1:0] take_i;
  output wire [IDX_W-1:0] first_idx_o;
  output wire             first_valid_o;
  output wire [IDX_W-1:0] second_idx_o;
  output wire             second_valid_o;

  // Even contexts and odd contexts are picked apart, each with its own
  // rotation, so that two picks never wait on each other.
  reg  [HALF_W-1:0] pick_even_ptr_q;
  reg  [HALF_W-1:0] pick_odd_ptr_q;
  wire [  HALF-1:0] pick_even_req;
  wire [  HALF-1:0] pick_odd_req;
  wire [HALF_W-1:0] pick_even_idx;
  wire              pick_even_valid;
  wire [HALF_W-1:0] pick_odd_idx;
  wire              pick_odd_valid;

  genvar i;
  generate
    for (i = 0; i < HALF; i = i + 1) begin : g_split
      assign pick_even_req[i] = req_i[2*i];
      assign pick_odd_req[i]  = req_i[2*i+1];
    end
  endgenerate

  omq_join_prb_rot #(
    .N    (HALF),
    .IDX_W(HALF_W)
  ) u_even (
    .req_i  (pick_even_req),
    .ptr_i  (pick_even_ptr_q),
    .idx_o  (pick_even_idx),
    .valid_o(pick_even_valid)
  );

  omq_join_prb_rot #(
    .N    (HALF),
    .IDX_W(HALF_W)
  ) u_odd (
    .req_i  (pick_odd_req),
    .ptr_i  (pick_odd_ptr_q),
    .idx_o  (pick_odd_idx),
    .valid_o(pick_odd_valid)
  );

  assign first_idx_o    = pick_even_valid ? {pick_even_idx, 1'b0} : {pick_odd_idx, 1'b1};
  assign first_valid_o  = pick_even_valid || pick_odd_valid;
  assign second_idx_o   = {pick_odd_idx, 1'b1};
  assign second_valid_o = pick_even_valid && pick_odd_valid;

  // Rotation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_even_ptr_q <= {HALF_W{1'b0}};
      pick_odd_ptr_q  <= {HALF_W{1'b0}};
    end else begin
      if (take_i[0] && pick_even_valid) begin
        pick_even_ptr_q <= pick_even_idx + 1'b1;
      end
      if ((take_i[0] && !pick_even_valid) || take_i[1]) begin
        pick_odd_ptr_q <= pick_odd_idx + 1'b1;
      end
    end
  end

endmodule
