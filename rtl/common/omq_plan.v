// ============================================================================
// omq_plan.v : beat plan of a batch from the column types
// ============================================================================

module omq_plan (
  input  wire [31:0] plan_types_i,
  input  wire [ 3:0] plan_ncols_i,
  output reg  [23:0] plan_beat_o,
  output reg  [23:0] plan_slot_o,
  output reg  [15:0] plan_wclass_o,
  output reg  [ 7:0] plan_in_batch_o,
  output reg  [ 3:0] plan_beats_o
);

`include "omq_cfg.vh"
`include "omq_job.vh"
`include "omq_stream.vh"

  reg [3:0] plan_count_r [0:3];
  reg [3:0] plan_rank_r;
  // The sum reaches 8 only when the class has no column, so bit 3 is unused
  /* verilator lint_off UNUSEDSIGNAL */
  reg [3:0] plan_sum_r;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2:0] plan_base_r;
  reg [1:0] plan_class_r;
  reg [3:0] plan_type_r;
  integer   col;

  // Columns per class and ranks within a class
  always @(*) begin
    plan_count_r[0] = 4'd0;
    plan_count_r[1] = 4'd0;
    plan_count_r[2] = 4'd0;
    plan_count_r[3] = 4'd0;
    plan_beat_o     = 24'd0;
    plan_slot_o     = 24'd0;
    plan_wclass_o   = 16'd0;
    plan_in_batch_o = 8'd0;
    plan_rank_r     = 4'd0;
    plan_base_r     = 3'd0;
    plan_sum_r      = 4'd0;
    plan_class_r    = OMQ_WCLASS_1B;
    plan_type_r     = 4'd0;

    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
      plan_type_r = plan_types_i[col*4+:4];
      case (plan_type_r)
        OMQ_TYPE_INT8:  plan_class_r = OMQ_WCLASS_1B;
        OMQ_TYPE_INT16: plan_class_r = OMQ_WCLASS_2B;
        OMQ_TYPE_INT32: plan_class_r = OMQ_WCLASS_4B;
        OMQ_TYPE_DATE:  plan_class_r = OMQ_WCLASS_4B;
        OMQ_TYPE_STRING: plan_class_r = OMQ_WCLASS_4B;
        default:        plan_class_r = OMQ_WCLASS_8B;
      endcase
      plan_wclass_o[col*2+:2] = plan_class_r;
      if (col < plan_ncols_i) begin
        plan_in_batch_o[col] = 1'b1;
        plan_count_r[plan_class_r] = plan_count_r[plan_class_r] + 4'd1;
      end
    end

    // Beats: 8-byte columns first, then 4, 2 and 1-byte groups
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
      plan_class_r = plan_wclass_o[col*2+:2];
      plan_rank_r  = 4'd0;
      begin : rank_count
        integer other;
        for (other = 0; other < OMQ_MAX_COLS; other = other + 1) begin
          if ((other < col) && plan_in_batch_o[other] &&
              (plan_wclass_o[other*2+:2] == plan_class_r)) begin
            plan_rank_r = plan_rank_r + 4'd1;
          end
        end
      end
      case (plan_class_r)
        OMQ_WCLASS_8B: begin
          plan_base_r           = 3'd0;
          plan_beat_o[col*3+:3] = plan_base_r + plan_rank_r[2:0];
          plan_slot_o[col*3+:3] = 3'd0;
        end
        OMQ_WCLASS_4B: begin
          plan_base_r           = plan_count_r[3][2:0];
          plan_beat_o[col*3+:3] = plan_base_r + {1'b0, plan_rank_r[2:1]};
          plan_slot_o[col*3+:3] = {2'b00, plan_rank_r[0]};
        end
        OMQ_WCLASS_2B: begin
          plan_sum_r            = plan_count_r[3] + ((plan_count_r[2] + 4'd1) >> 1);
          plan_base_r           = plan_sum_r[2:0];
          plan_beat_o[col*3+:3] = plan_base_r + {2'b00, plan_rank_r[2]};
          plan_slot_o[col*3+:3] = {1'b0, plan_rank_r[1:0]};
        end
        default: begin
          plan_sum_r            = plan_count_r[3] + ((plan_count_r[2] + 4'd1) >> 1) +
                                  ((plan_count_r[1] + 4'd3) >> 2);
          plan_base_r           = plan_sum_r[2:0];
          plan_beat_o[col*3+:3] = plan_base_r;
          plan_slot_o[col*3+:3] = plan_rank_r[2:0];
        end
      endcase
      if (!plan_in_batch_o[col]) begin
        plan_beat_o[col*3+:3] = 3'd0;
        plan_slot_o[col*3+:3] = 3'd0;
      end
    end

    plan_beats_o = plan_count_r[3] + ((plan_count_r[2] + 4'd1) >> 1) +
                   ((plan_count_r[1] + 4'd3) >> 2) + ((plan_count_r[0] + 4'd7) >> 3);
    if (plan_beats_o == 4'd0) begin
      plan_beats_o = 4'd1;
    end
  end

endmodule
