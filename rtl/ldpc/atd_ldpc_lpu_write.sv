module atd_ldpc_lpu_write
  import atd_ldpc_pkg::*;
#(
    parameter int unsigned Lanes    = 96,
    parameter int unsigned LlrWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [LiftWidth-1:0] lift_i,
    input logic [    Lanes-1:0] lane_mask_i,
    input logic                 suppress_i,

    // q fifo push
    input logic                                push_valid_i,
    input logic      [Lanes-1:0][LlrWidth+1:0] push_q_i,
    input logic      [Lanes-1:0]               push_hard_i,
    input column_t                             push_column_i,
    input shift_t                              push_shift_i,
    input position_t                           push_position_i,

    // finalized layers
    input  logic                                              record_valid_i,
    output logic                                              record_ready_o,
    input  logic      [Lanes-1:0][2*LlrWidth+PositionWidth:0] record_i,
    input  position_t                                         record_degree_i,

    // app buffer write
    output logic                                app_we_o,
    output app_addr_t                           app_waddr_o,
    output logic      [Lanes-1:0][LlrWidth+1:0] app_wdata_o,

    output logic    retire_valid_o,
    output column_t retire_column_o,
    output logic    retire_changed_o,
    output logic    layer_write_o
);

  `include "atd_assert.svh"

  localparam int unsigned AppWidth = LlrWidth + 2;
  localparam int unsigned SumWidth = LlrWidth + 3;
  localparam logic signed [SumWidth-1:0] AppHigh = SumWidth'((1 << (AppWidth - 1)) - 1);
  localparam logic signed [SumWidth-1:0] AppLow = -AppHigh;
  localparam int unsigned FifoAddrWidth = $clog2(QFifoDepth);
  localparam int unsigned ChangeGroup = 16;
  localparam int unsigned ChangeGroups = (Lanes + ChangeGroup - 1) / ChangeGroup;

  typedef logic signed [AppWidth-1:0] app_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [LlrWidth-1:0] mag_t;
  typedef logic [FifoAddrWidth:0] fifo_ptr_t;

  typedef struct packed {
    mag_t min1;
    mag_t min2;
    position_t idx;
    logic parity;
  } check_t;

  typedef struct packed {
    logic hard;
    app_t q;
  } fifo_lane_t;

  typedef struct packed {
    column_t column;
    shift_t shift;
    position_t position;
  } fifo_meta_t;

  // q fifo, read two entries ahead into the ram output and the head register
  fifo_lane_t [Lanes-1:0] push_word;
  fifo_meta_t push_meta;
  fifo_lane_t [Lanes-1:0] ram_word;
  fifo_meta_t ram_meta;
  fifo_ptr_t wr_ptr_q;
  fifo_ptr_t rd_ptr_q;
  logic mid_valid_q;
  logic head_valid_q;
  fifo_lane_t [Lanes-1:0] head_word_q;
  fifo_meta_t head_meta_q;
  logic ram_re;
  logic head_load;
  logic pop;

  // w0: layer record and new app values
  check_t [Lanes-1:0] record_q;
  position_t left_q;
  logic take;
  logic take_q;
  logic w0_valid;
  app_t [Lanes-1:0] app_new;
  shift_t back_shift;

  // w1 to w3
  logic [3:1] valid_q;
  column_t column_q[1:3];
  app_t [Lanes-1:0] new_q;
  logic [Lanes-1:0] hard_q;
  logic [ChangeGroups-1:0] change_group;
  logic [ChangeGroups-1:0] change_group_q;
  logic changed_q;
  logic [Lanes-1:0][AppWidth-1:0] rotated;

  function automatic app_t saturate(sum_t value);
    if (value > AppHigh) begin
      return app_t'(AppHigh);
    end else if (value < AppLow) begin
      return app_t'(AppLow);
    end
    return app_t'(value);
  endfunction

  // q fifo
  for (genvar r = 0; r < Lanes; r++) begin : gen_push
    assign push_word[r] = '{hard: push_hard_i[r], q: push_q_i[r]};
  end
  assign push_meta = '{column: push_column_i, shift: push_shift_i, position: push_position_i};

  assign head_load = mid_valid_q && (!head_valid_q || pop);
  assign ram_re = rd_ptr_q != wr_ptr_q && (!mid_valid_q || head_load);

  atd_ram_1r1w #(
      .Depth(QFifoDepth),
      .Width(Lanes * $bits(fifo_lane_t))
  ) u_q_fifo (
      .clk_i  (clk_i),
      .we_i   (push_valid_i),
      .waddr_i(wr_ptr_q[FifoAddrWidth-1:0]),
      .wdata_i(push_word),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q[FifoAddrWidth-1:0]),
      .rdata_o(ram_word)
  );

  atd_ram_1r1w #(
      .Depth(QFifoDepth),
      .Width($bits(fifo_meta_t))
  ) u_meta_fifo (
      .clk_i  (clk_i),
      .we_i   (push_valid_i),
      .waddr_i(wr_ptr_q[FifoAddrWidth-1:0]),
      .wdata_i(push_meta),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q[FifoAddrWidth-1:0]),
      .rdata_o(ram_meta)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      mid_valid_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (push_valid_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_re) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      mid_valid_q  <= ram_re || (mid_valid_q && !head_load);
      head_valid_q <= head_load || (head_valid_q && !pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_word_q <= ram_word;
      head_meta_q <= ram_meta;
    end
  end

  // layer record, taken in the cycle before the layer's first w0
  assign w0_valid = left_q != '0;
  assign pop = w0_valid;
  assign record_ready_o = left_q <= position_t'(1);
  assign take = record_valid_i && record_ready_o;

  always_ff @(posedge clk_i) begin
    if (take) begin
      record_q <= record_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
      take_q <= 1'b0;
    end else begin
      if (take) begin
        left_q <= record_degree_i;
      end else if (w0_valid) begin
        left_q <= left_q - 1'b1;
      end
      take_q <= take;
    end
  end

  assign layer_write_o = take_q;

  // w0: both candidate sums are formed while the position is compared with idx
  always_comb begin
    for (int unsigned r = 0; r < Lanes; r++) begin
      sum_t q;
      sum_t with_min1;
      sum_t with_min2;
      logic negative;
      q = SumWidth'(head_word_q[r].q);
      negative = record_q[r].parity ^ head_word_q[r].q[AppWidth-1];
      with_min1 = q + ({SumWidth{negative}} ^ SumWidth'(record_q[r].min1)) + SumWidth'(negative);
      with_min2 = q + ({SumWidth{negative}} ^ SumWidth'(record_q[r].min2)) + SumWidth'(negative);
      app_new[r] = saturate(head_meta_q.position == record_q[r].idx ? with_min2 : with_min1);
    end
  end

  assign back_shift = head_meta_q.shift == '0 ? '0 : shift_t'(lift_i - LiftWidth'(head_meta_q.shift));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:1], w0_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    column_q[1] <= head_meta_q.column;
    column_q[2] <= column_q[1];
    column_q[3] <= column_q[2];
    new_q <= app_new;
    for (int unsigned r = 0; r < Lanes; r++) begin
      hard_q[r] <= head_word_q[r].hard;
    end
  end

  // w1, w2: rotation right by s and the change test
  atd_ldpc_rotate #(
      .Lanes(Lanes),
      .Width(AppWidth)
  ) u_rotate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .shift_valid_i(w0_valid),
      .lift_i       (lift_i),
      .shift_i      (back_shift),
      .data_i       (new_q),
      .data_o       (rotated)
  );

  always_comb begin
    change_group = '0;
    for (int unsigned r = 0; r < Lanes; r++) begin
      if (lane_mask_i[r] && (new_q[r] == '0 || new_q[r][AppWidth-1] != hard_q[r])) begin
        change_group[r/ChangeGroup] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    change_group_q <= change_group;
    changed_q <= |change_group_q;
  end

  // w3: app write and retire
  assign app_we_o = valid_q[3] && !suppress_i;
  assign app_waddr_o = app_addr_t'(column_q[3]);
  assign app_wdata_o = rotated;

  assign retire_valid_o = valid_q[3];
  assign retire_column_o = column_q[3];
  assign retire_changed_o = changed_q;

  // checks
`ifndef SYNTHESIS
  fifo_ptr_t fill;
  assign fill = wr_ptr_q - rd_ptr_q;
