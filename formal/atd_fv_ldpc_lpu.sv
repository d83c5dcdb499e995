module atd_fv_ldpc_lpu
  import atd_ldpc_pkg::*;
#(
    parameter int unsigned Lanes = 4,
    parameter int unsigned LlrWidth = 5,
    parameter int unsigned Flight = 4,
    parameter int unsigned RetireWait = 8
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input lpu_cfg_t                           cfg_i,
    input logic                               issue_valid_i,
    input lpu_issue_t                         issue_i,
    input logic                               suppress_i,
    input logic       [Lanes*(LlrWidth+2)-1:0] app_rdata_i
);

  localparam int unsigned SlotWidth = $clog2(Flight);
  localparam int unsigned CountWidth = $clog2(Flight + 1);
  localparam int unsigned LayerCountWidth = $clog2(Flight + FinalDepth + 2);
  localparam int unsigned WaitWidth = $clog2(RetireWait + 2);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [LayerCountWidth-1:0] layer_count_t;

  logic app_re;
  app_addr_t app_raddr;
  logic app_we;
  app_addr_t app_waddr;
  logic [Lanes*(LlrWidth+2)-1:0] app_wdata;
  logic retire_valid;
  column_t retire_column;
  logic retire_changed;
  logic layer_write;
  logic check_valid;
  logic [LaneCountWidth-1:0] check_fails;
  logic started_q;

  atd_ldpc_lpu #(
      .Lanes   (Lanes),
      .LlrWidth(LlrWidth)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .issue_valid_i   (issue_valid_i),
      .issue_i         (issue_i),
      .suppress_i      (suppress_i),
      .app_re_o        (app_re),
      .app_raddr_o     (app_raddr),
      .app_rdata_i     (app_rdata_i),
      .app_we_o        (app_we),
      .app_waddr_o     (app_waddr),
      .app_wdata_o     (app_wdata),
      .retire_valid_o  (retire_valid),
      .retire_column_o (retire_column),
      .retire_changed_o(retire_changed),
      .layer_write_o   (layer_write),
      .check_valid_o   (check_valid),
      .check_fails_o   (check_fails)
  );

  // reset in the first cycle only
  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // issued entries not yet retired, oldest at the head
  // A layer closes with its last entry, or when suppress rises while it is open, and the
  // close is marked on the youngest entry, which cannot have retired before its layer closed.
  column_t column_q[Flight];
  logic [Flight-1:0] first_q;
  logic [Flight-1:0] closes_q;
  logic [SlotWidth-1:0] head_q;
  logic [SlotWidth-1:0] tail;
  logic [SlotWidth-1:0] youngest;
  count_t count_q;
  logic open_q;
  logic close;
  logic suppress_close;
  layer_count_t unwritten_q;
  layer_count_t unchecked_q;
  layer_count_t written_q;
  logic retire_first;

  assign tail = head_q + SlotWidth'(count_q);
  assign youngest = tail - 1'b1;
  assign suppress_close = suppress_i && open_q && !issue_valid_i;
  assign close = (issue_valid_i && issue_i.last) || suppress_close;
  assign retire_first = retire_valid && first_q[head_q];

  // suppress falls only once the layer processor has drained, as at the end of an abort
  logic suppress_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      suppress_q <= 1'b0;
    end else begin
      suppress_q <= suppress_i;
    end
  end

  always_comb begin
    if (rst_ni && suppress_q && !suppress_i) begin
      assume (count_q == '0 && unwritten_q == '0 && unchecked_q == '0);
    end
  end

  // environment: the issue rules that the controller keeps
  always_comb begin
    if (rst_ni) begin
      if (issue_valid_i) begin
        assume (!suppress_i);
        assume (issue_i.first == !open_q);
        assume (!(issue_i.first && issue_i.last));
        assume (32'(count_q) - 32'(retire_valid) < Flight);
        if (issue_i.first) begin
          assume (32'(unwritten_q) - 32'(layer_write) < FinalDepth);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Flight; i++) begin
        column_q[i] <= '0;
      end
      first_q <= '0;
      closes_q <= '0;
      head_q <= '0;
      count_q <= '0;
      open_q <= 1'b0;
      unwritten_q <= '0;
      unchecked_q <= '0;
      written_q <= '0;
    end else begin
      if (suppress_close) begin
        closes_q[youngest] <= 1'b1;
      end
      if (issue_valid_i) begin
        column_q[tail] <= issue_i.column;
        first_q[tail]  <= issue_i.first;
        closes_q[tail] <= issue_i.last;
      end
      if (retire_valid) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + count_t'(issue_valid_i) - count_t'(retire_valid);
      if (issue_valid_i) begin
        open_q <= !issue_i.last;
      end else if (close) begin
        open_q <= 1'b0;
      end
      unwritten_q <= unwritten_q + layer_count_t'(close) - layer_count_t'(layer_write);
      unchecked_q <= unchecked_q + layer_count_t'(close) - layer_count_t'(check_valid);
      written_q   <= written_q + layer_count_t'(layer_write) - layer_count_t'(retire_first);
    end
  end

  // cycles the oldest entry has waited for its retire since its layer closed
  logic head_closed;
  logic [WaitWidth-1:0] wait_q;

  always_comb begin
    head_closed = 1'b0;
    for (int unsigned k = 0; k < Flight; k++) begin
      if (k < 32'(count_q) && closes_q[head_q+SlotWidth'(k)]) begin
        head_closed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (head_closed && !retire_valid && 32'(wait_q) <= RetireWait) begin
      wait_q <= wait_q + 1'b1;
    end else if (!head_closed || retire_valid) begin
      wait_q <= '0;
    end
  end

`ifdef FV_INDUCTION
  // strengthening for k-induction, tying the layer processor's state to the queue
  localparam int unsigned Places = 5 + Flight + 4;
  localparam int unsigned ColumnLsb = ShiftWidth + PositionWidth;
  localparam int unsigned FifoAddrWidth = $clog2(QFifoDepth);

  logic [Places-1:0] place_valid;
  column_t place_column[Places];
  logic [Places-1:0] place_first;
  logic [Places-1:0] place_last;
  logic [Places-1:0] place_staged;
  logic [FifoAddrWidth:0] fill;
  int unsigned popped;
  int unsigned left;
  int unsigned pushed;
  int unsigned staged;
  int unsigned base;
  int unsigned accumulated;
  int unsigned closed_waiting;
  int unsigned rank;
  logic closing;

  assign fill = u_dut.u_write.wr_ptr_q - u_dut.u_write.rd_ptr_q;
  assign closing = u_dut.u_read.close_q != '0;

  // places from the oldest: w3 to w1, head, ram output, ram slots, r4 to r1
  always_comb begin
    place_valid = '0;
    place_first = '0;
    place_last = '0;
    place_staged = '0;
    for (int unsigned i = 0; i < Places; i++) begin
      place_column[i] = '0;
    end
    for (int unsigned s = 3; s >= 1; s--) begin
      place_valid[3-s] = u_dut.u_write.valid_q[s];
      place_column[3-s] = u_dut.u_write.column_q[s];
    end
    place_valid[3] = u_dut.u_write.head_valid_q;
    place_column[3] = u_dut.u_write.head_meta_q.column;
    place_valid[4] = u_dut.u_write.mid_valid_q;
    place_column[4] = u_dut.u_write.u_meta_fifo.rdata_o[ColumnLsb+:ColumnWidth];
    for (int unsigned k = 0; k < Flight; k++) begin
      place_valid[5+k] = 32'(fill) > k;
      place_column[5+k] = u_dut.u_write.u_meta_fifo.gen_flops.mem_q[
          u_dut.u_write.rd_ptr_q[FifoAddrWidth-1:0]+FifoAddrWidth'(k)][ColumnLsb+:ColumnWidth];
    end
    for (int unsigned s = 4; s >= 1; s--) begin
      place_valid[5+Flight+4-s] = u_dut.u_read.valid_q[s];
      place_column[5+Flight+4-s] = u_dut.u_read.stage_q[s].column;
      place_first[5+Flight+4-s] = u_dut.u_read.stage_q[s].first;
      place_last[5+Flight+4-s] = u_dut.u_read.stage_q[s].last;
      place_staged[5+Flight+4-s] = 1'b1;
    end

    popped = 32'(u_dut.u_write.valid_q[3]) + 32'(u_dut.u_write.valid_q[2]) +
        32'(u_dut.u_write.valid_q[1]);
    left = 32'(u_dut.u_write.left_q);
    pushed = 32'(u_dut.u_write.head_valid_q) + 32'(u_dut.u_write.mid_valid_q) + 32'(fill);
    staged = 32'(u_dut.u_read.valid_q[4]) + 32'(u_dut.u_read.valid_q[3]) +
        32'(u_dut.u_read.valid_q[2]) + 32'(u_dut.u_read.valid_q[1]);
    base = popped + left;
    for (int unsigned j = 0; j < FinalDepth; j++) begin
      if (j < 32'(u_dut.u_final.fill_q)) begin
        base = base + 32'(u_dut.u_final.slot_q[u_dut.u_final.rd_slot_q+1'(j)].degree);
      end
    end
    if (u_dut.u_read.done_q) begin
      base = base + 32'(u_dut.u_read.degree_q);
    end
    accumulated = popped + pushed - base;
    closed_waiting = 0;
    for (int unsigned k = 0; k < Flight; k++) begin
      if (k >= base && k < 32'(count_q) && closes_q[head_q+SlotWidth'(k)]) begin
        closed_waiting = closed_waiting + 1;
      end
    end
  end

  // cycles the oldest entry still needs once its layer has closed
  always_comb begin
    rank = 0;
    if (u_dut.u_write.valid_q[3]) begin
      rank = 0;
    end else if (u_dut.u_write.valid_q[2]) begin
      rank = 1;
    end else if (u_dut.u_write.valid_q[1]) begin
      rank = 2;
    end else if (left != 0) begin
      rank = 3;
    end else if (u_dut.u_final.fill_q != '0 || u_dut.u_read.done_q) begin
      rank = 4;
    end else begin
      for (int unsigned s = 1; s <= 4; s++) begin
        if (u_dut.u_read.close_q[s] || (u_dut.u_read.valid_q[s] && u_dut.u_read.stage_q[s].last)) begin
          rank = 9 - s;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // the queue against the places, in order
      automatic int unsigned index = 0;
      for (int unsigned i = 0; i < Places; i++) begin
        if (place_valid[i]) begin
          assert (index < 32'(count_q));
          assert (place_column[i] == column_q[head_q+SlotWidth'(index)]);
          if (place_staged[i]) begin
            assert (place_first[i] == first_q[head_q+SlotWidth'(index)]);
            assert (!(place_first[i] && place_last[i]));
            if (place_last[i]) begin
              assert (closes_q[head_q+SlotWidth'(index)]);
            end else if (closes_q[head_q+SlotWidth'(index)]) begin
              assert (closing && 32'(index) + 1 == 32'(count_q));
            end
          end
          index = index + 1;
        end
      end
      assert (index == 32'(count_q));
      assert (32'(fill) <= Flight);
      assert (32'(count_q) <= Flight);
      assert (popped + pushed + staged == 32'(count_q));
      for (int unsigned k = 1; k < Flight; k++) begin
        if (k < 32'(count_q)) begin
          assert (first_q[head_q+SlotWidth'(k)] == closes_q[head_q+SlotWidth'(k-1)]);
        end
      end
      for (int unsigned k = 0; k < Flight; k++) begin
        if (k < 32'(count_q) && first_q[head_q+SlotWidth'(k)] && closes_q[head_q+SlotWidth'(k)])
            begin
          assert (suppress_q && k + 1 == 32'(count_q));
        end
      end
      if (count_q == '0) begin
        assert (!open_q);
      end else begin
        assert (open_q == !closes_q[head_q+SlotWidth'(count_q-1'b1)]);
      end
      assert (u_dut.u_read.open_q == open_q);

      // write layer, finalized layers and the layer being accumulated
      assert (base <= popped + pushed);
      assert (u_dut.u_write.take_q == (left != 0 && first_q[head_q+SlotWidth'(popped)]));
      if (left == 0 && popped < 32'(count_q)) begin
        assert (first_q[head_q+SlotWidth'(popped)]);
      end
      for (int unsigned k = 0; k < Flight; k++) begin
        if (k >= popped && k < base) begin
          assert (k < 32'(count_q));
        end
      end
      if (accumulated != 0) begin
        assert (accumulated == 32'(u_dut.u_read.degree_q));
      end

      // an entry that the write side takes reaches the head register in time: the head costs
      // nothing, the ram output a cycle and ram slot k two cycles more
      begin
        automatic int unsigned offset = 0;
        for (int unsigned i = 3; i < 5 + Flight; i++) begin
          if (place_valid[i]) begin
            if (popped + offset < base) begin
              assert (i - 3 <= offset + 32'(left == 0));
            end
            offset = offset + 1;
          end
        end
      end
      if (left == 0 && popped != 0) begin
        assert (closes_q[head_q+SlotWidth'(popped-1)]);
      end
      if (u_dut.u_read.done_q) begin
        assert (u_dut.u_read.degree_q != '0);
      end

      // layer ends: the write layer, each finalized layer, and only a suppress close in the
      // layer being accumulated
      begin
        automatic int unsigned finish = popped + left;
        automatic int unsigned start = popped;
        automatic logic [Flight-1:0] ends = '0;
        if (left != 0) begin
          ends[finish-1] = 1'b1;
        end
        for (int unsigned j = 0; j < FinalDepth; j++) begin
          if (j < 32'(u_dut.u_final.fill_q)) begin
            assert (u_dut.u_final.slot_q[u_dut.u_final.rd_slot_q+1'(j)].degree != '0);
            finish = finish + 32'(u_dut.u_final.slot_q[u_dut.u_final.rd_slot_q+1'(j)].degree);
            ends[finish-1] = 1'b1;
          end
        end
        if (u_dut.u_read.done_q) begin
          finish = finish + 32'(u_dut.u_read.degree_q);
          ends[finish-1] = 1'b1;
        end
        for (int unsigned k = 0; k < Flight; k++) begin
          if (k >= start && k < base) begin
            assert (closes_q[head_q+SlotWidth'(k)] == ends[k]);
          end
          if (k >= base && k < popped + pushed && closes_q[head_q+SlotWidth'(k)]) begin
            assert (closing && k + 1 == 32'(count_q));
          end
        end
      end
      begin
        automatic int unsigned firsts = 0;
        for (int unsigned k = 0; k < Flight; k++) begin
          if (k < popped && first_q[head_q+SlotWidth'(k)]) begin
            firsts = firsts + 1;
          end
        end
        assert (32'(written_q) == firsts);
      end
      assert (32'(u_dut.u_final.fill_q) <= FinalDepth);
      assert (u_dut.u_final.wr_slot_q == u_dut.u_final.rd_slot_q + u_dut.u_final.fill_q[0]);
      assert (32'(unwritten_q) + 32'(open_q) <= FinalDepth);
      assert (32'(unwritten_q) == 32'(u_dut.u_write.take_q) + 32'(u_dut.u_final.fill_q) +
              32'(u_dut.u_read.done_q) + closed_waiting);
      assert (32'(unchecked_q) == 32'(u_dut.u_final.count_valid_q[0]) +
              32'(u_dut.u_final.count_valid_q[1]) + 32'(u_dut.u_final.count_valid_q[2]) +
              32'(u_dut.u_read.done_q) + closed_waiting);

      // suppress closes
      begin
        automatic int unsigned pending = 0;
        for (int unsigned s = 1; s <= 4; s++) begin
          pending = pending + 32'(u_dut.u_read.close_q[s]) +
              32'(u_dut.u_read.valid_q[s] && u_dut.u_read.stage_q[s].last);
        end
        assert (closed_waiting == pending);
      end
      if (closing) begin
        assert (suppress_q);
        assert (base < 32'(count_q));
        assert (closes_q[head_q+SlotWidth'(count_q-1'b1)]);
        assert (!open_q);
        assert ((u_dut.u_read.close_q & (u_dut.u_read.close_q - 1'b1)) == '0);
        for (int unsigned s = 1; s <= 4; s++) begin
          if (u_dut.u_read.close_q[s]) begin
            for (int unsigned r = 1; r <= s; r++) begin
              assert (!u_dut.u_read.valid_q[r]);
            end
          end
        end
      end

      // retire bound
      if (head_closed) begin
        assert (32'(wait_q) + rank <= RetireWait);
      end else begin
        assert (wait_q == '0);
      end
    end
  end
`endif

`ifdef FV_COVER
  // traces that show the cases the checks are about
  logic aborted_retire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_retire_q <= 1'b0;
    end else if (retire_valid && suppress_i && closes_q[head_q] && count_q == count_t'(1)) begin
      aborted_retire_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (retire_valid && count_q == count_t'(Flight));
      cover (retire_valid && issue_valid_i && issue_i.first);
      cover (32'(unwritten_q) == FinalDepth);
      cover (u_dut.u_write.w0_valid && u_dut.u_write.take);
      cover (retire_valid && suppress_i && open_q);
      cover (aborted_retire_q && !suppress_i && issue_valid_i);
      cover (retire_valid && 32'(wait_q) == RetireWait);
    end
  end
`endif

  // checks
  always_comb begin
    if (rst_ni) begin
      // reads at issue
      assert (app_re == issue_valid_i);
      if (issue_valid_i) begin
        assert (app_raddr == app_addr_t'(issue_i.column));
      end

      // writes in issue order, each entry once
      if (retire_valid) begin
        assert (count_q != '0);
        assert (retire_column == column_q[head_q]);
      end
      assert (app_we == (retire_valid && !suppress_i));
      if (app_we) begin
        assert (app_waddr == app_addr_t'(retire_column));
      end

      // layers reported once each, a layer's entries written after its layer_write
      if (layer_write) begin
        assert (unwritten_q != '0);
      end
      if (check_valid) begin
        assert (unchecked_q != '0);
      end
      if (retire_first) begin
        assert (written_q != '0);
      end

      // retire bound once the layer has closed
      assert (32'(wait_q) <= RetireWait);
    end
  end

endmodule
