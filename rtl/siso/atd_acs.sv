module atd_acs
  import atd_pkg::*;
  import atd_siso_pkg::*;
#(
    parameter bit Backward = 1'b0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    input  logic         enable_i,
    input  logic         step_i,
    input  logic         load_i,
    input  logic         cap_i,
    input  metric_vec_t  load_vec_i,
    input  branch_in_t   branch_i,
    input  trellis_sel_t sel_i,
    input  logic         max_log_i,
    output branch_in_t   branch_o,
    output split_vec_t   metric_o,
    output split_vec_t   cap_o
);

  `include "atd_assert.svh"

  logic valid_q;
  logic max_log_q;
  trellis_sel_t sel_q;
  branch_in_t branch_q;
  split_vec_t metric_d;
  split_vec_t metric_q;
  split_vec_t next;
  split_vec_t cap_q;

  // branch input, loaded as the engine advances
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      branch_q <= branch_i;
    end
  end

  // The configuration is copied every cycle, without a reset. It settles in the first cycles
  // of a half, before the rotation can start.
  always_ff @(posedge clk_i) begin
    sel_q     <= sel_i;
    max_log_q <= max_log_i;
  end

  // one radix-2 step per state
  for (genvar s = 0; s < NumStates; s++) begin : gen_state
    localparam logic [StateWidth-1:0] State = StateWidth'(s);
    logic [StateWidth-1:0] state_a;
    logic [StateWidth-1:0] state_b;
    branch_sel_t sel_a;
    branch_sel_t sel_b;

    if (Backward) begin : gen_backward
      // successors of s through a = 0 and a = 1
      assign state_a = {State[StateWidth-2:0], 1'b0};
      assign state_b = {State[StateWidth-2:0], 1'b1};
      assign sel_a   = sel_q[s][0];
      assign sel_b   = sel_q[s][1];
    end else begin : gen_forward
      // predecessors of s, both with a = s[0]
      assign state_a = {1'b0, State[StateWidth-1:1]};
      assign state_b = {1'b1, State[StateWidth-1:1]};
      assign sel_a   = sel_q[state_a][State[0]];
      assign sel_b   = sel_q[state_b][State[0]];
    end

    atd_maxstar u_maxstar (
        .a_max_i  (metric_q[state_a].max),
        .a_corr_i (metric_q[state_a].corr),
        .a_add_i  (branch_metric(sel_a, branch_q)),
        .b_max_i  (metric_q[state_b].max),
        .b_corr_i (metric_q[state_b].corr),
        .b_add_i  (branch_metric(sel_b, branch_q)),
        .max_log_i(max_log_q),
        .max_o    (next[s].max),
        .corr_o   (next[s].corr)
    );
  end

  // metric registers
  always_comb begin
    metric_d = metric_q;
    if (load_i) begin
      for (int unsigned s = 0; s < NumStates; s++) begin
        metric_d[s].max  = load_vec_i[s];
        metric_d[s].corr = '0;
      end
    end else if (step_i) begin
      metric_d = next;
    end
  end

  always_ff @(posedge clk_i) begin
    metric_q <= metric_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
    end else if (load_i) begin
      valid_q <= 1'b1;
    end
  end

  // step result, kept split for the reader to resolve a cycle later
  always_ff @(posedge clk_i) begin
    if (cap_i) begin
      cap_q <= next;
    end
  end

  assign branch_o = branch_q;
  assign metric_o = metric_q;
  assign cap_o    = cap_q;

  // checks
`ifndef SYNTHESIS
  function automatic logic spread_ok(input split_vec_t vec);
    logic signed [MetricWidth-1:0] diff;
    spread_ok = 1'b1;
    for (int unsigned first = 0; first < NumStates; first++) begin
      for (int unsigned second = first + 1; second < NumStates; second++) begin
        diff = resolve(vec[first]) - resolve(vec[second]);
        if (diff >= 4096 || diff <= -4096) begin
          spread_ok = 1'b0;
        end
      end
    end
  endfunction
`endif

  `ATD_ASSERT(StepOnValidMetrics, step_i && !load_i |-> valid_q, clk_i, rst_ni)
  `ATD_ASSERT(MetricSpread, valid_q |-> spread_ok(metric_q), clk_i, rst_ni)
  `ATD_ASSERT(CaptureOnStep, cap_i |-> step_i, clk_i, rst_ni)
  `ATD_ASSERT(StepOnSettledConfig, step_i |-> sel_q == sel_i && max_log_q == max_log_i, clk_i,
              rst_ni)

endmodule
