// One-port RAM wrapper

module hf_ram_1p #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // Small arrays stay in flops, larger ones are tiled from the macro with the
  // least total area. Synthesis refuses a memory over 4,096 bits.
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseFlops = Depth * Width <= FlopMaxBits;

  // Macro catalogue, area in units of 0.01 um^2 from the PDK's LEF
  localparam int unsigned Kind256x256 = 0;
  localparam int unsigned Kind64x256 = 1;
  localparam int unsigned Kind256x32 = 2;
  localparam int unsigned Kind128x64 = 3;
  localparam int unsigned Kind2048x39 = 4;
  localparam int unsigned NumKinds = Kind2048x39 + 1;

  function automatic int unsigned kind_words(int unsigned kind);
    case (kind)
      Kind256x256: return 256;
      Kind64x256:  return 64;
      Kind256x32:  return 256;
      Kind128x64:  return 128;
      default:     return 2048;
    endcase
  endfunction

  function automatic int unsigned kind_bits(int unsigned kind);
    case (kind)
      Kind256x256: return 256;
      Kind64x256:  return 256;
      Kind256x32:  return 32;
      Kind128x64:  return 64;
      default:     return 39;
    endcase
  endfunction

  function automatic int unsigned kind_area(int unsigned kind);
    case (kind)
      Kind256x256: return 279300;
      Kind64x256:  return 155610;
      Kind256x32:  return 35112;
      Kind128x64:  return 36115;
      default:     return 338698;
    endcase
  endfunction

  function automatic int unsigned kind_tiles(int unsigned kind);
    return ((Depth + kind_words(kind) - 1) / kind_words(kind)) *
        ((Width + kind_bits(kind) - 1) / kind_bits(kind));
  endfunction

  // Pick the smallest total area, fewer tiles on a tie
  function automatic int unsigned pick_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < NumKinds; kind++) begin
      if (kind_tiles(
              kind
          ) * kind_area(
              kind
          ) < kind_tiles(
              best
          ) * kind_area(
              best
          ) || (kind_tiles(
              kind
          ) * kind_area(
              kind
          ) == kind_tiles(
              best
          ) * kind_area(
              best
          ) && kind_tiles(
              kind
          ) < kind_tiles(
              best
          ))) begin
        best = kind;
      end
    end
    return best;
  endfunction

  if (UseFlops) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Write or read one word, data is not reset
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros
    localparam int unsigned Kind = pick_kind();
    localparam int unsigned MacroWords = kind_words(Kind);
    localparam int unsigned MacroBits = kind_bits(Kind);
    localparam int unsigned MacroAddrW = $clog2(MacroWords);
    localparam int unsigned Rows = (Depth + MacroWords - 1) / MacroWords;
    localparam int unsigned Cols = (Width + MacroBits - 1) / MacroBits;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroBits;

    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] row_q;
    logic [PadW-1:0] wdata_pad;
    // Pad columns of the last tile are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Rows-1:0][PadW-1:0] rdata_row;
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the address into tile row and macro word
    if (Rows > 1) begin : gen_row_split
      assign row        = addr_i[AddrW-1:MacroAddrW];
      assign macro_addr = addr_i[MacroAddrW-1:0];
    end else begin : gen_row_single
      assign row        = '0;
      assign macro_addr = MacroAddrW'(addr_i);
    end

    assign wdata_pad = PadW'(wdata_i);

    // Remember the row of the last read for the output select
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_ce;
      assign row_ce = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        logic [MacroBits-1:0] tile_wdata;
        logic [MacroBits-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*MacroBits+:MacroBits];
        assign rdata_row[r][c*MacroBits+:MacroBits] = tile_rdata;

        if (Kind == Kind256x256) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == Kind64x256) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == Kind256x32) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == Kind128x64) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end

    assign rdata_o = rdata_row[row_q][Width-1:0];
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> {1'b0, addr_i} < (AddrW + 1)'(Depth));
  a_ctrl_known :
  assert property (@(posedge clk_i) !$isunknown(req_i) && (!req_i || !$isunknown(we_i)));
`endif

endmodule
