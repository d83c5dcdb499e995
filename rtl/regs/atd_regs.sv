module atd_regs
  import atd_pkg::*;
#(
    parameter int unsigned NumEngines  = 8,
    parameter int unsigned WindowLen   = 32,
    parameter int unsigned LlrWidth    = 8,
    // the build limit shadows the package limit of the same name on purpose
    // verilator lint_off VARHIDDEN
    parameter int unsigned MaxBlockLen = 16384
    // verilator lint_on VARHIDDEN
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic        [ApbAddrWidth-1:0] paddr_i,
    input  logic                           psel_i,
    input  logic                           penable_i,
    input  logic                           pwrite_i,
    input  logic        [ApbDataWidth-1:0] pwdata_i,
    input  logic        [             3:0] pstrb_i,
    input  logic        [             2:0] pprot_i,
    output logic        [ApbDataWidth-1:0] prdata_o,
    output logic                           pready_o,
    output logic                           pslverr_o,
    output logic                           job_valid_o,
    input  logic                           job_ready_i,
    output job_desc_t                      job_o,
    input  logic                           cpl_valid_i,
    output logic                           cpl_ready_o,
    input  job_status_t                    cpl_i,
    input  logic                           cpl_table_sel_i,
    input  logic                           abort_cpl_valid_i,
    output logic                           abort_cpl_ready_o,
    input  job_status_t                    abort_cpl_i,
    input  logic                           abort_cpl_table_sel_i,
    output logic                           abort_valid_o,
    output tag_t                           abort_tag_o,
    output logic                           tbl_req_valid_o,
    input  logic                           tbl_req_ready_i,
    output tbl_req_t                       tbl_req_o,
    input  tbl_status_t                    tbl_status_i,
    input  block_len_t                     tbl_len_i            [2],
    input  logic                           tbl_done_i,
    input  logic                           stray_i,
    input  logic                           stray_tlast_i,
    input  tag_t                           stray_tid_i,
    input  logic                           tag_reserve_i,
    input  tag_t                           tag_reserve_tag_i,
    input  tag_t                           query_tag_i,
    output logic                           query_queued_o,
    output logic        [             1:0] tbl_locked_o,
    output logic                           irq_o
);

  `include "atd_assert.svh"

  localparam int unsigned NumTags = 2 ** TagWidth;
  localparam int unsigned LockWidth = $clog2(NumTags + 1);
  localparam int unsigned DescCountWidth = $clog2(DescQueueDepth + 1);
  localparam int unsigned CplCountWidth = $clog2(CplQueueDepth + 1);
  localparam int unsigned StatusWidth = $bits(job_status_t);
  localparam block_len_t MaxLen = block_len_t'(MaxBlockLen);
  localparam block_len_t MinLen = block_len_t'(MinBlockLen);
  localparam logic [ApbDataWidth-1:0] ConfigValue = {
    12'd0, 5'($clog2(MaxBlockLen)), 4'(LlrWidth), 7'(WindowLen), 4'(NumEngines)
  };

  // apb transfer
  logic access;
  logic exec;
  logic exec_write;
  logic resp_d, resp_q;
  logic slverr_d, slverr_q;
  logic [ApbDataWidth-1:0] rdata_d, rdata_q;

  // staged descriptor and push
  job_desc_t staged_d, staged_q;
  logic push_cmd;
  logic push_ok;
  logic push;

  // abort broadcast
  logic abort_d, abort_q;
  tag_t abort_tag_d, abort_tag_q;
  logic abort_hit;

  // tag maps and table locks
  logic [NumTags-1:0] unfinished_d, unfinished_q;
  logic [NumTags-1:0] reserved_d, reserved_q;
  logic [LockWidth-1:0] lock_count_d[2];
  logic [LockWidth-1:0] lock_count_q[2];

  // table load
  logic tbl_open_cmd;
  logic tbl_data_cmd;
  logic tbl_open_ok;
  logic tbl_data_ok;
  logic tbl_issue;
  logic tbl_req_valid_d, tbl_req_valid_q;
  tbl_req_t tbl_req_d, tbl_req_q;
  logic load_active_d, load_active_q;
  block_len_t load_left_d, load_left_q;
  tbl_open_word_t open_word;
  logic open_table;
  block_len_t open_len;

  // queues
  logic [DescCountWidth-1:0] queued_count;
  logic desc_ready;
  logic retire_valid;
  logic retire_ready;
  tag_t retire_tag;
  logic retire_table_sel;
  job_status_t retire_record;
  logic cpl_in_valid;
  logic cpl_in_ready;
  job_status_t cpl_in_data;
  logic cpl_in_table_sel;
  logic abort_turn_d, abort_turn_q;
  logic cpl_push;
  logic cpl_out_valid;
  logic cpl_pop;
  job_status_t cpl_out_data;
  job_status_t cpl_head;
  logic [CplCountWidth-1:0] cpl_count;
  logic cpl_pop_cmd;

  // interrupt and counters
  logic [NumIrqCauses-1:0] irq_enable_d, irq_enable_q;
  logic stray_irq_d, stray_irq_q;
  logic tbl_done_irq_d, tbl_done_irq_q;
  logic [NumIrqCauses-1:0] irq_status;
  logic [ApbDataWidth-1:0] stray_count_d, stray_count_q;
  logic [ApbDataWidth-1:0] status_value;
  logic [ApbDataWidth-1:0] tbl_status_value;

  // apb control
  // every transfer takes one wait state: the command runs in the first access cycle and the
  // response is registered, so no decode path reaches the bus outputs
  assign access = psel_i && penable_i;
  assign exec = access && !resp_q && !tbl_req_valid_q;
  assign exec_write = exec && pwrite_i;

  assign push_cmd = exec_write && paddr_i == RegPush;
  assign cpl_pop_cmd = exec_write && paddr_i == RegCplPop;
  assign tbl_open_cmd = exec_write && paddr_i == RegTblOpen;
  assign tbl_data_cmd = exec_write && paddr_i == RegTblData;

  // refusals
  assign push_ok = desc_ready && !unfinished_q[staged_q.word1.tag] &&
                   !reserved_q[staged_q.word1.tag];
  assign push = push_cmd && push_ok;

  assign open_word = tbl_open_word_t'(pwdata_i);
  assign open_table = open_word.table_sel;
  assign open_len = open_word.length;
  assign tbl_open_ok = !tbl_locked_o[open_table] && open_len >= MinLen && open_len <= MaxLen;
  assign tbl_data_ok = load_active_q;
  assign tbl_issue = (tbl_open_cmd && tbl_open_ok) || (tbl_data_cmd && tbl_data_ok);

  assign cpl_pop = cpl_pop_cmd && cpl_out_valid;

  // register reads and response
  assign irq_status = {tbl_done_irq_q, stray_irq_q, cpl_out_valid};
  assign cpl_head = cpl_out_valid ? cpl_out_data : '0;
  assign status_value = {21'd0, |unfinished_q, 5'(cpl_count), 5'(queued_count)};
  assign tbl_status_value = {
    24'd0, tbl_status_i.error, tbl_locked_o, tbl_status_i.loading, tbl_status_i.valid
  };

  always_comb begin
    rdata_d  = '0;
    slverr_d = 1'b0;
    unique case (paddr_i)
      RegId: rdata_d = IdValue;
      RegVersion: rdata_d = VersionValue;
      RegConfig: rdata_d = ConfigValue;
      RegStatus: rdata_d = status_value;
      RegIrqStatus: rdata_d = ApbDataWidth'(irq_status);
      RegIrqEnable: rdata_d = ApbDataWidth'(irq_enable_q);
      RegAbort, RegTagRelease: ;
      RegStrayCount: rdata_d = stray_count_q;
      RegDesc0: rdata_d = staged_q.word0;
      RegDesc1: rdata_d = staged_q.word1;
      RegDesc2: rdata_d = staged_q.punct_mask[31:0];
      RegDesc3: rdata_d = ApbDataWidth'(staged_q.punct_mask[PunctMaskWidth-1:32]);
      RegDesc4: rdata_d = staged_q.crc_poly;
      RegDesc5: rdata_d = staged_q.crc_init;
      RegPush: slverr_d = pwrite_i && !push_ok;
      RegCpl0: rdata_d = cpl_head.word0;
      RegCpl1: rdata_d = cpl_head.word1;
      RegCplPop: slverr_d = pwrite_i && !cpl_out_valid;
      RegTblOpen: slverr_d = pwrite_i && !tbl_open_ok;
      RegTblData: slverr_d = pwrite_i && !tbl_data_ok;
      RegTblStatus: rdata_d = tbl_status_value;
      RegTblLen0: rdata_d = ApbDataWidth'(tbl_len_i[0]);
      RegTblLen1: rdata_d = ApbDataWidth'(tbl_len_i[1]);
      default: slverr_d = 1'b1;
    endcase
    if (pwrite_i) begin
      rdata_d = '0;
    end
  end

  // an accepted table command completes only when the interleaver unit has taken it
  assign resp_d = (exec && !tbl_issue) || (tbl_req_valid_q && tbl_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_q   <= 1'b0;
      slverr_q <= 1'b0;
      rdata_q  <= '0;
    end else begin
      resp_q <= resp_d;
      if (exec) begin
        slverr_q <= slverr_d;
        rdata_q  <= rdata_d;
      end
    end
  end

  assign pready_o  = resp_q;
  assign pslverr_o = resp_q && slverr_q;
  assign prdata_o  = rdata_q;

  // staging registers, reserved bits read as 0
  always_comb begin
    staged_d = staged_q;
    if (exec_write) begin
      unique case (paddr_i)
        RegDesc0: staged_d.word0 = desc_word0_t'(pwdata_i);
        RegDesc1: begin
          staged_d.word1 = desc_word1_t'(pwdata_i);
          staged_d.word1.reserved = '0;
        end
        RegDesc2: staged_d.punct_mask[31:0] = pwdata_i;
        RegDesc3: staged_d.punct_mask[PunctMaskWidth-1:32] = pwdata_i[PunctMaskWidth-33:0];
        RegDesc4: staged_d.crc_poly = pwdata_i;
        RegDesc5: staged_d.crc_init = pwdata_i;
        default:  ;
      endcase
    end
  end

  // abort command, applied to the queue and broadcast one cycle after the write
  assign abort_d = exec_write && paddr_i == RegAbort;
  assign abort_tag_d = abort_d ? pwdata_i[TagWidth-1:0] : abort_tag_q;
  assign abort_valid_o = abort_q;
  assign abort_tag_o = abort_tag_q;

  // interleaver table commands
  always_comb begin
    tbl_req_valid_d = tbl_req_valid_q;
    tbl_req_d = tbl_req_q;
    load_active_d = load_active_q;
    load_left_d = load_left_q;

    if (tbl_req_valid_q && tbl_req_ready_i) begin
      tbl_req_valid_d = 1'b0;
    end

    // opening a table abandons any other open load
    if (tbl_open_cmd && tbl_open_ok) begin
      tbl_req_valid_d = 1'b1;
      tbl_req_d.op = TblOpOpen;
      tbl_req_d.data = pwdata_i;
      load_active_d = 1'b1;
      load_left_d = (open_len + 1'b1) >> 1;
    end

    // the load closes with its last data word, so a further word is refused at once
    if (tbl_data_cmd && tbl_data_ok) begin
      tbl_req_valid_d = 1'b1;
      tbl_req_d.op = TblOpData;
      tbl_req_d.data = pwdata_i;
      load_left_d = load_left_q - 1'b1;
      load_active_d = load_left_q != block_len_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
      abort_q <= 1'b0;
      abort_tag_q <= '0;
      tbl_req_valid_q <= 1'b0;
      tbl_req_q <= '0;
      load_active_q <= 1'b0;
      load_left_q <= '0;
    end else begin
      staged_q <= staged_d;
      abort_q <= abort_d;
      abort_tag_q <= abort_tag_d;
      tbl_req_valid_q <= tbl_req_valid_d;
      tbl_req_q <= tbl_req_d;
      load_active_q <= load_active_d;
      load_left_q <= load_left_d;
    end
  end

  assign tbl_req_valid_o = tbl_req_valid_q;
  assign tbl_req_o = tbl_req_q;

  // descriptor queue
  atd_desc_queue #(
      .Depth(DescQueueDepth)
  ) u_desc_queue (
      .clk_i,
      .rst_ni,
      .push_valid_i(push),
      .push_ready_o(desc_ready),
      .push_desc_i(staged_q),
      .job_valid_o,
      .job_ready_i,
      .job_o,
      .abort_valid_i(abort_q),
      .abort_tag_i(abort_tag_q),
      .abort_hit_o(abort_hit),
      .retire_valid_o(retire_valid),
      .retire_ready_i(retire_ready),
      .retire_tag_o(retire_tag),
      .retire_table_sel_o(retire_table_sel),
      .query_tag_i,
      .query_queued_o,
      .live_count_o(queued_count)
  );

  // completion sources: queued aborts first, then whichever of the input stage's aborts and the
  // iteration controller holds the turn
  always_comb begin
    retire_record = '0;
    retire_record.word0.tag = retire_tag;
    retire_record.word0.result = ResAborted;
  end

  // The turn is registered so that neither ready depends on the other source's valid. A waiting
  // abort record takes the turn in the next cycle, and hands it back once it is accepted.
  assign abort_turn_d = abort_cpl_valid_i && !(abort_turn_q && cpl_in_ready && !retire_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_turn_q <= 1'b0;
    end else begin
      abort_turn_q <= abort_turn_d;
    end
  end

  assign retire_ready = cpl_in_ready;
  assign abort_cpl_ready_o = cpl_in_ready && !retire_valid && abort_turn_q;
  assign cpl_ready_o = cpl_in_ready && !retire_valid && !abort_turn_q;

  assign cpl_in_valid = retire_valid || (abort_turn_q ? abort_cpl_valid_i : cpl_valid_i);
  always_comb begin
    if (retire_valid) begin
      cpl_in_data = retire_record;
      cpl_in_table_sel = retire_table_sel;
    end else if (abort_turn_q) begin
      cpl_in_data = abort_cpl_i;
      cpl_in_table_sel = abort_cpl_table_sel_i;
    end else begin
      cpl_in_data = cpl_i;
      cpl_in_table_sel = cpl_table_sel_i;
    end
  end
  assign cpl_push = cpl_in_valid && cpl_in_ready;

  atd_fifo #(
      .Width(StatusWidth),
      .Depth(CplQueueDepth)
  ) u_cpl_queue (
      .clk_i,
      .rst_ni,
      .clear_i(1'b0),
      .in_valid_i(cpl_in_valid),
      .in_ready_o(cpl_in_ready),
      .in_data_i(cpl_in_data),
      .out_valid_o(cpl_out_valid),
      .out_ready_i(cpl_pop),
      .out_data_o(cpl_out_data),
      .count_o(cpl_count)
  );

  // tag maps
  // a tag stays unfinished until its record is in the completion queue, and a release on
  // the same cycle as a new reservation wins
  always_comb begin
    unfinished_d = unfinished_q;
    if (push) begin
      unfinished_d[staged_q.word1.tag] = 1'b1;
    end
    if (cpl_push) begin
      unfinished_d[cpl_in_data.word0.tag] = 1'b0;
    end

    reserved_d = reserved_q;
    if (tag_reserve_i) begin
      reserved_d[tag_reserve_tag_i] = 1'b1;
    end
    if (abort_hit) begin
      reserved_d[abort_tag_q] = 1'b1;
    end
    if (stray_i && stray_tlast_i) begin
      reserved_d[stray_tid_i] = 1'b0;
    end
    if (exec_write && paddr_i == RegTagRelease) begin
      reserved_d[pwdata_i[TagWidth-1:0]] = 1'b0;
    end
  end

  // table locks, one count per table of the jobs that name it and are not yet complete
  always_comb begin
    for (int unsigned t = 0; t < 2; t++) begin
      lock_count_d[t] = lock_count_q[t];
      if (push && staged_q.word0.table_sel == t[0]) begin
        lock_count_d[t] = lock_count_d[t] + 1'b1;
      end
      if (cpl_push && cpl_in_table_sel == t[0]) begin
        lock_count_d[t] = lock_count_d[t] - 1'b1;
      end
      tbl_locked_o[t] = lock_count_q[t] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unfinished_q <= '0;
      reserved_q <= '0;
      lock_count_q[0] <= '0;
      lock_count_q[1] <= '0;
    end else begin
      unfinished_q <= unfinished_d;
      reserved_q <= reserved_d;
      lock_count_q[0] <= lock_count_d[0];
      lock_count_q[1] <= lock_count_d[1];
    end
  end

  // interrupt causes and stray counter
  // a cause on the same cycle as its clearing write keeps the bit set, and a stray beat on the
  // same cycle as a write of STRAY_COUNT is not counted
  always_comb begin
    irq_enable_d = irq_enable_q;
    stray_irq_d = stray_irq_q;
    tbl_done_irq_d = tbl_done_irq_q;
    stray_count_d = stray_count_q;

    if (exec_write && paddr_i == RegIrqEnable) begin
      irq_enable_d = pwdata_i[NumIrqCauses-1:0];
    end
    if (exec_write && paddr_i == RegIrqStatus) begin
      stray_irq_d = stray_irq_q && !pwdata_i[IrqStray];
      tbl_done_irq_d = tbl_done_irq_q && !pwdata_i[IrqTblDone];
    end
    if (stray_i) begin
      stray_irq_d = 1'b1;
    end
    if (tbl_done_i) begin
      tbl_done_irq_d = 1'b1;
    end

    if (exec_write && paddr_i == RegStrayCount) begin
      stray_count_d = '0;
    end else if (stray_i && stray_count_q != '1) begin
      stray_count_d = stray_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      stray_irq_q <= 1'b0;
      tbl_done_irq_q <= 1'b0;
      stray_count_q <= '0;
    end else begin
      irq_enable_q <= irq_enable_d;
      stray_irq_q <= stray_irq_d;
      tbl_done_irq_q <= tbl_done_irq_d;
      stray_count_q <= stray_count_d;
    end
  end

  // interrupt output
  // irq_o leaves from a flop because it is often synchronized to another clock, where a glitch
  // of the count and enable logic would be taken for an edge
  logic irq_d, irq_q;

  assign irq_d = |(irq_status & irq_enable_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_d;
    end
  end

  assign irq_o = irq_q;

  // apb strobes, protection and the reserved bits of TBL_OPEN are ignored, and the interleaver
  // unit reports no locks
  logic unused;
  assign unused = ^{
    pstrb_i, pprot_i, tbl_status_i.locked, open_word.reserved_high, open_word.reserved_low
  };

  // checks
  // checked from the clock after the first reset edge, when every flop holds its reset value
  `ATD_ASSERT(ReadyLowInReset, !rst_ni |=> !pready_o, clk_i, 1'b1)
  `ATD_ASSERT(IrqLowInReset, !rst_ni |=> !irq_o, clk_i, 1'b1)
  `ATD_ASSERT(IrqFromCauses, irq_o == $past(irq_d), clk_i, rst_ni)
  `ATD_ASSERT(ReadyOnlyInAccess, pready_o |-> access, clk_i, rst_ni)
  `ATD_ASSERT(ApbHeldInWait, access && !pready_o |=> access && $stable(paddr_i) && $stable
                             (pwrite_i) && $stable(pwdata_i), clk_i, rst_ni)
  `ATD_ASSERT(QueuedCountInRange, 32'(queued_count) <= DescQueueDepth, clk_i, rst_ni)
  `ATD_ASSERT(CplCountInRange, 32'(cpl_count) <= CplQueueDepth, clk_i, rst_ni)
  `ATD_ASSERT(PushOnlyWhenRoom, push |-> desc_ready, clk_i, rst_ni)
  `ATD_ASSERT(CplPushOnlyWhenRoom, cpl_push |-> cpl_in_ready, clk_i, rst_ni)
  `ATD_ASSERT(CplHeld, cpl_valid_i && !cpl_ready_o |=> cpl_valid_i && $stable(cpl_i), clk_i, rst_ni)
  `ATD_ASSERT(AbortCplHeld, abort_cpl_valid_i && !abort_cpl_ready_o |=> abort_cpl_valid_i && $stable
                            (abort_cpl_i), clk_i, rst_ni)
  `ATD_ASSERT(CplTagUnfinished, cpl_push |-> unfinished_q[cpl_in_data.word0.tag], clk_i, rst_ni)
  `ATD_ASSERT(LockNoUnderflow0, cpl_push && !cpl_in_table_sel |-> lock_count_q[0] != '0, clk_i,
              rst_ni)
  `ATD_ASSERT(LockNoUnderflow1, cpl_push && cpl_in_table_sel |-> lock_count_q[1] != '0, clk_i,
              rst_ni)
  `ATD_ASSERT(TblReqHeld, tbl_req_valid_o && !tbl_req_ready_i |=> tbl_req_valid_o && $stable
                          (tbl_req_o), clk_i, rst_ni)
  `ATD_ASSERT(AbortPulse, abort_valid_o |=> !abort_valid_o, clk_i, rst_ni)
  `ATD_ASSERT(LoadLeftInRange, load_active_q |-> load_left_q != '0, clk_i, rst_ni)
  `ATD_COVER(CplQueueFull, cpl_in_valid && !cpl_in_ready, clk_i, rst_ni)
  `ATD_COVER(CplSourcesCollide, retire_valid && (abort_cpl_valid_i || cpl_valid_i), clk_i, rst_ni)
  `ATD_COVER(TableLoadAbandoned, tbl_open_cmd && tbl_open_ok && load_active_q, clk_i, rst_ni)

endmodule
