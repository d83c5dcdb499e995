`include "atd_assert.svh"

module atd_in_frame
  import atd_pkg::*;
#(
    parameter int unsigned LlrWidth  = 8,
    parameter int unsigned BeatWidth = 12
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          head_valid_i,
    output logic                                          head_pop_o,
    input  logic        [AxisDataWidth-1:0]               head_data_i,
    input  logic                                          head_last_i,
    input  tag_t                                          head_tid_i,
    input  logic                                          head_user_i,
    output tag_t                                          query_tag_o,
    input  logic                                          query_queued_i,
    input  logic                                          start_i,
    input  logic                                          stop_i,
    input  logic                                          hold_i,
    input  tag_t                                          tag_i,
    input  logic signed [ RescaleWidth-1:0]               rescale_i,
    input  logic        [    BeatWidth-1:0]               last_beat_i,
    input  logic        [              4:0]               last_lanes_i,
    output logic                                          ended_o,
    output logic                                          length_error_o,
    output count_t                                        saturated_o,
    output count_t                                        erased_o,
    output logic                                          beat_valid_o,
    input  logic                                          beat_ready_i,
    output logic        [    AxisLanes-1:0][LlrWidth-1:0] beat_o,
    output logic                                          stray_o,
    output logic                                          stray_tlast_o,
    output tag_t                                          stray_tid_o
);

  typedef enum logic [1:0] {
    StIdle,
    StWait,
    StPacket,
    StFill
  } state_e;

  typedef logic [AxisLanes-1:0][LlrWidth-1:0] llr_beat_t;

  state_e state_d, state_q;
  logic [BeatWidth-1:0] beat_idx_d, beat_idx_q;
  logic ended_d, ended_q;
  logic length_error_d, length_error_q;
  tag_t tag_q;
  logic signed [RescaleWidth-1:0] rescale_q;
  logic [BeatWidth-1:0] last_beat_q;
  logic [4:0] last_lanes_q;

  logic beat_valid_q;
  llr_beat_t beat_q;
  logic fresh_q;
  logic [AxisLanes-1:0] saturated_q;
  logic [AxisLanes-1:0] erased_q;
  count_t saturated_count_q;
  count_t erased_count_q;
  logic fill_count_q;

  logic query_same_q;

  logic stray_q;
  logic stray_tlast_q;
  tag_t stray_tid_q;

  logic slot_free;
  logic last_beat;
  logic [AxisLanes-1:0] lane_mask;
  llr_beat_t cond_llrs;
  logic [AxisLanes-1:0] cond_saturated;
  logic [AxisLanes-1:0] cond_erased;
  logic take_data;
  logic take_fill;
  logic discard;
  count_t fill_llrs;
  logic [$clog2(AxisLanes+1)-1:0] saturated_lanes;
  logic [$clog2(AxisLanes+1)-1:0] erased_lanes;

  assign slot_free   = !beat_valid_q || beat_ready_i;
  assign last_beat   = beat_idx_q == last_beat_q;
  assign query_tag_o = head_tid_i;

  // lanes holding llrs below n
  always_comb begin
    for (int unsigned lane = 0; lane < AxisLanes; lane++) begin
      lane_mask[lane] = !last_beat || (lane < 32'(last_lanes_q));
    end
  end

  atd_in_cond #(
      .LlrWidth(LlrWidth)
  ) u_cond (
      .lanes_i    (head_data_i),
      .rescale_i  (rescale_q),
      .lane_mask_i(lane_mask),
      .llrs_o     (cond_llrs),
      .saturated_o(cond_saturated),
      .erased_o   (cond_erased)
  );

  // framing by tag
  always_comb begin
    state_d = state_q;
    beat_idx_d = beat_idx_q;
    ended_d = ended_q;
    length_error_d = length_error_q;
    take_data = 1'b0;
    take_fill = 1'b0;
    discard = 1'b0;

    if (stop_i) begin
      state_d = StIdle;
    end else if (start_i) begin
      state_d = StWait;
      beat_idx_d = '0;
      ended_d = 1'b0;
      length_error_d = 1'b0;
    end else if (!hold_i) begin
      unique case (state_q)
        StIdle: begin
          discard = head_valid_i && !head_user_i;
        end
        StWait: begin
          if (head_valid_i && head_user_i && head_tid_i == tag_q) begin
            take_data = slot_free;
          end else if (head_valid_i && head_user_i && query_same_q && query_queued_i) begin
            // the packet was lost, the beat stays for the next job
            state_d = StFill;
            ended_d = 1'b1;
            length_error_d = 1'b1;
          end else begin
            // the queue answers for the tag of the previous cycle, so a new first beat waits one
            // cycle before it is discarded
            discard = head_valid_i && (query_same_q || !head_user_i);
          end
        end
        StPacket: begin
          if (head_valid_i && head_user_i) begin
            state_d = StFill;
            ended_d = 1'b1;
            length_error_d = 1'b1;
          end else if (head_valid_i && head_tid_i == tag_q) begin
            take_data = slot_free;
          end else begin
            discard = head_valid_i;
          end
        end
        StFill: begin
          take_fill = slot_free;
        end
        default: state_d = StIdle;
      endcase

      if (take_data) begin
        beat_idx_d = beat_idx_q + 1'b1;
        if (last_beat) begin
          state_d = StIdle;
          ended_d = 1'b1;
          length_error_d = length_error_q || !head_last_i;
        end else if (head_last_i) begin
          state_d = StFill;
          ended_d = 1'b1;
          length_error_d = 1'b1;
        end else begin
          state_d = StPacket;
        end
      end

      if (take_fill) begin
        beat_idx_d = beat_idx_q + 1'b1;
        if (last_beat) begin
          state_d = StIdle;
        end
      end
    end
  end

  assign head_pop_o = take_data || discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      beat_idx_q <= '0;
      ended_q <= 1'b0;
      length_error_q <= 1'b0;
      tag_q <= '0;
      rescale_q <= '0;
      last_beat_q <= '0;
      last_lanes_q <= '0;
    end else begin
      state_q <= state_d;
      beat_idx_q <= beat_idx_d;
      ended_q <= ended_d;
      length_error_q <= length_error_d;
      if (start_i) begin
        tag_q <= tag_i;
        rescale_q <= rescale_i;
        last_beat_q <= last_beat_i;
        last_lanes_q <= last_lanes_i;
      end
    end
  end

  // conditioned beat register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_q <= '0;
      fresh_q <= 1'b0;
      saturated_q <= '0;
      erased_q <= '0;
    end else begin
      fresh_q <= 1'b0;
      if (stop_i || start_i) begin
        beat_valid_q <= 1'b0;
      end else if (take_data || take_fill) begin
        beat_valid_q <= 1'b1;
        fresh_q <= 1'b1;
        beat_q <= take_data ? cond_llrs : '0;
        saturated_q <= take_data ? cond_saturated : '0;
        erased_q <= take_data ? cond_erased : '0;
      end else if (beat_ready_i) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  // counts, one cycle behind the beat register
  always_comb begin
    saturated_lanes = '0;
    erased_lanes = '0;
    for (int unsigned lane = 0; lane < AxisLanes; lane++) begin
      saturated_lanes = saturated_lanes + ($clog2(AxisLanes + 1))'(saturated_q[lane]);
      erased_lanes = erased_lanes + ($clog2(AxisLanes + 1))'(erased_q[lane]);
    end
  end

  // the whole fill is counted in the cycle after the packet ends, while beat_idx_q still names
  // the first filled beat, so that an abort during the fill reports all of it
  assign fill_llrs = fill_count_q ?
      ((count_t'(last_beat_q) - count_t'(beat_idx_q)) << 4) + count_t'(last_lanes_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_count_q <= 1'b0;
    end else begin
      fill_count_q <= (state_q != StFill) && (state_d == StFill);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_count_q <= '0;
      erased_count_q <= '0;
    end else if (start_i) begin
      saturated_count_q <= '0;
      erased_count_q <= '0;
    end else begin
      if (fresh_q) begin
        saturated_count_q <= saturated_count_q + count_t'(saturated_lanes);
      end
      if (fresh_q || fill_count_q) begin
        erased_count_q <= erased_count_q + (fresh_q ? count_t'(erased_lanes) : '0) + fill_llrs;
      end
    end
  end

  // the head of the previous cycle is still there, so the queue answer is for its tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_same_q <= 1'b0;
    end else begin
      query_same_q <= head_valid_i && !head_pop_o;
    end
  end

  // discarded beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q <= 1'b0;
      stray_tlast_q <= 1'b0;
      stray_tid_q <= '0;
    end else begin
      stray_q <= discard;
      if (discard) begin
        stray_tlast_q <= head_last_i;
        stray_tid_q   <= head_tid_i;
      end
    end
  end

  assign ended_o = ended_q;
  assign length_error_o = length_error_q;
  assign saturated_o = saturated_count_q;
  assign erased_o = erased_count_q;
  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;
  assign stray_o = stray_q;
  assign stray_tlast_o = stray_tlast_q;
  assign stray_tid_o = stray_tid_q;

  `ATD_ASSERT(BeatHeld,
              beat_valid_q && !beat_ready_i && !stop_i && !start_i |=> beat_valid_q && $stable
              (beat_q), clk_i, rst_ni)
  `ATD_ASSERT(PopOnlyValid, head_pop_o |-> head_valid_i, clk_i, rst_ni)
  `ATD_ASSERT(NoBeatPastEnd, (take_data || take_fill) |-> beat_idx_q <= last_beat_q, clk_i, rst_ni)
  `ATD_ASSERT(StartNotBusy, start_i |-> state_q == StIdle, clk_i, rst_ni)
  `ATD_ASSERT(FillCountedInFill, fill_count_q |-> state_q == StFill && !start_i, clk_i, rst_ni)
  `ATD_COVER(LostPacket, state_q == StWait && !take_data && state_d == StFill, clk_i, rst_ni)
  `ATD_COVER(PacketCutShort, state_q == StPacket && !take_data && state_d == StFill, clk_i, rst_ni)
  `ATD_COVER(EarlyTlast, take_data && !last_beat && head_last_i, clk_i, rst_ni)

endmodule
