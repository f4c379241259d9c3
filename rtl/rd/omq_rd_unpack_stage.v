// ============================================================================
// omq_rd_unpack_stage.v : staging registers of one read context
// ============================================================================

module omq_rd_unpack_stage #(
  parameter DEPTH = 4,
  parameter CNT_W = 3
) (
  clk,
  rst_n,
  clear_i,
  alloc_i,
  fill_i,
  fill_data_i,
  take_one_i,
  take_two_i,
  space_o,
  low_o,
  have_one_o,
  have_two_o,
  head0_o,
  head1_o
);

  `include "omq_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire clear_i;
  input wire alloc_i;
  input wire fill_i;
  input wire [OMQ_DATA_W-1:0] fill_data_i;
  input wire take_one_i;
  input wire take_two_i;
  output wire space_o;
  output wire low_o;
  output wire have_one_o;
  output wire have_two_o;
  output wire [OMQ_DATA_W-1:0] head0_o;
  output wire [OMQ_DATA_W-1:0] head1_o;

  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [CNT_W-1:0] CNT_TWO = 2;
  localparam [CNT_W-1:0] CNT_FULL = DEPTH[CNT_W-1:0];

  reg     [OMQ_DATA_W-1:0] stage_entry_q       [0:DEPTH-1];
  reg     [     CNT_W-1:0] stage_arrived_q;
  reg     [     CNT_W-1:0] stage_reserved_q;
  reg                      stage_space_q;
  reg                      stage_low_q;

  wire    [     CNT_W-1:0] stage_take_cnt;
  wire    [     CNT_W-1:0] stage_fill_idx;
  wire    [     CNT_W-1:0] stage_reserved_next;
  integer                  entry;

  // Entries leave from the head, so a ROB beat lands at the arrived count
  // after this cycle's shift.
  assign stage_take_cnt      = take_two_i ? CNT_TWO : (take_one_i ? CNT_ONE : CNT_ZERO);
  assign stage_fill_idx      = stage_arrived_q - stage_take_cnt;
  assign stage_reserved_next = stage_reserved_q + (alloc_i ? CNT_ONE : CNT_ZERO) - stage_take_cnt;

  // Counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_arrived_q  <= CNT_ZERO;
      stage_reserved_q <= CNT_ZERO;
      stage_space_q    <= 1'b1;
      stage_low_q      <= 1'b1;
    end else if (clear_i) begin
      stage_arrived_q  <= CNT_ZERO;
      stage_reserved_q <= CNT_ZERO;
      stage_space_q    <= 1'b1;
      stage_low_q      <= 1'b1;
    end else begin
      stage_arrived_q  <= stage_arrived_q + (fill_i ? CNT_ONE : CNT_ZERO) - stage_take_cnt;
      stage_reserved_q <= stage_reserved_next;
      stage_space_q    <= (stage_reserved_next < CNT_FULL);
      stage_low_q      <= (stage_reserved_next < CNT_TWO);
    end
  end

  // Entries
  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (fill_i && (stage_fill_idx == entry[CNT_W-1:0])) begin
        stage_entry_q[entry] <= fill_data_i;
      end else if (take_two_i && (entry + 2 < DEPTH)) begin
        stage_entry_q[entry] <= stage_entry_q[(entry+2)%DEPTH];
      end else if (take_one_i && (entry + 1 < DEPTH)) begin
        stage_entry_q[entry] <= stage_entry_q[(entry+1)%DEPTH];
      end
    end
  end

  assign space_o    = stage_space_q;
  assign low_o      = stage_low_q;
  assign have_one_o = (stage_arrived_q != CNT_ZERO);
  assign have_two_o = (stage_arrived_q > CNT_ONE);
  assign head0_o    = stage_entry_q[0];
  assign head1_o    = stage_entry_q[1%DEPTH];

endmodule
