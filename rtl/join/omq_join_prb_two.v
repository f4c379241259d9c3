// ============================================================================
// omq_join_prb_two.v : first two requesters in rotating order
// ============================================================================

module omq_join_prb_two #(
  parameter N     = 32,
  parameter IDX_W = 5
) (
  req_i,
  ptr_i,
  first_idx_o,
  first_valid_o,
  second_idx_o,
  second_valid_o
);

  input wire [N-1:0] req_i;
  input wire [IDX_W-1:0] ptr_i;
  output wire [IDX_W-1:0] first_idx_o;
  output wire first_valid_o;
  output reg [IDX_W-1:0] second_idx_o;
  output reg second_valid_o;

  // Bit i is set when any bit below i is set, in log depth
  function automatic [N-1:0] below_or;
    input [N-1:0] bits;
    integer         span;
    reg     [N-1:0] acc;
    begin
      acc = bits << 1;
      for (span = 1; span < N; span = span * 2) begin
        acc = acc | (acc << span);
      end
      below_or = acc;
    end
  endfunction

  // The two lowest requesters at or above the pointer and below it are
  // found side by side, so the second pick never waits on the first.
  wire [    N-1:0] two_upper;
  wire [    N-1:0] two_lower;
  wire [IDX_W-1:0] two_upper1_idx;
  wire             two_upper1_valid;
  wire [IDX_W-1:0] two_upper2_idx;
  wire             two_upper2_valid;
  wire [IDX_W-1:0] two_lower1_idx;
  wire             two_lower1_valid;
  wire [IDX_W-1:0] two_lower2_idx;
  wire             two_lower2_valid;

  assign two_upper = req_i & ({N{1'b1}} << ptr_i);
  assign two_lower = req_i & ~({N{1'b1}} << ptr_i);

  omq_prio_enc #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_upper1 (
    .req_i  (two_upper),
    .idx_o  (two_upper1_idx),
    .valid_o(two_upper1_valid)
  );

  omq_prio_enc #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_upper2 (
    .req_i  (two_upper & below_or(two_upper)),
    .idx_o  (two_upper2_idx),
    .valid_o(two_upper2_valid)
  );

  omq_prio_enc #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_lower1 (
    .req_i  (two_lower),
    .idx_o  (two_lower1_idx),
    .valid_o(two_lower1_valid)
  );

  omq_prio_enc #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_lower2 (
    .req_i  (two_lower & below_or(two_lower)),
    .idx_o  (two_lower2_idx),
    .valid_o(two_lower2_valid)
  );

  assign first_idx_o   = two_upper1_valid ? two_upper1_idx : two_lower1_idx;
  assign first_valid_o = two_upper1_valid || two_lower1_valid;

  always @(*) begin
    if (two_upper2_valid) begin
      second_idx_o   = two_upper2_idx;
      second_valid_o = 1'b1;
    end else if (two_upper1_valid) begin
      second_idx_o   = two_lower1_idx;
      second_valid_o = two_lower1_valid;
    end else begin
      second_idx_o   = two_lower2_idx;
      second_valid_o = two_lower2_valid;
    end
  end

endmodule
