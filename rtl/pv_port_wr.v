// Write address queue, line assembly and B responses of one port
module pv_port_wr (
    clk,
    rst_n,
    port_prio,
    axi_awvalid,
    axi_awready,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awqos,
    axi_awuser,
    axi_wvalid,
    axi_wready,
    axi_wdata,
    axi_wstrb,
    axi_bvalid,
    axi_bready,
    axi_bid,
    axi_bresp,
    port_aw_valid,
    port_aw_line,
    port_aw_strb,
    port_aw_data,
    port_aw_poison,
    port_aw_qos,
    que_aw_ready,
    que_aw_done
);

  // Each module uses a part of the shared configuration.
  /* verilator lint_off UNUSEDPARAM */
  `include "pv_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] PORT_BURST_RESERVED = 2'b11;
  localparam [2:0] PORT_SIZE_MAX = 3'd5;
  localparam BQ_DEPTH = 4;  // bursts waiting for their B
  localparam BQ_PTR_W = 2;
  localparam DONE_W = 10;  // done pulses not yet matched to a B
  localparam LINES_W = 8;  // write lines of one burst, at most 129

  // AW QUEUE FIELDS
  localparam AWQ_ADDR = 0;
  localparam AWQ_LEN = AWQ_ADDR + PV_AXI_ADDR_W;
  localparam AWQ_SIZE = AWQ_LEN + PV_AXI_LEN_W;
  localparam AWQ_WRAP = AWQ_SIZE + PV_AXI_SIZE_W;
  localparam AWQ_CMASK = AWQ_WRAP + 1;
  localparam AWQ_ERR = AWQ_CMASK + 9;
  localparam AWQ_ID = AWQ_ERR + 1;
  localparam AWQ_FILTER = AWQ_ID + PV_AXI_ID_W;
  localparam AWQ_POISON = AWQ_FILTER + PV_MASK_W;
  localparam AWQ_QOS = AWQ_POISON + 1;
  localparam AWQ_W = AWQ_QOS + PV_AXI_QOS_W;

  // B QUEUE FIELDS
  localparam BQ_ID = 0;
  localparam BQ_ERR = BQ_ID + PV_AXI_ID_W;
  localparam BQ_LINES = BQ_ERR + 1;
  localparam BQ_W = BQ_LINES + LINES_W;

  input wire clk;
  input wire rst_n;
  input wire [PV_AXI_QOS_W-1:0] port_prio;

  // AXI WRITE CHANNELS
  input wire axi_awvalid;
  output wire axi_awready;
  input wire [PV_AXI_ID_W-1:0] axi_awid;
  input wire [PV_AXI_ADDR_W-1:0] axi_awaddr;
  input wire [PV_AXI_LEN_W-1:0] axi_awlen;
  input wire [PV_AXI_SIZE_W-1:0] axi_awsize;
  input wire [1:0] axi_awburst;
  input wire [PV_AXI_QOS_W-1:0] axi_awqos;
  input wire [PV_AXI_AWUSER_W-1:0] axi_awuser;
  input wire axi_wvalid;
  output wire axi_wready;
  input wire [PV_AXI_DATA_W-1:0] axi_wdata;
  input wire [PV_AXI_STRB_W-1:0] axi_wstrb;
  output wire axi_bvalid;
  input wire axi_bready;
  output wire [PV_AXI_ID_W-1:0] axi_bid;
  output wire [1:0] axi_bresp;

  // WRITE LINES TO QUE
  output reg port_aw_valid;
  output reg [PV_LINE_W-1:0] port_aw_line;
  output reg [PV_LINE_STRB_W-1:0] port_aw_strb;
  output reg [PV_LINE_DATA_W-1:0] port_aw_data;
  output reg port_aw_poison;
  output reg [PV_AXI_QOS_W-1:0] port_aw_qos;
  input wire que_aw_ready;
  input wire que_aw_done;

  // AW DECODE
  wire [AWQ_W-1:0] awq_head;
  wire awq_pop;
  wire [1:0] awq_count;
  reg aw_ready_q;
  reg w_ready_q;

  assign axi_awready = aw_ready_q;

  wire aw_wrap = (axi_awburst == PV_BURST_WRAP);
  wire aw_wrap_len_ok = (axi_awlen == 8'd1) | (axi_awlen == 8'd3) | (axi_awlen == 8'd7) |
      (axi_awlen == 8'd15);
  wire aw_err = (axi_awburst == PV_BURST_FIXED) | (axi_awburst == PORT_BURST_RESERVED) |
      (axi_awsize > PORT_SIZE_MAX) | (aw_wrap & ~aw_wrap_len_ok);
  wire [8:0] aw_container_m1 = {axi_awlen[3:0], 5'h1F} >> (PORT_SIZE_MAX - axi_awsize);
  wire [8:0] aw_cmask = aw_wrap ? aw_container_m1 : 9'h1FF;
  wire [PV_AXI_QOS_W-1:0] aw_qos = (axi_awqos > port_prio) ? axi_awqos : port_prio;

  wire [AWQ_W-1:0] aw_entry = {
    aw_qos,
    axi_awuser[PV_AWUSER_POISON],
    axi_awuser[PV_AWUSER_MASK_LSB+:PV_MASK_W],
    axi_awid,
    aw_err,
    aw_cmask,
    aw_wrap,
    axi_awsize,
    axi_awlen,
    axi_awaddr
  };

  wire aw_push = axi_awvalid & aw_ready_q;

  // The ready flops below follow the queue's count, so its own valid and ready are not used.
  /* verilator lint_off PINCONNECTEMPTY */
  pv_fifo #(
      .WIDTH(AWQ_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_awq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (aw_push),
      .fifo_in_ready (),
      .fifo_in_data  (aw_entry),
      .fifo_out_valid(),
      .fifo_out_ready(awq_pop),
      .fifo_out_data (awq_head),
      .fifo_count    (awq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [PV_AXI_SIZE_W-1:0] head_size = awq_head[AWQ_SIZE+:PV_AXI_SIZE_W];
  wire head_wrap = awq_head[AWQ_WRAP];
  wire [8:0] head_cmask = awq_head[AWQ_CMASK+:9];
  wire head_err = awq_head[AWQ_ERR];
  wire [PV_MASK_W-1:0] head_filter = awq_head[AWQ_FILTER+:PV_MASK_W];

  // BEAT ADDRESS
  reg wb_started_q;
  reg [PV_AXI_ADDR_W-1:0] wb_addr_q;
  reg [PV_AXI_LEN_W-1:0] wb_rem_q;
  reg [LINES_W-1:0] wb_lines_q;

  wire [PV_AXI_ADDR_W-1:0] beat_addr = wb_started_q ? wb_addr_q : awq_head[AWQ_ADDR+:PV_AXI_ADDR_W];
  wire [PV_AXI_LEN_W-1:0] beat_rem = wb_started_q ? wb_rem_q : awq_head[AWQ_LEN+:PV_AXI_LEN_W];
  wire beat_last = (beat_rem == {PV_AXI_LEN_W{1'b0}});
  wire [5:0] beat_lsbs = ~(6'h3F << head_size);
  wire [5:0] beat_aoff = beat_addr[5:0] & ~beat_lsbs;
  wire [5:0] beat_top = beat_aoff | beat_lsbs;
  wire [PV_AXI_ADDR_W-1:0] beat_step = {{(PV_AXI_ADDR_W - 6) {1'b0}}, beat_lsbs} + 1'b1;
  wire [PV_AXI_ADDR_W-1:0] beat_sum = {beat_addr[PV_AXI_ADDR_W-1:6], beat_aoff} + beat_step;
  wire [8:0] beat_wrap_low = (beat_addr[8:0] & ~head_cmask) | (beat_sum[8:0] & head_cmask);
  wire [PV_AXI_ADDR_W-1:0] beat_next = head_wrap ?
      {beat_addr[PV_AXI_ADDR_W-1:9], beat_wrap_low} :
      beat_sum;
  wire head_in_line = head_wrap & (head_cmask[8:6] == 3'd0);

  // A wrap container inside one line is one line request, even where its last
  // byte is the last byte of the line.
  wire beat_line_end = beat_last | (~head_in_line & (beat_top == 6'h3F));

  // BEAT STROBES
  wire [PV_AXI_STRB_W-1:0] beat_lanes = ({PV_AXI_STRB_W{1'b1}} << beat_addr[4:0]) &
      ({PV_AXI_STRB_W{1'b1}} >> (5'd31 - beat_top[4:0]));
  wire [3:0] beat_filter_words = beat_addr[5] ? head_filter[7:4] : head_filter[3:0];
  wire [PV_AXI_STRB_W-1:0] beat_filter = (head_filter == 8'd0) ? {PV_AXI_STRB_W{1'b1}} : {
    {PV_WORD_BYTES{beat_filter_words[3]}},
    {PV_WORD_BYTES{beat_filter_words[2]}},
    {PV_WORD_BYTES{beat_filter_words[1]}},
    {PV_WORD_BYTES{beat_filter_words[0]}}
  };
  wire [PV_AXI_STRB_W-1:0] beat_strb = axi_wstrb & beat_lanes & beat_filter;
  wire [PV_LINE_STRB_W-1:0] beat_line_strb = beat_addr[5] ?
      {beat_strb, {PV_AXI_STRB_W{1'b0}}} : {{PV_AXI_STRB_W{1'b0}}, beat_strb};

  // LINE ASSEMBLY
  reg asm_full_q;  // a whole line waits for the offer register
  reg [PV_LINE_W-1:0] asm_line_q;
  reg [PV_LINE_STRB_W-1:0] asm_strb_q;
  reg [PV_LINE_DATA_W-1:0] asm_data_q;
  reg asm_poison_q;
  reg [PV_AXI_QOS_W-1:0] asm_qos_q;

  assign axi_wready = w_ready_q;

  wire w_take = axi_wvalid & w_ready_q;
  wire w_data = w_take & ~head_err;

  reg [PV_LINE_DATA_W-1:0] merge_data;

  always @(*) begin : b_merge
    integer byte_idx;

    for (byte_idx = 0; byte_idx < PV_LINE_STRB_W; byte_idx = byte_idx + 1) begin
      merge_data[byte_idx*8+:8] = beat_line_strb[byte_idx] ?
          axi_wdata[(byte_idx%PV_AXI_STRB_W)*8+:8] : asm_data_q[byte_idx*8+:8];
    end
  end

  wire [PV_LINE_STRB_W-1:0] merge_strb = asm_strb_q | beat_line_strb;
  wire line_commit = w_data & beat_line_end & (|merge_strb);
  wire offer_take = port_aw_valid & que_aw_ready;
  wire offer_free = ~port_aw_valid | offer_take;
  wire asm_move = asm_full_q & offer_free;
  wire offer_direct = line_commit & offer_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_full_q    <= 1'b0;
      asm_strb_q    <= {PV_LINE_STRB_W{1'b0}};
      port_aw_valid <= 1'b0;
    end else begin
      if (asm_move) begin
        asm_full_q <= 1'b0;
        asm_strb_q <= {PV_LINE_STRB_W{1'b0}};
      end else if (line_commit && !offer_free) begin
        asm_full_q <= 1'b1;
        asm_strb_q <= merge_strb;
      end else if (w_data) begin
        asm_strb_q <= beat_line_end ? {PV_LINE_STRB_W{1'b0}} : merge_strb;
      end
      port_aw_valid <= asm_move | offer_direct | (port_aw_valid & ~que_aw_ready);
    end
  end

  always @(posedge clk) begin
    if (w_data) begin
      asm_line_q   <= beat_addr[PV_AXI_ADDR_W-1:PV_LINE_OFF_W];
      asm_data_q   <= merge_data;
      asm_poison_q <= awq_head[AWQ_POISON];
      asm_qos_q    <= awq_head[AWQ_QOS+:PV_AXI_QOS_W];
    end
    if (asm_move) begin
      port_aw_line   <= asm_line_q;
      port_aw_strb   <= asm_strb_q;
      port_aw_data   <= asm_data_q;
      port_aw_poison <= asm_poison_q;
      port_aw_qos    <= asm_qos_q;
    end else if (offer_direct) begin
      port_aw_line   <= beat_addr[PV_AXI_ADDR_W-1:PV_LINE_OFF_W];
      port_aw_strb   <= merge_strb;
      port_aw_data   <= merge_data;
      port_aw_poison <= awq_head[AWQ_POISON];
      port_aw_qos    <= awq_head[AWQ_QOS+:PV_AXI_QOS_W];
    end
  end

  // BURST PROGRESS
  assign awq_pop = w_take & beat_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_started_q <= 1'b0;
      wb_lines_q   <= {LINES_W{1'b0}};
    end else if (w_take) begin
      wb_started_q <= ~beat_last;
      wb_lines_q   <= {LINES_W{~beat_last}} & (wb_lines_q + {{(LINES_W - 1) {1'b0}}, line_commit});
    end
  end

  always @(posedge clk) begin
    if (w_take) begin
      wb_addr_q <= beat_next;
      wb_rem_q  <= beat_rem - 1'b1;
    end
  end

  // B QUEUE
  wire bq_valid;
  wire [BQ_W-1:0] bq_head;
  wire [LINES_W-1:0] bq_lines = bq_head[BQ_LINES+:LINES_W];
  wire [BQ_W-1:0] bq_entry = {
    wb_lines_q + {{(LINES_W - 1) {1'b0}}, line_commit}, head_err, awq_head[AWQ_ID+:PV_AXI_ID_W]
  };
  wire [BQ_PTR_W:0] bq_count;
  reg [DONE_W-1:0] done_count_q;
  reg b_valid_q;
  reg [PV_AXI_ID_W-1:0] b_id_q;
  reg b_err_q;

  wire b_load = bq_valid & (done_count_q >= {{(DONE_W - LINES_W) {1'b0}}, bq_lines}) &
      (~b_valid_q | axi_bready);

  /* verilator lint_off PINCONNECTEMPTY */
  pv_fifo #(
      .WIDTH(BQ_W),
      .DEPTH(BQ_DEPTH),
      .PTR_W(BQ_PTR_W)
  ) u_bq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (awq_pop),
      .fifo_in_ready (),
      .fifo_in_data  (bq_entry),
      .fifo_out_valid(bq_valid),
      .fifo_out_ready(b_load),
      .fifo_out_data (bq_head),
      .fifo_count    (bq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count_q <= {DONE_W{1'b0}};
      b_valid_q    <= 1'b0;
    end else begin
      done_count_q <= done_count_q + {{(DONE_W - 1) {1'b0}}, que_aw_done} -
          (b_load ? {{(DONE_W - LINES_W) {1'b0}}, bq_lines} : {DONE_W{1'b0}});
      b_valid_q <= b_load | (b_valid_q & ~axi_bready);
    end
  end

  always @(posedge clk) begin
    if (b_load) begin
      b_id_q  <= bq_head[BQ_ID+:PV_AXI_ID_W];
      b_err_q <= bq_head[BQ_ERR];
    end
  end

  // READY FLOPS
  // Both readies are computed from the state of the next cycle. WREADY stays low
  // while the B queue is full, so a burst's last beat always finds room there.
  wire [1:0] awq_count_d = awq_count + {1'b0, aw_push} - {1'b0, awq_pop};
  wire [BQ_PTR_W:0] bq_count_d = bq_count + {{BQ_PTR_W{1'b0}}, awq_pop} -
      {{BQ_PTR_W{1'b0}}, b_load};
  wire asm_full_d = ~asm_move & (asm_full_q | (line_commit & ~offer_free));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
    end else begin
      aw_ready_q <= (awq_count_d != 2'd2);
      w_ready_q  <= (awq_count_d != 2'd0) & ~asm_full_d & (bq_count_d != BQ_DEPTH[BQ_PTR_W:0]);
    end
  end

  assign axi_bvalid = b_valid_q;
  assign axi_bid = b_id_q;
  assign axi_bresp = b_err_q ? PV_RESP_SLVERR : PV_RESP_OKAY;

endmodule
