module atd_ldpc_top
  import atd_ldpc_pkg::*;
#(
    parameter int unsigned LANES     = 96,
    parameter int unsigned LLR_WIDTH = 8
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // apb4
    input  logic [  ApbAddrWidth-1:0] paddr_i,
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic [  ApbDataWidth-1:0] pwdata_i,
    input  logic [ApbDataWidth/8-1:0] pstrb_i,
    input  logic [               2:0] pprot_i,
    output logic [  ApbDataWidth-1:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,
    // channel llrs in
    input  logic [ AxisDataWidth-1:0] s_axis_tdata_i,
    input  logic                      s_axis_tvalid_i,
    output logic                      s_axis_tready_o,
    input  logic                      s_axis_tlast_i,
    input  logic [      TagWidth-1:0] s_axis_tid_i,
    input  logic                      s_axis_tuser_i,
    // decisions out
    output logic [ AxisDataWidth-1:0] m_axis_tdata_o,
    output logic                      m_axis_tvalid_o,
    input  logic                      m_axis_tready_i,
    output logic                      m_axis_tlast_o,
    output logic [      TagWidth-1:0] m_axis_tid_o,
    output logic                      m_axis_tuser_o,
    output logic                      irq_o
);

  `include "atd_assert.svh"

  localparam int unsigned Lanes = LANES;
  localparam int unsigned LlrWidth = LLR_WIDTH;
  localparam int unsigned AppWidth = LlrWidth + 2;
  localparam int unsigned WordWidth = Lanes * AppWidth;

  logic rst_n;

  // profiles
  logic prof_hdr_we;
  logic prof_hdr_word;
  logic prof_entry_we;
  logic prof_validate;
  profile_t prof_cmd_profile;
  entry_idx_t prof_cmd_index;
  logic [ApbDataWidth-1:0] prof_cmd_data;
  prof_state_e prof_state[NumProfiles];
  prof_rule_e prof_rule[NumProfiles];
  logic [NumProfiles-1:0] prof_locked;
  prof_hdr_t prof_hdr[NumProfiles];
  logic prof_done;
  logic prof_lock;
  profile_t prof_lock_profile;
  logic prof_unlock;
  profile_t prof_unlock_profile;
  logic fetch_re;
  profile_t fetch_profile;
  entry_idx_t fetch_index;
  prof_entry_t fetch_entry;

  // jobs and records
  logic job_valid;
  logic job_ready;
  ldpc_job_t job;
  logic abort_valid;
  tag_t abort_tag;
  tag_t [DescDepth-1:0] queue_tags;
  logic [DescDepth-1:0] queue_valid;
  logic reserve_valid;
  tag_t reserve_tag;
  logic release_valid;
  tag_t release_tag;
  logic stray;
  logic in_cpl_valid;
  logic in_cpl_ready;
  ldpc_status_t in_cpl;
  logic out_cpl_valid;
  logic out_cpl_ready;
  ldpc_status_t out_cpl;
  logic loaded_valid;
  logic loaded_ready;
  ldpc_loaded_t loaded;
  logic done_valid;
  logic done_ready;
  ldpc_done_t done;

  // app buffers
  logic [NumBuffers-1:0] buf_free;
  logic load_start;
  logic load_done;
  logic load_cancel;
  buffer_t load_buffer;
  logic load_we;
  app_addr_t load_addr;
  logic [WordWidth-1:0] load_wdata;
  logic dec_start;
  logic dec_end;
  logic dec_free;
  buffer_t dec_buffer;
  logic lpu_re;
  app_addr_t lpu_raddr;
  logic [WordWidth-1:0] lpu_rdata;
  logic lpu_we;
  app_addr_t lpu_waddr;
  logic [WordWidth-1:0] lpu_wdata;
  logic drain_re;
  buffer_t drain_buffer;
  app_addr_t drain_raddr;
  logic [WordWidth-1:0] drain_rdata;
  logic drain_done;

  // layer processor
  lpu_cfg_t lpu_cfg;
  logic issue_valid;
  lpu_issue_t issue;
  logic suppress;
  logic retire_valid;
  column_t retire_column;
  logic retire_changed;
  logic layer_write;
  logic check_valid;
  logic [LaneCountWidth-1:0] check_fails;

  atd_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  atd_ldpc_regs #(
      .Lanes   (Lanes),
      .LlrWidth(LlrWidth)
  ) u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .paddr_i              (paddr_i),
      .psel_i               (psel_i),
      .penable_i            (penable_i),
      .pwrite_i             (pwrite_i),
      .pwdata_i             (pwdata_i),
      .pstrb_i              (pstrb_i),
      .pprot_i              (pprot_i),
      .prdata_o             (prdata_o),
      .pready_o             (pready_o),
      .pslverr_o            (pslverr_o),
      .irq_o                (irq_o),
      .prof_hdr_we_o        (prof_hdr_we),
      .prof_hdr_word_o      (prof_hdr_word),
      .prof_entry_we_o      (prof_entry_we),
      .prof_validate_o      (prof_validate),
      .prof_cmd_profile_o   (prof_cmd_profile),
      .prof_cmd_index_o     (prof_cmd_index),
      .prof_cmd_data_o      (prof_cmd_data),
      .prof_state_i         (prof_state),
      .prof_rule_i          (prof_rule),
      .prof_locked_i        (prof_locked),
      .prof_hdr_i           (prof_hdr),
      .prof_done_i          (prof_done),
      .prof_lock_o          (prof_lock),
      .prof_lock_profile_o  (prof_lock_profile),
      .prof_unlock_o        (prof_unlock),
      .prof_unlock_profile_o(prof_unlock_profile),
      .job_valid_o          (job_valid),
      .job_ready_i          (job_ready),
      .job_o                (job),
      .abort_valid_o        (abort_valid),
      .abort_tag_o          (abort_tag),
      .queue_tags_o         (queue_tags),
      .queue_valid_o        (queue_valid),
      .reserve_valid_i      (reserve_valid),
      .reserve_tag_i        (reserve_tag),
      .release_valid_i      (release_valid),
      .release_tag_i        (release_tag),
      .stray_i              (stray),
      .in_cpl_valid_i       (in_cpl_valid),
      .in_cpl_ready_o       (in_cpl_ready),
      .in_cpl_i             (in_cpl),
      .out_cpl_valid_i      (out_cpl_valid),
      .out_cpl_ready_o      (out_cpl_ready),
      .out_cpl_i            (out_cpl)
  );

  atd_ldpc_prof #(
      .Lanes(Lanes)
  ) u_prof (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .hdr_we_i        (prof_hdr_we),
      .hdr_word_i      (prof_hdr_word),
      .entry_we_i      (prof_entry_we),
      .validate_i      (prof_validate),
      .cmd_profile_i   (prof_cmd_profile),
      .cmd_index_i     (prof_cmd_index),
      .cmd_data_i      (prof_cmd_data),
      .state_o         (prof_state),
      .rule_o          (prof_rule),
      .locked_o        (prof_locked),
      .hdr_o           (prof_hdr),
      .done_o          (prof_done),
      .lock_i          (prof_lock),
      .lock_profile_i  (prof_lock_profile),
      .unlock_i        (prof_unlock),
      .unlock_profile_i(prof_unlock_profile),
      .fetch_re_i      (fetch_re),
      .fetch_profile_i (fetch_profile),
      .fetch_index_i   (fetch_index),
      .fetch_entry_o   (fetch_entry)
  );

  atd_ldpc_in #(
      .Lanes   (Lanes),
      .LlrWidth(LlrWidth)
  ) u_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tid_i   (s_axis_tid_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_i          (job),
      .abort_valid_i  (abort_valid),
      .abort_tag_i    (abort_tag),
      .queue_tags_i   (queue_tags),
      .queue_valid_i  (queue_valid),
      .reserve_valid_o(reserve_valid),
      .reserve_tag_o  (reserve_tag),
      .release_valid_o(release_valid),
      .release_tag_o  (release_tag),
      .stray_o        (stray),
      .buf_free_i     (buf_free),
      .load_start_o   (load_start),
      .load_done_o    (load_done),
      .load_cancel_o  (load_cancel),
      .load_buffer_o  (load_buffer),
      .load_we_o      (load_we),
      .load_addr_o    (load_addr),
      .load_wdata_o   (load_wdata),
      .loaded_valid_o (loaded_valid),
      .loaded_ready_i (loaded_ready),
      .loaded_o       (loaded),
      .cpl_valid_o    (in_cpl_valid),
      .cpl_ready_i    (in_cpl_ready),
      .cpl_o          (in_cpl)
  );

  atd_ldpc_app #(
      .Lanes   (Lanes),
      .LlrWidth(LlrWidth)
  ) u_app (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .buf_free_o    (buf_free),
      .load_start_i  (load_start),
      .load_done_i   (load_done),
      .load_cancel_i (load_cancel),
      .load_buffer_i (load_buffer),
      .load_we_i     (load_we),
      .load_addr_i   (load_addr),
      .load_wdata_i  (load_wdata),
      .dec_start_i   (dec_start),
      .dec_end_i     (dec_end),
      .dec_free_i    (dec_free),
      .dec_buffer_i  (dec_buffer),
      .lpu_re_i      (lpu_re),
      .lpu_raddr_i   (lpu_raddr),
      .lpu_rdata_o   (lpu_rdata),
      .lpu_we_i      (lpu_we),
      .lpu_waddr_i   (lpu_waddr),
      .lpu_wdata_i   (lpu_wdata),
      .drain_re_i    (drain_re),
      .drain_buffer_i(drain_buffer),
      .drain_raddr_i (drain_raddr),
      .drain_rdata_o (drain_rdata),
      .drain_done_i  (drain_done)
  );

  atd_ldpc_ctrl #(
      .Lanes(Lanes)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .loaded_valid_i  (loaded_valid),
      .loaded_ready_o  (loaded_ready),
      .loaded_i        (loaded),
      .abort_valid_i   (abort_valid),
      .abort_tag_i     (abort_tag),
      .dec_start_o     (dec_start),
      .dec_end_o       (dec_end),
      .dec_free_o      (dec_free),
      .dec_buffer_o    (dec_buffer),
      .fetch_re_o      (fetch_re),
      .fetch_profile_o (fetch_profile),
      .fetch_index_o   (fetch_index),
      .fetch_entry_i   (fetch_entry),
      .cfg_o           (lpu_cfg),
      .issue_valid_o   (issue_valid),
      .issue_o         (issue),
      .suppress_o      (suppress),
      .retire_valid_i  (retire_valid),
      .retire_column_i (retire_column),
      .retire_changed_i(retire_changed),
      .layer_write_i   (layer_write),
      .check_valid_i   (check_valid),
      .check_fails_i   (check_fails),
      .done_valid_o    (done_valid),
      .done_ready_i    (done_ready),
      .done_o          (done)
  );

  atd_ldpc_lpu #(
      .Lanes   (Lanes),
      .LlrWidth(LlrWidth)
  ) u_lpu (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (lpu_cfg),
      .issue_valid_i   (issue_valid),
      .issue_i         (issue),
      .suppress_i      (suppress),
      .app_re_o        (lpu_re),
      .app_raddr_o     (lpu_raddr),
      .app_rdata_i     (lpu_rdata),
      .app_we_o        (lpu_we),
      .app_waddr_o     (lpu_waddr),
      .app_wdata_o     (lpu_wdata),
      .retire_valid_o  (retire_valid),
      .retire_column_o (retire_column),
      .retire_changed_o(retire_changed),
      .layer_write_o   (layer_write),
      .check_valid_o   (check_valid),
      .check_fails_o   (check_fails)
  );

  atd_ldpc_out #(
      .Lanes   (Lanes),
      .LlrWidth(LlrWidth)
  ) u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .done_valid_i   (done_valid),
      .done_ready_o   (done_ready),
      .done_i         (done),
      .drain_re_o     (drain_re),
      .drain_buffer_o (drain_buffer),
      .drain_raddr_o  (drain_raddr),
      .drain_rdata_i  (drain_rdata),
      .drain_done_o   (drain_done),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tid_o   (m_axis_tid_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .cpl_valid_o    (out_cpl_valid),
      .cpl_ready_i    (out_cpl_ready),
      .cpl_o          (out_cpl)
  );

  // checks
  `ATD_ASSERT(LanesLegal, Lanes == 32 || Lanes == 64 || Lanes == 96 || Lanes == 128, clk_i, rst_n)
  `ATD_ASSERT(LlrWidthLegal, LlrWidth >= 5 && LlrWidth <= MaxLlrWidth, clk_i, rst_n)
  `ATD_ASSERT(IssueOnlyWhileDecoding, issue_valid |-> !suppress, clk_i, rst_n)

