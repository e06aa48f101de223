// Behavioral RAM array, also the flop build of small arrays
module pv_ram_flops #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output reg  [ WIDTH-1:0] ram_rd_data,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire [ WIDTH-1:0] ram_wr_mask
);

  reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_wr_en) begin
      ram_mem_q[ram_wr_addr] <= (ram_mem_q[ram_wr_addr] & ~ram_wr_mask) | (ram_wr_data & ram_wr_mask);
    end
    if (ram_rd_en) begin
      ram_rd_data <= ram_mem_q[ram_rd_addr];
    end
  end

endmodule
