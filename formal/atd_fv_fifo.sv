module atd_fv_fifo #(
    parameter int unsigned Width = 4,
    parameter int unsigned Depth = 3
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clear_i,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             pick_first_i,
    input logic             pick_second_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef enum logic [1:0] {
    Free,
    Held,
    Popped
  } track_e;

  logic in_ready;
  logic out_valid;
  logic [Width-1:0] out_data;
  logic [CountWidth-1:0] count;
  logic push;
  logic pop;
  logic started_q;

  atd_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // reset in the first cycle only
  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // two tracked entries, the second pushed after the first
  track_e first_q, second_q;
  logic [Width-1:0] first_data_q, second_data_q;
  logic [CountWidth-1:0] first_ahead_q, second_ahead_q;
  logic take_first, take_second;

  assign take_first  = push && !clear_i && pick_first_i && first_q == Free;
  assign take_second = push && !clear_i && pick_second_i && first_q != Free && second_q == Free &&
                       !take_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= Free;
      second_q <= Free;
      first_data_q <= '0;
      second_data_q <= '0;
      first_ahead_q <= '0;
      second_ahead_q <= '0;
    end else if (clear_i) begin
      first_q  <= Free;
      second_q <= Free;
    end else begin
      if (take_first) begin
        first_q <= Held;
        first_data_q <= in_data_i;
        first_ahead_q <= count - CountWidth'(pop);
      end else if (first_q == Held && pop) begin
        if (first_ahead_q == '0) begin
          first_q <= Popped;
        end else begin
          first_ahead_q <= first_ahead_q - 1'b1;
        end
      end

      if (take_second) begin
        second_q <= Held;
        second_data_q <= in_data_i;
        second_ahead_q <= count - CountWidth'(pop);
      end else if (second_q == Held && pop) begin
        if (second_ahead_q == '0) begin
          second_q <= Popped;
        end else begin
          second_ahead_q <= second_ahead_q - 1'b1;
        end
      end
    end
  end

  // checks
  always_comb begin
    if (rst_ni) begin
      assert (32'(count) <= Depth);
      assert (in_ready == (32'(count) < Depth));
      assert (out_valid == (count != '0));

      if (first_q == Held) begin
        assert (first_ahead_q < count);
      end
      if (second_q == Held) begin
        assert (second_ahead_q < count);
      end
      if (first_q == Held && first_ahead_q == '0) begin
        assert (out_data == first_data_q);
      end
      if (second_q == Held && second_ahead_q == '0) begin
        assert (out_data == second_data_q);
      end
      if (second_q != Free) begin
        assert (first_q != Free);
      end
      if (first_q == Held && second_q == Held) begin
        assert (first_ahead_q < second_ahead_q);
      end
    end
  end

endmodule
