module fakeram7_64x256 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [255:0] wd_in,
    output reg [255:0] rd_out
);

  reg [255:0] mem[0:63];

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
      for (index = 0; index <= 63; index = index + 1) begin
        for (position = 0; position <= 255; position = position + 1) begin
          if (position[4:0] == 5'd0) begin
            draw = $random(seed);
          end
          mem[index][position] = draw[position[4:0]];
        end
      end
    end
  end
`endif

  // rd_out is only defined in the cycle after a read, and x is driven otherwise so that a
  // design relying on it fails in simulation
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {256{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {256{1'bx}};
    end
  end

endmodule
