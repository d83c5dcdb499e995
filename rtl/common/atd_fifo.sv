module atd_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [          Width-1:0] in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [          Width-1:0] out_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  `include "atd_assert.svh"

  localparam int unsigned PtrWidth = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  if (Depth < 1) begin : gen_depth_check
    $error("atd_fifo: Depth must be at least 1");
  end

  logic [Width-1:0] data_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_d, wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_d, rd_ptr_q;
  logic [CountWidth-1:0] count_d, count_q;
  logic full;
  logic push;
  logic pop;
  logic stalled;

  // handshakes
  assign full = count_q == CountWidth'(Depth);
  assign in_ready_o = !full;
  assign out_valid_o = count_q != '0;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign stalled = out_valid_o && !out_ready_i && !clear_i;

  assign out_data_o = data_q[rd_ptr_q];
  assign count_o = count_q;

  // pointers and count
  // a beat accepted in the same cycle as clear_i is dropped with the rest
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    if (clear_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      count_d  = '0;
    end else begin
      if (push) begin
        wr_ptr_d = wr_ptr_q == LastPtr ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_d = rd_ptr_q == LastPtr ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_d = count_q + 1'b1;
      end else if (pop && !push) begin
        count_d = count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      data_q[wr_ptr_q] <= in_data_i;
    end
  end

  // checks
  `ATD_ASSERT(NoPushWhenFull, !(push && full), clk_i, rst_ni)
  `ATD_ASSERT(NoPopWhenEmpty, !(pop && count_q == '0), clk_i, rst_ni)
  `ATD_ASSERT(CountInRange, 32'(count_q) <= Depth, clk_i, rst_ni)
  `ATD_ASSERT(WritePtrInRange, 32'(wr_ptr_q) < Depth, clk_i, rst_ni)
  `ATD_ASSERT(ReadPtrInRange, 32'(rd_ptr_q) < Depth, clk_i, rst_ni)
  `ATD_ASSERT(OutputHeld, stalled |=> out_valid_o && $stable(out_data_o), clk_i, rst_ni)

`ifndef SYNTHESIS
  // one entry at a time is followed to the output
  logic track_q;
  logic [Width-1:0] track_data_q;
  logic [CountWidth-1:0] track_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_data_q <= '0;
      track_ahead_q <= '0;
    end else if (clear_i) begin
      track_q <= 1'b0;
    end else if (!track_q && push) begin
      track_q <= 1'b1;
      track_data_q <= in_data_i;
      track_ahead_q <= count_q - CountWidth'(pop);
    end else if (track_q && pop) begin
      track_q <= track_ahead_q != '0;
      track_ahead_q <= track_ahead_q - 1'b1;
    end
  end

  `ATD_ASSERT(TrackedStillQueued, track_q |-> track_ahead_q < count_q, clk_i, rst_ni)
  `ATD_ASSERT(TrackedLeavesInOrder,
              track_q && track_ahead_q == '0 |-> out_valid_o && out_data_o == track_data_q, clk_i,
              rst_ni)
`endif

endmodule
