`include "atd_assert.svh"

module atd_depuncture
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
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          start_i,
    input  logic                                                          clear_i,
    input  block_len_t                                                    block_len_i,
    input  logic                                                          terminated_i,
    input  logic       [PunctPeriodWidth-1:0]                             period_m1_i,
    input  logic       [  PunctMaskWidth-1:0]                             mask_i,
    input  block_len_t                                                    seg_len_i,
    input  logic                                                          beat_valid_i,
    output logic                                                          beat_ready_o,
    input  logic       [       AxisLanes-1:0][LlrWidth-1:0]               beat_i,
    output logic                                                          wr_en_o,
    output bank_t                                                         wr_bank_o,
    output logic       [       WordWidth-1:0]                             wr_word_o,
    output logic       [      GroupSteps-1:0][         2:0][LlrWidth-1:0] wr_data_o,
    output logic                                                          tail_wr_o,
    output logic       [        TailLlrs-1:0][LlrWidth-1:0]               tail_data_o,
    output logic                                                          done_o
);

  localparam int unsigned GroupIdxWidth = $clog2((MaxBlockLen + GroupSteps - 1) / GroupSteps);
  localparam int unsigned GroupShift = $clog2(GroupSteps);
  localparam int unsigned GroupLlrs = 3 * GroupSteps;
  localparam int unsigned SeqEntries = PunctMaxPeriod + GroupSteps;
  // one group of llrs and one beat fit in the window
  localparam int unsigned WinLen = GroupLlrs + AxisLanes;
  localparam int unsigned WinCountWidth = $clog2(WinLen + 1);
  localparam int unsigned NeedWidth = $clog2(GroupLlrs + 1);
  localparam int unsigned PosWidth = $clog2(GroupLlrs);

  typedef logic [LlrWidth-1:0] stored_llr_t;
  typedef logic [2:0] keep_t;
  typedef logic [PunctPeriodWidth-1:0] phase_t;

  // job setup
  keep_t [SeqEntries-1:0] seq_q;
  phase_t period_m1_q;
  phase_t stride_q;
  logic [GroupIdxWidth-1:0] last_group_q;
  logic [GroupShift-1:0] last_steps_q;
  logic terminated_q;
  logic [WordWidth:0] seg_words_q;
  logic active_q;

  keep_t [SeqEntries-1:0] seq_d;
  phase_t stride_d;

  // group generator
  logic gen_valid_q;
  logic gen_tail_q;
  logic [GroupIdxWidth-1:0] gen_group_q;
  phase_t gen_phase_q;

  // prefetched keep bits
  logic pre_valid_q;
  keep_t [GroupSteps-1:0] pre_keep_q;
  logic pre_tail_q;
  logic pre_final_q;

  // group in the window stage
  logic cur_valid_q;
  keep_t [GroupSteps-1:0] cur_keep_q;
  logic [GroupSteps-1:0][2:0][PosWidth-1:0] cur_pos_q;
  logic [NeedWidth-1:0] cur_need_q;
  logic cur_tail_q;
  logic cur_final_q;
  bank_t bank_q;
  logic [WordWidth-1:0] word_q;

  // llr window
  stored_llr_t [WinLen-1:0] win_q;
  logic [WinCountWidth-1:0] win_count_q;

  // write stage
  logic wr_en_q;
  bank_t wr_bank_q;
  logic [WordWidth-1:0] wr_word_q;
  logic [GroupSteps-1:0][2:0][LlrWidth-1:0] wr_data_q;
  logic tail_wr_q;
  stored_llr_t [TailLlrs-1:0] tail_data_q;
  logic done_q;

  keep_t [GroupSteps-1:0] gen_keep;
  logic gen_last_group;
  logic [GroupShift:0] gen_steps;
  phase_t gen_phase_next;
  logic [PunctPeriodWidth:0] phase_sum;
  logic [GroupSteps-1:0][2:0][PosWidth-1:0] pre_pos;
  logic [NeedWidth-1:0] pre_need;
  logic fire;
  logic cur_load;
  logic pre_load;
  logic [NeedWidth-1:0] shift;
  logic [WinCountWidth-1:0] remain;
  logic accept;
  stored_llr_t [WinLen-1:0] win_d;
  logic [GroupSteps-1:0][2:0][LlrWidth-1:0] group_data;

  // pattern unrolled to 24 entries and the phase step of one group, per period
  always_comb begin
    seq_d = '0;
    stride_d = '0;
    for (int unsigned period = 1; period <= PunctMaxPeriod; period++) begin
      if (32'(period_m1_i) == period - 1) begin
        for (int unsigned j = 0; j < SeqEntries; j++) begin
          seq_d[j] = mask_i[3*(j%period)+:3];
        end
        stride_d = phase_t'(GroupSteps % period);
      end
    end
  end

  // keep bits of the next group, cut at k
  assign gen_last_group = gen_group_q == last_group_q;
  assign gen_steps = (gen_last_group && last_steps_q != '0) ? {1'b0, last_steps_q} :
                     (GroupShift + 1)'(GroupSteps);

  always_comb begin
    for (int unsigned i = 0; i < GroupSteps; i++) begin
      gen_keep[i] = (i < 32'(gen_steps)) ? seq_q[32'(gen_phase_q)+i] : '0;
    end
  end

  assign phase_sum = {1'b0, gen_phase_q} + {1'b0, stride_q};
  assign gen_phase_next = (phase_sum > {1'b0, period_m1_q}) ?
                          phase_t'(phase_sum - {1'b0, period_m1_q} - 1'b1) : phase_t'(phase_sum);

  // window positions of the kept llrs
  always_comb begin
    logic [NeedWidth-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < GroupSteps; i++) begin
      for (int unsigned b = 0; b < 3; b++) begin
        pre_pos[i][b] = PosWidth'(count);
        count = count + NeedWidth'(pre_keep_q[i][b]);
      end
    end
    pre_need = pre_tail_q ? NeedWidth'(TailLlrs) : count;
  end

  // a group fires once the window holds its llrs
  assign fire = cur_valid_q && (win_count_q >= WinCountWidth'(cur_need_q));
  assign cur_load = !cur_valid_q || fire;
  assign pre_load = !pre_valid_q || cur_load;

  assign shift = fire ? cur_need_q : '0;
  assign remain = win_count_q - WinCountWidth'(shift);
  assign beat_ready_o = active_q && (remain <= WinCountWidth'(WinLen - AxisLanes));
  assign accept = beat_valid_i && beat_ready_o;

  always_comb begin
    for (int unsigned j = 0; j < WinLen; j++) begin
      win_d[j] = '0;
      if (j + 32'(shift) < WinLen) begin
        win_d[j] = win_q[j+32'(shift)];
      end
      if (accept && (j >= 32'(remain)) && (j < 32'(remain) + AxisLanes)) begin
        win_d[j] = beat_i[j-32'(remain)];
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < GroupSteps; i++) begin
      for (int unsigned b = 0; b < 3; b++) begin
        group_data[i][b] = cur_keep_q[i][b] ? win_q[cur_pos_q[i][b]] : '0;
      end
    end
  end

  // job setup and group sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
      period_m1_q <= '0;
      stride_q <= '0;
      last_group_q <= '0;
      last_steps_q <= '0;
      terminated_q <= 1'b0;
      seg_words_q <= '0;
      active_q <= 1'b0;
      gen_valid_q <= 1'b0;
      gen_tail_q <= 1'b0;
      gen_group_q <= '0;
      gen_phase_q <= '0;
      pre_valid_q <= 1'b0;
      pre_keep_q <= '0;
      pre_tail_q <= 1'b0;
      pre_final_q <= 1'b0;
      cur_valid_q <= 1'b0;
      cur_keep_q <= '0;
      cur_pos_q <= '0;
      cur_need_q <= '0;
      cur_tail_q <= 1'b0;
      cur_final_q <= 1'b0;
      bank_q <= '0;
      word_q <= '0;
      win_count_q <= '0;
    end else if (clear_i) begin
      active_q <= 1'b0;
      gen_valid_q <= 1'b0;
      pre_valid_q <= 1'b0;
      cur_valid_q <= 1'b0;
      win_count_q <= '0;
    end else if (start_i) begin
      seq_q <= seq_d;
      period_m1_q <= period_m1_i;
      stride_q <= stride_d;
      last_group_q <= GroupIdxWidth'((block_len_i - 1'b1) >> GroupShift);
      last_steps_q <= block_len_i[GroupShift-1:0];
      terminated_q <= terminated_i;
      seg_words_q <= (WordWidth + 1)'(seg_len_i >> GroupShift);
      active_q <= 1'b1;
      gen_valid_q <= 1'b1;
      gen_tail_q <= 1'b0;
      gen_group_q <= '0;
      gen_phase_q <= '0;
      pre_valid_q <= 1'b0;
      cur_valid_q <= 1'b0;
      bank_q <= '0;
      word_q <= '0;
      win_count_q <= '0;
    end else begin
      win_count_q <= remain + (accept ? WinCountWidth'(AxisLanes) : '0);

      if (pre_load) begin
        pre_valid_q <= gen_valid_q;
        pre_keep_q  <= gen_tail_q ? '0 : gen_keep;
        pre_tail_q  <= gen_tail_q;
        pre_final_q <= gen_tail_q || (gen_last_group && !terminated_q);
        if (gen_valid_q) begin
          if (gen_tail_q) begin
            gen_valid_q <= 1'b0;
          end else if (gen_last_group) begin
            gen_valid_q <= terminated_q;
            gen_tail_q  <= terminated_q;
          end else begin
            gen_group_q <= gen_group_q + 1'b1;
            gen_phase_q <= gen_phase_next;
          end
        end
      end

      if (cur_load) begin
        cur_valid_q <= pre_valid_q;
        cur_keep_q  <= pre_keep_q;
        cur_pos_q   <= pre_pos;
        cur_need_q  <= pre_need;
        cur_tail_q  <= pre_tail_q;
        cur_final_q <= pre_final_q;
      end

      if (fire && !cur_tail_q) begin
        if ({1'b0, word_q} == seg_words_q - 1'b1) begin
          word_q <= '0;
          bank_q <= bank_q + 1'b1;
        end else begin
          word_q <= word_q + 1'b1;
        end
      end

      if (fire && cur_final_q) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    win_q <= win_d;
  end

  // write stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= 1'b0;
      wr_bank_q <= '0;
      wr_word_q <= '0;
      wr_data_q <= '0;
      tail_wr_q <= 1'b0;
      tail_data_q <= '0;
      done_q <= 1'b0;
    end else begin
      wr_en_q <= fire && !cur_tail_q && !clear_i;
      tail_wr_q <= fire && cur_tail_q && !clear_i;
      done_q <= fire && cur_final_q && !clear_i;
      if (fire) begin
        wr_bank_q   <= bank_q;
        wr_word_q   <= word_q;
        wr_data_q   <= group_data;
        tail_data_q <= win_q[TailLlrs-1:0];
      end
    end
  end

  assign wr_en_o = wr_en_q;
  assign wr_bank_o = wr_bank_q;
  assign wr_word_o = wr_word_q;
  assign wr_data_o = wr_data_q;
  assign tail_wr_o = tail_wr_q;
  assign tail_data_o = tail_data_q;
  assign done_o = done_q;

  `ATD_ASSERT(WindowBounded, 32'(win_count_q) <= WinLen, clk_i, rst_ni)
  `ATD_ASSERT(NeedBounded, cur_valid_q |-> 32'(cur_need_q) <= GroupLlrs, clk_i, rst_ni)
  `ATD_ASSERT(BankInRange, wr_en_q |-> 32'(wr_bank_q) < NumEngines, clk_i, rst_ni)
  `ATD_ASSERT(WordInSegment, wr_en_q |-> {1'b0, wr_word_q} < seg_words_q, clk_i, rst_ni)
  `ATD_ASSERT(PhaseInPeriod, gen_valid_q |-> gen_phase_q <= period_m1_q, clk_i, rst_ni)
  `ATD_ASSERT(NoBeatWhenIdle, accept |-> active_q, clk_i, rst_ni)
  `ATD_ASSERT(SegmentWords, active_q |-> seg_words_q != '0, clk_i, rst_ni)

endmodule
