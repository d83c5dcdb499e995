package atd_siso_pkg;

  import atd_pkg::*;

  // engine-internal widths
  localparam int unsigned StepIdxWidth = 6;
  localparam int unsigned WinNumWidth = 11;
  localparam int unsigned BufIdxWidth = 3;
  localparam int unsigned GammaWidth = ApriWidth + 1;
  localparam int unsigned WideWidth = MetricWidth + 6;

  typedef logic [StepIdxWidth-1:0] step_idx_t;
  typedef logic [WinNumWidth-1:0] win_num_t;
  typedef logic [BufIdxWidth-1:0] buf_idx_t;
  typedef logic signed [GammaWidth-1:0] gamma_t;
  typedef logic signed [WideWidth-1:0] wide_t;

  localparam wide_t ApriHigh = wide_t'(ApriMax);
  localparam wide_t ApriLow = -wide_t'(ApriMax);

  // state metric kept as selected maximum and pending max* correction
  typedef struct packed {
    metric_t max;
    corr_t   corr;
  } split_metric_t;

  typedef split_metric_t [NumStates-1:0] split_vec_t;

  // branch inputs of one trellis step
  typedef struct packed {
    apri_t  lsa;
    llr_t   lz;
    gamma_t both;
  } branch_in_t;

  // branch metric chosen by {u, c} of a branch
  typedef logic [1:0] branch_sel_t;
  typedef branch_sel_t [1:0] branch_pair_t;
  typedef branch_pair_t [NumStates-1:0] trellis_sel_t;

  // leaf wiring of the two llr trees, indexed [u][s]
  typedef logic [1:0][NumStates-1:0] tree_sel_t;

  // start vector sources
  typedef enum logic [2:0] {
    StartUniform = 3'd0,
    StartKnown   = 3'd1,
    StartTail    = 3'd2,
    StartCarried = 3'd3,
    StartNbr0    = 3'd4,
    StartNbr1    = 3'd5,
    StartAcq     = 3'd6
  } start_src_e;

  // step token of a recursion unit
  typedef struct packed {
    logic      valid;
    logic      first;
    logic      last;
    logic      final_step;
    logic      from_bnd;
    logic      bnd_copy;
    buf_idx_t  buf_idx;
    logic      parity;
    step_idx_t idx;
    win_num_t  win;
    offset_t   offset;
  } step_tok_t;

  // per-step values the extrinsic stage needs
  typedef struct packed {
    apri_t     lsa;
    llr_t      x;
    logic      dec;
    mem_addr_t addr;
  } step_data_t;

  // window buffer entry as read by a recursion unit
  typedef struct packed {
    llr_t      x;
    llr_t      z;
    mem_addr_t addr;
    ext_word_t rsp;
  } wbuf_entry_t;

  function automatic apri_t sat_apri(input wide_t value);
    if (value > ApriHigh) begin
      sat_apri = apri_t'(ApriHigh);
    end else if (value < ApriLow) begin
      sat_apri = apri_t'(ApriLow);
    end else begin
      sat_apri = apri_t'(value);
    end
  endfunction

  function automatic metric_t resolve(input split_metric_t value);
    resolve = value.max + metric_t'(value.corr);
  endfunction

  // branch metric of one branch from the three nonzero sums
  function automatic metric_t branch_metric(input branch_sel_t sel, input branch_in_t branch);
    unique case (sel)
      2'b00:   branch_metric = metric_t'(signed'(branch.both));
      2'b01:   branch_metric = metric_t'(signed'(branch.lsa));
      2'b10:   branch_metric = metric_t'(signed'(branch.lz));
      default: branch_metric = '0;
    endcase
  endfunction

endpackage
