module atd_tail
  import atd_pkg::*;
  import atd_siso_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic                         terminated_i,
    input  decoder_e                     decoder_i,
    input  logic        [StateWidth-1:0] g0_taps_i,
    input  logic        [StateWidth-1:0] g1_taps_i,
    input  tail_llrs_t                   tail_i,
    output metric_vec_t                  beta_o,
    output logic                         ready_o
);

  `include "atd_assert.svh"

  localparam int unsigned TailSteps = 4;
  localparam int unsigned StepWidth = $clog2(TailSteps);

  logic busy_q;
  logic add_q;
  logic [StepWidth-1:0] step_q;
  metric_vec_t beta_d, beta_q;
  llr_t llr_b;
  llr_t llr_c;
  llr_t llr_b_q;
  llr_t llr_c_q;
  logic [$clog2(TailLlrs)-1:0] base;

  // llrs of the current tail step, encoder 2 tail in D2
  assign base  = {decoder_i == DecD2, step_q, 1'b0};
  assign llr_b = tail_i[base];
  assign llr_c = tail_i[base+1'b1];

  // The pair is registered ahead of the sums, to keep the tail input and the three adds out of
  // one cycle. The metrics are ready one cycle later.
  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      llr_b_q <= llr_b;
      llr_c_q <= llr_c;
    end
  end

  metric_vec_t gain;

  always_comb begin
    gain = '0;
    for (int unsigned s = 0; s < NumStates; s++) begin
      if (!tap_parity(g0_taps_i, StateWidth'(s))) begin
        gain[s] = gain[s] + metric_t'(llr_b_q);
      end
      if (!tap_parity(g1_taps_i, StateWidth'(s))) begin
        gain[s] = gain[s] + metric_t'(llr_c_q);
      end
    end
  end

  always_comb begin
    beta_d = beta_q;
    if (start_i) begin
      for (int unsigned s = 0; s < NumStates; s++) begin
        beta_d[s] = (s == 0 || !terminated_i) ? '0 : metric_t'(-StartPenalty);
      end
    end else if (add_q) begin
      for (int unsigned s = 0; s < NumStates; s++) begin
        beta_d[s] = beta_q[{s[StateWidth-2:0], 1'b0}] + gain[s];
      end
    end
  end

  // tail steps 3 down to 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      add_q  <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      busy_q <= terminated_i;
      add_q  <= 1'b0;
      step_q <= StepWidth'(TailSteps - 1);
    end else begin
      add_q <= busy_q;
      if (busy_q) begin
        busy_q <= step_q != '0;
        step_q <= step_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    beta_q <= beta_d;
  end

  assign beta_o  = beta_q;
  assign ready_o = !busy_q && !add_q;

  `ATD_ASSERT(NoRestartWhileBusy, start_i |-> !busy_q, clk_i, rst_ni)

endmodule
