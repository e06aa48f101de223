// Count, flag and order properties of pv_fifo, one tagged word followed through
module pv_fifo_prop #(
    parameter WIDTH = 8,
    parameter DEPTH = 3,
    parameter PTR_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             fifo_in_valid,
    input wire [WIDTH-1:0] fifo_in_data,
    input wire             fifo_out_ready,
    input wire             tag_pick          // tags the word pushed in this cycle
);

  wire             fifo_in_ready;
  wire             fifo_out_valid;
  wire [WIDTH-1:0] fifo_out_data;
  wire [PTR_W:0]   fifo_count;

  pv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (fifo_in_valid),
      .fifo_in_ready (fifo_in_ready),
      .fifo_in_data  (fifo_in_data),
      .fifo_out_valid(fifo_out_valid),
      .fifo_out_ready(fifo_out_ready),
      .fifo_out_data (fifo_out_data),
      .fifo_count    (fifo_count)
  );

  // RESET FIRST
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // SHADOW COUNT
  wire push = fifo_in_valid && fifo_in_ready;
  wire pop = fifo_out_valid && fifo_out_ready;

  reg [PTR_W+1:0] count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {(PTR_W + 2) {1'b0}};
    end else begin
      count_q <= count_q + push - pop;
    end
  end

  // TAGGED WORD
  // The tagged word has ahead_q words in front of it. It leaves in the pop that finds none.
  reg             tag_valid_q;
  reg [WIDTH-1:0] tag_data_q;
  reg [PTR_W:0]   ahead_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
      tag_data_q  <= {WIDTH{1'b0}};
      ahead_q     <= {(PTR_W + 1) {1'b0}};
    end else if (!tag_valid_q) begin
      if (push && tag_pick) begin
        tag_valid_q <= 1'b1;
        tag_data_q  <= fifo_in_data;
        ahead_q     <= count_q - pop;
      end
    end else if (pop) begin
      if (ahead_q == {(PTR_W + 1) {1'b0}}) begin
        tag_valid_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      // Never overflows or underflows
      assert (count_q <= DEPTH);
      assert (!push || (count_q < DEPTH));
      assert (!pop || (count_q != 0));

      // Flags and count follow the contents
      assert (fifo_in_ready == (count_q < DEPTH));
      assert (fifo_out_valid == (count_q != 0));
      assert (fifo_count == count_q);

      // Order
      assert (!tag_valid_q || (ahead_q < count_q));
      assert (!(tag_valid_q && (ahead_q == 0)) || (fifo_out_data == tag_data_q));
    end
  end

endmodule
