// Handshake, count and order checks, bound into every pv_fifo
module pv_fifo_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire fifo_in_valid,
    input wire fifo_in_ready,
    input wire [WIDTH-1:0] fifo_in_data,
    input wire fifo_out_valid,
    input wire fifo_out_ready,
    input wire [WIDTH-1:0] fifo_out_data,
    input wire [PTR_W:0] fifo_count
);

  // Checks start at the first reset, because the state before it is random.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // SHADOW CONTENTS
  logic [WIDTH-1:0] shadow_q[DEPTH];
  int shadow_head_q;
  int shadow_count_q;
  logic push;
  logic pop;

  assign push = fifo_in_valid && fifo_in_ready;
  assign pop  = fifo_out_valid && fifo_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q  <= 0;
      shadow_count_q <= 0;
    end else begin
      if (push && (shadow_count_q < DEPTH)) begin
        shadow_q[(shadow_head_q+shadow_count_q)%DEPTH] <= fifo_in_data;
      end
      if (pop && (shadow_count_q > 0)) begin
        shadow_head_q <= (shadow_head_q + 1) % DEPTH;
      end
      shadow_count_q <= shadow_count_q + int'(push) - int'(pop);
    end
  end

  // PRODUCER AND CONSUMER
  // Several producers ignore fifo_in_ready, so a line offered to a full FIFO would be lost.
  a_no_push_full :
  assert property (fifo_in_valid |-> shadow_count_q < DEPTH);
  a_no_pop_empty :
  assert property (pop |-> shadow_count_q > 0);

  // FLAGS, COUNT AND ORDER
  a_ready :
  assert property (fifo_in_ready == (shadow_count_q < DEPTH));
  a_valid :
  assert property (fifo_out_valid == (shadow_count_q > 0));
  a_count :
  assert property (int'(fifo_count) == shadow_count_q);
  a_order :
  assert property (fifo_out_valid && (shadow_count_q > 0) |-> fifo_out_data == shadow_q[shadow_head_q]);

endmodule

bind pv_fifo pv_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_fifo_chk (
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
