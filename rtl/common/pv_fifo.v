// Flop FIFO with valid/ready on both sides
module pv_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter PTR_W = 2    // clog2(DEPTH), at least 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             fifo_in_valid,
    output wire             fifo_in_ready,
    input  wire [WIDTH-1:0] fifo_in_data,
    output wire             fifo_out_valid,
    input  wire             fifo_out_ready,
    output wire [WIDTH-1:0] fifo_out_data,
    output wire [PTR_W:0]   fifo_count
);

  reg [WIDTH-1:0] fifo_mem_q[0:DEPTH-1];
  reg [PTR_W-1:0] fifo_rd_ptr_q;
  reg [PTR_W-1:0] fifo_wr_ptr_q;
  reg [PTR_W:0]   fifo_count_q;

  wire fifo_push = fifo_in_valid & fifo_in_ready;
  wire fifo_pop  = fifo_out_valid & fifo_out_ready;

  assign fifo_in_ready  = (fifo_count_q != DEPTH[PTR_W:0]);
  assign fifo_out_valid = (fifo_count_q != {(PTR_W + 1) {1'b0}});
  assign fifo_out_data  = fifo_mem_q[fifo_rd_ptr_q];
  assign fifo_count     = fifo_count_q;

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_ptr_q <= {PTR_W{1'b0}};
      fifo_wr_ptr_q <= {PTR_W{1'b0}};
      fifo_count_q  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_q <= (fifo_wr_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : fifo_wr_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= (fifo_rd_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : fifo_rd_ptr_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + {{PTR_W{1'b0}}, fifo_push} - {{PTR_W{1'b0}}, fifo_pop};
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem_q[fifo_wr_ptr_q] <= fifo_in_data;
    end
  end

endmodule
