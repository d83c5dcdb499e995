module atd_xmem_wr_net
  import atd_pkg::*;
#(
    parameter  int unsigned NumEngines = 8,
    parameter  int unsigned BankDepth  = 2048,
    parameter  int unsigned ReqDepth   = 4,
    localparam int unsigned AddrWidth  = $clog2(BankDepth)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic                        abort_i,
    input  logic       [NumEngines-1:0] req_valid_i,
    output logic       [NumEngines-1:0] req_ready_o,
    input  mem_addr_t                   req_addr_i    [NumEngines],
    input  ext_word_t                   req_data_i    [NumEngines],
    output logic       [NumEngines-1:0] bank_en_o,
    output logic       [ AddrWidth-1:0] bank_addr_o   [NumEngines],
    output ext_word_t                   bank_data_o   [NumEngines],
    output block_len_t                  commit_count_o,
    output logic                        idle_o
);

  `include "atd_assert.svh"

  localparam int unsigned P = NumEngines;
  localparam int unsigned EngineSelWidth = P > 1 ? $clog2(P) : 1;
  localparam int unsigned QueueCountWidth = $clog2(ReqDepth + 1);
  localparam int unsigned EntryWidth = ApriWidth + 1 + AddrWidth;

  typedef logic [AddrWidth-1:0] bank_addr_t;

  typedef struct packed {
    ext_word_t  data;
    bank_addr_t offset;
  } wr_entry_t;

  // hold registers
  logic [P-1:0] hold_valid_q;
  bank_t hold_bank_q[P];
  wr_entry_t hold_entry_q[P];
  logic [P-1:0] in_valid;
  bank_t in_bank[P];
  wr_entry_t in_entry[P];

  // queues, indexed [engine][bank]
  logic [P-1:0][P-1:0] req_hit;
  logic [P-1:0][P-1:0] voq_push;
  logic [P-1:0][P-1:0] voq_ready;
  logic [P-1:0][P-1:0] voq_valid;
  logic [P-1:0][P-1:0] voq_pop;
  wr_entry_t voq_data[P][P];
  logic [QueueCountWidth-1:0] voq_count[P][P];

  // arbitration, indexed [bank][engine]
  logic [P-1:0][P-1:0] bank_req;
  logic [P-1:0][P-1:0] bank_grant;
  logic [EngineSelWidth-1:0] bank_grant_idx[P];
  logic [P-1:0] bank_grant_valid;
  wr_entry_t bank_entry[P];

  // commit stage
  logic [P-1:0] cmt_valid_q;
  bank_addr_t cmt_addr_q[P];
  ext_word_t cmt_data_q[P];
  block_len_t commit_count_d, commit_count_q;

  for (genvar e = 0; e < P; e++) begin : gen_engine
    wr_entry_t entry;

    // A write that finds its queue full waits in the hold register, so ready comes from a
    // flop and never from the address. The hold is offered ahead of the engine.
    assign entry.data = req_data_i[e];
    assign entry.offset = req_addr_i[e].offset[AddrWidth-1:0];
    assign in_valid[e] = hold_valid_q[e] || req_valid_i[e];
    assign in_bank[e] = hold_valid_q[e] ? hold_bank_q[e] : req_addr_i[e].bank;
    assign in_entry[e] = hold_valid_q[e] ? hold_entry_q[e] : entry;

    for (genvar b = 0; b < P; b++) begin : gen_voq
      assign req_hit[e][b]  = in_bank[e] == bank_t'(b);
      assign voq_push[e][b] = in_valid[e] && req_hit[e][b] && voq_ready[e][b];

      atd_fifo #(
          .Width(EntryWidth),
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

  // bank arbiters
  for (genvar b = 0; b < P; b++) begin : gen_bank
    for (genvar e = 0; e < P; e++) begin : gen_req
      assign bank_req[b][e] = voq_valid[e][b];
      assign voq_pop[e][b]  = bank_grant[b][e];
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

    assign bank_entry[b] = voq_data[bank_grant_idx[b]][b];
    `ATD_COVER(AllEnginesOneBank, bank_req[b] == '1, clk_i, rst_ni)
  end

  // commit stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmt_valid_q <= '0;
      for (int unsigned b = 0; b < P; b++) begin
        cmt_addr_q[b] <= '0;
        cmt_data_q[b] <= '0;
      end
    end else begin
      cmt_valid_q <= abort_i ? '0 : bank_grant_valid;
      for (int unsigned b = 0; b < P; b++) begin
        cmt_addr_q[b] <= bank_entry[b].offset;
        cmt_data_q[b] <= bank_entry[b].data;
      end
    end
  end

  assign bank_en_o   = cmt_valid_q;
  assign bank_addr_o = cmt_addr_q;
  assign bank_data_o = cmt_data_q;

  // writes committed since the half started
  always_comb begin
    commit_count_d = commit_count_q;
    for (int unsigned b = 0; b < P; b++) begin
      commit_count_d = commit_count_d + block_len_t'(cmt_valid_q[b]);
    end
    if (start_i) begin
      commit_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_count_q <= '0;
    end else begin
      commit_count_q <= commit_count_d;
    end
  end

  assign commit_count_o = commit_count_q;

  // nothing queued or in flight
  always_comb begin
    idle_o = (hold_valid_q == '0) && (cmt_valid_q == '0);
    for (int unsigned e = 0; e < P; e++) begin
      for (int unsigned b = 0; b < P; b++) begin
        idle_o &= voq_count[e][b] == '0;
      end
    end
  end

  // checks
`ifndef SYNTHESIS
  block_len_t accepted_d, accepted_q;

  always_comb begin
    accepted_d = start_i ? '0 : accepted_q;
    for (int unsigned e = 0; e < P; e++) begin
      accepted_d = accepted_d + block_len_t'(req_valid_i[e] && req_ready_o[e]);
    end
    if (abort_i) begin
      accepted_d = commit_count_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
    end else begin
      accepted_q <= accepted_d;
    end
  end

  `ATD_ASSERT(CommitsFollowAccepts, commit_count_q <= accepted_q, clk_i, rst_ni)
  `ATD_ASSERT(IdleCommittedAll, idle_o |-> commit_count_q == accepted_q, clk_i, rst_ni)

  for (genvar e = 0; e < P; e++) begin : gen_engine_checks
    `ATD_ASSERT(RequestBankLegal, req_valid_i[e] |-> 32'(req_addr_i[e].bank) < P, clk_i, rst_ni)
    `ATD_ASSERT(RequestOffsetLegal, req_valid_i[e] |-> 32'(req_addr_i[e].offset) < BankDepth, clk_i,
                rst_ni)
  end

  for (genvar b = 0; b < P; b++) begin : gen_bank_checks
    `ATD_ASSERT(OneCommitPerBank, $onehot0(bank_grant[b]), clk_i, rst_ni)
  end

  `ATD_ASSERT(FlushEmpties, abort_i |=> idle_o && bank_en_o == '0, clk_i, rst_ni)
  `ATD_ASSERT(CommitCountRestarts, start_i |=> commit_count_q == '0, clk_i, rst_ni)
  `ATD_ASSERT(CommitCountFollowsBanks, !start_i |=> commit_count_q == $past(commit_count_q)
                                       + block_len_t'($countones($past(cmt_valid_q))), clk_i,
              rst_ni)

  // one accepted write at a time is followed to its commit
  localparam int unsigned CommitBound = P * (ReqDepth + 1) + 1;
  localparam int unsigned TrackAgeWidth = $clog2(CommitBound + 2);

  typedef logic [EngineSelWidth-1:0] engine_sel_t;

  logic [P-1:0] track_offer;
  logic [P-1:0] track_pick;
  logic track_q;
  logic track_held_q;
  logic track_queued_q;
  engine_sel_t track_engine_q;
  engine_sel_t track_bank_q;
  wr_entry_t track_entry_q;
  logic [QueueCountWidth-1:0] track_ahead_q;
  logic [TrackAgeWidth-1:0] track_age_q;

  assign track_offer = req_valid_i & req_ready_o;
  assign track_pick  = track_offer & (~track_offer + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_held_q <= 1'b0;
      track_queued_q <= 1'b0;
      track_engine_q <= '0;
      track_bank_q <= '0;
      track_entry_q <= '0;
      track_ahead_q <= '0;
      track_age_q <= '0;
    end else if (abort_i) begin
      track_q <= 1'b0;
    end else if (!track_q) begin
      for (int unsigned e = 0; e < P; e++) begin
        if (track_pick[e]) begin
          track_q <= 1'b1;
          track_held_q <= voq_push[e] == '0;
          track_queued_q <= 1'b1;
          track_age_q <= TrackAgeWidth'(1);
          track_engine_q <= engine_sel_t'(e);
          track_bank_q <= engine_sel_t'(req_addr_i[e].bank);
          track_entry_q.data <= req_data_i[e];
          track_entry_q.offset <= req_addr_i[e].offset[AddrWidth-1:0];
          track_ahead_q <= voq_count[e][engine_sel_t'(req_addr_i[e].bank)] -
              QueueCountWidth'(voq_pop[e][engine_sel_t'(req_addr_i[e].bank)]);
        end
      end
    end else begin
      if (32'(track_age_q) <= CommitBound) begin
        track_age_q <= track_age_q + 1'b1;
      end
      if (!track_queued_q) begin
        track_q <= 1'b0;
      end else if (track_held_q) begin
        if (voq_push[track_engine_q][track_bank_q]) begin
          track_held_q <= 1'b0;
          track_ahead_q <= voq_count[track_engine_q][track_bank_q] -
              QueueCountWidth'(voq_pop[track_engine_q][track_bank_q]);
        end
      end else if (voq_pop[track_engine_q][track_bank_q]) begin
        track_queued_q <= track_ahead_q != '0;
        track_ahead_q  <= track_ahead_q - 1'b1;
      end
    end
  end

  `ATD_ASSERT(
      TrackedWriteHeld,
      track_q && track_held_q |-> hold_valid_q[track_engine_q] && hold_bank_q[track_engine_q] == bank_t'(track_bank_q) && hold_entry_q[track_engine_q] == track_entry_q,
      clk_i, rst_ni)
  `ATD_ASSERT(
      TrackedWriteQueued,
      track_q && track_queued_q && !track_held_q |-> track_ahead_q < voq_count[track_engine_q][track_bank_q],
      clk_i, rst_ni)
  `ATD_ASSERT(
      TrackedWriteAtHead,
      track_q && track_queued_q && !track_held_q && track_ahead_q == '0 |-> voq_data[track_engine_q][track_bank_q] == track_entry_q,
      clk_i, rst_ni)
  `ATD_ASSERT(
      TrackedWriteCommitted,
      track_q && !track_queued_q |-> cmt_valid_q[track_bank_q] && cmt_addr_q[track_bank_q] == track_entry_q.offset && cmt_data_q[track_bank_q] == track_entry_q.data,
      clk_i, rst_ni)
  `ATD_ASSERT(CommitWithinBound, track_q |-> 32'(track_age_q) <= CommitBound, clk_i, rst_ni)

  // cycles each offer has been refused on one bank
  localparam int unsigned AcceptBound = P;

  logic [TrackAgeWidth-1:0] refused_q[P];
  bank_t refused_bank_q[P];

  for (genvar e = 0; e < P; e++) begin : gen_refused
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        refused_q[e] <= '0;
        refused_bank_q[e] <= '0;
      end else begin
        refused_bank_q[e] <= req_addr_i[e].bank;
        if (!req_valid_i[e] || req_ready_o[e]) begin
          refused_q[e] <= '0;
        end else if (refused_q[e] == '0 || req_addr_i[e].bank != refused_bank_q[e]) begin
          refused_q[e] <= TrackAgeWidth'(1);
        end else if (32'(refused_q[e]) <= AcceptBound) begin
          refused_q[e] <= refused_q[e] + 1'b1;
        end
      end
    end

    `ATD_ASSERT(HeldOfferAccepted, 32'(refused_q[e]) <= AcceptBound, clk_i, rst_ni)
  end
`endif

endmodule
