// ============================================================================
// tb_srt_run_buf.svh : sort buffer arbitration test
// ============================================================================

// ============================================================================
// Harness
// ============================================================================

logic                         bf_rdb_valid = 1'b0;
logic [   OMQ_SRT_SLOT_W-1:0] bf_rdb_slot = '0;
logic [    OMQ_SRT_WAY_W-1:0] bf_rdb_tag = '0;
logic [                  1:0] bf_rda_valid = '0;
logic [   OMQ_SRT_SLOT_W-1:0] bf_rda_slot  [2] = '{default: '0};
logic [    OMQ_SRT_WAY_W-1:0] bf_rda_tag   [2] = '{default: '0};
logic                         bf_wra_urgent = 1'b0;
logic [            BANKS-1:0] bf_wra_mask = '0;
logic [OMQ_SRT_ROWADDR_W-1:0] bf_wra_row = '0;
logic [            ROW_W-1:0] bf_wra_data = '0;
logic                         bf_blk_urgent = 1'b0;
logic [            BANKS-1:0] bf_blk_mask = '0;
logic [   OMQ_SRT_PAGE_W-1:0] bf_blk_page = '0;
logic [            BANKS-1:0] bf_blk_half = '0;
logic [            ROW_W-1:0] bf_blk_data = '0;
wire                          bf_rdb_ready;
wire  [                  1:0] bf_rda_ready;
wire  [            BANKS-1:0] bf_wra_grant;
wire  [            BANKS-1:0] bf_blk_grant;
wire                          bf_rsb_valid;
wire  [    OMQ_SRT_WAY_W-1:0] bf_rsb_tag;
wire  [            REC_W-1:0] bf_rsb_data;
wire  [                  1:0] bf_rsa_valid;
wire  [  2*OMQ_SRT_WAY_W-1:0] bf_rsa_tag;
wire  [          2*REC_W-1:0] bf_rsa_data;

omq_srt_buf u_buf (
  .clk            (clk),
  .rst_n          (rst_n),
  .buf_rdb_valid_i(bf_rdb_valid),
  .buf_rdb_ready_o(bf_rdb_ready),
  .buf_rdb_slot_i (bf_rdb_slot),
  .buf_rdb_tag_i  (bf_rdb_tag),
  .buf_rda_valid_i(bf_rda_valid),
  .buf_rda_ready_o(bf_rda_ready),
  .buf_rda_slot_i ({bf_rda_slot[1], bf_rda_slot[0]}),
  .buf_rda_tag_i  ({bf_rda_tag[1], bf_rda_tag[0]}),
  .buf_wra_urgent_i(bf_wra_urgent),
  .buf_wra_mask_i (bf_wra_mask),
  .buf_wra_row_i  (bf_wra_row),
  .buf_wra_data_i (bf_wra_data),
  .buf_wra_grant_o(bf_wra_grant),
  .buf_blk_urgent_i(bf_blk_urgent),
  .buf_blk_mask_i (bf_blk_mask),
  .buf_blk_page_i (bf_blk_page),
  .buf_blk_half_i (bf_blk_half),
  .buf_blk_data_i (bf_blk_data),
  .buf_blk_grant_o(bf_blk_grant),
  .buf_rsb_valid_o(bf_rsb_valid),
  .buf_rsb_tag_o  (bf_rsb_tag),
  .buf_rsb_data_o (bf_rsb_data),
  .buf_rsa_valid_o(bf_rsa_valid),
  .buf_rsa_tag_o  (bf_rsa_tag),
  .buf_rsa_data_o (bf_rsa_data)
);

// Reference memory and expected returns, each with the cycle it is due
typedef struct {
  longint                    due;
  logic [OMQ_SRT_WAY_W-1:0] tag;
  rec_t                      data;
} bf_ret_t;

rec_t    bf_mem       [SLOTS];
bf_ret_t bf_ret_b     [$];
bf_ret_t bf_ret_a     [2][$];
bit      bf_check = 1'b0;
int      bf_grants    [5];
int      bf_conflicts;
int      bf_write_waits;

