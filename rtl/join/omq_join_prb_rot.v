// ============================================================================
// omq_join_prb_rot.v : rotating priority encoder
// ============================================================================

module omq_join_prb_rot #(
  parameter N     = 16,
  parameter IDX_W = 4
) (
  req_i,
  ptr_i,
  idx_o,
  valid_o
);

  input  wire     [N-1:0] req_i;
  input  wire [IDX_W-1:0] ptr_i;
  output wire [IDX_W-1:0] idx_o;
  output wire             valid_o;

  wire [IDX_W-1:0] rot_upper_idx;
  wire             rot_upper_valid;
  wire [IDX_W-1:0] rot_any_idx;

  // Requests at or above the pointer first, then from the bottom
  omq_prio_enc #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_upper (
    .req_i  (req_i & ({N{1'b1}} << ptr_i)),
    .idx_o  (rot_upper_idx),
    .valid_o(rot_upper_valid)
  );

  omq_prio_enc #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_any (
    .req_i  (req_i),
    .idx_o  (rot_any_idx),
    .valid_o(valid_o)
  );

  assign idx_o = rot_upper_valid ? rot_upper_idx : rot_any_idx;

endmodule
