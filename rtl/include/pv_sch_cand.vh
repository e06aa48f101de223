// Scheduler candidates, read-queue entries first, then write-queue entries

localparam PV_CANDS    = PV_RQ_DEPTH + PV_WQ_DEPTH;  // 112
localparam PV_CAND_W   = 7;
localparam PV_WQ_FIRST = PV_RQ_DEPTH;
localparam PV_COST_W   = 3;  // ACT cost minus one
localparam PV_COL_CLASSES = 2 * PV_RANKS * PV_BGS;  // column class {write, rank, bg}
localparam PV_RRD_GROUPS  = PV_RANKS * PV_BGS;
