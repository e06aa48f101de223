// Scheduler candidates, read-queue entries first, then write-queue entries

localparam PV_CANDS    = PV_RQ_DEPTH + PV_WQ_DEPTH;  // 112
localparam PV_CAND_W   = PV_RQ_W + 1;
localparam PV_WQ_FIRST = PV_RQ_DEPTH;
localparam PV_COST_W   = 3;  // ACT cost minus one
localparam PV_COL_CLASSES = 2 * PV_RANKS * PV_BGS;  // column class {write, rank, bg}
localparam PV_RRD_GROUPS  = PV_RANKS * PV_BGS;

// Pick tiers within a queue, higher first
localparam PV_TIER_W = 3;
localparam [PV_TIER_W-1:0] PV_TIER_REST         = 3'd0;
localparam [PV_TIER_W-1:0] PV_TIER_CLASS        = 3'd1;
localparam [PV_TIER_W-1:0] PV_TIER_CAPPED       = 3'd2;
localparam [PV_TIER_W-1:0] PV_TIER_CAPPED_CLASS = 3'd3;
localparam [PV_TIER_W-1:0] PV_TIER_GUARD        = 3'd4;  // the guarded ACT only
