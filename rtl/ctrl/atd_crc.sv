module atd_crc
  import atd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // per-job setup
    input logic                      build_i,
    input logic [      CrcWidth-1:0] poly_i,
    input logic [      CrcWidth-1:0] init_i,
    input logic [CrcDegreeWidth-1:0] degree_i,

    // check of the decisions in one output buffer half
    input  logic       check_i,
    input  logic       buf_i,
    input  block_len_t block_len_i,
    output logic       idle_o,
    output logic       done_o,
    output logic       pass_o,

    // output buffer reads, data two cycles after the enable
    output logic                       crc_rd_en_o,
    output logic                       crc_rd_buf_o,
    output block_len_t                 crc_rd_unit_o,
    input  logic       [UnitSteps-1:0] crc_rd_hard_i
);

  `include "atd_assert.svh"

  localparam int unsigned UnitShift = $clog2(UnitSteps);
  localparam int unsigned RemWidth = UnitShift;
  localparam int unsigned StepCountWidth = $clog2(UnitSteps + 1);

  typedef logic [CrcWidth-1:0] crc_word_t;

  typedef enum logic [1:0] {
    CrcIdle,
    CrcBuild,
    CrcCheck,
    CrcTail
  } crc_state_e;

  crc_state_e state_d, state_q;
  logic built_d, built_q;
  crc_word_t poly_d, poly_q;
  crc_word_t init_d, init_q;
  crc_word_t column_d[CrcWidth];
  crc_word_t column_q[CrcWidth];
  logic [StepCountWidth-1:0] steps_d, steps_q;
  crc_word_t remainder_d, remainder_q;
  logic rd_buf_d, rd_buf_q;
  logic issuing_d, issuing_q;
  block_len_t unit_d, unit_q;
  block_len_t last_unit_d, last_unit_q;
  logic [RemWidth-1:0] rem_d, rem_q;
  logic [1:0] ret_valid_q;
  logic [1:0] ret_last_q;
  logic [UnitSteps-1:0] tail_bits_d, tail_bits_q;
  logic done_d, done_q;
  logic pass_d, pass_q;
  crc_word_t unit_input;
  crc_word_t unit_update;
  crc_word_t bit_update;
  logic rd_en;
  logic unit_ret;

  // one step of the left-aligned register, so the degree only shifts the polynomial
  function automatic crc_word_t crc_step(input crc_word_t value, input logic data,
                                         input crc_word_t poly);
    crc_step = {value[CrcWidth-2:0], 1'b0} ^ ((value[CrcWidth-1] ^ data) ? poly : '0);
  endfunction

  // sixteen steps at once: the decisions are added at the top and the matrix is applied
  always_comb begin
    unit_input = remainder_q;
    for (int unsigned i = 0; i < UnitSteps; i++) begin
      unit_input[CrcWidth-1-i] = remainder_q[CrcWidth-1-i] ^ crc_rd_hard_i[i];
    end
    unit_update = '0;
    for (int unsigned row = 0; row < CrcWidth; row++) begin
      for (int unsigned col = 0; col < CrcWidth; col++) begin
        unit_update[row] = unit_update[row] ^ (column_q[col][row] & unit_input[col]);
      end
    end
    bit_update = crc_step(remainder_q, tail_bits_q[0], poly_q);
  end

  assign unit_ret = ret_valid_q[1];
  assign rd_en = (state_q == CrcCheck) && issuing_q;

  always_comb begin
    state_d = state_q;
    built_d = built_q;
    poly_d = poly_q;
    init_d = init_q;
    column_d = column_q;
    steps_d = steps_q;
    remainder_d = remainder_q;
    rd_buf_d = rd_buf_q;
    issuing_d = issuing_q;
    unit_d = unit_q;
    last_unit_d = last_unit_q;
    rem_d = rem_q;
    tail_bits_d = tail_bits_q;
    done_d = 1'b0;
    pass_d = pass_q;

    unique case (state_q)
      CrcIdle: begin
        if (build_i) begin
          state_d = CrcBuild;
          built_d = 1'b0;
          poly_d  = poly_i << (CrcWidth - 32'(degree_i));
          init_d  = init_i << (CrcWidth - 32'(degree_i));
          for (int unsigned col = 0; col < CrcWidth; col++) begin
            column_d[col] = crc_word_t'(1) << col;
          end
          steps_d = StepCountWidth'(UnitSteps);
        end else if (check_i) begin
          state_d = CrcCheck;
          remainder_d = init_q;
          rd_buf_d = buf_i;
          issuing_d = 1'b1;
          unit_d = '0;
          last_unit_d = (block_len_i - 1'b1) >> UnitShift;
          rem_d = block_len_i[RemWidth-1:0];
        end
      end

      // column col becomes M^16 e_col after sixteen single steps
      CrcBuild: begin
        for (int unsigned col = 0; col < CrcWidth; col++) begin
          column_d[col] = crc_step(column_q[col], 1'b0, poly_q);
        end
        steps_d = steps_q - 1'b1;
        if (steps_q == StepCountWidth'(1)) begin
          state_d = CrcIdle;
          built_d = 1'b1;
        end
      end

      CrcCheck: begin
        if (rd_en) begin
          unit_d = unit_q + 1'b1;
          if (unit_q == last_unit_q) begin
            issuing_d = 1'b0;
          end
        end
        if (unit_ret) begin
          if (ret_last_q[1] && rem_q != '0) begin
            state_d = CrcTail;
            tail_bits_d = crc_rd_hard_i;
            steps_d = StepCountWidth'(rem_q);
          end else begin
            remainder_d = unit_update;
            if (ret_last_q[1]) begin
              state_d = CrcIdle;
              done_d  = 1'b1;
              pass_d  = unit_update == '0;
            end
          end
        end
      end

      // a last unit shorter than sixteen decisions goes one step per cycle
      CrcTail: begin
        remainder_d = bit_update;
        tail_bits_d = tail_bits_q >> 1;
        steps_d = steps_q - 1'b1;
        if (steps_q == StepCountWidth'(1)) begin
          state_d = CrcIdle;
          done_d  = 1'b1;
          pass_d  = bit_update == '0;
        end
      end

      default: state_d = CrcIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CrcIdle;
      built_q <= 1'b0;
      poly_q <= '0;
      init_q <= '0;
      steps_q <= '0;
      remainder_q <= '0;
      rd_buf_q <= 1'b0;
      issuing_q <= 1'b0;
      unit_q <= '0;
      last_unit_q <= '0;
      rem_q <= '0;
      tail_bits_q <= '0;
      ret_valid_q <= '0;
      ret_last_q <= '0;
      done_q <= 1'b0;
      pass_q <= 1'b0;
    end else begin
      state_q <= state_d;
      built_q <= built_d;
      poly_q <= poly_d;
      init_q <= init_d;
      steps_q <= steps_d;
      remainder_q <= remainder_d;
      rd_buf_q <= rd_buf_d;
      issuing_q <= issuing_d;
      unit_q <= unit_d;
      last_unit_q <= last_unit_d;
      rem_q <= rem_d;
      tail_bits_q <= tail_bits_d;
      ret_valid_q <= {ret_valid_q[0], rd_en};
      ret_last_q <= {ret_last_q[0], rd_en && unit_q == last_unit_q};
      done_q <= done_d;
      pass_q <= pass_d;
    end
  end

  // the matrix is datapath and is always rebuilt before use
  always_ff @(posedge clk_i) begin
    column_q <= column_d;
  end

  assign idle_o = state_q == CrcIdle;
  assign done_o = done_q;
  assign pass_o = pass_q;
  assign crc_rd_en_o = rd_en;
  assign crc_rd_buf_o = rd_buf_q;
  assign crc_rd_unit_o = unit_q;

  // checks
  `ATD_ASSERT(BuildWhenIdle, build_i |-> state_q == CrcIdle, clk_i, rst_ni)
  `ATD_ASSERT(CheckWhenBuilt, check_i |-> state_q == CrcIdle && built_q && !build_i, clk_i, rst_ni)
  `ATD_ASSERT(DegreeLegal,
              build_i |-> degree_i >= CrcDegreeWidth'(8) && degree_i <= CrcDegreeWidth'(CrcWidth),
              clk_i, rst_ni)
  `ATD_ASSERT(CheckLength, check_i |-> block_len_i >= block_len_t'(MinBlockLen), clk_i, rst_ni)
  `ATD_ASSERT(ReturnsWhileChecking, unit_ret |-> state_q == CrcCheck, clk_i, rst_ni)

endmodule
