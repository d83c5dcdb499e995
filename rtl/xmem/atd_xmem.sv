module atd_xmem
  import atd_pkg::*;
#(
    parameter int unsigned NumEngines  = 8,
    parameter int unsigned WindowLen   = 32,
    // the build limit shadows the package limit of the same name on purpose
    // verilator lint_off VARHIDDEN
    parameter int unsigned MaxBlockLen = 16384
    // verilator lint_on VARHIDDEN
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  decoder_e                    decoder_i,
    input  logic                        half_start_i,
    input  logic                        half_abort_i,
    input  logic       [NumEngines-1:0] rd_req_valid_i,
    output logic       [NumEngines-1:0] rd_req_ready_o,
    input  mem_addr_t                   rd_req_addr_i [NumEngines],
    input  rd_tag_t                     rd_req_tag_i  [NumEngines],
    output logic       [NumEngines-1:0] rd_rsp_valid_o,
    output rd_tag_t                     rd_rsp_tag_o  [NumEngines],
    output ext_word_t                   rd_rsp_data_o [NumEngines],
    input  logic       [NumEngines-1:0] wr_req_valid_i,
    output logic       [NumEngines-1:0] wr_req_ready_o,
    input  mem_addr_t                   wr_req_addr_i [NumEngines],
    input  ext_word_t                   wr_req_data_i [NumEngines],
    output block_len_t                  commit_count_o,
    output logic                        idle_o
);

  localparam int unsigned P = NumEngines;
  localparam int unsigned SegMax = WindowLen * ((MaxBlockLen + P * WindowLen - 1) / (P * WindowLen));
  localparam int unsigned BankDepth = SegMax < MaxBlockLen ? SegMax : MaxBlockLen;
  localparam int unsigned AddrWidth = $clog2(BankDepth);

  // Four entries per request queue keep random interleaved traffic near 90 % of the bank
  // rate on a full-length block. The own-bank response queue covers the four-cycle credit
  // loop, so natural order streams at one read per cycle, and two entries suffice for the
  // other pairs.
  localparam int unsigned RdReqDepth = 4;
  localparam int unsigned RdRspDepth = 2;
  localparam int unsigned RdRspDepthOwn = 4;
  localparam int unsigned WrReqDepth = 4;

  logic [P-1:0] rd_en;
  logic [AddrWidth-1:0] rd_addr[P];
  ext_word_t rd_data[P];
  logic [P-1:0] wr_en;
  logic [AddrWidth-1:0] wr_addr[P];
  ext_word_t wr_data[P];
  logic rd_idle;
  logic wr_idle;

  atd_xmem_rd_net #(
      .NumEngines (NumEngines),
      .BankDepth  (BankDepth),
      .ReqDepth   (RdReqDepth),
      .RspDepth   (RdRspDepth),
      .RspDepthOwn(RdRspDepthOwn)
  ) u_rd_net (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .abort_i    (half_abort_i),
      .req_valid_i(rd_req_valid_i),
      .req_ready_o(rd_req_ready_o),
      .req_addr_i (rd_req_addr_i),
      .req_tag_i  (rd_req_tag_i),
      .rsp_valid_o(rd_rsp_valid_o),
      .rsp_tag_o  (rd_rsp_tag_o),
      .rsp_data_o (rd_rsp_data_o),
      .bank_en_o  (rd_en),
      .bank_addr_o(rd_addr),
      .bank_data_i(rd_data),
      .idle_o     (rd_idle)
  );

  atd_xmem_wr_net #(
      .NumEngines(NumEngines),
      .BankDepth (BankDepth),
      .ReqDepth  (WrReqDepth)
  ) u_wr_net (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (half_start_i),
      .abort_i       (half_abort_i),
      .req_valid_i   (wr_req_valid_i),
      .req_ready_o   (wr_req_ready_o),
      .req_addr_i    (wr_req_addr_i),
      .req_data_i    (wr_req_data_i),
      .bank_en_o     (wr_en),
      .bank_addr_o   (wr_addr),
      .bank_data_o   (wr_data),
      .commit_count_o(commit_count_o),
      .idle_o        (wr_idle)
  );

  for (genvar b = 0; b < P; b++) begin : gen_bank
    atd_xmem_bank #(
        .BankDepth(BankDepth)
    ) u_bank (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .decoder_i(decoder_i),
        .rd_en_i  (rd_en[b]),
        .rd_addr_i(rd_addr[b]),
        .rd_data_o(rd_data[b]),
        .wr_en_i  (wr_en[b]),
        .wr_addr_i(wr_addr[b]),
        .wr_data_i(wr_data[b])
    );
  end

  assign idle_o = rd_idle && wr_idle;

endmodule
