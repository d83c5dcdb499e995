module fakeregfile_32x46 (
    input wclk,
    input wen_in,
    input [4:0] waddr_in,
    input [45:0] wdata_in,
    input [45:0] wmask_in,
    input rclk,
    input ren_in,
    input [4:0] raddr_in,
    output reg [45:0] rdata_out
);

  reg [45:0] mem[0:31];

`ifdef ATD_MACRO_RANDOM_INIT
  // simulation only, with +atd_macro_seed=N every word starts random as at power-up, from N
  // mixed with a hash of the instance path so that each instance draws its own words
  integer seed;
  integer index;
  integer position;
  reg [8*512-1:0] path;
  reg [31:0] draw;

  initial begin
    if ($value$plusargs("atd_macro_seed=%d", seed)) begin
      $sformat(path, "%m");
      for (index = 0; index < 512; index = index + 1) begin
        seed = seed * 31 + {24'd0, path[8*index+:8]};
      end
      for (index = 0; index <= 31; index = index + 1) begin
        for (position = 0; position <= 45; position = position + 1) begin
          if (position[4:0] == 5'd0) begin
            draw = $random(seed);
          end
          mem[index][position] = draw[position[4:0]];
        end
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
      rdata_out <= {46{1'bx}};
    end
  end

endmodule
