`include "atd_assert.svh"

module atd_in_len
  import atd_pkg::*;
#(
    // the parameter narrows the package limit of the same name
    // verilator lint_off VARHIDDEN
    parameter int unsigned MaxBlockLen = 16384,
    // verilator lint_on VARHIDDEN
    parameter int unsigned BeatWidth   = 12
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  block_len_t                        block_len_i,
    input  logic                              terminated_i,
    input  logic       [PunctPeriodWidth-1:0] period_m1_i,
    input  logic       [  PunctMaskWidth-1:0] mask_i,
    output logic                              done_o,
    output count_t                            llr_count_o,
    output logic       [       BeatWidth-1:0] last_beat_o,
    output logic       [                 4:0] last_lanes_o
);

  localparam int unsigned PeriodWidth = PunctPeriodWidth + 1;
  localparam int unsigned RemWidth = PeriodWidth + 1;
  localparam int unsigned BitIdxWidth = $clog2(BlockLenWidth);
  localparam int unsigned MaxLlrs = 3 * MaxBlockLen + TailLlrs;

  typedef enum logic [1:0] {
    StIdle,
    StSetup,
    StDivide,
    StFinish
  } state_e;

  state_e state_q;
  block_len_t len_q;
  logic terminated_q;
  logic [PunctPeriodWidth-1:0] period_m1_q;
  logic [PunctMaskWidth-1:0] mask_q;
  logic [BitIdxWidth-1:0] bit_idx_q;
  logic [RemWidth-1:0] rem_q;
  count_t period_kept_q;
  count_t product_q;
  count_t llr_count_q;
  logic done_q;

  logic [PeriodWidth-1:0] period;
  logic [RemWidth-1:0] rem_shifted;
  logic quot_bit;
  logic [PunctMaskWidth-1:0] period_bits;
  logic [PunctMaskWidth-1:0] prefix_bits;
  count_t period_kept;
  count_t prefix_kept;

  assign period = PeriodWidth'(period_m1_q) + 1'b1;

  // kept bits over a whole period and over the entries below the remainder
  always_comb begin
    period_kept = '0;
    prefix_kept = '0;
    for (int unsigned i = 0; i < PunctMaskWidth; i++) begin
      period_bits[i] = mask_q[i] && ((i / 3) <= 32'(period_m1_q));
      prefix_bits[i] = mask_q[i] && ((i / 3) < 32'(rem_q));
      period_kept = period_kept + count_t'(period_bits[i]);
      prefix_kept = prefix_kept + count_t'(prefix_bits[i]);
    end
  end

  // restoring division of K by T, one quotient bit per cycle, most significant first
  assign rem_shifted = {rem_q[RemWidth-2:0], len_q[bit_idx_q]};
  assign quot_bit = rem_shifted >= RemWidth'(period);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      len_q <= '0;
      terminated_q <= 1'b0;
      period_m1_q <= '0;
      mask_q <= '0;
      bit_idx_q <= '0;
      rem_q <= '0;
      period_kept_q <= '0;
      product_q <= '0;
      llr_count_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        state_q <= StSetup;
        len_q <= block_len_i;
        terminated_q <= terminated_i;
        period_m1_q <= period_m1_i;
        mask_q <= mask_i;
        bit_idx_q <= BitIdxWidth'(BlockLenWidth - 1);
        rem_q <= '0;
        product_q <= '0;
      end else begin
        unique case (state_q)
          StSetup: begin
            period_kept_q <= period_kept;
            state_q <= StDivide;
          end
          StDivide: begin
            rem_q <= quot_bit ? rem_shifted - RemWidth'(period) : rem_shifted;
            product_q <= (product_q << 1) + (quot_bit ? period_kept_q : count_t'(0));
            if (bit_idx_q == '0) begin
              state_q <= StFinish;
            end else begin
              bit_idx_q <= bit_idx_q - 1'b1;
            end
          end
          StFinish: begin
            llr_count_q <= product_q + prefix_kept + (terminated_q ? count_t'(TailLlrs) : count_t'(0));
            done_q <= 1'b1;
            state_q <= StIdle;
          end
          default: state_q <= StIdle;
        endcase
      end
    end
  end

  assign done_o = done_q;
  assign llr_count_o = llr_count_q;
  assign last_beat_o = BeatWidth'((llr_count_q - 1'b1) >> 4);
  assign last_lanes_o = 5'((llr_count_q - 1'b1) & count_t'(AxisLanes - 1)) + 5'd1;

  `ATD_ASSERT(RemainderBelowPeriod, state_q == StDivide |-> rem_q < RemWidth'(period), clk_i,
              rst_ni)
  `ATD_ASSERT(CountInRange, done_q |-> 32'(llr_count_q) <= MaxLlrs, clk_i, rst_ni)
  `ATD_ASSERT(CountNotZero, done_q |-> llr_count_q != '0, clk_i, rst_ni)

endmodule
