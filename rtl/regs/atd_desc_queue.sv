module atd_desc_queue
  import atd_pkg::*;
#(
    parameter int unsigned Depth = DescQueueDepth
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            push_valid_i,
    output logic                            push_ready_o,
    input  job_desc_t                       push_desc_i,
    output logic                            job_valid_o,
    input  logic                            job_ready_i,
    output job_desc_t                       job_o,
    input  logic                            abort_valid_i,
    input  tag_t                            abort_tag_i,
    output logic                            abort_hit_o,
    output logic                            retire_valid_o,
    input  logic                            retire_ready_i,
    output tag_t                            retire_tag_o,
    output logic                            retire_table_sel_o,
    input  tag_t                            query_tag_i,
    output logic                            query_queued_o,
    output logic      [$clog2(Depth+1)-1:0] live_count_o
);

  `include "atd_assert.svh"

  localparam int unsigned LiveCountWidth = $clog2(Depth + 1);

  if (Depth < 2) begin : gen_depth_check
    $error("atd_desc_queue: Depth must be at least 2");
  end

  // entries collapse towards index 0, which is the head
  job_desc_t entry_q[Depth];
  job_desc_t entry_d[Depth];
  logic [Depth-1:0] valid_d, valid_q;
  logic [Depth-1:0] aborted_d, aborted_q;

  logic [Depth-1:0] live;
  logic [Depth-1:0] abort_match;
  logic [Depth-1:0] query_match;
  tag_t query_tag_q;
  logic [Depth-1:0] retire_mask;
  logic [Depth-1:0] retire_onehot;
  logic [Depth-1:0] retire_shift;
  logic push;
  logic pop;
  logic retire;

  // tag compares
  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      live[i] = valid_q[i] && !aborted_q[i];
      abort_match[i] = abort_valid_i && live[i] && (entry_q[i].word1.tag == abort_tag_i);
      query_match[i] = live[i] && !abort_match[i] && (entry_q[i].word1.tag == query_tag_q);
    end
  end

  assign abort_hit_o = |abort_match;
  assign query_queued_o = |query_match;

  // the query tag is registered to keep the compares off the input stage's paths, so the answer
  // is for the tag of the previous cycle against the entries of this one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_tag_q <= '0;
    end else begin
      query_tag_q <= query_tag_i;
    end
  end

  // head
  // a head whose abort is being applied this cycle is held back, so it is never taken and
  // completed twice
  assign job_o = entry_q[0];
  assign job_valid_o = live[0] && !abort_match[0];
  assign pop = job_valid_o && job_ready_i;

  // aborted entries leave once their completion record is accepted, lowest index first
  assign retire_mask = valid_q & aborted_q;
  assign retire_onehot = retire_mask & (~retire_mask + 1'b1);
  assign retire_valid_o = |retire_mask;
  assign retire = retire_valid_o && retire_ready_i;

  always_comb begin
    retire_tag_o = '0;
    retire_table_sel_o = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      retire_tag_o |= entry_q[i].word1.tag & {TagWidth{retire_onehot[i]}};
      retire_table_sel_o |= entry_q[i].word0.table_sel & retire_onehot[i];
    end
  end

  // entries at or above the retired one move down by one
  assign retire_shift = retire ? ~(retire_onehot - 1'b1) : '0;

  assign push_ready_o = !valid_q[Depth-1];
  assign push = push_valid_i && push_ready_o;

  // next state: remove the retired entry, then the popped head, then append
  always_comb begin
    job_desc_t entry_mid[Depth];
    logic [Depth-1:0] valid_mid;
    logic [Depth-1:0] aborted_mid;
    logic [Depth-1:0] aborted_now;
    logic [Depth-1:0] valid_kept;

    aborted_now = aborted_q | abort_match;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (retire_shift[i] && i < Depth - 1) begin
        entry_mid[i]   = entry_q[i+1];
        valid_mid[i]   = valid_q[i+1];
        aborted_mid[i] = aborted_now[i+1];
      end else if (retire_shift[i]) begin
        entry_mid[i]   = entry_q[i];
        valid_mid[i]   = 1'b0;
        aborted_mid[i] = 1'b0;
      end else begin
        entry_mid[i]   = entry_q[i];
        valid_mid[i]   = valid_q[i];
        aborted_mid[i] = aborted_now[i];
      end
    end

    for (int unsigned i = 0; i < Depth; i++) begin
      if (pop && i < Depth - 1) begin
        entry_d[i]   = entry_mid[i+1];
        valid_d[i]   = valid_mid[i+1];
        aborted_d[i] = aborted_mid[i+1];
      end else if (pop) begin
        entry_d[i]   = entry_mid[i];
        valid_d[i]   = 1'b0;
        aborted_d[i] = 1'b0;
      end else begin
        entry_d[i]   = entry_mid[i];
        valid_d[i]   = valid_mid[i];
        aborted_d[i] = aborted_mid[i];
      end
    end

    valid_kept = valid_d;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (push && !valid_kept[i] && (i == 0 || valid_kept[i-1])) begin
        entry_d[i]   = push_desc_i;
        valid_d[i]   = 1'b1;
        aborted_d[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      aborted_q <= '0;
    end else begin
      valid_q   <= valid_d;
      aborted_q <= aborted_d;
    end
  end

  // descriptor storage
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      entry_q[i] <= entry_d[i];
    end
  end

  // occupied entries, including aborted ones whose record still waits
  always_comb begin
    live_count_o = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      live_count_o += LiveCountWidth'(valid_q[i]);
    end
  end

  // checks
  `ATD_ASSERT(ValidPacked, (valid_q & (valid_q + 1'b1)) == '0, clk_i, rst_ni)
  `ATD_ASSERT(AbortedOnlyValid, (aborted_q & ~valid_q) == '0, clk_i, rst_ni)
  `ATD_ASSERT(NoPushWhenFull, !(push_valid_i && !push_ready_o), clk_i, rst_ni)
  `ATD_ASSERT(OneAbortMatch, $onehot0(abort_match), clk_i, rst_ni)
  `ATD_ASSERT(OneQueryMatch, $onehot0(query_match), clk_i, rst_ni)
  `ATD_ASSERT(LiveCountInRange, 32'(live_count_o) <= Depth, clk_i, rst_ni)
  `ATD_ASSERT(HeadHeld, job_valid_o && !job_ready_i |=> $stable(job_o), clk_i, rst_ni)
  `ATD_ASSERT(RetireHeld, retire_valid_o && !retire_ready_i |=> retire_valid_o, clk_i, rst_ni)
  `ATD_ASSERT_KNOWN(HeadKnown, job_valid_o ? job_o : '0, clk_i, rst_ni)
  `ATD_COVER(DescQueueFull, valid_q[Depth-1], clk_i, rst_ni)
  `ATD_COVER(AbortQueueHead, abort_match[0], clk_i, rst_ni)

`ifndef SYNTHESIS
  // one job at a time is followed through the queue by its slot
  localparam int unsigned SlotWidth = $clog2(Depth);

  logic track_q;
  logic track_aborted_q;
  logic [SlotWidth-1:0] track_slot_q;
  tag_t track_tag_q;
  logic track_leaves;
  logic [SlotWidth-1:0] track_slot_next;

  assign track_leaves = track_aborted_q ? retire && retire_onehot[track_slot_q] :
      pop && track_slot_q == '0;

  always_comb begin
    track_slot_next = track_slot_q;
    if (retire && (retire_onehot & ((Depth'(1) << track_slot_q) - 1'b1)) != '0) begin
      track_slot_next -= 1'b1;
    end
    if (pop) begin
      track_slot_next -= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_aborted_q <= 1'b0;
      track_slot_q <= '0;
      track_tag_q <= '0;
    end else if (!track_q) begin
      if (push) begin
        track_q <= 1'b1;
        track_aborted_q <= 1'b0;
        track_slot_q <= SlotWidth'($countones(valid_q) - 32'(pop) - 32'(retire));
        track_tag_q <= push_desc_i.word1.tag;
      end
    end else if (track_leaves) begin
      track_q <= 1'b0;
    end else begin
      track_aborted_q <= track_aborted_q || abort_match[track_slot_q];
      track_slot_q <= track_slot_next;
    end
  end

  `ATD_ASSERT(
      TrackedJobInSlot,
      track_q |-> valid_q[track_slot_q] && entry_q[track_slot_q].word1.tag == track_tag_q && aborted_q[track_slot_q] == track_aborted_q,
      clk_i, rst_ni)
  `ATD_ASSERT(
      AbortFindsTrackedJob,
      track_q && !track_aborted_q && abort_valid_i && abort_tag_i == track_tag_q |-> abort_match == (Depth'(1) << track_slot_q),
      clk_i, rst_ni)
  `ATD_ASSERT(
      TrackedJobTakenLive,
      track_q && pop && track_slot_q == '0 |-> !track_aborted_q && job_o.word1.tag == track_tag_q,
      clk_i, rst_ni)
`endif

endmodule
