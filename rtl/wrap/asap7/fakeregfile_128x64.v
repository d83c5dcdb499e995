module fakeregfile_128x64 (
    input wclk,
    input wen_in,
    input [6:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in,
    input rclk,
    input ren_in,
    input [6:0] raddr_in,
    output reg [63:0] rdata_out
);

  reg [63:0] mem[0:127];

`ifdef ATD_MACRO_RANDOM_INIT
  localparam integer LastWord = 127;
  localparam integer LastBit = 63;
  `include "atd_macro_init.vh"
`endif

  // a set mask bit writes its data bit
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // a read of the address written on the same edge returns the old word, and rdata_out is x
  // after a cycle without a read
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
