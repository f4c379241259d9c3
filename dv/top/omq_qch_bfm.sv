// ============================================================================
// omq_qch_bfm.sv : Q-channel controller and handshake checker
// ============================================================================

`timescale 1ns / 1ps

module omq_qch_bfm (
  input  wire  clk,
  input  wire  rst_n,
  output logic qreqn,
  input  wire  qacceptn,
  input  wire  qdeny,
  input  wire  qactive
);

  import omq_tb_pkg::*;

  int unsigned     timeout = 1000;
  bit              checking = 1'b0;

  int unsigned     since_reset;
  longint unsigned denies;
  longint unsigned accepts;
  longint unsigned stopped_cycles;
  int unsigned     last_wait;

  // Held low through the reset that starts the simulation
  initial qreqn = 1'b0;

  // ==========================================================================
  // Handshake rules
  // ==========================================================================

  // The six Q-channel states (RUN, REQUEST, STOPPED, EXIT, DENIED and
  // CONTINUE) move one step at an edge, so at most one of the three signals
  // changes
  a_one_change :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) $countones(
      {$changed(qreqn), $changed(qacceptn), $changed(qdeny)}
  ) <= 1)
  else tb_error("Q-channel: more than one of QREQn, QACCEPTn and QDENY changed in one cycle");

  a_accept_deny :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) qacceptn || !qdeny)
  else tb_error("Q-channel: QACCEPTn low and QDENY high together");

  // Controller side
  a_request_from_run :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) $fell(
      qreqn
  ) |-> $past(
      qacceptn && !qdeny
  ))
  else tb_error("Q-channel: QREQn fell outside the run state");

  a_withdraw_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) $rose(
      qreqn
  ) |-> $past(
      !qacceptn || qdeny
  ))
  else tb_error("Q-channel: QREQn rose before QACCEPTn or QDENY answered");

  // Device side
  a_accept_on_request :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) $fell(
      qacceptn
  ) |-> $past(
      !qreqn && !qdeny
  ))
  else tb_error("Q-channel: QACCEPTn fell without a pending request");

  a_exit_on_release :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) $rose(
      qacceptn
  ) |-> $past(
      qreqn
  ))
  else tb_error("Q-channel: QACCEPTn rose while QREQn was low");

  a_deny_on_request :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) $rose(
      qdeny
  ) |-> $past(
      !qreqn && qacceptn
  ))
  else tb_error("Q-channel: QDENY rose without a pending request");

  a_deny_until_release :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) $fell(qdeny) |-> $past(qreqn))
  else tb_error("Q-channel: QDENY fell while QREQn was still low");

  // Reset values
  a_reset_values :
  assert property (@(posedge clk) disable iff (!checking)
                   !rst_n |-> !qacceptn && !qdeny && !qactive)
  else tb_error("Q-channel: outputs high during reset");

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !checking) begin
      since_reset <= 0;
    end else begin
      if (since_reset < 3) since_reset <= since_reset + 1;
      if (since_reset < 2 && (qacceptn || qdeny || qactive))
        tb_error($sformatf(
                 "Q-channel outputs high %0d cycles after reset (qacceptn %b qdeny %b qactive %b)",
                 since_reset,
                 qacceptn,
                 qdeny,
                 qactive
                 ));
    end
  end

  // Counts, from the first reset on, because the outputs are random before it
  logic qacceptn_q;
  logic qdeny_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !checking) begin
      qacceptn_q <= 1'b0;
      qdeny_q    <= 1'b0;
    end else begin
      if (qacceptn_q && !qacceptn) accepts++;
      if (!qdeny_q && qdeny) denies++;
      if (!qacceptn && !qreqn) stopped_cycles++;
      qacceptn_q <= qacceptn;
      qdeny_q    <= qdeny;
    end
  end

  // ==========================================================================
  // Controller tasks
  // ==========================================================================

  // Leave the stopped state
  task automatic to_run(output bit ok);
    int unsigned n = 0;
    qreqn <= 1'b1;
    do begin
      @(posedge clk);
      n++;
    end while (!(qacceptn && rst_n) && n < timeout);
    ok = qacceptn;
    if (!ok) tb_error("Q-channel did not reach run");
  endtask

  // Lower QREQn and wait for the answer. last_wait holds the cycles from
  // the edge that lowered QREQn to the first one that shows the answer.
  task automatic request(output qch_resp_t resp);
    int unsigned n = 0;
    resp = QCH_NONE;
    if (!qacceptn || qdeny || !qreqn) begin
      tb_error("Q-channel request made outside the run state");
      return;
    end
    qreqn <= 1'b0;
    do begin
      @(posedge clk);
      n++;
    end while (qacceptn && !qdeny && n < timeout);
    last_wait = n;
    if (!qacceptn) resp = QCH_ACCEPTED;
    else if (qdeny) resp = QCH_DENIED;
    else tb_error($sformatf("Q-channel request got neither accept nor deny in %0d cycles", n));
  endtask

  // Raise QREQn after an accept or a deny and wait for the run state
  task automatic exit();
    int unsigned n = 0;
    if (qreqn) begin
      tb_error("Q-channel exit without a request");
      return;
    end
    qreqn <= 1'b1;
    do begin
      @(posedge clk);
      n++;
    end while (!(qacceptn && !qdeny) && n < timeout);
    if (!qacceptn) tb_error("Q-channel QACCEPTn did not rise after QREQn returned high");
    if (qdeny) tb_error("Q-channel QDENY stayed high after QREQn returned high");
  endtask

  // Request quiescence and expect a deny, then withdraw the request
  task automatic request_deny(output bit denied);
    qch_resp_t   resp;
    int unsigned n = 0;
    denied = 1'b0;
    request(resp);
    if (qreqn) return;
    if (resp == QCH_ACCEPTED) tb_error("Q-channel accepted a request that must be denied");
    else if (resp == QCH_DENIED) denied = 1'b1;
    repeat ($urandom_range(20)) @(posedge clk);
    qreqn <= 1'b1;
    n = 0;
    do begin
      @(posedge clk);
      n++;
    end while (qdeny && n < timeout);
    if (qdeny) tb_error("Q-channel QDENY stayed high after QREQn returned high");
    if (!qacceptn) tb_error("Q-channel QACCEPTn low after a denied request");
  endtask

  // Request quiescence and take either answer. An accepted request is held
  // stopped for hold cycles, then the exit handshake runs.
  task automatic request_any(output bit accepted, input int unsigned hold = 0);
    qch_resp_t   resp;
    int unsigned n = 0;
    accepted = 1'b0;
    request(resp);
    if (qreqn) return;
    accepted = resp == QCH_ACCEPTED;
    repeat (accepted ? hold : $urandom_range(20)) @(posedge clk);
    qreqn <= 1'b1;
    n = 0;
    do begin
      @(posedge clk);
      n++;
    end while ((qdeny || !qacceptn) && n < timeout);
    if (qdeny || !qacceptn) tb_error("Q-channel did not return to run after QREQn rose");
  endtask

endmodule
