module atd_bmu
  import atd_pkg::*;
  import atd_siso_pkg::*;
#(
    parameter bit OutputReg = 1'b1
) (
    input  logic       clk_i,
    input  logic       enable_i,
    input  decoder_e   decoder_i,
    input  logic       first_half_i,
    input  logic       from_bnd_i,
    input  llr_t       x_i,
    input  llr_t       z_i,
    input  apri_t      ext_i,
    input  apri_t      bnd_lsa_i,
    input  llr_t       bnd_lz_i,
    output branch_in_t branch_o
);

  apri_t apriori;
  apri_t lsa_d, lsa_q;
  llr_t lz_d, lz_q;
  branch_in_t branch_d;

  // systematic plus a-priori input of the decoder in use
  assign apriori = first_half_i ? '0 : ext_i;

  always_comb begin
    if (from_bnd_i) begin
      lsa_d = bnd_lsa_i;
      lz_d  = bnd_lz_i;
    end else if (decoder_i == DecD1) begin
      lsa_d = sat_apri(wide_t'(x_i) + wide_t'(apriori));
      lz_d  = z_i;
    end else begin
      lsa_d = ext_i;
      lz_d  = z_i;
    end
  end

  // first stage
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      lsa_q <= lsa_d;
      lz_q  <= lz_d;
    end
  end

  // second stage, with the one sum the branches need
  assign branch_d.lsa  = lsa_q;
  assign branch_d.lz   = lz_q;
  assign branch_d.both = gamma_t'(lsa_q) + gamma_t'(lz_q);

  // Without the output register, the second stage is registered in the recursion unit.
  if (OutputReg) begin : gen_output_reg
    branch_in_t branch_q;

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        branch_q <= branch_d;
      end
    end

    assign branch_o = branch_q;
  end else begin : gen_output_comb
    assign branch_o = branch_d;
  end

endmodule
