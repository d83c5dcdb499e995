module atd_ldpc_lpu_read
  import atd_ldpc_pkg::*;
#(
    parameter int unsigned Lanes    = 96,
    parameter int unsigned LlrWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       [LiftWidth-1:0] lift_i,
    input logic                       issue_valid_i,
    input lpu_issue_t                 issue_i,
    input logic                       suppress_i,

    // app buffer read
    output logic                                app_re_o,
    output app_addr_t                           app_raddr_o,
    input  logic      [Lanes-1:0][LlrWidth+1:0] app_rdata_i,

    // check memory read, the layer's record held for all its entries
    output logic                                           check_re_o,
    output layer_t                                         check_raddr_o,
    input  logic   [Lanes-1:0][2*LlrWidth+PositionWidth:0] check_rdata_i,

    // q fifo push
    output logic                                push_valid_o,
    output logic      [Lanes-1:0][LlrWidth+1:0] push_q_o,
    output logic      [Lanes-1:0]               push_hard_o,
    output column_t                             push_column_o,
    output shift_t                              push_shift_o,
    output position_t                           push_position_o,

    // layer read out, held for one cycle after its last entry
    output logic                                done_valid_o,
    output layer_t                              done_layer_o,
    output position_t                           done_degree_o,
    output logic      [Lanes-1:0][LlrWidth-1:0] next_min1_o,
    output logic      [Lanes-1:0][LlrWidth-1:0] next_min2_o,
    output position_t [Lanes-1:0]               done_idx_o,
    output logic      [Lanes-1:0]               done_parity_o,
    output logic      [Lanes-1:0]               done_fail_o
);

  `include "atd_assert.svh"

  localparam int unsigned AppWidth = LlrWidth + 2;
  localparam int unsigned MsgWidth = LlrWidth + 1;
  localparam int unsigned SumWidth = LlrWidth + 3;
  localparam logic [LlrWidth-1:0] MagMax = '1;
  localparam logic signed [SumWidth-1:0] AppHigh = SumWidth'((1 << (AppWidth - 1)) - 1);
  localparam logic signed [SumWidth-1:0] AppLow = -AppHigh;

  typedef logic signed [AppWidth-1:0] app_t;
  typedef logic signed [MsgWidth-1:0] msg_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [LlrWidth-1:0] mag_t;

  typedef struct packed {
    mag_t min1;
    mag_t min2;
    position_t idx;
    logic parity;
  } check_t;

  // stage 1 to 4 control
  logic open_q;
  logic close;
  logic [4:1] valid_q;
  logic [4:1] close_q;
  lpu_issue_t stage_q[1:4];

  // r1 and r2: r_old rebuilt
  check_t [Lanes-1:0] record;
  logic [Lanes-1:0] sign_rdata;
  mag_t [Lanes-1:0] old_mag_q;
  logic [Lanes-1:0] old_negative_q;
  msg_t [Lanes-1:0] r_old_q;

  // r3: q and its magnitude
  app_t [Lanes-1:0] app_word;
  app_t [Lanes-1:0] q_d;
  mag_t [Lanes-1:0] mag_d;
  app_t [Lanes-1:0] q_q;
  mag_t [Lanes-1:0] mag_q;
  logic [Lanes-1:0] hard_q;
  logic [Lanes-1:0] zero_q;

  // r4: min finder and check accumulation
  logic [Lanes-1:0] q_sign;
  mag_t [Lanes-1:0] min1_d;
  mag_t [Lanes-1:0] min2_d;
  mag_t [Lanes-1:0] min1_q;
  mag_t [Lanes-1:0] min2_q;
  position_t [Lanes-1:0] idx_q;
  logic [Lanes-1:0] parity_q;
  logic [Lanes-1:0] hard_parity_q;
  logic [Lanes-1:0] any_zero_q;
  layer_t layer_q;
  position_t degree_q;
  logic done_q;

  function automatic app_t saturate(sum_t value);
    if (value > AppHigh) begin
      return app_t'(AppHigh);
    end else if (value < AppLow) begin
      return app_t'(AppLow);
    end
    return app_t'(value);
  endfunction

  // r0: reads
  assign app_re_o = issue_valid_i;
  assign app_raddr_o = app_addr_t'(issue_i.column);
  assign check_re_o = issue_valid_i && issue_i.first && !issue_i.first_iter;
  assign check_raddr_o = issue_i.layer;

  atd_ram_1r1w #(
      .Depth   (MaxEntries),
      .Width   (Lanes),
      .HoldRead(1'b0)
  ) u_sign_mem (
      .clk_i  (clk_i),
      .we_i   (valid_q[4]),
      .waddr_i(stage_q[4].entry),
      .wdata_i(q_sign),
      .re_i   (issue_valid_i && !issue_i.first_iter),
      .raddr_i(issue_i.entry),
      .rdata_o(sign_rdata)
  );

  atd_ldpc_rotate #(
      .Lanes(Lanes),
      .Width(AppWidth)
  ) u_rotate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .shift_valid_i(issue_valid_i),
      .lift_i       (lift_i),
      .shift_i      (issue_i.shift),
      .data_i       (app_rdata_i),
      .data_o       (app_word)
  );

  // a layer left open by an abort is closed once suppress is raised, so its entries drain
  assign close = suppress_i && open_q && !issue_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      valid_q <= '0;
      close_q <= '0;
    end else begin
      if (issue_valid_i) begin
        open_q <= !issue_i.last;
      end else if (close) begin
        open_q <= 1'b0;
      end
      valid_q <= {valid_q[3:1], issue_valid_i};
      close_q <= {close_q[3:1], close};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[1] <= issue_i;
    for (int unsigned s = 2; s <= 4; s++) begin
      stage_q[s] <= stage_q[s-1];
    end
  end

  // r1: r_old magnitude and sign
  assign record = check_rdata_i;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < Lanes; r++) begin
      if (stage_q[1].first_iter) begin
        old_mag_q[r] <= '0;
        old_negative_q[r] <= 1'b0;
      end else begin
        old_mag_q[r] <= stage_q[1].position == record[r].idx ? record[r].min2 : record[r].min1;
        old_negative_q[r] <= record[r].parity ^ sign_rdata[r];
      end
    end
  end

  // r2: r_old
  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < Lanes; r++) begin
      r_old_q[r] <= old_negative_q[r] ? -msg_t'({1'b0, old_mag_q[r]}) : msg_t'({1'b0, old_mag_q[r]});
    end
  end

  // r3: q = sat(a - r_old), with the magnitude taken from the unsaturated difference
  always_comb begin
    for (int unsigned r = 0; r < Lanes; r++) begin
      sum_t diff;
      sum_t back;
      sum_t size;
      diff = SumWidth'(app_word[r]) - SumWidth'(r_old_q[r]);
      back = SumWidth'(r_old_q[r]) - SumWidth'(app_word[r]);
      size = diff[SumWidth-1] ? back : diff;
      q_d[r] = saturate(diff);
      mag_d[r] = |size[SumWidth-1:LlrWidth] ? MagMax : size[LlrWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < Lanes; r++) begin
      q_q[r] <= q_d[r];
      mag_q[r] <= mag_d[r];
      hard_q[r] <= app_word[r][AppWidth-1];
      zero_q[r] <= app_word[r] == '0;
    end
  end

  // r4: push, sign store, min finder, parity and check accumulation
  for (genvar r = 0; r < Lanes; r++) begin : gen_sign
    assign q_sign[r] = q_q[r][AppWidth-1];
  end

  // the minima leave the unit as their next state, a cycle ahead of done_valid_o
  always_comb begin
    min1_d = min1_q;
    min2_d = min2_q;
    if (valid_q[4]) begin
      for (int unsigned r = 0; r < Lanes; r++) begin
        if (stage_q[4].first) begin
          min1_d[r] = mag_q[r];
          min2_d[r] = MagMax;
        end else if (mag_q[r] < min1_q[r]) begin
          min1_d[r] = mag_q[r];
          min2_d[r] = min1_q[r];
        end else if (mag_q[r] < min2_q[r]) begin
          min2_d[r] = mag_q[r];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    min1_q <= min1_d;
    min2_q <= min2_d;
    if (valid_q[4]) begin
      for (int unsigned r = 0; r < Lanes; r++) begin
        if (stage_q[4].first) begin
          idx_q[r] <= stage_q[4].position;
          parity_q[r] <= q_sign[r];
          hard_parity_q[r] <= hard_q[r];
          any_zero_q[r] <= zero_q[r];
        end else begin
          if (mag_q[r] < min1_q[r]) begin
            idx_q[r] <= stage_q[4].position;
          end
          parity_q[r] <= parity_q[r] ^ q_sign[r];
          hard_parity_q[r] <= hard_parity_q[r] ^ hard_q[r];
          any_zero_q[r] <= any_zero_q[r] | zero_q[r];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_q  <= '0;
      degree_q <= '0;
      done_q   <= 1'b0;
    end else begin
      if (valid_q[4]) begin
        if (stage_q[4].first) begin
          layer_q  <= stage_q[4].layer;
          degree_q <= position_t'(1);
        end else begin
          degree_q <= degree_q + 1'b1;
        end
      end
      done_q <= (valid_q[4] && stage_q[4].last) || close_q[4];
    end
  end

  assign push_valid_o = valid_q[4];
  assign push_q_o = q_q;
  assign push_hard_o = hard_q;
  assign push_column_o = stage_q[4].column;
  assign push_shift_o = stage_q[4].shift;
  assign push_position_o = stage_q[4].position;

  assign done_valid_o = done_q;
  assign done_layer_o = layer_q;
  assign done_degree_o = degree_q;
  assign next_min1_o = min1_d;
  assign next_min2_o = min2_d;
  assign done_idx_o = idx_q;
  assign done_parity_o = parity_q;
  assign done_fail_o = hard_parity_q | any_zero_q;

  // checks
  `ATD_ASSERT(CloseOnlyWithoutIssue, close_q[1] |-> !valid_q[1], clk_i, rst_ni)
  `ATD_ASSERT(FirstEntryOpensLayer, issue_valid_i && !open_q |-> issue_i.first, clk_i, rst_ni)
  `ATD_ASSERT(OpenLayerContinues, issue_valid_i && open_q |-> !issue_i.first, clk_i, rst_ni)
  `ATD_ASSERT(PositionInLayer, valid_q[4] && !stage_q[4].first |-> stage_q[4].position == degree_q,
              clk_i, rst_ni)
  `ATD_ASSERT(LayerClosedOnce, done_q |-> !$past(done_q), clk_i, rst_ni)

  `ATD_COVER(AbortClosesLayer, close, clk_i, rst_ni)
  `ATD_COVER(LayerOfMaxDegree, done_q && 32'(degree_q) == MaxDegree, clk_i, rst_ni)

endmodule
