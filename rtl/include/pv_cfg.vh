// Build configuration of the controller

// PORTS AND AXI
localparam PV_PORTS       = 4;
localparam PV_PORT_W      = 2;
localparam PV_AXI_ADDR_W  = 35;
localparam PV_AXI_DATA_W  = 256;
localparam PV_AXI_STRB_W  = PV_AXI_DATA_W / 8;
localparam PV_AXI_ID_W    = 8;
localparam PV_AXI_LEN_W   = 8;
localparam PV_AXI_SIZE_W  = 3;
localparam PV_AXI_QOS_W   = 4;
localparam PV_AXI_ARUSER_W = 24;
localparam PV_AXI_AWUSER_W = 9;
localparam PV_AXI_RUSER_W  = 8;

localparam [1:0] PV_BURST_FIXED = 2'b00;
localparam [1:0] PV_BURST_INCR  = 2'b01;
localparam [1:0] PV_BURST_WRAP  = 2'b10;

localparam [1:0] PV_RESP_OKAY   = 2'b00;
localparam [1:0] PV_RESP_EXOKAY = 2'b01;
localparam [1:0] PV_RESP_SLVERR = 2'b10;

// ARUSER and AWUSER fields
localparam PV_ARUSER_MASK_LSB = 0;   // demand mask, zero means derived
localparam PV_ARUSER_SIG_LSB  = 8;   // requester signature
localparam PV_SIG_W           = 16;
localparam PV_AWUSER_MASK_LSB = 0;   // word filter, zero means none
localparam PV_AWUSER_POISON   = 8;

// LINE, WORD AND BEAT
localparam PV_WORDS       = 8;                 // words per line, one per sector
localparam PV_WORD_W      = 64;
localparam PV_WORD_BYTES  = 8;
localparam PV_LINE_BYTES  = 64;
localparam PV_LINE_OFF_W  = 6;
localparam PV_LINE_DATA_W = PV_WORDS * PV_WORD_W;   // 512
localparam PV_LINE_STRB_W = PV_LINE_BYTES;
localparam PV_LINE_W      = PV_AXI_ADDR_W - PV_LINE_OFF_W;  // 29
localparam PV_MASK_W      = PV_WORDS;
localparam PV_CHECK_W     = 8;
localparam PV_BEAT_W      = PV_WORD_W + PV_CHECK_W;  // 72
localparam PV_AXI_BEATS_PER_LINE = PV_LINE_DATA_W / PV_AXI_DATA_W;

// DEVICE ORGANISATION
localparam PV_RANKS       = 4;
localparam PV_RANK_W      = 2;
localparam PV_BGS         = 4;
localparam PV_BG_W        = 2;
localparam PV_BANKS_PER_BG = 4;
localparam PV_BA_W        = 2;
localparam PV_BANKS       = PV_RANKS * PV_BGS * PV_BANKS_PER_BG;  // 64
localparam PV_BANK_W      = PV_RANK_W + PV_BG_W + PV_BA_W;        // flat bank index {rank, bg, ba}
localparam PV_ROW_W       = 16;
localparam PV_COL_W       = 7;

// Line address fields, counted from the line address LSB (byte address bit 6)
localparam PV_LA_BG_LSB   = 0;
localparam PV_LA_COL_LSB  = 2;
localparam PV_LA_BA_LSB   = 9;
localparam PV_LA_ROW_LSB  = 11;
localparam PV_LA_RANK_LSB = 27;

// CLOCKING
localparam PV_PHASES      = 4;    // device clocks per controller cycle
localparam PV_PHASE_W     = 2;
localparam PV_DFI_BEATS   = 8;    // data beats per controller cycle
localparam PV_NCK_W       = 12;   // width of nCK timers

// RANK CLAIM
// pv_pwr holds pwr_rank_block this many cycles before a command to the rank, and pv_sch issues
// nothing to a rank held that long, so the claim covers pv_sch's pick-to-issue depth.
localparam PV_CLAIM_CYCLES = 3;

// QUEUES AND BUFFERS
localparam PV_RQ_DEPTH    = 64;
localparam PV_RQ_W        = 6;
localparam PV_WQ_DEPTH    = 48;
localparam PV_WQ_W        = 6;
localparam PV_SLOTS       = 128;  // read buffer lines
localparam PV_SLOT_W      = 7;
localparam PV_PORT_SLOT_CAP = 32;
localparam PV_TAGS        = 64;   // response table entries per port
localparam PV_TAG_W       = 6;
localparam PV_PORT_IDS    = 16;   // distinct read IDs in flight per port
localparam PV_PRED_DEPTH  = 512;
localparam PV_PRED_W      = 9;
localparam PV_PRED_HIST   = 16;   // lines remembered for training
localparam PV_PRED_HIST_W = 4;
localparam PV_CFIFO_DEPTH = 4;    // forwarding copy FIFO
localparam PV_FILL_DEPTH  = 4;    // RMW fill FIFO, bounds RMW and scrub reads in flight
localparam PV_AGE_W       = 10;

// REFRESH
localparam PV_REF_POSTPONE = 8;
localparam PV_REF_PULLIN   = 8;
localparam PV_REF_IDLE_CYCLES = 16;  // idle run before a rank takes an owed or pulled-in REF

// SECTOR ACTIVATION BUDGET
localparam PV_ACT_BUDGET  = 32;   // sector activations in any tFAW window
