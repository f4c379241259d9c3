// ============================================================================
// omq_tbl_pack.v : rank-based packing of candidates into slots
// ============================================================================

module omq_tbl_pack #(
  parameter CANDS = 2,
  parameter SLOTS = 4,
  parameter WIDTH = 8
) (
  input  wire [      CANDS-1:0] pck_cand_valid_i,
  input  wire [CANDS*WIDTH-1:0] pck_cand_data_i,
  input  wire [      SLOTS-1:0] pck_slot_free_i,
  output reg  [      SLOTS-1:0] pck_slot_load_o,
  output reg  [SLOTS*WIDTH-1:0] pck_slot_data_o
);

  // The k-th valid candidate goes to the k-th free slot. A candidate past
  // the last free slot is dropped, so callers keep the free count in step.
  localparam integer MOST = (CANDS > SLOTS) ? CANDS : SLOTS;
  localparam integer RANK_W = $clog2(MOST + 1);

  reg     [RANK_W-1:0] pck_cand_rank[0:CANDS-1];
  reg     [RANK_W-1:0] pck_slot_rank[0:SLOTS-1];
  integer              cand;
  integer              slot;

  always @(*) begin
    pck_cand_rank[0] = {RANK_W{1'b0}};
    for (cand = 1; cand < CANDS; cand = cand + 1) begin
      pck_cand_rank[cand] = pck_cand_rank[cand-1] +
                            {{(RANK_W - 1) {1'b0}}, pck_cand_valid_i[cand-1]};
    end
    pck_slot_rank[0] = {RANK_W{1'b0}};
    for (slot = 1; slot < SLOTS; slot = slot + 1) begin
      pck_slot_rank[slot] = pck_slot_rank[slot-1] +
                            {{(RANK_W - 1) {1'b0}}, pck_slot_free_i[slot-1]};
    end

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      pck_slot_load_o[slot]              = 1'b0;
      pck_slot_data_o[slot*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      if (pck_slot_free_i[slot]) begin
        for (cand = 0; cand < CANDS; cand = cand + 1) begin
          if (pck_cand_valid_i[cand] && (pck_cand_rank[cand] == pck_slot_rank[slot])) begin
            pck_slot_load_o[slot]              = 1'b1;
            pck_slot_data_o[slot*WIDTH+:WIDTH] = pck_cand_data_i[cand*WIDTH+:WIDTH];
          end
        end
      end
    end
  end

endmodule
