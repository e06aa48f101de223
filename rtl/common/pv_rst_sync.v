// Reset synchronizer: asynchronous assertion, synchronized release
module pv_rst_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg rst_meta_q;
  reg rst_out_q;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      rst_meta_q <= 1'b0;
      rst_out_q  <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_out_q  <= rst_meta_q;
    end
  end

  assign rst_out_n = rst_out_q;

endmodule