`endif

  `ATD_ASSERT(QFifoNoOverflow, push_valid_i |-> 32'(fill) < QFifoDepth, clk_i, rst_ni)
  `ATD_ASSERT(QFifoNoUnderflow, pop |-> head_valid_q, clk_i, rst_ni)
  `ATD_ASSERT(WritePositionsInOrder, take_q |-> head_meta_q.position == '0, clk_i, rst_ni)
  `ATD_ASSERT(NoWriteWhileSuppressed, suppress_i |-> !app_we_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // rotation reference: lift and shift of w0, word of w1, compared in w3
  logic [LiftWidth-1:0] rotation_lift_q[1:3];
  shift_t rotation_shift_q[1:3];
  app_t [Lanes-1:0] rotation_word_q[2:3];
  logic [Lanes-1:0][AppWidth-1:0] rotation_expected;

  always_ff @(posedge clk_i) begin
    rotation_lift_q[1] <= lift_i;
    rotation_shift_q[1] <= back_shift;
    for (int unsigned s = 2; s <= 3; s++) begin
      rotation_lift_q[s]  <= rotation_lift_q[s-1];
      rotation_shift_q[s] <= rotation_shift_q[s-1];
    end
    rotation_word_q[2] <= new_q;
    rotation_word_q[3] <= rotation_word_q[2];
  end

  always_comb begin
    for (int unsigned r = 0; r < Lanes; r++) begin
      int unsigned source;
      source = r + 32'(rotation_shift_q[3]);
      if (source >= 32'(rotation_lift_q[3])) begin
        source = source - 32'(rotation_lift_q[3]);
      end
      rotation_expected[r] = r < 32'(rotation_lift_q[3]) ? rotation_word_q[3][source] : '0;
    end
  end
`endif

  `ATD_ASSERT(WriteRotation, valid_q[3] |-> rotated == rotation_expected, clk_i, rst_ni)

  `ATD_COVER(LayerWaitsForWrites, record_valid_i && !record_ready_o, clk_i, rst_ni)
  `ATD_COVER(LayersBackToBack, take && w0_valid, clk_i, rst_ni)
  `ATD_COVER(SuppressedWrite, valid_q[3] && suppress_i, clk_i, rst_ni)

endmodule
