// ============================================================================
// omq_hsh_mul.v : pipelined 64 x 64 multiplier, full product
// ============================================================================

module omq_hsh_mul (
  clk,
  mul_a_i,
  mul_b_i,
  mul_p_o
);

  `include "omq_cfg.vh"

  localparam integer W      = OMQ_HASH_W;
  localparam integer CHUNK  = 16;
  localparam integer CHUNKS = W / CHUNK;
  localparam integer PP_W   = 2 * CHUNK;
  localparam integer P_W    = 2 * W;
  localparam integer SEG_W  = 32;
  localparam integer SEGS   = P_W / SEG_W;

  input  wire           clk;
  input  wire   [W-1:0] mul_a_i;
  input  wire   [W-1:0] mul_b_i;
  output wire [P_W-1:0] mul_p_o;

  // Stage 1: partial products, a chunk i times b chunk j
  reg     [CHUNKS*CHUNKS*PP_W-1:0] mul_pp_s1;

  // Stage 2: sum and carry vectors
  reg     [               P_W-1:0] mul_sum_s2;
  reg     [               P_W-1:0] mul_carry_s2;

  // Stage 3: each 32-bit segment for a carry in of 0 and of 1
  reg     [    SEGS*(SEG_W+1)-1:0] mul_seg0_s3;
  reg     [    SEGS*(SEG_W+1)-1:0] mul_seg1_s3;

  // Stage 4: product
  reg     [               P_W-1:0] mul_p_s4;

  reg     [               P_W-1:0] mul_vec        [0:6];
  reg     [               P_W-1:0] mul_level_sum  [0:3];
  reg     [               P_W-1:0] mul_level_carry[0:3];
  reg     [                SEGS:0] mul_seg_carry;
  reg     [               P_W-1:0] mul_p_d;

  function automatic [PP_W-1:0] mul_pp;
    input integer a_chunk;
    input integer b_chunk;
    begin
      mul_pp = mul_pp_s1[(a_chunk*CHUNKS+b_chunk)*PP_W+:PP_W];
    end
  endfunction

  // Sum bits of a 3:2 compressor, and its carries one place up
  function automatic [P_W-1:0] mul_csa_sum;
    input [P_W-1:0] in_a;
    input [P_W-1:0] in_b;
    input [P_W-1:0] in_c;
    begin
      mul_csa_sum = in_a ^ in_b ^ in_c;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Carries out of the top bit are dropped, the product fits in 128 bits
  function automatic [P_W-1:0] mul_csa_carry;
    input [P_W-1:0] in_a;
    input [P_W-1:0] in_b;
    input [P_W-1:0] in_c;
    begin
      mul_csa_carry = {
        (in_a[P_W-2:0] & in_b[P_W-2:0]) | (in_a[P_W-2:0] & in_c[P_W-2:0]) |
                       (in_b[P_W-2:0] & in_c[P_W-2:0]),
        1'b0
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Partial products
  // ==========================================================================

  genvar i;
  genvar j;
  for (i = 0; i < CHUNKS; i = i + 1) begin : g_row
    for (j = 0; j < CHUNKS; j = j + 1) begin : g_col
      always @(posedge clk) begin
        mul_pp_s1[(i*CHUNKS+j)*PP_W+:PP_W] <= mul_a_i[i*CHUNK+:CHUNK] * mul_b_i[j*CHUNK+:CHUNK];
      end
    end
  end

  // ==========================================================================
  // Carry-save tree
  // ==========================================================================

  // Product (i, j) sits at chunk i + j and covers two chunks, so products
  // whose weights differ by two or more share a vector without overlap.
  // Seven vectors hold all sixteen, and four levels of 3:2 compressors
  // reduce them to two.
  always @(*) begin
    mul_vec[0]         = {mul_pp(3, 3), mul_pp(1, 3), mul_pp(0, 2), mul_pp(0, 0)};
    mul_vec[1]         = {{PP_W{1'b0}}, mul_pp(2, 2), mul_pp(1, 1), {PP_W{1'b0}}};
    mul_vec[2]         = {{PP_W{1'b0}}, mul_pp(3, 1), mul_pp(2, 0), {PP_W{1'b0}}};
    mul_vec[3]         = {{CHUNK{1'b0}}, mul_pp(2, 3), mul_pp(0, 3), mul_pp(0, 1), {CHUNK{1'b0}}};
    mul_vec[4]         = {{CHUNK{1'b0}}, mul_pp(3, 2), mul_pp(1, 2), mul_pp(1, 0), {CHUNK{1'b0}}};
    mul_vec[5]         = {{(P_W - 5 * CHUNK) {1'b0}}, mul_pp(2, 1), {(3 * CHUNK) {1'b0}}};
    mul_vec[6]         = {{(P_W - 5 * CHUNK) {1'b0}}, mul_pp(3, 0), {(3 * CHUNK) {1'b0}}};

    mul_level_sum[0]   = mul_csa_sum(mul_vec[0], mul_vec[1], mul_vec[2]);
    mul_level_carry[0] = mul_csa_carry(mul_vec[0], mul_vec[1], mul_vec[2]);
    mul_level_sum[1]   = mul_csa_sum(mul_vec[3], mul_vec[4], mul_vec[5]);
    mul_level_carry[1] = mul_csa_carry(mul_vec[3], mul_vec[4], mul_vec[5]);
    mul_level_sum[2]   = mul_csa_sum(mul_level_sum[0], mul_level_carry[0], mul_level_sum[1]);
    mul_level_carry[2] = mul_csa_carry(mul_level_sum[0], mul_level_carry[0], mul_level_sum[1]);
    mul_level_sum[3]   = mul_csa_sum(mul_level_sum[2], mul_level_carry[2], mul_level_carry[1]);
    mul_level_carry[3] = mul_csa_carry(mul_level_sum[2], mul_level_carry[2], mul_level_carry[1]);
  end

  always @(posedge clk) begin
    mul_sum_s2   <= mul_csa_sum(mul_level_sum[3], mul_level_carry[3], mul_vec[6]);
    mul_carry_s2 <= mul_csa_carry(mul_level_sum[3], mul_level_carry[3], mul_vec[6]);
  end

  // ==========================================================================
  // Carry-select adder
  // ==========================================================================

  // Segments add in parallel, so no carry chain is longer than 32 bits
  always @(posedge clk) begin : segments
    integer seg;
    for (seg = 0; seg < SEGS; seg = seg + 1) begin
      mul_seg0_s3[seg*(SEG_W+1)+:SEG_W+1] <= {1'b0, mul_sum_s2[seg*SEG_W+:SEG_W]} +
                                             {1'b0, mul_carry_s2[seg*SEG_W+:SEG_W]};
      mul_seg1_s3[seg*(SEG_W+1)+:SEG_W+1] <= {1'b0, mul_sum_s2[seg*SEG_W+:SEG_W]} +
                                             {1'b0, mul_carry_s2[seg*SEG_W+:SEG_W]} +
                                             {{SEG_W{1'b0}}, 1'b1};
    end
  end

  always @(*) begin : carry_select
    integer seg;
    mul_seg_carry[0] = 1'b0;
    for (seg = 0; seg < SEGS; seg = seg + 1) begin
      if (mul_seg_carry[seg]) begin
        mul_p_d[seg*SEG_W+:SEG_W] = mul_seg1_s3[seg*(SEG_W+1)+:SEG_W];
        mul_seg_carry[seg+1]      = mul_seg1_s3[seg*(SEG_W+1)+SEG_W];
      end else begin
        mul_p_d[seg*SEG_W+:SEG_W] = mul_seg0_s3[seg*(SEG_W+1)+:SEG_W];
        mul_seg_carry[seg+1]      = mul_seg0_s3[seg*(SEG_W+1)+SEG_W];
      end
    end
  end

  always @(posedge clk) begin
    mul_p_s4 <= mul_p_d;
  end

  assign mul_p_o = mul_p_s4;

endmodule
