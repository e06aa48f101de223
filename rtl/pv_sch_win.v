// Oldest candidate of the highest non-empty tier of one queue
module pv_sch_win #(
    parameter DEPTH = 64
) (
    cand_set,
    cand_guard,
    cand_capped,
    cand_class,
    tier_older,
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
  input wire [DEPTH*DEPTH-1:0] tier_older;  // bit i*DEPTH+j: j is older, with every tier bit of i
  output reg [DEPTH-1:0] win;  // one-hot
  output wire win_valid;
  output wire [PV_TIER_W-1:0] win_tier;

  // TIER FLAGS
  wire [DEPTH-1:0] guard_set = cand_set & cand_guard;
  wire any_guard = |guard_set;
  wire any_capped = |(cand_set & cand_capped);
  wire any_capped_class = |(cand_set & cand_capped & cand_class);
  wire any_class = |(cand_set & cand_class);

  // AGE PICK
  // Each candidate is checked against the older entries of its own tier, and separately that
  // no higher tier has a candidate. The tier flags then run beside the age compare instead of
  // in front of it.
  reg tier_open;
  integer cand;

  always @(*) begin
    for (cand = 0; cand < DEPTH; cand = cand + 1) begin
      tier_open = cand_capped[cand] ? (cand_class[cand] || !any_capped_class) :
          (!any_capped && (cand_class[cand] || !any_class));
      win[cand] = guard_set[cand] || (!any_guard && cand_set[cand] && tier_open &&
          ((cand_set & tier_older[cand*DEPTH+:DEPTH]) == {DEPTH{1'b0}}));
    end
  end

  assign win_valid = |cand_set;
  assign win_tier = any_guard ? PV_TIER_GUARD :
      (any_capped ? (any_capped_class ? PV_TIER_CAPPED_CLASS : PV_TIER_CAPPED) :
       (any_class ? PV_TIER_CLASS : PV_TIER_REST));

endmodule
