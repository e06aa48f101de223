// One-read one-write RAM with bit write mask and registered read data
module pv_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output wire [ WIDTH-1:0] ram_rd_data,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire [ WIDTH-1:0] ram_wr_mask
);

  // A read of the address written in the same cycle returns the old contents.
`ifdef PV_ASAP7_MACROS
  generate
    if (DEPTH == 128 && WIDTH == 64) begin : g_rf128
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (ram_rd_en),
          .raddr_in (ram_rd_addr),
          .rdata_out(ram_rd_data),
          .wclk     (clk),
          .wen_in   (ram_wr_en),
          .waddr_in (ram_wr_addr),
          .wdata_in (ram_wr_data),
          .wmask_in (ram_wr_mask)
      );
    end else if (DEPTH <= 64 && WIDTH == 64) begin : g_rf64
      // A shallower RAM uses the lowest rows, with the upper address bits tied low.
      wire [ADDR_W+5:0] macro_rd_addr = {6'd0, ram_rd_addr};
      wire [ADDR_W+5:0] macro_wr_addr = {6'd0, ram_wr_addr};

      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (ram_rd_en),
          .raddr_in (macro_rd_addr[5:0]),
          .rdata_out(ram_rd_data),
          .wclk     (clk),
          .wen_in   (ram_wr_en),
          .waddr_in (macro_wr_addr[5:0]),
          .wdata_in (ram_wr_data),
          .wmask_in (ram_wr_mask)
      );
    end else begin : g_flops
      pv_ram_flops #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_flops (
          .clk        (clk),
          .ram_rd_en  (ram_rd_en),
          .ram_rd_addr(ram_rd_addr),
          .ram_rd_data(ram_rd_data),
          .ram_wr_en  (ram_wr_en),
          .ram_wr_addr(ram_wr_addr),
          .ram_wr_data(ram_wr_data),
          .ram_wr_mask(ram_wr_mask)
      );
    end
  endgenerate
`else
  pv_ram_flops #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_flops (
      .clk        (clk),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .ram_wr_mask(ram_wr_mask)
  );
`endif

endmodule
