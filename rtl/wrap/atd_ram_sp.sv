module atd_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

`ifdef ATD_ASAP7_MACROS

  // no asap7 macro is mapped yet, so stop the build instead of falling back to flops
  $fatal(1, "atd_ram_sp: ATD_ASAP7_MACROS is defined but no macro mapping exists");

`else

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

`endif

endmodule
