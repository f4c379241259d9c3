// ============================================================================
// omq_join_bld_high.v : highest-set-bit priority encoder
// ============================================================================

module omq_join_bld_high #(
  parameter N     = 8,
  parameter IDX_W = 3
) (
  input  wire [    N-1:0] req_i,
  output wire [IDX_W-1:0] idx_o
);

  localparam integer LAST         = N - 1;
  localparam [IDX_W-1:0] IDX_LAST = LAST[IDX_W-1:0];

  wire [    N-1:0] req_flip;
  wire [IDX_W-1:0] flip_idx;

  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < N; bit_idx = bit_idx + 1) begin : g_flip
      assign req_flip[bit_idx] = req_i[N-1-bit_idx];
    end
  endgenerate

  /* verilator lint_off PINCONNECTEMPTY */
  // Callers test for any request themselves
  omq_prio_enc #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_enc (
    .req_i  (req_flip),
    .idx_o  (flip_idx),
    .valid_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign idx_o = IDX_LAST - flip_idx;

endmodule
