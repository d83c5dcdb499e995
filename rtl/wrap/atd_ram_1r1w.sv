module atd_ram_1r1w #(
    parameter int unsigned Depth       = 256,
    parameter int unsigned Width       = 32,
    // clear where every word is taken in the cycle after its read, to leave out the hold flops
    parameter bit          HoldRead    = 1'b1,
    // largest array kept in flops in the macro build, whose flow refuses any above the default
    parameter int unsigned MaxFlopBits = 4096
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

`ifdef ATD_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  localparam bit UseMacros = MacroBuild && Depth * Width > MaxFlopBits;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x_nm;
    int unsigned size_y_nm;
  } macro_kind_t;

  // fakeregfile macros in the order of the case below, sizes from their lef views
  localparam int unsigned NumKinds = 3;
  localparam macro_kind_t Kinds[NumKinds] = '{
      '{depth: 128, width: 64, size_x_nm: 8360, size_y_nm: 33600},
      '{depth: 64, width: 64, size_x_nm: 8360, size_y_nm: 28000},
      '{depth: 32, width: 46, size_x_nm: 6080, size_y_nm: 16800}
  };

  // must match MACRO_PLACE_HALO in syn/config.mk
  localparam int unsigned HaloNm = 2000;

  localparam int unsigned AreaMarginPercent = 5;

  // the fewest macros among the tilings within a few percent of the least area, halos
  // included, because such small area differences do not pay for more macros to place and
  // more read data to multiplex
  function automatic int unsigned best_kind();
    int unsigned tiles[NumKinds];
    longint unsigned area[NumKinds];
    longint unsigned least_area;
    int unsigned best;
    least_area = '1;
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      tiles[kind] = ((Depth + Kinds[kind].depth - 1) / Kinds[kind].depth) *
          ((Width + Kinds[kind].width - 1) / Kinds[kind].width);
      area[kind] = 64'(tiles[kind]) * 64'(Kinds[kind].size_x_nm + 2 * HaloNm) *
          64'(Kinds[kind].size_y_nm + 2 * HaloNm);
      if (area[kind] < least_area) begin
        least_area = area[kind];
      end
    end
    best = NumKinds;
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      if (area[kind] * 100 <= least_area * 64'(100 + AreaMarginPercent)) begin
        if (best == NumKinds || tiles[kind] < tiles[best] ||
            (tiles[kind] == tiles[best] && area[kind] < area[best])) begin
          best = kind;
        end
      end
    end
    return best;
  endfunction

  if (UseMacros) begin : gen_macros

    localparam int unsigned AddrWidth = $clog2(Depth);
    localparam int unsigned Kind = best_kind();
    localparam int unsigned MacroDepth = Kinds[Kind].depth;
    localparam int unsigned MacroWidth = Kinds[Kind].width;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowSelWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned RowBits = Cols * MacroWidth;

    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [RowSelWidth-1:0] write_row;
    logic [RowSelWidth-1:0] read_row;
    logic [RowSelWidth-1:0] read_row_q;
    logic [RowBits-1:0] macro_wdata;
    logic [RowBits-1:0] row_rdata[Rows];
    logic [Width-1:0] read_data;

    assign macro_waddr = MacroAddrWidth'(waddr_i);
    assign macro_raddr = MacroAddrWidth'(raddr_i);
    assign macro_wdata = RowBits'(wdata_i);

    if (Rows > 1) begin : gen_row_sel
      assign write_row = RowSelWidth'(waddr_i[AddrWidth-1:MacroAddrWidth]);
      assign read_row  = RowSelWidth'(raddr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : gen_single_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // depth and width tiles
    // the wrapper relies on the macro returning the old word when the address being read is
    // written in the same cycle
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (write_row == RowSelWidth'(row));
      assign row_re = re_i && (read_row == RowSelWidth'(row));

      for (genvar col = 0; col < Cols; col++) begin : gen_col
        case (Kind)
          0: begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata[col*MacroWidth+:MacroWidth]),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[row][col*MacroWidth+:MacroWidth])
            );
          end
          1: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata[col*MacroWidth+:MacroWidth]),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[row][col*MacroWidth+:MacroWidth])
            );
          end
          default:
          begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata[col*MacroWidth+:MacroWidth]),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[row][col*MacroWidth+:MacroWidth])
            );
          end
        endcase
      end
    end

    // read data
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign read_data = row_rdata[read_row_q][Width-1:0];

    // the macro output is only defined in the cycle after a read, so the last word read is
    // held in flops to keep rdata_o stable while re_i is low as the array does
    if (HoldRead) begin : gen_hold
      logic [Width-1:0] hold_q;
      logic read_q;

      always_ff @(posedge clk_i) begin
        read_q <= re_i;
        if (read_q) begin
          hold_q <= read_data;
        end
      end

      assign rdata_o = read_q ? read_data : hold_q;
    end else begin : gen_no_hold
      assign rdata_o = read_data;
    end

  end else begin : gen_flops

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // a read of the address written in the same cycle returns the old word
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end

  end

endmodule
