module atd_ldpc_in
  import atd_ldpc_pkg::*;
#(
    parameter int unsigned Lanes    = 96,
    parameter int unsigned LlrWidth = 8
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // channel llrs in
    input  logic         [     AxisDataWidth-1:0] s_axis_tdata_i,
    input  logic                                  s_axis_tvalid_i,
    output logic                                  s_axis_tready_o,
    input  logic                                  s_axis_tlast_i,
    input  logic         [          TagWidth-1:0] s_axis_tid_i,
    input  logic                                  s_axis_tuser_i,
    // jobs from the queue
    input  logic                                  job_valid_i,
    output logic                                  job_ready_o,
    input  ldpc_job_t                             job_i,
    input  logic                                  abort_valid_i,
    input  tag_t                                  abort_tag_i,
    input  tag_t         [         DescDepth-1:0] queue_tags_i,
    input  logic         [         DescDepth-1:0] queue_valid_i,
    output logic                                  reserve_valid_o,
    output tag_t                                  reserve_tag_o,
    output logic                                  release_valid_o,
    output tag_t                                  release_tag_o,
    output logic                                  stray_o,
    // app buffers
    input  logic         [        NumBuffers-1:0] buf_free_i,
    output logic                                  load_start_o,
    output logic                                  load_done_o,
    output logic                                  load_cancel_o,
    output buffer_t                               load_buffer_o,
    output logic                                  load_we_o,
    output app_addr_t                             load_addr_o,
    output logic         [Lanes*(LlrWidth+2)-1:0] load_wdata_o,
    // loaded jobs to the decode controller
    output logic                                  loaded_valid_o,
    input  logic                                  loaded_ready_i,
    output ldpc_loaded_t                          loaded_o,
    // records of aborted loading jobs
    output logic                                  cpl_valid_o,
    input  logic                                  cpl_ready_i,
    output ldpc_status_t                          cpl_o
);

  `include "atd_assert.svh"

  localparam int unsigned ProductWidth = ColumnWidth + LiftWidth;

  typedef enum logic [2:0] {
    StIdle,
    StPrep,
    StClaim,
    StLoad,
    StToken,
    StAbort
  } state_e;

  state_e state_d, state_q;
  ldpc_job_t job_q;
  logic job_error_q;
  logic started_q;
  logic start_q;
  logic aborted_q;
  buffer_t buf_q;
  logic [ProductWidth-1:0] info_product_q;
  logic offered_q;

  logic held_q;
  logic loaded_valid_q;
  ldpc_loaded_t loaded_q;
  logic cpl_valid_q;
  ldpc_status_t cpl_q;
  logic reserve_q;
  tag_t reserve_tag_q;

  logic take;
  logic take_error;
  logic abort_at_take;
  logic abort_hit;
  logic abort_load;
  logic abort_late;
  logic free_any;
  buffer_t free_buf;
  logic claim;
  logic token_free;
  logic move;
  logic handoff;
  ldpc_loaded_t token;
  ldpc_status_t record;
  bit_count_t info_llrs;

  tag_t tag_query;
  logic [DescDepth-1:0] queue_match;
  logic tag_queued;

  logic frame_ended;
  logic frame_length_error;
  count_t saturated_count;
  count_t erased_count;
  logic beat_valid;
  logic beat_ready;
  logic [AxisLanes-1:0][LlrWidth-1:0] beat;
  logic [4:0] beat_lanes;
  logic pack_done;

  // job intake
  assign job_ready_o = (state_q == StIdle) && !cpl_valid_q;
  assign take = job_valid_i && job_ready_o;
  assign take_error = job_i.error != ErrNone;
  assign abort_at_take = abort_valid_i && (abort_tag_i == job_i.desc.tag) && !take_error;

  // aborts of the job held, before and after the end of its packet
  assign abort_hit = abort_valid_i && (abort_tag_i == job_q.desc.tag) && !job_error_q;
  assign abort_load = abort_hit &&
      ((state_q inside {StPrep, StClaim}) || (state_q == StLoad && !frame_ended));
  assign abort_late = abort_hit && ((state_q == StLoad && frame_ended) || state_q == StToken);

  // buffer claim
  always_comb begin
    free_any = 1'b0;
    free_buf = '0;
    for (int b = NumBuffers - 1; b >= 0; b--) begin
      if (buf_free_i[b]) begin
        free_any = 1'b1;
        free_buf = buffer_t'(b);
      end
    end
  end

  assign claim = (state_q == StClaim) && free_any && !abort_load;
  assign info_llrs = bit_count_t'(info_product_q - ProductWidth'(job_q.desc.fillers));

  // hand-over to the decode controller
  assign token_free = !held_q || handoff;
  assign move = token_free && ((state_q == StLoad && pack_done) || state_q == StToken);
  assign handoff = loaded_valid_q && loaded_ready_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (take) begin
          if (take_error) begin
            state_d = StToken;
          end else if (abort_at_take) begin
            state_d = StAbort;
          end else begin
            state_d = StPrep;
          end
        end
      end
      StPrep:  state_d = StClaim;
      StClaim: begin
        if (claim) begin
          state_d = StLoad;
        end
      end
      StLoad: begin
        if (pack_done) begin
          state_d = move ? StIdle : StToken;
        end
      end
      StToken: begin
        if (move) begin
          state_d = StIdle;
        end
      end
      StAbort: state_d = StIdle;
      default: state_d = StIdle;
    endcase
    if (abort_load) begin
      state_d = StAbort;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      job_q <= '0;
      job_error_q <= 1'b0;
      started_q <= 1'b0;
      start_q <= 1'b0;
      aborted_q <= 1'b0;
      buf_q <= '0;
      info_product_q <= '0;
      offered_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      offered_q <= job_valid_i;
      start_q   <= claim;
      if (take) begin
        job_q <= job_i;
        job_error_q <= take_error;
        started_q <= 1'b0;
        aborted_q <= 1'b0;
      end
      if (state_q == StPrep) begin
        info_product_q <= ProductWidth'(job_q.hdr.info_columns - job_q.desc.punct_columns) *
            ProductWidth'(job_q.hdr.lift);
      end
      if (claim) begin
        started_q <= 1'b1;
        buf_q <= free_buf;
      end
      if (abort_late) begin
        aborted_q <= 1'b1;
      end
    end
  end

  // The claim reaches the buffers a cycle late, which keeps the abort compare off the port.
  // The buffer state is not read again before the next job is taken.
  assign load_start_o  = start_q;
  assign load_buffer_o = buf_q;
  assign load_cancel_o = (state_q == StAbort) && started_q;
  assign load_done_o   = (state_q == StLoad) && pack_done;

  // tag of the head beat against the descriptor queue
  // An entry that an abort removes in this cycle still matches, which is harmless because no
  // beat is framed in a cycle of abort_valid_i.
  always_comb begin
    for (int unsigned i = 0; i < DescDepth; i++) begin
      queue_match[i] = queue_valid_i[i] && queue_tags_i[i] == tag_query;
    end
  end

  assign tag_queued = |queue_match;

  // framing, conditioning and counts
  atd_ldpc_in_frame #(
      .LlrWidth(LlrWidth)
  ) u_frame (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tid_i   (s_axis_tid_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .tag_query_o    (tag_query),
      .tag_queued_i   (tag_queued),
      .start_i        (claim),
      .clear_i        (abort_load),
      .hold_i         (abort_valid_i),
      .open_i         (state_q == StIdle && !offered_q),
      .tag_i          (job_q.desc.tag),
      .rescale_i      ($signed(job_q.desc.rescale)),
      .n_in_i         (job_q.desc.n_in),
      .ended_o        (frame_ended),
      .length_error_o (frame_length_error),
      .saturated_o    (saturated_count),
      .erased_o       (erased_count),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready),
      .beat_o         (beat),
      .beat_lanes_o   (beat_lanes),
      .stray_o        (stray_o),
      .release_valid_o(release_valid_o),
      .release_tag_o  (release_tag_o)
  );

  // packing into column words
  atd_ldpc_in_pack #(
      .Lanes   (Lanes),
      .LlrWidth(LlrWidth)
  ) u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (claim),
      .stop_i         (abort_load),
      .lift_i         (job_q.hdr.lift),
      .columns_i      (job_q.hdr.columns),
      .info_columns_i (job_q.hdr.info_columns),
      .punct_columns_i(job_q.desc.punct_columns),
      .fillers_i      (job_q.desc.fillers != '0),
      .info_llrs_i    (info_llrs),
      .ended_i        (frame_ended),
      .beat_valid_i   (beat_valid),
      .beat_ready_o   (beat_ready),
      .beat_i         (beat),
      .beat_lanes_i   (beat_lanes),
      .we_o           (load_we_o),
      .addr_o         (load_addr_o),
      .wdata_o        (load_wdata_o),
      .done_o         (pack_done)
  );

  // loaded job register
  always_comb begin
    token = '0;
    token.job = job_q;
    token.aborted = aborted_q || abort_late;
    if (!job_error_q) begin
      token.buffer = buf_q;
      token.saturated_count = saturated_count;
      token.erased_count = erased_count;
      token.length_error = frame_length_error;
    end
  end

  // The token is offered only after a cycle in which the controller was idle and took no
  // token, so it is taken in the cycle of the offer. An abort can then mark it while it waits
  // without changing an offer, and the controller applies an abort that meets the hand-over.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      loaded_valid_q <= 1'b0;
      loaded_q <= '0;
    end else begin
      loaded_valid_q <= (move || (held_q && !handoff)) && loaded_ready_i && !loaded_valid_q;
      if (move) begin
        held_q   <= 1'b1;
        loaded_q <= token;
      end else begin
        if (handoff) begin
          held_q <= 1'b0;
        end
        if (held_q && !loaded_valid_q && abort_valid_i &&
            abort_tag_i == loaded_q.job.desc.tag && loaded_q.job.error == ErrNone) begin
          loaded_q.aborted <= 1'b1;
        end
      end
    end
  end

  assign loaded_valid_o = loaded_valid_q;
  assign loaded_o = loaded_q;

  // record of an aborted loading job, counts settled one cycle after the abort
  always_comb begin
    record = '0;
    record.tag = job_q.desc.tag;
    record.result = ResAborted;
    if (started_q) begin
      record.saturated_count = saturated_count;
      record.erased_count = erased_count;
    end
    record.profile = job_q.desc.profile;
    record.locked  = job_q.locked;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_q <= '0;
    end else begin
      if (state_q == StAbort) begin
        cpl_valid_q <= 1'b1;
        cpl_q <= record;
      end else if (cpl_ready_i) begin
        cpl_valid_q <= 1'b0;
      end
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;

  // tag reservations, for jobs that end without taking their whole packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q <= 1'b0;
      reserve_tag_q <= '0;
    end else begin
      reserve_q <= (take && take_error) || (state_q == StAbort);
      reserve_tag_q <= take ? job_i.desc.tag : job_q.desc.tag;
    end
  end

  assign reserve_valid_o = reserve_q;
  assign reserve_tag_o   = reserve_tag_q;

  `ATD_ASSERT(OfferedTokenStable, loaded_valid_o && !loaded_ready_i |=> loaded_valid_o && $stable
                                  (loaded_o), clk_i, rst_ni)
  `ATD_ASSERT(OfferTakenAtOnce, loaded_valid_o |-> loaded_ready_i, clk_i, rst_ni)
  `ATD_ASSERT(OfferOfHeldToken, loaded_valid_q |-> held_q, clk_i, rst_ni)
  `ATD_ASSERT(CplHeld, cpl_valid_q && !cpl_ready_i |=> cpl_valid_q && $stable(cpl_q), clk_i, rst_ni)
  `ATD_ASSERT(StartWhileLoading, load_start_o |-> state_q == StLoad, clk_i, rst_ni)
  `ATD_ASSERT(PackDoneWhileLoading, pack_done |-> state_q == StLoad, clk_i, rst_ni)
  `ATD_ASSERT(PackDoneAfterPacket, pack_done |-> frame_ended, clk_i, rst_ni)
  `ATD_ASSERT(WritesWhileLoading, load_we_o |-> state_q inside {StLoad, StAbort}, clk_i, rst_ni)
  `ATD_ASSERT(ErrorJobsIgnoreAborts, job_error_q |-> !abort_load && !abort_late, clk_i, rst_ni)
  `ATD_ASSERT(OneRecordPending, state_q == StAbort |-> !cpl_valid_q, clk_i, rst_ni)
  `ATD_ASSERT(
      CountsWithinPacket,
      started_q && state_q == StLoad |-> 32'(saturated_count) <= 32'(job_q.desc.n_in) && 32'(erased_count) <= 32'(job_q.desc.n_in),
      clk_i, rst_ni)
  `ATD_ASSERT(OneQueueMatch, $onehot0(queue_match), clk_i, rst_ni)
  `ATD_ASSERT_KNOWN(ReadyKnown, s_axis_tready_o, clk_i, rst_ni)
  `ATD_COVER(AbortWhileClaiming, abort_load && state_q == StClaim, clk_i, rst_ni)
  `ATD_COVER(AbortWhileLoading, abort_load && state_q == StLoad, clk_i, rst_ni)
  `ATD_COVER(AbortAfterPacket, abort_late, clk_i, rst_ni)
  `ATD_COVER(BuffersBusy, state_q == StClaim && !free_any, clk_i, rst_ni)

endmodule
