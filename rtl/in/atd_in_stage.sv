`include "atd_assert.svh"

module atd_in_stage
  import atd_pkg::*;
#(
    parameter int unsigned NumEngines  = 8,
    parameter int unsigned WindowLen   = 32,
    parameter int unsigned LlrWidth    = 8,
    // the parameter narrows the package limit of the same name
    // verilator lint_off VARHIDDEN
    parameter int unsigned MaxBlockLen = 16384
    // verilator lint_on VARHIDDEN
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic        [AxisDataWidth-1:0] s_axis_tdata_i,
    input  logic                            s_axis_tvalid_i,
    output logic                            s_axis_tready_o,
    input  logic                            s_axis_tlast_i,
    input  logic        [     TagWidth-1:0] s_axis_tid_i,
    input  logic                            s_axis_tuser_i,
    input  logic                            job_valid_i,
    output logic                            job_ready_o,
    input  job_desc_t                       job_i,
    // only the valid bits decide a table error
    // verilator lint_off UNUSEDSIGNAL
    input  tbl_status_t                     tbl_status_i,
    // verilator lint_on UNUSEDSIGNAL
    input  block_len_t                      tbl_len_i            [         2],
    output tag_t                            query_tag_o,
    input  logic                            query_queued_i,
    input  logic                            abort_valid_i,
    input  tag_t                            abort_tag_i,
    output logic                            loaded_valid_o,
    input  logic                            loaded_ready_i,
    output job_loaded_t                     loaded_o,
    input  logic                            chan_release_i,
    input  logic                            chan_release_buf_i,
    input  logic                            chan_buf_i,
    input  logic        [   NumEngines-1:0] chan_rd_en_i,
    input  offset_t                         chan_rd_addr_i       [NumEngines],
    output chan_step_t                      chan_rd_data_o       [NumEngines],
    output tail_llrs_t                      tail_o,
    output logic                            stray_o,
    output logic                            stray_tlast_o,
    output tag_t                            stray_tid_o,
    output logic                            tag_reserve_o,
    output tag_t                            tag_reserve_tag_o,
    output logic                            abort_cpl_valid_o,
    input  logic                            abort_cpl_ready_i,
    output job_status_t                     abort_cpl_o,
    output logic                            abort_cpl_table_sel_o
);

  localparam int unsigned GroupSteps = 8;
  localparam int unsigned SegMax =
      WindowLen * ((MaxBlockLen + NumEngines * WindowLen - 1) / (NumEngines * WindowLen));
  localparam int unsigned WordWidth = $clog2(SegMax / GroupSteps);
  localparam int unsigned MaxLlrs = 3 * MaxBlockLen + TailLlrs;
  localparam int unsigned BeatWidth = $clog2((MaxLlrs + AxisLanes - 1) / AxisLanes);
  localparam int unsigned HeadWidth = AxisDataWidth + TagWidth + 2;
  localparam int unsigned AbortWidth = $bits(job_status_t) + 1;

  typedef enum logic [2:0] {
    StIdle,
    StStart,
    StPrep,
    StLoad,
    StDone,
    StAbort
  } state_e;

  typedef enum logic [1:0] {
    BufFree,
    BufLoading,
    BufLoaded,
    BufDecoding
  } buf_state_e;

  typedef struct packed {
    logic last;
    tag_t tid;
    logic user;
    logic [AxisDataWidth-1:0] data;
  } head_t;

  // job being loaded
  state_e state_d, state_q;
  job_desc_t desc_q;
  logic config_error_q;
  logic table_error_q;
  logic buf_q;
  logic started_q;
  logic seg_done_q;
  logic len_done_q;

  // job waiting for the iteration controller
  logic out_valid_q;
  job_loaded_t out_job_q;
  logic out_abort_q;

  buf_state_e buf_state_d[2];
  buf_state_e buf_state_q[2];

  logic ready_en_q;
  logic reserve_q;
  tag_t reserve_tag_q;

  // input queue
  logic head_in_ready;
  logic head_valid;
  logic head_pop;
  head_t head_in;
  head_t head;

  // units
  logic seg_start;
  logic seg_busy;
  logic seg_done;
  block_len_t seg_len;
  logic [EngineIdxWidth:0] num_active;
  logic len_done;
  count_t llr_count;
  logic [BeatWidth-1:0] last_beat;
  logic [4:0] last_lanes;
  logic frame_ended;
  logic frame_length_error;
  count_t saturated_count;
  count_t erased_count;
  logic beat_valid;
  logic beat_ready;
  logic [AxisLanes-1:0][LlrWidth-1:0] beat;
  logic wr_en;
  bank_t wr_bank;
  logic [WordWidth-1:0] wr_word;
  logic [GroupSteps-1:0][2:0][LlrWidth-1:0] wr_data;
  logic tail_wr;
  logic [TailLlrs-1:0][LlrWidth-1:0] tail_data;
  logic load_done;

  // abort completions
  logic abort_push;
  logic abort_push_ready;
  logic [AbortWidth-1:0] abort_push_data;
  logic [AbortWidth-1:0] abort_pop_data;
  logic [1:0] abort_count;
  job_status_t abort_status;

  logic take;
  logic job_error;
  logic taken_config_error;
  logic taken_table_error;
  logic abort_load;
  logic abort_out;
  logic handoff;
  logic move;
  logic free_found;
  logic free_buf;
  logic load_begin;
  logic [1:0] loading;
  job_loaded_t out_job_d;

  // input beats enter a two-entry queue so that tready comes from a flop
  assign head_in = '{
          last: s_axis_tlast_i,
          tid: s_axis_tid_i,
          user: s_axis_tuser_i,
          data: s_axis_tdata_i
      };
  assign s_axis_tready_o = ready_en_q && head_in_ready;

  atd_fifo #(
      .Width(HeadWidth),
      .Depth(2)
  ) u_head_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (s_axis_tvalid_i && ready_en_q),
      .in_ready_o (head_in_ready),
      .in_data_i  (head_in),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      // verilator lint_off PINCONNECTEMPTY
      // the ready output already tells whether the queue is full
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // job intake
  assign job_error = config_error_q || table_error_q;
  assign job_ready_o = ready_en_q && (state_q == StIdle) && !seg_busy && (abort_count == '0) && !abort_valid_i;
  assign take = job_valid_i && job_ready_o;

  assign taken_config_error = desc_config_error(job_i, block_len_t'(MaxBlockLen));
  assign taken_table_error = !tbl_status_i.valid[job_i.word0.table_sel] ||
                             (tbl_len_i[job_i.word0.table_sel] != job_i.word0.block_len);

  // an aborted job leaves at once, jobs with an error are not affected
  assign abort_load = abort_valid_i && (abort_tag_i == desc_q.word1.tag) && !job_error &&
                      (state_q inside {StStart, StPrep, StLoad, StDone});
  assign abort_out = abort_valid_i && out_valid_q && (abort_tag_i == out_job_q.desc.word1.tag) &&
                     !out_job_q.config_error && !out_job_q.table_error;

  // buffer allocation
  assign free_found = (buf_state_q[0] == BufFree) || (buf_state_q[1] == BufFree);
  assign free_buf = buf_state_q[0] != BufFree;
  assign load_begin = (state_q == StPrep) && !abort_load && seg_done_q && len_done_q && free_found;
  assign move = (state_q == StDone) && !abort_load && !out_valid_q && !out_abort_q;
  assign seg_start = (state_q == StStart) && !job_error;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (take) begin
          state_d = StStart;
        end
      end
      StStart: begin
        state_d = job_error ? StDone : StPrep;
      end
      StPrep: begin
        if (load_begin) begin
          state_d = StLoad;
        end
      end
      StLoad: begin
        if (load_done) begin
          state_d = StDone;
        end
      end
      StDone: begin
        if (move) begin
          state_d = StIdle;
        end
      end
      StAbort: begin
        state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
    if (abort_load) begin
      state_d = StAbort;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      desc_q <= '0;
      config_error_q <= 1'b0;
      table_error_q <= 1'b0;
      buf_q <= 1'b0;
      started_q <= 1'b0;
      seg_done_q <= 1'b0;
      len_done_q <= 1'b0;
      ready_en_q <= 1'b0;
    end else begin
      state_q <= state_d;
      ready_en_q <= 1'b1;
      if (take) begin
        desc_q <= job_i;
        config_error_q <= taken_config_error;
        table_error_q <= !taken_config_error && taken_table_error;
        started_q <= 1'b0;
        seg_done_q <= 1'b0;
        len_done_q <= 1'b0;
      end
      if (seg_done && state_q == StPrep) begin
        seg_done_q <= 1'b1;
      end
      if (len_done && state_q == StPrep) begin
        len_done_q <= 1'b1;
      end
      if (load_begin) begin
        buf_q <= free_buf;
        started_q <= 1'b1;
      end
    end
  end

  // segment length and packet length
  atd_seg_calc #(
      .NumEngines(NumEngines),
      .WindowLen (WindowLen)
  ) u_seg_calc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (seg_start),
      .block_len_i (desc_q.word0.block_len),
      .busy_o      (seg_busy),
      .done_o      (seg_done),
      .seg_len_o   (seg_len),
      .num_active_o(num_active)
  );

  atd_in_len #(
      .MaxBlockLen(MaxBlockLen),
      .BeatWidth  (BeatWidth)
  ) u_len (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (seg_start),
      .block_len_i (desc_q.word0.block_len),
      .terminated_i(desc_q.word0.terminated),
      .period_m1_i (desc_q.word1.punct_period_m1),
      .mask_i      (desc_q.punct_mask),
      .done_o      (len_done),
      .llr_count_o (llr_count),
      .last_beat_o (last_beat),
      .last_lanes_o(last_lanes)
  );

  // framing, conditioning and counts
  atd_in_frame #(
      .LlrWidth (LlrWidth),
      .BeatWidth(BeatWidth)
  ) u_frame (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .head_valid_i  (head_valid),
      .head_pop_o    (head_pop),
      .head_data_i   (head.data),
      .head_last_i   (head.last),
      .head_tid_i    (head.tid),
      .head_user_i   (head.user),
      .query_tag_o   (query_tag_o),
      .query_queued_i(query_queued_i),
      .start_i       (load_begin),
      .stop_i        (abort_load),
      .hold_i        (abort_valid_i),
      .tag_i         (desc_q.word1.tag),
      .rescale_i     (desc_q.word1.rescale),
      .last_beat_i   (last_beat),
      .last_lanes_i  (last_lanes),
      .ended_o       (frame_ended),
      .length_error_o(frame_length_error),
      .saturated_o   (saturated_count),
      .erased_o      (erased_count),
      .beat_valid_o  (beat_valid),
      .beat_ready_i  (beat_ready),
      .beat_o        (beat),
      .stray_o       (stray_o),
      .stray_tlast_o (stray_tlast_o),
      .stray_tid_o   (stray_tid_o)
  );

  // depuncturing into the channel buffer
  atd_depuncture #(
      .NumEngines (NumEngines),
      .WindowLen  (WindowLen),
      .LlrWidth   (LlrWidth),
      .MaxBlockLen(MaxBlockLen),
      .GroupSteps (GroupSteps)
  ) u_depuncture (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (load_begin),
      .clear_i     (abort_load),
      .block_len_i (desc_q.word0.block_len),
      .terminated_i(desc_q.word0.terminated),
      .period_m1_i (desc_q.word1.punct_period_m1),
      .mask_i      (desc_q.punct_mask),
      .seg_len_i   (seg_len),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .wr_en_o     (wr_en),
      .wr_bank_o   (wr_bank),
      .wr_word_o   (wr_word),
      .wr_data_o   (wr_data),
      .tail_wr_o   (tail_wr),
      .tail_data_o (tail_data),
      .done_o      (load_done)
  );

  for (genvar b = 0; b < 2; b++) begin : gen_loading
    assign loading[b] = buf_state_q[b] == BufLoading;
  end

  atd_chan_mem #(
      .NumEngines (NumEngines),
      .WindowLen  (WindowLen),
      .LlrWidth   (LlrWidth),
      .MaxBlockLen(MaxBlockLen),
      .GroupSteps (GroupSteps)
  ) u_chan_mem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .loading_i     (loading),
      .wr_en_i       (wr_en),
      .wr_buf_i      (buf_q),
      .wr_bank_i     (wr_bank),
      .wr_word_i     (wr_word),
      .wr_data_i     (wr_data),
      .tail_clear_i  (load_begin),
      .tail_wr_i     (tail_wr),
      .tail_buf_i    (load_begin ? free_buf : buf_q),
      .tail_data_i   (tail_data),
      .chan_buf_i    (chan_buf_i),
      .chan_rd_en_i  (chan_rd_en_i),
      .chan_rd_addr_i(chan_rd_addr_i),
      .chan_rd_data_o(chan_rd_data_o),
      .tail_o        (tail_o)
  );

  // channel buffer states
  assign handoff = loaded_valid_o && loaded_ready_i;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      buf_state_d[b] = buf_state_q[b];
      unique case (buf_state_q[b])
        BufFree: begin
          if (load_begin && (free_buf == 1'(b))) begin
            buf_state_d[b] = BufLoading;
          end
        end
        BufLoading: begin
          if (state_q == StAbort) begin
            buf_state_d[b] = BufFree;
          end else if (move) begin
            buf_state_d[b] = BufLoaded;
          end
        end
        BufLoaded: begin
          if (abort_out) begin
            buf_state_d[b] = BufFree;
          end else if (handoff) begin
            buf_state_d[b] = BufDecoding;
          end
        end
        BufDecoding: begin
          if (chan_release_i && (chan_release_buf_i == 1'(b))) begin
            buf_state_d[b] = BufFree;
          end
        end
        default: buf_state_d[b] = BufFree;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_state_q[0] <= BufFree;
      buf_state_q[1] <= BufFree;
    end else begin
      buf_state_q[0] <= buf_state_d[0];
      buf_state_q[1] <= buf_state_d[1];
    end
  end

  // loaded job register
  always_comb begin
    out_job_d = '0;
    out_job_d.desc = desc_q;
    out_job_d.config_error = config_error_q;
    out_job_d.table_error = table_error_q;
    if (!job_error) begin
      out_job_d.length_error = frame_length_error;
      out_job_d.chan_buf = buf_q;
      out_job_d.seg_len = seg_len;
      out_job_d.num_active = num_active;
      out_job_d.saturated_count = saturated_count;
      out_job_d.erased_count = erased_count;
    end
  end

  // an abort pulse holds the handoff back for one cycle so that it never meets a take
  assign loaded_valid_o = out_valid_q && !abort_valid_i;
  assign loaded_o = out_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_job_q   <= '0;
      out_abort_q <= 1'b0;
    end else begin
      out_abort_q <= abort_out;
      if (move) begin
        out_valid_q <= 1'b1;
        out_job_q   <= out_job_d;
      end else if (handoff || abort_out) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // completions of aborted jobs, one cycle after the abort
  always_comb begin
    abort_status = '0;
    if (state_q == StAbort) begin
      abort_status.word0.tag = desc_q.word1.tag;
      if (started_q) begin
        abort_status.word0.length_error = frame_length_error;
        abort_status.word1.saturated_count = saturated_count;
        abort_status.word1.erased_count = erased_count;
      end
    end else begin
      abort_status.word0.tag = out_job_q.desc.word1.tag;
      abort_status.word0.length_error = out_job_q.length_error;
      abort_status.word1.saturated_count = out_job_q.saturated_count;
      abort_status.word1.erased_count = out_job_q.erased_count;
    end
    abort_status.word0.result = ResAborted;
  end

  assign abort_push = (state_q == StAbort) || out_abort_q;
  assign abort_push_data = {
    (state_q == StAbort) ? desc_q.word0.table_sel : out_job_q.desc.word0.table_sel, abort_status
  };

  atd_fifo #(
      .Width(AbortWidth),
      .Depth(2)
  ) u_abort_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (abort_push),
      .in_ready_o (abort_push_ready),
      .in_data_i  (abort_push_data),
      .out_valid_o(abort_cpl_valid_o),
      .out_ready_i(abort_cpl_ready_i),
      .out_data_o (abort_pop_data),
      .count_o    (abort_count)
  );

  assign abort_cpl_o = abort_pop_data[$bits(job_status_t)-1:0];
  assign abort_cpl_table_sel_o = abort_pop_data[AbortWidth-1];

  // tag reservation, for jobs that end before taking their whole packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q <= 1'b0;
      reserve_tag_q <= '0;
    end else begin
      reserve_q <= ((state_q == StStart) && job_error) ||
                   ((state_q == StAbort) && !(started_q && frame_ended));
      reserve_tag_q <= desc_q.word1.tag;
    end
  end

  assign tag_reserve_o = reserve_q;
  assign tag_reserve_tag_o = reserve_tag_q;

  // stream handshake from the source
  `ATD_ASSUME(InputHeld, s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i && $stable
                         ({s_axis_tdata_i, s_axis_tlast_i, s_axis_tid_i, s_axis_tuser_i}), clk_i,
              rst_ni)
  `ATD_ASSERT_KNOWN(InputValidKnown, s_axis_tvalid_i, clk_i, rst_ni)
  `ATD_ASSERT_KNOWN(ReadyKnown, s_axis_tready_o, clk_i, rst_ni)

  // loaded job handshake
  `ATD_ASSERT(LoadedHeld, out_valid_q && !loaded_ready_i && !abort_out |=> out_valid_q && $stable
                          (out_job_q), clk_i, rst_ni)
  `ATD_ASSERT(
      LoadedBufferState,
      out_valid_q && !out_job_q.config_error && !out_job_q.table_error |-> buf_state_q[out_job_q.chan_buf] == BufLoaded,
      clk_i, rst_ni)

  // channel buffers
  `ATD_ASSERT(WriteToLoadingBuffer, wr_en || tail_wr |-> buf_state_q[buf_q] == BufLoading, clk_i,
              rst_ni)
  `ATD_ASSERT(NoWriteWhileDecoding, wr_en |-> !((|chan_rd_en_i) && chan_buf_i == buf_q), clk_i,
              rst_ni)
  `ATD_ASSERT(ReadDecodingBuffer, |chan_rd_en_i |-> buf_state_q[chan_buf_i] == BufDecoding, clk_i,
              rst_ni)
  `ATD_ASSERT(ReleaseDecodingBuffer,
              chan_release_i |-> buf_state_q[chan_release_buf_i] == BufDecoding, clk_i, rst_ni)

  // aborts and counts
  `ATD_ASSERT(AbortQueueRoom, abort_push |-> abort_push_ready, clk_i, rst_ni)
  `ATD_ASSERT(OneAbortPush, !((state_q == StAbort) && out_abort_q), clk_i, rst_ni)
  `ATD_ASSERT(
      CountsBounded,
      started_q && (state_q inside {StLoad, StDone}) |-> (32'(saturated_count) + 32'(erased_count)) <= 32'(llr_count),
      clk_i, rst_ni)
  `ATD_ASSERT(DoneOnlyWhileLoading, load_done |-> state_q == StLoad, clk_i, rst_ni)
  `ATD_COVER(AbortWhileLoading, abort_load && state_q == StLoad, clk_i, rst_ni)
  `ATD_COVER(AbortLoadedJob, abort_out, clk_i, rst_ni)
  `ATD_COVER(ChannelBuffersFull, state_q == StPrep && seg_done_q && len_done_q && !free_found,
             clk_i, rst_ni)

endmodule
