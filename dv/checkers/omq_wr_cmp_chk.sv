// ============================================================================
// omq_wr_cmp_chk.sv : FILTER compaction capacity and row order checker
// ============================================================================

module omq_wr_cmp_chk (
  input logic         clk,
  input logic         rst_n,
  input logic         cmp_clear_i,
  input logic         cmp_stall_i,
  input logic         cmp_cap_load_i,
  input logic [ 31:0] cmp_cap_i,
  input logic         cmp_rows_clear_i,
  input logic         cmp_sel_en_o,
  input logic [255:0] cmp_sel_data_o,
  input logic [  5:0] cmp_sel_bytes_o,
  input logic [ 31:0] cmp_rows_o,
  input logic         cmp_empty_o
);

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  localparam int ROW_BYTES = 4;

  // ==========================================================================
  // Job state
  // ==========================================================================

  // The header loads CAPACITY before the first phase of its job clears the
  // row count, so the checks of a job run from that clear to the next load.
  logic [31:0] cap_loaded;
  logic [31:0] cap_job;
  logic        armed;
  logic        exact;
  logic [32:0] passed;
  logic        seen_row;
  logic [31:0] last_row;

  logic        sel_take;
  int          sel_rows;

  assign sel_take = cmp_sel_en_o && !cmp_stall_i;
  assign sel_rows = int'(cmp_sel_bytes_o) / ROW_BYTES;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed    <= 1'b0;
      exact    <= 1'b0;
      passed   <= '0;
      seen_row <= 1'b0;
    end else begin
      if (cmp_cap_load_i) begin
        cap_loaded <= cmp_cap_i;
        armed      <= 1'b0;
      end else if (cmp_rows_clear_i) begin
        cap_job  <= cap_loaded;
        armed    <= 1'b1;
        exact    <= 1'b1;
        passed   <= '0;
        seen_row <= 1'b0;
      end else if (armed) begin
        // A flush drops beats already counted, so the count is no longer exact
        if (cmp_clear_i) exact <= 1'b0;
        if (sel_take) begin
          logic        seen;
          logic [31:0] prev;
          seen = seen_row;
          prev = last_row;
          for (int row = 0; row < sel_rows; row++) begin
            logic [31:0] row_id;
            row_id = cmp_sel_data_o[row*32+:32];
            a_row_order :
            assert (!seen || (row_id > prev))
            else
              $error(
                  "omq_wr_cmp_chk: row %0d passed after row %0d, not in ascending order",
                  row_id,
                  prev
              );
            seen = 1'b1;
            prev = row_id;
          end
          seen_row <= seen;
          last_row <= prev;
          passed   <= passed + 33'(sel_rows);
        end
      end
    end
  end

  // ==========================================================================
  // Capacity
  // ==========================================================================

  // An output region holds at most CAPACITY records, and the record count of
  // the job counts the records passed to the selection vector.
  a_passed_cap :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) armed |-> passed <= 33'(cap_job))
  else $error("omq_wr_cmp_chk: %0d rows passed with CAPACITY %0d", passed, cap_job);

  a_rows_cap :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    armed && !cmp_rows_clear_i |-> cmp_rows_o <= cap_job)
  else $error("omq_wr_cmp_chk: row count %0d above CAPACITY %0d", cmp_rows_o, cap_job);

  a_rows_passed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    armed && exact && cmp_empty_o && !cmp_rows_clear_i |-> 33'(cmp_rows_o) == passed)
  else $error("omq_wr_cmp_chk: row count %0d, %0d rows passed", cmp_rows_o, passed);

endmodule
