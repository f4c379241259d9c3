// ============================================================================
// omq_cmd_fetch.v : descriptor and job block fetch, configuration replay
// ============================================================================

module omq_cmd_fetch (
  clk,
  rst_n,
  fch_go_i,
  fch_ring_i,
  fch_abort_i,
  fch_log2_i,
  fch_head_i,
  fch_base_i,
  fch_cmpl_i,
  fch_end_o,
  fch_run_o,
  fch_status_o,
  fch_desc_read_o,
  fch_opcode_o,
  fch_tag_o,
  fch_rows_in_o,
  fch_index_o,
  fch_cmpl_addr_o,
  fch_part_o,
  fch_restart_code_o,
  val_clear_o,
  val_valid_o,
  val_index_o,
  val_data_o,
  val_opcode_o,
  val_scr_small_o,
  val_scr_bad_o,
  val_done_i,
  val_status_i,
  val_like_i,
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
  fch_cfg_open_o,
  fch_job_units_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_regs.vh"
  `include "omq_stream.vh"

  // Widths
  localparam integer BASE_W = OMQ_ADDR_W - 6;
  localparam integer CMPL_W = OMQ_ADDR_W - 5;
  localparam integer LOG2_W = OMQ_SIZE_LOG2_HI - OMQ_SIZE_LOG2_LO + 1;
  localparam integer IDX_W = OMQ_RING_IDX_W;
  localparam integer LOW_W = IDX_W + 1;
  localparam integer BEAT_W = 7;
  localparam integer SEC_W = 5;
  localparam integer SECTIONS = 1 << SEC_W;
  localparam integer CFG_W = SEC_W + 1;
  localparam integer CODE_W = 8;
  localparam integer OP_W = 8;
  localparam integer TAG_W = 64;
  localparam integer FIELD_W = 32;
  localparam integer STATE_W = 4;
  localparam integer HALF_W = OMQ_DATA_W;
  localparam integer DESC_W = 2 * OMQ_DATA_W;

  // Fixed values
  localparam [OMQ_CTL_BYTES_W-1:0] DESC_BYTES = OMQ_DESC_BYTES[OMQ_CTL_BYTES_W-1:0];
  localparam [FIELD_W-1:0] JOB_MAX = OMQ_JOB_MAX_BYTES;
  localparam [FIELD_W-1:0] TABLE_ROWS = OMQ_TBL_ENTRIES;
  localparam [FIELD_W-1:0] SORT_RUN_ROWS = OMQ_SRT_RUN;
  localparam integer ROWS_W = FIELD_W + 1;
  localparam integer NEED_W = 40;
  localparam integer END_W = OMQ_ADDR_W + 1;
  localparam [NEED_W-1:0] JOIN_PAD = {8'd0, OMQ_SCR_JOIN_PAD[31:0]};
  localparam [NEED_W-1:0] GROUP_PAD = {8'd0, OMQ_SCR_GROUP_PAD[31:0]};
  localparam integer LAST_CFG = SECTIONS + 1;
  localparam integer LAST_SEC = SECTIONS - 1;
  localparam [CFG_W-1:0] CFG_LAST = LAST_CFG[CFG_W-1:0];
  localparam [SEC_W-1:0] SEC_LAST = LAST_SEC[SEC_W-1:0];
  localparam CAPS_FILTER = OMQ_CAPS_VALUE[OMQ_CAPS_FILTER];
  localparam CAPS_JOIN = OMQ_CAPS_VALUE[OMQ_CAPS_JOIN];
  localparam CAPS_GROUPBY = OMQ_CAPS_VALUE[OMQ_CAPS_GROUPBY];
  localparam CAPS_SORT = OMQ_CAPS_VALUE[OMQ_CAPS_SORT];
  localparam CAPS_PARTITION = OMQ_CAPS_VALUE[OMQ_CAPS_PARTITION];
  localparam CAPS_LIKE = OMQ_CAPS_VALUE[OMQ_CAPS_LIKE];

  // States
  localparam [STATE_W-1:0] F_IDLE = 4'd0;
  localparam [STATE_W-1:0] F_LOAD = 4'd1;
  localparam [STATE_W-1:0] F_ADDR_LO = 4'd2;
  localparam [STATE_W-1:0] F_ADDR_HI = 4'd3;
  localparam [STATE_W-1:0] F_DREQ = 4'd4;
  localparam [STATE_W-1:0] F_DRECV = 4'd5;
  localparam [STATE_W-1:0] F_DCHECK = 4'd6;
  localparam [STATE_W-1:0] F_DSTATUS = 4'd7;
  localparam [STATE_W-1:0] F_JREQ = 4'd8;
  localparam [STATE_W-1:0] F_JRECV = 4'd9;
  localparam [STATE_W-1:0] F_ZFILL = 4'd10;
  localparam [STATE_W-1:0] F_VWAIT = 4'd11;
  localparam [STATE_W-1:0] F_CFG = 4'd12;
  localparam [STATE_W-1:0] F_CFG_END = 4'd13;
  localparam [STATE_W-1:0] F_END = 4'd14;

  input wire clk;
  input wire rst_n;
  input wire fch_go_i;
  input wire [OMQ_RING_W-1:0] fch_ring_i;
  input wire fch_abort_i;
  input wire [OMQ_RINGS*LOG2_W-1:0] fch_log2_i;
  input wire [OMQ_RINGS*IDX_W-1:0] fch_head_i;
  input wire [OMQ_RINGS*BASE_W-1:0] fch_base_i;
  input wire [OMQ_RINGS*CMPL_W-1:0] fch_cmpl_i;
  output wire fch_end_o;
  output wire fch_run_o;
  output wire [CODE_W-1:0] fch_status_o;
  output wire fch_desc_read_o;
  output wire [OP_W-1:0] fch_opcode_o;
  output wire [TAG_W-1:0] fch_tag_o;
  output wire [OMQ_COUNT_W-1:0] fch_rows_in_o;
  output wire [IDX_W-1:0] fch_index_o;
  output wire [OMQ_ADDR_W-1:0] fch_cmpl_addr_o;
  output wire fch_part_o;
  output wire [CODE_W-1:0] fch_restart_code_o;
  output wire val_clear_o;
  output wire val_valid_o;
  output wire [SEC_W-1:0] val_index_o;
  output wire [OMQ_DATA_W-1:0] val_data_o;
  output wire [OP_W-1:0] val_opcode_o;
  output wire val_scr_small_o;
  output wire val_scr_bad_o;
  input wire val_done_i;
  input wire [CODE_W-1:0] val_status_i;
  input wire val_like_i;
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
  output wire fch_cfg_open_o;
  output wire [OMQ_UNITS-1:0] fch_job_units_o;

  reg  [STATE_W-1:0] fch_state_q;
  reg  [STATE_W-1:0] fch_state_next;
  wire               fch_take;

  assign fch_take = (fch_state_q == F_IDLE) && fch_go_i;

  // ==========================================================================
  // Ring snapshot and addresses
  // ==========================================================================

  reg  [     IDX_W-1:0] job_index_q;
  reg  [     IDX_W-1:0] job_slot_q;
  reg  [    BASE_W-1:0] job_base_q;
  reg  [    CMPL_W-1:0] job_cmpl_q;
  reg  [     LOW_W-1:0] job_desc_lo_q;
  reg  [     LOW_W-1:0] job_cmpl_lo_q;
  reg  [OMQ_ADDR_W-1:0] job_cmpl_addr_q;
  wire [     IDX_W-1:0] job_head;
  wire [    LOG2_W-1:0] job_log2;
  wire [     IDX_W-1:0] job_mask;

  assign job_head = fch_head_i[fch_ring_i*IDX_W+:IDX_W];
  assign job_log2 = fch_log2_i[fch_ring_i*LOG2_W+:LOG2_W];
  assign job_mask = ~({IDX_W{1'b1}} << job_log2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_index_q <= {IDX_W{1'b0}};
    end else if (fch_state_q == F_LOAD) begin
      job_index_q <= job_head & job_mask;
    end
  end

  // Low sum first, high carry in the next cycle
  always @(posedge clk) begin
    if (fch_state_q == F_LOAD) begin
      job_slot_q <= job_head & job_mask;
      job_base_q <= fch_base_i[fch_ring_i*BASE_W+:BASE_W];
      job_cmpl_q <= fch_cmpl_i[fch_ring_i*CMPL_W+:CMPL_W];
    end
    if (fch_state_q == F_ADDR_LO) begin
      job_desc_lo_q <= {1'b0, job_base_q[IDX_W-1:0]} + {1'b0, job_slot_q};
      job_cmpl_lo_q <= {1'b0, job_cmpl_q[IDX_W-1:0]} + {1'b0, job_slot_q};
    end
    if (fch_state_q == F_ADDR_HI) begin
      job_cmpl_addr_q <= {
        job_cmpl_q[CMPL_W-1:IDX_W] + {{(CMPL_W - IDX_W - 1) {1'b0}}, job_cmpl_lo_q[IDX_W]},
        job_cmpl_lo_q[IDX_W-1:0],
        5'd0
      };
    end
  end

  assign fch_index_o     = job_index_q;
  assign fch_cmpl_addr_o = job_cmpl_addr_q;

  // ==========================================================================
  // Control reads
  // ==========================================================================

  reg                        ctl_req_valid_q;
  reg  [     OMQ_ADDR_W-1:0] ctl_req_addr_q;
  reg  [OMQ_CTL_BYTES_W-1:0] ctl_req_bytes_q;
  reg  [         BEAT_W-1:0] ctl_beat_q;
  reg                        ctl_err_q;
  reg  [         CODE_W-1:0] ctl_err_code_q;
  reg  [         DESC_W-1:0] desc_q;
  wire                       ctl_beat;
  wire                       ctl_beat_err;
  wire                       ctl_recv;
  wire                       job_req;

  assign ctl_recv            = (fch_state_q == F_DRECV) || (fch_state_q == F_JRECV);
  assign ctl_beat            = rd_ctl_valid_i && ctl_recv;
  assign ctl_beat_err        = rd_ctl_resp_i != OMQ_RESP_OKAY;
  assign job_req             = (fch_state_q == F_DSTATUS) && (fch_state_next == F_JREQ);

  assign cmd_ctl_req_valid_o = ctl_req_valid_q;
  assign cmd_ctl_req_addr_o  = ctl_req_addr_q;
  assign cmd_ctl_req_bytes_o = ctl_req_bytes_q;
  assign rd_ctl_ready_o      = ctl_recv;

  // Descriptor fields
  wire [          OP_W-1:0] desc_opcode;
  wire [          OP_W-1:0] desc_flags;
  wire [       FIELD_W-1:0] desc_job_len;
  wire [         TAG_W-1:0] desc_job_addr;
  wire [              15:0] desc_scr_high;
  wire [       FIELD_W-1:0] desc_rows_a;
  wire [       FIELD_W-1:0] desc_rows_b;
  wire [         TAG_W-1:0] desc_tag;
  wire [OMQ_BURST_LOG2-1:0] desc_scr_align;
  wire [    OMQ_ADDR_W-1:0] desc_scr_addr;
  wire [         TAG_W-1:0] desc_scr_size;

  assign desc_opcode    = desc_q[OMQ_DESC_OPCODE*8+:OP_W];
  assign desc_flags     = desc_q[OMQ_DESC_FLAGS*8+:OP_W];
  assign desc_job_len   = desc_q[OMQ_DESC_JOB_LEN*8+:FIELD_W];
  assign desc_job_addr  = desc_q[OMQ_DESC_JOB_ADDR*8+:TAG_W];
  assign desc_scr_high  = desc_q[OMQ_DESC_SCR_ADDR*8+OMQ_ADDR_W+:TAG_W-OMQ_ADDR_W];
  assign desc_rows_a    = desc_q[OMQ_DESC_ROWS_A*8+:FIELD_W];
  assign desc_rows_b    = desc_q[OMQ_DESC_ROWS_B*8+:FIELD_W];
  assign desc_tag       = desc_q[OMQ_DESC_TAG*8+:TAG_W];
  assign desc_scr_align = desc_q[OMQ_DESC_SCR_ADDR*8+:OMQ_BURST_LOG2];
  assign desc_scr_addr  = desc_q[OMQ_DESC_SCR_ADDR*8+:OMQ_ADDR_W];
  assign desc_scr_size  = desc_q[OMQ_DESC_SCR_SIZE*8+:TAG_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_req_valid_q <= 1'b0;
      ctl_req_addr_q  <= {OMQ_ADDR_W{1'b0}};
      ctl_req_bytes_q <= {OMQ_CTL_BYTES_W{1'b0}};
      ctl_beat_q      <= {BEAT_W{1'b0}};
      ctl_err_q       <= 1'b0;
      ctl_err_code_q  <= OMQ_ST_OK;
    end else begin
      if (fch_state_q == F_ADDR_HI) begin
        ctl_req_valid_q <= 1'b1;
        ctl_req_addr_q <= {
          job_base_q[BASE_W-1:IDX_W] + {{(BASE_W - IDX_W - 1) {1'b0}}, job_desc_lo_q[IDX_W]},
          job_desc_lo_q[IDX_W-1:0],
          6'd0
        };
        ctl_req_bytes_q <= DESC_BYTES;
      end else if (job_req) begin
        ctl_req_valid_q <= 1'b1;
        ctl_req_addr_q  <= desc_job_addr[OMQ_ADDR_W-1:0];
        ctl_req_bytes_q <= desc_job_len[OMQ_CTL_BYTES_W-1:0];
      end else if (cmd_ctl_req_ready_i) begin
        ctl_req_valid_q <= 1'b0;
      end

      if (fch_state_q == F_LOAD) begin
        ctl_err_q      <= 1'b0;
        ctl_err_code_q <= OMQ_ST_OK;
      end else if (ctl_beat && ctl_beat_err && !ctl_err_q) begin
        ctl_err_q <= 1'b1;
        ctl_err_code_q <= (rd_ctl_resp_i == OMQ_RESP_DECERR) ? OMQ_ST_READ_DECERR :
                                                               OMQ_ST_READ_SLVERR;
      end

      if ((fch_state_q == F_DREQ) || (fch_state_q == F_JREQ)) begin
        ctl_beat_q <= {BEAT_W{1'b0}};
      end else if (ctl_beat) begin
        ctl_beat_q <= ctl_beat_q + 7'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (ctl_beat && (fch_state_q == F_DRECV)) begin
      if (ctl_beat_q[0]) begin
        desc_q[HALF_W+:HALF_W] <= rd_ctl_data_i;
      end else begin
        desc_q[0+:HALF_W] <= rd_ctl_data_i;
      end
    end
  end

  // ==========================================================================
  // Descriptor checks
  // ==========================================================================

  reg                    dck_bad_opcode_q;
  reg                    dck_unsupported_q;
  reg                    dck_bad_job_q;
  reg                    dck_part_q;
  reg  [OMQ_COUNT_W-1:0] dck_rows_in_q;
  reg                    dck_op_built;
  wire                   dck_join;
  wire                   dck_partitioned;

  always @(*) begin
    case (desc_opcode)
      OMQ_OP_FILTER:  dck_op_built = CAPS_FILTER;
      OMQ_OP_JOIN:    dck_op_built = CAPS_JOIN;
      OMQ_OP_GROUPBY: dck_op_built = CAPS_GROUPBY;
      OMQ_OP_SORT:    dck_op_built = CAPS_SORT;
      default:        dck_op_built = 1'b0;
    endcase
  end

  // A build without partitioning rejects a JOIN that needs it
  assign dck_join        = desc_opcode == OMQ_OP_JOIN;
  assign dck_partitioned = (desc_rows_a > TABLE_ROWS) || desc_flags[OMQ_FLAG_PARTITION];

  always @(posedge clk) begin
    if (fch_state_q == F_DCHECK) begin
      dck_bad_opcode_q <= (desc_opcode < OMQ_OP_FILTER) || (desc_opcode > OMQ_OP_SORT);
      dck_unsupported_q <= !dck_op_built || (dck_join && dck_partitioned && !CAPS_PARTITION);
      dck_part_q <= dck_join && dck_partitioned && CAPS_PARTITION;
      dck_bad_job_q     <= (desc_job_len == {FIELD_W{1'b0}}) || (|desc_job_len[4:0]) ||
                           (desc_job_len > JOB_MAX) || (|desc_job_addr[4:0]) ||
                           (|desc_job_addr[TAG_W-1:OMQ_ADDR_W]) ||
                           ((desc_opcode != OMQ_OP_FILTER) && (|desc_scr_high));
      dck_rows_in_q     <= {{(OMQ_COUNT_W - FIELD_W) {1'b0}}, desc_rows_a} +
                           {{(OMQ_COUNT_W - FIELD_W) {1'b0}}, dck_join ? desc_rows_b :
                                                                         {FIELD_W{1'b0}}};
    end
  end

  // ==========================================================================
  // Scratch checks
  // ==========================================================================

  // The required size is 64 x ROWS_A rounded up to four rows for a SORT
  // that spills, 32 x (ROWS_A + ROWS_B) + 16384 for a partitioned JOIN and
  // 64 x ROWS_A + 8192 for a GROUPBY, which uses it only at its restart.
  // The stages run freely: the descriptor holds still from F_DCHECK to the
  // end of the job, and the first result is used after the whole job block.
  reg               scr_sort_q;
  reg               scr_join_q;
  reg  [ROWS_W-1:0] scr_rows_q;
  reg               scr_wide_q;
  reg  [NEED_W-1:0] scr_pad_q;
  reg  [NEED_W-1:0] scr_need_q;
  reg               scr_small_q;
  reg  [ END_W-1:0] scr_end_q;
  reg               scr_over_q;
  wire              scr_align_bad;

  always @(posedge clk) begin
    scr_sort_q <= (desc_opcode == OMQ_OP_SORT) && (desc_rows_a > SORT_RUN_ROWS);
    scr_join_q <= dck_part_q;
    if (desc_opcode == OMQ_OP_SORT) begin
      scr_rows_q <= ({1'b0, desc_rows_a} + 33'd3) & ~33'd3;
      scr_wide_q <= 1'b1;
      scr_pad_q  <= {NEED_W{1'b0}};
    end else if (dck_join) begin
      scr_rows_q <= {1'b0, desc_rows_a} + {1'b0, desc_rows_b};
      scr_wide_q <= 1'b0;
      scr_pad_q  <= JOIN_PAD;
    end else begin
      scr_rows_q <= {1'b0, desc_rows_a};
      scr_wide_q <= 1'b1;
      scr_pad_q  <= GROUP_PAD;
    end

    scr_need_q  <= (scr_wide_q ? {1'b0, scr_rows_q, 6'd0} : {2'b00, scr_rows_q, 5'd0}) + scr_pad_q;

    scr_small_q <= !(|desc_scr_size[TAG_W-1:NEED_W]) && (desc_scr_size[NEED_W-1:0] < scr_need_q);
    scr_end_q   <= {1'b0, desc_scr_addr} + {{(END_W - NEED_W) {1'b0}}, scr_need_q};

    scr_over_q  <= scr_end_q[END_W-1] && (|scr_end_q[END_W-2:0]);
  end

  assign scr_align_bad = |desc_scr_align;

  // The area end is checked for partitioned jobs only
  assign val_scr_small_o = (scr_sort_q || scr_join_q) && scr_small_q;
  assign val_scr_bad_o = (scr_sort_q && scr_align_bad) ||
                         (scr_join_q && (scr_align_bad || scr_over_q));
  assign fch_part_o = dck_part_q;
  assign fch_restart_code_o = scr_small_q ? OMQ_ST_SCRATCH_SMALL :
                              (scr_align_bad || scr_over_q) ? OMQ_ST_BAD_JOB : OMQ_ST_OK;

  // ==========================================================================
  // Job block: section store, zero fill and validation feed
  // ==========================================================================

  reg                   sec_valid_q;
  reg  [     SEC_W-1:0] sec_index_q;
  reg  [OMQ_DATA_W-1:0] sec_data_q;
  reg  [    BEAT_W-1:0] sec_next_q;
  reg  [    BEAT_W-1:0] sec_count_q;
  wire                  sec_fill_last;

  assign sec_fill_last = sec_next_q[SEC_W-1:0] == SEC_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_valid_q <= 1'b0;
      sec_index_q <= {SEC_W{1'b0}};
      sec_next_q  <= {BEAT_W{1'b0}};
      sec_count_q <= {BEAT_W{1'b0}};
    end else begin
      sec_valid_q <= 1'b0;
      if (job_req) begin
        sec_count_q <= desc_job_len[11:5];
      end
      if (ctl_beat && (fch_state_q == F_JRECV)) begin
        sec_valid_q <= !ctl_beat_q[BEAT_W-1] && !ctl_beat_q[BEAT_W-2];
        sec_index_q <= ctl_beat_q[SEC_W-1:0];
        sec_next_q  <= sec_count_q;
      end else if (fch_state_q == F_ZFILL) begin
        sec_valid_q <= 1'b1;
        sec_index_q <= sec_next_q[SEC_W-1:0];
        sec_next_q  <= sec_next_q + 7'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (ctl_beat && (fch_state_q == F_JRECV)) begin
      sec_data_q <= rd_ctl_data_i;
    end else if (fch_state_q == F_ZFILL) begin
      sec_data_q <= {OMQ_DATA_W{1'b0}};
    end
  end

  assign val_clear_o  = fch_state_q == F_LOAD;
  assign val_valid_o  = sec_valid_q;
  assign val_index_o  = sec_index_q;
  assign val_data_o   = sec_data_q;
  assign val_opcode_o = desc_opcode;

  // ==========================================================================
  // Configuration replay
  // ==========================================================================

  reg  [          CFG_W-1:0] cfg_count_q;
  reg                        cfg_rd_valid_q;
  reg  [          CFG_W-1:0] cfg_rd_index_q;
  reg                        cfg_valid_q;
  reg  [OMQ_CFG_INDEX_W-1:0] cfg_index_q;
  reg  [     OMQ_DATA_W-1:0] cfg_data_q;
  wire                       cfg_issue;
  wire                       cfg_ram_rd;
  wire                       cfg_ram_en;
  wire [          SEC_W-1:0] cfg_ram_addr;
  wire [     OMQ_DATA_W-1:0] cfg_ram_rdata;
  wire                       cfg_idle;

  assign cfg_issue    = fch_state_q == F_CFG;
  assign cfg_ram_rd   = cfg_issue && !cfg_count_q[CFG_W-1];
  assign cfg_ram_en   = sec_valid_q || cfg_ram_rd;
  assign cfg_ram_addr = sec_valid_q ? sec_index_q : cfg_count_q[SEC_W-1:0];
  assign cfg_idle     = !cfg_rd_valid_q && !cfg_valid_q;

  omq_ram_1p #(
    .WIDTH (OMQ_DATA_W),
    .DEPTH (SECTIONS),
    .ADDR_W(SEC_W)
  ) u_sections (
    .clk    (clk),
    .en_i   (cfg_ram_en),
    .we_i   (sec_valid_q),
    .addr_i (cfg_ram_addr),
    .wdata_i(sec_data_q),
    .rdata_o(cfg_ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_count_q    <= {CFG_W{1'b0}};
      cfg_rd_valid_q <= 1'b0;
      cfg_rd_index_q <= {CFG_W{1'b0}};
      cfg_valid_q    <= 1'b0;
      cfg_index_q    <= {OMQ_CFG_INDEX_W{1'b0}};
    end else begin
      if (cfg_issue) begin
        cfg_count_q <= cfg_count_q + 6'd1;
      end else begin
        cfg_count_q <= {CFG_W{1'b0}};
      end
      cfg_rd_valid_q <= cfg_issue;
      cfg_rd_index_q <= cfg_count_q;
      cfg_valid_q    <= cfg_rd_valid_q;
      if (cfg_rd_valid_q) begin
        cfg_index_q <= cfg_rd_index_q[CFG_W-1] ?
                       (OMQ_CFG_DESC_LO + {6'd0, cfg_rd_index_q[0]}) :
                       {1'b0, cfg_rd_index_q};
      end
    end
  end

  // Sections come from the store, the two halves from the descriptor
  always @(posedge clk) begin
    if (cfg_rd_valid_q) begin
      if (!cfg_rd_index_q[CFG_W-1]) begin
        cfg_data_q <= cfg_ram_rdata;
      end else if (cfg_rd_index_q[0]) begin
        cfg_data_q <= desc_q[HALF_W+:HALF_W];
      end else begin
        cfg_data_q <= desc_q[0+:HALF_W];
      end
    end
  end

  assign cmd_cfg_valid_o = cfg_valid_q;
  assign cmd_cfg_index_o = cfg_index_q;
  assign cmd_cfg_data_o  = cfg_data_q;

  // ==========================================================================
  // Fetch status
  // ==========================================================================

  reg [CODE_W-1:0] fch_status_q;
  reg              fch_desc_read_q;
  reg              fch_run_q;

  // The flags of the last job clear on the take, so that none is seen in
  // the first active cycle of the next job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_status_q    <= OMQ_ST_OK;
      fch_desc_read_q <= 1'b0;
      fch_run_q       <= 1'b0;
    end else if (fch_take) begin
      fch_status_q    <= OMQ_ST_OK;
      fch_desc_read_q <= 1'b0;
      fch_run_q       <= 1'b0;
    end else begin
      case (fch_state_q)
        F_DSTATUS: begin
          fch_desc_read_q <= !ctl_err_q;
          if (ctl_err_q) begin
            fch_status_q <= ctl_err_code_q;
          end else if (dck_bad_opcode_q) begin
            fch_status_q <= OMQ_ST_BAD_OPCODE;
          end else if (dck_unsupported_q) begin
            fch_status_q <= OMQ_ST_UNSUPPORTED;
          end else if (dck_bad_job_q) begin
            fch_status_q <= OMQ_ST_BAD_JOB;
          end
        end
        F_VWAIT: begin
          fch_status_q <= ctl_err_q ? ctl_err_code_q : val_status_i;
        end
        F_CFG_END: begin
          fch_run_q <= 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  assign fch_end_o       = fch_state_q == F_END;
  assign fch_run_o       = fch_run_q;
  assign fch_status_o    = fch_status_q;
  assign fch_desc_read_o = fch_desc_read_q;
  assign fch_opcode_o    = desc_opcode;
  assign fch_tag_o       = desc_tag;
  assign fch_rows_in_o   = dck_rows_in_q;

  // ==========================================================================
  // Configuration window and units of the job
  // ==========================================================================

  reg                 cfg_open_q;
  reg [OMQ_UNITS-1:0] job_units_q;
  reg [OMQ_UNITS-1:0] job_units;

  always @(*) begin
    job_units                = {OMQ_UNITS{1'b0}};
    job_units[OMQ_UNIT_RD]   = 1'b1;
    job_units[OMQ_UNIT_FLT]  = 1'b1;
    job_units[OMQ_UNIT_WR]   = 1'b1;
    job_units[OMQ_UNIT_LIKE] = CAPS_LIKE && val_like_i && !dck_join;
    job_units[OMQ_UNIT_HSH]  = dck_join || (desc_opcode == OMQ_OP_GROUPBY);
    job_units[OMQ_UNIT_JOIN] = dck_join;
    job_units[OMQ_UNIT_AGG]  = desc_opcode == OMQ_OP_GROUPBY;
    job_units[OMQ_UNIT_SRT]  = desc_opcode == OMQ_OP_SORT;
    job_units[OMQ_UNIT_PART] = dck_part_q || (CAPS_PARTITION && (desc_opcode == OMQ_OP_GROUPBY));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_open_q  <= 1'b0;
      job_units_q <= {OMQ_UNITS{1'b0}};
    end else begin
      if (fch_take) begin
        job_units_q <= {OMQ_UNITS{1'b0}};
      end else if ((fch_state_q == F_VWAIT) && (fch_state_next == F_CFG)) begin
        job_units_q <= job_units;
      end

      if ((fch_state_q == F_VWAIT) && (fch_state_next == F_CFG)) begin
        cfg_open_q <= 1'b1;
      end else if (fch_state_q == F_END) begin
        cfg_open_q <= 1'b0;
      end
    end
  end

  assign fch_cfg_open_o  = cfg_open_q;
  assign fch_job_units_o = job_units_q;

  // ==========================================================================
  // State machine
  // ==========================================================================

  always @(*) begin
    fch_state_next = fch_state_q;
    case (fch_state_q)
      F_IDLE: begin
        if (fch_go_i) begin
          fch_state_next = F_LOAD;
        end
      end
      F_LOAD:    fch_state_next = F_ADDR_LO;
      F_ADDR_LO: fch_state_next = F_ADDR_HI;
      F_ADDR_HI: fch_state_next = F_DREQ;
      F_DREQ: begin
        if (cmd_ctl_req_ready_i) begin
          fch_state_next = F_DRECV;
        end
      end
      F_DRECV: begin
        if (ctl_beat && rd_ctl_last_i) begin
          fch_state_next = F_DCHECK;
        end
      end
      F_DCHECK:  fch_state_next = F_DSTATUS;
      F_DSTATUS: begin
        if (fch_abort_i || ctl_err_q || dck_bad_opcode_q || dck_unsupported_q || dck_bad_job_q) begin
          fch_state_next = F_END;
        end else begin
          fch_state_next = F_JREQ;
        end
      end
      F_JREQ: begin
        if (cmd_ctl_req_ready_i) begin
          fch_state_next = F_JRECV;
        end
      end
      F_JRECV: begin
        if (ctl_beat && rd_ctl_last_i) begin
          fch_state_next = sec_count_q[BEAT_W-1] || sec_count_q[BEAT_W-2] ? F_VWAIT : F_ZFILL;
        end
      end
      F_ZFILL: begin
        if (sec_fill_last) begin
          fch_state_next = F_VWAIT;
        end
      end
      F_VWAIT: begin
        if (val_done_i) begin
          if (fch_abort_i || ctl_err_q || (val_status_i != OMQ_ST_OK)) begin
            fch_state_next = F_END;
          end else begin
            fch_state_next = F_CFG;
          end
        end
      end
      F_CFG: begin
        if (cfg_count_q == CFG_LAST) begin
          fch_state_next = F_CFG_END;
        end
      end
      F_CFG_END: begin
        if (cfg_idle) begin
          fch_state_next = F_END;
        end
      end
      F_END:     fch_state_next = F_IDLE;
      default:   fch_state_next = F_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_state_q <= F_IDLE;
    end else begin
      fch_state_q <= fch_state_next;
    end
  end

endmodule
