module atd_siso_wbuf
  import atd_pkg::*;
  import atd_siso_pkg::*;
#(
    parameter int unsigned WindowLen = 32,
    parameter int unsigned LlrWidth  = 8
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  decoder_e                            decoder_i,
    input  logic                                reads_i,
    // fill requests from the controller
    input  logic                                issue_i,
    input  buf_idx_t                            issue_buf_i,
    input  step_idx_t                           issue_idx_i,
    input  logic                                issue_assign_i,
    input  logic        [  $clog2(WindowLen):0] issue_len_i,
    output logic                                issue_ready_o,
    input  chan_step_t                          chan_rd_data_i,
    input  mem_addr_t                           addr_i,
    // network reads
    output logic                                rd_req_valid_o,
    input  logic                                rd_req_ready_i,
    output mem_addr_t                           rd_req_addr_o,
    output rd_tag_t                             rd_req_tag_o,
    input  logic                                rd_rsp_valid_i,
    input  rd_tag_t                             rd_rsp_tag_i,
    input  ext_word_t                           rd_rsp_data_i,
    // copy of the next segment's first window
    input  logic                                bnd_valid_i,
    input  logic        [$clog2(WindowLen)-1:0] bnd_idx_i,
    input  apri_t                               bnd_lsa_i,
    input  llr_t                                bnd_lz_i,
    input  logic        [  $clog2(WindowLen):0] bnd_len_i,
    output logic                                bnd_complete_o,
    // fill state per buffer
    output logic        [    NumWindowBufs-1:0] complete_o,
    // reads of the recursion units, port 0 may read the boundary buffer
    input  logic                                rd_en_i       [3],
    input  logic                                rd_bnd_i,
    input  buf_idx_t                            rd_buf_i      [3],
    input  step_idx_t                           rd_idx_i      [3],
    output wbuf_entry_t                         rd_entry_o    [3],
    output apri_t                               rd_bnd_lsa_o,
    output llr_t                                rd_bnd_lz_o
);

  `include "atd_assert.svh"

  localparam int unsigned IdxWidth = $clog2(WindowLen);
  localparam int unsigned LenWidth = IdxWidth + 1;
  localparam int unsigned Ports = 3;
  localparam int unsigned Latency = ChanReadLatency;
  localparam int unsigned ReqDepth = Latency + 3;
  localparam int unsigned ReqCountWidth = $clog2(ReqDepth + 1);
  localparam int unsigned ChanWidth = 2 * LlrWidth + $bits(mem_addr_t);
  localparam int unsigned BndWidth = $bits(apri_t) + $bits(llr_t);
  localparam int unsigned ReqWidth = $bits(mem_addr_t) + $bits(rd_tag_t);

  if (ChanReadLatency != IlvReadLatency) begin : gen_latency_check
    $error("atd_siso_wbuf: channel and address reads must have the same latency");
  end

  typedef logic [LenWidth-1:0] len_t;

  typedef struct packed {
    logic      valid;
    buf_idx_t  buf_idx;
    step_idx_t idx;
  } fill_tok_t;

  typedef struct packed {
    llr_t      x;
    llr_t      z;
    mem_addr_t addr;
  } chan_entry_t;

  function automatic rd_tag_t make_tag(input buf_idx_t buf_idx, input step_idx_t idx);
    make_tag = {buf_idx, idx};
  endfunction

  // fill pipeline, aligned with the channel and address read latency
  fill_tok_t fill_q[Latency];
  fill_tok_t cap_q;
  chan_entry_t cap_entry_q;
  logic [ReqCountWidth-1:0] inflight;
  logic [ReqCountWidth-1:0] req_count;
  llr_t parity_llr;

  assign parity_llr = decoder_i == DecD1 ? chan_rd_data_i.z1 : chan_rd_data_i.z2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '{default: '0};
      cap_q  <= '0;
    end else if (clear_i) begin
      fill_q <= '{default: '0};
      cap_q  <= '0;
    end else begin
      fill_q[0] <= '{valid: issue_i, buf_idx: issue_buf_i, idx: issue_idx_i};
      for (int unsigned i = 1; i < Latency; i++) begin
        fill_q[i] <= fill_q[i-1];
      end
      cap_q <= fill_q[Latency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_q[Latency-1].valid) begin
      cap_entry_q <= '{x: chan_rd_data_i.x, z: parity_llr, addr: addr_i};
    end
  end

  always_comb begin
    inflight = ReqCountWidth'(cap_q.valid);
    for (int unsigned i = 0; i < Latency; i++) begin
      inflight = inflight + ReqCountWidth'(fill_q[i].valid);
    end
  end

  // read requests wait here for the network
  logic req_push;
  logic req_in_ready;
  logic [ReqWidth-1:0] req_out;

  assign req_push = cap_q.valid && reads_i;

  atd_fifo #(
      .Width(ReqWidth),
      .Depth(ReqDepth)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (req_push),
      .in_ready_o (req_in_ready),
      .in_data_i  ({cap_entry_q.addr, make_tag(cap_q.buf_idx, cap_q.idx)}),
      .out_valid_o(rd_req_valid_o),
      .out_ready_i(rd_req_ready_i),
      .out_data_o (req_out),
      .count_o    (req_count)
  );

  assign {rd_req_addr_o, rd_req_tag_o} = req_out;

  // room for an issue in the next cycle
  // The queue count and the fill pipeline are taken after this cycle's push, pop and issue, and
  // the result is registered to keep the count and the sum off the issue path. reads_i changes
  // only with clear_i, which empties both.
  logic req_pop;
  logic [ReqCountWidth-1:0] req_count_next;
  logic [ReqCountWidth-1:0] inflight_next;
  logic issue_ready_d;
  logic issue_ready_q;

  assign req_pop = rd_req_valid_o && rd_req_ready_i;

  always_comb begin
    if (clear_i) begin
      req_count_next = '0;
      inflight_next  = '0;
    end else begin
      req_count_next = req_count + ReqCountWidth'(req_push && req_in_ready) -
          ReqCountWidth'(req_pop);
      inflight_next = ReqCountWidth'(issue_i);
      for (int unsigned i = 0; i < Latency; i++) begin
        inflight_next = inflight_next + ReqCountWidth'(fill_q[i].valid);
      end
    end
  end

  assign issue_ready_d = !reads_i || (req_count_next + inflight_next < ReqCountWidth'(ReqDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ready_q <= 1'b1;
    end else begin
      issue_ready_q <= issue_ready_d;
    end
  end

  assign issue_ready_o = issue_ready_q;

  `ATD_ASSERT(IssueReadyMatches,
              issue_ready_q == (!reads_i || (req_count + inflight < ReqCountWidth'(ReqDepth))),
              clk_i, rst_ni)
  `ATD_ASSERT(ReadsHeldWithoutClear, !clear_i |=> $stable(reads_i), clk_i, rst_ni)

  // responses
  logic rsp_valid_q;
  rd_tag_t rsp_tag_q;
  ext_word_t rsp_data_q;
  buf_idx_t rsp_buf;
  step_idx_t rsp_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rd_rsp_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_rsp_valid_i) begin
      rsp_tag_q  <= rd_rsp_tag_i;
      rsp_data_q <= rd_rsp_data_i;
    end
  end

  assign {rsp_buf, rsp_idx} = rsp_tag_q;

  // entries still missing per buffer
  len_t rem_chan_q[NumWindowBufs];
  len_t rem_rsp_q [NumWindowBufs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_chan_q <= '{default: '0};
      rem_rsp_q  <= '{default: '0};
    end else if (clear_i) begin
      rem_chan_q <= '{default: '0};
      rem_rsp_q  <= '{default: '0};
    end else begin
      for (int unsigned b = 0; b < NumWindowBufs; b++) begin
        if (issue_i && issue_assign_i && issue_buf_i == buf_idx_t'(b)) begin
          rem_chan_q[b] <= issue_len_i;
          rem_rsp_q[b]  <= reads_i ? issue_len_i : '0;
        end else begin
          if (cap_q.valid && cap_q.buf_idx == buf_idx_t'(b)) begin
            rem_chan_q[b] <= rem_chan_q[b] - 1'b1;
          end
          if (rsp_valid_q && rsp_buf == buf_idx_t'(b)) begin
            rem_rsp_q[b] <= rem_rsp_q[b] - 1'b1;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < NumWindowBufs; b++) begin : gen_complete
    assign complete_o[b] = rem_chan_q[b] == '0 && rem_rsp_q[b] == '0;
  end

  // window buffers
  // every array goes into a macro in the macro build, however small, because in flops each
  // would take a thousand cells or more for little or no saving in area
  logic [ChanWidth-1:0] chan_rdata[NumWindowBufs];
  ext_word_t rsp_rdata[NumWindowBufs];

  for (genvar b = 0; b < NumWindowBufs; b++) begin : gen_buf
    logic re;
    logic [IdxWidth-1:0] raddr;

    always_comb begin
      re = 1'b0;
      raddr = '0;
      for (int unsigned p = 0; p < Ports; p++) begin
        if (rd_en_i[p] && !(p == 0 && rd_bnd_i) && rd_buf_i[p] == buf_idx_t'(b)) begin
          re = 1'b1;
          raddr = rd_idx_i[p][IdxWidth-1:0];
        end
      end
    end

    atd_ram_1r1w #(
        .Depth      (WindowLen),
        .Width      (ChanWidth),
        .MaxFlopBits(0)
    ) u_chan_ram (
        .clk_i  (clk_i),
        .we_i   (cap_q.valid && cap_q.buf_idx == buf_idx_t'(b)),
        .waddr_i(cap_q.idx[IdxWidth-1:0]),
        .wdata_i({
          cap_entry_q.x[LlrWidth-1:0], cap_entry_q.z[LlrWidth-1:0], cap_entry_q.addr
        }),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(chan_rdata[b])
    );

    atd_ram_1r1w #(
        .Depth      (WindowLen),
        .Width      ($bits(ext_word_t)),
        .MaxFlopBits(0)
    ) u_rsp_ram (
        .clk_i  (clk_i),
        .we_i   (rsp_valid_q && rsp_buf == buf_idx_t'(b)),
        .waddr_i(rsp_idx[IdxWidth-1:0]),
        .wdata_i(rsp_data_q),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rsp_rdata[b])
    );
  end

  // boundary buffer
  logic bnd_we_q;
  logic [IdxWidth-1:0] bnd_waddr_q;
  logic [BndWidth-1:0] bnd_wdata_q;
  logic [BndWidth-1:0] bnd_rdata;
  len_t bnd_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bnd_we_q <= 1'b0;
      bnd_count_q <= '0;
    end else if (clear_i) begin
      bnd_we_q <= 1'b0;
      bnd_count_q <= '0;
    end else begin
      bnd_we_q <= bnd_valid_i;
      if (bnd_we_q) begin
        bnd_count_q <= bnd_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bnd_valid_i) begin
      bnd_waddr_q <= bnd_idx_i;
      bnd_wdata_q <= {bnd_lsa_i, bnd_lz_i};
    end
  end

  atd_ram_1r1w #(
      .Depth      (WindowLen),
      .Width      (BndWidth),
      .MaxFlopBits(0)
  ) u_bnd_ram (
      .clk_i  (clk_i),
      .we_i   (bnd_we_q),
      .waddr_i(bnd_waddr_q),
      .wdata_i(bnd_wdata_q),
      .re_i   (rd_en_i[0] && rd_bnd_i),
      .raddr_i(rd_idx_i[0][IdxWidth-1:0]),
      .rdata_o(bnd_rdata)
  );

  assign {rd_bnd_lsa_o, rd_bnd_lz_o} = bnd_rdata;
  assign bnd_complete_o = bnd_count_q == bnd_len_i;

  // read data to each unit from the buffer it read last
  buf_idx_t sel_q[Ports];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '{default: '0};
    end else begin
      for (int unsigned p = 0; p < Ports; p++) begin
        if (rd_en_i[p]) begin
          sel_q[p] <= rd_buf_i[p];
        end
      end
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : gen_port
    logic [ChanWidth-1:0] chan_word;
    logic [LlrWidth-1:0] x_bits;
    logic [LlrWidth-1:0] z_bits;
    mem_addr_t addr;

    assign chan_word = chan_rdata[sel_q[p]];
    assign {x_bits, z_bits, addr} = chan_word;
    assign rd_entry_o[p] = '{
            x: llr_t'(signed'(x_bits)),
            z: llr_t'(signed'(z_bits)),
            addr: addr,
            rsp: rsp_rdata[sel_q[p]]
        };
  end

  // checks
  `ATD_ASSERT(FillOnlyKnownBuffers, issue_i |-> 32'(issue_buf_i) < NumWindowBufs, clk_i, rst_ni)
  `ATD_ASSERT(ReqQueueNeverFull, req_push |-> req_in_ready, clk_i, rst_ni)
  `ATD_ASSERT(ResponseToKnownBuffer, rsp_valid_q |-> 32'(rsp_buf) < NumWindowBufs, clk_i, rst_ni)
  `ATD_ASSERT(ResponseIndexInWindow, rsp_valid_q |-> 32'(rsp_idx) < WindowLen, clk_i, rst_ni)
  `ATD_ASSERT(ResponseAwaited, rsp_valid_q |-> rem_rsp_q[rsp_buf] != '0, clk_i, rst_ni)
  `ATD_ASSERT(ChannelAwaited, cap_q.valid |-> rem_chan_q[cap_q.buf_idx] != '0, clk_i, rst_ni)
  `ATD_ASSERT(BoundaryNotOverfilled, bnd_we_q |-> bnd_count_q < len_t'(WindowLen), clk_i, rst_ni)
  `ATD_ASSERT(
      OneReaderPerBuffer,
      !(rd_en_i[1] && rd_en_i[2] && rd_buf_i[1] == rd_buf_i[2]) && !(rd_en_i[0] && !rd_bnd_i && rd_en_i[1] && rd_buf_i[0] == rd_buf_i[1]) && !(rd_en_i[0] && !rd_bnd_i && rd_en_i[2] && rd_buf_i[0] == rd_buf_i[2]),
      clk_i, rst_ni)

`ifndef SYNTHESIS
  // every response must fill an entry whose read is still open
  logic [WindowLen-1:0] waiting_q[NumWindowBufs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '{default: '0};
    end else if (clear_i) begin
      waiting_q <= '{default: '0};
    end else begin
      if (req_push) begin
        waiting_q[cap_q.buf_idx][cap_q.idx[IdxWidth-1:0]] <= 1'b1;
      end
      if (rsp_valid_q) begin
        waiting_q[rsp_buf][rsp_idx[IdxWidth-1:0]] <= 1'b0;
      end
    end
  end

  `ATD_ASSERT(ResponseToWaitingEntry, rsp_valid_q |-> waiting_q[rsp_buf][rsp_idx[IdxWidth-1:0]],
              clk_i, rst_ni)
`endif

endmodule
