`include "atd_assert.svh"

module atd_chan_mem
  import atd_pkg::*;
#(
    parameter int unsigned NumEngines = 8,
    parameter int unsigned WindowLen = 32,
    parameter int unsigned LlrWidth = 8,
    // the parameter narrows the package limit of the same name
    // verilator lint_off VARHIDDEN
    parameter int unsigned MaxBlockLen = 16384,
    // verilator lint_on VARHIDDEN
    parameter int unsigned GroupSteps = 8,
    localparam int unsigned SegMax =
        WindowLen * ((MaxBlockLen + NumEngines * WindowLen - 1) / (NumEngines * WindowLen)),
    localparam int unsigned WordWidth = $clog2(SegMax / GroupSteps)
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic       [           1:0]                             loading_i,
    input  logic                                                    wr_en_i,
    input  logic                                                    wr_buf_i,
    input  bank_t                                                   wr_bank_i,
    input  logic       [ WordWidth-1:0]                             wr_word_i,
    input  logic       [GroupSteps-1:0][         2:0][LlrWidth-1:0] wr_data_i,
    input  logic                                                    tail_clear_i,
    input  logic                                                    tail_wr_i,
    input  logic                                                    tail_buf_i,
    input  logic       [  TailLlrs-1:0][LlrWidth-1:0]               tail_data_i,
    input  logic                                                    chan_buf_i,
    input  logic       [NumEngines-1:0]                             chan_rd_en_i,
    input  offset_t                                                 chan_rd_addr_i[NumEngines],
    output chan_step_t                                              chan_rd_data_o[NumEngines],
    output tail_llrs_t                                              tail_o
);

  localparam int unsigned BankWords = SegMax / GroupSteps;
  localparam int unsigned StepWidth = 3 * LlrWidth;
  localparam int unsigned WordBits = GroupSteps * StepWidth;
  localparam int unsigned LaneWidth = $clog2(GroupSteps);

  typedef logic [GroupSteps-1:0][2:0][LlrWidth-1:0] chan_word_t;

  function automatic llr_t widen(input logic [LlrWidth-1:0] value);
    widen = llr_t'($signed(value));
  endfunction

  logic [LlrWidth-1:0] tail_q[2][TailLlrs];

  for (genvar p = 0; p < NumEngines; p++) begin : gen_bank
    logic rd_valid_q;
    logic rd_buf_q;
    logic [LaneWidth-1:0] rd_lane_q;
    chan_step_t rd_data_q;
    chan_word_t rdata[2];
    chan_word_t word;

    // one writer while loading, the engine of this bank otherwise
    for (genvar b = 0; b < 2; b++) begin : gen_buf
      logic wr_sel;
      logic rd_sel;
      logic [WordWidth-1:0] rd_word;

      assign wr_sel  = wr_en_i && (wr_buf_i == 1'(b)) && (wr_bank_i == bank_t'(p));
      assign rd_sel  = chan_rd_en_i[p] && (chan_buf_i == 1'(b));
      assign rd_word = WordWidth'(chan_rd_addr_i[p] >> LaneWidth);

      atd_ram_sp #(
          .Depth(BankWords),
          .Width(WordBits)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (loading_i[b] ? wr_sel : rd_sel),
          .we_i   (loading_i[b]),
          .addr_i (loading_i[b] ? wr_word_i : rd_word),
          .wdata_i(wr_data_i),
          .rdata_o(rdata[b])
      );

      `ATD_ASSERT(NoReadWhileLoading, rd_sel |-> !loading_i[b], clk_i, rst_ni)
      `ATD_ASSERT(WriteOnlyWhileLoading, wr_sel |-> loading_i[b], clk_i, rst_ni)
    end

    // step select and sign extension
    assign word = rdata[rd_buf_q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_valid_q <= 1'b0;
        rd_buf_q   <= 1'b0;
        rd_lane_q  <= '0;
        rd_data_q  <= '0;
      end else begin
        rd_valid_q <= chan_rd_en_i[p];
        if (chan_rd_en_i[p]) begin
          rd_buf_q  <= chan_buf_i;
          rd_lane_q <= chan_rd_addr_i[p][LaneWidth-1:0];
        end
        if (rd_valid_q) begin
          rd_data_q.x  <= widen(word[rd_lane_q][0]);
          rd_data_q.z1 <= widen(word[rd_lane_q][1]);
          rd_data_q.z2 <= widen(word[rd_lane_q][2]);
        end
      end
    end

    assign chan_rd_data_o[p] = rd_data_q;

    `ATD_ASSERT(ReadInBank, chan_rd_en_i[p] |-> 32'(chan_rd_addr_i[p]) < SegMax, clk_i, rst_ni)
  end

  // tail llrs per buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < 2; b++) begin
        for (int unsigned i = 0; i < TailLlrs; i++) begin
          tail_q[b][i] <= '0;
        end
      end
    end else if (tail_clear_i || tail_wr_i) begin
      for (int unsigned i = 0; i < TailLlrs; i++) begin
        tail_q[tail_buf_i][i] <= tail_wr_i ? tail_data_i[i] : '0;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < TailLlrs; i++) begin
      tail_o[i] = widen(tail_q[chan_buf_i][i]);
    end
  end

  `ATD_ASSERT(TailOneCommand, !(tail_clear_i && tail_wr_i), clk_i, rst_ni)

endmodule
