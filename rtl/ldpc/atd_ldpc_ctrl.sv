module atd_ldpc_ctrl
  import atd_ldpc_pkg::*;
#(
    parameter int unsigned Lanes = 96
) (
    input logic clk_i,
    input logic rst_ni,

    // loaded jobs and aborts
    input  logic         loaded_valid_i,
    output logic         loaded_ready_o,
    input  ldpc_loaded_t loaded_i,
    input  logic         abort_valid_i,
    input  tag_t         abort_tag_i,

    // app buffer ownership
    output logic    dec_start_o,
    output logic    dec_end_o,
    output logic    dec_free_o,
    output buffer_t dec_buffer_o,

    // profile entries
    output logic        fetch_re_o,
    output profile_t    fetch_profile_o,
    output entry_idx_t  fetch_index_o,
    input  prof_entry_t fetch_entry_i,

    // layer processor
    output lpu_cfg_t                        cfg_o,
    output logic                            issue_valid_o,
    output lpu_issue_t                      issue_o,
    output logic                            suppress_o,
    input  logic                            retire_valid_i,
    input  column_t                         retire_column_i,
    input  logic                            retire_changed_i,
    input  logic                            layer_write_i,
    input  logic                            check_valid_i,
    input  logic       [LaneCountWidth-1:0] check_fails_i,

    // decoded jobs
    output logic       done_valid_o,
    input  logic       done_ready_i,
    output ldpc_done_t done_o
);

  `include "atd_assert.svh"

  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);
  localparam int unsigned InflightWidth = $clog2(QFifoDepth + 1);
  localparam int unsigned PendingWidth = $clog2(FinalDepth + 1);

  typedef logic [InflightWidth-1:0] inflight_t;
  typedef logic [PendingWidth-1:0] pending_t;
  typedef logic [FailCountWidth-1:0] fail_count_t;
  typedef logic [CycleCountWidth-1:0] cycle_count_t;

  typedef enum logic [2:0] {
    StIdle,
    StStart,
    StRun,
    StDrain,
    StAbort,
    StEnd
  } state_e;

  // job
  state_e state_d, state_q;
  ldpc_loaded_t job_q;
  logic aborted_d, aborted_q;
  job_result_e result_d, result_q;
  logic accept;
  logic abort_in;
  logic abort_hit;
  entry_idx_t last_index;

  // entry prefetch
  logic fetch_active;
  logic read_pending_q;
  entry_idx_t read_index_q;
  logic prefetch_clear;
  logic prefetch_in_ready;
  logic head_valid;
  prof_entry_t head;
  logic [PrefetchCountWidth-1:0] prefetch_count;
  logic unused_reserved;

  // fetch stage
  entry_idx_t index_d, index_q;
  layer_t layer_d, layer_q;
  position_t position_d, position_q;
  logic head_first;
  logic head_final;
  logic retire_hit;
  logic hazard;
  logic inflight_room;
  logic pending_room;
  logic issue_window;
  logic first_iter;
  logic pass;
  logic pass_first;

  // scoreboard and run-out counts
  logic [MaxColumns-1:0] busy_d, busy_q;
  inflight_t inflight_d, inflight_q;
  pending_t pending_d, pending_q;
  layer_t layers_d, layers_q;
  layer_t checks_d, checks_q;
  logic run_out;

  // stop decision
  fail_count_t fail_sum_d, fail_sum_q;
  logic changed_d, changed_q;
  iter_t iterations_d, iterations_q;
  iter_t iter_next;
  fail_count_t failed_last_d, failed_last_q;
  logic converged_last_d, converged_last_q;
  logic converged_now;
  logic final_now;
  logic decide;

  // cycle count
  logic started_q;
  cycle_count_t cycles_q;

  // issue and done registers
  logic issue_valid_q;
  lpu_issue_t issue_q;
  logic done_load;
  logic done_valid_q;
  ldpc_done_t done_d, done_q;

  // job hand-over
  // an abort that meets a token in its hand-over cycle applies to the incoming job
  assign loaded_ready_o = state_q == StIdle;
  assign accept = loaded_valid_i && loaded_ready_o;
  assign abort_in = loaded_i.aborted || (abort_valid_i && abort_tag_i == loaded_i.job.desc.tag);

  assign last_index = entry_idx_t'(job_q.job.hdr.entries - 1'b1);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (accept) begin
          state_d = loaded_i.job.error != ErrNone ? StEnd : StStart;
        end
      end
      StStart: begin
        state_d = aborted_q || abort_hit ? StAbort : StRun;
      end
      StRun: begin
        if (abort_hit) begin
          state_d = StAbort;
        end else if (pass && head_final) begin
          state_d = StDrain;
        end
      end
      StDrain: begin
        if (decide && final_now) begin
          state_d = StEnd;
        end else if (abort_hit) begin
          state_d = StAbort;
        end else if (decide) begin
          state_d = StRun;
        end
      end
      StAbort: begin
        if (run_out) begin
          state_d = StEnd;
        end
      end
      StEnd: begin
        if (done_load) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  // aborts end decoding up to the stop decision of the last iteration
  assign abort_hit = abort_valid_i && abort_tag_i == job_q.job.desc.tag && !aborted_q &&
                     (state_q == StStart || state_q == StRun || state_q == StDrain) &&
                     !(decide && final_now);

  always_comb begin
    aborted_d = aborted_q;
    result_d  = result_q;
    if (accept) begin
      aborted_d = loaded_i.job.error == ErrNone && abort_in;
      result_d  = ResCapReached;
    end else if (abort_hit) begin
      aborted_d = 1'b1;
    end
    if (decide && final_now) begin
      result_d = job_q.job.desc.stop_en && converged_now ? ResConverged : ResCapReached;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      job_q     <= '0;
      aborted_q <= 1'b0;
      result_q  <= ResCapReached;
    end else begin
      state_q   <= state_d;
      aborted_q <= aborted_d;
      result_q  <= result_d;
      if (accept) begin
        job_q <= loaded_i;
      end
    end
  end

  assign dec_start_o = state_q == StStart;
  assign dec_buffer_o = job_q.buffer;
  assign dec_end_o = done_load && job_q.job.error == ErrNone;
  assign dec_free_o = dec_end_o && aborted_q;

  assign cfg_o.lift = job_q.job.hdr.lift;
  assign cfg_o.algorithm = job_q.job.desc.algorithm;
  assign cfg_o.scale = job_q.job.desc.scale;
  assign cfg_o.offset = job_q.job.desc.offset;

  // entry prefetch
  // reads run ahead of the fetch stage and wrap into the next iteration, so the first read
  // of an iteration never waits for the profile memory
  assign fetch_active = (state_q == StStart || state_q == StRun || state_q == StDrain) &&
                        !aborted_q;
  assign fetch_re_o = fetch_active && 32'(prefetch_count) + 32'(read_pending_q) < PrefetchDepth;
  assign fetch_profile_o = job_q.job.desc.profile;
  assign fetch_index_o = read_index_q;
  assign prefetch_clear = state_q == StIdle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_index_q   <= '0;
    end else begin
      read_pending_q <= fetch_re_o;
      if (accept) begin
        read_index_q <= '0;
      end else if (fetch_re_o) begin
        read_index_q <= read_index_q == last_index ? '0 : read_index_q + 1'b1;
      end
    end
  end

  atd_fifo #(
      .Width($bits(prof_entry_t)),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (prefetch_clear),
      .in_valid_i (read_pending_q),
      .in_ready_o (prefetch_in_ready),
      .in_data_i  (fetch_entry_i),
      .out_valid_o(head_valid),
      .out_ready_i(pass),
      .out_data_o (head),
      .count_o    (prefetch_count)
  );

  assign unused_reserved = head.reserved;

  // fetch stage
  assign head_first = position_q == '0;
  assign head_final = index_q == last_index;

  // a retire in this cycle frees its column for a read in the next
  assign retire_hit = retire_valid_i && retire_column_i == head.column;
  assign hazard = busy_q[head.column] && !retire_hit;
  assign inflight_room = inflight_q < inflight_t'(QFifoDepth) || retire_valid_i;
  assign pending_room = pending_q < pending_t'(FinalDepth) || layer_write_i;

  // the first entry of the next iteration goes in the cycle of the stop decision
  assign issue_window = state_q == StRun || (decide && !final_now);
  assign pass = issue_window && head_valid && !hazard && inflight_room &&
                (!head_first || pending_room) && !abort_hit;
  assign pass_first = pass && head_first;
  assign first_iter = state_q == StRun && iterations_q == '0;

  // scoreboard waits, counted by the throughput test and otherwise unloaded
  // verilator lint_off UNUSEDSIGNAL
  logic hazard_wait;
  // verilator lint_on UNUSEDSIGNAL
  assign hazard_wait = issue_window && head_valid && hazard && !abort_hit;

  always_comb begin
    index_d = index_q;
    layer_d = layer_q;
    position_d = position_q;
    if (accept) begin
      index_d = '0;
      layer_d = '0;
      position_d = '0;
    end else if (pass) begin
      index_d = head_final ? '0 : index_q + 1'b1;
      if (head.last) begin
        layer_d = head_final ? '0 : layer_q + 1'b1;
        position_d = '0;
      end else begin
        position_d = position_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      layer_q <= '0;
      position_q <= '0;
      issue_valid_q <= 1'b0;
      issue_q <= '0;
    end else begin
      index_q <= index_d;
      layer_q <= layer_d;
      position_q <= position_d;
      issue_valid_q <= pass;
      if (pass) begin
        issue_q.column <= head.column;
        issue_q.shift <= head.shift;
        issue_q.entry <= index_q;
        issue_q.layer <= layer_q;
        issue_q.position <= position_q;
        issue_q.first <= head_first;
        issue_q.last <= head.last;
        issue_q.first_iter <= first_iter;
      end
    end
  end

  assign issue_valid_o = issue_valid_q;
  assign issue_o = issue_q;
  assign suppress_o = aborted_q && state_q != StIdle;

  // scoreboard
  // the bit is set by the pass that tests it, so the next entry already sees it
  always_comb begin
    busy_d = busy_q;
    if (retire_valid_i) begin
      busy_d[retire_column_i] = 1'b0;
    end
    if (pass) begin
      busy_d[head.column] = 1'b1;
    end
  end

  // run-out counts
  // the pass comes late in the cycle, so it selects between sums formed without it
  always_comb begin
    inflight_d = inflight_q - inflight_t'(retire_valid_i);
    pending_d  = pending_q - pending_t'(layer_write_i);
    layers_d   = decide ? '0 : layers_q;
    checks_d   = (decide ? '0 : checks_q) + layer_t'(check_valid_i);
    if (pass) begin
      inflight_d = inflight_q + 1'b1 - inflight_t'(retire_valid_i);
    end
    if (pass_first) begin
      pending_d = pending_q + 1'b1 - pending_t'(layer_write_i);
      layers_d  = decide ? layer_t'(1) : layers_q + 1'b1;
    end
    if (accept) begin
      layers_d = '0;
      checks_d = '0;
    end
  end

  assign run_out = inflight_q == '0 && pending_q == '0 && checks_q == layers_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      inflight_q <= '0;
      pending_q <= '0;
      layers_q <= '0;
      checks_q <= '0;
    end else begin
      busy_q <= busy_d;
      inflight_q <= inflight_d;
      pending_q <= pending_d;
      layers_q <= layers_d;
      checks_q <= checks_d;
    end
  end

  // stop decision
  // every entry of the iteration has retired and every layer has reported its checks
  assign decide = state_q == StDrain && run_out;
  assign converged_now = fail_sum_q == '0 && !changed_q;
  assign iter_next = iterations_q + 1'b1;
  assign final_now = (job_q.job.desc.stop_en && converged_now) ||
                     iter_next == job_q.job.desc.iter_cap;

  // no check or retire can arrive in the cycle of the decision, so its clear follows the sum
  always_comb begin
    fail_sum_d = fail_sum_q;
    changed_d = changed_q;
    iterations_d = iterations_q;
    failed_last_d = failed_last_q;
    converged_last_d = converged_last_q;
    if (check_valid_i) begin
      fail_sum_d = fail_sum_q + fail_count_t'(check_fails_i);
    end
    if (retire_valid_i && retire_changed_i) begin
      changed_d = 1'b1;
    end
    if (decide) begin
      fail_sum_d = '0;
      changed_d = 1'b0;
      iterations_d = iter_next;
      failed_last_d = fail_sum_q;
      converged_last_d = converged_now;
    end
    if (accept) begin
      fail_sum_d = '0;
      changed_d = 1'b0;
      iterations_d = '0;
      failed_last_d = '0;
      converged_last_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_sum_q <= '0;
      changed_q <= 1'b0;
      iterations_q <= '0;
      failed_last_q <= '0;
      converged_last_q <= 1'b0;
    end else begin
      fail_sum_q <= fail_sum_d;
      changed_q <= changed_d;
      iterations_q <= iterations_d;
      failed_last_q <= failed_last_d;
      converged_last_q <= converged_last_d;
    end
  end

  // cycle count, from the first read to the end of decoding or of the abort run-out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      cycles_q  <= '0;
    end else if (accept) begin
      started_q <= 1'b0;
      cycles_q  <= '0;
    end else begin
      if (pass) begin
        started_q <= 1'b1;
      end
      if (started_q && (state_q == StRun || state_q == StDrain || state_q == StAbort) &&
          cycles_q != '1) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  // done token
  assign done_load = state_q == StEnd && (!done_valid_q || done_ready_i);

  always_comb begin
    done_d = '0;
    done_d.loaded = job_q;
    done_d.loaded.aborted = aborted_q;
    unique case (job_q.job.error)
      ErrConfig:  done_d.result = ResConfigError;
      ErrProfile: done_d.result = ResProfileError;
      default: begin
        done_d.result = aborted_q ? ResAborted : result_q;
        done_d.iterations = iterations_q;
        done_d.converged = converged_last_q && !aborted_q;
        done_d.failed_checks = failed_last_q;
        done_d.cycles = cycles_q;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
    end else begin
      if (done_load) begin
        done_valid_q <= 1'b1;
        done_q <= done_d;
      end else if (done_ready_i) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;

  // checks
  `ATD_ASSERT(NoIssueWhileSuppressed, issue_valid_o |-> !suppress_o, clk_i, rst_ni)
  `ATD_ASSERT(InflightBound, 32'(inflight_q) <= QFifoDepth, clk_i, rst_ni)
  `ATD_ASSERT(PendingBound, 32'(pending_q) <= FinalDepth, clk_i, rst_ni)
  `ATD_ASSERT(NoRetireUnderflow, retire_valid_i |-> inflight_q != '0, clk_i, rst_ni)
  `ATD_ASSERT(NoLayerWriteUnderflow, layer_write_i |-> pending_q != '0, clk_i, rst_ni)
  `ATD_ASSERT(ChecksOfStartedLayers, check_valid_i |-> checks_q < layers_q, clk_i, rst_ni)
  `ATD_ASSERT(QuietDecision, decide |-> !check_valid_i && !retire_valid_i, clk_i, rst_ni)
  `ATD_ASSERT(CheckFailsInRange, check_valid_i |-> 32'(check_fails_i) <= Lanes, clk_i, rst_ni)
  `ATD_ASSERT(NoIssueAfterAbort, abort_hit |=> !issue_valid_o, clk_i, rst_ni)
  `ATD_ASSERT(RetiredBeforeEnd, dec_end_o |-> run_out && !issue_valid_o, clk_i, rst_ni)
  `ATD_ASSERT(PrefetchRoom, read_pending_q |-> prefetch_in_ready || prefetch_clear, clk_i, rst_ni)
  `ATD_ASSERT(ColumnInRange, head_valid && issue_window |-> 32'(head.column) < MaxColumns, clk_i,
              rst_ni)
  `ATD_ASSERT(CfgStable, state_q inside {StRun, StDrain, StAbort} |=> $stable(cfg_o), clk_i, rst_ni)
  `ATD_ASSERT(DoneHeld, done_valid_o && !done_ready_i |=> done_valid_o && $stable(done_o), clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // columns read and not yet written, kept apart from the scoreboard
  logic [MaxColumns-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      if (retire_valid_i) begin
        outstanding_q[retire_column_i] <= 1'b0;
      end
      if (issue_valid_o) begin
        outstanding_q[issue_o.column] <= 1'b1;
      end
    end
  end

  `ATD_ASSERT(NoIssueOfBusyColumn, issue_valid_o |-> !outstanding_q[issue_o.column], clk_i, rst_ni)
  `ATD_ASSERT(RetireOfOutstanding, retire_valid_i |-> outstanding_q[retire_column_i], clk_i, rst_ni)
  `ATD_ASSERT(NoReadAtWrite, issue_valid_o && retire_valid_i |-> issue_o.column != retire_column_i,
              clk_i, rst_ni)
  `ATD_ASSERT(NothingOutstandingAtEnd, dec_end_o |-> outstanding_q == '0, clk_i, rst_ni)

  // entries in table order, each once between two stop decisions
  entry_idx_t expected_entry_q;
  logic [EntryCountWidth-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_entry_q <= '0;
      issued_q <= '0;
    end else if (accept) begin
      expected_entry_q <= '0;
      issued_q <= '0;
    end else begin
      if (issue_valid_o) begin
        expected_entry_q <= issue_o.entry == last_index ? '0 : issue_o.entry + 1'b1;
      end
      if (decide) begin
        issued_q <= '0;
      end else if (issue_valid_o) begin
        issued_q <= issued_q + 1'b1;
      end
    end
  end

  `ATD_ASSERT(IssueInTableOrder, issue_valid_o |-> issue_o.entry == expected_entry_q, clk_i, rst_ni)
  `ATD_ASSERT(WholeIterationIssued, decide |-> issued_q == job_q.job.hdr.entries, clk_i, rst_ni)
`endif

  `ATD_COVER(HazardWait, state_q == StRun && head_valid && hazard && !abort_hit, clk_i, rst_ni)
  `ATD_COVER(QFifoFullWait, issue_window && head_valid && !hazard && !inflight_room, clk_i, rst_ni)
  `ATD_COVER(FinalQueueWait,
             issue_window && head_valid && head_first && !hazard && inflight_room && !pending_room,
             clk_i, rst_ni)
  `ATD_COVER(IterationDrain, state_q == StDrain && !run_out, clk_i, rst_ni)
  `ATD_COVER(NextIterationAtDecision, decide && !final_now && pass, clk_i, rst_ni)
  `ATD_COVER(EarlyStop, decide && final_now && iter_next != job_q.job.desc.iter_cap, clk_i, rst_ni)
  `ATD_COVER(AbortAtHandover, accept && abort_in && loaded_i.job.error == ErrNone, clk_i, rst_ni)
  `ATD_COVER(AbortAtStart, state_q == StStart && abort_hit, clk_i, rst_ni)
  `ATD_COVER(AbortWhileRunning, state_q == StRun && abort_hit, clk_i, rst_ni)
  `ATD_COVER(AbortWhileDraining, state_q == StDrain && abort_hit, clk_i, rst_ni)
  `ATD_COVER(AbortAtDecision, abort_hit && decide, clk_i, rst_ni)
  `ATD_COVER(AbortAtFinalDecision,
             abort_valid_i && abort_tag_i == job_q.job.desc.tag && decide && final_now, clk_i,
             rst_ni)
  `ATD_COVER(AbortRunOut, state_q == StAbort && !run_out, clk_i, rst_ni)
  `ATD_COVER(DoneWaits, state_q == StEnd && !done_load, clk_i, rst_ni)

endmodule
