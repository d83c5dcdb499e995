module atd_top
  import atd_pkg::*;
#(
    parameter int unsigned NUM_ENGINES   = 8,
    parameter int unsigned WINDOW_LEN    = 32,
    parameter int unsigned LLR_WIDTH     = 8,
    parameter int unsigned MAX_BLOCK_LEN = 16384
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [ ApbAddrWidth-1:0] paddr_i,
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [ ApbDataWidth-1:0] pwdata_i,
    input  logic [              3:0] pstrb_i,
    input  logic [              2:0] pprot_i,
    output logic [ ApbDataWidth-1:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    input  logic [AxisDataWidth-1:0] s_axis_tdata_i,
    input  logic                     s_axis_tvalid_i,
    output logic                     s_axis_tready_o,
    input  logic                     s_axis_tlast_i,
    input  logic [     TagWidth-1:0] s_axis_tid_i,
    input  logic                     s_axis_tuser_i,
    output logic [AxisDataWidth-1:0] m_axis_tdata_o,
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic                     m_axis_tlast_o,
    output logic [     TagWidth-1:0] m_axis_tid_o,
    output logic                     m_axis_tuser_o,
    output logic                     irq_o
);

  `include "atd_assert.svh"

  localparam int unsigned P = NUM_ENGINES;
  localparam int unsigned BndIdxWidth = $clog2(WINDOW_LEN);

  // build checks
  if (!(P inside {1, 2, 4, 8})) begin : gen_engines_check
    $error("atd_top: NUM_ENGINES must be 1, 2, 4 or 8");
  end
  if (!(WINDOW_LEN inside {16, 32, 48, 64})) begin : gen_window_check
    $error("atd_top: WINDOW_LEN must be 16, 32, 48 or 64");
  end
  if (LLR_WIDTH < 5 || LLR_WIDTH > MaxLlrWidth) begin : gen_llr_check
    $error("atd_top: LLR_WIDTH must be 5 to 8");
  end
  if (MAX_BLOCK_LEN < 64 || MAX_BLOCK_LEN > MaxBlockLen ||
      (MAX_BLOCK_LEN & (MAX_BLOCK_LEN - 1)) != 0) begin : gen_block_len_check
    $error("atd_top: MAX_BLOCK_LEN must be a power of two from 64 to 16384");
  end

  logic rst_n;

  // job queue and completions
  logic job_valid;
  logic job_ready;
  job_desc_t job;
  logic cpl_valid;
  logic cpl_ready;
  job_status_t cpl;
  logic cpl_table_sel;
  logic abort_cpl_valid;
  logic abort_cpl_ready;
  job_status_t abort_cpl;
  logic abort_cpl_table_sel;
  logic abort_valid;
  tag_t abort_tag;

  // interleaver tables
  logic tbl_req_valid;
  logic tbl_req_ready;
  tbl_req_t tbl_req;
  tbl_status_t ilv_tbl_status;
  tbl_status_t tbl_status;
  block_len_t tbl_len[2];
  logic tbl_done;
  logic [1:0] tbl_locked;

  // input stage events
  logic stray;
  logic stray_tlast;
  tag_t stray_tid;
  logic tag_reserve;
  tag_t tag_reserve_tag;
  tag_t query_tag;
  logic query_queued;

  // loaded jobs
  logic loaded_valid;
  logic loaded_ready;
  job_loaded_t loaded;
  logic chan_release;
  logic chan_release_buf;

  // half-iterations
  logic half_start;
  half_cfg_t half_cfg;
  logic half_abort;
  logic [P-1:0] eng_done;
  logic [P-1:0] eng_mismatch;
  logic [P-1:0] eng_zero_app;
  block_len_t commit_count;
  logic xmem_idle;

  // channel memory and tails
  logic [P-1:0] chan_rd_en;
  offset_t chan_rd_addr[P];
  chan_step_t chan_rd_data[P];
  tail_llrs_t tail;

  // interleaver addresses
  logic [P-1:0] addr_req;
  offset_t addr_idx[P];
  mem_addr_t addr[P];

  // extrinsic memory network
  logic [P-1:0] rd_req_valid;
  logic [P-1:0] rd_req_ready;
  mem_addr_t rd_req_addr[P];
  rd_tag_t rd_req_tag[P];
  logic [P-1:0] rd_rsp_valid;
  rd_tag_t rd_rsp_tag[P];
  ext_word_t rd_rsp_data[P];
  logic [P-1:0] wr_req_valid;
  logic [P-1:0] wr_req_ready;
  mem_addr_t wr_req_addr[P];
  ext_word_t wr_req_data[P];

  // output buffer
  logic [P-1:0] out_wr_valid;
  offset_t out_wr_unit[P];
  out_unit_t out_wr_data[P];
  logic out_req_valid;
  logic out_req_ready;
  out_req_t out_req;
  logic [1:0] out_buf_busy;
  logic crc_rd_en;
  logic crc_rd_buf;
  block_len_t crc_rd_unit;
  logic [UnitSteps-1:0] crc_rd_hard;

  // neighbour links, index p is the link into engine p
  // the entries past the chain ends carry the outputs of the first and last engines, which
  // have no neighbour on that side
  // verilator lint_off UNUSEDSIGNAL
  logic [P:0] alpha_valid;
  bound_vec_t alpha[P+1];
  logic [P:0] beta_valid;
  logic [P:0] beta_sel;
  bound_vec_t beta[P+1];
  logic [P:0] bnd_valid;
  logic [BndIdxWidth-1:0] bnd_idx[P+1];
  apri_t bnd_lsa[P+1];
  llr_t bnd_lz[P+1];
  // verilator lint_on UNUSEDSIGNAL

  // reset
  atd_rst_sync #(
      .Stages(2)
  ) u_rst_sync (
      .clk_i,
      .rst_ni,
      .rst_no(rst_n)
  );

  // registers and queues
  atd_regs #(
      .NumEngines (NUM_ENGINES),
      .WindowLen  (WINDOW_LEN),
      .LlrWidth   (LLR_WIDTH),
      .MaxBlockLen(MAX_BLOCK_LEN)
  ) u_regs (
      .clk_i,
      .rst_ni(rst_n),
      .paddr_i,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .prdata_o,
      .pready_o,
      .pslverr_o,
      .job_valid_o(job_valid),
      .job_ready_i(job_ready),
      .job_o(job),
      .cpl_valid_i(cpl_valid),
      .cpl_ready_o(cpl_ready),
      .cpl_i(cpl),
      .cpl_table_sel_i(cpl_table_sel),
      .abort_cpl_valid_i(abort_cpl_valid),
      .abort_cpl_ready_o(abort_cpl_ready),
      .abort_cpl_i(abort_cpl),
      .abort_cpl_table_sel_i(abort_cpl_table_sel),
      .abort_valid_o(abort_valid),
      .abort_tag_o(abort_tag),
      .tbl_req_valid_o(tbl_req_valid),
      .tbl_req_ready_i(tbl_req_ready),
      .tbl_req_o(tbl_req),
      .tbl_status_i(ilv_tbl_status),
      .tbl_len_i(tbl_len),
      .tbl_done_i(tbl_done),
      .stray_i(stray),
      .stray_tlast_i(stray_tlast),
      .stray_tid_i(stray_tid),
      .tag_reserve_i(tag_reserve),
      .tag_reserve_tag_i(tag_reserve_tag),
      .query_tag_i(query_tag),
      .query_queued_o(query_queued),
      .tbl_locked_o(tbl_locked),
      .irq_o
  );

  // the table locks are kept in the register file, not in the interleaver unit
  always_comb begin
    tbl_status = ilv_tbl_status;
    tbl_status.locked = tbl_locked;
  end

  // input stage
  atd_in_stage #(
      .NumEngines (NUM_ENGINES),
      .WindowLen  (WINDOW_LEN),
      .LlrWidth   (LLR_WIDTH),
      .MaxBlockLen(MAX_BLOCK_LEN)
  ) u_in_stage (
      .clk_i,
      .rst_ni(rst_n),
      .s_axis_tdata_i,
      .s_axis_tvalid_i,
      .s_axis_tready_o,
      .s_axis_tlast_i,
      .s_axis_tid_i,
      .s_axis_tuser_i,
      .job_valid_i(job_valid),
      .job_ready_o(job_ready),
      .job_i(job),
      .tbl_status_i(tbl_status),
      .tbl_len_i(tbl_len),
      .query_tag_o(query_tag),
      .query_queued_i(query_queued),
      .abort_valid_i(abort_valid),
      .abort_tag_i(abort_tag),
      .loaded_valid_o(loaded_valid),
      .loaded_ready_i(loaded_ready),
      .loaded_o(loaded),
      .chan_release_i(chan_release),
      .chan_release_buf_i(chan_release_buf),
      .chan_buf_i(half_cfg.chan_buf),
      .chan_rd_en_i(chan_rd_en),
      .chan_rd_addr_i(chan_rd_addr),
      .chan_rd_data_o(chan_rd_data),
      .tail_o(tail),
      .stray_o(stray),
      .stray_tlast_o(stray_tlast),
      .stray_tid_o(stray_tid),
      .tag_reserve_o(tag_reserve),
      .tag_reserve_tag_o(tag_reserve_tag),
      .abort_cpl_valid_o(abort_cpl_valid),
      .abort_cpl_ready_i(abort_cpl_ready),
      .abort_cpl_o(abort_cpl),
      .abort_cpl_table_sel_o(abort_cpl_table_sel)
  );

  // interleaver tables
  atd_ilv #(
      .NumEngines (NUM_ENGINES),
      .WindowLen  (WINDOW_LEN),
      .MaxBlockLen(MAX_BLOCK_LEN)
  ) u_ilv (
      .clk_i,
      .rst_ni(rst_n),
      .tbl_req_valid_i(tbl_req_valid),
      .tbl_req_ready_o(tbl_req_ready),
      .tbl_req_i(tbl_req),
      .tbl_status_o(ilv_tbl_status),
      .tbl_len_o(tbl_len),
      .tbl_done_o(tbl_done),
      .table_sel_i(half_cfg.table_sel),
      .decoder_i(half_cfg.decoder),
      .addr_req_i(addr_req),
      .addr_idx_i(addr_idx),
      .addr_o(addr)
  );

  // engines
  assign alpha_valid[0] = 1'b0;
  assign alpha[0] = '0;
  assign beta_valid[P] = 1'b0;
  assign beta_sel[P] = 1'b0;
  assign beta[P] = '0;
  assign bnd_valid[P] = 1'b0;
  assign bnd_idx[P] = '0;
  assign bnd_lsa[P] = '0;
  assign bnd_lz[P] = '0;

  for (genvar p = 0; p < P; p++) begin : gen_engine
    atd_siso #(
        .NumEngines (NUM_ENGINES),
        .WindowLen  (WINDOW_LEN),
        .LlrWidth   (LLR_WIDTH),
        .MaxBlockLen(MAX_BLOCK_LEN)
    ) u_siso (
        .clk_i,
        .rst_ni(rst_n),
        .engine_idx_i(EngineIdxWidth'(p)),
        .half_start_i(half_start),
        .half_cfg_i(half_cfg),
        .half_abort_i(half_abort),
        .done_o(eng_done[p]),
        .mismatch_o(eng_mismatch[p]),
        .zero_app_o(eng_zero_app[p]),
        .chan_rd_en_o(chan_rd_en[p]),
        .chan_rd_addr_o(chan_rd_addr[p]),
        .chan_rd_data_i(chan_rd_data[p]),
        .tail_i(tail),
        .addr_req_o(addr_req[p]),
        .addr_idx_o(addr_idx[p]),
        .addr_i(addr[p]),
        .rd_req_valid_o(rd_req_valid[p]),
        .rd_req_ready_i(rd_req_ready[p]),
        .rd_req_addr_o(rd_req_addr[p]),
        .rd_req_tag_o(rd_req_tag[p]),
        .rd_rsp_valid_i(rd_rsp_valid[p]),
        .rd_rsp_tag_i(rd_rsp_tag[p]),
        .rd_rsp_data_i(rd_rsp_data[p]),
        .wr_req_valid_o(wr_req_valid[p]),
        .wr_req_ready_i(wr_req_ready[p]),
        .wr_req_addr_o(wr_req_addr[p]),
        .wr_req_data_o(wr_req_data[p]),
        .out_wr_valid_o(out_wr_valid[p]),
        .out_wr_unit_o(out_wr_unit[p]),
        .out_wr_data_o(out_wr_data[p]),
        .nbr_alpha_valid_o(alpha_valid[p+1]),
        .nbr_alpha_o(alpha[p+1]),
        .nbr_alpha_valid_i(alpha_valid[p]),
        .nbr_alpha_i(alpha[p]),
        .nbr_beta_valid_o(beta_valid[p]),
        .nbr_beta_sel_o(beta_sel[p]),
        .nbr_beta_o(beta[p]),
        .nbr_beta_valid_i(beta_valid[p+1]),
        .nbr_beta_sel_i(beta_sel[p+1]),
        .nbr_beta_i(beta[p+1]),
        .bnd_valid_o(bnd_valid[p]),
        .bnd_idx_o(bnd_idx[p]),
        .bnd_lsa_o(bnd_lsa[p]),
        .bnd_lz_o(bnd_lz[p]),
        .bnd_valid_i(bnd_valid[p+1]),
        .bnd_idx_i(bnd_idx[p+1]),
        .bnd_lsa_i(bnd_lsa[p+1]),
        .bnd_lz_i(bnd_lz[p+1])
    );
  end

  // extrinsic memories
  atd_xmem #(
      .NumEngines (NUM_ENGINES),
      .WindowLen  (WINDOW_LEN),
      .MaxBlockLen(MAX_BLOCK_LEN)
  ) u_xmem (
      .clk_i,
      .rst_ni(rst_n),
      .decoder_i(half_cfg.decoder),
      .half_start_i(half_start),
      .half_abort_i(half_abort),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_addr_i(rd_req_addr),
      .rd_req_tag_i(rd_req_tag),
      .rd_rsp_valid_o(rd_rsp_valid),
      .rd_rsp_tag_o(rd_rsp_tag),
      .rd_rsp_data_o(rd_rsp_data),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_ready_o(wr_req_ready),
      .wr_req_addr_i(wr_req_addr),
      .wr_req_data_i(wr_req_data),
      .commit_count_o(commit_count),
      .idle_o(xmem_idle)
  );

  // iteration control
  atd_iter_ctrl #(
      .NumEngines (NUM_ENGINES),
      .WindowLen  (WINDOW_LEN),
      .MaxBlockLen(MAX_BLOCK_LEN)
  ) u_iter_ctrl (
      .clk_i,
      .rst_ni(rst_n),
      .loaded_valid_i(loaded_valid),
      .loaded_ready_o(loaded_ready),
      .loaded_i(loaded),
      .chan_release_o(chan_release),
      .chan_release_buf_o(chan_release_buf),
      .abort_valid_i(abort_valid),
      .abort_tag_i(abort_tag),
      .half_start_o(half_start),
      .half_cfg_o(half_cfg),
      .half_abort_o(half_abort),
      .eng_done_i(eng_done),
      .eng_mismatch_i(eng_mismatch),
      .eng_zero_app_i(eng_zero_app),
      .commit_count_i(commit_count),
      .xmem_idle_i(xmem_idle),
      .out_req_valid_o(out_req_valid),
      .out_req_ready_i(out_req_ready),
      .out_req_o(out_req),
      .out_buf_busy_i(out_buf_busy),
      .crc_rd_en_o(crc_rd_en),
      .crc_rd_buf_o(crc_rd_buf),
      .crc_rd_unit_o(crc_rd_unit),
      .crc_rd_hard_i(crc_rd_hard),
      .cpl_valid_o(cpl_valid),
      .cpl_ready_i(cpl_ready),
      .cpl_o(cpl),
      .cpl_table_sel_o(cpl_table_sel)
  );

  // output stage
  atd_out_stage #(
      .NumEngines (NUM_ENGINES),
      .WindowLen  (WINDOW_LEN),
      .MaxBlockLen(MAX_BLOCK_LEN)
  ) u_out_stage (
      .clk_i,
      .rst_ni(rst_n),
      .wr_buf_i(half_cfg.out_buf),
      .wr_valid_i(out_wr_valid),
      .wr_unit_i(out_wr_unit),
      .wr_data_i(out_wr_data),
      .wr_seg_len_i(half_cfg.seg_len),
      .req_valid_i(out_req_valid),
      .req_ready_o(out_req_ready),
      .req_i(out_req),
      .buf_busy_o(out_buf_busy),
      .crc_rd_en_i(crc_rd_en),
      .crc_rd_buf_i(crc_rd_buf),
      .crc_rd_unit_i(crc_rd_unit),
      .crc_rd_hard_o(crc_rd_hard),
      .m_axis_tdata_o,
      .m_axis_tvalid_o,
      .m_axis_tready_i,
      .m_axis_tlast_o,
      .m_axis_tid_o,
      .m_axis_tuser_o
  );

  // reset behaviour at the ports, checked from the clock after the first reset edge
  `ATD_ASSERT(QuietInReset,
              !rst_ni |=> !s_axis_tready_o && !m_axis_tvalid_o && !pready_o && !irq_o, clk_i, 1'b1)

endmodule
