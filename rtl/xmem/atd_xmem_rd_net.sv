module atd_xmem_rd_net
  import atd_pkg::*;
#(
    parameter int unsigned NumEngines = 8,
    parameter int unsigned BankDepth = 2048,
    parameter int unsigned ReqDepth = 4,
    parameter int unsigned RspDepth = 2,
    parameter int unsigned RspDepthOwn = 4,
    localparam int unsigned AddrWidth = $clog2(BankDepth)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       abort_i,
    input  logic      [NumEngines-1:0] req_valid_i,
    output logic      [NumEngines-1:0] req_ready_o,
    input  mem_addr_t                  req_addr_i [NumEngines],
    input  rd_tag_t                    req_tag_i  [NumEngines],
    output logic      [NumEngines-1:0] rsp_valid_o,
    output rd_tag_t                    rsp_tag_o  [NumEngines],
    output ext_word_t                  rsp_data_o [NumEngines],
    output logic      [NumEngines-1:0] bank_en_o,
    output logic      [ AddrWidth-1:0] bank_addr_o[NumEngines],
    input  ext_word_t                  bank_data_i[NumEngines],
    output logic                       idle_o
);

  `include "atd_assert.svh"

  localparam int unsigned P = NumEngines;
  localparam int unsigned EngineSelWidth = P > 1 ? $clog2(P) : 1;
  localparam int unsigned ReqCountWidth = $clog2(ReqDepth + 1);
  localparam int unsigned RspCountWidth = $clog2(RspDepthOwn + 1);
  localparam int unsigned ReqEntryWidth = RdTagWidth + AddrWidth;
  localparam int unsigned RspEntryWidth = RdTagWidth + ApriWidth + 1;

  typedef logic [EngineSelWidth-1:0] engine_sel_t;
  typedef logic [AddrWidth-1:0] bank_addr_t;

  typedef struct packed {
    rd_tag_t tag;
    bank_addr_t offset;
  } req_entry_t;

  typedef struct packed {
    rd_tag_t   tag;
    ext_word_t data;
  } rsp_entry_t;

  // hold registers
  logic [P-1:0] hold_valid_q;
  bank_t hold_bank_q[P];
  req_entry_t hold_entry_q[P];
  logic [P-1:0] in_valid;
  bank_t in_bank[P];
  req_entry_t in_entry[P];

  // request queues, indexed [engine][bank]
  logic [P-1:0][P-1:0] req_hit;
  logic [P-1:0][P-1:0] voq_push;
  logic [P-1:0][P-1:0] voq_ready;
  logic [P-1:0][P-1:0] voq_valid;
  logic [P-1:0][P-1:0] voq_pop;
  req_entry_t voq_data[P][P];
  logic [ReqCountWidth-1:0] voq_count[P][P];

  // bank arbitration, indexed [bank][engine]
  logic [P-1:0][P-1:0] credit_ok;
  logic [P-1:0][P-1:0] bank_req;
  logic [P-1:0][P-1:0] bank_grant;
  engine_sel_t bank_grant_idx[P];
  logic [P-1:0] bank_grant_valid;
  req_entry_t bank_entry[P];

  // access and data stages, per bank
  logic [P-1:0] acc_valid_q;
  engine_sel_t acc_engine_q[P];
  rd_tag_t acc_tag_q[P];
  bank_addr_t acc_addr_q[P];
  logic [P-1:0] dat_valid_q;
  engine_sel_t dat_engine_q[P];
  rd_tag_t dat_tag_q[P];

  // response queues, indexed [bank][engine]
  logic [P-1:0][P-1:0] rq_push;
  logic [P-1:0][P-1:0] rq_ready;
  logic [P-1:0][P-1:0] rq_valid;
  logic [P-1:0][P-1:0] rq_pop;
  rsp_entry_t rq_data[P][P];
  logic [RspCountWidth-1:0] rq_count[P][P];

  // response arbitration, indexed [engine][bank]
  logic [P-1:0][P-1:0] eng_req;
  logic [P-1:0][P-1:0] eng_grant;
  engine_sel_t eng_grant_idx[P];
  logic [P-1:0] eng_grant_valid;
  logic [P-1:0] rsp_valid_q;
  rd_tag_t rsp_tag_q[P];
  ext_word_t rsp_data_q[P];

  // request queues
  for (genvar e = 0; e < P; e++) begin : gen_engine
    req_entry_t entry;

    // A request that finds its queue full waits in the hold register, so ready comes from a
    // flop and never from the address. The hold is offered ahead of the engine.
    assign entry.tag = req_tag_i[e];
    assign entry.offset = req_addr_i[e].offset[AddrWidth-1:0];
    assign in_valid[e] = hold_valid_q[e] || req_valid_i[e];
    assign in_bank[e] = hold_valid_q[e] ? hold_bank_q[e] : req_addr_i[e].bank;
    assign in_entry[e] = hold_valid_q[e] ? hold_entry_q[e] : entry;

    for (genvar b = 0; b < P; b++) begin : gen_voq
      assign req_hit[e][b]  = in_bank[e] == bank_t'(b);
      assign voq_push[e][b] = in_valid[e] && req_hit[e][b] && voq_ready[e][b];

      atd_fifo #(
          .Width(ReqEntryWidth),
          .Depth(ReqDepth)
      ) u_voq (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .clear_i    (abort_i),
          .in_valid_i (voq_push[e][b]),
          .in_ready_o (voq_ready[e][b]),
          .in_data_i  (in_entry[e]),
          .out_valid_o(voq_valid[e][b]),
          .out_ready_i(voq_pop[e][b]),
          .out_data_o (voq_data[e][b]),
          .count_o    (voq_count[e][b])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q[e] <= 1'b0;
        hold_bank_q[e]  <= '0;
        hold_entry_q[e] <= '0;
      end else begin
        hold_valid_q[e] <= in_valid[e] && voq_push[e] == '0 && !abort_i;
        hold_bank_q[e]  <= in_bank[e];
        hold_entry_q[e] <= in_entry[e];
      end
    end

    assign req_ready_o[e] = !hold_valid_q[e];
  end

  // bank arbiters, an engine is eligible while its response queue has room
  for (genvar b = 0; b < P; b++) begin : gen_bank
    for (genvar e = 0; e < P; e++) begin : gen_credit
      localparam int unsigned Depth = b == e ? RspDepthOwn : RspDepth;
      logic [RspCountWidth:0] held;

      assign held = (RspCountWidth + 1)'(rq_count[b][e]) +
                    (RspCountWidth + 1)'(acc_valid_q[b] && (acc_engine_q[b] == engine_sel_t'(e))) +
                    (RspCountWidth + 1)'(dat_valid_q[b] && (dat_engine_q[b] == engine_sel_t'(e)));
      assign credit_ok[b][e] = held < (RspCountWidth + 1)'(Depth);
      assign bank_req[b][e] = voq_valid[e][b] && credit_ok[b][e];
      assign voq_pop[e][b] = bank_grant[b][e];
    end

    atd_rr_arb #(
        .NumReq(P)
    ) u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (bank_req[b]),
        .advance_i    (1'b1),
        .grant_o      (bank_grant[b]),
        .grant_idx_o  (bank_grant_idx[b]),
        .grant_valid_o(bank_grant_valid[b])
    );

    always_comb begin
      bank_entry[b] = '0;
      for (int unsigned e = 0; e < P; e++) begin
        if (bank_grant[b][e]) begin
          bank_entry[b] |= voq_data[e][b];
        end
      end
    end
  end

  // access and data stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= '0;
      dat_valid_q <= '0;
      for (int unsigned b = 0; b < P; b++) begin
        acc_engine_q[b] <= '0;
        acc_tag_q[b] <= '0;
        acc_addr_q[b] <= '0;
        dat_engine_q[b] <= '0;
        dat_tag_q[b] <= '0;
      end
    end else begin
      acc_valid_q <= abort_i ? '0 : bank_grant_valid;
      dat_valid_q <= abort_i ? '0 : acc_valid_q;
      for (int unsigned b = 0; b < P; b++) begin
        acc_engine_q[b] <= bank_grant_idx[b];
        acc_tag_q[b] <= bank_entry[b].tag;
        acc_addr_q[b] <= bank_entry[b].offset;
        dat_engine_q[b] <= acc_engine_q[b];
        dat_tag_q[b] <= acc_tag_q[b];
      end
    end
  end

  assign bank_en_o   = acc_valid_q;
  assign bank_addr_o = acc_addr_q;

  // response queues
  for (genvar b = 0; b < P; b++) begin : gen_rsp_bank
    for (genvar e = 0; e < P; e++) begin : gen_rq
      localparam int unsigned Depth = b == e ? RspDepthOwn : RspDepth;
      rsp_entry_t entry;
      logic [$clog2(Depth+1)-1:0] count;

      assign rq_push[b][e] = dat_valid_q[b] && (dat_engine_q[b] == engine_sel_t'(e));
      assign entry.tag = dat_tag_q[b];
      assign entry.data = bank_data_i[b];
      assign rq_pop[b][e] = eng_grant[e][b];
      assign rq_count[b][e] = RspCountWidth'(count);

      atd_fifo #(
          .Width(RspEntryWidth),
          .Depth(Depth)
      ) u_rq (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .clear_i    (abort_i),
          .in_valid_i (rq_push[b][e]),
          .in_ready_o (rq_ready[b][e]),
          .in_data_i  (entry),
          .out_valid_o(rq_valid[b][e]),
          .out_ready_i(rq_pop[b][e]),
          .out_data_o (rq_data[b][e]),
          .count_o    (count)
      );

      // a grant needs a free response entry, so this queue never overflows
      `ATD_ASSERT(ResponseQueueNoOverflow, rq_push[b][e] |-> rq_ready[b][e], clk_i, rst_ni)
    end
  end

  // response arbiters and output registers
  for (genvar e = 0; e < P; e++) begin : gen_rsp_engine
    for (genvar b = 0; b < P; b++) begin : gen_req
      assign eng_req[e][b] = rq_valid[b][e];
    end

    atd_rr_arb #(
        .NumReq(P)
    ) u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (eng_req[e]),
        .advance_i    (1'b1),
        .grant_o      (eng_grant[e]),
        .grant_idx_o  (eng_grant_idx[e]),
        .grant_valid_o(eng_grant_valid[e])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_valid_q[e] <= 1'b0;
        rsp_tag_q[e]   <= '0;
        rsp_data_q[e]  <= '0;
      end else begin
        rsp_valid_q[e] <= eng_grant_valid[e] && !abort_i;
        rsp_tag_q[e]   <= rq_data[eng_grant_idx[e]][e].tag;
        rsp_data_q[e]  <= rq_data[eng_grant_idx[e]][e].data;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_tag_o   = rsp_tag_q;
  assign rsp_data_o  = rsp_data_q;

  // nothing queued or in flight
  always_comb begin
    idle_o = (hold_valid_q == '0) && (acc_valid_q == '0) && (dat_valid_q == '0) &&
        (rsp_valid_q == '0);
    for (int unsigned e = 0; e < P; e++) begin
      for (int unsigned b = 0; b < P; b++) begin
        idle_o &= (voq_count[e][b] == '0) && (rq_count[b][e] == '0);
      end
    end
  end

  // checks
`ifndef SYNTHESIS
  localparam int unsigned OutstandingWidth = $clog2(P * (ReqDepth + RspDepthOwn + 2) + 2);

  logic [OutstandingWidth-1:0] outstanding_q[P];

  for (genvar e = 0; e < P; e++) begin : gen_outstanding
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q[e] <= '0;
      end else if (abort_i) begin
        outstanding_q[e] <= '0;
      end else begin
        outstanding_q[e] <= outstanding_q[e] + OutstandingWidth'(req_valid_i[e] && req_ready_o[e]) -
                            OutstandingWidth'(rsp_valid_o[e]);
      end
    end

    `ATD_ASSERT(ResponseHasRequest, rsp_valid_o[e] |-> outstanding_q[e] != '0, clk_i, rst_ni)
    `ATD_ASSERT(RequestBankLegal, req_valid_i[e] |-> 32'(req_addr_i[e].bank) < P, clk_i, rst_ni)
    `ATD_ASSERT(RequestOffsetLegal, req_valid_i[e] |-> 32'(req_addr_i[e].offset) < BankDepth, clk_i,
                rst_ni)
    `ATD_ASSERT(OneResponsePerEngine, $onehot0(eng_grant[e]), clk_i, rst_ni)
    `ATD_ASSERT(IdleMeansNoneOutstanding, idle_o && !abort_i |-> outstanding_q[e] == '0, clk_i,
                rst_ni)
  end

  for (genvar b = 0; b < P; b++) begin : gen_bank_checks
    `ATD_ASSERT(OneReadPerBank, $onehot0(bank_grant[b]), clk_i, rst_ni)
  end

  `ATD_ASSERT(FlushEmpties, abort_i |=> idle_o && rsp_valid_o == '0 && bank_en_o == '0, clk_i,
              rst_ni)

  // one accepted read at a time is followed to its response
  typedef enum logic [2:0] {
    TrackIdle,
    TrackHeld,
    TrackQueued,
    TrackAccess,
    TrackData,
    TrackReturn,
    TrackOut
  } track_e;

  localparam int unsigned TrackAheadWidth = ReqCountWidth > RspCountWidth ? ReqCountWidth :
      RspCountWidth;
  localparam int unsigned ReadBound = P * (ReqDepth + RspDepthOwn + 1) + 3;
  localparam int unsigned TrackAgeWidth = $clog2(ReadBound + 2);

  logic [P-1:0] track_offer;
  logic [P-1:0] track_pick;
  track_e track_q;
  engine_sel_t track_engine_q;
  engine_sel_t track_bank_q;
  req_entry_t track_req_q;
  ext_word_t track_data_q;
  logic [TrackAheadWidth-1:0] track_ahead_q;
  logic [TrackAgeWidth-1:0] track_age_q;

  assign track_offer = req_valid_i & req_ready_o;
  assign track_pick  = track_offer & (~track_offer + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= TrackIdle;
      track_engine_q <= '0;
      track_bank_q <= '0;
      track_req_q <= '0;
      track_data_q <= '0;
      track_ahead_q <= '0;
      track_age_q <= '0;
    end else if (abort_i) begin
      track_q <= TrackIdle;
    end else begin
      if (track_q != TrackIdle && 32'(track_age_q) <= ReadBound) begin
        track_age_q <= track_age_q + 1'b1;
      end
      unique case (track_q)
        TrackIdle: begin
          for (int unsigned e = 0; e < P; e++) begin
            if (track_pick[e]) begin
              track_q <= voq_push[e] != '0 ? TrackQueued : TrackHeld;
              track_age_q <= TrackAgeWidth'(1);
              track_engine_q <= engine_sel_t'(e);
              track_bank_q <= engine_sel_t'(req_addr_i[e].bank);
              track_req_q.tag <= req_tag_i[e];
              track_req_q.offset <= req_addr_i[e].offset[AddrWidth-1:0];
              track_ahead_q <= TrackAheadWidth'(voq_count[e][engine_sel_t'(req_addr_i[e].bank)]) -
                  TrackAheadWidth'(voq_pop[e][engine_sel_t'(req_addr_i[e].bank)]);
            end
          end
        end
        TrackHeld: begin
          if (voq_push[track_engine_q][track_bank_q]) begin
            track_q <= TrackQueued;
            track_ahead_q <= TrackAheadWidth'(voq_count[track_engine_q][track_bank_q]) -
                TrackAheadWidth'(voq_pop[track_engine_q][track_bank_q]);
          end
        end
        TrackQueued: begin
          if (voq_pop[track_engine_q][track_bank_q]) begin
            track_q <= track_ahead_q == '0 ? TrackAccess : TrackQueued;
            track_ahead_q <= track_ahead_q - 1'b1;
          end
        end
        TrackAccess: track_q <= TrackData;
        TrackData: begin
          track_q <= TrackReturn;
          track_data_q <= bank_data_i[track_bank_q];
          track_ahead_q <= TrackAheadWidth'(rq_count[track_bank_q][track_engine_q]) -
              TrackAheadWidth'(rq_pop[track_bank_q][track_engine_q]);
        end
        TrackReturn: begin
          if (rq_pop[track_bank_q][track_engine_q]) begin
            track_q <= track_ahead_q == '0 ? TrackOut : TrackReturn;
            track_ahead_q <= track_ahead_q - 1'b1;
          end
        end
        default: track_q <= TrackIdle;
      endcase
    end
  end

  `ATD_ASSERT(
      TrackedReadHeld,
      track_q == TrackHeld |-> hold_valid_q[track_engine_q] && hold_bank_q[track_engine_q] == bank_t'(track_bank_q) && hold_entry_q[track_engine_q] == track_req_q,
      clk_i, rst_ni)
  `ATD_ASSERT(
      TrackedReadQueued,
      track_q == TrackQueued |-> track_ahead_q < TrackAheadWidth'(voq_count[track_engine_q][track_bank_q]),
      clk_i, rst_ni)
  `ATD_ASSERT(
      TrackedReadAtHead,
      track_q == TrackQueued && track_ahead_q == '0 |-> voq_data[track_engine_q][track_bank_q] == track_req_q,
      clk_i, rst_ni)
  `ATD_ASSERT(
      TrackedReadAccess,
      track_q == TrackAccess |-> acc_valid_q[track_bank_q] && acc_engine_q[track_bank_q] == track_engine_q && acc_tag_q[track_bank_q] == track_req_q.tag && acc_addr_q[track_bank_q] == track_req_q.offset,
      clk_i, rst_ni)
  `ATD_ASSERT(
      TrackedReadData,
      track_q == TrackData |-> dat_valid_q[track_bank_q] && dat_engine_q[track_bank_q] == track_engine_q && dat_tag_q[track_bank_q] == track_req_q.tag,
      clk_i, rst_ni)
  `ATD_ASSERT(
      TrackedReadReturned,
      track_q == TrackReturn |-> track_ahead_q < TrackAheadWidth'(rq_count[track_bank_q][track_engine_q]),
      clk_i, rst_ni)
  `ATD_ASSERT(
      TrackedReadAnswered,
      track_q == TrackOut |-> rsp_valid_q[track_engine_q] && rsp_tag_q[track_engine_q] == track_req_q.tag && rsp_data_q[track_engine_q] == track_data_q,
      clk_i, rst_ni)
  `ATD_ASSERT(ReadWithinBound, track_q != TrackIdle |-> 32'(track_age_q) <= ReadBound, clk_i,
              rst_ni)

  // cycles each offer has been refused
  // A one-entry response queue can be full with its only entry still in the data stage, which
  // costs one more cycle.
  localparam int unsigned SmallestRspDepth = P > 1 && RspDepth < RspDepthOwn ? RspDepth :
      RspDepthOwn;
  localparam int unsigned AcceptBound = 2 * P + (SmallestRspDepth < 2 ? 1 : 0);
  localparam int unsigned RefusedWidth = $clog2(AcceptBound + 2);

  logic [RefusedWidth-1:0] refused_q[P];

  for (genvar e = 0; e < P; e++) begin : gen_refused
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        refused_q[e] <= '0;
      end else if (req_valid_i[e] && !req_ready_o[e]) begin
        refused_q[e] <= refused_q[e] + 1'b1;
      end else begin
        refused_q[e] <= '0;
      end
    end

    `ATD_ASSERT(HeldOfferAccepted, 32'(refused_q[e]) <= AcceptBound, clk_i, rst_ni)
  end
`endif

endmodule
