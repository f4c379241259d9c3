// ============================================================================
// omq_like_loop.v : LIKE state loop and carried-row verdict
// ============================================================================

module omq_like_loop (
  clk,
  rst_n,
  loop_flush_i,
  loop_restart_i,
  loop_start_i,
  loop_valid_i,
  loop_prod_i,
  loop_fresh_i,
  loop_verdict_i,
  loop_end_i,
  loop_null_i,
  loop_first_i,
  loop_valid_o,
  loop_true_o,
  loop_null_o,
  loop_end_o
);

  `include "omq_cfg.vh"

  localparam integer SLOTS = OMQ_STR_BYTES;
  localparam integer ELEMS = OMQ_MAX_PATTERN;
  localparam integer STATES = ELEMS + 1;
  localparam integer DIAGS = SLOTS + 1;
  localparam integer PROD_W = STATES * DIAGS;

  input wire clk;
  input wire rst_n;
  input wire loop_flush_i;
  input wire loop_restart_i;
  input wire [STATES-1:0] loop_start_i;
  input wire loop_valid_i;
  input wire [PROD_W-1:0] loop_prod_i;
  input wire [STATES-1:0] loop_fresh_i;
  input wire [SLOTS-1:0] loop_verdict_i;
  input wire [SLOTS-1:0] loop_end_i;
  input wire [SLOTS-1:0] loop_null_i;
  input wire [SLOTS-1:0] loop_first_i;
  output reg loop_valid_o;
  output reg [SLOTS-1:0] loop_true_o;
  output reg [SLOTS-1:0] loop_null_o;
  output reg [SLOTS-1:0] loop_end_o;

  reg     [STATES-1:0] loop_state_q;
  reg     [STATES-1:0] loop_applied;
  reg     [ SLOTS-1:0] loop_true;
  integer              diag;

  // ==========================================================================
  // Transfer applied to the carried row
  // ==========================================================================

  always @(*) begin
    loop_applied = {STATES{1'b0}};
    for (diag = 0; diag < DIAGS; diag = diag + 1) begin
      loop_applied = loop_applied | (loop_prod_i[diag*STATES+:STATES] & (loop_state_q << diag));
    end
  end

  // The carried row ends at the first end slot, later end slots end fresh rows
  always @(*) begin
    loop_true = (loop_first_i & {SLOTS{loop_applied[ELEMS]}}) | (loop_verdict_i & ~loop_first_i);
    loop_true = loop_true & loop_end_i & ~loop_null_i;
  end

  // ==========================================================================
  // State
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_state_q <= {1'b1, {ELEMS{1'b0}}};
    end else if (loop_flush_i || loop_restart_i) begin
      loop_state_q <= loop_start_i;
    end else if (loop_valid_i) begin
      loop_state_q <= (loop_end_i != {SLOTS{1'b0}}) ? loop_fresh_i : loop_applied;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid_o <= 1'b0;
    end else begin
      loop_valid_o <= loop_valid_i && !loop_flush_i;
    end
  end

  always @(posedge clk) begin
    loop_true_o <= loop_true;
    loop_null_o <= loop_null_i;
    loop_end_o  <= loop_end_i;
  end

endmodule
