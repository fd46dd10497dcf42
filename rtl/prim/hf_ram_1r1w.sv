// One-read one-write RAM wrapper with bit mask

module hf_ram_1r1w #(
    parameter  int unsigned Depth      = 128,
    parameter  int unsigned Width      = 64,
    parameter  bit          ForceMacro = 1'b0,
    localparam int unsigned AddrW      = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // Small arrays stay in flops unless ForceMacro is set, larger ones are tiled
  // from the macro with the least total area. Synthesis refuses a memory over
  // 4,096 bits.
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseFlops = !ForceMacro && Depth * Width <= FlopMaxBits;

  // Macro catalogue, area in units of 0.01 um^2 from the PDK's LEF
  localparam int unsigned Kind128x64 = 0;
  localparam int unsigned Kind64x64 = 1;
  localparam int unsigned NumKinds = Kind64x64 + 1;

  function automatic int unsigned kind_words(int unsigned kind);
    case (kind)
      Kind128x64: return 128;
      default:    return 64;
    endcase
  endfunction

  function automatic int unsigned kind_bits(int unsigned kind);
    case (kind)
      Kind128x64: return 64;
      default:    return 64;
    endcase
  endfunction

  function automatic int unsigned kind_area(int unsigned kind);
    case (kind)
      Kind128x64: return 28090;
      default:    return 23408;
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

    // Write the masked bits, data is not reset
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    // Read before write on the same edge gives the old word
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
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

    // A macro may return new or unknown bits when one word is read and
    // written on the same edge. Writes are therefore applied one cycle late
    // and a read of the pending word takes the written bits from the
    // pending register. A read in the cycle of its own write sees old data.
    // The pending valid has no reset because the wrapper has no reset port.
    // It is loaded from we_i on every edge, and a stray first-edge write
    // precedes every real write. The pending data and mask have no enable
    // because they are used only while the pending valid is set, and on
    // ASAP7 an enable costs a multiplexer per bit. The address keeps its
    // enable, so it always holds the last real write.
    logic wr_pending_q;
    logic [AddrW-1:0] wr_addr_q;
    logic [Width-1:0] wr_data_q;
    logic [Width-1:0] wr_mask_q;

    logic [Width-1:0] fwd_mask_q;
    logic [Width-1:0] fwd_data_q;

    logic [RowW-1:0] rd_row;
    logic [RowW-1:0] rd_row_q;
    logic [RowW-1:0] wr_row;
    logic [MacroAddrW-1:0] rd_macro_addr;
    logic [MacroAddrW-1:0] wr_macro_addr;
    logic [PadW-1:0] wdata_pad;
    logic [PadW-1:0] wmask_pad;
    logic rd_hit;
    // Pad columns of the last tile are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Rows-1:0][PadW-1:0] rdata_row;
    /* verilator lint_on UNUSEDSIGNAL */

    // Hold the write for one cycle
    always_ff @(posedge clk_i) begin
      wr_pending_q <= we_i;
      if (we_i) wr_addr_q <= waddr_i;
      wr_data_q <= wdata_i;
      wr_mask_q <= wmask_i;
    end

    // Capture the pending bits that a read must see
    assign rd_hit = wr_pending_q && (wr_addr_q == raddr_i);

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rd_row_q   <= rd_row;
        fwd_mask_q <= rd_hit ? wr_mask_q : '0;
        fwd_data_q <= wr_data_q;
      end
    end

    // Split the addresses into tile row and macro word
    if (Rows > 1) begin : gen_row_split
      assign rd_row        = raddr_i[AddrW-1:MacroAddrW];
      assign rd_macro_addr = raddr_i[MacroAddrW-1:0];
      assign wr_row        = wr_addr_q[AddrW-1:MacroAddrW];
      assign wr_macro_addr = wr_addr_q[MacroAddrW-1:0];
    end else begin : gen_row_single
      assign rd_row        = '0;
      assign rd_macro_addr = MacroAddrW'(raddr_i);
      assign wr_row        = '0;
      assign wr_macro_addr = MacroAddrW'(wr_addr_q);
    end

    assign wdata_pad = PadW'(wr_data_q);
    assign wmask_pad = PadW'(wr_mask_q);

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_ren;
      logic row_wen;
      assign row_ren = re_i && (rd_row == RowW'(r));
      assign row_wen = wr_pending_q && (wr_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        logic [MacroBits-1:0] tile_wdata;
        logic [MacroBits-1:0] tile_wmask;
        logic [MacroBits-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*MacroBits+:MacroBits];
        assign tile_wmask = wmask_pad[c*MacroBits+:MacroBits];
        assign rdata_row[r][c*MacroBits+:MacroBits] = tile_rdata;

        if (Kind == Kind128x64) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask),
              .rclk     (clk_i),
              .ren_in   (row_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(tile_rdata)
          );
        end else begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask),
              .rclk     (clk_i),
              .ren_in   (row_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(tile_rdata)
          );
        end
      end
    end

    // Merge the pending bits over the macro word
    assign rdata_o = (rdata_row[rd_row_q][Width-1:0] & ~fwd_mask_q) | (fwd_data_q & fwd_mask_q);
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk_i) we_i |-> {1'b0, waddr_i} < (AddrW + 1)'(Depth));
  a_raddr_range :
  assert property (@(posedge clk_i) re_i |-> {1'b0, raddr_i} < (AddrW + 1)'(Depth));
  a_ctrl_known :
  assert property (@(posedge clk_i) !$isunknown(we_i) && !$isunknown(re_i));
`endif

endmodule
