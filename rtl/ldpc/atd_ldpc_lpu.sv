module atd_ldpc_lpu
  import atd_ldpc_pkg::*;
#(
    parameter int unsigned Lanes    = 96,
    parameter int unsigned LlrWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input lpu_cfg_t   cfg_i,
    input logic       issue_valid_i,
    input lpu_issue_t issue_i,
    input logic       suppress_i,

    // app buffer
    output logic                               app_re_o,
    output app_addr_t                          app_raddr_o,
    input  logic      [Lanes*(LlrWidth+2)-1:0] app_rdata_i,
    output logic                               app_we_o,
    output app_addr_t                          app_waddr_o,
    output logic      [Lanes*(LlrWidth+2)-1:0] app_wdata_o,

    // progress to the decode controller
    output logic                         retire_valid_o,
    output column_t                      retire_column_o,
    output logic                         retire_changed_o,
    output logic                         layer_write_o,
    output logic                         check_valid_o,
    output logic    [LaneCountWidth-1:0] check_fails_o
);

  `include "atd_assert.svh"

  localparam int unsigned AppWidth = LlrWidth + 2;
  localparam int unsigned CheckWidth = 2 * LlrWidth + PositionWidth + 1;

  logic [Lanes-1:0] lane_mask_q;

  // check memory
  logic check_re;
  layer_t check_raddr;
  logic [Lanes-1:0][CheckWidth-1:0] check_rdata;
  logic check_we;
  layer_t check_waddr;
  logic [Lanes-1:0][CheckWidth-1:0] check_wdata;

  // read side to q fifo and finalize
  logic push_valid;
  logic [Lanes-1:0][AppWidth-1:0] push_q;
  logic [Lanes-1:0] push_hard;
  column_t push_column;
  shift_t push_shift;
  position_t push_position;
  logic done_valid;
  layer_t done_layer;
  position_t done_degree;
  logic [Lanes-1:0][LlrWidth-1:0] next_min1;
  logic [Lanes-1:0][LlrWidth-1:0] next_min2;
  position_t [Lanes-1:0] done_idx;
  logic [Lanes-1:0] done_parity;
  logic [Lanes-1:0] done_fail;

  // finalize to write side
  logic record_valid;
  logic record_ready;
  logic [Lanes-1:0][CheckWidth-1:0] record;
  position_t record_degree;

  // lanes below z
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_mask_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Lanes; r++) begin
        lane_mask_q[r] <= LiftWidth'(r) < cfg_i.lift;
      end
    end
  end

  atd_ram_1r1w #(
      .Depth(MaxLayers),
      .Width(Lanes * CheckWidth)
  ) u_check_mem (
      .clk_i  (clk_i),
      .we_i   (check_we),
      .waddr_i(check_waddr),
      .wdata_i(check_wdata),
      .re_i   (check_re),
      .raddr_i(check_raddr),
      .rdata_o(check_rdata)
  );

  atd_ldpc_lpu_read #(
      .Lanes   (Lanes),
      .LlrWidth(LlrWidth)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lift_i         (cfg_i.lift),
      .issue_valid_i  (issue_valid_i),
      .issue_i        (issue_i),
      .suppress_i     (suppress_i),
      .app_re_o       (app_re_o),
      .app_raddr_o    (app_raddr_o),
      .app_rdata_i    (app_rdata_i),
      .check_re_o     (check_re),
      .check_raddr_o  (check_raddr),
      .check_rdata_i  (check_rdata),
      .push_valid_o   (push_valid),
      .push_q_o       (push_q),
      .push_hard_o    (push_hard),
      .push_column_o  (push_column),
      .push_shift_o   (push_shift),
      .push_position_o(push_position),
      .done_valid_o   (done_valid),
      .done_layer_o   (done_layer),
      .done_degree_o  (done_degree),
      .next_min1_o    (next_min1),
      .next_min2_o    (next_min2),
      .done_idx_o     (done_idx),
      .done_parity_o  (done_parity),
      .done_fail_o    (done_fail)
  );

  atd_ldpc_lpu_final #(
      .Lanes   (Lanes),
      .LlrWidth(LlrWidth)
  ) u_final (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .algorithm_i    (cfg_i.algorithm),
      .scale_i        (cfg_i.scale),
      .offset_i       (cfg_i.offset),
      .lane_mask_i    (lane_mask_q),
      .done_valid_i   (done_valid),
      .done_layer_i   (done_layer),
      .done_degree_i  (done_degree),
      .next_min1_i    (next_min1),
      .next_min2_i    (next_min2),
      .done_idx_i     (done_idx),
      .done_parity_i  (done_parity),
      .done_fail_i    (done_fail),
      .check_we_o     (check_we),
      .check_waddr_o  (check_waddr),
      .check_wdata_o  (check_wdata),
      .check_valid_o  (check_valid_o),
      .check_fails_o  (check_fails_o),
      .record_valid_o (record_valid),
      .record_ready_i (record_ready),
      .record_o       (record),
      .record_degree_o(record_degree)
  );

  atd_ldpc_lpu_write #(
      .Lanes   (Lanes),
      .LlrWidth(LlrWidth)
  ) u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lift_i          (cfg_i.lift),
      .lane_mask_i     (lane_mask_q),
      .suppress_i      (suppress_i),
      .push_valid_i    (push_valid),
      .push_q_i        (push_q),
      .push_hard_i     (push_hard),
      .push_column_i   (push_column),
      .push_shift_i    (push_shift),
      .push_position_i (push_position),
      .record_valid_i  (record_valid),
      .record_ready_o  (record_ready),
      .record_i        (record),
      .record_degree_i (record_degree),
      .app_we_o        (app_we_o),
      .app_waddr_o     (app_waddr_o),
      .app_wdata_o     (app_wdata_o),
      .retire_valid_o  (retire_valid_o),
      .retire_column_o (retire_column_o),
      .retire_changed_o(retire_changed_o),
      .layer_write_o   (layer_write_o)
  );

  // checks
`ifndef SYNTHESIS
  logic [$clog2(QFifoDepth+1):0] in_flight_q;
  logic [$clog2(FinalDepth+1):0] layers_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      layers_waiting_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + $bits(
          in_flight_q
      )'(issue_valid_i) - $bits(
          in_flight_q
      )'(retire_valid_o);
      layers_waiting_q <= layers_waiting_q + $bits(
          layers_waiting_q
      )'(issue_valid_i && issue_i.first) - $bits(
          layers_waiting_q
      )'(layer_write_o);
    end
  end
