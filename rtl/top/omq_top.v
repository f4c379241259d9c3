// ============================================================================
// omq_top.v : Omey-QPE top level
// ============================================================================

module omq_top (
  input wire clk,
  input wire rst_n,

  // AXI4 master
  output wire [  5:0] m_axi_awid,
  output wire [ 47:0] m_axi_awaddr,
  output wire [  7:0] m_axi_awlen,
  output wire [  2:0] m_axi_awsize,
  output wire [  1:0] m_axi_awburst,
  output wire [  3:0] m_axi_awcache,
  output wire [  2:0] m_axi_awprot,
  output wire         m_axi_awvalid,
  input  wire         m_axi_awready,
  output wire [255:0] m_axi_wdata,
  output wire [ 31:0] m_axi_wstrb,
  output wire         m_axi_wlast,
  output wire         m_axi_wvalid,
  input  wire         m_axi_wready,
  input  wire [  5:0] m_axi_bid,
  input  wire [  1:0] m_axi_bresp,
  input  wire         m_axi_bvalid,
  output wire         m_axi_bready,
  output wire [  5:0] m_axi_arid,
  output wire [ 47:0] m_axi_araddr,
  output wire [  7:0] m_axi_arlen,
  output wire [  2:0] m_axi_arsize,
  output wire [  1:0] m_axi_arburst,
  output wire [  3:0] m_axi_arcache,
  output wire [  2:0] m_axi_arprot,
  output wire         m_axi_arvalid,
  input  wire         m_axi_arready,
  input  wire [  5:0] m_axi_rid,
  input  wire [255:0] m_axi_rdata,
  input  wire [  1:0] m_axi_rresp,
  input  wire         m_axi_rlast,
  input  wire         m_axi_rvalid,
  output wire         m_axi_rready,

  // AXI4-Lite slave
  input  wire [11:0] s_axil_awaddr,
  input  wire [ 2:0] s_axil_awprot,
  input  wire        s_axil_awvalid,
  output wire        s_axil_awready,
  input  wire [31:0] s_axil_wdata,
  input  wire [ 3:0] s_axil_wstrb,
  input  wire        s_axil_wvalid,
  output wire        s_axil_wready,
  output wire [ 1:0] s_axil_bresp,
  output wire        s_axil_bvalid,
  input  wire        s_axil_bready,
  input  wire [11:0] s_axil_araddr,
  input  wire [ 2:0] s_axil_arprot,
  input  wire        s_axil_arvalid,
  output wire        s_axil_arready,
  output wire [31:0] s_axil_rdata,
  output wire [ 1:0] s_axil_rresp,
  output wire        s_axil_rvalid,
  input  wire        s_axil_rready,

  // Interrupt and Q-channel
  output wire irq,
  input  wire qreqn,
  output wire qacceptn,
  output wire qdeny,
  output wire qactive
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  // ==========================================================================
  // Internal streams
  // ==========================================================================

  // Control read port
  wire                                            cmd_ctl_req_valid;
  wire                                            cmd_ctl_req_ready;
  wire [                          OMQ_ADDR_W-1:0] cmd_ctl_req_addr;
  wire [                     OMQ_CTL_BYTES_W-1:0] cmd_ctl_req_bytes;
  wire                                            rd_ctl_valid;
  wire                                            rd_ctl_ready;
  wire [                          OMQ_DATA_W-1:0] rd_ctl_data;
  wire                                            rd_ctl_last;
  wire [                          OMQ_RESP_W-1:0] rd_ctl_resp;

  // Configuration and phases
  wire                                            cmd_cfg_valid;
  wire [                     OMQ_CFG_INDEX_W-1:0] cmd_cfg_index;
  wire [                          OMQ_DATA_W-1:0] cmd_cfg_data;
  wire                                            cmd_phase_start;
  wire [                          OMQ_MODE_W-1:0] cmd_phase_mode;
  wire                                            cmd_phase_side;
  wire                                            cmd_phase_spill;
  wire [                          OMQ_PART_W-1:0] cmd_phase_part;
  wire                                            cmd_phase_keep;
  wire                                            cmd_phase_drain;
  wire                                            cmd_phase_flush;
  wire                                            cmd_wr_flush;
  wire [                           OMQ_UNITS-1:0] unit_done;
  wire [                           OMQ_UNITS-1:0] unit_ack;
  wire [                           OMQ_UNITS-1:0] unit_err;
  wire [                         OMQ_UNITS*8-1:0] unit_err_code;

  // Completion record
  wire                                            cmd_cmpl_valid;
  wire                                            cmd_cmpl_ready;
  wire [                          OMQ_ADDR_W-1:0] cmd_cmpl_addr;
  wire [                          OMQ_DATA_W-1:0] cmd_cmpl_data;
  wire                                            wr_cmpl_done;
  wire [                          OMQ_RESP_W-1:0] wr_cmpl_resp;
  wire [                         OMQ_COUNT_W-1:0] wr_rows_out;

  // Batch stream
  wire                                            rd_bat_valid;
  wire                                            rd_bat_ready;
  wire [                         OMQ_BATCH_W-1:0] rd_bat_data;
  wire [                          OMQ_NULL_W-1:0] rd_bat_null;
  wire [                           OMQ_LANES-1:0] rd_bat_lanes;
  wire [                           OMQ_ROW_W-1:0] rd_bat_row;
  wire [                      OMQ_BEAT_IDX_W-1:0] rd_bat_beat;
  wire                                            rd_bat_last_beat;
  wire                                            rd_bat_last_batch;

  // String stream and LIKE results
  wire                                            rd_str_valid;
  wire                                            rd_str_ready;
  wire [                     OMQ_STR_BYTES*8-1:0] rd_str_data;
  wire [                       OMQ_STR_BYTES-1:0] rd_str_byte;
  wire [                       OMQ_STR_BYTES-1:0] rd_str_end;
  wire [                       OMQ_STR_BYTES-1:0] rd_str_null;
  wire                                            lk_valid;
  wire                                            lk_ready;
  wire [                           OMQ_LANES-1:0] lk_true;
  wire [                           OMQ_LANES-1:0] lk_null;

  // Selected batch stream
  wire                                            flt_sel_valid;
  wire                                            flt_sel_ready;
  wire [                         OMQ_BATCH_W-1:0] flt_sel_data;
  wire [                          OMQ_NULL_W-1:0] flt_sel_null;
  wire [                           OMQ_LANES-1:0] flt_sel_lanes;
  wire [                           OMQ_LANES-1:0] flt_sel_mask;
  wire [                           OMQ_ROW_W-1:0] flt_sel_row;
  wire [                      OMQ_BEAT_IDX_W-1:0] flt_sel_beat;
  wire                                            flt_sel_last_beat;
  wire                                            flt_sel_last_batch;
  wire                                            wr_sel_ready;
  wire                                            hsh_sel_ready;
  wire                                            srt_sel_ready;

  // Sink records into omq_wr
  wire                                            snk_rec_valid;
  wire                                            snk_rec_ready;
  wire [                          OMQ_DATA_W-1:0] snk_rec_data;
  wire [                     OMQ_REC_BYTES_W-1:0] snk_rec_bytes;
  wire [                     OMQ_REC_COUNT_W-1:0] snk_rec_count;
  wire                                            join_rec_valid;
  wire [                          OMQ_DATA_W-1:0] join_rec_data;
  wire [                     OMQ_REC_BYTES_W-1:0] join_rec_bytes;
  wire [                     OMQ_REC_COUNT_W-1:0] join_rec_count;
  wire                                            agg_rec_valid;
  wire [                          OMQ_DATA_W-1:0] agg_rec_data;
  wire [                     OMQ_REC_BYTES_W-1:0] agg_rec_bytes;
  wire [                     OMQ_REC_COUNT_W-1:0] agg_rec_count;
  wire                                            srt_rec_valid;
  wire [                          OMQ_DATA_W-1:0] srt_rec_data;
  wire [                     OMQ_REC_BYTES_W-1:0] srt_rec_bytes;
  wire [                     OMQ_REC_COUNT_W-1:0] srt_rec_count;
  wire                                            prt_rec_valid;
  wire [                          OMQ_DATA_W-1:0] prt_rec_data;
  wire [                     OMQ_REC_BYTES_W-1:0] prt_rec_bytes;
  wire [                     OMQ_REC_COUNT_W-1:0] prt_rec_count;

  // Run contexts of omq_srt and omq_part, run records and scratch records
  wire                                            srt_ctx_valid;
  wire                                            srt_ctx_ready;
  wire [                       OMQ_SRT_WAY_W-1:0] srt_ctx_idx;
  wire [                          OMQ_ADDR_W-1:0] srt_ctx_addr;
  wire [                     OMQ_SRT_BYTES_W-1:0] srt_ctx_bytes;
  wire                                            srt_ctx_last;
  wire                                            srt_ctx_end;
  wire                                            sort_ctx_valid;
  wire [                       OMQ_SRT_WAY_W-1:0] sort_ctx_idx;
  wire [                          OMQ_ADDR_W-1:0] sort_ctx_addr;
  wire [                     OMQ_SRT_BYTES_W-1:0] sort_ctx_bytes;
  wire                                            sort_ctx_last;
  wire                                            sort_ctx_end;
  wire                                            prt_ctx_valid;
  wire [                       OMQ_SRT_WAY_W-1:0] prt_ctx_idx;
  wire [                          OMQ_ADDR_W-1:0] prt_ctx_addr;
  wire [                     OMQ_SRT_BYTES_W-1:0] prt_ctx_bytes;
  wire                                            prt_ctx_last;
  wire                                            prt_ctx_end;
  wire                                            rd_rec_valid;
  wire [                       OMQ_SRT_WAY_W-1:0] rd_rec_ctx;
  wire [                       OMQ_SRT_REC_W-1:0] rd_rec_data;
  wire                                            rd_rec_last;
  wire [                        OMQ_SRT_WAYS-1:0] srt_rec_pop;
  wire [                        OMQ_SRT_WAYS-1:0] sort_rec_pop;
  wire                                            hsh_rec_pop;
  wire [                    OMQ_PART_COUNT_W-1:0] prt_rows;

  // Partition write port
  wire                                            prt_wr_valid;
  wire                                            prt_wr_ready;
  wire [                          OMQ_PART_W-1:0] prt_wr_stream;
  wire [                           OMQ_BLK_W-1:0] prt_wr_block;
  wire [                    OMQ_BURST_BEAT_W-1:0] prt_wr_beat;
  wire [                          OMQ_DATA_W-1:0] prt_wr_data;
  wire                                            srt_scr_valid;
  wire                                            srt_scr_ready;
  wire [                       OMQ_SRT_REC_W-1:0] srt_scr_data;
  wire [                          OMQ_ADDR_W-1:0] srt_scr_base;

  // Key stream
  wire                                            hsh_key_valid;
  wire                                            hsh_key_ready;
  wire [                       OMQ_KEY_LANES-1:0] hsh_key_lanes;
  wire [            OMQ_KEY_LANES*OMQ_HASH_W-1:0] hsh_key_hash;
  wire [             OMQ_KEY_LANES*OMQ_KEY_W-1:0] hsh_key_data;
  wire [        OMQ_KEY_LANES*OMQ_KEY_NULL_W-1:0] hsh_key_null;
  wire [             OMQ_KEY_LANES*OMQ_ROW_W-1:0] hsh_key_row;
  wire [OMQ_KEY_LANES*OMQ_MAX_AGGS*OMQ_AGG_W-1:0] hsh_key_agg;
  wire [          OMQ_KEY_LANES*OMQ_MAX_AGGS-1:0] hsh_key_agg_null;
  wire                                            hsh_key_last;
  wire                                            join_key_ready;
  wire                                            agg_key_ready;
  wire                                            prt_key_ready;

  // Hash table ports
  wire [                       OMQ_TBL_PORTS-1:0] tbl_req_valid;
  wire [                       OMQ_TBL_PORTS-1:0] tbl_req_write;
  wire [                       OMQ_TBL_PORTS-1:0] tbl_req_pair;
  wire [                       OMQ_TBL_PORTS-1:0] tbl_req_lock;
  wire [                       OMQ_TBL_PORTS-1:0] tbl_req_unlock;
  wire [         OMQ_TBL_PORTS*OMQ_TBL_IDX_W-1:0] tbl_req_entry;
  wire [        OMQ_TBL_PORTS*OMQ_TBL_PAIR_W-1:0] tbl_req_wdata;
  wire [         OMQ_TBL_PORTS*OMQ_TBL_TAG_W-1:0] tbl_req_tag;
  wire [                       OMQ_TBL_PORTS-1:0] tbl_req_ready;
  wire [                       OMQ_TBL_PORTS-1:0] tbl_rsp_valid;
  wire [         OMQ_TBL_PORTS*OMQ_TBL_TAG_W-1:0] tbl_rsp_tag;
  wire [        OMQ_TBL_PORTS*OMQ_TBL_PAIR_W-1:0] tbl_rsp_data;
  wire                                            tbl_busy;
  wire [                       OMQ_KEY_LANES-1:0] tbl_alloc_valid;
  wire [         OMQ_KEY_LANES*OMQ_TBL_IDX_W-1:0] tbl_alloc_entry;
  wire [                       OMQ_KEY_LANES-1:0] tbl_alloc_take;
  wire                                            tbl_park_valid;
  wire [                       OMQ_TBL_IDX_W-1:0] tbl_park_entry;
  wire                                            tbl_park_take;

  // Table requests of each client, zero while it has no phase
  wire [                       OMQ_TBL_PORTS-1:0] join_req_valid;
  wire [                       OMQ_TBL_PORTS-1:0] join_req_write;
  wire [                       OMQ_TBL_PORTS-1:0] join_req_pair;
  wire [                       OMQ_TBL_PORTS-1:0] join_req_lock;
  wire [                       OMQ_TBL_PORTS-1:0] join_req_unlock;
  wire [         OMQ_TBL_PORTS*OMQ_TBL_IDX_W-1:0] join_req_entry;
  wire [        OMQ_TBL_PORTS*OMQ_TBL_PAIR_W-1:0] join_req_wdata;
  wire [         OMQ_TBL_PORTS*OMQ_TBL_TAG_W-1:0] join_req_tag;
  wire [                       OMQ_KEY_LANES-1:0] join_alloc_take;
  wire                                            join_park_take;
  wire [                       OMQ_TBL_PORTS-1:0] agg_req_valid;
  wire [                       OMQ_TBL_PORTS-1:0] agg_req_write;
  wire [                       OMQ_TBL_PORTS-1:0] agg_req_pair;
  wire [                       OMQ_TBL_PORTS-1:0] agg_req_lock;
  wire [                       OMQ_TBL_PORTS-1:0] agg_req_unlock;
  wire [         OMQ_TBL_PORTS*OMQ_TBL_IDX_W-1:0] agg_req_entry;
  wire [        OMQ_TBL_PORTS*OMQ_TBL_PAIR_W-1:0] agg_req_wdata;
  wire [         OMQ_TBL_PORTS*OMQ_TBL_TAG_W-1:0] agg_req_tag;
  wire [                       OMQ_KEY_LANES-1:0] agg_alloc_take;
  wire                                            agg_park_take;

  // Unit status
  wire [                           OMQ_UNITS-1:0] unit_done_raw;
  wire [                           OMQ_UNITS-1:0] unit_ack_raw;
  wire [                           OMQ_UNITS-1:0] unit_err_raw;
  wire [                             OMQ_UNITS:0] unit_busy;
  wire                                            rd_busy;
  wire                                            flt_busy;
  wire                                            wr_busy;
  wire                                            hsh_busy;
  wire                                            join_busy;
  wire                                            agg_busy;
  wire                                            srt_busy;
  wire                                            prt_busy;
  wire                                            tbl_work;
  wire                                            rd_done;
  wire                                            rd_ack;
  wire                                            rd_err;
  wire [                                     7:0] rd_err_code;
  wire                                            flt_done;
  wire                                            flt_ack;
  wire                                            lk_done;
  wire                                            lk_busy;
  wire                                            lk_ack;
  wire                                            wr_done;
  wire                                            wr_ack;
  wire                                            wr_err;
  wire [                                     7:0] wr_err_code;
  wire                                            hsh_done;
  wire                                            hsh_ack;
  wire                                            join_done;
  wire                                            join_ack;
  wire                                            agg_done;
  wire                                            agg_ack;
  wire                                            agg_err;
  wire [                                     7:0] agg_err_code;
  wire                                            srt_done;
  wire                                            srt_ack;
  wire                                            srt_err;
  wire [                                     7:0] srt_err_code;
  wire                                            srt_more;
  wire                                            prt_done;
  wire                                            prt_ack;
  wire                                            prt_err;
  wire [                                     7:0] prt_err_code;

  assign unit_done_raw = {
    prt_done, srt_done, agg_done, join_done, hsh_done, lk_done, wr_done, flt_done, rd_done
  };
  assign unit_ack_raw = {
    prt_ack, srt_ack, agg_ack, join_ack, hsh_ack, lk_ack, wr_ack, flt_ack, rd_ack
  };
  assign unit_err_raw = {prt_err, srt_err, agg_err, 3'b000, wr_err, 1'b0, rd_err};
  assign unit_err_code = {
    prt_err_code, srt_err_code, agg_err_code, 24'd0, wr_err_code, 8'd0, rd_err_code
  };
  assign unit_busy = {
    tbl_work, prt_busy, srt_busy, agg_busy, join_busy, hsh_busy, lk_busy, wr_busy, flt_busy, rd_busy
  };

  // Only the receiver that takes part in a phase raises its ready
  assign flt_sel_ready = wr_sel_ready || hsh_sel_ready || srt_sel_ready;

  assign hsh_key_ready = join_key_ready || agg_key_ready || prt_key_ready;

  // omq_srt drives the run context port only in MERGE and omq_part only in
  // the second pass. omq_srt keeps the end flag of its last entry after a
  // pass, so each source is gated by its own valid.
  assign srt_ctx_valid = sort_ctx_valid | prt_ctx_valid;
  assign srt_ctx_idx    = ({OMQ_SRT_WAY_W{sort_ctx_valid}} & sort_ctx_idx) |
                          ({OMQ_SRT_WAY_W{prt_ctx_valid}} & prt_ctx_idx);
  assign srt_ctx_addr   = ({OMQ_ADDR_W{sort_ctx_valid}} & sort_ctx_addr) |
                          ({OMQ_ADDR_W{prt_ctx_valid}} & prt_ctx_addr);
  assign srt_ctx_bytes  = ({OMQ_SRT_BYTES_W{sort_ctx_valid}} & sort_ctx_bytes) |
                          ({OMQ_SRT_BYTES_W{prt_ctx_valid}} & prt_ctx_bytes);
  assign srt_ctx_last = (sort_ctx_valid & sort_ctx_last) | (prt_ctx_valid & prt_ctx_last);
  assign srt_ctx_end = (sort_ctx_valid & sort_ctx_end) | (prt_ctx_valid & prt_ctx_end);
  assign srt_rec_pop = sort_rec_pop | {{(OMQ_SRT_WAYS - 1) {1'b0}}, hsh_rec_pop};

  // Table clients and record sinks, each idle outside its own phases
  assign tbl_req_valid = join_req_valid | agg_req_valid;
  assign tbl_req_write = join_req_write | agg_req_write;
  assign tbl_req_pair = join_req_pair | agg_req_pair;
  assign tbl_req_lock = join_req_lock | agg_req_lock;
  assign tbl_req_unlock = join_req_unlock | agg_req_unlock;
  assign tbl_req_entry = join_req_entry | agg_req_entry;
  assign tbl_req_wdata = join_req_wdata | agg_req_wdata;
  assign tbl_req_tag = join_req_tag | agg_req_tag;
  assign tbl_alloc_take = join_alloc_take | agg_alloc_take;
  assign tbl_park_take = join_park_take | agg_park_take;

  // A record source may hold its last fields while valid is low, so each
  // one is gated by its own valid
  assign snk_rec_valid = join_rec_valid | agg_rec_valid | srt_rec_valid | prt_rec_valid;
  assign snk_rec_data   = ({OMQ_DATA_W{join_rec_valid}} & join_rec_data) |
                          ({OMQ_DATA_W{agg_rec_valid}} & agg_rec_data) |
                          ({OMQ_DATA_W{srt_rec_valid}} & srt_rec_data) |
                          ({OMQ_DATA_W{prt_rec_valid}} & prt_rec_data);
  assign snk_rec_bytes  = ({OMQ_REC_BYTES_W{join_rec_valid}} & join_rec_bytes) |
                          ({OMQ_REC_BYTES_W{agg_rec_valid}} & agg_rec_bytes) |
                          ({OMQ_REC_BYTES_W{srt_rec_valid}} & srt_rec_bytes) |
                          ({OMQ_REC_BYTES_W{prt_rec_valid}} & prt_rec_bytes);
  assign snk_rec_count  = ({OMQ_REC_COUNT_W{join_rec_valid}} & join_rec_count) |
                          ({OMQ_REC_COUNT_W{agg_rec_valid}} & agg_rec_count) |
                          ({OMQ_REC_COUNT_W{srt_rec_valid}} & srt_rec_count) |
                          ({OMQ_REC_COUNT_W{prt_rec_valid}} & prt_rec_count);

  // ==========================================================================
  // Reset, power control and clock gates
  // ==========================================================================

  localparam integer GATES = OMQ_UNITS + 2;
  localparam integer GATE_TBL = OMQ_UNITS;
  localparam integer GATE_CMD = OMQ_UNITS + 1;

  wire                 top_rst_n;
  wire [    GATES-1:0] pwr_en;
  wire                 pwr_qch_run;
  wire                 pwr_lite_open;
  wire                 cmd_job;
  wire                 cmd_work;
  wire                 cmd_run;
  wire                 cmd_lite_busy;
  wire                 cmd_fetch;
  wire                 cmd_cfg_open;
  wire [OMQ_UNITS-1:0] cmd_job_units;
  wire                 cmd_phase;
  wire                 cmd_record;
  wire                 cmd_gclk;
  wire                 rd_gclk;
  wire                 flt_gclk;
  wire                 wr_gclk;
  wire                 hsh_gclk;
  wire                 join_gclk;
  wire                 agg_gclk;
  wire                 srt_gclk;
  wire                 part_gclk;
  wire                 tbl_gclk;

  wire                 like_gclk;

  omq_rst_sync u_rst_sync (
    .clk    (clk),
    .rst_n_i(rst_n),
    .rst_n_o(top_rst_n)
  );

  omq_pwr u_pwr (
    .clk              (clk),
    .rst_n            (top_rst_n),
    .qreqn            (qreqn),
    .qacceptn         (qacceptn),
    .qdeny            (qdeny),
    .qactive          (qactive),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_arvalid   (s_axil_arvalid),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .cmd_job_i        (cmd_job),
    .cmd_work_i       (cmd_work),
    .cmd_run_i        (cmd_run),
    .cmd_lite_busy_i  (cmd_lite_busy),
    .cmd_fetch_i      (cmd_fetch),
    .cmd_cfg_open_i   (cmd_cfg_open),
    .cmd_job_units_i  (cmd_job_units),
    .cmd_phase_i      (cmd_phase),
    .cmd_phase_mode_i (cmd_phase_mode),
    .cmd_phase_spill_i(cmd_phase_spill),
    .cmd_record_i     (cmd_record),
    .cmd_phase_start_i(cmd_phase_start),
    .cmd_phase_drain_i(cmd_phase_drain),
    .cmd_phase_flush_i(cmd_phase_flush),
    .cmd_wr_flush_i   (cmd_wr_flush),
    .unit_busy_i      (unit_busy),
    .unit_done_i      (unit_done_raw),
    .unit_ack_i       (unit_ack_raw),
    .unit_err_i       (unit_err_raw),
    .pwr_done_o       (unit_done),
    .pwr_ack_o        (unit_ack),
    .pwr_err_o        (unit_err),
    .pwr_en_o         (pwr_en),
    .pwr_qch_run_o    (pwr_qch_run),
    .pwr_lite_open_o  (pwr_lite_open)
  );

  // No scan port in this release, so test_en_i is tied low
  omq_cg u_cg_cmd (
    .clk      (clk),
    .en_i     (pwr_en[GATE_CMD]),
    .test_en_i(1'b0),
    .gclk_o   (cmd_gclk)
  );

  omq_cg u_cg_rd (
    .clk      (clk),
    .en_i     (pwr_en[OMQ_UNIT_RD]),
    .test_en_i(1'b0),
    .gclk_o   (rd_gclk)
  );

  omq_cg u_cg_flt (
    .clk      (clk),
    .en_i     (pwr_en[OMQ_UNIT_FLT]),
    .test_en_i(1'b0),
    .gclk_o   (flt_gclk)
  );

  omq_cg u_cg_wr (
    .clk      (clk),
    .en_i     (pwr_en[OMQ_UNIT_WR]),
    .test_en_i(1'b0),
    .gclk_o   (wr_gclk)
  );

  omq_cg u_cg_like (
    .clk      (clk),
    .en_i     (pwr_en[OMQ_UNIT_LIKE]),
    .test_en_i(1'b0),
    .gclk_o   (like_gclk)
  );

  omq_cg u_cg_hsh (
    .clk      (clk),
    .en_i     (pwr_en[OMQ_UNIT_HSH]),
    .test_en_i(1'b0),
    .gclk_o   (hsh_gclk)
  );

  omq_cg u_cg_join (
    .clk      (clk),
    .en_i     (pwr_en[OMQ_UNIT_JOIN]),
    .test_en_i(1'b0),
    .gclk_o   (join_gclk)
  );

  omq_cg u_cg_agg (
    .clk      (clk),
    .en_i     (pwr_en[OMQ_UNIT_AGG]),
    .test_en_i(1'b0),
    .gclk_o   (agg_gclk)
  );

  omq_cg u_cg_srt (
    .clk      (clk),
    .en_i     (pwr_en[OMQ_UNIT_SRT]),
    .test_en_i(1'b0),
    .gclk_o   (srt_gclk)
  );

  omq_cg u_cg_part (
    .clk      (clk),
    .en_i     (pwr_en[OMQ_UNIT_PART]),
    .test_en_i(1'b0),
    .gclk_o   (part_gclk)
  );

  omq_cg u_cg_tbl (
    .clk      (clk),
    .en_i     (pwr_en[GATE_TBL]),
    .test_en_i(1'b0),
    .gclk_o   (tbl_gclk)
  );

  // ==========================================================================
  // Command unit
  // ==========================================================================

  omq_cmd u_cmd (
    .clk                (cmd_gclk),
    .rst_n              (top_rst_n),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_awprot      (s_axil_awprot),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wdata       (s_axil_wdata),
    .s_axil_wstrb       (s_axil_wstrb),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_araddr      (s_axil_araddr),
    .s_axil_arprot      (s_axil_arprot),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .irq                (irq),
    .qch_run_i          (pwr_qch_run),
    .pwr_lite_open_i    (pwr_lite_open),
    .cmd_job_o          (cmd_job),
    .cmd_work_o         (cmd_work),
    .cmd_run_o          (cmd_run),
    .cmd_lite_busy_o    (cmd_lite_busy),
    .cmd_fetch_o        (cmd_fetch),
    .cmd_cfg_open_o     (cmd_cfg_open),
    .cmd_job_units_o    (cmd_job_units),
    .cmd_phase_o        (cmd_phase),
    .cmd_record_o       (cmd_record),
    .cmd_ctl_req_valid_o(cmd_ctl_req_valid),
    .cmd_ctl_req_ready_i(cmd_ctl_req_ready),
    .cmd_ctl_req_addr_o (cmd_ctl_req_addr),
    .cmd_ctl_req_bytes_o(cmd_ctl_req_bytes),
    .rd_ctl_valid_i     (rd_ctl_valid),
    .rd_ctl_ready_o     (rd_ctl_ready),
    .rd_ctl_data_i      (rd_ctl_data),
    .rd_ctl_last_i      (rd_ctl_last),
    .rd_ctl_resp_i      (rd_ctl_resp),
    .cmd_cfg_valid_o    (cmd_cfg_valid),
    .cmd_cfg_index_o    (cmd_cfg_index),
    .cmd_cfg_data_o     (cmd_cfg_data),
    .cmd_phase_start_o  (cmd_phase_start),
    .cmd_phase_mode_o   (cmd_phase_mode),
    .cmd_phase_side_o   (cmd_phase_side),
    .cmd_phase_spill_o  (cmd_phase_spill),
    .cmd_phase_part_o   (cmd_phase_part),
    .cmd_phase_keep_o   (cmd_phase_keep),
    .cmd_phase_drain_o  (cmd_phase_drain),
    .cmd_phase_flush_o  (cmd_phase_flush),
    .cmd_wr_flush_o     (cmd_wr_flush),
    .unit_done_i        (unit_done),
    .unit_ack_i         (unit_ack),
    .unit_err_i         (unit_err),
    .unit_err_code_i    (unit_err_code),
    .srt_more_i         (srt_more),
    .cmd_cmpl_valid_o   (cmd_cmpl_valid),
    .cmd_cmpl_ready_i   (cmd_cmpl_ready),
    .cmd_cmpl_addr_o    (cmd_cmpl_addr),
    .cmd_cmpl_data_o    (cmd_cmpl_data),
    .wr_cmpl_done_i     (wr_cmpl_done),
    .wr_cmpl_resp_i     (wr_cmpl_resp),
    .wr_rows_out_i      (wr_rows_out)
  );

  // ==========================================================================
  // Read DMA
  // ==========================================================================

  omq_rd u_rd (
    .clk                (rd_gclk),
    .rst_n              (top_rst_n),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arprot       (m_axi_arprot),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .pwr_en_i           (pwr_en[OMQ_UNIT_RD]),
    .cmd_cfg_valid_i    (cmd_cfg_valid),
    .cmd_cfg_index_i    (cmd_cfg_index),
    .cmd_cfg_data_i     (cmd_cfg_data),
    .cmd_phase_start_i  (cmd_phase_start),
    .cmd_phase_mode_i   (cmd_phase_mode),
    .cmd_phase_side_i   (cmd_phase_side),
    .cmd_phase_spill_i  (cmd_phase_spill),
    .cmd_phase_flush_i  (cmd_phase_flush),
    .rd_done_o          (rd_done),
    .rd_ack_o           (rd_ack),
    .rd_err_o           (rd_err),
    .rd_err_code_o      (rd_err_code),
    .rd_busy_o          (rd_busy),
    .cmd_ctl_req_valid_i(cmd_ctl_req_valid),
    .cmd_ctl_req_ready_o(cmd_ctl_req_ready),
    .cmd_ctl_req_addr_i (cmd_ctl_req_addr),
    .cmd_ctl_req_bytes_i(cmd_ctl_req_bytes),
    .rd_ctl_valid_o     (rd_ctl_valid),
    .rd_ctl_ready_i     (rd_ctl_ready),
    .rd_ctl_data_o      (rd_ctl_data),
    .rd_ctl_last_o      (rd_ctl_last),
    .rd_ctl_resp_o      (rd_ctl_resp),
    .rd_bat_valid_o     (rd_bat_valid),
    .rd_bat_ready_i     (rd_bat_ready),
    .rd_bat_data_o      (rd_bat_data),
    .rd_bat_null_o      (rd_bat_null),
    .rd_bat_lanes_o     (rd_bat_lanes),
    .rd_bat_row_o       (rd_bat_row),
    .rd_bat_beat_o      (rd_bat_beat),
    .rd_bat_last_beat_o (rd_bat_last_beat),
    .rd_bat_last_batch_o(rd_bat_last_batch),
    .rd_str_valid_o     (rd_str_valid),
    .rd_str_ready_i     (rd_str_ready),
    .rd_str_data_o      (rd_str_data),
    .rd_str_byte_o      (rd_str_byte),
    .rd_str_end_o       (rd_str_end),
    .rd_str_null_o      (rd_str_null),
    .srt_ctx_valid_i    (srt_ctx_valid),
    .srt_ctx_ready_o    (srt_ctx_ready),
    .srt_ctx_idx_i      (srt_ctx_idx),
    .srt_ctx_addr_i     (srt_ctx_addr),
    .srt_ctx_bytes_i    (srt_ctx_bytes),
    .srt_ctx_last_i     (srt_ctx_last),
    .srt_ctx_end_i      (srt_ctx_end),
    .rd_rec_valid_o     (rd_rec_valid),
    .rd_rec_ctx_o       (rd_rec_ctx),
    .rd_rec_data_o      (rd_rec_data),
    .rd_rec_last_o      (rd_rec_last),
    .srt_rec_pop_i      (srt_rec_pop)
  );

  // ==========================================================================
  // LIKE matcher
  // ==========================================================================

  omq_like u_like (
    .clk              (like_gclk),
    .rst_n            (top_rst_n),
    .cmd_cfg_valid_i  (cmd_cfg_valid),
    .cmd_cfg_index_i  (cmd_cfg_index),
    .cmd_cfg_data_i   (cmd_cfg_data),
    .cmd_phase_start_i(cmd_phase_start),
    .cmd_phase_mode_i (cmd_phase_mode),
    .cmd_phase_spill_i(cmd_phase_spill),
    .cmd_phase_flush_i(cmd_phase_flush),
    .lk_done_o        (lk_done),
    .lk_ack_o         (lk_ack),
    .lk_busy_o        (lk_busy),
    .rd_str_valid_i   (rd_str_valid),
    .rd_str_ready_o   (rd_str_ready),
    .rd_str_data_i    (rd_str_data),
    .rd_str_byte_i    (rd_str_byte),
    .rd_str_end_i     (rd_str_end),
    .rd_str_null_i    (rd_str_null),
    .lk_valid_o       (lk_valid),
    .lk_ready_i       (lk_ready),
    .lk_true_o        (lk_true),
    .lk_null_o        (lk_null)
  );

  // ==========================================================================
  // Filter
  // ==========================================================================

  omq_flt u_flt (
    .clk                 (flt_gclk),
    .rst_n               (top_rst_n),
    .cmd_cfg_valid_i     (cmd_cfg_valid),
    .cmd_cfg_index_i     (cmd_cfg_index),
    .cmd_cfg_data_i      (cmd_cfg_data),
    .cmd_phase_start_i   (cmd_phase_start),
    .cmd_phase_mode_i    (cmd_phase_mode),
    .cmd_phase_side_i    (cmd_phase_side),
    .cmd_phase_spill_i   (cmd_phase_spill),
    .cmd_phase_flush_i   (cmd_phase_flush),
    .flt_done_o          (flt_done),
    .flt_ack_o           (flt_ack),
    .flt_busy_o          (flt_busy),
    .rd_bat_valid_i      (rd_bat_valid),
    .rd_bat_ready_o      (rd_bat_ready),
    .rd_bat_data_i       (rd_bat_data),
    .rd_bat_null_i       (rd_bat_null),
    .rd_bat_lanes_i      (rd_bat_lanes),
    .rd_bat_row_i        (rd_bat_row),
    .rd_bat_beat_i       (rd_bat_beat),
    .rd_bat_last_beat_i  (rd_bat_last_beat),
    .rd_bat_last_batch_i (rd_bat_last_batch),
    .lk_valid_i          (lk_valid),
    .lk_ready_o          (lk_ready),
    .lk_true_i           (lk_true),
    .lk_null_i           (lk_null),
    .flt_sel_valid_o     (flt_sel_valid),
    .flt_sel_ready_i     (flt_sel_ready),
    .flt_sel_data_o      (flt_sel_data),
    .flt_sel_null_o      (flt_sel_null),
    .flt_sel_lanes_o     (flt_sel_lanes),
    .flt_sel_mask_o      (flt_sel_mask),
    .flt_sel_row_o       (flt_sel_row),
    .flt_sel_beat_o      (flt_sel_beat),
    .flt_sel_last_beat_o (flt_sel_last_beat),
    .flt_sel_last_batch_o(flt_sel_last_batch)
  );

  // ==========================================================================
  // Keys and hash
  // ==========================================================================

  omq_hsh u_hsh (
    .clk                 (hsh_gclk),
    .rst_n               (top_rst_n),
    .cmd_cfg_valid_i     (cmd_cfg_valid),
    .cmd_cfg_index_i     (cmd_cfg_index),
    .cmd_cfg_data_i      (cmd_cfg_data),
    .cmd_phase_start_i   (cmd_phase_start),
    .cmd_phase_mode_i    (cmd_phase_mode),
    .cmd_phase_side_i    (cmd_phase_side),
    .cmd_phase_spill_i   (cmd_phase_spill),
    .cmd_phase_flush_i   (cmd_phase_flush),
    .hsh_done_o          (hsh_done),
    .hsh_ack_o           (hsh_ack),
    .hsh_busy_o          (hsh_busy),
    .flt_sel_valid_i     (flt_sel_valid),
    .flt_sel_data_i      (flt_sel_data),
    .flt_sel_null_i      (flt_sel_null),
    .flt_sel_lanes_i     (flt_sel_lanes),
    .flt_sel_mask_i      (flt_sel_mask),
    .flt_sel_row_i       (flt_sel_row),
    .flt_sel_beat_i      (flt_sel_beat),
    .flt_sel_last_beat_i (flt_sel_last_beat),
    .flt_sel_last_batch_i(flt_sel_last_batch),
    .hsh_sel_ready_o     (hsh_sel_ready),
    .hsh_key_valid_o     (hsh_key_valid),
    .hsh_key_lanes_o     (hsh_key_lanes),
    .hsh_key_hash_o      (hsh_key_hash),
    .hsh_key_data_o      (hsh_key_data),
    .hsh_key_null_o      (hsh_key_null),
    .hsh_key_row_o       (hsh_key_row),
    .hsh_key_agg_o       (hsh_key_agg),
    .hsh_key_agg_null_o  (hsh_key_agg_null),
    .hsh_key_last_o      (hsh_key_last),
    .hsh_key_ready_i     (hsh_key_ready),
    .rd_rec_valid_i      (rd_rec_valid),
    .rd_rec_ctx_i        (rd_rec_ctx),
    .rd_rec_data_i       (rd_rec_data),
    .rd_rec_last_i       (rd_rec_last),
    .hsh_rec_pop_o       (hsh_rec_pop),
    .prt_rows_i          (prt_rows)
  );

  // ==========================================================================
  // Hash table
  // ==========================================================================

  omq_tbl u_tbl (
    .clk              (tbl_gclk),
    .rst_n            (top_rst_n),
    .cmd_phase_start_i(cmd_phase_start),
    .cmd_phase_mode_i (cmd_phase_mode),
    .tbl_busy_o       (tbl_busy),
    .tbl_work_o       (tbl_work),
    .tbl_req_valid_i  (tbl_req_valid),
    .tbl_req_write_i  (tbl_req_write),
    .tbl_req_pair_i   (tbl_req_pair),
    .tbl_req_lock_i   (tbl_req_lock),
    .tbl_req_unlock_i (tbl_req_unlock),
    .tbl_req_entry_i  (tbl_req_entry),
    .tbl_req_wdata_i  (tbl_req_wdata),
    .tbl_req_tag_i    (tbl_req_tag),
    .tbl_req_ready_o  (tbl_req_ready),
    .tbl_rsp_valid_o  (tbl_rsp_valid),
    .tbl_rsp_tag_o    (tbl_rsp_tag),
    .tbl_rsp_data_o   (tbl_rsp_data),
    .tbl_alloc_valid_o(tbl_alloc_valid),
    .tbl_alloc_entry_o(tbl_alloc_entry),
    .tbl_alloc_take_i (tbl_alloc_take),
    .tbl_park_valid_o (tbl_park_valid),
    .tbl_park_entry_o (tbl_park_entry),
    .tbl_park_take_i  (tbl_park_take)
  );

  // ==========================================================================
  // Join
  // ==========================================================================

  omq_join u_join (
    .clk              (join_gclk),
    .rst_n            (top_rst_n),
    .cmd_cfg_valid_i  (cmd_cfg_valid),
    .cmd_cfg_index_i  (cmd_cfg_index),
    .cmd_cfg_data_i   (cmd_cfg_data),
    .cmd_phase_start_i(cmd_phase_start),
    .cmd_phase_mode_i (cmd_phase_mode),
    .cmd_phase_flush_i(cmd_phase_flush),
    .join_done_o      (join_done),
    .join_ack_o       (join_ack),
    .join_busy_o      (join_busy),
    .hsh_key_valid_i  (hsh_key_valid),
    .hsh_key_lanes_i  (hsh_key_lanes),
    .hsh_key_hash_i   (hsh_key_hash),
    .hsh_key_data_i   (hsh_key_data),
    .hsh_key_null_i   (hsh_key_null),
    .hsh_key_row_i    (hsh_key_row),
    .hsh_key_last_i   (hsh_key_last),
    .join_key_ready_o (join_key_ready),
    .join_req_valid_o (join_req_valid),
    .join_req_write_o (join_req_write),
    .join_req_pair_o  (join_req_pair),
    .join_req_lock_o  (join_req_lock),
    .join_req_unlock_o(join_req_unlock),
    .join_req_entry_o (join_req_entry),
    .join_req_wdata_o (join_req_wdata),
    .join_req_tag_o   (join_req_tag),
    .tbl_req_ready_i  (tbl_req_ready),
    .tbl_rsp_valid_i  (tbl_rsp_valid),
    .tbl_rsp_tag_i    (tbl_rsp_tag),
    .tbl_rsp_data_i   (tbl_rsp_data),
    .tbl_busy_i       (tbl_busy),
    .tbl_alloc_valid_i(tbl_alloc_valid),
    .tbl_alloc_entry_i(tbl_alloc_entry),
    .join_alloc_take_o(join_alloc_take),
    .tbl_park_valid_i (tbl_park_valid),
    .tbl_park_entry_i (tbl_park_entry),
    .join_park_take_o (join_park_take),
    .snk_rec_valid_o  (join_rec_valid),
    .snk_rec_data_o   (join_rec_data),
    .snk_rec_bytes_o  (join_rec_bytes),
    .snk_rec_count_o  (join_rec_count),
    .snk_rec_ready_i  (snk_rec_ready)
  );

  // ==========================================================================
  // Group-by
  // ==========================================================================

  omq_agg u_agg (
    .clk               (agg_gclk),
    .rst_n             (top_rst_n),
    .cmd_cfg_valid_i   (cmd_cfg_valid),
    .cmd_cfg_index_i   (cmd_cfg_index),
    .cmd_cfg_data_i    (cmd_cfg_data),
    .cmd_phase_start_i (cmd_phase_start),
    .cmd_phase_mode_i  (cmd_phase_mode),
    .cmd_phase_flush_i (cmd_phase_flush),
    .agg_done_o        (agg_done),
    .agg_ack_o         (agg_ack),
    .agg_busy_o        (agg_busy),
    .agg_err_o         (agg_err),
    .agg_err_code_o    (agg_err_code),
    .hsh_key_valid_i   (hsh_key_valid),
    .hsh_key_lanes_i   (hsh_key_lanes),
    .hsh_key_hash_i    (hsh_key_hash),
    .hsh_key_data_i    (hsh_key_data),
    .hsh_key_null_i    (hsh_key_null),
    .hsh_key_agg_i     (hsh_key_agg),
    .hsh_key_agg_null_i(hsh_key_agg_null),
    .hsh_key_last_i    (hsh_key_last),
    .agg_key_ready_o   (agg_key_ready),
    .agg_req_valid_o   (agg_req_valid),
    .agg_req_write_o   (agg_req_write),
    .agg_req_pair_o    (agg_req_pair),
    .agg_req_lock_o    (agg_req_lock),
    .agg_req_unlock_o  (agg_req_unlock),
    .agg_req_entry_o   (agg_req_entry),
    .agg_req_wdata_o   (agg_req_wdata),
    .agg_req_tag_o     (agg_req_tag),
    .tbl_req_ready_i   (tbl_req_ready),
    .tbl_rsp_valid_i   (tbl_rsp_valid),
    .tbl_rsp_tag_i     (tbl_rsp_tag),
    .tbl_rsp_data_i    (tbl_rsp_data),
    .tbl_busy_i        (tbl_busy),
    .tbl_alloc_valid_i (tbl_alloc_valid),
    .tbl_alloc_entry_i (tbl_alloc_entry),
    .agg_alloc_take_o  (agg_alloc_take),
    .tbl_park_valid_i  (tbl_park_valid),
    .tbl_park_entry_i  (tbl_park_entry),
    .agg_park_take_o   (agg_park_take),
    .snk_rec_valid_o   (agg_rec_valid),
    .snk_rec_data_o    (agg_rec_data),
    .snk_rec_bytes_o   (agg_rec_bytes),
    .snk_rec_count_o   (agg_rec_count),
    .snk_rec_ready_i   (snk_rec_ready)
  );

  // ==========================================================================
  // Sort
  // ==========================================================================

  omq_srt u_srt (
    .clk                 (srt_gclk),
    .rst_n               (top_rst_n),
    .cmd_cfg_valid_i     (cmd_cfg_valid),
    .cmd_cfg_index_i     (cmd_cfg_index),
    .cmd_cfg_data_i      (cmd_cfg_data),
    .cmd_phase_start_i   (cmd_phase_start),
    .cmd_phase_mode_i    (cmd_phase_mode),
    .cmd_phase_flush_i   (cmd_phase_flush),
    .srt_done_o          (srt_done),
    .srt_ack_o           (srt_ack),
    .srt_busy_o          (srt_busy),
    .srt_err_o           (srt_err),
    .srt_err_code_o      (srt_err_code),
    .srt_more_o          (srt_more),
    .flt_sel_valid_i     (flt_sel_valid),
    .flt_sel_data_i      (flt_sel_data),
    .flt_sel_null_i      (flt_sel_null),
    .flt_sel_lanes_i     (flt_sel_lanes),
    .flt_sel_mask_i      (flt_sel_mask),
    .flt_sel_row_i       (flt_sel_row),
    .flt_sel_beat_i      (flt_sel_beat),
    .flt_sel_last_beat_i (flt_sel_last_beat),
    .flt_sel_last_batch_i(flt_sel_last_batch),
    .srt_sel_ready_o     (srt_sel_ready),
    .srt_ctx_valid_o     (sort_ctx_valid),
    .srt_ctx_ready_i     (srt_ctx_ready),
    .srt_ctx_idx_o       (sort_ctx_idx),
    .srt_ctx_addr_o      (sort_ctx_addr),
    .srt_ctx_bytes_o     (sort_ctx_bytes),
    .srt_ctx_last_o      (sort_ctx_last),
    .srt_ctx_end_o       (sort_ctx_end),
    .rd_rec_valid_i      (rd_rec_valid),
    .rd_rec_ctx_i        (rd_rec_ctx),
    .rd_rec_data_i       (rd_rec_data),
    .rd_rec_last_i       (rd_rec_last),
    .srt_rec_pop_o       (sort_rec_pop),
    .srt_scr_valid_o     (srt_scr_valid),
    .srt_scr_ready_i     (srt_scr_ready),
    .srt_scr_data_o      (srt_scr_data),
    .srt_scr_base_o      (srt_scr_base),
    .snk_rec_valid_o     (srt_rec_valid),
    .snk_rec_ready_i     (snk_rec_ready),
    .snk_rec_data_o      (srt_rec_data),
    .snk_rec_bytes_o     (srt_rec_bytes),
    .snk_rec_count_o     (srt_rec_count)
  );

  // ==========================================================================
  // Partitioning
  // ==========================================================================

  omq_part u_part (
    .clk               (part_gclk),
    .rst_n             (top_rst_n),
    .cmd_cfg_valid_i   (cmd_cfg_valid),
    .cmd_cfg_index_i   (cmd_cfg_index),
    .cmd_cfg_data_i    (cmd_cfg_data),
    .cmd_phase_start_i (cmd_phase_start),
    .cmd_phase_mode_i  (cmd_phase_mode),
    .cmd_phase_side_i  (cmd_phase_side),
    .cmd_phase_spill_i (cmd_phase_spill),
    .cmd_phase_part_i  (cmd_phase_part),
    .cmd_phase_flush_i (cmd_phase_flush),
    .prt_done_o        (prt_done),
    .prt_ack_o         (prt_ack),
    .prt_busy_o        (prt_busy),
    .prt_err_o         (prt_err),
    .prt_err_code_o    (prt_err_code),
    .hsh_key_valid_i   (hsh_key_valid),
    .hsh_key_lanes_i   (hsh_key_lanes),
    .hsh_key_hash_i    (hsh_key_hash),
    .hsh_key_data_i    (hsh_key_data),
    .hsh_key_null_i    (hsh_key_null),
    .hsh_key_row_i     (hsh_key_row),
    .hsh_key_agg_i     (hsh_key_agg),
    .hsh_key_agg_null_i(hsh_key_agg_null),
    .hsh_key_last_i    (hsh_key_last),
    .prt_key_ready_o   (prt_key_ready),
    .prt_wr_valid_o    (prt_wr_valid),
    .prt_wr_ready_i    (prt_wr_ready),
    .prt_wr_stream_o   (prt_wr_stream),
    .prt_wr_block_o    (prt_wr_block),
    .prt_wr_beat_o     (prt_wr_beat),
    .prt_wr_data_o     (prt_wr_data),
    .snk_rec_valid_o   (prt_rec_valid),
    .snk_rec_ready_i   (snk_rec_ready),
    .snk_rec_data_o    (prt_rec_data),
    .snk_rec_bytes_o   (prt_rec_bytes),
    .snk_rec_count_o   (prt_rec_count),
    .prt_ctx_valid_o   (prt_ctx_valid),
    .prt_ctx_ready_i   (srt_ctx_ready),
    .prt_ctx_idx_o     (prt_ctx_idx),
    .prt_ctx_addr_o    (prt_ctx_addr),
    .prt_ctx_bytes_o   (prt_ctx_bytes),
    .prt_ctx_last_o    (prt_ctx_last),
    .prt_ctx_end_o     (prt_ctx_end),
    .prt_rows_o        (prt_rows)
  );

  // ==========================================================================
  // Write DMA
  // ==========================================================================

  omq_wr u_wr (
    .clk                 (wr_gclk),
    .rst_n               (top_rst_n),
    .m_axi_awid          (m_axi_awid),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awsize        (m_axi_awsize),
    .m_axi_awburst       (m_axi_awburst),
    .m_axi_awcache       (m_axi_awcache),
    .m_axi_awprot        (m_axi_awprot),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wstrb         (m_axi_wstrb),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_bid           (m_axi_bid),
    .m_axi_bresp         (m_axi_bresp),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .pwr_en_i            (pwr_en[OMQ_UNIT_WR]),
    .cmd_cfg_valid_i     (cmd_cfg_valid),
    .cmd_cfg_index_i     (cmd_cfg_index),
    .cmd_cfg_data_i      (cmd_cfg_data),
    .cmd_phase_start_i   (cmd_phase_start),
    .cmd_phase_mode_i    (cmd_phase_mode),
    .cmd_phase_keep_i    (cmd_phase_keep),
    .cmd_phase_drain_i   (cmd_phase_drain),
    .cmd_wr_flush_i      (cmd_wr_flush),
    .wr_done_o           (wr_done),
    .wr_ack_o            (wr_ack),
    .wr_err_o            (wr_err),
    .wr_err_code_o       (wr_err_code),
    .wr_busy_o           (wr_busy),
    .flt_sel_valid_i     (flt_sel_valid),
    .flt_sel_ready_o     (wr_sel_ready),
    .flt_sel_data_i      (flt_sel_data),
    .flt_sel_null_i      (flt_sel_null),
    .flt_sel_lanes_i     (flt_sel_lanes),
    .flt_sel_mask_i      (flt_sel_mask),
    .flt_sel_row_i       (flt_sel_row),
    .flt_sel_beat_i      (flt_sel_beat),
    .flt_sel_last_beat_i (flt_sel_last_beat),
    .flt_sel_last_batch_i(flt_sel_last_batch),
    .snk_rec_valid_i     (snk_rec_valid),
    .snk_rec_ready_o     (snk_rec_ready),
    .snk_rec_data_i      (snk_rec_data),
    .snk_rec_bytes_i     (snk_rec_bytes),
    .snk_rec_count_i     (snk_rec_count),
    .scr_rec_valid_i     (srt_scr_valid),
    .scr_rec_ready_o     (srt_scr_ready),
    .scr_rec_data_i      (srt_scr_data),
    .scr_rec_base_i      (srt_scr_base),
    .prt_wr_valid_i      (prt_wr_valid),
    .prt_wr_ready_o      (prt_wr_ready),
    .prt_wr_stream_i     (prt_wr_stream),
    .prt_wr_block_i      (prt_wr_block),
    .prt_wr_beat_i       (prt_wr_beat),
    .prt_wr_data_i       (prt_wr_data),
    .cmd_cmpl_valid_i    (cmd_cmpl_valid),
    .cmd_cmpl_ready_o    (cmd_cmpl_ready),
    .cmd_cmpl_addr_i     (cmd_cmpl_addr),
    .cmd_cmpl_data_i     (cmd_cmpl_data),
    .wr_cmpl_done_o      (wr_cmpl_done),
    .wr_cmpl_resp_o      (wr_cmpl_resp),
    .wr_rows_out_o       (wr_rows_out)
  );

endmodule
