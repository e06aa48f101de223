// Oldest candidate of the highest non-empty tier of one queue
module pv_sch_win #(
    parameter DEPTH = 64
) (
    cand_set,
    cand_guard,
    cand_capped,
    cand_class,
    age_older,
    win,
    win_valid,
    win_tier
);

  `include "pv_cfg.vh"
  `include "pv_sch_cand.vh"

  input wire [DEPTH-1:0] cand_set;
  input wire [DEPTH-1:0] cand_guard;  // the guarded request, at most one bit
  input wire [DEPTH-1:0] cand_capped;
  input wire [DEPTH-1:0] cand_class;
  input wire [DEPTH*DEPTH-1:0] age_older;  // bit i*DEPTH+j: j is older than i
  output reg [DEPTH-1:0] win;  // one-hot
  output wire win_valid;
  output wire [PV_TIER_W-1:0] win_tier;

  // TIER MASK
  wire [DEPTH-1:0] guard_set = cand_set & cand_guard;
  wire [DEPTH-1:0] capped_set = cand_set & cand_capped;
  wire [DEPTH-1:0] class_set = cand_set & cand_class;
  wire any_guard = |guard_set;
  wire any_capped = |capped_set;
  wire any_class = |class_set;
  wire [DEPTH-1:0] tier_set = any_guard ? guard_set :
      (any_capped ? capped_set : (any_class ? class_set : cand_set));

  // AGE PICK
  integer cand;

  always @(*) begin
    for (cand = 0; cand < DEPTH; cand = cand + 1) begin
      win[cand] = tier_set[cand] && ((tier_set & age_older[cand*DEPTH+:DEPTH]) == {DEPTH{1'b0}});
    end
  end

  assign win_valid = |cand_set;
  assign win_tier = any_guard ? PV_TIER_GUARD :
      (any_capped ? PV_TIER_CAPPED : (any_class ? PV_TIER_CLASS : PV_TIER_REST));

endmodule
