module atd_xmem_bank
  import atd_pkg::*;
#(
    parameter  int unsigned BankDepth = 2048,
    localparam int unsigned AddrWidth = $clog2(BankDepth)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  decoder_e                  decoder_i,
    input  logic                      rd_en_i,
    input  logic      [AddrWidth-1:0] rd_addr_i,
    output ext_word_t                 rd_data_o,
    input  logic                      wr_en_i,
    input  logic      [AddrWidth-1:0] wr_addr_i,
    input  ext_word_t                 wr_data_i
);

  logic natural_order;
  logic read_y_q;
  logic [ApriWidth-1:0] x_rdata;
  ext_word_t y_rdata;

  // d1 reads y and writes x, d2 reads x and writes y
  assign natural_order = decoder_i == DecD1;

  atd_ram_sp #(
      .Depth(BankDepth),
      .Width(ApriWidth)
  ) u_x (
      .clk_i  (clk_i),
      .en_i   (natural_order ? wr_en_i : rd_en_i),
      .we_i   (natural_order),
      .addr_i (natural_order ? wr_addr_i : rd_addr_i),
      .wdata_i(wr_data_i[ApriWidth-1:0]),
      .rdata_o(x_rdata)
  );

  atd_ram_sp #(
      .Depth(BankDepth),
      .Width(ApriWidth + 1)
  ) u_y (
      .clk_i  (clk_i),
      .en_i   (natural_order ? rd_en_i : wr_en_i),
      .we_i   (!natural_order),
      .addr_i (natural_order ? rd_addr_i : wr_addr_i),
      .wdata_i(wr_data_i),
      .rdata_o(y_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_y_q <= 1'b0;
    end else if (rd_en_i) begin
      read_y_q <= natural_order;
    end
  end

  assign rd_data_o = read_y_q ? y_rdata : {1'b0, x_rdata};

endmodule
