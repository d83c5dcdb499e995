`include "atd_assert.svh"

module atd_seg_calc
  import atd_pkg::*;
#(
    parameter int unsigned NumEngines = 8,
    parameter int unsigned WindowLen  = 32
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  block_len_t                    block_len_i,
    output logic                          busy_o,
    output logic                          done_o,
    output block_len_t                    seg_len_o,
    output logic       [EngineIdxWidth:0] num_active_o
);

  localparam int unsigned Divisor = NumEngines * WindowLen;
  localparam int unsigned QuotWidth = BlockLenWidth;
  localparam int unsigned BitIdxWidth = $clog2(QuotWidth);

  typedef enum logic [1:0] {
    StIdle,
    StDivide,
    StScale,
    StCount
  } state_e;

  state_e state_d, state_q;
  logic [BitIdxWidth-1:0] bit_idx_d, bit_idx_q;
  logic [BlockLenWidth+QuotWidth-1:0] rem_d, rem_q;
  logic [QuotWidth-1:0] quot_d, quot_q;
  block_len_t len_d, len_q;
  block_len_t seg_len_d, seg_len_q;
  logic [EngineIdxWidth:0] num_active_d, num_active_q;
  logic done_d, done_q;

  logic [BlockLenWidth+QuotWidth-1:0] shifted_divisor;
  logic [QuotWidth-1:0] quot_ceil;
  logic [QuotWidth-1:0] seg_product;
  logic [NumEngines-1:0] engine_active;

  // compare-and-subtract, one quotient bit per cycle
  assign shifted_divisor = (BlockLenWidth + QuotWidth)'(Divisor) << bit_idx_q;
  assign quot_ceil = quot_q + QuotWidth'(rem_q != '0);
  assign seg_product = quot_ceil * QuotWidth'(WindowLen);

  // engine p is active when p * S < K
  always_comb begin
    for (int unsigned p = 0; p < NumEngines; p++) begin
      engine_active[p] = ((BlockLenWidth + EngineIdxWidth + 1)'(p) * seg_len_q) <
                         (BlockLenWidth + EngineIdxWidth + 1)'(len_q);
    end
  end

  always_comb begin
    state_d = state_q;
    bit_idx_d = bit_idx_q;
    rem_d = rem_q;
    quot_d = quot_q;
    len_d = len_q;
    seg_len_d = seg_len_q;
    num_active_d = num_active_q;
    done_d = 1'b0;
    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StDivide;
          bit_idx_d = BitIdxWidth'(QuotWidth - 1);
          rem_d = (BlockLenWidth + QuotWidth)'(block_len_i);
          quot_d = '0;
          len_d = block_len_i;
        end
      end
      StDivide: begin
        if (rem_q >= shifted_divisor) begin
          rem_d  = rem_q - shifted_divisor;
          quot_d = quot_q | (QuotWidth'(1) << bit_idx_q);
        end
        if (bit_idx_q == '0) begin
          state_d = StScale;
        end else begin
          bit_idx_d = bit_idx_q - 1'b1;
        end
      end
      StScale: begin
        seg_len_d = block_len_t'(seg_product);
        state_d   = StCount;
      end
      StCount: begin
        num_active_d = '0;
        for (int unsigned p = 0; p < NumEngines; p++) begin
          num_active_d = num_active_d + (EngineIdxWidth + 1)'(engine_active[p]);
        end
        done_d  = 1'b1;
        state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      bit_idx_q <= '0;
      rem_q <= '0;
      quot_q <= '0;
      len_q <= '0;
      seg_len_q <= '0;
      num_active_q <= '0;
      done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      bit_idx_q <= bit_idx_d;
      rem_q <= rem_d;
      quot_q <= quot_d;
      len_q <= len_d;
      seg_len_q <= seg_len_d;
      num_active_q <= num_active_d;
      done_q <= done_d;
    end
  end

  assign busy_o = (state_q != StIdle) || start_i;
  assign done_o = done_q;
  assign seg_len_o = seg_len_q;
  assign num_active_o = num_active_q;

  `ATD_ASSERT(StartWhenIdle, start_i |-> state_q == StIdle, clk_i, rst_ni)
  `ATD_ASSERT(ActiveInRange,
              done_q |-> (num_active_q >= 1) && (num_active_q <= (EngineIdxWidth + 1)'(NumEngines)),
              clk_i, rst_ni)
  `ATD_ASSERT(
      SegmentCoversBlock,
      done_q |-> ((BlockLenWidth + EngineIdxWidth + 1)'(num_active_q) * seg_len_q) >= (BlockLenWidth + EngineIdxWidth + 1)'(len_q),
      clk_i, rst_ni)

endmodule
