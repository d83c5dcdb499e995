module atd_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    // largest array kept in flops in the macro build, whose flow refuses any above the default
    parameter int unsigned MaxFlopBits = 4096
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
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

  // fakeram7 macros in the order of the case below, sizes from their lef views
  localparam int unsigned NumKinds = 9;
  localparam macro_kind_t Kinds[NumKinds] = '{
      '{depth: 2048, width: 39, size_x_nm: 20330, size_y_nm: 166600},
      '{depth: 256, width: 256, size_x_nm: 33250, size_y_nm: 84000},
      '{depth: 256, width: 32, size_x_nm: 8360, size_y_nm: 42000},
      '{depth: 256, width: 34, size_x_nm: 8930, size_y_nm: 42000},
      '{depth: 128, width: 64, size_x_nm: 16720, size_y_nm: 21600},
      '{depth: 64, width: 256, size_x_nm: 33250, size_y_nm: 46800},
      '{depth: 64, width: 21, size_x_nm: 5510, size_y_nm: 11200},
      '{depth: 64, width: 25, size_x_nm: 13110, size_y_nm: 6000},
      '{depth: 64, width: 28, size_x_nm: 14630, size_y_nm: 6000}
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

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowSelWidth-1:0] row_sel;
    logic [RowSelWidth-1:0] row_sel_q;
    logic [RowBits-1:0] macro_wdata;
    logic [RowBits-1:0] row_rdata[Rows];
    logic [Width-1:0] read_data;
    logic [Width-1:0] hold_q;
    logic read_q;

    assign macro_addr  = MacroAddrWidth'(addr_i);
    assign macro_wdata = RowBits'(wdata_i);

    if (Rows > 1) begin : gen_row_sel
      assign row_sel = RowSelWidth'(addr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : gen_single_row
      assign row_sel = '0;
    end

    // depth and width tiles
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_en;

      assign row_en = en_i && (row_sel == RowSelWidth'(row));

      for (genvar col = 0; col < Cols; col++) begin : gen_col
        case (Kind)
          0: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[col*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
            );
          end
          1: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[col*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
            );
          end
          2: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[col*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
            );
          end
          3: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[col*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
            );
          end
          4: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[col*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
            );
          end
          5: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[col*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
            );
          end
          6: begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[col*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
            );
          end
          7: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[col*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
            );
          end
          default:
          begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[col*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
            );
          end
        endcase
      end
    end

    // read data
    // the macro output is only defined in the cycle after a read, so the last word read is
    // held in flops to keep rdata_o stable across idle and write cycles as the array does
    always_ff @(posedge clk_i) begin
      read_q <= en_i && !we_i;
      if (en_i && !we_i) begin
        row_sel_q <= row_sel;
      end
      if (read_q) begin
        hold_q <= read_data;
      end
    end

    assign read_data = row_rdata[row_sel_q][Width-1:0];
    assign rdata_o   = read_q ? read_data : hold_q;

  end else begin : gen_flops

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end

endmodule
