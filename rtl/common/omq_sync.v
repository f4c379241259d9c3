// ============================================================================
// omq_sync.v : two-flop synchronizer
// ============================================================================

module omq_sync #(
  parameter WIDTH       = 1,
  parameter RESET_VALUE = 0
) (
  input  wire             clk,
  input  wire             rst_n,
  input  wire [WIDTH-1:0] d_i,
  output wire [WIDTH-1:0] q_o
);

  localparam integer RESET_INT = RESET_VALUE;
  localparam [WIDTH+31:0] RESET_WIDE = {{WIDTH{1'b0}}, RESET_INT};
  localparam [WIDTH-1:0] SYNC_RESET = RESET_WIDE[WIDTH-1:0];

  reg [WIDTH-1:0] sync_meta_q;
  reg [WIDTH-1:0] sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= SYNC_RESET;
      sync_q      <= SYNC_RESET;
    end else begin
      sync_meta_q <= d_i;
      sync_q      <= sync_meta_q;
    end
  end

  assign q_o = sync_q;

endmodule
