// Copy FIFO of forwarded words and the read-skip request
module pv_rdp_cpy (
    clk,
    rst_n,
    wdp_cpy_valid,
    wdp_cpy_slot,
    wdp_cpy_mask,
    wdp_cpy_data,
    wdp_cpy_poison,
    rdp_cfifo_ready,
    rdp_skip_rd,
    rdp_skip_next,
    cfifo_valid,
    cfifo_slot,
    cfifo_mask,
    cfifo_poison,
    cfifo_data,
    cfifo_pop
);

  `include "pv_cfg.vh"

  parameter SLOTS = PV_SLOTS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam CFIFO_W = SLOT_W + PV_MASK_W + PV_MASK_W + PV_LINE_DATA_W;
  localparam CFIFO_PTR_W = 2;
  localparam WAIT_W = 3;
  localparam [WAIT_W-1:0] SKIP_WAIT = 3'd4;  // copy wait that raises rdp_skip_rd

  input wire clk;
  input wire rst_n;
  input wire wdp_cpy_valid;
  input wire [SLOT_W-1:0] wdp_cpy_slot;
  input wire [PV_MASK_W-1:0] wdp_cpy_mask;
  input wire [PV_LINE_DATA_W-1:0] wdp_cpy_data;
  input wire [PV_MASK_W-1:0] wdp_cpy_poison;
  output wire rdp_cfifo_ready;
  output wire rdp_skip_rd;
  output wire rdp_skip_next;  // rdp_skip_rd of the next cycle
  output wire cfifo_valid;
  output wire [SLOT_W-1:0] cfifo_slot;
  output wire [PV_MASK_W-1:0] cfifo_mask;
  output wire [PV_MASK_W-1:0] cfifo_poison;
  output wire [PV_LINE_DATA_W-1:0] cfifo_data;  // undefined outside the mask
  input wire cfifo_pop;

  // COPY FIFO
  wire [  CFIFO_W-1:0] cfifo_head;
  wire [CFIFO_PTR_W:0] cfifo_count;

  // Input ready stays open because rdp_cfifo_ready reserves the room a cycle ahead.
  // verilator lint_off PINCONNECTEMPTY
  pv_fifo #(
      .WIDTH(CFIFO_W),
      .DEPTH(PV_CFIFO_DEPTH),
      .PTR_W(CFIFO_PTR_W)
  ) u_copy_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (wdp_cpy_valid),
      .fifo_in_ready (),
      .fifo_in_data  ({wdp_cpy_slot, wdp_cpy_mask, wdp_cpy_poison, wdp_cpy_data}),
      .fifo_out_valid(cfifo_valid),
      .fifo_out_ready(cfifo_pop),
      .fifo_out_data (cfifo_head),
      .fifo_count    (cfifo_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign {cfifo_slot, cfifo_mask, cfifo_poison, cfifo_data} = cfifo_head;

  // READY
  // A copy is asked for one cycle before it arrives, so the ready flop keeps a place
  // for the request that may be made while it is high.
  reg cfifo_ready_q;
  wire [CFIFO_PTR_W:0] cfifo_count_next = cfifo_count + {{CFIFO_PTR_W{1'b0}}, wdp_cpy_valid} -
      {{CFIFO_PTR_W{1'b0}}, cfifo_pop};
  wire [CFIFO_PTR_W+1:0] cfifo_claim = {1'b0, cfifo_count_next} +
      {{(CFIFO_PTR_W + 1) {1'b0}}, cfifo_ready_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfifo_ready_q <= 1'b0;
    end else begin
      cfifo_ready_q <= (cfifo_claim < PV_CFIFO_DEPTH[CFIFO_PTR_W+1:0]);
    end
  end

  assign rdp_cfifo_ready = cfifo_ready_q;

  // COPY WAIT AND SKIP
  reg [WAIT_W-1:0] cfifo_wait_q;
  reg              skip_rd_q;

  assign rdp_skip_next = cfifo_valid & ~cfifo_pop & (cfifo_wait_q >= SKIP_WAIT - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfifo_wait_q <= {WAIT_W{1'b0}};
      skip_rd_q    <= 1'b0;
    end else begin
      if (!cfifo_valid || cfifo_pop) begin
        cfifo_wait_q <= {WAIT_W{1'b0}};
      end else if (cfifo_wait_q != SKIP_WAIT) begin
        cfifo_wait_q <= cfifo_wait_q + 1'b1;
      end
      skip_rd_q <= rdp_skip_next;
    end
  end

  assign rdp_skip_rd = skip_rd_q;

endmodule
