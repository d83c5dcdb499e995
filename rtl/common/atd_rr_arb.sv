module atd_rr_arb #(
    parameter int unsigned NumReq = 8
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic [                         NumReq-1:0] req_i,
    input  logic                                       advance_i,
    output logic [                         NumReq-1:0] grant_o,
    output logic [$clog2(NumReq > 1 ? NumReq : 2)-1:0] grant_idx_o,
    output logic                                       grant_valid_o
);

  `include "atd_assert.svh"

  localparam int unsigned IdxWidth = $clog2(NumReq > 1 ? NumReq : 2);

  // The priority pointer is kept as a mask of the requesters at or after it. An all-zero mask
  // stands for a pointer at zero, which is where the pointer goes after the last requester.
  logic [NumReq-1:0] priority_d, priority_q;
  logic [NumReq-1:0] masked_req;

  // first requester at or after the pointer, else the first requester
  assign masked_req = req_i & priority_q;
  assign grant_o = masked_req != '0 ? masked_req & (~masked_req + 1'b1) : req_i & (~req_i + 1'b1);
  assign grant_valid_o = req_i != '0;

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (grant_o[i]) begin
        grant_idx_o |= IdxWidth'(i);
      end
    end
  end

  // pointer moves one past the grant
  assign priority_d = advance_i && grant_valid_o ? ~(grant_o | (grant_o - 1'b1)) : priority_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '0;
    end else begin
      priority_q <= priority_d;
    end
  end

  // checks
  `ATD_ASSERT(GrantOneHot, grant_valid_o |-> $onehot(grant_o), clk_i, rst_ni)
  `ATD_ASSERT(GrantOnlyWithReq, !grant_valid_o |-> grant_o == '0, clk_i, rst_ni)
  `ATD_ASSERT(GrantSubsetOfReq, (grant_o & ~req_i) == '0, clk_i, rst_ni)

`ifndef SYNTHESIS
  // advancing cycles each held request has gone without a grant
  localparam int unsigned WaitWidth = $clog2(NumReq + 1);

  logic [WaitWidth-1:0] wait_q[NumReq];

  for (genvar i = 0; i < NumReq; i++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if (!req_i[i] || grant_o[i]) begin
        wait_q[i] <= '0;
      end else if (advance_i && 32'(wait_q[i]) < NumReq) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    `ATD_ASSERT(GrantWithinNumReq, 32'(wait_q[i]) < NumReq, clk_i, rst_ni)
  end
`endif

endmodule
