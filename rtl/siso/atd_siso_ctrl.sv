module atd_siso_ctrl
  import atd_pkg::*;
  import atd_siso_pkg::*;
#(
    parameter int unsigned WindowLen = 32
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic         [ EngineIdxWidth-1:0] engine_idx_i,
    input  logic                               half_start_i,
    input  half_cfg_t                          half_cfg_i,
    input  logic                               half_abort_i,
    output logic                               done_o,
    // half configuration
    output half_cfg_t                          cfg_o,
    output logic                               start_o,
    output logic                               clear_o,
    output logic                               last_engine_o,
    output logic         [$clog2(WindowLen):0] bnd_len_o,
    output logic                               single_window_o,
    output trellis_sel_t                       trellis_sel_o,
    output tree_sel_t                          tree_state_o,
    output tree_sel_t                          tree_gate_o,
    // fill
    output logic                               chan_rd_en_o,
    output offset_t                            chan_rd_addr_o,
    output logic                               addr_req_o,
    output offset_t                            addr_idx_o,
    output logic                               issue_o,
    output buf_idx_t                           issue_buf_o,
    output step_idx_t                          issue_idx_o,
    output logic                               issue_assign_o,
    output logic         [$clog2(WindowLen):0] issue_len_o,
    input  logic                               issue_ready_i,
    input  logic         [  NumWindowBufs-1:0] complete_i,
    input  logic                               bnd_complete_i,
    input  logic                               tail_ready_i,
    // rotation
    input  logic                               out_ready_i,
    input  logic                               retired_i,
    input  logic                               drained_i,
    output logic                               go_o,
    output step_tok_t                          acq_tok_o,
    output step_tok_t                          fwd_tok_o,
    output step_tok_t                          bwd_tok_o,
    output start_src_e                         acq_src_o,
    output start_src_e                         fwd_src_o,
    output start_src_e                         bwd_src_o,
    output logic                               carried_rd_o,
    output win_num_t                           carried_rd_win_o
);

  `include "atd_assert.svh"

  localparam int unsigned IdxWidth = $clog2(WindowLen);
  localparam int unsigned LenWidth = IdxWidth + 1;
  localparam int unsigned PosWidth = BlockLenWidth + 2;

  typedef logic [LenWidth-1:0] len_t;
  typedef logic signed [PosWidth-1:0] pos_t;

  // one window as seen by the rotation
  typedef struct packed {
    logic     own;
    logic     last;
    logic     bnd;
    logic     bnd1;
    win_num_t win;
    buf_idx_t buf_idx;
    len_t     len;
    offset_t  pos;
  } win_desc_t;

  typedef enum logic [2:0] {
    StIdle,
    StBase,
    StRel,
    StLimits,
    StRun
  } state_e;

  state_e state_q;
  half_cfg_t cfg_q;
  logic done_q;
  logic inactive;

  // half start and abort
  assign inactive = {1'b0, engine_idx_i} >= half_cfg_i.num_active;
  assign clear_o  = half_start_i || half_abort_i;
  assign start_o  = state_q == StBase;

  // engine limits, computed in the first cycles of a half
  pos_t seg_base_q;
  pos_t rel_len_q;
  pos_t len_q;
  pos_t bnd_rest;
  pos_t own_len;
  logic last_engine_q;
  len_t bnd_len_q;
  logic bnd_last_q;
  logic single_window_q;

  assign bnd_rest = rel_len_q - pos_t'(cfg_q.seg_len);
  assign own_len  = rel_len_q <= pos_t'(cfg_q.seg_len) ? rel_len_q : pos_t'(cfg_q.seg_len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_base_q <= '0;
      rel_len_q <= '0;
      len_q <= '0;
      last_engine_q <= 1'b1;
      bnd_len_q <= '0;
      bnd_last_q <= 1'b1;
      single_window_q <= 1'b0;
    end else begin
      unique case (state_q)
        StBase: begin
          seg_base_q <= (engine_idx_i[0] ? pos_t'(cfg_q.seg_len) : '0) +
            (engine_idx_i[1] ? pos_t'(cfg_q.seg_len) << 1 : '0) +
            (engine_idx_i[2] ? pos_t'(cfg_q.seg_len) << 2 : '0);
        end
        StRel:   rel_len_q <= pos_t'(cfg_q.block_len) - seg_base_q;
        StLimits: begin
          last_engine_q <= rel_len_q <= pos_t'(cfg_q.seg_len);
          len_q <= own_len;
          bnd_len_q <= bnd_rest >= pos_t'(WindowLen) ? len_t'(WindowLen) : len_t'(bnd_rest);
          bnd_last_q <= bnd_rest <= pos_t'(WindowLen);
          single_window_q <= cfg_q.seg_len == block_len_t'(WindowLen);
        end
        default: ;
      endcase
    end
  end

  // trellis wiring from the polynomials
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trellis_sel_o <= '0;
      tree_state_o  <= '0;
      tree_gate_o   <= '0;
    end else if (state_q == StBase) begin
      for (int unsigned s = 0; s < NumStates; s++) begin
        logic feedback;
        logic forward;
        feedback = tap_parity(cfg_q.g0[PolyWidth-1:1], StateWidth'(s));
        forward  = tap_parity(cfg_q.g1[PolyWidth-1:1], StateWidth'(s));
        for (int unsigned a = 0; a < 2; a++) begin
          trellis_sel_o[s][a] <= {1'(a) ^ feedback, (cfg_q.g1[0] & 1'(a)) ^ forward};
        end
        for (int unsigned u = 0; u < 2; u++) begin
          tree_state_o[u][s] <= 1'(u) ^ feedback;
          tree_gate_o[u][s]  <= (cfg_q.g1[0] & (1'(u) ^ feedback)) ^ forward;
        end
      end
    end
  end

  // rotation state
  win_num_t slot_q;
  logic [IdxWidth-1:0] cycle_q;
  pos_t slot_pos_q;
  win_desc_t desc_q[4];
  win_desc_t desc_new;
  logic next_ready_q;
  logic slot_end;
  logic go;

  // fill state
  win_num_t fill_win_q;
  pos_t fill_off_q;
  step_idx_t fill_idx_q;
  buf_idx_t fill_buf_q;
  logic fill_more;
  logic issue;
  logic fill_win_end;
  pos_t fill_rest_q;
  logic fill_open_d;
  logic fill_open_q;

  // descriptor of the window entering the rotation
  always_comb begin
    pos_t rest;
    rest = len_q - slot_pos_q;
    desc_new = '0;
    desc_new.win = slot_q + 1'b1;
    desc_new.buf_idx = desc_q[0].buf_idx == buf_idx_t'(NumWindowBufs - 1) ? '0 :
        desc_q[0].buf_idx + 1'b1;
    desc_new.pos = offset_t'(slot_pos_q);
    desc_new.own = rest > 0;
    desc_new.last = desc_new.own && rest <= pos_t'(WindowLen);
    desc_new.bnd = !desc_new.own && desc_q[0].last;
    desc_new.bnd1 = !desc_new.own && desc_q[0].bnd;
    if (desc_new.own) begin
      desc_new.len = rest >= pos_t'(WindowLen) ? len_t'(WindowLen) : len_t'(rest);
    end else if (desc_new.bnd) begin
      desc_new.len = bnd_len_q;
    end
  end

  function automatic win_desc_t first_desc(input pos_t length);
    first_desc = '0;
    first_desc.own = 1'b1;
    first_desc.last = length <= pos_t'(WindowLen);
    first_desc.len = length >= pos_t'(WindowLen) ? len_t'(WindowLen) : len_t'(length);
  endfunction

  assign slot_end = cycle_q == IdxWidth'(WindowLen - 1);
  assign go = state_q == StRun && out_ready_i && (!slot_end || next_ready_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_ready_q <= 1'b0;
    end else begin
      next_ready_q <= (!desc_q[0].own || (fill_win_q > slot_q && complete_i[desc_q[0].buf_idx])) &&
          (!desc_q[0].bnd || last_engine_q || bnd_complete_i) && tail_ready_i;
    end
  end

  // fill issue, one step per cycle into the windows the rotation allows
  // The remaining length is counted down in its own register rather than taken as len_q minus
  // fill_off_q, to keep the subtraction out of the issue path to the channel memory.
  assign fill_more = fill_rest_q > 0;
  assign issue = fill_open_q && issue_ready_i;
  assign fill_win_end = fill_idx_q == step_idx_t'(WindowLen - 1) || fill_rest_q == pos_t'(1);

  assign chan_rd_en_o = issue;
  assign chan_rd_addr_o = offset_t'(fill_off_q);
  assign addr_req_o = issue;
  assign addr_idx_o = offset_t'(fill_off_q);
  assign issue_o = issue;
  assign issue_buf_o = fill_buf_q;
  assign issue_idx_o = fill_idx_q;
  assign issue_assign_o = fill_idx_q == '0;
  assign issue_len_o = fill_rest_q >= pos_t'(WindowLen) ? len_t'(WindowLen) : len_t'(fill_rest_q);

  // fill gate of the next cycle
  // The gate is taken from the values that the control state below loads, and registered so that
  // the issue to the channel and address memories leaves a flop through one gate. A change to
  // that update must be made here as well, or FillOpenMatches fails.
  always_comb begin
    state_e state_next;
    win_num_t slot_next;
    win_num_t fill_win_next;
    pos_t fill_rest_next;
    state_next = state_q;
    slot_next = slot_q;
    fill_win_next = fill_win_q;
    fill_rest_next = fill_rest_q;
    if (half_start_i) begin
      state_next = inactive ? StIdle : StBase;
      slot_next = '0;
      fill_win_next = '0;
      fill_rest_next = '0;
    end else if (half_abort_i) begin
      state_next = StIdle;
    end else begin
      unique case (state_q)
        StBase: state_next = StRel;
        StRel: state_next = StLimits;
        StLimits: state_next = StRun;
        StRun: begin
          if (retired_i && drained_i) begin
            state_next = StIdle;
          end
        end
        default: ;
      endcase

      if (state_q == StLimits) begin
        fill_rest_next = own_len;
      end

      if (go && slot_end) begin
        slot_next = slot_q + 1'b1;
      end

      if (issue) begin
        fill_rest_next = fill_rest_q - 1'b1;
        if (fill_win_end) begin
          fill_win_next = fill_win_q + 1'b1;
        end
      end
    end
    fill_open_d = state_next == StRun && fill_rest_next > 0 && fill_win_next <= slot_next + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_open_q <= 1'b0;
    end else begin
      fill_open_q <= fill_open_d;
    end
  end

  `ATD_ASSERT(FillOpenMatches,
              fill_open_q == (state_q == StRun && fill_more && fill_win_q <= slot_q + 1'b1), clk_i,
              rst_ni)

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      cfg_q <= '0;
      done_q <= 1'b1;
      slot_q <= '0;
      cycle_q <= '0;
      slot_pos_q <= '0;
      desc_q <= '{default: '0};
      fill_win_q <= '0;
      fill_off_q <= '0;
      fill_rest_q <= '0;
      fill_idx_q <= '0;
      fill_buf_q <= '0;
    end else if (half_start_i) begin
      state_q <= inactive ? StIdle : StBase;
      cfg_q <= half_cfg_i;
      done_q <= inactive;
      slot_q <= '0;
      cycle_q <= '0;
      slot_pos_q <= pos_t'(WindowLen);
      desc_q <= '{default: '0};
      fill_win_q <= '0;
      fill_off_q <= '0;
      fill_rest_q <= '0;
      fill_idx_q <= '0;
      fill_buf_q <= '0;
    end else if (half_abort_i) begin
      state_q <= StIdle;
      done_q  <= 1'b1;
    end else begin
      unique case (state_q)
        StBase: state_q <= StRel;
        StRel: state_q <= StLimits;
        StLimits: state_q <= StRun;
        StRun: begin
          if (retired_i && drained_i) begin
            state_q <= StIdle;
            done_q  <= 1'b1;
          end
        end
        default: ;
      endcase

      if (state_q == StLimits) begin
        desc_q[0]   <= first_desc(own_len);
        fill_rest_q <= own_len;
      end

      if (go) begin
        cycle_q <= slot_end ? '0 : cycle_q + 1'b1;
        if (slot_end) begin
          slot_q <= slot_q + 1'b1;
          slot_pos_q <= slot_pos_q < len_q ? slot_pos_q + pos_t'(WindowLen) : slot_pos_q;
          desc_q[0] <= desc_new;
          desc_q[1] <= desc_q[0];
          desc_q[2] <= desc_q[1];
          desc_q[3] <= desc_q[2];
        end
      end

      if (issue) begin
        fill_off_q  <= fill_off_q + 1'b1;
        fill_rest_q <= fill_rest_q - 1'b1;
        if (fill_win_end) begin
          fill_idx_q <= '0;
          fill_win_q <= fill_win_q + 1'b1;
          fill_buf_q <= fill_buf_q == buf_idx_t'(NumWindowBufs - 1) ? '0 : fill_buf_q + 1'b1;
        end else begin
          fill_idx_q <= fill_idx_q + 1'b1;
        end
      end
    end
  end

  // step tokens of the three units for the current cycle
  function automatic step_tok_t reverse_tok(input len_t len, input logic last,
                                            input buf_idx_t buf_idx, input win_num_t win,
                                            input offset_t pos, input logic [IdxWidth-1:0] cycle);
    reverse_tok = '0;
    reverse_tok.valid = len_t'(cycle) < len;
    reverse_tok.first = cycle == '0;
    reverse_tok.last = len_t'(cycle) == len - 1'b1;
    reverse_tok.final_step = reverse_tok.last && last;
    reverse_tok.buf_idx = buf_idx;
    reverse_tok.parity = win[0];
    reverse_tok.idx = step_idx_t'(len - 1'b1 - len_t'(cycle));
    reverse_tok.win = win;
    reverse_tok.offset = pos + offset_t'(reverse_tok.idx);
  endfunction

  always_comb begin
    acq_tok_o = reverse_tok(desc_q[1].len, desc_q[1].last, desc_q[1].buf_idx, desc_q[1].win,
                            desc_q[1].pos, cycle_q);
    acq_tok_o.valid = go && acq_tok_o.valid && (desc_q[1].own || (desc_q[1].bnd && !last_engine_q));
    acq_tok_o.from_bnd = desc_q[1].bnd;
    acq_tok_o.bnd_copy = desc_q[1].own && desc_q[1].win == '0;

    fwd_tok_o = '0;
    fwd_tok_o.valid = go && desc_q[2].own && len_t'(cycle_q) < desc_q[2].len;
    fwd_tok_o.first = cycle_q == '0 && desc_q[2].win == '0;
    fwd_tok_o.last = len_t'(cycle_q) == desc_q[2].len - 1'b1;
    fwd_tok_o.final_step = fwd_tok_o.last && desc_q[2].last;
    fwd_tok_o.buf_idx = desc_q[2].buf_idx;
    fwd_tok_o.parity = desc_q[2].win[0];
    fwd_tok_o.idx = step_idx_t'(cycle_q);
    fwd_tok_o.win = desc_q[2].win;
    fwd_tok_o.offset = desc_q[2].pos + offset_t'(cycle_q);

    bwd_tok_o = reverse_tok(desc_q[3].len, desc_q[3].last, desc_q[3].buf_idx, desc_q[3].win,
                            desc_q[3].pos, cycle_q);
    bwd_tok_o.valid = go && bwd_tok_o.valid && desc_q[3].own;
  end

  // start vectors of the windows in this slot
  always_comb begin
    if ((desc_q[1].own && desc_q[1].last && last_engine_q) || (desc_q[1].bnd && bnd_last_q)) begin
      acq_src_o = StartTail;
    end else if (desc_q[0].own) begin
      acq_src_o = StartCarried;
    end else if (desc_q[0].bnd) begin
      acq_src_o = StartNbr0;
    end else if (desc_q[0].bnd1) begin
      acq_src_o = StartNbr1;
    end else begin
      acq_src_o = StartUniform;
    end
  end

  assign fwd_src_o = engine_idx_i == '0 ? StartKnown : StartCarried;
  assign bwd_src_o = desc_q[3].last && last_engine_q ? StartTail : StartAcq;
  assign carried_rd_o = go && cycle_q == '0 && desc_q[0].own;
  assign carried_rd_win_o = desc_q[0].win;

  assign go_o = go;
  assign done_o = done_q;
  assign cfg_o = cfg_q;
  assign last_engine_o = last_engine_q;
  assign bnd_len_o = bnd_len_q;
  assign single_window_o = single_window_q;

  // checks
  `ATD_ASSERT(SlotPosBounded, state_q == StRun |-> slot_pos_q <= len_q + pos_t'(WindowLen), clk_i,
              rst_ni)
  `ATD_ASSERT(FillRestTracksOffset, state_q == StRun |-> fill_rest_q == len_q - fill_off_q, clk_i,
              rst_ni)
  `ATD_ASSERT(FillAheadBounded, state_q == StRun |-> fill_win_q <= slot_q + win_num_t'(2), clk_i,
              rst_ni)
  `ATD_ASSERT(FillOwnsBuffer, issue |-> fill_buf_q == buf_idx_t'(32'(fill_win_q) % NumWindowBufs),
              clk_i, rst_ni)
  `ATD_ASSERT(SlotBufferMatches,
              state_q == StRun |-> desc_q[0].buf_idx == buf_idx_t'(32'(slot_q) % NumWindowBufs),
              clk_i, rst_ni)
  `ATD_ASSERT(
      OwnWindowFilled,
      go && slot_end && desc_q[0].own |-> fill_win_q > slot_q && complete_i[desc_q[0].buf_idx],
      clk_i, rst_ni)
  `ATD_ASSERT(NoStartWhileBusy, half_start_i |-> state_q == StIdle, clk_i, rst_ni)
  `ATD_COVER(EngineWithoutSteps, half_start_i && inactive, clk_i, rst_ni)
  `ATD_COVER(PartialLastWindow,
             issue && fill_rest_q == pos_t'(1) && fill_idx_q != step_idx_t'(WindowLen - 1), clk_i,
             rst_ni)
  `ATD_COVER(NeighbourAcquisition, acq_tok_o.valid && acq_tok_o.from_bnd, clk_i, rst_ni)

endmodule
