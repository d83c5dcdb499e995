module fakeram7_64x25 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [24:0] wd_in,
    output reg [24:0] rd_out
);

  reg [24:0] mem[0:63];

`ifdef ATD_MACRO_RANDOM_INIT
  localparam integer LastWord = 63;
  localparam integer LastBit = 24;
  `include "atd_macro_init.vh"
`endif

  // rd_out is only defined in the cycle after a read, and x is driven otherwise so that a
  // design relying on it fails in simulation
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {25{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {25{1'bx}};
    end
  end

endmodule
