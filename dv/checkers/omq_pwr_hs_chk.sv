// ============================================================================
// omq_pwr_hs_chk.sv : stream transfers and configuration beats under gates
// ============================================================================

module omq_pwr_hs_chk #(
  parameter bit SELFTEST = 1'b0,
  parameter int PORTS    = 47
) (
  input logic             clk,
  input logic             rst_n,
  input logic [     10:0] gate_en,
  input logic [PORTS-1:0] port_xfer,
  input logic             cmd_cfg_valid,
  input logic [      8:0] cmd_job_units
);

  `include "omq_stream.vh"

  `include "omq_pwr_gates.svh"

  // One entry per bit of port_xfer, in the order of the bind: the unit
  // whose port it is, and the port
  localparam int PORT_GATE[PORTS] = '{
      GATE_CMD,
      GATE_CMD,
      GATE_CMD,
      OMQ_UNIT_RD,
      OMQ_UNIT_RD,
      OMQ_UNIT_RD,
      OMQ_UNIT_RD,
      OMQ_UNIT_RD,
      OMQ_UNIT_RD,
      OMQ_UNIT_FLT,
      OMQ_UNIT_FLT,
      OMQ_UNIT_FLT,
      OMQ_UNIT_WR,
      OMQ_UNIT_WR,
      OMQ_UNIT_WR,
      OMQ_UNIT_WR,
      OMQ_UNIT_WR,
      OMQ_UNIT_LIKE,
      OMQ_UNIT_LIKE,
      OMQ_UNIT_HSH,
      OMQ_UNIT_HSH,
      OMQ_UNIT_HSH,
      OMQ_UNIT_JOIN,
      OMQ_UNIT_JOIN,
      OMQ_UNIT_JOIN,
      OMQ_UNIT_JOIN,
      OMQ_UNIT_JOIN,
      OMQ_UNIT_JOIN,
      OMQ_UNIT_AGG,
      OMQ_UNIT_AGG,
      OMQ_UNIT_AGG,
      OMQ_UNIT_AGG,
      OMQ_UNIT_AGG,
      OMQ_UNIT_AGG,
      OMQ_UNIT_SRT,
      OMQ_UNIT_SRT,
      OMQ_UNIT_SRT,
      OMQ_UNIT_SRT,
      OMQ_UNIT_SRT,
      OMQ_UNIT_PART,
      OMQ_UNIT_PART,
      OMQ_UNIT_PART,
      OMQ_UNIT_PART,
      GATE_TBL,
      GATE_TBL,
      GATE_TBL,
      GATE_TBL
  };

  // Table responses reach both clients and have no ready, so a response
  // involves a client only when the client is one of the job's units
  localparam bit PORT_JOB_ONLY[PORTS] = '{24: 1'b1, 30: 1'b1, default: 1'b0};

  localparam string PORT_NAMES[PORTS] = '{
      "cmd ctl_req out",
      "cmd rd_ctl in",
      "cmd cmpl out",
      "rd ctl_req in",
      "rd rd_ctl out",
      "rd bat out",
      "rd str out",
      "rd ctx in",
      "rd rec out",
      "flt bat in",
      "flt lk in",
      "flt sel out",
      "wr sel in",
      "wr snk_rec in",
      "wr scr_rec in",
      "wr prt_wr in",
      "wr cmpl in",
      "like str in",
      "like lk out",
      "hsh sel in",
      "hsh key out",
      "hsh rec in",
      "join key in",
      "join req out",
      "join rsp in",
      "join alloc in",
      "join park in",
      "join snk_rec out",
      "agg key in",
      "agg req out",
      "agg rsp in",
      "agg alloc in",
      "agg park in",
      "agg snk_rec out",
      "srt sel in",
      "srt ctx out",
      "srt rec in",
      "srt scr out",
      "srt snk_rec out",
      "part key in",
      "part wr out",
      "part snk_rec out",
      "part ctx out",
      "tbl req in",
      "tbl rsp out",
      "tbl alloc out",
      "tbl park out"
  };

  longint unsigned transfers  [PORTS];
  longint unsigned cfg_beats;

  // The bench starts the design from random state before the first reset
  bit reset_seen;

  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen = 1'b1;

  // A transfer is taken at the edge that ends its cycle, which a unit sees
  // only with its enable high in that cycle
  always @(posedge clk) begin
    if (rst_n && reset_seen) begin
      for (int p = 0; p < PORTS; p++) begin
        if (!port_xfer[p]) continue;
        if (PORT_JOB_ONLY[p] && !cmd_job_units[PORT_GATE[p]]) continue;
        transfers[p]++;
        if (!gate_en[PORT_GATE[p]]) report("stream_gated", $sformatf("(%s)", PORT_NAMES[p]));
      end

      // Broadcast configuration beats
      if (cmd_cfg_valid) begin
        logic [GATES-1:0] need;
        need                = '0;
        need[OMQ_UNITS-1:0] = cmd_job_units;
        need[GATE_CMD]      = 1'b1;
        cfg_beats++;
        if ((need & ~gate_en) != '0)
          report("cfg_units", $sformatf(
                 "(%s low in a configuration beat)", gate_list(need & ~gate_en)));
      end
    end
  end

endmodule
