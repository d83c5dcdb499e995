module atd_bound_store
  import atd_pkg::*;
  import atd_siso_pkg::*;
#(
    parameter int unsigned NumEngines  = 8,
    parameter int unsigned WindowLen   = 32,
    // the build limit shadows the package limit of the same name on purpose
    // verilator lint_off VARHIDDEN
    parameter int unsigned MaxBlockLen = 16384
    // verilator lint_on VARHIDDEN
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,
    input  decoder_e    decoder_i,
    input  logic        first_of_decoder_i,
    input  logic        single_window_i,
    // registered captures of the recursion units, valid the cycle after their strobe
    input  logic        beta_cap_i,
    input  win_num_t    beta_cap_win_i,
    input  split_vec_t  beta_cap_vec_i,
    input  logic        alpha_cap_i,
    input  split_vec_t  alpha_cap_vec_i,
    // start vectors
    input  logic        carried_rd_i,
    input  win_num_t    carried_rd_win_i,
    input  start_src_e  acq_src_i,
    input  metric_vec_t tail_beta_i,
    output metric_vec_t acq_start_o,
    input  start_src_e  fwd_src_i,
    output metric_vec_t fwd_start_o,
    // neighbour links
    output logic        nbr_alpha_valid_o,
    output bound_vec_t  nbr_alpha_o,
    input  logic        nbr_alpha_valid_i,
    input  bound_vec_t  nbr_alpha_i,
    output logic        nbr_beta_valid_o,
    output logic        nbr_beta_sel_o,
    output bound_vec_t  nbr_beta_o,
    input  logic        nbr_beta_valid_i,
    input  logic        nbr_beta_sel_i,
    input  bound_vec_t  nbr_beta_i
);

  `include "atd_assert.svh"

  localparam int unsigned SegWindows = (MaxBlockLen + NumEngines * WindowLen - 1) /
      (NumEngines * WindowLen);
  localparam int unsigned WinAddrWidth = SegWindows > 1 ? $clog2(SegWindows) : 1;
  localparam int unsigned BetaDepth = 2 ** (WinAddrWidth + 1);
  localparam int unsigned BoundVecWidth = $bits(bound_vec_t);

  // conversion to stored form, sat10 of the metric relative to state 0
  typedef struct packed {
    logic     valid;
    win_num_t win;
  } cap_tag_t;

  cap_tag_t beta_tag_q[2];
  cap_tag_t alpha_tag_q[2];
  bound_vec_t beta_bound_d;
  bound_vec_t beta_bound_q;
  bound_vec_t alpha_bound_q;

  function automatic metric_vec_t relative(input split_vec_t vec);
    for (int unsigned rel_state = 0; rel_state < NumStates; rel_state++) begin
      relative[rel_state] = vec[rel_state].max + metric_t'(vec[rel_state].corr) - vec[0].max - metric_t'(vec[0].corr);
    end
  endfunction

  function automatic bound_vec_t to_bound(input metric_vec_t vec);
    for (int unsigned bound_state = 0; bound_state < NumStates; bound_state++) begin
      to_bound[bound_state] = sat_apri(wide_t'(signed'(vec[bound_state])));
    end
  endfunction

  function automatic metric_vec_t from_bound(input bound_vec_t vec);
    for (int unsigned metric_state = 0; metric_state < NumStates; metric_state++) begin
      from_bound[metric_state] = metric_t'(vec[metric_state]);
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beta_tag_q  <= '{default: '0};
      alpha_tag_q <= '{default: '0};
    end else begin
      beta_tag_q[0]  <= '{valid: beta_cap_i, win: beta_cap_win_i};
      beta_tag_q[1]  <= beta_tag_q[0];
      alpha_tag_q[0] <= '{valid: alpha_cap_i, win: '0};
      alpha_tag_q[1] <= alpha_tag_q[0];
    end
  end

  // conversion a cycle after the capture, so the acs step and the relative sum never share a cycle
  assign beta_bound_d = beta_tag_q[0].valid ? to_bound(relative(beta_cap_vec_i)) : beta_bound_q;

  always_ff @(posedge clk_i) begin
    beta_bound_q <= beta_bound_d;
    if (alpha_tag_q[0].valid) begin
      alpha_bound_q <= to_bound(relative(alpha_cap_vec_i));
    end
  end

  // carried betas of the own window starts, one set per decoder
  logic [WinAddrWidth:0] beta_waddr;
  logic [WinAddrWidth:0] beta_raddr;
  logic [BoundVecWidth-1:0] beta_rdata;
  logic beta_win_fits;

  assign beta_win_fits = beta_tag_q[1].win < win_num_t'(SegWindows);
  assign beta_waddr = {decoder_i == DecD2, beta_tag_q[1].win[WinAddrWidth-1:0]};
  assign beta_raddr = {decoder_i == DecD2, carried_rd_win_i[WinAddrWidth-1:0]};

  atd_ram_1r1w #(
      .Depth(BetaDepth),
      .Width(BoundVecWidth)
  ) u_beta_ram (
      .clk_i  (clk_i),
      .we_i   (beta_tag_q[1].valid && beta_win_fits),
      .waddr_i(beta_waddr),
      .wdata_i(beta_bound_q),
      .re_i   (carried_rd_i),
      .raddr_i(beta_raddr),
      .rdata_o(beta_rdata)
  );

  // neighbour values, kept per decoder for its next half and fixed for the running half
  bound_vec_t recv_alpha_q[2];
  bound_vec_t recv_beta_q[2][2];
  bound_vec_t cur_alpha_q;
  bound_vec_t cur_beta_q[2];
  logic dec_idx;

  assign dec_idx = decoder_i == DecD2;

  always_ff @(posedge clk_i) begin
    if (nbr_alpha_valid_i) begin
      recv_alpha_q[dec_idx] <= nbr_alpha_i;
    end
    if (nbr_beta_valid_i) begin
      recv_beta_q[dec_idx][nbr_beta_sel_i] <= nbr_beta_i;
    end
  end

  // The running half reads the values of the previous half of its decoder, which are copied
  // at the start because a fast neighbour can overwrite them before they are used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_alpha_q <= '0;
      cur_beta_q  <= '{default: '0};
    end else if (start_i) begin
      if (first_of_decoder_i) begin
        cur_alpha_q <= '0;
        cur_beta_q  <= '{default: '0};
      end else begin
        cur_alpha_q <= recv_alpha_q[dec_idx];
        cur_beta_q  <= recv_beta_q[dec_idx];
      end
    end
  end

  // start vector selection
  function automatic metric_vec_t known_start();
    for (int unsigned start_state = 0; start_state < NumStates; start_state++) begin
      known_start[start_state] = start_state == 0 ? '0 : metric_t'(-StartPenalty);
    end
  endfunction

  always_comb begin
    unique case (acq_src_i)
      StartTail: acq_start_o = tail_beta_i;
      StartCarried: acq_start_o = first_of_decoder_i ? '0 : from_bound(beta_rdata);
      StartNbr0: acq_start_o = from_bound(cur_beta_q[0]);
      StartNbr1: acq_start_o = from_bound(cur_beta_q[1]);
      default: acq_start_o = '0;
    endcase
  end

  always_comb begin
    unique case (fwd_src_i)
      StartKnown: fwd_start_o = known_start();
      StartCarried: fwd_start_o = from_bound(cur_alpha_q);
      default: fwd_start_o = '0;
    endcase
  end

  // outgoing boundary values
  // With one window per segment, the beta the previous engine needs one window past this
  // segment is the next engine's window 0 beta, so it is passed on as this engine's window 1.
  logic own_beta;
  logic own_beta_d;
  logic relay_valid_d;
  logic relay_valid_q;
  bound_vec_t relay_d;
  bound_vec_t relay_q;
  logic nbr_beta_valid_q;
  logic nbr_beta_sel_q;
  bound_vec_t nbr_beta_q;

  assign own_beta   = beta_tag_q[1].valid && beta_tag_q[1].win < win_num_t'(2);
  assign own_beta_d = beta_tag_q[0].valid && beta_tag_q[0].win < win_num_t'(2);

  always_comb begin
    relay_valid_d = relay_valid_q;
    if (start_i) begin
      relay_valid_d = 1'b0;
    end else if (nbr_beta_valid_i && !nbr_beta_sel_i && single_window_i) begin
      relay_valid_d = 1'b1;
    end else if (!own_beta) begin
      relay_valid_d = 1'b0;
    end
  end

  assign relay_d = nbr_beta_valid_i && !nbr_beta_sel_i ? nbr_beta_i : relay_q;

  // The neighbour beta outputs are loaded a cycle early from the next-state values, to keep the
  // tag compare and the select off the path to the engine's ports.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relay_valid_q    <= 1'b0;
      nbr_beta_valid_q <= 1'b0;
      nbr_beta_sel_q   <= 1'b1;
    end else begin
      relay_valid_q    <= relay_valid_d;
      nbr_beta_valid_q <= own_beta_d || relay_valid_d;
      nbr_beta_sel_q   <= own_beta_d ? beta_tag_q[0].win[0] : 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    relay_q    <= relay_d;
    nbr_beta_q <= own_beta_d ? beta_bound_d : relay_d;
  end

  assign nbr_alpha_valid_o = alpha_tag_q[1].valid;
  assign nbr_alpha_o = alpha_bound_q;
  assign nbr_beta_valid_o = nbr_beta_valid_q;
  assign nbr_beta_sel_o = nbr_beta_sel_q;
  assign nbr_beta_o = nbr_beta_q;

  // neighbour outputs against the current selection
  `ATD_ASSERT(BetaValidMatchesSelect, nbr_beta_valid_o == (own_beta || relay_valid_q), clk_i,
              rst_ni)
  `ATD_ASSERT(BetaSelMatchesSelect, nbr_beta_sel_o == (own_beta ? beta_tag_q[1].win[0] : 1'b1),
              clk_i, rst_ni)
  `ATD_ASSERT(BetaMatchesSelect, nbr_beta_o == (own_beta ? beta_bound_q : relay_q), clk_i, rst_ni)

  `ATD_ASSERT(OneRelayAtATime,
              nbr_beta_valid_i && !nbr_beta_sel_i && single_window_i |-> !relay_valid_q, clk_i,
              rst_ni)
  `ATD_ASSERT(NoOwnWindowOneWhenSingle, own_beta && single_window_i |-> !beta_tag_q[1].win[0],
              clk_i, rst_ni)
  `ATD_ASSERT(CarriedWindowFits, carried_rd_i |-> carried_rd_win_i < win_num_t'(SegWindows), clk_i,
              rst_ni)
  `ATD_ASSERT(BetaWindowFits, beta_tag_q[1].valid |-> beta_win_fits, clk_i, rst_ni)
  `ATD_COVER(RelayedBeta, relay_valid_q && !own_beta, clk_i, rst_ni)

endmodule
