module atd_fv_xmem_wr_net
  import atd_pkg::*;
#(
    parameter int unsigned NumEngines  = 2,
    parameter int unsigned BankDepth   = 4,
    parameter int unsigned ReqDepth    = 4,
    parameter int unsigned CommitBound = 11,
    parameter int unsigned AcceptBound = 2
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             start_i,
    input logic                             abort_i,
    input logic      [NumEngines-1:0]       req_valid_i,
    input bank_t     [NumEngines-1:0]       req_bank_i,
    input offset_t   [NumEngines-1:0]       req_offset_i,
    input ext_word_t [NumEngines-1:0]       req_data_i
);

  localparam int unsigned P = NumEngines;
  localparam int unsigned AddrWidth = $clog2(BankDepth);
  localparam int unsigned AgeWidth = $clog2(CommitBound + 2);
  localparam int unsigned WaitWidth = $clog2(AcceptBound + 2);
  localparam int unsigned FlightWidth = $clog2(P * P * ReqDepth + 2 * P + 1) + 1;
  localparam int unsigned EngineSelWidth = P > 1 ? $clog2(P) : 1;

  typedef logic [AddrWidth-1:0] bank_addr_t;

  mem_addr_t req_addr[P];
  ext_word_t req_data[P];
  logic [P-1:0] req_ready;
  logic [P-1:0] bank_en;
  bank_addr_t bank_addr[P];
  ext_word_t bank_data[P];
  block_len_t commit_count;
  logic idle;
  logic started_q;

  for (genvar e = 0; e < P; e++) begin : gen_req
    assign req_addr[e].bank = req_bank_i[e];
    assign req_addr[e].offset = req_offset_i[e];
    assign req_data[e] = req_data_i[e];
  end

  atd_xmem_wr_net #(
      .NumEngines(NumEngines),
      .BankDepth (BankDepth),
      .ReqDepth  (ReqDepth)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .abort_i       (abort_i),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready),
      .req_addr_i    (req_addr),
      .req_data_i    (req_data),
      .bank_en_o     (bank_en),
      .bank_addr_o   (bank_addr),
      .bank_data_o   (bank_data),
      .commit_count_o(commit_count),
      .idle_o        (idle)
  );

  // reset in the first cycle only
  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // engines address their own segment range only
  for (genvar e = 0; e < P; e++) begin : gen_legal
    always_comb begin
      if (req_valid_i[e]) begin
        assume (32'(req_bank_i[e]) < P);
        assume (32'(req_offset_i[e]) < BankDepth);
      end
    end
  end

  // tracked write
  // The network never looks at the data, so the tracked write is the one accepted write with
  // bit 0 of its word set. No other write sets it while the tracked one is in flight.
  logic [P-1:0] accept;
  logic [P-1:0] accept_marked;
  logic [P-1:0] commit_marked;
  logic held_q;
  logic [EngineSelWidth-1:0] held_engine_q;
  ext_word_t held_data_q;
  bank_t held_bank_q;
  bank_addr_t held_offset_q;
  logic [AgeWidth-1:0] age_q;

  for (genvar e = 0; e < P; e++) begin : gen_marked
    assign accept[e] = req_valid_i[e] && req_ready[e];
    assign accept_marked[e] = accept[e] && req_data_i[e][0];
    assign commit_marked[e] = bank_en[e] && bank_data[e][0];
  end

  always_comb begin
    if (rst_ni) begin
      assume ((accept_marked & (accept_marked - 1'b1)) == '0);
      if (held_q) begin
        assume (accept_marked == '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_engine_q <= '0;
      held_data_q <= '0;
      held_bank_q <= '0;
      held_offset_q <= '0;
      age_q <= '0;
    end else if (abort_i) begin
      held_q <= 1'b0;
    end else if (accept_marked != '0) begin
      held_q <= 1'b1;
      age_q  <= AgeWidth'(1);
      for (int unsigned e = 0; e < P; e++) begin
        if (accept_marked[e]) begin
          held_engine_q <= EngineSelWidth'(e);
          held_bank_q   <= req_bank_i[e];
          held_offset_q <= req_offset_i[e][AddrWidth-1:0];
          held_data_q   <= req_data_i[e];
        end
      end
    end else if (commit_marked != '0) begin
      held_q <= 1'b0;
    end else if (held_q && 32'(age_q) <= CommitBound) begin
      age_q <= age_q + 1'b1;
    end
  end

  // writes in flight, dropped together on abort
  logic [FlightWidth-1:0] flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (abort_i) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FlightWidth'($countones(accept)) - FlightWidth'($countones(bank_en));
    end
  end

  // commit counter follows the bank enables
  logic start_q;
  logic [P-1:0] bank_en_q;
  block_len_t commit_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      bank_en_q <= '0;
      commit_count_q <= '0;
    end else begin
      start_q <= start_i;
      bank_en_q <= bank_en;
      commit_count_q <= commit_count;
    end
  end

  // offers held on one bank
  logic [WaitWidth-1:0] wait_q[P];
  bank_t wait_bank_q[P];

  for (genvar e = 0; e < P; e++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[e] <= '0;
        wait_bank_q[e] <= '0;
      end else begin
        wait_bank_q[e] <= req_bank_i[e];
        if (!req_valid_i[e] || req_ready[e]) begin
          wait_q[e] <= '0;
        end else if (wait_q[e] == '0 || req_bank_i[e] != wait_bank_q[e]) begin
          wait_q[e] <= WaitWidth'(1);
        end else if (32'(wait_q[e]) <= AcceptBound) begin
          wait_q[e] <= wait_q[e] + 1'b1;
        end
      end
    end
  end

  // abort seen last cycle
  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_i;
    end
  end

`ifdef FV_ORDER
  // later writes of the marked write's stream
  // Bit 1 of the word marks the writes that its engine sends to its bank after it. Only the
  // first marked write after reset or abort is followed, because marks of an earlier stream
  // could still be queued when a second one is accepted.
  logic [P-1:0] accept_later;
  logic [P-1:0] commit_later;
  logic followed_q;

  for (genvar e = 0; e < P; e++) begin : gen_later
    assign accept_later[e] = accept[e] && req_data_i[e][1];
    assign commit_later[e] = bank_en[e] && bank_data[e][1];

    always_comb begin
      if (rst_ni && accept_later[e]) begin
        assume (held_q);
        assume (held_engine_q == EngineSelWidth'(e));
        assume (req_bank_i[e] == held_bank_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      followed_q <= 1'b0;
    end else if (abort_i) begin
      followed_q <= 1'b0;
    end else if (accept_marked != '0) begin
      followed_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && followed_q) begin
      assume (accept_marked == '0);
    end
  end
`endif

`ifdef FV_INDUCTION
  // strengthening for k-induction, read from inside the network
  localparam int unsigned PtrWidth = ReqDepth > 1 ? $clog2(ReqDepth) : 1;
  localparam int unsigned SlotWidth = $clog2(ReqDepth + 1);
  localparam int unsigned RankWidth = $clog2(CommitBound + P * ReqDepth + 2) + 1;

  function automatic int unsigned first_one(logic [P-1:0] mask);
    first_one = 0;
    for (int i = P - 1; i >= 0; i--) begin
      if (mask[i]) first_one = i;
    end
  endfunction

  logic [P-1:0] hold_marked;
  logic [P-1:0][P-1:0][ReqDepth-1:0] slot_marked;
  logic [P-1:0] cmt_marked;

  // place of the marked write, followed alongside the network
  typedef enum logic [1:0] {
    PlaceHold,
    PlaceQueue,
    PlaceCommit
  } place_e;

  logic [EngineSelWidth-1:0] held_queue;
  place_e place_q;
  logic [SlotWidth-1:0] place_ahead_q;

  assign held_queue = EngineSelWidth'(held_bank_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_q <= PlaceHold;
      place_ahead_q <= '0;
    end else if (accept_marked != '0) begin
      place_q <= PlaceHold;
      for (int unsigned e = 0; e < P; e++) begin
        if (accept_marked[e] && u_dut.voq_push[e] != '0) begin
          place_q <= PlaceQueue;
          place_ahead_q <= u_dut.voq_count[e][EngineSelWidth'(req_bank_i[e])] -
              SlotWidth'(u_dut.voq_pop[e][EngineSelWidth'(req_bank_i[e])]);
        end
      end
    end else begin
      case (place_q)
        PlaceHold: begin
          if (u_dut.voq_push[held_engine_q][held_queue]) begin
            place_q <= PlaceQueue;
            place_ahead_q <= u_dut.voq_count[held_engine_q][held_queue] -
                SlotWidth'(u_dut.voq_pop[held_engine_q][held_queue]);
          end
        end
        PlaceQueue: begin
          if (u_dut.voq_pop[held_engine_q][held_queue]) begin
            place_q <= place_ahead_q == '0 ? PlaceCommit : PlaceQueue;
            place_ahead_q <= place_ahead_q - 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    if (rst_ni && held_q) begin
      assert (32'(held_bank_q) < P);
      assert (place_q != 2'd3);
    end
  end

  for (genvar b = 0; b < P; b++) begin : gen_bank_inv
    logic [P-1:0] prio;
    logic [RankWidth-1:0] ptr;

    assign prio = u_dut.gen_bank[b].u_arb.priority_q;
    assign ptr = RankWidth'(first_one(prio));
    assign cmt_marked[b] = u_dut.cmt_valid_q[b] && u_dut.cmt_data_q[b][0];

    always_comb begin
      if (rst_ni) begin
        assert (P'(prio + (prio & (~prio + 1'b1))) == '0);
        if (cmt_marked[b]) begin
          assert (held_q && held_bank_q == bank_t'(b));
          assert (place_q == PlaceCommit);
          assert (u_dut.cmt_addr_q[b] == held_offset_q);
          assert (u_dut.cmt_data_q[b] == held_data_q);
`ifdef FV_BOUND
          assert (32'(age_q) <= CommitBound);
`endif
        end
        if (held_q && place_q == PlaceCommit && held_bank_q == bank_t'(b)) begin
          assert (cmt_marked[b]);
        end
`ifdef FV_ORDER
        if (u_dut.cmt_valid_q[b] && u_dut.cmt_data_q[b][1]) begin
          assert (followed_q && held_bank_q == bank_t'(b));
          assert (!held_q);
        end
`endif
      end
    end

    for (genvar e = 0; e < P; e++) begin : gen_voq_inv
      logic [PtrWidth-1:0] rd_ptr;
      logic [PtrWidth-1:0] wr_ptr;
      logic [SlotWidth-1:0] count;
      logic [RankWidth-1:0] turns;

      assign rd_ptr = u_dut.gen_engine[e].gen_voq[b].u_voq.rd_ptr_q;
      assign wr_ptr = u_dut.gen_engine[e].gen_voq[b].u_voq.wr_ptr_q;
      assign count = u_dut.gen_engine[e].gen_voq[b].u_voq.count_q;
      assign turns = e >= ptr ? RankWidth'(e - ptr) : RankWidth'(e + P - ptr);

      always_comb begin
        if (rst_ni) begin
`ifdef FV_BOUND
          if (u_dut.hold_valid_q[e] && u_dut.hold_bank_q[e] == bank_t'(b)) begin
            if (32'(count) == ReqDepth) begin
              assert (RankWidth'(wait_q[e]) + turns + 1'b1 < RankWidth'(AcceptBound));
              if (hold_marked[e]) begin
                assert (RankWidth'(age_q) + RankWidth'(ReqDepth * P + 1) + turns <
                        RankWidth'(CommitBound));
              end
            end else begin
              assert (32'(wait_q[e]) < AcceptBound);
              if (hold_marked[e]) begin
                assert (RankWidth'(age_q) + RankWidth'(count) * RankWidth'(P) + RankWidth'(P) <
                        RankWidth'(CommitBound));
              end
            end
          end
`endif
          assert (32'(count) <= ReqDepth);
          if (held_q && place_q == PlaceQueue && held_engine_q == EngineSelWidth'(e) &&
              held_bank_q == bank_t'(b)) begin
            assert (place_ahead_q < count);
          end
          if (32'(rd_ptr) + 32'(count) < ReqDepth) begin
            assert (32'(wr_ptr) == 32'(rd_ptr) + 32'(count));
          end else begin
            assert (32'(wr_ptr) + ReqDepth == 32'(rd_ptr) + 32'(count));
          end
        end
      end

      for (genvar s = 0; s < ReqDepth; s++) begin : gen_slot
        logic [AddrWidth+ApriWidth:0] entry;
        logic [RankWidth-1:0] ahead;

        assign entry = u_dut.gen_engine[e].gen_voq[b].u_voq.data_q[s];
        assign ahead = s >= rd_ptr ? RankWidth'(s - rd_ptr) : RankWidth'(s + ReqDepth - rd_ptr);
        assign slot_marked[b][e][s] = ahead < RankWidth'(count) && entry[AddrWidth];

        always_comb begin
          if (rst_ni && held_q && place_q == PlaceQueue && held_engine_q == EngineSelWidth'(e) &&
              held_bank_q == bank_t'(b) && ahead == RankWidth'(place_ahead_q)) begin
            assert (slot_marked[b][e][s]);
          end
`ifdef FV_ORDER
          if (rst_ni && ahead < RankWidth'(count) && entry[AddrWidth+1]) begin
            assert (followed_q && held_engine_q == EngineSelWidth'(e) && held_bank_q == bank_t'(b));
            if (held_q) begin
              assert (place_q != PlaceHold);
              assert (place_q != PlaceQueue || ahead > RankWidth'(place_ahead_q));
            end
          end
`endif
          if (rst_ni && slot_marked[b][e][s]) begin
            assert (held_q && held_bank_q == bank_t'(b));
            assert (place_q == PlaceQueue && held_engine_q == EngineSelWidth'(e));
            assert (ahead == RankWidth'(place_ahead_q));
            assert (entry[AddrWidth-1:0] == held_offset_q);
            assert (entry[AddrWidth+ApriWidth:AddrWidth] == held_data_q);
`ifdef FV_BOUND
            assert (RankWidth'(age_q) + ahead * RankWidth'(P) + turns < RankWidth'(CommitBound));
`endif
          end
        end
      end
    end
  end

  for (genvar e = 0; e < P; e++) begin : gen_hold_inv
    assign hold_marked[e] = u_dut.hold_valid_q[e] && u_dut.hold_entry_q[e].data[0];

    always_comb begin
      if (rst_ni) begin
        if (u_dut.hold_valid_q[e]) begin
          assert (32'(u_dut.hold_bank_q[e]) < P);
        end
        if (held_q && place_q == PlaceHold && held_engine_q == EngineSelWidth'(e)) begin
          assert (hold_marked[e]);
        end
`ifdef FV_ORDER
        if (u_dut.hold_valid_q[e] && u_dut.hold_entry_q[e].data[1]) begin
          assert (followed_q && held_engine_q == EngineSelWidth'(e));
          assert (u_dut.hold_bank_q[e] == held_bank_q);
          assert (!(held_q && place_q == PlaceHold));
        end
`endif
        if (hold_marked[e]) begin
          assert (held_q && u_dut.hold_bank_q[e] == held_bank_q);
          assert (place_q == PlaceHold && held_engine_q == EngineSelWidth'(e));
          assert (u_dut.hold_entry_q[e].offset == held_offset_q);
          assert (u_dut.hold_entry_q[e].data == held_data_q);
        end
      end
    end
  end

`ifdef FV_COUNT
  // writes in flight per bank, by the bank they name
  // The queues are summed per bank and the banks then summed, because no solver finished the
  // induction step of one sum over every queue at four engines.
  logic [FlightWidth-1:0] bank_flight_q[P];
  logic [FlightWidth-1:0] bank_flight_total;

  for (genvar b = 0; b < P; b++) begin : gen_bank_flight
    logic [P-1:0] accept_here;
    logic [FlightWidth-1:0] queued;

    for (genvar e = 0; e < P; e++) begin : gen_hit
      assign accept_here[e] = accept[e] && req_bank_i[e] == bank_t'(b);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_flight_q[b] <= '0;
      end else if (abort_i) begin
        bank_flight_q[b] <= '0;
      end else begin
        bank_flight_q[b] <= bank_flight_q[b] + FlightWidth'($countones(accept_here)) -
            FlightWidth'(bank_en[b]);
      end
    end

    always_comb begin
      queued = FlightWidth'(u_dut.cmt_valid_q[b]);
      for (int unsigned e = 0; e < P; e++) begin
        queued += FlightWidth'(u_dut.voq_count[e][b]);
        queued += FlightWidth'(u_dut.hold_valid_q[e] && u_dut.hold_bank_q[e] == bank_t'(b));
      end
      if (rst_ni) begin
        assert (queued == bank_flight_q[b]);
      end
    end
  end

  always_comb begin
    bank_flight_total = '0;
    for (int unsigned b = 0; b < P; b++) begin
      bank_flight_total += bank_flight_q[b];
    end
    if (rst_ni) begin
      assert (bank_flight_total == flight_q);
    end
  end
`endif
`ifdef FV_ORDER
  always_comb begin
    if (rst_ni && held_q) begin
      assert (followed_q);
    end
  end
`endif
`endif

`ifdef FV_ORDER
  // no later write of its stream committed ahead of the marked one
  always_comb begin
    if (rst_ni && held_q) begin
      for (int unsigned b = 0; b < P; b++) begin
        if (held_bank_q == bank_t'(b)) begin
          assert (!commit_later[b]);
        end
      end
    end
  end
`endif
`ifdef FV_ONCE
  // marker committed once, to its bank and offset, with its word
  always_comb begin
    if (rst_ni) begin
      assert ((commit_marked & (commit_marked - 1'b1)) == '0);
      for (int unsigned b = 0; b < P; b++) begin
        if (commit_marked[b]) begin
          assert (held_q);
          assert (held_bank_q == bank_t'(b));
          assert (bank_addr[b] == held_offset_q);
          assert (bank_data[b] == held_data_q);
        end
      end
      if (held_q) begin
        assert (!idle);
      end
    end
  end
`endif
`ifdef FV_BOUND
  // committed within the bound
  always_comb begin
    if (rst_ni) begin
      if (held_q) begin
        assert (32'(age_q) <= CommitBound);
      end
    end
  end

  // held offers accepted within the bound
  always_comb begin
    if (rst_ni) begin
      for (int unsigned e = 0; e < P; e++) begin
        assert (32'(wait_q[e]) <= AcceptBound);
      end
    end
  end
`endif
`ifdef FV_COUNT
  // nothing committed that was not accepted, nothing left when idle
  always_comb begin
    if (rst_ni) begin
      assert (32'($countones(bank_en)) <= 32'(flight_q));
      if (idle) begin
        assert (flight_q == '0);
      end
    end
  end

  // flush and commit count
  always_comb begin
    if (rst_ni) begin
      if (abort_q) begin
        assert (idle);
        assert (bank_en == '0);
      end
      if (started_q && !start_q) begin
        assert (commit_count == commit_count_q + block_len_t'($countones(bank_en_q)));
      end
      if (start_q) begin
        assert (commit_count == '0);
      end
    end
  end
`endif

endmodule