`ifndef SYNTHESIS
  // one issued entry at a time, followed until its column retires, against the completion
  // bound of an iteration
  logic [EntryCountWidth-1:0] decoding_entries_q;
  logic [LayerWidth:0] decoding_layers_q;
  logic followed_q;
  column_t followed_column_q;
  logic [CycleCountWidth-1:0] followed_age_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      decoding_entries_q <= '0;
      decoding_layers_q <= '0;
      followed_q <= 1'b0;
      followed_column_q <= '0;
      followed_age_q <= '0;
    end else begin
      if (loaded_valid && loaded_ready) begin
        decoding_entries_q <= loaded.job.hdr.entries;
        decoding_layers_q  <= loaded.job.hdr.layers;
      end
      if (followed_q) begin
        if (retire_valid && retire_column == followed_column_q) begin
          followed_q <= 1'b0;
        end
        followed_age_q <= followed_age_q + 1'b1;
      end else if (issue_valid) begin
        followed_q <= 1'b1;
        followed_column_q <= issue.column;
        followed_age_q <= CycleCountWidth'(1);
      end
    end
  end
`endif

  `ATD_ASSERT(
      RetireWithinBound,
      followed_q |-> 32'(followed_age_q) < 2 * 32'(decoding_entries_q) + 8 * 32'(decoding_layers_q),
      clk_i, rst_n)

`ifndef SYNTHESIS
  // entry and job of every issue, in issue order, so that each write is traced to both
  localparam int unsigned IssuedAddrWidth = $clog2(QFifoDepth);

  entry_idx_t issued_entry_q[QFifoDepth];
  logic [31:0] issued_job_q[QFifoDepth];
  logic [IssuedAddrWidth-1:0] issued_head_q;
  logic [IssuedAddrWidth-1:0] issued_tail_q;
  logic [31:0] job_number_q;
  logic job_ended_q;
  logic buffer_freed_q;
  logic [MaxEntries-1:0] entry_written_q;
  logic [EntryCountWidth-1:0] written_count_q;
  entry_idx_t retired_entry;
  logic iteration_start;

  assign retired_entry = issued_entry_q[issued_head_q];
  assign iteration_start = issue_valid && issue.entry == '0;

  always_ff @(posedge clk_i) begin
    if (issue_valid) begin
      issued_entry_q[issued_tail_q] <= issue.entry;
      issued_job_q[issued_tail_q]   <= job_number_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      issued_head_q <= '0;
      issued_tail_q <= '0;
      job_number_q <= '0;
      job_ended_q <= 1'b0;
      buffer_freed_q <= 1'b0;
      entry_written_q <= '0;
      written_count_q <= '0;
    end else begin
      if (issue_valid) begin
        issued_tail_q <= issued_tail_q + 1'b1;
      end
      if (retire_valid) begin
        issued_head_q <= issued_head_q + 1'b1;
      end
      if (dec_start) begin
        job_number_q <= job_number_q + 1'b1;
        job_ended_q <= 1'b0;
        buffer_freed_q <= 1'b0;
      end else if (dec_end) begin
        job_ended_q <= 1'b1;
        buffer_freed_q <= dec_free;
      end
      if (dec_start || iteration_start) begin
        entry_written_q <= '0;
        written_count_q <= '0;
      end else if (lpu_we) begin
        entry_written_q[retired_entry] <= 1'b1;
        written_count_q <= written_count_q + 1'b1;
      end
    end
  end
`endif

  `ATD_ASSERT(RetireOfCurrentJob,
              retire_valid |-> issued_job_q[issued_head_q] == job_number_q && !job_ended_q, clk_i,
              rst_n)
  `ATD_ASSERT(NoWriteAfterFree, lpu_we |-> !buffer_freed_q, clk_i, rst_n)
  `ATD_ASSERT(EntryWrittenOnce, lpu_we |-> !entry_written_q[retired_entry], clk_i, rst_n)
  `ATD_ASSERT(IterationWrittenWhole,
              iteration_start |-> written_count_q == (issue.first_iter ? '0 : decoding_entries_q),
              clk_i, rst_n)
  `ATD_ASSERT(LastIterationWrittenWhole, dec_end && !dec_free |-> written_count_q == decoding_entries_q,
              clk_i, rst_n)

endmodule
