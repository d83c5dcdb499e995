module atd_iter_ctrl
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

    // loaded jobs
    input  logic        loaded_valid_i,
    output logic        loaded_ready_o,
    input  job_loaded_t loaded_i,
    output logic        chan_release_o,
    output logic        chan_release_buf_o,

    input logic abort_valid_i,
    input tag_t abort_tag_i,

    // engines and network
    output logic                        half_start_o,
    output half_cfg_t                   half_cfg_o,
    output logic                        half_abort_o,
    input  logic       [NumEngines-1:0] eng_done_i,
    input  logic       [NumEngines-1:0] eng_mismatch_i,
    input  logic       [NumEngines-1:0] eng_zero_app_i,
    input  block_len_t                  commit_count_i,
    input  logic                        xmem_idle_i,

    // output stage
    output logic                       out_req_valid_o,
    input  logic                       out_req_ready_i,
    output out_req_t                   out_req_o,
    input  logic       [          1:0] out_buf_busy_i,
    output logic                       crc_rd_en_o,
    output logic                       crc_rd_buf_o,
    output block_len_t                 crc_rd_unit_o,
    input  logic       [UnitSteps-1:0] crc_rd_hard_i,

    // status records
    output logic        cpl_valid_o,
    input  logic        cpl_ready_i,
    output job_status_t cpl_o,
    output logic        cpl_table_sel_o
);

  `include "atd_assert.svh"

  localparam int unsigned P = NumEngines;
  localparam int unsigned ArmCycles = 3;
  localparam int unsigned ArmWidth = $clog2(ArmCycles + 1);

  typedef enum logic [2:0] {
    StIdle,
    StStart,
    StRun,
    StDrain,
    StFinish
  } head_state_e;

  typedef struct packed {
    tag_t tag;
    logic table_sel;
    logic chan_buf;
    logic terminated;
    algorithm_e algorithm;
    logic [ScaleWidth-1:0] ext_scale;
    logic [PolyWidth-1:0] g0;
    logic [PolyWidth-1:0] g1;
    logic [CapWidth-1:0] iter_cap;
    logic soft_en;
    logic stab_en;
    logic crc_en;
    logic [CrcDegreeWidth-1:0] crc_degree;
    logic [CrcWidth-1:0] crc_poly;
    logic [CrcWidth-1:0] crc_init;
    block_len_t block_len;
    block_len_t seg_len;
    logic [EngineIdxWidth:0] num_active;
    logic length_error;
    count_t saturated_count;
    count_t erased_count;
  } job_info_t;

  // head: the job in decode
  head_state_e state_d, state_q;
  job_info_t job_d, job_q;
  logic [P-1:0] active_d, active_q;
  logic out_buf_d, out_buf_q;
  logic next_buf_d, next_buf_q;
  half_cnt_t half_d, half_q;
  logic [ArmWidth-1:0] arm_d, arm_q;
  logic running_d, running_q;
  logic abort_req_d, abort_req_q;
  logic barrier_q;
  logic engines_idle_q;
  logic mismatch_q;
  logic zero_app_q;
  logic armed;
  logic last_half;
  logic write_out_next;
  logic can_start;
  logic abort_hit;

  // end of the head job, where end_decides marks a cap or abort that the open check of the
  // last D1 turns into converged when it passes
  result_e end_result_d, end_result_q;
  half_cnt_t end_halves_d, end_halves_q;
  logic end_packet_d, end_packet_q;
  logic end_decides_d, end_decides_q;

  // crc checks of the head job
  logic build_pend_d, build_pend_q;
  logic check_pend_d, check_pend_q;
  logic check_run_d, check_run_q;
  half_cnt_t check_half_d, check_half_q;
  logic check_zero_d, check_zero_q;
  logic crc_pass_d, crc_pass_q;
  logic crc_idle;
  logic crc_done;
  logic crc_pass;
  logic build_go;
  logic check_go;
  logic done_to_tail;
  logic done_to_head;
  logic crc_converged;

  // engine broadcast
  logic half_start_d, half_start_q;
  logic half_abort_d, half_abort_q;
  half_cfg_t half_cfg_d, half_cfg_q;
  logic release_d, release_q;
  logic [P-1:0] run_mask_q;

  // tail: the job waiting for its final check, packet request and record
  logic handover;
  logic check_outstanding;
  logic tail_valid_q;
  logic tail_wait_q;
  logic tail_resolved_q;
  logic tail_pass_q;
  logic tail_decides_q;
  logic tail_zero_q;
  logic tail_crc_en_q;
  half_cnt_t tail_conv_halves_q;
  logic tail_packet_q;
  job_status_t tail_status_q;
  logic tail_table_sel_q;
  out_req_t tail_req_q;
  logic tail_req_pend_q;
  logic tail_cpl_pend_q;
  logic tail_conv;
  logic tail_req_fire;
  logic tail_cpl_fire;
  logic tail_free;

  // d1 halves from h = 2 on write the output buffer
  function automatic logic write_out_half(input half_cnt_t half);
    write_out_half = !half[0] && half >= half_cnt_t'(2);
  endfunction

  // barrier and idle sampling
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_q <= 1'b0;
      engines_idle_q <= 1'b0;
      mismatch_q <= 1'b0;
      zero_app_q <= 1'b0;
    end else begin
      engines_idle_q <= ((eng_done_i | ~active_q) == '1) && xmem_idle_i;
      barrier_q <= ((eng_done_i | ~active_q) == '1) && xmem_idle_i &&
                   (commit_count_i == job_q.block_len);
      mismatch_q <= (eng_mismatch_i & active_q) != '0;
      zero_app_q <= (eng_zero_app_i & active_q) != '0;
    end
  end

  // the network clears its count and the engines drop done one cycle after a pulse, and the
  // sampled barrier lags once more, so the barrier is trusted only after ArmCycles cycles
  assign armed = arm_q == ArmWidth'(ArmCycles);

  assign last_half = half_q == {job_q.iter_cap, 1'b0};
  assign write_out_next = write_out_half(half_q);
  assign can_start = !write_out_next ||
                     (!out_buf_busy_i[out_buf_q] && !check_pend_q && !check_run_q);
  assign abort_hit = abort_valid_i && (abort_tag_i == job_q.tag) &&
                     (state_q == StStart || state_q == StRun);

  // crc routing, the tail owns the first result after it takes a job with an open check
  assign done_to_tail = crc_done && tail_valid_q && tail_wait_q;
  assign done_to_head = crc_done && !done_to_tail;
  assign crc_converged = done_to_head && crc_pass && !check_zero_q;
  assign build_go = build_pend_q && crc_idle;
  assign check_go = check_pend_q && crc_idle && !build_pend_q;

  assign loaded_ready_o = (state_q == StIdle) && !abort_valid_i;
  assign tail_free = !tail_valid_q;
  assign handover = (state_q == StFinish) && tail_free && !check_pend_q;
  assign check_outstanding = check_run_q && !done_to_head;

  always_comb begin
    half_cfg_d = half_cfg_q;
    half_cfg_d.decoder = half_q[0] ? DecD2 : DecD1;
    half_cfg_d.first_half = half_q == '0;
    half_cfg_d.first_of_decoder = half_q <= half_cnt_t'(1);
    half_cfg_d.write_out = write_out_next;
    half_cfg_d.out_buf = out_buf_q;
    half_cfg_d.chan_buf = job_q.chan_buf;
    half_cfg_d.table_sel = job_q.table_sel;
    half_cfg_d.terminated = job_q.terminated;
    half_cfg_d.algorithm = job_q.algorithm;
    half_cfg_d.ext_scale = job_q.ext_scale;
    half_cfg_d.g0 = job_q.g0;
    half_cfg_d.g1 = job_q.g1;
    half_cfg_d.block_len = job_q.block_len;
    half_cfg_d.seg_len = job_q.seg_len;
    half_cfg_d.num_active = job_q.num_active;
  end

  // head sequencing
  always_comb begin
    state_d = state_q;
    job_d = job_q;
    active_d = active_q;
    out_buf_d = out_buf_q;
    next_buf_d = next_buf_q;
    half_d = half_q;
    arm_d = armed ? arm_q : arm_q + 1'b1;
    running_d = running_q;
    abort_req_d = abort_req_q || abort_hit;
    end_result_d = end_result_q;
    end_halves_d = end_halves_q;
    end_packet_d = end_packet_q;
    end_decides_d = end_decides_q;
    build_pend_d = build_pend_q && !build_go;
    check_pend_d = check_pend_q && !check_go;
    check_run_d = (check_run_q && !done_to_head) || check_go;
    check_half_d = check_half_q;
    check_zero_d = check_zero_q;
    crc_pass_d = done_to_head ? crc_pass : crc_pass_q;
    half_start_d = 1'b0;
    half_abort_d = 1'b0;
    release_d = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (loaded_valid_i && loaded_ready_o) begin
          job_d.tag = loaded_i.desc.word1.tag;
          job_d.table_sel = loaded_i.desc.word0.table_sel;
          job_d.chan_buf = loaded_i.chan_buf;
          job_d.terminated = loaded_i.desc.word0.terminated;
          job_d.algorithm = loaded_i.desc.word0.algorithm;
          job_d.ext_scale = loaded_i.desc.word1.ext_scale;
          job_d.g0 = loaded_i.desc.word0.g0;
          job_d.g1 = loaded_i.desc.word0.g1;
          job_d.iter_cap = loaded_i.desc.word0.iter_cap;
          job_d.soft_en = loaded_i.desc.word1.soft_en;
          job_d.stab_en = loaded_i.desc.word1.stab_en;
          job_d.crc_en = loaded_i.desc.word1.crc_en;
          job_d.crc_degree = loaded_i.desc.word1.crc_degree;
          job_d.crc_poly = loaded_i.desc.crc_poly;
          job_d.crc_init = loaded_i.desc.crc_init;
          job_d.block_len = loaded_i.desc.word0.block_len;
          job_d.seg_len = loaded_i.seg_len;
          job_d.num_active = loaded_i.num_active;
          job_d.length_error = loaded_i.length_error;
          job_d.saturated_count = loaded_i.saturated_count;
          job_d.erased_count = loaded_i.erased_count;
          for (int unsigned p = 0; p < P; p++) begin
            active_d[p] = (EngineIdxWidth + 1)'(p) < loaded_i.num_active;
          end
          half_d = '0;
          abort_req_d = 1'b0;
          check_pend_d = 1'b0;
          check_zero_d = 1'b0;
          crc_pass_d = 1'b0;
          end_halves_d = '0;
          end_packet_d = 1'b0;
          end_decides_d = 1'b0;

          // jobs that never decode hold no channel buffer and no output half
          if (loaded_i.config_error || loaded_i.table_error) begin
            state_d = StFinish;
            end_result_d = loaded_i.config_error ? ResConfigError : ResTableError;
          end else begin
            state_d = StStart;
            out_buf_d = next_buf_q;
            next_buf_d = !next_buf_q;
            build_pend_d = loaded_i.desc.word1.crc_en;
          end
        end
      end

      StStart: begin
        if (crc_converged) begin
          state_d = StFinish;
          release_d = 1'b1;
          end_result_d = ResConverged;
          end_halves_d = check_half_q + 1'b1;
          end_packet_d = 1'b1;
          end_decides_d = 1'b0;
        end else if (abort_req_q) begin
          state_d = StFinish;
          release_d = 1'b1;
          end_result_d = ResAborted;
          end_halves_d = half_q;
          end_packet_d = 1'b0;
          end_decides_d = job_q.crc_en;
        end else if (can_start) begin
          state_d = StRun;
          half_start_d = 1'b1;
          running_d = 1'b1;
          arm_d = '0;
        end
      end

      StRun: begin
        if (crc_converged) begin
          // a passing check ends the job at the D1 it checked, so the D2 after it is dropped
          end_result_d  = ResConverged;
          end_halves_d  = check_half_q + 1'b1;
          end_packet_d  = 1'b1;
          end_decides_d = 1'b0;
          if (armed && barrier_q) begin
            state_d   = StFinish;
            release_d = 1'b1;
            running_d = 1'b0;
          end else begin
            state_d = StDrain;
            half_abort_d = 1'b1;
            arm_d = '0;
          end
        end else if (armed && barrier_q) begin
          running_d = 1'b0;
          if (write_out_half(half_q) && job_q.crc_en) begin
            check_pend_d = 1'b1;
            check_half_d = half_q;
            check_zero_d = zero_app_q;
          end
          if (write_out_half(half_q) && job_q.stab_en && !mismatch_q && !zero_app_q) begin
            state_d = StFinish;
            release_d = 1'b1;
            end_result_d = ResConverged;
            end_halves_d = half_q + 1'b1;
            end_packet_d = 1'b1;
            end_decides_d = 1'b0;
          end else if (last_half) begin
            state_d = StFinish;
            release_d = 1'b1;
            end_result_d = ResCapReached;
            end_halves_d = half_q + 1'b1;
            end_packet_d = 1'b1;
            end_decides_d = job_q.crc_en;
          end else if (abort_req_q) begin
            state_d = StFinish;
            release_d = 1'b1;
            end_result_d = ResAborted;
            end_halves_d = half_q + 1'b1;
            end_packet_d = 1'b0;
            end_decides_d = job_q.crc_en;
          end else begin
            state_d = StStart;
            half_d  = half_q + 1'b1;
          end
        end else if (abort_req_q) begin
          state_d = StDrain;
          half_abort_d = 1'b1;
          arm_d = '0;
          end_result_d = ResAborted;
          end_halves_d = half_q;
          end_packet_d = 1'b0;
          end_decides_d = job_q.crc_en;
        end
      end

      StDrain: begin
        if (armed && engines_idle_q) begin
          state_d   = StFinish;
          release_d = 1'b1;
          running_d = 1'b0;
        end
      end

      StFinish: begin
        if (handover) begin
          state_d = StIdle;
          build_pend_d = 1'b0;
          check_run_d = 1'b0;
        end
      end

      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      job_q <= '0;
      active_q <= '0;
      out_buf_q <= 1'b0;
      next_buf_q <= 1'b0;
      half_q <= '0;
      arm_q <= '0;
      running_q <= 1'b0;
      abort_req_q <= 1'b0;
      end_result_q <= ResConverged;
      end_halves_q <= '0;
      end_packet_q <= 1'b0;
      end_decides_q <= 1'b0;
      build_pend_q <= 1'b0;
      check_pend_q <= 1'b0;
      check_run_q <= 1'b0;
      check_half_q <= '0;
      check_zero_q <= 1'b0;
      crc_pass_q <= 1'b0;
      half_start_q <= 1'b0;
      half_abort_q <= 1'b0;
      half_cfg_q <= '0;
      release_q <= 1'b0;
      chan_release_buf_o <= 1'b0;
      run_mask_q <= '0;
    end else begin
      state_q <= state_d;
      job_q <= job_d;
      active_q <= active_d;
      out_buf_q <= out_buf_d;
      next_buf_q <= next_buf_d;
      half_q <= half_d;
      arm_q <= arm_d;
      running_q <= running_d;
      abort_req_q <= abort_req_d;
      end_result_q <= end_result_d;
      end_halves_q <= end_halves_d;
      end_packet_q <= end_packet_d;
      end_decides_q <= end_decides_d;
      build_pend_q <= build_pend_d;
      check_pend_q <= check_pend_d;
      check_run_q <= check_run_d;
      check_half_q <= check_half_d;
      check_zero_q <= check_zero_d;
      crc_pass_q <= crc_pass_d;
      half_start_q <= half_start_d;
      half_abort_q <= half_abort_d;
      release_q <= release_d;
      if (half_start_d) begin
        half_cfg_q <= half_cfg_d;
        run_mask_q <= active_q;
      end
      if (release_d) begin
        chan_release_buf_o <= job_q.chan_buf;
      end
    end
  end

  assign half_start_o = half_start_q;
  assign half_abort_o = half_abort_q;
  assign half_cfg_o = half_cfg_q;
  assign chan_release_o = release_q;

  // crc of the decisions in the output buffer
  atd_crc u_crc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .build_i      (build_go),
      .poly_i       (job_q.crc_poly),
      .init_i       (job_q.crc_init),
      .degree_i     (job_q.crc_degree),
      .check_i      (check_go),
      .buf_i        (out_buf_q),
      .block_len_i  (job_q.block_len),
      .idle_o       (crc_idle),
      .done_o       (crc_done),
      .pass_o       (crc_pass),
      .crc_rd_en_o  (crc_rd_en_o),
      .crc_rd_buf_o (crc_rd_buf_o),
      .crc_rd_unit_o(crc_rd_unit_o),
      .crc_rd_hard_i(crc_rd_hard_i)
  );

  // tail: final check, then packet request and status record in job order
  assign tail_conv = tail_decides_q && tail_pass_q && !tail_zero_q;
  assign tail_req_fire = out_req_valid_o && out_req_ready_i;
  assign tail_cpl_fire = cpl_valid_o && cpl_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
      tail_wait_q <= 1'b0;
      tail_resolved_q <= 1'b0;
      tail_pass_q <= 1'b0;
      tail_decides_q <= 1'b0;
      tail_zero_q <= 1'b0;
      tail_crc_en_q <= 1'b0;
      tail_conv_halves_q <= '0;
      tail_packet_q <= 1'b0;
      tail_status_q <= '0;
      tail_table_sel_q <= 1'b0;
      tail_req_q <= '0;
      tail_req_pend_q <= 1'b0;
      tail_cpl_pend_q <= 1'b0;
    end else begin
      if (handover) begin
        tail_valid_q <= 1'b1;
        tail_wait_q <= check_outstanding;
        tail_resolved_q <= 1'b0;
        tail_pass_q <= crc_pass_d;
        tail_decides_q <= end_decides_q;
        tail_zero_q <= check_zero_q;
        // crc_pass is reported for decoded results only, never for an abort
        tail_crc_en_q <= job_q.crc_en && (end_result_q == ResConverged ||
                                          end_result_q == ResCapReached ||
                                          end_decides_q);
        tail_conv_halves_q <= check_half_q + 1'b1;
        tail_packet_q <= end_packet_q;
        tail_status_q <= '0;
        tail_status_q.word0.tag <= job_q.tag;
        tail_status_q.word0.result <= end_result_q;
        tail_status_q.word0.length_error <= job_q.length_error;
        tail_status_q.word0.halves <= end_halves_q;
        tail_status_q.word1.saturated_count <= job_q.saturated_count;
        tail_status_q.word1.erased_count <= job_q.erased_count;
        tail_table_sel_q <= job_q.table_sel;
        tail_req_q.tag <= job_q.tag;
        tail_req_q.block_len <= job_q.block_len;
        tail_req_q.soft_en <= job_q.soft_en;
        tail_req_q.out_buf <= out_buf_q;
        tail_req_q.seg_len <= job_q.seg_len;
        tail_req_pend_q <= 1'b0;
        tail_cpl_pend_q <= 1'b0;
      end else if (tail_valid_q) begin
        if (done_to_tail) begin
          tail_wait_q <= 1'b0;
          tail_pass_q <= crc_pass;
        end

        if (!tail_wait_q && !tail_resolved_q) begin
          tail_resolved_q <= 1'b1;
          tail_cpl_pend_q <= 1'b1;
          tail_req_pend_q <= tail_packet_q || tail_conv;
          if (tail_conv) begin
            tail_status_q.word0.result <= ResConverged;
            tail_status_q.word0.halves <= tail_conv_halves_q;
          end
          tail_status_q.word0.converged <= tail_conv ||
                                           (tail_status_q.word0.result == ResConverged);
          tail_status_q.word0.crc_pass <= tail_crc_en_q && tail_pass_q &&
                                          (tail_conv || tail_status_q.word0.result != ResAborted);
        end

        if (tail_req_fire) begin
          tail_req_pend_q <= 1'b0;
        end
        if (tail_cpl_fire) begin
          tail_cpl_pend_q <= 1'b0;
        end
        if (tail_resolved_q && (!tail_req_pend_q || tail_req_fire) &&
            (!tail_cpl_pend_q || tail_cpl_fire)) begin
          tail_valid_q <= 1'b0;
        end
      end
    end
  end

  assign out_req_valid_o = tail_valid_q && tail_resolved_q && tail_req_pend_q;
  assign out_req_o = tail_req_q;
  assign cpl_valid_o = tail_valid_q && tail_resolved_q && tail_cpl_pend_q;
  assign cpl_o = tail_status_q;
  assign cpl_table_sel_o = tail_table_sel_q;

  // checks
  `ATD_ASSERT(
      LoadedJobLegal,
      loaded_valid_i && !loaded_i.config_error && !loaded_i.table_error |-> 32'(loaded_i.desc.word0.block_len) <= MaxBlockLen && 32'(loaded_i.seg_len) % WindowLen == 0 && loaded_i.num_active != '0 && 32'(loaded_i.num_active) <= P && 32'(loaded_i.seg_len) * 32'(loaded_i.num_active) >= 32'(loaded_i.desc.word0.block_len) && 32'(loaded_i.seg_len) * (32'(loaded_i.num_active) - 1) < 32'(loaded_i.desc.word0.block_len),
      clk_i, rst_ni)
  `ATD_ASSERT(OneHalfAtATime, half_start_o |-> !$past(running_q), clk_i, rst_ni)
  `ATD_ASSERT(NoStartWhileBusy, half_start_o |-> (eng_done_i | ~$past(run_mask_q)) == '1, clk_i,
              rst_ni)
  `ATD_ASSERT(NoStartAndAbort, !(half_start_o && half_abort_o), clk_i, rst_ni)
  `ATD_ASSERT(CommitBound, running_q && armed |-> commit_count_i <= job_q.block_len, clk_i, rst_ni)
  `ATD_ASSERT(HalfCfgHeld, !half_start_o |=> half_start_o || $stable(half_cfg_o), clk_i, rst_ni)
  `ATD_ASSERT(HalfBound, state_q == StRun |-> half_q <= {job_q.iter_cap, 1'b0}, clk_i, rst_ni)
  `ATD_ASSERT(OneCheckPerJob, check_go |-> !check_run_q, clk_i, rst_ni)
  `ATD_ASSERT(CheckHasOwner, crc_done |-> done_to_tail || check_run_q, clk_i, rst_ni)
  `ATD_ASSERT(WriteOutAfterCheck, half_start_o && half_cfg_o.write_out |-> !$past
                                  (check_pend_q || check_run_q), clk_i, rst_ni)
  `ATD_ASSERT(
      CplLegal,
      cpl_valid_o |-> cpl_o.word0.reserved == '0 && cpl_o.word0.result inside {ResConverged, ResCapReached, ResAborted, ResConfigError, ResTableError} && cpl_o.word0.converged == (cpl_o.word0.result == ResConverged) && (cpl_o.word0.result inside {ResConfigError, ResTableError} -> cpl_o.word0.halves == '0 && !cpl_o.word0.crc_pass) && (cpl_o.word0.result == ResAborted -> !cpl_o.word0.crc_pass) && (cpl_o.word0.result inside {ResConverged, ResCapReached} -> cpl_o.word0.halves >= half_cnt_t'(3)),
      clk_i, rst_ni)
  `ATD_ASSERT(PacketOnlyWithDecisions,
              out_req_valid_o |-> cpl_o.word0.result inside {ResConverged, ResCapReached}, clk_i,
              rst_ni)
  `ATD_ASSERT(CplHeld, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o), clk_i, rst_ni)
  `ATD_ASSERT(OutReqHeld, out_req_valid_o && !out_req_ready_i |=> out_req_valid_o && $stable
                          (out_req_o), clk_i, rst_ni)
  `ATD_COVER(AbortInD1, abort_hit && state_q == StRun && !half_q[0], clk_i, rst_ni)
  `ATD_COVER(AbortInD2, abort_hit && state_q == StRun && half_q[0], clk_i, rst_ni)
  `ATD_COVER(CrcPassDropsD2,
             state_q == StRun && crc_converged && half_q[0] && !(armed && barrier_q), clk_i, rst_ni)
  `ATD_COVER(CapFifteen,
             state_q == StRun && armed && barrier_q && last_half && job_q.iter_cap == '1, clk_i,
             rst_ni)
  `ATD_COVER(StartWaitsForOutput,
             state_q == StStart && !can_start && !abort_req_q && !crc_converged, clk_i, rst_ni)
  `ATD_COVER(FinalCheckInTail, done_to_tail, clk_i, rst_ni)
  `ATD_COVER(FinalCheckWhileIdle, done_to_tail && state_q == StIdle, clk_i, rst_ni)
  `ATD_COVER(FinalCheckUnderNextJob, done_to_tail && state_q != StIdle, clk_i, rst_ni)
  `ATD_COVER(
      FinalCheckConvertsAbort,
      tail_valid_q && !tail_wait_q && !tail_resolved_q && tail_conv && tail_status_q.word0.result == ResAborted,
      clk_i, rst_ni)
  `ATD_COVER(
      FinalCheckConvertsCap,
      tail_valid_q && !tail_wait_q && !tail_resolved_q && tail_conv && tail_status_q.word0.result == ResCapReached,
      clk_i, rst_ni)
  `ATD_COVER(CrcPassAtStart, state_q == StStart && crc_converged, clk_i, rst_ni)
  `ATD_COVER(CheckEndsBeforeHandover, done_to_head && state_q == StFinish, clk_i, rst_ni)
  `ATD_COVER(CrcPassAtBarrier, state_q == StRun && crc_converged && armed && barrier_q, clk_i,
             rst_ni)

endmodule