// Grants from the priority rule, per bank: 8-way read, 16-way port 0 read,
// block write, sub-run row write, 16-way port 1 read, with urgent writes
// ahead of port 0 and an urgent block write ahead of an urgent row write
always @(posedge clk) begin
  if (bf_check) begin
    bit               exp_rda[2];
    logic [BANKS-1:0] used;
    logic [BANKS-1:0] exp_wra;
    logic [BANKS-1:0] exp_blk;
    used = '0;
    if (bf_rdb_valid) used[bf_rdb_slot[2:0]] = 1'b1;
    exp_rda[0] = bf_rda_valid[0] && !used[bf_rda_slot[0][2:0]] &&
                 !(bf_blk_urgent && bf_blk_mask[bf_rda_slot[0][2:0]]) &&
                 !(bf_wra_urgent && bf_wra_mask[bf_rda_slot[0][2:0]]);
    if (exp_rda[0]) used[bf_rda_slot[0][2:0]] = 1'b1;
    exp_blk = bf_blk_mask & ~used;
    if (!bf_blk_urgent && bf_wra_urgent) exp_blk &= ~bf_wra_mask;
    used |= exp_blk;
    exp_wra = bf_wra_mask & ~used;
    used |= exp_wra;
    exp_rda[1] = bf_rda_valid[1] && !used[bf_rda_slot[1][2:0]];
    if (exp_rda[1]) used[bf_rda_slot[1][2:0]] = 1'b1;
    if (bf_rdb_valid && !bf_rdb_ready) fail("8-way read not granted");
    for (int port = 0; port < 2; port++)
      if (bf_rda_valid[port] && bf_rda_ready[port] != exp_rda[port])
        fail($sformatf("16-way port %0d read grant differs", port));
    if (bf_wra_grant !== exp_wra)
      fail($sformatf("sub-run write grant %b, expected %b", bf_wra_grant, exp_wra));
    if (bf_blk_grant !== exp_blk)
      fail($sformatf("block write grant %b, expected %b", bf_blk_grant, exp_blk));
    for (int port = 0; port < 2; port++)
      if (bf_rda_valid[port] && !exp_rda[port]) bf_conflicts++;
    if ((bf_wra_mask & ~exp_wra) != 0 || (bf_blk_mask & ~exp_blk) != 0) bf_write_waits++;

    // Returns due this cycle
    if (bf_rsb_valid) begin
      if (bf_ret_b.size() == 0 || bf_ret_b[0].due != cycle) fail("unexpected 8-way read return");
      else begin
        if (bf_rsb_tag !== bf_ret_b[0].tag || bf_rsb_data !== bf_ret_b[0].data)
          fail($sformatf("8-way read return tag %0d data %h, expected tag %0d data %h", bf_rsb_tag,
                         bf_rsb_data, bf_ret_b[0].tag, bf_ret_b[0].data));
        void'(bf_ret_b.pop_front());
      end
    end else if (bf_ret_b.size() != 0 && bf_ret_b[0].due == cycle) begin
      fail("8-way read return missing");
      void'(bf_ret_b.pop_front());
    end
    for (int port = 0; port < 2; port++) begin
      logic [OMQ_SRT_WAY_W-1:0] tag;
      rec_t                     data;
      tag  = bf_rsa_tag[port*OMQ_SRT_WAY_W+:OMQ_SRT_WAY_W];
      data = bf_rsa_data[port*REC_W+:REC_W];
      if (bf_rsa_valid[port]) begin
        if (bf_ret_a[port].size() == 0 || bf_ret_a[port][0].due != cycle)
          fail($sformatf("unexpected 16-way port %0d read return", port));
        else begin
          if (tag !== bf_ret_a[port][0].tag || data !== bf_ret_a[port][0].data)
            fail($sformatf("16-way port %0d read return tag %0d data %h, expected tag %0d data %h",
                           port, tag, data, bf_ret_a[port][0].tag, bf_ret_a[port][0].data));
          void'(bf_ret_a[port].pop_front());
        end
      end else if (bf_ret_a[port].size() != 0 && bf_ret_a[port][0].due == cycle) begin
        fail($sformatf("16-way port %0d read return missing", port));
        void'(bf_ret_a[port].pop_front());
      end
    end

    // Reads see the memory before this cycle's writes, which never share a bank
    if (bf_rdb_valid) begin
      bf_ret_b.push_back('{cycle + BUF_LATENCY, bf_rdb_tag, bf_mem[bf_rdb_slot]});
      bf_grants[1]++;
    end
    for (int port = 0; port < 2; port++) begin
      if (exp_rda[port]) begin
        bf_ret_a[port].push_back('{cycle + BUF_LATENCY, bf_rda_tag[port],
                                   bf_mem[bf_rda_slot[port]]});
        bf_grants[2+2*port]++;
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (exp_wra[b]) begin
        bf_mem[bf_wra_row*BANKS+b] = bf_wra_data[b*REC_W+:REC_W];
        bf_grants[3]++;
      end
      if (exp_blk[b]) begin
        bf_mem[{bf_blk_page, bf_blk_half[b]}*BANKS+b] = bf_blk_data[b*REC_W+:REC_W];
        bf_grants[0]++;
      end
    end
  end
end

function automatic rec_t rand_rec();
  return make_rec(rand_key(2), $urandom());
endfunction

// ============================================================================
// Test
// ============================================================================

