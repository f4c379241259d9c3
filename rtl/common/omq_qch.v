// ============================================================================
// omq_qch.v : Q-channel device state machine
// ============================================================================

module omq_qch #(
  parameter ACCEPT = 1
) (
  input  wire clk,
  input  wire rst_n,
  input  wire qreqn_i,
  input  wire qch_deny_i,
  input  wire qch_lite_busy_i,
  input  wire qch_burst_i,
  output wire qacceptn_o,
  output wire qdeny_o,
  output wire qch_run_o,
  output wire qch_stop_next_o
);

  localparam integer STATE_W = 3;
  localparam integer WAIT_W = 12;
  localparam [WAIT_W-1:0] WAIT_LAST = {WAIT_W{1'b1}};

  // The outputs are state bits, {run, deny, acceptn}, so they cannot glitch
  localparam [STATE_W-1:0] QCH_STOPPED = 3'b000;
  localparam [STATE_W-1:0] QCH_REQUEST = 3'b001;
  localparam [STATE_W-1:0] QCH_RUN = 3'b101;
  localparam [STATE_W-1:0] QCH_DENIED = 3'b111;

  reg  [STATE_W-1:0] qch_state_q;
  reg  [STATE_W-1:0] qch_state_next;
  reg  [ WAIT_W-1:0] qch_wait_q;
  wire               qch_qreqn_sync;
  wire               qch_deny_now;
  wire               qch_wait_out;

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

  // ==========================================================================
  // Decision
  // ==========================================================================

  assign qch_deny_now = qch_deny_i || (ACCEPT == 0);
  assign qch_wait_out = (qch_wait_q == WAIT_LAST) && qch_lite_busy_i && !qch_burst_i;

  always @(*) begin
    qch_state_next = qch_state_q;
    case (qch_state_q)
      QCH_RUN: begin
        if (!qch_qreqn_sync) begin
          qch_state_next = QCH_REQUEST;
        end
      end
      QCH_REQUEST: begin
        if (qch_qreqn_sync) begin
          qch_state_next = QCH_RUN;
        end else if (qch_deny_now || qch_wait_out) begin
          qch_state_next = QCH_DENIED;
        end else if (!qch_lite_busy_i && !qch_burst_i) begin
          qch_state_next = QCH_STOPPED;
        end
      end
      QCH_DENIED, QCH_STOPPED: begin
        if (qch_qreqn_sync) begin
          qch_state_next = QCH_RUN;
        end
      end
      default: begin
        qch_state_next = QCH_STOPPED;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qch_state_q <= QCH_STOPPED;
      qch_wait_q  <= {WAIT_W{1'b0}};
    end else begin
      qch_state_q <= qch_state_next;
      if (qch_state_q != QCH_REQUEST) begin
        qch_wait_q <= {WAIT_W{1'b0}};
      end else if (qch_wait_q != WAIT_LAST) begin
        qch_wait_q <= qch_wait_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign qacceptn_o      = qch_state_q[0];
  assign qdeny_o         = qch_state_q[1];
  assign qch_run_o       = qch_state_q[2];
  assign qch_stop_next_o = qch_state_next == QCH_STOPPED;

endmodule
