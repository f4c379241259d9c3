// ============================================================================
// omq_qch.v : Q-channel device state machine
// ============================================================================

module omq_qch (
  input  wire clk,
  input  wire rst_n,
  input  wire qreqn_i,
  input  wire accept_ok_i,
  output wire qacceptn_o,
  output wire qdeny_o,
  output wire qch_run_o
);

  // State bits are the outputs: {run, deny, acceptn}
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] QCH_STOPPED = 3'b000;
  localparam [STATE_W-1:0] QCH_RUN = 3'b101;
  localparam [STATE_W-1:0] QCH_DENIED = 3'b111;

  reg  [STATE_W-1:0] qch_state_q;
  wire               qch_qreqn_sync;

  // Request synchronizer, reset low so the block leaves reset stopped
  omq_sync #(
    .WIDTH      (1),
    .RESET_VALUE(0)
  ) u_qreqn_sync (
    .clk  (clk),
    .rst_n(rst_n),
    .d_i  (qreqn_i),
    .q_o  (qch_qreqn_sync)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qch_state_q <= QCH_STOPPED;
    end else begin
      case (qch_state_q)
        QCH_STOPPED: begin
          if (qch_qreqn_sync) begin
            qch_state_q <= QCH_RUN;
          end
        end
        QCH_RUN: begin
          if (!qch_qreqn_sync) begin
            qch_state_q <= accept_ok_i ? QCH_STOPPED : QCH_DENIED;
          end
        end
        QCH_DENIED: begin
          if (qch_qreqn_sync) begin
            qch_state_q <= QCH_RUN;
          end
        end
        default: begin
          qch_state_q <= QCH_STOPPED;
        end
      endcase
    end
  end

  assign qacceptn_o = qch_state_q[0];
  assign qdeny_o    = qch_state_q[1];
  assign qch_run_o  = qch_state_q[2];

endmodule
