// simulation only, with +atd_macro_seed=N every word starts random as at power-up, from N
// mixed with a hash of the instance path so that each instance draws its own words. The
// including model gives its last word and bit in LastWord and LastBit.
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
    for (index = 0; index <= LastWord; index = index + 1) begin
      for (position = 0; position <= LastBit; position = position + 1) begin
        if (position[4:0] == 5'd0) begin
          draw = $random(seed);
        end
        mem[index][position] = draw[position[4:0]];
      end
    end
  end
end
