// Reset synchronizer: asynchronous assertion, synchronized release
module pv_rst_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg [1:0] rst_stage_q;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      rst_stage_q <= 2'b00;
    end else begin
      rst_stage_q <= {rst_stage_q[0], 1'b1};
    end
  end

  assign rst_out_n = rst_stage_q[1];

endmodule
