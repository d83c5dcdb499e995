module atd_ldpc_regs
  import atd_ldpc_pkg::*;
#(
    parameter int unsigned Lanes    = 96,
    parameter int unsigned LlrWidth = 8
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic         [  ApbAddrWidth-1:0] paddr_i,
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    input  logic         [  ApbDataWidth-1:0] pwdata_i,
    input  logic         [ApbDataWidth/8-1:0] pstrb_i,
    input  logic         [               2:0] pprot_i,
    output logic         [  ApbDataWidth-1:0] prdata_o,
    output logic                              pready_o,
    output logic                              pslverr_o,
    output logic                              irq_o,
    output logic                              prof_hdr_we_o,
    output logic                              prof_hdr_word_o,
    output logic                              prof_entry_we_o,
    output logic                              prof_validate_o,
    output profile_t                          prof_cmd_profile_o,
    output entry_idx_t                        prof_cmd_index_o,
    output logic         [  ApbDataWidth-1:0] prof_cmd_data_o,
    input  prof_state_e                       prof_state_i         [NumProfiles],
    input  prof_rule_e                        prof_rule_i          [NumProfiles],
    input  logic         [   NumProfiles-1:0] prof_locked_i,
    input  prof_hdr_t                         prof_hdr_i           [NumProfiles],
    input  logic                              prof_done_i,
    output logic                              prof_lock_o,
    output profile_t                          prof_lock_profile_o,
    output logic                              prof_unlock_o,
    output profile_t                          prof_unlock_profile_o,
    output logic                              job_valid_o,
    input  logic                              job_ready_i,
    output ldpc_job_t                         job_o,
    output logic                              abort_valid_o,
    output tag_t                              abort_tag_o,
    output tag_t         [     DescDepth-1:0] queue_tags_o,
    output logic         [     DescDepth-1:0] queue_valid_o,
    input  logic                              reserve_valid_i,
    input  tag_t                              reserve_tag_i,
    input  logic                              release_valid_i,
    input  tag_t                              release_tag_i,
    input  logic                              stray_i,
    input  logic                              in_cpl_valid_i,
    output logic                              in_cpl_ready_o,
    input  ldpc_status_t                      in_cpl_i,
    input  logic                              out_cpl_valid_i,
    output logic                              out_cpl_ready_o,
    input  ldpc_status_t                      out_cpl_i
);

  `include "atd_assert.svh"

  localparam int unsigned NumTags = 2 ** TagWidth;
  localparam int unsigned DescCountWidth = $clog2(DescDepth + 1);
  localparam int unsigned CplCountWidth = $clog2(CplDepth + 1);
  localparam int unsigned StatusWidth = $bits(ldpc_status_t);
  // records are stored without the profile and lock fields, which are used only on entry
  localparam int unsigned LockFieldsWidth = ProfileWidth + 1;
  localparam int unsigned RecordWidth = StatusWidth - LockFieldsWidth;
  localparam int unsigned AbortRecordWidth = TagWidth + LockFieldsWidth;
  localparam int unsigned InfoBitsWidth = ColumnWidth + LiftWidth;
  localparam int unsigned NeededWidth = BitCountWidth + 1;
  localparam logic [RescaleWidth-1:0] RescaleRefused = 3'b100;
  localparam logic [ApbDataWidth-1:0] ConfigValue = {20'd0, 4'(LlrWidth), 8'(Lanes)};

  // write commands, decoded in the first access cycle and carried out in the next
  localparam int unsigned CmdIrqStatus = 0;
  localparam int unsigned CmdIrqEnable = 1;
  localparam int unsigned CmdAbort = 2;
  localparam int unsigned CmdStrayCount = 3;
  localparam int unsigned CmdTagRelease = 4;
  localparam int unsigned CmdDesc0 = 5;
  localparam int unsigned CmdDesc1 = 6;
  localparam int unsigned CmdDesc2 = 7;
  localparam int unsigned CmdPush = 8;
  localparam int unsigned CmdCplPop = 9;
  localparam int unsigned CmdProfAddr = 10;
  localparam int unsigned CmdProfData = 11;
  localparam int unsigned CmdProfHdr0 = 12;
  localparam int unsigned CmdProfHdr1 = 13;
  localparam int unsigned CmdProfValidate = 14;
  localparam int unsigned NumCmds = 15;

  // apb transfer
  logic access;
  logic first;
  logic resp_q;
  logic addr_error_d, addr_error_q;
  logic [NumCmds-1:0] cmd_d, cmd_q;
  logic [ApbDataWidth-1:0] wdata_q;
  logic [ApbDataWidth-1:0] rdata_d, rdata_q;
  logic refused;

  // staged descriptor and push
  ldpc_desc_t staged_d, staged_q;
  profile_t push_profile;
  prof_hdr_t push_hdr;
  logic push_profile_valid;
  ldpc_job_t push_job;
  logic desc_full;
  logic tag_blocked_d, tag_blocked_q;
  logic push_blocked;
  logic push;

  // configuration checks of a pushed job
  logic check1_valid_q;
  logic check1_failed_d, check1_failed_q;
  logic [ColumnWidth-1:0] info_blocks_q;
  logic [ColumnWidth-1:0] code_blocks_q;
  logic [LiftWidth-1:0] lift_q;
  bit_count_t fillers1_q;
  logic [NeededWidth-1:0] needed1_q;
  logic check2_valid_q;
  logic check2_failed_q;
  logic [InfoBitsWidth-1:0] info_bits_q;
  logic [InfoBitsWidth-1:0] code_bits_q;
  bit_count_t fillers2_q;
  logic [NeededWidth-1:0] needed2_q;
  logic check_failed;

  // tag maps
  logic [NumTags-1:0] unfinished_d, unfinished_q;
  logic [NumTags-1:0] reserved_d, reserved_q;
  tag_t release_cmd_tag;

  // descriptor queue and aborted queued jobs
  logic [DescCountWidth-1:0] desc_count;
  logic abort_hit;
  profile_t abort_profile;
  logic abort_locked;
  logic abort_cpl_valid;
  logic abort_cpl_ready;
  logic abort_fifo_ready;
  logic [AbortRecordWidth-1:0] abort_fifo_data;
  logic [DescCountWidth-1:0] abort_count;
  ldpc_status_t abort_cpl;

  // completion queue
  logic cpl_in_valid;
  logic cpl_in_ready;
  ldpc_status_t cpl_in_data;
  logic cpl_push;
  logic cpl_out_valid;
  logic cpl_pop;
  logic [RecordWidth-1:0] cpl_out_data;
  ldpc_status_t cpl_head;
  logic [CplCountWidth-1:0] cpl_count;

  // profile commands
  profile_t prof_profile_d, prof_profile_q;
  entry_idx_t prof_index_d, prof_index_q;
  logic prof_write_cmd;
  profile_t validate_profile;
  logic prof_busy;
  logic any_validating;
  logic validate_blocked;
  prof_hdr_t addr_hdr;
  logic [ApbDataWidth-1:0] prof_state_value;
  logic [ApbDataWidth-1:0] prof_rule_value;

  // interrupt and counters
  logic [NumIrqs-1:0] irq_enable_d, irq_enable_q;
  logic stray_irq_d, stray_irq_q;
  logic prof_done_irq_d, prof_done_irq_q;
  logic [NumIrqs-1:0] irq_status;
  logic irq_q;
  logic [ApbDataWidth-1:0] stray_count_d, stray_count_q;
  logic [ApbDataWidth-1:0] status_value;

  // apb control
  // every transfer takes one wait state: the address is decoded and read data registered in
  // the first access cycle, and a write takes effect in the cycle in which pready_o is high
  assign access = psel_i && penable_i;
  assign first = access && !resp_q;

  // register reads and address decode
  assign cpl_head = cpl_out_valid ? ldpc_status_t'({cpl_out_data, LockFieldsWidth'(0)}) : '0;
  assign addr_hdr = prof_hdr_i[prof_profile_q];
  assign status_value = {21'd0, |unfinished_q, 5'(cpl_count), 5'(desc_count)};

  always_comb begin
    prof_state_value = '0;
    prof_rule_value  = '0;
    for (int unsigned p = 0; p < NumProfiles; p++) begin
      prof_state_value[2*p+:2] = prof_state_i[p];
      prof_state_value[8+p] = prof_locked_i[p];
      prof_rule_value[4*p+:4] = prof_rule_i[p];
    end
  end

  always_comb begin
    rdata_d = '0;
    cmd_d = '0;
    addr_error_d = 1'b0;
    unique case (paddr_i)
      RegId: rdata_d = IdValue;
      RegConfig: rdata_d = ConfigValue;
      RegStatus: rdata_d = status_value;
      RegIrqStatus: begin
        rdata_d[NumIrqs-1:0] = irq_status;
        cmd_d[CmdIrqStatus]  = 1'b1;
      end
      RegIrqEnable: begin
        rdata_d[NumIrqs-1:0] = irq_enable_q;
        cmd_d[CmdIrqEnable]  = 1'b1;
      end
      RegAbort: cmd_d[CmdAbort] = 1'b1;
      RegStrayCount: begin
        rdata_d = stray_count_q;
        cmd_d[CmdStrayCount] = 1'b1;
      end
      RegTagRelease: cmd_d[CmdTagRelease] = 1'b1;
      RegDesc0: begin
        rdata_d[7:0] = staged_q.tag;
        rdata_d[9:8] = staged_q.profile;
        rdata_d[15:10] = staged_q.iter_cap;
        rdata_d[16] = staged_q.stop_en;
        rdata_d[17] = staged_q.algorithm;
        rdata_d[21:18] = staged_q.scale;
        rdata_d[25:22] = staged_q.offset;
        rdata_d[26] = staged_q.out_all;
        rdata_d[27] = staged_q.soft_en;
        rdata_d[30:28] = staged_q.rescale;
        cmd_d[CmdDesc0] = 1'b1;
      end
      RegDesc1: begin
        rdata_d[13:0]   = staged_q.n_in;
        rdata_d[22:16]  = staged_q.punct_columns;
        cmd_d[CmdDesc1] = 1'b1;
      end
      RegDesc2: begin
        rdata_d[13:0]   = staged_q.fillers;
        cmd_d[CmdDesc2] = 1'b1;
      end
      RegPush: cmd_d[CmdPush] = 1'b1;
      RegCplPop: cmd_d[CmdCplPop] = 1'b1;
      RegCpl0: begin
        rdata_d[7:0] = cpl_head.tag;
        rdata_d[10:8] = cpl_head.result;
        rdata_d[11] = cpl_head.length_error;
        rdata_d[17:12] = cpl_head.iterations;
        rdata_d[18] = cpl_head.converged;
      end
      RegCpl1: rdata_d = {cpl_head.erased_count, cpl_head.saturated_count};
      RegCpl2: rdata_d[FailCountWidth-1:0] = cpl_head.failed_checks;
      RegCpl3: rdata_d[CycleCountWidth-1:0] = cpl_head.cycles;
      RegProfAddr: begin
        rdata_d[EntryWidth-1:0] = prof_index_q;
        rdata_d[17:16] = prof_profile_q;
        cmd_d[CmdProfAddr] = 1'b1;
      end
      RegProfData: cmd_d[CmdProfData] = 1'b1;
      RegProfHdr0: begin
        rdata_d[7:0] = addr_hdr.lift;
        rdata_d[14:8] = addr_hdr.columns;
        rdata_d[22:16] = addr_hdr.layers;
        rdata_d[30:24] = addr_hdr.info_columns;
        cmd_d[CmdProfHdr0] = 1'b1;
      end
      RegProfHdr1: begin
        rdata_d[EntryCountWidth-1:0] = addr_hdr.entries;
        cmd_d[CmdProfHdr1] = 1'b1;
      end
      RegProfValidate: cmd_d[CmdProfValidate] = 1'b1;
      RegProfState: rdata_d = prof_state_value;
      RegProfRule: rdata_d = prof_rule_value;
      RegVersion: rdata_d = VersionValue;
      default: addr_error_d = 1'b1;
    endcase
    if (pwrite_i) begin
      rdata_d = '0;
    end else begin
      cmd_d = '0;
    end
  end

  // cmd_q is high only in the response cycle, so each bit is a one-cycle command pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_q <= 1'b0;
      addr_error_q <= 1'b0;
      cmd_q <= '0;
      wdata_q <= '0;
      rdata_q <= '0;
    end else begin
      resp_q <= first;
      cmd_q  <= first ? cmd_d : '0;
      if (first) begin
        addr_error_q <= addr_error_d;
        wdata_q <= pwdata_i;
        rdata_q <= rdata_d;
      end
    end
  end

  // refusals are judged on the state in the response cycle
  assign prof_write_cmd = cmd_q[CmdProfData] || cmd_q[CmdProfHdr0] || cmd_q[CmdProfHdr1];
  assign refused = (cmd_q[CmdPush] && push_blocked) ||
                   (cmd_q[CmdCplPop] && !cpl_out_valid) ||
                   (prof_write_cmd && prof_busy) ||
                   (cmd_q[CmdProfValidate] && validate_blocked);

  assign pready_o = resp_q;
  assign pslverr_o = resp_q && (addr_error_q || refused);
  assign prdata_o = rdata_q;

  // staging registers
  always_comb begin
    staged_d = staged_q;
    if (cmd_q[CmdDesc0]) begin
      staged_d.tag = wdata_q[7:0];
      staged_d.profile = wdata_q[9:8];
      staged_d.iter_cap = wdata_q[15:10];
      staged_d.stop_en = wdata_q[16];
      staged_d.algorithm = minsum_e'(wdata_q[17]);
      staged_d.scale = wdata_q[21:18];
      staged_d.offset = wdata_q[25:22];
      staged_d.out_all = wdata_q[26];
      staged_d.soft_en = wdata_q[27];
      staged_d.rescale = wdata_q[30:28];
    end
    if (cmd_q[CmdDesc1]) begin
      staged_d.n_in = wdata_q[13:0];
      staged_d.punct_columns = wdata_q[22:16];
    end
    if (cmd_q[CmdDesc2]) begin
      staged_d.fillers = wdata_q[13:0];
    end
  end

  // push
  // the tag maps are looked up a cycle ahead for the staged tag, which a push follows by at
  // least three cycles, so the refusal is a flop and the lookup stays off the bus outputs
  assign desc_full = 32'(desc_count) + 32'(abort_count) >= DescDepth;
  assign push_blocked = desc_full || tag_blocked_q;
  assign push = cmd_q[CmdPush] && !push_blocked;

  assign push_profile = staged_q.profile;
  assign push_hdr = prof_hdr_i[push_profile];
  assign push_profile_valid = prof_state_i[push_profile] == ProfValid;

  always_comb begin
    push_job = '0;
    push_job.desc = staged_q;
    push_job.hdr = push_hdr;
    push_job.error = push_profile_valid ? ErrNone : ErrProfile;
    push_job.locked = push_profile_valid;
  end

  assign prof_lock_o = push && push_profile_valid;
  assign prof_lock_profile_o = push_profile;

  // configuration checks over three cycles: differences, products, compares
  assign check1_failed_d = staged_q.iter_cap == '0 ||
      (staged_q.algorithm == MinSumNormalized &&
       (staged_q.scale < ScaleWidth'(ScaleMin) || staged_q.scale > ScaleWidth'(ScaleMax))) ||
      (staged_q.algorithm == MinSumOffset && staged_q.offset > OffsetWidth'(OffsetMax)) ||
      staged_q.rescale == RescaleRefused ||
      staged_q.punct_columns >= push_hdr.info_columns ||
      staged_q.n_in == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check1_valid_q <= 1'b0;
      check2_valid_q <= 1'b0;
    end else begin
      check1_valid_q <= push && push_profile_valid;
      check2_valid_q <= check1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      check1_failed_q <= check1_failed_d;
      info_blocks_q <= push_hdr.info_columns - staged_q.punct_columns;
      code_blocks_q <= push_hdr.columns - staged_q.punct_columns;
      lift_q <= push_hdr.lift;
      fillers1_q <= staged_q.fillers;
      needed1_q <= NeededWidth'(staged_q.n_in) + NeededWidth'(staged_q.fillers);
    end
    if (check1_valid_q) begin
      check2_failed_q <= check1_failed_q;
      info_bits_q <= InfoBitsWidth'(info_blocks_q) * InfoBitsWidth'(lift_q);
      code_bits_q <= InfoBitsWidth'(code_blocks_q) * InfoBitsWidth'(lift_q);
      fillers2_q <= fillers1_q;
      needed2_q <= needed1_q;
    end
  end

  // F > (kb - Pc) * Z - 1 and N_in > (nb - Pc) * Z - F, without the subtractions
  assign check_failed = check2_failed_q ||
                        InfoBitsWidth'(fillers2_q) >= info_bits_q ||
                        InfoBitsWidth'(needed2_q) > code_bits_q;

  // descriptor queue
  atd_ldpc_desc_queue #(
      .Depth(DescDepth)
  ) u_desc_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (push),
      .push_job_i     (push_job),
      .push_check_i   (push_profile_valid),
      .check_done_i   (check2_valid_q),
      .check_failed_i (check_failed),
      .job_valid_o    (job_valid_o),
      .job_ready_i    (job_ready_i),
      .job_o          (job_o),
      .abort_valid_i  (abort_valid_o),
      .abort_tag_i    (abort_tag_o),
      .abort_hit_o    (abort_hit),
      .abort_profile_o(abort_profile),
      .abort_locked_o (abort_locked),
      .tags_o         (queue_tags_o),
      .valid_o        (queue_valid_o),
      .count_o        (desc_count)
  );

  // abort, broadcast in the response cycle of the write whatever the tag
  assign abort_valid_o = cmd_q[CmdAbort];
  assign abort_tag_o   = wdata_q[TagWidth-1:0];

  // Records of aborted queued jobs wait here while the completion queue is full. Each of them
  // keeps its place among the sixteen of the descriptor queue until its record is taken, so
  // this queue never overflows.
  atd_fifo #(
      .Width(AbortRecordWidth),
      .Depth(DescDepth)
  ) u_abort_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (abort_hit),
      .in_ready_o (abort_fifo_ready),
      .in_data_i  ({abort_tag_o, abort_profile, abort_locked}),
      .out_valid_o(abort_cpl_valid),
      .out_ready_i(abort_cpl_ready),
      .out_data_o (abort_fifo_data),
      .count_o    (abort_count)
  );

  always_comb begin
    abort_cpl = '0;
    {abort_cpl.tag, abort_cpl.profile, abort_cpl.locked} = abort_fifo_data;
    abort_cpl.result = ResAborted;
  end

  // completion sources in priority order: aborted queued jobs, the input stage, the output stage
  assign abort_cpl_ready = cpl_in_ready;
  assign in_cpl_ready_o = cpl_in_ready && !abort_cpl_valid;
  assign out_cpl_ready_o = cpl_in_ready && !abort_cpl_valid && !in_cpl_valid_i;

  assign cpl_in_valid = abort_cpl_valid || in_cpl_valid_i || out_cpl_valid_i;
  always_comb begin
    if (abort_cpl_valid) begin
      cpl_in_data = abort_cpl;
    end else if (in_cpl_valid_i) begin
      cpl_in_data = in_cpl_i;
    end else begin
      cpl_in_data = out_cpl_i;
    end
  end
  assign cpl_push = cpl_in_valid && cpl_in_ready;
  assign cpl_pop  = cmd_q[CmdCplPop] && cpl_out_valid;

  atd_fifo #(
      .Width(RecordWidth),
      .Depth(CplDepth)
  ) u_cpl_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (cpl_in_valid),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_in_data[StatusWidth-1:LockFieldsWidth]),
      .out_valid_o(cpl_out_valid),
      .out_ready_i(cpl_pop),
      .out_data_o (cpl_out_data),
      .count_o    (cpl_count)
  );

  assign prof_unlock_o = cpl_push && cpl_in_data.locked;
  assign prof_unlock_profile_o = cpl_in_data.profile;

  // tag maps
  // a reservation made in the same cycle as a release of that tag stands, because the release
  // then belongs to an earlier packet
  assign release_cmd_tag = wdata_q[TagWidth-1:0];

  always_comb begin
    unfinished_d = unfinished_q;
    if (push) begin
      unfinished_d[staged_q.tag] = 1'b1;
    end
    if (cpl_push) begin
      unfinished_d[cpl_in_data.tag] = 1'b0;
    end

    reserved_d = reserved_q;
    if (release_valid_i) begin
      reserved_d[release_tag_i] = 1'b0;
    end
    if (cmd_q[CmdTagRelease]) begin
      reserved_d[release_cmd_tag] = 1'b0;
    end
    if (reserve_valid_i) begin
      reserved_d[reserve_tag_i] = 1'b1;
    end
    if (abort_hit) begin
      reserved_d[abort_tag_o] = 1'b1;
    end
  end

  assign tag_blocked_d = unfinished_d[staged_q.tag] || reserved_d[staged_q.tag];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
      unfinished_q <= '0;
      reserved_q <= '0;
      tag_blocked_q <= 1'b0;
    end else begin
      staged_q <= staged_d;
      unfinished_q <= unfinished_d;
      reserved_q <= reserved_d;
      tag_blocked_q <= tag_blocked_d;
    end
  end

  // profile commands
  // locks and validation are read in the response cycle, so a lock released by a record in the
  // cycle before no longer refuses the write
  assign validate_profile = wdata_q[ProfileWidth-1:0];

  always_comb begin
    any_validating = 1'b0;
    for (int unsigned p = 0; p < NumProfiles; p++) begin
      any_validating |= prof_state_i[p] == ProfValidating;
    end
  end

  assign prof_busy = prof_locked_i[prof_profile_q] ||
                     prof_state_i[prof_profile_q] == ProfValidating;
  assign validate_blocked = prof_locked_i[validate_profile] || any_validating;

  assign prof_hdr_we_o = (cmd_q[CmdProfHdr0] || cmd_q[CmdProfHdr1]) && !prof_busy;
  assign prof_hdr_word_o = cmd_q[CmdProfHdr1];
  assign prof_entry_we_o = cmd_q[CmdProfData] && !prof_busy;
  assign prof_validate_o = cmd_q[CmdProfValidate] && !validate_blocked;
  assign prof_cmd_profile_o = cmd_q[CmdProfValidate] ? validate_profile : prof_profile_q;
  assign prof_cmd_index_o = prof_index_q;
  assign prof_cmd_data_o = wdata_q;

  always_comb begin
    prof_profile_d = prof_profile_q;
    prof_index_d   = prof_index_q;
    if (cmd_q[CmdProfAddr]) begin
      prof_profile_d = wdata_q[17:16];
      prof_index_d   = wdata_q[EntryWidth-1:0];
    end
    if (prof_entry_we_o) begin
      prof_index_d = prof_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prof_profile_q <= '0;
      prof_index_q   <= '0;
    end else begin
      prof_profile_q <= prof_profile_d;
      prof_index_q   <= prof_index_d;
    end
  end

  // interrupt causes and stray counter
  // a cause in the same cycle as its clearing write keeps the bit set, and a stray beat in the
  // same cycle as a write of STRAY_COUNT is not counted
  always_comb begin
    irq_enable_d = irq_enable_q;
    stray_irq_d = stray_irq_q;
    prof_done_irq_d = prof_done_irq_q;
    stray_count_d = stray_count_q;

    if (cmd_q[CmdIrqEnable]) begin
      irq_enable_d = wdata_q[NumIrqs-1:0];
    end
    if (cmd_q[CmdIrqStatus]) begin
      stray_irq_d = stray_irq_q && !wdata_q[IrqStray];
      prof_done_irq_d = prof_done_irq_q && !wdata_q[IrqProfDone];
    end
    if (stray_i) begin
      stray_irq_d = 1'b1;
    end
    if (prof_done_i) begin
      prof_done_irq_d = 1'b1;
    end

    if (cmd_q[CmdStrayCount]) begin
      stray_count_d = '0;
    end else if (stray_i && stray_count_q != '1) begin
      stray_count_d = stray_count_q + 1'b1;
    end
  end

  assign irq_status = {prof_done_irq_q, stray_irq_q, cpl_out_valid};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      stray_irq_q <= 1'b0;
      prof_done_irq_q <= 1'b0;
      stray_count_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_enable_q <= irq_enable_d;
      stray_irq_q <= stray_irq_d;
      prof_done_irq_q <= prof_done_irq_d;
      stray_count_q <= stray_count_d;
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // strobes and protection are ignored, and the lock fields of a stored record are not read
  logic unused;
  assign unused = ^{pstrb_i, pprot_i, cpl_head.profile, cpl_head.locked};

  // checks
  // checked from the clock after the first reset edge, when every flop holds its reset value
  `ATD_ASSERT(ReadyLowInReset, !rst_ni |=> !pready_o, clk_i, 1'b1)
  `ATD_ASSERT(IrqLowInReset, !rst_ni |=> !irq_o, clk_i, 1'b1)
  `ATD_ASSERT(ReadyOnlyInAccess, pready_o |-> access, clk_i, rst_ni)
  `ATD_ASSERT(ReadyOneCycle, pready_o |=> !pready_o, clk_i, rst_ni)
  `ATD_ASSERT(ApbHeldInWait, access && !pready_o |=> access && $stable(paddr_i) && $stable
                             (pwrite_i) && $stable(pwdata_i), clk_i, rst_ni)
  `ATD_ASSERT(OneCommand, $onehot0(cmd_q), clk_i, rst_ni)
  `ATD_ASSERT(JobsWithinQueue, 32'(desc_count) + 32'(abort_count) <= DescDepth, clk_i, rst_ni)
  `ATD_ASSERT(CplCountInRange, 32'(cpl_count) <= CplDepth, clk_i, rst_ni)
  `ATD_ASSERT(AbortRecordKept, abort_hit |-> abort_fifo_ready, clk_i, rst_ni)
  `ATD_ASSERT(PushAfterChecks, push |-> !check1_valid_q && !check2_valid_q, clk_i, rst_ni)
  `ATD_ASSERT(PushTagFree, push |-> !unfinished_q[staged_q.tag] && !reserved_q[staged_q.tag],
              clk_i, rst_ni)
  `ATD_ASSERT(InCplHeld, in_cpl_valid_i && !in_cpl_ready_o |=> in_cpl_valid_i && $stable(in_cpl_i),
              clk_i, rst_ni)
  `ATD_ASSERT(OutCplHeld, out_cpl_valid_i && !out_cpl_ready_o |=> out_cpl_valid_i && $stable
                          (out_cpl_i), clk_i, rst_ni)
  `ATD_ASSERT(CplTagUnfinished, cpl_push |-> unfinished_q[cpl_in_data.tag], clk_i, rst_ni)
  `ATD_ASSERT(JobsUnfinished, $countones(unfinished_q) >= 32'(desc_count) + 32'(abort_count),
              clk_i, rst_ni)
  `ATD_ASSERT(UnlockLocked, prof_unlock_o |-> prof_locked_i[prof_unlock_profile_o], clk_i, rst_ni)
  `ATD_ASSERT(LockValid, prof_lock_o |-> prof_state_i[prof_lock_profile_o] == ProfValid, clk_i,
              rst_ni)
  `ATD_ASSERT(NoWriteWhenLocked,
              prof_hdr_we_o || prof_entry_we_o |-> !prof_locked_i[prof_cmd_profile_o], clk_i,
              rst_ni)
  `ATD_ASSERT(
      NoWriteWhenValidating,
      prof_hdr_we_o || prof_entry_we_o |-> prof_state_i[prof_cmd_profile_o] != ProfValidating,
      clk_i, rst_ni)
  `ATD_ASSERT(OneValidation, prof_validate_o |-> !any_validating, clk_i, rst_ni)
  `ATD_ASSERT(AbortPulse, abort_valid_o |=> !abort_valid_o, clk_i, rst_ni)
  `ATD_COVER(CplQueueFull, cpl_in_valid && !cpl_in_ready, clk_i, rst_ni)
  `ATD_COVER(CplSourcesCollide, abort_cpl_valid && (in_cpl_valid_i || out_cpl_valid_i), clk_i,
             rst_ni)
  `ATD_COVER(AbortRecordWaits, abort_cpl_valid && !cpl_in_ready, clk_i, rst_ni)
  `ATD_COVER(PushRefusedFull, cmd_q[CmdPush] && desc_full, clk_i, rst_ni)
  `ATD_COVER(PushRefusedTag, cmd_q[CmdPush] && tag_blocked_q, clk_i, rst_ni)
  `ATD_COVER(ConfigError, check2_valid_q && check_failed, clk_i, rst_ni)

endmodule
