// One-hot decode of a read-buffer slot
module pv_rdp_hot (
    hot_slot,
    hot_vec
);

  `include "pv_cfg.vh"

  parameter SLOTS = PV_SLOTS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam LOW_W = 3;
  localparam HIGH_W = SLOT_W - LOW_W;
  localparam LOWS = 1 << LOW_W;
  localparam HIGHS = 1 << HIGH_W;

  input wire [SLOT_W-1:0] hot_slot;
  output wire [SLOTS-1:0] hot_vec;

  // Two predecoded halves, so every output is one AND2.
  wire [LOWS-1:0] hot_low = {{(LOWS - 1) {1'b0}}, 1'b1} << hot_slot[LOW_W-1:0];
  wire [HIGHS-1:0] hot_high = {{(HIGHS - 1) {1'b0}}, 1'b1} << hot_slot[SLOT_W-1:LOW_W];
  genvar idx;

  generate
    for (idx = 0; idx < SLOTS; idx = idx + 1) begin : g_bit
      assign hot_vec[idx] = hot_high[idx/LOWS] & hot_low[idx%LOWS];
    end
  endgenerate

endmodule
