module atd_ldpc_app
  import atd_ldpc_pkg::*;
#(
    parameter int unsigned Lanes    = 96,
    parameter int unsigned LlrWidth = 8
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    output logic      [        NumBuffers-1:0] buf_free_o,
    // input stage
    input  logic                               load_start_i,
    input  logic                               load_done_i,
    input  logic                               load_cancel_i,
    input  buffer_t                            load_buffer_i,
    input  logic                               load_we_i,
    input  app_addr_t                          load_addr_i,
    input  logic      [Lanes*(LlrWidth+2)-1:0] load_wdata_i,
    // decode controller
    input  logic                               dec_start_i,
    input  logic                               dec_end_i,
    input  logic                               dec_free_i,
    input  buffer_t                            dec_buffer_i,
    // layer processor
    input  logic                               lpu_re_i,
    input  app_addr_t                          lpu_raddr_i,
    output logic      [Lanes*(LlrWidth+2)-1:0] lpu_rdata_o,
    input  logic                               lpu_we_i,
    input  app_addr_t                          lpu_waddr_i,
    input  logic      [Lanes*(LlrWidth+2)-1:0] lpu_wdata_i,
    // output stage
    input  logic                               drain_re_i,
    input  buffer_t                            drain_buffer_i,
    input  app_addr_t                          drain_raddr_i,
    output logic      [Lanes*(LlrWidth+2)-1:0] drain_rdata_o,
    input  logic                               drain_done_i
);

  `include "atd_assert.svh"

  localparam int unsigned WordWidth = Lanes * (LlrWidth + 2);

  typedef logic [WordWidth-1:0] word_t;

  typedef enum logic [2:0] {
    BufFree,
    BufLoading,
    BufLoaded,
    BufDecoding,
    BufDraining
  } buf_state_e;

  buf_state_e state_d[NumBuffers];
  buf_state_e state_q[NumBuffers];
  logic [NumBuffers-1:0] ram_we;
  app_addr_t ram_waddr[NumBuffers];
  word_t ram_wdata[NumBuffers];
  logic [NumBuffers-1:0] ram_re;
  app_addr_t ram_raddr[NumBuffers];
  word_t ram_rdata[NumBuffers];
  buffer_t lpu_sel_q;
  buffer_t drain_sel_q;

  for (genvar b = 0; b < NumBuffers; b++) begin : gen_buffer
    logic loading;
    logic draining;

    // ownership
    always_comb begin
      state_d[b] = state_q[b];
      unique case (state_q[b])
        BufFree: begin
          if (load_start_i && load_buffer_i == buffer_t'(b)) begin
            state_d[b] = BufLoading;
          end
        end
        BufLoading: begin
          if (load_cancel_i && load_buffer_i == buffer_t'(b)) begin
            state_d[b] = BufFree;
          end else if (load_done_i && load_buffer_i == buffer_t'(b)) begin
            state_d[b] = BufLoaded;
          end
        end
        BufLoaded: begin
          if (dec_start_i && dec_buffer_i == buffer_t'(b)) begin
            state_d[b] = BufDecoding;
          end
        end
        BufDecoding: begin
          if (dec_end_i && dec_buffer_i == buffer_t'(b)) begin
            state_d[b] = dec_free_i ? BufFree : BufDraining;
          end
        end
        BufDraining: begin
          if (drain_done_i && drain_buffer_i == buffer_t'(b)) begin
            state_d[b] = BufFree;
          end
        end
        default: state_d[b] = BufFree;
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[b] <= BufFree;
      end else begin
        state_q[b] <= state_d[b];
      end
    end

    assign buf_free_o[b] = state_q[b] == BufFree;
    assign loading = state_q[b] == BufLoading;
    assign draining = state_q[b] == BufDraining;

    // port steering
    assign ram_we[b] = loading ? load_we_i && load_buffer_i == buffer_t'(b) :
        lpu_we_i && dec_buffer_i == buffer_t'(b);
    assign ram_waddr[b] = loading ? load_addr_i : lpu_waddr_i;
    assign ram_wdata[b] = loading ? load_wdata_i : lpu_wdata_i;
    assign ram_re[b] = draining ? drain_re_i && drain_buffer_i == buffer_t'(b) :
        lpu_re_i && dec_buffer_i == buffer_t'(b);
    assign ram_raddr[b] = draining ? drain_raddr_i : lpu_raddr_i;

    atd_ram_1r1w #(
        .Depth(MaxColumns),
        .Width(WordWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_we[b]),
        .waddr_i(ram_waddr[b]),
        .wdata_i(ram_wdata[b]),
        .re_i   (ram_re[b]),
        .raddr_i(ram_raddr[b]),
        .rdata_o(ram_rdata[b])
    );

    // only the owner of a buffer reaches it
    `ATD_ASSERT(LoadWritesLoading, load_we_i && load_buffer_i == buffer_t'(b) |-> loading, clk_i,
                rst_ni)
    `ATD_ASSERT(LpuWritesDecoding,
                lpu_we_i && dec_buffer_i == buffer_t'(b) |-> state_q[b] == BufDecoding, clk_i,
                rst_ni)
    `ATD_ASSERT(LpuReadsDecoding,
                lpu_re_i && dec_buffer_i == buffer_t'(b) |-> state_q[b] == BufDecoding, clk_i,
                rst_ni)
    `ATD_ASSERT(DrainReadsDraining, drain_re_i && drain_buffer_i == buffer_t'(b) |-> draining,
                clk_i, rst_ni)

    // every change of state is one of the listed ones
    `ATD_ASSERT(StartFree, load_start_i && load_buffer_i == buffer_t'(b) |-> state_q[b] == BufFree,
                clk_i, rst_ni)
    `ATD_ASSERT(DoneLoading, load_done_i && load_buffer_i == buffer_t'(b) |-> loading, clk_i,
                rst_ni)
    `ATD_ASSERT(CancelLoading, load_cancel_i && load_buffer_i == buffer_t'(b) |-> loading, clk_i,
                rst_ni)
    `ATD_ASSERT(DecStartLoaded,
                dec_start_i && dec_buffer_i == buffer_t'(b) |-> state_q[b] == BufLoaded, clk_i,
                rst_ni)
    `ATD_ASSERT(DecEndDecoding,
                dec_end_i && dec_buffer_i == buffer_t'(b) |-> state_q[b] == BufDecoding, clk_i,
                rst_ni)
    `ATD_ASSERT(DrainDoneDraining, drain_done_i && drain_buffer_i == buffer_t'(b) |-> draining,
                clk_i, rst_ni)
    `ATD_ASSERT(LegalChange,
                state_q[b] != state_d[b] |-> (state_q[b] == BufFree && state_d[b] == BufLoading) || (state_q[b] == BufLoading && state_d[b] inside {BufLoaded, BufFree}) || (state_q[b] == BufLoaded && state_d[b] == BufDecoding) || (state_q[b] == BufDecoding && state_d[b] inside {BufDraining, BufFree}) || (state_q[b] == BufDraining && state_d[b] == BufFree),
                clk_i, rst_ni)
    `ATD_ASSERT(StateKnown,
                state_q[b] inside {BufFree, BufLoading, BufLoaded, BufDecoding, BufDraining}, clk_i,
                rst_ni)
  end

  // read data, steered by the buffer read in the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lpu_sel_q   <= '0;
      drain_sel_q <= '0;
    end else begin
      if (lpu_re_i) begin
        lpu_sel_q <= dec_buffer_i;
      end
      if (drain_re_i) begin
        drain_sel_q <= drain_buffer_i;
      end
    end
  end

  assign lpu_rdata_o   = ram_rdata[lpu_sel_q];
  assign drain_rdata_o = ram_rdata[drain_sel_q];

  `ATD_ASSERT(NoCancelAndDone, !(load_cancel_i && load_done_i), clk_i, rst_ni)

  `ATD_COVER(BothBuffersBusy, buf_free_o == '0, clk_i, rst_ni)
  `ATD_COVER(LoadCancelled, load_cancel_i, clk_i, rst_ni)
  `ATD_COVER(DrainBesideDecode, drain_re_i && lpu_re_i, clk_i, rst_ni)
  `ATD_COVER(LoadBesideDrain, load_we_i && drain_re_i, clk_i, rst_ni)

endmodule
