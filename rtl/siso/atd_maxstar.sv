module atd_maxstar
  import atd_pkg::*;
(
    input  metric_t a_max_i,
    input  corr_t   a_corr_i,
    input  metric_t a_add_i,
    input  metric_t b_max_i,
    input  corr_t   b_corr_i,
    input  metric_t b_add_i,
    input  logic    max_log_i,
    output metric_t max_o,
    output corr_t   corr_o
);

  metric_t cand_a;
  metric_t cand_b;
  metric_t diff;
  logic take_a;
  logic in_table;
  logic [CorrIdxWidth-1:0] distance;

  // candidates and their difference
  // The difference is formed from the operands and not from the candidates, so a single
  // carry-propagate add sits in front of the select.
  assign cand_a = a_max_i + metric_t'(a_corr_i) + a_add_i;
  assign cand_b = b_max_i + metric_t'(b_corr_i) + b_add_i;
  assign diff   = a_max_i + metric_t'(a_corr_i) + a_add_i - b_max_i - metric_t'(b_corr_i) - b_add_i;

  // select by the sign of the wrapped difference
  assign take_a = !diff[MetricWidth-1];
  assign max_o  = take_a ? cand_a : cand_b;

  // correction from min(|diff|, 15)
  always_comb begin
    if (take_a) begin
      in_table = diff[MetricWidth-1:CorrIdxWidth] == '0;
      distance = diff[CorrIdxWidth-1:0];
    end else begin
      in_table = (&diff[MetricWidth-1:CorrIdxWidth]) && (diff[CorrIdxWidth-1:0] != '0);
      distance = -diff[CorrIdxWidth-1:0];
    end
  end

  assign corr_o = (max_log_i || !in_table) ? '0 : corr_lookup(distance);

endmodule
