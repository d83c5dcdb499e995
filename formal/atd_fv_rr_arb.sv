module atd_fv_rr_arb #(
    parameter int unsigned NumReq = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NumReq-1:0] req_i,
    input logic              advance_i
);

  localparam int unsigned IdxWidth = $clog2(NumReq > 1 ? NumReq : 2);
  localparam int unsigned WaitWidth = $clog2(NumReq + 1);

  logic [NumReq-1:0] grant;
  logic [IdxWidth-1:0] grant_idx;
  logic grant_valid;
  logic started_q;

  atd_rr_arb #(
      .NumReq(NumReq)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .advance_i    (advance_i),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid)
  );

  // reset in the first cycle only
  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // advancing cycles each requester has waited with its request held
  logic [WaitWidth-1:0] wait_q[NumReq];

  for (genvar i = 0; i < NumReq; i++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if (!req_i[i] || grant[i]) begin
        wait_q[i] <= '0;
      end else if (advance_i && 32'(wait_q[i]) < NumReq) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (32'(wait_q[i]) < NumReq);
      end
    end
  end

  // grant shape
  always_comb begin
    if (rst_ni) begin
      assert (grant_valid == (req_i != '0));
      assert ((grant & ~req_i) == '0);
      assert ((grant & (grant - 1'b1)) == '0);
      assert (grant_valid == (grant != '0));
      if (grant_valid) begin
        assert (grant[grant_idx]);
      end
    end
  end

endmodule
