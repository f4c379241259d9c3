// ============================================================================
// omq_pwr_gates.svh : gate names and reporting of the power checkers
// ============================================================================

// Gate order: the phase-interface unit numbers, then omq_tbl and omq_cmd
localparam int GATES = OMQ_UNITS + 2;
localparam int GATE_TBL = OMQ_UNITS;
localparam int GATE_CMD = OMQ_UNITS + 1;

localparam string GATE_NAMES[GATES] = '{
    "rd",
    "flt",
    "wr",
    "like",
    "hsh",
    "join",
    "agg",
    "srt",
    "part",
    "tbl",
    "cmd"
};

int fail_count;
int caught     [string];

task automatic report(input string rule, input string detail = "");
  fail_count++;
  caught[rule]++;
  if (SELFTEST) $display("[%0t] %m caught %s %s", $time, rule, detail);
  else $error("%m: %s %s", rule, detail);
endtask

function automatic string gate_list(input logic [GATES-1:0] gates);
  string text = "";
  for (int g = 0; g < GATES; g++) if (gates[g]) text = {text, text == "" ? "" : " ", GATE_NAMES[g]};
  return text;
endfunction
