module atd_llr_tree
  import atd_pkg::*;
  import atd_siso_pkg::*;
(
    input  logic          clk_i,
    input  logic          enable_i,
    input  logic          max_log_i,
    input  metric_vec_t   leaf_i,
    output split_metric_t root_o
);

  // Nodes are numbered level by level, so node n combines operands 2n and 2n+1, where the
  // operands are the leaves followed by every node but the root.
  localparam int unsigned Nodes = NumStates - 1;
  localparam int unsigned Operands = 2 * Nodes;

  split_metric_t operand[Operands];
  split_metric_t node_d[Nodes];
  split_metric_t node_q[Nodes];

  for (genvar s = 0; s < NumStates; s++) begin : gen_leaf
    assign operand[s] = '{max: leaf_i[s], corr: '0};
  end

  for (genvar n = 0; n < Nodes - 1; n++) begin : gen_inner
    assign operand[NumStates+n] = node_q[n];
  end

  // one register stage per level
  for (genvar n = 0; n < Nodes; n++) begin : gen_node
    atd_maxstar u_maxstar (
        .a_max_i  (operand[2*n].max),
        .a_corr_i (operand[2*n].corr),
        .a_add_i  ('0),
        .b_max_i  (operand[2*n+1].max),
        .b_corr_i (operand[2*n+1].corr),
        .b_add_i  ('0),
        .max_log_i(max_log_i),
        .max_o    (node_d[n].max),
        .corr_o   (node_d[n].corr)
    );
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      node_q <= node_d;
    end
  end

  assign root_o = node_q[Nodes-1];

endmodule
