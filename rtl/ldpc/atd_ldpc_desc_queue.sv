module atd_ldpc_desc_queue
  import atd_ldpc_pkg::*;
#(
    parameter int unsigned Depth = DescDepth
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            push_valid_i,
    input  ldpc_job_t                       push_job_i,
    input  logic                            push_check_i,
    input  logic                            check_done_i,
    input  logic                            check_failed_i,
    output logic                            job_valid_o,
    input  logic                            job_ready_i,
    output ldpc_job_t                       job_o,
    input  logic                            abort_valid_i,
    input  tag_t                            abort_tag_i,
    output logic                            abort_hit_o,
    output profile_t                        abort_profile_o,
    output logic                            abort_locked_o,
    output tag_t      [          Depth-1:0] tags_o,
    output logic      [          Depth-1:0] valid_o,
    output logic      [$clog2(Depth+1)-1:0] count_o
);

  `include "atd_assert.svh"

  localparam int unsigned SizeWidth = $clog2(Depth + 1);

  if (Depth < 2) begin : gen_depth_check
    $error("atd_ldpc_desc_queue: Depth must be at least 2");
  end

  // entries collapse towards index 0, which is the head
  ldpc_job_t entry_q[Depth];
  ldpc_job_t entry_d[Depth];
  logic [Depth-1:0] valid_d, valid_q;
  logic [Depth-1:0] checking_d, checking_q;
  logic [SizeWidth-1:0] count_d, count_q;

  logic [Depth-1:0] abortable;
  logic [Depth-1:0] abort_match;
  logic [Depth-1:0] remove;
  logic [Depth-1:0] remove_below;
  logic [Depth-1:0] checking_match;
  logic push;
  logic pop;

  // tag compares
  // an entry whose checks are still running cannot be aborted, because an abort comes at
  // least three cycles after its push and the checks take two
  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      abortable[i] = valid_q[i] && !checking_q[i] && entry_q[i].error == ErrNone;
      abort_match[i] = abort_valid_i && abortable[i] && entry_q[i].desc.tag == abort_tag_i;
      checking_match[i] = checking_q[i] && entry_q[i].desc.tag == abort_tag_i;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      tags_o[i] = entry_q[i].desc.tag;
    end
  end

  assign valid_o = valid_q;

  // head
  assign job_o = entry_q[0];
  assign job_valid_o = valid_q[0] && !checking_q[0];
  assign pop = job_valid_o && job_ready_i;

  // a head taken in the abort cycle is left to the input stage, which applies the abort
  assign remove = abort_match & ~Depth'(pop);
  assign abort_hit_o = |remove;

  always_comb begin
    abort_profile_o = '0;
    abort_locked_o  = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      abort_profile_o |= entry_q[i].desc.profile & {ProfileWidth{remove[i]}};
      abort_locked_o |= entry_q[i].locked & remove[i];
    end
  end

  // entries at and above the removed one move down by one
  assign remove_below = ~(remove - 1'b1);

  assign push = push_valid_i;

  // next state: drop the aborted entry, then the taken head, then append
  always_comb begin
    ldpc_job_t entry_mid[Depth];
    logic [Depth-1:0] valid_mid;
    logic [Depth-1:0] checking_mid;
    logic [Depth-1:0] valid_kept;

    for (int unsigned i = 0; i < Depth; i++) begin
      if (remove_below[i] && i < Depth - 1) begin
        entry_mid[i] = entry_q[i+1];
        valid_mid[i] = valid_q[i+1];
        checking_mid[i] = checking_q[i+1];
      end else if (remove_below[i]) begin
        entry_mid[i] = entry_q[i];
        valid_mid[i] = 1'b0;
        checking_mid[i] = 1'b0;
      end else begin
        entry_mid[i] = entry_q[i];
        valid_mid[i] = valid_q[i];
        checking_mid[i] = checking_q[i];
      end
    end

    for (int unsigned i = 0; i < Depth; i++) begin
      if (pop && i < Depth - 1) begin
        entry_d[i] = entry_mid[i+1];
        valid_d[i] = valid_mid[i+1];
        checking_d[i] = checking_mid[i+1];
      end else if (pop) begin
        entry_d[i] = entry_mid[i];
        valid_d[i] = 1'b0;
        checking_d[i] = 1'b0;
      end else begin
        entry_d[i] = entry_mid[i];
        valid_d[i] = valid_mid[i];
        checking_d[i] = checking_mid[i];
      end
    end

    // at most one entry is being checked, so the verdict goes to whichever entry waits for it
    for (int unsigned i = 0; i < Depth; i++) begin
      if (check_done_i && checking_d[i]) begin
        checking_d[i] = 1'b0;
        entry_d[i].error = check_failed_i ? ErrConfig : ErrNone;
      end
    end

    valid_kept = valid_d;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (push && !valid_kept[i] && (i == 0 || valid_kept[i-1])) begin
        entry_d[i] = push_job_i;
        valid_d[i] = 1'b1;
        checking_d[i] = push_check_i;
      end
    end
  end

  assign count_d = count_q + SizeWidth'(push) - SizeWidth'(pop) - SizeWidth'(abort_hit_o);
  assign count_o = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      checking_q <= '0;
      count_q <= '0;
    end else begin
      valid_q <= valid_d;
      checking_q <= checking_d;
      count_q <= count_d;
    end
  end

  // descriptor storage
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      entry_q[i] <= entry_d[i];
    end
  end

  // checks
  `ATD_ASSERT(ValidPacked, (valid_q & (valid_q + 1'b1)) == '0, clk_i, rst_ni)
  `ATD_ASSERT(CountMatchesValid, 32'(count_q) == $countones(valid_q), clk_i, rst_ni)
  `ATD_ASSERT(CheckingOnlyValid, (checking_q & ~valid_q) == '0, clk_i, rst_ni)
  `ATD_ASSERT(OneChecking, $onehot0(checking_q), clk_i, rst_ni)
  `ATD_ASSERT(CheckDoneFindsEntry, check_done_i |-> checking_q != '0, clk_i, rst_ni)
  `ATD_ASSERT(NoPushWhileChecking, push |-> checking_q == '0 && !check_done_i, clk_i, rst_ni)
  `ATD_ASSERT(NoPushWhenFull, push |-> !valid_q[Depth-1] || pop || abort_hit_o, clk_i, rst_ni)
  `ATD_ASSERT(CheckedJobHasNoError, push && push_check_i |-> push_job_i.error == ErrNone, clk_i,
              rst_ni)
  `ATD_ASSERT(OneAbortMatch, $onehot0(abort_match), clk_i, rst_ni)
  `ATD_ASSERT(AbortAfterChecks, abort_valid_i |-> checking_match == '0, clk_i, rst_ni)

  // only a job without error can be aborted here, and every such job locked its profile at push
  `ATD_ASSERT(AbortOfLockedJob, abort_locked_o == abort_hit_o, clk_i, rst_ni)
  `ATD_ASSERT(HeadHeld, job_valid_o && !job_ready_i && !remove[0] |=> job_valid_o && $stable(job_o),
              clk_i, rst_ni)
  `ATD_ASSERT_KNOWN(HeadKnown, job_valid_o ? job_o : '0, clk_i, rst_ni)
  `ATD_COVER(DescQueueFull, valid_q[Depth-1], clk_i, rst_ni)
  `ATD_COVER(AbortQueueHead, remove[0], clk_i, rst_ni)
  `ATD_COVER(AbortMiddleWhileTaken, pop && remove[Depth-1:1] != '0, clk_i, rst_ni)
  `ATD_COVER(AbortHeadWhileTaken, pop && abort_match[0], clk_i, rst_ni)

endmodule
