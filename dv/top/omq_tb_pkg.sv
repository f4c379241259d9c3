// ============================================================================
// omq_tb_pkg.sv : shared memory image and testbench helpers
// ============================================================================

package omq_tb_pkg;

  import omq_ref_pkg::*;

  // Error injection region
  typedef struct {
    longint unsigned base;
    longint unsigned bytes;
    bit [1:0]        resp;
    bit              write;
  } tb_err_region_t;

  // Memory image, write log and error regions
  omq_mem_t        tb_mem;
  omq_mask_t       tb_wr_log;
  tb_err_region_t  tb_err_regions[$];
  omq_region_t     bw_regions[$];
  longint unsigned tb_wr_bytes;
  int unsigned     tb_errors;

  // Answers to a Q-channel request
  typedef enum int {
    QCH_NONE,
    QCH_ACCEPTED,
    QCH_DENIED
  } qch_resp_t;

  // Error reporting
  function automatic void tb_error(input string msg);
    tb_errors++;
    $display("ERROR %0t %s", $time, msg);
  endfunction

  // Error regions
  function automatic void err_add(input longint unsigned base, input longint unsigned bytes,
                                  input bit [1:0] resp, input bit write);
    tb_err_region_t region;
    region.base  = base;
    region.bytes = bytes;
    region.resp  = resp;
    region.write = write;
    tb_err_regions.push_back(region);
  endfunction

  function automatic void err_clear();
    tb_err_regions.delete();
  endfunction

  function automatic bit [1:0] err_lookup(input longint unsigned addr, input longint unsigned bytes,
                                          input bit write);
    foreach (tb_err_regions[i]) begin
      if (tb_err_regions[i].write == write &&
          addr < tb_err_regions[i].base + tb_err_regions[i].bytes &&
          tb_err_regions[i].base < addr + bytes)
        return tb_err_regions[i].resp;
    end
    return 2'b00;
  endfunction

  // Write log
  function automatic void wr_log_clear();
    tb_wr_log.delete();
    tb_wr_bytes = 0;
  endfunction

  function automatic bit in_regions(input longint unsigned addr, ref omq_region_t regions[$]);
    foreach (regions[i])
    if (addr >= regions[i].base && addr < regions[i].base + regions[i].bytes) return 1'b1;
    return 1'b0;
  endfunction

  // Compare memory with the expected image and check the write log against
  // the expected bytes and don't-care regions. Returns the number of errors.
  function automatic int check_image(input string tag, ref omq_mem_t exp_data,
                                     ref omq_mask_t exp_mask, ref omq_region_t dontcare[$]);
    int                      mismatches = 0;
    longint unsigned         key;
    bit              [255:0] seen;
    bit              [ 31:0] written;

    // Expected bytes written and equal
    foreach (exp_mask[k]) begin
      key     = k;
      seen    = tb_mem.exists(key) ? tb_mem[key] : '0;
      written = tb_wr_log.exists(key) ? tb_wr_log[key] : '0;
      for (int b = 0; b < 32; b++) begin
        if (!exp_mask[key][b]) continue;
        if (in_regions(key * 32 + b, dontcare)) continue;
        if (!written[b] || seen[b*8+:8] != exp_data[key][b*8+:8]) begin
          if (mismatches < 16)
            tb_error($sformatf(
                     "%s byte 0x%0h: expected %02h seen %02h%s",
                     tag,
                     key * 32 + b,
                     exp_data[key][b*8+:8],
                     seen[b*8+:8],
                     written[b] ? "" : " (not written)"
                     ));
          mismatches++;
        end
      end
    end

    // Nothing else written
    foreach (tb_wr_log[k]) begin
      key = k;
      for (int b = 0; b < 32; b++) begin
        if (!tb_wr_log[key][b]) continue;
        if (exp_mask.exists(key) && exp_mask[key][b]) continue;
        if (in_regions(key * 32 + b, dontcare)) continue;
        if (mismatches < 16)
          tb_error($sformatf("%s byte 0x%0h written outside the expected bytes", tag, key * 32 + b
                   ));
        mismatches++;
      end
    end

    if (mismatches >= 16) tb_error($sformatf("%s %0d byte mismatches in all", tag, mismatches));
    return mismatches;
  endfunction

endpackage
