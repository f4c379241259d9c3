// ============================================================================
// omq_like_pipe.v : LIKE transfer pipeline, input register to S5
// ============================================================================

module omq_like_pipe (
  clk,
  rst_n,
  pipe_flush_i,
  pipe_ilike_i,
  pipe_take_i,
  rd_str_data_i,
  rd_str_byte_i,
  rd_str_end_i,
  rd_str_null_i,
  pipe_lit_i,
  pipe_any_i,
  pipe_loop_i,
  pipe_start_i,
  pipe_valid_o,
  pipe_prod_o,
  pipe_fresh_o,
  pipe_verdict_o,
  pipe_end_o,
  pipe_null_o,
  pipe_first_o
);

  `include "omq_cfg.vh"

  localparam integer SLOTS = OMQ_STR_BYTES;
  localparam integer ELEMS = OMQ_MAX_PATTERN;
  localparam integer STATES = ELEMS + 1;
  localparam integer GROUP = 4;
  localparam integer GROUP_W = GROUP * 8;
  localparam integer MATCH_W = GROUP * ELEMS;
  localparam integer BAND = SLOTS;
  localparam integer PROD_W = STATES * (BAND + 1);

  input wire clk;
  input wire rst_n;
  input wire pipe_flush_i;
  input wire pipe_ilike_i;
  input wire pipe_take_i;
  input wire [SLOTS*8-1:0] rd_str_data_i;
  input wire [SLOTS-1:0] rd_str_byte_i;
  input wire [SLOTS-1:0] rd_str_end_i;
  input wire [SLOTS-1:0] rd_str_null_i;
  input wire [ELEMS*8-1:0] pipe_lit_i;
  input wire [ELEMS-1:0] pipe_any_i;
  input wire [STATES-1:0] pipe_loop_i;
  input wire [STATES-1:0] pipe_start_i;
  output wire pipe_valid_o;
  output wire [PROD_W-1:0] pipe_prod_o;
  output wire [STATES-1:0] pipe_fresh_o;
  output wire [SLOTS-1:0] pipe_verdict_o;
  output wire [SLOTS-1:0] pipe_end_o;
  output wire [SLOTS-1:0] pipe_null_o;
  output wire [SLOTS-1:0] pipe_first_o;

  // Input register
  reg                              in_valid_q;
  reg     [           SLOTS*8-1:0] in_data_q;
  reg     [             SLOTS-1:0] in_byte_q;
  reg     [             SLOTS-1:0] in_end_q;
  reg     [             SLOTS-1:0] in_null_q;

  // S1
  reg     [           SLOTS*8-1:0] s1_folded;
  reg     [             SLOTS-1:0] s1_before_end;
  reg     [           MATCH_W-1:0] s1_match_d;
  reg                              s1_valid_q;
  reg     [     SLOTS*8-1:GROUP_W] s1_data_q;
  reg     [           MATCH_W-1:0] s1_match_q;
  reg     [             SLOTS-1:0] s1_byte_q;
  reg     [             SLOTS-1:0] s1_step_q;
  reg     [             SLOTS-1:0] s1_end_q;
  reg     [             SLOTS-1:0] s1_null_q;
  reg     [             SLOTS-1:0] s1_first_q;
  integer                          slot;
  integer                          elem;

  // S2 to S5 carries
  reg     [   SLOTS*8-1:2*GROUP_W] s2_data_q;
  reg     [         SLOTS-1:GROUP] s2_byte_q;
  reg     [         SLOTS-1:GROUP] s2_step_q;
  reg     [             SLOTS-1:0] s2_end_q;
  reg     [             SLOTS-1:0] s2_null_q;
  reg     [             SLOTS-1:0] s2_first_q;
  reg     [   SLOTS*8-1:3*GROUP_W] s3_data_q;
  reg     [       SLOTS-1:2*GROUP] s3_byte_q;
  reg     [       SLOTS-1:2*GROUP] s3_step_q;
  reg     [             SLOTS-1:0] s3_end_q;
  reg     [             SLOTS-1:0] s3_null_q;
  reg     [             SLOTS-1:0] s3_first_q;
  reg     [             GROUP-1:0] s3_verdict_q;
  reg     [       SLOTS-1:3*GROUP] s4_byte_q;
  reg     [       SLOTS-1:3*GROUP] s4_step_q;
  reg     [             SLOTS-1:0] s4_end_q;
  reg     [             SLOTS-1:0] s4_null_q;
  reg     [             SLOTS-1:0] s4_first_q;
  reg     [           2*GROUP-1:0] s4_verdict_q;
  reg     [             SLOTS-1:0] s5_end_q;
  reg     [             SLOTS-1:0] s5_null_q;
  reg     [             SLOTS-1:0] s5_first_q;
  reg     [           3*GROUP-1:0] s5_verdict_q;

  // Group stage outputs
  wire                             s2_valid;
  wire    [  STATES*(GROUP+1)-1:0] s2_prod;
  wire    [            STATES-1:0] s2_fresh;
  wire    [           MATCH_W-1:0] s2_match;
  wire    [             GROUP-1:0] s2_verdict;
  wire                             s3_valid;
  wire    [STATES*(2*GROUP+1)-1:0] s3_prod;
  wire    [            STATES-1:0] s3_fresh;
  wire    [           MATCH_W-1:0] s3_match;
  wire    [             GROUP-1:0] s3_verdict;
  wire                             s4_valid;
  wire    [STATES*(3*GROUP+1)-1:0] s4_prod;
  wire    [            STATES-1:0] s4_fresh;
  wire    [           MATCH_W-1:0] s4_match;
  wire    [             GROUP-1:0] s4_verdict;
  wire                             s5_valid;
  wire    [            PROD_W-1:0] s5_prod;
  wire    [            STATES-1:0] s5_fresh;
  /* verilator lint_off UNUSEDSIGNAL */
  // The last group has no next group to compare
  wire    [           MATCH_W-1:0] s5_match;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [             GROUP-1:0] s5_verdict;

  // ==========================================================================
  // Input register
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= pipe_take_i && !pipe_flush_i;
    end
  end

  always @(posedge clk) begin
    if (pipe_take_i) begin
      in_byte_q <= rd_str_byte_i;
      in_end_q  <= rd_str_end_i;
      in_null_q <= rd_str_null_i & rd_str_end_i;
    end
  end

  // Operand isolation: a slot without a byte keeps its last byte, so its
  // fold and literal compares hold. The stale match bits are harmless
  // because such a slot steps as the identity.
  genvar held;
  for (held = 0; held < SLOTS; held = held + 1) begin : g_hold
    always @(posedge clk) begin
      if (pipe_take_i && rd_str_byte_i[held]) begin
        in_data_q[held*8+:8] <= rd_str_data_i[held*8+:8];
      end
    end
  end

  // ==========================================================================
  // S1: fold, slot classes, compare group 0
  // ==========================================================================

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (pipe_ilike_i && (in_data_q[slot*8+:8] >= 8'h41) && (in_data_q[slot*8+:8] <= 8'h5A)) begin
        s1_folded[slot*8+:8] = in_data_q[slot*8+:8] | 8'h20;
      end else begin
        s1_folded[slot*8+:8] = in_data_q[slot*8+:8];
      end
    end

    s1_before_end[0] = 1'b0;
    for (slot = 1; slot < SLOTS; slot = slot + 1) begin
      s1_before_end[slot] = s1_before_end[slot-1] | in_end_q[slot-1];
    end

    for (slot = 0; slot < GROUP; slot = slot + 1) begin
      for (elem = 0; elem < ELEMS; elem = elem + 1) begin
        s1_match_d[slot*ELEMS+elem] = pipe_any_i[elem] |
                                      (pipe_lit_i[elem*8+:8] == s1_folded[slot*8+:8]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_q && !pipe_flush_i;
    end
  end

  always @(posedge clk) begin
    s1_data_q  <= s1_folded[SLOTS*8-1:GROUP_W];
    s1_match_q <= s1_match_d;
    s1_byte_q  <= in_byte_q;
    s1_step_q  <= in_byte_q & ~s1_before_end;
    s1_end_q   <= in_end_q;
    s1_null_q  <= in_null_q;
    s1_first_q <= in_end_q & ~s1_before_end;
  end

  // ==========================================================================
  // S2 to S5: one group each
  // ==========================================================================

  omq_like_grp #(
    .BAND_IN(0),
    .NEXT   (1)
  ) u_grp0 (
    .clk          (clk),
    .rst_n        (rst_n),
    .grp_flush_i  (pipe_flush_i),
    .grp_valid_i  (s1_valid_q),
    .grp_prod_i   ({STATES{1'b1}}),
    .grp_fresh_i  (pipe_start_i),
    .grp_match_i  (s1_match_q),
    .grp_step_i   (s1_step_q[GROUP-1:0]),
    .grp_byte_i   (s1_byte_q[GROUP-1:0]),
    .grp_end_i    (s1_end_q[GROUP-1:0]),
    .grp_next_i   (s1_data_q[2*GROUP_W-1:GROUP_W]),
    .grp_lit_i    (pipe_lit_i),
    .grp_any_i    (pipe_any_i),
    .grp_loop_i   (pipe_loop_i),
    .grp_start_i  (pipe_start_i),
    .grp_valid_o  (s2_valid),
    .grp_prod_o   (s2_prod),
    .grp_fresh_o  (s2_fresh),
    .grp_match_o  (s2_match),
    .grp_verdict_o(s2_verdict)
  );

  always @(posedge clk) begin
    s2_data_q  <= s1_data_q[SLOTS*8-1:2*GROUP_W];
    s2_byte_q  <= s1_byte_q[SLOTS-1:GROUP];
    s2_step_q  <= s1_step_q[SLOTS-1:GROUP];
    s2_end_q   <= s1_end_q;
    s2_null_q  <= s1_null_q;
    s2_first_q <= s1_first_q;
  end

  omq_like_grp #(
    .BAND_IN(GROUP),
    .NEXT   (1)
  ) u_grp1 (
    .clk          (clk),
    .rst_n        (rst_n),
    .grp_flush_i  (pipe_flush_i),
    .grp_valid_i  (s2_valid),
    .grp_prod_i   (s2_prod),
    .grp_fresh_i  (s2_fresh),
    .grp_match_i  (s2_match),
    .grp_step_i   (s2_step_q[2*GROUP-1:GROUP]),
    .grp_byte_i   (s2_byte_q[2*GROUP-1:GROUP]),
    .grp_end_i    (s2_end_q[2*GROUP-1:GROUP]),
    .grp_next_i   (s2_data_q[3*GROUP_W-1:2*GROUP_W]),
    .grp_lit_i    (pipe_lit_i),
    .grp_any_i    (pipe_any_i),
    .grp_loop_i   (pipe_loop_i),
    .grp_start_i  (pipe_start_i),
    .grp_valid_o  (s3_valid),
    .grp_prod_o   (s3_prod),
    .grp_fresh_o  (s3_fresh),
    .grp_match_o  (s3_match),
    .grp_verdict_o(s3_verdict)
  );

  always @(posedge clk) begin
    s3_data_q    <= s2_data_q[SLOTS*8-1:3*GROUP_W];
    s3_byte_q    <= s2_byte_q[SLOTS-1:2*GROUP];
    s3_step_q    <= s2_step_q[SLOTS-1:2*GROUP];
    s3_end_q     <= s2_end_q;
    s3_null_q    <= s2_null_q;
    s3_first_q   <= s2_first_q;
    s3_verdict_q <= s2_verdict;
  end

  omq_like_grp #(
    .BAND_IN(2 * GROUP),
    .NEXT   (1)
  ) u_grp2 (
    .clk          (clk),
    .rst_n        (rst_n),
    .grp_flush_i  (pipe_flush_i),
    .grp_valid_i  (s3_valid),
    .grp_prod_i   (s3_prod),
    .grp_fresh_i  (s3_fresh),
    .grp_match_i  (s3_match),
    .grp_step_i   (s3_step_q[3*GROUP-1:2*GROUP]),
    .grp_byte_i   (s3_byte_q[3*GROUP-1:2*GROUP]),
    .grp_end_i    (s3_end_q[3*GROUP-1:2*GROUP]),
    .grp_next_i   (s3_data_q),
    .grp_lit_i    (pipe_lit_i),
    .grp_any_i    (pipe_any_i),
    .grp_loop_i   (pipe_loop_i),
    .grp_start_i  (pipe_start_i),
    .grp_valid_o  (s4_valid),
    .grp_prod_o   (s4_prod),
    .grp_fresh_o  (s4_fresh),
    .grp_match_o  (s4_match),
    .grp_verdict_o(s4_verdict)
  );

  always @(posedge clk) begin
    s4_byte_q    <= s3_byte_q[SLOTS-1:3*GROUP];
    s4_step_q    <= s3_step_q[SLOTS-1:3*GROUP];
    s4_end_q     <= s3_end_q;
    s4_null_q    <= s3_null_q;
    s4_first_q   <= s3_first_q;
    s4_verdict_q <= {s3_verdict, s3_verdict_q};
  end

  omq_like_grp #(
    .BAND_IN(3 * GROUP),
    .NEXT   (0)
  ) u_grp3 (
    .clk          (clk),
    .rst_n        (rst_n),
    .grp_flush_i  (pipe_flush_i),
    .grp_valid_i  (s4_valid),
    .grp_prod_i   (s4_prod),
    .grp_fresh_i  (s4_fresh),
    .grp_match_i  (s4_match),
    .grp_step_i   (s4_step_q),
    .grp_byte_i   (s4_byte_q),
    .grp_end_i    (s4_end_q[SLOTS-1:3*GROUP]),
    .grp_next_i   ({GROUP_W{1'b0}}),
    .grp_lit_i    (pipe_lit_i),
    .grp_any_i    (pipe_any_i),
    .grp_loop_i   (pipe_loop_i),
    .grp_start_i  (pipe_start_i),
    .grp_valid_o  (s5_valid),
    .grp_prod_o   (s5_prod),
    .grp_fresh_o  (s5_fresh),
    .grp_match_o  (s5_match),
    .grp_verdict_o(s5_verdict)
  );

  always @(posedge clk) begin
    s5_end_q     <= s4_end_q;
    s5_null_q    <= s4_null_q;
    s5_first_q   <= s4_first_q;
    s5_verdict_q <= {s4_verdict, s4_verdict_q};
  end

  assign pipe_valid_o   = s5_valid;
  assign pipe_prod_o    = s5_prod;
  assign pipe_fresh_o   = s5_fresh;
  assign pipe_verdict_o = {s5_verdict, s5_verdict_q};
  assign pipe_end_o     = s5_end_q;
  assign pipe_null_o    = s5_null_q;
  assign pipe_first_o   = s5_first_q;

endmodule
