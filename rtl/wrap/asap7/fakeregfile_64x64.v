module fakeregfile_64x64 (
    input wclk,
    input wen_in,
    input [5:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in,
    input rclk,
    input ren_in,
    input [5:0] raddr_in,
    output reg [63:0] rdata_out
);

  reg [63:0] mem[0:63];

`ifdef ATD_MACRO_RANDOM_INIT
  // simulation only, with +atd_macro_seed=N every word starts random as at power-up, from N
  // mixed with a hash of the instance path so that each instance draws its own words
  integer seed;
  integer index;
  integer part;
  reg [8*512-1:0] path;
  reg [95:0] fill;

  initial begin
    if ($value$plusargs("atd_macro_seed=%d", seed)) begin
      $sformat(path, "%m");
      for (index = 0; index < 512; index = index + 1) begin
        seed = seed * 31 + path[8*index+:8];
      end
      for (index = 0; index <= 63; index = index + 1) begin
        for (part = 0; part <= 63; part = part + 32) begin
          fill[part+:32] = $random(seed);
        end
        mem[index] = fill[63:0];
      end
    end
  end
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
