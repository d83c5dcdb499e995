module atd_ilv
  import atd_pkg::*;
#(
    parameter int unsigned NumEngines  = 8,
    parameter int unsigned WindowLen   = 32,
    // the build limit shadows the package limit of the same name on purpose
    // verilator lint_off VARHIDDEN
    parameter int unsigned MaxBlockLen = 16384
    // verilator lint_on VARHIDDEN
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         tbl_req_valid_i,
    output logic                         tbl_req_ready_o,
    input  tbl_req_t                     tbl_req_i,
    output tbl_status_t                  tbl_status_o,
    output block_len_t                   tbl_len_o      [         2],
    output logic                         tbl_done_o,
    input  logic                         table_sel_i,
    input  decoder_e                     decoder_i,
    input  logic        [NumEngines-1:0] addr_req_i,
    input  offset_t                      addr_idx_i     [NumEngines],
    output mem_addr_t                    addr_o         [NumEngines]
);

  `include "atd_assert.svh"

  localparam int unsigned P = NumEngines;
  localparam int unsigned SegMax = WindowLen * ((MaxBlockLen + P * WindowLen - 1) / (P * WindowLen));
  localparam int unsigned BankDepth = SegMax < MaxBlockLen ? SegMax : MaxBlockLen;
  localparam int unsigned EngineSelWidth = P > 1 ? $clog2(P) : 1;
  localparam int unsigned AddrWidth = $clog2(BankDepth);
  localparam int unsigned EntryWidth = EngineSelWidth + AddrWidth;

  logic wr_en;
  logic wr_table;
  logic [EngineSelWidth-1:0] wr_bank;
  logic [AddrWidth-1:0] wr_addr;
  logic [EntryWidth-1:0] wr_data;
  logic [EntryWidth-1:0] table_rdata[2][P];

  logic [P-1:0] lookup_q;
  logic [P-1:0] lookup_table_q;
  offset_t lookup_idx_q[P];
  mem_addr_t addr_q[P];

  // loading and validation
  atd_ilv_load #(
      .NumEngines (NumEngines),
      .WindowLen  (WindowLen),
      .MaxTableLen(MaxBlockLen),
      .BankDepth  (BankDepth)
  ) u_load (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(tbl_req_valid_i),
      .req_ready_o(tbl_req_ready_o),
      .req_i      (tbl_req_i),
      .status_o   (tbl_status_o),
      .len_o      (tbl_len_o),
      .done_o     (tbl_done_o),
      .wr_en_o    (wr_en),
      .wr_table_o (wr_table),
      .wr_bank_o  (wr_bank),
      .wr_addr_o  (wr_addr),
      .wr_data_o  (wr_data)
  );

  // table banks, one per table and engine
  for (genvar t = 0; t < 2; t++) begin : gen_table
    for (genvar p = 0; p < P; p++) begin : gen_bank
      logic rd_en;
      logic wr_hit;

      assign rd_en  = addr_req_i[p] && (decoder_i == DecD2) && (table_sel_i == 1'(t));
      assign wr_hit = wr_en && (wr_table == 1'(t)) && (wr_bank == EngineSelWidth'(p));

      atd_ram_sp #(
          .Depth(BankDepth),
          .Width(EntryWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (wr_hit || rd_en),
          .we_i   (wr_hit),
          .addr_i (wr_hit ? wr_addr : addr_idx_i[p][AddrWidth-1:0]),
          .wdata_i(wr_data),
          .rdata_o(table_rdata[t][p])
      );

      // a locked table is never reloaded, so a load never meets a lookup
      `ATD_ASSERT(NoLoadDuringLookup, !(wr_hit && rd_en), clk_i, rst_ni)
    end
  end

  // address generation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= '0;
      lookup_table_q <= '0;
      for (int unsigned p = 0; p < P; p++) begin
        lookup_idx_q[p] <= '0;
        addr_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        lookup_q[p] <= addr_req_i[p] && (decoder_i == DecD2);
        lookup_table_q[p] <= table_sel_i;
        lookup_idx_q[p] <= addr_idx_i[p];
        if (lookup_q[p]) begin
          addr_q[p].bank   <= bank_t'(table_rdata[lookup_table_q[p]][p][EntryWidth-1:AddrWidth]);
          addr_q[p].offset <= offset_t'(table_rdata[lookup_table_q[p]][p][AddrWidth-1:0]);
        end else begin
          addr_q[p].bank   <= bank_t'(p);
          addr_q[p].offset <= lookup_idx_q[p];
        end
      end
    end
  end

  assign addr_o = addr_q;

  // checks
  for (genvar p = 0; p < P; p++) begin : gen_checks
    `ATD_ASSERT(LookupIndexInBank,
                addr_req_i[p] && (decoder_i == DecD2) |-> 32'(addr_idx_i[p]) < BankDepth, clk_i,
                rst_ni)
  end

endmodule
