module atd_ldpc_lpu_final
  import atd_ldpc_pkg::*;
#(
    parameter int unsigned Lanes    = 96,
    parameter int unsigned LlrWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input minsum_e                   algorithm_i,
    input logic    [ ScaleWidth-1:0] scale_i,
    input logic    [OffsetWidth-1:0] offset_i,
    input logic    [      Lanes-1:0] lane_mask_i,

    // layer read out
    input logic                                done_valid_i,
    input layer_t                              done_layer_i,
    input position_t                           done_degree_i,
    input logic      [Lanes-1:0][LlrWidth-1:0] next_min1_i,
    input logic      [Lanes-1:0][LlrWidth-1:0] next_min2_i,
    input position_t [Lanes-1:0]               done_idx_i,
    input logic      [Lanes-1:0]               done_parity_i,
    input logic      [Lanes-1:0]               done_fail_i,

    // check memory write
    output logic                                           check_we_o,
    output layer_t                                         check_waddr_o,
    output logic   [Lanes-1:0][2*LlrWidth+PositionWidth:0] check_wdata_o,

    // failed checks of the layer
    output logic                      check_valid_o,
    output logic [LaneCountWidth-1:0] check_fails_o,

    // finalized layers to the write side
    output logic                                              record_valid_o,
    input  logic                                              record_ready_i,
    output logic      [Lanes-1:0][2*LlrWidth+PositionWidth:0] record_o,
    output position_t                                         record_degree_o
);

  `include "atd_assert.svh"

  localparam int unsigned Groups = (Lanes + 7) / 8;
  localparam int unsigned Quads = (Groups + 3) / 4;
  localparam int unsigned SlotWidth = $clog2(FinalDepth);
  localparam int unsigned FillWidth = $clog2(FinalDepth + 1);

  typedef logic [LlrWidth-1:0] mag_t;

  typedef struct packed {
    mag_t min1;
    mag_t min2;
    position_t idx;
    logic parity;
  } check_t;

  typedef struct packed {
    check_t [Lanes-1:0] record;
    position_t degree;
  } slot_t;

  // scaling
  mag_t [Lanes-1:0] min1_q;
  mag_t [Lanes-1:0] min2_q;
  check_t [Lanes-1:0] scaled;

  // finalize queue, packed so that synthesis infers no memory for it
  slot_t [FinalDepth-1:0] slot_q;
  logic [SlotWidth-1:0] wr_slot_q;
  logic [SlotWidth-1:0] rd_slot_q;
  logic [FillWidth-1:0] fill_q;
  logic bypass;
  logic pop;

  // check memory write, a cycle after finalize
  logic check_we_q;
  layer_t check_waddr_q;
  logic [SlotWidth-1:0] check_slot_q;

  // failed check count
  logic [Lanes-1:0] fails;
  logic [Groups-1:0][3:0] group_count;
  logic [Groups-1:0][3:0] group_count_q;
  logic [Quads-1:0][5:0] quad_count;
  logic [Quads-1:0][5:0] quad_count_q;
  logic [LaneCountWidth-1:0] total_count;
  logic [2:0] count_valid_q;
  logic [LaneCountWidth-1:0] check_fails_q;

  // a/8 with a from 4 to 8 as three shifted terms, rounded down
  function automatic mag_t scale(mag_t value, minsum_e algorithm, logic [ScaleWidth-1:0] factor,
                                 logic [OffsetWidth-1:0] offset);
    logic [LlrWidth+2:0] product;
    if (algorithm == MinSumOffset) begin
      return value > mag_t'(offset) ? value - mag_t'(offset) : '0;
    end
    product = (factor[3] ? {value, 3'b000} : factor[2] ? {1'b0, value, 2'b00} : '0) +
        (factor[1] ? {2'b00, value, 1'b0} : '0) + (factor[0] ? {3'b000, value} : '0);
    return mag_t'(product >> 3);
  endfunction

  // The minima are scaled a cycle ahead, from the read side's next state, so that a record
  // that bypasses the queue carries them from flops. The settings of that earlier cycle are
  // the job's, because the controller holds them while any entry is in flight.
  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < Lanes; r++) begin
      min1_q[r] <= scale(next_min1_i[r], algorithm_i, scale_i, offset_i);
      min2_q[r] <= scale(next_min2_i[r], algorithm_i, scale_i, offset_i);
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < Lanes; r++) begin
      scaled[r].min1   = min1_q[r];
      scaled[r].min2   = min2_q[r];
      scaled[r].idx    = done_idx_i[r];
      scaled[r].parity = done_parity_i[r];
    end
  end

  // finalize queue
  // an empty queue hands the record over in the cycle it is finalized, and the slot written
  // alongside is kept only for the check memory write in the next cycle
  assign bypass = fill_q == '0;
  assign record_valid_o = !bypass || done_valid_i;
  assign record_o = bypass ? scaled : slot_q[rd_slot_q].record;
  assign record_degree_o = bypass ? done_degree_i : slot_q[rd_slot_q].degree;
  assign pop = record_valid_o && record_ready_i;

  always_ff @(posedge clk_i) begin
    if (done_valid_i) begin
      slot_q[wr_slot_q] <= '{record: scaled, degree: done_degree_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q <= '0;
      rd_slot_q <= '0;
      fill_q <= '0;
      check_we_q <= 1'b0;
      check_waddr_q <= '0;
      check_slot_q <= '0;
    end else begin
      if (done_valid_i) begin
        wr_slot_q <= wr_slot_q + 1'b1;
      end
      if (pop) begin
        rd_slot_q <= rd_slot_q + 1'b1;
      end
      fill_q <= fill_q + FillWidth'(done_valid_i) - FillWidth'(pop);
      check_we_q <= done_valid_i;
      if (done_valid_i) begin
        check_waddr_q <= done_layer_i;
        check_slot_q  <= wr_slot_q;
      end
    end
  end

  assign check_we_o = check_we_q;
  assign check_waddr_o = check_waddr_q;
  assign check_wdata_o = slot_q[check_slot_q].record;

  // failed checks: lanes of eight, then sums of four, then the total
  assign fails = done_fail_i & lane_mask_i;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      logic [7:0] bits;
      logic [3:0][1:0] pairs;
      logic [1:0][2:0] halves;
      bits = '0;
      for (int unsigned b = 0; b < 8; b++) begin
        if (8 * g + b < Lanes) begin
          bits[b] = fails[8*g+b];
        end
      end
      for (int unsigned p = 0; p < 4; p++) begin
        pairs[p] = 2'(bits[2*p]) + 2'(bits[2*p+1]);
      end
      for (int unsigned h = 0; h < 2; h++) begin
        halves[h] = 3'(pairs[2*h]) + 3'(pairs[2*h+1]);
      end
      group_count[g] = 4'(halves[0]) + 4'(halves[1]);
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < Quads; q++) begin
      logic [3:0][3:0] parts;
      parts = '0;
      for (int unsigned p = 0; p < 4; p++) begin
        if (4 * q + p < Groups) begin
          parts[p] = group_count_q[4*q+p];
        end
      end
      quad_count[q] = (6'(parts[0]) + 6'(parts[1])) + (6'(parts[2]) + 6'(parts[3]));
    end
  end

  always_comb begin
    logic [3:0][5:0] parts;
    parts = '0;
    for (int unsigned q = 0; q < Quads; q++) begin
      parts[q] = quad_count_q[q];
    end
    total_count = (LaneCountWidth'(parts[0]) + LaneCountWidth'(parts[1])) +
        (LaneCountWidth'(parts[2]) + LaneCountWidth'(parts[3]));
  end

  always_ff @(posedge clk_i) begin
    group_count_q <= group_count;
    quad_count_q  <= quad_count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= '0;
      check_fails_q <= '0;
    end else begin
      count_valid_q <= {count_valid_q[1:0], done_valid_i};
      if (count_valid_q[1]) begin
        check_fails_q <= total_count;
      end
    end
  end

  assign check_valid_o = count_valid_q[2];
  assign check_fails_o = check_fails_q;

  // checks
  if (Quads > 4) begin : gen_lanes_check
    $error("atd_ldpc_lpu_final: the failed check count takes at most 128 lanes");
  end

  `ATD_ASSERT(QueueNoOverflow, done_valid_i |-> 32'(fill_q) < FinalDepth || pop, clk_i, rst_ni)
  `ATD_ASSERT(QueueNoUnderflow, pop |-> fill_q != '0 || done_valid_i, clk_i, rst_ni)
  `ATD_ASSERT(QueueFillInRange, 32'(fill_q) <= FinalDepth, clk_i, rst_ni)
  `ATD_ASSERT(SettingsStable, done_valid_i |-> $stable({algorithm_i, scale_i, offset_i}), clk_i,
              rst_ni)
  `ATD_ASSERT(DegreeLegal, done_valid_i |-> done_degree_i != '0 && 32'(done_degree_i) <= MaxDegree,
              clk_i, rst_ni)

  `ATD_COVER(FinalQueueFull, 32'(fill_q) == FinalDepth, clk_i, rst_ni)
  `ATD_COVER(RecordWaits, record_valid_o && !record_ready_i, clk_i, rst_ni)

endmodule
