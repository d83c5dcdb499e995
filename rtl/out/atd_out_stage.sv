module atd_out_stage
  import atd_pkg::*;
#(
    parameter int unsigned NumEngines  = 8,
    parameter int unsigned WindowLen   = 32,
    // the build limit shadows the package limit of the same name on purpose
    // verilator lint_off VARHIDDEN
    parameter int unsigned MaxBlockLen = 16384
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    input logic rst_ni,

    // engine writes
    input logic                        wr_buf_i,
    input logic       [NumEngines-1:0] wr_valid_i,
    input offset_t                     wr_unit_i   [NumEngines],
    input out_unit_t                   wr_data_i   [NumEngines],
    input block_len_t                  wr_seg_len_i,

    // packet requests
    input  logic           req_valid_i,
    output logic           req_ready_o,
    input  out_req_t       req_i,
    output logic     [1:0] buf_busy_o,

    // crc read port
    input  logic                       crc_rd_en_i,
    input  logic                       crc_rd_buf_i,
    input  block_len_t                 crc_rd_unit_i,
    output logic       [UnitSteps-1:0] crc_rd_hard_o,

    // output stream
    output logic [AxisDataWidth-1:0] m_axis_tdata_o,
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic                     m_axis_tlast_o,
    output logic [     TagWidth-1:0] m_axis_tid_o,
    output logic                     m_axis_tuser_o
);

  `include "atd_assert.svh"

  localparam int unsigned P = NumEngines;
  localparam int unsigned SegMax = WindowLen * ((MaxBlockLen + P * WindowLen - 1) / (P * WindowLen));
  localparam int unsigned BankUnits = SegMax / UnitSteps;
  localparam int unsigned RamDepth = BankUnits > 1 ? BankUnits : 2;
  localparam int unsigned UnitAddrWidth = $clog2(RamDepth);
  localparam int unsigned BankIdxWidth = P > 1 ? $clog2(P) : 1;
  localparam int unsigned UnitIdxWidth = BlockLenWidth - $clog2(UnitSteps);
  localparam int unsigned SoftBits = UnitSteps * SoftWidth;
  localparam int unsigned UnitsPerBeat = HardBitsPerBeat / UnitSteps;
  localparam int unsigned SlotWidth = $clog2(UnitsPerBeat);
  localparam int unsigned FifoDepth = 3;
  localparam int unsigned ReserveWidth = $clog2(FifoDepth + 1);

  typedef logic [UnitAddrWidth-1:0] unit_addr_t;
  typedef logic [BankIdxWidth-1:0] bank_idx_t;
  typedef logic [UnitIdxWidth-1:0] unit_idx_t;

  typedef struct packed {
    logic half;
    tag_t tag;
    logic user;
    logic last;
    logic [AxisDataWidth-1:0] data;
  } beat_t;

  typedef enum logic [1:0] {
    DrainIdle,
    DrainHard,
    DrainSoft
  } drain_state_e;

  // ram ports
  logic [P-1:0] unit_we[2];
  logic [P-1:0] unit_re[2];
  unit_addr_t unit_raddr[2][P];
  out_unit_t unit_rdata[2][P];

  // packet slots
  out_req_t slot_q[2];
  logic [1:0] busy_q;
  logic [1:0] pending_q;
  logic req_accept;

  // drain sequencer
  drain_state_e drain_state_d, drain_state_q;
  logic pkt_half_d, pkt_half_q;
  tag_t pkt_tag_d, pkt_tag_q;
  logic pkt_soft_d, pkt_soft_q;
  unit_idx_t last_unit_d, last_unit_q;
  unit_idx_t bank_last_d, bank_last_q;
  logic [UnitSteps-1:0] lane_mask_d, lane_mask_q;
  unit_idx_t unit_d, unit_q;
  bank_idx_t bank_d, bank_q;
  unit_idx_t offset_d, offset_q;
  logic start_valid;
  logic start_half;
  logic need_reserve;
  logic issue;
  logic unit_last;
  logic [ReserveWidth-1:0] reserved_q;

  // read data stage
  logic s1_valid_q;
  logic s1_soft_q;
  logic s1_half_q;
  bank_idx_t s1_bank_q;
  logic [SlotWidth-1:0] s1_slot_q;
  logic s1_end_q;
  logic s1_last_q;
  logic [UnitSteps-1:0] s1_mask_q;
  tag_t s1_tag_q;
  logic [UnitSteps-1:0] s1_hard;
  logic [SoftBits-1:0] s1_soft;
  logic [UnitsPerBeat-1:0][UnitSteps-1:0] assembly_d, assembly_q;
  beat_t push_beat;
  logic push;

  // output fifo
  beat_t out_beat;
  logic fifo_in_ready;
  logic [$clog2(FifoDepth+1)-1:0] unused_fifo_count;
  logic pop;

  // crc port
  block_len_t unit_base_q[2][P];
  logic crc_re_q;
  logic crc_buf_q;
  bank_idx_t crc_bank_q;
  unit_addr_t crc_addr_q;
  logic crc_buf2_q;
  bank_idx_t crc_bank2_q;
  bank_idx_t crc_bank;
  unit_addr_t crc_addr;

  // output buffer, two halves of one bank per engine
  // decisions and soft values share one word, so the hard beats and the crc read the same
  // macros as the soft beats
  for (genvar h = 0; h < 2; h++) begin : gen_half
    for (genvar p = 0; p < P; p++) begin : gen_bank
      logic drain_hit;
      logic crc_hit;

      assign unit_we[h][p] = wr_valid_i[p] && (wr_buf_i == 1'(h));

      assign drain_hit = issue && (pkt_half_q == 1'(h)) && (bank_q == bank_idx_t'(p));
      assign crc_hit = crc_re_q && (crc_buf_q == 1'(h)) && (crc_bank_q == bank_idx_t'(p));
      assign unit_re[h][p] = drain_hit || crc_hit;
      assign unit_raddr[h][p] = drain_hit ? unit_addr_t'(offset_q) : crc_addr_q;

      atd_ram_1r1w #(
          .Depth   (RamDepth),
          .Width   ($bits(out_unit_t)),
          .HoldRead(1'b0)
      ) u_unit_ram (
          .clk_i  (clk_i),
          .we_i   (unit_we[h][p]),
          .waddr_i(unit_addr_t'(wr_unit_i[p])),
          .wdata_i(wr_data_i[p]),
          .re_i   (unit_re[h][p]),
          .raddr_i(unit_raddr[h][p]),
          .rdata_o(unit_rdata[h][p])
      );
    end
  end

  // packet requests, one slot per half
  assign req_ready_o = !busy_q[req_i.out_buf];
  assign req_accept  = req_valid_i && req_ready_o;
  assign buf_busy_o  = busy_q;

  assign start_valid = (drain_state_q == DrainIdle) && (pending_q != '0);
  // at most one slot waits while the drain is idle, so no age order is needed
  assign start_half  = pending_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      pending_q <= '0;
      slot_q[0] <= '0;
      slot_q[1] <= '0;
    end else begin
      if (req_accept) begin
        busy_q[req_i.out_buf] <= 1'b1;
        pending_q[req_i.out_buf] <= 1'b1;
        slot_q[req_i.out_buf] <= req_i;
      end
      if (start_valid) begin
        pending_q[start_half] <= 1'b0;
      end
      if (pop && out_beat.last) begin
        busy_q[out_beat.half] <= 1'b0;
      end
    end
  end

  // drain sequencer, one unit read per cycle
  assign need_reserve = (drain_state_q == DrainSoft) || (unit_q[SlotWidth-1:0] == '0);
  assign issue = (drain_state_q != DrainIdle) &&
                 (!need_reserve || reserved_q < ReserveWidth'(FifoDepth));
  assign unit_last = unit_q == last_unit_q;

  always_comb begin
    drain_state_d = drain_state_q;
    pkt_half_d = pkt_half_q;
    pkt_tag_d = pkt_tag_q;
    pkt_soft_d = pkt_soft_q;
    last_unit_d = last_unit_q;
    bank_last_d = bank_last_q;
    lane_mask_d = lane_mask_q;
    unit_d = unit_q;
    bank_d = bank_q;
    offset_d = offset_q;

    if (start_valid) begin
      drain_state_d = DrainHard;
      pkt_half_d = start_half;
      pkt_tag_d = slot_q[start_half].tag;
      pkt_soft_d = slot_q[start_half].soft_en;
      last_unit_d = unit_idx_t'((slot_q[start_half].block_len - 1'b1) >> $clog2(UnitSteps));
      bank_last_d = unit_idx_t'((slot_q[start_half].seg_len >> $clog2(UnitSteps)) - 1'b1);
      lane_mask_d = '1;
      if (slot_q[start_half].block_len[$clog2(UnitSteps)-1:0] != '0) begin
        lane_mask_d = ~({UnitSteps{1'b1}} << slot_q[start_half].block_len[$clog2(UnitSteps)-1:0]);
      end
      unit_d   = '0;
      bank_d   = '0;
      offset_d = '0;
    end else if (issue) begin
      if (unit_last) begin
        unit_d = '0;
        bank_d = '0;
        offset_d = '0;
        drain_state_d = (drain_state_q == DrainHard && pkt_soft_q) ? DrainSoft : DrainIdle;
      end else begin
        unit_d = unit_q + 1'b1;
        if (offset_q == bank_last_q) begin
          bank_d   = bank_q + 1'b1;
          offset_d = '0;
        end else begin
          offset_d = offset_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_state_q <= DrainIdle;
      pkt_half_q <= 1'b0;
      pkt_tag_q <= '0;
      pkt_soft_q <= 1'b0;
      last_unit_q <= '0;
      bank_last_q <= '0;
      lane_mask_q <= '0;
      unit_q <= '0;
      bank_q <= '0;
      offset_q <= '0;
    end else begin
      drain_state_q <= drain_state_d;
      pkt_half_q <= pkt_half_d;
      pkt_tag_q <= pkt_tag_d;
      pkt_soft_q <= pkt_soft_d;
      last_unit_q <= last_unit_d;
      bank_last_q <= bank_last_d;
      lane_mask_q <= lane_mask_d;
      unit_q <= unit_d;
      bank_q <= bank_d;
      offset_q <= offset_d;
    end
  end

  // fifo entries reserved at the first read of a beat, so a push always finds room
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + ReserveWidth'(issue && need_reserve) - ReserveWidth'(pop);
    end
  end

  // read data stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_soft_q  <= 1'b0;
      s1_half_q  <= 1'b0;
      s1_bank_q  <= '0;
      s1_slot_q  <= '0;
      s1_end_q   <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_mask_q  <= '0;
      s1_tag_q   <= '0;
    end else begin
      s1_valid_q <= issue;
      if (issue) begin
        s1_soft_q <= drain_state_q == DrainSoft;
        s1_half_q <= pkt_half_q;
        s1_bank_q <= bank_q;
        s1_slot_q <= unit_q[SlotWidth-1:0];
        s1_end_q  <= (drain_state_q == DrainSoft) || unit_last || (unit_q[SlotWidth-1:0] == '1);
        s1_last_q <= unit_last && (drain_state_q == DrainSoft || !pkt_soft_q);
        s1_mask_q <= unit_last ? lane_mask_q : '1;
        s1_tag_q  <= pkt_tag_q;
      end
    end
  end

  // steps past K are cleared here as well as by the engines
  always_comb begin
    s1_hard = unit_rdata[s1_half_q][s1_bank_q].hard & s1_mask_q;
    s1_soft = unit_rdata[s1_half_q][s1_bank_q].soft_llr;
    for (int unsigned lane = 0; lane < UnitSteps; lane++) begin
      if (!s1_mask_q[lane]) begin
        s1_soft[lane*SoftWidth+:SoftWidth] = '0;
      end
    end
  end

  // hard beat assembly
  always_comb begin
    assembly_d = assembly_q;
    if (s1_valid_q && !s1_soft_q) begin
      assembly_d[s1_slot_q] = s1_hard;
    end
    push = s1_valid_q && s1_end_q;
    push_beat.half = s1_half_q;
    push_beat.tag = s1_tag_q;
    push_beat.user = s1_soft_q;
    push_beat.last = s1_last_q;
    push_beat.data = s1_soft_q ? s1_soft : assembly_d;
    if (push) begin
      assembly_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assembly_q <= '0;
    end else begin
      assembly_q <= assembly_d;
    end
  end

  // output register
  atd_fifo #(
      .Width($bits(beat_t)),
      .Depth(FifoDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (push_beat),
      .out_valid_o(m_axis_tvalid_o),
      .out_ready_i(m_axis_tready_i),
      .out_data_o (out_beat),
      .count_o    (unused_fifo_count)
  );

  assign pop = m_axis_tvalid_o && m_axis_tready_i;
  assign m_axis_tdata_o = out_beat.data;
  assign m_axis_tlast_o = out_beat.last;
  assign m_axis_tid_o = out_beat.tag;
  assign m_axis_tuser_o = out_beat.user;

  // crc port: bank bases are kept per half, because the final check of a job still reads its
  // half after the next job has taken the other half and a new segment length
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned p = 0; p < P; p++) begin
          unit_base_q[h][p] <= '0;
        end
      end
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        unit_base_q[wr_buf_i][p] <= block_len_t'(p) * (wr_seg_len_i >> $clog2(UnitSteps));
      end
    end
  end

  // bank by comparison with the bank bases, offset from the same differences
  always_comb begin
    crc_bank = '0;
    crc_addr = unit_addr_t'(crc_rd_unit_i);
    for (int unsigned p = 1; p < P; p++) begin
      if (crc_rd_unit_i >= unit_base_q[crc_rd_buf_i][p]) begin
        crc_bank = bank_idx_t'(p);
        crc_addr = unit_addr_t'(crc_rd_unit_i - unit_base_q[crc_rd_buf_i][p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_re_q <= 1'b0;
      crc_buf_q <= 1'b0;
      crc_bank_q <= '0;
      crc_addr_q <= '0;
      crc_buf2_q <= 1'b0;
      crc_bank2_q <= '0;
    end else begin
      crc_re_q <= crc_rd_en_i;
      if (crc_rd_en_i) begin
        crc_buf_q  <= crc_rd_buf_i;
        crc_bank_q <= crc_bank;
        crc_addr_q <= crc_addr;
      end
      if (crc_re_q) begin
        crc_buf2_q  <= crc_buf_q;
        crc_bank2_q <= crc_bank_q;
      end
    end
  end

  assign crc_rd_hard_o = unit_rdata[crc_buf2_q][crc_bank2_q].hard;

  // checks
  `ATD_ASSERT(PushHasRoom, push |-> fifo_in_ready, clk_i, rst_ni)
  `ATD_ASSERT(ReserveBound, 32'(reserved_q) <= FifoDepth, clk_i, rst_ni)
  `ATD_ASSERT(OnePendingSlot, pending_q != 2'b11, clk_i, rst_ni)
  `ATD_ASSERT(PendingIsBusy, (pending_q & ~busy_q) == '0, clk_i, rst_ni)
  `ATD_ASSERT(NoWriteWhileDraining, wr_valid_i != '0 |-> !busy_q[wr_buf_i], clk_i, rst_ni)
  `ATD_ASSERT(CrcReadsOtherHalf, !(issue && crc_re_q && crc_buf_q == pkt_half_q), clk_i, rst_ni)
  `ATD_ASSERT(ReqSegLen, req_valid_i |-> req_i.seg_len != '0 && req_i.seg_len[$clog2(UnitSteps)
                         -1:0] == '0 && req_i.block_len != '0, clk_i, rst_ni)
  `ATD_ASSERT(ReqHeld, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i), clk_i, rst_ni)
  `ATD_ASSERT(AxisHeld, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                        (m_axis_tdata_o) && $stable(m_axis_tlast_o) && $stable(m_axis_tid_o)
                        && $stable(m_axis_tuser_o), clk_i, rst_ni)
  `ATD_ASSERT(BankInRange, drain_state_q != DrainIdle |-> 32'(bank_q) < P, clk_i, rst_ni)
  `ATD_COVER(SoftBeatStalled, m_axis_tvalid_o && !m_axis_tready_i && out_beat.user, clk_i, rst_ni)
  `ATD_COVER(BothHalvesBusy, busy_q == 2'b11, clk_i, rst_ni)

  for (genvar p = 0; p < P; p++) begin : gen_write_checks
    `ATD_ASSERT(WriteUnitInRange, wr_valid_i[p] |-> 32'(wr_unit_i[p]) < BankUnits, clk_i, rst_ni)
  end

endmodule