`endif

  `ATD_ASSERT(RetireFollowsIssue, retire_valid_o |-> in_flight_q != '0, clk_i, rst_ni)
  `ATD_ASSERT(InFlightWithinFifo, issue_valid_i |-> 32'(in_flight_q) < QFifoDepth, clk_i, rst_ni)
  `ATD_ASSERT(PassStartsDrained, issue_valid_i && issue_i.entry == '0 |-> in_flight_q == '0, clk_i,
              rst_ni)
  `ATD_ASSERT(LayerWriteFollowsIssue, layer_write_o |-> layers_waiting_q != '0, clk_i, rst_ni)
  `ATD_ASSERT(
      FinalizeRoom,
      issue_valid_i && issue_i.first |-> 32'(layers_waiting_q) - 32'(layer_write_o) < FinalDepth,
      clk_i, rst_ni)
  `ATD_ASSERT(NoAppWriteWhileSuppressed, suppress_i |-> !app_we_o, clk_i, rst_ni)
  `ATD_ASSERT(ConfigStableWhileBusy, in_flight_q != '0 |-> $stable(cfg_i), clk_i, rst_ni)

`ifndef SYNTHESIS
  // columns in issue order and layer counts, to tie each write to its issue
  localparam int unsigned IssuedAddrWidth = $clog2(QFifoDepth);
  localparam int unsigned CloseRetireWait = 8;

  column_t issued_column_q[QFifoDepth];
  logic [QFifoDepth-1:0] issued_first_q;
  logic [IssuedAddrWidth-1:0] issued_head_q;
  logic [IssuedAddrWidth-1:0] issued_tail_q;
  logic open_layer_q;
  logic layer_close;
  logic retire_first;
  logic [$clog2(QFifoDepth+1):0] layers_closed_q;
  logic [$clog2(QFifoDepth+1):0] layers_unchecked_q;
  logic [$clog2(QFifoDepth+1):0] layers_written_q;
  logic [QFifoDepth-1:0] issued_closes_q;
  logic [$clog2(QFifoDepth+1):0] closes_in_flight_q;
  logic [3:0] retire_wait_q;

  assign layer_close = issue_valid_i ? issue_i.last : suppress_i && open_layer_q;
  assign retire_first = retire_valid_o && issued_first_q[issued_head_q];

  // a layer closed by suppress ends with its last issued entry, which cannot have retired
  always_ff @(posedge clk_i) begin
    if (issue_valid_i) begin
      issued_column_q[issued_tail_q] <= issue_i.column;
      issued_first_q[issued_tail_q]  <= issue_i.first;
      issued_closes_q[issued_tail_q] <= issue_i.last;
    end else if (layer_close) begin
      issued_closes_q[issued_tail_q-1'b1] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_head_q <= '0;
      issued_tail_q <= '0;
      open_layer_q <= 1'b0;
      layers_closed_q <= '0;
      layers_unchecked_q <= '0;
      layers_written_q <= '0;
      closes_in_flight_q <= '0;
      retire_wait_q <= '0;
    end else begin
      if (issue_valid_i) begin
        issued_tail_q <= issued_tail_q + 1'b1;
        open_layer_q  <= !issue_i.last;
      end else if (layer_close) begin
        open_layer_q <= 1'b0;
      end
      if (retire_valid_o) begin
        issued_head_q <= issued_head_q + 1'b1;
      end
      layers_closed_q <= layers_closed_q + $bits(layers_closed_q)'(layer_close) -
          $bits(layers_closed_q)'(layer_write_o);
      layers_unchecked_q <= layers_unchecked_q + $bits(layers_unchecked_q)'(layer_close) -
          $bits(layers_unchecked_q)'(check_valid_o);
      layers_written_q <= layers_written_q + $bits(layers_written_q)'(layer_write_o) -
          $bits(layers_written_q)'(retire_first);
      closes_in_flight_q <= closes_in_flight_q + $bits(closes_in_flight_q)'(layer_close) -
          $bits(closes_in_flight_q)'(retire_valid_o && issued_closes_q[issued_head_q]);
      if (closes_in_flight_q == '0 || retire_valid_o) begin
        retire_wait_q <= '0;
      end else if (retire_wait_q != '1) begin
        retire_wait_q <= retire_wait_q + 1'b1;
      end
    end
  end
`endif

  `ATD_ASSERT(ReadOnlyAtIssue, app_re_o == issue_valid_i, clk_i, rst_ni)
  `ATD_ASSERT(ReadOfIssuedColumn, issue_valid_i |-> app_raddr_o == app_addr_t'(issue_i.column),
              clk_i, rst_ni)
  `ATD_ASSERT(RetireInIssueOrder,
              retire_valid_o |-> in_flight_q != '0 && retire_column_o == issued_column_q[issued_head_q],
              clk_i, rst_ni)
  `ATD_ASSERT(WriteAtRetire, app_we_o == (retire_valid_o && !suppress_i), clk_i, rst_ni)
  `ATD_ASSERT(WriteOfRetiredColumn, app_we_o |-> app_waddr_o == app_addr_t'(retire_column_o), clk_i,
              rst_ni)
  `ATD_ASSERT(LayerWriteOfClosedLayer, layer_write_o |-> layers_closed_q != '0, clk_i, rst_ni)
  `ATD_ASSERT(CheckOfClosedLayer, check_valid_o |-> layers_unchecked_q != '0, clk_i, rst_ni)
  `ATD_ASSERT(RetireAfterLayerWrite, retire_first |-> layers_written_q != '0, clk_i, rst_ni)
  `ATD_ASSERT(RetireAfterLayerClose, 32'(retire_wait_q) <= CloseRetireWait, clk_i, rst_ni)

  `ATD_COVER(SuppressedRetire, suppress_i && retire_valid_o, clk_i, rst_ni)

endmodule
