// Single-port RAM wrapper

module mcb_ram_sp #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer AddrW = $clog2(DEPTH);

  // The synthesis config defines MCB_ASAP7 to map arrays over FlopLimit bits to fakeram macros.
  // Every other build, simulation included, keeps the behavioural array.
`ifdef MCB_ASAP7
  localparam integer FlopLimit = 4096;
  localparam integer UseMacro = (DEPTH * WIDTH > FlopLimit) ? 1 : 0;
`else
  localparam integer UseMacro = 0;
`endif

  // Macro shapes
  localparam integer MacroCount = 9;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 64;
        1: macro_depth = 64;
        2: macro_depth = 64;
        3: macro_depth = 128;
        4: macro_depth = 256;
        5: macro_depth = 256;
        6: macro_depth = 256;
        7: macro_depth = 64;
        default: macro_depth = 2048;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 21;
        1: macro_width = 25;
        2: macro_width = 28;
        3: macro_width = 64;
        4: macro_width = 32;
        5: macro_width = 34;
        6: macro_width = 256;
        7: macro_width = 256;
        default: macro_width = 39;
      endcase
    end
  endfunction

  // Footprint in 0.01 um2 with the 2 um placement halo on every side
  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 14455;
        1: macro_area = 17110;
        2: macro_area = 18630;
        3: macro_area = 53043;
        4: macro_area = 56856;
        5: macro_area = 59478;
        6: macro_area = 327800;
        7: macro_area = 189230;
        default: macro_area = 415070;
      endcase
    end
  endfunction

  function integer tile_count;
    input integer index;
    input integer depth;
    input integer width;
    begin
      tile_count = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
          ((width + macro_width(index) - 1) / macro_width(index));
    end
  endfunction

  // Pick the macro with the smallest total footprint, then the fewest tiles
  function integer pick_macro;
    input integer depth;
    input integer width;
    integer index;
    integer best;
    integer area;
    integer best_area;
    begin
      best = 0;
      best_area = tile_count(0, depth, width) * macro_area(0);
      for (index = 1; index < MacroCount; index = index + 1) begin
        area = tile_count(index, depth, width) * macro_area(index);
        if (area < best_area || (area == best_area && tile_count(
                index, depth, width
            ) < tile_count(
                best, depth, width
            ))) begin
          best = index;
          best_area = area;
        end
      end
      pick_macro = best;
    end
  endfunction

  generate
    if (UseMacro == 0) begin : g_array

      // Behavioural array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macro

      localparam integer Macro = pick_macro(DEPTH, WIDTH);
      localparam integer MacroDepth = macro_depth(Macro);
      localparam integer MacroWidth = macro_width(Macro);
      localparam integer MacroAddrW = $clog2(MacroDepth);
      localparam integer Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
      localparam integer Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
      localparam integer PadW = Cols * MacroWidth;
      localparam integer RowW = (AddrW > MacroAddrW) ? AddrW - MacroAddrW : 1;

      wire [MacroAddrW-1:0] macro_addr;
      wire [      RowW-1:0] row_sel;
      reg  [      RowW-1:0] row_sel_q;
      wire [      PadW-1:0] wdata_pad;
      wire [ Rows*PadW-1:0] rdata_all;

      // Split the address into row and macro address
      if (AddrW > MacroAddrW) begin : g_rows
        assign macro_addr = addr[MacroAddrW-1:0];
        assign row_sel = addr[AddrW-1:MacroAddrW];
      end else begin : g_one_row
        assign macro_addr = {{(MacroAddrW - AddrW) {1'b0}}, addr};
        assign row_sel = 1'b0;
      end

      // Pad the write data to whole macros
      if (PadW > WIDTH) begin : g_pad
        assign wdata_pad = {{(PadW - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      // Remember the row of the last read
      always @(posedge clk) begin
        if (ce && !we) begin
          row_sel_q <= row_sel;
        end
      end

      // Tile rows by depth and columns by width
      genvar row;
      genvar col;
      for (row = 0; row < Rows; row = row + 1) begin : g_row
        localparam [RowW-1:0] RowIndex = row;
        wire row_ce = ce && (row_sel == RowIndex);

        for (col = 0; col < Cols; col = col + 1) begin : g_col
          wire [MacroWidth-1:0] tile_wdata = wdata_pad[col*MacroWidth+:MacroWidth];
          wire [MacroWidth-1:0] tile_rdata;

          assign rdata_all[row*PadW+col*MacroWidth+:MacroWidth] = tile_rdata;

          case (Macro)
            0: begin : g_64x21
              fakeram7_64x21 u_ram (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            1: begin : g_64x25
              fakeram7_64x25 u_ram (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            2: begin : g_64x28
              fakeram7_64x28 u_ram (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            3: begin : g_128x64
              fakeram7_128x64 u_ram (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            4: begin : g_256x32
              fakeram7_256x32 u_ram (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            5: begin : g_256x34
              fakeram7_256x34 u_ram (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            6: begin : g_256x256
              fakeram7_256x256 u_ram (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            7: begin : g_64x256
              fakeram7_64x256 u_ram (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            default:
            begin : g_2048x39
              fakeram7_2048x39 u_ram (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
          endcase
        end
      end

      // Select the row that was read
      assign rdata = rdata_all[row_sel_q*PadW+:WIDTH];

    end
  endgenerate

endmodule
