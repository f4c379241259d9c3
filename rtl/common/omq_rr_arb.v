// ============================================================================
// omq_rr_arb.v : round-robin arbiter
// ============================================================================

module omq_rr_arb #(
  parameter N     = 4,
  parameter IDX_W = 2
) (
  input  wire             clk,
  input  wire             rst_n,
  input  wire [    N-1:0] req_i,
  input  wire             advance_i,
  output wire [    N-1:0] grant_o,
  output wire [IDX_W-1:0] grant_idx_o,
  output wire             grant_valid_o
);

  localparam integer LAST_REQ = N - 1;
  localparam [IDX_W-1:0] IDX_LAST = LAST_REQ[IDX_W-1:0];
  localparam [IDX_W-1:0] IDX_ONE = 1;

  reg  [IDX_W-1:0] arb_ptr_q;
  wire [    N-1:0] arb_upper_mask;
  wire [IDX_W-1:0] arb_upper_idx;
  wire             arb_upper_valid;
  wire [IDX_W-1:0] arb_any_idx;
  wire             arb_any_valid;

  // Requests at or above the pointer
  assign arb_upper_mask = {N{1'b1}} << arb_ptr_q;

  omq_prio_enc #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_upper_enc (
    .req_i  (req_i & arb_upper_mask),
    .idx_o  (arb_upper_idx),
    .valid_o(arb_upper_valid)
  );

  omq_prio_enc #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_any_enc (
    .req_i  (req_i),
    .idx_o  (arb_any_idx),
    .valid_o(arb_any_valid)
  );

  assign grant_idx_o   = arb_upper_valid ? arb_upper_idx : arb_any_idx;
  assign grant_valid_o = arb_any_valid;

  // One-hot grant
  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < N; bit_idx = bit_idx + 1) begin : g_grant
      localparam [IDX_W-1:0] BIT_ID = bit_idx;

      assign grant_o[bit_idx] = arb_any_valid && (grant_idx_o == BIT_ID);
    end
  endgenerate

  // Pointer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_ptr_q <= {IDX_W{1'b0}};
    end else if (advance_i && arb_any_valid) begin
      arb_ptr_q <= (grant_idx_o == IDX_LAST) ? {IDX_W{1'b0}} : grant_idx_o + IDX_ONE;
    end
  end

endmodule
