// Device command set and its DFI encoding

// OPCODES
localparam PV_OP_W   = 4;
localparam [3:0] PV_OP_NOP  = 4'h0;
localparam [3:0] PV_OP_ACT  = 4'h1;
localparam [3:0] PV_OP_PRE  = 4'h2;
localparam [3:0] PV_OP_PREA = 4'h3;
localparam [3:0] PV_OP_RD   = 4'h4;
localparam [3:0] PV_OP_WR   = 4'h5;
localparam [3:0] PV_OP_REF  = 4'h6;
localparam [3:0] PV_OP_MRW  = 4'h7;
localparam [3:0] PV_OP_ZQC  = 4'h8;
localparam [3:0] PV_OP_PDE  = 4'h9;
localparam [3:0] PV_OP_PDX  = 4'hA;
localparam [3:0] PV_OP_SRE  = 4'hB;
localparam [3:0] PV_OP_SRX  = 4'hC;

// DFI ADDRESS FIELDS
localparam PV_DFI_ADDR_W   = 24;
localparam PV_DA_OP_LSB    = 0;
localparam PV_DA_BG_LSB    = 4;
localparam PV_DA_BA_LSB    = 6;
localparam PV_DA_ROW_LSB   = 8;    // ACT
localparam PV_DA_PMASK_LSB = 8;    // PRE
localparam PV_DA_COL_LSB   = 8;    // RD, WR
localparam PV_DA_CMASK_LSB = 15;   // RD, WR
localparam PV_DA_MRA_LSB   = 4;    // MRW register index, over the bank group and bank fields
localparam PV_DA_MRA_W     = 4;
localparam PV_DA_MRV_LSB   = 8;    // MRW value
localparam PV_DA_MRV_W     = 16;

// MODE REGISTERS
localparam [3:0] PV_MR_CL  = 4'd0;   // MR0[7:0] read latency CL
localparam [3:0] PV_MR_CWL = 4'd1;   // MR1[7:0] write latency CWL
localparam [3:0] PV_MR_2   = 4'd2;
localparam [3:0] PV_MR_3   = 4'd3;
localparam PV_MR_COUNT     = 4;

// COLUMN COMMAND DESTINATION
// A read burst goes to a read-buffer slot or, for an RMW or scrub read, to a write-queue entry.
localparam PV_DEST_W       = 7;
localparam PV_KIND_W       = 2;
localparam [1:0] PV_KIND_RD  = 2'd0;   // AXI read, destination is a read-buffer slot
localparam [1:0] PV_KIND_RMW = 2'd1;   // RMW or scrub read, destination is a write-queue entry
localparam [1:0] PV_KIND_WR  = 2'd2;   // write drain, source is a write-queue entry

// ECC
localparam [7:0] PV_ECC_POISON = 8'hFF;  // XORed into the check bits of a poisoned word
