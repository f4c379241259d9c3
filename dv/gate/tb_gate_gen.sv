// ============================================================================
// tb_gate_gen.sv : filter job and expected image for the gate test
// ============================================================================

module tb_gate_gen;

  import omq_ref_pkg::*;
  import omq_gen_pkg::*;

  localparam bit [31:0] CAPS = 32'h0000_007F;
  localparam longint unsigned WIN_BASE = 64'h0000_1000_0000;
  localparam longint unsigned WIN_BYTES = 64'h0000_4000_0000;
  localparam longint unsigned RING_BASE = 64'h0000_0010_0000;
  localparam longint unsigned RING_CMPL = 64'h0000_0018_0000;
  localparam int unsigned RING_LOG2 = 5;
  localparam int unsigned ROWS = 100;
  localparam int unsigned COLUMNS = 2;

  omq_mem_t        mem;
  omq_mem_t        exp_data;
  omq_mask_t       exp_mask;
  omq_region_t     dontcare  [$];
  omq_region_t     used      [$];
  omq_gen_knobs_t  knobs;
  omq_gen_info_t   info;
  byte unsigned    status;
  longint unsigned rows_out;
  int unsigned     mem_lines;
  int unsigned     seed;
  string           out_dir;

  function automatic int open_file(input string name);
    int fd;
    fd = $fopen({out_dir, "/", name}, "w");
    if (fd == 0) begin
      $display("ERROR cannot open %s/%s", out_dir, name);
      $fatal(1);
    end
    return fd;
  endfunction

  initial begin
    int fd;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("OUT=%s", out_dir)) out_dir = ".";
    void'($urandom(seed));
    omq_gen_seed(seed);

    // One nullable INT32 column and one more, both projected
    knobs           = omq_gen_default_knobs();
    knobs.win_base  = WIN_BASE;
    knobs.win_bytes = WIN_BYTES;
    knobs.sel_pct   = 50;
    omq_gen_uniform(mem, used, knobs, RING_BASE, ROWS, COLUMNS, OMQ_TYPE_INT32, 1'b1, 1'b1, info);

    // Input image, taken before the model writes its results into mem
    fd = open_file("mem.hex");
    foreach (mem[key]) $fdisplay(fd, "%016h %064h", key, mem[key]);
    $fclose(fd);
    mem_lines = mem.size();

    omq_ref_run(mem, RING_BASE, 0, 0, RING_CMPL, CAPS, exp_data, exp_mask, dontcare, status,
                rows_out);
    $display("job: %s", info.text);
    $display("model: status %02h, %0d of %0d rows, %0d memory lines, %0d expected lines", status,
             rows_out, ROWS, mem_lines, exp_mask.size());

    // A job that writes no rows would leave the write path untested
    if (status != OMQ_ST_OK || rows_out == 0) begin
      $display("ERROR the job must end OK with rows selected");
      $display("TEST FAILED");
      $fatal(1);
    end

    fd = open_file("exp.hex");
    foreach (exp_mask[key]) $fdisplay(fd, "%016h %064h %08h", key, exp_data[key], exp_mask[key]);
    $fclose(fd);

    fd = open_file("dontcare.hex");
    foreach (dontcare[i]) $fdisplay(fd, "%016h %016h", dontcare[i].base, dontcare[i].bytes);
    $fclose(fd);

    fd = open_file("job.txt");
    $fdisplay(fd, "%016h %0d %016h %0d %0d %0d", RING_BASE, RING_LOG2, RING_CMPL, mem_lines,
              exp_mask.size(), dontcare.size());
    $fclose(fd);

    $display("TEST PASSED");
    $finish;
  end

endmodule
