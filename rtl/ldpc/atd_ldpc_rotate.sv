module atd_ldpc_rotate
  import atd_ldpc_pkg::*;
#(
    parameter int unsigned Lanes = 96,
    parameter int unsigned Width = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // shift, a cycle ahead of the word it applies to
    input logic                   shift_valid_i,
    input logic   [LiftWidth-1:0] lift_i,
    input shift_t                 shift_i,

    input  logic [Lanes-1:0][Width-1:0] data_i,
    output logic [Lanes-1:0][Width-1:0] data_o
);

  `include "atd_assert.svh"

  localparam int unsigned ShiftBits = $clog2(Lanes);
  localparam int unsigned LowBits = (ShiftBits + 1) / 2;
  localparam int unsigned HighBits = ShiftBits - LowBits;

  typedef logic [Lanes-1:0][Width-1:0] word_t;
  typedef logic [ShiftBits-1:0] amount_t;

  // shift amounts, registered ahead of the data
  logic [LiftWidth-1:0] wrap;
  amount_t down_q;
  amount_t up_q;
  logic [LiftWidth-1:0] wrap_q;
  logic [LiftWidth-1:0] lift_q;

  // first stage
  word_t down_low;
  word_t up_low;
  word_t down_low_q;
  word_t up_low_q;
  logic [HighBits-1:0] down_high_q;
  logic [HighBits-1:0] up_high_q;
  logic [Lanes-1:0] take_down;
  logic [Lanes-1:0] take_up;
  logic [Lanes-1:0] take_down_q;
  logic [Lanes-1:0] take_up_q;

  // second stage
  word_t down_full;
  word_t up_full;
  word_t merged;

  // out[r] = in[r + s] below lane Z - s, and in[r + s - Z] from there up to lane Z
  assign wrap = lift_i - LiftWidth'(shift_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= '0;
      up_q   <= '0;
      wrap_q <= '0;
      lift_q <= '0;
    end else begin
      down_q <= amount_t'(shift_i);
      up_q   <= amount_t'(wrap);
      wrap_q <= wrap;
      lift_q <= lift_i;
    end
  end

  // low shift bits and lane selects
  always_comb begin
    down_low = data_i;
    up_low   = data_i;
    for (int unsigned b = 0; b < LowBits; b++) begin
      if (down_q[b]) begin
        down_low = down_low >> (Width * (1 << b));
      end
      if (up_q[b]) begin
        up_low = up_low << (Width * (1 << b));
      end
    end
  end

  for (genvar r = 0; r < Lanes; r++) begin : gen_select
    assign take_down[r] = LiftWidth'(r) < wrap_q;
    assign take_up[r]   = LiftWidth'(r) >= wrap_q && LiftWidth'(r) < lift_q;
  end

  always_ff @(posedge clk_i) begin
    down_low_q <= down_low;
    up_low_q   <= up_low;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_high_q <= '0;
      up_high_q   <= '0;
      take_down_q <= '0;
      take_up_q   <= '0;
    end else begin
      down_high_q <= down_q[ShiftBits-1:LowBits];
      up_high_q   <= up_q[ShiftBits-1:LowBits];
      take_down_q <= take_down;
      take_up_q   <= take_up;
    end
  end

  // high shift bits and merge
  always_comb begin
    down_full = down_low_q;
    up_full   = up_low_q;
    for (int unsigned b = 0; b < HighBits; b++) begin
      if (down_high_q[b]) begin
        down_full = down_full >> (Width * (1 << (LowBits + b)));
      end
      if (up_high_q[b]) begin
        up_full = up_full << (Width * (1 << (LowBits + b)));
      end
    end
    for (int unsigned r = 0; r < Lanes; r++) begin
      merged[r] = ({Width{take_down_q[r]}} & down_full[r]) | ({Width{take_up_q[r]}} & up_full[r]);
    end
  end

  always_ff @(posedge clk_i) begin
    data_o <= merged;
  end

  // checks
`ifndef SYNTHESIS
  // rotation reference: shift and lift of the cycle before the word, compared at the output
  logic [2:0] check_valid_q;
  logic [LiftWidth-1:0] check_lift_q[3];
  shift_t check_shift_q[3];
  word_t check_word_q[2];
  word_t expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= '0;
    end else begin
      check_valid_q <= {check_valid_q[1:0], shift_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    check_lift_q[0]  <= lift_i;
    check_shift_q[0] <= shift_i;
    for (int unsigned s = 1; s < 3; s++) begin
      check_lift_q[s]  <= check_lift_q[s-1];
      check_shift_q[s] <= check_shift_q[s-1];
    end
    check_word_q[0] <= data_i;
    check_word_q[1] <= check_word_q[0];
  end

  always_comb begin
    for (int unsigned r = 0; r < Lanes; r++) begin
      int unsigned source;
      source = r + 32'(check_shift_q[2]);
      if (source >= 32'(check_lift_q[2])) begin
        source = source - 32'(check_lift_q[2]);
      end
      expected[r] = r < 32'(check_lift_q[2]) ? check_word_q[1][source] : '0;
    end
  end
`endif

  `ATD_ASSERT(RotatedWord, check_valid_q[2] |-> data_o == expected, clk_i, rst_ni)
  `ATD_ASSERT(LiftInRange, shift_valid_i |-> 32'(lift_i) >= MinLift && 32'(lift_i) <= Lanes, clk_i,
              rst_ni)
  `ATD_ASSERT(ShiftBelowLift, shift_valid_i |-> LiftWidth'(shift_i) < lift_i, clk_i, rst_ni)

  `ATD_COVER(ZeroShift, shift_valid_i && shift_i == '0, clk_i, rst_ni)
  `ATD_COVER(LastShift, shift_valid_i && LiftWidth'(shift_i) == lift_i - 1'b1, clk_i, rst_ni)
  `ATD_COVER(WrapBelowLanes, shift_valid_i && shift_i != '0 && 32'(lift_i) < Lanes, clk_i, rst_ni)

endmodule
