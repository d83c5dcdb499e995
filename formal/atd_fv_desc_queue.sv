module atd_fv_desc_queue
  import atd_pkg::*;
#(
    parameter int unsigned Depth      = 3,
    parameter int unsigned LeaveBound = 4
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      push_valid_i,
    input job_desc_t push_desc_i,
    input logic      job_ready_i,
    input logic      abort_valid_i,
    input tag_t      abort_tag_i,
    input logic      retire_ready_i,
    input tag_t      query_tag_i
);

  localparam int unsigned LiveCountWidth = $clog2(Depth + 1);
  localparam int unsigned AgeWidth = $clog2(LeaveBound + 2);

  typedef enum logic [1:0] {
    Free,
    Queued,
    Aborted,
    Left
  } track_e;

  logic push_ready;
  logic job_valid;
  job_desc_t job;
  logic abort_hit;
  logic retire_valid;
  tag_t retire_tag;
  logic retire_table_sel;
  logic query_queued;
  logic [LiveCountWidth-1:0] live_count;
  logic started_q;

  atd_desc_queue #(
      .Depth(Depth)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_valid_i      (push_valid_i),
      .push_ready_o      (push_ready),
      .push_desc_i       (push_desc_i),
      .job_valid_o       (job_valid),
      .job_ready_i       (job_ready_i),
      .job_o             (job),
      .abort_valid_i     (abort_valid_i),
      .abort_tag_i       (abort_tag_i),
      .abort_hit_o       (abort_hit),
      .retire_valid_o    (retire_valid),
      .retire_ready_i    (retire_ready_i),
      .retire_tag_o      (retire_tag),
      .retire_table_sel_o(retire_table_sel),
      .query_tag_i       (query_tag_i),
      .query_queued_o    (query_queued),
      .live_count_o      (live_count)
  );

  // reset in the first cycle only
  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Two jobs are tracked, first and second in push order. The queue never looks at the CRC
  // seed, so its two low bits mark them.
  logic push;
  logic pop;
  logic retire;
  track_e first_q, second_q;
  tag_t first_tag_q, second_tag_q;
  logic [AgeWidth-1:0] first_age_q;

  assign push = push_valid_i && push_ready;
  assign pop = job_valid && job_ready_i;
  assign retire = retire_valid && retire_ready_i;

  // tags of unfinished jobs are unique, aborted jobs waiting for their record included
  always_comb begin
    if (rst_ni && push_valid_i) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (u_dut.valid_q[i]) begin
          assume (push_desc_i.word1.tag != u_dut.entry_q[i].word1.tag);
        end
      end
      if (first_q != Free) begin
        assume (!push_desc_i.crc_init[0]);
      end
      if (second_q != Free || first_q == Free) begin
        assume (!push_desc_i.crc_init[1]);
      end
    end
  end

`ifdef FV_BOUND
  // consumers always ready, no aborts
  always_comb begin
    assume (job_ready_i);
    assume (retire_ready_i);
    assume (!abort_valid_i);
  end
`endif

  function automatic track_e next_state(track_e state, tag_t tag, logic marked, logic own_pop);
    next_state = state;
    if (state == Free && push && marked) begin
      next_state = Queued;
    end else if (state == Queued && abort_valid_i && abort_tag_i == tag) begin
      next_state = Aborted;
    end else if (state == Queued && own_pop) begin
      next_state = Left;
    end else if (state == Aborted && retire && retire_tag == tag) begin
      next_state = Left;
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= Free;
      second_q <= Free;
      first_tag_q <= '0;
      second_tag_q <= '0;
      first_age_q <= '0;
    end else begin
      first_q  <= next_state(first_q, first_tag_q, push_desc_i.crc_init[0], pop && job.crc_init[0]);
      second_q <= next_state(second_q, second_tag_q, push_desc_i.crc_init[1],
                             pop && job.crc_init[1]);
      if (first_q == Free && push && push_desc_i.crc_init[0]) begin
        first_tag_q <= push_desc_i.word1.tag;
        first_age_q <= AgeWidth'(1);
      end else if (first_q != Free && first_q != Left && 32'(first_age_q) <= LeaveBound) begin
        first_age_q <= first_age_q + 1'b1;
      end
      if (second_q == Free && push && push_desc_i.crc_init[1]) begin
        second_tag_q <= push_desc_i.word1.tag;
      end
    end
  end

  // checks
  always_comb begin
    if (rst_ni) begin
      if (pop && job.crc_init[0]) begin
        assert (first_q == Queued);
        assert (!(abort_valid_i && abort_tag_i == first_tag_q));
        assert (job.word1.tag == first_tag_q);
      end
      if (pop && job.crc_init[1]) begin
        assert (second_q == Queued);
        assert (!(abort_valid_i && abort_tag_i == second_tag_q));
        assert (job.word1.tag == second_tag_q);
        assert (first_q != Queued);
      end
      if (abort_valid_i && abort_tag_i == first_tag_q && first_q == Queued) begin
        assert (abort_hit);
      end
      if (abort_valid_i && abort_tag_i == second_tag_q && second_q == Queued) begin
        assert (abort_hit);
      end
      if (retire && first_q != Aborted) begin
        assert (retire_tag != first_tag_q || first_q == Free || first_q == Left);
      end
      if (retire && second_q != Aborted) begin
        assert (retire_tag != second_tag_q || second_q == Free || second_q == Left);
      end
      if (first_q == Queued || first_q == Aborted) begin
        assert (live_count != '0);
      end
`ifdef FV_BOUND
      if (first_q == Queued || first_q == Aborted) begin
        assert (32'(first_age_q) <= LeaveBound);
      end
`endif
    end
  end

endmodule
