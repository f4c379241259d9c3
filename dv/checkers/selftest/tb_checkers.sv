// ============================================================================
// tb_checkers.sv : legal and violating traffic for the bound checkers
// ============================================================================

module tb_checkers;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #5 clk = ~clk;

  // ==========================================================================
  // Stream checker
  // ==========================================================================

  logic       st_valid = 1'b0;
  logic       st_ready = 1'b0;
  logic [7:0] st_data = '0;

  omq_stream_chk #(
    .WIDTH   (8),
    .SELFTEST(1'b1)
  ) u_stream_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(st_valid),
    .ready_i(st_ready),
    .data_i (st_data)
  );

  // ==========================================================================
  // FIFO checker: real FIFOs for legal traffic, a driven one for faults
  // ==========================================================================

  localparam int FIFO_CASES = 4;
  localparam int FIFO_DEPTHS[FIFO_CASES] = '{2, 3, 4, 7};

  logic [FIFO_CASES-1:0] ff_in_valid = '0;
  logic [FIFO_CASES-1:0] ff_out_ready = '0;
  logic [          15:0] ff_in_data = '0;
  logic [FIFO_CASES-1:0] ff_in_ready;
  logic [FIFO_CASES-1:0] ff_out_valid;
  int                    ff_legal_fails;
  int                    ff_popped;

  for (genvar idx = 0; idx < FIFO_CASES; idx++) begin : g_fifo
    localparam int DEPTH = FIFO_DEPTHS[idx];
    localparam int LEVEL_W = $clog2(DEPTH + 1);

    logic [       15:0] out_data;
    logic [LEVEL_W-1:0] level;

    omq_fifo #(
      .WIDTH  (16),
      .DEPTH  (DEPTH),
      .LEVEL_W(LEVEL_W)
    ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (ff_in_valid[idx]),
      .in_ready_o (ff_in_ready[idx]),
      .in_data_i  (ff_in_data),
      .out_valid_o(ff_out_valid[idx]),
      .out_ready_i(ff_out_ready[idx]),
      .out_data_o (out_data),
      .level_o    (level)
    );

    omq_fifo_chk #(
      .WIDTH   (16),
      .DEPTH   (DEPTH),
      .LEVEL_W (LEVEL_W),
      .SELFTEST(1'b1)
    ) u_fifo_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (ff_in_valid[idx]),
      .in_ready_o (ff_in_ready[idx]),
      .in_data_i  (ff_in_data),
      .out_valid_o(ff_out_valid[idx]),
      .out_ready_i(ff_out_ready[idx]),
      .out_data_o (out_data),
      .level_o    (level)
    );
  end

  logic       fd_in_valid = 1'b0;
  logic       fd_in_ready = 1'b0;
  logic [7:0] fd_in_data = '0;
  logic       fd_out_valid = 1'b0;
  logic       fd_out_ready = 1'b0;
  logic [7:0] fd_out_data = '0;
  logic [2:0] fd_level = '0;

  omq_fifo_chk #(
    .WIDTH   (8),
    .DEPTH   (4),
    .LEVEL_W (3),
    .SELFTEST(1'b1)
  ) u_fifo_fault_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (fd_in_valid),
    .in_ready_o (fd_in_ready),
    .in_data_i  (fd_in_data),
    .out_valid_o(fd_out_valid),
    .out_ready_i(fd_out_ready),
    .out_data_o (fd_out_data),
    .level_o    (fd_level)
  );

  // ==========================================================================
  // AXI4-Lite slave checker
  // ==========================================================================

  logic        sl_awvalid = 1'b0;
  logic        sl_awready = 1'b0;
  logic        sl_wvalid = 1'b0;
  logic        sl_wready = 1'b0;
  logic        sl_bvalid = 1'b0;
  logic        sl_bready = 1'b0;
  logic [ 1:0] sl_bresp = '0;
  logic        sl_arvalid = 1'b0;
  logic        sl_arready = 1'b0;
  logic        sl_rvalid = 1'b0;
  logic        sl_rready = 1'b0;
  logic [31:0] sl_rdata = '0;
  logic [ 1:0] sl_rresp = '0;

  omq_axil_slave_chk #(
    .SELFTEST(1'b1)
  ) u_axil_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (12'h010),
    .s_axil_awvalid(sl_awvalid),
    .s_axil_awready(sl_awready),
    .s_axil_wdata  (32'h0),
    .s_axil_wstrb  (4'hF),
    .s_axil_wvalid (sl_wvalid),
    .s_axil_wready (sl_wready),
    .s_axil_bresp  (sl_bresp),
    .s_axil_bvalid (sl_bvalid),
    .s_axil_bready (sl_bready),
    .s_axil_araddr (12'h000),
    .s_axil_arvalid(sl_arvalid),
    .s_axil_arready(sl_arready),
    .s_axil_rdata  (sl_rdata),
    .s_axil_rresp  (sl_rresp),
    .s_axil_rvalid (sl_rvalid),
    .s_axil_rready (sl_rready)
  );

  // ==========================================================================
  // AXI4 master checker
  // ==========================================================================

  logic [  5:0] mx_awid = '0;
  logic [ 47:0] mx_awaddr = '0;
  logic [  7:0] mx_awlen = '0;
  logic [  2:0] mx_awsize = 3'd5;
  logic [  1:0] mx_awburst = 2'b01;
  logic         mx_awvalid = 1'b0;
  logic         mx_awready = 1'b0;
  logic [255:0] mx_wdata = '0;
  logic         mx_wlast = 1'b0;
  logic         mx_wvalid = 1'b0;
  logic         mx_wready = 1'b0;
  logic         mx_bvalid = 1'b0;
  logic         mx_bready = 1'b1;
  logic [  5:0] mx_arid = '0;
  logic [ 47:0] mx_araddr = '0;
  logic [  7:0] mx_arlen = '0;
  logic [  2:0] mx_arsize = 3'd5;
  logic         mx_arvalid = 1'b0;
  logic         mx_arready = 1'b0;
  logic [  5:0] mx_rid = '0;
  logic         mx_rlast = 1'b0;
  logic         mx_rvalid = 1'b0;
  logic         mx_rready = 1'b1;

  omq_axi4_master_chk #(
    .SELFTEST(1'b1)
  ) u_axi4_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (mx_awid),
    .m_axi_awaddr (mx_awaddr),
    .m_axi_awlen  (mx_awlen),
    .m_axi_awsize (mx_awsize),
    .m_axi_awburst(mx_awburst),
    .m_axi_awcache(4'b0011),
    .m_axi_awprot (3'b000),
    .m_axi_awvalid(mx_awvalid),
    .m_axi_awready(mx_awready),
    .m_axi_wdata  (mx_wdata),
    .m_axi_wstrb  ('1),
    .m_axi_wlast  (mx_wlast),
    .m_axi_wvalid (mx_wvalid),
    .m_axi_wready (mx_wready),
    .m_axi_bid    (6'd0),
    .m_axi_bresp  (2'b00),
    .m_axi_bvalid (mx_bvalid),
    .m_axi_bready (mx_bready),
    .m_axi_arid   (mx_arid),
    .m_axi_araddr (mx_araddr),
    .m_axi_arlen  (mx_arlen),
    .m_axi_arsize (mx_arsize),
    .m_axi_arburst(2'b01),
    .m_axi_arcache(4'b0011),
    .m_axi_arprot (3'b000),
    .m_axi_arvalid(mx_arvalid),
    .m_axi_arready(mx_arready),
    .m_axi_rid    (mx_rid),
    .m_axi_rdata  ('0),
    .m_axi_rresp  (2'b00),
    .m_axi_rlast  (mx_rlast),
    .m_axi_rvalid (mx_rvalid),
    .m_axi_rready (mx_rready)
  );

  // ==========================================================================
  // Completion record checker, on the AXI4 signals above
  // ==========================================================================

  logic [ 5:0] mx_bid = '0;
  logic        cm_valid = 1'b0;
  logic        cm_ready = 1'b0;
  logic [47:0] cm_addr = '0;

  omq_cmpl_chk #(
    .SELFTEST(1'b1)
  ) u_cmpl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awid    (mx_awid),
    .m_axi_awaddr  (mx_awaddr),
    .m_axi_awvalid (mx_awvalid),
    .m_axi_awready (mx_awready),
    .m_axi_bid     (mx_bid),
    .m_axi_bvalid  (mx_bvalid),
    .m_axi_bready  (mx_bready),
    .m_axi_arvalid (mx_arvalid),
    .m_axi_arready (mx_arready),
    .m_axi_rlast   (mx_rlast),
    .m_axi_rvalid  (mx_rvalid),
    .m_axi_rready  (mx_rready),
    .cmd_cmpl_valid(cm_valid),
    .cmd_cmpl_ready(cm_ready),
    .cmd_cmpl_addr (cm_addr)
  );

  // ==========================================================================
  // Group update checker
  // ==========================================================================

  `include "omq_tbl.vh"

  logic          ag_cfg_valid = 1'b0;
  logic [   6:0] ag_cfg_index = '0;
  logic [ 255:0] ag_cfg_data = '0;
  logic          ag_start = 1'b0;
  logic [   3:0] ag_mode = '0;
  logic          ag_flush = 1'b0;
  logic          ag_done = 1'b0;
  logic          ag_key_valid = 1'b0;
  logic [   1:0] ag_key_lanes = '0;
  logic [ 255:0] ag_key_data = '0;
  logic [   7:0] ag_key_null = '0;
  logic [ 383:0] ag_key_agg = '0;
  logic [   5:0] ag_key_agg_null = '0;
  logic          ag_key_ready = 1'b0;
  logic [   3:0] ag_req_valid = '0;
  logic [   3:0] ag_req_write = '0;
  logic [   3:0] ag_req_pair = '0;
  logic [  55:0] ag_req_entry = '0;
  logic [2047:0] ag_req_wdata = '0;
  logic [   3:0] ag_req_ready = '0;

  omq_agg_chk #(
    .SELFTEST(1'b1)
  ) u_agg_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cmd_cfg_valid_i   (ag_cfg_valid),
    .cmd_cfg_index_i   (ag_cfg_index),
    .cmd_cfg_data_i    (ag_cfg_data),
    .cmd_phase_start_i (ag_start),
    .cmd_phase_mode_i  (ag_mode),
    .cmd_phase_flush_i (ag_flush),
    .agg_done_o        (ag_done),
    .hsh_key_valid_i   (ag_key_valid),
    .hsh_key_lanes_i   (ag_key_lanes),
    .hsh_key_data_i    (ag_key_data),
    .hsh_key_null_i    (ag_key_null),
    .hsh_key_agg_i     (ag_key_agg),
    .hsh_key_agg_null_i(ag_key_agg_null),
    .agg_key_ready_o   (ag_key_ready),
    .agg_req_valid_o   (ag_req_valid),
    .agg_req_write_o   (ag_req_write),
    .agg_req_pair_o    (ag_req_pair),
    .agg_req_entry_o   (ag_req_entry),
    .agg_req_wdata_o   (ag_req_wdata),
    .tbl_req_ready_i   (ag_req_ready)
  );

  // ==========================================================================
  // Q-channel accept checker, gated build rules included
  // ==========================================================================

  logic qc_qacceptn = 1'b0;
  logic qc_qactive = 1'b0;
  logic qc_awvalid = 1'b0;
  logic qc_awready = 1'b0;
  logic qc_wvalid = 1'b0;
  logic qc_wready = 1'b0;
  logic qc_bvalid = 1'b0;
  logic qc_bready = 1'b0;
  logic qc_arvalid = 1'b0;
  logic qc_arready = 1'b0;
  logic qc_rvalid = 1'b0;
  logic qc_rready = 1'b0;
  logic qc_rlast = 1'b0;
  logic ql_awvalid = 1'b0;
  logic ql_awready = 1'b0;
  logic ql_wvalid = 1'b0;
  logic ql_wready = 1'b0;
  logic ql_bvalid = 1'b0;
  logic ql_bready = 1'b0;
  logic ql_arvalid = 1'b0;
  logic ql_arready = 1'b0;
  logic ql_rvalid = 1'b0;
  logic ql_rready = 1'b0;

  omq_qch_chk #(
    .SELFTEST(1'b1),
    .GATED   (1'b1)
  ) u_qch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .qacceptn      (qc_qacceptn),
    .qactive       (qc_qactive),
    .m_axi_awvalid (qc_awvalid),
    .m_axi_awready (qc_awready),
    .m_axi_wvalid  (qc_wvalid),
    .m_axi_wready  (qc_wready),
    .m_axi_bvalid  (qc_bvalid),
    .m_axi_bready  (qc_bready),
    .m_axi_arvalid (qc_arvalid),
    .m_axi_arready (qc_arready),
    .m_axi_rvalid  (qc_rvalid),
    .m_axi_rready  (qc_rready),
    .m_axi_rlast   (qc_rlast),
    .s_axil_awvalid(ql_awvalid),
    .s_axil_awready(ql_awready),
    .s_axil_wvalid (ql_wvalid),
    .s_axil_wready (ql_wready),
    .s_axil_bvalid (ql_bvalid),
    .s_axil_bready (ql_bready),
    .s_axil_arvalid(ql_arvalid),
    .s_axil_arready(ql_arready),
    .s_axil_rvalid (ql_rvalid),
    .s_axil_rready (ql_rready)
  );

  // ==========================================================================
  // Clock gate checker, with gated clocks modelled as latch and AND
  // ==========================================================================

  logic         pw_qacceptn = 1'b0;
  logic [ 10:0] pw_en = '0;
  logic [ 10:0] pw_test_en = '0;
  logic [ 10:0] pw_glitch = '0;
  logic [ 10:0] pw_en_latch;
  logic [ 10:0] pw_gclk;
  logic         pw_job = 1'b0;
  logic         pw_cfg_valid = 1'b0;
  logic [  6:0] pw_cfg_index = '0;
  logic [255:0] pw_cfg_data = '0;

  always_latch if (!clk) pw_en_latch = pw_en | pw_test_en;
  assign pw_gclk = ({11{clk}} & pw_en_latch) | pw_glitch;

  omq_pwr_chk #(
    .SELFTEST(1'b1)
  ) u_pwr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .qacceptn     (pw_qacceptn),
    .gate_en      (pw_en),
    .gate_test_en (pw_test_en),
    .gate_clk     (pw_gclk),
    .cmd_job      (pw_job),
    .cmd_cfg_valid(pw_cfg_valid),
    .cmd_cfg_index(pw_cfg_index),
    .cmd_cfg_data (pw_cfg_data)
  );

  // ==========================================================================
  // Configuration bus checker
  // ==========================================================================

  logic       cf_cfg_valid = 1'b0;
  logic [6:0] cf_cfg_index = '0;
  logic       cf_start = 1'b0;
  logic       cf_drain = 1'b0;
  logic       cf_flush = 1'b0;
  logic       cf_wr_flush = 1'b0;
  logic [8:0] cf_done = '0;
  logic [8:0] cf_ack = '0;

  omq_cfg_chk #(
    .SELFTEST(1'b1)
  ) u_cfg_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_cfg_valid_o  (cf_cfg_valid),
    .cmd_cfg_index_o  (cf_cfg_index),
    .cmd_phase_start_o(cf_start),
    .cmd_phase_drain_o(cf_drain),
    .cmd_phase_flush_o(cf_flush),
    .cmd_wr_flush_o   (cf_wr_flush),
    .unit_done_i      (cf_done),
    .unit_ack_i       (cf_ack)
  );

  // ==========================================================================
  // Hash table checker, with responses from a model of the read latency
  // ==========================================================================

  localparam int TT_PORTS = 4;
  localparam int TT_IDX_W = 6;
  localparam int TT_PAIR_W = 8;
  localparam int TT_TAG_W = 3;
  localparam int TT_PLACES = 4;
  localparam int TT_RD_LAT = 3;
  localparam logic [3:0] TT_BUILD_A = 4'd1;
  localparam logic [3:0] TT_PROBE = 4'd3;
  localparam logic [3:0] TT_AGGREGATE = 4'd6;

  logic                          tt_start = 1'b0;
  logic [                   3:0] tt_mode = '0;
  logic                          tt_flush = 1'b0;
  logic                          tt_busy = 1'b0;
  logic [          TT_PORTS-1:0] tt_req_valid = '0;
  logic [          TT_PORTS-1:0] tt_req_write = '0;
  logic [          TT_PORTS-1:0] tt_req_pair = '0;
  logic [          TT_PORTS-1:0] tt_req_lock = '0;
  logic [          TT_PORTS-1:0] tt_req_unlock = '0;
  logic [ TT_PORTS*TT_IDX_W-1:0] tt_req_entry = '0;
  logic [TT_PORTS*TT_PAIR_W-1:0] tt_req_wdata = '0;
  logic [ TT_PORTS*TT_TAG_W-1:0] tt_req_tag = '0;
  logic [          TT_PORTS-1:0] tt_req_ready = '0;
  logic [          TT_PORTS-1:0] tt_rsp_valid;
  logic [ TT_PORTS*TT_TAG_W-1:0] tt_rsp_tag;
  logic [                   1:0] tt_alloc_valid = '0;
  logic [        2*TT_IDX_W-1:0] tt_alloc_entry = '0;
  logic [                   1:0] tt_alloc_take = '0;
  logic [         TT_PLACES-1:0] tt_lock_valid = '0;
  logic [TT_PLACES*TT_IDX_W-1:0] tt_lock_entry = '0;
  logic                          tt_bmp_room = 1'b1;
  logic [                   4:0] tt_bmp_level = '0;

  // With tt_rsp_model clear, the bench drives the response itself
  bit                            tt_rsp_model = 1'b1;
  logic [          TT_PORTS-1:0] tt_rsp_valid_drv = '0;
  logic [ TT_PORTS*TT_TAG_W-1:0] tt_rsp_tag_drv = '0;
  logic [          TT_PORTS-1:0] tt_read_pipe          [TT_RD_LAT];
  logic [ TT_PORTS*TT_TAG_W-1:0] tt_tag_pipe           [TT_RD_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_read_pipe <= '{default: '0};
    end else begin
      tt_read_pipe[0] <= tt_req_valid & tt_req_ready & ~tt_req_write & ~tt_req_unlock;
      for (int stage = 1; stage < TT_RD_LAT; stage++) tt_read_pipe[stage] <= tt_read_pipe[stage-1];
    end
  end

  always @(posedge clk) begin
    tt_tag_pipe[0] <= tt_req_tag;
    for (int stage = 1; stage < TT_RD_LAT; stage++) tt_tag_pipe[stage] <= tt_tag_pipe[stage-1];
  end

  assign tt_rsp_valid = tt_rsp_model ? tt_read_pipe[TT_RD_LAT-1] : tt_rsp_valid_drv;
  assign tt_rsp_tag   = tt_rsp_model ? tt_tag_pipe[TT_RD_LAT-1] : tt_rsp_tag_drv;

  omq_tbl_chk #(
    .PORTS   (TT_PORTS),
    .LANES   (2),
    .IDX_W   (TT_IDX_W),
    .PAIR_W  (TT_PAIR_W),
    .TAG_W   (TT_TAG_W),
    .PLACES  (TT_PLACES),
    .RD_LAT  (TT_RD_LAT),
    .MODE_W  (4),
    .SELFTEST(1'b1)
  ) u_tbl_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_phase_start_i(tt_start),
    .cmd_phase_mode_i (tt_mode),
    .cmd_phase_flush_i(tt_flush),
    .tbl_busy_o       (tt_busy),
    .tbl_req_valid_i  (tt_req_valid),
    .tbl_req_write_i  (tt_req_write),
    .tbl_req_pair_i   (tt_req_pair),
    .tbl_req_lock_i   (tt_req_lock),
    .tbl_req_unlock_i (tt_req_unlock),
    .tbl_req_entry_i  (tt_req_entry),
    .tbl_req_wdata_i  (tt_req_wdata),
    .tbl_req_tag_i    (tt_req_tag),
    .tbl_req_ready_o  (tt_req_ready),
    .tbl_rsp_valid_o  (tt_rsp_valid),
    .tbl_rsp_tag_o    (tt_rsp_tag),
    .tbl_alloc_valid_o(tt_alloc_valid),
    .tbl_alloc_entry_o(tt_alloc_entry),
    .tbl_alloc_take_i (tt_alloc_take),
    .lock_valid_i     (tt_lock_valid),
    .lock_entry_i     (tt_lock_entry),
    .bmp_room_i       (tt_bmp_room),
    .bmp_level_i      (tt_bmp_level)
  );

  // ==========================================================================
  // Common steps
  // ==========================================================================

  task automatic step(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_all();
    rst_n                                                                   = 1'b0;
    st_valid                                                                = 1'b0;
    st_ready                                                                = 1'b0;
    ff_in_valid                                                             = '0;
    ff_out_ready                                                            = '0;
    {fd_in_valid, fd_in_ready, fd_out_valid, fd_out_ready, fd_level}        = '0;
    {sl_awvalid, sl_awready, sl_wvalid, sl_wready, sl_bvalid, sl_bready}    = '0;
    {sl_arvalid, sl_arready, sl_rvalid, sl_rready}                          = '0;
    {mx_awvalid, mx_awready, mx_wvalid, mx_wready, mx_wlast, mx_bvalid}     = '0;
    {mx_arvalid, mx_arready, mx_rvalid, mx_rlast}                           = '0;
    mx_awsize                                                               = 3'd5;
    mx_arsize                                                               = 3'd5;
    mx_awburst                                                              = 2'b01;
    mx_bready                                                               = 1'b1;
    mx_rready                                                               = 1'b1;
    {ag_cfg_valid, ag_start, ag_flush, ag_done}                             = '0;
    {ag_key_valid, ag_key_ready}                                            = '0;
    {ag_req_valid, ag_req_write, ag_req_pair, ag_req_ready}                 = '0;
    {cm_valid, cm_ready}                                                    = '0;
    mx_bid                                                                  = '0;
    {qc_qacceptn, qc_qactive, qc_awvalid, qc_awready, qc_wvalid, qc_wready} = '0;
    {qc_bvalid, qc_bready, qc_arvalid, qc_arready, qc_rvalid, qc_rready}    = '0;
    qc_rlast                                                                = 1'b0;
    {ql_awvalid, ql_awready, ql_wvalid, ql_wready, ql_bvalid, ql_bready}    = '0;
    {ql_arvalid, ql_arready, ql_rvalid, ql_rready}                          = '0;
    {pw_en, pw_test_en, pw_glitch}                                          = '0;
    {pw_qacceptn, pw_job, pw_cfg_valid}                                     = '0;
    {cf_cfg_valid, cf_start, cf_drain, cf_flush, cf_wr_flush}               = '0;
    {cf_done, cf_ack}                                                       = '0;
    {tt_start, tt_flush, tt_busy, tt_req_ready, tt_alloc_valid}             = '0;
    {tt_req_valid, tt_req_write, tt_req_pair, tt_req_lock, tt_req_unlock}   = '0;
    {tt_alloc_take, tt_lock_valid, tt_rsp_valid_drv}                        = '0;
    tt_rsp_model                                                            = 1'b1;
    step(3);
    rst_n = 1'b1;
    step(3);
  endtask

  // Checks that the named rule fired since the counts were cleared
  task automatic expect_caught(input string rule, input int caught[string]);
    if (caught.exists(rule)) begin
      $display("violation %-16s caught", rule);
    end else begin
      $display("ERROR: violation %s not caught", rule);
      errors++;
    end
  endtask

  task automatic expect_quiet(input string phase, input int fails);
    if (fails != 0) begin
      $display("ERROR: %0d rule failures on legal %s traffic", fails, phase);
      errors++;
    end else begin
      $display("legal %s traffic: no failures", phase);
    end
  endtask

  // ==========================================================================
  // Stream scenario
  // ==========================================================================

  task automatic run_stream();
    reset_all();
    for (int cycle = 0; cycle < 500; cycle++) begin
      if (!st_valid || st_ready) begin
        st_valid = ($urandom_range(3) != 0);
        st_data  = 8'($urandom);
      end
      st_ready = 1'($urandom_range(1));
      step();
    end
    st_ready = 1'b1;
    step();
    st_valid = 1'b0;
    step(2);
    expect_quiet("stream", u_stream_chk.fail_count);

    u_stream_chk.caught.delete();
    st_valid = 1'b1;
    st_ready = 1'b0;
    step();
    st_valid = 1'b0;
    step(2);
    expect_caught("valid_held", u_stream_chk.caught);

    reset_all();
    u_stream_chk.caught.delete();
    st_valid = 1'b1;
    st_data  = 8'h11;
    step();
    st_data = 8'h22;
    step();
    st_ready = 1'b1;
    step();
    st_valid = 1'b0;
    step(2);
    expect_caught("data_stable", u_stream_chk.caught);
  endtask

  // ==========================================================================
  // FIFO scenario
  // ==========================================================================

  task automatic fifo_drive(input bit in_valid, input bit in_ready, input logic [7:0] in_data,
                            input bit out_valid, input bit out_ready, input logic [7:0] out_data,
                            input int level);
    fd_in_valid  = in_valid;
    fd_in_ready  = in_ready;
    fd_in_data   = in_data;
    fd_out_valid = out_valid;
    fd_out_ready = out_ready;
    fd_out_data  = out_data;
    fd_level     = 3'(level);
    step();
  endtask

  task automatic run_fifo();
    reset_all();
    ff_popped = 0;
    for (int cycle = 0; cycle < 4000; cycle++) begin
      // Bursty phases fill and drain every FIFO
      for (int idx = 0; idx < FIFO_CASES; idx++) begin
        ff_in_valid[idx] = ((cycle / 200) % 2 == 0) ?
            ($urandom_range(3) != 0) : ($urandom_range(3) == 0);
        ff_out_ready[idx] = ((cycle / 200) % 2 == 0) ?
            ($urandom_range(3) == 0) : ($urandom_range(3) != 0);
      end
      ff_in_data = 16'($urandom);
      step();
      ff_popped += $countones(ff_out_valid & ff_out_ready);
    end
    ff_in_valid  = '0;
    ff_out_ready = '1;
    step(10);
    ff_legal_fails = g_fifo[0].u_fifo_chk.fail_count + g_fifo[1].u_fifo_chk.fail_count +
                     g_fifo[2].u_fifo_chk.fail_count + g_fifo[3].u_fifo_chk.fail_count;
    $display("legal fifo traffic: %0d words popped", ff_popped);
    expect_quiet("fifo", ff_legal_fails);

    // Push while full
    u_fifo_fault_chk.caught.delete();
    for (int level = 0; level < 4; level++) fifo_drive(1, 1, 8'(level), level > 0, 0, 0, level);
    fifo_drive(1, 1, 8'h55, 1, 0, 0, 4);
    fifo_drive(0, 0, 0, 1, 0, 0, 4);
    expect_caught("no_push_full", u_fifo_fault_chk.caught);

    // Valid while empty
    reset_all();
    u_fifo_fault_chk.caught.delete();
    fifo_drive(0, 1, 0, 1, 0, 0, 0);
    expect_caught("no_pop_empty", u_fifo_fault_chk.caught);

    // Entry held but no valid
    reset_all();
    u_fifo_fault_chk.caught.delete();
    fifo_drive(1, 1, 8'h31, 0, 0, 0, 0);
    fifo_drive(0, 1, 0, 0, 0, 0, 1);
    expect_caught("head_shown", u_fifo_fault_chk.caught);

    // Level not counting a push
    reset_all();
    u_fifo_fault_chk.caught.delete();
    fifo_drive(1, 1, 8'h31, 0, 0, 0, 0);
    fifo_drive(0, 1, 0, 1, 0, 8'h31, 0);
    expect_caught("level_tracks", u_fifo_fault_chk.caught);

    // Output dropped before ready
    reset_all();
    u_fifo_fault_chk.caught.delete();
    fifo_drive(1, 1, 8'h31, 0, 0, 0, 0);
    fifo_drive(0, 1, 0, 1, 0, 8'h31, 1);
    fifo_drive(0, 1, 0, 0, 0, 8'h31, 1);
    expect_caught("out_held", u_fifo_fault_chk.caught);

    // Output data changed before ready
    reset_all();
    u_fifo_fault_chk.caught.delete();
    fifo_drive(1, 1, 8'h31, 0, 0, 0, 0);
    fifo_drive(1, 1, 8'h32, 1, 0, 8'h31, 1);
    fifo_drive(0, 1, 0, 1, 0, 8'h32, 2);
    expect_caught("out_stable", u_fifo_fault_chk.caught);

    // Words out of order
    reset_all();
    u_fifo_fault_chk.caught.delete();
    fifo_drive(1, 1, 8'h31, 0, 0, 0, 0);
    fifo_drive(1, 1, 8'h32, 1, 0, 8'h31, 1);
    fifo_drive(0, 1, 0, 1, 1, 8'h32, 2);
    fifo_drive(0, 1, 0, 1, 1, 8'h31, 1);
    fifo_drive(0, 1, 0, 0, 0, 0, 0);
    expect_caught("out_order", u_fifo_fault_chk.caught);
  endtask

  // ==========================================================================
  // AXI4-Lite scenario
  // ==========================================================================

  // Legal slave: takes AW and W in either order, answers after a delay
  task automatic axil_write(input int aw_first, input int b_stall);
    if (aw_first == 1) begin
      {sl_awvalid, sl_awready} = 2'b11;
      step();
      {sl_awvalid, sl_awready} = 2'b00;
      {sl_wvalid, sl_wready}   = 2'b11;
      step();
    end else if (aw_first == 0) begin
      {sl_wvalid, sl_wready} = 2'b11;
      step();
      {sl_wvalid, sl_wready}   = 2'b00;
      {sl_awvalid, sl_awready} = 2'b11;
      step();
    end else begin
      {sl_awvalid, sl_awready, sl_wvalid, sl_wready} = 4'b1111;
      step();
    end
    {sl_awvalid, sl_awready, sl_wvalid, sl_wready} = '0;
    sl_bvalid                                      = 1'b1;
    sl_bready                                      = 1'b0;
    step(b_stall);
    sl_bready = 1'b1;
    step();
    {sl_bvalid, sl_bready} = '0;
  endtask

  task automatic axil_read(input int r_stall, input logic [31:0] data);
    {sl_arvalid, sl_arready} = 2'b11;
    step();
    {sl_arvalid, sl_arready} = 2'b00;
    sl_rvalid                = 1'b1;
    sl_rdata                 = data;
    sl_rready                = 1'b0;
    step(r_stall);
    sl_rready = 1'b1;
    step();
    {sl_rvalid, sl_rready} = '0;
  endtask

  task automatic run_axil();
    reset_all();
    for (int count = 0; count < 60; count++) begin
      axil_write(count % 3, count % 4);
      axil_read(count % 5, 32'($urandom));
    end
    // Back-to-back write, the next AW taken with the B
    {sl_awvalid, sl_awready, sl_wvalid, sl_wready} = 4'b1111;
    step();
    {sl_awvalid, sl_awready, sl_wvalid, sl_wready} = '0;
    {sl_bvalid, sl_bready}                         = 2'b11;
    {sl_awvalid, sl_awready, sl_wvalid, sl_wready} = 4'b1111;
    step();
    {sl_awvalid, sl_awready, sl_wvalid, sl_wready} = '0;
    step();
    {sl_bvalid, sl_bready} = '0;
    step(2);
    expect_quiet("AXI4-Lite", u_axil_chk.fail_count);

    reset_all();
    u_axil_chk.caught.delete();
    {sl_awvalid, sl_awready, sl_wvalid, sl_wready} = 4'b1111;
    step();
    {sl_awvalid, sl_awready, sl_wvalid, sl_wready} = '0;
    sl_bvalid                                      = 1'b1;
    step();
    sl_bvalid = 1'b0;
    step(2);
    expect_caught("b_held", u_axil_chk.caught);

    reset_all();
    u_axil_chk.caught.delete();
    {sl_arvalid, sl_arready} = 2'b11;
    step();
    {sl_arvalid, sl_arready} = 2'b00;
    sl_rvalid                = 1'b1;
    sl_rdata                 = 32'h1234;
    step();
    sl_rdata = 32'h4321;
    step();
    sl_rready = 1'b1;
    step();
    {sl_rvalid, sl_rready} = '0;
    step(2);
    expect_caught("r_held", u_axil_chk.caught);

    reset_all();
    u_axil_chk.caught.delete();
    {sl_awvalid, sl_awready} = 2'b11;
    step(2);
    {sl_awvalid, sl_awready} = 2'b00;
    step();
    expect_caught("one_aw", u_axil_chk.caught);

    reset_all();
    u_axil_chk.caught.delete();
    {sl_wvalid, sl_wready} = 2'b11;
    step(2);
    {sl_wvalid, sl_wready} = 2'b00;
    step();
    expect_caught("one_w", u_axil_chk.caught);

    reset_all();
    u_axil_chk.caught.delete();
    {sl_arvalid, sl_arready} = 2'b11;
    step(2);
    {sl_arvalid, sl_arready} = 2'b00;
    step();
    expect_caught("one_ar", u_axil_chk.caught);

    reset_all();
    u_axil_chk.caught.delete();
    {sl_awvalid, sl_awready} = 2'b11;
    step();
    {sl_awvalid, sl_awready} = 2'b00;
    {sl_bvalid, sl_bready}   = 2'b11;
    step();
    {sl_bvalid, sl_bready} = 2'b00;
    step();
    expect_caught("b_after_aw_w", u_axil_chk.caught);

    reset_all();
    u_axil_chk.caught.delete();
    {sl_rvalid, sl_rready} = 2'b11;
    step();
    {sl_rvalid, sl_rready} = 2'b00;
    step();
    expect_caught("r_after_ar", u_axil_chk.caught);

    u_axil_chk.caught.delete();
    rst_n      = 1'b0;
    sl_arready = 1'b1;
    step(2);
    sl_arready = 1'b0;
    step();
    rst_n = 1'b1;
    step(4);
    expect_caught("reset_quiet", u_axil_chk.caught);

    u_axil_chk.caught.delete();
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    step(2);
    sl_wready = 1'b1;
    step();
    sl_wready = 1'b0;
    step(2);
    expect_caught("release_quiet", u_axil_chk.caught);
  endtask

  // ==========================================================================
  // AXI4 scenario
  // ==========================================================================

  task automatic axi_aw(input logic [5:0] id, input logic [47:0] addr, input int len,
                        input int stall);
    mx_awid    = id;
    mx_awaddr  = addr;
    mx_awlen   = 8'(len);
    mx_awvalid = 1'b1;
    mx_awready = 1'b0;
    step(stall);
    mx_awready = 1'b1;
    step();
    {mx_awvalid, mx_awready} = '0;
  endtask

  task automatic axi_w(input int len, input int stall);
    for (int beat = 0; beat <= len; beat++) begin
      mx_wvalid = 1'b1;
      mx_wdata  = {8{32'($urandom)}};
      mx_wlast  = (beat == len);
      mx_wready = 1'b0;
      step(stall);
      mx_wready = 1'b1;
      step();
    end
    {mx_wvalid, mx_wready, mx_wlast} = '0;
  endtask

  task automatic axi_ar(input logic [5:0] id, input logic [47:0] addr, input int len,
                        input int stall);
    mx_arid    = id;
    mx_araddr  = addr;
    mx_arlen   = 8'(len);
    mx_arvalid = 1'b1;
    mx_arready = 1'b0;
    step(stall);
    mx_arready = 1'b1;
    step();
    {mx_arvalid, mx_arready} = '0;
  endtask

  task automatic axi_r(input logic [5:0] id, input int len);
    for (int beat = 0; beat <= len; beat++) begin
      mx_rvalid = 1'b1;
      mx_rid    = id;
      mx_rlast  = (beat == len);
      step();
    end
    {mx_rvalid, mx_rlast} = '0;
  endtask

  task automatic axi_b(input int count);
    repeat (count) begin
      mx_bvalid = 1'b1;
      step();
    end
    mx_bvalid = 1'b0;
  endtask

  task automatic run_axi4();
    logic [47:0] address;
    reset_all();
    // Writes: W after AW, W with AW, several open, block-end bursts
    for (int count = 0; count < 40; count++) begin
      address = 48'h1000 + 48'(128 * count) + 48'(32 * (count % 4));
      axi_aw(6'(count), address, 3 - count % 4, count % 3);
      axi_w(3 - count % 4, count % 2);
      if (count >= 31) axi_b(1);
    end
    mx_awvalid = 1'b1;
    mx_awready = 1'b1;
    mx_awlen   = 8'd1;
    mx_awaddr  = 48'h2040;
    mx_wvalid  = 1'b1;
    mx_wready  = 1'b1;
    step();
    {mx_awvalid, mx_awready} = '0;
    mx_wlast                 = 1'b1;
    step();
    {mx_wvalid, mx_wready, mx_wlast} = '0;
    axi_b(32);
    // Reads: all 64 tags open, then returned out of order and reused
    for (int id = 0; id < 64; id++) axi_ar(6'(id), 48'h8000 + 48'(128 * id), 3, id % 2);
    for (int id = 63; id >= 0; id--) axi_r(6'(id), 3);
    axi_ar(6'd7, 48'h20, 2, 1);
    axi_r(6'd7, 2);
    step(2);
    expect_quiet("AXI4", u_axi4_chk.fail_count);

    reset_all();
    u_axi4_chk.caught.delete();
    mx_awvalid = 1'b1;
    step();
    mx_awvalid = 1'b0;
    step(2);
    expect_caught("aw_held", u_axi4_chk.caught);

    reset_all();
    u_axi4_chk.caught.delete();
    mx_awvalid = 1'b1;
    mx_awready = 1'b1;
    mx_awlen   = 8'd0;
    mx_wvalid  = 1'b1;
    mx_wlast   = 1'b1;
    mx_wdata   = '0;
    step();
    {mx_awvalid, mx_awready} = '0;
    mx_wready                = 1'b0;
    step();
    mx_wdata = '1;
    step();
    mx_wready = 1'b1;
    step();
    {mx_wvalid, mx_wready, mx_wlast} = '0;
    step(2);
    expect_caught("w_held", u_axi4_chk.caught);

    reset_all();
    u_axi4_chk.caught.delete();
    mx_arvalid = 1'b1;
    mx_araddr  = 48'h100;
    step();
    mx_araddr = 48'h180;
    step();
    mx_arready = 1'b1;
    step();
    {mx_arvalid, mx_arready} = '0;
    step(2);
    expect_caught("ar_held", u_axi4_chk.caught);

    reset_all();
    u_axi4_chk.caught.delete();
    axi_aw(6'd1, 48'h1040, 2, 0);
    axi_w(2, 0);
    axi_b(1);
    step(2);
    expect_caught("aw_burst", u_axi4_chk.caught);

    reset_all();
    u_axi4_chk.caught.delete();
    mx_arsize = 3'd4;
    axi_ar(6'd1, 48'h1000, 0, 0);
    mx_arsize = 3'd5;
    axi_r(6'd1, 0);
    step(2);
    expect_caught("ar_burst", u_axi4_chk.caught);

    reset_all();
    u_axi4_chk.caught.delete();
    axi_w(0, 0);
    step(2);
    expect_caught("w_after_aw", u_axi4_chk.caught);

    reset_all();
    u_axi4_chk.caught.delete();
    axi_aw(6'd1, 48'h1000, 1, 0);
    axi_w(0, 0);
    step(2);
    expect_caught("wlast", u_axi4_chk.caught);

    reset_all();
    u_axi4_chk.caught.delete();
    axi_ar(6'd5, 48'h1000, 3, 0);
    axi_ar(6'd5, 48'h1080, 3, 0);
    step(2);
    expect_caught("read_tag_free", u_axi4_chk.caught);

    reset_all();
    u_axi4_chk.caught.delete();
    for (int count = 0; count < 33; count++) begin
      axi_aw(6'(count), 48'h4000 + 48'(128 * count), 0, 0);
      axi_w(0, 0);
    end
    step(2);
    expect_caught("write_limit", u_axi4_chk.caught);

    reset_all();
    u_axi4_chk.caught.delete();
    axi_b(1);
    step(2);
    expect_caught("b_open", u_axi4_chk.caught);

    reset_all();
    u_axi4_chk.caught.delete();
    axi_r(6'd9, 0);
    step(2);
    expect_caught("r_open", u_axi4_chk.caught);

    reset_all();
    u_axi4_chk.caught.delete();
    axi_aw(6'd1, 48'h1000, 0, 0);
    axi_w(0, 0);
    mx_bready = 1'b0;
    mx_bvalid = 1'b1;
    step();
    mx_bready = 1'b1;
    step();
    mx_bvalid = 1'b0;
    step(2);
    expect_caught("bready", u_axi4_chk.caught);

    u_axi4_chk.caught.delete();
    rst_n = 1'b0;
    step();
    mx_arvalid = 1'b1;
    step();
    mx_arvalid = 1'b0;
    rst_n      = 1'b1;
    step(4);
    expect_caught("reset_quiet", u_axi4_chk.caught);

    u_axi4_chk.caught.delete();
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    step(2);
    mx_awvalid = 1'b1;
    mx_awready = 1'b1;
    step();
    {mx_awvalid, mx_awready} = '0;
    axi_w(0, 0);
    step(2);
    expect_caught("release_quiet", u_axi4_chk.caught);
  endtask

  // ==========================================================================
  // Group update scenario
  // ==========================================================================

  localparam logic [127:0] AG_KEY_A = 128'hA1;
  localparam logic [127:0] AG_KEY_B = 128'hB2;
  localparam logic [13:0] AG_SLOT_A = 14'h0013;
  localparam logic [13:0] AG_SLOT_B = 14'h0208;

  // Section 30 and the start of AGGREGATE (mode 6)
  task automatic ag_begin(input int naggs, input logic [2:0] func0, input logic [2:0] func1,
                          input logic [2:0] func2);
    ag_cfg_valid       = 1'b1;
    ag_cfg_index       = 7'd30;
    ag_cfg_data        = '0;
    ag_cfg_data[15:8]  = 8'(naggs);
    ag_cfg_data[34:32] = func0;
    ag_cfg_data[42:40] = func1;
    ag_cfg_data[50:48] = func2;
    step();
    ag_cfg_valid = 1'b0;
    ag_mode      = 4'd6;
    step(4);
    ag_start = 1'b1;
    step();
    ag_start = 1'b0;
    step(2);
  endtask

  // One row a lane, the same aggregate value on all three aggregates
  task automatic ag_rows(input int lanes, input logic [127:0] key0, input longint value0,
                         input logic [127:0] key1 = '0, input longint value1 = 0);
    ag_key_valid    = 1'b1;
    ag_key_ready    = 1'b1;
    ag_key_lanes    = lanes == 2 ? 2'b11 : 2'b01;
    ag_key_data     = {key1, key0};
    ag_key_null     = '0;
    ag_key_agg      = {{3{value1}}, {3{value0}}};
    ag_key_agg_null = '0;
    step();
    {ag_key_valid, ag_key_ready, ag_key_lanes} = '0;
  endtask

  // Slot of a COUNT(*), SUM, MAX job
  function automatic logic [511:0] ag_slot(input logic [127:0] key, input longint count,
                                           input longint sum, input longint max);
    logic [511:0] slot;
    logic [ 95:0] wide;
    slot                        = '0;
    slot[OMQ_GRP_REC]           = 1'b1;
    slot[OMQ_GRP_KEY_LO+:128]   = key;
    slot[OMQ_GRP_SEEN_LO+:3]    = 3'b111;
    wide                        = 96'(count);
    slot[OMQ_GRP_AGG0_LO+:64]   = wide[63:0];
    slot[OMQ_GRP_GUARD0_LO+:32] = wide[95:64];
    wide                        = {{32{sum[63]}}, sum};
    slot[OMQ_GRP_AGG1_LO+:64]   = wide[63:0];
    slot[OMQ_GRP_GUARD1_LO+:32] = wide[95:64];
    wide                        = {{32{max[63]}}, max};
    slot[OMQ_GRP_AGG2_LO+:64]   = wide[63:0];
    slot[OMQ_GRP_GUARD2_LO+:32] = wide[95:64];
    return slot;
  endfunction

  // Slot of a MAX-only job
  function automatic logic [511:0] ag_max_slot(input logic [127:0] key, input longint max);
    logic [511:0] slot;
    logic [ 95:0] wide;
    slot                        = '0;
    slot[OMQ_GRP_REC]           = 1'b1;
    slot[OMQ_GRP_KEY_LO+:128]   = key;
    slot[OMQ_GRP_SEEN_LO]       = 1'b1;
    wide                        = {{32{max[63]}}, max};
    slot[OMQ_GRP_AGG0_LO+:64]   = wide[63:0];
    slot[OMQ_GRP_GUARD0_LO+:32] = wide[95:64];
    return slot;
  endfunction

  task automatic ag_write(input int port, input logic [13:0] entry, input logic [511:0] slot);
    ag_req_valid[port]          = 1'b1;
    ag_req_write[port]          = 1'b1;
    ag_req_pair[port]           = 1'b1;
    ag_req_ready[port]          = 1'b1;
    ag_req_entry[port*14+:14]   = entry;
    ag_req_wdata[port*512+:512] = slot;
    step();
    {ag_req_valid, ag_req_write, ag_req_pair, ag_req_ready} = '0;
    ag_req_entry                                            = '0;
    ag_req_wdata                                            = '0;
  endtask

  task automatic ag_finish();
    step(2);
    ag_done = 1'b1;
    step();
    ag_done = 1'b0;
    step(2);
  endtask

  task automatic run_agg();
    reset_all();

    // Two groups, both lanes, idle cycles, a write held for a cycle and a
    // directory write of the home group on another port
    ag_begin(3, 3'd0, 3'd2, 3'd4);
    ag_rows(2, AG_KEY_A, 5, AG_KEY_B, 10);
    step(3);
    ag_rows(1, AG_KEY_A, 7);
    ag_write(2, AG_SLOT_A, ag_slot(AG_KEY_A, 2, 12, 7));
    ag_req_valid[2]         = 1'b1;
    ag_req_write[2]         = 1'b1;
    ag_req_pair[2]          = 1'b1;
    ag_req_entry[28+:14]    = AG_SLOT_B;
    ag_req_wdata[1024+:512] = ag_slot(AG_KEY_B, 7, 7, 7);
    step();
    ag_write(2, AG_SLOT_B, ag_slot(AG_KEY_B, 1, 10, 10));
    ag_rows(2, AG_KEY_A, -3, AG_KEY_B, 20);
    ag_write(3, AG_SLOT_A, ag_slot(AG_KEY_A, 2, 12, 7));
    ag_write(2, AG_SLOT_A, ag_slot(AG_KEY_A, 3, 9, 7));
    ag_write(2, AG_SLOT_B, ag_slot(AG_KEY_B, 2, 30, 20));
    ag_finish();

    // MAX alone: a state that fits several prefixes, then a flush and a job
    // on the same keys
    ag_begin(1, 3'd4, 3'd0, 3'd0);
    ag_rows(2, AG_KEY_A, 5, AG_KEY_A, 3);
    ag_rows(1, AG_KEY_A, 5);
    ag_write(1, AG_SLOT_A, ag_max_slot(AG_KEY_A, 5));
    ag_flush = 1'b1;
    step();
    ag_flush = 1'b0;
    step(3);
    ag_begin(1, 3'd4, 3'd0, 3'd0);
    ag_rows(2, AG_KEY_A, 5, AG_KEY_A, 3);
    ag_write(2, AG_SLOT_B, ag_max_slot(AG_KEY_A, 5));
    ag_rows(2, AG_KEY_A, 5, AG_KEY_A, 9);
    ag_write(2, AG_SLOT_B, ag_max_slot(AG_KEY_A, 5));
    ag_write(2, AG_SLOT_B, ag_max_slot(AG_KEY_A, 9));
    ag_finish();
    expect_quiet("group update", u_agg_chk.fail_count);

    // A lost row
    reset_all();
    u_agg_chk.caught.delete();
    ag_begin(3, 3'd0, 3'd2, 3'd4);
    ag_rows(2, AG_KEY_A, 5, AG_KEY_A, 7);
    ag_rows(1, AG_KEY_A, 11);
    ag_write(2, AG_SLOT_A, ag_slot(AG_KEY_A, 2, 12, 7));
    ag_finish();
    expect_caught("row_lost", u_agg_chk.caught);

    // Rows 0 and 2 applied before row 1
    reset_all();
    u_agg_chk.caught.delete();
    ag_begin(3, 3'd0, 3'd2, 3'd4);
    ag_rows(2, AG_KEY_A, 5, AG_KEY_A, 7);
    ag_rows(1, AG_KEY_A, 11);
    ag_write(2, AG_SLOT_A, ag_slot(AG_KEY_A, 2, 16, 11));
    ag_write(2, AG_SLOT_A, ag_slot(AG_KEY_A, 3, 23, 11));
    ag_finish();
    expect_caught("not_prefix", u_agg_chk.caught);

    // A later write of fewer rows
    reset_all();
    u_agg_chk.caught.delete();
    ag_begin(3, 3'd0, 3'd2, 3'd4);
    ag_rows(2, AG_KEY_A, 5, AG_KEY_A, 7);
    ag_write(2, AG_SLOT_A, ag_slot(AG_KEY_A, 2, 12, 7));
    ag_write(2, AG_SLOT_A, ag_slot(AG_KEY_A, 1, 5, 5));
    ag_write(2, AG_SLOT_A, ag_slot(AG_KEY_A, 2, 12, 7));
    ag_finish();
    expect_caught("prefix_back", u_agg_chk.caught);

    // One key in two slots
    reset_all();
    u_agg_chk.caught.delete();
    ag_begin(3, 3'd0, 3'd2, 3'd4);
    ag_rows(1, AG_KEY_A, 5);
    ag_write(2, AG_SLOT_A, ag_slot(AG_KEY_A, 1, 5, 5));
    ag_rows(1, AG_KEY_A, 7);
    ag_write(2, AG_SLOT_B, ag_slot(AG_KEY_A, 2, 12, 7));
    ag_finish();
    expect_caught("two_slots", u_agg_chk.caught);

    // A group never written, and a slot written for a key with no row
    reset_all();
    u_agg_chk.caught.delete();
    ag_begin(3, 3'd0, 3'd2, 3'd4);
    ag_rows(1, AG_KEY_A, 5);
    ag_write(2, AG_SLOT_B, ag_slot(AG_KEY_B, 1, 5, 5));
    ag_finish();
    expect_caught("never_written", u_agg_chk.caught);
    expect_caught("no_rows", u_agg_chk.caught);
  endtask


  // ==========================================================================
  // Completion record scenario
  // ==========================================================================

  task automatic cmpl_write(input logic [5:0] id, input logic [47:0] addr, input bit answer);
    axi_aw(id, addr, 0, 1);
    axi_w(0, 0);
    if (answer) begin
      mx_bid = id;
      axi_b(1);
    end
  endtask

  task automatic cmpl_record(input logic [47:0] addr, input logic [47:0] aw_addr);
    cm_valid = 1'b1;
    cm_addr  = addr;
    cm_ready = 1'b1;
    step();
    {cm_valid, cm_ready} = '0;
    step(2);
    axi_aw(6'h20, aw_addr, 0, 1);
    axi_w(0, 0);
  endtask

  task automatic run_cmpl();
    reset_all();
    // Two jobs: data writes and reads all answered before each record, the
    // first record's B after the second job's first read
    cmpl_write(6'd1, 48'h1000, 1'b1);
    axi_ar(6'd2, 48'h8000, 3, 1);
    axi_r(6'd2, 3);
    cmpl_write(6'd3, 48'h1080, 1'b1);
    cmpl_record(48'h4024, 48'h4020);
    axi_ar(6'd4, 48'h8080, 1, 0);
    mx_bid = 6'h20;
    axi_b(1);
    axi_r(6'd4, 1);
    cmpl_write(6'd5, 48'h1100, 1'b1);
    cmpl_record(48'h4040, 48'h4040);
    mx_bid = 6'h20;
    axi_b(1);
    step(2);
    expect_quiet("completion", u_cmpl_chk.fail_count);

    // A data write without its B
    reset_all();
    u_cmpl_chk.caught.delete();
    cmpl_write(6'd1, 48'h1000, 1'b1);
    cmpl_write(6'd2, 48'h1080, 1'b0);
    cmpl_record(48'h4020, 48'h4020);
    step(2);
    expect_caught("record_writes", u_cmpl_chk.caught);

    // A data B that arrives with the record's AW is still outstanding
    reset_all();
    u_cmpl_chk.caught.delete();
    cmpl_write(6'd1, 48'h1000, 1'b0);
    cm_valid = 1'b1;
    cm_addr  = 48'h4020;
    cm_ready = 1'b1;
    step();
    {cm_valid, cm_ready} = '0;
    mx_awid              = 6'h20;
    mx_awaddr            = 48'h4020;
    mx_awlen             = '0;
    mx_awvalid           = 1'b1;
    mx_awready           = 1'b1;
    mx_bid               = 6'd1;
    mx_bvalid            = 1'b1;
    step();
    {mx_awvalid, mx_awready, mx_bvalid} = '0;
    step(2);
    expect_caught("record_writes", u_cmpl_chk.caught);

    // A read without its last R
    reset_all();
    u_cmpl_chk.caught.delete();
    axi_ar(6'd3, 48'h8000, 3, 0);
    axi_r(6'd3, 3);
    axi_ar(6'd4, 48'h8080, 3, 0);
    cmpl_record(48'h4020, 48'h4020);
    step(2);
    expect_caught("record_reads", u_cmpl_chk.caught);

    // The record's AW at another address, and two records in a row
    reset_all();
    u_cmpl_chk.caught.delete();
    cmpl_record(48'h4020, 48'h4060);
    step(2);
    expect_caught("record_addr", u_cmpl_chk.caught);
    reset_all();
    u_cmpl_chk.caught.delete();
    cm_valid = 1'b1;
    cm_ready = 1'b1;
    step(2);
    {cm_valid, cm_ready} = '0;
    step(2);
    expect_caught("record_single", u_cmpl_chk.caught);
  endtask

  // ==========================================================================
  // Q-channel accept scenario
  // ==========================================================================

  task automatic qch_clear();
    reset_all();
    u_qch_chk.caught.delete();
    u_qch_chk.fail_count = 0;
    qc_qacceptn          = 1'b1;
    step(2);
  endtask

  // One read burst of two beats and one write burst, all answered
  task automatic qch_bursts();
    qc_arvalid = 1'b1;
    qc_arready = 1'b1;
    step();
    {qc_arvalid, qc_arready} = '0;
    qc_rready                = 1'b1;
    qc_rvalid                = 1'b1;
    step();
    qc_rlast = 1'b1;
    step();
    {qc_rvalid, qc_rlast}                          = '0;
    {qc_awvalid, qc_awready, qc_wvalid, qc_wready} = '1;
    step();
    {qc_awvalid, qc_awready, qc_wvalid, qc_wready} = '0;
    qc_bready                                      = 1'b1;
    qc_bvalid                                      = 1'b1;
    step();
    {qc_bvalid, qc_bready, qc_rready} = '0;
  endtask

  task automatic qch_lite_write(input bit answer);
    {ql_awvalid, ql_awready, ql_wvalid, ql_wready} = '1;
    step();
    {ql_awvalid, ql_awready, ql_wvalid, ql_wready} = '0;
    if (!answer) return;
    {ql_bvalid, ql_bready} = '1;
    step();
    {ql_bvalid, ql_bready} = '0;
  endtask

  // Accept at the next edge, then hold the stopped state
  task automatic qch_accept(input int hold);
    qc_qacceptn = 1'b0;
    step(hold);
  endtask

  task automatic run_qch();
    // Stopped after reset, run, traffic, an accept with an AXI4-Lite valid
    // waiting through the stop, and the exit that takes it
    reset_all();
    step(3);
    qc_qacceptn = 1'b1;
    step(2);
    qch_bursts();
    qch_lite_write(1'b1);
    {ql_arvalid, ql_arready} = '1;
    step();
    {ql_arvalid, ql_arready} = '0;
    {ql_rvalid, ql_rready}   = '1;
    step();
    {ql_rvalid, ql_rready} = '0;
    step(2);
    qch_accept(3);
    ql_arvalid = 1'b1;
    step();
    qc_qactive = 1'b1;
    step(4);
    qc_qacceptn = 1'b1;
    ql_arready  = 1'b1;
    step();
    {ql_arvalid, ql_arready, qc_qactive} = '0;
    {ql_rvalid, ql_rready}               = '1;
    step();
    {ql_rvalid, ql_rready} = '0;
    step(2);
    expect_quiet("Q-channel", u_qch_chk.fail_count);

    // A read without its last beat
    qch_clear();
    {qc_arvalid, qc_arready} = '1;
    step();
    {qc_arvalid, qc_arready} = '0;
    qch_accept(2);
    expect_caught("accept_bursts", u_qch_chk.caught);

    // The last R beat in the decision cycle
    qch_clear();
    {qc_arvalid, qc_arready} = '1;
    step();
    {qc_arvalid, qc_arready} = '0;
    step(2);
    {qc_rvalid, qc_rready, qc_rlast} = '1;
    step();
    {qc_rvalid, qc_rready, qc_rlast} = '0;
    qch_accept(2);
    expect_caught("accept_bursts", u_qch_chk.caught);

    // A write without its B, and W data waiting for its AW
    qch_clear();
    {qc_awvalid, qc_awready} = '1;
    step();
    {qc_awvalid, qc_awready} = '0;
    qch_accept(2);
    expect_caught("accept_bursts", u_qch_chk.caught);
    qch_clear();
    qc_wvalid = 1'b1;
    step();
    qch_accept(1);
    qc_wvalid = 1'b0;
    step(2);
    expect_caught("accept_bursts", u_qch_chk.caught);

    // An AXI4-Lite write without its B
    qch_clear();
    qch_lite_write(1'b0);
    qch_accept(2);
    expect_caught("accept_lite", u_qch_chk.caught);

    // Port activity in the stopped state
    qch_clear();
    qch_accept(2);
    qc_arvalid = 1'b1;
    step();
    qc_arvalid = 1'b0;
    step();
    expect_caught("stopped_bursts", u_qch_chk.caught);
    qch_clear();
    qch_accept(2);
    ql_awready = 1'b1;
    step();
    ql_awready = 1'b0;
    step();
    expect_caught("stopped_lite", u_qch_chk.caught);
    qch_clear();
    qch_accept(2);
    qc_bready = 1'b1;
    step();
    qc_bready = 1'b0;
    step();
    expect_caught("stopped_readies", u_qch_chk.caught);

    // QACTIVE without a valid, and a valid that does not raise it
    qch_clear();
    qch_accept(2);
    qc_qactive = 1'b1;
    step();
    qc_qactive = 1'b0;
    step();
    expect_caught("stopped_active", u_qch_chk.caught);
    qch_clear();
    qch_accept(2);
    ql_wvalid = 1'b1;
    step(3);
    ql_wvalid = 1'b0;
    step();
    expect_caught("stopped_wake", u_qch_chk.caught);
  endtask

  // ==========================================================================
  // Clock gate scenario
  // ==========================================================================

  localparam int PW_RD = 0;
  localparam int PW_FLT = 1;
  localparam int PW_WR = 2;
  localparam int PW_LIKE = 3;
  localparam int PW_HSH = 4;
  localparam int PW_JOIN = 5;
  localparam int PW_AGG = 6;
  localparam int PW_SRT = 7;
  localparam int PW_PART = 8;
  localparam int PW_TBL = 9;
  localparam int PW_CMD = 10;

  task automatic pwr_clear();
    reset_all();
    u_pwr_chk.caught.delete();
    u_pwr_chk.fail_count = 0;
    pw_qacceptn          = '1;
    step(2);
  endtask

  // Configuration beats of a job: header, leaves, descriptor halves
  task automatic pwr_config(input logic [7:0] opcode, input logic [7:0] flags,
                            input logic [31:0] rows_a, input int nleaves, input int like_leaf);
    for (int index = 0; index < 32; index++) begin
      pw_cfg_valid = 1'b1;
      pw_cfg_index = 7'(index);
      pw_cfg_data  = '0;
      if (index == 0) pw_cfg_data[15:8] = 8'(nleaves);
      if (index >= 9 && index < 9 + nleaves)
        pw_cfg_data[15:8] = index - 9 == like_leaf ? 8'd9 : 8'd2;
      step();
    end
    pw_cfg_index         = 7'd64;
    pw_cfg_data          = '0;
    pw_cfg_data[7:0]     = opcode;
    pw_cfg_data[15:8]    = flags;
    pw_cfg_data[159:128] = rows_a;
    step();
    pw_cfg_index = 7'd65;
    pw_cfg_data  = '0;
    step();
    pw_cfg_valid = 1'b0;
  endtask

  // A job: fetch on cmd and rd, configuration and one phase on the units
  // given, the record on wr, and the enables back to zero
  task automatic pwr_job(input logic [10:0] members, input logic [10:0] cfg_units,
                         input logic [7:0] opcode, input logic [7:0] flags,
                         input logic [31:0] rows_a, input int nleaves, input int like_leaf,
                         input bit configure = 1'b1);
    pw_job = 1'b1;
    step();
    pw_en[PW_CMD] = 1'b1;
    pw_en[PW_RD]  = 1'b1;
    step(3);
    if (configure) begin
      pw_en = pw_en | cfg_units;
      step();
      pwr_config(opcode, flags, rows_a, nleaves, like_leaf);
      step();
      pw_en = (pw_en & ~cfg_units) | members;
      step(5);
    end
    pw_en = 11'(1 << PW_CMD) | 11'(1 << PW_WR);
    step(3);
    pw_job = 1'b0;
    step();
    pw_en = '0;
    step(2);
  endtask

  task automatic run_pwr();
    logic [10:0] filter;
    logic [10:0] join_part;
    logic [10:0] groupby;
    filter = 11'(1 << PW_RD) | 11'(1 << PW_FLT) | 11'(1 << PW_WR);
    join_part = filter | 11'(1 << PW_HSH) | 11'(1 << PW_JOIN) | 11'(1 << PW_TBL) | 11'(1 << PW_PART);
    groupby = filter | 11'(1 << PW_HSH) | 11'(1 << PW_AGG) | 11'(1 << PW_TBL) | 11'(1 << PW_PART);

    // Stopped after reset, a FILTER with a LIKE leaf, a partitioned JOIN, a
    // GROUPBY that finds omq_srt still enabled from an earlier job, a job
    // whose fetch failed, and a stop on the idle engine
    reset_all();
    step(3);
    pw_qacceptn = '1;
    step(2);
    pwr_job(filter | 11'(1 << PW_LIKE), filter | 11'(1 << PW_LIKE), 8'd1, 8'd0, 32'd100, 3, 1);
    pwr_job(join_part, join_part, 8'd2, 8'd0, 32'd20000, 0, -1);
    pwr_job(join_part, join_part, 8'd2, 8'h04, 32'd100, 0, -1);
    pw_en[PW_SRT] = 1'b1;
    step();
    pwr_job(groupby, groupby, 8'd3, 8'd0, 32'd100, 0, -1);
    pwr_job('0, '0, 8'd0, 8'd0, 32'd0, 0, -1, 1'b0);
    pw_qacceptn = '0;
    step(10);
    pw_qacceptn = '1;
    step(2);
    expect_quiet("clock gate", u_pwr_chk.fail_count);
    if (u_pwr_chk.jobs_configured != 4) begin
      $display("ERROR: clock gate checker configured %0d jobs, expected 4",
               u_pwr_chk.jobs_configured);
      errors++;
    end

    // omq_srt in a FILTER, omq_like without a LIKE leaf, omq_part in a
    // JOIN that is not partitioned, omq_flt in a job without configuration
    pwr_clear();
    pwr_job(filter | 11'(1 << PW_SRT), filter, 8'd1, 8'd0, 32'd100, 0, -1);
    expect_caught("job_units", u_pwr_chk.caught);
    pwr_clear();
    pwr_job(filter | 11'(1 << PW_LIKE), filter, 8'd1, 8'd0, 32'd100, 2, -1);
    expect_caught("job_units", u_pwr_chk.caught);
    pwr_clear();
    pwr_job(join_part, join_part, 8'd2, 8'd0, 32'd16384, 0, -1);
    expect_caught("job_units", u_pwr_chk.caught);
    pwr_clear();
    pw_job = 1'b1;
    step(2);
    pw_en[PW_FLT] = 1'b1;
    step();
    pw_en[PW_FLT] = 1'b0;
    pw_job        = 1'b0;
    step(2);
    expect_caught("job_units", u_pwr_chk.caught);

    // A unit enabled before the job that falls and rises again in it
    pwr_clear();
    pw_en[PW_SRT] = 1'b1;
    step();
    pw_job = 1'b1;
    step(2);
    pw_en[PW_SRT] = 1'b0;
    step(2);
    pw_en[PW_SRT] = 1'b1;
    step();
    pw_en[PW_SRT] = 1'b0;
    pw_job        = 1'b0;
    step(2);
    expect_caught("job_units", u_pwr_chk.caught);

    // omq_agg gated through the configuration of a GROUPBY
    pwr_clear();
    pwr_job(groupby, groupby & ~11'(1 << PW_AGG), 8'd3, 8'd0, 32'd100, 0, -1);
    expect_caught("cfg_enabled", u_pwr_chk.caught);

    // An enable and a gated edge in the stopped state, and the test enable
    pwr_clear();
    pw_qacceptn = '0;
    step(2);
    pw_en[PW_TBL] = 1'b1;
    step();
    pw_en[PW_TBL] = 1'b0;
    step(2);
    expect_caught("stopped_closed", u_pwr_chk.caught);
    pwr_clear();
    pw_qacceptn = '0;
    step(2);
    #2 pw_glitch[PW_HSH] = 1'b1;
    #1 pw_glitch[PW_HSH] = 1'b0;
    step(2);
    expect_caught("stopped_edge", u_pwr_chk.caught);
    pwr_clear();
    pw_test_en[PW_CMD] = 1'b1;
    step();
    pw_test_en[PW_CMD] = 1'b0;
    step();
    expect_caught("test_low", u_pwr_chk.caught);
  endtask

  // ==========================================================================
  // Configuration bus scenario
  // ==========================================================================

  localparam int CF_WR = 2;

  task automatic cfg_clear();
    reset_all();
    u_cfg_chk.caught.delete();
    u_cfg_chk.fail_count = 0;
  endtask

  task automatic cfg_beat(input int index);
    cf_cfg_valid = 1'b1;
    cf_cfg_index = 7'(index);
    step();
    cf_cfg_valid = 1'b0;
  endtask

  // Sections 0 to 31 and both descriptor halves, with an idle cycle after a
  // beat when gap_pct draws one
  task automatic cfg_sequence(input int gap_pct);
    for (int write = 0; write < 34; write++) begin
      cfg_beat(write < 32 ? write : 64 + write - 32);
      if ($urandom_range(99) < gap_pct) step($urandom_range(1, 3));
    end
  endtask

  task automatic cfg_start();
    cf_start = 1'b1;
    step();
    cf_start = 1'b0;
  endtask

  // End of a phase by the drain and the done of omq_wr
  task automatic cfg_drain_end(input int cycles);
    step(cycles);
    cf_drain = 1'b1;
    step();
    cf_drain = 1'b0;
    step(2);
    cf_done[CF_WR] = 1'b1;
    step();
    cf_done[CF_WR] = 1'b0;
  endtask

  // End of a phase by the flush, the acks, the omq_wr flush and its ack
  task automatic cfg_flush_end(input int cycles);
    step(cycles);
    cf_flush = 1'b1;
    step();
    cf_flush = 1'b0;
    cf_ack   = ~9'(1 << CF_WR);
    step();
    cf_ack      = '0;
    cf_wr_flush = 1'b1;
    step();
    cf_wr_flush = 1'b0;
    step(2);
    cf_ack[CF_WR] = 1'b1;
    step();
    cf_ack[CF_WR] = 1'b0;
  endtask

  task automatic run_cfg();
    // A job of two phases, one that is flushed, one whose phase starts in
    // the cycle after the descriptor half 65, a job that gets no phase, and
    // a phase in the cycle after the end of the one before
    cfg_clear();
    cfg_sequence(30);
    step(5);
    cfg_start();
    cfg_drain_end(6);
    step(5);
    cfg_start();
    cfg_drain_end(3);
    step(2);
    cfg_sequence(0);
    step(5);
    cfg_start();
    cfg_flush_end(4);
    cfg_sequence(0);
    cfg_start();
    cfg_drain_end(2);
    cfg_sequence(50);
    step(3);
    cfg_sequence(0);
    step(5);
    cfg_start();
    cfg_drain_end(0);
    cfg_start();
    cfg_drain_end(1);
    step(2);
    expect_quiet("configuration", u_cfg_chk.fail_count);

    // A section skipped
    cfg_clear();
    for (int index = 0; index < 5; index++) cfg_beat(index);
    cfg_beat(6);
    step(2);
    expect_caught("cfg_order", u_cfg_chk.caught);

    // A sequence started again before the descriptor half 65
    cfg_clear();
    for (int index = 0; index < 12; index++) cfg_beat(index);
    cfg_sequence(0);
    step(2);
    expect_caught("cfg_order", u_cfg_chk.caught);

    // Section 32 after section 31
    cfg_clear();
    for (int index = 0; index < 33; index++) cfg_beat(index);
    step(2);
    expect_caught("cfg_order", u_cfg_chk.caught);

    // A beat in a running phase, and one in the cycle of the start
    cfg_clear();
    cfg_sequence(0);
    step(5);
    cfg_start();
    step(2);
    cfg_beat(0);
    step(2);
    expect_caught("cfg_idle", u_cfg_chk.caught);
    cfg_clear();
    cfg_sequence(0);
    step(5);
    cf_start = 1'b1;
    cfg_beat(0);
    cf_start = 1'b0;
    step(2);
    expect_caught("cfg_idle", u_cfg_chk.caught);

    // A start without a configuration since reset, and one after a
    // sequence that stopped at the descriptor half 64
    cfg_clear();
    step(5);
    cfg_start();
    step(2);
    expect_caught("start_configured", u_cfg_chk.caught);
    cfg_clear();
    cfg_sequence(0);
    step(5);
    cfg_start();
    cfg_drain_end(2);
    for (int write = 0; write < 33; write++) cfg_beat(write < 32 ? write : 64);
    step(5);
    cfg_start();
    step(2);
    expect_caught("start_configured", u_cfg_chk.caught);

    // A second start before the end of the phase
    cfg_clear();
    cfg_sequence(0);
    step(5);
    cfg_start();
    step(3);
    cfg_start();
    step(2);
    expect_caught("start_idle", u_cfg_chk.caught);

    // A beat during reset
    cfg_clear();
    rst_n        = 1'b0;
    cf_cfg_valid = 1'b1;
    step();
    cf_cfg_valid = 1'b0;
    rst_n        = 1'b1;
    step(2);
    expect_caught("reset_quiet", u_cfg_chk.caught);
  endtask

  // ==========================================================================
  // Hash table scenario
  // ==========================================================================

  task automatic tbl_clear();
    reset_all();
    u_tbl_chk.caught.delete();
    u_tbl_chk.fail_count = 0;
  endtask

  // Request fields of one port, valid set
  task automatic tbl_request(input int port, input bit write, input bit pair, input bit lock,
                             input bit unlock, input int entry, input int tag);
    tt_req_valid[port]                      = 1'b1;
    tt_req_write[port]                      = write;
    tt_req_pair[port]                       = pair;
    tt_req_lock[port]                       = lock;
    tt_req_unlock[port]                     = unlock;
    tt_req_entry[port*TT_IDX_W+:TT_IDX_W]   = TT_IDX_W'(entry);
    tt_req_wdata[port*TT_PAIR_W+:TT_PAIR_W] = TT_PAIR_W'($urandom);
    tt_req_tag[port*TT_TAG_W+:TT_TAG_W]     = TT_TAG_W'(tag);
  endtask

  // One request held for a number of cycles and then granted
  task automatic tbl_access(input int port, input bit write, input bit pair, input bit lock,
                            input bit unlock, input int entry, input int tag,
                            input int wait_cycles);
    tbl_request(port, write, pair, lock, unlock, entry, tag);
    step(wait_cycles);
    tt_req_ready[port] = 1'b1;
    step();
    tt_req_valid[port] = 1'b0;
    tt_req_ready[port] = 1'b0;
  endtask

  task automatic tbl_offer(input logic [1:0] valid, input int entry0, input int entry1,
                           input logic [1:0] take);
    tt_alloc_valid = valid;
    tt_alloc_entry = {TT_IDX_W'(entry1), TT_IDX_W'(entry0)};
    tt_alloc_take  = take;
    step();
    tt_alloc_valid = '0;
    tt_alloc_take  = '0;
  endtask

  task automatic tbl_job(input logic [3:0] mode);
    tt_mode  = mode;
    tt_start = 1'b1;
    step();
    tt_start = 1'b0;
  endtask

  task automatic run_tbl();
    // Sweep, then a BUILD_A job: requests held and granted on every port,
    // reads answered after the latency, two lanes offered and taken, a
    // locking read released and read again, distinct locks, and requests
    // withdrawn in the cycle after a flush
    tbl_clear();
    tt_busy = 1'b1;
    tbl_request(0, 1'b0, 1'b0, 1'b0, 1'b0, 1, 1);
    step(4);
    tt_busy         = 1'b0;
    tt_req_ready[0] = 1'b1;
    step();
    {tt_req_valid, tt_req_ready} = '0;
    tbl_job(TT_BUILD_A);
    for (int port = 0; port < TT_PORTS; port++) begin
      tbl_access(port, 1'b0, 1'b0, 1'b0, 1'b0, 16 + port, port, port);
      tbl_access(port, 1'b1, 1'b0, 1'b0, 1'b0, 24 + port, port + 1, 2);
    end
    for (int count = 0; count < 30; count++) begin
      if (!tt_req_valid[count%TT_PORTS])
        tbl_request(count % TT_PORTS, 1'b0, 1'b0, 1'b0, 1'b0, 32 + count % 8, count);
      tt_req_ready = 4'($urandom);
      step();
      tt_req_valid = tt_req_valid & ~tt_req_ready;
      tt_req_ready = '0;
    end
    tt_req_ready = '1;
    step();
    {tt_req_valid, tt_req_ready} = '0;
    tbl_offer(2'b01, 40, 0, 2'b00);
    tbl_offer(2'b11, 40, 41, 2'b01);
    tbl_offer(2'b11, 41, 42, 2'b11);
    tbl_access(1, 1'b0, 1'b0, 1'b1, 1'b0, 50, 3, 0);
    tt_lock_valid = 4'b0011;
    tt_lock_entry = {6'd0, 6'd0, 6'd52, 6'd50};
    step();
    tbl_access(1, 1'b1, 1'b0, 1'b0, 1'b1, 50, 3, 1);
    tt_lock_valid = 4'b0010;
    step();
    tbl_access(2, 1'b0, 1'b0, 1'b1, 1'b0, 50, 4, 0);
    tbl_access(2, 1'b0, 1'b0, 1'b0, 1'b1, 50, 4, 0);
    tt_lock_valid = '0;
    tbl_request(0, 1'b0, 1'b0, 1'b1, 1'b0, 60, 5);
    tbl_request(3, 1'b1, 1'b1, 1'b0, 1'b0, 56, 6);
    step(2);
    tt_flush = 1'b1;
    step();
    tt_flush     = 1'b0;
    tt_req_valid = '0;
    step(2);
    // A request still waiting after the flush keeps its fields until its
    // grant
    tbl_request(2, 1'b0, 1'b0, 1'b0, 1'b0, 44, 7);
    tt_flush = 1'b1;
    step();
    tt_flush = 1'b0;
    step();
    tt_req_ready[2] = 1'b1;
    step();
    {tt_req_valid, tt_req_ready} = '0;
    // A PROBE start may come with a grant, and an AGGREGATE job offers
    // group slots with a free upper half
    tbl_request(1, 1'b0, 1'b0, 1'b0, 1'b0, 7, 1);
    tt_req_ready[1] = 1'b1;
    tbl_job(TT_PROBE);
    {tt_req_valid, tt_req_ready} = '0;
    tbl_job(TT_AGGREGATE);
    tbl_offer(2'b11, 8, 16, 2'b11);
    tbl_offer(2'b01, 24, 0, 2'b01);
    tbl_access(0, 1'b1, 1'b1, 1'b0, 1'b1, 8, 0, 0);
    // With nine updates queued, room holds after one granted write and is
    // lost for one cycle after two
    tt_bmp_level = 5'd9;
    tbl_access(1, 1'b1, 1'b0, 1'b0, 1'b0, 32, 1, 0);
    tbl_request(1, 1'b1, 1'b0, 1'b0, 1'b0, 33, 2);
    tbl_request(2, 1'b1, 1'b0, 1'b0, 1'b0, 34, 3);
    tt_req_ready = 4'b0110;
    step();
    {tt_req_valid, tt_req_ready} = '0;
    tt_bmp_room                  = 1'b0;
    step();
    tt_bmp_room = 1'b1;
    step();
    tt_bmp_level = '0;
    step(TT_RD_LAT + 2);
    expect_quiet("hash table", u_tbl_chk.fail_count);

    // A waiting request withdrawn without a flush, and one withdrawn two
    // cycles after the flush
    tbl_clear();
    tbl_request(0, 1'b0, 1'b0, 1'b0, 1'b0, 3, 1);
    step(2);
    tt_req_valid = '0;
    step(2);
    expect_caught("req_hold", u_tbl_chk.caught);
    tbl_clear();
    tbl_request(0, 1'b0, 1'b0, 1'b0, 1'b0, 3, 1);
    step();
    tt_flush = 1'b1;
    step();
    tt_flush = 1'b0;
    step();
    tt_req_valid = '0;
    step(2);
    expect_caught("req_hold", u_tbl_chk.caught);

    // A waiting request that changes its entry, and one that changes in the
    // cycle after a flush
    tbl_clear();
    tbl_request(1, 1'b0, 1'b0, 1'b0, 1'b0, 3, 1);
    step();
    tt_req_entry[TT_IDX_W+:TT_IDX_W] = TT_IDX_W'(4);
    step();
    tt_req_ready[1] = 1'b1;
    step();
    {tt_req_valid, tt_req_ready} = '0;
    step(2);
    expect_caught("req_stable", u_tbl_chk.caught);
    tbl_clear();
    tbl_request(1, 1'b0, 1'b0, 1'b1, 1'b0, 3, 1);
    step();
    tt_flush = 1'b1;
    step();
    tt_flush       = 1'b0;
    tt_req_lock[1] = 1'b0;
    step();
    tt_req_ready[1] = 1'b1;
    step();
    {tt_req_valid, tt_req_ready} = '0;
    step(2);
    expect_caught("req_stable", u_tbl_chk.caught);

    // A response one cycle early, and one with another tag
    tbl_clear();
    tt_rsp_model = 1'b0;
    tbl_access(2, 1'b0, 1'b0, 1'b0, 1'b0, 9, 5, 0);
    step(TT_RD_LAT - 2);
    tt_rsp_valid_drv[2] = 1'b1;
    tt_rsp_tag_drv      = {TT_PORTS{TT_TAG_W'(5)}};
    step();
    tt_rsp_valid_drv = '0;
    step(3);
    expect_caught("rsp_latency", u_tbl_chk.caught);
    tbl_clear();
    tt_rsp_model = 1'b0;
    tbl_access(2, 1'b0, 1'b0, 1'b0, 1'b0, 9, 5, 0);
    step(TT_RD_LAT - 1);
    tt_rsp_valid_drv[2] = 1'b1;
    tt_rsp_tag_drv      = {TT_PORTS{TT_TAG_W'(6)}};
    step();
    tt_rsp_valid_drv = '0;
    step(3);
    expect_caught("rsp_tag", u_tbl_chk.caught);

    // A grant in the sweep, and at the start of a BUILD_A job
    tbl_clear();
    tt_busy = 1'b1;
    tbl_access(0, 1'b1, 1'b0, 1'b0, 1'b0, 3, 1, 0);
    tt_busy = 1'b0;
    step(2);
    expect_caught("no_grant_in_sweep", u_tbl_chk.caught);
    tbl_clear();
    tbl_request(3, 1'b0, 1'b0, 1'b0, 1'b0, 7, 1);
    tt_req_ready[3] = 1'b1;
    tbl_job(TT_BUILD_A);
    {tt_req_valid, tt_req_ready} = '0;
    step(TT_RD_LAT + 1);
    expect_caught("no_grant_at_start", u_tbl_chk.caught);
    tbl_clear();
    tt_alloc_valid = 2'b01;
    tbl_job(TT_AGGREGATE);
    tt_alloc_valid = '0;
    step(2);
    expect_caught("no_grant_at_start", u_tbl_chk.caught);

    // Lane 1 offered or taken alone, a take of an entry not offered, and
    // both lanes on one entry
    tbl_clear();
    tbl_offer(2'b10, 0, 12, 2'b00);
    step(2);
    expect_caught("lane_offer", u_tbl_chk.caught);
    tbl_clear();
    tbl_offer(2'b11, 11, 12, 2'b10);
    step(2);
    expect_caught("lane_take", u_tbl_chk.caught);
    tbl_clear();
    tbl_offer(2'b00, 11, 12, 2'b01);
    step(2);
    expect_caught("take_offered", u_tbl_chk.caught);
    tbl_clear();
    tbl_offer(2'b11, 13, 13, 2'b00);
    step(2);
    expect_caught("lanes_differ", u_tbl_chk.caught);

    // One entry in two lock places
    tbl_clear();
    tt_lock_valid = 4'b0101;
    tt_lock_entry = {6'd0, 6'd21, 6'd0, 6'd21};
    step();
    tt_lock_valid = '0;
    step(2);
    expect_caught("locked_once", u_tbl_chk.caught);

    // An entry offered after a take, and one offered after a plain write
    tbl_clear();
    tbl_job(TT_BUILD_A);
    tbl_offer(2'b01, 14, 0, 2'b01);
    tbl_offer(2'b01, 14, 0, 2'b00);
    step(2);
    expect_caught("offer_free", u_tbl_chk.caught);
    tbl_clear();
    tbl_job(TT_BUILD_A);
    tbl_access(0, 1'b1, 1'b0, 1'b0, 1'b0, 30, 0, 0);
    tbl_offer(2'b01, 30, 0, 2'b00);
    step(2);
    expect_caught("offer_free", u_tbl_chk.caught);

    // A group slot offered at an upper half, and one whose upper half is
    // occupied
    tbl_clear();
    tbl_job(TT_AGGREGATE);
    tbl_offer(2'b01, 12, 0, 2'b00);
    step(2);
    expect_caught("offer_slot", u_tbl_chk.caught);
    tbl_clear();
    tbl_job(TT_AGGREGATE);
    tbl_access(0, 1'b1, 1'b0, 1'b0, 1'b0, 20, 0, 0);
    tbl_offer(2'b01, 16, 0, 2'b00);
    step(2);
    expect_caught("offer_slot", u_tbl_chk.caught);

    // Room kept after a cycle of grants that fills the update queue, and
    // room lost with the queue empty
    tbl_clear();
    tbl_job(TT_BUILD_A);
    tt_bmp_level = 5'd8;
    step();
    tbl_request(0, 1'b1, 1'b0, 1'b0, 1'b0, 35, 0);
    tbl_request(3, 1'b1, 1'b0, 1'b0, 1'b0, 36, 0);
    tt_req_ready = 4'b1001;
    tbl_offer(2'b01, 37, 0, 2'b01);
    {tt_req_valid, tt_req_ready} = '0;
    step(2);
    tt_bmp_level = '0;
    expect_caught("bmp_room", u_tbl_chk.caught);
    tbl_clear();
    tt_bmp_room = 1'b0;
    step();
    tt_bmp_room = 1'b1;
    step();
    expect_caught("bmp_room", u_tbl_chk.caught);

    // A locking read of an entry already locked
    tbl_clear();
    tbl_job(TT_BUILD_A);
    tbl_access(0, 1'b0, 1'b0, 1'b1, 1'b0, 33, 1, 0);
    tbl_access(1, 1'b0, 1'b0, 1'b1, 1'b0, 33, 2, 0);
    step(TT_RD_LAT + 1);
    expect_caught("lock_free_entry", u_tbl_chk.caught);
  endtask

  // Values are two-state in Verilator, so the X driven here reads as a
  // known value and $isunknown is always zero
  task automatic run_tbl_known();
    tbl_clear();
    tt_busy = 1'bx;
    step();
    tt_busy = 1'b0;
    step(2);
    expect_caught("known", u_tbl_chk.caught);
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================

  // Rule failures of each checker, by the name of its test
  function automatic int failures(input string check);
    case (check)
      "stream": return u_stream_chk.fail_count;
      "fifo":
      return g_fifo[0].u_fifo_chk.fail_count + g_fifo[1].u_fifo_chk.fail_count +
          g_fifo[2].u_fifo_chk.fail_count + g_fifo[3].u_fifo_chk.fail_count +
          u_fifo_fault_chk.fail_count;
      "axil": return u_axil_chk.fail_count;
      "axi4": return u_axi4_chk.fail_count;
      "agg": return u_agg_chk.fail_count;
      "cmpl": return u_cmpl_chk.fail_count;
      "qch": return u_qch_chk.fail_count;
      "pwr": return u_pwr_chk.fail_count;
      "cfg": return u_cfg_chk.fail_count;
      "tbl": return u_tbl_chk.fail_count;
      default: return 0;
    endcase
  endfunction

  // Every checker other than the one under test sees idle inputs, so any
  // failure there is a fault of that checker
  task automatic expect_others_quiet(input string check);
    string checks[] = '{
        "stream",
        "fifo",
        "axil",
        "axi4",
        "agg",
        "cmpl",
        "qch",
        "pwr",
        "cfg",
        "tbl"
    };
    foreach (checks[index]) begin
      if (checks[index] == check) continue;
      if (failures(checks[index]) != 0) begin
        $display("ERROR: %0d rule failures of the %s checker in the %s test", failures(
                 checks[index]), checks[index], check);
        errors++;
      end
    end
  endtask

  initial begin
    string check;
    if (!$value$plusargs("check=%s", check)) check = "";
    case (check)
      "stream":    run_stream();
      "fifo":      run_fifo();
      "axil":      run_axil();
      "axi4":      run_axi4();
      "agg":       run_agg();
      "cmpl":      run_cmpl();
      "qch":       run_qch();
      "pwr":       run_pwr();
      "cfg":       run_cfg();
      "tbl":       run_tbl();
      "tbl_known": run_tbl_known();
      default: begin
        $display("ERROR: unknown +check=%s", check);
        errors++;
      end
    endcase
    step(2);
    expect_others_quiet(check == "tbl_known" ? "tbl" : check);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
