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

  int unsigned     timeout  = 1000;
  bit              checking = 1'b0;

  logic            qreqn_q;
  logic            qacceptn_q;
  logic            qdeny_q;
  logic            req_seen;
  int unsigned     since_reset;
  longint unsigned denies;
  longint unsigned accepts;

  // Held low through the reset that starts the simulation
  initial qreqn = 1'b0;

  // Handshake rules
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !checking) begin
      qreqn_q     <= 1'b0;
      qacceptn_q  <= 1'b0;
      qdeny_q     <= 1'b0;
      req_seen    <= 1'b0;
      since_reset <= 0;
    end else begin
      if (since_reset < 3) since_reset <= since_reset + 1;

      // Quiet for two cycles after reset release
      if (since_reset < 2 && (qacceptn || qdeny || qactive))
        tb_error($sformatf(
                 "Q-channel outputs high %0d cycles after reset (qacceptn %b qdeny %b qactive %b)",
                 since_reset,
                 qacceptn,
                 qdeny,
                 qactive
                 ));

      if (!qacceptn && qdeny) tb_error("Q-channel QACCEPTn low and QDENY high together");

      // QACCEPTn moves only in response to a QREQn level
      if (qacceptn && !qacceptn_q && !qreqn_q)
        tb_error("Q-channel QACCEPTn rose while QREQn was low");
      if (!qacceptn && qacceptn_q && (qreqn_q || qdeny_q))
        tb_error("Q-channel QACCEPTn fell without a pending request");

      // QDENY only answers a request and clears after QREQn returns high
      if (qdeny && !qdeny_q && (qreqn_q || !qacceptn_q))
        tb_error("Q-channel QDENY rose without a request");
      if (!qdeny && qdeny_q && !qreqn_q) tb_error("Q-channel QDENY fell while QREQn was still low");

      if (qacceptn_q && !qacceptn) accepts++;
      if (!qdeny_q && qdeny) denies++;

      qreqn_q    <= qreqn;
      qacceptn_q <= qacceptn;
      qdeny_q    <= qdeny;
    end
  end

  // Outputs held low during reset
  always @(posedge clk) begin
    if (checking && !rst_n && (qacceptn || qdeny || qactive))
      tb_error("Q-channel outputs high during reset");
  end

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

  // Request quiescence and expect a deny, then withdraw the request
  task automatic request_deny(output bit denied);
    int unsigned n = 0;
    denied = 1'b0;
    if (!qacceptn || qdeny) begin
      tb_error("Q-channel request made outside the run state");
      return;
    end
    qreqn <= 1'b0;
    do begin
      @(posedge clk);
      n++;
    end while (qacceptn && !qdeny && n < timeout);
    if (!qacceptn) tb_error("Q-channel accepted a request that must be denied");
    else if (!qdeny) tb_error("Q-channel request got neither accept nor deny");
    else denied = 1'b1;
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
    int unsigned n = 0;
    accepted = 1'b0;
    if (!qacceptn || qdeny) begin
      tb_error("Q-channel request made outside the run state");
      return;
    end
    qreqn <= 1'b0;
    do begin
      @(posedge clk);
      n++;
    end while (qacceptn && !qdeny && n < timeout);
    if (qacceptn && !qdeny) tb_error("Q-channel request got neither accept nor deny");
    accepted = !qacceptn;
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
