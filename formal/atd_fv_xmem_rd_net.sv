module atd_fv_xmem_rd_net
  import atd_pkg::*;
#(
    parameter int unsigned NumEngines  = 2,
    parameter int unsigned BankDepth   = 4,
    parameter int unsigned ReqDepth    = 4,
    parameter int unsigned RspDepth    = 2,
    parameter int unsigned RspDepthOwn = 4,
    parameter int unsigned ReadBound   = 21,
    parameter int unsigned AcceptBound = 4
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     abort_i,
    input logic    [NumEngines-1:0] req_valid_i,
    input bank_t   [NumEngines-1:0] req_bank_i,
    input offset_t [NumEngines-1:0] req_offset_i,
    input rd_tag_t [NumEngines-1:0] req_tag_i
);

  localparam int unsigned P = NumEngines;
  localparam int unsigned AddrWidth = $clog2(BankDepth);
  localparam int unsigned EngineSelWidth = P > 1 ? $clog2(P) : 1;
  localparam int unsigned FlightWidth = $clog2(P * (ReqDepth + RspDepthOwn + 4) + 1) + 1;
  localparam int unsigned AgeWidth = $clog2(ReadBound + 2);
  localparam int unsigned WaitWidth = $clog2(AcceptBound + 2);

  typedef logic [AddrWidth-1:0] bank_addr_t;

  mem_addr_t req_addr[P];
  rd_tag_t req_tag[P];
  logic [P-1:0] req_ready;
  logic [P-1:0] rsp_valid;
  rd_tag_t rsp_tag[P];
  ext_word_t rsp_data[P];
  logic [P-1:0] bank_en;
  bank_addr_t bank_addr[P];
  ext_word_t bank_data[P];
  logic idle;
  logic started_q;

  for (genvar e = 0; e < P; e++) begin : gen_req
    assign req_addr[e].bank = req_bank_i[e];
    assign req_addr[e].offset = req_offset_i[e];
    assign req_tag[e] = req_tag_i[e];
  end

  atd_xmem_rd_net #(
      .NumEngines (NumEngines),
      .BankDepth  (BankDepth),
      .ReqDepth   (ReqDepth),
      .RspDepth   (RspDepth),
      .RspDepthOwn(RspDepthOwn)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .abort_i    (abort_i),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready),
      .req_addr_i (req_addr),
      .req_tag_i  (req_tag),
      .rsp_valid_o(rsp_valid),
      .rsp_tag_o  (rsp_tag),
      .rsp_data_o (rsp_data),
      .bank_en_o  (bank_en),
      .bank_addr_o(bank_addr),
      .bank_data_i(bank_data),
      .idle_o     (idle)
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

  // banks with one cycle of read latency, each word a function of its address
  // The key register has no reset, so the solver picks the contents.
  ext_word_t key_q;
  ext_word_t bank_rdata_q[P];

  function automatic ext_word_t word_at(bank_t bank, bank_addr_t offset, ext_word_t key);
    word_at = ext_word_t'({bank, offset}) ^ key;
  endfunction

  always_ff @(posedge clk_i) key_q <= key_q;

  for (genvar b = 0; b < P; b++) begin : gen_bank
    always_ff @(posedge clk_i) begin
      if (bank_en[b]) begin
        bank_rdata_q[b] <= word_at(bank_t'(b), bank_addr[b], key_q);
      end
    end
    assign bank_data[b] = bank_rdata_q[b];
  end

  // tracked read
  // The network never looks at the tag, so the tracked read is the one accepted read whose
  // tag has bit 0 set. No other read sets it while the tracked one is in flight.
  logic [P-1:0] accept;
  logic [P-1:0] accept_marked;
  logic [P-1:0] answer_marked;
  logic held_q;
  logic [EngineSelWidth-1:0] held_engine_q;
  bank_t held_bank_q;
  bank_addr_t held_offset_q;
  rd_tag_t held_tag_q;
  logic [AgeWidth-1:0] age_q;

  for (genvar e = 0; e < P; e++) begin : gen_marked
    assign accept[e] = req_valid_i[e] && req_ready[e];
    assign accept_marked[e] = accept[e] && req_tag_i[e][0];
    assign answer_marked[e] = rsp_valid[e] && rsp_tag[e][0];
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
      held_bank_q <= '0;
      held_offset_q <= '0;
      held_tag_q <= '0;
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
          held_tag_q    <= req_tag_i[e];
        end
      end
    end else if (answer_marked != '0) begin
      held_q <= 1'b0;
    end else if (held_q && 32'(age_q) <= ReadBound) begin
      age_q <= age_q + 1'b1;
    end
  end

  // reads in flight per engine, dropped together on abort
  logic [FlightWidth-1:0] flight_q[P];

  for (genvar e = 0; e < P; e++) begin : gen_flight
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flight_q[e] <= '0;
      end else if (abort_i) begin
        flight_q[e] <= '0;
      end else begin
        flight_q[e] <= flight_q[e] + FlightWidth'(accept[e]) - FlightWidth'(rsp_valid[e]);
      end
    end
  end

  // cycles each offer has been refused
  logic [WaitWidth-1:0] wait_q[P];

  for (genvar e = 0; e < P; e++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[e] <= '0;
      end else if (!req_valid_i[e] || req_ready[e]) begin
        wait_q[e] <= '0;
      end else if (32'(wait_q[e]) <= AcceptBound) begin
        wait_q[e] <= wait_q[e] + 1'b1;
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

  // arbiter pointers, as the index that has priority
  typedef logic [7:0] tick_t;

  function automatic tick_t pointer_of(logic [P-1:0] mask);
    pointer_of = 0;
    for (int i = P - 1; i >= 0; i--) begin
      if (mask[i]) pointer_of = tick_t'(i);
    end
  endfunction

  function automatic tick_t turns_to(tick_t from, tick_t to);
    turns_to = to >= from ? to - from : to + tick_t'(P) - from;
  endfunction

  tick_t bank_pointer[P];
  tick_t rsp_pointer[P];

  for (genvar x = 0; x < P; x++) begin : gen_arb_pointer
    assign bank_pointer[x] = pointer_of(u_dut.gen_bank[x].u_arb.priority_q);
    assign rsp_pointer[x]  = pointer_of(u_dut.gen_rsp_engine[x].u_arb.priority_q);
  end

`ifdef FV_INDUCTION
  // strengthening for k-induction, read from inside the network
  localparam int unsigned ReqPtrWidth = ReqDepth > 1 ? $clog2(ReqDepth) : 1;
  localparam int unsigned ReqCountWidth = $clog2(ReqDepth + 1);
  localparam int unsigned SlotWidth = $clog2(ReqDepth + RspDepthOwn + 1) + 1;

  logic [P-1:0] hold_marked;
  logic [P-1:0][P-1:0][ReqDepth-1:0] voq_marked;
  logic [P-1:0][P-1:0][RspDepthOwn-1:0] rq_marked;
  logic [P-1:0] acc_marked;
  logic [P-1:0] dat_marked;
  logic [P-1:0] rsp_marked;

  // stage of the marked read, followed alongside the network
  localparam int unsigned AheadWidth =
      $clog2((ReqDepth > RspDepthOwn ? ReqDepth : RspDepthOwn) + 1);

  typedef enum logic [2:0] {
    StageHold,
    StageQueue,
    StageAccess,
    StageData,
    StageReturn,
    StageOut
  } stage_e;

  logic [EngineSelWidth-1:0] held_queue;
  stage_e stage_q;
  logic [AheadWidth-1:0] stage_ahead_q;

  assign held_queue = EngineSelWidth'(held_bank_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= StageHold;
      stage_ahead_q <= '0;
    end else if (accept_marked != '0) begin
      stage_q <= StageHold;
      for (int unsigned e = 0; e < P; e++) begin
        if (accept_marked[e] && u_dut.voq_push[e] != '0) begin
          stage_q <= StageQueue;
          stage_ahead_q <= AheadWidth'(u_dut.voq_count[e][EngineSelWidth'(req_bank_i[e])]) -
              AheadWidth'(u_dut.voq_pop[e][EngineSelWidth'(req_bank_i[e])]);
        end
      end
    end else begin
      case (stage_q)
        StageHold: begin
          if (u_dut.voq_push[held_engine_q][held_queue]) begin
            stage_q <= StageQueue;
            stage_ahead_q <= AheadWidth'(u_dut.voq_count[held_engine_q][held_queue]) -
                AheadWidth'(u_dut.voq_pop[held_engine_q][held_queue]);
          end
        end
        StageQueue: begin
          if (u_dut.voq_pop[held_engine_q][held_queue]) begin
            stage_q <= stage_ahead_q == '0 ? StageAccess : StageQueue;
            stage_ahead_q <= stage_ahead_q - 1'b1;
          end
        end
        StageAccess: stage_q <= StageData;
        StageData: begin
          stage_q <= StageReturn;
          stage_ahead_q <= AheadWidth'(u_dut.rq_count[held_queue][held_engine_q]) -
              AheadWidth'(u_dut.rq_pop[held_queue][held_engine_q]);
        end
        StageReturn: begin
          if (u_dut.rq_pop[held_queue][held_engine_q]) begin
            stage_q <= stage_ahead_q == '0 ? StageOut : StageReturn;
            stage_ahead_q <= stage_ahead_q - 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    if (rst_ni && held_q) begin
      assert (32'(held_bank_q) < P);
      assert (stage_q <= StageOut);
    end
  end

  for (genvar b = 0; b < P; b++) begin : gen_bank_inv
    assign acc_marked[b] = u_dut.acc_valid_q[b] && u_dut.acc_tag_q[b][0];
    assign dat_marked[b] = u_dut.dat_valid_q[b] && u_dut.dat_tag_q[b][0];

    always_comb begin
      if (rst_ni) begin
        assert (P'(u_dut.gen_bank[b].u_arb.priority_q +
                   (u_dut.gen_bank[b].u_arb.priority_q &
                    (~u_dut.gen_bank[b].u_arb.priority_q + 1'b1))) == '0);
        if (held_q && held_bank_q == bank_t'(b)) begin
          if (stage_q == StageAccess) assert (acc_marked[b]);
          if (stage_q == StageData) assert (dat_marked[b]);
        end
        if (acc_marked[b]) begin
          assert (held_q && held_bank_q == bank_t'(b));
          assert (stage_q == StageAccess);
          assert (u_dut.acc_engine_q[b] == held_engine_q);
          assert (u_dut.acc_addr_q[b] == held_offset_q);
          assert (u_dut.acc_tag_q[b] == held_tag_q);
        end
        if (dat_marked[b]) begin
          assert (held_q && held_bank_q == bank_t'(b));
          assert (stage_q == StageData);
          assert (u_dut.dat_engine_q[b] == held_engine_q);
          assert (u_dut.dat_tag_q[b] == held_tag_q);
          assert (bank_rdata_q[b] == word_at(held_bank_q, held_offset_q, key_q));
        end
        if (u_dut.acc_valid_q[b]) begin
          assert (32'(u_dut.acc_engine_q[b]) < P);
        end
        if (u_dut.dat_valid_q[b]) begin
          assert (32'(u_dut.dat_engine_q[b]) < P);
        end
      end
    end

    for (genvar e = 0; e < P; e++) begin : gen_voq_inv
      localparam int unsigned Depth = b == e ? RspDepthOwn : RspDepth;
      localparam int unsigned RspPtrWidth = Depth > 1 ? $clog2(Depth) : 1;
      logic [ReqPtrWidth-1:0] voq_rd_ptr;
      logic [ReqPtrWidth-1:0] voq_wr_ptr;
      logic [ReqCountWidth-1:0] voq_count;
      logic [RspPtrWidth-1:0] rq_rd_ptr;
      logic [RspPtrWidth-1:0] rq_wr_ptr;
      logic [SlotWidth-1:0] rq_count;
      logic [SlotWidth-1:0] rq_held;

      assign voq_rd_ptr = u_dut.gen_engine[e].gen_voq[b].u_voq.rd_ptr_q;
      assign voq_wr_ptr = u_dut.gen_engine[e].gen_voq[b].u_voq.wr_ptr_q;
      assign voq_count = u_dut.gen_engine[e].gen_voq[b].u_voq.count_q;
      assign rq_rd_ptr = u_dut.gen_rsp_bank[b].gen_rq[e].u_rq.rd_ptr_q;
      assign rq_wr_ptr = u_dut.gen_rsp_bank[b].gen_rq[e].u_rq.wr_ptr_q;
      assign rq_count = SlotWidth'(u_dut.gen_rsp_bank[b].gen_rq[e].u_rq.count_q);
      assign rq_held = rq_count +
          SlotWidth'(u_dut.acc_valid_q[b] && u_dut.acc_engine_q[b] == EngineSelWidth'(e)) +
          SlotWidth'(u_dut.dat_valid_q[b] && u_dut.dat_engine_q[b] == EngineSelWidth'(e));

      always_comb begin
        if (rst_ni) begin
          assert (32'(voq_count) <= ReqDepth);
          if (held_q && held_engine_q == EngineSelWidth'(e) && held_bank_q == bank_t'(b)) begin
            if (stage_q == StageQueue) assert (32'(stage_ahead_q) < 32'(voq_count));
            if (stage_q == StageReturn) assert (32'(stage_ahead_q) < 32'(rq_count));
          end
          if (32'(voq_rd_ptr) + 32'(voq_count) < ReqDepth) begin
            assert (32'(voq_wr_ptr) == 32'(voq_rd_ptr) + 32'(voq_count));
          end else begin
            assert (32'(voq_wr_ptr) + ReqDepth == 32'(voq_rd_ptr) + 32'(voq_count));
          end
          assert (32'(rq_held) <= Depth);
          if (32'(rq_rd_ptr) + 32'(rq_count) < Depth) begin
            assert (32'(rq_wr_ptr) == 32'(rq_rd_ptr) + 32'(rq_count));
          end else begin
            assert (32'(rq_wr_ptr) + Depth == 32'(rq_rd_ptr) + 32'(rq_count));
          end
        end
      end

      for (genvar s = 0; s < ReqDepth; s++) begin : gen_voq_slot
        logic [RdTagWidth+AddrWidth-1:0] entry;
        logic [ReqPtrWidth:0] ahead;

        assign entry = u_dut.gen_engine[e].gen_voq[b].u_voq.data_q[s];
        assign ahead = s >= voq_rd_ptr ? (ReqPtrWidth + 1)'(s - voq_rd_ptr) :
            (ReqPtrWidth + 1)'(s + ReqDepth - voq_rd_ptr);
        assign voq_marked[e][b][s] = ahead < (ReqPtrWidth + 1)'(voq_count) && entry[AddrWidth];

        always_comb begin
          if (rst_ni && held_q && stage_q == StageQueue && held_engine_q == EngineSelWidth'(e) &&
              held_bank_q == bank_t'(b) && 32'(ahead) == 32'(stage_ahead_q)) begin
            assert (voq_marked[e][b][s]);
          end
          if (rst_ni && voq_marked[e][b][s]) begin
            assert (held_q && held_bank_q == bank_t'(b));
            assert (held_engine_q == EngineSelWidth'(e));
            assert (stage_q == StageQueue && 32'(ahead) == 32'(stage_ahead_q));
            assert (entry[AddrWidth-1:0] == held_offset_q);
            assert (entry[RdTagWidth+AddrWidth-1:AddrWidth] == held_tag_q);
          end
        end
      end

      for (genvar s = 0; s < RspDepthOwn; s++) begin : gen_rq_slot
        if (s < Depth) begin : gen_used
          logic [RdTagWidth+ApriWidth:0] entry;
          logic [RspPtrWidth:0] ahead;

          assign entry = u_dut.gen_rsp_bank[b].gen_rq[e].u_rq.data_q[s];
          assign ahead = s >= rq_rd_ptr ? (RspPtrWidth + 1)'(s - rq_rd_ptr) :
              (RspPtrWidth + 1)'(s + Depth - rq_rd_ptr);
          assign rq_marked[b][e][s] = ahead < (RspPtrWidth + 1)'(rq_count) && entry[ApriWidth+1];

          always_comb begin
            if (rst_ni && held_q && stage_q == StageReturn && held_engine_q == EngineSelWidth'(e) &&
                held_bank_q == bank_t'(b) && 32'(ahead) == 32'(stage_ahead_q)) begin
              assert (rq_marked[b][e][s]);
            end
            if (rst_ni && rq_marked[b][e][s]) begin
              assert (held_q && held_bank_q == bank_t'(b));
              assert (held_engine_q == EngineSelWidth'(e));
              assert (stage_q == StageReturn && 32'(ahead) == 32'(stage_ahead_q));
              assert (entry[RdTagWidth+ApriWidth:ApriWidth+1] == held_tag_q);
              assert (entry[ApriWidth:0] == word_at(held_bank_q, held_offset_q, key_q));
            end
          end
        end else begin : gen_unused
          assign rq_marked[b][e][s] = 1'b0;
        end
      end
    end
  end

  for (genvar e = 0; e < P; e++) begin : gen_engine_inv
    assign hold_marked[e] = u_dut.hold_valid_q[e] && u_dut.hold_entry_q[e].tag[0];
    assign rsp_marked[e] = u_dut.rsp_valid_q[e] && u_dut.rsp_tag_q[e][0];

    always_comb begin
      if (rst_ni) begin
        if (u_dut.hold_valid_q[e]) begin
          assert (32'(u_dut.hold_bank_q[e]) < P);
        end
        if (held_q && held_engine_q == EngineSelWidth'(e)) begin
          if (stage_q == StageHold) assert (hold_marked[e]);
          if (stage_q == StageOut) assert (rsp_marked[e]);
        end
        if (hold_marked[e]) begin
          assert (held_q && held_engine_q == EngineSelWidth'(e));
          assert (stage_q == StageHold);
          assert (u_dut.hold_bank_q[e] == held_bank_q);
          assert (u_dut.hold_entry_q[e].offset == held_offset_q);
          assert (u_dut.hold_entry_q[e].tag == held_tag_q);
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (P'(u_dut.gen_rsp_engine[e].u_arb.priority_q +
                   (u_dut.gen_rsp_engine[e].u_arb.priority_q &
                    (~u_dut.gen_rsp_engine[e].u_arb.priority_q + 1'b1))) == '0);
        if (rsp_marked[e]) begin
          assert (held_q && held_engine_q == EngineSelWidth'(e));
          assert (stage_q == StageOut);
        end
      end
    end

`ifdef FV_COUNT
    int unsigned queued;

    always_comb begin
      queued = 32'(u_dut.rsp_valid_q[e]) + 32'(u_dut.hold_valid_q[e]);
      for (int unsigned b = 0; b < P; b++) begin
        queued += 32'(u_dut.voq_count[e][b]) + 32'(u_dut.rq_count[b][e]);
        queued += 32'(u_dut.acc_valid_q[b] && u_dut.acc_engine_q[b] == EngineSelWidth'(e));
        queued += 32'(u_dut.dat_valid_q[b] && u_dut.dat_engine_q[b] == EngineSelWidth'(e));
      end
      if (rst_ni) begin
        assert (queued == 32'(flight_q[e]));
      end
    end
`endif
  end

`ifdef FV_BOUND
  // Cycles until the marked read is answered, by a schedule of its stream (the reads of its
  // engine to its bank, in order) that the network can only beat. Each queued read takes the
  // bank within P - 1 cycles of reaching the head with a credit, reaches its response queue
  // three cycles after the grant and leaves it within P - 1 cycles of reaching the head.
  localparam int unsigned Places = ReqDepth + RspDepthOwn + 3;

  function automatic tick_t later(tick_t x, tick_t y);
    later = x > y ? x : y;
  endfunction

  tick_t left;

  always_comb begin
    logic [EngineSelWidth-1:0] bank, engine;
    tick_t depth, in_rq, in_dat, in_pipe, queued, place;
    tick_t turns_bank, turns_rsp, grant, credit, arrival;
    tick_t pop[Places];

    bank = EngineSelWidth'(held_bank_q);
    engine = held_engine_q;
    depth = bank == engine ? tick_t'(RspDepthOwn) : tick_t'(RspDepth);
    in_rq = tick_t'(u_dut.rq_count[bank][engine]);
    in_dat = tick_t'(u_dut.dat_valid_q[bank] && u_dut.dat_engine_q[bank] == engine);
    in_pipe = in_rq + in_dat + tick_t'(u_dut.acc_valid_q[bank] && u_dut.acc_engine_q[bank] == engine);
    queued = tick_t'(u_dut.voq_count[engine][bank]);
    turns_bank = turns_to(bank_pointer[bank], tick_t'(engine));
    turns_rsp = turns_to(rsp_pointer[engine], tick_t'(bank));

    // place of the marked read in its stream
    case (stage_q)
      StageHold: place = in_pipe + queued;
      StageQueue: place = in_pipe + tick_t'(stage_ahead_q);
      StageAccess: place = in_rq + in_dat;
      StageData: place = in_rq;
      StageReturn: place = tick_t'(stage_ahead_q);
      default: place = 0;
    endcase

    grant = 0;
    for (int unsigned i = 0; i < Places; i++) begin
      if (tick_t'(i) < in_rq) begin
        pop[i] = turns_rsp + tick_t'(i * P);
      end else begin
        if (tick_t'(i) < in_rq + in_dat) begin
          arrival = 1;
        end else if (tick_t'(i) < in_pipe) begin
          arrival = 2;
        end else begin
          if (tick_t'(i) == in_pipe && queued != 0 && in_pipe < depth) begin
            grant = turns_bank;
          end else begin
            credit = 0;
            if (depth == tick_t'(RspDepthOwn) && i >= RspDepthOwn) credit = pop[i-RspDepthOwn] + 1;
            if (depth == tick_t'(RspDepth) && i >= RspDepth) credit = pop[i-RspDepth] + 1;
            grant = later(tick_t'(i) == in_pipe ? 1 : grant + 1, credit) + tick_t'(P - 1);
          end
          arrival = grant + 3;
        end
        pop[i] = arrival + tick_t'(P - 1);
        if (i > 0) pop[i] = later(arrival, pop[i-1] + 1) + tick_t'(P - 1);
      end
    end

    left = stage_q == StageOut ? 0 : pop[place] + 1;
  end

  always_comb begin
    if (rst_ni && held_q) begin
      assert (tick_t'(age_q) + left <= tick_t'(ReadBound));
    end
  end
`endif
`endif

`ifdef FV_ACCEPT_INDUCTION
  // strengthening for the offer bound, counts and arbiter pointers
  for (genvar b = 0; b < P; b++) begin : gen_accept_count
    always_comb begin
      if (rst_ni) begin
        assert (P'(u_dut.gen_bank[b].u_arb.priority_q +
                   (u_dut.gen_bank[b].u_arb.priority_q &
                    (~u_dut.gen_bank[b].u_arb.priority_q + 1'b1))) == '0);
        assert (P'(u_dut.gen_rsp_engine[b].u_arb.priority_q +
                   (u_dut.gen_rsp_engine[b].u_arb.priority_q &
                    (~u_dut.gen_rsp_engine[b].u_arb.priority_q + 1'b1))) == '0);
        if (u_dut.hold_valid_q[b]) begin
          assert (32'(u_dut.hold_bank_q[b]) < P);
        end
      end
    end

    for (genvar e = 0; e < P; e++) begin : gen_pair
      localparam int unsigned Depth = b == e ? RspDepthOwn : RspDepth;
      int unsigned rq_held;

      assign rq_held = 32'(u_dut.rq_count[b][e]) +
          32'(u_dut.acc_valid_q[b] && u_dut.acc_engine_q[b] == EngineSelWidth'(e)) +
          32'(u_dut.dat_valid_q[b] && u_dut.dat_engine_q[b] == EngineSelWidth'(e));

      always_comb begin
        if (rst_ni) begin
          assert (32'(u_dut.voq_count[e][b]) <= ReqDepth);
          assert (rq_held <= Depth);
        end
      end
    end
  end

  // Cycles the hold register of an engine can still stay loaded, this one included. The head
  // of a full queue is granted within the turns of its bank arbiter once a response entry is
  // free, and an entry is freed within the turns of the response arbiter once a response waits.
  for (genvar e = 0; e < P; e++) begin : gen_accept_inv
    always_comb begin
      logic [EngineSelWidth-1:0] bank;
      logic full;
      tick_t remaining;

      bank = EngineSelWidth'(u_dut.hold_bank_q[e]);
      full = 32'(u_dut.voq_count[e][bank]) == ReqDepth;
      if (!full) begin
        remaining = 1;
      end else if (u_dut.credit_ok[bank][e]) begin
        remaining = turns_to(bank_pointer[bank], tick_t'(e)) + 2;
      end else if (u_dut.rq_count[bank][e] != '0) begin
        remaining = turns_to(rsp_pointer[e], tick_t'(bank)) + tick_t'(P + 2);
      end else begin
        remaining = tick_t'(2 * P + 2);
      end

      if (rst_ni && u_dut.hold_valid_q[e]) begin
        assert (tick_t'(wait_q[e]) + remaining <= tick_t'(AcceptBound));
      end
    end

    // a queue granted last cycle cannot be full, because it could not take a push then
    for (genvar b = 0; b < P; b++) begin : gen_full
      always_comb begin
        if (rst_ni && 32'(u_dut.voq_count[e][b]) == ReqDepth) begin
          assert (!(u_dut.acc_valid_q[b] && u_dut.acc_engine_q[b] == EngineSelWidth'(e)));
        end
      end
    end
  end
`endif

  // checks
`ifdef FV_ONCE
  always_comb begin
    if (rst_ni) begin
      assert ((answer_marked & (answer_marked - 1'b1)) == '0);
      for (int unsigned e = 0; e < P; e++) begin
        if (answer_marked[e]) begin
          assert (held_q);
          assert (held_engine_q == EngineSelWidth'(e));
          assert (rsp_tag[e] == held_tag_q);
          assert (rsp_data[e] == word_at(held_bank_q, held_offset_q, key_q));
        end
      end
      if (held_q) begin
        assert (!idle);
      end
    end
  end
`endif
`ifdef FV_COUNT
  always_comb begin
    if (rst_ni) begin
      for (int unsigned e = 0; e < P; e++) begin
        if (rsp_valid[e]) begin
          assert (flight_q[e] != '0);
        end
        if (idle) begin
          assert (flight_q[e] == '0);
        end
      end
    end
  end
`endif
`ifdef FV_BOUND
  always_comb begin
    if (rst_ni && held_q) begin
      assert (32'(age_q) <= ReadBound);
    end
  end
`endif
`ifdef FV_ACCEPT
  always_comb begin
    if (rst_ni) begin
      for (int unsigned e = 0; e < P; e++) begin
        assert (32'(wait_q[e]) <= AcceptBound);
      end
    end
  end
`endif
`ifdef FV_FLUSH
  always_comb begin
    if (rst_ni && abort_q) begin
      assert (idle);
      assert (rsp_valid == '0);
      assert (bank_en == '0);
    end
  end
`endif

endmodule
