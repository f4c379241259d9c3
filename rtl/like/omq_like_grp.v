// ============================================================================
// omq_like_grp.v : four-slot product and ripple stage
// ============================================================================

module omq_like_grp #(
  parameter BAND_IN = 0,
  parameter NEXT    = 1
) (
  clk,
  rst_n,
  grp_flush_i,
  grp_valid_i,
  grp_prod_i,
  grp_fresh_i,
  grp_match_i,
  grp_step_i,
  grp_byte_i,
  grp_end_i,
  grp_next_i,
  grp_lit_i,
  grp_any_i,
  grp_loop_i,
  grp_start_i,
  grp_valid_o,
  grp_prod_o,
  grp_fresh_o,
  grp_match_o,
  grp_verdict_o
);

  `include "omq_cfg.vh"

  localparam integer ELEMS = OMQ_MAX_PATTERN;
  localparam integer STATES = ELEMS + 1;
  localparam integer GROUP = 4;
  localparam integer DIAGS_IN = BAND_IN + 1;
  localparam integer DIAGS_OUT = BAND_IN + GROUP + 1;
  localparam integer PROD_IN = STATES * DIAGS_IN;
  localparam integer PROD_OUT = STATES * DIAGS_OUT;
  localparam integer MATCH_W = GROUP * ELEMS;

  input wire clk;
  input wire rst_n;
  input wire grp_flush_i;
  input wire grp_valid_i;
  input wire [PROD_IN-1:0] grp_prod_i;
  input wire [STATES-1:0] grp_fresh_i;
  input wire [MATCH_W-1:0] grp_match_i;
  input wire [GROUP-1:0] grp_step_i;
  input wire [GROUP-1:0] grp_byte_i;
  input wire [GROUP-1:0] grp_end_i;
  input wire [GROUP*8-1:0] grp_next_i;
  input wire [ELEMS*8-1:0] grp_lit_i;
  input wire [ELEMS-1:0] grp_any_i;
  input wire [STATES-1:0] grp_loop_i;
  input wire [STATES-1:0] grp_start_i;
  output reg grp_valid_o;
  output reg [PROD_OUT-1:0] grp_prod_o;
  output reg [STATES-1:0] grp_fresh_o;
  output reg [MATCH_W-1:0] grp_match_o;
  output reg [GROUP-1:0] grp_verdict_o;

  reg     [PROD_OUT-1:0] grp_prod       [  0:GROUP];
  reg     [  STATES-1:0] grp_fresh      [  0:GROUP];
  reg     [  STATES-1:0] grp_stepped    [0:GROUP-1];
  reg     [  STATES-1:0] grp_stay;
  reg     [  STATES-1:0] grp_advance;
  reg     [ MATCH_W-1:0] grp_match_next;
  integer                product_slot;
  integer                ripple_slot;
  integer                compare_slot;
  integer                elem;
  integer                diag;

  // ==========================================================================
  // Running product
  // ==========================================================================

  // Diagonal d holds entry (k, k - d) at bit k. A slot outside the carried
  // row is the identity, which keeps the entry and takes nothing from the
  // state below. Entries with k below d do not exist and are masked, so that
  // their flops are removed.
  always @(*) begin
    grp_prod[0]              = {PROD_OUT{1'b0}};
    grp_prod[0][PROD_IN-1:0] = grp_prod_i;
    for (product_slot = 0; product_slot < GROUP; product_slot = product_slot + 1) begin
      grp_stay = grp_loop_i | {STATES{~grp_step_i[product_slot]}};
      grp_advance = {grp_match_i[product_slot*ELEMS+:ELEMS], 1'b0} & {STATES{grp_step_i[product_slot]}};
      grp_prod[product_slot+1][STATES-1:0] = grp_prod[product_slot][STATES-1:0] & grp_stay;
      for (diag = 1; diag < DIAGS_OUT; diag = diag + 1) begin
        grp_prod[product_slot+1][diag*STATES+:STATES] =
            ((grp_prod[product_slot][diag*STATES+:STATES] & grp_stay) |
             ({grp_prod[product_slot][(diag-1)*STATES+:ELEMS], 1'b0} & grp_advance)) &
            ({STATES{1'b1}} << diag);
      end
    end
  end

  // ==========================================================================
  // Fresh-row ripple
  // ==========================================================================

  always @(*) begin
    grp_fresh[0] = grp_fresh_i;
    for (ripple_slot = 0; ripple_slot < GROUP; ripple_slot = ripple_slot + 1) begin
      grp_stepped[ripple_slot] = (grp_fresh[ripple_slot] & (grp_loop_i | {STATES{~grp_byte_i[ripple_slot]}})) |
                          ({grp_fresh[ripple_slot][ELEMS-1:0], 1'b0} &
                           {grp_match_i[ripple_slot*ELEMS+:ELEMS], 1'b0} &
                           {STATES{grp_byte_i[ripple_slot]}});
      grp_fresh[ripple_slot+1] = grp_end_i[ripple_slot] ? grp_start_i : grp_stepped[ripple_slot];
    end
  end

  // ==========================================================================
  // Next group compare
  // ==========================================================================

  always @(*) begin
    grp_match_next = {MATCH_W{1'b0}};
    if (NEXT != 0) begin
      for (compare_slot = 0; compare_slot < GROUP; compare_slot = compare_slot + 1) begin
        for (elem = 0; elem < ELEMS; elem = elem + 1) begin
          grp_match_next[compare_slot*ELEMS+elem] = grp_any_i[elem] |
                                           (grp_lit_i[elem*8+:8] == grp_next_i[compare_slot*8+:8]);
        end
      end
    end
  end

  // ==========================================================================
  // Stage registers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_valid_o <= 1'b0;
    end else begin
      grp_valid_o <= grp_valid_i && !grp_flush_i;
    end
  end

  always @(posedge clk) begin
    grp_prod_o <= grp_prod[GROUP];
    grp_fresh_o <= grp_fresh[GROUP];
    grp_match_o <= grp_match_next;
    grp_verdict_o <= {
      grp_stepped[3][ELEMS], grp_stepped[2][ELEMS], grp_stepped[1][ELEMS], grp_stepped[0][ELEMS]
    };
  end

endmodule
