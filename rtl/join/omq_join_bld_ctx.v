// ============================================================================
// omq_join_bld_ctx.v : one build row or parked entry in flight
// ============================================================================

module omq_join_bld_ctx (
  clk,
  rst_n,
  mode_b_i,
  stop_i,
  assign_row_i,
  assign_park_i,
  row_key_i,
  row_id_i,
  row_hash_i,
  park_entry_i,
  key_o,
  home_o,
  entry_o,
  idle_o,
  home_wait_o,
  home_busy_o,
  entry_held_o,
  parked_o,
  rd_req_o,
  rd_lock_o,
  rd_entry_o,
  rd_load_i,
  rd_grant_i,
  rsp_valid_i,
  rsp_port_i,
  rsp_data_i,
  rsp_eq_i,
  keep_o,
  alloc_req_o,
  alloc_next_o,
  alloc_grant_i,
  alloc_entry_i,
  wr_req_o,
  wr_entry_o,
  wr_data_o,
  wr_take_o,
  wr_file_o,
  wr_unlock_o,
  wr_load_i,
  wr_grant_i
);

  `include "omq_cfg.vh"
  `include "omq_tbl.vh"

  // Widths
  localparam integer ENT_W = OMQ_TBL_ENTRY_W;
  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam integer KEY_W = OMQ_KEY_W;
  localparam integer ROW_W = OMQ_ROW_W;
  localparam integer FP_W = OMQ_FP_W;
  localparam integer HASH_W = OMQ_HASH_W;

  // Entry fields
  localparam integer F_REC = OMQ_ENT_REC;
  localparam integer F_PARKED = OMQ_ENT_PARKED;
  localparam integer F_KEY = OMQ_ENT_KEY_LO;
  localparam integer F_ROW = OMQ_ENT_ROW_LO;
  localparam integer F_DUP_V = OMQ_ENT_DUP_VALID;
  localparam integer F_DUP = OMQ_ENT_DUP_LO;
  localparam integer F_NEXT_V = OMQ_ENT_NEXT_VALID;
  localparam integer F_NEXT = OMQ_ENT_NEXT_LO;
  localparam integer F_NEXT_FP = OMQ_ENT_NEXT_FP_LO;
  localparam integer F_DIR0_V = OMQ_ENT_DIR0_VALID;
  localparam integer F_DIR0 = OMQ_ENT_DIR0_LO;
  localparam integer F_DIR0_FP = OMQ_ENT_DIR0_FP_LO;
  localparam integer F_DIR1_V = OMQ_ENT_DIR1_VALID;
  localparam integer F_DIR1 = OMQ_ENT_DIR1_LO;
  localparam integer F_DIR1_FP = OMQ_ENT_DIR1_FP_LO;
  localparam integer F_MORE = OMQ_ENT_DIR1_MORE;
  localparam integer F_PARK_HOME = OMQ_ENT_PARK_HOME_LO;
  localparam integer F_PARK_FP = OMQ_ENT_PARK_FP_LO;

  // Directory of the home slot, DIR0 up to MORE
  localparam integer DIR_LO = F_DIR0_V;
  localparam integer DIR_W = F_MORE - F_DIR0_V + 1;

  // Field groups a write takes from the stored entry
  localparam integer TAKE_W = OMQ_JOIN_TAKE_W;
  localparam integer TAKE_REC = OMQ_JOIN_TAKE_REC;
  localparam integer TAKE_DUP = OMQ_JOIN_TAKE_DUP;
  localparam integer TAKE_NEXT = OMQ_JOIN_TAKE_NEXT;
  localparam integer TAKE_DIR0 = OMQ_JOIN_TAKE_DIR0;
  localparam integer TAKE_DIR1 = OMQ_JOIN_TAKE_DIR1;
  localparam integer TAKE_MORE = OMQ_JOIN_TAKE_MORE;
  localparam [TAKE_W-1:0] TAKE_NONE = {TAKE_W{1'b0}};
  localparam [TAKE_W-1:0] TAKE_ALL = {TAKE_W{1'b1}};

  // The aux entry of BUILD_B returns on read port 1
  localparam FILE_AUX = 1'b1;

  // States
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RD_REQ = 3'd1;
  localparam [2:0] ST_RD_PORT = 3'd2;
  localparam [2:0] ST_RD_RSP = 3'd3;
  localparam [2:0] ST_ALLOC = 3'd4;
  localparam [2:0] ST_WR_PREP = 3'd5;
  localparam [2:0] ST_WR_REQ = 3'd6;
  localparam [2:0] ST_WR_PORT = 3'd7;

  // Reads
  localparam [2:0] RD_HOME_A = 3'd0;
  localparam [2:0] RD_PARK = 3'd1;
  localparam [2:0] RD_HOME_B = 3'd2;
  localparam [2:0] RD_DIR0 = 3'd3;
  localparam [2:0] RD_DIR1 = 3'd4;
  localparam [2:0] RD_CHAIN = 3'd5;

  // Write plans
  localparam [3:0] PL_NEW = 4'd0;
  localparam [3:0] PL_MOVE = 4'd1;
  localparam [3:0] PL_DUP_HOME = 4'd2;
  localparam [3:0] PL_PARK = 4'd3;
  localparam [3:0] PL_RELEASE = 4'd4;
  localparam [3:0] PL_DUP_KEY = 4'd5;
  localparam [3:0] PL_DIR0 = 4'd6;
  localparam [3:0] PL_DIR1 = 4'd7;
  localparam [3:0] PL_CHAIN = 4'd8;

  // Write steps
  localparam [1:0] STEP_REC = 2'd0;
  localparam [1:0] STEP_AUX = 2'd1;
  localparam [1:0] STEP_HOME = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire mode_b_i;
  input wire stop_i;
  input wire assign_row_i;
  input wire assign_park_i;
  input wire [KEY_W-1:0] row_key_i;
  input wire [ROW_W-1:0] row_id_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the home and fingerprint bits are used by the build
  input wire [HASH_W-1:0] row_hash_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [IDX_W-1:0] park_entry_i;
  output wire [KEY_W-1:0] key_o;
  output wire [IDX_W-1:0] home_o;
  output wire [IDX_W-1:0] entry_o;
  output wire idle_o;
  output wire home_wait_o;
  output wire home_busy_o;
  output wire entry_held_o;
  output wire parked_o;
  output wire rd_req_o;
  output wire rd_lock_o;
  output wire [IDX_W-1:0] rd_entry_o;
  input wire rd_load_i;
  input wire rd_grant_i;
  input wire rsp_valid_i;
  input wire rsp_port_i;
  input wire [ENT_W-1:0] rsp_data_i;
  input wire rsp_eq_i;
  output wire keep_o;
  output wire alloc_req_o;
  output wire alloc_next_o;
  input wire alloc_grant_i;
  input wire [IDX_W-1:0] alloc_entry_i;
  output wire wr_req_o;
  output wire [IDX_W-1:0] wr_entry_o;
  output wire [ENT_W-1:0] wr_data_o;
  output wire [TAKE_W-1:0] wr_take_o;
  output wire wr_file_o;
  output wire wr_unlock_o;
  input wire wr_load_i;
  input wire wr_grant_i;

  // Synthesis keeps these encodings, because its state machine recoding
  // would fold the late grant and load selects back into the transitions
  (* fsm_encoding = "none" *)
  reg  [       2:0] ctx_state_q;
  (* fsm_encoding = "none" *)
  reg  [       2:0] ctx_read_q;
  (* fsm_encoding = "none" *)
  reg  [       3:0] ctx_plan_q;
  (* fsm_encoding = "none" *)
  reg  [       1:0] ctx_step_q;
  reg  [       2:0] ctx_state_d;
  reg  [       2:0] ctx_read_d;
  reg  [       3:0] ctx_plan_d;
  reg  [       1:0] ctx_step_d;
  reg               ctx_parked_d;
  wire              ctx_rd_granted;
  wire              ctx_rd_loaded;
  wire              ctx_wr_loaded;
  wire              ctx_wr_granted;
  reg               ctx_parked_q;
  reg               ctx_fresh_q;
  wire              ctx_alloc_d;
  reg  [ KEY_W-1:0] ctx_key_q;
  reg  [ ROW_W-1:0] ctx_row_q;
  reg  [ IDX_W-1:0] ctx_home_q;
  reg  [  FP_W-1:0] ctx_fp_q;
  reg  [ IDX_W-1:0] ctx_entry_q;
  reg  [ IDX_W-1:0] ctx_rd_entry_q;
  reg  [ IDX_W-1:0] ctx_aux_entry_q;
  reg  [ DIR_W-1:0] ctx_own_dir_q;
  reg               ctx_home_file_q;
  reg               ctx_dir1_valid_q;
  reg  [ IDX_W-1:0] ctx_dir1_q;

  // Response fields
  wire              rsp_rec;
  wire              rsp_parked;
  wire              rsp_match;
  wire              rsp_next_valid;
  wire [ IDX_W-1:0] rsp_next;
  wire              rsp_dir0_valid;
  wire              rsp_dir0_hit;
  wire              rsp_dir1_valid;
  wire              plan_has_aux;
  wire              rec_uses_aux;
  wire              read_holds_home;
  wire              read_home;
  wire              writing;
  wire [       1:0] next_step;

  reg  [ ENT_W-1:0] record_word;
  reg  [ ENT_W-1:0] parked_word;
  reg  [ ENT_W-1:0] wr_data_d;
  reg  [TAKE_W-1:0] wr_take_d;
  reg  [ IDX_W-1:0] wr_entry_d;
  reg               wr_unlock_d;

  // ==========================================================================
  // Response decode
  // ==========================================================================

  assign rsp_rec = rsp_data_i[F_REC];
  assign rsp_parked = rsp_data_i[F_PARKED];
  assign rsp_match = rsp_eq_i && rsp_rec;
  assign rsp_next_valid = rsp_data_i[F_NEXT_V];
  assign rsp_next = rsp_data_i[F_NEXT+:IDX_W];
  assign rsp_dir0_valid = rsp_data_i[F_DIR0_V];
  assign rsp_dir0_hit = rsp_dir0_valid && (rsp_data_i[F_DIR0_FP+:FP_W] == ctx_fp_q);
  assign rsp_dir1_valid = rsp_data_i[F_DIR1_V];

  assign plan_has_aux = (ctx_plan_q == PL_DUP_KEY) || (ctx_plan_q == PL_CHAIN);
  assign rec_uses_aux = (ctx_step_q == STEP_REC) && plan_has_aux;
  assign next_step = (ctx_step_q == STEP_REC && plan_has_aux) ? STEP_AUX : STEP_HOME;
  assign read_home = (ctx_read_q == RD_HOME_A) || (ctx_read_q == RD_HOME_B);
  assign writing         = (ctx_state_q == ST_WR_PREP) || (ctx_state_q == ST_WR_REQ) ||
                           (ctx_state_q == ST_WR_PORT);
  assign read_holds_home = (ctx_read_q == RD_DIR0) || (ctx_read_q == RD_DIR1) ||
                           (ctx_read_q == RD_CHAIN);

  // ==========================================================================
  // Next write
  // ==========================================================================

  // Record of this row with no links and the entry's own directory
  always @(*) begin
    record_word                     = {ENT_W{1'b0}};
    record_word[F_REC]              = 1'b1;
    record_word[F_KEY+:KEY_W]       = ctx_key_q;
    record_word[F_ROW+:ROW_W]       = ctx_row_q;
    record_word[DIR_LO+:DIR_W]      = ctx_own_dir_q;

    parked_word                     = {ENT_W{1'b0}};
    parked_word[F_REC]              = 1'b1;
    parked_word[F_PARKED]           = 1'b1;
    parked_word[F_KEY+:KEY_W]       = ctx_key_q;
    parked_word[F_ROW+:ROW_W]       = ctx_row_q;
    parked_word[F_PARK_HOME+:IDX_W] = ctx_home_q;
    parked_word[F_PARK_FP+:FP_W]    = ctx_fp_q;
  end

  // The write is built from context registers that hold still from
  // WR_PREP to the grant. Groups taken from the entry file are left zero.
  always @(*) begin
    wr_data_d   = {ENT_W{1'b0}};
    wr_take_d   = TAKE_ALL;
    wr_entry_d  = ctx_home_q;
    wr_unlock_d = 1'b1;
    case (ctx_step_q)
      STEP_REC: begin
        wr_entry_d  = ctx_entry_q;

        // Allocator entries are locked until written, parked entries are not
        wr_unlock_d = !mode_b_i;
        wr_data_d   = record_word;
        wr_take_d   = TAKE_NONE;
        case (ctx_plan_q)
          PL_MOVE: begin
            wr_data_d = {ENT_W{1'b0}};
            wr_take_d = TAKE_ALL;
          end
          PL_PARK:                 wr_data_d = parked_word;
          PL_DUP_HOME, PL_DUP_KEY: wr_take_d[TAKE_DUP] = 1'b1;
          PL_CHAIN:                wr_take_d[TAKE_NEXT] = 1'b1;
          default:                 ;
        endcase
      end

      STEP_AUX: begin
        wr_entry_d  = ctx_aux_entry_q;
        wr_unlock_d = 1'b0;
        if (ctx_plan_q == PL_CHAIN) begin
          wr_take_d[TAKE_NEXT]       = 1'b0;
          wr_data_d[F_NEXT_V]        = 1'b1;
          wr_data_d[F_NEXT+:IDX_W]   = ctx_entry_q;
          wr_data_d[F_NEXT_FP+:FP_W] = ctx_fp_q;
        end else begin
          wr_take_d[TAKE_DUP]     = 1'b0;
          wr_data_d[F_DUP_V]      = 1'b1;
          wr_data_d[F_DUP+:IDX_W] = ctx_entry_q;
        end
      end

      default: begin
        case (ctx_plan_q)
          PL_NEW, PL_MOVE: begin
            wr_data_d                = record_word;
            wr_data_d[DIR_LO+:DIR_W] = {DIR_W{1'b0}};
            wr_take_d                = TAKE_NONE;
            wr_take_d[TAKE_DIR0]     = 1'b1;
            wr_take_d[TAKE_DIR1]     = 1'b1;
            wr_take_d[TAKE_MORE]     = 1'b1;
          end
          PL_DUP_HOME: begin
            wr_take_d[TAKE_DUP]     = 1'b0;
            wr_data_d[F_DUP_V]      = 1'b1;
            wr_data_d[F_DUP+:IDX_W] = ctx_entry_q;
          end
          PL_DIR0: begin
            wr_take_d[TAKE_DIR0]       = 1'b0;
            wr_data_d[F_DIR0_V]        = 1'b1;
            wr_data_d[F_DIR0+:IDX_W]   = ctx_entry_q;
            wr_data_d[F_DIR0_FP+:FP_W] = ctx_fp_q;
          end
          PL_DIR1: begin
            wr_take_d[TAKE_DIR1]       = 1'b0;
            wr_take_d[TAKE_MORE]       = 1'b0;
            wr_data_d[F_DIR1_V]        = 1'b1;
            wr_data_d[F_DIR1+:IDX_W]   = ctx_entry_q;
            wr_data_d[F_DIR1_FP+:FP_W] = ctx_fp_q;
          end
          PL_CHAIN: begin
            wr_take_d[TAKE_MORE] = 1'b0;
            wr_data_d[F_MORE]    = 1'b1;
          end
          default: ;
        endcase
      end
    endcase
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  // The read and write grants and loads come from the ready of omq_tbl late
  // in the cycle, so the state machine below runs without them and they
  // select its result last
  always @(*) begin
    ctx_state_d  = ctx_state_q;
    ctx_read_d   = ctx_read_q;
    ctx_plan_d   = ctx_plan_q;
    ctx_step_d   = ctx_step_q;
    ctx_parked_d = 1'b0;
    case (ctx_state_q)
      ST_IDLE: begin
        if (assign_row_i) begin
          ctx_state_d = ST_RD_REQ;
          ctx_read_d  = RD_HOME_A;
        end else if (assign_park_i) begin
          ctx_state_d = ST_RD_REQ;
          ctx_read_d  = RD_PARK;
        end
      end

      ST_RD_REQ, ST_RD_PORT: begin
        if (stop_i) begin
          // A dropped read holds no lock unless the home is already locked
          if (read_holds_home) begin
            ctx_state_d = ST_WR_PREP;
            ctx_plan_d  = PL_RELEASE;
            ctx_step_d  = STEP_HOME;
          end else begin
            ctx_state_d = ST_IDLE;
          end
        end
      end

      ST_RD_RSP: begin
        if (rsp_valid_i) begin
          if (stop_i) begin
            if (ctx_read_q == RD_PARK) begin
              ctx_state_d = ST_IDLE;
            end else begin
              ctx_state_d = ST_WR_PREP;
              ctx_plan_d  = PL_RELEASE;
              ctx_step_d  = STEP_HOME;
            end
          end else begin
            case (ctx_read_q)
              RD_HOME_A: begin
                if (!rsp_rec) begin
                  ctx_state_d = ST_WR_PREP;
                  ctx_plan_d  = PL_NEW;
                  ctx_step_d  = STEP_HOME;
                end else begin
                  ctx_state_d = ST_ALLOC;
                  ctx_step_d  = STEP_REC;
                  if (rsp_parked) begin
                    ctx_plan_d = PL_MOVE;
                  end else if (rsp_match) begin
                    ctx_plan_d = PL_DUP_HOME;
                  end else begin
                    ctx_plan_d   = PL_PARK;
                    ctx_parked_d = 1'b1;
                  end
                end
              end

              RD_PARK: begin
                ctx_state_d = ST_RD_REQ;
                ctx_read_d  = RD_HOME_B;
              end

              RD_HOME_B: begin
                ctx_step_d = STEP_REC;
                if (rsp_match) begin
                  ctx_state_d = ST_WR_PREP;
                  ctx_plan_d  = PL_DUP_HOME;
                end else if (rsp_dir0_hit) begin
                  ctx_state_d = ST_RD_REQ;
                  ctx_read_d  = RD_DIR0;
                end else if (rsp_dir1_valid) begin
                  ctx_state_d = ST_RD_REQ;
                  ctx_read_d  = RD_DIR1;
                end else begin
                  ctx_state_d = ST_WR_PREP;
                  ctx_plan_d  = rsp_dir0_valid ? PL_DIR1 : PL_DIR0;
                end
              end

              RD_DIR0: begin
                ctx_step_d = STEP_REC;
                if (rsp_match) begin
                  ctx_state_d = ST_WR_PREP;
                  ctx_plan_d  = PL_DUP_KEY;
                end else if (ctx_dir1_valid_q) begin
                  ctx_state_d = ST_RD_REQ;
                  ctx_read_d  = RD_DIR1;
                end else begin
                  ctx_state_d = ST_WR_PREP;
                  ctx_plan_d  = PL_DIR1;
                end
              end

              default: begin
                ctx_step_d = STEP_REC;
                if (rsp_match) begin
                  ctx_state_d = ST_WR_PREP;
                  ctx_plan_d  = PL_DUP_KEY;
                end else if (rsp_next_valid) begin
                  ctx_state_d = ST_RD_REQ;
                  ctx_read_d  = RD_CHAIN;
                end else begin
                  ctx_state_d = ST_WR_PREP;
                  ctx_plan_d  = PL_CHAIN;
                end
              end
            endcase
          end
        end
      end

      ST_ALLOC: begin
        if (alloc_grant_i) begin
          ctx_state_d = ST_WR_REQ;
        end else if (stop_i) begin
          ctx_state_d = ST_WR_PREP;
          ctx_plan_d  = PL_RELEASE;
          ctx_step_d  = STEP_HOME;
        end
      end

      ST_WR_PREP: ctx_state_d = ST_WR_REQ;

      default: ;
    endcase
  end

  assign ctx_rd_granted = ctx_state_q == ST_RD_PORT && rd_grant_i;
  assign ctx_rd_loaded  = ctx_state_q == ST_RD_REQ && rd_load_i && !stop_i;
  assign ctx_wr_loaded  = ctx_state_q == ST_WR_REQ && wr_load_i;
  assign ctx_wr_granted = ctx_state_q == ST_WR_PORT && wr_grant_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state_q  <= ST_IDLE;
      ctx_read_q   <= RD_HOME_A;
      ctx_plan_q   <= PL_RELEASE;
      ctx_step_q   <= STEP_HOME;
      ctx_parked_q <= 1'b0;
      ctx_fresh_q  <= 1'b1;
    end else begin
      ctx_fresh_q  <= ctx_state_q != ST_RD_REQ;
      ctx_read_q   <= ctx_read_d;
      ctx_parked_q <= ctx_parked_d;

      if (ctx_rd_granted) begin
        ctx_state_q <= ST_RD_RSP;
      end else if (ctx_rd_loaded) begin
        ctx_state_q <= ST_RD_PORT;
      end else if (ctx_wr_loaded) begin
        ctx_state_q <= ST_WR_PORT;
      end else if (ctx_wr_granted) begin
        ctx_state_q <= (ctx_step_q == STEP_HOME) ? ST_IDLE : ST_WR_REQ;
      end else begin
        ctx_state_q <= ctx_state_d;
      end

      if (!ctx_rd_granted) begin
        ctx_plan_q <= ctx_plan_d;
      end

      if (ctx_wr_granted && ctx_step_q != STEP_HOME) begin
        ctx_step_q <= next_step;
      end else if (!ctx_rd_granted) begin
        ctx_step_q <= ctx_step_d;
      end
    end
  end

  // Next ALLOC state, registered outside for the allocator take
  assign ctx_alloc_d = (ctx_state_q == ST_ALLOC) ? !alloc_grant_i && !stop_i :
                       ctx_state_q == ST_RD_RSP && rsp_valid_i && !stop_i &&
                       ctx_read_q == RD_HOME_A && rsp_rec;

  // ==========================================================================
  // Row and entry data
  // ==========================================================================

  always @(posedge clk) begin
    if (ctx_state_q == ST_IDLE && assign_row_i) begin
      ctx_key_q      <= row_key_i;
      ctx_row_q      <= row_id_i;
      ctx_home_q     <= row_hash_i[OMQ_HASH_HOME_LO+:IDX_W];
      ctx_fp_q       <= row_hash_i[OMQ_HASH_FP_LO+:FP_W];
      ctx_rd_entry_q <= row_hash_i[OMQ_HASH_HOME_LO+:IDX_W];
      ctx_own_dir_q  <= {DIR_W{1'b0}};
    end

    if (ctx_state_q == ST_IDLE && assign_park_i) begin
      ctx_entry_q    <= park_entry_i;
      ctx_rd_entry_q <= park_entry_i;
    end

    if (ctx_state_q == ST_ALLOC && alloc_grant_i) begin
      ctx_entry_q <= alloc_entry_i;
    end

    // Capture each read
    if (ctx_state_q == ST_RD_RSP && rsp_valid_i) begin
      case (ctx_read_q)
        RD_PARK: begin
          ctx_key_q      <= rsp_data_i[F_KEY+:KEY_W];
          ctx_row_q      <= rsp_data_i[F_ROW+:ROW_W];
          ctx_home_q     <= rsp_data_i[F_PARK_HOME+:IDX_W];
          ctx_fp_q       <= rsp_data_i[F_PARK_FP+:FP_W];
          ctx_own_dir_q  <= rsp_data_i[DIR_LO+:DIR_W];
          ctx_rd_entry_q <= rsp_data_i[F_PARK_HOME+:IDX_W];
        end

        RD_HOME_A: ctx_home_file_q <= rsp_port_i;

        RD_HOME_B: begin
          ctx_home_file_q  <= rsp_port_i;
          ctx_dir1_valid_q <= rsp_data_i[F_DIR1_V];
          ctx_dir1_q       <= rsp_data_i[F_DIR1+:IDX_W];
          ctx_rd_entry_q   <= rsp_dir0_hit ? rsp_data_i[F_DIR0+:IDX_W] : rsp_data_i[F_DIR1+:IDX_W];
        end

        RD_DIR0: begin
          ctx_rd_entry_q <= ctx_dir1_q;
          if (rsp_match) begin
            ctx_aux_entry_q <= ctx_rd_entry_q;
          end
        end

        // The DIR1 entry is kept for a chain insert unless a later key matches
        default: begin
          ctx_rd_entry_q <= rsp_next;
          if (rsp_match || ctx_read_q == RD_DIR1) begin
            ctx_aux_entry_q <= ctx_rd_entry_q;
          end
        end
      endcase
    end

  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign key_o = ctx_key_q;
  assign home_o = ctx_home_q;
  assign entry_o = ctx_entry_q;
  assign idle_o = (ctx_state_q == ST_IDLE);

  // The home lock is requested, held, or about to be released by the last write
  assign home_wait_o = (ctx_state_q == ST_RD_REQ) && read_home;
  assign home_busy_o = ((ctx_state_q == ST_RD_PORT || ctx_state_q == ST_RD_RSP) && read_home) ||
                       (read_holds_home && ctx_state_q != ST_IDLE) ||
                       ctx_state_q == ST_ALLOC || writing;

  // An allocator entry stays locked until its own write
  assign entry_held_o = writing && ctx_step_q == STEP_REC && !mode_b_i;

  // Requests
  assign parked_o = ctx_parked_q;
  assign rd_req_o = (ctx_state_q == ST_RD_REQ) && !(ctx_fresh_q && read_home);
  assign rd_lock_o = read_home;
  assign rd_entry_o = ctx_rd_entry_q;
  assign alloc_req_o = (ctx_state_q == ST_ALLOC);
  assign alloc_next_o = ctx_alloc_d;
  assign wr_req_o = (ctx_state_q == ST_WR_REQ);
  assign wr_entry_o = wr_entry_d;
  assign wr_data_o = wr_data_d;
  assign wr_take_o = wr_take_d;
  assign wr_file_o = rec_uses_aux || (ctx_step_q == STEP_AUX) ? FILE_AUX : ctx_home_file_q;
  assign wr_unlock_o = wr_unlock_d;

  // The entry file of the response port keeps the home and every entry the
  // later writes rebuild. A DIR0 or chain entry that does not match is
  // dropped, so the DIR1 entry stays for a chain insert.
  assign keep_o       = (ctx_state_q == ST_RD_RSP) && rsp_valid_i && (ctx_read_q != RD_PARK) &&
                        (rsp_match || !(ctx_read_q == RD_DIR0 || ctx_read_q == RD_CHAIN));

endmodule
