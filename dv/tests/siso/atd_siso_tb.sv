module atd_siso_tb
  import atd_pkg::*;
#(
    parameter int unsigned NumEngines = 1,
    parameter int unsigned WindowLen = 32,
    parameter int unsigned LlrWidth = 8,
    // the build limit shadows the package limit of the same name on purpose
    // verilator lint_off VARHIDDEN
    parameter int unsigned MaxBlockLen = 16384
    // verilator lint_on VARHIDDEN
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                half_start_i,
    input  half_cfg_t                                           half_cfg_i,
    input  logic                                                half_abort_i,
    input  tail_llrs_t                                          tail_i,
    output logic       [NumEngines-1:0]                         done_o,
    output logic       [NumEngines-1:0]                         mismatch_o,
    output logic       [NumEngines-1:0]                         zero_app_o,
    output logic       [NumEngines-1:0]                         chan_rd_en_o,
    output logic       [NumEngines-1:0][       OffsetWidth-1:0] chan_rd_addr_o,
    input  logic       [NumEngines-1:0][$bits(chan_step_t)-1:0] chan_rd_data_i,
    output logic       [NumEngines-1:0]                         addr_req_o,
    output logic       [NumEngines-1:0][       OffsetWidth-1:0] addr_idx_o,
    input  logic       [NumEngines-1:0][ $bits(mem_addr_t)-1:0] addr_i,
    output logic       [NumEngines-1:0]                         rd_req_valid_o,
    input  logic       [NumEngines-1:0]                         rd_req_ready_i,
    output logic       [NumEngines-1:0][ $bits(mem_addr_t)-1:0] rd_req_addr_o,
    output logic       [NumEngines-1:0][        RdTagWidth-1:0] rd_req_tag_o,
    input  logic       [NumEngines-1:0]                         rd_rsp_valid_i,
    input  logic       [NumEngines-1:0][        RdTagWidth-1:0] rd_rsp_tag_i,
    input  logic       [NumEngines-1:0][ $bits(ext_word_t)-1:0] rd_rsp_data_i,
    output logic       [NumEngines-1:0]                         wr_req_valid_o,
    input  logic       [NumEngines-1:0]                         wr_req_ready_i,
    output logic       [NumEngines-1:0][ $bits(mem_addr_t)-1:0] wr_req_addr_o,
    output logic       [NumEngines-1:0][ $bits(ext_word_t)-1:0] wr_req_data_o,
    output logic       [NumEngines-1:0]                         out_wr_valid_o,
    output logic       [NumEngines-1:0][       OffsetWidth-1:0] out_wr_unit_o,
    output logic       [NumEngines-1:0][ $bits(out_unit_t)-1:0] out_wr_data_o
);

  localparam int unsigned IdxWidth = $clog2(WindowLen);

  // Reset is held inside until the testbench has driven it low on a clock edge, because the
  // simulator evaluates the checks once with the random initial state before the first write.
  logic reset_seen = 1'b0;
  logic dut_rst_n;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_ni && reset_seen;

  // neighbour links, chained with the ends tied off
  logic       [NumEngines:0]               alpha_valid;
  bound_vec_t [NumEngines:0]               alpha;
  logic       [NumEngines:0]               beta_valid;
  logic       [NumEngines:0]               beta_sel;
  bound_vec_t [NumEngines:0]               beta;
  logic       [NumEngines:0]               bnd_valid;
  logic       [NumEngines:0][IdxWidth-1:0] bnd_idx;
  apri_t      [NumEngines:0]               bnd_lsa;
  llr_t       [NumEngines:0]               bnd_lz;

  assign alpha_valid[0] = 1'b0;
  assign alpha[0] = '0;
  assign beta_valid[NumEngines] = 1'b0;
  assign beta_sel[NumEngines] = 1'b0;
  assign beta[NumEngines] = '0;
  assign bnd_valid[NumEngines] = 1'b0;
  assign bnd_idx[NumEngines] = '0;
  assign bnd_lsa[NumEngines] = '0;
  assign bnd_lz[NumEngines] = '0;

  for (genvar p = 0; p < NumEngines; p++) begin : gen_engine
    atd_siso #(
        .NumEngines (NumEngines),
        .WindowLen  (WindowLen),
        .LlrWidth   (LlrWidth),
        .MaxBlockLen(MaxBlockLen)
    ) u_dut (
        .clk_i            (clk_i),
        .rst_ni           (dut_rst_n),
        .engine_idx_i     (EngineIdxWidth'(p)),
        .half_start_i     (half_start_i),
        .half_cfg_i       (half_cfg_i),
        .half_abort_i     (half_abort_i),
        .done_o           (done_o[p]),
        .mismatch_o       (mismatch_o[p]),
        .zero_app_o       (zero_app_o[p]),
        .chan_rd_en_o     (chan_rd_en_o[p]),
        .chan_rd_addr_o   (chan_rd_addr_o[p]),
        .chan_rd_data_i   (chan_rd_data_i[p]),
        .tail_i           (tail_i),
        .addr_req_o       (addr_req_o[p]),
        .addr_idx_o       (addr_idx_o[p]),
        .addr_i           (addr_i[p]),
        .rd_req_valid_o   (rd_req_valid_o[p]),
        .rd_req_ready_i   (rd_req_ready_i[p]),
        .rd_req_addr_o    (rd_req_addr_o[p]),
        .rd_req_tag_o     (rd_req_tag_o[p]),
        .rd_rsp_valid_i   (rd_rsp_valid_i[p]),
        .rd_rsp_tag_i     (rd_rsp_tag_i[p]),
        .rd_rsp_data_i    (rd_rsp_data_i[p]),
        .wr_req_valid_o   (wr_req_valid_o[p]),
        .wr_req_ready_i   (wr_req_ready_i[p]),
        .wr_req_addr_o    (wr_req_addr_o[p]),
        .wr_req_data_o    (wr_req_data_o[p]),
        .out_wr_valid_o   (out_wr_valid_o[p]),
        .out_wr_unit_o    (out_wr_unit_o[p]),
        .out_wr_data_o    (out_wr_data_o[p]),
        .nbr_alpha_valid_o(alpha_valid[p+1]),
        .nbr_alpha_o      (alpha[p+1]),
        .nbr_alpha_valid_i(alpha_valid[p]),
        .nbr_alpha_i      (alpha[p]),
        .nbr_beta_valid_o (beta_valid[p]),
        .nbr_beta_sel_o   (beta_sel[p]),
        .nbr_beta_o       (beta[p]),
        .nbr_beta_valid_i (beta_valid[p+1]),
        .nbr_beta_sel_i   (beta_sel[p+1]),
        .nbr_beta_i       (beta[p+1]),
        .bnd_valid_o      (bnd_valid[p]),
        .bnd_idx_o        (bnd_idx[p]),
        .bnd_lsa_o        (bnd_lsa[p]),
        .bnd_lz_o         (bnd_lz[p]),
        .bnd_valid_i      (bnd_valid[p+1]),
        .bnd_idx_i        (bnd_idx[p+1]),
        .bnd_lsa_i        (bnd_lsa[p+1]),
        .bnd_lz_i         (bnd_lz[p+1])
    );
  end

endmodule
