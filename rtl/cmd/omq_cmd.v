// ============================================================================
// omq_cmd.v : command unit, registers, rings and job sequencer
// ============================================================================

module omq_cmd (
  clk,
  rst_n,
  s_axil_awaddr,
  s_axil_awprot,
  s_axil_awvalid,
  s_axil_awready,
  s_axil_wdata,
  s_axil_wstrb,
  s_axil_wvalid,
  s_axil_wready,
  s_axil_bresp,
  s_axil_bvalid,
  s_axil_bready,
  s_axil_araddr,
  s_axil_arprot,
  s_axil_arvalid,
  s_axil_arready,
  s_axil_rdata,
  s_axil_rresp,
  s_axil_rvalid,
  s_axil_rready,
  irq,
  qch_run_i,
  pwr_lite_open_i,
  cmd_job_o,
  cmd_work_o,
  cmd_run_o,
  cmd_lite_busy_o,
  cmd_fetch_o,
  cmd_cfg_open_o,
  cmd_job_units_o,
  cmd_phase_o,
  cmd_record_o,
  cmd_ctl_req_valid_o,
  cmd_ctl_req_ready_i,
  cmd_ctl_req_addr_o,
  cmd_ctl_req_bytes_o,
  rd_ctl_valid_i,
  rd_ctl_ready_o,
  rd_ctl_data_i,
  rd_ctl_last_i,
  rd_ctl_resp_i,
  cmd_cfg_valid_o,
  cmd_cfg_index_o,
  cmd_cfg_data_o,
  cmd_phase_start_o,
  cmd_phase_mode_o,
  cmd_phase_side_o,
  cmd_phase_spill_o,
  cmd_phase_part_o,
  cmd_phase_keep_o,
  cmd_phase_drain_o,
  cmd_phase_flush_o,
  cmd_wr_flush_o,
  unit_done_i,
  unit_ack_i,
  unit_err_i,
  unit_err_code_i,
  srt_more_i,
  cmd_cmpl_valid_o,
  cmd_cmpl_ready_i,
  cmd_cmpl_addr_o,
  cmd_cmpl_data_o,
  wr_cmpl_done_i,
  wr_cmpl_resp_i,
  wr_rows_out_i
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer PROT_W = 3;
  localparam integer PRIO_W = 2;
  localparam integer LOG2_W = 4;
  localparam integer BASE_W = OMQ_ADDR_W - 6;
  localparam integer CMPL_W = OMQ_ADDR_W - 5;
  localparam integer SEC_W = 5;
  localparam integer BYTE_W = 8;
  localparam integer TAG_W = 64;

  input wire clk;
  input wire rst_n;
  input wire [OMQ_LITE_ADDR_W-1:0] s_axil_awaddr;
  input wire [PROT_W-1:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [OMQ_LITE_DATA_W-1:0] s_axil_wdata;
  input wire [OMQ_LITE_STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [OMQ_RESP_W-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [OMQ_LITE_ADDR_W-1:0] s_axil_araddr;
  input wire [PROT_W-1:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [OMQ_LITE_DATA_W-1:0] s_axil_rdata;
  output wire [OMQ_RESP_W-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;
  input wire qch_run_i;
  input wire pwr_lite_open_i;
  output wire cmd_job_o;
  output wire cmd_work_o;
  output wire cmd_run_o;
  output wire cmd_lite_busy_o;
  output wire cmd_fetch_o;
  output wire cmd_cfg_open_o;
  output wire [OMQ_UNITS-1:0] cmd_job_units_o;
  output wire cmd_phase_o;
  output wire cmd_record_o;
  output wire cmd_ctl_req_valid_o;
  input wire cmd_ctl_req_ready_i;
  output wire [OMQ_ADDR_W-1:0] cmd_ctl_req_addr_o;
  output wire [OMQ_CTL_BYTES_W-1:0] cmd_ctl_req_bytes_o;
  input wire rd_ctl_valid_i;
  output wire rd_ctl_ready_o;
  input wire [OMQ_DATA_W-1:0] rd_ctl_data_i;
  input wire rd_ctl_last_i;
  input wire [OMQ_RESP_W-1:0] rd_ctl_resp_i;
  output wire cmd_cfg_valid_o;
  output wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_o;
  output wire [OMQ_DATA_W-1:0] cmd_cfg_data_o;
  output wire cmd_phase_start_o;
  output wire [OMQ_MODE_W-1:0] cmd_phase_mode_o;
  output wire cmd_phase_side_o;
  output wire cmd_phase_spill_o;
  output wire [OMQ_PART_W-1:0] cmd_phase_part_o;
  output wire cmd_phase_keep_o;
  output wire cmd_phase_drain_o;
  output wire cmd_phase_flush_o;
  output wire cmd_wr_flush_o;
  input wire [OMQ_UNITS-1:0] unit_done_i;
  input wire [OMQ_UNITS-1:0] unit_ack_i;
  input wire [OMQ_UNITS-1:0] unit_err_i;
  input wire [OMQ_UNITS*BYTE_W-1:0] unit_err_code_i;
  input wire srt_more_i;
  output wire cmd_cmpl_valid_o;
  input wire cmd_cmpl_ready_i;
  output wire [OMQ_ADDR_W-1:0] cmd_cmpl_addr_o;
  output wire [OMQ_DATA_W-1:0] cmd_cmpl_data_o;
  input wire wr_cmpl_done_i;
  input wire [OMQ_RESP_W-1:0] wr_cmpl_resp_i;
  input wire [OMQ_COUNT_W-1:0] wr_rows_out_i;

  // ==========================================================================
  // Internal connections
  // ==========================================================================

  wire                                regs_lite_busy;
  wire                                regs_run;
  wire [               OMQ_RINGS-1:0] regs_enable;
  wire [        OMQ_RINGS*PRIO_W-1:0] regs_prio;
  wire [        OMQ_RINGS*LOG2_W-1:0] regs_log2;
  wire [OMQ_RINGS*OMQ_RING_IDX_W-1:0] regs_head;
  wire [OMQ_RINGS*OMQ_RING_IDX_W-1:0] regs_tail;
  wire [        OMQ_RINGS*BASE_W-1:0] regs_base;
  wire [        OMQ_RINGS*CMPL_W-1:0] regs_cmpl;
  wire [               OMQ_RINGS-1:0] regs_abort;
  wire                                arb_pending;
  wire                                arb_work;
  wire                                arb_grant_valid;
  wire [              OMQ_RING_W-1:0] arb_grant_ring;
  wire                                seq_take;
  wire                                seq_active;
  wire [              OMQ_RING_W-1:0] seq_ring;
  wire [                  BYTE_W-1:0] seq_opcode;
  wire                                seq_end;
  wire                                seq_end_ok;
  wire [              OMQ_RING_W-1:0] seq_end_ring;
  wire [          OMQ_RING_IDX_W-1:0] seq_end_index;
  wire [                  BYTE_W-1:0] seq_end_code;
  wire                                val_clear;
  wire                                val_valid;
  wire [                   SEC_W-1:0] val_index;
  wire [              OMQ_DATA_W-1:0] val_data;
  wire [                  BYTE_W-1:0] val_opcode;
  wire                                val_scr_small;
  wire                                val_scr_bad;
  wire                                val_done;
  wire [                  BYTE_W-1:0] val_status;
  wire                                val_like;
  wire                                seq_abort;
  wire                                fch_end;
  wire                                fch_run;
  wire [                  BYTE_W-1:0] fch_status;
  wire                                fch_desc_read;
  wire [                  BYTE_W-1:0] fch_opcode;
  wire [                   TAG_W-1:0] fch_tag;
  wire [             OMQ_COUNT_W-1:0] fch_rows_in;
  wire [          OMQ_RING_IDX_W-1:0] fch_index;
  wire [              OMQ_ADDR_W-1:0] fch_cmpl_addr;
  wire                                fch_part;
  wire [                  BYTE_W-1:0] fch_restart_code;

  assign cmd_job_o       = seq_active;
  assign cmd_work_o      = arb_work;
  assign cmd_run_o       = regs_run;
  assign cmd_lite_busy_o = regs_lite_busy;

  // ==========================================================================
  // Register slave
  // ==========================================================================

  omq_cmd_regs u_regs (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_awprot   (s_axil_awprot),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wdata    (s_axil_wdata),
    .s_axil_wstrb    (s_axil_wstrb),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_araddr   (s_axil_araddr),
    .s_axil_arprot   (s_axil_arprot),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .qch_run_i       (qch_run_i),
    .pwr_lite_open_i (pwr_lite_open_i),
    .regs_irq_o      (irq),
    .regs_lite_busy_o(regs_lite_busy),
    .regs_run_o      (regs_run),
    .regs_enable_o   (regs_enable),
    .regs_prio_o     (regs_prio),
    .regs_log2_o     (regs_log2),
    .regs_head_o     (regs_head),
    .regs_tail_o     (regs_tail),
    .regs_base_o     (regs_base),
    .regs_cmpl_o     (regs_cmpl),
    .regs_abort_o    (regs_abort),
    .seq_active_i    (seq_active),
    .seq_ring_i      (seq_ring),
    .seq_opcode_i    (seq_opcode),
    .arb_pending_i   (arb_pending),
    .seq_end_i       (seq_end),
    .seq_end_ok_i    (seq_end_ok),
    .seq_end_ring_i  (seq_end_ring),
    .seq_end_index_i (seq_end_index),
    .seq_end_code_i  (seq_end_code)
  );

  // ==========================================================================
  // Ring arbiter
  // ==========================================================================

  omq_cmd_arb u_arb (
    .clk              (clk),
    .rst_n            (rst_n),
    .arb_enable_i     (regs_enable),
    .arb_prio_i       (regs_prio),
    .arb_log2_i       (regs_log2),
    .arb_head_i       (regs_head),
    .arb_tail_i       (regs_tail),
    .arb_take_i       (seq_take),
    .arb_pending_o    (arb_pending),
    .arb_work_o       (arb_work),
    .arb_grant_valid_o(arb_grant_valid),
    .arb_grant_ring_o (arb_grant_ring)
  );

  // ==========================================================================
  // Job sequencer, fetch and validation
  // ==========================================================================

  omq_cmd_seq u_seq (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_run_i         (regs_run && qch_run_i),
    .seq_enable_i      (regs_enable),
    .seq_abort_i       (regs_abort),
    .arb_grant_valid_i (arb_grant_valid),
    .arb_grant_ring_i  (arb_grant_ring),
    .seq_take_o        (seq_take),
    .seq_active_o      (seq_active),
    .seq_ring_o        (seq_ring),
    .seq_opcode_o      (seq_opcode),
    .seq_end_o         (seq_end),
    .seq_end_ok_o      (seq_end_ok),
    .seq_end_ring_o    (seq_end_ring),
    .seq_end_index_o   (seq_end_index),
    .seq_end_code_o    (seq_end_code),
    .seq_abort_o       (seq_abort),
    .seq_fetch_o       (cmd_fetch_o),
    .seq_phase_o       (cmd_phase_o),
    .seq_record_o      (cmd_record_o),
    .fch_end_i         (fch_end),
    .fch_run_i         (fch_run),
    .fch_status_i      (fch_status),
    .fch_desc_read_i   (fch_desc_read),
    .fch_opcode_i      (fch_opcode),
    .fch_tag_i         (fch_tag),
    .fch_rows_in_i     (fch_rows_in),
    .fch_index_i       (fch_index),
    .fch_cmpl_addr_i   (fch_cmpl_addr),
    .fch_part_i        (fch_part),
    .fch_restart_code_i(fch_restart_code),
    .cmd_phase_start_o (cmd_phase_start_o),
    .cmd_phase_mode_o  (cmd_phase_mode_o),
    .cmd_phase_side_o  (cmd_phase_side_o),
    .cmd_phase_spill_o (cmd_phase_spill_o),
    .cmd_phase_part_o  (cmd_phase_part_o),
    .cmd_phase_keep_o  (cmd_phase_keep_o),
    .cmd_phase_drain_o (cmd_phase_drain_o),
    .cmd_phase_flush_o (cmd_phase_flush_o),
    .cmd_wr_flush_o    (cmd_wr_flush_o),
    .unit_done_i       (unit_done_i),
    .unit_ack_i        (unit_ack_i),
    .unit_err_i        (unit_err_i),
    .unit_err_code_i   (unit_err_code_i),
    .srt_more_i        (srt_more_i),
    .cmd_cmpl_valid_o  (cmd_cmpl_valid_o),
    .cmd_cmpl_ready_i  (cmd_cmpl_ready_i),
    .cmd_cmpl_addr_o   (cmd_cmpl_addr_o),
    .cmd_cmpl_data_o   (cmd_cmpl_data_o),
    .wr_cmpl_done_i    (wr_cmpl_done_i),
    .wr_cmpl_resp_i    (wr_cmpl_resp_i),
    .wr_rows_out_i     (wr_rows_out_i)
  );

  omq_cmd_fetch u_fetch (
    .clk                (clk),
    .rst_n              (rst_n),
    .fch_go_i           (seq_take),
    .fch_ring_i         (seq_ring),
    .fch_abort_i        (seq_abort),
    .fch_log2_i         (regs_log2),
    .fch_head_i         (regs_head),
    .fch_base_i         (regs_base),
    .fch_cmpl_i         (regs_cmpl),
    .fch_end_o          (fch_end),
    .fch_run_o          (fch_run),
    .fch_status_o       (fch_status),
    .fch_desc_read_o    (fch_desc_read),
    .fch_opcode_o       (fch_opcode),
    .fch_tag_o          (fch_tag),
    .fch_rows_in_o      (fch_rows_in),
    .fch_index_o        (fch_index),
    .fch_cmpl_addr_o    (fch_cmpl_addr),
    .fch_part_o         (fch_part),
    .fch_restart_code_o (fch_restart_code),
    .val_clear_o        (val_clear),
    .val_valid_o        (val_valid),
    .val_index_o        (val_index),
    .val_data_o         (val_data),
    .val_opcode_o       (val_opcode),
    .val_scr_small_o    (val_scr_small),
    .val_scr_bad_o      (val_scr_bad),
    .val_done_i         (val_done),
    .val_status_i       (val_status),
    .val_like_i         (val_like),
    .cmd_ctl_req_valid_o(cmd_ctl_req_valid_o),
    .cmd_ctl_req_ready_i(cmd_ctl_req_ready_i),
    .cmd_ctl_req_addr_o (cmd_ctl_req_addr_o),
    .cmd_ctl_req_bytes_o(cmd_ctl_req_bytes_o),
    .rd_ctl_valid_i     (rd_ctl_valid_i),
    .rd_ctl_ready_o     (rd_ctl_ready_o),
    .rd_ctl_data_i      (rd_ctl_data_i),
    .rd_ctl_last_i      (rd_ctl_last_i),
    .rd_ctl_resp_i      (rd_ctl_resp_i),
    .cmd_cfg_valid_o    (cmd_cfg_valid_o),
    .cmd_cfg_index_o    (cmd_cfg_index_o),
    .cmd_cfg_data_o     (cmd_cfg_data_o),
    .fch_cfg_open_o     (cmd_cfg_open_o),
    .fch_job_units_o    (cmd_job_units_o)
  );

  omq_cmd_val u_val (
    .clk            (clk),
    .rst_n          (rst_n),
    .val_clear_i    (val_clear),
    .val_valid_i    (val_valid),
    .val_index_i    (val_index),
    .val_data_i     (val_data),
    .val_opcode_i   (val_opcode),
    .val_scr_small_i(val_scr_small),
    .val_scr_bad_i  (val_scr_bad),
    .val_done_o     (val_done),
    .val_status_o   (val_status),
    .val_like_o     (val_like)
  );

endmodule
