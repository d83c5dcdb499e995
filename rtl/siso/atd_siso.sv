module atd_siso
  import atd_pkg::*;
  import atd_siso_pkg::*;
#(
    parameter int unsigned NumEngines = 8,
    parameter int unsigned WindowLen = 32,
    parameter int unsigned LlrWidth = 8,
    // the build limit shadows the package limit of the same name on purpose
    // verilator lint_off VARHIDDEN
    parameter int unsigned MaxBlockLen = 16384
    // verilator lint_on VARHIDDEN
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic       [   EngineIdxWidth-1:0] engine_idx_i,
    input  logic                               half_start_i,
    input  half_cfg_t                          half_cfg_i,
    input  logic                               half_abort_i,
    output logic                               done_o,
    output logic                               mismatch_o,
    output logic                               zero_app_o,
    output logic                               chan_rd_en_o,
    output offset_t                            chan_rd_addr_o,
    input  chan_step_t                         chan_rd_data_i,
    input  tail_llrs_t                         tail_i,
    output logic                               addr_req_o,
    output offset_t                            addr_idx_o,
    input  mem_addr_t                          addr_i,
    output logic                               rd_req_valid_o,
    input  logic                               rd_req_ready_i,
    output mem_addr_t                          rd_req_addr_o,
    output rd_tag_t                            rd_req_tag_o,
    input  logic                               rd_rsp_valid_i,
    input  rd_tag_t                            rd_rsp_tag_i,
    input  ext_word_t                          rd_rsp_data_i,
    output logic                               wr_req_valid_o,
    input  logic                               wr_req_ready_i,
    output mem_addr_t                          wr_req_addr_o,
    output ext_word_t                          wr_req_data_o,
    output logic                               out_wr_valid_o,
    output offset_t                            out_wr_unit_o,
    output out_unit_t                          out_wr_data_o,
    output logic                               nbr_alpha_valid_o,
    output bound_vec_t                         nbr_alpha_o,
    input  logic                               nbr_alpha_valid_i,
    input  bound_vec_t                         nbr_alpha_i,
    output logic                               nbr_beta_valid_o,
    output logic                               nbr_beta_sel_o,
    output bound_vec_t                         nbr_beta_o,
    input  logic                               nbr_beta_valid_i,
    input  logic                               nbr_beta_sel_i,
    input  bound_vec_t                         nbr_beta_i,
    output logic                               bnd_valid_o,
    output logic       [$clog2(WindowLen)-1:0] bnd_idx_o,
    output apri_t                              bnd_lsa_o,
    output llr_t                               bnd_lz_o,
    input  logic                               bnd_valid_i,
    input  logic       [$clog2(WindowLen)-1:0] bnd_idx_i,
    input  apri_t                              bnd_lsa_i,
    input  llr_t                               bnd_lz_i
);

  `include "atd_assert.svh"

  localparam int unsigned IdxWidth = $clog2(WindowLen);
  localparam int unsigned LenWidth = IdxWidth + 1;
  localparam int unsigned AlphaWidth = $bits(split_vec_t);

  // stages of the backward unit after its read
  localparam int unsigned BwdB3 = 2;
  localparam int unsigned BwdAcs = 3;
  localparam int unsigned BwdStages = 10;

  if (WindowLen % UnitSteps != 0 || WindowLen > 2 ** StepIdxWidth) begin : gen_window_check
    $error("atd_siso: WindowLen must be a multiple of 16 and at most 64");
  end

  // verilator lint_off UNUSEDSIGNAL
  // the half configuration is shared by every unit and the engine reads only its decoding fields
  half_cfg_t cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic start;
  logic clear;
  logic go;
  logic last_engine;
  logic max_log;
  logic [LenWidth-1:0] bnd_len;
  logic single_window;
  trellis_sel_t trellis_sel;
  tree_sel_t tree_state;
  tree_sel_t tree_gate;
  logic issue;
  buf_idx_t issue_buf;
  step_idx_t issue_idx;
  logic issue_assign;
  logic [LenWidth-1:0] issue_len;
  logic issue_ready;
  logic [NumWindowBufs-1:0] complete;
  logic bnd_complete;
  logic tail_ready;
  logic out_ready;
  logic retired;
  logic drained;
  step_tok_t acq_tok;
  step_tok_t fwd_tok;
  step_tok_t bwd_tok;
  start_src_e acq_src;
  start_src_e fwd_src;
  start_src_e bwd_src;
  logic carried_rd;
  win_num_t carried_rd_win;

  assign max_log = cfg.algorithm == AlgMaxLog;

  atd_siso_ctrl #(
      .WindowLen(WindowLen)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .engine_idx_i    (engine_idx_i),
      .half_start_i    (half_start_i),
      .half_cfg_i      (half_cfg_i),
      .half_abort_i    (half_abort_i),
      .done_o          (done_o),
      .cfg_o           (cfg),
      .start_o         (start),
      .clear_o         (clear),
      .last_engine_o   (last_engine),
      .bnd_len_o       (bnd_len),
      .single_window_o (single_window),
      .trellis_sel_o   (trellis_sel),
      .tree_state_o    (tree_state),
      .tree_gate_o     (tree_gate),
      .chan_rd_en_o    (chan_rd_en_o),
      .chan_rd_addr_o  (chan_rd_addr_o),
      .addr_req_o      (addr_req_o),
      .addr_idx_o      (addr_idx_o),
      .issue_o         (issue),
      .issue_buf_o     (issue_buf),
      .issue_idx_o     (issue_idx),
      .issue_assign_o  (issue_assign),
      .issue_len_o     (issue_len),
      .issue_ready_i   (issue_ready),
      .complete_i      (complete),
      .bnd_complete_i  (bnd_complete),
      .tail_ready_i    (tail_ready),
      .out_ready_i     (out_ready),
      .retired_i       (retired),
      .drained_i       (drained),
      .go_o            (go),
      .acq_tok_o       (acq_tok),
      .fwd_tok_o       (fwd_tok),
      .bwd_tok_o       (bwd_tok),
      .acq_src_o       (acq_src),
      .fwd_src_o       (fwd_src),
      .bwd_src_o       (bwd_src),
      .carried_rd_o    (carried_rd),
      .carried_rd_win_o(carried_rd_win)
  );

  // end of block metrics
  metric_vec_t tail_beta;

  atd_tail u_tail (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .terminated_i(cfg.terminated),
      .decoder_i   (cfg.decoder),
      .g0_taps_i   (cfg.g0[PolyWidth-1:1]),
      .g1_taps_i   (cfg.g1[PolyWidth-1:1]),
      .tail_i      (tail_i),
      .beta_o      (tail_beta),
      .ready_o     (tail_ready)
  );

  // window buffers
  logic rd_en[3];
  buf_idx_t rd_buf[3];
  step_idx_t rd_idx[3];
  wbuf_entry_t rd_entry[3];
  apri_t rd_bnd_lsa;
  llr_t rd_bnd_lz;

  assign rd_en  = '{acq_tok.valid, fwd_tok.valid, bwd_tok.valid};
  assign rd_buf = '{acq_tok.buf_idx, fwd_tok.buf_idx, bwd_tok.buf_idx};
  assign rd_idx = '{acq_tok.idx, fwd_tok.idx, bwd_tok.idx};

  atd_siso_wbuf #(
      .WindowLen(WindowLen),
      .LlrWidth (LlrWidth)
  ) u_wbuf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .decoder_i     (cfg.decoder),
      .reads_i       (!cfg.first_half),
      .issue_i       (issue),
      .issue_buf_i   (issue_buf),
      .issue_idx_i   (issue_idx),
      .issue_assign_i(issue_assign),
      .issue_len_i   (issue_len),
      .issue_ready_o (issue_ready),
      .chan_rd_data_i(chan_rd_data_i),
      .addr_i        (addr_i),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_addr_o (rd_req_addr_o),
      .rd_req_tag_o  (rd_req_tag_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_tag_i  (rd_rsp_tag_i),
      .rd_rsp_data_i (rd_rsp_data_i),
      .bnd_valid_i   (bnd_valid_i),
      .bnd_idx_i     (bnd_idx_i),
      .bnd_lsa_i     (bnd_lsa_i),
      .bnd_lz_i      (bnd_lz_i),
      .bnd_len_i     (bnd_len),
      .bnd_complete_o(bnd_complete),
      .complete_o    (complete),
      .rd_en_i       (rd_en),
      .rd_bnd_i      (acq_tok.from_bnd),
      .rd_buf_i      (rd_buf),
      .rd_idx_i      (rd_idx),
      .rd_entry_o    (rd_entry),
      .rd_bnd_lsa_o  (rd_bnd_lsa),
      .rd_bnd_lz_o   (rd_bnd_lz)
  );

  // step tokens follow their data through the units
  step_tok_t acq_tok_q[3];
  step_tok_t fwd_tok_q[3];
  step_tok_t bwd_tok_q[BwdStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_tok_q <= '{default: '0};
      fwd_tok_q <= '{default: '0};
      bwd_tok_q <= '{default: '0};
    end else if (clear) begin
      acq_tok_q <= '{default: '0};
      fwd_tok_q <= '{default: '0};
      bwd_tok_q <= '{default: '0};
    end else if (go) begin
      acq_tok_q[0] <= acq_tok;
      fwd_tok_q[0] <= fwd_tok;
      bwd_tok_q[0] <= bwd_tok;
      for (int unsigned i = 1; i < 3; i++) begin
        acq_tok_q[i] <= acq_tok_q[i-1];
        fwd_tok_q[i] <= fwd_tok_q[i-1];
      end
      for (int unsigned i = 1; i < BwdStages; i++) begin
        bwd_tok_q[i] <= bwd_tok_q[i-1];
      end
    end
  end

  // branch metrics, registered in the recursion units
  branch_in_t acq_branch;
  branch_in_t fwd_branch;
  branch_in_t bwd_branch;
  // verilator lint_off UNUSEDSIGNAL
  // the registered branches are read outside the units for their lsa and lz fields only
  branch_in_t acq_step_branch;
  branch_in_t bwd_step_branch;
  // verilator lint_on UNUSEDSIGNAL

  atd_bmu #(
      .OutputReg(1'b0)
  ) u_acq_bmu (
      .clk_i       (clk_i),
      .enable_i    (go),
      .decoder_i   (cfg.decoder),
      .first_half_i(cfg.first_half),
      .from_bnd_i  (acq_tok_q[0].from_bnd),
      .x_i         (rd_entry[0].x),
      .z_i         (rd_entry[0].z),
      .ext_i       (apri_t'(rd_entry[0].rsp[ApriWidth-1:0])),
      .bnd_lsa_i   (rd_bnd_lsa),
      .bnd_lz_i    (rd_bnd_lz),
      .branch_o    (acq_branch)
  );

  atd_bmu #(
      .OutputReg(1'b0)
  ) u_fwd_bmu (
      .clk_i       (clk_i),
      .enable_i    (go),
      .decoder_i   (cfg.decoder),
      .first_half_i(cfg.first_half),
      .from_bnd_i  (1'b0),
      .x_i         (rd_entry[1].x),
      .z_i         (rd_entry[1].z),
      .ext_i       (apri_t'(rd_entry[1].rsp[ApriWidth-1:0])),
      .bnd_lsa_i   ('0),
      .bnd_lz_i    ('0),
      .branch_o    (fwd_branch)
  );

  // the backward unit runs one stage later, so it can start from the acquisition result
  atd_bmu u_bwd_bmu (
      .clk_i       (clk_i),
      .enable_i    (go),
      .decoder_i   (cfg.decoder),
      .first_half_i(cfg.first_half),
      .from_bnd_i  (1'b0),
      .x_i         (rd_entry[2].x),
      .z_i         (rd_entry[2].z),
      .ext_i       (apri_t'(rd_entry[2].rsp[ApriWidth-1:0])),
      .bnd_lsa_i   ('0),
      .bnd_lz_i    ('0),
      .branch_o    (bwd_branch)
  );

  // copy of the first window for the previous engine
  logic bnd_valid_q;
  logic [IdxWidth-1:0] bnd_idx_q;
  apri_t bnd_lsa_q;
  llr_t bnd_lz_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bnd_valid_q <= 1'b0;
    end else begin
      bnd_valid_q <= go && acq_tok_q[2].valid && acq_tok_q[2].bnd_copy && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go && acq_tok_q[2].valid) begin
      bnd_idx_q <= acq_tok_q[2].idx[IdxWidth-1:0];
      bnd_lsa_q <= acq_step_branch.lsa;
      bnd_lz_q  <= acq_step_branch.lz;
    end
  end

  assign bnd_valid_o = bnd_valid_q;
  assign bnd_idx_o = bnd_idx_q;
  assign bnd_lsa_o = bnd_lsa_q;
  assign bnd_lz_o = bnd_lz_q;

  // carried metrics and start vectors
  split_vec_t fwd_metric;
  split_vec_t bwd_metric;
  split_vec_t acq_cap_vec;
  split_vec_t alpha_cap_vec;
  split_vec_t beta_cap_vec;
  metric_vec_t acq_start;
  metric_vec_t fwd_start;
  metric_vec_t bwd_start;
  metric_vec_t acq_result;
  logic acq_step;
  logic acq_load;
  logic acq_cap;
  logic fwd_step;
  logic fwd_load;
  logic fwd_cap;
  logic bwd_step;
  logic bwd_load;
  logic bwd_cap;

  atd_bound_store #(
      .NumEngines (NumEngines),
      .WindowLen  (WindowLen),
      .MaxBlockLen(MaxBlockLen)
  ) u_bound_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start),
      .decoder_i         (cfg.decoder),
      .first_of_decoder_i(cfg.first_of_decoder),
      .single_window_i   (single_window),
      .beta_cap_i        (bwd_cap),
      .beta_cap_win_i    (bwd_tok_q[BwdAcs].win),
      .beta_cap_vec_i    (beta_cap_vec),
      .alpha_cap_i       (fwd_cap),
      .alpha_cap_vec_i   (alpha_cap_vec),
      .carried_rd_i      (carried_rd),
      .carried_rd_win_i  (carried_rd_win),
      .acq_src_i         (acq_src),
      .tail_beta_i       (tail_beta),
      .acq_start_o       (acq_start),
      .fwd_src_i         (fwd_src),
      .fwd_start_o       (fwd_start),
      .nbr_alpha_valid_o (nbr_alpha_valid_o),
      .nbr_alpha_o       (nbr_alpha_o),
      .nbr_alpha_valid_i (nbr_alpha_valid_i),
      .nbr_alpha_i       (nbr_alpha_i),
      .nbr_beta_valid_o  (nbr_beta_valid_o),
      .nbr_beta_sel_o    (nbr_beta_sel_o),
      .nbr_beta_o        (nbr_beta_o),
      .nbr_beta_valid_i  (nbr_beta_valid_i),
      .nbr_beta_sel_i    (nbr_beta_sel_i),
      .nbr_beta_i        (nbr_beta_i)
  );

  assign bwd_start = bwd_src == StartTail ? tail_beta : acq_result;

  // acquisition
  assign acq_load  = go && acq_tok_q[1].valid && acq_tok_q[1].first && !acq_tok_q[1].bnd_copy;
  assign acq_step  = go && acq_tok_q[2].valid && !acq_tok_q[2].bnd_copy;
  assign acq_cap   = acq_step && acq_tok_q[2].last;

  atd_acs #(
      .Backward(1'b1)
  ) u_acq_acs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear),
      .enable_i  (go),
      .step_i    (acq_step),
      .load_i    (acq_load),
      .cap_i     (acq_cap),
      .load_vec_i(acq_start),
      .branch_i  (acq_branch),
      .sel_i     (trellis_sel),
      .max_log_i (max_log),
      .branch_o  (acq_step_branch),
      // the result is taken from the step output, so the registered metrics are not read
      // verilator lint_off PINCONNECTEMPTY
      .metric_o  (),
      // verilator lint_on PINCONNECTEMPTY
      .cap_o     (acq_cap_vec)
  );

  // The result is captured split and resolved behind the capture register, to keep the ACS step
  // and the resolving add out of one cycle.
  always_comb begin
    for (int unsigned s = 0; s < NumStates; s++) begin
      acq_result[s] = resolve(acq_cap_vec[s]);
    end
  end

  // forward recursion
  assign fwd_load = go && fwd_tok_q[1].valid && fwd_tok_q[1].first;
  assign fwd_step = go && fwd_tok_q[2].valid;
  assign fwd_cap  = fwd_step && fwd_tok_q[2].final_step && !last_engine;

  atd_acs #(
      .Backward(1'b0)
  ) u_fwd_acs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear),
      .enable_i  (go),
      .step_i    (fwd_step),
      .load_i    (fwd_load),
      .cap_i     (fwd_cap),
      .load_vec_i(fwd_start),
      .branch_i  (fwd_branch),
      .sel_i     (trellis_sel),
      .max_log_i (max_log),
      // the forward branches are not read outside the unit
      // verilator lint_off PINCONNECTEMPTY
      .branch_o  (),
      // verilator lint_on PINCONNECTEMPTY
      .metric_o  (fwd_metric),
      .cap_o     (alpha_cap_vec)
  );

  // backward recursion
  assign bwd_load = go && bwd_tok_q[BwdB3].valid && bwd_tok_q[BwdB3].first;
  assign bwd_step = go && bwd_tok_q[BwdAcs].valid;
  assign bwd_cap  = bwd_step && bwd_tok_q[BwdAcs].last;

  atd_acs #(
      .Backward(1'b1)
  ) u_bwd_acs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear),
      .enable_i  (go),
      .step_i    (bwd_step),
      .load_i    (bwd_load),
      .cap_i     (bwd_cap),
      .load_vec_i(bwd_start),
      .branch_i  (bwd_branch),
      .sel_i     (trellis_sel),
      .max_log_i (max_log),
      .branch_o  (bwd_step_branch),
      .metric_o  (bwd_metric),
      .cap_o     (beta_cap_vec)
  );

  // alpha buffers, written by the forward unit and read back in reverse one slot later
  logic [AlphaWidth-1:0] alpha_rdata[2];
  logic alpha_write;
  logic alpha_read;

  assign alpha_write = fwd_step;
  assign alpha_read  = go && bwd_tok_q[BwdB3].valid;

  for (genvar b = 0; b < 2; b++) begin : gen_alpha
    logic write;
    logic read;

    assign write = alpha_write && fwd_tok_q[2].parity == 1'(b);
    assign read  = alpha_read && bwd_tok_q[BwdB3].parity == 1'(b);

    // a macro also at a WindowLen of 16, where the array is no larger than the flop limit
    atd_ram_sp #(
        .Depth      (WindowLen),
        .Width      (AlphaWidth),
        .MaxFlopBits(0)
    ) u_alpha_ram (
        .clk_i  (clk_i),
        .en_i   (write || read),
        .we_i   (write),
        .addr_i (write ? fwd_tok_q[2].idx[IdxWidth-1:0] : bwd_tok_q[BwdB3].idx[IdxWidth-1:0]),
        .wdata_i(fwd_metric),
        .rdata_o(alpha_rdata[b])
    );

    `ATD_ASSERT(AlphaPortFree, !(write && read), clk_i, rst_ni)
  end

  // step data for the extrinsic stage
  step_data_t bwd_data_q[BwdAcs:BwdStages-1];
  step_data_t bwd_entry_q[2];

  always_ff @(posedge clk_i) begin
    if (go) begin
      bwd_entry_q[0] <= '{
          lsa: '0,
          x: rd_entry[2].x,
          dec: rd_entry[2].rsp[ApriWidth],
          addr: rd_entry[2].addr
      };
      bwd_entry_q[1] <= bwd_entry_q[0];
      bwd_data_q[BwdAcs] <= '{
          lsa: bwd_branch.lsa,
          x: bwd_entry_q[1].x,
          dec: bwd_entry_q[1].dec,
          addr: bwd_entry_q[1].addr
      };
      for (int unsigned i = BwdAcs + 1; i < BwdStages; i++) begin
        bwd_data_q[i] <= bwd_data_q[i-1];
      end
    end
  end

  // leaves of the two llr trees
  split_vec_t alpha_leaf_q;
  split_vec_t beta_leaf_q;
  llr_t lz_leaf_q;
  metric_vec_t leaf_q[2];

  always_ff @(posedge clk_i) begin
    if (go) begin
      alpha_leaf_q <= alpha_rdata[bwd_tok_q[BwdAcs].parity];
      beta_leaf_q <= bwd_metric;
      lz_leaf_q <= bwd_step_branch.lz;
      for (int unsigned u = 0; u < 2; u++) begin
        for (int unsigned s = 0; s < NumStates; s++) begin
          logic [StateWidth-1:0] next;
          next = {s[StateWidth-2:0], tree_state[u][s]};
          leaf_q[u][s] <= alpha_leaf_q[s].max + metric_t'(alpha_leaf_q[s].corr) +
              beta_leaf_q[next].max + metric_t'(beta_leaf_q[next].corr) +
              (tree_gate[u][s] ? '0 : metric_t'(lz_leaf_q));
        end
      end
    end
  end

  split_metric_t root[2];

  for (genvar u = 0; u < 2; u++) begin : gen_tree
    atd_llr_tree u_tree (
        .clk_i    (clk_i),
        .enable_i (go),
        .max_log_i(max_log),
        .leaf_i   (leaf_q[u]),
        .root_o   (root[u])
    );
  end

  // extrinsic output
  atd_ext_out u_ext_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .enable_i      (go),
      .decoder_i     (cfg.decoder),
      .write_out_i   (cfg.write_out),
      .ext_scale_i   (cfg.ext_scale),
      .valid_i       (bwd_tok_q[BwdStages-1].valid),
      .final_i       (bwd_tok_q[BwdStages-1].final_step),
      .offset_i      (bwd_tok_q[BwdStages-1].offset),
      .data_i        (bwd_data_q[BwdStages-1]),
      .root0_i       (root[0]),
      .root1_i       (root[1]),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_addr_o (wr_req_addr_o),
      .wr_req_data_o (wr_req_data_o),
      .out_wr_valid_o(out_wr_valid_o),
      .out_wr_unit_o (out_wr_unit_o),
      .out_wr_data_o (out_wr_data_o),
      .mismatch_o    (mismatch_o),
      .zero_app_o    (zero_app_o),
      .ready_o       (out_ready),
      .retired_o     (retired),
      .drained_o     (drained)
  );

endmodule