// Every row is written once by block writes
task automatic buf_fill();
  for (int page = 0; page < PAGES; page++) begin
    for (int half = 0; half < 2; half++) begin
      bf_blk_mask = '1;
      bf_blk_page = page;
      bf_blk_half = {BANKS{half[0]}};
      for (int b = 0; b < BANKS; b++) bf_blk_data[b*REC_W+:REC_W] = rand_rec();
      step();
    end
  end
  bf_blk_mask = '0;
endtask

// All four requesters at random. Reads are held until granted and writes
// until every bank of their mask has been granted, as the sources would.
task automatic buf_traffic(input int cycles);
  bit               got_a[2];
  logic [BANKS-1:0] left_wra;
  logic [BANKS-1:0] left_blk;
  for (int c = 0; c < cycles; c++) begin
    @(posedge clk);
    for (int port = 0; port < 2; port++) got_a[port] = bf_rda_valid[port] && bf_rda_ready[port];
    left_wra = bf_wra_mask & ~bf_wra_grant;
    left_blk = bf_blk_mask & ~bf_blk_grant;
    @(negedge clk);
    bf_rdb_valid = chance(70);
    bf_rdb_slot  = $urandom_range(SLOTS - 1);
    bf_rdb_tag   = $urandom();
    for (int port = 0; port < 2; port++) begin
      if (!bf_rda_valid[port] || got_a[port]) begin
        bf_rda_valid[port] = chance(80);
        bf_rda_slot[port]  = $urandom_range(SLOTS - 1);
        bf_rda_tag[port]   = $urandom();
      end
    end
    bf_wra_mask = left_wra;
    if (left_wra == 0 && chance(40)) begin
      bf_wra_mask = $urandom();
      bf_wra_row  = $urandom_range(OMQ_SRT_BANK_ROWS - 1);
      for (int b = 0; b < BANKS; b++) bf_wra_data[b*REC_W+:REC_W] = rand_rec();
    end
    bf_blk_mask   = left_blk;
    bf_blk_urgent = chance(30);
    bf_wra_urgent = chance(30);
    if (left_blk == 0 && chance(40)) begin
      bf_blk_mask = $urandom();
      bf_blk_page = $urandom_range(PAGES - 1);
      bf_blk_half = $urandom();
      for (int b = 0; b < BANKS; b++) bf_blk_data[b*REC_W+:REC_W] = rand_rec();
    end
  end
endtask

task automatic buf_quiet();
  bf_rdb_valid = 1'b0;
  bf_rda_valid = '0;
  bf_wra_mask  = '0;
  bf_blk_mask  = '0;
endtask

task automatic buf_drained();
  step(BUF_LATENCY + 2);
  if (bf_ret_a[0].size() != 0 || bf_ret_a[1].size() != 0 || bf_ret_b.size() != 0)
    fail("read returns outstanding at the end");
  bf_check = 1'b0;
endtask

task automatic test_buf();
  bf_check = 1'b1;
  buf_fill();
  buf_traffic(20000);
  buf_quiet();
  buf_drained();
  $display("buffer: 8-way reads %0d, 16-way reads %0d and %0d, sub-run writes %0d, block writes %0d",
           bf_grants[1], bf_grants[2], bf_grants[4], bf_grants[3], bf_grants[0]);
  $display("buffer: %0d read bank conflicts, %0d cycles with a write waiting", bf_conflicts,
           bf_write_waits);
  if (bf_conflicts == 0 || bf_write_waits == 0 || bf_grants[0] == 0 || bf_grants[3] == 0 ||
      bf_grants[4] == 0)
    fail("arbitration cases not reached");
endtask

// Reset in mid-traffic, with returns checked through the reset. The bank
// contents survive it. Every port reads in the first cycle after the
// release, and the returns of those reads are checked like any other.
task automatic test_buf_reset();
  int resets = 0;
  int first_reads = 0;
  bf_check = 1'b1;
  buf_fill();
  for (int round = 0; round < 12; round++) begin
    buf_traffic($urandom_range(50, 1500));

    // Reads granted before the reset never return
    rst_n = 1'b0;
    buf_quiet();
    bf_ret_b.delete();
    bf_ret_a[0].delete();
    bf_ret_a[1].delete();
    resets++;
    step($urandom_range(1, 4));

    rst_n        = 1'b1;
    bf_rdb_valid = 1'b1;
    bf_rdb_slot  = $urandom_range(SLOTS - 1);
    bf_rdb_tag   = $urandom();
    for (int port = 0; port < 2; port++) begin
      bf_rda_valid[port] = 1'b1;
      bf_rda_slot[port]  = $urandom_range(SLOTS - 1);
      bf_rda_tag[port]   = $urandom();
    end
    first_reads += 3;
  end
  buf_traffic(200);
  buf_quiet();
  buf_drained();
  $display("buffer: %0d resets in traffic, %0d reads in the first cycle after a reset", resets,
           first_reads);
endtask
