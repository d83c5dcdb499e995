module atd_ext_out
  import atd_pkg::*;
  import atd_siso_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           enable_i,
    input  decoder_e                       decoder_i,
    input  logic                           write_out_i,
    input  logic          [ScaleWidth-1:0] ext_scale_i,
    input  logic                           valid_i,
    input  logic                           final_i,
    input  offset_t                        offset_i,
    input  step_data_t                     data_i,
    input  split_metric_t                  root0_i,
    input  split_metric_t                  root1_i,
    // extrinsic writes
    output logic                           wr_req_valid_o,
    input  logic                           wr_req_ready_i,
    output mem_addr_t                      wr_req_addr_o,
    output ext_word_t                      wr_req_data_o,
    // output units
    output logic                           out_wr_valid_o,
    output offset_t                        out_wr_unit_o,
    output out_unit_t                      out_wr_data_o,
    // status
    output logic                           mismatch_o,
    output logic                           zero_app_o,
    output logic                           ready_o,
    output logic                           retired_o,
    output logic                           drained_o
);

  `include "atd_assert.svh"

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned WriteWidth = $bits(mem_addr_t) + $bits(ext_word_t);
  localparam int unsigned UnitIdxWidth = $clog2(UnitSteps);

  typedef logic signed [AppWidth:0] app_t;
  typedef logic signed [SoftWidth-1:0] soft_t;

  localparam app_t SoftHigh = app_t'(SoftMax);
  localparam app_t SoftLow = -app_t'(SoftMax);

  typedef struct packed {
    logic    valid;
    logic    final_step;
    offset_t offset;
  } out_tok_t;

  typedef struct packed {
    llr_t      x;
    logic      dec;
    mem_addr_t addr;
  } out_data_t;

  out_tok_t tok_q[3];
  apri_t lsa_q;
  out_data_t data_q[3];
  metric_t le_q;
  app_t app_q;
  wide_t product_q;
  apri_t les_q;
  logic hard_q;
  soft_t soft_q;
  logic zero_q;

  // extrinsic value, a-posteriori value and scaled extrinsic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_q <= '{default: '0};
    end else if (clear_i) begin
      tok_q <= '{default: '0};
    end else if (enable_i) begin
      tok_q[0] <= '{valid: valid_i, final_step: final_i, offset: offset_i};
      tok_q[1] <= tok_q[0];
      tok_q[2] <= tok_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      lsa_q <= data_i.lsa;
      data_q[0] <= '{x: data_i.x, dec: data_i.dec, addr: data_i.addr};
      data_q[1] <= data_q[0];
      data_q[2] <= data_q[1];
      le_q <= resolve(root0_i) - resolve(root1_i);
      app_q <= app_t'(lsa_q) + app_t'(signed'(le_q));
      product_q <= wide_t'(signed'(le_q)) * wide_t'({1'b0, ext_scale_i});
      les_q <= sat_apri((product_q + wide_t'(8)) >>> 4);
      hard_q <= app_q < 0;
      zero_q <= app_q == '0;
      if (app_q > SoftHigh) begin
        soft_q <= soft_t'(SoftHigh);
      end else if (app_q < SoftLow) begin
        soft_q <= soft_t'(SoftLow);
      end else begin
        soft_q <= soft_t'(app_q);
      end
    end
  end

  // extrinsic word of the decoder in use
  out_tok_t last_tok;
  out_data_t last_data;
  ext_word_t word;
  logic push;
  logic fifo_ready;
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;

  assign last_tok = tok_q[2];
  assign last_data = data_q[2];
  assign push = enable_i && last_tok.valid;

  always_comb begin
    if (decoder_i == DecD1) begin
      word = {1'b0, sat_apri(wide_t'(last_data.x) + wide_t'(les_q))};
    end else begin
      word = {hard_q, les_q};
    end
  end

  atd_fifo #(
      .Width(WriteWidth),
      .Depth(FifoDepth)
  ) u_wr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  ({last_data.addr, word}),
      .out_valid_o(wr_req_valid_o),
      .out_ready_i(wr_req_ready_i),
      .out_data_o ({wr_req_addr_o, wr_req_data_o}),
      .count_o    (fifo_count)
  );

  // output units, filled from the top step down
  out_unit_t unit_q;
  out_unit_t unit_next;
  logic [UnitIdxWidth-1:0] lane;
  logic collect;
  logic unit_valid_q;
  offset_t unit_idx_q;
  out_unit_t unit_out_q;

  assign lane = last_tok.offset[UnitIdxWidth-1:0];
  assign collect = push && decoder_i == DecD1 && write_out_i;

  always_comb begin
    unit_next = unit_q;
    unit_next.hard[lane] = hard_q;
    unit_next.soft_llr[lane] = soft_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q <= '0;
      unit_valid_q <= 1'b0;
    end else if (clear_i) begin
      unit_q <= '0;
      unit_valid_q <= 1'b0;
    end else begin
      unit_valid_q <= collect && lane == '0;
      if (collect) begin
        unit_q <= lane == '0 ? '0 : unit_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (collect && lane == '0) begin
      unit_idx_q <= last_tok.offset >> UnitIdxWidth;
      unit_out_q <= unit_next;
    end
  end

  assign out_wr_valid_o = unit_valid_q;
  assign out_wr_unit_o  = unit_idx_q;
  assign out_wr_data_o  = unit_out_q;

  // status of the half
  logic mismatch_q;
  logic zero_app_q;
  logic retired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_q <= 1'b0;
      zero_app_q <= 1'b0;
      retired_q  <= 1'b0;
    end else if (clear_i) begin
      mismatch_q <= 1'b0;
      zero_app_q <= 1'b0;
      retired_q  <= 1'b0;
    end else begin
      if (collect && (hard_q != last_data.dec || zero_q)) begin
        mismatch_q <= 1'b1;
      end
      if (collect && zero_q) begin
        zero_app_q <= 1'b1;
      end
      if (push && last_tok.final_step) begin
        retired_q <= 1'b1;
      end
    end
  end

  assign mismatch_o = mismatch_q;
  assign zero_app_o = zero_app_q;
  assign ready_o = fifo_ready;
  assign retired_o = retired_q;
  assign drained_o = fifo_count == '0 && !unit_valid_q;

  `ATD_ASSERT(PushOnlyWhenRoom, push |-> fifo_ready, clk_i, rst_ni)
  `ATD_ASSERT(WriteHeldWhileStalled,
              wr_req_valid_o && !wr_req_ready_i && !clear_i |=> wr_req_valid_o && $stable
              (wr_req_addr_o) && $stable(wr_req_data_o), clk_i, rst_ni)
  `ATD_COVER(WriteRefusedStall, wr_req_valid_o && !wr_req_ready_i && !fifo_ready, clk_i, rst_ni)

endmodule
